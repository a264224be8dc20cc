// Tag compare and victim choice

module apl_tagpipe_hit #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS       = 2048,
    parameter integer ECC_EN     = 1
) (
    clk,
    tp_tag_s3_i,
    tp_mask_s3_i,
    tp_row_s3_i,
    tp_single_s3_i,
    tp_double_s3_i,
    tp_syndrome_s3_i,
    tp_byp_hit_i,
    tp_byp_row_i,
    tp_fenced_s3_i,
    tp_busy_s3_i,
    tp_row_s4_o,
    tp_hit_s4_o,
    tp_hit_way_s4_o,
    tp_hit_oh_s4_o,
    tp_hit_state_s4_o,
    tp_hit_sharers_s4_o,
    tp_hit_apart_s4_o,
    tp_vic_found_s4_o,
    tp_vic_way_s4_o,
    tp_vic_oh_s4_o,
    tp_vic_invalid_s4_o,
    tp_vic_state_s4_o,
    tp_vic_tag_s4_o,
    tp_vic_sharers_s4_o,
    tp_vic_apart_s4_o,
    tp_age_s4_o,
    tp_cand_s4_o,
    tp_fenced_s4_o,
    tp_double_s4_o,
    tp_fix_s4_o,
    tp_err_s4_o,
    tp_err_double_s4_o,
    tp_err_way_s4_o,
    tp_err_syndrome_s4_o,
    tp_err_more_s4_o,
    tp_more_valid_s4_o,
    tp_more_way_s4_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);
  localparam integer TAG_W = LINE_W - SLICE_W - SET_W;

  `include "apl_dir.vh"

  localparam integer MORE_SLOTS = NUM_FENCE - 1;
  localparam integer QUAD_W = 3;
  localparam integer QUADS = NUM_WAYS / 4;
  localparam integer SUM_W = (WAY_W > QUAD_W) ? WAY_W : QUAD_W + 1;

  input wire clk;

  // Operation and row from S2
  input wire [TAG_W-1:0] tp_tag_s3_i;
  input wire [NUM_WAYS-1:0] tp_mask_s3_i;
  input wire [ROW_DATA_W-1:0] tp_row_s3_i;
  input wire [NUM_WAYS-1:0] tp_single_s3_i;
  input wire [NUM_WAYS-1:0] tp_double_s3_i;
  input wire [NUM_WAYS*ECC_CHECK_W-1:0] tp_syndrome_s3_i;

  // Newer row from the write queue
  input wire tp_byp_hit_i;
  input wire [ROW_DATA_W-1:0] tp_byp_row_i;

  // Fenced and busy ways of the set
  input wire [NUM_WAYS-1:0] tp_fenced_s3_i;
  input wire [NUM_WAYS-1:0] tp_busy_s3_i;

  // Row as found
  output reg [ROW_DATA_W-1:0] tp_row_s4_o;

  // Hit way
  output reg tp_hit_s4_o;
  output reg [WAY_W-1:0] tp_hit_way_s4_o;
  output reg [NUM_WAYS-1:0] tp_hit_oh_s4_o;
  output reg [HST_W-1:0] tp_hit_state_s4_o;
  output reg [NUM_HARTS-1:0] tp_hit_sharers_s4_o;
  output reg [PART_W-1:0] tp_hit_apart_s4_o;

  // Victim way
  output reg tp_vic_found_s4_o;
  output reg [WAY_W-1:0] tp_vic_way_s4_o;
  output reg [NUM_WAYS-1:0] tp_vic_oh_s4_o;
  output reg tp_vic_invalid_s4_o;
  output reg [HST_W-1:0] tp_vic_state_s4_o;
  output reg [TAG_W-1:0] tp_vic_tag_s4_o;
  output reg [NUM_HARTS-1:0] tp_vic_sharers_s4_o;
  output reg [PART_W-1:0] tp_vic_apart_s4_o;
  output reg [RRPV_W-1:0] tp_age_s4_o;
  output reg [NUM_WAYS-1:0] tp_cand_s4_o;

  // Damage found in the row
  output reg [NUM_WAYS-1:0] tp_fenced_s4_o;
  output reg [NUM_WAYS-1:0] tp_double_s4_o;
  output reg tp_fix_s4_o;
  output reg tp_err_s4_o;
  output reg tp_err_double_s4_o;
  output reg [WAY_W-1:0] tp_err_way_s4_o;
  output reg [ECC_CHECK_W-1:0] tp_err_syndrome_s4_o;

  // Damaged ways after the first, and the next double errors to fence
  output reg [WAY_W-1:0] tp_err_more_s4_o;
  output reg [MORE_SLOTS-1:0] tp_more_valid_s4_o;
  output reg [MORE_SLOTS*WAY_W-1:0] tp_more_way_s4_o;

  wire [ROW_DATA_W-1:0] tp_row;
  wire [NUM_WAYS-1:0] tp_single;
  wire [NUM_WAYS-1:0] tp_double;
  wire [NUM_WAYS-1:0] tp_valid;
  wire [NUM_WAYS-1:0] tp_match;
  wire [NUM_WAYS*RRPV_W-1:0] tp_rrpv;
  wire [NUM_WAYS-1:0] tp_cand;
  reg [WAY_DATA_W-1:0] tp_hit_entry;
  reg [WAY_DATA_W-1:0] tp_vic_entry;
  wire tp_hit_found;
  wire [WAY_W-1:0] tp_hit_way;
  wire tp_vic_found;
  wire [WAY_W-1:0] tp_vic_way;
  wire [NUM_WAYS-1:0] tp_vic_oh;
  wire tp_vic_invalid;
  wire [RRPV_W-1:0] tp_age;
  wire tp_double_found;
  wire [WAY_W-1:0] tp_double_way;
  wire tp_single_found;
  wire [WAY_W-1:0] tp_single_way;
  wire [WAY_W-1:0] tp_err_pick;
  wire [MORE_SLOTS*NUM_WAYS-1:0] tp_more_left;
  wire [NUM_WAYS-1:0] tp_damage;
  wire [NUM_WAYS-1:0] tp_damage_above;
  wire [QUADS*QUAD_W-1:0] tp_quad_count;
  reg [SUM_W-1:0] tp_damage_sum;
  wire [WAY_W-1:0] tp_damage_more;
  wire [MORE_SLOTS-1:0] tp_more_valid;
  wire [MORE_SLOTS*WAY_W-1:0] tp_more_way;

  genvar way;
  genvar slot;
  genvar quad;
  integer index;

  // Take the queued row when there is one, and its flags are clean
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_way
      localparam integer BASE = way * WAY_DATA_W;

      assign tp_row[BASE+:WAY_DATA_W] = tp_byp_hit_i ? tp_byp_row_i[BASE+:WAY_DATA_W] :
          tp_row_s3_i[BASE+:WAY_DATA_W];

      // Compare tags of valid, undamaged ways
      assign tp_valid[way] = (tp_row[BASE+WYF_STATE_LSB+:HST_W] != HST_I);
      assign tp_match[way] = tp_valid[way] && (tp_row[BASE+WYF_TAG_LSB+:TAG_W] == tp_tag_s3_i) &&
          !tp_fenced_s3_i[way] && !tp_double[way];
      assign tp_rrpv[way*RRPV_W+:RRPV_W] = tp_row[BASE+WYF_RRPV_LSB+:RRPV_W];
    end
  endgenerate

  assign tp_single = tp_byp_hit_i ? {NUM_WAYS{1'b0}} : tp_single_s3_i;
  assign tp_double = tp_byp_hit_i ? {NUM_WAYS{1'b0}} : tp_double_s3_i;

  // Hit way and its entry
  apl_prio_enc #(
      .WIDTH(NUM_WAYS)
  ) u_hit_enc (
      .in_i   (tp_match),
      .valid_o(tp_hit_found),
      .index_o(tp_hit_way)
  );

  always @* begin
    tp_hit_entry = {WAY_DATA_W{1'b0}};
    for (index = 0; index < NUM_WAYS; index = index + 1) begin
      tp_hit_entry = tp_hit_entry | (tp_row[index*WAY_DATA_W+:WAY_DATA_W] & {WAY_DATA_W{tp_match[index]}});
    end
  end

  // Victim among the mask less busy and damaged ways
  assign tp_cand = tp_mask_s3_i & ~tp_busy_s3_i & ~tp_fenced_s3_i & ~tp_double;

  apl_tagpipe_victim u_victim (
      .tp_cand_i   (tp_cand),
      .tp_valid_i  (tp_valid),
      .tp_rrpv_i   (tp_rrpv),
      .tp_found_o  (tp_vic_found),
      .tp_way_o    (tp_vic_way),
      .tp_oh_o     (tp_vic_oh),
      .tp_invalid_o(tp_vic_invalid),
      .tp_age_o    (tp_age)
  );

  always @* begin
    tp_vic_entry = {WAY_DATA_W{1'b0}};
    for (index = 0; index < NUM_WAYS; index = index + 1) begin
      tp_vic_entry = tp_vic_entry | (tp_row[index*WAY_DATA_W+:WAY_DATA_W] & {WAY_DATA_W{tp_vic_oh[index]}});
    end
  end

  // Report the lowest damaged way, double errors first
  apl_prio_enc #(
      .WIDTH(NUM_WAYS)
  ) u_double_enc (
      .in_i   (tp_double),
      .valid_o(tp_double_found),
      .index_o(tp_double_way)
  );

  apl_prio_enc #(
      .WIDTH(NUM_WAYS)
  ) u_single_enc (
      .in_i   (tp_single),
      .valid_o(tp_single_found),
      .index_o(tp_single_way)
  );

  assign tp_err_pick = tp_double_found ? tp_double_way : tp_single_way;

  // Count the damaged ways above the lowest, one of them being the reported way
  assign tp_damage = tp_single | tp_double;
  assign tp_damage_above = tp_damage & (tp_damage - {{(NUM_WAYS - 1) {1'b0}}, 1'b1});

  generate
    for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
      assign tp_quad_count[quad*QUAD_W+:QUAD_W] = {2'b00, tp_damage_above[4*quad]} +
          {2'b00, tp_damage_above[4*quad+1]} + {2'b00, tp_damage_above[4*quad+2]} +
          {2'b00, tp_damage_above[4*quad+3]};
    end
  endgenerate

  // Sum wide enough for a quad count, which is wider than a way index below 8 ways
  always @* begin
    tp_damage_sum = {SUM_W{1'b0}};
    for (index = 0; index < QUADS; index = index + 1) begin
      tp_damage_sum = tp_damage_sum +
          {{(SUM_W - QUAD_W) {1'b0}}, tp_quad_count[index*QUAD_W+:QUAD_W]};
    end
  end

  assign tp_damage_more = tp_damage_sum[WAY_W-1:0];

  // Pick the unfenced double errors above the lowest, which S4 fences on its own, lowest first
  assign tp_more_left[NUM_WAYS-1:0] = tp_double & (tp_double - {{(NUM_WAYS - 1) {1'b0}}, 1'b1}) &
      ~tp_fenced_s3_i;

  generate
    for (slot = 0; slot < MORE_SLOTS; slot = slot + 1) begin : g_more
      wire [NUM_WAYS-1:0] pick;

      apl_low_one_hot #(
          .WIDTH(NUM_WAYS)
      ) u_slot_pick (
          .in_i     (tp_more_left[slot*NUM_WAYS+:NUM_WAYS]),
          .valid_o  (tp_more_valid[slot]),
          .one_hot_o(pick),
          .index_o  (tp_more_way[slot*WAY_W+:WAY_W])
      );

      if (slot < MORE_SLOTS - 1) begin : g_next
        assign tp_more_left[(slot+1)*NUM_WAYS+:NUM_WAYS] =
            tp_more_left[slot*NUM_WAYS+:NUM_WAYS] & ~pick;
      end else begin : g_last
        wire [NUM_WAYS-1:0] pick_unused;

        assign pick_unused = pick;
      end
    end
  endgenerate

  // Register for S4
  always @(posedge clk) begin
    tp_row_s4_o <= tp_row;
    tp_hit_s4_o <= tp_hit_found;
    tp_hit_way_s4_o <= tp_hit_way;
    tp_hit_oh_s4_o <= tp_match;
    tp_hit_state_s4_o <= tp_hit_found ? tp_hit_entry[WYF_STATE_LSB+:HST_W] : HST_I;
    tp_hit_sharers_s4_o <= tp_hit_found ? tp_hit_entry[WYF_SHARERS_LSB+:NUM_HARTS] : {NUM_HARTS{1'b0}};
    tp_hit_apart_s4_o <= tp_hit_entry[WYF_APART_LSB+:PART_W];
    tp_vic_found_s4_o <= tp_vic_found;
    tp_vic_way_s4_o <= tp_vic_way;
    tp_vic_oh_s4_o <= tp_vic_oh;
    tp_vic_invalid_s4_o <= tp_vic_invalid;
    tp_vic_state_s4_o <= tp_vic_entry[WYF_STATE_LSB+:HST_W];
    tp_vic_tag_s4_o <= tp_vic_entry[WYF_TAG_LSB+:TAG_W];
    tp_vic_sharers_s4_o <= tp_vic_entry[WYF_SHARERS_LSB+:NUM_HARTS];
    tp_vic_apart_s4_o <= tp_vic_entry[WYF_APART_LSB+:PART_W];
    tp_age_s4_o <= tp_age;
    tp_cand_s4_o <= tp_cand;
    tp_fenced_s4_o <= tp_fenced_s3_i;
    tp_double_s4_o <= tp_double;
    tp_fix_s4_o <= |tp_single;
    tp_err_s4_o <= tp_double_found || tp_single_found;
    tp_err_double_s4_o <= tp_double_found;
    tp_err_way_s4_o <= tp_double_found ? tp_double_way : tp_single_way;
    tp_err_syndrome_s4_o <= tp_syndrome_s3_i[tp_err_pick*ECC_CHECK_W+:ECC_CHECK_W];
    tp_err_more_s4_o <= tp_damage_more;
    tp_more_valid_s4_o <= tp_more_valid;
    tp_more_way_s4_o <= tp_more_way;
  end

endmodule
