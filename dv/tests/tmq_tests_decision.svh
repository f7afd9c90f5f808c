// Directed tests of the decision unit
