// Victims of the tag pipeline against the trackers, joint proof harness

`include "trk_ports.vh"
`include "tp_ports.vh"

module trk_victim (
    clk,
    rst_n,
    ig_take_i,
    ig_evt_take_i,
    ig_req_valid_i,
    ig_req_i,
    mem_wbb_look_hit_s2_i,
    mem_wbb_free_i,
    mem_wbb_free2_i,
    mem_wbb_free_id_i,
    `TRK_FREE_PORTS
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_flow.vh"

  localparam integer NUM_SLICES = 2;
  localparam integer SETS = 8;
  localparam integer SLICE_ID = 1;
  localparam integer ECC_EN = 0;
  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);
  localparam integer TAG_W = LINE_W - SLICE_W - SET_W;
  localparam integer UPPER_W = LINE_W - SLICE_W;

  `include "apl_dir.vh"

  localparam integer BANK_ROWS = SETS / DIR_BANKS;
  localparam integer FENCE_W = $clog2(NUM_FENCE);

  input wire clk;
  input wire rst_n;

  // Reservation and new requests of apl_ingress
  input wire ig_take_i;
  input wire ig_evt_take_i;
  input wire ig_req_valid_i;
  input wire [OP_W-1:0] ig_req_i;

  // Writeback buffer
  input wire mem_wbb_look_hit_s2_i;
  input wire mem_wbb_free_i;
  input wire mem_wbb_free2_i;
  input wire [WBB_W-1:0] mem_wbb_free_id_i;

  // Reservation partition and hart, job ports and completions of the trackers
  `TRK_FREE_INPUTS

  // Tracker and tag pipeline links
  wire trk_free;
  wire [TRK_W-1:0] trk_free_id;
  wire evt_free;
  wire [TRK_W-1:0] evt_free_id;
  wire tp_cam_valid_s1;
  wire [LINE_W-1:0] tp_cam_line_s1;
  wire [TRK_W-1:0] tp_cam_trk_s1;
  wire tp_cam_replay_s1;
  wire trk_cam_hit_s2;
  wire [TRK_W-1:0] trk_cam_tail_s2;
  wire [NUM_WAYS-1:0] trk_cam_busy_s2;
  wire tp_start_valid;
  wire [START_W-1:0] tp_start;
  wire trk_op_valid;
  wire tp_trk_op_ready;
  wire [OP_W-1:0] trk_op;
  wire tp_req_ready;

  apl_trk #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .QUOTA_EN  (0)
  ) u_trk (
      .trk_free_o        (trk_free),
      .trk_free_id_o     (trk_free_id),
      .ig_take_i         (ig_take_i && trk_free),
      .evt_free_o        (evt_free),
      .evt_free_id_o     (evt_free_id),
      .ig_evt_take_i     (ig_evt_take_i && evt_free && !(ig_take_i && trk_free)),
      .mt_rsv_req_i      (1'b0),
      .mt_rsv_part_i     ({PART_W{1'b0}}),
      .tp_cam_valid_s1_i (tp_cam_valid_s1),
      .tp_cam_line_s1_i  (tp_cam_line_s1),
      .tp_cam_trk_s1_i   (tp_cam_trk_s1),
      .tp_cam_replay_s1_i(tp_cam_replay_s1),
      .trk_cam_hit_s2_o  (trk_cam_hit_s2),
      .trk_cam_tail_s2_o (trk_cam_tail_s2),
      .trk_cam_busy_s2_o (trk_cam_busy_s2),
      .tp_start_valid_i  (tp_start_valid),
      .tp_start_i        (tp_start),
      .trk_op_valid_o    (trk_op_valid),
      .tp_trk_op_ready_i (tp_trk_op_ready),
      .trk_op_o          (trk_op),
      `TRK_FREE_CONNECT
  );

  apl_tagpipe #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .SLICE_ID  (SLICE_ID),
      .ECC_EN    (ECC_EN)
  ) u_tp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_op_valid_i        (trk_op_valid),
      .tp_trk_op_ready_o     (tp_trk_op_ready),
      .trk_op_i              (trk_op),
      .ig_req_valid_i        (ig_req_valid_i),
      .tp_req_ready_o        (tp_req_ready),
      .ig_req_i              (ig_req_i),
      .mt_op_valid_i         (1'b0),
      .tp_mt_op_ready_o      (),
      .mt_op_i               ({OP_W{1'b0}}),
      .tp_cam_valid_s1_o     (tp_cam_valid_s1),
      .tp_cam_line_s1_o      (tp_cam_line_s1),
      .tp_cam_trk_s1_o       (tp_cam_trk_s1),
      .tp_cam_replay_s1_o    (tp_cam_replay_s1),
      .trk_cam_hit_s2_i      (trk_cam_hit_s2),
      .trk_cam_tail_s2_i     (trk_cam_tail_s2),
      .trk_cam_busy_s2_i     (trk_cam_busy_s2),
      .mem_wbb_look_hit_s2_i (mem_wbb_look_hit_s2_i),
      .mem_wbb_free_i        (mem_wbb_free_i),
      .mem_wbb_free2_i       (mem_wbb_free2_i),
      .mem_wbb_free_id_i     (mem_wbb_free_id_i),
      .tp_start_valid_o      (tp_start_valid),
      .tp_start_o            (tp_start),
      .tp_fence_clear_i      (1'b0),
      .tp_fence_clear_index_i({FENCE_W{1'b0}}),
      `TP_UNWATCHED_CONNECT
  );

  // Hold reset for the first cycle only
  wire init;

  fv_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .init_o(init)
  );

  // Start from any directory in which a set holds each tag at most once, a superset of what the
  // init walk leaves
  wire [DIR_BANKS*BANK_ROWS*ROW_STORE_W-1:0] dir_rows;
  genvar bank;
  genvar bank_row;
  generate
    for (bank = 0; bank < DIR_BANKS; bank = bank + 1) begin : g_bank
      for (bank_row = 0; bank_row < BANK_ROWS; bank_row = bank_row + 1) begin : g_row
        assign dir_rows[(bank*BANK_ROWS+bank_row)*ROW_STORE_W+:ROW_STORE_W] =
            u_tp.u_dir.g_bank[bank].u_ram.g_flop.ram_store_q[bank_row];
      end
    end
  endgenerate

  integer row;
  integer way;
  integer twin;
  always @* begin
    if (init) begin
      for (row = 0; row < DIR_BANKS * BANK_ROWS; row = row + 1) begin
        for (way = 0; way < NUM_WAYS; way = way + 1) begin
          for (twin = way + 1; twin < NUM_WAYS; twin = twin + 1) begin
            assume (dir_rows[row*ROW_STORE_W+way*WAY_STORE_W+WYF_STATE_LSB+:HST_W] == HST_I ||
                    dir_rows[row*ROW_STORE_W+twin*WAY_STORE_W+WYF_STATE_LSB+:HST_W] == HST_I ||
                    dir_rows[row*ROW_STORE_W+way*WAY_STORE_W+WYF_TAG_LSB+:TAG_W] !=
                    dir_rows[row*ROW_STORE_W+twin*WAY_STORE_W+WYF_TAG_LSB+:TAG_W]);
          end
        end
      end
    end
  end

  // Lines that hash to this slice
  function automatic in_slice;
    input [LINE_W-1:0] line;
    reg [SLICE_W-1:0] fold;
    integer position;
    begin
      fold = SLICE_ID[SLICE_W-1:0];
      for (position = 0; position < UPPER_W; position = position + 1) begin
        fold[position%SLICE_W] = fold[position%SLICE_W] ^ line[SLICE_W+position];
      end
      in_slice = line[SLICE_W-1:0] == fold;
    end
  endfunction

  // Trackers of both classes reserved by apl_ingress whose request is not sent yet
  reg [NUM_TRK_ALL-1:0] reserved_q;
  wire [TRK_W-1:0] req_trk = ig_req_i[OPF_TRK_LSB+:TRK_W];
  wire [REQ_OP_W-1:0] req_op = ig_req_i[OPF_OP_LSB+:REQ_OP_W];
  wire req_sent = ig_req_valid_i && tp_req_ready;
  wire evt_take = ig_evt_take_i && evt_free && !(ig_take_i && trk_free);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= {NUM_TRK_ALL{1'b0}};
    end else begin
      if (req_sent) begin
        reserved_q[req_trk] <= 1'b0;
      end
      if (ig_take_i && trk_free) begin
        reserved_q[trk_free_id] <= 1'b1;
      end
      if (evt_take) begin
        reserved_q[evt_free_id] <= 1'b1;
      end
    end
  end

  // Valid/ready handshake of the request port
  fv_hold #(
      .WIDTH(OP_W)
  ) u_req_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(ig_req_valid_i),
      .ready_i(tp_req_ready),
      .data_i (ig_req_i)
  );

  always @* begin
    if (rst_n) begin
      // A request is a new one for a reserved tracker, on a line of this slice, formed as
      // apl_ingress forms it
      if (ig_req_valid_i) begin
        assume (ig_req_i[OPF_KIND_LSB+:OPK_W] == OPK_NEW);
        assume (req_op <= REQ_MASK_UPDATE || req_op == REQ_ATOMIC);
        assume (req_trk < NUM_TRK_ALL && reserved_q[req_trk]);
        assume ((req_trk >= NUM_TRK) == (req_op == REQ_EVICT_CLEAN || req_op == REQ_WRITE_BACK));
        assume (in_slice(ig_req_i[OPF_LINE_LSB+:LINE_W]));
        assume (ig_req_i[OPF_WAY_LSB+:WAY_W] == {WAY_W{1'b0}});
        assume (ig_req_i[OPF_DSTATE_LSB+:HST_W] == HST_I);
        assume (ig_req_i[OPF_DSHARERS_LSB+:NUM_HARTS] == {NUM_HARTS{1'b0}});
      end
    end
  end

  // Decode the start
  wire [STM_W-1:0] start_mode = tp_start[STF_MODE_LSB+:STM_W];
  wire [LINE_W-1:0] start_line = tp_start[STF_LINE_LSB+:LINE_W];
  wire [TRK_W-1:0] start_trk = tp_start[STF_TRK_LSB+:TRK_W];
  wire [LINE_W-1:0] start_vic_line = tp_start[STF_VIC_LINE_LSB+:LINE_W];
  wire start_vic = tp_start_valid && start_mode == STM_ACTIVE && tp_start[STF_VIC_VALID_LSB] &&
      tp_start[STF_VIC_STATE_LSB+:HST_W] != HST_I;

  // The victim relation and the one-holder relation on the CAM entries
  wire vic_clash;
  wire two_hold;

  trk_lines #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS)
  ) u_lines (
      .hold_i          (u_trk.trk_hold),
      .req_valid_i     (u_trk.u_cam.cm_req_valid_q),
      .req_line_i      (u_trk.u_cam.cm_req_line_q),
      .vic_valid_i     (u_trk.u_cam.cm_vic_valid_q),
      .vic_line_i      (u_trk.u_cam.cm_vic_line_q),
      .start_vic_i     (start_vic),
      .start_line_i    (start_line),
      .start_vic_line_i(start_vic_line),
      .vic_clash_o     (vic_clash),
      .two_hold_o      (two_hold)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      p_victim_free : assert (!vic_clash);
      p_one_holder : assert (!two_hold);
    end
  end

  // Atomics at their job, done with and without an error, and released
  localparam integer ENTRY_W = 4;
  localparam [ENTRY_W-1:0] ENTRY_ACTIVE = 4'd7;
  wire [NUM_TRK-1:0] atomic;
  wire [NUM_TRK-1:0] amo_job;
  wire [NUM_TRK-1:0] amo_done;

  genvar entry;
  generate
    for (entry = 0; entry < NUM_TRK; entry = entry + 1) begin : g_atomic
      assign atomic[entry] = (u_trk.g_entry[entry].u_entry.en_op_q == REQ_ATOMIC);
      assign amo_job[entry] = atomic[entry] &&
          (u_trk.g_entry[entry].u_entry.en_state_q == ENTRY_ACTIVE) &&
          u_trk.g_entry[entry].u_entry.u_flow.fl_load_q[LOAD_AMO];
      assign amo_done[entry] = amo_job[entry] && u_trk.trk_ddone_oh[entry] &&
          (dt_ddone_i[DDF_KIND_LSB+:DJK_W] == DJK_AMO);
    end
  endgenerate

  wire amo_release = u_trk.trk_rel_valid && (u_trk.trk_rel_id < NUM_TRK) && atomic[u_trk.trk_rel_id];

  // Reach an active start that evicts a valid line, and an Atomic through its job to its release
  always @(posedge clk) begin
    if (rst_n) begin
      c_victim : cover (start_vic);
      c_amo_job : cover (|amo_job);
      c_amo_done : cover (|amo_done && !dt_ddone_i[DDF_ERR_LSB]);
      c_amo_failed : cover (|amo_done && dt_ddone_i[DDF_ERR_LSB]);
      c_amo_release : cover (amo_release);
    end
  end

endmodule
