// Stash offer engine

module apl_stash (
    clk,
    rst_n,
    tp_start_valid_i,
    tp_start_i,
    rspo_valid_i,
    rspo_flit_i,
    ig_rsp_valid_i,
    ig_rsp_i,
    st_snp_valid_o,
    hm_st_snp_ready_i,
    st_snp_o,
    st_xdone_valid_o,
    hm_xdone_ready_i,
    st_xdone_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_one_hot.vh"

  // Offer states of a tracker
  localparam integer OST_W = 3;
  localparam [OST_W-1:0] OST_IDLE = 3'd0;
  localparam [OST_W-1:0] OST_ARMED = 3'd1;
  localparam [OST_W-1:0] OST_DUE = 3'd2;
  localparam [OST_W-1:0] OST_OFFERED = 3'd3;
  localparam [OST_W-1:0] OST_ANSWERED = 3'd4;

  // Line and target kept per tracker
  localparam integer REC_W = LINE_W + HART_W;

  input wire clk;
  input wire rst_n;

  // Tracker starts
  input wire tp_start_valid_i;
  input wire [START_W-1:0] tp_start_i;

  // RSP out as it leaves the slice, for the producer's Comp, and RSP in events, for the
  // target's answer. Only opcodes, harts, transactions and trackers are read.
  input wire rspo_valid_i;
  input wire [RSPO_FLIT_W-1:0] rspo_flit_i;
  input wire ig_rsp_valid_i;
  input wire [REVT_W-1:0] ig_rsp_i;

  // Offers to the snoop fan-out
  output wire st_snp_valid_o;
  input wire hm_st_snp_ready_i;
  output reg [SJOB_W-1:0] st_snp_o;

  // Offer completions to the trackers
  output wire st_xdone_valid_o;
  input wire hm_xdone_ready_i;
  output reg [XDONE_W-1:0] st_xdone_o;

  reg [NUM_TRK*OST_W-1:0] st_state_q;
  reg [NUM_TRK-1:0] st_accept_q;
  reg [NUM_TRK*HART_W-1:0] st_hart_q;
  reg [NUM_TRK*TXN_W-1:0] st_txn_q;
  reg [NUM_TRK*HART_W-1:0] st_target_q;

  // Stash starts
  wire st_arm;
  wire [TRK_W-1:0] st_arm_trk;
  wire [NUM_TRK-1:0] st_arm_oh;
  wire [NUM_TRK-1:0] st_start_oh;

  // Comp seen at the port, registered
  reg st_comp_valid_q;
  reg [TRK_W-1:0] st_comp_trk_q;
  reg [HART_W-1:0] st_comp_hart_q;
  reg [TXN_W-1:0] st_comp_txn_q;

  // Answer seen at RSP in, registered
  reg st_ans_valid_q;
  reg [TRK_W-1:0] st_ans_trk_q;
  reg [HART_W-1:0] st_ans_hart_q;
  reg st_ans_accept_q;
  wire [RSPI_OP_W-1:0] st_rsp_op;

  // Offer pick, record read and job
  wire [NUM_TRK-1:0] st_due;
  wire [NUM_TRK-1:0] st_pick_grant;
  wire [TRK_W-1:0] st_pick_index;
  wire st_pick_any;
  wire st_pick_take;
  reg st_pick_valid_q;
  reg [TRK_W-1:0] st_pick_trk_q;
  wire st_read;
  reg st_job_valid_q;
  reg [TRK_W-1:0] st_job_trk_q;
  wire [REC_W-1:0] st_rec;
  wire st_job_sent;

  // Completion pick
  wire [NUM_TRK-1:0] st_answered;
  wire [NUM_TRK-1:0] st_done_grant;
  wire [TRK_W-1:0] st_done_index;
  wire st_done_any;
  wire st_done_take;
  reg st_xdone_valid_q;
  reg st_done_accept;

  genvar trk;
  integer slot;

  // Arm a tracker that starts a stash flow
  assign st_arm = tp_start_valid_i && (tp_start_i[STF_MODE_LSB+:STM_W] == STM_ACTIVE) &&
      (tp_start_i[STF_OP_LSB+:REQ_OP_W] == REQ_STASH) && !tp_start_i[STF_ERR_LSB];
  assign st_arm_trk = tp_start_i[STF_TRK_LSB+:TRK_W];
  assign st_arm_oh = trk_one_hot(st_arm, st_arm_trk);
  assign st_start_oh = trk_one_hot(tp_start_valid_i, st_arm_trk);

  // Register the Comps leaving the slice and the answers arriving
  assign st_rsp_op = ig_rsp_i[REF_OP_LSB+:RSPI_OP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_comp_valid_q <= 1'b0;
      st_comp_trk_q <= {TRK_W{1'b0}};
      st_comp_hart_q <= {HART_W{1'b0}};
      st_comp_txn_q <= {TXN_W{1'b0}};
      st_ans_valid_q <= 1'b0;
      st_ans_trk_q <= {TRK_W{1'b0}};
      st_ans_hart_q <= {HART_W{1'b0}};
      st_ans_accept_q <= 1'b0;
    end else begin
      st_comp_valid_q <= rspo_valid_i && (rspo_flit_i[RSPOF_OP_LSB+:RSPO_OP_W] == RSPO_COMP);
      st_comp_trk_q <= rspo_flit_i[RSPOF_TRK_LSB+:TRK_W];
      st_comp_hart_q <= rspo_flit_i[RSPOF_HART_LSB+:HART_W];
      st_comp_txn_q <= rspo_flit_i[RSPOF_TXN_LSB+:TXN_W];
      st_ans_valid_q <= ig_rsp_valid_i &&
          ((st_rsp_op == RSPI_STASH_ACCEPT) || (st_rsp_op == RSPI_STASH_DECLINE));
      st_ans_trk_q <= ig_rsp_i[REF_TRK_LSB+:TRK_W];
      st_ans_hart_q <= ig_rsp_i[REF_HART_LSB+:HART_W];
      st_ans_accept_q <= (st_rsp_op == RSPI_STASH_ACCEPT);
    end
  end

  // Offer state of each tracker
  generate
    for (trk = 0; trk < NUM_TRK; trk = trk + 1) begin : g_trk
      localparam [TRK_W-1:0] INDEX = trk;
      wire [OST_W-1:0] trk_state;
      wire trk_comp;
      wire trk_ans;

      assign trk_state = st_state_q[trk*OST_W+:OST_W];

      // The Comp must name this tracker and the producer's own transaction, because ingress
      // sends Comps of its own that carry no tracker
      assign trk_comp = st_comp_valid_q && (st_comp_trk_q == INDEX) &&
          (st_comp_hart_q == st_hart_q[trk*HART_W+:HART_W]) &&
          (st_comp_txn_q == st_txn_q[trk*TXN_W+:TXN_W]);
      // Only the target of the offer answers it. An answer from another hart, or naming a
      // tracker with no offer out, is dropped.
      assign trk_ans = st_ans_valid_q && (st_ans_trk_q == INDEX) &&
          (st_ans_hart_q == st_target_q[trk*HART_W+:HART_W]);

      assign st_due[trk] = (trk_state == OST_DUE);
      assign st_answered[trk] = (trk_state == OST_ANSWERED);

      // Copy the producer, transaction and target at every start of an idle tracker. They are
      // read only once the tracker is armed, and the arm comes late, so it steers the state alone.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_hart_q[trk*HART_W+:HART_W] <= {HART_W{1'b0}};
          st_txn_q[trk*TXN_W+:TXN_W] <= {TXN_W{1'b0}};
          st_target_q[trk*HART_W+:HART_W] <= {HART_W{1'b0}};
        end else if (st_start_oh[trk] && (trk_state == OST_IDLE)) begin
          st_hart_q[trk*HART_W+:HART_W] <= tp_start_i[STF_HART_LSB+:HART_W];
          st_txn_q[trk*TXN_W+:TXN_W] <= tp_start_i[STF_TXN_LSB+:TXN_W];
          st_target_q[trk*HART_W+:HART_W] <= tp_start_i[STF_TARGET_LSB+:HART_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_state_q[trk*OST_W+:OST_W] <= OST_IDLE;
          st_accept_q[trk] <= 1'b0;
        end else begin
          case (trk_state)
            OST_IDLE: begin
              if (st_arm_oh[trk]) begin
                st_state_q[trk*OST_W+:OST_W] <= OST_ARMED;
              end
            end
            OST_ARMED: begin
              if (trk_comp) begin
                st_state_q[trk*OST_W+:OST_W] <= OST_DUE;
              end
            end
            OST_DUE: begin
              if (st_pick_take && st_pick_grant[trk]) begin
                st_state_q[trk*OST_W+:OST_W] <= OST_OFFERED;
              end
            end
            OST_OFFERED: begin
              if (trk_ans) begin
                st_state_q[trk*OST_W+:OST_W] <= OST_ANSWERED;
                st_accept_q[trk] <= st_ans_accept_q;
              end
            end
            OST_ANSWERED: begin
              if (st_done_take && st_done_grant[trk]) begin
                st_state_q[trk*OST_W+:OST_W] <= OST_IDLE;
              end
            end
            default: begin
              st_state_q[trk*OST_W+:OST_W] <= OST_IDLE;
            end
          endcase
        end
      end
    end
  endgenerate

  // Keep the line and the target until the offer goes out
  apl_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(NUM_TRK)
  ) u_rec (
      .clk    (clk),
      .re_i   (st_read),
      .raddr_i(st_pick_trk_q),
      .rdata_o(st_rec),
      .we_i   (st_arm),
      .waddr_i(st_arm_trk),
      .wdata_i({tp_start_i[STF_LINE_LSB+:LINE_W], tp_start_i[STF_TARGET_LSB+:HART_W]})
  );

  // Pick one due offer, then read its record, then hold the job until the fan-out takes it
  apl_rr_arb #(
      .NUM_REQ(NUM_TRK)
  ) u_pick_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (st_due),
      .accept_i     (st_pick_take),
      .grant_o      (st_pick_grant),
      .grant_index_o(st_pick_index),
      .grant_valid_o(st_pick_any)
  );

  assign st_job_sent = st_job_valid_q && hm_st_snp_ready_i;
  assign st_read = st_pick_valid_q && (!st_job_valid_q || st_job_sent);
  assign st_pick_take = st_pick_any && (!st_pick_valid_q || st_read);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_pick_valid_q <= 1'b0;
      st_pick_trk_q <= {TRK_W{1'b0}};
      st_job_valid_q <= 1'b0;
      st_job_trk_q <= {TRK_W{1'b0}};
    end else begin
      if (st_pick_take) begin
        st_pick_valid_q <= 1'b1;
        st_pick_trk_q   <= st_pick_index;
      end else if (st_read) begin
        st_pick_valid_q <= 1'b0;
      end
      if (st_read) begin
        st_job_valid_q <= 1'b1;
        st_job_trk_q   <= st_pick_trk_q;
      end else if (st_job_sent) begin
        st_job_valid_q <= 1'b0;
      end
    end
  end

  // Build the offer for the target alone
  assign st_snp_valid_o = st_job_valid_q;

  always @* begin
    st_snp_o = {SJOB_W{1'b0}};
    st_snp_o[SJF_TRK_LSB+:TRK_W] = st_job_trk_q;
    st_snp_o[SJF_OP_LSB+:SNP_OP_W] = SNP_STASH_OFFER;
    st_snp_o[SJF_LINE_LSB+:LINE_W] = st_rec[HART_W+:LINE_W];
    st_snp_o[SJF_HARTS_LSB+:NUM_HARTS] = {{(NUM_HARTS - 1) {1'b0}}, 1'b1} << st_rec[0+:HART_W];
  end

  // Report answered offers one at a time
  apl_rr_arb #(
      .NUM_REQ(NUM_TRK)
  ) u_done_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (st_answered),
      .accept_i     (st_done_take),
      .grant_o      (st_done_grant),
      .grant_index_o(st_done_index),
      .grant_valid_o(st_done_any)
  );

  assign st_done_take = st_done_any && (!st_xdone_valid_q || hm_xdone_ready_i);

  always @* begin
    st_done_accept = 1'b0;
    for (slot = 0; slot < NUM_TRK; slot = slot + 1) begin
      st_done_accept = st_done_accept | (st_accept_q[slot] & st_done_grant[slot]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_xdone_valid_q <= 1'b0;
      st_xdone_o <= {XDONE_W{1'b0}};
    end else if (st_done_take) begin
      st_xdone_valid_q <= 1'b1;
      st_xdone_o <= {XDONE_W{1'b0}};
      st_xdone_o[XDF_TRK_LSB+:TRK_W] <= st_done_index;
      st_xdone_o[XDF_SRC_LSB+:SJS_W] <= SJS_STASH;
      st_xdone_o[XDF_ACCEPT_LSB] <= st_done_accept;
    end else if (hm_xdone_ready_i) begin
      st_xdone_valid_q <= 1'b0;
    end
  end

  assign st_xdone_valid_o = st_xdone_valid_q;

endmodule
