"""Top-level testbench of kn_top."""
