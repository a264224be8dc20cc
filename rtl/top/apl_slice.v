// Cache slice

module apl_slice #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS = 2048,
    parameter integer SLICE_ID = 0,
    parameter integer STASH_EN = 1,
    parameter integer ECC_EN = 1,
    parameter integer QUOTA_EN = 1,
    parameter integer AMO_EN = 1
) (
    clk,
    rst_async_n,
    rst_meta_n,
    req_valid_i,
    req_flit_i,
    req_crd_o,
    rspi_valid_i,
    rspi_flit_i,
    rspi_crd_o,
    dati_valid_i,
    dati_flit_i,
    dati_crd_o,
    snp_valid_o,
    snp_flit_o,
    snp_crd_i,
    rspo_valid_o,
    rspo_flit_o,
    rspo_crd_i,
    dato_valid_o,
    dato_flit_o,
    dato_crd_i,
    link_up_o,
    cfg_hart_part_i,
    cfg_quota_i,
    flush_start_i,
    flush_flush_i,
    flush_by_part_i,
    flush_part_i,
    flush_ways_i,
    flush_busy_o,
    flush_done_o,
    err_valid_o,
    err_o,
    cnt_evt_o,
    inj_dir_i,
    inj_data_i,
    inj_req_i,
    fence_clear_i,
    fence_clear_index_i,
    fence_valid_o,
    fence_set_o,
    fence_way_o,
    poison_clear_i,
    poison_clear_index_i,
    poison_valid_o,
    poison_line_o,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_regs.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);
  localparam integer TAG_W = LINE_W - SLICE_W - SET_W;

  `include "apl_dir.vh"

  localparam integer INJ_POS_W = $clog2(DATA_W + DATA_ECC_W);

  input wire clk;
  input wire rst_async_n;
  input wire rst_meta_n;

  // Mesh endpoint
  input wire req_valid_i;
  input wire [REQ_FLIT_W-1:0] req_flit_i;
  output wire req_crd_o;
  input wire rspi_valid_i;
  input wire [RSPI_FLIT_W-1:0] rspi_flit_i;
  output wire rspi_crd_o;
  input wire dati_valid_i;
  input wire [DATI_FLIT_W-1:0] dati_flit_i;
  output wire dati_crd_o;
  output wire snp_valid_o;
  output wire [SNP_FLIT_W-1:0] snp_flit_o;
  input wire snp_crd_i;
  output wire rspo_valid_o;
  output wire [RSPO_FLIT_W-1:0] rspo_flit_o;
  input wire rspo_crd_i;
  output wire dato_valid_o;
  output wire [DATO_FLIT_W-1:0] dato_flit_o;
  input wire dato_crd_i;
  output wire link_up_o;

  // Configuration
  input wire [NUM_HARTS*PART_W-1:0] cfg_hart_part_i;
  input wire [NUM_PARTS*TRK_W-1:0] cfg_quota_i;

  // Partition flush walk
  input wire flush_start_i;
  input wire flush_flush_i;
  input wire flush_by_part_i;
  input wire [PART_W-1:0] flush_part_i;
  input wire [NUM_WAYS-1:0] flush_ways_i;
  output wire flush_busy_o;
  output wire flush_done_o;

  // Reports to the register block
  output wire err_valid_o;
  output wire [ERR_REC_W-1:0] err_o;
  output wire [CNT_EVT_W-1:0] cnt_evt_o;

  // Error injection
  input wire inj_dir_i;
  input wire inj_data_i;
  input wire [INJ_REQ_W-1:0] inj_req_i;

  // Fence and poisoned-line tables
  input wire fence_clear_i;
  input wire [FENCE_IDX_W-1:0] fence_clear_index_i;
  output wire [NUM_FENCE-1:0] fence_valid_o;
  output wire [NUM_FENCE*SET_W-1:0] fence_set_o;
  output wire [NUM_FENCE*WAY_W-1:0] fence_way_o;
  input wire poison_clear_i;
  input wire [POISON_IDX_W-1:0] poison_clear_index_i;
  output wire [NUM_POISON-1:0] poison_valid_o;
  output wire [NUM_POISON*LINE_W-1:0] poison_line_o;

  // AXI4 master
  output wire [AXI_WID_W-1:0] m_axi_awid;
  output wire [ADDR_W-1:0] m_axi_awaddr;
  output wire [AXI_LEN_W-1:0] m_axi_awlen;
  output wire [AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DATA_W-1:0] m_axi_wdata;
  output wire [STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [AXI_WID_W-1:0] m_axi_bid;
  input wire [AXI_RESP_W-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [AXI_RID_W-1:0] m_axi_arid;
  output wire [ADDR_W-1:0] m_axi_araddr;
  output wire [AXI_LEN_W-1:0] m_axi_arlen;
  output wire [AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [AXI_BURST_W-1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_RID_W-1:0] m_axi_rid;
  input wire [DATA_W-1:0] m_axi_rdata;
  input wire [AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Release this unit's reset
  wire rst_n;

  apl_rst_release u_rst_release (
      .clk(clk),
      .rst_n_i(rst_async_n),
      .rst_meta_n_i(rst_meta_n),
      .rst_n_o(rst_n)
  );

  // Quota as the trackers see it
  reg [NUM_PARTS*TRK_W-1:0] cfg_quota_q;

  // Ingress and tag pipeline
  wire ig_req_valid;
  wire tp_req_ready;
  wire [OP_W-1:0] ig_req;

  // Tracker reservation
  wire trk_free;
  wire trk_free_any;
  wire [TRK_W-1:0] trk_free_id;
  wire evt_free;
  wire [TRK_W-1:0] evt_free_id;
  wire [NUM_PARTS-1:0] trk_part_full;
  wire [NUM_HARTS-1:0] trk_hart_owed;
  wire ig_take;
  wire ig_take_granted;
  wire [PART_W-1:0] ig_take_part;
  wire [HART_W-1:0] ig_take_hart;
  wire [LINE_W-1:0] ig_take_line;
  wire ig_evt_take;
  wire ig_refuse;
  wire [HART_W-1:0] ig_refuse_hart;
  wire [PART_W-1:0] ig_refuse_part;

  // Atomic attributes to the operand store
  wire ig_amo_attr_valid;
  wire [TRK_W-1:0] ig_amo_attr_trk;
  wire [AMO_ATTR_W-1:0] ig_amo_attr;

  // Inbound responses and data
  wire ig_rsp_valid;
  wire [REVT_W-1:0] ig_rsp;
  wire ig_dat_valid;
  wire dt_dat_ready;
  wire [DATI_FLIT_W-1:0] ig_dat;
  wire ig_dat_elig;
  wire [NUM_TRK_ALL-1:0] dt_pull_sent;
  wire [NUM_TRK_ALL*BEATS_PER_LINE-1:0] dt_pull_wait;
  wire [NUM_TRK_ALL*HART_W-1:0] dt_pull_hart;

  // Outbound sources
  wire hm_snp_valid;
  wire ig_snp_ready;
  wire [SNP_FLIT_W-1:0] hm_snp_flit;
  wire trk_rspo_valid;
  wire ig_rspo_ready;
  wire [RSPO_FLIT_W-1:0] trk_rspo_flit;
  wire dt_dato_valid;
  wire ig_dato_ready;
  wire [DATO_FLIT_W-1:0] dt_dato_flit;

  // Pipeline operations
  wire trk_op_valid;
  wire tp_trk_op_ready;
  wire [OP_W-1:0] trk_op;
  wire mt_op_valid;
  wire tp_mt_op_ready;
  wire [OP_W-1:0] mt_op;
  wire tp_init_ack;
  wire mt_init_done;

  // Flush walk visits and its trackers
  wire tp_walk_valid;
  wire [NUM_WAYS-1:0] tp_walk_ways;
  wire [NUM_WAYS-1:0] tp_walk_dirty;
  wire [NUM_WAYS*TAG_W-1:0] tp_walk_tags;
  wire [NUM_WAYS*PART_W-1:0] tp_walk_parts;
  wire mt_rsv_req;
  wire [PART_W-1:0] mt_rsv_part;
  wire trk_mt_take;
  wire trk_mt_done;

  // Tracker and writeback buffer lookups
  wire tp_cam_valid_s1;
  wire [LINE_W-1:0] tp_cam_line_s1;
  wire [TRK_W-1:0] tp_cam_trk_s1;
  wire tp_cam_replay_s1;
  wire trk_cam_hit_s2;
  wire [TRK_W-1:0] trk_cam_tail_s2;
  wire [NUM_WAYS-1:0] trk_cam_busy_s2;
  wire tp_wbb_look_valid_s1;
  wire [LINE_W-1:0] tp_wbb_look_line_s1;
  wire mem_wbb_look_hit_s2;
  wire mem_wbb_free;
  wire mem_wbb_free2;
  wire [WBB_W-1:0] mem_wbb_free_id;
  wire tp_wbb_claim;
  wire [LINE_W-1:0] tp_wbb_claim_line;
  wire mem_wbb_freed;
  wire mem_wfail_valid;
  wire [LINE_W-1:0] mem_wfail_line;
  wire mem_ret_valid;
  wire [LINE_W-1:0] mem_ret_line;
  wire mem_ret_err;

  // Tracker starts
  wire tp_start_valid;
  wire [START_W-1:0] tp_start;

  // Snoop jobs
  wire trk_snp_valid;
  wire hm_trk_snp_ready;
  wire [SJOB_W-1:0] trk_snp;
  wire ev_snp_valid;
  wire hm_ev_snp_ready;
  wire [SJOB_W-1:0] ev_snp;
  wire hm_sdone_valid;
  wire [SDONE_W-1:0] hm_sdone;

  // Stash offers and their completions, whose readies go unread without the stash engine
  wire st_snp_valid;
  wire [SJOB_W-1:0] st_snp;
  wire st_xdone_valid;
  wire [XDONE_W-1:0] st_xdone;
  wire hm_st_snp_ready;
  wire hm_xdone_ready;

  // Data jobs
  wire trk_djob_valid;
  wire dt_trk_djob_ready;
  wire [DJOB_W-1:0] trk_djob;
  wire ev_djob_valid;
  wire dt_ev_djob_ready;
  wire [DJOB_W-1:0] ev_djob;
  wire dt_ddone_valid;
  wire [DDONE_W-1:0] dt_ddone;
  wire dt_drsp_valid;
  wire [DRSP_W-1:0] dt_drsp;
  wire [NUM_TRK*NUM_HARTS-1:0] hm_snp_exp;

  // Memory jobs and data streams
  wire trk_mjob_valid;
  wire mem_trk_mjob_ready;
  wire mem_rd_ready;
  wire [MJOB_W-1:0] trk_mjob;
  wire ev_mjob_valid;
  wire mem_ev_mjob_ready;
  wire [MJOB_W-1:0] ev_mjob;
  wire mem_mdone_valid;
  wire [MDONE_W-1:0] mem_mdone;
  wire mem_fill_valid;
  wire dt_fill_ready;
  wire [FILL_W-1:0] mem_fill;
  wire dt_wbb_valid;
  wire [WBW_W-1:0] dt_wbb;

  // Eviction completions
  wire ev_edone_valid;
  wire [EDONE_W-1:0] ev_edone;

  // Events and error reports
  wire tp_evt_valid;
  wire tp_evt_hit;
  wire [PART_W-1:0] tp_evt_part;
  wire tp_evt_fill;
  wire [PART_W-1:0] tp_evt_fill_part;
  wire tp_evt_drop;
  wire [PART_W-1:0] tp_evt_drop_part;
  wire tp_evt_move;
  wire [PART_W-1:0] tp_evt_move_part;
  wire [NUM_PARTS*WAY_COUNT_W-1:0] tp_evt_lost;
  wire tp_ecc_valid;
  wire tp_ecc_double;
  wire [SET_W-1:0] tp_ecc_set;
  wire [WAY_W-1:0] tp_ecc_way;
  wire tp_ecc_unfenced;
  wire [ECC_CHECK_W-1:0] tp_ecc_syndrome;
  wire [WAY_W-1:0] tp_ecc_more;
  wire dt_ecc_valid;
  wire dt_ecc_double;
  wire [SET_W-1:0] dt_ecc_set;
  wire [WAY_W-1:0] dt_ecc_way;
  wire [ECC_CHECK_W-1:0] dt_ecc_syndrome;
  wire hm_err_valid;
  wire [TRK_W-1:0] hm_err_trk;
  wire [HART_W-1:0] hm_err_hart;
  wire hm_err_more;
  wire mem_err_valid;
  wire mem_err_write;
  // The byte offset of a reported line address is always zero
  wire [ADDR_W-1:0] mem_err_addr;
  wire mem_pz_evt_valid;
  wire mem_pz_evt_full;
  wire [LINE_W-1:0] mem_pz_evt_line;

  // The data array is never busy to the registers, and an injection request that finds the
  // data side still armed is dropped, which the specification leaves open
  wire dt_busy;
  wire dt_inject_ready;

  // Injection fields for each structure
  wire [INJ_SEL_W-1:0] rg_inj_bit0;
  wire [INJ_SEL_W-1:0] rg_inj_bit1;
  wire [INJ_SEL_W-1:0] rg_inj_bit2;
  wire rg_inj_three;
  wire [INJ_BIT_W-1:0] tp_inject_bit_a;
  wire [INJ_BIT_W-1:0] tp_inject_bit_b;

  // Poisoned lines dropped by a Stash or MakeInvalid
  wire [STM_W-1:0] tp_start_mode;
  wire [REQ_OP_W-1:0] tp_start_op;
  wire tp_pz_kill;

  assign rg_inj_bit0  = inj_req_i[IJF_BIT0_LSB+:INJ_SEL_W];
  assign rg_inj_bit1  = inj_req_i[IJF_TWO_LSB] ? inj_req_i[IJF_BIT1_LSB+:INJ_SEL_W] : rg_inj_bit0;
  assign rg_inj_bit2  = inj_req_i[IJF_BIT2_LSB+:INJ_SEL_W];
  assign rg_inj_three = inj_req_i[IJF_THREE_LSB];

  // Flip BIT2 in the directory in place of a position that flips nothing or repeats BIT0. The
  // directory takes two positions, and three distinct flips in one way entry are beyond SECDED.
  generate
    if (ECC_EN != 0) begin : g_inject
      // Directory positions past the way entry flip nothing, so a large one maps to the top index
      localparam [INJ_SEL_W-1:0] INJ_DIR_LIMIT = (1 << INJ_BIT_W) - 1;
      localparam [INJ_SEL_W-1:0] INJ_DIR_ENTRY = WAY_STORE_W[INJ_SEL_W-1:0];

      wire [INJ_SEL_W-1:0] tp_inject_pos_a;
      wire [INJ_SEL_W-1:0] tp_inject_pos_b;

      assign tp_inject_pos_a = (rg_inj_three && (rg_inj_bit0 >= INJ_DIR_ENTRY)) ? rg_inj_bit2 :
          rg_inj_bit0;
      assign tp_inject_pos_b = (rg_inj_three && ((rg_inj_bit1 >= INJ_DIR_ENTRY) ||
          (rg_inj_bit1 == rg_inj_bit0))) ? rg_inj_bit2 : rg_inj_bit1;
      assign tp_inject_bit_a = (tp_inject_pos_a > INJ_DIR_LIMIT) ? INJ_DIR_LIMIT[INJ_BIT_W-1:0] :
          tp_inject_pos_a[INJ_BIT_W-1:0];
      assign tp_inject_bit_b = (tp_inject_pos_b > INJ_DIR_LIMIT) ? INJ_DIR_LIMIT[INJ_BIT_W-1:0] :
          tp_inject_pos_b[INJ_BIT_W-1:0];
    end else begin : g_no_inject
      // Without ECC nothing is injected, so the positions go unread
      wire inject_unused;
      assign inject_unused   = ^{rg_inj_bit0, rg_inj_bit1, rg_inj_bit2, rg_inj_three};
      assign tp_inject_bit_a = {INJ_BIT_W{1'b0}};
      assign tp_inject_bit_b = {INJ_BIT_W{1'b0}};
    end
  endgenerate

  assign tp_start_mode = tp_start[STF_MODE_LSB+:STM_W];
  assign tp_start_op = tp_start[STF_OP_LSB+:REQ_OP_W];
  assign tp_pz_kill = tp_start_valid && !tp_start[STF_ERR_LSB] &&
      ((tp_start_mode == STM_ACTIVE) || (tp_start_mode == STM_DONE)) &&
      ((tp_start_op == REQ_MAKE_INVALID) || ((STASH_EN != 0) && (tp_start_op == REQ_STASH)));

  // Register the quota at the slice boundary
  // The quota reaches the slices from the register block, so it is registered here and a
  // write takes effect in the tracker allocation one cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_quota_q <= {NUM_PARTS{NUM_TRK[TRK_W-1:0]}};
    end else begin
      cfg_quota_q <= cfg_quota_i;
    end
  end

  // Mesh endpoint
  apl_ingress #(
      .STASH_EN(STASH_EN),
      .QUOTA_EN(QUOTA_EN),
      .AMO_EN  (AMO_EN)
  ) u_ingress (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid_i        (req_valid_i),
      .req_flit_i         (req_flit_i),
      .req_crd_o          (req_crd_o),
      .rspi_valid_i       (rspi_valid_i),
      .rspi_flit_i        (rspi_flit_i),
      .rspi_crd_o         (rspi_crd_o),
      .dati_valid_i       (dati_valid_i),
      .dati_flit_i        (dati_flit_i),
      .dati_crd_o         (dati_crd_o),
      .snp_valid_o        (snp_valid_o),
      .snp_flit_o         (snp_flit_o),
      .snp_crd_i          (snp_crd_i),
      .rspo_valid_o       (rspo_valid_o),
      .rspo_flit_o        (rspo_flit_o),
      .rspo_crd_i         (rspo_crd_i),
      .dato_valid_o       (dato_valid_o),
      .dato_flit_o        (dato_flit_o),
      .dato_crd_i         (dato_crd_i),
      .link_up_o          (link_up_o),
      .mt_init_done_i     (mt_init_done),
      .cfg_hart_part_i    (cfg_hart_part_i),
      .ig_req_valid_o     (ig_req_valid),
      .tp_req_ready_i     (tp_req_ready),
      .ig_req_o           (ig_req),
      .trk_free_i         (trk_free),
      .trk_free_any_i     (trk_free_any),
      .trk_free_id_i      (trk_free_id),
      .evt_free_i         (evt_free),
      .evt_free_id_i      (evt_free_id),
      .trk_part_full_i    (trk_part_full),
      .trk_hart_owed_i    (trk_hart_owed),
      .ig_take_o          (ig_take),
      .ig_take_granted_o  (ig_take_granted),
      .ig_take_part_o     (ig_take_part),
      .ig_take_hart_o     (ig_take_hart),
      .ig_take_line_o     (ig_take_line),
      .ig_evt_take_o      (ig_evt_take),
      .ig_refuse_o        (ig_refuse),
      .ig_refuse_hart_o   (ig_refuse_hart),
      .ig_refuse_part_o   (ig_refuse_part),
      .ig_amo_attr_valid_o(ig_amo_attr_valid),
      .ig_amo_attr_trk_o  (ig_amo_attr_trk),
      .ig_amo_attr_o      (ig_amo_attr),
      .ig_rsp_valid_o     (ig_rsp_valid),
      .ig_rsp_o           (ig_rsp),
      .ig_dat_valid_o     (ig_dat_valid),
      .dt_dat_ready_i     (dt_dat_ready),
      .ig_dat_o           (ig_dat),
      .ig_dat_elig_o      (ig_dat_elig),
      .hm_snp_exp_i       (hm_snp_exp),
      .dt_pull_sent_i     (dt_pull_sent),
      .dt_pull_wait_i     (dt_pull_wait),
      .dt_pull_hart_i     (dt_pull_hart),
      .hm_snp_valid_i     (hm_snp_valid),
      .ig_snp_ready_o     (ig_snp_ready),
      .hm_snp_flit_i      (hm_snp_flit),
      .trk_rspo_valid_i   (trk_rspo_valid),
      .ig_rspo_ready_o    (ig_rspo_ready),
      .trk_rspo_flit_i    (trk_rspo_flit),
      .dt_dato_valid_i    (dt_dato_valid),
      .ig_dato_ready_o    (ig_dato_ready),
      .dt_dato_flit_i     (dt_dato_flit)
  );

  // Tag pipeline
  apl_tagpipe #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .SLICE_ID  (SLICE_ID),
      .ECC_EN    (ECC_EN),
      .AMO_EN    (AMO_EN)
  ) u_tagpipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_op_valid_i        (trk_op_valid),
      .tp_trk_op_ready_o     (tp_trk_op_ready),
      .trk_op_i              (trk_op),
      .ig_req_valid_i        (ig_req_valid),
      .tp_req_ready_o        (tp_req_ready),
      .ig_req_i              (ig_req),
      .mt_op_valid_i         (mt_op_valid),
      .tp_mt_op_ready_o      (tp_mt_op_ready),
      .mt_op_i               (mt_op),
      .tp_cam_valid_s1_o     (tp_cam_valid_s1),
      .tp_cam_line_s1_o      (tp_cam_line_s1),
      .tp_cam_trk_s1_o       (tp_cam_trk_s1),
      .tp_cam_replay_s1_o    (tp_cam_replay_s1),
      .trk_cam_hit_s2_i      (trk_cam_hit_s2),
      .trk_cam_tail_s2_i     (trk_cam_tail_s2),
      .trk_cam_busy_s2_i     (trk_cam_busy_s2),
      .tp_wbb_look_valid_s1_o(tp_wbb_look_valid_s1),
      .tp_wbb_look_line_s1_o (tp_wbb_look_line_s1),
      .mem_wbb_look_hit_s2_i (mem_wbb_look_hit_s2),
      .mem_wbb_free_i        (mem_wbb_free),
      .mem_wbb_free2_i       (mem_wbb_free2),
      .mem_wbb_free_id_i     (mem_wbb_free_id),
      .tp_wbb_claim_o        (tp_wbb_claim),
      .tp_wbb_claim_line_o   (tp_wbb_claim_line),
      .tp_start_valid_o      (tp_start_valid),
      .tp_start_o            (tp_start),
      .tp_init_ack_o         (tp_init_ack),
      .tp_walk_valid_o       (tp_walk_valid),
      .tp_walk_ways_o        (tp_walk_ways),
      .tp_walk_dirty_o       (tp_walk_dirty),
      .tp_walk_tags_o        (tp_walk_tags),
      .tp_walk_parts_o       (tp_walk_parts),
      .tp_evt_valid_o        (tp_evt_valid),
      .tp_evt_hit_o          (tp_evt_hit),
      .tp_evt_part_o         (tp_evt_part),
      .tp_evt_fill_o         (tp_evt_fill),
      .tp_evt_fill_part_o    (tp_evt_fill_part),
      .tp_evt_drop_o         (tp_evt_drop),
      .tp_evt_drop_part_o    (tp_evt_drop_part),
      .tp_evt_move_o         (tp_evt_move),
      .tp_evt_move_part_o    (tp_evt_move_part),
      .tp_evt_lost_o         (tp_evt_lost),
      .tp_ecc_valid_o        (tp_ecc_valid),
      .tp_ecc_double_o       (tp_ecc_double),
      .tp_ecc_set_o          (tp_ecc_set),
      .tp_ecc_way_o          (tp_ecc_way),
      .tp_ecc_unfenced_o     (tp_ecc_unfenced),
      .tp_ecc_syndrome_o     (tp_ecc_syndrome),
      .tp_ecc_more_o         (tp_ecc_more),
      .tp_fence_valid_o      (fence_valid_o),
      .tp_fence_set_o        (fence_set_o),
      .tp_fence_way_o        (fence_way_o),
      .tp_fence_clear_i      (fence_clear_i),
      .tp_fence_clear_index_i(fence_clear_index_i),
      .tp_inject_i           (inj_dir_i),
      .tp_inject_ways_i      (inj_req_i[IJF_WAYS_LSB+:NUM_WAYS]),
      .tp_inject_bit_a_i     (tp_inject_bit_a),
      .tp_inject_bit_b_i     (tp_inject_bit_b)
  );

  // Home snoop fan-out and response collection
  apl_home u_home (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_snp_valid_i   (trk_snp_valid),
      .hm_trk_snp_ready_o(hm_trk_snp_ready),
      .trk_snp_i         (trk_snp),
      .ev_snp_valid_i    (ev_snp_valid),
      .hm_ev_snp_ready_o (hm_ev_snp_ready),
      .ev_snp_i          (ev_snp),
      .st_snp_valid_i    (st_snp_valid),
      .hm_st_snp_ready_o (hm_st_snp_ready),
      .st_snp_i          (st_snp),
      .st_xdone_valid_i  (st_xdone_valid),
      .hm_xdone_ready_o  (hm_xdone_ready),
      .st_xdone_i        (st_xdone),
      .hm_snp_valid_o    (hm_snp_valid),
      .ig_snp_ready_i    (ig_snp_ready),
      .hm_snp_flit_o     (hm_snp_flit),
      .ig_rsp_valid_i    (ig_rsp_valid),
      .ig_rsp_i          (ig_rsp),
      .dt_drsp_valid_i   (dt_drsp_valid),
      .dt_drsp_i         (dt_drsp),
      .hm_sdone_valid_o  (hm_sdone_valid),
      .hm_sdone_o        (hm_sdone),
      .hm_err_valid_o    (hm_err_valid),
      .hm_err_trk_o      (hm_err_trk),
      .hm_err_hart_o     (hm_err_hart),
      .hm_err_more_o     (hm_err_more),
      .hm_snp_exp_o      (hm_snp_exp)
  );

  // Trackers
  apl_trk #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .QUOTA_EN  (QUOTA_EN),
      .AMO_EN    (AMO_EN)
  ) u_trk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_quota_i         (cfg_quota_q),
      .trk_free_o          (trk_free),
      .trk_free_any_o      (trk_free_any),
      .trk_free_id_o       (trk_free_id),
      .evt_free_o          (evt_free),
      .evt_free_id_o       (evt_free_id),
      .trk_part_full_o     (trk_part_full),
      .trk_hart_owed_o     (trk_hart_owed),
      .ig_take_i           (ig_take),
      .ig_take_granted_i   (ig_take_granted),
      .ig_take_part_i      (ig_take_part),
      .ig_take_hart_i      (ig_take_hart),
      .ig_take_line_i      (ig_take_line),
      .ig_evt_take_i       (ig_evt_take),
      .ig_refuse_i         (ig_refuse),
      .ig_refuse_hart_i    (ig_refuse_hart),
      .ig_refuse_part_i    (ig_refuse_part),
      .mt_rsv_req_i        (mt_rsv_req),
      .mt_rsv_part_i       (mt_rsv_part),
      .trk_mt_take_o       (trk_mt_take),
      .trk_mt_done_o       (trk_mt_done),
      .tp_cam_valid_s1_i   (tp_cam_valid_s1),
      .tp_cam_line_s1_i    (tp_cam_line_s1),
      .tp_cam_trk_s1_i     (tp_cam_trk_s1),
      .tp_cam_replay_s1_i  (tp_cam_replay_s1),
      .trk_cam_hit_s2_o    (trk_cam_hit_s2),
      .trk_cam_tail_s2_o   (trk_cam_tail_s2),
      .trk_cam_busy_s2_o   (trk_cam_busy_s2),
      .tp_start_valid_i    (tp_start_valid),
      .tp_start_i          (tp_start),
      .trk_op_valid_o      (trk_op_valid),
      .tp_trk_op_ready_i   (tp_trk_op_ready),
      .trk_op_o            (trk_op),
      .trk_rspo_valid_o    (trk_rspo_valid),
      .ig_rspo_ready_i     (ig_rspo_ready),
      .trk_rspo_flit_o     (trk_rspo_flit),
      .ig_rsp_valid_i      (ig_rsp_valid),
      .ig_rsp_i            (ig_rsp),
      .trk_snp_valid_o     (trk_snp_valid),
      .hm_trk_snp_ready_i  (hm_trk_snp_ready),
      .trk_snp_o           (trk_snp),
      .hm_sdone_valid_i    (hm_sdone_valid),
      .hm_sdone_i          (hm_sdone),
      .trk_djob_valid_o    (trk_djob_valid),
      .dt_trk_djob_ready_i (dt_trk_djob_ready),
      .trk_djob_o          (trk_djob),
      .dt_ddone_valid_i    (dt_ddone_valid),
      .dt_ddone_i          (dt_ddone),
      .trk_mjob_valid_o    (trk_mjob_valid),
      .mem_trk_mjob_ready_i(mem_trk_mjob_ready),
      .mem_rd_ready_i      (mem_rd_ready),
      .trk_mjob_o          (trk_mjob),
      .mem_mdone_valid_i   (mem_mdone_valid),
      .mem_mdone_i         (mem_mdone),
      .ev_edone_valid_i    (ev_edone_valid),
      .ev_edone_i          (ev_edone),
      .mem_wbb_freed_i     (mem_wbb_freed),
      .mem_wfail_valid_i   (mem_wfail_valid),
      .mem_wfail_line_i    (mem_wfail_line),
      .mem_ret_valid_i     (mem_ret_valid),
      .mem_ret_line_i      (mem_ret_line),
      .mem_ret_err_i       (mem_ret_err)
  );

  // Data array
  apl_data #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .ECC_EN    (ECC_EN),
      .AMO_EN    (AMO_EN)
  ) u_data (
      .clk                (clk),
      .rst_n              (rst_n),
      .tp_start_valid_i   (tp_start_valid),
      .tp_start_i         (tp_start),
      .ig_amo_attr_valid_i(ig_amo_attr_valid),
      .ig_amo_attr_trk_i  (ig_amo_attr_trk),
      .ig_amo_attr_i      (ig_amo_attr),
      .trk_djob_valid_i   (trk_djob_valid),
      .dt_trk_djob_ready_o(dt_trk_djob_ready),
      .trk_djob_i         (trk_djob),
      .ev_djob_valid_i    (ev_djob_valid),
      .dt_ev_djob_ready_o (dt_ev_djob_ready),
      .ev_djob_i          (ev_djob),
      .dt_ddone_valid_o   (dt_ddone_valid),
      .dt_ddone_o         (dt_ddone),
      .dt_drsp_valid_o    (dt_drsp_valid),
      .dt_drsp_o          (dt_drsp),
      .hm_snp_exp_i       (hm_snp_exp),
      .rspo_valid_i       (rspo_valid_o),
      .rspo_op_i          (rspo_flit_o[RSPOF_OP_LSB+:RSPO_OP_W]),
      .rspo_trk_i         (rspo_flit_o[RSPOF_TRK_LSB+:TRK_W]),
      .ig_dat_valid_i     (ig_dat_valid),
      .dt_dat_ready_o     (dt_dat_ready),
      .ig_dat_i           (ig_dat),
      .ig_dat_elig_i      (ig_dat_elig),
      .dt_pull_sent_o     (dt_pull_sent),
      .dt_pull_wait_o     (dt_pull_wait),
      .dt_pull_hart_o     (dt_pull_hart),
      .mem_fill_valid_i   (mem_fill_valid),
      .dt_fill_ready_o    (dt_fill_ready),
      .mem_fill_i         (mem_fill),
      .dt_wbb_valid_o     (dt_wbb_valid),
      .dt_wbb_o           (dt_wbb),
      .dt_dato_valid_o    (dt_dato_valid),
      .ig_dato_ready_i    (ig_dato_ready),
      .dt_dato_flit_o     (dt_dato_flit),
      .dt_busy_o          (dt_busy),
      .dt_ecc_valid_o     (dt_ecc_valid),
      .dt_ecc_double_o    (dt_ecc_double),
      .dt_ecc_set_o       (dt_ecc_set),
      .dt_ecc_way_o       (dt_ecc_way),
      .dt_ecc_syndrome_o  (dt_ecc_syndrome),
      .rg_inject_valid_i  (inj_data_i),
      .dt_inject_ready_o  (dt_inject_ready),
      .rg_inject_pos0_i   (inj_req_i[IJF_BIT0_LSB+:INJ_POS_W]),
      .rg_inject_pos1_i   (inj_req_i[IJF_BIT1_LSB+:INJ_POS_W]),
      .rg_inject_two_i    (inj_req_i[IJF_TWO_LSB]),
      .rg_inject_pos2_i   (inj_req_i[IJF_BIT2_LSB+:INJ_POS_W]),
      .rg_inject_three_i  (inj_req_i[IJF_THREE_LSB])
  );

  // Memory port
  apl_mem #(
      .ECC_EN(ECC_EN)
  ) u_mem (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_mjob_valid_i      (trk_mjob_valid),
      .mem_trk_mjob_ready_o  (mem_trk_mjob_ready),
      .mem_rd_ready_o        (mem_rd_ready),
      .trk_mjob_i            (trk_mjob),
      .ev_mjob_valid_i       (ev_mjob_valid),
      .mem_ev_mjob_ready_o   (mem_ev_mjob_ready),
      .ev_mjob_i             (ev_mjob),
      .mem_mdone_valid_o     (mem_mdone_valid),
      .mem_mdone_o           (mem_mdone),
      .tp_wbb_look_valid_s1_i(tp_wbb_look_valid_s1),
      .tp_wbb_look_line_s1_i (tp_wbb_look_line_s1),
      .mem_wbb_look_hit_s2_o (mem_wbb_look_hit_s2),
      .mem_wbb_free_o        (mem_wbb_free),
      .mem_wbb_free2_o       (mem_wbb_free2),
      .mem_wbb_free_id_o     (mem_wbb_free_id),
      .tp_wbb_claim_i        (tp_wbb_claim),
      .tp_wbb_claim_line_i   (tp_wbb_claim_line),
      .mem_wbb_freed_o       (mem_wbb_freed),
      .dt_wbb_valid_i        (dt_wbb_valid),
      .dt_wbb_i              (dt_wbb),
      .mem_fill_valid_o      (mem_fill_valid),
      .dt_fill_ready_i       (dt_fill_ready),
      .mem_fill_o            (mem_fill),
      .mem_err_valid_o       (mem_err_valid),
      .mem_err_write_o       (mem_err_write),
      .mem_err_addr_o        (mem_err_addr),
      .mem_wfail_valid_o     (mem_wfail_valid),
      .mem_wfail_line_o      (mem_wfail_line),
      .mem_ret_valid_o       (mem_ret_valid),
      .mem_ret_line_o        (mem_ret_line),
      .mem_ret_err_o         (mem_ret_err),
      .mem_pz_evt_valid_o    (mem_pz_evt_valid),
      .mem_pz_evt_full_o     (mem_pz_evt_full),
      .mem_pz_evt_line_o     (mem_pz_evt_line),
      .tp_pz_kill_i          (tp_pz_kill),
      .tp_pz_kill_line_i     (tp_start[STF_LINE_LSB+:LINE_W]),
      .rg_pz_clear_i         (poison_clear_i),
      .rg_pz_clear_index_i   (poison_clear_index_i),
      .mem_pz_valid_o        (poison_valid_o),
      .mem_pz_line_o         (poison_line_o),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_arid            (m_axi_arid),
      .m_axi_araddr          (m_axi_araddr),
      .m_axi_arlen           (m_axi_arlen),
      .m_axi_arsize          (m_axi_arsize),
      .m_axi_arburst         (m_axi_arburst),
      .m_axi_arvalid         (m_axi_arvalid),
      .m_axi_arready         (m_axi_arready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready)
  );

  // Stash offers
  generate
    if (STASH_EN != 0) begin : g_stash
      apl_stash u_stash (
          .clk              (clk),
          .rst_n            (rst_n),
          .tp_start_valid_i (tp_start_valid),
          .tp_start_i       (tp_start),
          .rspo_valid_i     (rspo_valid_o),
          .rspo_flit_i      (rspo_flit_o),
          .ig_rsp_valid_i   (ig_rsp_valid),
          .ig_rsp_i         (ig_rsp),
          .st_snp_valid_o   (st_snp_valid),
          .hm_st_snp_ready_i(hm_st_snp_ready),
          .st_snp_o         (st_snp),
          .st_xdone_valid_o (st_xdone_valid),
          .hm_xdone_ready_i (hm_xdone_ready),
          .st_xdone_o       (st_xdone)
      );
    end else begin : g_no_stash
      assign st_snp_valid = 1'b0;
      assign st_snp = {SJOB_W{1'b0}};
      assign st_xdone_valid = 1'b0;
      assign st_xdone = {XDONE_W{1'b0}};
    end
  endgenerate

  // Victim eviction
  apl_evict u_evict (
      .clk                (clk),
      .rst_n              (rst_n),
      .tp_start_valid_i   (tp_start_valid),
      .tp_start_i         (tp_start),
      .ev_snp_valid_o     (ev_snp_valid),
      .hm_ev_snp_ready_i  (hm_ev_snp_ready),
      .ev_snp_o           (ev_snp),
      .hm_sdone_valid_i   (hm_sdone_valid),
      .hm_sdone_i         (hm_sdone),
      .ev_djob_valid_o    (ev_djob_valid),
      .dt_ev_djob_ready_i (dt_ev_djob_ready),
      .ev_djob_o          (ev_djob),
      .dt_ddone_valid_i   (dt_ddone_valid),
      .dt_ddone_i         (dt_ddone),
      .ev_mjob_valid_o    (ev_mjob_valid),
      .mem_ev_mjob_ready_i(mem_ev_mjob_ready),
      .ev_mjob_o          (ev_mjob),
      .ev_edone_valid_o   (ev_edone_valid),
      .ev_edone_o         (ev_edone)
  );

  // Directory initialization and maintenance walks
  apl_maint #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .SLICE_ID  (SLICE_ID)
  ) u_maint (
      .clk               (clk),
      .rst_n             (rst_n),
      .mt_op_valid_o     (mt_op_valid),
      .tp_mt_op_ready_i  (tp_mt_op_ready),
      .mt_op_o           (mt_op),
      .tp_init_ack_i     (tp_init_ack),
      .mt_init_done_o    (mt_init_done),
      .mt_flush_start_i  (flush_start_i),
      .mt_flush_flush_i  (flush_flush_i),
      .mt_flush_by_part_i(flush_by_part_i),
      .mt_flush_part_i   (flush_part_i),
      .mt_flush_ways_i   (flush_ways_i),
      .mt_flush_busy_o   (flush_busy_o),
      .mt_flush_done_o   (flush_done_o),
      .tp_walk_valid_i   (tp_walk_valid),
      .tp_walk_ways_i    (tp_walk_ways),
      .tp_walk_dirty_i   (tp_walk_dirty),
      .tp_walk_tags_i    (tp_walk_tags),
      .tp_walk_parts_i   (tp_walk_parts),
      .mt_rsv_req_o      (mt_rsv_req),
      .mt_rsv_part_o     (mt_rsv_part),
      .trk_mt_take_i     (trk_mt_take),
      .trk_free_id_i     (trk_free_id),
      .trk_mt_done_i     (trk_mt_done)
  );

  // Error and counter reports
  apl_regs_report #(
      .SETS(SETS)
  ) u_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .tp_ecc_valid_i    (tp_ecc_valid),
      .tp_ecc_double_i   (tp_ecc_double),
      .tp_ecc_set_i      (tp_ecc_set),
      .tp_ecc_way_i      (tp_ecc_way),
      .tp_ecc_unfenced_i (tp_ecc_unfenced),
      .tp_ecc_syndrome_i (tp_ecc_syndrome),
      .tp_ecc_more_i     (tp_ecc_more),
      .dt_ecc_valid_i    (dt_ecc_valid),
      .dt_ecc_double_i   (dt_ecc_double),
      .dt_ecc_set_i      (dt_ecc_set),
      .dt_ecc_way_i      (dt_ecc_way),
      .dt_ecc_syndrome_i (dt_ecc_syndrome),
      .dt_wbb_valid_i    (dt_wbb_valid),
      .dt_wbb_poison_i   (dt_wbb[WBF_POISON_LSB]),
      .mem_pz_evt_valid_i(mem_pz_evt_valid),
      .mem_pz_evt_full_i (mem_pz_evt_full),
      .mem_pz_evt_line_i (mem_pz_evt_line),
      .mem_err_valid_i   (mem_err_valid),
      .mem_err_write_i   (mem_err_write),
      .mem_err_line_i    (mem_err_addr[ADDR_W-1:LINE_OFFSET_W]),
      .hm_err_valid_i    (hm_err_valid),
      .hm_err_trk_i      (hm_err_trk),
      .hm_err_hart_i     (hm_err_hart),
      .hm_err_more_i     (hm_err_more),
      .tp_evt_valid_i    (tp_evt_valid),
      .tp_evt_hit_i      (tp_evt_hit),
      .tp_evt_part_i     (tp_evt_part),
      .tp_evt_fill_i     (tp_evt_fill),
      .tp_evt_fill_part_i(tp_evt_fill_part),
      .tp_evt_drop_i     (tp_evt_drop),
      .tp_evt_drop_part_i(tp_evt_drop_part),
      .tp_evt_move_i     (tp_evt_move),
      .tp_evt_move_part_i(tp_evt_move_part),
      .tp_evt_lost_i     (tp_evt_lost),
      .rp_err_valid_o    (err_valid_o),
      .rp_err_o          (err_o),
      .rp_cnt_evt_o      (cnt_evt_o)
  );

endmodule
