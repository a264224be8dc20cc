// Tag pipeline decision and row update

module apl_tagpipe_decide #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS       = 2048,
    parameter integer SLICE_ID   = 0,
    parameter integer ECC_EN     = 1,
    parameter integer AMO_EN     = 1
) (
    tp_valid_s4_i,
    tp_op_s4_i,
    tp_req_s4_i,
    tp_upd_s4_i,
    tp_init_s4_i,
    tp_start_s4_i,
    tp_cam_hit_s4_i,
    tp_cam_tail_s4_i,
    tp_look_hit_s4_i,
    tp_row_s4_i,
    tp_hit_s4_i,
    tp_hit_way_s4_i,
    tp_hit_oh_s4_i,
    tp_hit_state_s4_i,
    tp_hit_sharers_s4_i,
    tp_hit_apart_s4_i,
    tp_vic_found_s4_i,
    tp_vic_way_s4_i,
    tp_vic_oh_s4_i,
    tp_vic_invalid_s4_i,
    tp_vic_state_s4_i,
    tp_vic_tag_s4_i,
    tp_vic_sharers_s4_i,
    tp_vic_apart_s4_i,
    tp_age_s4_i,
    tp_cand_s4_i,
    tp_fenced_s4_i,
    tp_double_s4_i,
    tp_fix_s4_i,
    tp_err_s4_i,
    tp_err_double_s4_i,
    tp_err_way_s4_i,
    tp_err_more_s4_i,
    tp_more_valid_s4_i,
    tp_more_way_s4_i,
    tp_fence_room_i,
    mem_wbb_free_i,
    mem_wbb_free_id_i,
    tp_start_valid_o,
    tp_start_o,
    tp_wbb_claim_o,
    tp_wbb_claim_line_o,
    tp_push_o,
    tp_push_set_o,
    tp_push_row_o,
    tp_fence_insert_o,
    tp_fence_insert_way_o,
    tp_fence_more_o,
    tp_fence_more_way_o,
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
    tp_ecc_valid_o,
    tp_ecc_double_o,
    tp_ecc_set_o,
    tp_ecc_way_o,
    tp_ecc_unfenced_o,
    tp_ecc_more_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);
  localparam integer TAG_W = LINE_W - SLICE_W - SET_W;

  `include "apl_dir.vh"

  localparam integer SET_LSB = OPF_LINE_LSB + SLICE_W;
  localparam integer TAG_LSB = SET_LSB + SET_W;
  localparam integer UPPER_W = LINE_W - SLICE_W;
  localparam integer SLICE_BITS = SLICE_ID;
  localparam integer MORE_SLOTS = NUM_FENCE - 1;

  // Operation in S4 and its lookups
  input wire tp_valid_s4_i;
  input wire [OP_W-1:0] tp_op_s4_i;

  // Kind of the operation and its start, decoded at S3
  input wire tp_req_s4_i;
  input wire tp_upd_s4_i;
  input wire tp_init_s4_i;
  input wire tp_start_s4_i;
  input wire tp_cam_hit_s4_i;
  input wire [TRK_W-1:0] tp_cam_tail_s4_i;
  input wire tp_look_hit_s4_i;

  // Row, hit and victim from S3
  input wire [ROW_DATA_W-1:0] tp_row_s4_i;
  input wire tp_hit_s4_i;
  input wire [WAY_W-1:0] tp_hit_way_s4_i;
  input wire [NUM_WAYS-1:0] tp_hit_oh_s4_i;
  input wire [HST_W-1:0] tp_hit_state_s4_i;
  input wire [NUM_HARTS-1:0] tp_hit_sharers_s4_i;
  input wire [PART_W-1:0] tp_hit_apart_s4_i;
  input wire tp_vic_found_s4_i;
  input wire [WAY_W-1:0] tp_vic_way_s4_i;
  input wire [NUM_WAYS-1:0] tp_vic_oh_s4_i;
  input wire tp_vic_invalid_s4_i;
  input wire [HST_W-1:0] tp_vic_state_s4_i;
  input wire [TAG_W-1:0] tp_vic_tag_s4_i;
  input wire [NUM_HARTS-1:0] tp_vic_sharers_s4_i;
  input wire [PART_W-1:0] tp_vic_apart_s4_i;
  input wire [RRPV_W-1:0] tp_age_s4_i;
  input wire [NUM_WAYS-1:0] tp_cand_s4_i;

  // Damage found in the row
  input wire [NUM_WAYS-1:0] tp_fenced_s4_i;
  input wire [NUM_WAYS-1:0] tp_double_s4_i;
  input wire tp_fix_s4_i;
  input wire tp_err_s4_i;
  input wire tp_err_double_s4_i;
  input wire [WAY_W-1:0] tp_err_way_s4_i;
  input wire [WAY_W-1:0] tp_err_more_s4_i;
  input wire [MORE_SLOTS-1:0] tp_more_valid_s4_i;
  input wire [MORE_SLOTS*WAY_W-1:0] tp_more_way_s4_i;
  input wire tp_fence_room_i;

  // Writeback buffer
  input wire mem_wbb_free_i;
  input wire [WBB_W-1:0] mem_wbb_free_id_i;

  // Tracker start
  output wire tp_start_valid_o;
  output reg [START_W-1:0] tp_start_o;

  output wire tp_wbb_claim_o;
  output wire [LINE_W-1:0] tp_wbb_claim_line_o;

  // Row write
  output wire tp_push_o;
  output wire [SET_W-1:0] tp_push_set_o;
  output wire [ROW_STORE_W-1:0] tp_push_row_o;

  output wire tp_fence_insert_o;
  output wire [WAY_W-1:0] tp_fence_insert_way_o;
  output wire [MORE_SLOTS-1:0] tp_fence_more_o;
  output wire [MORE_SLOTS*WAY_W-1:0] tp_fence_more_way_o;
  output wire tp_init_ack_o;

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

  // Directory error events
  output wire tp_ecc_valid_o;
  output wire tp_ecc_double_o;
  output wire [SET_W-1:0] tp_ecc_set_o;
  output wire [WAY_W-1:0] tp_ecc_way_o;
  output wire tp_ecc_unfenced_o;
  output wire [WAY_W-1:0] tp_ecc_more_o;

  wire [REQ_OP_W-1:0] tp_req_op;
  wire tp_is_req;
  wire tp_is_upd;
  wire tp_is_init;
  wire tp_read;
  wire tp_atomic;
  wire [SET_W-1:0] tp_set;
  wire [TAG_W-1:0] tp_tag;
  wire [WAY_W-1:0] tp_upd_way;
  wire [NUM_WAYS-1:0] tp_upd_oh;
  wire [HST_W-1:0] tp_upd_state;
  wire [NUM_HARTS-1:0] tp_upd_sharers;
  wire [HST_W-1:0] tp_upd_old_state;
  wire [NUM_HARTS-1:0] tp_upd_old_sharers;
  wire [PART_W-1:0] tp_upd_old_apart;
  wire tp_upd_blocked;

  wire tp_fenced_set;
  wire tp_fence_miss;
  wire [HST_W-1:0] tp_xf_nstate;
  wire [NUM_HARTS-1:0] tp_xf_nsharers;
  wire tp_xf_update;
  wire tp_xf_promote;
  wire tp_xf_alloc;
  wire tp_xf_snp_valid;
  wire [SNP_OP_W-1:0] tp_xf_snp_op;
  wire [NUM_HARTS-1:0] tp_xf_snp_harts;
  wire [SRC_W-1:0] tp_xf_src;
  wire tp_xf_pull;
  wire [RK_W-1:0] tp_xf_resp;
  wire [GRANT_W-1:0] tp_xf_grant;
  wire tp_xf_ack;
  wire tp_xf_wb;
  wire tp_xf_flush_wait;
  wire tp_xf_err;
  wire tp_xf_deposit;
  wire tp_xf_stash;
  wire tp_xf_relocate;
  wire tp_xf_complete;
  wire tp_in_mask;

  wire tp_vic_dirty;
  wire tp_need_wbb;
  reg [STM_W-1:0] tp_mode;
  wire tp_final;
  wire tp_commit_alloc;
  wire tp_vic_valid;
  wire tp_claim;
  wire tp_hit_write;
  wire tp_relocate;
  wire tp_repart;
  wire [PART_W-1:0] tp_apart;
  wire [RRPV_W-1:0] tp_insert_rrpv;
  wire [LINE_W-1:0] tp_vic_line;
  wire [UPPER_W-1:0] tp_vic_upper;
  reg [SLICE_W-1:0] tp_vic_fold;
  reg [WAY_W-1:0] tp_start_way;
  wire tp_checked;

  wire [ROW_STORE_W-1:0] tp_new_store;

  genvar way;
  integer position;

  // Decode the operation
  assign tp_req_op = tp_op_s4_i[OPF_OP_LSB+:REQ_OP_W];
  assign tp_is_req = tp_req_s4_i;
  assign tp_is_upd = tp_upd_s4_i;
  assign tp_is_init = tp_init_s4_i;
  assign tp_checked = tp_is_req || tp_is_upd;
  assign tp_read = (tp_req_op == REQ_READ_SHARED) || (tp_req_op == REQ_READ_UNIQUE) ||
      (tp_req_op == REQ_CLEAN_UNIQUE);
  assign tp_atomic = (tp_req_op == REQ_ATOMIC);
  assign tp_set = tp_op_s4_i[SET_LSB+:SET_W];
  assign tp_tag = tp_op_s4_i[TAG_LSB+:TAG_W];
  assign tp_upd_way = tp_op_s4_i[OPF_WAY_LSB+:WAY_W];
  assign tp_upd_oh = {{(NUM_WAYS - 1) {1'b0}}, 1'b1} << tp_upd_way;
  assign tp_upd_state = tp_op_s4_i[OPF_DSTATE_LSB+:HST_W];
  assign tp_upd_sharers = (tp_upd_state == HST_I) ? {NUM_HARTS{1'b0}} :
      tp_op_s4_i[OPF_DSHARERS_LSB+:NUM_HARTS];
  assign tp_upd_old_state = tp_row_s4_i[tp_upd_way*WAY_DATA_W+WYF_STATE_LSB+:HST_W];
  assign tp_upd_old_sharers = tp_row_s4_i[tp_upd_way*WAY_DATA_W+WYF_SHARERS_LSB+:NUM_HARTS];
  assign tp_upd_old_apart = tp_row_s4_i[tp_upd_way*WAY_DATA_W+WYF_APART_LSB+:PART_W];

  // A double error emptied the way while its tracker held the line, and the tag is gone, so the
  // tracker's update must not make the way valid again
  assign tp_upd_blocked = (tp_upd_state != HST_I) &&
      (tp_fenced_s4_i[tp_upd_way] || (tp_upd_old_state == HST_I));

  // A miss in a set with a fenced way may be the damaged line
  assign tp_fenced_set = (|tp_fenced_s4_i) || ((|tp_double_s4_i) && tp_fence_room_i);
  assign tp_fence_miss = !tp_hit_s4_i && tp_fenced_set;
  assign tp_in_mask = |(tp_hit_oh_s4_i & tp_op_s4_i[OPF_MASK_LSB+:MASK_W]);

  apl_home_xfn #(
      .AMO_EN(AMO_EN)
  ) u_xfn (
      .xf_op_i        (tp_req_op),
      .xf_hart_i      (tp_op_s4_i[OPF_HART_LSB+:HART_W]),
      .xf_hit_i       (tp_hit_s4_i),
      .xf_state_i     (tp_hit_state_s4_i),
      .xf_sharers_i   (tp_hit_sharers_s4_i),
      .xf_look_hit_i  (tp_look_hit_s4_i),
      .xf_fence_miss_i(tp_fence_miss),
      .xf_in_mask_i   (tp_in_mask),
      .xf_nstate_o    (tp_xf_nstate),
      .xf_nsharers_o  (tp_xf_nsharers),
      .xf_update_o    (tp_xf_update),
      .xf_promote_o   (tp_xf_promote),
      .xf_alloc_o     (tp_xf_alloc),
      .xf_snp_valid_o (tp_xf_snp_valid),
      .xf_snp_op_o    (tp_xf_snp_op),
      .xf_snp_harts_o (tp_xf_snp_harts),
      .xf_src_o       (tp_xf_src),
      .xf_pull_o      (tp_xf_pull),
      .xf_resp_o      (tp_xf_resp),
      .xf_grant_o     (tp_xf_grant),
      .xf_ack_o       (tp_xf_ack),
      .xf_wb_o        (tp_xf_wb),
      .xf_flush_wait_o(tp_xf_flush_wait),
      .xf_err_o       (tp_xf_err),
      .xf_deposit_o   (tp_xf_deposit),
      .xf_stash_o     (tp_xf_stash),
      .xf_relocate_o  (tp_xf_relocate),
      .xf_complete_o  (tp_xf_complete)
  );

  // A dirty or owned victim needs a writeback buffer entry
  assign tp_vic_dirty = !tp_vic_invalid_s4_i && ((tp_vic_state_s4_i == HST_M) ||
      (tp_vic_state_s4_i == HST_O) || (tp_vic_state_s4_i == HST_E));
  assign tp_need_wbb = tp_xf_wb || (tp_xf_alloc && tp_vic_dirty);

  // Choose how the tracker starts
  always @* begin
    if (tp_is_upd) begin
      tp_mode = STM_UPDATED;
    end else if (tp_cam_hit_s4_i) begin
      tp_mode = STM_WAIT_LINE;
    end else if (tp_xf_alloc && !tp_vic_found_s4_i) begin
      tp_mode = STM_WAIT_SET;
    end else if (tp_need_wbb && !mem_wbb_free_i) begin
      tp_mode = STM_WAIT_WBB;
    end else if (tp_xf_complete) begin
      tp_mode = STM_DONE;
    end else begin
      tp_mode = STM_ACTIVE;
    end
  end

  assign tp_final = tp_valid_s4_i && tp_is_req && ((tp_mode == STM_ACTIVE) || (tp_mode == STM_DONE));
  assign tp_commit_alloc = tp_final && tp_xf_alloc;
  assign tp_vic_valid = tp_commit_alloc && !tp_vic_invalid_s4_i;
  assign tp_claim = tp_final && tp_need_wbb;
  assign tp_hit_write = tp_final && tp_hit_s4_i && (tp_xf_update || tp_xf_promote);
  assign tp_relocate = tp_commit_alloc && tp_xf_relocate;

  // A stashed line takes the target's partition and the lowest RRPV
  assign tp_apart = tp_op_s4_i[OPF_APART_LSB+:PART_W];
  assign tp_repart = tp_hit_write && tp_xf_stash && (tp_hit_apart_s4_i != tp_apart);
  assign tp_insert_rrpv = tp_xf_stash ? {RRPV_W{1'b0}} : RRPV_INSERT[RRPV_W-1:0];

  // Rebuild the victim line from its tag, the set and the slice
  assign tp_vic_upper = {tp_vic_tag_s4_i, tp_set};

  always @* begin
    tp_vic_fold = SLICE_BITS[SLICE_W-1:0];
    for (position = 0; position < UPPER_W; position = position + 1) begin
      tp_vic_fold[position%SLICE_W] = tp_vic_fold[position%SLICE_W] ^ tp_vic_upper[position];
    end
  end

  assign tp_vic_line = {tp_vic_upper, tp_vic_fold};

  // Compose the new row
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_way
      wire [WAY_DATA_W-1:0] old_entry;
      reg  [WAY_DATA_W-1:0] new_entry;

      assign old_entry = tp_row_s4_i[way*WAY_DATA_W+:WAY_DATA_W];

      always @* begin
        new_entry = old_entry;
        if (tp_commit_alloc && tp_cand_s4_i[way]) begin
          new_entry[WYF_RRPV_LSB+:RRPV_W] = old_entry[WYF_RRPV_LSB+:RRPV_W] + tp_age_s4_i;
        end
        if (tp_hit_write && tp_hit_oh_s4_i[way] && tp_xf_update) begin
          new_entry[WYF_STATE_LSB+:HST_W] = tp_xf_nstate;
          new_entry[WYF_SHARERS_LSB+:NUM_HARTS] = tp_xf_nsharers;
        end
        if (tp_hit_write && tp_hit_oh_s4_i[way] && tp_xf_promote) begin
          new_entry[WYF_RRPV_LSB+:RRPV_W] = {RRPV_W{1'b0}};
        end
        if (tp_hit_write && tp_hit_oh_s4_i[way] && tp_xf_stash) begin
          new_entry[WYF_APART_LSB+:PART_W] = tp_apart;
        end
        if (tp_commit_alloc && tp_vic_oh_s4_i[way]) begin
          new_entry[WYF_STATE_LSB+:HST_W] = tp_xf_nstate;
          new_entry[WYF_TAG_LSB+:TAG_W] = tp_tag;
          new_entry[WYF_SHARERS_LSB+:NUM_HARTS] = tp_xf_nsharers;
          new_entry[WYF_RRPV_LSB+:RRPV_W] = tp_insert_rrpv;
          new_entry[WYF_APART_LSB+:PART_W] = tp_apart;
        end
        if (tp_relocate && tp_hit_oh_s4_i[way]) begin
          new_entry[WYF_STATE_LSB+:HST_W] = HST_I;
          new_entry[WYF_SHARERS_LSB+:NUM_HARTS] = {NUM_HARTS{1'b0}};
        end
        if (tp_is_upd && tp_upd_oh[way] && !tp_upd_blocked) begin
          new_entry[WYF_STATE_LSB+:HST_W] = tp_upd_state;
          new_entry[WYF_SHARERS_LSB+:NUM_HARTS] = tp_upd_sharers;
        end
        // A way with a double error is left invalid, fenced or not
        if ((tp_checked && tp_double_s4_i[way]) || tp_is_init) begin
          new_entry = {WAY_DATA_W{1'b0}};
        end
      end

      assign tp_new_store[way*WAY_STORE_W+:WAY_DATA_W] = new_entry;

      if (ECC_EN != 0) begin : g_check
        apl_secded_enc #(
            .WIDTH  (WAY_DATA_W),
            .CHECK_W(WAY_CHECK_W)
        ) u_enc (
            .data_i (new_entry),
            .check_o(tp_new_store[way*WAY_STORE_W+WAY_DATA_W+:WAY_CHECK_W])
        );
      end
    end
  endgenerate

  // Write the row when anything in it changed
  assign tp_push_o = tp_valid_s4_i && (tp_is_init || tp_is_upd || tp_hit_write || tp_commit_alloc ||
      (tp_checked && (tp_fix_s4_i || (|tp_double_s4_i))));
  assign tp_push_set_o = tp_set;
  assign tp_push_row_o = tp_new_store;
  assign tp_init_ack_o = tp_valid_s4_i && tp_is_init;

  // Fence the first damaged way
  assign tp_fence_insert_o = tp_valid_s4_i && tp_checked && tp_err_s4_i && tp_err_double_s4_i &&
      tp_fence_room_i && !tp_fenced_s4_i[tp_err_way_s4_i];
  assign tp_fence_insert_way_o = tp_err_way_s4_i;

  // Offer the other damaged ways, which the table takes while it has room
  assign tp_fence_more_o = tp_more_valid_s4_i & {MORE_SLOTS{tp_valid_s4_i && tp_checked}};
  assign tp_fence_more_way_o = tp_more_way_s4_i;

  // Claim the writeback buffer entry
  assign tp_wbb_claim_o = tp_claim;
  assign tp_wbb_claim_line_o = tp_xf_alloc ? tp_vic_line : tp_op_s4_i[OPF_LINE_LSB+:LINE_W];

  // Way named in the start
  always @* begin
    if (tp_is_upd) begin
      tp_start_way = tp_upd_way;
    end else if (tp_xf_alloc) begin
      tp_start_way = tp_vic_way_s4_i;
    end else if (tp_hit_s4_i) begin
      tp_start_way = tp_hit_way_s4_i;
    end else begin
      tp_start_way = {WAY_W{1'b0}};
    end
  end

  // Tracker start record
  assign tp_start_valid_o = tp_start_s4_i;

  always @* begin
    tp_start_o = {START_W{1'b0}};
    tp_start_o[STF_TRK_LSB+:TRK_W] = tp_op_s4_i[OPF_TRK_LSB+:TRK_W];
    tp_start_o[STF_MODE_LSB+:STM_W] = tp_mode;
    tp_start_o[STF_HOLDER_LSB+:TRK_W] = (tp_mode == STM_WAIT_LINE) ? tp_cam_tail_s4_i : {TRK_W{1'b0}};
    tp_start_o[STF_OP_LSB+:REQ_OP_W] = tp_req_op;
    tp_start_o[STF_HART_LSB+:HART_W] = tp_op_s4_i[OPF_HART_LSB+:HART_W];
    tp_start_o[STF_TXN_LSB+:TXN_W] = tp_op_s4_i[OPF_TXN_LSB+:TXN_W];
    tp_start_o[STF_LINE_LSB+:LINE_W] = tp_op_s4_i[OPF_LINE_LSB+:LINE_W];
    tp_start_o[STF_GRANTED_LSB] = tp_op_s4_i[OPF_GRANTED_LSB];
    tp_start_o[STF_TARGET_LSB+:HART_W] = tp_op_s4_i[OPF_TARGET_LSB+:HART_W];
    tp_start_o[STF_PART_LSB+:PART_W] = tp_op_s4_i[OPF_PART_LSB+:PART_W];
    tp_start_o[STF_APART_LSB+:PART_W] = tp_op_s4_i[OPF_APART_LSB+:PART_W];
    tp_start_o[STF_MASK_LSB+:MASK_W] = tp_op_s4_i[OPF_MASK_LSB+:MASK_W];
    tp_start_o[STF_WAY_LSB+:WAY_W] = tp_start_way;
    if (tp_is_upd) begin
      tp_start_o[STF_OSTATE_LSB+:HST_W] = tp_upd_old_state;
      tp_start_o[STF_OSHARERS_LSB+:NUM_HARTS] = tp_upd_old_sharers;
      tp_start_o[STF_NSTATE_LSB+:HST_W] = tp_upd_state;
      tp_start_o[STF_NSHARERS_LSB+:NUM_HARTS] = tp_upd_sharers;
    end else begin
      tp_start_o[STF_HIT_LSB] = tp_hit_s4_i;
      tp_start_o[STF_ALLOC_LSB] = tp_xf_alloc;
      tp_start_o[STF_OSTATE_LSB+:HST_W] = tp_hit_state_s4_i;
      tp_start_o[STF_OSHARERS_LSB+:NUM_HARTS] = tp_hit_sharers_s4_i;
      tp_start_o[STF_NSTATE_LSB+:HST_W] = tp_xf_nstate;
      tp_start_o[STF_NSHARERS_LSB+:NUM_HARTS] = tp_xf_nsharers;
      tp_start_o[STF_SNP_VALID_LSB] = tp_xf_snp_valid;
      tp_start_o[STF_SNP_OP_LSB+:SNP_OP_W] = tp_xf_snp_op;
      tp_start_o[STF_SNP_HARTS_LSB+:NUM_HARTS] = tp_xf_snp_harts;
      tp_start_o[STF_SRC_LSB+:SRC_W] = tp_xf_src;
      tp_start_o[STF_PULL_LSB] = tp_xf_pull;
      tp_start_o[STF_RESP_LSB+:RK_W] = tp_xf_resp;
      tp_start_o[STF_GRANT_LSB+:GRANT_W] = tp_xf_grant;
      tp_start_o[STF_ACK_LSB] = tp_xf_ack;
      tp_start_o[STF_WB_LSB] = tp_xf_wb;
      tp_start_o[STF_FLUSH_WAIT_LSB] = tp_xf_flush_wait;
      tp_start_o[STF_ERR_LSB] = tp_xf_err;
      tp_start_o[STF_DEPOSIT_LSB] = tp_xf_deposit;
      tp_start_o[STF_VIC_VALID_LSB] = tp_vic_valid;
      tp_start_o[STF_VIC_LINE_LSB+:LINE_W] = tp_vic_valid ? tp_vic_line : {LINE_W{1'b0}};
      tp_start_o[STF_VIC_STATE_LSB+:HST_W] = tp_vic_valid ? tp_vic_state_s4_i : HST_I;
      tp_start_o[STF_VIC_SHARERS_LSB+:NUM_HARTS] = tp_vic_valid ? tp_vic_sharers_s4_i : {NUM_HARTS{1'b0}};
      tp_start_o[STF_WBB_VALID_LSB] = tp_claim;
      tp_start_o[STF_WBB_LSB+:WBB_W] = tp_claim ? mem_wbb_free_id_i : {WBB_W{1'b0}};
    end
  end

  // Hits and misses of reads and atomics, lines filled and dropped
  assign tp_evt_valid_o = tp_final && (tp_read || tp_atomic);
  assign tp_evt_hit_o = tp_hit_s4_i;
  assign tp_evt_part_o = tp_op_s4_i[OPF_PART_LSB+:PART_W];
  assign tp_evt_fill_o = tp_commit_alloc || tp_repart;
  assign tp_evt_fill_part_o = tp_apart;

  // A stash hit that changes the partition drops the old one
  assign tp_evt_drop_o = tp_vic_valid ||
      (tp_hit_write && tp_xf_update && (tp_xf_nstate == HST_I)) ||
      (tp_valid_s4_i && tp_is_upd && (tp_upd_state == HST_I) &&
      (tp_upd_old_state != HST_I)) || tp_repart;
  assign tp_evt_drop_part_o = tp_vic_valid ? tp_vic_apart_s4_i :
      (tp_is_upd ? tp_upd_old_apart : tp_hit_apart_s4_i);

  // A relocation can also evict, so its old way has a drop port of its own
  assign tp_evt_move_o = tp_relocate;
  assign tp_evt_move_part_o = tp_hit_apart_s4_i;

  // Directory error report
  assign tp_ecc_valid_o = tp_valid_s4_i && tp_checked && tp_err_s4_i;
  assign tp_ecc_double_o = tp_err_double_s4_i;
  assign tp_ecc_set_o = tp_set;
  assign tp_ecc_way_o = tp_err_way_s4_i;
  assign tp_ecc_unfenced_o = tp_err_double_s4_i && !tp_fence_room_i && !tp_fenced_s4_i[tp_err_way_s4_i];
  assign tp_ecc_more_o = tp_err_more_s4_i;

endmodule
