+incdir+rtl/include
rtl/mem/apl_mem_pwt.v
rtl/mem/apl_mem_wbb.v
rtl/mem/apl_mem_wdp.v
rtl/mem/apl_mem_poison.v
rtl/mem/apl_mem_rd.v
rtl/mem/apl_mem.v
