// Tracker checker

module apl_trk_chk #(
    parameter int NUM_SLICES = 8,
    parameter int SETS       = 2048,
    parameter int QUOTA_EN   = 1
) (
    clk,
    rst_n,
    trk_free_o,
    trk_free_any_o,
    trk_free_id_o,
    evt_free_o,
    evt_free_id_o,
    trk_part_full_o,
    ig_take_i,
    ig_take_granted_i,
    ig_take_part_i,
    ig_take_hart_i,
    ig_take_line_i,
    ig_evt_take_i,
    ig_refuse_i,
    ig_refuse_hart_i,
    ig_refuse_part_i,
    mt_rsv_part_i,
    trk_mt_take_o,
    tp_cam_valid_s1_i,
    tp_cam_line_s1_i,
    tp_cam_trk_s1_i,
    tp_cam_replay_s1_i,
    trk_cam_hit_s2_o,
    tp_start_valid_i,
    tp_start_i,
    trk_op_valid_o,
    tp_trk_op_ready_i,
    trk_op_o,
    trk_rspo_valid_o,
    ig_rspo_ready_i,
    trk_rspo_flit_o,
    trk_snp_valid_o,
    hm_trk_snp_ready_i,
    trk_snp_o,
    hm_sdone_valid_i,
    hm_sdone_i,
    trk_djob_valid_o,
    dt_trk_djob_ready_i,
    trk_djob_o,
    trk_mjob_valid_o,
    mem_trk_mjob_ready_i,
    trk_mjob_o,
    mem_wfail_valid_i,
    mem_wfail_line_i,
    mem_mdone_valid_i,
    mem_mdone_i,
    mem_ret_valid_i,
    mem_ret_line_i,
    trk_mem_wait,
    trk_rspo_load,
    trk_rspo_data,
    trk_done_flit,
    ig_rsp_valid_i,
    ig_rsp_i,
    trk_ack_oh,
    trk_rel_valid,
    trk_rel_id,
    trk_rel_data,
    trk_done_direct,
    dt_ddone_valid_i,
    dt_ddone_i,
    trk_wake_line,
    trk_drel_valid_q,
    trk_drel_id_q,
    trk_drel_part_q,
    trk_snp_req,
    trk_mjob_req,
    trk_hold,
    trk_startable,
    trk_updating,
    req_valid,
    req_line,
    vic_valid,
    vic_line,
    tail_match,
    vic_match,
    holder,
    rsv,
    unrsv,
    part_count,
    owed,
    waiting,
    count_dec,
    cg_fire,
    cg_hart,
    free_list,
    free_offered,
    evt_free_list,
    evt_free_offered
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam int SLICE_W = $clog2(NUM_SLICES);
  localparam int SET_W = $clog2(SETS);
  localparam int OWED_W = TXN_W + 1;
  localparam int NUM_TRK_W = TRK_W + 1;

  // Cycles, counted while RSP out has a credit, from the last event that an eviction tracker
  // waits for to its release. The sum is the worst case of the re-entry port (66), S1 to S4
  // (4), the Comp through the response port when the Comp queue is full (1 + 7 x 8 x 4 + 3)
  // and the release port (64 x 2 + 2).
  localparam int EVT_RELEASE_BOUND = 428;

  // Release word of apl_trk, with the set below the partition
  localparam int REL_SET_LSB = 0;
  localparam int REL_PART_LSB = REL_SET_LSB + SET_W;
  localparam int REL_W = REL_PART_LSB + PART_W;

  input logic clk;
  input logic rst_n;
  input logic trk_free_o;
  input logic trk_free_any_o;
  input logic [TRK_W-1:0] trk_free_id_o;
  input logic evt_free_o;
  input logic [TRK_W-1:0] evt_free_id_o;
  // Partition flags are checked only without quotas
  input logic [NUM_PARTS-1:0] trk_part_full_o;
  input logic ig_take_i;
  input logic ig_take_granted_i;
  input logic [PART_W-1:0] ig_take_part_i;
  input logic [HART_W-1:0] ig_take_hart_i;
  input logic [LINE_W-1:0] ig_take_line_i;
  input logic ig_evt_take_i;
  input logic ig_refuse_i;
  input logic [HART_W-1:0] ig_refuse_hart_i;
  input logic [PART_W-1:0] ig_refuse_part_i;
  input logic [PART_W-1:0] mt_rsv_part_i;
  input logic trk_mt_take_o;
  input logic tp_cam_valid_s1_i;
  input logic [LINE_W-1:0] tp_cam_line_s1_i;
  input logic [TRK_W-1:0] tp_cam_trk_s1_i;
  input logic tp_cam_replay_s1_i;
  input logic trk_cam_hit_s2_o;
  input logic tp_start_valid_i;
  // Only the tracker, mode, holder and line of a start are checked
  input logic [START_W-1:0] tp_start_i;
  input logic trk_op_valid_o;
  input logic tp_trk_op_ready_i;
  input logic [OP_W-1:0] trk_op_o;
  input logic trk_rspo_valid_o;
  input logic ig_rspo_ready_i;
  input logic [RSPO_FLIT_W-1:0] trk_rspo_flit_o;
  input logic trk_snp_valid_o;
  input logic hm_trk_snp_ready_i;
  input logic [SJOB_W-1:0] trk_snp_o;
  input logic hm_sdone_valid_i;
  input logic [SDONE_W-1:0] hm_sdone_i;
  input logic trk_djob_valid_o;
  input logic dt_trk_djob_ready_i;
  input logic [DJOB_W-1:0] trk_djob_o;
  input logic trk_mjob_valid_o;
  input logic mem_trk_mjob_ready_i;
  input logic [MJOB_W-1:0] trk_mjob_o;
  input logic mem_wfail_valid_i;
  input logic [LINE_W-1:0] mem_wfail_line_i;
  input logic mem_mdone_valid_i;
  input logic [MDONE_W-1:0] mem_mdone_i;
  input logic mem_ret_valid_i;
  input logic [LINE_W-1:0] mem_ret_line_i;
  input logic [NUM_TRK_ALL-1:0] trk_mem_wait;
  input logic [NUM_TRK_ALL-1:0] trk_rspo_load;
  input logic [NUM_TRK_ALL*RSPO_FLIT_W-1:0] trk_rspo_data;
  input logic [RSPO_FLIT_W-1:0] trk_done_flit;
  input logic ig_rsp_valid_i;
  input logic [REVT_W-1:0] ig_rsp_i;
  input logic [NUM_TRK_ALL-1:0] trk_ack_oh;
  input logic trk_rel_valid;
  input logic [TRK_W-1:0] trk_rel_id;
  input logic [REL_W-1:0] trk_rel_data;
  input logic trk_done_direct;
  input logic dt_ddone_valid_i;
  input logic [DDONE_W-1:0] dt_ddone_i;
  input logic [NUM_TRK_ALL-1:0] trk_wake_line;
  input logic trk_drel_valid_q;
  input logic [TRK_W-1:0] trk_drel_id_q;
  input logic [PART_W-1:0] trk_drel_part_q;
  input logic [NUM_TRK_ALL-1:0] trk_snp_req;
  input logic [NUM_TRK_ALL-1:0] trk_mjob_req;
  input logic [NUM_TRK_ALL-1:0] trk_hold;
  input logic [NUM_TRK_ALL-1:0] trk_startable;
  input logic [NUM_TRK_ALL-1:0] trk_updating;
  input logic [NUM_TRK_ALL-1:0] req_valid;
  input logic [NUM_TRK_ALL*LINE_W-1:0] req_line;
  input logic [NUM_TRK-1:0] vic_valid;
  input logic [NUM_TRK*LINE_W-1:0] vic_line;
  // CAM matches of the lookup, encoded without priority
  input logic [NUM_TRK_ALL-1:0] tail_match;
  input logic [NUM_TRK-1:0] vic_match;
  input logic [NUM_TRK_ALL*TRK_W-1:0] holder;
  input logic [NUM_TRK_W-1:0] rsv;
  input logic [NUM_TRK_W-1:0] unrsv;
  input logic [NUM_PARTS*TRK_W-1:0] part_count;
  input logic [NUM_HARTS*OWED_W-1:0] owed;
  input logic [NUM_HARTS*OWED_W-1:0] waiting;
  input logic [NUM_PARTS*TRK_W-1:0] count_dec;
  input logic cg_fire;
  input logic [HART_W-1:0] cg_hart;
  input logic [NUM_TRK-1:0] free_list;
  input logic free_offered;
  input logic [NUM_EVT-1:0] evt_free_list;
  input logic evt_free_offered;

  logic [TRK_W-1:0] start_trk;
  logic [STM_W-1:0] start_mode;
  logic start_new;
  logic two_hold;
  logic replay_behind;
  logic same_set;
  logic start_decided;
  logic start_hold;
  logic start_owns;
  logic [LINE_W-1:0] start_line;
  logic [SET_W-1:0] start_set;
  logic [WAY_W-1:0] start_way;
  logic line_taken;
  logic way_taken;
  logic start_vic;
  logic [LINE_W-1:0] start_vic_line;
  logic vic_clash;
  logic [NUM_TRK_ALL-1:0] holds_line;
  logic [NUM_TRK_ALL-1:0] owns_way;
  logic [LINE_W-1:0] held_line[NUM_TRK_ALL];
  logic [WAY_W-1:0] owned_way[NUM_TRK_ALL];
  logic [REQ_OP_W-1:0] start_op;
  logic start_clean;
  logic start_evict_op;
  logic start_evict_trk;
  logic [NUM_TRK_ALL-1:0] clean_active;
  logic [NUM_TRK_ALL-1:0] write_failed;
  logic [NUM_TRK_ALL-1:0] took;
  logic [1:0] took_wait[NUM_TRK_ALL];
  logic [LINE_W-1:0] took_line[NUM_TRK_ALL];
  logic [NUM_TRK_ALL-1:0] failed_since_take;
  logic [NUM_TRK_ALL-1:0] clean_write;
  logic start_clean_write;
  logic [HART_W-1:0] ack_requester[NUM_TRK_ALL];
  logic [HART_W-1:0] ack_target[NUM_TRK_ALL];
  logic [NUM_TRK_ALL-1:0] offer_accepted;
  logic offer_accept_now;
  logic [TRK_W-1:0] offer_trk;
  logic [HART_W-1:0] ack_hart;
  int unsigned arrival[NUM_TRK_ALL];
  int unsigned arrivals;
  logic take;
  logic [PART_W-1:0] take_part;
  logic take_granted;
  logic [NUM_TRK_ALL-1:0] allocated;
  logic [PART_W-1:0] allocated_part[NUM_TRK_ALL];
  int held_requests;
  int held_evictions;
  int free_requests;
  int free_evictions;
  logic [PART_W-1:0] refused_part[NUM_HARTS];
  int reserved[NUM_PARTS];
  int expected_count[NUM_PARTS];
  logic [SET_W-1:0] rel_set;
  logic [PART_W-1:0] rel_part;
  logic release_counted;
  logic [NUM_EVT-1:0] evt_clock_on;
  logic [NUM_EVT-1:0] evt_line_wait;
  int evt_clock[NUM_EVT];
  logic [NUM_TRK_ALL-1:0] amo_held;
  logic [NUM_TRK_ALL-1:0] amo_stored;
  logic [NUM_TRK_ALL-1:0] amo_snooping;
  int amo_pulls[NUM_TRK_ALL];
  int amo_jobs[NUM_TRK_ALL];
  logic start_atomic;
  logic amo_job_sent;
  logic [TRK_W-1:0] amo_job_trk;
  logic operand_stored;
  logic [TRK_W-1:0] operand_trk;
  logic snoop_answered;
  logic [TRK_W-1:0] snoop_trk;
  logic [NUM_TRK_ALL-1:0] read_armed;
  logic [NUM_TRK_ALL-1:0] read_failed;
  logic [GRANT_W-1:0] read_grant[NUM_TRK_ALL];
  logic [HART_W-1:0] read_hart[NUM_TRK_ALL];
  logic read_job_sent;
  logic [TRK_W-1:0] read_job_trk;
  logic read_done_now;
  logic read_fail_now;
  logic [TRK_W-1:0] read_done_trk;
  logic pass_taken;
  logic pass_clears;
  logic [TRK_W-1:0] pass_trk;
  logic [HST_W-1:0] pass_state;
  logic [NUM_HARTS-1:0] pass_sharers;

  assign start_trk  = tp_start_i[STF_TRK_LSB+:TRK_W];
  assign start_mode = tp_start_i[STF_MODE_LSB+:STM_W];
  assign start_new  = tp_start_valid_i && (start_mode != STM_UPDATED);

  // Number requests on their line in arrival order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrivals <= 0;
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        arrival[t] <= 0;
      end
    end else if (start_new && !req_valid[start_trk]) begin
      arrival[start_trk] <= arrivals;
      arrivals <= arrivals + 1;
    end
  end

  // Look for two holders of one line, and for a replay behind another request
  always_comb begin
    two_hold = 1'b0;
    replay_behind = 1'b0;
    for (int i = 0; i < NUM_TRK_ALL; i++) begin
      for (int j = 0; j < NUM_TRK_ALL; j++) begin
        if (i != j && trk_hold[i] && req_valid[i]) begin
          if (j > i && trk_hold[j] && req_valid[j] &&
              req_line[i*LINE_W+:LINE_W] == req_line[j*LINE_W+:LINE_W]) begin
            two_hold = 1'b1;
          end
          if (j < NUM_TRK && vic_valid[j] && req_line[i*LINE_W+:LINE_W] == vic_line[j*LINE_W+:LINE_W]) begin
            two_hold = 1'b1;
          end
        end
      end
      if (tp_cam_valid_s1_i && tp_cam_replay_s1_i && TRK_W'(i) != tp_cam_trk_s1_i && req_valid[i] &&
          req_line[i*LINE_W+:LINE_W] == tp_cam_line_s1_i && arrival[i] < arrival[tp_cam_trk_s1_i]) begin
        replay_behind = 1'b1;
      end
    end
  end

  // Record the line and way that each active or completed start holds until its release. These
  // records are kept apart from the CAM's own, so a start that the CAM misses is still seen. A
  // request completed at S4 whose tracker goes free at once holds nothing past its start.
  assign start_decided = tp_start_valid_i && ((start_mode == STM_ACTIVE) || (start_mode == STM_DONE));
  assign start_hold = start_decided && !trk_done_direct;
  assign start_owns = start_decided && (tp_start_i[STF_HIT_LSB] || tp_start_i[STF_ALLOC_LSB]);
  assign start_line = tp_start_i[STF_LINE_LSB+:LINE_W];
  assign start_set = start_line[SLICE_W+:SET_W];
  assign start_way = tp_start_i[STF_WAY_LSB+:WAY_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holds_line <= '0;
      owns_way <= '0;
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        held_line[t] <= '0;
        owned_way[t] <= '0;
      end
    end else begin
      if (trk_rel_valid) begin
        holds_line[trk_rel_id] <= 1'b0;
        owns_way[trk_rel_id] <= 1'b0;
      end
      if (start_new) begin
        holds_line[start_trk] <= start_hold;
        owns_way[start_trk] <= start_owns && !trk_done_direct;
        held_line[start_trk] <= start_line;
        owned_way[start_trk] <= start_way;
      end
    end
  end

  always_comb begin
    line_taken = 1'b0;
    way_taken = 1'b0;
    for (int t = 0; t < NUM_TRK_ALL; t++) begin
      if (TRK_W'(t) != start_trk && holds_line[t] && held_line[t] == start_line) begin
        line_taken = 1'b1;
      end
      if (TRK_W'(t) != start_trk && owns_way[t] && held_line[t][SLICE_W+:SET_W] == start_set &&
          owned_way[t] == start_way) begin
        way_taken = 1'b1;
      end
    end
  end

  // Note the failed writes of the line of each clean that started active. A clean that starts
  // active waits for the writes of its line, so every failure from then on must reach its Comp.
  assign start_op = tp_start_i[STF_OP_LSB+:REQ_OP_W];
  assign start_clean = tp_start_valid_i && (start_mode == STM_ACTIVE) &&
      ((start_op == REQ_CLEAN_SHARED) || (start_op == REQ_CLEAN_INVALID) || (start_op == REQ_MAKE_INVALID));
  assign start_evict_op = (start_op == REQ_EVICT_CLEAN) || (start_op == REQ_WRITE_BACK);
  assign start_evict_trk = (start_trk >= TRK_W'(NUM_TRK));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_active <= '0;
      write_failed <= '0;
    end else begin
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        if (mem_wfail_valid_i && holds_line[t] && clean_active[t] && held_line[t] == mem_wfail_line_i) begin
          write_failed[t] <= 1'b1;
        end
      end
      if (trk_rel_valid) begin
        clean_active[trk_rel_id] <= 1'b0;
      end
      if (trk_drel_valid_q) begin
        clean_active[trk_drel_id_q] <= 1'b0;
      end
      if (start_new) begin
        clean_active[start_trk] <= start_clean;
        write_failed[start_trk] <= 1'b0;
      end
    end
  end

  // Note every failed write of a request's line whose B response came after its decode, the
  // take by apl_ingress, until its tracker is taken again. The memory port reports a failure
  // three cycles after its B response, so reports count from the fourth cycle after the take.
  // A CleanShared or CleanInvalid keeps these failures up to its Comp, whatever it waited for.
  // Walk operations have no decode, so they are not followed.
  assign start_clean_write = (start_op == REQ_CLEAN_SHARED) || (start_op == REQ_CLEAN_INVALID);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      took <= '0;
      failed_since_take <= '0;
      clean_write <= '0;
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        took_line[t] <= '0;
        took_wait[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        if (took_wait[t] != '0) begin
          took_wait[t] <= took_wait[t] - 2'd1;
        end
        if (mem_wfail_valid_i && took[t] && took_wait[t] == '0 && took_line[t] == mem_wfail_line_i) begin
          failed_since_take[t] <= 1'b1;
        end
      end
      if (start_new) begin
        clean_write[start_trk] <= start_clean_write;
      end
      if (take) begin
        took[trk_free_id_o] <= ig_take_i;
        took_line[trk_free_id_o] <= ig_take_line_i;
        took_wait[trk_free_id_o] <= 2'd3;
        failed_since_take[trk_free_id_o] <= 1'b0;
        clean_write[trk_free_id_o] <= 1'b0;
      end
      if (ig_evt_take_i) begin
        took[evt_free_id_o] <= 1'b0;
        failed_since_take[evt_free_id_o] <= 1'b0;
        clean_write[evt_free_id_o] <= 1'b0;
      end
    end
  end

  // Record who owes each tracker its CompAck: the requester, or the target of an accepted offer
  assign offer_accept_now = hm_sdone_valid_i && (hm_sdone_i[XDF_SRC_LSB+:SJS_W] == SJS_STASH) &&
      hm_sdone_i[XDF_ACCEPT_LSB];
  assign offer_trk = hm_sdone_i[XDF_TRK_LSB+:TRK_W];
  assign ack_hart = ig_rsp_i[REF_HART_LSB+:HART_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_accepted <= '0;
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        ack_requester[t] <= '0;
        ack_target[t] <= '0;
      end
    end else begin
      if (offer_accept_now) begin
        offer_accepted[offer_trk] <= 1'b1;
      end
      if (start_new) begin
        offer_accepted[start_trk] <= 1'b0;
        ack_requester[start_trk] <= tp_start_i[STF_HART_LSB+:HART_W];
        ack_target[start_trk] <= tp_start_i[STF_TARGET_LSB+:HART_W];
      end
    end
  end

  // Compare an active start's victim with the held lines and the other victims
  assign start_vic = tp_start_valid_i && (start_mode == STM_ACTIVE) && tp_start_i[STF_VIC_VALID_LSB] &&
      (tp_start_i[STF_VIC_STATE_LSB+:HST_W] != HST_I);
  assign start_vic_line = tp_start_i[STF_VIC_LINE_LSB+:LINE_W];

  always_comb begin
    vic_clash = 1'b0;
    if (start_vic) begin
      if (start_vic_line[SLICE_W+:SET_W] != start_set || start_vic_line == start_line) begin
        vic_clash = 1'b1;
      end
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        if (trk_hold[t] && req_valid[t] && req_line[t*LINE_W+:LINE_W] == start_vic_line) begin
          vic_clash = 1'b1;
        end
        if (t < NUM_TRK && vic_valid[t] && vic_line[t*LINE_W+:LINE_W] == start_vic_line) begin
          vic_clash = 1'b1;
        end
      end
    end
  end

  // Record the partition that each tracker counts against, from its take to its release. A walk
  // operation counts against the partition that the walk asks for, and an eviction tracker
  // against none.
  assign take = ig_take_i || trk_mt_take_o;
  assign take_part = trk_mt_take_o ? mt_rsv_part_i : ig_take_part_i;
  assign take_granted = ig_take_i && ig_take_granted_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= '0;
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        allocated_part[t] <= '0;
      end
    end else begin
      if (trk_rel_valid) begin
        allocated[trk_rel_id] <= 1'b0;
      end
      if (trk_drel_valid_q) begin
        allocated[trk_drel_id_q] <= 1'b0;
      end
      if (take) begin
        allocated[trk_free_id_o] <= 1'b1;
        allocated_part[trk_free_id_o] <= take_part;
      end
      if (ig_evt_take_i) begin
        allocated[evt_free_id_o] <= 1'b1;
        allocated_part[evt_free_id_o] <= '0;
      end
    end
  end

  // Count grant reservations per partition
  // A hart keeps its partition while it owes a refused request, so its grants and its granted
  // resends count against the partition of its last refusal.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        refused_part[h] <= '0;
      end
      for (int p = 0; p < NUM_PARTS; p++) begin
        reserved[p] <= 0;
      end
    end else begin
      if (ig_refuse_i) begin
        refused_part[ig_refuse_hart_i] <= ig_refuse_part_i;
      end
      for (int p = 0; p < NUM_PARTS; p++) begin
        reserved[p] <= reserved[p] + int'(cg_fire && (refused_part[cg_hart] == PART_W'(p))) -
            int'(take_granted && (refused_part[ig_take_hart_i] == PART_W'(p)));
      end
    end
  end

  // Add up the held and reserved trackers of each partition
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      expected_count[p] = reserved[p];
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      if (allocated[t]) begin
        expected_count[allocated_part[t]] += 1;
      end
    end
  end

  // Time the release of every eviction tracker once nothing that it waits for is left. The clock
  // starts when its pulled data is written or the line it waits for is released, stops while it
  // waits for WriteData or a line again, and counts no cycle in which RSP out has no credit or
  // the tag pipeline turns away a re-entry.
  assign release_counted = ig_rspo_ready_i && (!trk_op_valid_o || tp_trk_op_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_clock_on <= '0;
      evt_line_wait <= '0;
      for (int e = 0; e < NUM_EVT; e++) begin
        evt_clock[e] <= 0;
      end
    end else begin
      for (int e = 0; e < NUM_EVT; e++) begin
        automatic logic [TRK_W-1:0] ident = TRK_W'(NUM_TRK + e);
        automatic logic started = start_new && start_trk == ident;
        automatic logic landed = dt_ddone_valid_i && dt_ddone_i[DDF_TRK_LSB+:TRK_W] == ident &&
            dt_ddone_i[DDF_KIND_LSB+:DJK_W] == DJK_EXP_ARRAY;
        automatic logic woken = evt_line_wait[e] && trk_wake_line[NUM_TRK+e];
        automatic logic released = (trk_rel_valid && trk_rel_id == ident) ||
            (trk_done_direct && start_trk == ident);

        if (started) begin
          evt_line_wait[e] <= (start_mode == STM_WAIT_LINE);
        end else if (woken) begin
          evt_line_wait[e] <= 1'b0;
        end
        if (released || (started && (start_mode == STM_WAIT_LINE ||
            (start_mode == STM_ACTIVE && tp_start_i[STF_PULL_LSB])))) begin
          evt_clock_on[e] <= 1'b0;
          evt_clock[e] <= 0;
        end else if (landed || woken) begin
          evt_clock_on[e] <= 1'b1;
          evt_clock[e] <= int'(release_counted);
        end else if (evt_clock_on[e]) begin
          evt_clock[e] <= evt_clock[e] + int'(release_counted);
        end
      end
    end
  end

  // Count the held and free trackers of each class. The offered tracker has left the free list.
  always_comb begin
    held_requests = 0;
    held_evictions = 0;
    for (int t = 0; t < NUM_TRK_ALL; t++) begin
      if (allocated[t] && t < NUM_TRK) begin
        held_requests += 1;
      end
      if (allocated[t] && t >= NUM_TRK) begin
        held_evictions += 1;
      end
    end
    free_requests = $countones(free_list) + int'(free_offered);
    free_evictions = $countones(evt_free_list) + int'(evt_free_offered);
  end

  // Follow every atomic from its first start: the operand pulled and stored, the snoops of its
  // plan answered, and its atomic jobs
  assign start_atomic = start_new && (start_op == REQ_ATOMIC);
  assign amo_job_sent = trk_djob_valid_o && dt_trk_djob_ready_i && (trk_djob_o[DJF_KIND_LSB+:DJK_W] == DJK_AMO);
  assign amo_job_trk = trk_djob_o[DJF_TRK_LSB+:TRK_W];
  assign operand_stored = dt_ddone_valid_i && (dt_ddone_i[DDF_KIND_LSB+:DJK_W] == DJK_EXP_AMO);
  assign operand_trk = dt_ddone_i[DDF_TRK_LSB+:TRK_W];
  assign snoop_answered = hm_sdone_valid_i && (hm_sdone_i[SDF_SRC_LSB+:SJS_W] == SJS_TRK);
  assign snoop_trk = hm_sdone_i[SDF_TRK_LSB+:TRK_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_held <= '0;
      amo_stored <= '0;
      amo_snooping <= '0;
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        amo_pulls[t] <= 0;
        amo_jobs[t] <= 0;
      end
    end else begin
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        if (trk_rspo_load[t] && amo_held[t] &&
            (trk_rspo_data[t*RSPO_FLIT_W+RSPOF_OP_LSB+:RSPO_OP_W] == RSPO_DATA_PULL)) begin
          amo_pulls[t] <= amo_pulls[t] + 1;
        end
      end
      if (amo_job_sent) begin
        amo_jobs[amo_job_trk] <= amo_jobs[amo_job_trk] + 1;
      end
      if (operand_stored) begin
        amo_stored[operand_trk] <= 1'b1;
      end
      if (snoop_answered) begin
        amo_snooping[snoop_trk] <= 1'b0;
      end
      if (trk_rel_valid) begin
        amo_held[trk_rel_id] <= 1'b0;
      end
      if (trk_drel_valid_q) begin
        amo_held[trk_drel_id_q] <= 1'b0;
      end
      if (start_new && !req_valid[start_trk] && trk_startable[start_trk] && !amo_held[start_trk]) begin
        amo_held[start_trk] <= start_atomic;
        amo_stored[start_trk] <= 1'b0;
        amo_pulls[start_trk] <= 0;
        amo_jobs[start_trk] <= 0;
      end
      if (start_atomic && (start_mode == STM_ACTIVE)) begin
        amo_snooping[start_trk] <= tp_start_i[STF_SNP_VALID_LSB];
      end
    end
  end

  // Follow every read of the slice copy sent without the error flag and with a grant. A double-bit
  // error in its data leaves the read failed until a directory pass of its tracker writes the row
  // without the reader. A pass whose row was taken before the failure may still go first.
  assign read_job_sent = trk_djob_valid_o && dt_trk_djob_ready_i &&
      (trk_djob_o[DJF_KIND_LSB+:DJK_W] == DJK_RD_HART);
  assign read_job_trk = trk_djob_o[DJF_TRK_LSB+:TRK_W];
  assign read_done_trk = dt_ddone_i[DDF_TRK_LSB+:TRK_W];
  assign read_done_now = dt_ddone_valid_i && (dt_ddone_i[DDF_KIND_LSB+:DJK_W] == DJK_RD_HART);
  assign read_fail_now = read_done_now && dt_ddone_i[DDF_ERR_LSB] && read_armed[read_done_trk];
  assign pass_taken = trk_op_valid_o && tp_trk_op_ready_i && (trk_op_o[OPF_KIND_LSB+:OPK_W] == OPK_DIRUPD);
  assign pass_trk = trk_op_o[OPF_TRK_LSB+:TRK_W];
  assign pass_state = trk_op_o[OPF_DSTATE_LSB+:HST_W];
  assign pass_sharers = trk_op_o[OPF_DSHARERS_LSB+:NUM_HARTS];
  assign pass_clears = !pass_sharers[read_hart[pass_trk]] && (pass_state != HST_E) &&
      !((pass_state == HST_O) && (pass_sharers == '0)) &&
      ((read_grant[pass_trk] != GRANT_E) || (pass_state == HST_I)) &&
      ((read_grant[pass_trk] != GRANT_M) || ((pass_state == HST_M) && (pass_sharers == '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_armed  <= '0;
      read_failed <= '0;
      for (int t = 0; t < NUM_TRK_ALL; t++) begin
        read_grant[t] <= GRANT_NONE;
        read_hart[t]  <= '0;
      end
    end else begin
      if (pass_taken && pass_clears) begin
        read_failed[pass_trk] <= 1'b0;
      end
      if (read_done_now) begin
        read_armed[read_done_trk] <= 1'b0;
      end
      if (read_fail_now) begin
        read_failed[read_done_trk] <= 1'b1;
      end
      if (read_job_sent) begin
        read_armed[read_job_trk] <= !trk_djob_o[DJF_ERR_LSB] &&
            (trk_djob_o[DJF_GRANT_LSB+:GRANT_W] != GRANT_NONE);
        read_grant[read_job_trk] <= trk_djob_o[DJF_GRANT_LSB+:GRANT_W];
        read_hart[read_job_trk] <= trk_djob_o[DJF_HART_LSB+:HART_W];
      end
      if (trk_rel_valid) begin
        read_armed[trk_rel_id]  <= 1'b0;
        read_failed[trk_rel_id] <= 1'b0;
      end
      if (trk_drel_valid_q) begin
        read_armed[trk_drel_id_q]  <= 1'b0;
        read_failed[trk_drel_id_q] <= 1'b0;
      end
    end
  end

  assign rel_set  = trk_rel_data[REL_SET_LSB+:SET_W];
  assign rel_part = trk_rel_data[REL_PART_LSB+:PART_W];

  assign same_set = start_new &&
      (tp_start_i[STF_LINE_LSB+SLICE_W+:SET_W] == tp_cam_line_s1_i[SLICE_W+:SET_W]);

  // Line serialization
  a_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n) !two_hold)
  else $error("two active trackers hold one line");

  a_line_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_hold && line_taken))
  else $error("a start takes a line that another tracker holds");

  // Also catches a way given away whose line was invalid
  a_way_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_owns && way_taken))
  else $error("a start names a way that another tracker holds in its set");

  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n) !vic_clash)
  else $error("a victim is a held line or another tracker's victim");

  a_replay_head :
  assert property (@(posedge clk) disable iff (!rst_n) !replay_behind)
  else $error("a tracker replays behind an older request on its line");

  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) tp_cam_valid_s1_i |-> $onehot0(tail_match))
  else $error("a lookup matches two tail requests on its line");

  a_one_victim :
  assert property (@(posedge clk) disable iff (!rst_n) tp_cam_valid_s1_i |-> $onehot0(vic_match))
  else $error("a lookup matches two victim holds on its line");

  a_lookup_set :
  assert property (@(posedge clk) disable iff (!rst_n) !(tp_cam_valid_s1_i && same_set))
  else $error("a lookup and a start of one set in one cycle");

  // Starts
  a_start_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) start_new |-> trk_startable[start_trk])
  else $error("start of a tracker that is not reserved for it");

  a_update_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_start_valid_i && (start_mode == STM_UPDATED) |-> trk_updating[start_trk])
  else $error("directory update acknowledged for a tracker that sent none");

  a_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_start_valid_i && (start_mode == STM_WAIT_LINE) |->
      tp_start_i[STF_HOLDER_LSB+:TRK_W] == holder[start_trk*TRK_W+:TRK_W])
  else $error("start waits behind another holder than the lookup gave");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) trk_rel_valid |-> !trk_startable[trk_rel_id])
  else $error("release of a tracker that has not started");

  a_release_line :
  assert property (@(posedge clk) disable iff (!rst_n) trk_rel_valid |-> req_valid[trk_rel_id])
  else $error("release of a tracker that holds no line");

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trk_rel_valid && trk_drel_valid_q && trk_rel_id == trk_drel_id_q))
  else $error("one tracker released twice in a cycle");

  // Requests completed at S4 and freed at once
  a_direct_done :
  assert property (@(posedge clk) disable iff (!rst_n) trk_done_direct |-> start_new && start_mode == STM_DONE)
  else $error("direct release of a tracker that did not complete at S4");

  a_direct_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_drel_valid_q |-> allocated[trk_drel_id_q] && !trk_hold[trk_drel_id_q] && !trk_startable[trk_drel_id_q])
  else $error("direct release of a tracker that holds a line or has not started");

  a_direct_part :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_drel_valid_q && trk_drel_id_q < TRK_W'(NUM_TRK) |-> trk_drel_part_q == allocated_part[trk_drel_id_q])
  else $error("direct release names another partition than its tracker was taken for");

  // Tracker classes
  a_evict_class :
  assert property (@(posedge clk) disable iff (!rst_n) start_new |-> start_evict_op == start_evict_trk)
  else $error("EvictClean or WriteBack on a request tracker, or another request on an eviction tracker");

  a_evict_no_atomic :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_atomic && start_evict_trk))
  else $error("an Atomic on an eviction tracker");

  a_evict_no_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_new && start_evict_trk |-> tp_start_i[STF_SRC_LSB+:SRC_W] != SRC_MEM && !tp_start_i[STF_FLUSH_WAIT_LSB] &&
      !tp_start_i[STF_WB_LSB])
  else $error("an eviction tracker starts a memory read or write");

  a_evict_no_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_new && start_evict_trk |-> !tp_start_i[STF_ALLOC_LSB] && !tp_start_i[STF_VIC_VALID_LSB] &&
      !tp_start_i[STF_WBB_VALID_LSB])
  else $error("an eviction tracker chooses a victim");

  a_evict_no_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(start_new && start_evict_trk && tp_start_i[STF_SNP_VALID_LSB]))
  else $error("an eviction tracker plans a snoop");

  a_evict_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_snp_req[NUM_TRK+:NUM_EVT] == '0 && trk_mjob_req[NUM_TRK+:NUM_EVT] == '0)
  else $error("an eviction tracker asks for a snoop or memory job");

  a_request_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_requests == NUM_TRK - held_requests && int'(unrsv) + int'(rsv) == free_requests)
  else $error("free and reserved request trackers differ from their holders");

  a_evict_counts :
  assert property (@(posedge clk) disable iff (!rst_n) free_evictions == NUM_EVT - held_evictions)
  else $error("free eviction trackers differ from their holders");

  // Eviction trackers are released within the bound once nothing is outstanding
  for (genvar e = 0; e < NUM_EVT; e++) begin : g_evt_release
    a_evict_release_bound :
    assert property (@(posedge clk) disable iff (!rst_n) evt_clock[e] <= EVT_RELEASE_BOUND)
    else $error("eviction tracker %0d not released %0d counted cycles after its last wait ended",
                NUM_TRK + e, EVT_RELEASE_BOUND);
  end

  // Release fields, on the fast and the slow path alike
  a_release_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rel_valid |-> rel_set == held_line[trk_rel_id][SLICE_W+:SET_W])
  else $error("release names another set than its tracker's line");

  a_release_part :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rel_valid |-> rel_part == allocated_part[trk_rel_id])
  else $error("release names another partition than its tracker was taken for");

  // Write errors
  for (genvar t = 0; t < NUM_TRK_ALL; t++) begin : g_clean
    a_clean_write_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_rspo_load[t] && (write_failed[t] || (clean_write[t] && failed_since_take[t])) &&
        (trk_rspo_data[t*RSPO_FLIT_W+RSPOF_OP_LSB+:RSPO_OP_W] == RSPO_COMP) |->
        trk_rspo_data[t*RSPO_FLIT_W+RSPOF_ERR_LSB])
    else $error("Comp without the error flag for a clean whose line had a write fail");
  end

  a_clean_write_error_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_done_direct && start_clean_write && failed_since_take[start_trk] |->
      trk_done_flit[RSPOF_ERR_LSB])
  else $error("Comp at S4 without the error flag for a clean whose line had a write fail");

  // CompAcks
  for (genvar t = 0; t < NUM_TRK_ALL; t++) begin : g_ack
    a_ack_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_ack_oh[t] |-> ig_rsp_valid_i && (t < NUM_TRK) && trk_hold[t] &&
        (ack_hart == (offer_accepted[t] ? ack_target[t] : ack_requester[t])))
    else $error("tracker %0d took a CompAck from hart %0d, which it does not wait for", t, ack_hart);
  end

  // Atomics
  a_atomic_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_atomic && start_mode == STM_DONE))
  else $error("an Atomic completed at S4");

  a_atomic_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rel_valid && amo_held[trk_rel_id] |-> amo_stored[trk_rel_id] && amo_pulls[trk_rel_id] == 1 &&
      amo_jobs[trk_rel_id] == 1)
  else $error("an Atomic's tracker released before its operand was stored, or without one DataPull and one atomic job");

  a_atomic_direct :
  assert property (@(posedge clk) disable iff (!rst_n) !(trk_drel_valid_q && amo_held[trk_drel_id_q]))
  else $error("an Atomic's tracker freed at S4");

  for (genvar t = 0; t < NUM_TRK_ALL; t++) begin : g_atomic
    a_atomic_pull_once :
    assert property (@(posedge clk) disable iff (!rst_n) amo_pulls[t] <= 1)
    else $error("a second DataPull for the Atomic of tracker %0d", t);
  end

  a_atomic_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
      operand_stored |-> amo_held[operand_trk] && amo_pulls[operand_trk] == 1 && !amo_stored[operand_trk])
  else $error("an operand stored for a tracker that pulled none or has one");

  a_atomic_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_job_sent |-> amo_held[amo_job_trk] && amo_stored[amo_job_trk] && amo_jobs[amo_job_trk] == 0 &&
      !amo_snooping[amo_job_trk])
  else $error("an atomic job before the operand, with a holder left, for no Atomic, or twice");

  // Reads of the slice copy with a double-bit error
  a_read_error_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rel_valid |-> !read_failed[trk_rel_id] && !(read_fail_now && read_done_trk == trk_rel_id))
  else $error("a read tracker whose data completion had err released before a directory pass left the reader off its row");

  a_read_error_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_drel_valid_q |-> !read_failed[trk_drel_id_q] && !read_armed[trk_drel_id_q])
  else $error("a tracker with a read of the slice copy freed at S4");

  // Memory waits: a tracker told to wait holds its job from the next cycle, and a retirement of
  // its line while it waits sends the job again in the next cycle
  wire mdone_wait = mem_mdone_valid_i && mem_mdone_i[MDF_WAIT_LSB];
  wire [TRK_W-1:0] mdone_trk = mem_mdone_i[MDF_TRK_LSB+:TRK_W];

  a_wait_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      mdone_wait |-> mdone_trk < TRK_W'(NUM_TRK) ##1 trk_mem_wait[$past(
      mdone_trk
  )])
  else $error("tracker %0d told to wait is not waiting in the next cycle", $past(mdone_trk));

  for (genvar t = 0; t < NUM_TRK_ALL; t++) begin : g_mem_wait
    a_wait_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_mem_wait[t] |-> holds_line[t] && !trk_mjob_req[t])
    else $error("tracker %0d waits for a write without its line, or sends a job", t);

    a_wait_woken :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_mem_wait[t] && mem_ret_valid_i && held_line[t] == mem_ret_line_i |=>
        !trk_mem_wait[t] && trk_mjob_req[t])
    else $error("tracker %0d missed a retirement of its line", t);

    a_wait_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_mem_wait[t] && !(mem_ret_valid_i && held_line[t] == mem_ret_line_i) |=> trk_mem_wait[t])
    else $error("tracker %0d stopped waiting without a retirement of its line", t);
  end

  // Reservation
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_take_i |-> (ig_take_granted_i ? trk_free_any_o : trk_free_o))
  else $error("take without a tracker offered");

  a_take_or_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) !(ig_take_i && ig_refuse_i))
  else $error("take and refusal in one cycle");

  a_evict_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_evt_take_i |-> evt_free_o && !ig_take_i && !ig_refuse_i && evt_free_id_o >= TRK_W'(NUM_TRK))
  else $error("eviction take without an eviction tracker offered, or beside another decision");

  a_evict_new_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_evt_take_i |=> !evt_free_o || (evt_free_id_o != $past(
      evt_free_id_o
  )))
  else $error("the offered eviction tracker did not change after a take");

  a_request_id :
  assert property (@(posedge clk) disable iff (!rst_n) trk_free_o || trk_free_any_o |-> trk_free_id_o < TRK_W'(NUM_TRK))
  else $error("a request tracker offered from the eviction range");

  a_new_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_take_i |=> !trk_free_any_o || (trk_free_id_o != $past(
      trk_free_id_o
  )))
  else $error("the offered tracker did not change after a take");

  a_granted_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_take_i && ig_take_granted_i |-> owed[ig_take_hart_i*OWED_W+:OWED_W] != '0)
  else $error("granted resend from a hart that owes nothing");

  a_granted_rsv :
  assert property (@(posedge clk) disable iff (!rst_n) ig_take_i && ig_take_granted_i |-> rsv != '0)
  else $error("granted resend without a reservation");

  a_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) cg_fire |-> waiting[cg_hart*OWED_W+:OWED_W] != '0)
  else $error("credit grant to a hart with no ungranted refusal");

  a_rsv_cap :
  assert property (@(posedge clk) disable iff (!rst_n) rsv <= NUM_TRK_W'(MAX_GRANT_RSV))
  else $error("grant reservations above the cap");

  a_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) (unrsv + rsv) <= NUM_TRK_W'(NUM_TRK))
  else $error("free tracker count out of range");

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) part_count[p*TRK_W+:TRK_W] <= TRK_W'(NUM_TRK))
    else $error("partition count out of range");

    a_count_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_dec[p*TRK_W+:TRK_W] <= part_count[p*TRK_W+:TRK_W])
    else $error("partition count would go below zero");

    a_count_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(part_count[p*TRK_W+:TRK_W]) == expected_count[p])
    else $error("partition count differs from its held and reserved trackers");

    if (QUOTA_EN == 0) begin : g_off
      a_never_full :
      assert property (@(posedge clk) disable iff (!rst_n) !trk_part_full_o[p])
      else $error("partition full with quotas off");
    end
  end

  if (QUOTA_EN == 0) begin : g_no_grants
    a_no_grant :
    assert property (@(posedge clk) disable iff (!rst_n) !cg_fire)
    else $error("credit grant with quotas off");
  end

  // Handshakes hold until taken
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_op_valid_o && !tp_trk_op_ready_i |=> trk_op_valid_o && $stable(
      trk_op_o
  ))
  else $error("re-entry dropped or changed before it was taken");

  a_rspo_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rspo_valid_o && !ig_rspo_ready_i |=> trk_rspo_valid_o && $stable(
      trk_rspo_flit_o
  ))
  else $error("RSP out flit dropped or changed before it was taken");

  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_snp_valid_o && !hm_trk_snp_ready_i |=> trk_snp_valid_o && $stable(
      trk_snp_o
  ))
  else $error("snoop job dropped or changed before it was taken");

  a_djob_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_djob_valid_o && !dt_trk_djob_ready_i |=> trk_djob_valid_o && $stable(
      trk_djob_o
  ))
  else $error("data job dropped or changed before it was taken");

  a_mjob_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mjob_valid_o && !mem_trk_mjob_ready_i |=> trk_mjob_valid_o && $stable(
      trk_mjob_o
  ))
  else $error("memory job dropped or changed before it was taken");

  // Known CAM answers
  a_hit_known :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> !$isunknown(trk_cam_hit_s2_o))
  else $error("CAM answer unknown");

endmodule
