+incdir+rtl/include
rtl/stash/apl_stash.v
