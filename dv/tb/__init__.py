"""Top-level testbench library of Iola-SDM."""
