[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I include -I rtl/include -f rtl/trk.f rtl/common/apl_prio_enc.v rtl/common/apl_low_one_hot.v rtl/common/apl_rr_arb.v rtl/common/apl_fifo.v fv_lib.sv trk_lines.sv trk_holder.sv --top trk_holder -G IN_USE_MAX=11
prep -top trk_holder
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
trk_ports.vh
trk_lines.sv
trk_holder.sv
