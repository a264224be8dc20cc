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

  input wire clk;
  input wire rst_n;

  // Fenced ways of the set in S3
  input wire [SET_W-1:0] tp_look_set_i;
  output reg [NUM_WAYS-1:0] tp_look_mask_o;

  // Insert from S4
  output wire tp_room_o;
  input wire tp_insert_i;
  input wire [SET_W-1:0] tp_insert_set_i;
  input wire [WAY_W-1:0] tp_insert_way_i;

  // Software clear and table contents
  input wire tp_fence_clear_i;
  input wire [FENCE_W-1:0] tp_fence_clear_index_i;
  output wire [NUM_FENCE-1:0] tp_fence_valid_o;
  output wire [NUM_FENCE*SET_W-1:0] tp_fence_set_o;
  output wire [NUM_FENCE*WAY_W-1:0] tp_fence_way_o;

  reg [NUM_FENCE-1:0] tp_valid_q;
  reg [NUM_FENCE*SET_W-1:0] tp_set_q;
  reg [NUM_FENCE*WAY_W-1:0] tp_way_q;
  wire tp_free_found;
  wire [NUM_FENCE-1:0] tp_free_oh;
  wire [FENCE_W-1:0] tp_free_index_unused;
  wire [NUM_FENCE-1:0] tp_insert_oh;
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

  // Insert into the lowest free entry
  apl_low_one_hot #(
      .WIDTH(NUM_FENCE)
  ) u_free_pick (
      .in_i     (~tp_valid_q),
      .valid_o  (tp_free_found),
      .one_hot_o(tp_free_oh),
      .index_o  (tp_free_index_unused)
  );

  assign tp_room_o = tp_free_found;
  assign tp_insert_oh = tp_free_oh & {NUM_FENCE{tp_insert_i}};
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
          tp_way_q[index*WAY_W+:WAY_W] <= tp_insert_way_i;
        end
      end
    end
  end

  assign tp_fence_valid_o = tp_valid_q;
  assign tp_fence_set_o   = tp_set_q;
  assign tp_fence_way_o   = tp_way_q;

endmodule
