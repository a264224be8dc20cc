// Checker bindings

// One bind per line
// verilog_format: off
bind apl_ingress apl_ingress_chk #(.AMO_EN(AMO_EN)) u_ingress_chk (.*, .req_owed(u_req_crd.ig_owed_q), .req_stage_valid(u_req.ig_valid_d1), .req_decode(ig_req_decode), .stage_op(u_req.ig_op_d1), .stage_amo_attr(u_req.ig_amo_attr_d1), .own_push(u_req.ig_own_push), .own_rec(u_req.ig_own_rec_d1), .rsp_owed(u_rsp_crd.ig_owed_q), .dat_owed(u_dat_crd.ig_owed_q), .snp_crd_cnt(u_snp_tx.ig_crd_cnt_q), .rspo_crd_cnt(u_rspo_tx.ig_crd_cnt_q), .dato_crd_cnt(u_dato_tx.ig_crd_cnt_q), .mask_wr(u_req.ig_mask_wr), .mask_wr_data(u_req.ig_mask_d1));
bind apl_fifo apl_fifo_chk #(.WIDTH(WIDTH), .DEPTH(DEPTH), .COUNT_W(COUNT_W), .IN_MAY_CHANGE(IN_MAY_CHANGE)) u_apl_fifo_chk (.*);
bind apl_mem apl_mem_chk u_mem_chk (.*, .wbb_claimed(u_wbb.mem_claimed_q), .wbb_fwd(u_wbb.mem_fwd_q), .wbb_pin(u_wbb.mem_pin_q), .wbb_pin_set(u_wbb.mem_pin_oh), .wbb_line(u_wbb.mem_line_q), .wbb_offer_ids(u_wbb.mem_offer_ids), .wdp_f_beat(u_wdp.mem_f_beat_q), .wdp_f_wbb(u_wdp.mem_f_wbb), .wdp_f_wbb_copy(u_wdp.mem_f_wbb_q), .pwt_valid(u_pwt.mem_valid_q), .pwt_issued(u_pwt.mem_issued_q), .pwt_issue(u_pwt.mem_issue), .pwt_line(u_pwt.mem_line_q), .pwt_b2_valid(u_pwt.mem_b2_valid_q), .pwt_b2_match(u_pwt.mem_b2_match_q), .arq_push(u_rd.mem_to_ar), .arq_room(u_rd.mem_arq_room), .arq_count(u_rd.mem_arq_count), .pz_ins(mem_pz_ins), .pz_ins_line(mem_pz_ins_line_q), .pz_full(mem_pz_full), .pz_okay(mem_pz_okay), .pz_okay_line(mem_pz_okay_line), .pwt_b2_move(u_pwt.mem_b2_move), .pwt_b2_err(u_pwt.mem_b2_err_q));
bind apl_data apl_data_chk #(.NUM_SLICES(NUM_SLICES), .SETS(SETS), .ECC_EN(ECC_EN), .AMO_EN(AMO_EN)) u_apl_data_chk (.*, .dt_f_set(u_fill.dt_f_set), .dt_f_way(u_fill.dt_f_way), .dt_i_set(u_in.dt_i_set), .dt_i_way(u_in.dt_i_way), .dt_i_held(u_in.dt_i_held), .dt_in_entry(u_in.dt_in_entry), .dt_i_take(u_in.dt_i_take));
bind apl_amo apl_amo_chk #(.ECC_EN(ECC_EN)) u_apl_amo_chk (.*);
bind apl_data_job apl_data_job_chk u_apl_data_job_chk (.*);
bind apl_tagpipe apl_tagpipe_chk #(.NUM_SLICES(NUM_SLICES), .SETS(SETS), .ECC_EN(ECC_EN)) u_tagpipe_chk (.*, .wq_valid(u_dir.tp_wq_valid_q), .wq_sets(u_dir.tp_wq_sets_q), .hit_match(u_hit.tp_match));
bind apl_regs apl_regs_chk #(.NUM_SLICES(NUM_SLICES), .SETS(SETS), .STASH_EN(STASH_EN), .ECC_EN(ECC_EN), .QUOTA_EN(QUOTA_EN), .AMO_EN(AMO_EN)) u_regs_chk (.*, .occ(rg_occ), .log_valid(rg_log_valid), .log_rec(rg_log_rec), .log_count(rg_log_count), .log_clear(rg_log_clear), .irq_enable(rg_irq_enable_q), .flush_busy(rg_flush_busy_q), .flush_ctrl(rg_flush_ctrl_q));
bind apl_evict apl_evict_chk u_evict_chk (.*);
bind apl_home apl_home_chk u_home_chk (.*);
bind apl_regs_report apl_regs_report_chk u_report_chk (.*);
bind apl_slice apl_stash_chk #(.STASH_EN(STASH_EN)) u_stash_chk (.*);
bind apl_maint apl_maint_chk u_maint_chk (.*, .flush(mt_flush_q), .out_count(mt_out_q), .left(mt_left_q), .way(mt_way_q), .parts(mt_parts_q));
bind apl_trk apl_trk_chk #(.NUM_SLICES(NUM_SLICES), .SETS(SETS), .QUOTA_EN(QUOTA_EN)) u_trk_chk (.*, .req_valid(u_cam.cm_req_valid_q), .req_line(u_cam.cm_req_line_q), .vic_valid(u_cam.cm_vic_valid_q), .vic_line(u_cam.cm_vic_line_q), .tail_match(u_cam.cm_match_tail), .vic_match(u_cam.cm_match_vic), .holder(u_cam.cm_holder_q), .rsv(u_alloc.al_rsv_q), .unrsv(u_alloc.al_unrsv_q), .part_count(u_alloc.al_count_q), .count_dec(u_alloc.al_count_dec), .owed(u_alloc.al_owed_q), .waiting(u_alloc.al_wait_q), .cg_fire(u_alloc.al_cg_fire), .cg_hart(u_alloc.al_cg_hart), .free_list(u_alloc.al_free_q), .free_offered(u_alloc.al_cur_valid_q), .evt_free_list(u_alloc.al_evt_free_q), .evt_free_offered(u_alloc.al_evt_cur_valid_q));
// verilog_format: on
