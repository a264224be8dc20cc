# Appleby-LLC top-level testbench
