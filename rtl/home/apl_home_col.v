// Home snoop answer collection

module apl_home_col (
    clk,
    rst_n,
    hm_start_i,
    hm_start_trk_i,
    hm_start_src_i,
    hm_start_empty_i,
    hm_sent_i,
    hm_sent_trk_i,
    hm_sent_hart_i,
    hm_sent_final_i,
    ig_rsp_valid_i,
    ig_rsp_i,
    dt_drsp_valid_i,
    dt_drsp_i,
    hm_xdone_valid_i,
    hm_xdone_ready_o,
    hm_xdone_i,
    hm_sdone_valid_o,
    hm_sdone_o,
    hm_err_valid_o,
    hm_err_trk_o,
    hm_err_hart_o,
    hm_err_more_o,
    hm_exp_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_one_hot.vh"

  input wire clk;
  input wire rst_n;

  // Job loaded into the fan-out
  input wire hm_start_i;
  input wire [TRK_W-1:0] hm_start_trk_i;
  input wire [SJS_W-1:0] hm_start_src_i;
  input wire hm_start_empty_i;

  // Snoop taken by the channel, and whether it was the job's last
  input wire hm_sent_i;
  input wire [TRK_W-1:0] hm_sent_trk_i;
  input wire [HART_W-1:0] hm_sent_hart_i;
  input wire hm_sent_final_i;

  // Answers without data (other RSP in traffic is for the trackers) and with data
  input wire ig_rsp_valid_i;
  input wire [REVT_W-1:0] ig_rsp_i;
  input wire dt_drsp_valid_i;
  input wire [DRSP_W-1:0] dt_drsp_i;

  // Stash offer completions, passed on in cycles without a snoop completion
  input wire hm_xdone_valid_i;
  output wire hm_xdone_ready_o;
  input wire [XDONE_W-1:0] hm_xdone_i;

  output wire hm_sdone_valid_o;
  output wire [SDONE_W-1:0] hm_sdone_o;
  output wire hm_err_valid_o;

  // Tracker and hart of the error, valid only with hm_err_valid_o
  output wire [TRK_W-1:0] hm_err_trk_o;
  output wire [HART_W-1:0] hm_err_hart_o;
  output wire hm_err_more_o;

  // Snoops sent and not answered, indexed {tracker, hart}
  output wire [NUM_TRK*NUM_HARTS-1:0] hm_exp_o;

  // Per-tracker collection state
  reg [NUM_TRK-1:0] hm_pend_q;
  reg [NUM_TRK-1:0] hm_all_sent_q;
  reg [NUM_TRK-1:0] hm_zero_q;
  reg [NUM_TRK*NUM_HARTS-1:0] hm_exp_q;
  reg [NUM_TRK*SJS_W-1:0] hm_src_q;
  reg [NUM_TRK*NUM_HARTS-1:0] hm_imask_q;
  reg [NUM_TRK-1:0] hm_fwd_q;
  reg [NUM_TRK-1:0] hm_data_q;
  reg [NUM_TRK-1:0] hm_dirty_q;

  // Answer decode
  wire hm_rsp_valid;
  wire [TRK_W-1:0] hm_rsp_trk;
  wire [HART_W-1:0] hm_rsp_hart;
  wire [NUM_HARTS-1:0] hm_rsp_hart_oh;
  wire [NUM_TRK-1:0] hm_rsp_trk_oh;
  wire [NUM_TRK-1:0] hm_rsp_due;
  wire hm_rsp_ok;
  wire hm_rsp_bad;
  wire hm_drsp_take;
  wire [TRK_W-1:0] hm_drsp_trk;
  wire [HART_W-1:0] hm_drsp_hart;
  wire [NUM_HARTS-1:0] hm_drsp_hart_oh;
  wire [NUM_TRK-1:0] hm_drsp_trk_oh;
  wire [NUM_TRK-1:0] hm_drsp_due;
  wire hm_drsp_twin;
  wire hm_drsp_ok;
  wire hm_drsp_bad;

  // Event decode
  wire [NUM_TRK-1:0] hm_start_oh;
  wire [NUM_TRK-1:0] hm_sent_oh;
  wire [NUM_HARTS-1:0] hm_sent_hart_oh;

  // Completion
  wire [NUM_TRK-1:0] hm_ready;
  wire [NUM_TRK-1:0] hm_done_grant;
  wire [TRK_W-1:0] hm_done_index;
  wire hm_done_any;
  reg hm_sdone_valid_q;
  reg [SDONE_W-1:0] hm_sdone_q;
  reg hm_err_valid_q;
  reg [TRK_W-1:0] hm_err_trk_q;
  reg [HART_W-1:0] hm_err_hart_q;
  reg hm_err_more_q;

  // Record of the granted tracker
  reg [SJS_W-1:0] hm_sel_src;
  reg [NUM_HARTS-1:0] hm_sel_imask;
  reg hm_sel_fwd;
  reg hm_sel_data;
  reg hm_sel_dirty;

  genvar trk;
  integer slot;

  // Decode the answers
  assign hm_rsp_valid = ig_rsp_valid_i && (ig_rsp_i[REF_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP);
  assign hm_rsp_trk = ig_rsp_i[REF_TRK_LSB+:TRK_W];
  assign hm_rsp_hart = ig_rsp_i[REF_HART_LSB+:HART_W];
  assign hm_rsp_hart_oh = {{(NUM_HARTS - 1) {1'b0}}, 1'b1} << hm_rsp_hart;
  assign hm_rsp_trk_oh = trk_one_hot(hm_rsp_valid && ig_rsp_i[REF_ELIG_LSB], hm_rsp_trk);

  // Data that the array dropped is a stray whatever has gone out since
  assign hm_drsp_take = dt_drsp_i[DRF_TAKE_LSB];
  assign hm_drsp_trk = dt_drsp_i[DRF_TRK_LSB+:TRK_W];
  assign hm_drsp_hart = dt_drsp_i[DRF_HART_LSB+:HART_W];
  assign hm_drsp_hart_oh = {{(NUM_HARTS - 1) {1'b0}}, 1'b1} << hm_drsp_hart;
  assign hm_drsp_trk_oh = trk_one_hot(dt_drsp_valid_i && hm_drsp_take, hm_drsp_trk);

  assign hm_start_oh = trk_one_hot(hm_start_i, hm_start_trk_i);
  assign hm_sent_oh = trk_one_hot(hm_sent_i, hm_sent_trk_i);
  assign hm_sent_hart_oh = {{(NUM_HARTS - 1) {1'b0}}, 1'b1} << hm_sent_hart_i;

  // An answer counts only for a snoop that went out before it arrived and is not answered yet
  assign hm_rsp_ok = |hm_rsp_due;
  assign hm_rsp_bad = hm_rsp_valid && !hm_rsp_ok;

  // Take the data answer as the second when one hart answers twice in a cycle. A SnpResp
  // dropped at arrival does not count, so that the data answer that beat it is still taken.
  assign hm_drsp_twin = hm_rsp_valid && ig_rsp_i[REF_ELIG_LSB] && (hm_rsp_trk == hm_drsp_trk) &&
      (hm_rsp_hart == hm_drsp_hart);
  assign hm_drsp_ok = |hm_drsp_due && !hm_drsp_twin;
  assign hm_drsp_bad = dt_drsp_valid_i && !hm_drsp_ok;

  // Collection rows
  generate
    for (trk = 0; trk < NUM_TRK; trk = trk + 1) begin : g_trk
      wire [NUM_HARTS-1:0] trk_exp;
      wire trk_rsp;
      wire trk_drsp;
      wire [NUM_HARTS-1:0] trk_clear;
      wire [NUM_HARTS-1:0] trk_set;
      wire [NUM_HARTS-1:0] trk_exp_d;
      wire [NUM_HARTS-1:0] trk_gone;
      wire trk_done;

      assign trk_exp = hm_exp_q[trk*NUM_HARTS+:NUM_HARTS];
      assign hm_rsp_due[trk] = hm_rsp_trk_oh[trk] && trk_exp[hm_rsp_hart];
      assign hm_drsp_due[trk] = hm_drsp_trk_oh[trk] && trk_exp[hm_drsp_hart];
      assign trk_rsp = hm_rsp_due[trk];
      assign trk_drsp = hm_drsp_due[trk] && !hm_drsp_twin;
      assign trk_done = hm_done_any && hm_done_grant[trk];

      // Expect a hart from its snoop's send to its answer. Clear the named hart without looking
      // up the expectation, to keep the look-up off the path to hm_zero_q. A bit that is already
      // clear stays clear, and a twin's SnpResp clears the same bit as its data answer.
      assign trk_clear = (hm_rsp_trk_oh[trk] ? hm_rsp_hart_oh : {NUM_HARTS{1'b0}}) |
          (hm_drsp_trk_oh[trk] ? hm_drsp_hart_oh : {NUM_HARTS{1'b0}});
      assign trk_set = hm_sent_oh[trk] ? hm_sent_hart_oh : {NUM_HARTS{1'b0}};
      assign trk_exp_d = (trk_exp & ~trk_clear) | trk_set;

      // Harts that answered I. Mask the named hart with the expectation instead of looking it
      // up, to keep the look-up off the path to hm_imask_q.
      assign trk_gone = trk_exp & (((hm_rsp_trk_oh[trk] && (ig_rsp_i[REF_STATE_LSB] == RESP_I)) ?
          hm_rsp_hart_oh : {NUM_HARTS{1'b0}}) |
          ((hm_drsp_trk_oh[trk] && !hm_drsp_twin && (dt_drsp_i[DRF_STATE_LSB] == RESP_I)) ?
          hm_drsp_hart_oh : {NUM_HARTS{1'b0}}));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hm_exp_q[trk*NUM_HARTS+:NUM_HARTS] <= {NUM_HARTS{1'b0}};
          hm_zero_q[trk] <= 1'b1;
          hm_pend_q[trk] <= 1'b0;
          hm_all_sent_q[trk] <= 1'b0;
        end else begin
          hm_exp_q[trk*NUM_HARTS+:NUM_HARTS] <= trk_exp_d;
          hm_zero_q[trk] <= ~|trk_exp_d;

          // Pending from the load to the completion
          if (hm_start_oh[trk]) begin
            hm_pend_q[trk] <= 1'b1;
          end else if (trk_done) begin
            hm_pend_q[trk] <= 1'b0;
          end

          if (hm_start_oh[trk]) begin
            hm_all_sent_q[trk] <= hm_start_empty_i;
          end else if (hm_sent_oh[trk] && hm_sent_final_i) begin
            hm_all_sent_q[trk] <= 1'b1;
          end else if (trk_done) begin
            hm_all_sent_q[trk] <= 1'b0;
          end
        end
      end

      // Summaries start empty with the job
      always @(posedge clk) begin
        if (hm_start_oh[trk]) begin
          hm_src_q[trk*SJS_W+:SJS_W] <= hm_start_src_i;
          hm_imask_q[trk*NUM_HARTS+:NUM_HARTS] <= {NUM_HARTS{1'b0}};
          hm_fwd_q[trk] <= 1'b0;
          hm_data_q[trk] <= 1'b0;
          hm_dirty_q[trk] <= 1'b0;
        end else begin
          hm_imask_q[trk*NUM_HARTS+:NUM_HARTS] <= hm_imask_q[trk*NUM_HARTS+:NUM_HARTS] | trk_gone;
          hm_fwd_q[trk] <= hm_fwd_q[trk] || (trk_rsp && ig_rsp_i[REF_FWD_LSB]) ||
              (trk_drsp && dt_drsp_i[DRF_FWD_LSB]);
          hm_data_q[trk] <= hm_data_q[trk] || trk_drsp;
          hm_dirty_q[trk] <= hm_dirty_q[trk] || (trk_drsp && dt_drsp_i[DRF_DIRTY_LSB]);
        end
      end

      // Complete once every snoop went out and every answer is in
      assign hm_ready[trk] = hm_pend_q[trk] && hm_all_sent_q[trk] && hm_zero_q[trk];
    end
  endgenerate

  // Report one completion a cycle
  apl_rr_arb #(
      .NUM_REQ(NUM_TRK)
  ) u_done_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (hm_ready),
      .accept_i     (hm_done_any),
      .grant_o      (hm_done_grant),
      .grant_index_o(hm_done_index),
      .grant_valid_o(hm_done_any)
  );

  // Select the granted record with the one-hot grant
  always @* begin
    hm_sel_src   = {SJS_W{1'b0}};
    hm_sel_imask = {NUM_HARTS{1'b0}};
    hm_sel_fwd   = 1'b0;
    hm_sel_data  = 1'b0;
    hm_sel_dirty = 1'b0;
    for (slot = 0; slot < NUM_TRK; slot = slot + 1) begin
      hm_sel_src = hm_sel_src | (hm_src_q[slot*SJS_W+:SJS_W] & {SJS_W{hm_done_grant[slot]}});
      hm_sel_imask = hm_sel_imask |
          (hm_imask_q[slot*NUM_HARTS+:NUM_HARTS] & {NUM_HARTS{hm_done_grant[slot]}});
      hm_sel_fwd = hm_sel_fwd | (hm_fwd_q[slot] & hm_done_grant[slot]);
      hm_sel_data = hm_sel_data | (hm_data_q[slot] & hm_done_grant[slot]);
      hm_sel_dirty = hm_sel_dirty | (hm_dirty_q[slot] & hm_done_grant[slot]);
    end
  end

  assign hm_xdone_ready_o = !hm_done_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hm_sdone_valid_q <= 1'b0;
    end else begin
      hm_sdone_valid_q <= hm_done_any || hm_xdone_valid_i;
    end
  end

  always @(posedge clk) begin
    if (!hm_done_any && hm_xdone_valid_i) begin
      hm_sdone_q <= hm_xdone_i;
    end else if (hm_done_any) begin
      hm_sdone_q[SDF_TRK_LSB+:TRK_W] <= hm_done_index;
      hm_sdone_q[SDF_SRC_LSB+:SJS_W] <= hm_sel_src;
      hm_sdone_q[SDF_IMASK_LSB+:NUM_HARTS] <= hm_sel_imask;
      hm_sdone_q[SDF_FWD_LSB] <= hm_sel_fwd;
      hm_sdone_q[SDF_DATA_LSB] <= hm_sel_data;
      hm_sdone_q[SDF_DIRTY_LSB] <= hm_sel_dirty;
    end
  end

  assign hm_sdone_valid_o = hm_sdone_valid_q;
  assign hm_sdone_o = hm_sdone_q;

  // Report an answer that was not due, the one without data in full when both are
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hm_err_valid_q <= 1'b0;
      hm_err_more_q  <= 1'b0;
    end else begin
      hm_err_valid_q <= hm_rsp_bad || hm_drsp_bad;
      hm_err_more_q  <= hm_rsp_bad && hm_drsp_bad;
    end
  end

  // Load the record on any data answer, to keep the due check off its enable. It is read only
  // with the error flag.
  always @(posedge clk) begin
    if (hm_rsp_bad) begin
      hm_err_trk_q  <= hm_rsp_trk;
      hm_err_hart_q <= hm_rsp_hart;
    end else if (dt_drsp_valid_i) begin
      hm_err_trk_q  <= hm_drsp_trk;
      hm_err_hart_q <= hm_drsp_hart;
    end
  end

  assign hm_err_valid_o = hm_err_valid_q;
  assign hm_err_trk_o   = hm_err_trk_q;
  assign hm_err_hart_o  = hm_err_hart_q;
  assign hm_err_more_o  = hm_err_more_q;
  assign hm_exp_o       = hm_exp_q;

endmodule
