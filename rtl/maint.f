+incdir+rtl/include
rtl/maint/apl_maint.v
