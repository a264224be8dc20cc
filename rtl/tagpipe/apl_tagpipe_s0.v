// Tag pipeline operation select

module apl_tagpipe_s0 (
    clk,
    rst_n,
    trk_op_valid_i,
    trk_op_i,
    ig_req_valid_i,
    ig_req_i,
    mt_op_valid_i,
    mt_op_i,
    tp_take_i,
    tp_trk_op_ready_o,
    tp_req_ready_o,
    tp_mt_op_ready_o,
    tp_sel_valid_o,
    tp_sel_op_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  // A walk that has lost this many times in a row goes first
  localparam integer WALK_WAIT_W = 4;
  localparam [WALK_WAIT_W-1:0] WALK_WAIT_MAX = {WALK_WAIT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // Sources, highest priority first
  input wire trk_op_valid_i;
  input wire [OP_W-1:0] trk_op_i;
  input wire ig_req_valid_i;
  input wire [OP_W-1:0] ig_req_i;
  input wire mt_op_valid_i;
  input wire [OP_W-1:0] mt_op_i;

  // S1 can take an operation this cycle
  input wire tp_take_i;

  output wire tp_trk_op_ready_o;
  output wire tp_req_ready_o;
  output wire tp_mt_op_ready_o;
  output wire tp_sel_valid_o;
  output reg [OP_W-1:0] tp_sel_op_o;

  reg [WALK_WAIT_W-1:0] tp_walk_wait_q;
  wire tp_walk_urgent;
  wire tp_pick_trk;
  wire tp_pick_ig;
  wire tp_pick_mt;

  // Pick by fixed priority unless the walk is starving
  assign tp_walk_urgent = mt_op_valid_i && (tp_walk_wait_q == WALK_WAIT_MAX);
  assign tp_pick_mt = tp_walk_urgent || (mt_op_valid_i && !trk_op_valid_i && !ig_req_valid_i);
  assign tp_pick_trk = trk_op_valid_i && !tp_walk_urgent;
  assign tp_pick_ig = ig_req_valid_i && !trk_op_valid_i && !tp_walk_urgent;

  assign tp_sel_valid_o = trk_op_valid_i || ig_req_valid_i || mt_op_valid_i;
  assign tp_trk_op_ready_o = tp_take_i && tp_pick_trk;
  assign tp_req_ready_o = tp_take_i && tp_pick_ig;
  assign tp_mt_op_ready_o = tp_take_i && tp_pick_mt;

  always @* begin
    if (tp_pick_mt) begin
      tp_sel_op_o = mt_op_i;
    end else if (tp_pick_trk) begin
      tp_sel_op_o = trk_op_i;
    end else begin
      tp_sel_op_o = ig_req_i;
    end
  end

  // Count the walk's lost turns
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_walk_wait_q <= {WALK_WAIT_W{1'b0}};
    end else if (tp_mt_op_ready_o || !mt_op_valid_i) begin
      tp_walk_wait_q <= {WALK_WAIT_W{1'b0}};
    end else if (tp_take_i && (tp_walk_wait_q != WALK_WAIT_MAX)) begin
      tp_walk_wait_q <= tp_walk_wait_q + 1'b1;
    end
  end

endmodule
