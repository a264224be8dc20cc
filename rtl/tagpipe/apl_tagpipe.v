// Tag pipeline

module apl_tagpipe #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS       = 2048,
    parameter integer SLICE_ID   = 0,
    parameter integer ECC_EN     = 1,
    parameter integer AMO_EN     = 1
) (
    clk,
    rst_n,
    trk_op_valid_i,
    tp_trk_op_ready_o,
    trk_op_i,
    ig_req_valid_i,
    tp_req_ready_o,
    ig_req_i,
    mt_op_valid_i,
    tp_mt_op_ready_o,
    mt_op_i,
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
    tp_walk_valid_o,
    tp_walk_ways_o,
    tp_walk_dirty_o,
    tp_walk_tags_o,
    tp_walk_parts_o,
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
    tp_ecc_syndrome_o,
    tp_ecc_more_o,
    tp_fence_valid_o,
    tp_fence_set_o,
    tp_fence_way_o,
    tp_fence_clear_i,
    tp_fence_clear_index_i,
    tp_inject_i,
    tp_inject_ways_i,
    tp_inject_bit_a_i,
    tp_inject_bit_b_i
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
  localparam integer MORE_SLOTS = NUM_FENCE - 1;
  localparam integer SET_LSB = OPF_LINE_LSB + SLICE_W;
  localparam integer INFLIGHT_W = 3;
  localparam integer WQ_LIMIT = DIR_WQ_DEPTH - 1;

  input wire clk;
  input wire rst_n;

  // Tracker re-entries and directory updates
  input wire trk_op_valid_i;
  output wire tp_trk_op_ready_o;
  input wire [OP_W-1:0] trk_op_i;

  // New requests
  input wire ig_req_valid_i;
  output wire tp_req_ready_o;
  input wire [OP_W-1:0] ig_req_i;

  // Walk operations
  input wire mt_op_valid_i;
  output wire tp_mt_op_ready_o;
  input wire [OP_W-1:0] mt_op_i;

  // Tracker CAM
  output wire tp_cam_valid_s1_o;
  output wire [LINE_W-1:0] tp_cam_line_s1_o;
  output wire [TRK_W-1:0] tp_cam_trk_s1_o;
  output wire tp_cam_replay_s1_o;
  input wire trk_cam_hit_s2_i;
  input wire [TRK_W-1:0] trk_cam_tail_s2_i;
  input wire [NUM_WAYS-1:0] trk_cam_busy_s2_i;

  // Writeback buffer lookup and claim
  output wire tp_wbb_look_valid_s1_o;
  output wire [LINE_W-1:0] tp_wbb_look_line_s1_o;
  input wire mem_wbb_look_hit_s2_i;
  input wire mem_wbb_free_i;
  input wire mem_wbb_free2_i;
  input wire [WBB_W-1:0] mem_wbb_free_id_i;
  output wire tp_wbb_claim_o;
  output wire [LINE_W-1:0] tp_wbb_claim_line_o;

  // Tracker start
  output wire tp_start_valid_o;
  output wire [START_W-1:0] tp_start_o;

  output wire tp_init_ack_o;

  // Row of a set visited by the flush walk
  output wire tp_walk_valid_o;
  output wire [NUM_WAYS-1:0] tp_walk_ways_o;
  output wire [NUM_WAYS-1:0] tp_walk_dirty_o;
  output wire [NUM_WAYS*TAG_W-1:0] tp_walk_tags_o;
  output wire [NUM_WAYS*PART_W-1:0] tp_walk_parts_o;

  // Counter events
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

  // Directory errors, fences and injection
  output wire tp_ecc_valid_o;
  output wire tp_ecc_double_o;
  output wire [SET_W-1:0] tp_ecc_set_o;
  output wire [WAY_W-1:0] tp_ecc_way_o;
  output wire tp_ecc_unfenced_o;
  output wire [ECC_CHECK_W-1:0] tp_ecc_syndrome_o;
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

  // Stage registers
  reg tp_valid_s1_q;
  reg [OP_W-1:0] tp_op_s1_q;
  reg tp_valid_s2_q;
  reg [OP_W-1:0] tp_op_s2_q;
  reg tp_valid_s3_q;
  reg [OP_W-1:0] tp_op_s3_q;
  reg tp_valid_s4_q;
  reg [OP_W-1:0] tp_op_s4_q;

  // Lookup results
  reg tp_cam_hit_s3_q;
  reg [TRK_W-1:0] tp_cam_tail_s3_q;
  reg [NUM_WAYS-1:0] tp_cam_busy_s3_q;
  reg tp_look_hit_s3_q;
  reg tp_cam_hit_s4_q;
  reg [TRK_W-1:0] tp_cam_tail_s4_q;
  reg tp_look_hit_s4_q;

  // S4 kind and start, decoded at S3
  reg tp_req_s4_q;
  reg tp_upd_s4_q;
  reg tp_init_s4_q;
  reg tp_start_s4_q;

  wire [SET_W-1:0] tp_set_s1;
  wire [SET_W-1:0] tp_set_s2;
  wire [SET_W-1:0] tp_set_s3;
  wire [SET_W-1:0] tp_set_s4;
  wire [OPK_W-1:0] tp_kind_s1;
  wire [OPK_W-1:0] tp_kind_s2;
  wire [OPK_W-1:0] tp_kind_s3;
  wire tp_req_s3;
  wire tp_upd_s3;
  wire tp_start_s3;
  wire tp_hold_s1;
  wire tp_adv_s1;
  wire tp_look_s1;
  wire [INFLIGHT_W-1:0] tp_inflight;
  wire [DIR_WQ_COUNT_W-1:0] tp_wq_count;
  wire tp_room;
  wire tp_take;
  wire tp_sel_valid;
  wire [OP_W-1:0] tp_sel_op;
  wire tp_fire_s0;
  wire tp_rd_en;
  wire [SET_W-1:0] tp_rd_set;
  wire tp_check_s2;

  wire [ROW_STORE_W-1:0] tp_row_raw_s2;
  wire [ROW_DATA_W-1:0] tp_row_s3;
  wire [NUM_WAYS-1:0] tp_single_s3;
  wire [NUM_WAYS-1:0] tp_double_s3;
  wire tp_byp_hit;
  wire [ROW_DATA_W-1:0] tp_byp_row;
  wire [NUM_WAYS-1:0] tp_fenced_s3;

  wire [ROW_DATA_W-1:0] tp_row_s4;
  wire tp_hit_s4;
  wire [WAY_W-1:0] tp_hit_way_s4;
  wire [NUM_WAYS-1:0] tp_hit_oh_s4;
  wire [HST_W-1:0] tp_hit_state_s4;
  wire [NUM_HARTS-1:0] tp_hit_sharers_s4;
  wire [PART_W-1:0] tp_hit_apart_s4;
  wire tp_vic_found_s4;
  wire [WAY_W-1:0] tp_vic_way_s4;
  wire [NUM_WAYS-1:0] tp_vic_oh_s4;
  wire tp_vic_invalid_s4;
  wire [HST_W-1:0] tp_vic_state_s4;
  wire [TAG_W-1:0] tp_vic_tag_s4;
  wire [NUM_HARTS-1:0] tp_vic_sharers_s4;
  wire [PART_W-1:0] tp_vic_apart_s4;
  wire [RRPV_W-1:0] tp_age_s4;
  wire [NUM_WAYS-1:0] tp_cand_s4;
  wire [NUM_WAYS-1:0] tp_fenced_s4;
  wire [NUM_WAYS-1:0] tp_double_s4;
  wire tp_fix_s4;
  wire tp_err_s4;
  wire tp_err_double_s4;
  wire [WAY_W-1:0] tp_err_way_s4;
  wire [ECC_CHECK_W-1:0] tp_err_syndrome_s4;
  wire [WAY_W-1:0] tp_err_more_s4;
  wire [MORE_SLOTS-1:0] tp_more_valid_s4;
  wire [MORE_SLOTS*WAY_W-1:0] tp_more_way_s4;
  wire [NUM_WAYS*ECC_CHECK_W-1:0] tp_syndrome_s3;
  wire [OPK_W-1:0] tp_kind_s4;
  wire tp_lost_checked;
  wire [NUM_WAYS-1:0] tp_lost_ways;

  wire tp_push;
  wire [SET_W-1:0] tp_push_set;
  wire [ROW_STORE_W-1:0] tp_push_row;
  wire tp_fence_room;
  wire tp_fence_insert;
  wire [WAY_W-1:0] tp_fence_insert_way;
  wire [MORE_SLOTS-1:0] tp_fence_more;
  wire [MORE_SLOTS*WAY_W-1:0] tp_fence_more_way;
  wire tp_free2_unused;

  genvar way;
  genvar part;

  // Two-entry look-ahead is not needed because S4 claims against the current flag
  assign tp_free2_unused = mem_wbb_free2_i;

  assign tp_set_s1 = tp_op_s1_q[SET_LSB+:SET_W];
  assign tp_set_s2 = tp_op_s2_q[SET_LSB+:SET_W];
  assign tp_set_s3 = tp_op_s3_q[SET_LSB+:SET_W];
  assign tp_set_s4 = tp_op_s4_q[SET_LSB+:SET_W];
  assign tp_kind_s1 = tp_op_s1_q[OPF_KIND_LSB+:OPK_W];
  assign tp_kind_s2 = tp_op_s2_q[OPF_KIND_LSB+:OPK_W];
  assign tp_kind_s3 = tp_op_s3_q[OPF_KIND_LSB+:OPK_W];

  // Hold S1 behind an older operation on the same set
  assign tp_hold_s1 = tp_valid_s1_q && ((tp_valid_s2_q && (tp_set_s2 == tp_set_s1)) ||
      (tp_valid_s3_q && (tp_set_s3 == tp_set_s1)) || (tp_valid_s4_q && (tp_set_s4 == tp_set_s1)));
  assign tp_adv_s1 = tp_valid_s1_q && !tp_hold_s1;

  // Admit only what the write queue can always take
  assign tp_inflight = {{(INFLIGHT_W - 1) {1'b0}}, tp_valid_s1_q} +
      {{(INFLIGHT_W - 1) {1'b0}}, tp_valid_s2_q} + {{(INFLIGHT_W - 1) {1'b0}}, tp_valid_s3_q} +
      {{(INFLIGHT_W - 1) {1'b0}}, tp_valid_s4_q};
  assign tp_room = (tp_wq_count + {{(DIR_WQ_COUNT_W - INFLIGHT_W) {1'b0}}, tp_inflight}) <= WQ_LIMIT[DIR_WQ_COUNT_W-1:0];
  assign tp_take = (!tp_valid_s1_q || tp_adv_s1) && tp_room;

  apl_tagpipe_s0 u_s0 (
      .clk              (clk),
      .rst_n            (rst_n),
      .trk_op_valid_i   (trk_op_valid_i),
      .trk_op_i         (trk_op_i),
      .ig_req_valid_i   (ig_req_valid_i),
      .ig_req_i         (ig_req_i),
      .mt_op_valid_i    (mt_op_valid_i),
      .mt_op_i          (mt_op_i),
      .tp_take_i        (tp_take),
      .tp_trk_op_ready_o(tp_trk_op_ready_o),
      .tp_req_ready_o   (tp_req_ready_o),
      .tp_mt_op_ready_o (tp_mt_op_ready_o),
      .tp_sel_valid_o   (tp_sel_valid),
      .tp_sel_op_o      (tp_sel_op)
  );

  assign tp_fire_s0 = tp_sel_valid && tp_take;

  // Read the row for S1, again every cycle it is held
  assign tp_rd_en = tp_hold_s1 ? (tp_kind_s1 != OPK_INIT) :
      (tp_fire_s0 && (tp_sel_op[OPF_KIND_LSB+:OPK_W] != OPK_INIT));
  assign tp_rd_set = tp_hold_s1 ? tp_set_s1 : tp_sel_op[SET_LSB+:SET_W];

  // Advance the stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_valid_s1_q <= 1'b0;
      tp_valid_s2_q <= 1'b0;
      tp_valid_s3_q <= 1'b0;
      tp_valid_s4_q <= 1'b0;
    end else begin
      if (!tp_valid_s1_q || tp_adv_s1) begin
        tp_valid_s1_q <= tp_fire_s0;
      end
      tp_valid_s2_q <= tp_adv_s1;
      tp_valid_s3_q <= tp_valid_s2_q;
      tp_valid_s4_q <= tp_valid_s3_q;
    end
  end

  always @(posedge clk) begin
    if (tp_fire_s0) begin
      tp_op_s1_q <= tp_sel_op;
    end
    if (tp_adv_s1) begin
      tp_op_s2_q <= tp_op_s1_q;
    end
    tp_op_s3_q <= tp_op_s2_q;
    tp_op_s4_q <= tp_op_s3_q;
  end

  // Decode the S4 kind a cycle early. The start valid and the update flag fan out to every
  // tracker, the CAM and the stash engine, so they come straight from registers.
  assign tp_req_s3 = (tp_kind_s3 == OPK_NEW) || (tp_kind_s3 == OPK_REPLAY);
  assign tp_upd_s3 = (tp_kind_s3 == OPK_DIRUPD);
  assign tp_start_s3 = tp_valid_s3_q && (tp_req_s3 || tp_upd_s3);

  always @(posedge clk) begin
    tp_req_s4_q  <= tp_req_s3;
    tp_upd_s4_q  <= tp_upd_s3;
    tp_init_s4_q <= (tp_kind_s3 == OPK_INIT);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_start_s4_q <= 1'b0;
    end else begin
      tp_start_s4_q <= tp_start_s3;
    end
  end

  // Look up trackers and the writeback buffer as the operation leaves S1
  assign tp_look_s1 = tp_adv_s1 && ((tp_kind_s1 == OPK_NEW) || (tp_kind_s1 == OPK_REPLAY));
  assign tp_cam_valid_s1_o = tp_look_s1;
  assign tp_cam_line_s1_o = tp_op_s1_q[OPF_LINE_LSB+:LINE_W];
  assign tp_cam_trk_s1_o = tp_op_s1_q[OPF_TRK_LSB+:TRK_W];
  assign tp_cam_replay_s1_o = (tp_kind_s1 == OPK_REPLAY);
  assign tp_wbb_look_valid_s1_o = tp_look_s1;
  assign tp_wbb_look_line_s1_o = tp_op_s1_q[OPF_LINE_LSB+:LINE_W];

  // Register the lookup results in S2, carry them to S4
  always @(posedge clk) begin
    tp_cam_hit_s3_q  <= trk_cam_hit_s2_i;
    tp_cam_tail_s3_q <= trk_cam_tail_s2_i;
    tp_cam_busy_s3_q <= trk_cam_busy_s2_i;
    tp_look_hit_s3_q <= mem_wbb_look_hit_s2_i;
    tp_cam_hit_s4_q  <= tp_cam_hit_s3_q;
    tp_cam_tail_s4_q <= tp_cam_tail_s3_q;
    tp_look_hit_s4_q <= tp_look_hit_s3_q;
  end

  // Directory banks and write queue
  apl_tagpipe_dir #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .ECC_EN    (ECC_EN)
  ) u_dir (
      .clk              (clk),
      .rst_n            (rst_n),
      .tp_rd_en_i       (tp_rd_en),
      .tp_rd_set_i      (tp_rd_set),
      .tp_cap_i         (tp_adv_s1),
      .tp_cap_bank_i    (tp_set_s1[DIR_BANK_W-1:0]),
      .tp_row_s2_o      (tp_row_raw_s2),
      .tp_block_s1_i    (tp_valid_s1_q),
      .tp_block_set_s1_i(tp_set_s1),
      .tp_block_s2_i    (tp_valid_s2_q),
      .tp_block_set_s2_i(tp_set_s2),
      .tp_push_i        (tp_push),
      .tp_push_set_i    (tp_push_set),
      .tp_push_row_i    (tp_push_row),
      .tp_byp_set_i     (tp_set_s3),
      .tp_byp_hit_o     (tp_byp_hit),
      .tp_byp_row_o     (tp_byp_row),
      .tp_wq_count_o    (tp_wq_count),
      .tp_inject_i      (tp_inject_i),
      .tp_inject_ways_i (tp_inject_ways_i),
      .tp_inject_bit_a_i(tp_inject_bit_a_i),
      .tp_inject_bit_b_i(tp_inject_bit_b_i)
  );

  // S2 check and correction
  assign tp_check_s2 = tp_valid_s2_q && (tp_kind_s2 != OPK_INIT);

  apl_tagpipe_ecc #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .ECC_EN    (ECC_EN)
  ) u_ecc (
      .clk             (clk),
      .tp_check_s2_i   (tp_check_s2),
      .tp_row_s2_i     (tp_row_raw_s2),
      .tp_row_s3_o     (tp_row_s3),
      .tp_single_s3_o  (tp_single_s3),
      .tp_double_s3_o  (tp_double_s3),
      .tp_syndrome_s3_o(tp_syndrome_s3)
  );

  // Fence table
  generate
    if (ECC_EN != 0) begin : g_fence
      apl_tagpipe_fence #(
          .SETS(SETS)
      ) u_fence (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .tp_look_set_i         (tp_set_s3),
          .tp_look_mask_o        (tp_fenced_s3),
          .tp_room_o             (tp_fence_room),
          .tp_insert_i           (tp_fence_insert),
          .tp_insert_set_i       (tp_set_s4),
          .tp_insert_way_i       (tp_fence_insert_way),
          .tp_more_i             (tp_fence_more),
          .tp_more_way_i         (tp_fence_more_way),
          .tp_fence_clear_i      (tp_fence_clear_i),
          .tp_fence_clear_index_i(tp_fence_clear_index_i),
          .tp_fence_valid_o      (tp_fence_valid_o),
          .tp_fence_set_o        (tp_fence_set_o),
          .tp_fence_way_o        (tp_fence_way_o)
      );
    end else begin : g_no_fence
      wire tp_fence_unused;

      assign tp_fence_unused = ^{tp_fence_clear_i, tp_fence_clear_index_i, tp_fence_insert,
          tp_fence_insert_way, tp_fence_more, tp_fence_more_way};
      assign tp_fenced_s3 = {NUM_WAYS{1'b0}};
      assign tp_fence_room = 1'b0;
      assign tp_fence_valid_o = {NUM_FENCE{1'b0}};
      assign tp_fence_set_o = {(NUM_FENCE * SET_W) {1'b0}};
      assign tp_fence_way_o = {(NUM_FENCE * WAY_W) {1'b0}};
    end
  endgenerate

  // S3 compare and victim choice
  apl_tagpipe_hit #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .ECC_EN    (ECC_EN)
  ) u_hit (
      .clk                 (clk),
      .tp_tag_s3_i         (tp_op_s3_q[SET_LSB+SET_W+:TAG_W]),
      .tp_mask_s3_i        (tp_op_s3_q[OPF_MASK_LSB+:MASK_W]),
      .tp_row_s3_i         (tp_row_s3),
      .tp_single_s3_i      (tp_single_s3),
      .tp_double_s3_i      (tp_double_s3),
      .tp_syndrome_s3_i    (tp_syndrome_s3),
      .tp_byp_hit_i        (tp_byp_hit),
      .tp_byp_row_i        (tp_byp_row),
      .tp_fenced_s3_i      (tp_fenced_s3),
      .tp_busy_s3_i        (tp_cam_busy_s3_q),
      .tp_row_s4_o         (tp_row_s4),
      .tp_hit_s4_o         (tp_hit_s4),
      .tp_hit_way_s4_o     (tp_hit_way_s4),
      .tp_hit_oh_s4_o      (tp_hit_oh_s4),
      .tp_hit_state_s4_o   (tp_hit_state_s4),
      .tp_hit_sharers_s4_o (tp_hit_sharers_s4),
      .tp_hit_apart_s4_o   (tp_hit_apart_s4),
      .tp_vic_found_s4_o   (tp_vic_found_s4),
      .tp_vic_way_s4_o     (tp_vic_way_s4),
      .tp_vic_oh_s4_o      (tp_vic_oh_s4),
      .tp_vic_invalid_s4_o (tp_vic_invalid_s4),
      .tp_vic_state_s4_o   (tp_vic_state_s4),
      .tp_vic_tag_s4_o     (tp_vic_tag_s4),
      .tp_vic_sharers_s4_o (tp_vic_sharers_s4),
      .tp_vic_apart_s4_o   (tp_vic_apart_s4),
      .tp_age_s4_o         (tp_age_s4),
      .tp_cand_s4_o        (tp_cand_s4),
      .tp_fenced_s4_o      (tp_fenced_s4),
      .tp_double_s4_o      (tp_double_s4),
      .tp_fix_s4_o         (tp_fix_s4),
      .tp_err_s4_o         (tp_err_s4),
      .tp_err_double_s4_o  (tp_err_double_s4),
      .tp_err_way_s4_o     (tp_err_way_s4),
      .tp_err_syndrome_s4_o(tp_err_syndrome_s4),
      .tp_err_more_s4_o    (tp_err_more_s4),
      .tp_more_valid_s4_o  (tp_more_valid_s4),
      .tp_more_way_s4_o    (tp_more_way_s4)
  );

  // S4 decision
  apl_tagpipe_decide #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .SLICE_ID  (SLICE_ID),
      .ECC_EN    (ECC_EN),
      .AMO_EN    (AMO_EN)
  ) u_decide (
      .tp_valid_s4_i        (tp_valid_s4_q),
      .tp_op_s4_i           (tp_op_s4_q),
      .tp_req_s4_i          (tp_req_s4_q),
      .tp_upd_s4_i          (tp_upd_s4_q),
      .tp_init_s4_i         (tp_init_s4_q),
      .tp_start_s4_i        (tp_start_s4_q),
      .tp_cam_hit_s4_i      (tp_cam_hit_s4_q),
      .tp_cam_tail_s4_i     (tp_cam_tail_s4_q),
      .tp_look_hit_s4_i     (tp_look_hit_s4_q),
      .tp_row_s4_i          (tp_row_s4),
      .tp_hit_s4_i          (tp_hit_s4),
      .tp_hit_way_s4_i      (tp_hit_way_s4),
      .tp_hit_oh_s4_i       (tp_hit_oh_s4),
      .tp_hit_state_s4_i    (tp_hit_state_s4),
      .tp_hit_sharers_s4_i  (tp_hit_sharers_s4),
      .tp_hit_apart_s4_i    (tp_hit_apart_s4),
      .tp_vic_found_s4_i    (tp_vic_found_s4),
      .tp_vic_way_s4_i      (tp_vic_way_s4),
      .tp_vic_oh_s4_i       (tp_vic_oh_s4),
      .tp_vic_invalid_s4_i  (tp_vic_invalid_s4),
      .tp_vic_state_s4_i    (tp_vic_state_s4),
      .tp_vic_tag_s4_i      (tp_vic_tag_s4),
      .tp_vic_sharers_s4_i  (tp_vic_sharers_s4),
      .tp_vic_apart_s4_i    (tp_vic_apart_s4),
      .tp_age_s4_i          (tp_age_s4),
      .tp_cand_s4_i         (tp_cand_s4),
      .tp_fenced_s4_i       (tp_fenced_s4),
      .tp_double_s4_i       (tp_double_s4),
      .tp_fix_s4_i          (tp_fix_s4),
      .tp_err_s4_i          (tp_err_s4),
      .tp_err_double_s4_i   (tp_err_double_s4),
      .tp_err_way_s4_i      (tp_err_way_s4),
      .tp_err_more_s4_i     (tp_err_more_s4),
      .tp_more_valid_s4_i   (tp_more_valid_s4),
      .tp_more_way_s4_i     (tp_more_way_s4),
      .tp_fence_room_i      (tp_fence_room),
      .mem_wbb_free_i       (mem_wbb_free_i),
      .mem_wbb_free_id_i    (mem_wbb_free_id_i),
      .tp_start_valid_o     (tp_start_valid_o),
      .tp_start_o           (tp_start_o),
      .tp_wbb_claim_o       (tp_wbb_claim_o),
      .tp_wbb_claim_line_o  (tp_wbb_claim_line_o),
      .tp_push_o            (tp_push),
      .tp_push_set_o        (tp_push_set),
      .tp_push_row_o        (tp_push_row),
      .tp_fence_insert_o    (tp_fence_insert),
      .tp_fence_insert_way_o(tp_fence_insert_way),
      .tp_fence_more_o      (tp_fence_more),
      .tp_fence_more_way_o  (tp_fence_more_way),
      .tp_init_ack_o        (tp_init_ack_o),
      .tp_evt_valid_o       (tp_evt_valid_o),
      .tp_evt_hit_o         (tp_evt_hit_o),
      .tp_evt_part_o        (tp_evt_part_o),
      .tp_evt_fill_o        (tp_evt_fill_o),
      .tp_evt_fill_part_o   (tp_evt_fill_part_o),
      .tp_evt_drop_o        (tp_evt_drop_o),
      .tp_evt_drop_part_o   (tp_evt_drop_part_o),
      .tp_evt_move_o        (tp_evt_move_o),
      .tp_evt_move_part_o   (tp_evt_move_part_o),
      .tp_ecc_valid_o       (tp_ecc_valid_o),
      .tp_ecc_double_o      (tp_ecc_double_o),
      .tp_ecc_set_o         (tp_ecc_set_o),
      .tp_ecc_way_o         (tp_ecc_way_o),
      .tp_ecc_unfenced_o    (tp_ecc_unfenced_o),
      .tp_ecc_more_o        (tp_ecc_more_o)
  );

  // Every damaged way is written invalid, so its line leaves the count of the partition read
  // from it. An update that writes its own way invalid already reports that drop.
  assign tp_kind_s4 = tp_op_s4_q[OPF_KIND_LSB+:OPK_W];
  assign tp_lost_checked = tp_valid_s4_q &&
      ((tp_kind_s4 == OPK_NEW) || (tp_kind_s4 == OPK_REPLAY) || (tp_kind_s4 == OPK_DIRUPD));

  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_lost
      localparam [WAY_W-1:0] WAY_ID = way;
      wire emptied_by_update;

      assign emptied_by_update = (tp_kind_s4 == OPK_DIRUPD) &&
          (tp_op_s4_q[OPF_WAY_LSB+:WAY_W] == WAY_ID) && (tp_op_s4_q[OPF_DSTATE_LSB+:HST_W] == HST_I);
      assign tp_lost_ways[way] = tp_lost_checked && tp_double_s4[way] &&
          (tp_row_s4[way*WAY_DATA_W+WYF_STATE_LSB+:HST_W] != HST_I) && !emptied_by_update;
    end
  endgenerate

  // Count the lost lines of each partition
  generate
    for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_lost_part
      localparam [PART_W-1:0] PART_ID = part;
      reg [WAY_COUNT_W-1:0] count;
      integer way_index;

      always @* begin
        count = {WAY_COUNT_W{1'b0}};
        for (way_index = 0; way_index < NUM_WAYS; way_index = way_index + 1) begin
          count = count + {{(WAY_COUNT_W - 1) {1'b0}}, tp_lost_ways[way_index] &&
              (tp_row_s4[way_index*WAY_DATA_W+WYF_APART_LSB+:PART_W] == PART_ID)};
        end
      end

      assign tp_evt_lost_o[part*WAY_COUNT_W+:WAY_COUNT_W] = count;
    end
  endgenerate

  assign tp_ecc_syndrome_o = tp_err_syndrome_s4;

  // Report a visited row, leaving out ways with an uncorrectable error
  assign tp_walk_valid_o = tp_valid_s4_q && (tp_op_s4_q[OPF_KIND_LSB+:OPK_W] == OPK_WALK);

  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_walk
      wire [HST_W-1:0] state;

      assign state = tp_row_s4[way*WAY_DATA_W+WYF_STATE_LSB+:HST_W];
      assign tp_walk_ways_o[way] = (state != HST_I) && !tp_fenced_s4[way] && !tp_double_s4[way];
      assign tp_walk_dirty_o[way] = (state == HST_E) || (state == HST_O) || (state == HST_M);
      assign tp_walk_tags_o[way*TAG_W+:TAG_W] = tp_row_s4[way*WAY_DATA_W+WYF_TAG_LSB+:TAG_W];
      assign tp_walk_parts_o[way*PART_W+:PART_W] = tp_row_s4[way*WAY_DATA_W+WYF_APART_LSB+:PART_W];
    end
  endgenerate

endmodule
