// Slice memory port

module apl_mem #(
    parameter integer ECC_EN = 1
) (
    clk,
    rst_n,
    trk_mjob_valid_i,
    mem_trk_mjob_ready_o,
    mem_rd_ready_o,
    trk_mjob_i,
    ev_mjob_valid_i,
    mem_ev_mjob_ready_o,
    ev_mjob_i,
    mem_mdone_valid_o,
    mem_mdone_o,
    tp_wbb_look_valid_s1_i,
    tp_wbb_look_line_s1_i,
    mem_wbb_look_hit_s2_o,
    mem_wbb_free_o,
    mem_wbb_free2_o,
    mem_wbb_free_id_o,
    tp_wbb_claim_i,
    tp_wbb_claim_line_i,
    mem_wbb_freed_o,
    dt_wbb_valid_i,
    dt_wbb_i,
    mem_fill_valid_o,
    dt_fill_ready_i,
    mem_fill_o,
    mem_err_valid_o,
    mem_err_write_o,
    mem_err_addr_o,
    mem_wfail_valid_o,
    mem_wfail_line_o,
    mem_ret_valid_o,
    mem_ret_line_o,
    mem_ret_err_o,
    mem_pz_evt_valid_o,
    mem_pz_evt_full_o,
    mem_pz_evt_line_o,
    tp_pz_kill_i,
    tp_pz_kill_line_i,
    rg_pz_clear_i,
    rg_pz_clear_index_i,
    mem_pz_valid_o,
    mem_pz_line_o,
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

  localparam integer PWT_W = $clog2(NUM_PWT);
  localparam integer WRITTEN_W = NUM_WBB * BEATS_PER_LINE;
  localparam integer POISON_W = $clog2(NUM_POISON);
  localparam integer RID_SPACE = 1 << AXI_RID_W;

  // Cancel sources
  localparam integer CANCEL_SRCS = 2;
  localparam integer CANCEL_EV = 0;
  localparam integer CANCEL_TRK = 1;

  input wire clk;
  input wire rst_n;

  // Memory jobs and completions
  input wire trk_mjob_valid_i;
  output wire mem_trk_mjob_ready_o;
  output wire mem_rd_ready_o;
  input wire [MJOB_W-1:0] trk_mjob_i;
  input wire ev_mjob_valid_i;
  output wire mem_ev_mjob_ready_o;
  input wire [MJOB_W-1:0] ev_mjob_i;
  output wire mem_mdone_valid_o;
  output wire [MDONE_W-1:0] mem_mdone_o;

  // Writeback buffer lookup and claim
  input wire tp_wbb_look_valid_s1_i;
  input wire [LINE_W-1:0] tp_wbb_look_line_s1_i;
  output wire mem_wbb_look_hit_s2_o;
  output wire mem_wbb_free_o;
  output wire mem_wbb_free2_o;
  output wire [WBB_W-1:0] mem_wbb_free_id_o;
  input wire tp_wbb_claim_i;
  input wire [LINE_W-1:0] tp_wbb_claim_line_i;
  output wire mem_wbb_freed_o;

  // Writeback buffer data from the data array
  input wire dt_wbb_valid_i;
  input wire [WBW_W-1:0] dt_wbb_i;

  // Fill stream to the data array
  output wire mem_fill_valid_o;
  input wire dt_fill_ready_i;
  output wire [FILL_W-1:0] mem_fill_o;

  // Error events
  output wire mem_err_valid_o;
  output wire mem_err_write_o;
  output wire [ADDR_W-1:0] mem_err_addr_o;

  // Failed write retirements, for the trackers
  output wire mem_wfail_valid_o;
  output wire [LINE_W-1:0] mem_wfail_line_o;

  // Write retirements, for trackers that wait for a write of their line
  output wire mem_ret_valid_o;
  output wire [LINE_W-1:0] mem_ret_line_o;
  output wire mem_ret_err_o;

  // Poisoned lines
  output wire mem_pz_evt_valid_o;
  output wire mem_pz_evt_full_o;
  output wire [LINE_W-1:0] mem_pz_evt_line_o;
  input wire tp_pz_kill_i;
  input wire [LINE_W-1:0] tp_pz_kill_line_i;
  input wire rg_pz_clear_i;
  input wire [POISON_W-1:0] rg_pz_clear_index_i;
  output wire [NUM_POISON-1:0] mem_pz_valid_o;
  output wire [NUM_POISON*LINE_W-1:0] mem_pz_line_o;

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

  // Ports open from the first cycle after reset
  reg mem_en_q;

  // Lookup stage
  reg mem_look_valid_s2_q;
  reg [NUM_WBB-1:0] mem_look_wbb_eq_s2_q;
  reg [NUM_PWT-1:0] mem_look_pwt_eq_s2_q;

  // Error reports waiting for the output
  reg mem_berr_hold_q;
  reg [LINE_W-1:0] mem_berr_line_q;
  reg mem_rerr_hold_q;
  reg [LINE_W-1:0] mem_rerr_line_q;
  reg mem_err_last_write_q;
  reg mem_err_valid_q;
  reg mem_err_write_q;
  reg [LINE_W-1:0] mem_err_line_q;
  reg mem_wfail_valid_q;

  wire [PWT_W-1:0] mem_pwt_free_id;
  wire mem_pwt_free;
  wire mem_pwt_free2;
  wire [NUM_PWT-1:0] mem_pwt_valid;
  wire [NUM_PWT-1:0] mem_pwt_retire;
  wire [NUM_PWT-1:0] mem_pwt_replied;
  wire [NUM_PWT-1:0] mem_pwt_fail;
  wire [NUM_PWT-1:0] mem_pwt_look_eq;
  wire [NUM_PWT-1:0] mem_pwt_job_eq;
  wire [NUM_PWT-1:0] mem_pwt_claim_eq;
  wire mem_issue;
  wire [PWT_W-1:0] mem_issue_pwt;
  wire [WBB_W-1:0] mem_issue_wbb;
  wire mem_trk_wait_job;
  wire mem_trk_cancel_job;
  wire mem_ev_cancel_job;
  wire mem_rd_ready;
  wire [CANCEL_SRCS-1:0] mem_cancel_offer;
  wire [CANCEL_SRCS-1:0] mem_cancel_grant;
  wire [WBB_W-1:0] mem_cancel_req_wbb;
  wire mem_cancel_req;
  wire mem_cancel;
  wire [PWT_W-1:0] mem_cancel_pwt;
  wire mem_berr_valid;
  wire [LINE_W-1:0] mem_berr_line;
  wire mem_rerr_valid;
  wire [LINE_W-1:0] mem_rerr_line;
  wire mem_wr;
  wire [WRITTEN_W-1:0] mem_written;
  wire [NUM_WBB-1:0] mem_poison;
  wire mem_wdone;
  wire [WBB_W-1:0] mem_wdone_wbb;
  wire mem_pin_valid;
  wire mem_pin_ready;
  wire [WBB_W-1:0] mem_pin_wbb;
  wire [TRK_W-1:0] mem_pin_trk;
  wire mem_unpin;
  wire [WBB_W-1:0] mem_unpin_wbb;
  wire [NUM_WBB-1:0] mem_fwd;
  wire [NUM_WBB-1:0] mem_offer;
  wire mem_claim;
  wire [NUM_WBB-1:0] mem_fwd_look;
  wire [NUM_WBB-1:0] mem_wbb_look_eq;
  wire [NUM_WBB-1:0] mem_wbb_job_eq;
  wire [LINE_W-1:0] mem_job_line;
  wire mem_fbeat_valid;
  wire mem_fbeat_ready;
  wire [FILL_W-1:0] mem_fbeat;
  wire mem_berr_take;
  wire mem_err_pick_write;
  wire mem_err_pick_read;

  // Poisoned-line table and reads of its lines
  reg mem_pz_evt_valid_q;
  reg mem_pz_evt_full_q;
  reg [LINE_W-1:0] mem_pz_evt_line_q;
  reg [RID_SPACE-1:0] mem_rd_poison_q;
  wire [LINE_W-1:0] mem_wr_line;
  wire mem_wr_new_poison;
  reg mem_pz_ins_q;
  reg [LINE_W-1:0] mem_pz_ins_line_q;
  wire mem_pz_ins;
  wire mem_pz_full;
  wire mem_pz_okay;
  wire [LINE_W-1:0] mem_pz_okay_line;
  wire [LINE_W-1:0] mem_pz_clear_line;
  wire mem_pz_look_hit;
  wire [LINE_W-1:0] mem_fwd_line;
  wire mem_pz_fwd_hit;
  wire mem_rd_job_take;
  wire mem_ar_take;
  wire [FILL_W-1:0] mem_rd_fill;
  wire mem_fill_poison;

  // Eviction job fields that a cancel does not use, and the arbiter index that the
  // grant vector repeats
  wire [TRK_W+LINE_W-1:0] mem_ev_unused;
  wire mem_cancel_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_en_q <= 1'b0;
    end else begin
      mem_en_q <= 1'b1;
    end
  end

  // Decode job kinds
  assign mem_trk_wait_job = (trk_mjob_i[MJF_KIND_LSB+:MJK_W] == MJK_READ) ||
      (trk_mjob_i[MJF_KIND_LSB+:MJK_W] == MJK_FLUSH_WAIT);
  assign mem_trk_cancel_job = (trk_mjob_i[MJF_KIND_LSB+:MJK_W] == MJK_CANCEL);
  assign mem_ev_cancel_job = (ev_mjob_i[MJF_KIND_LSB+:MJK_W] == MJK_CANCEL);
  assign mem_ev_unused = {ev_mjob_i[MJF_TRK_LSB+:TRK_W], ev_mjob_i[MJF_LINE_LSB+:LINE_W]};

  // Take one cancel per cycle from either port, round robin, and apply it in the next
  // cycle. A tracker cancel bypasses the read side, so it never waits for a read address place.
  assign mem_cancel_offer[CANCEL_EV] = ev_mjob_valid_i && mem_en_q && mem_ev_cancel_job;
  assign mem_cancel_offer[CANCEL_TRK] = trk_mjob_valid_i && mem_en_q && mem_trk_cancel_job;

  apl_rr_arb #(
      .NUM_REQ(CANCEL_SRCS)
  ) u_cancel_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (mem_cancel_offer),
      .accept_i     (mem_cancel_req),
      .grant_o      (mem_cancel_grant),
      .grant_index_o(mem_cancel_pick),
      .grant_valid_o(mem_cancel_req)
  );

  assign mem_cancel_req_wbb = mem_cancel_grant[CANCEL_TRK] ? trk_mjob_i[MJF_WBB_LSB+:WBB_W] :
      ev_mjob_i[MJF_WBB_LSB+:WBB_W];

  // Jobs of any other kind are taken and dropped, and the bound checker flags them
  assign mem_ev_mjob_ready_o = mem_en_q && (!mem_ev_cancel_job || mem_cancel_grant[CANCEL_EV]);
  assign mem_trk_mjob_ready_o = mem_trk_wait_job ? mem_rd_ready :
      (mem_en_q && (!mem_trk_cancel_job || mem_cancel_grant[CANCEL_TRK]));

  // Give the read side's own ready to the trackers, which offer a read only when it is taken
  assign mem_rd_ready_o = mem_rd_ready;

  assign mem_wr = dt_wbb_valid_i && mem_en_q;

  apl_mem_pwt u_pwt (
      .clk              (clk),
      .rst_n            (rst_n),
      .mem_en_i         (mem_en_q),
      .mem_claim_i      (tp_wbb_claim_i && mem_en_q),
      .mem_claim_line_i (tp_wbb_claim_line_i),
      .mem_claim_wbb_i  (mem_wbb_free_id_o),
      .mem_pwt_free_id_o(mem_pwt_free_id),
      .mem_pwt_free_o   (mem_pwt_free),
      .mem_pwt_free2_o  (mem_pwt_free2),
      .mem_issue_i      (mem_issue),
      .mem_issue_pwt_i  (mem_issue_pwt),
      .mem_issue_wbb_i  (mem_issue_wbb),
      .mem_cancel_i     (mem_cancel),
      .mem_cancel_pwt_i (mem_cancel_pwt),
      .mem_pwt_valid_o  (mem_pwt_valid),
      .mem_pwt_retire_o (mem_pwt_retire),
      .mem_pwt_replied_o(mem_pwt_replied),
      .mem_pwt_fail_o   (mem_pwt_fail),
      .mem_ret_valid_o  (mem_ret_valid_o),
      .mem_ret_line_o   (mem_ret_line_o),
      .mem_ret_err_o    (mem_ret_err_o),
      .mem_keep_i       (mem_pz_ins),
      .mem_keep_line_i  (mem_pz_ins_line_q),
      .mem_okay_valid_o (mem_pz_okay),
      .mem_okay_line_o  (mem_pz_okay_line),
      .mem_look_line_i  (tp_wbb_look_line_s1_i),
      .mem_look_eq_o    (mem_pwt_look_eq),
      .mem_job_line_i   (mem_job_line),
      .mem_job_eq_o     (mem_pwt_job_eq),
      .mem_claim_eq_o   (mem_pwt_claim_eq),
      .mem_berr_valid_o (mem_berr_valid),
      .mem_berr_line_o  (mem_berr_line),
      .mem_berr_ready_i (!mem_berr_hold_q),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

  apl_mem_wbb u_wbb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mem_en_i            (mem_en_q),
      .tp_wbb_claim_i      (tp_wbb_claim_i),
      .tp_wbb_claim_line_i (tp_wbb_claim_line_i),
      .mem_wbb_free_o      (mem_wbb_free_o),
      .mem_wbb_free2_o     (mem_wbb_free2_o),
      .mem_wbb_free_id_o   (mem_wbb_free_id_o),
      .mem_wbb_freed_o     (mem_wbb_freed_o),
      .mem_pwt_free_i      (mem_pwt_free),
      .mem_pwt_free2_i     (mem_pwt_free2),
      .mem_pwt_free_id_i   (mem_pwt_free_id),
      .mem_pwt_valid_i     (mem_pwt_valid),
      .mem_pwt_retire_i    (mem_pwt_retire),
      .mem_pwt_claim_eq_i  (mem_pwt_claim_eq),
      .mem_issue_o         (mem_issue),
      .mem_issue_pwt_o     (mem_issue_pwt),
      .mem_issue_wbb_o     (mem_issue_wbb),
      .mem_cancel_req_i    (mem_cancel_req),
      .mem_cancel_req_wbb_i(mem_cancel_req_wbb),
      .mem_cancel_o        (mem_cancel),
      .mem_cancel_pwt_o    (mem_cancel_pwt),
      .mem_wr_i            (mem_wr),
      .mem_wr_wbb_i        (dt_wbb_i[WBF_WBB_LSB+:WBB_W]),
      .mem_wr_beat_i       (dt_wbb_i[WBF_BEAT_LSB]),
      .mem_wr_poison_i     (dt_wbb_i[WBF_POISON_LSB]),
      .mem_written_o       (mem_written),
      .mem_poison_o        (mem_poison),
      .mem_wr_line_o       (mem_wr_line),
      .mem_wr_new_poison_o (mem_wr_new_poison),
      .mem_unpoison_i      ({rg_pz_clear_i && mem_pz_valid_o[rg_pz_clear_index_i], tp_pz_kill_i}),
      .mem_unpoison_line_i ({mem_pz_clear_line, tp_pz_kill_line_i}),
      .mem_wdone_i         (mem_wdone),
      .mem_wdone_wbb_i     (mem_wdone_wbb),
      .mem_pin_i           (mem_pin_valid && mem_pin_ready),
      .mem_pin_wbb_i       (mem_pin_wbb),
      .mem_unpin_i         (mem_unpin),
      .mem_unpin_wbb_i     (mem_unpin_wbb),
      .mem_fwd_o           (mem_fwd),
      .mem_offer_o         (mem_offer),
      .mem_claim_o         (mem_claim),
      .mem_fwd_look_o      (mem_fwd_look),
      .mem_look_line_i     (tp_wbb_look_line_s1_i),
      .mem_look_eq_o       (mem_wbb_look_eq),
      .mem_job_line_i      (mem_job_line),
      .mem_job_eq_o        (mem_wbb_job_eq),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready)
  );

  apl_mem_wdp u_wdp (
      .clk              (clk),
      .rst_n            (rst_n),
      .mem_wr_i         (mem_wr),
      .mem_wr_wbb_i     (dt_wbb_i[WBF_WBB_LSB+:WBB_W]),
      .mem_wr_beat_i    (dt_wbb_i[WBF_BEAT_LSB]),
      .mem_wr_data_i    (dt_wbb_i[WBF_DATA_LSB+:DATA_W]),
      .mem_written_i    (mem_written),
      .mem_poison_i     (mem_poison),
      .mem_worder_push_i(mem_issue),
      .mem_worder_wbb_i (mem_issue_wbb),
      .mem_fjob_valid_i (mem_pin_valid && mem_pin_ready),
      .mem_fjob_ready_o (mem_pin_ready),
      .mem_fjob_wbb_i   (mem_pin_wbb),
      .mem_fjob_trk_i   (mem_pin_trk),
      .mem_fjob_err_i   (mem_pz_fwd_hit),
      .mem_wdone_o      (mem_wdone),
      .mem_wdone_wbb_o  (mem_wdone_wbb),
      .mem_unpin_o      (mem_unpin),
      .mem_unpin_wbb_o  (mem_unpin_wbb),
      .mem_fbeat_valid_o(mem_fbeat_valid),
      .mem_fbeat_ready_i(mem_fbeat_ready),
      .mem_fbeat_o      (mem_fbeat),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready)
  );

  apl_mem_rd u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mem_en_i            (mem_en_q),
      .trk_mjob_valid_i    (trk_mjob_valid_i && mem_trk_wait_job),
      .mem_trk_mjob_ready_o(mem_rd_ready),
      .trk_mjob_i          (trk_mjob_i),
      .mem_mdone_valid_o   (mem_mdone_valid_o),
      .mem_mdone_o         (mem_mdone_o),
      .mem_job_line_o      (mem_job_line),
      .mem_job_wbb_eq_i    (mem_wbb_job_eq),
      .mem_job_pwt_eq_i    (mem_pwt_job_eq),
      .mem_fwd_i           (mem_fwd),
      .mem_offer_i         (mem_offer),
      .mem_claim_i         (mem_claim),
      .mem_pwt_valid_i     (mem_pwt_valid),
      .mem_pwt_retire_i    (mem_pwt_retire),
      .mem_pwt_replied_i   (mem_pwt_replied),
      .mem_pwt_fail_i      (mem_pwt_fail),
      .mem_pin_valid_o     (mem_pin_valid),
      .mem_pin_wbb_o       (mem_pin_wbb),
      .mem_pin_trk_o       (mem_pin_trk),
      .mem_fwd_line_o      (mem_fwd_line),
      .mem_fbeat_valid_i   (mem_fbeat_valid),
      .mem_fbeat_ready_o   (mem_fbeat_ready),
      .mem_fbeat_i         (mem_fbeat),
      .mem_fill_valid_o    (mem_fill_valid_o),
      .dt_fill_ready_i     (dt_fill_ready_i),
      .mem_fill_o          (mem_rd_fill),
      .mem_rerr_valid_o    (mem_rerr_valid),
      .mem_rerr_line_o     (mem_rerr_line),
      .mem_rerr_ready_i    (!mem_rerr_hold_q),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready)
  );

  // Enter a line when its buffer entry is first poisoned
  // The insert is registered first to keep the entry's line select and the table compare in
  // separate cycles. A read of the line cannot issue before the write's response, so the
  // lookup never misses the cycle of delay.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_pz_ins_q <= 1'b0;
      mem_pz_ins_line_q <= {LINE_W{1'b0}};
    end else begin
      mem_pz_ins_q <= (ECC_EN != 0) && mem_wr && mem_wr_new_poison;
      if (mem_wr) begin
        mem_pz_ins_line_q <= mem_wr_line;
      end
    end
  end

  assign mem_pz_ins = mem_pz_ins_q;

  apl_mem_poison u_poison (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mem_pz_ins_i        (mem_pz_ins),
      .mem_pz_ins_line_i   (mem_pz_ins_line_q),
      .mem_pz_full_o       (mem_pz_full),
      .mem_pz_fail_i       (mem_wfail_valid_q),
      .mem_pz_fail_line_i  (mem_berr_line_q),
      .mem_pz_kill_i       (tp_pz_kill_i && mem_en_q),
      .mem_pz_kill_line_i  (tp_pz_kill_line_i),
      .mem_pz_okay_i       (mem_pz_okay),
      .mem_pz_okay_line_i  (mem_pz_okay_line),
      .mem_pz_clear_i      (rg_pz_clear_i && mem_en_q),
      .mem_pz_clear_index_i(rg_pz_clear_index_i),
      .mem_pz_clear_line_o (mem_pz_clear_line),
      .mem_pz_look_line_i  (m_axi_araddr[ADDR_W-1:LINE_OFFSET_W]),
      .mem_pz_look_hit_o   (mem_pz_look_hit),
      .mem_pz_fwd_line_i   (mem_fwd_line),
      .mem_pz_fwd_hit_o    (mem_pz_fwd_hit),
      .mem_pz_valid_o      (mem_pz_valid_o),
      .mem_pz_line_o       (mem_pz_line_o)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_pz_evt_valid_q <= 1'b0;
      mem_pz_evt_full_q  <= 1'b0;
      mem_pz_evt_line_q  <= {LINE_W{1'b0}};
    end else begin
      mem_pz_evt_valid_q <= mem_pz_ins;
      if (mem_pz_ins) begin
        mem_pz_evt_full_q <= mem_pz_full;
        mem_pz_evt_line_q <= mem_pz_ins_line_q;
      end
    end
  end

  assign mem_pz_evt_valid_o = mem_pz_evt_valid_q;
  assign mem_pz_evt_full_o = mem_pz_evt_full_q;
  assign mem_pz_evt_line_o = mem_pz_evt_line_q;

  // Mark a read from memory of a poisoned line as it issues, and clear the mark when the
  // tracker's next read job arrives. A read filled from the buffer never issues, so its
  // beats carry only the buffer entry's own poison.
  assign mem_rd_job_take = trk_mjob_valid_i && mem_trk_mjob_ready_o &&
      (trk_mjob_i[MJF_KIND_LSB+:MJK_W] == MJK_READ);
  assign mem_ar_take = m_axi_arvalid && m_axi_arready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd_poison_q <= {RID_SPACE{1'b0}};
    end else begin
      if (mem_rd_job_take) begin
        mem_rd_poison_q[trk_mjob_i[MJF_TRK_LSB+:TRK_W]] <= 1'b0;
      end
      if (mem_ar_take) begin
        mem_rd_poison_q[m_axi_arid] <= mem_pz_look_hit;
      end
    end
  end

  assign mem_fill_poison = mem_rd_poison_q[mem_rd_fill[FLF_TRK_LSB+:TRK_W]];
  assign mem_fill_o = {
    mem_rd_fill[FILL_W-1:FLF_ERR_LSB+1],
    mem_rd_fill[FLF_ERR_LSB] || mem_fill_poison,
    mem_rd_fill[FLF_ERR_LSB-1:0]
  };

  // Register the lookup compares, then qualify them with the state at S2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_look_valid_s2_q  <= 1'b0;
      mem_look_wbb_eq_s2_q <= {NUM_WBB{1'b0}};
      mem_look_pwt_eq_s2_q <= {NUM_PWT{1'b0}};
    end else begin
      mem_look_valid_s2_q  <= tp_wbb_look_valid_s1_i && mem_en_q;
      mem_look_wbb_eq_s2_q <= mem_wbb_look_eq;
      mem_look_pwt_eq_s2_q <= mem_pwt_look_eq;
    end
  end

  // Claimed entries always hold a table entry, so the table covers them
  assign mem_wbb_look_hit_s2_o = mem_look_valid_s2_q &&
      ((|(mem_look_wbb_eq_s2_q & mem_fwd_look)) || (|(mem_look_pwt_eq_s2_q & mem_pwt_valid)));

  // Report one error per cycle, alternating when both sides wait
  assign mem_berr_take = mem_berr_valid && !mem_berr_hold_q;
  assign mem_err_pick_write = mem_berr_hold_q && (!mem_rerr_hold_q || !mem_err_last_write_q);
  assign mem_err_pick_read = mem_rerr_hold_q && !mem_err_pick_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_berr_hold_q <= 1'b0;
      mem_rerr_hold_q <= 1'b0;
      mem_err_last_write_q <= 1'b0;
      mem_err_valid_q <= 1'b0;
      mem_err_write_q <= 1'b0;
    end else begin
      mem_berr_hold_q <= (mem_berr_hold_q && !mem_err_pick_write) || mem_berr_take;
      mem_rerr_hold_q <= (mem_rerr_hold_q && !mem_err_pick_read) || mem_rerr_valid;
      mem_err_valid_q <= mem_err_pick_write || mem_err_pick_read;
      if (mem_err_pick_write || mem_err_pick_read) begin
        mem_err_write_q <= mem_err_pick_write;
        mem_err_last_write_q <= mem_err_pick_write;
      end
    end
  end

  always @(posedge clk) begin
    if (mem_berr_take) begin
      mem_berr_line_q <= mem_berr_line;
    end
    if (mem_rerr_valid) begin
      mem_rerr_line_q <= mem_rerr_line;
    end
    if (mem_err_pick_write) begin
      mem_err_line_q <= mem_berr_line_q;
    end else if (mem_err_pick_read) begin
      mem_err_line_q <= mem_rerr_line_q;
    end
  end

  // Report every failed write to the trackers and the poisoned-line table in the cycle after it
  // retires
  // The line register holds through the report cycle, because the next failed write is taken
  // two cycles after this one at the earliest. A read that finds the write retiring at its
  // lookup issues in the report cycle, so the table's lookup also matches the line entering.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_wfail_valid_q <= 1'b0;
    end else begin
      mem_wfail_valid_q <= mem_berr_take;
    end
  end

  assign mem_wfail_valid_o = mem_wfail_valid_q;
  assign mem_wfail_line_o = mem_berr_line_q;

  assign mem_err_valid_o = mem_err_valid_q;
  assign mem_err_write_o = mem_err_write_q;
  assign mem_err_addr_o  = {mem_err_line_q, {LINE_OFFSET_W{1'b0}}};

endmodule
