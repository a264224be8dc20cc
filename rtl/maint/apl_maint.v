// Maintenance walks

module apl_maint #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS       = 2048,
    parameter integer SLICE_ID   = 0
) (
    clk,
    rst_n,
    mt_op_valid_o,
    tp_mt_op_ready_i,
    mt_op_o,
    tp_init_ack_i,
    mt_init_done_o,
    mt_flush_start_i,
    mt_flush_flush_i,
    mt_flush_by_part_i,
    mt_flush_part_i,
    mt_flush_ways_i,
    mt_flush_busy_o,
    mt_flush_done_o,
    tp_walk_valid_i,
    tp_walk_ways_i,
    tp_walk_dirty_i,
    tp_walk_tags_i,
    tp_walk_parts_i,
    mt_rsv_req_o,
    mt_rsv_part_o,
    trk_mt_take_i,
    trk_free_id_i,
    trk_mt_done_i
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);
  localparam integer TAG_W = LINE_W - SLICE_W - SET_W;
  localparam integer UPPER_W = LINE_W - SLICE_W;
  localparam integer COUNT_W = SET_W + 1;
  localparam [COUNT_W-1:0] SET_COUNT = SETS[COUNT_W-1:0];
  localparam [SLICE_W-1:0] SLICE_BITS = SLICE_ID[SLICE_W-1:0];

  // Walk operations in flight at once
  localparam integer WALK_TRK = 8;
  localparam integer OUT_W = 4;
  localparam [OUT_W-1:0] OUT_MAX = WALK_TRK[OUT_W-1:0];

  input wire clk;
  input wire rst_n;

  // Operations into the tag pipeline
  output wire mt_op_valid_o;
  input wire tp_mt_op_ready_i;
  output reg [OP_W-1:0] mt_op_o;

  // Directory initialization
  input wire tp_init_ack_i;
  output wire mt_init_done_o;

  // Partition flush controls
  input wire mt_flush_start_i;
  input wire mt_flush_flush_i;
  input wire mt_flush_by_part_i;
  input wire [PART_W-1:0] mt_flush_part_i;
  input wire [NUM_WAYS-1:0] mt_flush_ways_i;
  output wire mt_flush_busy_o;
  output wire mt_flush_done_o;

  // Row of a visited set, from S4
  input wire tp_walk_valid_i;
  input wire [NUM_WAYS-1:0] tp_walk_ways_i;
  input wire [NUM_WAYS-1:0] tp_walk_dirty_i;
  input wire [NUM_WAYS*TAG_W-1:0] tp_walk_tags_i;
  input wire [NUM_WAYS*PART_W-1:0] tp_walk_parts_i;

  // Tracker reservation and completion
  output wire mt_rsv_req_o;
  output wire [PART_W-1:0] mt_rsv_part_o;
  input wire trk_mt_take_i;
  input wire [TRK_W-1:0] trk_free_id_i;
  input wire trk_mt_done_i;

  reg [COUNT_W-1:0] mt_init_sent_q;
  reg [COUNT_W-1:0] mt_init_acked_q;
  reg mt_init_done_q;

  // Walk settings, held from start to done
  reg mt_busy_q;
  reg mt_done_q;
  reg mt_flush_q;
  reg mt_by_part_q;
  reg [PART_W-1:0] mt_part_q;
  reg [NUM_WAYS-1:0] mt_ways_q;

  // Set being visited and the lines left to serve in it
  reg [COUNT_W-1:0] mt_next_set_q;
  reg [SET_W-1:0] mt_set_q;
  reg mt_visit_q;
  reg [NUM_WAYS-1:0] mt_left_q;
  reg [NUM_WAYS*TAG_W-1:0] mt_tags_q;
  reg [NUM_WAYS*PART_W-1:0] mt_parts_q;

  // Lowest way left, its partition and the tracker request, one cycle ahead
  reg [WAY_W-1:0] mt_way_q;
  reg [PART_W-1:0] mt_part_way_q;
  reg mt_rsv_req_q;

  // Tracker held for the next line, and operations in flight
  reg mt_trk_valid_q;
  reg [TRK_W-1:0] mt_trk_q;
  reg [OUT_W-1:0] mt_out_q;

  wire mt_init_busy;
  wire mt_walking;
  wire mt_visit_want;
  wire mt_line_want;
  wire mt_sent;
  wire mt_visit_sent;
  wire mt_line_sent;
  wire mt_finish;
  wire mt_load;
  wire [NUM_WAYS-1:0] mt_part_match;
  wire [NUM_WAYS-1:0] mt_pick;
  wire mt_pick_valid;
  wire [WAY_W-1:0] mt_pick_way;
  wire [NUM_WAYS-1:0] mt_rest;
  wire mt_rest_valid;
  wire [WAY_W-1:0] mt_rest_way;
  reg mt_busy_d;
  reg [NUM_WAYS-1:0] mt_left_d;
  reg mt_left_valid_d;
  reg [WAY_W-1:0] mt_way_d;
  reg [PART_W-1:0] mt_part_way_d;
  reg mt_trk_valid_d;
  reg [OUT_W-1:0] mt_out_d;
  wire mt_walking_d;
  wire [TAG_W-1:0] mt_tag;
  wire [UPPER_W-1:0] mt_upper;
  reg [SLICE_W-1:0] mt_fold;
  wire [LINE_W-1:0] mt_line;

  genvar way;
  integer position;

  // Send one initialization per set
  assign mt_init_busy = (mt_init_sent_q != SET_COUNT);

  // Count the rows written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_init_sent_q  <= {COUNT_W{1'b0}};
      mt_init_acked_q <= {COUNT_W{1'b0}};
      mt_init_done_q  <= 1'b0;
    end else begin
      if (mt_init_busy && tp_mt_op_ready_i) begin
        mt_init_sent_q <= mt_init_sent_q + 1'b1;
      end
      if (tp_init_ack_i && (mt_init_acked_q != SET_COUNT)) begin
        mt_init_acked_q <= mt_init_acked_q + 1'b1;
      end
      if (mt_init_acked_q == SET_COUNT) begin
        mt_init_done_q <= 1'b1;
      end
    end
  end

  assign mt_init_done_o = mt_init_done_q;

  // Visit the next set once the lines of the last one are sent
  assign mt_walking = mt_busy_q && mt_init_done_q;
  assign mt_visit_want = mt_walking && !mt_visit_q && (mt_left_q == {NUM_WAYS{1'b0}}) &&
      (mt_next_set_q != SET_COUNT);
  assign mt_line_want = mt_trk_valid_q;

  assign mt_op_valid_o = mt_init_busy || mt_visit_want || mt_line_want;
  assign mt_sent = mt_op_valid_o && tp_mt_op_ready_i;
  assign mt_visit_sent = mt_sent && !mt_init_busy && mt_visit_want;
  assign mt_line_sent = mt_sent && !mt_init_busy && !mt_visit_want;

  // Select lines by partition or by way
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_way
      assign mt_part_match[way] = (tp_walk_parts_i[way*PART_W+:PART_W] == mt_part_q);
    end
  endgenerate

  assign mt_pick = tp_walk_ways_i & (mt_flush_q ? tp_walk_ways_i : tp_walk_dirty_i) &
      (mt_by_part_q ? mt_part_match : mt_ways_q);

  // Serve the lowest selected way first
  // The way, its partition and the tracker request are registered from the
  // next state of the walk, so the take in the tracker starts from flops.
  apl_prio_enc #(
      .WIDTH(NUM_WAYS)
  ) u_pick_enc (
      .in_i   (mt_pick),
      .valid_o(mt_pick_valid),
      .index_o(mt_pick_way)
  );

  // Find the way after the one being sent
  assign mt_rest = mt_left_q & ~({{(NUM_WAYS - 1) {1'b0}}, 1'b1} << mt_way_q);

  apl_prio_enc #(
      .WIDTH(NUM_WAYS)
  ) u_rest_enc (
      .in_i   (mt_rest),
      .valid_o(mt_rest_valid),
      .index_o(mt_rest_way)
  );

  // Take a tracker for it, counted against the line's partition
  assign mt_rsv_req_o = mt_rsv_req_q;
  assign mt_rsv_part_o = mt_part_way_q;

  // Rebuild the line address from its tag, the set and the slice
  assign mt_tag = mt_tags_q[mt_way_q*TAG_W+:TAG_W];
  assign mt_upper = {mt_tag, mt_set_q};

  always @* begin
    mt_fold = SLICE_BITS;
    for (position = 0; position < UPPER_W; position = position + 1) begin
      mt_fold[position%SLICE_W] = mt_fold[position%SLICE_W] ^ mt_upper[position];
    end
  end

  assign mt_line = {mt_upper, mt_fold};

  // Build the operation
  always @* begin
    mt_op_o = {OP_W{1'b0}};
    if (mt_init_busy) begin
      mt_op_o[OPF_KIND_LSB+:OPK_W] = OPK_INIT;
      mt_op_o[OPF_LINE_LSB+SLICE_W+:SET_W] = mt_init_sent_q[SET_W-1:0];
    end else if (mt_visit_want) begin
      mt_op_o[OPF_KIND_LSB+:OPK_W] = OPK_WALK;
      mt_op_o[OPF_LINE_LSB+SLICE_W+:SET_W] = mt_next_set_q[SET_W-1:0];
    end else begin
      mt_op_o[OPF_KIND_LSB+:OPK_W] = OPK_NEW;
      mt_op_o[OPF_OP_LSB+:REQ_OP_W] = mt_flush_q ? REQ_CLEAN_INVALID : REQ_CLEAN_SHARED;
      mt_op_o[OPF_LINE_LSB+:LINE_W] = mt_line;
      mt_op_o[OPF_PART_LSB+:PART_W] = mt_rsv_part_o;
      mt_op_o[OPF_APART_LSB+:PART_W] = mt_rsv_part_o;
      mt_op_o[OPF_MASK_LSB+:MASK_W] = {MASK_W{1'b1}};
      mt_op_o[OPF_TRK_LSB+:TRK_W] = mt_trk_q;
    end
  end

  // Start, visit, serve and finish
  assign mt_finish = mt_walking && (mt_next_set_q == SET_COUNT) && !mt_visit_q &&
      (mt_left_q == {NUM_WAYS{1'b0}}) && !mt_trk_valid_q && (mt_out_q == {OUT_W{1'b0}});
  assign mt_load = tp_walk_valid_i && mt_visit_q;

  // Work out the next walk state
  always @* begin
    mt_busy_d = mt_busy_q;
    if (mt_flush_start_i && !mt_busy_q) begin
      mt_busy_d = 1'b1;
    end else if (mt_finish) begin
      mt_busy_d = 1'b0;
    end

    mt_left_d = mt_left_q;
    mt_left_valid_d = (mt_left_q != {NUM_WAYS{1'b0}});
    mt_way_d = mt_way_q;
    mt_part_way_d = mt_part_way_q;
    if (mt_load) begin
      mt_left_d = mt_pick;
      mt_left_valid_d = mt_pick_valid;
      mt_way_d = mt_pick_way;
      mt_part_way_d = tp_walk_parts_i[mt_pick_way*PART_W+:PART_W];
    end else if (mt_line_sent) begin
      mt_left_d = mt_rest;
      mt_left_valid_d = mt_rest_valid;
      mt_way_d = mt_rest_way;
      mt_part_way_d = mt_parts_q[mt_rest_way*PART_W+:PART_W];
    end

    mt_trk_valid_d = mt_trk_valid_q;
    if (trk_mt_take_i) begin
      mt_trk_valid_d = 1'b1;
    end else if (mt_line_sent) begin
      mt_trk_valid_d = 1'b0;
    end

    mt_out_d = mt_out_q;
    if (trk_mt_take_i && !trk_mt_done_i) begin
      mt_out_d = mt_out_q + 1'b1;
    end else if (trk_mt_done_i && !trk_mt_take_i) begin
      mt_out_d = mt_out_q - 1'b1;
    end
  end

  assign mt_walking_d = mt_busy_d && (mt_init_done_q || (mt_init_acked_q == SET_COUNT));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_busy_q <= 1'b0;
      mt_done_q <= 1'b0;
      mt_flush_q <= 1'b0;
      mt_by_part_q <= 1'b0;
      mt_part_q <= {PART_W{1'b0}};
      mt_ways_q <= {NUM_WAYS{1'b0}};
      mt_next_set_q <= {COUNT_W{1'b0}};
      mt_set_q <= {SET_W{1'b0}};
      mt_visit_q <= 1'b0;
      mt_left_q <= {NUM_WAYS{1'b0}};
      mt_way_q <= {WAY_W{1'b0}};
      mt_part_way_q <= {PART_W{1'b0}};
      mt_rsv_req_q <= 1'b0;
      mt_trk_valid_q <= 1'b0;
      mt_trk_q <= {TRK_W{1'b0}};
      mt_out_q <= {OUT_W{1'b0}};
    end else begin
      mt_done_q <= mt_finish;
      mt_busy_q <= mt_busy_d;
      if (mt_flush_start_i && !mt_busy_q) begin
        mt_flush_q <= mt_flush_flush_i;
        mt_by_part_q <= mt_flush_by_part_i;
        mt_part_q <= mt_flush_part_i;
        mt_ways_q <= mt_flush_ways_i;
        mt_next_set_q <= {COUNT_W{1'b0}};
      end
      if (mt_visit_sent) begin
        mt_visit_q <= 1'b1;
        mt_set_q <= mt_next_set_q[SET_W-1:0];
        mt_next_set_q <= mt_next_set_q + 1'b1;
      end
      if (mt_load) begin
        mt_visit_q <= 1'b0;
      end
      mt_left_q <= mt_left_d;
      mt_way_q <= mt_way_d;
      mt_part_way_q <= mt_part_way_d;
      mt_trk_valid_q <= mt_trk_valid_d;
      if (trk_mt_take_i) begin
        mt_trk_q <= trk_free_id_i;
      end
      mt_out_q <= mt_out_d;
      mt_rsv_req_q <= mt_walking_d && mt_left_valid_d && !mt_trk_valid_d && (mt_out_d != OUT_MAX);
    end
  end

  // Keep the tags and partitions of the visited row
  always @(posedge clk) begin
    if (mt_load) begin
      mt_tags_q  <= tp_walk_tags_i;
      mt_parts_q <= tp_walk_parts_i;
    end
  end

  assign mt_flush_busy_o = mt_busy_q;
  assign mt_flush_done_o = mt_done_q;

endmodule
