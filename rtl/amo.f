+incdir+rtl/include
rtl/data/apl_amo.v
