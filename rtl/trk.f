+incdir+rtl/include
rtl/trk/apl_trk_alloc.v
rtl/trk/apl_trk_cam.v
rtl/trk/apl_trk_issue.v
rtl/trk/apl_trk_flow_jobs.v
rtl/trk/apl_trk_flow.v
rtl/trk/apl_trk_entry.v
rtl/trk/apl_trk.v
