// Tracker reservation, quotas and credit grants

module apl_trk_alloc #(
    parameter integer QUOTA_EN = 1
) (
    clk,
    rst_n,
    cfg_quota_i,
    trk_free_o,
    trk_free_any_o,
    trk_free_spare_o,
    trk_free_id_o,
    evt_free_o,
    evt_free_id_o,
    trk_part_full_o,
    trk_hart_owed_o,
    ig_take_i,
    ig_take_granted_i,
    ig_take_part_i,
    ig_take_hart_i,
    ig_evt_take_i,
    ig_refuse_i,
    ig_refuse_hart_i,
    ig_refuse_part_i,
    trk_rel_valid_i,
    trk_rel_id_i,
    trk_rel_part_i,
    trk_drel_valid_i,
    trk_drel_id_i,
    trk_drel_part_i,
    trk_part_o,
    trk_taken_o,
    trk_cg_valid_o,
    trk_cg_ready_i,
    trk_cg_hart_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  // A hart may have every one of its transaction IDs refused
  localparam integer OWED_W = TXN_W + 1;
  localparam integer NUM_TRK_W = TRK_W + 1;
  localparam integer CG_DEPTH = 2;
  localparam integer CG_COUNT_W = $clog2(CG_DEPTH + 1);
  localparam [NUM_TRK_W-1:0] ALL_TRK = NUM_TRK[NUM_TRK_W-1:0];
  localparam [NUM_TRK_W-1:0] RSV_LIMIT = MAX_GRANT_RSV[NUM_TRK_W-1:0];
  localparam [NUM_TRK_W-1:0] ONE_TRK = {{(NUM_TRK_W - 1) {1'b0}}, 1'b1};
  localparam [NUM_TRK_W-1:0] TWO_TRK = {{(NUM_TRK_W - 2) {1'b0}}, 2'd2};
  localparam [OWED_W-1:0] ONE_OWED = {{(OWED_W - 1) {1'b0}}, 1'b1};
  localparam integer LAST_HART_ID = NUM_HARTS - 1;
  localparam [HART_W-1:0] LAST_HART = LAST_HART_ID[HART_W-1:0];
  localparam [TRK_W-1:0] FIRST_EVT = NUM_TRK[TRK_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire [NUM_PARTS*TRK_W-1:0] cfg_quota_i;

  // Reservation, to apl_ingress
  output wire trk_free_o;
  output wire trk_free_any_o;
  output wire trk_free_spare_o;
  output wire [TRK_W-1:0] trk_free_id_o;
  output wire evt_free_o;
  output wire [TRK_W-1:0] evt_free_id_o;
  output wire [NUM_PARTS-1:0] trk_part_full_o;
  output wire [NUM_HARTS-1:0] trk_hart_owed_o;
  input wire ig_take_i;
  input wire ig_take_granted_i;
  input wire [PART_W-1:0] ig_take_part_i;
  input wire [HART_W-1:0] ig_take_hart_i;
  input wire ig_evt_take_i;
  input wire ig_refuse_i;
  input wire [HART_W-1:0] ig_refuse_hart_i;
  input wire [PART_W-1:0] ig_refuse_part_i;

  // Trackers returned with their partitions, partition of every tracker, and tracker taken
  input wire trk_rel_valid_i;
  input wire [TRK_W-1:0] trk_rel_id_i;
  input wire [PART_W-1:0] trk_rel_part_i;
  input wire trk_drel_valid_i;
  input wire [TRK_W-1:0] trk_drel_id_i;
  input wire [PART_W-1:0] trk_drel_part_i;
  output wire [NUM_TRK*PART_W-1:0] trk_part_o;
  output wire [NUM_TRK_ALL-1:0] trk_taken_o;

  // Credit grants to send
  output wire trk_cg_valid_o;
  input wire trk_cg_ready_i;
  output wire [HART_W-1:0] trk_cg_hart_o;

  // Free list and the tracker offered to apl_ingress
  reg [NUM_TRK-1:0] al_free_q;
  reg al_cur_valid_q;
  reg [TRK_W-1:0] al_cur_id_q;
  reg [NUM_TRK*PART_W-1:0] al_trk_part_q;

  // Free trackers not reserved for grants, and grant reservations
  reg [NUM_TRK_W-1:0] al_unrsv_q;
  reg [NUM_TRK_W-1:0] al_rsv_q;

  // Eviction trackers and the one offered
  reg [NUM_EVT-1:0] al_evt_free_q;
  reg al_evt_cur_valid_q;
  reg [EVT_W-1:0] al_evt_cur_q;
  wire al_evt_load;
  wire al_evt_pick_valid;
  wire [EVT_W-1:0] al_evt_pick;
  wire [NUM_EVT-1:0] al_evt_pick_oh;
  wire [NUM_EVT-1:0] al_evt_rel_oh;
  wire [NUM_TRK_ALL-1:0] al_rel_all_oh;
  wire [NUM_TRK_ALL-1:0] al_drel_all_oh;

  // Releases of request trackers
  wire al_rel_req;
  wire al_drel_req;

  // Partitions below quota after this cycle
  reg [NUM_PARTS-1:0] al_below_q;
  wire [NUM_PARTS-1:0] al_below_d;

  // Partition counts, their decrements for the checker, owed and ungranted refusals per hart
  reg [NUM_PARTS*TRK_W-1:0] al_count_q;
  wire [NUM_PARTS*TRK_W-1:0] al_count_dec;
  reg [NUM_HARTS*OWED_W-1:0] al_owed_q;
  reg [NUM_HARTS*OWED_W-1:0] al_wait_q;
  reg [NUM_HARTS*PART_W-1:0] al_hart_part_q;

  // Grant candidates and round-robin pointers
  reg [NUM_PARTS-1:0] al_cand_valid_q;
  reg [NUM_PARTS*HART_W-1:0] al_cand_hart_q;
  reg [NUM_PARTS*HART_W-1:0] al_last_hart_q;
  reg [NUM_PARTS-1:0] al_above_q;
  reg al_block_q;

  wire al_load;
  wire [NUM_TRK_W-1:0] al_unrsv_base;
  wire [NUM_TRK_W-1:0] al_unrsv_down;
  wire al_rel_direct;
  wire al_pick_valid;
  wire [TRK_W-1:0] al_pick_id;
  wire [NUM_TRK-1:0] al_pick_oh;
  wire [NUM_TRK-1:0] al_rel_oh;
  wire [NUM_TRK-1:0] al_drel_oh;
  wire al_take_new;
  wire al_take_granted;
  wire [PART_W-1:0] al_granted_part;

  wire [NUM_HARTS-1:0] al_waiting;
  wire [NUM_PARTS-1:0] al_cand_valid_d;
  wire [NUM_PARTS*HART_W-1:0] al_cand_hart_d;
  wire [NUM_PARTS-1:0] al_part_ok;
  wire [NUM_PARTS-1:0] al_above_d;
  wire [NUM_PARTS-1:0] al_first_masked;
  wire al_first_masked_valid;
  wire [PART_W-1:0] al_first_masked_index;
  wire al_first_valid;
  wire [PART_W-1:0] al_first_any_index;
  wire [PART_W-1:0] al_first_part;
  wire [HART_W-1:0] al_first_hart;
  wire [NUM_PARTS-1:0] al_first_low_masked;
  wire [NUM_PARTS-1:0] al_first_low_any;
  wire [NUM_PARTS-1:0] al_first_oh;
  wire [NUM_HARTS-1:0] al_first_match;
  wire [NUM_PARTS*NUM_PARTS-1:0] al_rest_oh;
  wire [NUM_PARTS-1:0] al_second_oh;
  wire [NUM_PARTS-1:0] al_rest_valid;
  wire [NUM_PARTS*PART_W-1:0] al_rest_part;
  wire [NUM_PARTS*HART_W-1:0] al_rest_hart;
  wire al_second_valid;
  wire [PART_W-1:0] al_second_part;
  wire [HART_W-1:0] al_second_hart;
  wire [NUM_HARTS-1:0] al_second_match;
  wire al_cg_second;
  wire al_cg_valid;
  wire [PART_W-1:0] al_cg_part;
  wire [HART_W-1:0] al_cg_hart;
  wire [NUM_PARTS-1:0] al_cg_oh;
  wire al_slot_ok;
  wire al_grant_room;
  wire al_take_room;
  wire [NUM_HARTS-1:0] al_first_grant;
  wire [NUM_HARTS-1:0] al_second_grant;
  wire al_cg_space;
  wire al_cg_fire;

  // Only the grant queue's ready is used
  wire [CG_COUNT_W-1:0] al_cg_count;

  function automatic [HART_W-1:0] picked_hart;
    input [NUM_PARTS-1:0] pick;
    input [NUM_PARTS*HART_W-1:0] harts;
    integer index;
    begin
      picked_hart = {HART_W{1'b0}};
      for (index = 0; index < NUM_PARTS; index = index + 1) begin
        picked_hart = picked_hart | (harts[index*HART_W+:HART_W] & {HART_W{pick[index]}});
      end
    end
  endfunction

  genvar trk;
  genvar bit_index;
  genvar hart;
  genvar part;
  genvar other;

  // Offer the lowest free tracker, and replace it the cycle after a take
  apl_prio_enc #(
      .WIDTH(NUM_TRK)
  ) u_free_enc (
      .in_i   (al_free_q),
      .valid_o(al_pick_valid),
      .index_o(al_pick_id)
  );

  // Split the releases by class
  assign al_rel_all_oh = {{(NUM_TRK_ALL - 1) {1'b0}}, trk_rel_valid_i} << trk_rel_id_i;
  assign al_drel_all_oh = {{(NUM_TRK_ALL - 1) {1'b0}}, trk_drel_valid_i} << trk_drel_id_i;
  assign al_rel_req = trk_rel_valid_i && (trk_rel_id_i < FIRST_EVT);
  assign al_drel_req = trk_drel_valid_i && (trk_drel_id_i < FIRST_EVT);

  assign al_load = ig_take_i || !al_cur_valid_q;
  assign al_pick_oh = (al_load && al_pick_valid) ? ({{(NUM_TRK - 1) {1'b0}}, 1'b1} << al_pick_id) :
      {NUM_TRK{1'b0}};
  assign al_rel_oh = al_rel_all_oh[NUM_TRK-1:0] & {NUM_TRK{!al_rel_direct}};
  assign al_drel_oh = al_drel_all_oh[NUM_TRK-1:0];

  // Offer a returning tracker at once when none is free, rather than after the free list
  assign al_rel_direct = al_load && !al_pick_valid && al_rel_req;
  assign trk_taken_o = ({{(NUM_TRK_ALL - 1) {1'b0}}, ig_take_i} << al_cur_id_q) |
      ({{(NUM_TRK_ALL - 1) {1'b0}}, ig_evt_take_i} << (FIRST_EVT + {{(TRK_W - EVT_W) {1'b0}}, al_evt_cur_q}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_free_q <= {NUM_TRK{1'b1}};
      al_cur_valid_q <= 1'b0;
      al_cur_id_q <= {TRK_W{1'b0}};
    end else begin
      al_free_q <= (al_free_q & ~al_pick_oh) | al_rel_oh | al_drel_oh;
      if (al_load) begin
        al_cur_valid_q <= al_pick_valid || al_rel_direct;
        al_cur_id_q <= al_pick_valid ? al_pick_id : trk_rel_id_i;
      end
    end
  end

  assign trk_free_o = al_cur_valid_q && (al_unrsv_q != {NUM_TRK_W{1'b0}});
  assign trk_free_any_o = al_cur_valid_q;
  assign trk_free_spare_o = al_cur_valid_q && (al_unrsv_q >= TWO_TRK);
  assign trk_free_id_o = al_cur_id_q;

  // Offer the lowest free eviction tracker, and replace it the cycle after a take
  apl_prio_enc #(
      .WIDTH(NUM_EVT)
  ) u_evt_enc (
      .in_i   (al_evt_free_q),
      .valid_o(al_evt_pick_valid),
      .index_o(al_evt_pick)
  );

  assign al_evt_load = ig_evt_take_i || !al_evt_cur_valid_q;
  assign al_evt_pick_oh = (al_evt_load && al_evt_pick_valid) ?
      ({{(NUM_EVT - 1) {1'b0}}, 1'b1} << al_evt_pick) : {NUM_EVT{1'b0}};
  assign al_evt_rel_oh = al_rel_all_oh[NUM_TRK+:NUM_EVT] | al_drel_all_oh[NUM_TRK+:NUM_EVT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_evt_free_q <= {NUM_EVT{1'b1}};
      al_evt_cur_valid_q <= 1'b0;
      al_evt_cur_q <= {EVT_W{1'b0}};
    end else begin
      al_evt_free_q <= (al_evt_free_q & ~al_evt_pick_oh) | al_evt_rel_oh;
      if (al_evt_load) begin
        al_evt_cur_valid_q <= al_evt_pick_valid;
        al_evt_cur_q <= al_evt_pick;
      end
    end
  end

  assign evt_free_o = al_evt_cur_valid_q;
  assign evt_free_id_o = FIRST_EVT + {{(TRK_W - EVT_W) {1'b0}}, al_evt_cur_q};

  // Record the partition that each taken tracker counts against
  generate
    for (trk = 0; trk < NUM_TRK; trk = trk + 1) begin : g_trk_part
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          al_trk_part_q[trk*PART_W+:PART_W] <= {PART_W{1'b0}};
        end else if (trk_taken_o[trk]) begin
          al_trk_part_q[trk*PART_W+:PART_W] <= ig_take_part_i;
        end
      end
    end
  endgenerate

  assign trk_part_o = al_trk_part_q;

  // Count free trackers against grant reservations
  assign al_take_new = ig_take_i && !ig_take_granted_i;
  assign al_take_granted = ig_take_i && ig_take_granted_i;

  // The grant comes last, so it only flips the bits that a step down would flip
  assign al_unrsv_base = al_unrsv_q + {{(NUM_TRK_W - 1) {1'b0}}, al_rel_req} +
      {{(NUM_TRK_W - 1) {1'b0}}, al_drel_req} - {{(NUM_TRK_W - 1) {1'b0}}, al_take_new};

  generate
    for (bit_index = 0; bit_index < NUM_TRK_W; bit_index = bit_index + 1) begin : g_unrsv_step
      if (bit_index == 0) begin : g_low
        assign al_unrsv_down[bit_index] = 1'b1;
      end else begin : g_high
        assign al_unrsv_down[bit_index] = al_unrsv_down[bit_index-1] && !al_unrsv_base[bit_index-1];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_unrsv_q <= ALL_TRK;
      al_rsv_q   <= {NUM_TRK_W{1'b0}};
    end else begin
      al_unrsv_q <= al_unrsv_base ^ (al_unrsv_down & {NUM_TRK_W{al_cg_fire}});
      if (al_cg_fire && !al_take_granted) begin
        al_rsv_q <= al_rsv_q + ONE_TRK;
      end else if (!al_cg_fire && al_take_granted && (al_rsv_q != {NUM_TRK_W{1'b0}})) begin
        al_rsv_q <= al_rsv_q - ONE_TRK;
      end
    end
  end

  // Keep the partition counts. A granted resend moves its reservation from the partition that
  // was granted to the partition of the take, which is the same one unless software broke the
  // rule on partition changes.
  assign al_granted_part = al_hart_part_q[ig_take_hart_i*PART_W+:PART_W];

  generate
    for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_part
      localparam [PART_W-1:0] PART_ID = part;
      wire [TRK_W-1:0] count;
      wire [TRK_W-1:0] quota;
      wire count_cg;
      wire count_down;
      wire count_done;
      wire count_moved;
      wire count_take_up;
      wire count_take_moved;
      wire [TRK_W-1:0] count_minus;
      wire [TRK_W-1:0] count_base;
      wire [TRK_W-1:0] count_up_bits;
      wire [TRK_W-1:0] count_kept;
      wire [TRK_W-1:0] count_taken;

      assign count = al_count_q[part*TRK_W+:TRK_W];
      assign quota = cfg_quota_i[part*TRK_W+:TRK_W];
      assign count_take_up = (ig_take_part_i == PART_ID);
      assign count_take_moved = ig_take_granted_i && (al_granted_part == PART_ID);
      assign count_cg = al_cg_fire && al_cg_oh[part];
      assign count_down = al_rel_req && (trk_rel_part_i == PART_ID);
      assign count_done = al_drel_req && (trk_drel_part_i == PART_ID);
      assign count_moved = ig_take_i && count_take_moved;
      assign count_minus = {{(TRK_W - 1) {1'b0}}, count_down} + {{(TRK_W - 1) {1'b0}}, count_done} +
          {{(TRK_W - 1) {1'b0}}, count_moved};
      assign al_count_dec[part*TRK_W+:TRK_W] = count_minus;

      // Work out the count with and without a take, so the late take only selects
      assign count_kept = count - {{(TRK_W - 1) {1'b0}}, count_down} - {{(TRK_W - 1) {1'b0}}, count_done};
      assign count_taken = count_kept + {{(TRK_W - 1) {1'b0}}, count_take_up} -
          {{(TRK_W - 1) {1'b0}}, count_take_moved};
      assign count_base = ig_take_i ? count_taken : count_kept;

      // Add the grant last, as the bits that a step up would flip
      for (bit_index = 0; bit_index < TRK_W; bit_index = bit_index + 1) begin : g_step
        if (bit_index == 0) begin : g_low
          assign count_up_bits[bit_index] = 1'b1;
        end else begin : g_high
          assign count_up_bits[bit_index] = count_up_bits[bit_index-1] && count_base[bit_index-1];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          al_count_q[part*TRK_W+:TRK_W] <= {TRK_W{1'b0}};
        end else begin
          al_count_q[part*TRK_W+:TRK_W] <= count_base ^ (count_up_bits & {TRK_W{count_cg}});
        end
      end

      // Report quota, and allow a grant only below it
      // The grant compares this cycle's count with last cycle's quota, both worked out a cycle
      // ahead. The count is taken before any grant, because a grant blocks the following cycle.
      if (QUOTA_EN != 0) begin : g_quota
        assign trk_part_full_o[part] = (count >= quota);
        assign al_below_d[part] = ig_take_i ? (count_taken < quota) : (count_kept < quota);
        assign al_part_ok[part] = al_cand_valid_q[part] && al_below_q[part];
      end else begin : g_no_quota
        // Without quotas, the quota inputs go unread
        wire quota_unused;
        assign quota_unused = ^{quota, al_cand_valid_q[part], al_below_q[part]};
        assign trk_part_full_o[part] = 1'b0;
        assign al_below_d[part] = 1'b0;
        assign al_part_ok[part] = 1'b0;
      end
    end
  endgenerate

  // Count owed and ungranted refusals per hart
  generate
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_hart
      localparam [HART_W-1:0] HART_ID = hart;
      wire [OWED_W-1:0] owed;
      wire [OWED_W-1:0] wait_count;
      wire refused;
      wire resent;
      wire granted;
      wire [OWED_W-1:0] wait_up_bits;
      wire [OWED_W-1:0] wait_down_bits;
      wire [OWED_W-1:0] wait_granted;
      wire [OWED_W-1:0] wait_kept;

      assign owed = al_owed_q[hart*OWED_W+:OWED_W];
      assign wait_count = al_wait_q[hart*OWED_W+:OWED_W];
      assign refused = ig_refuse_i && (ig_refuse_hart_i == HART_ID);
      assign resent = al_take_granted && (ig_take_hart_i == HART_ID) && (owed != {OWED_W{1'b0}});
      assign granted = (al_cg_second ? al_second_grant[hart] : al_first_grant[hart]) && al_take_room;

      // Step the wait count by flipping bits, so the late grant meets no carry chain
      for (bit_index = 0; bit_index < OWED_W; bit_index = bit_index + 1) begin : g_step
        if (bit_index == 0) begin : g_low
          assign wait_up_bits[bit_index]   = 1'b1;
          assign wait_down_bits[bit_index] = 1'b1;
        end else begin : g_high
          assign wait_up_bits[bit_index] = wait_up_bits[bit_index-1] && wait_count[bit_index-1];
          assign wait_down_bits[bit_index] = wait_down_bits[bit_index-1] &&
              !wait_count[bit_index-1];
        end
      end

      // Work out the count with and without a grant, and let the grant select last
      assign wait_granted = refused ? wait_count : (wait_count ^ wait_down_bits);
      assign wait_kept = refused ? (wait_count ^ wait_up_bits) : wait_count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          al_owed_q[hart*OWED_W+:OWED_W] <= {OWED_W{1'b0}};
          al_wait_q[hart*OWED_W+:OWED_W] <= {OWED_W{1'b0}};
          al_hart_part_q[hart*PART_W+:PART_W] <= {PART_W{1'b0}};
        end else begin
          if (refused && !resent) begin
            al_owed_q[hart*OWED_W+:OWED_W] <= owed + ONE_OWED;
          end else if (resent && !refused) begin
            al_owed_q[hart*OWED_W+:OWED_W] <= owed - ONE_OWED;
          end
          al_wait_q[hart*OWED_W+:OWED_W] <= granted ? wait_granted : wait_kept;
          if (refused) begin
            al_hart_part_q[hart*PART_W+:PART_W] <= ig_refuse_part_i;
          end
        end
      end

      assign trk_hart_owed_o[hart] = (owed != {OWED_W{1'b0}});
      assign al_waiting[hart] = (wait_count != {OWED_W{1'b0}});
    end
  endgenerate

  // Pick a waiting hart in every partition, round-robin after the last one granted
  generate
    for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_cand
      localparam [PART_W-1:0] PART_ID = part;
      wire [NUM_HARTS-1:0] cand_req;
      wire [NUM_HARTS-1:0] cand_above;
      wire [HART_W-1:0] last_hart;
      wire masked_valid;
      wire [HART_W-1:0] masked_index;
      wire any_valid;
      wire [HART_W-1:0] any_index;

      assign last_hart = al_last_hart_q[part*HART_W+:HART_W];

      for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_req
        localparam [HART_W-1:0] HART_ID = hart;
        assign cand_req[hart] = al_waiting[hart] &&
            (al_hart_part_q[hart*PART_W+:PART_W] == PART_ID);
        if (hart == 0) begin : g_first
          assign cand_above[hart] = 1'b0;
        end else begin : g_rest
          assign cand_above[hart] = (HART_ID > last_hart);
        end
      end

      apl_prio_enc #(
          .WIDTH(NUM_HARTS)
      ) u_masked_enc (
          .in_i   (cand_req & cand_above),
          .valid_o(masked_valid),
          .index_o(masked_index)
      );

      apl_prio_enc #(
          .WIDTH(NUM_HARTS)
      ) u_any_enc (
          .in_i   (cand_req),
          .valid_o(any_valid),
          .index_o(any_index)
      );

      assign al_cand_valid_d[part] = any_valid;
      assign al_cand_hart_d[part*HART_W+:HART_W] = masked_valid ? masked_index : any_index;
    end
  endgenerate

  // Candidates and quota room are one cycle old, so a grant blocks the next cycle's decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_cand_valid_q <= {NUM_PARTS{1'b0}};
      al_cand_hart_q <= {NUM_PARTS * HART_W{1'b0}};
      al_below_q <= {NUM_PARTS{1'b0}};
      al_block_q <= 1'b0;
    end else begin
      al_cand_valid_q <= al_cand_valid_d;
      al_cand_hart_q <= al_cand_hart_d;
      al_below_q <= al_below_d;
      al_block_q <= al_cg_fire;
    end
  end

  // Mark the partitions after the one granted, as a mask kept in a register
  // The mask is all clear after reset, so partition 0 comes first.
  generate
    for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_part_above
      if (part == 0) begin : g_first
        assign al_above_d[part] = 1'b0;
      end else begin : g_rest
        assign al_above_d[part] = |al_cg_oh[part-1:0];
      end
    end
  endgenerate

  // Pick a partition round-robin, and the next one in case this cycle's take rules it out
  // The take arrives late from decode and from the flush walk, so both picks are made from
  // registers and the take only selects between them.
  assign al_first_masked = al_part_ok & al_above_q;

  apl_low_one_hot #(
      .WIDTH(NUM_PARTS)
  ) u_first_masked_pick (
      .in_i     (al_first_masked),
      .valid_o  (al_first_masked_valid),
      .one_hot_o(al_first_low_masked),
      .index_o  (al_first_masked_index)
  );

  apl_low_one_hot #(
      .WIDTH(NUM_PARTS)
  ) u_first_any_pick (
      .in_i     (al_part_ok),
      .valid_o  (al_first_valid),
      .one_hot_o(al_first_low_any),
      .index_o  (al_first_any_index)
  );

  assign al_first_oh = al_first_masked_valid ? al_first_low_masked : al_first_low_any;
  assign al_first_part = al_first_masked_valid ? al_first_masked_index : al_first_any_index;
  assign al_first_hart = picked_hart(al_first_oh, al_cand_hart_q);

  // Pick again with each partition left out, and keep the pick without the first
  generate
    for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_without
      wire [NUM_PARTS-1:0] rest_ok;
      wire [NUM_PARTS-1:0] rest_masked;
      wire [NUM_PARTS-1:0] rest_low_masked;
      wire [NUM_PARTS-1:0] rest_low_any;
      wire rest_masked_valid;
      wire [PART_W-1:0] rest_masked_index;
      wire [PART_W-1:0] rest_any_index;

      assign rest_ok = al_part_ok & ~({{(NUM_PARTS - 1) {1'b0}}, 1'b1} << part);
      assign rest_masked = rest_ok & al_above_q;

      apl_low_one_hot #(
          .WIDTH(NUM_PARTS)
      ) u_masked_pick (
          .in_i     (rest_masked),
          .valid_o  (rest_masked_valid),
          .one_hot_o(rest_low_masked),
          .index_o  (rest_masked_index)
      );

      apl_low_one_hot #(
          .WIDTH(NUM_PARTS)
      ) u_any_pick (
          .in_i     (rest_ok),
          .valid_o  (al_rest_valid[part]),
          .one_hot_o(rest_low_any),
          .index_o  (rest_any_index)
      );

      assign al_rest_oh[part*NUM_PARTS+:NUM_PARTS] = rest_masked_valid ? rest_low_masked : rest_low_any;
      assign al_rest_part[part*PART_W+:PART_W] = rest_masked_valid ? rest_masked_index : rest_any_index;
      assign al_rest_hart[part*HART_W+:HART_W] =
          picked_hart(al_rest_oh[part*NUM_PARTS+:NUM_PARTS], al_cand_hart_q);
    end
  endgenerate

  assign al_second_valid = |(al_first_oh & al_rest_valid);
  assign al_second_part  = al_rest_part[al_first_part*PART_W+:PART_W];
  assign al_second_hart  = al_rest_hart[al_first_part*HART_W+:HART_W];

  // Select the harts by one-hot picks from the decoded candidates
  // The hart numbers only go to registers, so the grant itself waits on no encoder.
  generate
    for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_second
      wire [NUM_PARTS-1:0] rest_column;

      for (other = 0; other < NUM_PARTS; other = other + 1) begin : g_column
        assign rest_column[other] = al_rest_oh[other*NUM_PARTS+part];
      end

      assign al_second_oh[part] = |(al_first_oh & rest_column);
    end

    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_match
      localparam [HART_W-1:0] HART_ID = hart;
      wire [NUM_PARTS-1:0] cand_is;

      for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_of_part
        assign cand_is[part] = (al_cand_hart_q[part*HART_W+:HART_W] == HART_ID);
      end

      assign al_first_match[hart]  = |(al_first_oh & cand_is);
      assign al_second_match[hart] = |(al_second_oh & cand_is);
    end
  endgenerate

  // Select by this cycle's take
  assign al_cg_second = al_take_new && al_first_oh[ig_take_part_i];
  assign al_cg_valid = al_cg_second ? al_second_valid : al_first_valid;
  assign al_cg_part = al_cg_second ? al_second_part : al_first_part;
  assign al_cg_hart = al_cg_second ? al_second_hart : al_first_hart;
  assign al_cg_oh = al_cg_second ? al_second_oh : al_first_oh;

  // Grant while a tracker is left over and under the cap
  assign al_grant_room = (al_rsv_q < RSV_LIMIT) && al_cg_space && !al_block_q;
  assign al_take_room = (al_unrsv_q >= TWO_TRK) || ((al_unrsv_q == ONE_TRK) && !al_take_new);
  assign al_slot_ok = al_grant_room && al_take_room;
  assign al_cg_fire = al_cg_valid && al_slot_ok;

  // Decide each hart's grant for both picks from registers, so the take only selects
  assign al_first_grant = al_first_match & {NUM_HARTS{al_first_valid && al_grant_room}};
  assign al_second_grant = al_second_match & {NUM_HARTS{al_second_valid && al_grant_room}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_last_hart_q <= {NUM_PARTS{LAST_HART}};
      al_above_q <= {NUM_PARTS{1'b0}};
    end else if (al_cg_fire) begin
      al_last_hart_q[al_cg_part*HART_W+:HART_W] <= al_cg_hart;
      al_above_q <= al_above_d;
    end
  end

  // Queue the grants for RSP out
  apl_fifo #(
      .WIDTH(HART_W),
      .DEPTH(CG_DEPTH)
  ) u_cg_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (al_cg_fire),
      .in_ready_o (al_cg_space),
      .in_data_i  (al_cg_hart),
      .out_valid_o(trk_cg_valid_o),
      .out_ready_i(trk_cg_ready_i),
      .out_data_o (trk_cg_hart_o),
      .count_o    (al_cg_count)
  );

endmodule
