`verilator_config

// Give cocotb the harness's ports, signals and parameters only. Marking every
// signal of the design public triples the size of the Verilator model.
public_flat_rw -module "apl_tb_top" -var "*"
