[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I include -I rtl/include -f rtl/home.f rtl/common/apl_prio_enc.v rtl/common/apl_low_one_hot.v rtl/common/apl_rr_arb.v rtl/common/apl_fifo.v fv_lib.sv home_snoop.sv --top home_snoop
prep -top home_snoop
flatten
memory_map
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
include/apl_cfg.vh include/apl_cfg.vh
rtl/
fv_lib.sv
home_snoop.sv
