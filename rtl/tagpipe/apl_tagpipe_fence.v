// Directory fence table

module apl_tagpipe_fence #(
    parameter integer SETS = 2048
) (
    clk,
    rst_n,
    tp_look_set_i,
    tp_look_mask_o,
    tp_room_o,
    tp_insert_i,
    tp_insert_set_i,
    tp_insert_way_i,
    tp_more_i,
    tp_more_way_i,
    tp_fence_clear_i,
    tp_fence_clear_index_i,
    tp_fence_valid_o,
    tp_fence_set_o,
    tp_fence_way_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer SET_W = $clog2(SETS);
  localparam integer FENCE_W = $clog2(NUM_FENCE);
  localparam integer MORE_SLOTS = NUM_FENCE - 1;
  localparam integer RANK_W = FENCE_W + 1;

  input wire clk;
  input wire rst_n;

  // Fenced ways of the set in S3
  input wire [SET_W-1:0] tp_look_set_i;
  output reg [NUM_WAYS-1:0] tp_look_mask_o;

  // Inserts from S4, the lowest damaged way and then the others in way order
  output wire tp_room_o;
  input wire tp_insert_i;
  input wire [SET_W-1:0] tp_insert_set_i;
  input wire [WAY_W-1:0] tp_insert_way_i;
  input wire [MORE_SLOTS-1:0] tp_more_i;
  input wire [MORE_SLOTS*WAY_W-1:0] tp_more_way_i;

  // Software clear and table contents
  input wire tp_fence_clear_i;
  input wire [FENCE_W-1:0] tp_fence_clear_index_i;
  output wire [NUM_FENCE-1:0] tp_fence_valid_o;
  output wire [NUM_FENCE*SET_W-1:0] tp_fence_set_o;
  output wire [NUM_FENCE*WAY_W-1:0] tp_fence_way_o;

  reg [NUM_FENCE-1:0] tp_valid_q;
  reg [NUM_FENCE*SET_W-1:0] tp_set_q;
  reg [NUM_FENCE*WAY_W-1:0] tp_way_q;
  wire [NUM_FENCE-1:0] tp_list_valid;
  wire [NUM_FENCE*WAY_W-1:0] tp_list_way;
  reg [NUM_FENCE-1:0] tp_insert_oh;
  reg [NUM_FENCE*WAY_W-1:0] tp_insert_ways;
  reg [RANK_W-1:0] tp_free_rank;
  wire [NUM_FENCE-1:0] tp_clear_oh;

  integer index;

  // Look up the set
  always @* begin
    tp_look_mask_o = {NUM_WAYS{1'b0}};
    for (index = 0; index < NUM_FENCE; index = index + 1) begin
      if (tp_valid_q[index] && (tp_set_q[index*SET_W+:SET_W] == tp_look_set_i)) begin
        tp_look_mask_o = tp_look_mask_o | ({{(NUM_WAYS - 1) {1'b0}}, 1'b1} << tp_way_q[index*WAY_W+:WAY_W]);
      end
    end
  end

  // List the ways to fence, the others moving up when the lowest needs no entry
  assign tp_list_valid = tp_insert_i ? {tp_more_i, 1'b1} : {1'b0, tp_more_i};
  assign tp_list_way = tp_insert_i ? {tp_more_way_i, tp_insert_way_i} :
      {{WAY_W{1'b0}}, tp_more_way_i};

  // Give the k-th listed way the k-th free entry
  always @* begin
    tp_free_rank = {RANK_W{1'b0}};
    tp_insert_oh = {NUM_FENCE{1'b0}};
    tp_insert_ways = {(NUM_FENCE * WAY_W) {1'b0}};
    for (index = 0; index < NUM_FENCE; index = index + 1) begin
      if (!tp_valid_q[index]) begin
        tp_insert_oh[index] = tp_list_valid[tp_free_rank[FENCE_W-1:0]];
        tp_insert_ways[index*WAY_W+:WAY_W] = tp_list_way[tp_free_rank[FENCE_W-1:0]*WAY_W+:WAY_W];
        tp_free_rank = tp_free_rank + {{(RANK_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign tp_room_o = !(&tp_valid_q);
  assign tp_clear_oh = {{(NUM_FENCE - 1) {1'b0}}, tp_fence_clear_i} << tp_fence_clear_index_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_q <= {NUM_FENCE{1'b0}};
      tp_set_q   <= {(NUM_FENCE * SET_W) {1'b0}};
      tp_way_q   <= {(NUM_FENCE * WAY_W) {1'b0}};
    end else begin
      tp_valid_q <= (tp_valid_q & ~tp_clear_oh) | tp_insert_oh;
      for (index = 0; index < NUM_FENCE; index = index + 1) begin
        if (tp_insert_oh[index]) begin
          tp_set_q[index*SET_W+:SET_W] <= tp_insert_set_i;
          tp_way_q[index*WAY_W+:WAY_W] <= tp_insert_ways[index*WAY_W+:WAY_W];
        end
      end
    end
  end

  assign tp_fence_valid_o = tp_valid_q;
  assign tp_fence_set_o   = tp_set_q;
  assign tp_fence_way_o   = tp_way_q;

endmodule
