"""Transaction-level model of Iola-SDM."""
