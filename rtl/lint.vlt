// Lint waivers for Verilator
`verilator_config
lint_off -rule SYNCASYNCNET -file "*dv/checkers/*_chk.sv" // A checker's disable iff samples the asynchronous reset on the clock to stop its assertions during reset, which is a read in simulation only and builds no flop
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*_chk.sv" // A checker is bound with .* to whole jobs and flits and reads only the fields that its properties need
lint_off -rule UNUSEDSIGNAL -file "*rtl/data/apl_data.v" -match "*'dt_out_ready'*" // Reservations keep these queues from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/data/apl_data.v" -match "*'dt_rd_done_ready'*" // Reservations keep these queues from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/data/apl_data_fill.v" -match "*'dt_fill_q_count'*" // Reservations keep these queues from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/data/apl_data_in.v" -match "*'dt_in_q_count'*" // Reservations keep these queues from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/data/apl_data.v" -match "*'dt_fill_done_count'*" // Reservations keep these queues from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/data/apl_data.v" -match "*'dt_in_done_count'*" // Reservations keep these queues from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/data/apl_data.v" -match "*'dt_amo_done_ready'*" // Reservations keep these queues from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/data/apl_data.v" -match "*'tp_start_i'*" // Only the tracker, mode and victim fields of a tracker start are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/evict/apl_evict.v" -match "*'tp_start_i'*" // Only the victim fields of a tracker start are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/evict/apl_evict.v" -match "*'hm_sdone_i'*" // Only the source, tracker and data flag of a snoop completion are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/evict/apl_evict.v" -match "*'dt_ddone_i'*" // A read-out error poisons the entry in the memory port, which sees it on the buffer write
lint_off -rule UNUSEDSIGNAL -file "*rtl/home/apl_home.v" -match "*'hm_trk_count'*" // The fan-out always has a target left, and the queues need no count
lint_off -rule UNUSEDSIGNAL -file "*rtl/home/apl_home.v" -match "*'hm_ev_count'*" // The fan-out always has a target left, and the queues need no count
lint_off -rule UNUSEDSIGNAL -file "*rtl/home/apl_home.v" -match "*'hm_st_count'*" // The fan-out always has a target left, and the queues need no count
lint_off -rule UNUSEDSIGNAL -file "*rtl/home/apl_home.v" -match "*'hm_fo_hart_valid'*" // The fan-out always has a target left, and the queues need no count
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/apl_ingress.v" -match "*'ig_req_buf_ready'*" // Credits keep the inbound buffers from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/apl_ingress.v" -match "*'ig_req_buf_count'*" // Credits keep the inbound buffers from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/apl_ingress.v" -match "*'ig_dat_buf_ready'*" // Credits keep the inbound buffers from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/apl_ingress.v" -match "*'ig_dat_buf_count'*" // Credits keep the inbound buffers from overflowing, so their ready and count serve the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/apl_ingress_req.v" -match "*'ig_req_out_count'*" // The tag pipeline's ready and the response port's ready hold off the two output queues, so their counts go unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/apl_ingress_req.v" -match "*'ig_own_out_count'*" // The tag pipeline's ready and the response port's ready hold off the two output queues, so their counts go unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem.v" -match "*'mem_ev_unused'*" // Eviction job fields that a cancel does not use, and the arbiter index that the grant vector repeats
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem.v" -match "*'mem_cancel_pick'*" // Eviction job fields that a cancel does not use, and the arbiter index that the grant vector repeats
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_rd.v" -match "*'mem_rq_count'*" // Status outputs covered elsewhere or checked by the bound checker, and the job field this side does not use
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_rd.v" -match "*'mem_fill_q_count'*" // Status outputs covered elsewhere or checked by the bound checker, and the job field this side does not use
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_rd.v" -match "*'mem_fill_grant_index'*" // Status outputs covered elsewhere or checked by the bound checker, and the job field this side does not use
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_rd.v" -match "*'mem_arq_room'*" // Status outputs covered elsewhere or checked by the bound checker, and the job field this side does not use
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_rd.v" -match "*'mem_arq_count'*" // Status outputs covered elsewhere or checked by the bound checker, and the job field this side does not use
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_rd.v" -match "*'mem_job_wbb_unused'*" // Status outputs covered elsewhere or checked by the bound checker, and the job field this side does not use
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_wbb.v" -match "*'claimable_any'*" // The offer itself is qualified by the count of claimable entries
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_wdp.v" -match "*'mem_worder_in_ready'*" // Status outputs of the queues that credits already cover
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_wdp.v" -match "*'mem_worder_count'*" // Status outputs of the queues that credits already cover
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_wdp.v" -match "*'mem_fjob_count'*" // Status outputs of the queues that credits already cover
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_wdp.v" -match "*'mem_wq_in_ready'*" // Status outputs of the queues that credits already cover
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_wdp.v" -match "*'mem_wq_count'*" // Status outputs of the queues that credits already cover
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_wdp.v" -match "*'mem_fq_in_ready'*" // Status outputs of the queues that credits already cover
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_wdp.v" -match "*'mem_fq_count'*" // Status outputs of the queues that credits already cover
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_wdp.v" -match "*'mem_rd_grant_valid'*" // Status outputs of the queues that credits already cover
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/apl_mem_wdp.v" -match "*'mem_rd_grant_index'*" // Status outputs of the queues that credits already cover
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/apl_regs.v" -match "*'s_apb_pprot'*" // Protection attributes do not change any access
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/apl_regs.v" -match "*'rg_sel_rec'*" // The count of reports that shared the first one's cycle is already in ERR_COUNT
lint_off -rule UNUSEDSIGNAL -file "*rtl/stash/apl_stash.v" -match "*'rspo_flit_i'*" // Only the opcode, hart, transaction and tracker of a response leaving the slice are read
lint_off -rule UNUSEDSIGNAL -file "*rtl/stash/apl_stash.v" -match "*'ig_rsp_i'*" // Only the opcode, hart and tracker of an inbound response event are read
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/apl_slice.v" -match "*'hm_st_snp_ready'*" // With STASH_EN at 0 the stash engine is absent, so the home's ready outputs toward it go unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/apl_slice.v" -match "*'hm_xdone_ready'*" // With STASH_EN at 0 the stash engine is absent, so the home's ready outputs toward it go unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/apl_slice.v" -match "*'mem_err_addr'*" // The byte offset of a reported line address is always zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/apl_slice.v" -match "*'dt_busy'*" // The data array is never busy to the registers, and an injection request that finds the data side still armed is dropped, which the specification leaves open
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/apl_slice.v" -match "*'dt_inject_ready'*" // The data array is never busy to the registers, and an injection request that finds the data side still armed is dropped, which the specification leaves open
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'ig_rsp_i'*" // Only the opcode, hart and tracker of a response are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_hold'*" // Tracker state for the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_startable'*" // Tracker state for the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_mem_wait'*" // Tracker state for the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_updating'*" // Tracker state for the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_rel_sent'*" // Issue outputs that only some ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_op_sent'*" // Issue outputs that only some ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_rspo_sent'*" // Issue outputs that only some ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_snp_sent'*" // Issue outputs that only some ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_mjob_sent'*" // Issue outputs that only some ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_op_index'*" // Issue outputs that only some ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_resp_index'*" // Issue outputs that only some ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_snp_index'*" // Issue outputs that only some ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_djob_index'*" // Issue outputs that only some ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_mjob_index'*" // Issue outputs that only some ports use
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk_alloc.v" -match "*'al_cg_count'*" // Only the grant queue's ready is used
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk_alloc.v" -match "*'quota_unused'*" // Without quotas, the quota inputs go unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk_cam.v" -match "*'line'*" // The set lookup function reads only the set bits of a line
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk_flow_jobs.v" -match "*'fl_need_i'*" // The job choice reads only the steps that gate a job, out of the whole step vectors
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk_flow_jobs.v" -match "*'fl_load_i'*" // The job choice reads only the steps that gate a job, out of the whole step vectors
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk_flow_jobs.v" -match "*'fl_seen_i'*" // The job choice reads only the steps that gate a job, out of the whole step vectors
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk_issue.v" -match "*'is_load_pad'*" // Padding requesters never request, so their loads are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk_issue.v" -match "*'is_top_index'*" // Only the one-hot grant of the group arbiter is used
lint_off -rule VARHIDDEN -file "*rtl/include/apl_one_hot.vh" -match "*'trk_one_hot'*" // On the whole cache with the tracker checker bound, Verilator takes the CAM's copy of this function for a redeclaration of the tracker's, although each module has its own scope
lint_off -rule VARHIDDEN -file "*rtl/include/apl_one_hot.vh" -match "*'trk_all_one_hot'*" // On the whole cache with the tracker checker bound, Verilator takes the CAM's copy of this function for a redeclaration of the tracker's, although each module has its own scope
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_snp_req'*" // Eviction trackers never snoop or read memory, so only the request trackers' snoop and memory jobs reach the issue ports
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_snp_data'*" // Eviction trackers never snoop or read memory, so only the request trackers' snoop and memory jobs reach the issue ports
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_mjob_req'*" // Eviction trackers never snoop or read memory, so only the request trackers' snoop and memory jobs reach the issue ports
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_mjob_data'*" // Eviction trackers never snoop or read memory, so only the request trackers' snoop and memory jobs reach the issue ports
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk.v" -match "*'trk_done_count'*" // The Comp queue's ready decides each direct release, so its count goes unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/apl_trk_alloc.v" -match "*'al_count_dec'*" // Partition count decrements for the checker, whose counts are built from the precomputed values
