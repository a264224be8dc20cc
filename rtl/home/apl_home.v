// Home snoop queue and fan-out

module apl_home (
    clk,
    rst_n,
    trk_snp_valid_i,
    hm_trk_snp_ready_o,
    trk_snp_i,
    ev_snp_valid_i,
    hm_ev_snp_ready_o,
    ev_snp_i,
    st_snp_valid_i,
    hm_st_snp_ready_o,
    st_snp_i,
    st_xdone_valid_i,
    hm_xdone_ready_o,
    st_xdone_i,
    hm_snp_valid_o,
    ig_snp_ready_i,
    hm_snp_flit_o,
    ig_rsp_valid_i,
    ig_rsp_i,
    dt_drsp_valid_i,
    dt_drsp_i,
    hm_sdone_valid_o,
    hm_sdone_o,
    hm_err_valid_o,
    hm_err_trk_o,
    hm_err_hart_o,
    hm_err_more_o,
    hm_snp_exp_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  // Job sources, in arbiter order
  localparam integer SOURCES = 3;
  localparam integer SOURCE_W = 2;
  localparam integer SOURCE_TRK = 0;
  localparam integer SOURCE_EVICT = 1;
  localparam integer SOURCE_STASH = 2;
  localparam integer QUEUE_DEPTH = 2;

  input wire clk;
  input wire rst_n;

  // Snoop jobs
  input wire trk_snp_valid_i;
  output wire hm_trk_snp_ready_o;
  input wire [SJOB_W-1:0] trk_snp_i;
  input wire ev_snp_valid_i;
  output wire hm_ev_snp_ready_o;
  input wire [SJOB_W-1:0] ev_snp_i;

  // Stash offers, which get no snoop answer, and their completions
  input wire st_snp_valid_i;
  output wire hm_st_snp_ready_o;
  input wire [SJOB_W-1:0] st_snp_i;
  input wire st_xdone_valid_i;
  output wire hm_xdone_ready_o;
  input wire [XDONE_W-1:0] st_xdone_i;

  // SNP channel and answers
  output wire hm_snp_valid_o;
  input wire ig_snp_ready_i;
  output wire [SNP_FLIT_W-1:0] hm_snp_flit_o;
  input wire ig_rsp_valid_i;
  input wire [REVT_W-1:0] ig_rsp_i;
  input wire dt_drsp_valid_i;
  input wire [DRSP_W-1:0] dt_drsp_i;

  // Completions, protocol errors and the answers still awaited. The error's tracker and hart
  // are valid only with hm_err_valid_o.
  output wire hm_sdone_valid_o;
  output wire [SDONE_W-1:0] hm_sdone_o;
  output wire hm_err_valid_o;
  output wire [TRK_W-1:0] hm_err_trk_o;
  output wire [HART_W-1:0] hm_err_hart_o;
  output wire hm_err_more_o;
  output wire [NUM_TRK*NUM_HARTS-1:0] hm_snp_exp_o;

  // Queue heads
  wire [SOURCES-1:0] hm_head_valid;
  wire [SOURCES*SJOB_W-1:0] hm_head;
  wire [SOURCES-1:0] hm_head_pop;
  wire [SOURCES-1:0] hm_src_grant;
  wire [SOURCE_W-1:0] hm_src_index;
  wire hm_src_any;

  // Job chosen for the fan-out
  wire hm_load;
  reg [SJOB_W-1:0] hm_new_job;
  wire [NUM_HARTS-1:0] hm_new_harts;
  wire [SJS_W-1:0] hm_new_src;
  wire hm_new_offer;
  integer source;

  // Fan-out of the current job
  reg hm_fo_valid_q;
  reg [SNP_OP_W-1:0] hm_fo_op_q;
  reg [TRK_W-1:0] hm_fo_trk_q;
  reg [LINE_W-1:0] hm_fo_line_q;
  reg [HART_W-1:0] hm_fo_fwd_hart_q;
  reg [TXN_W-1:0] hm_fo_fwd_txn_q;
  reg [NUM_HARTS-1:0] hm_fo_left_q;
  reg hm_fo_offer_q;
  wire [HART_W-1:0] hm_fo_hart;
  wire [NUM_HARTS-1:0] hm_fo_pick;
  wire [NUM_HARTS-1:0] hm_fo_left_next;
  wire hm_fo_final;
  wire hm_out_free;
  wire hm_issue;
  wire hm_fo_done;
  wire [SNP_FLIT_W-1:0] hm_flit_next;

  // SNP output stage
  reg hm_snp_valid_q;
  reg [SNP_FLIT_W-1:0] hm_snp_flit_q;
  reg hm_snp_final_q;
  reg hm_snp_offer_q;
  wire hm_snp_sent;

  // The fan-out always has a target left, and the queues need no count
  wire [$clog2(QUEUE_DEPTH+1)-1:0] hm_trk_count;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] hm_ev_count;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] hm_st_count;
  wire hm_fo_hart_valid;

  // Queue the jobs of each source
  apl_fifo #(
      .WIDTH(SJOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_trk_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (trk_snp_valid_i),
      .in_ready_o (hm_trk_snp_ready_o),
      .in_data_i  (trk_snp_i),
      .out_valid_o(hm_head_valid[SOURCE_TRK]),
      .out_ready_i(hm_head_pop[SOURCE_TRK]),
      .out_data_o (hm_head[SOURCE_TRK*SJOB_W+:SJOB_W]),
      .count_o    (hm_trk_count)
  );

  apl_fifo #(
      .WIDTH(SJOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_ev_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (ev_snp_valid_i),
      .in_ready_o (hm_ev_snp_ready_o),
      .in_data_i  (ev_snp_i),
      .out_valid_o(hm_head_valid[SOURCE_EVICT]),
      .out_ready_i(hm_head_pop[SOURCE_EVICT]),
      .out_data_o (hm_head[SOURCE_EVICT*SJOB_W+:SJOB_W]),
      .count_o    (hm_ev_count)
  );

  apl_fifo #(
      .WIDTH(SJOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_st_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (st_snp_valid_i),
      .in_ready_o (hm_st_snp_ready_o),
      .in_data_i  (st_snp_i),
      .out_valid_o(hm_head_valid[SOURCE_STASH]),
      .out_ready_i(hm_head_pop[SOURCE_STASH]),
      .out_data_o (hm_head[SOURCE_STASH*SJOB_W+:SJOB_W]),
      .count_o    (hm_st_count)
  );

  // Take the sources in turn
  apl_rr_arb #(
      .NUM_REQ(SOURCES)
  ) u_src_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (hm_head_valid),
      .accept_i     (hm_load),
      .grant_o      (hm_src_grant),
      .grant_index_o(hm_src_index),
      .grant_valid_o(hm_src_any)
  );

  // Load the next job as the last snoop of the current one issues, and select its head with
  // an AND-OR mux on the one-hot grant, which cannot read past the three queues
  assign hm_load = hm_src_any && (!hm_fo_valid_q || hm_fo_done);
  assign hm_head_pop = hm_load ? hm_src_grant : {SOURCES{1'b0}};
  always @* begin
    hm_new_job = {SJOB_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      hm_new_job = hm_new_job | (hm_head[source*SJOB_W+:SJOB_W] & {SJOB_W{hm_src_grant[source]}});
    end
  end
  assign hm_new_harts = hm_new_job[SJF_HARTS_LSB+:NUM_HARTS];
  assign hm_new_offer = (hm_src_index == SOURCE_STASH[SOURCE_W-1:0]);
  assign hm_new_src = (hm_src_index == SOURCE_EVICT[SOURCE_W-1:0]) ? SJS_EVICT :
      (hm_new_offer ? SJS_STASH : SJS_TRK);

  // Pick the lowest target left
  apl_low_one_hot #(
      .WIDTH(NUM_HARTS)
  ) u_pick (
      .in_i     (hm_fo_left_q),
      .valid_o  (hm_fo_hart_valid),
      .one_hot_o(hm_fo_pick),
      .index_o  (hm_fo_hart)
  );
  assign hm_fo_left_next = hm_fo_left_q & ~hm_fo_pick;
  assign hm_fo_final = ~|hm_fo_left_next;
  assign hm_out_free = !hm_snp_valid_q || ig_snp_ready_i;
  assign hm_issue = hm_fo_valid_q && hm_out_free;
  assign hm_fo_done = hm_issue && hm_fo_final;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hm_fo_valid_q <= 1'b0;
      hm_fo_left_q  <= {NUM_HARTS{1'b0}};
    end else if (hm_load) begin
      hm_fo_valid_q <= |hm_new_harts;
      hm_fo_left_q  <= hm_new_harts;
    end else if (hm_issue) begin
      hm_fo_valid_q <= !hm_fo_final;
      hm_fo_left_q  <= hm_fo_left_next;
    end
  end

  always @(posedge clk) begin
    if (hm_load) begin
      hm_fo_op_q <= hm_new_job[SJF_OP_LSB+:SNP_OP_W];
      hm_fo_trk_q <= hm_new_job[SJF_TRK_LSB+:TRK_W];
      hm_fo_line_q <= hm_new_job[SJF_LINE_LSB+:LINE_W];
      hm_fo_fwd_hart_q <= hm_new_job[SJF_FWD_HART_LSB+:HART_W];
      hm_fo_fwd_txn_q <= hm_new_job[SJF_FWD_TXN_LSB+:TXN_W];
      hm_fo_offer_q <= hm_new_offer;
    end
  end

  // Build the snoop for the picked hart
  assign hm_flit_next[SNPF_OP_LSB+:SNP_OP_W] = hm_fo_op_q;
  assign hm_flit_next[SNPF_HART_LSB+:HART_W] = hm_fo_hart;
  assign hm_flit_next[SNPF_TRK_LSB+:TRK_W] = hm_fo_trk_q;
  assign hm_flit_next[SNPF_LINE_LSB+:LINE_W] = hm_fo_line_q;
  assign hm_flit_next[SNPF_FWD_HART_LSB+:HART_W] = hm_fo_fwd_hart_q;
  assign hm_flit_next[SNPF_FWD_TXN_LSB+:TXN_W] = hm_fo_fwd_txn_q;

  // Hold the snoop until the channel takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hm_snp_valid_q <= 1'b0;
    end else if (hm_issue) begin
      hm_snp_valid_q <= 1'b1;
    end else if (ig_snp_ready_i) begin
      hm_snp_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hm_issue) begin
      hm_snp_flit_q  <= hm_flit_next;
      hm_snp_final_q <= hm_fo_final;
      hm_snp_offer_q <= hm_fo_offer_q;
    end
  end

  assign hm_snp_valid_o = hm_snp_valid_q;
  assign hm_snp_flit_o = hm_snp_flit_q;
  assign hm_snp_sent = hm_snp_valid_q && ig_snp_ready_i;

  // Collect the answers. An offer is answered to apl_stash, so it takes no collection row.
  apl_home_col u_col (
      .clk             (clk),
      .rst_n           (rst_n),
      .hm_start_i      (hm_load && !hm_new_offer),
      .hm_start_trk_i  (hm_new_job[SJF_TRK_LSB+:TRK_W]),
      .hm_start_src_i  (hm_new_src),
      .hm_start_empty_i(~|hm_new_harts),
      .hm_sent_i       (hm_snp_sent && !hm_snp_offer_q),
      .hm_sent_trk_i   (hm_snp_flit_q[SNPF_TRK_LSB+:TRK_W]),
      .hm_sent_hart_i  (hm_snp_flit_q[SNPF_HART_LSB+:HART_W]),
      .hm_sent_final_i (hm_snp_final_q),
      .ig_rsp_valid_i  (ig_rsp_valid_i),
      .ig_rsp_i        (ig_rsp_i),
      .dt_drsp_valid_i (dt_drsp_valid_i),
      .dt_drsp_i       (dt_drsp_i),
      .hm_xdone_valid_i(st_xdone_valid_i),
      .hm_xdone_ready_o(hm_xdone_ready_o),
      .hm_xdone_i      (st_xdone_i),
      .hm_sdone_valid_o(hm_sdone_valid_o),
      .hm_sdone_o      (hm_sdone_o),
      .hm_err_valid_o  (hm_err_valid_o),
      .hm_err_trk_o    (hm_err_trk_o),
      .hm_err_hart_o   (hm_err_hart_o),
      .hm_err_more_o   (hm_err_more_o),
      .hm_exp_o        (hm_snp_exp_o)
  );

endmodule
