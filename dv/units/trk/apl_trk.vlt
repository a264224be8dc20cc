`verilator_config

// Give cocotb the ports and signals of apl_trk and the allocator's credit
// grant, partition counts and eviction free list, and keep the 64 tracker
// entries private. Marking every signal public makes the Verilator model as
// large as the whole block's.
public_flat_rw -module "apl_trk" -var "*"
public_flat_rw -module "apl_trk_alloc" -var "al_cg_*"
public_flat_rw -module "apl_trk_alloc" -var "al_count_q"
public_flat_rw -module "apl_trk_alloc" -var "al_evt_*"
