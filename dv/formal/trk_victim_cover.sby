[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -I include -I rtl/include -f rtl/trk.f -f rtl/tagpipe.f rtl/common/apl_prio_enc.v rtl/common/apl_low_one_hot.v rtl/common/apl_rr_arb.v rtl/common/apl_fifo.v rtl/common/apl_ram_sp.v rtl/common/apl_secded_enc.v rtl/common/apl_secded_dec.v fv_lib.sv trk_lines.sv trk_victim.sv --top trk_victim
prep -top trk_victim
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
tp_ports.vh
trk_lines.sv
trk_victim.sv
