+incdir+rtl/include
rtl/common/apl_ram_1r1w.v
rtl/common/apl_fifo.v
rtl/common/apl_prio_enc.v
rtl/common/apl_low_one_hot.v
rtl/common/apl_ram_sp.v
rtl/common/apl_rr_arb.v
rtl/common/apl_rst_meta.v
rtl/common/apl_rst_release.v
rtl/common/apl_secded_enc.v
rtl/common/apl_secded_dec.v
