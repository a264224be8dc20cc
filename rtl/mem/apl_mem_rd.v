// Memory port read side

module apl_mem_rd (
    clk,
    rst_n,
    mem_en_i,
    trk_mjob_valid_i,
    mem_trk_mjob_ready_o,
    trk_mjob_i,
    mem_mdone_valid_o,
    mem_mdone_o,
    mem_job_line_o,
    mem_job_wbb_eq_i,
    mem_job_pwt_eq_i,
    mem_fwd_i,
    mem_offer_i,
    mem_claim_i,
    mem_pwt_valid_i,
    mem_pwt_retire_i,
    mem_pwt_replied_i,
    mem_pwt_fail_i,
    mem_pin_valid_o,
    mem_pin_wbb_o,
    mem_pin_trk_o,
    mem_fwd_line_o,
    mem_fbeat_valid_i,
    mem_fbeat_ready_o,
    mem_fbeat_i,
    mem_fill_valid_o,
    dt_fill_ready_i,
    mem_fill_o,
    mem_rerr_valid_o,
    mem_rerr_line_o,
    mem_rerr_ready_i,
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

  // Read addresses taken ahead of the AR channel. A job is taken only with a place kept for
  // it, so the job stages never stall.
  localparam integer AR_Q_DEPTH = 4;
  localparam integer AR_Q_COUNT_W = $clog2(AR_Q_DEPTH + 1);
  localparam integer CREDIT_W = $clog2(AR_Q_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CREDIT_W-1:0] CREDIT_ALL = AR_Q_DEPTH[CREDIT_W-1:0];

  // Read address queue fields
  localparam integer ARF_TRK_LSB = 0;
  localparam integer ARF_LINE_LSB = ARF_TRK_LSB + TRK_W;
  localparam integer AR_W = ARF_LINE_LSB + LINE_W;

  // Tables indexed by read ID cover every ID value
  localparam integer RID_SPACE = 1 << AXI_RID_W;

  // Read data queue fields
  localparam integer RQF_ID_LSB = 0;
  localparam integer RQF_LAST_LSB = RQF_ID_LSB + AXI_RID_W;
  localparam integer RQF_RESP_LSB = RQF_LAST_LSB + 1;
  localparam integer RQF_DATA_LSB = RQF_RESP_LSB + AXI_RESP_W;
  localparam integer RQ_W = RQF_DATA_LSB + DATA_W;
  localparam integer R_Q_DEPTH = 2;
  localparam integer R_Q_COUNT_W = $clog2(R_Q_DEPTH + 1);
  localparam integer FILL_Q_DEPTH = 2;
  localparam integer FILL_Q_COUNT_W = $clog2(FILL_Q_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire mem_en_i;

  // Jobs from the trackers
  input wire trk_mjob_valid_i;
  output wire mem_trk_mjob_ready_o;
  input wire [MJOB_W-1:0] trk_mjob_i;
  output wire mem_mdone_valid_o;
  output wire [MDONE_W-1:0] mem_mdone_o;

  // Line compares and table state
  output wire [LINE_W-1:0] mem_job_line_o;
  input wire [NUM_WBB-1:0] mem_job_wbb_eq_i;
  input wire [NUM_PWT-1:0] mem_job_pwt_eq_i;
  input wire [NUM_WBB-1:0] mem_fwd_i;
  input wire [NUM_WBB-1:0] mem_offer_i;
  input wire mem_claim_i;
  input wire [NUM_PWT-1:0] mem_pwt_valid_i;
  input wire [NUM_PWT-1:0] mem_pwt_retire_i;
  input wire [NUM_PWT-1:0] mem_pwt_replied_i;
  input wire [NUM_PWT-1:0] mem_pwt_fail_i;

  // Forwarding
  output wire mem_pin_valid_o;
  output wire [WBB_W-1:0] mem_pin_wbb_o;
  output wire [TRK_W-1:0] mem_pin_trk_o;
  output wire [LINE_W-1:0] mem_fwd_line_o;
  input wire mem_fbeat_valid_i;
  output wire mem_fbeat_ready_o;
  input wire [FILL_W-1:0] mem_fbeat_i;

  // Fill stream
  output wire mem_fill_valid_o;
  input wire dt_fill_ready_i;
  output wire [FILL_W-1:0] mem_fill_o;

  // Read error report
  output wire mem_rerr_valid_o;
  output wire [LINE_W-1:0] mem_rerr_line_o;
  input wire mem_rerr_ready_i;

  // AXI read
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

  // Job stages, each one cycle long
  reg mem_ready_q;
  reg [CREDIT_W-1:0] mem_credit_q;
  reg mem_j1_valid_q;
  reg mem_j1_read_q;
  reg [TRK_W-1:0] mem_j1_trk_q;
  reg [LINE_W-1:0] mem_j1_line_q;
  reg mem_j2_valid_q;
  reg mem_j2_read_q;
  reg [TRK_W-1:0] mem_j2_trk_q;
  reg [LINE_W-1:0] mem_j2_line_q;
  reg [NUM_WBB-1:0] mem_j2_wbb_eq_q;
  reg [NUM_PWT-1:0] mem_j2_pwt_eq_q;
  reg [NUM_PWT-1:0] mem_j2_replied_q;

  // Completions and the read line table write
  reg mem_mdone_valid_q;
  reg [MJK_W-1:0] mem_mdone_kind_q;
  reg [TRK_W-1:0] mem_mdone_trk_q;
  reg mem_mdone_err_q;
  reg mem_mdone_wait_q;
  reg mem_rline_we_q;
  reg [TRK_W-1:0] mem_rline_trk_q;
  reg [LINE_W-1:0] mem_rline_line_q;

  // Read error tracking
  reg [RID_SPACE-1:0] mem_err_seen_q;
  reg mem_re1_valid_q;

  wire mem_accept;
  wire [CREDIT_W-1:0] mem_credit_d;
  wire [NUM_WBB-1:0] mem_fwd_hit_vec;
  wire [NUM_WBB-1:0] mem_fwd_kept_vec;
  wire mem_fwd_any;
  wire [WBB_W-1:0] mem_fwd_any_wbb;
  wire mem_fwd_kept;
  wire [WBB_W-1:0] mem_fwd_kept_wbb;
  wire mem_fwd_hit;
  wire [WBB_W-1:0] mem_fwd_wbb;
  wire mem_to_fwd;
  wire [NUM_PWT-1:0] mem_j2_dep;
  wire mem_j2_pending;
  wire [NUM_PWT-1:0] mem_j2_err_dep;
  wire mem_j2_err;
  wire mem_to_ar;
  wire mem_to_done;
  wire mem_credit_back;
  wire mem_arq_room;
  wire mem_arq_valid;
  wire [AR_W-1:0] mem_arq_in;
  wire [AR_W-1:0] mem_arq_out;
  wire mem_ar_take;
  wire mem_rq_valid;
  wire [RQ_W-1:0] mem_rq_out;
  wire [AXI_RID_W-1:0] mem_rq_id;
  wire mem_rq_last;
  wire mem_rq_err;
  wire mem_rq_report;
  wire mem_r_req;
  wire [1:0] mem_fill_grant;
  wire mem_fill_any;
  wire mem_fill_space;
  wire mem_r_move;
  wire mem_f_move;
  wire [FILL_W-1:0] mem_r_beat;
  wire [FILL_W-1:0] mem_fill_in;
  wire mem_report_start;
  wire [LINE_W-1:0] mem_rline_rdata;
  wire mem_rq_in_ready;
  wire mem_fill_in_ready;

  // Status outputs covered elsewhere or checked by the bound checker, and the job
  // field this side does not use
  wire [R_Q_COUNT_W-1:0] mem_rq_count;
  wire [FILL_Q_COUNT_W-1:0] mem_fill_q_count;
  wire [AR_Q_COUNT_W-1:0] mem_arq_count;
  wire mem_fill_grant_index;
  wire [WBB_W-1:0] mem_job_wbb_unused;

  // Take a job only with a read address place kept for it
  assign mem_accept = trk_mjob_valid_i && mem_ready_q;
  assign mem_trk_mjob_ready_o = mem_ready_q;
  assign mem_job_wbb_unused = trk_mjob_i[MJF_WBB_LSB+:WBB_W];
  assign mem_credit_back = mem_j2_valid_q && !mem_to_ar;
  assign mem_credit_d = mem_credit_q - (mem_accept ? CREDIT_ONE : {CREDIT_W{1'b0}}) +
      (mem_credit_back ? CREDIT_ONE : {CREDIT_W{1'b0}}) + (mem_ar_take ? CREDIT_ONE : {CREDIT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_ready_q <= 1'b0;
      mem_credit_q <= CREDIT_ALL;
      mem_j1_valid_q <= 1'b0;
      mem_j1_read_q <= 1'b0;
      mem_j1_trk_q <= {TRK_W{1'b0}};
      mem_j2_valid_q <= 1'b0;
      mem_j2_read_q <= 1'b0;
      mem_j2_trk_q <= {TRK_W{1'b0}};
      mem_j2_wbb_eq_q <= {NUM_WBB{1'b0}};
      mem_j2_pwt_eq_q <= {NUM_PWT{1'b0}};
      mem_j2_replied_q <= {NUM_PWT{1'b0}};
    end else begin
      mem_ready_q <= mem_en_i && (mem_credit_d != {CREDIT_W{1'b0}});
      mem_credit_q <= mem_credit_d;
      mem_j1_valid_q <= mem_accept;
      if (mem_accept) begin
        mem_j1_read_q <= (trk_mjob_i[MJF_KIND_LSB+:MJK_W] == MJK_READ);
        mem_j1_trk_q  <= trk_mjob_i[MJF_TRK_LSB+:TRK_W];
      end

      // Register the job with its compares
      mem_j2_valid_q <= mem_j1_valid_q;
      if (mem_j1_valid_q) begin
        mem_j2_read_q <= mem_j1_read_q;
        mem_j2_trk_q <= mem_j1_trk_q;
        mem_j2_wbb_eq_q <= mem_job_wbb_eq_i;
        mem_j2_pwt_eq_q <= mem_job_pwt_eq_i;
        mem_j2_replied_q <= mem_pwt_replied_i;
      end
    end
  end

  always @(posedge clk) begin
    if (mem_accept) begin
      mem_j1_line_q <= trk_mjob_i[MJF_LINE_LSB+:LINE_W];
    end
    if (mem_j1_valid_q) begin
      mem_j2_line_q <= mem_j1_line_q;
    end
  end

  assign mem_job_line_o = mem_j1_line_q;

  // Find forwarding hits and pending writes of the line
  // A write that retires in this cycle is left out. A job taken in cycle A decides here in
  // A+2 and answers a wait in A+3, and the tracker compares retirements from A+4, which
  // announce the retirements of A+3 onward, so no retirement falls between the two.
  assign mem_fwd_hit_vec = mem_j2_wbb_eq_q & mem_fwd_i;
  assign mem_fwd_kept_vec = mem_fwd_hit_vec & ~mem_offer_i;
  assign mem_j2_dep = mem_j2_pwt_eq_q & mem_pwt_valid_i & ~mem_pwt_retire_i;
  assign mem_j2_pending = |mem_j2_dep;

  // Fail a flush wait on its line's writes answered from the cycle it was taken on. Writes
  // answered earlier can still sit in the response pipeline, so they are masked out.
  assign mem_j2_err_dep = mem_j2_read_q ? {NUM_PWT{1'b0}} :
      (mem_j2_pwt_eq_q & mem_pwt_valid_i & ~mem_j2_replied_q);
  assign mem_j2_err = |(mem_j2_err_dep & mem_pwt_fail_i);

  // Find the forwarding entry with and without the entry on offer, and let this cycle's claim
  // choose. The claim comes late from S4 of the tag pipeline, so it only selects.
  apl_prio_enc #(
      .WIDTH(NUM_WBB)
  ) u_fwd_enc (
      .in_i   (mem_fwd_hit_vec),
      .valid_o(mem_fwd_any),
      .index_o(mem_fwd_any_wbb)
  );

  apl_prio_enc #(
      .WIDTH(NUM_WBB)
  ) u_fwd_kept_enc (
      .in_i   (mem_fwd_kept_vec),
      .valid_o(mem_fwd_kept),
      .index_o(mem_fwd_kept_wbb)
  );

  assign mem_fwd_hit = mem_claim_i ? mem_fwd_kept : mem_fwd_any;
  assign mem_fwd_wbb = mem_claim_i ? mem_fwd_kept_wbb : mem_fwd_any_wbb;

  // Forwarding jobs never outnumber the entries they pin, so their queue always has room
  assign mem_to_fwd = mem_j2_valid_q && mem_j2_read_q && mem_fwd_hit;
  assign mem_to_ar = mem_j2_valid_q && mem_j2_read_q && !mem_fwd_hit && !mem_j2_pending;
  assign mem_to_done = mem_j2_valid_q && !mem_to_fwd && !mem_to_ar;

  assign mem_pin_valid_o = mem_to_fwd;
  assign mem_pin_wbb_o = mem_fwd_wbb;
  assign mem_pin_trk_o = mem_j2_trk_q;
  assign mem_fwd_line_o = mem_j2_line_q;

  // Answer a flush wait, or tell the tracker to wait for a retirement of its line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_mdone_valid_q <= 1'b0;
      mem_mdone_kind_q <= MJK_FLUSH_WAIT;
      mem_mdone_trk_q <= {TRK_W{1'b0}};
      mem_mdone_err_q <= 1'b0;
      mem_mdone_wait_q <= 1'b0;
    end else begin
      mem_mdone_valid_q <= mem_to_done;
      if (mem_to_done) begin
        mem_mdone_kind_q <= mem_j2_read_q ? MJK_READ : MJK_FLUSH_WAIT;
        mem_mdone_trk_q <= mem_j2_trk_q;
        mem_mdone_err_q <= mem_j2_err;
        mem_mdone_wait_q <= mem_j2_pending;
      end
    end
  end

  assign mem_mdone_valid_o = mem_mdone_valid_q;
  assign mem_mdone_o[MDF_KIND_LSB+:MJK_W] = mem_mdone_kind_q;
  assign mem_mdone_o[MDF_TRK_LSB+:TRK_W] = mem_mdone_trk_q;
  assign mem_mdone_o[MDF_ERR_LSB] = mem_mdone_err_q;
  assign mem_mdone_o[MDF_WAIT_LSB] = mem_mdone_wait_q;

  // Queue the read address
  assign mem_arq_in[ARF_TRK_LSB+:TRK_W] = mem_j2_trk_q;
  assign mem_arq_in[ARF_LINE_LSB+:LINE_W] = mem_j2_line_q;

  apl_fifo #(
      .WIDTH(AR_W),
      .DEPTH(AR_Q_DEPTH)
  ) u_arq (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (mem_to_ar),
      .in_ready_o (mem_arq_room),
      .in_data_i  (mem_arq_in),
      .out_valid_o(mem_arq_valid),
      .out_ready_i(m_axi_arready),
      .out_data_o (mem_arq_out),
      .count_o    (mem_arq_count)
  );

  assign mem_ar_take = mem_arq_valid && m_axi_arready;

  assign m_axi_arvalid = mem_arq_valid;
  assign m_axi_arid = mem_arq_out[ARF_TRK_LSB+:TRK_W];
  assign m_axi_araddr = {mem_arq_out[ARF_LINE_LSB+:LINE_W], {LINE_OFFSET_W{1'b0}}};
  assign m_axi_arlen = AXI_LINE_LEN;
  assign m_axi_arsize = AXI_BEAT_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;

  // Write the line of each tracker's read a cycle after it is queued
  // The read's response passes the R queue first, so its report still finds the line.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rline_we_q <= 1'b0;
    end else begin
      mem_rline_we_q <= mem_to_ar;
    end
  end

  always @(posedge clk) begin
    if (mem_to_ar) begin
      mem_rline_trk_q  <= mem_j2_trk_q;
      mem_rline_line_q <= mem_j2_line_q;
    end
  end

  // Line of each tracker's read, for the error report
  apl_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(RID_SPACE)
  ) u_rline (
      .clk    (clk),
      .re_i   (mem_report_start),
      .raddr_i(mem_rq_id),
      .rdata_o(mem_rline_rdata),
      .we_i   (mem_rline_we_q),
      .waddr_i(mem_rline_trk_q),
      .wdata_i(mem_rline_line_q)
  );

  // Take read beats
  apl_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(R_Q_DEPTH)
  ) u_rq (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (m_axi_rvalid && mem_en_i),
      .in_ready_o (mem_rq_in_ready),
      .in_data_i  ({m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_rid}),
      .out_valid_o(mem_rq_valid),
      .out_ready_i(mem_r_move),
      .out_data_o (mem_rq_out),
      .count_o    (mem_rq_count)
  );

  assign m_axi_rready = mem_rq_in_ready && mem_en_i;

  // Unpack the R queue head
  assign mem_rq_id = mem_rq_out[RQF_ID_LSB+:AXI_RID_W];
  assign mem_rq_last = mem_rq_out[RQF_LAST_LSB];
  assign mem_rq_err = (mem_rq_out[RQF_RESP_LSB+:AXI_RESP_W] == AXI_RESP_SLVERR) ||
      (mem_rq_out[RQF_RESP_LSB+:AXI_RESP_W] == AXI_RESP_DECERR);
  assign mem_rq_report = mem_rq_last && (mem_rq_err || mem_err_seen_q[mem_rq_id]);

  // A failed read's last beat waits until its report has a place
  assign mem_r_req = mem_rq_valid && (!mem_rq_report || (!mem_re1_valid_q && mem_rerr_ready_i));

  assign mem_r_beat[FLF_TRK_LSB+:TRK_W] = mem_rq_id;
  assign mem_r_beat[FLF_BEAT_LSB+:BEAT_W] = mem_rq_last;
  assign mem_r_beat[FLF_ERR_LSB] = mem_rq_err;
  assign mem_r_beat[FLF_DATA_LSB+:DATA_W] = mem_rq_out[RQF_DATA_LSB+:DATA_W];

  // Merge read beats and forwarded beats
  apl_rr_arb #(
      .NUM_REQ(2)
  ) u_fill_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        ({mem_fbeat_valid_i, mem_r_req}),
      .accept_i     (mem_fill_space),
      .grant_o      (mem_fill_grant),
      .grant_index_o(mem_fill_grant_index),
      .grant_valid_o(mem_fill_any)
  );

  assign mem_r_move = mem_fill_grant[0] && mem_fill_space;
  assign mem_f_move = mem_fill_grant[1] && mem_fill_space;
  assign mem_fbeat_ready_o = mem_f_move;
  assign mem_fill_in = mem_fill_grant[0] ? mem_r_beat : mem_fbeat_i;
  assign mem_report_start = mem_r_move && mem_rq_report;

  assign mem_fill_space = mem_fill_in_ready;

  apl_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(FILL_Q_DEPTH)
  ) u_fill_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (mem_fill_any && mem_fill_space),
      .in_ready_o (mem_fill_in_ready),
      .in_data_i  (mem_fill_in),
      .out_valid_o(mem_fill_valid_o),
      .out_ready_i(dt_fill_ready_i),
      .out_data_o (mem_fill_o),
      .count_o    (mem_fill_q_count)
  );

  // Remember an error on beat 0 until beat 1 reports the read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_err_seen_q  <= {RID_SPACE{1'b0}};
      mem_re1_valid_q <= 1'b0;
    end else begin
      mem_re1_valid_q <= mem_report_start;
      if (mem_r_move) begin
        mem_err_seen_q[mem_rq_id] <= !mem_rq_last && mem_rq_err;
      end
    end
  end

  assign mem_rerr_valid_o = mem_re1_valid_q;
  assign mem_rerr_line_o  = mem_rline_rdata;

endmodule
