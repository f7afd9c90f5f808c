// Directed tests of the replay path
