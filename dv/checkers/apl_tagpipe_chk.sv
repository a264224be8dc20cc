// Tag pipeline checker

module apl_tagpipe_chk #(
    parameter int NUM_SLICES = 8,
    parameter int SETS       = 2048,
    parameter int ECC_EN     = 1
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
    tp_start_valid_o,
    tp_start_o,
    tp_init_ack_o,
    tp_walk_valid_o,
    tp_wbb_claim_o,
    mem_wbb_free_i,
    tp_valid_s1_q,
    tp_valid_s2_q,
    tp_valid_s3_q,
    tp_valid_s4_q,
    tp_op_s2_q,
    tp_op_s3_q,
    tp_op_s4_q,
    tp_cam_busy_s3_q,
    tp_hold_s1,
    tp_byp_hit,
    tp_push,
    tp_push_set,
    tp_push_row,
    tp_row_s4,
    tp_fenced_s4,
    tp_double_s4,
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
    tp_ecc_way_o,
    tp_ecc_unfenced_o,
    tp_fence_valid_o,
    tp_fence_set_o,
    tp_fence_way_o,
    tp_fence_clear_i,
    wq_valid,
    wq_sets,
    hit_match
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam int SLICE_W = $clog2(NUM_SLICES);
  localparam int SET_W = $clog2(SETS);
  localparam int TAG_W = LINE_W - SLICE_W - SET_W;

  `include "apl_dir.vh"

  localparam int SET_LSB = OPF_LINE_LSB + SLICE_W;
  localparam int COUNT_W = 8;

  input logic clk;
  input logic rst_n;
  input logic trk_op_valid_i;
  input logic tp_trk_op_ready_o;
  input logic [OP_W-1:0] trk_op_i;
  input logic ig_req_valid_i;
  input logic tp_req_ready_o;
  input logic [OP_W-1:0] ig_req_i;
  input logic mt_op_valid_i;
  input logic tp_mt_op_ready_o;
  input logic [OP_W-1:0] mt_op_i;
  input logic tp_start_valid_o;
  input logic [START_W-1:0] tp_start_o;
  input logic tp_init_ack_o;
  input logic tp_walk_valid_o;
  input logic tp_wbb_claim_o;
  input logic mem_wbb_free_i;
  input logic tp_valid_s1_q;
  input logic tp_valid_s2_q;
  input logic tp_valid_s3_q;
  input logic tp_valid_s4_q;
  // Only the sets of S2 and S3 are checked
  input logic [OP_W-1:0] tp_op_s2_q;
  input logic [OP_W-1:0] tp_op_s3_q;
  input logic [OP_W-1:0] tp_op_s4_q;
  input logic [NUM_WAYS-1:0] tp_cam_busy_s3_q;
  input logic tp_hold_s1;
  input logic tp_byp_hit;
  input logic tp_push;
  input logic [SET_W-1:0] tp_push_set;
  input logic [ROW_STORE_W-1:0] tp_push_row;
  input logic [ROW_DATA_W-1:0] tp_row_s4;
  input logic [NUM_WAYS-1:0] tp_fenced_s4;
  input logic [NUM_WAYS-1:0] tp_double_s4;
  input logic tp_evt_valid_o;
  input logic tp_evt_hit_o;
  input logic [PART_W-1:0] tp_evt_part_o;
  input logic tp_evt_fill_o;
  input logic [PART_W-1:0] tp_evt_fill_part_o;
  input logic tp_evt_drop_o;
  input logic [PART_W-1:0] tp_evt_drop_part_o;
  input logic tp_evt_move_o;
  input logic [PART_W-1:0] tp_evt_move_part_o;
  input logic [NUM_PARTS*WAY_COUNT_W-1:0] tp_evt_lost_o;
  input logic tp_ecc_valid_o;
  input logic tp_ecc_double_o;
  input logic [WAY_W-1:0] tp_ecc_way_o;
  input logic tp_ecc_unfenced_o;
  input logic [NUM_FENCE-1:0] tp_fence_valid_o;
  input logic [NUM_FENCE*SET_W-1:0] tp_fence_set_o;
  input logic [NUM_FENCE*WAY_W-1:0] tp_fence_way_o;
  input logic tp_fence_clear_i;
  input logic [DIR_WQ_DEPTH-1:0] wq_valid;
  input logic [DIR_WQ_DEPTH*SET_W-1:0] wq_sets;
  input logic [NUM_WAYS-1:0] hit_match;
  // Only the state and tag of each way are checked

  logic [SET_W-1:0] set_s2;
  logic [SET_W-1:0] set_s3;
  logic [SET_W-1:0] set_s4;
  logic [OPK_W-1:0] kind_s4;
  logic [STM_W-1:0] mode;
  logic [WAY_W-1:0] way;
  logic [NUM_WAYS-1:0] busy_s4;
  logic [COUNT_W-1:0] accepted;
  logic [COUNT_W-1:0] finished;
  logic [COUNT_W-1:0] in_flight;
  logic [2:0] stage_count;
  logic wq_room;
  logic wq_unique;
  logic [WAY_W-1:0] upd_way;
  logic [HST_W-1:0] upd_state;
  logic [HST_W-1:0] upd_new_state;
  logic drops_match;
  logic fills_match;
  logic [MASK_W-1:0] mask_s4;
  logic request_s4;
  logic outside_fill;
  logic busy_fill;
  logic [NUM_WAYS-1:0] damaged_q;
  logic [NUM_WAYS-1:0] was_fenced_q;
  logic [SET_W-1:0] damaged_set_q;
  logic cleared_q;
  logic report_q;
  logic [WAY_W-1:0] report_way_q;
  logic report_unfenced_q;
  logic [NUM_WAYS-1:0] fenced_now;
  logic fenced_in_order;

  assign set_s2 = tp_op_s2_q[SET_LSB+:SET_W];
  assign set_s3 = tp_op_s3_q[SET_LSB+:SET_W];
  assign set_s4 = tp_op_s4_q[SET_LSB+:SET_W];
  assign kind_s4 = tp_op_s4_q[OPF_KIND_LSB+:OPK_W];
  assign mode = tp_start_o[STF_MODE_LSB+:STM_W];
  assign way = tp_start_o[STF_WAY_LSB+:WAY_W];

  // Busy ways seen by the operation now in S4
  always_ff @(posedge clk) begin
    busy_s4 <= tp_cam_busy_s3_q;
  end

  // Count operations in and results out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '0;
      finished <= '0;
    end else begin
      accepted <= accepted + COUNT_W'(trk_op_valid_i && tp_trk_op_ready_o) +
          COUNT_W'(ig_req_valid_i && tp_req_ready_o) + COUNT_W'(mt_op_valid_i && tp_mt_op_ready_o);
      finished <= finished + COUNT_W'(tp_start_valid_o) + COUNT_W'(tp_init_ack_o) +
          COUNT_W'(tp_walk_valid_o);
    end
  end

  assign in_flight = accepted - finished;
  assign stage_count = 3'(tp_valid_s1_q) + 3'(tp_valid_s2_q) + 3'(tp_valid_s3_q) + 3'(tp_valid_s4_q);

  // One row per set in the write queue, and room for every push
  always_comb begin
    wq_unique = 1'b1;
    wq_room   = 1'b0;
    for (int first = 0; first < DIR_WQ_DEPTH; first++) begin
      if (!wq_valid[first]) begin
        wq_room = 1'b1;
      end
      if (wq_valid[first] && wq_sets[first*SET_W+:SET_W] == tp_push_set) begin
        wq_room = 1'b1;
      end
      for (int second = first + 1; second < DIR_WQ_DEPTH; second++) begin
        if (wq_valid[first] && wq_valid[second] &&
            wq_sets[first*SET_W+:SET_W] == wq_sets[second*SET_W+:SET_W]) begin
          wq_unique = 1'b0;
        end
      end
    end
  end

  // Recount the lines that leave and enter each partition in the row write
  assign upd_way = tp_op_s4_q[OPF_WAY_LSB+:WAY_W];
  assign upd_state = tp_op_s4_q[OPF_DSTATE_LSB+:HST_W];
  assign upd_new_state = tp_push_row[int'(upd_way)*WAY_STORE_W+WYF_STATE_LSB+:HST_W];

  always_comb begin
    drops_match = 1'b1;
    fills_match = 1'b1;
    for (int part = 0; part < NUM_PARTS; part++) begin
      int left;
      int entered;
      int dropped;
      int filled;

      left = 0;
      entered = 0;
      for (int way_index = 0; way_index < NUM_WAYS; way_index++) begin
        logic [HST_W-1:0] old_state;
        logic [TAG_W-1:0] old_tag;
        logic [PART_W-1:0] old_part;
        logic [HST_W-1:0] new_state;
        logic [TAG_W-1:0] new_tag;
        logic [PART_W-1:0] new_part;
        logic changed;

        old_state = tp_row_s4[way_index*WAY_DATA_W+WYF_STATE_LSB+:HST_W];
        old_tag = tp_row_s4[way_index*WAY_DATA_W+WYF_TAG_LSB+:TAG_W];
        old_part = tp_row_s4[way_index*WAY_DATA_W+WYF_APART_LSB+:PART_W];
        new_state = tp_push_row[way_index*WAY_STORE_W+WYF_STATE_LSB+:HST_W];
        new_tag = tp_push_row[way_index*WAY_STORE_W+WYF_TAG_LSB+:TAG_W];
        new_part = tp_push_row[way_index*WAY_STORE_W+WYF_APART_LSB+:PART_W];
        changed = (old_state == HST_I) || (new_state == HST_I) || (old_tag != new_tag) ||
            (old_part != new_part);
        // Every damaged way leaves, through the drop event when an update empties it and
        // through the lost-line count otherwise
        if (tp_push && kind_s4 != OPK_INIT && changed) begin
          if (old_state != HST_I && int'(old_part) == part) begin
            left++;
          end
          if (new_state != HST_I && int'(new_part) == part) begin
            entered++;
          end
        end
      end

      dropped = int'(tp_evt_drop_o && int'(tp_evt_drop_part_o) == part) +
          int'(tp_evt_move_o && int'(tp_evt_move_part_o) == part) +
          int'(tp_evt_lost_o[part*WAY_COUNT_W+:WAY_COUNT_W]);
      filled = int'(tp_evt_fill_o && int'(tp_evt_fill_part_o) == part);
      if (left != dropped) begin
        drops_match = 1'b0;
      end
      if (entered != filled) begin
        fills_match = 1'b0;
      end
    end
  end

  // Every line that leaves or enters a partition is counted in its own cycle
  a_no_drop_lost :
  assert property (@(posedge clk) disable iff (!rst_n) drops_match);
  a_no_fill_lost :
  assert property (@(posedge clk) disable iff (!rst_n) fills_match);

  // An update never makes a fenced way valid again
  a_fenced_stays_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_push && kind_s4 == OPK_DIRUPD && tp_fenced_s4[upd_way] |-> upd_new_state == HST_I);

  // Hold the damaged ways of each row read at S4 until its fences are in the table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      damaged_q <= '0;
      was_fenced_q <= '0;
      damaged_set_q <= '0;
      cleared_q <= 1'b0;
      report_q <= 1'b0;
      report_way_q <= '0;
      report_unfenced_q <= 1'b0;
    end else begin
      damaged_q <= (tp_valid_s4_q && kind_s4 inside {OPK_NEW, OPK_REPLAY, OPK_DIRUPD}) ?
          tp_double_s4 : '0;
      was_fenced_q <= tp_fenced_s4;
      damaged_set_q <= set_s4;
      cleared_q <= tp_fence_clear_i;
      report_q <= tp_ecc_valid_o && tp_ecc_double_o;
      report_way_q <= tp_ecc_way_o;
      report_unfenced_q <= tp_ecc_unfenced_o;
    end
  end

  // Find the fenced ways of that set, and check that new fences took the lowest ways
  always_comb begin
    bit gap;

    fenced_now = '0;
    for (int entry = 0; entry < NUM_FENCE; entry++) begin
      if (tp_fence_valid_o[entry] && tp_fence_set_o[entry*SET_W+:SET_W] == damaged_set_q) begin
        fenced_now[tp_fence_way_o[entry*WAY_W+:WAY_W]] = 1'b1;
      end
    end
    gap = 1'b0;
    fenced_in_order = 1'b1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (damaged_q[w] && !was_fenced_q[w]) begin
        if (!fenced_now[w]) begin
          gap = 1'b1;
        end else if (gap) begin
          fenced_in_order = 1'b0;
        end
      end
    end
  end

  // Every damaged way is fenced unless the table is full, lowest ways first, and the report says
  // whether its way was fenced. A software clear in the same cycle can free an entry, so skip it.
  a_damaged_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cleared_q |-> (damaged_q & ~fenced_now) == '0 || &tp_fence_valid_o);
  a_fenced_in_way_order :
  assert property (@(posedge clk) disable iff (!rst_n) !cleared_q |-> fenced_in_order);
  a_report_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_q && !cleared_q |-> report_unfenced_q == !fenced_now[report_way_q]);

  // No two operations on one set in S2 to S4
  a_same_set_s2_s3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tp_valid_s2_q && tp_valid_s3_q && set_s2 == set_s3));
  a_same_set_s2_s4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tp_valid_s2_q && tp_valid_s4_q && set_s2 == set_s4));
  a_same_set_s3_s4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tp_valid_s3_q && tp_valid_s4_q && set_s3 == set_s4));

  // Find a way outside the request's mask that takes a new line in the row written at S4
  assign mask_s4 = tp_op_s4_q[OPF_MASK_LSB+:MASK_W];
  assign request_s4 = tp_valid_s4_q && (kind_s4 == OPK_NEW || kind_s4 == OPK_REPLAY);

  always_comb begin
    outside_fill = 1'b0;
    busy_fill = 1'b0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (tp_push_row[w*WAY_STORE_W+WYF_STATE_LSB+:HST_W] != HST_I &&
          (tp_row_s4[w*WAY_DATA_W+WYF_STATE_LSB+:HST_W] == HST_I ||
           tp_push_row[w*WAY_STORE_W+WYF_TAG_LSB+:TAG_W] !=
           tp_row_s4[w*WAY_DATA_W+WYF_TAG_LSB+:TAG_W])) begin
        outside_fill = outside_fill || !mask_s4[w];
        busy_fill = busy_fill || busy_s4[w];
      end
    end
  end

  // Fills and stash allocations stay inside the mask, in the row and in the way filled
  a_row_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n) request_s4 && tp_push |-> !outside_fill);
  a_fill_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_start_valid_o && (mode == STM_ACTIVE || mode == STM_DONE) && tp_start_o[STF_ALLOC_LSB] |->
      mask_s4[way]);

  // Victims come from the mask and are never busy
  a_victim_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_start_valid_o && mode == STM_ACTIVE && tp_start_o[STF_ALLOC_LSB] |->
      tp_op_s4_q[OPF_MASK_LSB+int'(way)]);
  a_victim_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_start_valid_o && mode == STM_ACTIVE && tp_start_o[STF_ALLOC_LSB] |-> !busy_s4[way]);
  a_row_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) request_s4 && tp_push |-> !busy_fill);

  // One start per request or update, one acknowledgement per initialization
  a_start_per_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_start_valid_o == (tp_valid_s4_q && (kind_s4 == OPK_NEW || kind_s4 == OPK_REPLAY ||
      kind_s4 == OPK_DIRUPD)));
  a_ack_per_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_init_ack_o == (tp_valid_s4_q && kind_s4 == OPK_INIT));
  a_report_per_visit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_walk_valid_o == (tp_valid_s4_q && kind_s4 == OPK_WALK));
  a_start_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_start_valid_o |-> tp_start_o[STF_TRK_LSB+:TRK_W] == tp_op_s4_q[OPF_TRK_LSB+:TRK_W]);
  a_updated_iff_dirupd :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_start_valid_o |-> (mode == STM_UPDATED) == (kind_s4 == OPK_DIRUPD));
  a_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_start_valid_o |-> mode inside {STM_ACTIVE, STM_WAIT_LINE, STM_WAIT_SET, STM_WAIT_WBB,
      STM_DONE, STM_UPDATED});
  a_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight == COUNT_W'(stage_count));

  // Plan of an atomic
  logic [REQ_OP_W-1:0] start_op;
  logic atomic_start;
  logic counted_op;

  assign start_op = tp_start_o[STF_OP_LSB+:REQ_OP_W];
  assign atomic_start = tp_start_valid_o && request_s4 && (start_op == REQ_ATOMIC);
  assign counted_op = start_op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_ATOMIC};

  a_atomic_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_start |-> mode != STM_DONE)
  else $error("atomic completed at S4 without its operand");
  a_atomic_plan :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_start && mode == STM_ACTIVE |->
      !tp_start_o[STF_ACK_LSB] && !tp_start_o[STF_PULL_LSB] && !tp_start_o[STF_WB_LSB] &&
      !tp_start_o[STF_FLUSH_WAIT_LSB] && (tp_start_o[STF_GRANT_LSB+:GRANT_W] == GRANT_NONE) &&
      (tp_start_o[STF_RESP_LSB+:RK_W] == RK_ATOMIC))
  else $error("atomic plan with an ack, pull, write, wait or grant, or without the atomic answer");
  a_atomic_ends_m :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_start && mode == STM_ACTIVE && !tp_start_o[STF_ERR_LSB] |->
      (tp_start_o[STF_NSTATE_LSB+:HST_W] == HST_M) &&
      (tp_start_o[STF_NSHARERS_LSB+:NUM_HARTS] == {NUM_HARTS{1'b0}}))
  else $error("atomic plan does not end M with no sharers");
  a_atomic_snoops_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_start && mode == STM_ACTIVE && tp_start_o[STF_HIT_LSB] |->
      (tp_start_o[STF_SNP_VALID_LSB] == (tp_start_o[STF_OSHARERS_LSB+:NUM_HARTS] != '0)) &&
      (!tp_start_o[STF_SNP_VALID_LSB] || (tp_start_o[STF_SNP_OP_LSB+:SNP_OP_W] == SNP_INVALID &&
      tp_start_o[STF_SNP_HARTS_LSB+:NUM_HARTS] == tp_start_o[STF_OSHARERS_LSB+:NUM_HARTS])))
  else $error("atomic hit does not invalidate every holder");
  a_atomic_fill_from_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_start && mode == STM_ACTIVE && !tp_start_o[STF_ERR_LSB] |->
      tp_start_o[STF_ALLOC_LSB] == !tp_start_o[STF_HIT_LSB] &&
      (tp_start_o[STF_HIT_LSB] || tp_start_o[STF_SRC_LSB+:SRC_W] == SRC_MEM))
  else $error("atomic miss without a fill from memory, or a hit that allocates");

  // Reads and atomics that go ahead are counted once, by the requester's partition
  a_hit_miss_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_evt_valid_o == (tp_start_valid_o && request_s4 && counted_op &&
      (mode == STM_ACTIVE || mode == STM_DONE)))
  else $error("hit or miss event without a read or atomic going ahead, or one missing");
  a_hit_miss_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_evt_valid_o |-> (tp_evt_hit_o == tp_start_o[STF_HIT_LSB]) &&
      (tp_evt_part_o == tp_start_o[STF_PART_LSB+:PART_W]))
  else $error("hit or miss event with another outcome or partition");

  // A claim goes with an active start and a free entry
  a_claim_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wbb_claim_o |-> tp_start_valid_o && mode == STM_ACTIVE && mem_wbb_free_i &&
      tp_start_o[STF_WBB_VALID_LSB]);

  // At most one way matches a line
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) tp_valid_s3_q |-> $onehot0(hit_match));

  // Write queue
  a_wq_unique :
  assert property (@(posedge clk) disable iff (!rst_n) wq_unique);
  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) tp_push |-> wq_room);

  // Sources hold valid and payload until taken
  a_trk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_op_valid_i && !tp_trk_op_ready_o |=> trk_op_valid_i && $stable(
      trk_op_i
  ));
  a_ig_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_req_valid_i && !tp_req_ready_o |=> ig_req_valid_i && $stable(
      ig_req_i
  ));
  a_mt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_op_valid_i && !tp_mt_op_ready_o |=> mt_op_valid_i && $stable(
      mt_op_i
  ));
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tp_trk_op_ready_o, tp_req_ready_o, tp_mt_op_ready_o}
  ));
  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tp_trk_op_ready_o -> trk_op_valid_i) && (tp_req_ready_o -> ig_req_valid_i) &&
      (tp_mt_op_ready_o -> mt_op_valid_i));

  // Operation kinds per source
  a_trk_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_op_valid_i |-> trk_op_i[OPF_KIND_LSB+:OPK_W] inside {OPK_REPLAY, OPK_DIRUPD});
  a_ig_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_req_valid_i |-> ig_req_i[OPF_KIND_LSB+:OPK_W] == OPK_NEW);
  a_mt_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_op_valid_i |-> mt_op_i[OPF_KIND_LSB+:OPK_W] inside {OPK_INIT, OPK_WALK, OPK_NEW});

  // Cases the tests must reach
  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) tp_hold_s1);
  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) tp_valid_s3_q && tp_byp_hit);
  c_wait_line :
  cover property (@(posedge clk) disable iff (!rst_n) tp_start_valid_o && mode == STM_WAIT_LINE);
  c_wait_set :
  cover property (@(posedge clk) disable iff (!rst_n) tp_start_valid_o && mode == STM_WAIT_SET);
  c_wait_wbb :
  cover property (@(posedge clk) disable iff (!rst_n) tp_start_valid_o && mode == STM_WAIT_WBB);
  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) tp_start_valid_o && mode == STM_DONE);
  c_atomic_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
      atomic_start && mode == STM_ACTIVE && tp_start_o[STF_ALLOC_LSB]);
  c_atomic_deposit :
  cover property (@(posedge clk) disable iff (!rst_n)
      atomic_start && mode == STM_ACTIVE && tp_start_o[STF_DEPOSIT_LSB]);
  c_atomic_fenced :
  cover property (@(posedge clk) disable iff (!rst_n)
      atomic_start && mode == STM_ACTIVE && tp_start_o[STF_ERR_LSB]);
  c_move_and_drop :
  cover property (@(posedge clk) disable iff (!rst_n) tp_evt_move_o && tp_evt_drop_o);

endmodule
