// Masked RRIP victim choice

module apl_tagpipe_victim (
    tp_cand_i,
    tp_valid_i,
    tp_rrpv_i,
    tp_found_o,
    tp_way_o,
    tp_oh_o,
    tp_invalid_o,
    tp_age_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer LEVELS = RRPV_MAX + 1;

  // Candidate ways and their entries
  input wire [NUM_WAYS-1:0] tp_cand_i;
  input wire [NUM_WAYS-1:0] tp_valid_i;
  input wire [NUM_WAYS*RRPV_W-1:0] tp_rrpv_i;

  output wire tp_found_o;
  output wire [WAY_W-1:0] tp_way_o;
  output wire [NUM_WAYS-1:0] tp_oh_o;
  output wire tp_invalid_o;
  output reg [RRPV_W-1:0] tp_age_o;

  wire [NUM_WAYS-1:0] tp_empty;
  wire tp_empty_found;
  wire [WAY_W-1:0] tp_empty_way;
  wire [NUM_WAYS-1:0] tp_empty_oh;
  wire [LEVELS*NUM_WAYS-1:0] tp_at_level;
  reg [NUM_WAYS-1:0] tp_oldest;
  wire tp_oldest_found;
  wire [WAY_W-1:0] tp_oldest_way;
  wire [NUM_WAYS-1:0] tp_oldest_oh;

  genvar way;
  genvar level;
  integer index;

  // Invalid candidates first
  assign tp_empty = tp_cand_i & ~tp_valid_i;

  apl_low_one_hot #(
      .WIDTH(NUM_WAYS)
  ) u_empty_pick (
      .in_i     (tp_empty),
      .valid_o  (tp_empty_found),
      .one_hot_o(tp_empty_oh),
      .index_o  (tp_empty_way)
  );

  // Candidates at each RRPV
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam [RRPV_W-1:0] LEVEL_VALUE = level;
      for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_way
        assign tp_at_level[level*NUM_WAYS+way] = tp_cand_i[way] &&
            (tp_rrpv_i[way*RRPV_W+:RRPV_W] == LEVEL_VALUE);
      end
    end
  endgenerate

  // Largest RRPV present, and the age that lifts it to the maximum
  always @* begin
    tp_oldest = {NUM_WAYS{1'b0}};
    tp_age_o  = {RRPV_W{1'b0}};
    for (index = 0; index < LEVELS; index = index + 1) begin
      if (|tp_at_level[index*NUM_WAYS+:NUM_WAYS]) begin
        tp_oldest = tp_at_level[index*NUM_WAYS+:NUM_WAYS];
        tp_age_o  = RRPV_MAX[RRPV_W-1:0] - index[RRPV_W-1:0];
      end
    end
    if (tp_empty_found) begin
      tp_age_o = {RRPV_W{1'b0}};
    end
  end

  apl_low_one_hot #(
      .WIDTH(NUM_WAYS)
  ) u_oldest_pick (
      .in_i     (tp_oldest),
      .valid_o  (tp_oldest_found),
      .one_hot_o(tp_oldest_oh),
      .index_o  (tp_oldest_way)
  );

  assign tp_found_o = tp_oldest_found;
  assign tp_invalid_o = tp_empty_found;
  assign tp_way_o = tp_empty_found ? tp_empty_way : tp_oldest_way;
  assign tp_oh_o = tp_empty_found ? (tp_empty_oh & {NUM_WAYS{tp_oldest_found}}) : tp_oldest_oh;

endmodule
