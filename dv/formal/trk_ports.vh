// Tracker ports shared by the tracker harnesses

// Reservation partition and hart, job ports and completions, all left free
`define TRK_FREE_PORTS \
    ig_take_part_i, \
    ig_take_hart_i, \
    ig_take_line_i, \
    ig_rspo_ready_i, \
    ig_rsp_valid_i, \
    ig_rsp_i, \
    hm_trk_snp_ready_i, \
    hm_sdone_valid_i, \
    hm_sdone_i, \
    dt_trk_djob_ready_i, \
    dt_ddone_valid_i, \
    dt_ddone_i, \
    mem_trk_mjob_ready_i, \
    mem_rd_ready_i, \
    mem_mdone_valid_i, \
    mem_mdone_i, \
    ev_edone_valid_i, \
    ev_edone_i, \
    mem_wbb_freed_i, \
    mem_wfail_valid_i, \
    mem_wfail_line_i, \
    mem_ret_valid_i, \
    mem_ret_line_i, \
    mem_ret_err_i

// Declare them
`define TRK_FREE_INPUTS \
  input wire [PART_W-1:0] ig_take_part_i; \
  input wire [HART_W-1:0] ig_take_hart_i; \
  input wire [LINE_W-1:0] ig_take_line_i; \
  input wire ig_rspo_ready_i; \
  input wire ig_rsp_valid_i; \
  input wire [REVT_W-1:0] ig_rsp_i; \
  input wire hm_trk_snp_ready_i; \
  input wire hm_sdone_valid_i; \
  input wire [SDONE_W-1:0] hm_sdone_i; \
  input wire dt_trk_djob_ready_i; \
  input wire dt_ddone_valid_i; \
  input wire [DDONE_W-1:0] dt_ddone_i; \
  input wire mem_trk_mjob_ready_i; \
  input wire mem_rd_ready_i; \
  input wire mem_mdone_valid_i; \
  input wire [MDONE_W-1:0] mem_mdone_i; \
  input wire ev_edone_valid_i; \
  input wire [EDONE_W-1:0] ev_edone_i; \
  input wire mem_wbb_freed_i; \
  input wire mem_wfail_valid_i; \
  input wire [LINE_W-1:0] mem_wfail_line_i; \
  input wire mem_ret_valid_i; \
  input wire [LINE_W-1:0] mem_ret_line_i; \
  input wire mem_ret_err_i;

// Connect them, with quotas, granted takes and refusals off
`define TRK_FREE_CONNECT \
      .clk                 (clk), \
      .rst_n               (rst_n), \
      .cfg_quota_i         ({(NUM_PARTS * TRK_W) {1'b0}}), \
      .trk_free_any_o      (), \
      .trk_part_full_o     (), \
      .trk_hart_owed_o     (), \
      .ig_take_granted_i   (1'b0), \
      .ig_take_part_i      (ig_take_part_i), \
      .ig_take_hart_i      (ig_take_hart_i), \
      .ig_take_line_i      (ig_take_line_i), \
      .ig_refuse_i         (1'b0), \
      .ig_refuse_hart_i    ({HART_W{1'b0}}), \
      .ig_refuse_part_i    ({PART_W{1'b0}}), \
      .trk_mt_take_o       (), \
      .trk_mt_done_o       (), \
      .trk_rspo_valid_o    (), \
      .ig_rspo_ready_i     (ig_rspo_ready_i), \
      .trk_rspo_flit_o     (), \
      .ig_rsp_valid_i      (ig_rsp_valid_i), \
      .ig_rsp_i            (ig_rsp_i), \
      .trk_snp_valid_o     (), \
      .hm_trk_snp_ready_i  (hm_trk_snp_ready_i), \
      .trk_snp_o           (), \
      .hm_sdone_valid_i    (hm_sdone_valid_i), \
      .hm_sdone_i          (hm_sdone_i), \
      .trk_djob_valid_o    (), \
      .dt_trk_djob_ready_i (dt_trk_djob_ready_i), \
      .trk_djob_o          (), \
      .dt_ddone_valid_i    (dt_ddone_valid_i), \
      .dt_ddone_i          (dt_ddone_i), \
      .trk_mjob_valid_o    (), \
      .mem_trk_mjob_ready_i(mem_trk_mjob_ready_i), \
      .mem_rd_ready_i      (mem_rd_ready_i), \
      .trk_mjob_o          (), \
      .mem_mdone_valid_i   (mem_mdone_valid_i), \
      .mem_mdone_i         (mem_mdone_i), \
      .ev_edone_valid_i    (ev_edone_valid_i), \
      .ev_edone_i          (ev_edone_i), \
      .mem_wbb_freed_i     (mem_wbb_freed_i), \
      .mem_wfail_valid_i   (mem_wfail_valid_i), \
      .mem_wfail_line_i    (mem_wfail_line_i), \
      .mem_ret_valid_i     (mem_ret_valid_i), \
      .mem_ret_line_i      (mem_ret_line_i), \
      .mem_ret_err_i       (mem_ret_err_i)
