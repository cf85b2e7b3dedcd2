"""Top-level testbench of Chimes-ICU."""
