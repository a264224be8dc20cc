// Tag pipeline testbench top
module apl_tagpipe_tb #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS       = 2048,
    parameter integer SLICE_ID   = 0,
    parameter integer ECC_EN     = 1
) (
    clk,
    rst_n,
    trk_op_valid_i,
    tp_trk_op_ready_o,
    trk_op_i,
    ig_req_valid_i,
    tp_req_ready_o,
    ig_req_i,
    tp_cam_valid_s1_o,
    tp_cam_line_s1_o,
    tp_cam_trk_s1_o,
    tp_cam_replay_s1_o,
    trk_cam_hit_s2_i,
    trk_cam_tail_s2_i,
    trk_cam_busy_s2_i,
    tp_wbb_look_valid_s1_o,
    tp_wbb_look_line_s1_o,
    mem_wbb_look_hit_s2_i,
    mem_wbb_free_i,
    mem_wbb_free2_i,
    mem_wbb_free_id_i,
    tp_wbb_claim_o,
    tp_wbb_claim_line_o,
    tp_start_valid_o,
    tp_start_o,
    tp_init_ack_o,
    tp_evt_valid_o,
    tp_evt_hit_o,
    tp_evt_part_o,
    tp_evt_fill_o,
    tp_evt_fill_part_o,
    tp_evt_drop_o,
    tp_evt_drop_part_o,
    tp_evt_move_o,
    tp_evt_move_part_o,
    tp_evt_lost_o,
    tp_ecc_valid_o,
    tp_ecc_double_o,
    tp_ecc_set_o,
    tp_ecc_way_o,
    tp_ecc_unfenced_o,
    tp_ecc_more_o,
    tp_fence_valid_o,
    tp_fence_set_o,
    tp_fence_way_o,
    tp_fence_clear_i,
    tp_fence_clear_index_i,
    tp_inject_i,
    tp_inject_ways_i,
    tp_inject_bit_a_i,
    tp_inject_bit_b_i,
    mt_init_done_o,
    mt_flush_start_i,
    mt_flush_flush_i,
    mt_flush_by_part_i,
    mt_flush_part_i,
    mt_flush_ways_i,
    mt_flush_busy_o,
    mt_flush_done_o,
    mt_op_valid_o,
    tp_mt_op_ready_o,
    mt_op_o,
    tp_walk_valid_o,
    tp_walk_ways_o,
    tp_walk_dirty_o,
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

  `include "apl_dir.vh"

  localparam integer FENCE_W = $clog2(NUM_FENCE);

  input wire clk;
  input wire rst_n;
  input wire trk_op_valid_i;
  output wire tp_trk_op_ready_o;
  input wire [OP_W-1:0] trk_op_i;
  input wire ig_req_valid_i;
  output wire tp_req_ready_o;
  input wire [OP_W-1:0] ig_req_i;
  output wire tp_cam_valid_s1_o;
  output wire [LINE_W-1:0] tp_cam_line_s1_o;
  output wire [TRK_W-1:0] tp_cam_trk_s1_o;
  output wire tp_cam_replay_s1_o;
  input wire trk_cam_hit_s2_i;
  input wire [TRK_W-1:0] trk_cam_tail_s2_i;
  input wire [NUM_WAYS-1:0] trk_cam_busy_s2_i;
  output wire tp_wbb_look_valid_s1_o;
  output wire [LINE_W-1:0] tp_wbb_look_line_s1_o;
  input wire mem_wbb_look_hit_s2_i;
  input wire mem_wbb_free_i;
  input wire mem_wbb_free2_i;
  input wire [WBB_W-1:0] mem_wbb_free_id_i;
  output wire tp_wbb_claim_o;
  output wire [LINE_W-1:0] tp_wbb_claim_line_o;
  output wire tp_start_valid_o;
  output wire [START_W-1:0] tp_start_o;
  output wire tp_init_ack_o;
  output wire tp_evt_valid_o;
  output wire tp_evt_hit_o;
  output wire [PART_W-1:0] tp_evt_part_o;
  output wire tp_evt_fill_o;
  output wire [PART_W-1:0] tp_evt_fill_part_o;
  output wire tp_evt_drop_o;
  output wire [PART_W-1:0] tp_evt_drop_part_o;
  output wire tp_evt_move_o;
  output wire [PART_W-1:0] tp_evt_move_part_o;
  output wire [NUM_PARTS*WAY_COUNT_W-1:0] tp_evt_lost_o;
  output wire tp_ecc_valid_o;
  output wire tp_ecc_double_o;
  output wire [SET_W-1:0] tp_ecc_set_o;
  output wire [WAY_W-1:0] tp_ecc_way_o;
  output wire tp_ecc_unfenced_o;
  output wire [WAY_W-1:0] tp_ecc_more_o;
  output wire [NUM_FENCE-1:0] tp_fence_valid_o;
  output wire [NUM_FENCE*SET_W-1:0] tp_fence_set_o;
  output wire [NUM_FENCE*WAY_W-1:0] tp_fence_way_o;
  input wire tp_fence_clear_i;
  input wire [FENCE_W-1:0] tp_fence_clear_index_i;
  input wire tp_inject_i;
  input wire [NUM_WAYS-1:0] tp_inject_ways_i;
  input wire [INJ_BIT_W-1:0] tp_inject_bit_a_i;
  input wire [INJ_BIT_W-1:0] tp_inject_bit_b_i;
  output wire mt_init_done_o;

  // Flush walk controls and its tracker handshake
  input wire mt_flush_start_i;
  input wire mt_flush_flush_i;
  input wire mt_flush_by_part_i;
  input wire [PART_W-1:0] mt_flush_part_i;
  input wire [NUM_WAYS-1:0] mt_flush_ways_i;
  output wire mt_flush_busy_o;
  output wire mt_flush_done_o;
  output wire mt_op_valid_o;
  output wire tp_mt_op_ready_o;
  output wire [OP_W-1:0] mt_op_o;
  output wire tp_walk_valid_o;
  output wire [NUM_WAYS-1:0] tp_walk_ways_o;
  output wire [NUM_WAYS-1:0] tp_walk_dirty_o;
  output wire mt_rsv_req_o;
  output wire [PART_W-1:0] mt_rsv_part_o;
  input wire trk_mt_take_i;
  input wire [TRK_W-1:0] trk_free_id_i;
  input wire trk_mt_done_i;

  wire mt_op_valid;
  wire tp_mt_op_ready;
  wire [OP_W-1:0] mt_op;
  wire tp_init_ack;
  wire tp_walk_valid;
  wire [NUM_WAYS-1:0] tp_walk_ways;
  wire [NUM_WAYS-1:0] tp_walk_dirty;
  wire [NUM_WAYS*TAG_W-1:0] tp_walk_tags;
  wire [NUM_WAYS*PART_W-1:0] tp_walk_parts;

  // Initialization and flush walks
  apl_maint #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .SLICE_ID  (SLICE_ID)
  ) u_maint (
      .clk               (clk),
      .rst_n             (rst_n),
      .mt_op_valid_o     (mt_op_valid),
      .tp_mt_op_ready_i  (tp_mt_op_ready),
      .mt_op_o           (mt_op),
      .tp_init_ack_i     (tp_init_ack),
      .mt_init_done_o    (mt_init_done_o),
      .mt_flush_start_i  (mt_flush_start_i),
      .mt_flush_flush_i  (mt_flush_flush_i),
      .mt_flush_by_part_i(mt_flush_by_part_i),
      .mt_flush_part_i   (mt_flush_part_i),
      .mt_flush_ways_i   (mt_flush_ways_i),
      .mt_flush_busy_o   (mt_flush_busy_o),
      .mt_flush_done_o   (mt_flush_done_o),
      .tp_walk_valid_i   (tp_walk_valid),
      .tp_walk_ways_i    (tp_walk_ways),
      .tp_walk_dirty_i   (tp_walk_dirty),
      .tp_walk_tags_i    (tp_walk_tags),
      .tp_walk_parts_i   (tp_walk_parts),
      .mt_rsv_req_o      (mt_rsv_req_o),
      .mt_rsv_part_o     (mt_rsv_part_o),
      .trk_mt_take_i     (trk_mt_take_i),
      .trk_free_id_i     (trk_free_id_i),
      .trk_mt_done_i     (trk_mt_done_i)
  );

  // Tag pipeline
  apl_tagpipe #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .SLICE_ID  (SLICE_ID),
      .ECC_EN    (ECC_EN)
  ) u_tagpipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_op_valid_i        (trk_op_valid_i),
      .tp_trk_op_ready_o     (tp_trk_op_ready_o),
      .trk_op_i              (trk_op_i),
      .ig_req_valid_i        (ig_req_valid_i),
      .tp_req_ready_o        (tp_req_ready_o),
      .ig_req_i              (ig_req_i),
      .mt_op_valid_i         (mt_op_valid),
      .tp_mt_op_ready_o      (tp_mt_op_ready),
      .mt_op_i               (mt_op),
      .tp_cam_valid_s1_o     (tp_cam_valid_s1_o),
      .tp_cam_line_s1_o      (tp_cam_line_s1_o),
      .tp_cam_trk_s1_o       (tp_cam_trk_s1_o),
      .tp_cam_replay_s1_o    (tp_cam_replay_s1_o),
      .trk_cam_hit_s2_i      (trk_cam_hit_s2_i),
      .trk_cam_tail_s2_i     (trk_cam_tail_s2_i),
      .trk_cam_busy_s2_i     (trk_cam_busy_s2_i),
      .tp_wbb_look_valid_s1_o(tp_wbb_look_valid_s1_o),
      .tp_wbb_look_line_s1_o (tp_wbb_look_line_s1_o),
      .mem_wbb_look_hit_s2_i (mem_wbb_look_hit_s2_i),
      .mem_wbb_free_i        (mem_wbb_free_i),
      .mem_wbb_free2_i       (mem_wbb_free2_i),
      .mem_wbb_free_id_i     (mem_wbb_free_id_i),
      .tp_wbb_claim_o        (tp_wbb_claim_o),
      .tp_wbb_claim_line_o   (tp_wbb_claim_line_o),
      .tp_start_valid_o      (tp_start_valid_o),
      .tp_start_o            (tp_start_o),
      .tp_init_ack_o         (tp_init_ack),
      .tp_walk_valid_o       (tp_walk_valid),
      .tp_walk_ways_o        (tp_walk_ways),
      .tp_walk_dirty_o       (tp_walk_dirty),
      .tp_walk_tags_o        (tp_walk_tags),
      .tp_walk_parts_o       (tp_walk_parts),
      .tp_evt_valid_o        (tp_evt_valid_o),
      .tp_evt_hit_o          (tp_evt_hit_o),
      .tp_evt_part_o         (tp_evt_part_o),
      .tp_evt_fill_o         (tp_evt_fill_o),
      .tp_evt_fill_part_o    (tp_evt_fill_part_o),
      .tp_evt_drop_o         (tp_evt_drop_o),
      .tp_evt_drop_part_o    (tp_evt_drop_part_o),
      .tp_evt_move_o         (tp_evt_move_o),
      .tp_evt_move_part_o    (tp_evt_move_part_o),
      .tp_evt_lost_o         (tp_evt_lost_o),
      .tp_ecc_valid_o        (tp_ecc_valid_o),
      .tp_ecc_double_o       (tp_ecc_double_o),
      .tp_ecc_set_o          (tp_ecc_set_o),
      .tp_ecc_way_o          (tp_ecc_way_o),
      .tp_ecc_unfenced_o     (tp_ecc_unfenced_o),
      .tp_ecc_more_o         (tp_ecc_more_o),
      .tp_fence_valid_o      (tp_fence_valid_o),
      .tp_fence_set_o        (tp_fence_set_o),
      .tp_fence_way_o        (tp_fence_way_o),
      .tp_fence_clear_i      (tp_fence_clear_i),
      .tp_fence_clear_index_i(tp_fence_clear_index_i),
      .tp_inject_i           (tp_inject_i),
      .tp_inject_ways_i      (tp_inject_ways_i),
      .tp_inject_bit_a_i     (tp_inject_bit_a_i),
      .tp_inject_bit_b_i     (tp_inject_bit_b_i)
  );

  assign tp_init_ack_o = tp_init_ack;
  assign mt_op_valid_o = mt_op_valid;
  assign tp_mt_op_ready_o = tp_mt_op_ready;
  assign mt_op_o = mt_op;
  assign tp_walk_valid_o = tp_walk_valid;
  assign tp_walk_ways_o = tp_walk_ways;
  assign tp_walk_dirty_o = tp_walk_dirty;

endmodule
