+incdir+rtl/include
rtl/regs/apl_regs.v
