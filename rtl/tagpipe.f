+incdir+rtl/include
rtl/home/apl_home_xfn.v
rtl/tagpipe/apl_tagpipe_s0.v
rtl/tagpipe/apl_tagpipe_dir.v
rtl/tagpipe/apl_tagpipe_ecc.v
rtl/tagpipe/apl_tagpipe_fence.v
rtl/tagpipe/apl_tagpipe_victim.v
rtl/tagpipe/apl_tagpipe_hit.v
rtl/tagpipe/apl_tagpipe_decide.v
rtl/tagpipe/apl_tagpipe.v
