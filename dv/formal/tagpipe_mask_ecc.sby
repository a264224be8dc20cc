[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -I include -I rtl/include -f rtl/tagpipe.f rtl/common/apl_prio_enc.v rtl/common/apl_low_one_hot.v rtl/common/apl_ram_sp.v rtl/common/apl_secded_enc.v rtl/common/apl_secded_dec.v fv_lib.sv tagpipe_mask.sv --top tagpipe_mask -G ECC_EN=1
prep -top tagpipe_mask
flatten
memory_map
opt -full
setundef -undriven -anyseq
setundef -anyseq

[files]
include/apl_cfg.vh include/apl_cfg.vh
rtl/
fv_lib.sv
tp_ports.vh
tagpipe_mask.sv
