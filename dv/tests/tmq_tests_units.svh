// Directed tests of the pricing and configuration units
