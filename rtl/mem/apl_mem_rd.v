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

  // Reads waiting for write responses, and every flush wait
  localparam integer NUM_WAITERS = 8;
  localparam integer WAITER_W = $clog2(NUM_WAITERS);
  localparam integer CREDIT_W = $clog2(NUM_WAITERS + 1);

  // Tables indexed by read ID cover every ID value
  localparam integer RID_SPACE = 1 << AXI_RID_W;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CREDIT_W-1:0] CREDIT_ALL = NUM_WAITERS[CREDIT_W-1:0];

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

  // Waiters
  reg [NUM_WAITERS-1:0] mem_w_valid_q;
  reg [NUM_WAITERS-1:0] mem_w_read_q;
  reg [NUM_WAITERS*TRK_W-1:0] mem_w_trk_q;
  reg [NUM_WAITERS*LINE_W-1:0] mem_w_line_q;
  reg [NUM_WAITERS*NUM_PWT-1:0] mem_w_dep_q;
  reg [NUM_WAITERS*NUM_PWT-1:0] mem_w_err_dep_q;
  reg [NUM_WAITERS-1:0] mem_w_err_q;

  // Read address register and completions
  reg mem_ar_valid_q;
  reg mem_rline_we_q;
  reg [TRK_W-1:0] mem_ar_id_q;
  reg [LINE_W-1:0] mem_ar_line_q;
  reg mem_mdone_valid_q;
  reg [TRK_W-1:0] mem_mdone_trk_q;
  reg mem_mdone_err_q;

  // Read error tracking
  reg [RID_SPACE-1:0] mem_err_seen_q;
  reg mem_re1_valid_q;

  wire mem_accept;
  wire [CREDIT_W-1:0] mem_credit_d;
  wire [NUM_WBB-1:0] mem_fwd_hit_vec;
  wire mem_fwd_hit;
  wire [WBB_W-1:0] mem_fwd_wbb;
  wire mem_to_fwd;
  wire [NUM_PWT-1:0] mem_j2_dep;
  wire [NUM_PWT-1:0] mem_j2_err_dep;
  wire mem_j2_err;
  wire [NUM_WAITERS-1:0] mem_w_free;
  wire [WAITER_W-1:0] mem_w_free_id_unused;
  wire [NUM_WAITERS-1:0] mem_w_free_oh;
  wire mem_w_alloc;
  wire [NUM_WAITERS-1:0] mem_w_alloc_oh;
  wire [NUM_WAITERS-1:0] mem_w_ready;
  wire [NUM_WAITERS-1:0] mem_w_req;
  wire [NUM_WAITERS-1:0] mem_w_grant;
  wire [WAITER_W-1:0] mem_w_pick;
  wire mem_w_any;
  wire [NUM_WAITERS-1:0] mem_w_release;
  wire mem_w_pick_read;
  wire [TRK_W-1:0] mem_w_pick_trk;
  wire [LINE_W-1:0] mem_w_pick_line;
  wire mem_ar_free;
  wire mem_ar_load;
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
  wire mem_fill_grant_index;
  wire mem_w_free_any;
  wire [WBB_W-1:0] mem_job_wbb_unused;

  genvar waiter;

  // Take a job only with a waiter kept for it, so that the stages never stall and a
  // read decides on forwarding two cycles after it is taken
  assign mem_accept = trk_mjob_valid_i && mem_ready_q;
  assign mem_trk_mjob_ready_o = mem_ready_q;
  assign mem_job_wbb_unused = trk_mjob_i[MJF_WBB_LSB+:WBB_W];
  assign mem_credit_d = mem_credit_q - (mem_accept ? CREDIT_ONE : {CREDIT_W{1'b0}}) +
      (mem_to_fwd ? CREDIT_ONE : {CREDIT_W{1'b0}}) + (mem_w_any ? CREDIT_ONE : {CREDIT_W{1'b0}});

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

  // Decide: forward from the buffer, or wait for pending writes
  assign mem_fwd_hit_vec = mem_j2_wbb_eq_q & mem_fwd_i;
  assign mem_j2_dep = mem_j2_pwt_eq_q & mem_pwt_valid_i & ~mem_pwt_retire_i;

  // Fail a flush wait on its line's writes answered from the cycle it was taken on. Writes
  // answered earlier can still sit in the response pipeline, so they are masked out.
  assign mem_j2_err_dep = mem_j2_read_q ? {NUM_PWT{1'b0}} :
      (mem_j2_pwt_eq_q & mem_pwt_valid_i & ~mem_j2_replied_q);
  assign mem_j2_err = |(mem_j2_err_dep & mem_pwt_fail_i);

  apl_prio_enc #(
      .WIDTH(NUM_WBB)
  ) u_fwd_enc (
      .in_i   (mem_fwd_hit_vec),
      .valid_o(mem_fwd_hit),
      .index_o(mem_fwd_wbb)
  );

  // Forwarding jobs never outnumber the entries they pin, so their queue always has room
  assign mem_to_fwd = mem_j2_valid_q && mem_j2_read_q && mem_fwd_hit;
  assign mem_w_alloc = mem_j2_valid_q && !mem_to_fwd;

  assign mem_pin_valid_o = mem_to_fwd;
  assign mem_pin_wbb_o = mem_fwd_wbb;
  assign mem_pin_trk_o = mem_j2_trk_q;
  assign mem_fwd_line_o = mem_j2_line_q;

  // Allocate the lowest free waiter
  assign mem_w_free = ~mem_w_valid_q;

  apl_low_one_hot #(
      .WIDTH(NUM_WAITERS)
  ) u_w_free_pick (
      .in_i     (mem_w_free),
      .valid_o  (mem_w_free_any),
      .one_hot_o(mem_w_free_oh),
      .index_o  (mem_w_free_id_unused)
  );

  assign mem_w_alloc_oh = mem_w_free_oh & {NUM_WAITERS{mem_w_alloc}};

  // Release a waiter whose writes have all answered
  assign mem_ar_free = !mem_ar_valid_q || m_axi_arready;

  generate
    for (waiter = 0; waiter < NUM_WAITERS; waiter = waiter + 1) begin : g_waiter
      wire [NUM_PWT-1:0] waiter_dep;
      wire [NUM_PWT-1:0] waiter_err_dep;

      assign waiter_dep = mem_w_dep_q[waiter*NUM_PWT+:NUM_PWT];
      assign waiter_err_dep = mem_w_err_dep_q[waiter*NUM_PWT+:NUM_PWT];
      assign mem_w_ready[waiter] = mem_w_valid_q[waiter] && (waiter_dep == {NUM_PWT{1'b0}});
      assign mem_w_req[waiter] = mem_w_ready[waiter] && (!mem_w_read_q[waiter] || mem_ar_free);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mem_w_valid_q[waiter] <= 1'b0;
          mem_w_read_q[waiter] <= 1'b0;
          mem_w_dep_q[waiter*NUM_PWT+:NUM_PWT] <= {NUM_PWT{1'b0}};
          mem_w_err_dep_q[waiter*NUM_PWT+:NUM_PWT] <= {NUM_PWT{1'b0}};
          mem_w_err_q[waiter] <= 1'b0;
        end else begin
          mem_w_valid_q[waiter] <= (mem_w_valid_q[waiter] || mem_w_alloc_oh[waiter]) &&
              !mem_w_release[waiter];
          if (mem_w_alloc_oh[waiter]) begin
            mem_w_read_q[waiter] <= mem_j2_read_q;
            mem_w_dep_q[waiter*NUM_PWT+:NUM_PWT] <= mem_j2_dep;
            mem_w_err_dep_q[waiter*NUM_PWT+:NUM_PWT] <= mem_j2_err_dep & ~mem_pwt_retire_i;
            mem_w_err_q[waiter] <= mem_j2_err;
          end else begin
            mem_w_dep_q[waiter*NUM_PWT+:NUM_PWT] <= waiter_dep & ~mem_pwt_retire_i;
            mem_w_err_dep_q[waiter*NUM_PWT+:NUM_PWT] <= waiter_err_dep & ~mem_pwt_retire_i;
            mem_w_err_q[waiter] <= mem_w_err_q[waiter] || (|(waiter_err_dep & mem_pwt_fail_i));
          end
        end
      end

      always @(posedge clk) begin
        if (mem_w_alloc_oh[waiter]) begin
          mem_w_trk_q[waiter*TRK_W+:TRK_W] <= mem_j2_trk_q;
          mem_w_line_q[waiter*LINE_W+:LINE_W] <= mem_j2_line_q;
        end
      end
    end
  endgenerate

  apl_rr_arb #(
      .NUM_REQ(NUM_WAITERS)
  ) u_w_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (mem_w_req),
      .accept_i     (mem_w_any),
      .grant_o      (mem_w_grant),
      .grant_index_o(mem_w_pick),
      .grant_valid_o(mem_w_any)
  );

  assign mem_w_release = mem_w_grant;
  assign mem_w_pick_read = mem_w_read_q[mem_w_pick];
  assign mem_w_pick_trk = mem_w_trk_q[mem_w_pick*TRK_W+:TRK_W];
  assign mem_w_pick_line = mem_w_line_q[mem_w_pick*LINE_W+:LINE_W];
  assign mem_ar_load = mem_w_any && mem_w_pick_read;

  // Issue the read address, or complete the flush wait
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_ar_valid_q <= 1'b0;
      mem_ar_id_q <= {TRK_W{1'b0}};
      mem_mdone_valid_q <= 1'b0;
      mem_mdone_trk_q <= {TRK_W{1'b0}};
      mem_mdone_err_q <= 1'b0;
    end else begin
      if (mem_ar_load) begin
        mem_ar_valid_q <= 1'b1;
        mem_ar_id_q <= mem_w_pick_trk;
      end else if (m_axi_arready) begin
        mem_ar_valid_q <= 1'b0;
      end
      mem_mdone_valid_q <= mem_w_any && !mem_w_pick_read;
      if (mem_w_any && !mem_w_pick_read) begin
        mem_mdone_trk_q <= mem_w_pick_trk;
        mem_mdone_err_q <= mem_w_err_q[mem_w_pick];
      end
    end
  end

  always @(posedge clk) begin
    if (mem_ar_load) begin
      mem_ar_line_q <= mem_w_pick_line;
    end
  end

  assign m_axi_arvalid = mem_ar_valid_q;
  assign m_axi_arid = mem_ar_id_q;
  assign m_axi_araddr = {mem_ar_line_q, {LINE_OFFSET_W{1'b0}}};
  assign m_axi_arlen = AXI_LINE_LEN;
  assign m_axi_arsize = AXI_BEAT_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;

  assign mem_mdone_valid_o = mem_mdone_valid_q;
  assign mem_mdone_o[MDF_KIND_LSB+:MJK_W] = MJK_FLUSH_WAIT;
  assign mem_mdone_o[MDF_TRK_LSB+:TRK_W] = mem_mdone_trk_q;
  assign mem_mdone_o[MDF_ERR_LSB] = mem_mdone_err_q;

  // Write the line of each tracker's read a cycle after its AR load
  // The AR load waits on AXI ready, so the table write is taken off that path. The read's
  // response passes the R queue first, so its report still finds the line.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rline_we_q <= 1'b0;
    end else begin
      mem_rline_we_q <= mem_ar_load;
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
      .waddr_i(mem_ar_id_q),
      .wdata_i(mem_ar_line_q)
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

  // Beats of one ID arrive in order, so the last flag gives the beat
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
