// Fills inside the mask, tag pipeline proof harness

`include "tp_ports.vh"

module tagpipe_mask (
    clk,
    rst_n,
    trk_op_valid_i,
    trk_op_i,
    ig_req_valid_i,
    ig_req_i,
    mt_op_valid_i,
    mt_op_i,
    trk_cam_hit_s2_i,
    trk_cam_tail_s2_i,
    trk_cam_busy_s2_i,
    mem_wbb_look_hit_s2_i,
    mem_wbb_free_i,
    mem_wbb_free2_i,
    mem_wbb_free_id_i,
    tp_fence_clear_i,
    tp_fence_clear_index_i
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  parameter integer ECC_EN = 0;

  localparam integer NUM_SLICES = 2;
  localparam integer SETS = 8;
  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);
  localparam integer TAG_W = LINE_W - SLICE_W - SET_W;

  `include "apl_dir.vh"

  localparam integer FENCE_W = $clog2(NUM_FENCE);

  input wire clk;
  input wire rst_n;

  // Operations of the three sources
  input wire trk_op_valid_i;
  input wire [OP_W-1:0] trk_op_i;
  input wire ig_req_valid_i;
  input wire [OP_W-1:0] ig_req_i;
  input wire mt_op_valid_i;
  input wire [OP_W-1:0] mt_op_i;

  // Lookups and the writeback buffer, free in every cycle
  input wire trk_cam_hit_s2_i;
  input wire [TRK_W-1:0] trk_cam_tail_s2_i;
  input wire [NUM_WAYS-1:0] trk_cam_busy_s2_i;
  input wire mem_wbb_look_hit_s2_i;
  input wire mem_wbb_free_i;
  input wire mem_wbb_free2_i;
  input wire [WBB_W-1:0] mem_wbb_free_id_i;
  input wire tp_fence_clear_i;
  input wire [FENCE_W-1:0] tp_fence_clear_index_i;

  wire tp_trk_op_ready;
  wire tp_req_ready;
  wire tp_mt_op_ready;
  wire tp_start_valid;
  wire [START_W-1:0] tp_start;

  apl_tagpipe #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .SLICE_ID  (1),
      .ECC_EN    (ECC_EN)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_op_valid_i        (trk_op_valid_i),
      .tp_trk_op_ready_o     (tp_trk_op_ready),
      .trk_op_i              (trk_op_i),
      .ig_req_valid_i        (ig_req_valid_i),
      .tp_req_ready_o        (tp_req_ready),
      .ig_req_i              (ig_req_i),
      .mt_op_valid_i         (mt_op_valid_i),
      .tp_mt_op_ready_o      (tp_mt_op_ready),
      .mt_op_i               (mt_op_i),
      .tp_cam_valid_s1_o     (),
      .tp_cam_line_s1_o      (),
      .tp_cam_trk_s1_o       (),
      .tp_cam_replay_s1_o    (),
      .trk_cam_hit_s2_i      (trk_cam_hit_s2_i),
      .trk_cam_tail_s2_i     (trk_cam_tail_s2_i),
      .trk_cam_busy_s2_i     (trk_cam_busy_s2_i),
      .mem_wbb_look_hit_s2_i (mem_wbb_look_hit_s2_i),
      .mem_wbb_free_i        (mem_wbb_free_i),
      .mem_wbb_free2_i       (mem_wbb_free2_i),
      .mem_wbb_free_id_i     (mem_wbb_free_id_i),
      .tp_start_valid_o      (tp_start_valid),
      .tp_start_o            (tp_start),
      .tp_fence_clear_i      (tp_fence_clear_i),
      .tp_fence_clear_index_i(tp_fence_clear_index_i),
      `TP_UNWATCHED_CONNECT
  );

  // Hold reset for the first cycle only
  fv_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .init_o()
  );

  // The three sources hold an operation until it is taken
  fv_hold #(
      .COUNT(3),
      .WIDTH(OP_W)
  ) u_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i({mt_op_valid_i, ig_req_valid_i, trk_op_valid_i}),
      .ready_i({tp_mt_op_ready, tp_req_ready, tp_trk_op_ready}),
      .data_i ({mt_op_i, ig_req_i, trk_op_i})
  );

  wire [OPK_W-1:0] trk_kind = trk_op_i[OPF_KIND_LSB+:OPK_W];
  wire [OPK_W-1:0] ig_kind = ig_req_i[OPF_KIND_LSB+:OPK_W];
  wire [OPK_W-1:0] mt_kind = mt_op_i[OPF_KIND_LSB+:OPK_W];

  always @* begin
    if (rst_n) begin
      // Each source sends only its own kinds of operation
      if (trk_op_valid_i) assume (trk_kind == OPK_REPLAY || trk_kind == OPK_DIRUPD);
      if (ig_req_valid_i) assume (ig_kind == OPK_NEW);
      if (mt_op_valid_i) assume (mt_kind == OPK_INIT || mt_kind == OPK_WALK || mt_kind == OPK_NEW);
    end
  end

  // A way outside the mask of a request, or busy with another tracker at its lookup, never takes
  // a new line, either in the row written at S4 or as the way that the tracker fills
  wire [OPK_W-1:0] kind_s4 = dut.tp_op_s4_q[OPF_KIND_LSB+:OPK_W];
  wire [MASK_W-1:0] mask_s4 = dut.tp_op_s4_q[OPF_MASK_LSB+:MASK_W];
  wire request_s4 = dut.tp_valid_s4_q && (kind_s4 == OPK_NEW || kind_s4 == OPK_REPLAY);
  wire [STM_W-1:0] start_mode = tp_start[STF_MODE_LSB+:STM_W];
  wire [WAY_W-1:0] start_way = tp_start[STF_WAY_LSB+:WAY_W];

  // Carry the busy ways of each lookup to S4
  reg [NUM_WAYS-1:0] busy_s3_q;
  reg [NUM_WAYS-1:0] busy_s4_q;

  always @(posedge clk) begin
    busy_s3_q <= trk_cam_busy_s2_i;
    busy_s4_q <= busy_s3_q;
  end

  reg outside_fill;
  reg busy_fill;
  reg new_line;
  integer way;
  always @* begin
    outside_fill = 1'b0;
    busy_fill = 1'b0;
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      new_line = dut.tp_push_row[way*WAY_STORE_W+WYF_STATE_LSB+:HST_W] != HST_I &&
          (dut.tp_row_s4[way*WAY_DATA_W+WYF_STATE_LSB+:HST_W] == HST_I ||
           dut.tp_push_row[way*WAY_STORE_W+WYF_TAG_LSB+:TAG_W] !=
           dut.tp_row_s4[way*WAY_DATA_W+WYF_TAG_LSB+:TAG_W]);
      if (!mask_s4[way] && new_line) begin
        outside_fill = 1'b1;
      end
      if (busy_s4_q[way] && new_line) begin
        busy_fill = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (request_s4 && dut.tp_push) begin
        p_row_in_mask : assert (!outside_fill);
        p_row_not_busy : assert (!busy_fill);
      end
      if (tp_start_valid && tp_start[STF_ALLOC_LSB] && start_mode == STM_ACTIVE) begin
        p_victim_not_busy : assert (!busy_s4_q[start_way]);
      end
      if (tp_start_valid && tp_start[STF_ALLOC_LSB] &&
          (start_mode == STM_ACTIVE || start_mode == STM_DONE)) begin
        p_fill_way_in_mask : assert (mask_s4[start_way]);
      end
    end
  end

endmodule
