+incdir+rtl/include
rtl/evict/apl_evict.v
