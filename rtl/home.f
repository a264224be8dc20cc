+incdir+rtl/include
rtl/home/apl_home_col.v
rtl/home/apl_home.v
rtl/home/apl_home_xfn.v
