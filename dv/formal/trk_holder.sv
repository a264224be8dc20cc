// One holder per line, tracker proof harness

`include "trk_ports.vh"

module trk_holder (
    clk,
    rst_n,
    ig_take_i,
    evt_take_i,
    mt_rsv_req_i,
    mt_rsv_part_i,
    pick_op_i,
    new_valid_i,
    new_trk_i,
    new_line_i,
    pick_mode_i,
    start_free_i,
    `TRK_FREE_PORTS
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_flow.vh"

  localparam integer NUM_SLICES = 2;
  localparam integer SETS = 4;
  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);

  input wire clk;
  input wire rst_n;

  // Reservation by apl_ingress and the walk
  input wire ig_take_i;
  input wire evt_take_i;
  input wire mt_rsv_req_i;
  input wire [PART_W-1:0] mt_rsv_part_i;

  // Tag pipeline choices
  input wire pick_op_i;
  input wire new_valid_i;
  input wire [TRK_W-1:0] new_trk_i;
  input wire [LINE_W-1:0] new_line_i;
  input wire [STM_W-1:0] pick_mode_i;
  input wire [START_W-1:0] start_free_i;

  // Reservation partition and hart, job ports and completions
  `TRK_FREE_INPUTS

  // Kinds of operation in the pipeline model
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_NEW = 2'd0;
  localparam [KIND_W-1:0] KIND_REPLAY = 2'd1;
  localparam [KIND_W-1:0] KIND_DIRUPD = 2'd2;

  // Tracker outputs
  wire trk_free;
  wire [TRK_W-1:0] trk_free_id;
  wire evt_free;
  wire [TRK_W-1:0] evt_free_id;
  wire trk_cam_hit_s2;
  wire [TRK_W-1:0] trk_cam_tail_s2;
  wire [NUM_WAYS-1:0] trk_cam_busy_s2;
  wire trk_op_valid;
  wire [OP_W-1:0] trk_op;

  // Pipeline model, S1 to S4
  reg s1_valid_q;
  reg [KIND_W-1:0] s1_kind_q;
  reg [TRK_W-1:0] s1_trk_q;
  reg [LINE_W-1:0] s1_line_q;
  reg s2_valid_q;
  reg [KIND_W-1:0] s2_kind_q;
  reg [TRK_W-1:0] s2_trk_q;
  reg [LINE_W-1:0] s2_line_q;
  reg s3_valid_q;
  reg [KIND_W-1:0] s3_kind_q;
  reg [TRK_W-1:0] s3_trk_q;
  reg [LINE_W-1:0] s3_line_q;
  reg s3_hit_q;
  reg [TRK_W-1:0] s3_tail_q;
  reg s4_valid_q;
  reg [KIND_W-1:0] s4_kind_q;
  reg [TRK_W-1:0] s4_trk_q;
  reg [LINE_W-1:0] s4_line_q;
  reg s4_hit_q;
  reg [TRK_W-1:0] s4_tail_q;

  wire s1_hold;
  wire s1_adv;
  wire s1_load;
  wire op_take;
  wire new_take;
  wire [KIND_W-1:0] op_kind;
  wire in_pipe;
  wire look_valid;

  reg [STM_W-1:0] start_mode;
  reg [START_W-1:0] start;
  wire start_valid;
  wire start_vic;
  wire [LINE_W-1:0] start_vic_line;

  // Trackers of both classes out of the free pools, the offered ones included. The full proof sets
  // the limit above NUM_TRK_ALL, so every tracker is usable.
  parameter integer IN_USE_MAX = 4;
  reg [TRK_W:0] in_use;
  wire room;

  function automatic [SET_W-1:0] set_of;
    input [LINE_W-1:0] line;
    begin
      set_of = line[SLICE_W+:SET_W];
    end
  endfunction

  apl_trk #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .QUOTA_EN  (0)
  ) dut (
      .trk_free_o        (trk_free),
      .trk_free_id_o     (trk_free_id),
      .ig_take_i         (ig_take_i && trk_free && room),
      .evt_free_o        (evt_free),
      .evt_free_id_o     (evt_free_id),
      .ig_evt_take_i     (evt_take_i && evt_free && room && !(ig_take_i && trk_free)),
      .mt_rsv_req_i      (mt_rsv_req_i && room),
      .mt_rsv_part_i     (mt_rsv_part_i),
      .tp_cam_valid_s1_i (look_valid),
      .tp_cam_line_s1_i  (s1_line_q),
      .tp_cam_trk_s1_i   (s1_trk_q),
      .tp_cam_replay_s1_i(s1_kind_q == KIND_REPLAY),
      .trk_cam_hit_s2_o  (trk_cam_hit_s2),
      .trk_cam_tail_s2_o (trk_cam_tail_s2),
      .trk_cam_busy_s2_o (trk_cam_busy_s2),
      .tp_start_valid_i  (start_valid),
      .tp_start_i        (start),
      .trk_op_valid_o    (trk_op_valid),
      .tp_trk_op_ready_i (op_take),
      .trk_op_o          (trk_op),
      `TRK_FREE_CONNECT
  );

  // Keep the bounded proof to four trackers in use, which is enough for two requests on one line
  // and a third whose victim is that line
  integer slot;
  always @* begin
    in_use = {(TRK_W + 1) {1'b0}};
    for (slot = 0; slot < NUM_TRK; slot = slot + 1) begin
      in_use = in_use + {{TRK_W{1'b0}}, !dut.u_alloc.al_free_q[slot]};
    end
    for (slot = 0; slot < NUM_EVT; slot = slot + 1) begin
      in_use = in_use + {{TRK_W{1'b0}}, !dut.u_alloc.al_evt_free_q[slot]};
    end
  end

  assign room = in_use < IN_USE_MAX;

  // Hold reset for the first cycle only
  fv_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .init_o()
  );

  // Hold S1 behind an older operation on the same set, as the tag pipeline does
  assign s1_hold = s1_valid_q && ((s2_valid_q && (set_of(
      s2_line_q
  ) == set_of(
      s1_line_q
  ))) || (s3_valid_q && (set_of(
      s3_line_q
  ) == set_of(
      s1_line_q
  ))) || (s4_valid_q && (set_of(
      s4_line_q
  ) == set_of(
      s1_line_q
  ))));
  assign s1_adv = s1_valid_q && !s1_hold;
  assign s1_load = !s1_valid_q || s1_adv;
  assign look_valid = s1_adv && (s1_kind_q != KIND_DIRUPD);

  // Take a tracker operation or a new request into S1, in either order
  assign op_kind = (trk_op[OPF_KIND_LSB+:OPK_W] == OPK_DIRUPD) ? KIND_DIRUPD : KIND_REPLAY;
  assign op_take = s1_load && trk_op_valid && pick_op_i;
  assign in_pipe = (s1_valid_q && (s1_trk_q == new_trk_i)) ||
      (s2_valid_q && (s2_trk_q == new_trk_i)) || (s3_valid_q && (s3_trk_q == new_trk_i)) ||
      (s4_valid_q && (s4_trk_q == new_trk_i));

  // A new request comes only with a tracker reserved for it and not yet started
  assign new_take = s1_load && !op_take && new_valid_i && (new_trk_i < NUM_TRK_ALL) &&
      dut.trk_startable[new_trk_i] && !dut.u_cam.cm_req_valid_q[new_trk_i] && !in_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      if (s1_load) begin
        s1_valid_q <= op_take || new_take;
      end
      s2_valid_q <= s1_adv;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always @(posedge clk) begin
    if (op_take) begin
      s1_kind_q <= op_kind;
      s1_trk_q  <= trk_op[OPF_TRK_LSB+:TRK_W];
      s1_line_q <= trk_op[OPF_LINE_LSB+:LINE_W];
    end else if (new_take) begin
      s1_kind_q <= KIND_NEW;
      s1_trk_q  <= new_trk_i;
      s1_line_q <= new_line_i;
    end
    if (s1_adv) begin
      s2_kind_q <= s1_kind_q;
      s2_trk_q  <= s1_trk_q;
      s2_line_q <= s1_line_q;
    end
    s3_kind_q <= s2_kind_q;
    s3_trk_q  <= s2_trk_q;
    s3_line_q <= s2_line_q;
    s3_hit_q  <= trk_cam_hit_s2;
    s3_tail_q <= trk_cam_tail_s2;
    s4_kind_q <= s3_kind_q;
    s4_trk_q  <= s3_trk_q;
    s4_line_q <= s3_line_q;
    s4_hit_q  <= s3_hit_q;
    s4_tail_q <= s3_tail_q;
  end

  // Start at S4: wait behind the CAM's tail on a hit, otherwise any outcome of the lookup. An
  // eviction tracker never allocates, so it never waits for its set or a buffer entry.
  assign start_valid = s4_valid_q;
  wire start_evict = (s4_trk_q >= NUM_TRK);

  // Operand state of an Atomic, as apl_trk_entry encodes it
  localparam [2:0] OPS_STORED = 3'd5;

  // A new request may be an Atomic, and a replay keeps the request of its first start
  wire [NUM_TRK_ALL-1:0] atomic;
  wire [NUM_TRK_ALL-1:0] amo_seen;
  wire [NUM_TRK_ALL-1:0] amo_operand;

  genvar entry;
  generate
    for (entry = 0; entry < NUM_TRK_ALL; entry = entry + 1) begin : g_atomic
      assign atomic[entry] = (dut.g_entry[entry].u_entry.en_op_q == REQ_ATOMIC);
      assign amo_seen[entry] = dut.g_entry[entry].u_entry.u_flow.fl_seen_q[SEEN_AMO];
      assign amo_operand[entry] = (dut.g_entry[entry].u_entry.g_operand.en_opnd_q == OPS_STORED);
    end
  endgenerate

  wire start_amo = !start_evict && (s4_kind_q != KIND_DIRUPD) && ((s4_kind_q == KIND_NEW) ?
      (start_free_i[STF_OP_LSB+:REQ_OP_W] == REQ_ATOMIC) : atomic[s4_trk_q]);

  always @* begin
    if (s4_kind_q == KIND_DIRUPD) begin
      start_mode = STM_UPDATED;
    end else if (s4_hit_q) begin
      start_mode = STM_WAIT_LINE;
    end else if ((pick_mode_i == STM_DONE && !start_amo) ||
                 (!start_evict && (pick_mode_i == STM_WAIT_SET || pick_mode_i == STM_WAIT_WBB))) begin
      start_mode = pick_mode_i;
    end else begin
      start_mode = STM_ACTIVE;
    end
  end

  // Keep only the plan fields that decide how long a tracker holds its line: the CompAck it
  // waits for, the victim it evicts, the way it takes, and for an Atomic its fill, its error and
  // the state it found. An eviction needs neither a CompAck nor a victim, and an Atomic never
  // waits for a CompAck or completes at S4.
  always @* begin
    start = {START_W{1'b0}};
    start[STF_HIT_LSB] = start_free_i[STF_HIT_LSB];
    start[STF_ALLOC_LSB] = start_free_i[STF_ALLOC_LSB] && !start_evict;
    start[STF_WAY_LSB+:WAY_W] = start_free_i[STF_WAY_LSB+:WAY_W];
    start[STF_ACK_LSB] = start_free_i[STF_ACK_LSB] && !start_evict && !start_amo;
    start[STF_VIC_VALID_LSB] = start_free_i[STF_VIC_VALID_LSB] && !start_evict;
    start[STF_VIC_LINE_LSB+:LINE_W] = start_free_i[STF_VIC_LINE_LSB+:LINE_W];
    start[STF_VIC_STATE_LSB+:HST_W] = start_free_i[STF_VIC_STATE_LSB+:HST_W];
    start[STF_TRK_LSB+:TRK_W] = s4_trk_q;
    start[STF_MODE_LSB+:STM_W] = start_mode;
    start[STF_HOLDER_LSB+:TRK_W] = (start_mode == STM_WAIT_LINE) ? s4_tail_q : {TRK_W{1'b0}};
    start[STF_LINE_LSB+:LINE_W] = s4_line_q;

    // Fill a miss of an Atomic from memory, unless it is refused with an error
    if (start_amo) begin
      start[STF_OP_LSB+:REQ_OP_W] = REQ_ATOMIC;
      start[STF_RESP_LSB+:RK_W] = RK_ATOMIC;
      start[STF_NSTATE_LSB+:HST_W] = HST_M;
      start[STF_OSTATE_LSB+:HST_W] = start_free_i[STF_OSTATE_LSB+:HST_W];
      start[STF_ERR_LSB] = start_free_i[STF_ERR_LSB];
      start[STF_SRC_LSB+:SRC_W] = (start_free_i[STF_HIT_LSB] || start_free_i[STF_ERR_LSB]) ?
          SRC_NONE : SRC_MEM;
    end
  end

  assign start_vic = start_valid && (start_mode == STM_ACTIVE) && start[STF_VIC_VALID_LSB] &&
      (start[STF_VIC_STATE_LSB+:HST_W] != HST_I);
  assign start_vic_line = start[STF_VIC_LINE_LSB+:LINE_W];

  // The victim relation and the one-holder relation on the CAM entries
  wire vic_clash;
  wire two_hold;

  trk_lines #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS)
  ) u_lines (
      .hold_i          (dut.trk_hold),
      .req_valid_i     (dut.u_cam.cm_req_valid_q),
      .req_line_i      (dut.u_cam.cm_req_line_q),
      .vic_valid_i     (dut.u_cam.cm_vic_valid_q),
      .vic_line_i      (dut.u_cam.cm_vic_line_q),
      .start_vic_i     (start_vic),
      .start_line_i    (s4_line_q),
      .start_vic_line_i(start_vic_line),
      .vic_clash_o     (vic_clash),
      .two_hold_o      (two_hold)
  );

  // Constrain the victim as the directory and the busy ways give it, the relation that
  // trk_victim proves on the real tag pipeline
  always @* begin
    assume (!vic_clash);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_one_holder : assert (!two_hold);
    end
  end

  // Helper properties that make the one-holder property inductive. They are asserted and proven
  // with it, never assumed.

  // Tracker states, as apl_trk_entry encodes them
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_FREE = 4'd0;
  localparam [STATE_W-1:0] ST_RSV = 4'd1;
  localparam [STATE_W-1:0] ST_PIPE = 4'd2;
  localparam [STATE_W-1:0] ST_WAIT_LINE = 4'd3;
  localparam [STATE_W-1:0] ST_ACTIVE = 4'd7;
  localparam [STATE_W-1:0] ST_REL_SENT = 4'd10;
  localparam [STATE_W-1:0] ST_FREEING = 4'd11;

  // Collect the per-tracker state of both classes. Eviction trackers hold no victim.
  wire [NUM_TRK_ALL*STATE_W-1:0] state;
  wire [NUM_TRK_ALL-1:0] member = dut.u_cam.cm_req_valid_q;
  wire [NUM_TRK_ALL-1:0] tail = dut.u_cam.cm_tail_q;
  wire [NUM_TRK_ALL-1:0] vic_valid = {{NUM_EVT{1'b0}}, dut.u_cam.cm_vic_valid_q};
  wire [NUM_TRK_ALL-1:0] holder_vic = dut.u_cam.cm_holder_vic_q;
  wire [NUM_TRK_ALL-1:0] gone_line = dut.u_cam.cm_gone_line_q;
  wire [NUM_TRK_ALL*LINE_W-1:0] req_line = dut.u_cam.cm_req_line_q;
  wire [NUM_TRK_ALL*LINE_W-1:0] vic_line = {{(NUM_EVT * LINE_W) {1'b0}}, dut.u_cam.cm_vic_line_q};
  wire [NUM_TRK_ALL*TRK_W-1:0] holder = dut.u_cam.cm_holder_q;
  wire [NUM_TRK_ALL-1:0] holding;
  wire [NUM_TRK_ALL-1:0] blocked;

  // A tracker freed at S4 waits a cycle for its counts to come back. A replayed one stays in
  // the CAM until then, a first start never enters it.
  wire [NUM_TRK_ALL-1:0] direct = dut.trk_drel_valid_q ?
      ({{(NUM_TRK_ALL - 1) {1'b0}}, 1'b1} << dut.trk_drel_id_q) : {NUM_TRK_ALL{1'b0}};
  wire [NUM_TRK_ALL-1:0] direct_line = dut.trk_drel_line_q ? direct : {NUM_TRK_ALL{1'b0}};

  // Steps that each tracker's flow needs and the jobs it has had taken
  wire [NUM_TRK_ALL*NEED_W-1:0] need;
  wire [NUM_TRK_ALL*LOAD_W-1:0] loaded;

  genvar index;
  generate
    for (index = 0; index < NUM_TRK_ALL; index = index + 1) begin : g_state
      assign state[index*STATE_W+:STATE_W] = dut.g_entry[index].u_entry.en_state_q;
      assign need[index*NEED_W+:NEED_W] = dut.g_entry[index].u_entry.u_flow.fl_need_q;
      assign loaded[index*LOAD_W+:LOAD_W] = dut.g_entry[index].u_entry.u_flow.fl_load_q;
      assign holding[index] = state[index*STATE_W+:STATE_W] >= ST_ACTIVE &&
          state[index*STATE_W+:STATE_W] != ST_FREEING;
      assign blocked[index] = state[index*STATE_W+:STATE_W] == ST_WAIT_LINE &&
          !holder_vic[index] && !gone_line[index];
    end
  endgenerate

  // Re-entries in the issue registers
  // The issue ports take their requesters in groups of eight, each with a candidate register
  localparam integer GROUPS = (NUM_TRK_ALL + 7) / 8;
  wire [GROUPS-1:0] op_cands_valid = dut.u_op_issue.is_cand_valid_q;
  wire [GROUPS*TRK_W-1:0] op_cands_trk = dut.u_op_issue.is_cand_index_q;
  wire [GROUPS*OP_W-1:0] op_cands = dut.u_op_issue.is_cand_data_q;
  wire [GROUPS-1:0] rel_cands_valid = dut.u_rel_issue.is_cand_valid_q;
  wire [GROUPS*TRK_W-1:0] rel_cands_trk = dut.u_rel_issue.is_cand_index_q;
  reg op_cand_valid;
  reg [TRK_W-1:0] op_cand_trk;
  reg [OP_W-1:0] op_cand;
  reg op_cand_replay;
  reg rel_cand_valid;
  reg [TRK_W-1:0] rel_cand_trk;
  integer group;
  wire op_out_valid = dut.u_op_issue.is_out_valid_q;
  wire [TRK_W-1:0] op_out_trk = dut.u_op_issue.is_out_index_q;
  wire [OP_W-1:0] op_out = dut.u_op_issue.is_out_data_q;
  wire op_out_replay = op_out_valid && op_out[OPF_KIND_LSB+:OPK_W] != OPK_DIRUPD;

  // Releases in the issue registers
  wire rel_out_valid = dut.u_rel_issue.is_out_valid_q;
  wire [TRK_W-1:0] rel_out_trk = dut.u_rel_issue.is_out_index_q;
  wire rel_fast_valid = dut.trk_fast_valid_q;
  wire [TRK_W-1:0] rel_fast_trk = dut.trk_fast_id_q;

  // Operations of the pipeline model that looked up the CAM, and what they found
  wire [3:0] stage_valid = {s4_valid_q, s3_valid_q, s2_valid_q, s1_valid_q};
  wire [4*KIND_W-1:0] stage_kind = {s4_kind_q, s3_kind_q, s2_kind_q, s1_kind_q};
  wire [4*TRK_W-1:0] stage_trk = {s4_trk_q, s3_trk_q, s2_trk_q, s1_trk_q};
  wire [4*LINE_W-1:0] stage_line = {s4_line_q, s3_line_q, s2_line_q, s1_line_q};
  wire [3:0] stage_hit = {s4_hit_q, s3_hit_q, dut.u_cam.trk_cam_hit_s2_o, 1'b0};
  wire [4*TRK_W-1:0] stage_tail = {s4_tail_q, s3_tail_q, dut.u_cam.trk_cam_tail_s2_o, {TRK_W{1'b0}}};


  // Order of arrival on the CAM, kept by the harness. Row t holds the trackers that were already
  // in the CAM when t first started. A start freed at S4 never enters the CAM.
  reg [NUM_TRK_ALL*NUM_TRK_ALL-1:0] before_q;
  wire first_start = start_valid && start_mode != STM_UPDATED && !member[s4_trk_q] && !dut.trk_done_direct;
  wire [NUM_TRK_ALL-1:0] released = (dut.trk_rel_valid ?
      ({{(NUM_TRK_ALL - 1) {1'b0}}, 1'b1} << dut.trk_rel_id) : {NUM_TRK_ALL{1'b0}}) | direct_line;

  integer row;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_q <= {(NUM_TRK_ALL * NUM_TRK_ALL) {1'b0}};
    end else begin
      for (row = 0; row < NUM_TRK_ALL; row = row + 1) begin
        if (released[row]) begin
          before_q[row*NUM_TRK_ALL+:NUM_TRK_ALL] <= {NUM_TRK_ALL{1'b0}};
        end else if (first_start && s4_trk_q == row) begin
          before_q[row*NUM_TRK_ALL+:NUM_TRK_ALL] <= member & ~released;
        end else begin
          before_q[row*NUM_TRK_ALL+:NUM_TRK_ALL] <= before_q[row*NUM_TRK_ALL+:NUM_TRK_ALL] & ~released;
        end
      end
    end
  end

  reg inv_state;
  reg inv_before;
  reg inv_tail;
  reg inv_block;
  reg inv_order;
  reg inv_vic;
  reg inv_issue;
  reg inv_stage;
  reg inv_look;
  reg inv_range;
  reg inv_pool;
  reg inv_evict;

  integer one;
  integer two;
  integer stage;
  integer later;
  reg found;
  reg [TRK_W-1:0] trk_a;
  reg [LINE_W-1:0] line_a;
  reg look_hit;
  reg look_vic;
  reg look_gone;
  reg [TRK_W-1:0] look_tail;
  reg pooled;
  reg offered;

  always @* begin
    inv_state = 1'b1;
    inv_before = 1'b1;
    inv_tail = 1'b1;
    inv_block = 1'b1;
    inv_order = 1'b1;
    inv_vic = 1'b1;
    inv_issue = 1'b1;
    inv_stage = 1'b1;
    inv_look = 1'b1;
    inv_range = 1'b1;
    inv_pool = 1'b1;
    inv_evict = 1'b1;

    // A free tracker is in its class's free pool or on offer, not both
    for (one = 0; one < NUM_TRK; one = one + 1) begin
      pooled = dut.u_alloc.al_free_q[one];
      offered = dut.u_alloc.al_cur_valid_q && dut.u_alloc.al_cur_id_q == one;
      if ((state[one*STATE_W+:STATE_W] == ST_FREE) != (pooled || offered) || (pooled && offered)) begin
        inv_pool = 1'b0;
      end
    end
    if (dut.u_alloc.al_cur_valid_q && dut.u_alloc.al_cur_id_q >= NUM_TRK) inv_pool = 1'b0;
    for (one = 0; one < NUM_EVT; one = one + 1) begin
      pooled = dut.u_alloc.al_evt_free_q[one];
      offered = dut.u_alloc.al_evt_cur_valid_q && dut.u_alloc.al_evt_cur_q == one;
      if ((state[(NUM_TRK+one)*STATE_W+:STATE_W] == ST_FREE) != (pooled || offered) ||
          (pooled && offered)) begin
        inv_pool = 1'b0;
      end
    end
    if (dut.u_alloc.al_evt_cur_valid_q && dut.u_alloc.al_evt_cur_q >= NUM_EVT) inv_pool = 1'b0;

    // Eviction trackers wait for no CompAck or victim, and the snoop and memory ports leave them
    // out
    for (one = NUM_TRK; one < NUM_TRK_ALL; one = one + 1) begin
      if (need[one*NEED_W+NEED_ACK] || need[one*NEED_W+NEED_VIC]) inv_evict = 1'b0;
      if (loaded[one*LOAD_W+LOAD_SNP] || loaded[one*LOAD_W+LOAD_CANCEL] ||
          loaded[one*LOAD_W+LOAD_FLUSH]) begin
        inv_evict = 1'b0;
      end
    end
    if (rel_fast_valid && rel_fast_trk >= NUM_TRK) inv_evict = 1'b0;

    // Direct release flags
    if (dut.trk_drel_line_q && !dut.trk_drel_valid_q) inv_state = 1'b0;

    // A registered take names the request tracker it reserved, which is not in the CAM yet
    if (dut.trk_take_q && (dut.trk_take_id_q >= NUM_TRK ||
        state[dut.trk_take_id_q*STATE_W+:STATE_W] != ST_RSV)) begin
      inv_state = 1'b0;
    end

    // Tracker indices held in registers name trackers that exist, and a victim hold a request
    // tracker
    for (one = 0; one < NUM_TRK_ALL; one = one + 1) begin
      if (state[one*STATE_W+:STATE_W] == ST_WAIT_LINE && holder[one*TRK_W+:TRK_W] >= NUM_TRK_ALL) inv_range = 1'b0;
      if (holder_vic[one] && holder[one*TRK_W+:TRK_W] >= NUM_TRK) inv_range = 1'b0;
    end
    for (stage = 0; stage < 4; stage = stage + 1) begin
      if (stage_valid[stage] && stage_trk[stage*TRK_W+:TRK_W] >= NUM_TRK_ALL) inv_range = 1'b0;
      if (stage >= 1 && stage_valid[stage] && stage_kind[stage*KIND_W+:KIND_W] != KIND_DIRUPD && stage_hit[stage] &&
          stage_tail[stage*TRK_W+:TRK_W] >= NUM_TRK_ALL) begin
        inv_range = 1'b0;
      end
    end
    if (dut.u_cam.cm_tail_vic_s2_q && dut.u_cam.trk_cam_tail_s2_o >= NUM_TRK) inv_range = 1'b0;
    if (rel_fast_valid && rel_fast_trk >= NUM_TRK_ALL) inv_range = 1'b0;
    if (dut.trk_drel_valid_q && dut.trk_drel_id_q >= NUM_TRK_ALL) inv_range = 1'b0;
    if (dut.u_cam.cm_rel_d_q && dut.u_cam.cm_rel_id_d_q >= NUM_TRK_ALL) inv_range = 1'b0;
    if (dut.u_cam.cm_drel_d_q && dut.u_cam.cm_drel_id_d_q >= NUM_TRK_ALL) inv_range = 1'b0;

    for (one = 0; one < NUM_TRK_ALL; one = one + 1) begin
      // CAM entries follow the tracker states
      if (state[one*STATE_W+:STATE_W] > ST_FREEING) inv_state = 1'b0;
      if (direct[one] != (state[one*STATE_W+:STATE_W] == ST_FREEING)) inv_state = 1'b0;
      if (member[one] != (direct[one] ? direct_line[one] : state[one*STATE_W+:STATE_W] >= ST_PIPE)) begin
        inv_state = 1'b0;
      end
      if (vic_valid[one] && !holding[one]) inv_state = 1'b0;
      if (tail[one] && !member[one]) inv_state = 1'b0;


      // Arrival order is a strict order on the trackers in the CAM, and a waiter arrived later
      for (two = 0; two < NUM_TRK_ALL; two = two + 1) begin
        if (before_q[one*NUM_TRK_ALL+two] && (!member[one] || !member[two] || one == two ||
            before_q[two*NUM_TRK_ALL+one])) begin
          inv_before = 1'b0;
        end
        for (later = 0; later < NUM_TRK_ALL; later = later + 1) begin
          if (before_q[one*NUM_TRK_ALL+two] && before_q[two*NUM_TRK_ALL+later] &&
              !before_q[one*NUM_TRK_ALL+later]) begin
            inv_before = 1'b0;
          end
        end
      end
      if (blocked[one] && !before_q[one*NUM_TRK_ALL+holder[one*TRK_W+:TRK_W]]) inv_before = 1'b0;

      // Every line in the CAM has one tail
      if (member[one]) begin
        found = 1'b0;
        for (two = 0; two < NUM_TRK_ALL; two = two + 1) begin
          if (member[two] && tail[two] &&
              req_line[two*LINE_W+:LINE_W] == req_line[one*LINE_W+:LINE_W]) begin
            found = 1'b1;
          end
        end
        if (!found) inv_tail = 1'b0;
      end

      // A tracker waiting on a request waits on another request of its line that is not the tail
      if (blocked[one]) begin
        trk_a = holder[one*TRK_W+:TRK_W];
        if (trk_a == one || !member[trk_a] || tail[trk_a] ||
            req_line[trk_a*LINE_W+:LINE_W] != req_line[one*LINE_W+:LINE_W]) begin
          inv_block = 1'b0;
        end
      end

      for (two = 0; two < NUM_TRK_ALL; two = two + 1) begin
        if (one != two) begin
          if (member[one] && member[two] &&
              req_line[one*LINE_W+:LINE_W] == req_line[two*LINE_W+:LINE_W]) begin
            if (tail[one] && tail[two]) inv_tail = 1'b0;
            // At most one request of a line is not waiting on another
            if (!blocked[one] && !blocked[two]) inv_order = 1'b0;
          end
          // Two waiters never wait on the same request
          if (blocked[one] && blocked[two] &&
              holder[one*TRK_W+:TRK_W] == holder[two*TRK_W+:TRK_W]) begin
            inv_block = 1'b0;
          end
          if (holding[one] && vic_valid[two] &&
              req_line[one*LINE_W+:LINE_W] == vic_line[two*LINE_W+:LINE_W]) begin
            inv_vic = 1'b0;
          end
          // A line is the victim of one tracker at most
          if (vic_valid[one] && vic_valid[two] &&
              vic_line[one*LINE_W+:LINE_W] == vic_line[two*LINE_W+:LINE_W]) begin
            inv_vic = 1'b0;
          end
        end
      end
    end

    // Re-entries and releases in the issue registers name a tracker of their group in the
    // matching state, once each
    if (op_out_valid && (op_out[OPF_TRK_LSB+:TRK_W] != op_out_trk || op_out_trk >= NUM_TRK_ALL)) inv_issue = 1'b0;
    if (op_out_replay && (state[op_out_trk*STATE_W+:STATE_W] != ST_PIPE ||
        op_out[OPF_LINE_LSB+:LINE_W] != req_line[op_out_trk*LINE_W+:LINE_W])) begin
      inv_issue = 1'b0;
    end
    if (rel_out_valid && (rel_out_trk >= NUM_TRK_ALL || state[rel_out_trk*STATE_W+:STATE_W] != ST_REL_SENT)) begin
      inv_issue = 1'b0;
    end
    if (rel_fast_valid && state[rel_fast_trk*STATE_W+:STATE_W] != ST_REL_SENT) inv_issue = 1'b0;
    if (rel_fast_valid && rel_out_valid && rel_fast_trk == rel_out_trk) inv_issue = 1'b0;

    for (group = 0; group < GROUPS; group = group + 1) begin
      op_cand_valid = op_cands_valid[group];
      op_cand_trk = op_cands_trk[group*TRK_W+:TRK_W];
      op_cand = op_cands[group*OP_W+:OP_W];
      op_cand_replay = op_cand_valid && op_cand[OPF_KIND_LSB+:OPK_W] != OPK_DIRUPD;
      rel_cand_valid = rel_cands_valid[group];
      rel_cand_trk = rel_cands_trk[group*TRK_W+:TRK_W];

      if (op_cand_valid && (op_cand[OPF_TRK_LSB+:TRK_W] != op_cand_trk || op_cand_trk / 8 != group ||
          op_cand_trk >= NUM_TRK_ALL)) begin
        inv_issue = 1'b0;
      end
      if (op_cand_replay && (state[op_cand_trk*STATE_W+:STATE_W] != ST_PIPE ||
          op_cand[OPF_LINE_LSB+:LINE_W] != req_line[op_cand_trk*LINE_W+:LINE_W])) begin
        inv_issue = 1'b0;
      end
      if (op_cand_replay && op_out_replay && op_cand_trk == op_out_trk) inv_issue = 1'b0;
      for (stage = 0; stage < 4; stage = stage + 1) begin
        if (op_cand_replay && stage_valid[stage] && stage_kind[stage*KIND_W+:KIND_W] != KIND_DIRUPD &&
            stage_trk[stage*TRK_W+:TRK_W] == op_cand_trk) begin
          inv_issue = 1'b0;
        end
      end

      if (rel_cand_valid && (rel_cand_trk / 8 != group || rel_cand_trk >= NUM_TRK_ALL ||
          state[rel_cand_trk*STATE_W+:STATE_W] != ST_REL_SENT)) begin
        inv_issue = 1'b0;
      end
      if (rel_cand_valid && rel_out_valid && rel_cand_trk == rel_out_trk) inv_issue = 1'b0;
      if (rel_fast_valid && rel_cand_valid && rel_fast_trk == rel_cand_trk) inv_issue = 1'b0;
    end

    // The CAM answer at S2 belongs to the S2 operation
    if (dut.u_cam.cm_valid_s2_q != (s2_valid_q && s2_kind_q != KIND_DIRUPD)) inv_stage = 1'b0;
    if (dut.u_cam.cm_valid_s2_q && dut.u_cam.cm_trk_s2_q != s2_trk_q) inv_stage = 1'b0;

    for (stage = 0; stage < 4; stage = stage + 1) begin
      if (stage_valid[stage] && stage_kind[stage*KIND_W+:KIND_W] != KIND_DIRUPD) begin
        trk_a = stage_trk[stage*TRK_W+:TRK_W];
        line_a = stage_line[stage*LINE_W+:LINE_W];
        if (stage_kind[stage*KIND_W+:KIND_W] == KIND_NEW) begin
          if (state[trk_a*STATE_W+:STATE_W] != ST_RSV) inv_stage = 1'b0;
        end else if (stage_kind[stage*KIND_W+:KIND_W] == KIND_REPLAY) begin
          if (state[trk_a*STATE_W+:STATE_W] != ST_PIPE ||
              line_a != req_line[trk_a*LINE_W+:LINE_W]) begin
            inv_stage = 1'b0;
          end
        end else begin
          inv_stage = 1'b0;
        end

        // A tracker has one operation in flight (the candidates are checked with the issue port)
        if (op_out_replay && op_out_trk == trk_a) begin
          inv_stage = 1'b0;
        end
        for (later = stage + 1; later < 4; later = later + 1) begin
          if (stage_valid[later] && stage_kind[later*KIND_W+:KIND_W] != KIND_DIRUPD &&
              stage_trk[later*TRK_W+:TRK_W] == trk_a) begin
            inv_stage = 1'b0;
          end
        end

        // What the lookup found still holds at the start
        if (stage >= 1) begin
          look_hit = stage_hit[stage];
          look_tail = stage_tail[stage*TRK_W+:TRK_W];
          if (stage == 1) begin
            look_vic = dut.u_cam.cm_tail_vic_s2_q;
            look_gone = (dut.u_cam.cm_rel_d_q && dut.u_cam.cm_rel_id_d_q == look_tail) ||
                (dut.u_cam.cm_drel_d_q && dut.u_cam.cm_drel_id_d_q == look_tail);
          end else begin
            look_vic = holder_vic[trk_a];
            look_gone = gone_line[trk_a];
            if (look_hit && holder[trk_a*TRK_W+:TRK_W] != look_tail) inv_look = 1'b0;
          end
          if (stage_kind[stage*KIND_W+:KIND_W] == KIND_REPLAY && look_hit && !look_vic) begin
            inv_look = 1'b0;
          end
          for (two = 0; two < NUM_TRK_ALL; two = two + 1) begin
            if (!look_hit && vic_valid[two] && vic_line[two*LINE_W+:LINE_W] == line_a) begin
              inv_look = 1'b0;
            end
            if (stage_kind[stage*KIND_W+:KIND_W] == KIND_NEW && member[two] &&
                req_line[two*LINE_W+:LINE_W] == line_a) begin
              if (!look_hit || look_vic) inv_look = 1'b0;
              if (look_hit && !look_vic && look_gone && !blocked[two]) inv_look = 1'b0;
            end
          end
          if (stage_kind[stage*KIND_W+:KIND_W] == KIND_NEW && look_hit && !look_vic &&
              !look_gone && (look_tail == trk_a || !member[look_tail] || !tail[look_tail] ||
              req_line[look_tail*LINE_W+:LINE_W] != line_a)) begin
            inv_look = 1'b0;
          end

          // A tail released since the lookup cannot have started again before this start
          if (stage_kind[stage*KIND_W+:KIND_W] == KIND_NEW && look_hit && !look_vic && look_gone) begin
            if (state[look_tail*STATE_W+:STATE_W] != ST_FREE &&
                (stage == 1 || state[look_tail*STATE_W+:STATE_W] != ST_RSV)) begin
              inv_look = 1'b0;
            end
            for (later = 0; later < 4; later = later + 1) begin
              if (later != stage && !(later == 0 && stage == 3) && stage_valid[later] &&
                  stage_kind[later*KIND_W+:KIND_W] != KIND_DIRUPD &&
                  stage_trk[later*TRK_W+:TRK_W] == look_tail) begin
                inv_look = 1'b0;
              end
            end
          end
        end
      end

      // Operations from S2 to S4 are on different sets
      for (later = stage + 1; later < 4; later = later + 1) begin
        if (stage >= 1 && stage_valid[stage] && stage_valid[later] &&
            set_of(stage_line[stage*LINE_W+:LINE_W]) == set_of(stage_line[later*LINE_W+:LINE_W])) begin
          inv_stage = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_inv_state : assert (inv_state);
      p_inv_before : assert (inv_before);
      p_inv_tail : assert (inv_tail);
      p_inv_block : assert (inv_block);
      p_inv_order : assert (inv_order);
      p_inv_vic : assert (inv_vic);
      p_inv_issue : assert (inv_issue);
      p_inv_stage : assert (inv_stage);
      p_inv_look : assert (inv_look);
      p_inv_range : assert (inv_range);
      p_inv_pool : assert (inv_pool);
      p_inv_evict : assert (inv_evict);
    end
  end

  // Atomics with the operand in while waiting, at their job, done, failed, and released
  reg amo_job;
  reg amo_failed;
  reg amo_done;
  reg amo_waiter;
  integer trk_b;

  always @* begin
    amo_job = 1'b0;
    amo_failed = 1'b0;
    amo_done = 1'b0;
    amo_waiter = 1'b0;
    for (trk_b = 0; trk_b < NUM_TRK; trk_b = trk_b + 1) begin
      if (atomic[trk_b] && holding[trk_b] && loaded[trk_b*LOAD_W+LOAD_AMO]) amo_job = 1'b1;
      if (atomic[trk_b] && dut.trk_ddone_oh[trk_b] && loaded[trk_b*LOAD_W+LOAD_AMO] &&
          dt_ddone_i[DDF_KIND_LSB+:DJK_W] == DJK_AMO) begin
        if (dt_ddone_i[DDF_ERR_LSB]) amo_failed = 1'b1;
        else amo_done = 1'b1;
      end
      if (atomic[trk_b] && state[trk_b*STATE_W+:STATE_W] == ST_WAIT_LINE &&
          amo_operand[trk_b]) begin
        amo_waiter = 1'b1;
      end
    end
  end

  wire amo_release = dut.trk_rel_valid && (dut.trk_rel_id < NUM_TRK) && atomic[dut.trk_rel_id] &&
      need[dut.trk_rel_id*NEED_W+NEED_AMO];
  wire amo_update = start_valid && start_mode == STM_UPDATED && atomic[s4_trk_q] && amo_seen[s4_trk_q];

  // Reach a wait behind a holder, a replay that then holds its line, a release sent the cycle
  // after its CompAck, releases of starts completed at S4, an eviction waiting on its line, and
  // an Atomic through its job, the later pass after a failed one, and its release
  always @(posedge clk) begin
    if (rst_n) begin
      c_amo_operand_waits : cover (amo_waiter);
      c_amo_job : cover (amo_job);
      c_amo_done : cover (amo_done);
      c_amo_failed : cover (amo_failed);
      c_amo_update : cover (amo_update);
      c_amo_release : cover (amo_release);
      c_wait_line : cover (start_valid && start_mode == STM_WAIT_LINE);
      c_replay_holds : cover (start_valid && s4_kind_q == KIND_REPLAY && start_mode == STM_ACTIVE);
      c_fast_release : cover (dut.trk_fast_pick);
      c_direct_release : cover (dut.trk_drel_valid_q);
      c_direct_replay : cover (dut.trk_drel_valid_q && dut.trk_drel_line_q);
      c_evict_waits : cover (start_valid && start_evict && start_mode == STM_WAIT_LINE);
    end
  end

endmodule
