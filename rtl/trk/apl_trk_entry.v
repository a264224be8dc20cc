// One tracker

module apl_trk_entry #(
    parameter integer ENTRY  = 0,
    parameter integer AMO_EN = 1
) (
    clk,
    rst_n,
    trk_taken_i,
    trk_start_i,
    trk_done_direct_i,
    tp_start_i,
    trk_line_i,
    trk_wake_line_i,
    trk_wake_set_i,
    trk_wake_wbb_i,
    trk_take_load_i,
    trk_ack_i,
    trk_sdone_i,
    hm_sdone_i,
    trk_ddone_i,
    dt_ddone_i,
    trk_mdone_i,
    mem_mdone_i,
    trk_edone_i,
    trk_edone_kind_i,
    trk_rel_i,
    trk_rel_fast_i,
    trk_read_direct_i,
    trk_wfail_i,
    trk_wfail_start_i,
    trk_ret_i,
    mem_ret_err_i,
    trk_op_req_o,
    trk_op_o,
    trk_op_load_i,
    trk_rspo_req_o,
    trk_rspo_o,
    trk_rspo_load_i,
    trk_snp_req_o,
    trk_snp_o,
    trk_snp_load_i,
    trk_djob_req_o,
    trk_djob_o,
    trk_djob_load_i,
    trk_djob_sent_i,
    trk_mjob_req_o,
    trk_mjob_o,
    trk_mjob_load_i,
    trk_rel_req_o,
    trk_rel_load_i,
    trk_ack_last_o,
    trk_ack_wait_o,
    trk_ack_hart_o,
    trk_wfail_seen_o,
    trk_hold_o,
    trk_startable_o,
    trk_updating_o,
    trk_mem_wait_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam [TRK_W-1:0] SELF = ENTRY[TRK_W-1:0];

  // Cycles from a B response on the memory port to its failed-write report
  localparam integer WFAIL_LAG = 3;

  // Tracker states
  localparam integer EST_W = 4;
  localparam [EST_W-1:0] EST_FREE = 4'd0;
  localparam [EST_W-1:0] EST_RSV = 4'd1;
  localparam [EST_W-1:0] EST_PIPE = 4'd2;
  localparam [EST_W-1:0] EST_WAIT_LINE = 4'd3;
  localparam [EST_W-1:0] EST_WAIT_SET = 4'd4;
  localparam [EST_W-1:0] EST_WAIT_WBB = 4'd5;
  localparam [EST_W-1:0] EST_REPLAY = 4'd6;
  localparam [EST_W-1:0] EST_ACTIVE = 4'd7;
  localparam [EST_W-1:0] EST_DONE = 4'd8;
  localparam [EST_W-1:0] EST_REL = 4'd9;
  localparam [EST_W-1:0] EST_REL_SENT = 4'd10;
  localparam [EST_W-1:0] EST_FREEING = 4'd11;

  input wire clk;
  input wire rst_n;

  // Take, start and wakeups
  input wire trk_taken_i;
  input wire trk_start_i;
  input wire trk_done_direct_i;
  input wire [START_W-1:0] tp_start_i;
  input wire [LINE_W-1:0] trk_line_i;
  input wire trk_wake_line_i;
  input wire trk_wake_set_i;
  input wire trk_wake_wbb_i;

  // Take's line loaded into the CAM, in the cycle after the take
  input wire trk_take_load_i;

  // Completions
  input wire trk_ack_i;
  input wire trk_sdone_i;
  input wire [SDONE_W-1:0] hm_sdone_i;
  input wire trk_ddone_i;
  input wire [DDONE_W-1:0] dt_ddone_i;
  input wire trk_mdone_i;
  input wire [MDONE_W-1:0] mem_mdone_i;
  input wire trk_edone_i;
  input wire [EDK_W-1:0] trk_edone_kind_i;
  input wire trk_rel_i;
  input wire trk_rel_fast_i;
  input wire trk_read_direct_i;

  // Failed write of the tracker's line, and of the line of this cycle's start
  input wire trk_wfail_i;
  input wire trk_wfail_start_i;

  // Retirement of a write of the tracker's line, and its result
  input wire trk_ret_i;
  input wire mem_ret_err_i;

  // Requests onto the issue ports
  output wire trk_op_req_o;
  output reg [OP_W-1:0] trk_op_o;
  input wire trk_op_load_i;
  output wire trk_rspo_req_o;
  output wire [RSPO_FLIT_W-1:0] trk_rspo_o;
  input wire trk_rspo_load_i;
  output wire trk_snp_req_o;
  output wire [SJOB_W-1:0] trk_snp_o;
  input wire trk_snp_load_i;
  output wire trk_djob_req_o;
  output wire [DJOB_W-1:0] trk_djob_o;
  input wire trk_djob_load_i;
  input wire trk_djob_sent_i;
  output wire trk_mjob_req_o;
  output wire [MJOB_W-1:0] trk_mjob_o;
  input wire trk_mjob_load_i;
  output wire trk_rel_req_o;
  input wire trk_rel_load_i;
  output wire trk_ack_last_o;

  // CompAck still owed, and the hart that owes it
  output wire trk_ack_wait_o;
  output wire [HART_W-1:0] trk_ack_hart_o;

  // Failed write of the line seen since the take
  output wire trk_wfail_seen_o;

  // State for the checker
  output wire trk_hold_o;
  output wire trk_startable_o;
  output wire trk_updating_o;
  output wire trk_mem_wait_o;

  reg [EST_W-1:0] en_state_q;
  reg [EST_W-1:0] en_state_d;

  // Request, kept for replays
  reg [REQ_OP_W-1:0] en_op_q;
  reg [HART_W-1:0] en_hart_q;
  reg [TXN_W-1:0] en_txn_q;
  reg en_granted_q;
  reg [HART_W-1:0] en_target_q;
  reg [PART_W-1:0] en_part_q;
  reg [PART_W-1:0] en_apart_q;
  reg [MASK_W-1:0] en_mask_q;

  wire [STM_W-1:0] en_start_mode;
  wire en_start_plan;
  wire en_start_first;
  wire en_updated;
  wire en_active;
  wire en_finished;
  wire en_dirupd_req;
  wire en_flow_rspo_req;
  wire [WAY_W-1:0] en_way;
  wire [HST_W-1:0] en_dstate;
  wire [NUM_HARTS-1:0] en_dsharers;
  wire [REQ_OP_W-1:0] en_start_op;
  wire en_start_clean;
  wire en_clean;
  wire en_start_keep;
  wire en_wfail;
  reg [WFAIL_LAG-2:0] en_known_wait_q;
  reg en_line_known_q;
  reg en_wfail_q;
  wire en_wfail_now;

  wire en_opnd_stored;
  wire en_opnd_ok;
  wire en_expect_req;
  wire en_expect_busy;
  wire en_pull_req;
  wire en_flow_djob_req;
  wire [DJOB_W-1:0] en_flow_djob;
  wire [RSPO_FLIT_W-1:0] en_flow_rspo;
  reg [DJOB_W-1:0] en_expect_job;
  reg [RSPO_FLIT_W-1:0] en_pull_flit;
  wire en_flow_ack_last;
  wire en_flow_ack_wait;

  function automatic is_clean;
    input [REQ_OP_W-1:0] op;
    begin
      is_clean = (op == REQ_CLEAN_SHARED) || (op == REQ_CLEAN_INVALID) || (op == REQ_MAKE_INVALID);
    end
  endfunction

  // Cleans that keep a failed write from their decode, unlike MakeInvalid
  function automatic is_clean_write;
    input [REQ_OP_W-1:0] op;
    begin
      is_clean_write = (op == REQ_CLEAN_SHARED) || (op == REQ_CLEAN_INVALID);
    end
  endfunction

  // Decode the start
  assign en_start_mode = tp_start_i[STF_MODE_LSB+:STM_W];
  assign en_start_plan = trk_start_i && (en_start_mode != STM_UPDATED);
  assign en_start_first = (en_state_q == EST_RSV);
  assign en_updated = trk_start_i && (en_start_mode == STM_UPDATED);
  assign en_active = (en_state_q == EST_ACTIVE);

  // Move between states
  always @* begin
    en_state_d = en_state_q;
    case (en_state_q)
      EST_FREE: begin
        if (trk_taken_i) begin
          en_state_d = EST_RSV;
        end
      end
      EST_RSV, EST_PIPE: begin
        if (en_start_plan) begin
          case (en_start_mode)
            STM_ACTIVE: en_state_d = EST_ACTIVE;
            STM_WAIT_LINE: en_state_d = trk_wake_line_i ? EST_REPLAY : EST_WAIT_LINE;
            STM_WAIT_SET: en_state_d = trk_wake_set_i ? EST_REPLAY : EST_WAIT_SET;
            STM_WAIT_WBB: en_state_d = trk_wake_wbb_i ? EST_REPLAY : EST_WAIT_WBB;
            default: en_state_d = trk_done_direct_i ? EST_FREEING : EST_DONE;
          endcase
        end
      end
      EST_WAIT_LINE: begin
        if (trk_wake_line_i) begin
          en_state_d = EST_REPLAY;
        end
      end
      EST_WAIT_SET: begin
        if (trk_wake_set_i) begin
          en_state_d = EST_REPLAY;
        end
      end
      EST_WAIT_WBB: begin
        if (trk_wake_wbb_i) begin
          en_state_d = EST_REPLAY;
        end
      end
      EST_REPLAY: begin
        if (trk_op_load_i) begin
          en_state_d = EST_PIPE;
        end
      end
      EST_ACTIVE: begin
        if (en_finished && en_opnd_ok) begin
          en_state_d = trk_rel_fast_i ? EST_REL_SENT : EST_REL;
        end
      end
      EST_DONE: begin
        if (trk_rspo_load_i && !en_pull_req) begin
          en_state_d = EST_REL;
        end
      end
      EST_REL: begin
        if (trk_rel_load_i) begin
          en_state_d = EST_REL_SENT;
        end
      end
      EST_REL_SENT, EST_FREEING: begin
        if (trk_rel_i) begin
          en_state_d = EST_FREE;
        end
      end
      default: begin
        en_state_d = EST_FREE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_state_q <= EST_FREE;
    end else begin
      en_state_q <= en_state_d;
    end
  end

  // Keep the request from its first start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_op_q <= {REQ_OP_W{1'b0}};
      en_hart_q <= {HART_W{1'b0}};
      en_txn_q <= {TXN_W{1'b0}};
      en_granted_q <= 1'b0;
      en_target_q <= {HART_W{1'b0}};
      en_part_q <= {PART_W{1'b0}};
      en_apart_q <= {PART_W{1'b0}};
      en_mask_q <= {MASK_W{1'b0}};
    end else if (en_start_plan && en_start_first) begin
      en_op_q <= tp_start_i[STF_OP_LSB+:REQ_OP_W];
      en_hart_q <= tp_start_i[STF_HART_LSB+:HART_W];
      en_txn_q <= tp_start_i[STF_TXN_LSB+:TXN_W];
      en_granted_q <= tp_start_i[STF_GRANTED_LSB];
      en_target_q <= tp_start_i[STF_TARGET_LSB+:HART_W];
      en_part_q <= tp_start_i[STF_PART_LSB+:PART_W];
      en_apart_q <= tp_start_i[STF_APART_LSB+:PART_W];
      en_mask_q <= tp_start_i[STF_MASK_LSB+:MASK_W];
    end
  end

  // Note the failed writes of the line from the fourth cycle after the take on. A failure is
  // reported WFAIL_LAG cycles after its B response, so an earlier report belongs to a response
  // taken by the decode, which the request does not wait for. The CAM holds the line by then.
  assign en_wfail_now = en_line_known_q && trk_wfail_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_known_wait_q <= {(WFAIL_LAG - 1) {1'b0}};
      en_line_known_q <= 1'b0;
      en_wfail_q <= 1'b0;
    end else if (trk_taken_i) begin
      en_known_wait_q <= {(WFAIL_LAG - 1) {1'b0}};
      en_line_known_q <= 1'b0;
      en_wfail_q <= 1'b0;
    end else begin
      en_known_wait_q <= {en_known_wait_q[WFAIL_LAG-3:0], trk_take_load_i};
      if (en_known_wait_q[WFAIL_LAG-2]) begin
        en_line_known_q <= 1'b1;
      end
      if (en_wfail_now) begin
        en_wfail_q <= 1'b1;
      end
    end
  end

  assign trk_wfail_seen_o = en_wfail_q || en_wfail_now;

  // Fail the Comp of a clean whose line had a write fail while the clean may wait for it. A
  // CleanShared or CleanInvalid carries every failure since its take into each plan, because
  // the flow loads its error afresh at every start. A MakeInvalid fails only on a write that
  // its own active start waits for.
  assign en_start_op = tp_start_i[STF_OP_LSB+:REQ_OP_W];
  assign en_start_clean = (en_start_mode == STM_ACTIVE) && is_clean(en_start_op);
  assign en_start_keep = is_clean_write(en_start_op) && trk_wfail_seen_o;
  assign en_clean = is_clean(en_op_q);
  assign en_wfail = en_start_plan ? ((trk_wfail_start_i && en_start_clean) || en_start_keep) :
      (trk_wfail_i && en_active && en_clean);

  // Pull the operand of an atomic once from its first start, active or waiting. The expectation
  // goes to the data array ahead of every job of the flow, and DataPull follows once it is there.
  generate
    if (AMO_EN != 0) begin : g_operand
      // Operand states, from the first start until the tracker is taken again
      localparam integer OPS_W = 3;
      localparam [OPS_W-1:0] OPS_NONE = 3'd0;
      localparam [OPS_W-1:0] OPS_EXPECT = 3'd1;
      localparam [OPS_W-1:0] OPS_EXPECT_SENT = 3'd2;
      localparam [OPS_W-1:0] OPS_PULL = 3'd3;
      localparam [OPS_W-1:0] OPS_WAIT = 3'd4;
      localparam [OPS_W-1:0] OPS_STORED = 3'd5;

      reg [OPS_W-1:0] en_opnd_q;
      wire en_opnd_arrived;

      assign en_opnd_arrived = trk_ddone_i && (dt_ddone_i[DDF_KIND_LSB+:DJK_W] == DJK_EXP_AMO);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_opnd_q <= OPS_NONE;
        end else if (trk_taken_i) begin
          en_opnd_q <= OPS_NONE;
        end else if (en_start_plan && en_start_first) begin
          en_opnd_q <= ((en_start_op == REQ_ATOMIC) && (en_start_mode != STM_DONE)) ? OPS_EXPECT :
              OPS_NONE;
        end else begin
          case (en_opnd_q)
            OPS_EXPECT: begin
              if (trk_djob_load_i) begin
                en_opnd_q <= OPS_EXPECT_SENT;
              end
            end
            OPS_EXPECT_SENT: begin
              if (trk_djob_sent_i) begin
                en_opnd_q <= OPS_PULL;
              end
            end
            OPS_PULL: begin
              if (trk_rspo_load_i) begin
                en_opnd_q <= OPS_WAIT;
              end
            end
            OPS_WAIT: begin
              if (en_opnd_arrived) begin
                en_opnd_q <= OPS_STORED;
              end
            end
            default: begin
              en_opnd_q <= en_opnd_q;
            end
          endcase
        end
      end

      assign en_opnd_stored = (en_opnd_q == OPS_STORED);
      assign en_opnd_ok = (en_opnd_q == OPS_NONE) || en_opnd_stored;
      assign en_expect_req = (en_opnd_q == OPS_EXPECT);
      assign en_expect_busy = en_expect_req || (en_opnd_q == OPS_EXPECT_SENT);
      assign en_pull_req = (en_opnd_q == OPS_PULL);
    end else begin : g_no_operand
      assign en_opnd_stored = 1'b0;
      assign en_opnd_ok = 1'b1;
      assign en_expect_req = 1'b0;
      assign en_expect_busy = 1'b0;
      assign en_pull_req = 1'b0;
    end
  endgenerate

  always @* begin
    en_expect_job = {DJOB_W{1'b0}};
    en_expect_job[DJF_KIND_LSB+:DJK_W] = DJK_EXP_AMO;
    en_expect_job[DJF_TRK_LSB+:TRK_W] = SELF;
    en_expect_job[DJF_HART_LSB+:HART_W] = en_hart_q;
  end

  always @* begin
    en_pull_flit = {RSPO_FLIT_W{1'b0}};
    en_pull_flit[RSPOF_OP_LSB+:RSPO_OP_W] = RSPO_DATA_PULL;
    en_pull_flit[RSPOF_HART_LSB+:HART_W] = en_hart_q;
    en_pull_flit[RSPOF_TXN_LSB+:TXN_W] = en_txn_q;
    en_pull_flit[RSPOF_TRK_LSB+:TRK_W] = SELF;
    en_pull_flit[RSPOF_GRANT_LSB+:GRANT_W] = GRANT_NONE;
  end

  // Steps of the active flow
  apl_trk_flow #(
      .ENTRY (ENTRY),
      .AMO_EN(AMO_EN)
  ) u_flow (
      .clk              (clk),
      .rst_n            (rst_n),
      .trk_plan_i       (en_start_plan),
      .trk_read_sent_i  (trk_read_direct_i),
      .trk_wfail_i      (en_wfail),
      .trk_active_i     (en_active),
      .trk_updated_i    (en_updated),
      .tp_start_i       (tp_start_i),
      .trk_hart_i       (en_hart_q),
      .trk_txn_i        (en_txn_q),
      .trk_line_i       (trk_line_i),
      .trk_operand_i    (en_opnd_stored),
      .trk_ack_i        (trk_ack_i),
      .trk_sdone_i      (trk_sdone_i),
      .hm_sdone_i       (hm_sdone_i),
      .trk_ddone_i      (trk_ddone_i),
      .dt_ddone_i       (dt_ddone_i),
      .trk_mdone_i      (trk_mdone_i),
      .mem_mdone_i      (mem_mdone_i),
      .trk_ret_i        (trk_ret_i),
      .mem_ret_err_i    (mem_ret_err_i),
      .trk_edone_i      (trk_edone_i),
      .trk_edone_kind_i (trk_edone_kind_i),
      .trk_dirupd_req_o (en_dirupd_req),
      .trk_dirupd_load_i(trk_op_load_i),
      .trk_way_o        (en_way),
      .trk_dstate_o     (en_dstate),
      .trk_dsharers_o   (en_dsharers),
      .trk_rspo_req_o   (en_flow_rspo_req),
      .trk_rspo_o       (en_flow_rspo),
      .trk_rspo_load_i  (trk_rspo_load_i && !en_pull_req),
      .trk_snp_req_o    (trk_snp_req_o),
      .trk_snp_o        (trk_snp_o),
      .trk_snp_load_i   (trk_snp_load_i),
      .trk_djob_req_o   (en_flow_djob_req),
      .trk_djob_o       (en_flow_djob),
      .trk_djob_load_i  (trk_djob_load_i && !en_expect_busy),
      .trk_djob_sent_i  (trk_djob_sent_i && !en_expect_busy),
      .trk_mjob_req_o   (trk_mjob_req_o),
      .trk_mjob_o       (trk_mjob_o),
      .trk_mjob_load_i  (trk_mjob_load_i),
      .trk_finished_o   (en_finished),
      .trk_ack_last_o   (en_flow_ack_last),
      .trk_ack_wait_o   (en_flow_ack_wait),
      .trk_ack_hart_o   (trk_ack_hart_o),
      .trk_updating_o   (trk_updating_o),
      .trk_mem_wait_o   (trk_mem_wait_o)
  );

  // Comp of a request completed at S4, sent with the grant and error of its start
  assign trk_rspo_req_o = en_pull_req || en_flow_rspo_req || (en_state_q == EST_DONE);
  assign trk_rspo_o = en_pull_req ? en_pull_flit : en_flow_rspo;

  // Hold the flow's data jobs until the operand expectation is sent
  assign trk_djob_req_o = en_expect_req || (en_flow_djob_req && !en_expect_busy);
  assign trk_djob_o = en_expect_req ? en_expect_job : en_flow_djob;

  assign trk_ack_last_o = en_flow_ack_last && en_opnd_ok;

  // Eviction trackers wait for no CompAck
  assign trk_ack_wait_o = (ENTRY < NUM_TRK) && en_flow_ack_wait;

  // Re-entry after a wakeup, or a directory update once the outcome is known
  assign trk_op_req_o   = (en_state_q == EST_REPLAY) || en_dirupd_req;

  always @* begin
    trk_op_o = {OP_W{1'b0}};
    trk_op_o[OPF_KIND_LSB+:OPK_W] = en_active ? OPK_DIRUPD : OPK_REPLAY;
    trk_op_o[OPF_OP_LSB+:REQ_OP_W] = en_op_q;
    trk_op_o[OPF_HART_LSB+:HART_W] = en_hart_q;
    trk_op_o[OPF_TXN_LSB+:TXN_W] = en_txn_q;
    trk_op_o[OPF_LINE_LSB+:LINE_W] = trk_line_i;
    trk_op_o[OPF_GRANTED_LSB] = en_granted_q;
    trk_op_o[OPF_TARGET_LSB+:HART_W] = en_target_q;
    trk_op_o[OPF_PART_LSB+:PART_W] = en_part_q;
    trk_op_o[OPF_APART_LSB+:PART_W] = en_apart_q;
    trk_op_o[OPF_MASK_LSB+:MASK_W] = en_mask_q;
    trk_op_o[OPF_TRK_LSB+:TRK_W] = SELF;
    if (en_active) begin
      trk_op_o[OPF_WAY_LSB+:WAY_W] = en_way;
      trk_op_o[OPF_DSTATE_LSB+:HST_W] = en_dstate;
      trk_op_o[OPF_DSHARERS_LSB+:NUM_HARTS] = en_dsharers;
    end
  end

  // Release once every step is over
  assign trk_rel_req_o = (en_state_q == EST_REL);

  // State for the checker
  assign trk_hold_o = (en_state_q == EST_ACTIVE) || (en_state_q == EST_DONE) ||
      (en_state_q == EST_REL) || (en_state_q == EST_REL_SENT);
  assign trk_startable_o = (en_state_q == EST_RSV) || (en_state_q == EST_PIPE);

endmodule
