"""Reference models of iron-vector for the testbenches."""
