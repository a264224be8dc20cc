// One answer per snoop, home proof harness

module home_snoop (
    clk,
    rst_n,
    trk_snp_valid_i,
    trk_snp_i,
    ev_snp_valid_i,
    ev_snp_i,
    st_snp_valid_i,
    st_snp_i,
    st_xdone_valid_i,
    st_xdone_i,
    ig_snp_ready_i,
    ig_rsp_valid_i,
    ig_rsp_i,
    dt_drsp_valid_i,
    dt_drsp_i
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  input wire clk;
  input wire rst_n;

  // Snoop jobs of the trackers, the eviction unit and the stash engine
  input wire trk_snp_valid_i;
  input wire [SJOB_W-1:0] trk_snp_i;
  input wire ev_snp_valid_i;
  input wire [SJOB_W-1:0] ev_snp_i;
  input wire st_snp_valid_i;
  input wire [SJOB_W-1:0] st_snp_i;
  input wire st_xdone_valid_i;
  input wire [XDONE_W-1:0] st_xdone_i;

  // SNP channel and answers, which may come at any time
  input wire ig_snp_ready_i;
  input wire ig_rsp_valid_i;
  input wire [REVT_W-1:0] ig_rsp_i;
  input wire dt_drsp_valid_i;
  input wire [DRSP_W-1:0] dt_drsp_i;

  wire hm_trk_snp_ready;
  wire hm_ev_snp_ready;
  wire hm_st_snp_ready;
  wire hm_xdone_ready;
  wire hm_snp_valid;
  wire [SNP_FLIT_W-1:0] hm_snp_flit;
  wire hm_sdone_valid;
  wire [SDONE_W-1:0] hm_sdone;
  wire hm_err_valid;
  wire [TRK_W-1:0] hm_err_trk;
  wire [HART_W-1:0] hm_err_hart;

  apl_home dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_snp_valid_i   (trk_snp_valid_i),
      .hm_trk_snp_ready_o(hm_trk_snp_ready),
      .trk_snp_i         (trk_snp_i),
      .ev_snp_valid_i    (ev_snp_valid_i),
      .hm_ev_snp_ready_o (hm_ev_snp_ready),
      .ev_snp_i          (ev_snp_i),
      .st_snp_valid_i    (st_snp_valid_i),
      .hm_st_snp_ready_o (hm_st_snp_ready),
      .st_snp_i          (st_snp_i),
      .st_xdone_valid_i  (st_xdone_valid_i),
      .hm_xdone_ready_o  (hm_xdone_ready),
      .st_xdone_i        (st_xdone_i),
      .hm_snp_valid_o    (hm_snp_valid),
      .ig_snp_ready_i    (ig_snp_ready_i),
      .hm_snp_flit_o     (hm_snp_flit),
      .ig_rsp_valid_i    (ig_rsp_valid_i),
      .ig_rsp_i          (ig_rsp_i),
      .dt_drsp_valid_i   (dt_drsp_valid_i),
      .dt_drsp_i         (dt_drsp_i),
      .hm_sdone_valid_o  (hm_sdone_valid),
      .hm_sdone_o        (hm_sdone),
      .hm_err_valid_o    (hm_err_valid),
      .hm_err_trk_o      (hm_err_trk),
      .hm_err_hart_o     (hm_err_hart)
  );

  // Hold reset for the first cycle only
  fv_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .init_o()
  );

  // Decode the interfaces
  wire st_take = st_snp_valid_i && hm_st_snp_ready;
  wire [TRK_W-1:0] st_job_trk = st_snp_i[SJF_TRK_LSB+:TRK_W];
  wire snp_sent = hm_snp_valid && ig_snp_ready_i;
  wire snp_offer = hm_snp_flit[SNPF_OP_LSB+:SNP_OP_W] == SNP_STASH_OFFER;
  wire [TRK_W-1:0] snp_trk = hm_snp_flit[SNPF_TRK_LSB+:TRK_W];
  wire [HART_W-1:0] snp_hart = hm_snp_flit[SNPF_HART_LSB+:HART_W];
  wire [NUM_HARTS-1:0] offer_harts = st_snp_i[SJF_HARTS_LSB+:NUM_HARTS];
  wire rsp_take = ig_rsp_valid_i && (ig_rsp_i[REF_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP);
  wire [TRK_W-1:0] rsp_trk = ig_rsp_i[REF_TRK_LSB+:TRK_W];
  wire [HART_W-1:0] rsp_hart = ig_rsp_i[REF_HART_LSB+:HART_W];
  wire [TRK_W-1:0] drsp_trk = dt_drsp_i[DRF_TRK_LSB+:TRK_W];
  wire [HART_W-1:0] drsp_hart = dt_drsp_i[DRF_HART_LSB+:HART_W];
  wire done_job = hm_sdone_valid && (hm_sdone[SDF_SRC_LSB+:SJS_W] != SJS_STASH);
  wire [TRK_W-1:0] done_trk = hm_sdone[SDF_TRK_LSB+:TRK_W];

  // The trackers (source 0) and the eviction unit (source 1) send snoop jobs alike
  localparam integer JOB_SRCS = 2;
  wire [JOB_SRCS-1:0] job_valid = {ev_snp_valid_i, trk_snp_valid_i};
  wire [JOB_SRCS-1:0] job_take = job_valid & {hm_ev_snp_ready, hm_trk_snp_ready};
  wire [JOB_SRCS*SJOB_W-1:0] job = {ev_snp_i, trk_snp_i};
  wire [JOB_SRCS*TRK_W-1:0] job_trk = {ev_snp_i[SJF_TRK_LSB+:TRK_W], trk_snp_i[SJF_TRK_LSB+:TRK_W]};

  // Own record of each tracker's job: its targets, what went out and what was answered
  reg [NUM_TRK-1:0] job_out_q;
  reg [NUM_TRK*NUM_HARTS-1:0] targets_q;
  reg [NUM_TRK*NUM_HARTS-1:0] sent_q;
  reg [NUM_TRK*NUM_HARTS-1:0] answered_q;
  reg [NUM_TRK-1:0] offer_out_q;

  wire rsp_due = ig_rsp_i[REF_ELIG_LSB] && (rsp_trk < NUM_TRK) && job_out_q[rsp_trk] &&
      sent_q[rsp_trk*NUM_HARTS+rsp_hart] && !answered_q[rsp_trk*NUM_HARTS+rsp_hart];
  wire drsp_twin = rsp_take && ig_rsp_i[REF_ELIG_LSB] && (rsp_trk == drsp_trk) &&
      (rsp_hart == drsp_hart);
  wire drsp_take = dt_drsp_i[DRF_TAKE_LSB];
  wire drsp_due = drsp_take && (drsp_trk < NUM_TRK) && job_out_q[drsp_trk] &&
      sent_q[drsp_trk*NUM_HARTS+drsp_hart] && !answered_q[drsp_trk*NUM_HARTS+drsp_hart] &&
      !drsp_twin;
  wire stray = (rsp_take && !rsp_due) || (dt_drsp_valid_i && !drsp_due);
  reg stray_q;
  integer take_src;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_out_q <= {NUM_TRK{1'b0}};
      sent_q <= {(NUM_TRK * NUM_HARTS) {1'b0}};
      answered_q <= {(NUM_TRK * NUM_HARTS) {1'b0}};
      targets_q <= {(NUM_TRK * NUM_HARTS) {1'b0}};
      offer_out_q <= {NUM_TRK{1'b0}};
      stray_q <= 1'b0;
    end else begin
      stray_q <= stray;
      if (done_job && done_trk < NUM_TRK) begin
        job_out_q[done_trk] <= 1'b0;
      end
      if (snp_sent && !snp_offer && snp_trk < NUM_TRK) begin
        sent_q[snp_trk*NUM_HARTS+snp_hart] <= 1'b1;
      end
      if (snp_sent && snp_offer && snp_trk < NUM_TRK) begin
        offer_out_q[snp_trk] <= 1'b0;
      end
      if (rsp_take && rsp_due) begin
        answered_q[rsp_trk*NUM_HARTS+rsp_hart] <= 1'b1;
      end
      if (dt_drsp_valid_i && drsp_due) begin
        answered_q[drsp_trk*NUM_HARTS+drsp_hart] <= 1'b1;
      end
      for (take_src = 0; take_src < JOB_SRCS; take_src = take_src + 1) begin
        if (job_take[take_src]) begin
          job_out_q[job_trk[take_src*TRK_W+:TRK_W]] <= 1'b1;
          targets_q[job_trk[take_src*TRK_W+:TRK_W]*NUM_HARTS+:NUM_HARTS] <=
              job[take_src*SJOB_W+SJF_HARTS_LSB+:NUM_HARTS];
          sent_q[job_trk[take_src*TRK_W+:TRK_W]*NUM_HARTS+:NUM_HARTS] <= {NUM_HARTS{1'b0}};
          answered_q[job_trk[take_src*TRK_W+:TRK_W]*NUM_HARTS+:NUM_HARTS] <= {NUM_HARTS{1'b0}};
        end
      end
      if (st_take) begin
        offer_out_q[st_job_trk] <= 1'b1;
      end
    end
  end

  // Sources hold a job and its payload until it is taken, the valid/ready rule of the job and
  // completion interfaces
  fv_hold #(
      .COUNT(3),
      .WIDTH(SJOB_W)
  ) u_job_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i({st_snp_valid_i, job_valid}),
      .ready_i({hm_st_snp_ready, hm_ev_snp_ready, hm_trk_snp_ready}),
      .data_i ({st_snp_i, job})
  );

  fv_hold #(
      .COUNT(1),
      .WIDTH(XDONE_W)
  ) u_xdone_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(st_xdone_valid_i),
      .ready_i(hm_xdone_ready),
      .data_i (st_xdone_i)
  );

  integer src;
  always @* begin
    if (rst_n) begin
      for (src = 0; src < JOB_SRCS; src = src + 1) begin
        if (job_valid[src]) begin
          // A tracker has one snoop job at a time, from itself or from its eviction
          assume (job_trk[src*TRK_W+:TRK_W] < NUM_TRK && !job_out_q[job_trk[src*TRK_W+:TRK_W]]);
          // Only the stash engine sends offers
          assume (job[src*SJOB_W+SJF_OP_LSB+:SNP_OP_W] != SNP_STASH_OFFER);
        end
      end
      if (&job_valid) assume (job_trk[0+:TRK_W] != job_trk[TRK_W+:TRK_W]);

      // The stash engine's offers go each to its one target
      if (st_snp_valid_i) begin
        assume (st_snp_i[SJF_OP_LSB+:SNP_OP_W] == SNP_STASH_OFFER);
        assume (st_job_trk < NUM_TRK && !offer_out_q[st_job_trk]);
        assume (offer_harts != {NUM_HARTS{1'b0}} &&
                (offer_harts & (offer_harts - 1'b1)) == {NUM_HARTS{1'b0}});
      end

      // Offer completions name the stash source
      if (st_xdone_valid_i) assume (st_xdone_i[XDF_SRC_LSB+:SJS_W] == SJS_STASH);
    end
  end

  // Every snoop goes once to a target of its job, a job completes once and only when every
  // target has answered, and an answer with no snoop out is reported and not counted
  always @(posedge clk) begin
    if (rst_n) begin
      if (snp_sent && !snp_offer) begin
        p_snoop_once :
        assert (snp_trk < NUM_TRK && job_out_q[snp_trk] &&
                targets_q[snp_trk*NUM_HARTS+snp_hart] && !sent_q[snp_trk*NUM_HARTS+snp_hart]);
      end
      if (done_job) begin
        p_done_answered :
        assert (done_trk < NUM_TRK && job_out_q[done_trk] &&
                sent_q[done_trk*NUM_HARTS+:NUM_HARTS] == targets_q[done_trk*NUM_HARTS+:NUM_HARTS] &&
                answered_q[done_trk*NUM_HARTS+:NUM_HARTS] ==
                targets_q[done_trk*NUM_HARTS+:NUM_HARTS]);
      end
      p_stray_reported : assert (hm_err_valid == stray_q);
    end
  end

endmodule
