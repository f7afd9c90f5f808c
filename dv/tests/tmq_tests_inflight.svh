// Directed tests of the per-side in-flight tracking
