// One holder per line, tracker proof harness

module trk_holder (
    clk,
    rst_n,
    ig_take_i,
    ig_take_part_i,
    ig_take_hart_i,
    mt_rsv_req_i,
    mt_rsv_part_i,
    pick_op_i,
    new_valid_i,
    new_trk_i,
    new_line_i,
    pick_mode_i,
    start_free_i,
    ig_rspo_ready_i,
    ig_rsp_valid_i,
    ig_rsp_i,
    hm_trk_snp_ready_i,
    hm_sdone_valid_i,
    hm_sdone_i,
    dt_trk_djob_ready_i,
    dt_ddone_valid_i,
    dt_ddone_i,
    mem_trk_mjob_ready_i,
    mem_mdone_valid_i,
    mem_mdone_i,
    ev_edone_valid_i,
    ev_edone_i,
    mem_wbb_freed_i
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer NUM_SLICES = 2;
  localparam integer SETS = 4;
  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);

  input wire clk;
  input wire rst_n;

  // Reservation by apl_ingress and the walk
  input wire ig_take_i;
  input wire [PART_W-1:0] ig_take_part_i;
  input wire [HART_W-1:0] ig_take_hart_i;
  input wire mt_rsv_req_i;
  input wire [PART_W-1:0] mt_rsv_part_i;

  // Tag pipeline choices
  input wire pick_op_i;
  input wire new_valid_i;
  input wire [TRK_W-1:0] new_trk_i;
  input wire [LINE_W-1:0] new_line_i;
  input wire [STM_W-1:0] pick_mode_i;
  input wire [START_W-1:0] start_free_i;

  // Ports and completions
  input wire ig_rspo_ready_i;
  input wire ig_rsp_valid_i;
  input wire [REVT_W-1:0] ig_rsp_i;
  input wire hm_trk_snp_ready_i;
  input wire hm_sdone_valid_i;
  input wire [SDONE_W-1:0] hm_sdone_i;
  input wire dt_trk_djob_ready_i;
  input wire dt_ddone_valid_i;
  input wire [DDONE_W-1:0] dt_ddone_i;
  input wire mem_trk_mjob_ready_i;
  input wire mem_mdone_valid_i;
  input wire [MDONE_W-1:0] mem_mdone_i;
  input wire ev_edone_valid_i;
  input wire [EDONE_W-1:0] ev_edone_i;
  input wire mem_wbb_freed_i;

  // Kinds of operation in the pipeline model
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_NEW = 2'd0;
  localparam [KIND_W-1:0] KIND_REPLAY = 2'd1;
  localparam [KIND_W-1:0] KIND_DIRUPD = 2'd2;

  // Tracker outputs
  wire trk_free;
  wire trk_free_any;
  wire [TRK_W-1:0] trk_free_id;
  wire [NUM_PARTS-1:0] trk_part_full;
  wire [NUM_HARTS-1:0] trk_hart_owed;
  wire trk_mt_take;
  wire trk_mt_done;
  wire trk_cam_hit_s2;
  wire [TRK_W-1:0] trk_cam_tail_s2;
  wire [NUM_WAYS-1:0] trk_cam_busy_s2;
  wire trk_op_valid;
  wire [OP_W-1:0] trk_op;
  wire trk_rspo_valid;
  wire [RSPO_FLIT_W-1:0] trk_rspo_flit;
  wire trk_snp_valid;
  wire [SJOB_W-1:0] trk_snp;
  wire trk_djob_valid;
  wire [DJOB_W-1:0] trk_djob;
  wire trk_mjob_valid;
  wire [MJOB_W-1:0] trk_mjob;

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

  reg init_q = 1'b1;

  // Trackers out of the free pool, the offered one included
  localparam integer IN_USE_MAX = 4;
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
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_quota_i         ({(NUM_PARTS * TRK_W) {1'b0}}),
      .trk_free_o          (trk_free),
      .trk_free_any_o      (trk_free_any),
      .trk_free_id_o       (trk_free_id),
      .trk_part_full_o     (trk_part_full),
      .trk_hart_owed_o     (trk_hart_owed),
      .ig_take_i           (ig_take_i && trk_free && room),
      .ig_take_granted_i   (1'b0),
      .ig_take_part_i      (ig_take_part_i),
      .ig_take_hart_i      (ig_take_hart_i),
      .ig_refuse_i         (1'b0),
      .ig_refuse_hart_i    ({HART_W{1'b0}}),
      .ig_refuse_part_i    ({PART_W{1'b0}}),
      .mt_rsv_req_i        (mt_rsv_req_i && room),
      .mt_rsv_part_i       (mt_rsv_part_i),
      .trk_mt_take_o       (trk_mt_take),
      .trk_mt_done_o       (trk_mt_done),
      .tp_cam_valid_s1_i   (look_valid),
      .tp_cam_line_s1_i    (s1_line_q),
      .tp_cam_trk_s1_i     (s1_trk_q),
      .tp_cam_replay_s1_i  (s1_kind_q == KIND_REPLAY),
      .trk_cam_hit_s2_o    (trk_cam_hit_s2),
      .trk_cam_tail_s2_o   (trk_cam_tail_s2),
      .trk_cam_busy_s2_o   (trk_cam_busy_s2),
      .tp_start_valid_i    (start_valid),
      .tp_start_i          (start),
      .trk_op_valid_o      (trk_op_valid),
      .tp_trk_op_ready_i   (op_take),
      .trk_op_o            (trk_op),
      .trk_rspo_valid_o    (trk_rspo_valid),
      .ig_rspo_ready_i     (ig_rspo_ready_i),
      .trk_rspo_flit_o     (trk_rspo_flit),
      .ig_rsp_valid_i      (ig_rsp_valid_i),
      .ig_rsp_i            (ig_rsp_i),
      .trk_snp_valid_o     (trk_snp_valid),
      .hm_trk_snp_ready_i  (hm_trk_snp_ready_i),
      .trk_snp_o           (trk_snp),
      .hm_sdone_valid_i    (hm_sdone_valid_i),
      .hm_sdone_i          (hm_sdone_i),
      .trk_djob_valid_o    (trk_djob_valid),
      .dt_trk_djob_ready_i (dt_trk_djob_ready_i),
      .trk_djob_o          (trk_djob),
      .dt_ddone_valid_i    (dt_ddone_valid_i),
      .dt_ddone_i          (dt_ddone_i),
      .trk_mjob_valid_o    (trk_mjob_valid),
      .mem_trk_mjob_ready_i(mem_trk_mjob_ready_i),
      .trk_mjob_o          (trk_mjob),
      .mem_mdone_valid_i   (mem_mdone_valid_i),
      .mem_mdone_i         (mem_mdone_i),
      .ev_edone_valid_i    (ev_edone_valid_i),
      .ev_edone_i          (ev_edone_i),
      .mem_wbb_freed_i     (mem_wbb_freed_i)
  );

  // Keep the proof to four trackers in use, which is enough for two requests on one line and
  // a third whose victim is that line
  integer slot;
  always @* begin
    in_use = {(TRK_W + 1) {1'b0}};
    for (slot = 0; slot < NUM_TRK; slot = slot + 1) begin
      in_use = in_use + {{TRK_W{1'b0}}, !dut.u_alloc.al_free_q[slot]};
    end
  end

  assign room = in_use < IN_USE_MAX;

  // Hold reset for the first cycle only
  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @* begin
    assume (rst_n == !init_q);
  end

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
  assign new_take = s1_load && !op_take && new_valid_i && (new_trk_i < NUM_TRK) &&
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

  // Start at S4: wait behind the CAM's tail on a hit, otherwise any outcome of the lookup
  assign start_valid = s4_valid_q;

  always @* begin
    if (s4_kind_q == KIND_DIRUPD) begin
      start_mode = STM_UPDATED;
    end else if (s4_hit_q) begin
      start_mode = STM_WAIT_LINE;
    end else if (pick_mode_i == STM_WAIT_SET || pick_mode_i == STM_WAIT_WBB ||
                 pick_mode_i == STM_DONE) begin
      start_mode = pick_mode_i;
    end else begin
      start_mode = STM_ACTIVE;
    end
  end

  // Keep only the plan fields that decide how long a tracker holds its line: the CompAck it
  // waits for, the victim it evicts, and the way it takes
  always @* begin
    start = {START_W{1'b0}};
    start[STF_HIT_LSB] = start_free_i[STF_HIT_LSB];
    start[STF_ALLOC_LSB] = start_free_i[STF_ALLOC_LSB];
    start[STF_WAY_LSB+:WAY_W] = start_free_i[STF_WAY_LSB+:WAY_W];
    start[STF_ACK_LSB] = start_free_i[STF_ACK_LSB];
    start[STF_VIC_VALID_LSB] = start_free_i[STF_VIC_VALID_LSB];
    start[STF_VIC_LINE_LSB+:LINE_W] = start_free_i[STF_VIC_LINE_LSB+:LINE_W];
    start[STF_VIC_STATE_LSB+:HST_W] = start_free_i[STF_VIC_STATE_LSB+:HST_W];
    start[STF_TRK_LSB+:TRK_W] = s4_trk_q;
    start[STF_MODE_LSB+:STM_W] = start_mode;
    start[STF_HOLDER_LSB+:TRK_W] = (start_mode == STM_WAIT_LINE) ? s4_tail_q : {TRK_W{1'b0}};
    start[STF_LINE_LSB+:LINE_W] = s4_line_q;
  end

  assign start_vic = start_valid && (start_mode == STM_ACTIVE) && start[STF_VIC_VALID_LSB] &&
      (start[STF_VIC_STATE_LSB+:HST_W] != HST_I);
  assign start_vic_line = start[STF_VIC_LINE_LSB+:LINE_W];

  // Constrain the victim as the directory and the busy ways give it
  integer other;
  always @* begin
    if (start_vic) begin
      // A victim sits in the request's set and is another line
      assume (set_of(start_vic_line) == set_of(s4_line_q));
      assume (start_vic_line != s4_line_q);
      for (other = 0; other < NUM_TRK; other = other + 1) begin
        // A holding tracker's line is not resident or sits in a busy way, so it is never a victim
        assume (!(dut.trk_hold[other] && dut.u_cam.cm_req_valid_q[other] &&
                  dut.u_cam.cm_req_line_q[other*LINE_W+:LINE_W] == start_vic_line));
        // A victim's way was written with the new line, so it is not resident any more
        assume (!(dut.u_cam.cm_vic_valid_q[other] &&
                  dut.u_cam.cm_vic_line_q[other*LINE_W+:LINE_W] == start_vic_line));
      end
    end
  end

  // No two active trackers hold one line, as a request or as a victim
  reg two_hold;
  integer first;
  integer second;
  always @* begin
    two_hold = 1'b0;
    for (first = 0; first < NUM_TRK; first = first + 1) begin
      for (second = 0; second < NUM_TRK; second = second + 1) begin
        if (first != second && dut.trk_hold[first] && dut.u_cam.cm_req_valid_q[first]) begin
          if (dut.trk_hold[second] && dut.u_cam.cm_req_valid_q[second] &&
              dut.u_cam.cm_req_line_q[first*LINE_W+:LINE_W] ==
              dut.u_cam.cm_req_line_q[second*LINE_W+:LINE_W]) begin
            two_hold = 1'b1;
          end
          if (dut.u_cam.cm_vic_valid_q[second] && dut.u_cam.cm_req_line_q[first*LINE_W+:LINE_W] ==
              dut.u_cam.cm_vic_line_q[second*LINE_W+:LINE_W]) begin
            two_hold = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_one_holder : assert (!two_hold);
    end
  end

  // Reach a wait behind a holder, and a replay that then holds its line
  always @(posedge clk) begin
    if (rst_n) begin
      c_wait_line : cover (start_valid && start_mode == STM_WAIT_LINE);
      c_replay_holds : cover (start_valid && s4_kind_q == KIND_REPLAY && start_mode == STM_ACTIVE);
    end
  end

endmodule
