// Data bank scheduler

module apl_data_sched (
    clk,
    rst_n,
    dt_rd_ready_i,
    dt_rd_bank_i,
    dt_rd_first_i,
    dt_rd_nobank_i,
    dt_amo_want_i,
    dt_amo_bank_i,
    dt_in_want_i,
    dt_in_bank_i,
    dt_fill_want_i,
    dt_fill_bank_i,
    dt_fill_pending_i,
    dt_fill_moved_i,
    dt_scrub_want_i,
    dt_scrub_bank_i,
    dt_rd_issue_o,
    dt_rd_slot_o,
    dt_rd_claim_o,
    dt_in_grant_o,
    dt_in_claim_o,
    dt_fill_grant_o,
    dt_fill_claim_o,
    dt_scrub_grant_o,
    dt_scrub_claim_o,
    dt_fill_starved_o
);

  `include "apl_cfg.vh"

  localparam integer READ_SLOTS = 2;
  localparam integer SLOT_BANK_W = READ_SLOTS * BANK_W;

  input wire clk;
  input wire rst_n;
  input wire [READ_SLOTS-1:0] dt_rd_ready_i;
  input wire [SLOT_BANK_W-1:0] dt_rd_bank_i;
  input wire dt_rd_first_i;
  input wire [READ_SLOTS-1:0] dt_rd_nobank_i;
  input wire dt_amo_want_i;
  input wire [BANK_W-1:0] dt_amo_bank_i;
  input wire dt_in_want_i;
  input wire [BANK_W-1:0] dt_in_bank_i;
  input wire dt_fill_want_i;
  input wire [BANK_W-1:0] dt_fill_bank_i;
  input wire dt_fill_pending_i;
  input wire dt_fill_moved_i;
  input wire dt_scrub_want_i;
  input wire [BANK_W-1:0] dt_scrub_bank_i;
  output wire dt_rd_issue_o;
  output wire dt_rd_slot_o;
  output wire [NUM_BANKS-1:0] dt_rd_claim_o;
  output wire dt_in_grant_o;
  output wire [NUM_BANKS-1:0] dt_in_claim_o;
  output wire dt_fill_grant_o;
  output wire [NUM_BANKS-1:0] dt_fill_claim_o;
  output wire dt_scrub_grant_o;
  output wire [NUM_BANKS-1:0] dt_scrub_claim_o;
  output wire dt_fill_starved_o;

  // A read that lost this many cycles to inbound writes goes first
  localparam integer READ_STARVE_LIMIT = 4;
  localparam integer READ_WAIT_W = 3;

  // A fill that waited this many cycles goes first and holds off hit reads
  localparam integer FILL_STARVE_LIMIT = 16;
  localparam integer FILL_WAIT_W = 5;

  localparam [READ_WAIT_W-1:0] READ_WAIT_MAX = READ_STARVE_LIMIT[READ_WAIT_W-1:0];
  localparam [FILL_WAIT_W-1:0] FILL_WAIT_MAX = FILL_STARVE_LIMIT[FILL_WAIT_W-1:0];

  reg  [READ_WAIT_W-1:0] dt_rd_wait_q;
  reg  [FILL_WAIT_W-1:0] dt_fill_wait_q;
  wire                   dt_rd_starved;
  wire                   dt_fill_starved;

  wire [  NUM_BANKS-1:0] dt_rd_bank_oh     [0:READ_SLOTS-1];
  wire [  NUM_BANKS-1:0] dt_in_bank_oh;
  wire [  NUM_BANKS-1:0] dt_fill_bank_oh;
  wire [  NUM_BANKS-1:0] dt_scrub_bank_oh;
  wire [  NUM_BANKS-1:0] dt_amo_bank_oh;
  wire [  NUM_BANKS-1:0] dt_taken_amo;

  wire [  NUM_BANKS-1:0] dt_taken_fill;
  wire                   dt_fill_first;

  // Inbound write first
  wire                   dt_in_ok_a;
  wire [  NUM_BANKS-1:0] dt_taken_a;
  wire [ READ_SLOTS-1:0] dt_rd_ok_a;

  // Read first
  wire [ READ_SLOTS-1:0] dt_rd_ok_b;
  wire [ READ_SLOTS-1:0] dt_rd_pick_b;
  wire [  NUM_BANKS-1:0] dt_rd_claim_b;
  wire                   dt_in_ok_b;

  wire [ READ_SLOTS-1:0] dt_rd_ok;
  wire [ READ_SLOTS-1:0] dt_rd_pick;
  wire                   dt_rd_issue;
  wire                   dt_rd_slot;
  wire [  NUM_BANKS-1:0] dt_rd_claim;
  wire [  NUM_BANKS-1:0] dt_rd_enable;
  wire [  NUM_BANKS-1:0] dt_rd_enable_oh   [0:READ_SLOTS-1];
  wire                   dt_in_grant;
  wire [  NUM_BANKS-1:0] dt_taken_rdin;
  wire                   dt_fill_late;
  wire                   dt_fill_grant;
  wire [  NUM_BANKS-1:0] dt_taken_all;
  wire                   dt_scrub_grant;

  genvar slot;

  // Decode banks
  generate
    for (slot = 0; slot < READ_SLOTS; slot = slot + 1) begin : g_slot
      assign dt_rd_bank_oh[slot] = {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << dt_rd_bank_i[slot*BANK_W+:BANK_W];
      assign dt_rd_enable_oh[slot] = dt_rd_nobank_i[slot] ? {NUM_BANKS{1'b0}} : dt_rd_bank_oh[slot];
    end
  endgenerate

  assign dt_in_bank_oh = {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << dt_in_bank_i;
  assign dt_fill_bank_oh = {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << dt_fill_bank_i;
  assign dt_scrub_bank_oh = {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << dt_scrub_bank_i;
  assign dt_amo_bank_oh = {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << dt_amo_bank_i;

  assign dt_rd_starved = (dt_rd_wait_q == READ_WAIT_MAX);
  assign dt_fill_starved = (dt_fill_wait_q == FILL_WAIT_MAX);

  // Give an atomic's write its bank and the second write path in the slot taken with its read,
  // ahead of every other user, so that the write never waits. The caller withdraws an inbound
  // write from that slot.
  assign dt_taken_amo = dt_amo_want_i ? dt_amo_bank_oh : {NUM_BANKS{1'b0}};

  // Give a starved fill its bank next
  assign dt_fill_first = dt_fill_starved && dt_fill_want_i && !(|(dt_taken_amo & dt_fill_bank_oh));
  assign dt_taken_fill = dt_taken_amo | (dt_fill_first ? dt_fill_bank_oh : {NUM_BANKS{1'b0}});

  // Order inbound write, then read
  assign dt_in_ok_a = dt_in_want_i && !(|(dt_taken_fill & dt_in_bank_oh));
  assign dt_taken_a = dt_taken_fill | (dt_in_ok_a ? dt_in_bank_oh : {NUM_BANKS{1'b0}});

  // Judge each slot in both orders and let the first-slot flag pick between the slots last,
  // so that its fan-out does not lead the whole chain below
  generate
    for (slot = 0; slot < READ_SLOTS; slot = slot + 1) begin : g_pick
      localparam integer OTHER = READ_SLOTS - 1 - slot;

      assign dt_rd_ok_a[slot] = dt_rd_ready_i[slot] && !(|(dt_taken_a & dt_rd_bank_oh[slot]));
      assign dt_rd_ok_b[slot] = dt_rd_ready_i[slot] && !(|(dt_taken_fill & dt_rd_bank_oh[slot]));
      assign dt_rd_pick_b[slot] = dt_rd_ok_b[slot] &&
          ((dt_rd_first_i == slot) || !dt_rd_ok_b[OTHER]);
      assign dt_rd_ok[slot] = dt_rd_starved ? dt_rd_ok_b[slot] : dt_rd_ok_a[slot];
      assign dt_rd_pick[slot] = dt_rd_ok[slot] && ((dt_rd_first_i == slot) || !dt_rd_ok[OTHER]);
    end
  endgenerate

  // Order read, then inbound write
  assign dt_rd_claim_b = (dt_rd_pick_b[0] ? dt_rd_bank_oh[0] : {NUM_BANKS{1'b0}}) |
      (dt_rd_pick_b[1] ? dt_rd_bank_oh[1] : {NUM_BANKS{1'b0}});
  assign dt_in_ok_b = dt_in_want_i && !(|((dt_taken_fill | dt_rd_claim_b) & dt_in_bank_oh));

  // Pick the order, the first read slot ahead. The slot points at the second one when no
  // read issues, because the bank rows follow it in every cycle.
  assign dt_rd_issue = |dt_rd_ok;
  assign dt_rd_slot = dt_rd_first_i ? dt_rd_ok[1] : !dt_rd_ok[0];
  assign dt_rd_claim = (dt_rd_pick[0] ? dt_rd_bank_oh[0] : {NUM_BANKS{1'b0}}) |
      (dt_rd_pick[1] ? dt_rd_bank_oh[1] : {NUM_BANKS{1'b0}});

  // A read that needs no data issues in its turn but leaves its bank unread. It still waits
  // for the bank, which keeps the bank checks off the read path's critical timing.
  assign dt_rd_enable = (dt_rd_pick[0] ? dt_rd_enable_oh[0] : {NUM_BANKS{1'b0}}) |
      (dt_rd_pick[1] ? dt_rd_enable_oh[1] : {NUM_BANKS{1'b0}});
  assign dt_in_grant = dt_rd_starved ? dt_in_ok_b : dt_in_ok_a;

  // Fill and scrub take what is left
  assign dt_taken_rdin = dt_taken_fill | dt_rd_claim | (dt_in_grant ? dt_in_bank_oh : {NUM_BANKS{1'b0}});
  assign dt_fill_late = !dt_fill_first && dt_fill_want_i && !(|(dt_taken_rdin & dt_fill_bank_oh));
  assign dt_fill_grant = dt_fill_first || dt_fill_late;
  assign dt_taken_all = dt_taken_rdin | (dt_fill_late ? dt_fill_bank_oh : {NUM_BANKS{1'b0}});
  assign dt_scrub_grant = dt_scrub_want_i && !(|(dt_taken_all & dt_scrub_bank_oh));

  // Count waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_rd_wait_q   <= {READ_WAIT_W{1'b0}};
      dt_fill_wait_q <= {FILL_WAIT_W{1'b0}};
    end else begin
      if (dt_rd_issue || !(|dt_rd_ready_i)) begin
        dt_rd_wait_q <= {READ_WAIT_W{1'b0}};
      end else if (!dt_rd_starved) begin
        dt_rd_wait_q <= dt_rd_wait_q + 1'b1;
      end
      if (dt_fill_moved_i || !dt_fill_pending_i) begin
        dt_fill_wait_q <= {FILL_WAIT_W{1'b0}};
      end else if (!dt_fill_starved) begin
        dt_fill_wait_q <= dt_fill_wait_q + 1'b1;
      end
    end
  end

  assign dt_rd_issue_o = dt_rd_issue;
  assign dt_rd_slot_o = dt_rd_slot;
  assign dt_rd_claim_o = dt_rd_enable;
  assign dt_in_grant_o = dt_in_grant;
  assign dt_in_claim_o = (dt_in_grant ? dt_in_bank_oh : {NUM_BANKS{1'b0}}) | dt_taken_amo;
  assign dt_fill_grant_o = dt_fill_grant;
  assign dt_fill_claim_o = dt_fill_grant ? dt_fill_bank_oh : {NUM_BANKS{1'b0}};
  assign dt_scrub_grant_o = dt_scrub_grant;
  assign dt_scrub_claim_o = dt_scrub_grant ? dt_scrub_bank_oh : {NUM_BANKS{1'b0}};
  assign dt_fill_starved_o = dt_fill_starved;

endmodule
