+incdir+rtl/include
rtl/common/apl_ram_1r1w.v
rtl/common/apl_fifo.v
rtl/common/apl_prio_enc.v
rtl/common/apl_low_one_hot.v
rtl/common/apl_ram_sp.v
rtl/common/apl_rr_arb.v
rtl/common/apl_rst_meta.v
rtl/common/apl_rst_release.v
rtl/common/apl_secded_enc.v
rtl/common/apl_secded_dec.v
rtl/ingress/apl_ingress_crd.v
rtl/ingress/apl_ingress_mask.v
rtl/ingress/apl_ingress_req.v
rtl/ingress/apl_ingress_tx.v
rtl/ingress/apl_ingress.v
rtl/home/apl_home_xfn.v
rtl/tagpipe/apl_tagpipe_decide.v
rtl/tagpipe/apl_tagpipe_dir.v
rtl/tagpipe/apl_tagpipe_ecc.v
rtl/tagpipe/apl_tagpipe_fence.v
rtl/tagpipe/apl_tagpipe_victim.v
rtl/tagpipe/apl_tagpipe_hit.v
rtl/tagpipe/apl_tagpipe_s0.v
rtl/tagpipe/apl_tagpipe.v
rtl/home/apl_home_col.v
rtl/home/apl_home.v
rtl/trk/apl_trk_alloc.v
rtl/trk/apl_trk_cam.v
rtl/trk/apl_trk_flow_jobs.v
rtl/trk/apl_trk_flow.v
rtl/trk/apl_trk_entry.v
rtl/trk/apl_trk_issue.v
rtl/trk/apl_trk.v
rtl/data/apl_amo.v
rtl/data/apl_data_array.v
rtl/data/apl_data_dest.v
rtl/data/apl_data_ecc.v
rtl/data/apl_data_fill.v
rtl/data/apl_data_in.v
rtl/data/apl_data_job.v
rtl/data/apl_data_place.v
rtl/data/apl_data_rdq.v
rtl/data/apl_data_sched.v
rtl/data/apl_data.v
rtl/mem/apl_mem_pwt.v
rtl/mem/apl_mem_rd.v
rtl/mem/apl_mem_wbb.v
rtl/mem/apl_mem_wdp.v
rtl/mem/apl_mem_poison.v
rtl/mem/apl_mem.v
rtl/evict/apl_evict.v
rtl/stash/apl_stash.v
rtl/maint/apl_maint.v
rtl/regs/apl_regs_log.v
rtl/regs/apl_regs_cnt.v
rtl/regs/apl_regs_report.v
rtl/regs/apl_regs.v
rtl/top/apl_slice.v
rtl/top/apl_llc.v
