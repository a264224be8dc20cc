`verilator_config

// Give cocotb the ports and signals of apl_trk and the allocator's credit
// grant, and keep the 48 tracker entries private. Marking every signal
// public makes the Verilator model as large as the whole block's.
public_flat_rw -module "apl_trk" -var "*"
public_flat_rw -module "apl_trk_alloc" -var "al_cg_*"
