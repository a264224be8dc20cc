// Trackers of a slice

module apl_trk #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS = 2048,
    parameter integer QUOTA_EN = 1,
    parameter integer AMO_EN = 1
) (
    clk,
    rst_n,
    cfg_quota_i,
    trk_free_o,
    trk_free_any_o,
    trk_free_id_o,
    evt_free_o,
    evt_free_id_o,
    trk_part_full_o,
    trk_hart_owed_o,
    ig_take_i,
    ig_take_granted_i,
    ig_take_part_i,
    ig_take_hart_i,
    ig_take_line_i,
    ig_evt_take_i,
    ig_refuse_i,
    ig_refuse_hart_i,
    ig_refuse_part_i,
    mt_rsv_req_i,
    mt_rsv_part_i,
    trk_mt_take_o,
    trk_mt_done_o,
    tp_cam_valid_s1_i,
    tp_cam_line_s1_i,
    tp_cam_trk_s1_i,
    tp_cam_replay_s1_i,
    trk_cam_hit_s2_o,
    trk_cam_tail_s2_o,
    trk_cam_busy_s2_o,
    tp_start_valid_i,
    tp_start_i,
    trk_op_valid_o,
    tp_trk_op_ready_i,
    trk_op_o,
    trk_rspo_valid_o,
    ig_rspo_ready_i,
    trk_rspo_flit_o,
    ig_rsp_valid_i,
    ig_rsp_i,
    trk_snp_valid_o,
    hm_trk_snp_ready_i,
    trk_snp_o,
    hm_sdone_valid_i,
    hm_sdone_i,
    trk_djob_valid_o,
    dt_trk_djob_ready_i,
    trk_djob_o,
    dt_ddone_valid_i,
    dt_ddone_i,
    trk_mjob_valid_o,
    mem_trk_mjob_ready_i,
    mem_rd_ready_i,
    trk_mjob_o,
    mem_mdone_valid_i,
    mem_mdone_i,
    ev_edone_valid_i,
    ev_edone_i,
    mem_wbb_freed_i,
    mem_wfail_valid_i,
    mem_wfail_line_i,
    mem_ret_valid_i,
    mem_ret_line_i,
    mem_ret_err_i
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_one_hot.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);

  // Requesters per first-level arbiter
  localparam integer ISSUE_GROUP = 8;

  // A release carries its tracker's partition and set, so no 48-way selection follows it
  localparam integer REL_SET_LSB = 0;
  localparam integer REL_PART_LSB = REL_SET_LSB + SET_W;
  localparam integer REL_W = REL_PART_LSB + PART_W;

  // A walk that has waited this long may take the last free tracker
  localparam integer WALK_WAIT_W = 4;
  localparam [WALK_WAIT_W-1:0] WALK_WAIT_MAX = {WALK_WAIT_W{1'b1}};
  localparam integer RSPO_WALK_W = RSPO_FLIT_W + 1;

  // Comps of requests completed at S4, sent after their trackers are free
  localparam integer DONE_DEPTH = 4;
  localparam integer DONE_COUNT_W = $clog2(DONE_DEPTH + 1);

  input wire clk;
  input wire rst_n;

  // Reservation
  input wire [NUM_PARTS*TRK_W-1:0] cfg_quota_i;
  output wire trk_free_o;
  output wire trk_free_any_o;
  output wire [TRK_W-1:0] trk_free_id_o;
  output wire evt_free_o;
  output wire [TRK_W-1:0] evt_free_id_o;
  output wire [NUM_PARTS-1:0] trk_part_full_o;
  output wire [NUM_HARTS-1:0] trk_hart_owed_o;
  input wire ig_take_i;
  input wire ig_take_granted_i;
  input wire [PART_W-1:0] ig_take_part_i;
  input wire [HART_W-1:0] ig_take_hart_i;
  input wire [LINE_W-1:0] ig_take_line_i;
  input wire ig_evt_take_i;
  input wire ig_refuse_i;
  input wire [HART_W-1:0] ig_refuse_hart_i;
  input wire [PART_W-1:0] ig_refuse_part_i;

  // Reservation and completion of walk operations
  input wire mt_rsv_req_i;
  input wire [PART_W-1:0] mt_rsv_part_i;
  output wire trk_mt_take_o;
  output wire trk_mt_done_o;

  // Line CAM
  input wire tp_cam_valid_s1_i;
  input wire [LINE_W-1:0] tp_cam_line_s1_i;
  input wire [TRK_W-1:0] tp_cam_trk_s1_i;
  input wire tp_cam_replay_s1_i;
  output wire trk_cam_hit_s2_o;
  output wire [TRK_W-1:0] trk_cam_tail_s2_o;
  output wire [NUM_WAYS-1:0] trk_cam_busy_s2_o;

  // Starts and re-entries
  input wire tp_start_valid_i;
  input wire [START_W-1:0] tp_start_i;
  output wire trk_op_valid_o;
  input wire tp_trk_op_ready_i;
  output wire [OP_W-1:0] trk_op_o;

  // Responses out and in
  output wire trk_rspo_valid_o;
  input wire ig_rspo_ready_i;
  output wire [RSPO_FLIT_W-1:0] trk_rspo_flit_o;
  input wire ig_rsp_valid_i;
  // Only the opcode, hart and tracker of a response are used
  input wire [REVT_W-1:0] ig_rsp_i;

  // Snoop jobs
  output wire trk_snp_valid_o;
  input wire hm_trk_snp_ready_i;
  output wire [SJOB_W-1:0] trk_snp_o;
  input wire hm_sdone_valid_i;
  input wire [SDONE_W-1:0] hm_sdone_i;

  // Data jobs
  output wire trk_djob_valid_o;
  input wire dt_trk_djob_ready_i;
  output wire [DJOB_W-1:0] trk_djob_o;
  input wire dt_ddone_valid_i;
  input wire [DDONE_W-1:0] dt_ddone_i;

  // Memory jobs
  output wire trk_mjob_valid_o;
  input wire mem_trk_mjob_ready_i;
  input wire mem_rd_ready_i;
  output wire [MJOB_W-1:0] trk_mjob_o;
  input wire mem_mdone_valid_i;
  input wire [MDONE_W-1:0] mem_mdone_i;

  // Eviction progress and freed writeback entries
  input wire ev_edone_valid_i;
  input wire [EDONE_W-1:0] ev_edone_i;
  input wire mem_wbb_freed_i;

  // Failed write retirements
  input wire mem_wfail_valid_i;
  input wire [LINE_W-1:0] mem_wfail_line_i;

  // Write retirements, registered in the memory port
  input wire mem_ret_valid_i;
  input wire [LINE_W-1:0] mem_ret_line_i;
  input wire mem_ret_err_i;

  // Offers, shared by apl_ingress and the walk
  wire al_free;
  wire al_free_any;
  wire al_free_spare;
  wire al_take;
  wire al_take_granted;
  wire [PART_W-1:0] al_take_part;
  reg [WALK_WAIT_W-1:0] trk_walk_wait_q;
  reg trk_walk_last_q;
  wire trk_walk_urgent;
  reg [NUM_TRK-1:0] trk_walk_q;

  // Tracker releases and victim line releases
  wire trk_rel_valid;
  wire [TRK_W-1:0] trk_rel_id;
  wire [REL_W-1:0] trk_rel_data;
  wire [NUM_TRK_ALL*REL_W-1:0] trk_rel_fields;
  wire trk_vrel_valid;
  wire [TRK_W-1:0] trk_vrel_id;
  wire trk_vrel_next_valid;

  // Memory job of a start that reads memory with no dirty victim, sent from the start
  wire trk_read_start;
  wire trk_read_direct;
  wire [NUM_TRK_ALL-1:0] trk_read_direct_oh;
  wire [MJOB_W-1:0] trk_read_job;
  wire trk_mjob_issued;
  wire [MJOB_W-1:0] trk_mjob_issue_job;

  // Releases taken straight from a CompAck, and releases from the issue port
  wire [NUM_TRK_ALL-1:0] trk_ack_last;
  wire [NUM_TRK_ALL-1:0] trk_rel_fast_oh;
  wire trk_fast_ok;
  wire trk_fast_load;
  reg [REL_W-1:0] trk_fast_fields;
  reg trk_fast_valid_q;
  reg [TRK_W-1:0] trk_fast_id_q;
  reg [REL_W-1:0] trk_fast_data_q;
  reg trk_fast_last_q;
  wire trk_fast_pick;
  wire trk_slow_valid;
  wire trk_slow_ready;
  wire [TRK_W-1:0] trk_slow_id;
  wire [REL_W-1:0] trk_slow_data;

  // Failed writes matched to trackers, and the previous one kept for starts
  reg trk_wfail_prev_q;
  reg [LINE_W-1:0] trk_wfail_prev_line_q;
  wire [LINE_W-1:0] trk_start_line;
  wire trk_wfail_start;
  wire [NUM_TRK_ALL-1:0] trk_wfail;

  // Takes from apl_ingress, registered for the CAM line, and failed writes kept by each
  // tracker since its take
  reg trk_take_q;
  reg [TRK_W-1:0] trk_take_id_q;
  reg [LINE_W-1:0] trk_take_line_q;
  wire [NUM_TRK_ALL-1:0] trk_take_load;
  wire [NUM_TRK_ALL-1:0] trk_wfail_seen;
  wire trk_start_clean_write;
  wire trk_done_wfail;

  // Write retirements matched to trackers
  wire [NUM_TRK_ALL-1:0] trk_ret;

  // Registered eviction events
  reg trk_edone_valid_q;
  reg [EDONE_W-1:0] trk_edone_q;

  wire [NUM_TRK_ALL-1:0] trk_taken;
  wire trk_cg_valid;
  wire trk_cg_ready;
  wire [HART_W-1:0] trk_cg_hart;
  wire [NUM_TRK_ALL*LINE_W-1:0] trk_line;
  wire [NUM_TRK*PART_W-1:0] trk_part;
  wire [NUM_TRK_ALL-1:0] trk_wake_line;
  wire [NUM_TRK_ALL-1:0] trk_wake_set;
  wire [NUM_TRK_ALL-1:0] trk_wake_wbb;

  // Events decoded per tracker. Eviction trackers get no snoop, memory or victim event.
  wire [NUM_TRK_ALL-1:0] trk_start_oh;
  wire [NUM_TRK_ALL-1:0] trk_ack_oh;
  wire [NUM_TRK_ALL-1:0] trk_ack_dec;
  wire [HART_W-1:0] trk_ack_hart;
  wire [NUM_TRK_ALL-1:0] trk_ack_wait;
  wire [NUM_TRK_ALL*HART_W-1:0] trk_ack_owner;
  wire [NUM_TRK_ALL-1:0] trk_sdone_oh;
  wire [NUM_TRK_ALL-1:0] trk_ddone_oh;
  wire [NUM_TRK_ALL-1:0] trk_mdone_oh;
  wire [NUM_TRK_ALL-1:0] trk_edone_oh;
  wire [NUM_TRK_ALL-1:0] trk_rel_oh;

  // Requests, payloads, loads and transfers of each port
  wire [NUM_TRK_ALL-1:0] trk_op_req;
  wire [NUM_TRK_ALL*OP_W-1:0] trk_op_data;
  wire [NUM_TRK_ALL-1:0] trk_op_load;
  wire [NUM_TRK_ALL-1:0] trk_rspo_req;
  wire [NUM_TRK_ALL*RSPO_FLIT_W-1:0] trk_rspo_data;
  wire [NUM_TRK_ALL*RSPO_WALK_W-1:0] trk_rspo_walk_data;
  wire [NUM_TRK_ALL-1:0] trk_rspo_load;
  wire [NUM_TRK_ALL-1:0] trk_snp_req;
  wire [NUM_TRK_ALL*SJOB_W-1:0] trk_snp_data;
  wire [NUM_TRK_ALL-1:0] trk_snp_load;
  wire [NUM_TRK_ALL-1:0] trk_djob_req;
  wire [NUM_TRK_ALL*DJOB_W-1:0] trk_djob_data;
  wire [NUM_TRK_ALL-1:0] trk_djob_load;
  wire [NUM_TRK_ALL-1:0] trk_djob_sent;
  wire [NUM_TRK_ALL-1:0] trk_mjob_req;
  wire [NUM_TRK_ALL*MJOB_W-1:0] trk_mjob_data;
  wire [NUM_TRK_ALL-1:0] trk_mjob_load;
  wire [NUM_TRK_ALL-1:0] trk_rel_req;
  wire [NUM_TRK_ALL-1:0] trk_rel_load;

  // Tracker state for the checker
  wire [NUM_TRK_ALL-1:0] trk_hold;
  wire [NUM_TRK_ALL-1:0] trk_startable;
  wire [NUM_TRK_ALL-1:0] trk_updating;
  wire [NUM_TRK_ALL-1:0] trk_mem_wait;

  // Requests completed at S4 whose trackers go free at once, and their Comps
  wire trk_start_first;
  wire trk_done_start;
  wire trk_done_direct;
  wire trk_done_walk;
  reg [PART_W-1:0] trk_done_part;
  wire [RSPO_FLIT_W-1:0] trk_done_flit;
  wire trk_done_space;
  wire trk_done_valid;
  wire trk_done_ready;
  wire [RSPO_WALK_W-1:0] trk_done_out;
  wire [DONE_COUNT_W-1:0] trk_done_count;
  wire trk_done_mesh;
  wire trk_done_to_walk;
  reg trk_drel_valid_q;
  reg trk_drel_line_q;
  reg [TRK_W-1:0] trk_drel_id_q;
  reg [PART_W-1:0] trk_drel_part_q;
  wire [NUM_TRK_ALL-1:0] trk_drel_oh;

  // RSP out merge of tracker responses, S4 Comps and credit grants
  wire trk_out_valid;
  wire trk_out_ready;
  wire [RSPO_FLIT_W-1:0] trk_out_flit;
  wire trk_pick_done;
  reg trk_done_last_q;
  wire trk_resp_valid;
  wire trk_resp_ready;
  wire [RSPO_FLIT_W-1:0] trk_resp_flit;
  wire trk_resp_any;
  wire trk_resp_walk;
  wire trk_resp_issue_ready;
  wire [RSPO_FLIT_W-1:0] trk_cg_flit;
  wire trk_merge_load;
  wire trk_merge_pick_cg;
  reg trk_merge_cg_last_q;
  reg trk_rspo_valid_q;
  reg [RSPO_FLIT_W-1:0] trk_rspo_flit_q;

  // Issue outputs that only some ports use
  wire [NUM_TRK_ALL-1:0] trk_rel_sent;
  wire [NUM_TRK_ALL-1:0] trk_op_sent;
  wire [NUM_TRK_ALL-1:0] trk_rspo_sent;
  wire [NUM_TRK-1:0] trk_snp_sent;
  wire [NUM_TRK-1:0] trk_mjob_sent;
  wire [TRK_W-1:0] trk_op_index;
  wire [TRK_W-1:0] trk_resp_index;
  wire [TRK_W-1:0] trk_snp_index;
  wire [TRK_W-1:0] trk_djob_index;
  wire [TRK_W-1:0] trk_mjob_index;

  genvar entry;

  // Give the walk the offered tracker while another stays free, or once it has waited long
  // Take the last unreserved tracker by the wait only if the walk's previous take was not such a
  // take. With grant reservations near their limit the REQ head can use no other tracker, and a walk
  // that always waits would keep it until the walk ends.
  assign trk_walk_urgent = (trk_walk_wait_q == WALK_WAIT_MAX) && !trk_walk_last_q;
  assign trk_mt_take_o = mt_rsv_req_i && (al_free_spare || (al_free && trk_walk_urgent));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_walk_wait_q <= {WALK_WAIT_W{1'b0}};
    end else if (trk_mt_take_o || !mt_rsv_req_i) begin
      trk_walk_wait_q <= {WALK_WAIT_W{1'b0}};
    end else if (trk_walk_wait_q != WALK_WAIT_MAX) begin
      trk_walk_wait_q <= trk_walk_wait_q + 1'b1;
    end
  end

  // Note a walk take of the last unreserved tracker until a new request or a spare take follows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_walk_last_q <= 1'b0;
    end else if (trk_mt_take_o) begin
      trk_walk_last_q <= !al_free_spare;
    end else if (ig_take_i && !ig_take_granted_i) begin
      trk_walk_last_q <= 1'b0;
    end
  end

  // Hide the offer from apl_ingress in a cycle the walk takes it
  assign trk_free_o = al_free && !trk_mt_take_o;
  assign trk_free_any_o = al_free_any && !trk_mt_take_o;
  assign al_take = ig_take_i || trk_mt_take_o;
  assign al_take_granted = ig_take_granted_i && !trk_mt_take_o;
  assign al_take_part = trk_mt_take_o ? mt_rsv_part_i : ig_take_part_i;

  // Mark the trackers taken by the walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_walk_q <= {NUM_TRK{1'b0}};
    end else if (al_take) begin
      trk_walk_q <= (trk_walk_q & ~trk_taken[NUM_TRK-1:0]) |
          (trk_mt_take_o ? trk_taken[NUM_TRK-1:0] : {NUM_TRK{1'b0}});
    end
  end

  // Reservation, quotas and credit grants
  apl_trk_alloc #(
      .QUOTA_EN(QUOTA_EN)
  ) u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_quota_i      (cfg_quota_i),
      .trk_free_o       (al_free),
      .trk_free_any_o   (al_free_any),
      .trk_free_spare_o (al_free_spare),
      .trk_free_id_o    (trk_free_id_o),
      .evt_free_o       (evt_free_o),
      .evt_free_id_o    (evt_free_id_o),
      .trk_part_full_o  (trk_part_full_o),
      .trk_hart_owed_o  (trk_hart_owed_o),
      .ig_take_i        (al_take),
      .ig_take_granted_i(al_take_granted),
      .ig_take_part_i   (al_take_part),
      .ig_take_hart_i   (ig_take_hart_i),
      .ig_evt_take_i    (ig_evt_take_i),
      .ig_refuse_i      (ig_refuse_i),
      .ig_refuse_hart_i (ig_refuse_hart_i),
      .ig_refuse_part_i (ig_refuse_part_i),
      .trk_rel_valid_i  (trk_rel_valid),
      .trk_rel_id_i     (trk_rel_id),
      .trk_rel_part_i   (trk_rel_data[REL_PART_LSB+:PART_W]),
      .trk_drel_valid_i (trk_drel_valid_q),
      .trk_drel_id_i    (trk_drel_id_q),
      .trk_drel_part_i  (trk_drel_part_q),
      .trk_part_o       (trk_part),
      .trk_taken_o      (trk_taken),
      .trk_cg_valid_o   (trk_cg_valid),
      .trk_cg_ready_i   (trk_cg_ready),
      .trk_cg_hart_o    (trk_cg_hart)
  );

  // Line CAM
  apl_trk_cam #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS)
  ) u_cam (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tp_cam_valid_s1_i    (tp_cam_valid_s1_i),
      .tp_cam_line_s1_i     (tp_cam_line_s1_i),
      .tp_cam_trk_s1_i      (tp_cam_trk_s1_i),
      .tp_cam_replay_s1_i   (tp_cam_replay_s1_i),
      .trk_cam_hit_s2_o     (trk_cam_hit_s2_o),
      .trk_cam_tail_s2_o    (trk_cam_tail_s2_o),
      .trk_cam_busy_s2_o    (trk_cam_busy_s2_o),
      .tp_start_valid_i     (tp_start_valid_i),
      .tp_start_i           (tp_start_i),
      .trk_done_direct_i    (trk_done_direct),
      .trk_start_first_o    (trk_start_first),
      .trk_take_load_i      (trk_take_load[NUM_TRK-1:0]),
      .trk_take_line_i      (trk_take_line_q),
      .trk_drel_valid_i     (trk_drel_valid_q && trk_drel_line_q),
      .trk_drel_id_i        (trk_drel_id_q),
      .trk_rel_valid_i      (trk_rel_valid),
      .trk_rel_id_i         (trk_rel_id),
      .trk_rel_set_i        (trk_rel_data[REL_SET_LSB+:SET_W]),
      .trk_vrel_next_valid_i(trk_vrel_next_valid),
      .trk_vrel_next_id_i   (ev_edone_i[EDF_TRK_LSB+:TRK_W]),
      .trk_vrel_valid_i     (trk_vrel_valid),
      .trk_vrel_id_i        (trk_vrel_id),
      .mem_wbb_freed_i      (mem_wbb_freed_i),
      .trk_line_o           (trk_line),
      .trk_wake_line_o      (trk_wake_line),
      .trk_wake_set_o       (trk_wake_set),
      .trk_wake_wbb_o       (trk_wake_wbb)
  );

  // Register eviction events, whose victim release feeds the CAM set compares
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_edone_valid_q <= 1'b0;
      trk_edone_q <= {EDONE_W{1'b0}};
    end else begin
      trk_edone_valid_q <= ev_edone_valid_i;
      if (ev_edone_valid_i) begin
        trk_edone_q <= ev_edone_i;
      end
    end
  end

  assign trk_vrel_next_valid = ev_edone_valid_i && (ev_edone_i[EDF_KIND_LSB+:EDK_W] == EDK_DONE);
  assign trk_vrel_valid = trk_edone_valid_q && (trk_edone_q[EDF_KIND_LSB+:EDK_W] == EDK_DONE);
  assign trk_vrel_id = trk_edone_q[EDF_TRK_LSB+:TRK_W];

  // Match failed writes with the line of every tracker and of the start
  // A start's lookup saw the pending writes two cycles before the start, so a write that failed
  // since then is matched at the start from the current and previous reports. The CAM line of
  // the starting tracker is not written yet.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_wfail_prev_q <= 1'b0;
    end else begin
      trk_wfail_prev_q <= mem_wfail_valid_i;
    end
  end

  always @(posedge clk) begin
    if (mem_wfail_valid_i) begin
      trk_wfail_prev_line_q <= mem_wfail_line_i;
    end
  end

  assign trk_start_line = tp_start_i[STF_LINE_LSB+:LINE_W];
  assign trk_wfail_start = (mem_wfail_valid_i && (trk_start_line == mem_wfail_line_i)) ||
      (trk_wfail_prev_q && (trk_start_line == trk_wfail_prev_line_q));

  // Only cleans fail on a write, and they take request trackers
  generate
    for (entry = 0; entry < NUM_TRK; entry = entry + 1) begin : g_wfail
      assign trk_wfail[entry] = mem_wfail_valid_i &&
          (trk_line[entry*LINE_W+:LINE_W] == mem_wfail_line_i);
    end
  endgenerate

  assign trk_wfail[NUM_TRK+:NUM_EVT] = {NUM_EVT{1'b0}};

  // Register each take from apl_ingress with its tracker and line. The take and the offered
  // tracker arrive late, so the CAM writes the line a cycle later from these registers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_take_q <= 1'b0;
      trk_take_id_q <= {TRK_W{1'b0}};
    end else begin
      trk_take_q <= ig_take_i;
      trk_take_id_q <= trk_free_id_o;
    end
  end

  always @(posedge clk) begin
    trk_take_line_q <= ig_take_line_i;
  end

  // Walk takes carry no line here
  assign trk_take_load = {{NUM_EVT{1'b0}}, trk_one_hot(trk_take_q, trk_take_id_q)};

  // Match write retirements with the line of every request tracker
  generate
    for (entry = 0; entry < NUM_TRK; entry = entry + 1) begin : g_ret
      assign trk_ret[entry] = mem_ret_valid_i && (trk_line[entry*LINE_W+:LINE_W] == mem_ret_line_i);
    end
  endgenerate

  assign trk_ret[NUM_TRK+:NUM_EVT] = {NUM_EVT{1'b0}};

  // Decode events per tracker
  assign trk_start_oh = trk_all_one_hot(tp_start_valid_i, tp_start_i[STF_TRK_LSB+:TRK_W]);

  // Take a CompAck only from the hart that its tracker waits for. The compare is made per
  // entry beside the decode, against registered state, so the one-hot gains one gate level.
  // Eviction trackers never wait for one.
  assign trk_ack_dec = trk_all_one_hot(
      ig_rsp_valid_i && (ig_rsp_i[REF_OP_LSB+:RSPI_OP_W] == RSPI_COMP_ACK),
      ig_rsp_i[REF_TRK_LSB+:TRK_W]
  );
  assign trk_ack_hart = ig_rsp_i[REF_HART_LSB+:HART_W];

  generate
    for (entry = 0; entry < NUM_TRK_ALL; entry = entry + 1) begin : g_ack
      assign trk_ack_oh[entry] = trk_ack_dec[entry] && trk_ack_wait[entry] &&
          (trk_ack_owner[entry*HART_W+:HART_W] == trk_ack_hart);
    end
  endgenerate
  assign trk_sdone_oh = {{NUM_EVT{1'b0}}, trk_one_hot(
      hm_sdone_valid_i && (hm_sdone_i[SDF_SRC_LSB+:SJS_W] != SJS_EVICT),
      hm_sdone_i[SDF_TRK_LSB+:TRK_W]
  )};
  assign trk_ddone_oh = trk_all_one_hot(dt_ddone_valid_i, dt_ddone_i[DDF_TRK_LSB+:TRK_W]);
  assign trk_mdone_oh = {{NUM_EVT{1'b0}}, trk_one_hot(mem_mdone_valid_i, mem_mdone_i[MDF_TRK_LSB+:TRK_W])};
  assign trk_edone_oh = {{NUM_EVT{1'b0}}, trk_one_hot(trk_edone_valid_q, trk_edone_q[EDF_TRK_LSB+:TRK_W])};
  assign trk_rel_oh = trk_all_one_hot(trk_rel_valid, trk_rel_id) | trk_drel_oh;

  // Free the tracker of a start that completes at S4 while its Comp has room in the queue, and
  // keep it until its Comp is sent otherwise
  assign trk_done_start = tp_start_valid_i && (tp_start_i[STF_MODE_LSB+:STM_W] == STM_DONE);
  assign trk_done_direct = trk_done_start && trk_done_space;
  assign trk_done_walk = |(trk_walk_q & trk_start_oh[NUM_TRK-1:0]);

  integer part_entry;
  always @* begin
    trk_done_part = {PART_W{1'b0}};
    for (part_entry = 0; part_entry < NUM_TRK; part_entry = part_entry + 1) begin
      trk_done_part = trk_done_part |
          ({PART_W{trk_start_oh[part_entry]}} & trk_part[part_entry*PART_W+:PART_W]);
    end
  end

  // Give the counts back in the next cycle, as a second release beside the release port. A
  // replayed tracker also leaves the CAM then, and wakes the requests queued behind it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_drel_valid_q <= 1'b0;
      trk_drel_line_q <= 1'b0;
      trk_drel_id_q <= {TRK_W{1'b0}};
      trk_drel_part_q <= {PART_W{1'b0}};
    end else begin
      trk_drel_valid_q <= trk_done_direct;
      trk_drel_line_q <= trk_done_direct && !trk_start_first;
      if (trk_done_direct) begin
        trk_drel_id_q <= tp_start_i[STF_TRK_LSB+:TRK_W];
        trk_drel_part_q <= trk_done_part;
      end
    end
  end

  assign trk_drel_oh = trk_all_one_hot(trk_drel_valid_q, trk_drel_id_q);

  // Queue the Comp with the grant and error of its start
  assign trk_done_flit[RSPOF_OP_LSB+:RSPO_OP_W] = RSPO_COMP;
  assign trk_done_flit[RSPOF_HART_LSB+:HART_W] = tp_start_i[STF_HART_LSB+:HART_W];
  assign trk_done_flit[RSPOF_TXN_LSB+:TXN_W] = tp_start_i[STF_TXN_LSB+:TXN_W];
  assign trk_done_flit[RSPOF_TRK_LSB+:TRK_W] = tp_start_i[STF_TRK_LSB+:TRK_W];
  assign trk_done_flit[RSPOF_GRANT_LSB+:GRANT_W] = tp_start_i[STF_GRANT_LSB+:GRANT_W];
  assign trk_done_flit[RSPOF_ERR_LSB] = tp_start_i[STF_ERR_LSB] || trk_done_wfail;

  // Fail the Comp of a CleanShared or CleanInvalid completed at S4 after a write of its line
  // failed, whether it waited behind another tracker or not
  assign trk_start_clean_write = (tp_start_i[STF_OP_LSB+:REQ_OP_W] == REQ_CLEAN_SHARED) ||
      (tp_start_i[STF_OP_LSB+:REQ_OP_W] == REQ_CLEAN_INVALID);
  assign trk_done_wfail = trk_start_clean_write && (|(trk_start_oh & trk_wfail_seen));

  apl_fifo #(
      .WIDTH(RSPO_WALK_W),
      .DEPTH(DONE_DEPTH)
  ) u_done_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (trk_done_direct),
      .in_ready_o (trk_done_space),
      .in_data_i  ({trk_done_walk, trk_done_flit}),
      .out_valid_o(trk_done_valid),
      .out_ready_i(trk_done_ready),
      .out_data_o (trk_done_out),
      .count_o    (trk_done_count)
  );

  // Trackers
  generate
    for (entry = 0; entry < NUM_TRK_ALL; entry = entry + 1) begin : g_entry
      apl_trk_entry #(
          .ENTRY (entry),
          .AMO_EN(AMO_EN)
      ) u_entry (
          .clk             (clk),
          .rst_n           (rst_n),
          .trk_taken_i     (trk_taken[entry]),
          .trk_start_i     (trk_start_oh[entry]),
          .trk_done_direct_i(trk_done_direct),
          .tp_start_i      (tp_start_i),
          .trk_line_i      (trk_line[entry*LINE_W+:LINE_W]),
          .trk_wake_line_i (trk_wake_line[entry]),
          .trk_wake_set_i  (trk_wake_set[entry]),
          .trk_wake_wbb_i  (trk_wake_wbb[entry]),
          .trk_take_load_i (trk_take_load[entry]),
          .trk_ack_i       (trk_ack_oh[entry]),
          .trk_sdone_i     (trk_sdone_oh[entry]),
          .hm_sdone_i      (hm_sdone_i),
          .trk_ddone_i     (trk_ddone_oh[entry]),
          .dt_ddone_i      (dt_ddone_i),
          .trk_mdone_i     (trk_mdone_oh[entry]),
          .mem_mdone_i     (mem_mdone_i),
          .trk_edone_i     (trk_edone_oh[entry]),
          .trk_edone_kind_i(trk_edone_q[EDF_KIND_LSB+:EDK_W]),
          .trk_rel_i       (trk_rel_oh[entry]),
          .trk_rel_fast_i  (trk_rel_fast_oh[entry]),
          .trk_read_direct_i(trk_read_direct_oh[entry]),
          .trk_wfail_i     (trk_wfail[entry]),
          .trk_wfail_start_i(trk_wfail_start),
          .trk_ret_i       (trk_ret[entry]),
          .mem_ret_err_i   (mem_ret_err_i),
          .trk_op_req_o    (trk_op_req[entry]),
          .trk_op_o        (trk_op_data[entry*OP_W+:OP_W]),
          .trk_op_load_i   (trk_op_load[entry]),
          .trk_rspo_req_o  (trk_rspo_req[entry]),
          .trk_rspo_o      (trk_rspo_data[entry*RSPO_FLIT_W+:RSPO_FLIT_W]),
          .trk_rspo_load_i (trk_rspo_load[entry]),
          .trk_snp_req_o   (trk_snp_req[entry]),
          .trk_snp_o       (trk_snp_data[entry*SJOB_W+:SJOB_W]),
          .trk_snp_load_i  (trk_snp_load[entry]),
          .trk_djob_req_o  (trk_djob_req[entry]),
          .trk_djob_o      (trk_djob_data[entry*DJOB_W+:DJOB_W]),
          .trk_djob_load_i (trk_djob_load[entry]),
          .trk_djob_sent_i (trk_djob_sent[entry]),
          .trk_mjob_req_o  (trk_mjob_req[entry]),
          .trk_mjob_o      (trk_mjob_data[entry*MJOB_W+:MJOB_W]),
          .trk_mjob_load_i (trk_mjob_load[entry]),
          .trk_rel_req_o   (trk_rel_req[entry]),
          .trk_rel_load_i  (trk_rel_load[entry]),
          .trk_ack_last_o  (trk_ack_last[entry]),
          .trk_ack_wait_o  (trk_ack_wait[entry]),
          .trk_ack_hart_o  (trk_ack_owner[entry*HART_W+:HART_W]),
          .trk_wfail_seen_o(trk_wfail_seen[entry]),
          .trk_hold_o      (trk_hold[entry]),
          .trk_startable_o (trk_startable[entry]),
          .trk_updating_o  (trk_updating[entry]),
          .trk_mem_wait_o  (trk_mem_wait[entry])
      );
    end
  endgenerate

  // Re-entries
  apl_trk_issue #(
      .NUM_REQ   (NUM_TRK_ALL),
      .GROUP_SIZE(ISSUE_GROUP),
      .WIDTH     (OP_W)
  ) u_op_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .trk_req_i  (trk_op_req),
      .trk_data_i (trk_op_data),
      .trk_load_o (trk_op_load),
      .trk_sent_o (trk_op_sent),
      .trk_valid_o(trk_op_valid_o),
      .trk_ready_i(tp_trk_op_ready_i),
      .trk_data_o (trk_op_o),
      .trk_index_o(trk_op_index)
  );

  // Comp and DataPull. A walk tracker's Comp carries its mark, because the tracker may be
  // released and taken again while the Comp waits in the issue registers.
  generate
    for (entry = 0; entry < NUM_TRK_ALL; entry = entry + 1) begin : g_rspo_walk
      if (entry < NUM_TRK) begin : g_request
        assign trk_rspo_walk_data[entry*RSPO_WALK_W+:RSPO_WALK_W] = {
          trk_walk_q[entry], trk_rspo_data[entry*RSPO_FLIT_W+:RSPO_FLIT_W]
        };
      end else begin : g_evict
        assign trk_rspo_walk_data[entry*RSPO_WALK_W+:RSPO_WALK_W] = {
          1'b0, trk_rspo_data[entry*RSPO_FLIT_W+:RSPO_FLIT_W]
        };
      end
    end
  endgenerate

  apl_trk_issue #(
      .NUM_REQ   (NUM_TRK_ALL),
      .GROUP_SIZE(ISSUE_GROUP),
      .WIDTH     (RSPO_WALK_W)
  ) u_rspo_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .trk_req_i  (trk_rspo_req),
      .trk_data_i (trk_rspo_walk_data),
      .trk_load_o (trk_rspo_load),
      .trk_sent_o (trk_rspo_sent),
      .trk_valid_o(trk_resp_any),
      .trk_ready_i(trk_resp_issue_ready),
      .trk_data_o ({trk_resp_walk, trk_resp_flit}),
      .trk_index_o(trk_resp_index)
  );

  // Send a walk operation's Comp to apl_maint, never to the mesh, the issue port's first
  assign trk_resp_valid = trk_resp_any && !trk_resp_walk;
  assign trk_resp_issue_ready = trk_resp_walk || trk_resp_ready;
  assign trk_done_mesh = trk_done_valid && !trk_done_out[RSPO_FLIT_W];
  assign trk_done_to_walk = trk_done_valid && trk_done_out[RSPO_FLIT_W] && !(trk_resp_any && trk_resp_walk);
  assign trk_mt_done_o = (trk_resp_any && trk_resp_walk) || trk_done_to_walk;

  // Snoop jobs, which only request trackers send
  apl_trk_issue #(
      .NUM_REQ   (NUM_TRK),
      .GROUP_SIZE(ISSUE_GROUP),
      .WIDTH     (SJOB_W)
  ) u_snp_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .trk_req_i  (trk_snp_req[NUM_TRK-1:0]),
      .trk_data_i (trk_snp_data[NUM_TRK*SJOB_W-1:0]),
      .trk_load_o (trk_snp_load[NUM_TRK-1:0]),
      .trk_sent_o (trk_snp_sent),
      .trk_valid_o(trk_snp_valid_o),
      .trk_ready_i(hm_trk_snp_ready_i),
      .trk_data_o (trk_snp_o),
      .trk_index_o(trk_snp_index)
  );

  assign trk_snp_load[NUM_TRK+:NUM_EVT] = {NUM_EVT{1'b0}};

  // Data jobs
  apl_trk_issue #(
      .NUM_REQ   (NUM_TRK_ALL),
      .GROUP_SIZE(ISSUE_GROUP),
      .WIDTH     (DJOB_W)
  ) u_djob_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .trk_req_i  (trk_djob_req),
      .trk_data_i (trk_djob_data),
      .trk_load_o (trk_djob_load),
      .trk_sent_o (trk_djob_sent),
      .trk_valid_o(trk_djob_valid_o),
      .trk_ready_i(dt_trk_djob_ready_i),
      .trk_data_o (trk_djob_o),
      .trk_index_o(trk_djob_index)
  );

  // Memory jobs, which only request trackers send
  apl_trk_issue #(
      .NUM_REQ   (NUM_TRK),
      .GROUP_SIZE(ISSUE_GROUP),
      .WIDTH     (MJOB_W)
  ) u_mjob_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .trk_req_i  (trk_mjob_req[NUM_TRK-1:0]),
      .trk_data_i (trk_mjob_data[NUM_TRK*MJOB_W-1:0]),
      .trk_load_o (trk_mjob_load[NUM_TRK-1:0]),
      .trk_sent_o (trk_mjob_sent),
      .trk_valid_o(trk_mjob_issued),
      .trk_ready_i(mem_trk_mjob_ready_i),
      .trk_data_o (trk_mjob_issue_job),
      .trk_index_o(trk_mjob_index)
  );

  // Send the read of a start in the start's cycle, also beside a dirty victim, while the issue
  // port is idle and the memory port's read side is ready. The read side's ready is a register,
  // so the job is shown only when it is taken.
  assign trk_read_start = tp_start_valid_i && (tp_start_i[STF_MODE_LSB+:STM_W] == STM_ACTIVE) &&
      (tp_start_i[STF_SRC_LSB+:SRC_W] == SRC_MEM);
  assign trk_read_direct = trk_read_start && !trk_mjob_issued && mem_rd_ready_i;
  assign trk_mjob_load[NUM_TRK+:NUM_EVT] = {NUM_EVT{1'b0}};

  assign trk_read_direct_oh = trk_start_oh & {NUM_TRK_ALL{trk_read_direct}};

  assign trk_read_job[MJF_KIND_LSB+:MJK_W] = MJK_READ;
  assign trk_read_job[MJF_TRK_LSB+:TRK_W] = tp_start_i[STF_TRK_LSB+:TRK_W];
  assign trk_read_job[MJF_LINE_LSB+:LINE_W] = tp_start_i[STF_LINE_LSB+:LINE_W];
  assign trk_read_job[MJF_WBB_LSB+:WBB_W] = tp_start_i[STF_WBB_LSB+:WBB_W];

  assign trk_mjob_valid_o = trk_mjob_issued || trk_read_direct;
  assign trk_mjob_o = trk_mjob_issued ? trk_mjob_issue_job : trk_read_job;

  // Load each release with its tracker's partition and set. Eviction trackers count against no
  // partition.
  generate
    for (entry = 0; entry < NUM_TRK_ALL; entry = entry + 1) begin : g_rel_fields
      assign trk_rel_fields[entry*REL_W+REL_SET_LSB+:SET_W] = trk_line[entry*LINE_W+SLICE_W+:SET_W];
      if (entry < NUM_TRK) begin : g_request
        assign trk_rel_fields[entry*REL_W+REL_PART_LSB+:PART_W] = trk_part[entry*PART_W+:PART_W];
      end else begin : g_evict
        assign trk_rel_fields[entry*REL_W+REL_PART_LSB+:PART_W] = {PART_W{1'b0}};
      end
    end
  endgenerate

  // Releases of other trackers, through the issue port
  apl_trk_issue #(
      .NUM_REQ   (NUM_TRK_ALL),
      .GROUP_SIZE(ISSUE_GROUP),
      .WIDTH     (REL_W)
  ) u_rel_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .trk_req_i  (trk_rel_req),
      .trk_data_i (trk_rel_fields),
      .trk_load_o (trk_rel_load),
      .trk_sent_o (trk_rel_sent),
      .trk_valid_o(trk_slow_valid),
      .trk_ready_i(trk_slow_ready),
      .trk_data_o (trk_slow_data),
      .trk_index_o(trk_slow_id)
  );

  // Release a tracker whose CompAck is its last step in the cycle after the CompAck. The fast
  // register takes one such tracker while it is free or being sent, and any other goes through
  // the issue port. The two sources alternate when both wait, so neither starves.
  assign trk_fast_pick = trk_fast_valid_q && (!trk_slow_valid || !trk_fast_last_q);
  assign trk_fast_ok = !trk_fast_valid_q || trk_fast_pick;
  assign trk_rel_fast_oh = (trk_ack_oh & trk_ack_last) & {NUM_TRK_ALL{trk_fast_ok}};
  assign trk_fast_load = |trk_rel_fast_oh;
  assign trk_slow_ready = !trk_fast_pick;

  integer fast_entry;
  always @* begin
    trk_fast_fields = {REL_W{1'b0}};
    for (fast_entry = 0; fast_entry < NUM_TRK_ALL; fast_entry = fast_entry + 1) begin
      trk_fast_fields = trk_fast_fields |
          ({REL_W{trk_ack_oh[fast_entry]}} & trk_rel_fields[fast_entry*REL_W+:REL_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_fast_valid_q <= 1'b0;
      trk_fast_id_q <= {TRK_W{1'b0}};
      trk_fast_last_q <= 1'b0;
    end else begin
      trk_fast_valid_q <= trk_fast_load || (trk_fast_valid_q && !trk_fast_pick);
      if (trk_fast_load) begin
        trk_fast_id_q <= ig_rsp_i[REF_TRK_LSB+:TRK_W];
      end
      if (trk_fast_valid_q && trk_slow_valid) begin
        trk_fast_last_q <= trk_fast_pick;
      end
    end
  end

  always @(posedge clk) begin
    if (trk_fast_load) begin
      trk_fast_data_q <= trk_fast_fields;
    end
  end

  // One release a cycle, always taken
  assign trk_rel_valid = trk_fast_pick || trk_slow_valid;
  assign trk_rel_id = trk_fast_pick ? trk_fast_id_q : trk_slow_id;
  assign trk_rel_data = trk_fast_pick ? trk_fast_data_q : trk_slow_data;

  // Merge S4 Comps with tracker responses, alternating when both wait
  assign trk_pick_done = trk_done_mesh && (!trk_resp_valid || !trk_done_last_q);
  assign trk_out_valid = trk_resp_valid || trk_done_mesh;
  assign trk_out_flit = trk_pick_done ? trk_done_out[RSPO_FLIT_W-1:0] : trk_resp_flit;
  assign trk_resp_ready = trk_out_ready && !trk_pick_done;
  assign trk_done_ready = (trk_out_ready && trk_pick_done) || trk_done_to_walk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_done_last_q <= 1'b0;
    end else if (trk_out_ready && trk_resp_valid && trk_done_mesh) begin
      trk_done_last_q <= trk_pick_done;
    end
  end

  // Merge credit grants into RSP out, alternating when both wait
  assign trk_cg_flit[RSPOF_OP_LSB+:RSPO_OP_W] = RSPO_CREDIT_GRANT;
  assign trk_cg_flit[RSPOF_HART_LSB+:HART_W] = trk_cg_hart;
  assign trk_cg_flit[RSPOF_TXN_LSB+:TXN_W] = {TXN_W{1'b0}};
  assign trk_cg_flit[RSPOF_TRK_LSB+:TRK_W] = {TRK_W{1'b0}};
  assign trk_cg_flit[RSPOF_GRANT_LSB+:GRANT_W] = GRANT_NONE;
  assign trk_cg_flit[RSPOF_ERR_LSB] = 1'b0;

  assign trk_merge_load = !trk_rspo_valid_q || ig_rspo_ready_i;
  assign trk_merge_pick_cg = trk_cg_valid && (!trk_out_valid || !trk_merge_cg_last_q);
  assign trk_cg_ready = trk_merge_load && trk_merge_pick_cg;
  assign trk_out_ready = trk_merge_load && !trk_merge_pick_cg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_rspo_valid_q <= 1'b0;
      trk_merge_cg_last_q <= 1'b0;
    end else if (trk_merge_load) begin
      trk_rspo_valid_q <= trk_cg_valid || trk_out_valid;
      if (trk_cg_valid || trk_out_valid) begin
        trk_merge_cg_last_q <= trk_merge_pick_cg;
      end
    end
  end

  always @(posedge clk) begin
    if (trk_merge_load) begin
      trk_rspo_flit_q <= trk_merge_pick_cg ? trk_cg_flit : trk_out_flit;
    end
  end

  assign trk_rspo_valid_o = trk_rspo_valid_q;
  assign trk_rspo_flit_o  = trk_rspo_flit_q;

endmodule
