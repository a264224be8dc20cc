// Writeback buffer control

module apl_mem_wbb (
    clk,
    rst_n,
    mem_en_i,
    tp_wbb_claim_i,
    tp_wbb_claim_line_i,
    mem_wbb_free_o,
    mem_wbb_free2_o,
    mem_wbb_free_id_o,
    mem_wbb_freed_o,
    mem_pwt_free_i,
    mem_pwt_free2_i,
    mem_pwt_free_id_i,
    mem_pwt_valid_i,
    mem_pwt_retire_i,
    mem_pwt_claim_eq_i,
    mem_issue_o,
    mem_issue_pwt_o,
    mem_issue_wbb_o,
    mem_cancel_req_i,
    mem_cancel_req_wbb_i,
    mem_cancel_o,
    mem_cancel_pwt_o,
    mem_wr_i,
    mem_wr_wbb_i,
    mem_wr_beat_i,
    mem_wr_poison_i,
    mem_written_o,
    mem_poison_o,
    mem_wr_line_o,
    mem_wr_new_poison_o,
    mem_unpoison_i,
    mem_unpoison_line_i,
    mem_wdone_i,
    mem_wdone_wbb_i,
    mem_pin_i,
    mem_pin_wbb_i,
    mem_unpin_i,
    mem_unpin_wbb_i,
    mem_fwd_o,
    mem_offer_o,
    mem_claim_o,
    mem_fwd_look_o,
    mem_look_line_i,
    mem_look_eq_o,
    mem_job_line_i,
    mem_job_eq_o,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer PWT_W = $clog2(NUM_PWT);
  localparam integer WBB_COUNT_W = WBB_W + 1;
  localparam [WBB_COUNT_W-1:0] WBB_TWO = 2;
  localparam [WBB_COUNT_W-1:0] WBB_THREE = 3;
  localparam [WBB_COUNT_W-1:0] WBB_FOUR = 4;
  localparam integer WRITTEN_W = NUM_WBB * BEATS_PER_LINE;
  localparam integer UNPOISON_SRCS = 2;
  localparam integer OFFER_SEL_W = 3;
  localparam integer OFFER_VARIANTS = 1 << OFFER_SEL_W;
  localparam integer CLAIM_OUTCOMES = 2;

  input wire clk;
  input wire rst_n;
  input wire mem_en_i;

  // Claim from the tag pipeline
  input wire tp_wbb_claim_i;
  input wire [LINE_W-1:0] tp_wbb_claim_line_i;
  output wire mem_wbb_free_o;
  output wire mem_wbb_free2_o;
  output wire [WBB_W-1:0] mem_wbb_free_id_o;
  output wire mem_wbb_freed_o;

  // Pending-write table
  input wire mem_pwt_free_i;
  input wire mem_pwt_free2_i;
  input wire [PWT_W-1:0] mem_pwt_free_id_i;
  input wire [NUM_PWT-1:0] mem_pwt_valid_i;
  input wire [NUM_PWT-1:0] mem_pwt_retire_i;
  input wire [NUM_PWT-1:0] mem_pwt_claim_eq_i;
  output wire mem_issue_o;
  output wire [PWT_W-1:0] mem_issue_pwt_o;
  output wire [WBB_W-1:0] mem_issue_wbb_o;

  // Cancel
  input wire mem_cancel_req_i;
  input wire [WBB_W-1:0] mem_cancel_req_wbb_i;
  output wire mem_cancel_o;
  output wire [PWT_W-1:0] mem_cancel_pwt_o;

  // Data writes, write beats and forwarding
  input wire mem_wr_i;
  input wire [WBB_W-1:0] mem_wr_wbb_i;
  input wire mem_wr_beat_i;
  input wire mem_wr_poison_i;
  output wire [WRITTEN_W-1:0] mem_written_o;
  output wire [NUM_WBB-1:0] mem_poison_o;
  output wire [LINE_W-1:0] mem_wr_line_o;
  output wire mem_wr_new_poison_o;
  input wire [UNPOISON_SRCS-1:0] mem_unpoison_i;
  input wire [UNPOISON_SRCS*LINE_W-1:0] mem_unpoison_line_i;
  input wire mem_wdone_i;
  input wire [WBB_W-1:0] mem_wdone_wbb_i;
  input wire mem_pin_i;
  input wire [WBB_W-1:0] mem_pin_wbb_i;
  input wire mem_unpin_i;
  input wire [WBB_W-1:0] mem_unpin_wbb_i;
  // Forwarding before this cycle's claim, the entry on offer and the claim, which arrives late
  output wire [NUM_WBB-1:0] mem_fwd_o;
  output wire [NUM_WBB-1:0] mem_offer_o;
  output wire mem_claim_o;
  output wire [NUM_WBB-1:0] mem_fwd_look_o;

  // Line compares
  input wire [LINE_W-1:0] mem_look_line_i;
  output wire [NUM_WBB-1:0] mem_look_eq_o;
  input wire [LINE_W-1:0] mem_job_line_i;
  output wire [NUM_WBB-1:0] mem_job_eq_o;

  // AXI write address
  output wire [AXI_WID_W-1:0] m_axi_awid;
  output wire [ADDR_W-1:0] m_axi_awaddr;
  output wire [AXI_LEN_W-1:0] m_axi_awlen;
  output wire [AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;

  // Entries
  reg [NUM_WBB-1:0] mem_claimed_q;
  reg [NUM_WBB-1:0] mem_fwd_q;
  reg [NUM_WBB-1:0] mem_pin_q;
  reg [NUM_WBB-1:0] mem_aw_done_q;
  reg [NUM_WBB-1:0] mem_poison_q;
  reg [WRITTEN_W-1:0] mem_written_q;
  reg [NUM_WBB*NUM_PWT-1:0] mem_waw_dep_q;
  reg [NUM_WBB*LINE_W-1:0] mem_line_q;
  reg [NUM_WBB*PWT_W-1:0] mem_pwt_q;

  // Second claim stage
  reg mem_c2_valid_q;
  reg [WBB_W-1:0] mem_c2_wbb_q;
  reg [NUM_WBB-1:0] mem_c2_wbb_eq_q;
  reg [NUM_PWT-1:0] mem_c2_pwt_eq_q;

  // Cancel stage
  reg mem_cancel_q;
  reg [NUM_WBB-1:0] mem_cancel_wbb_q;
  reg [PWT_W-1:0] mem_cancel_pwt;

  // Offer, kept for both outcomes of the claim
  reg [WBB_W-1:0] mem_last_claim_q;
  reg [CLAIM_OUTCOMES*WBB_W-1:0] mem_free_ids_q;
  reg [CLAIM_OUTCOMES-1:0] mem_frees_q;
  reg [CLAIM_OUTCOMES-1:0] mem_frees2_q;
  reg mem_freed_q;

  // Write address register
  reg mem_aw_valid_q;
  reg [WBB_W-1:0] mem_aw_id_q;
  reg [LINE_W-1:0] mem_aw_line_q;

  wire [NUM_WBB-1:0] mem_claim_oh;
  wire [NUM_WBB-1:0] mem_cancel_oh;
  wire [NUM_WBB-1:0] mem_wdone_oh;
  wire [NUM_WBB-1:0] mem_pin_oh;
  wire [NUM_WBB-1:0] mem_unpin_oh;
  wire [NUM_WBB-1:0] mem_wr_oh;
  wire [BEATS_PER_LINE-1:0] mem_wr_beat_oh;
  wire [NUM_WBB-1:0] mem_c2_set;
  wire [NUM_WBB-1:0] mem_c2_clear;
  wire [NUM_WBB-1:0] mem_claimed_d;
  wire [NUM_WBB-1:0] mem_pin_d;
  wire [NUM_WBB-1:0] mem_fwd_d;
  wire [NUM_WBB-1:0] mem_claimable_q;
  wire [NUM_WBB-1:0] mem_pin_kept;
  wire mem_freed_kept;
  wire mem_freed_unpin;
  wire [NUM_WBB-1:0] mem_claim_eq;
  wire [NUM_WBB-1:0] mem_aw_cand;
  wire [NUM_WBB-1:0] mem_aw_grant;

  wire [NUM_WBB-1:0] mem_above;
  wire [NUM_WBB-1:0] mem_unpin_any;
  wire [NUM_WBB-1:0] mem_wdone_any;
  wire [NUM_WBB-1:0] mem_offer_oh;
  wire [NUM_WBB-1:0] mem_fwd_base;
  wire [OFFER_VARIANTS*WBB_W-1:0] mem_offer_ids;
  wire [OFFER_VARIANTS-1:0] mem_offer_free;
  wire [OFFER_VARIANTS-1:0] mem_offer_free2;
  wire [WBB_W-1:0] mem_free_id;
  wire mem_free;
  wire mem_free2;
  wire mem_aw_any;
  wire [WBB_W-1:0] mem_aw_pick;
  wire mem_aw_load;
  wire mem_claim;
  wire mem_cancel;

  wire mem_claim_look_eq;
  wire mem_claim_job_eq;

  genvar entry;
  genvar variant;
  genvar outcome;
  integer cancel_entry;

  function automatic [WBB_COUNT_W-1:0] count_ones;
    input [NUM_WBB-1:0] bits;
    integer index;
    begin
      count_ones = {WBB_COUNT_W{1'b0}};
      for (index = 0; index < NUM_WBB; index = index + 1) begin
        count_ones = count_ones + {{(WBB_COUNT_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  function automatic [NUM_WBB-1:0] one_hot;
    input enable;
    input [WBB_W-1:0] index;
    begin
      one_hot = enable ? ({{(NUM_WBB - 1) {1'b0}}, 1'b1} << index) : {NUM_WBB{1'b0}};
    end
  endfunction

  // Decode this cycle's events
  assign mem_claim = mem_en_i && tp_wbb_claim_i;
  assign mem_claim_oh = one_hot(mem_claim, mem_free_id);

  // A cancel that finds the write address already issued leaves the write to finish
  assign mem_cancel_oh = (mem_cancel_q ? mem_cancel_wbb_q : {NUM_WBB{1'b0}}) & ~mem_aw_done_q;
  assign mem_cancel = |mem_cancel_oh;

  assign mem_wdone_oh = one_hot(mem_wdone_i, mem_wdone_wbb_i);
  assign mem_pin_oh = one_hot(mem_pin_i, mem_pin_wbb_i);
  assign mem_unpin_oh = one_hot(mem_unpin_i, mem_unpin_wbb_i);
  assign mem_wr_oh = one_hot(mem_wr_i, mem_wr_wbb_i);
  assign mem_wr_beat_oh = ({{(BEATS_PER_LINE - 1) {1'b0}}, 1'b1} << mem_wr_beat_i);

  // A claim takes effect on forwarding one cycle later, after its compare is registered
  assign mem_c2_set = one_hot(mem_c2_valid_q, mem_c2_wbb_q);
  assign mem_c2_clear = mem_c2_valid_q ? mem_c2_wbb_eq_q : {NUM_WBB{1'b0}};

  assign mem_claimed_d = (mem_claimed_q | mem_claim_oh) & ~mem_wdone_oh & ~mem_cancel_oh;
  assign mem_pin_d = (mem_pin_q | mem_pin_oh) & ~mem_unpin_oh;
  assign mem_fwd_d = ((mem_fwd_q & ~mem_c2_clear) | mem_c2_set) & ~mem_cancel_oh & ~mem_claim_oh;
  assign mem_claimable_q = ~mem_claimed_q & ~mem_pin_q;

  // Forwarding for a read deciding this cycle, and from registers alone for lookups. The read
  // leaves out the entry on offer itself when the claim takes it.
  assign mem_fwd_o = mem_fwd_base;
  assign mem_offer_o = mem_offer_oh;
  assign mem_claim_o = mem_claim;
  assign mem_fwd_look_o = (mem_fwd_q & ~mem_c2_clear) | mem_c2_set;

  // Compare the claimed line once for every entry it may take
  assign mem_claim_look_eq = (tp_wbb_claim_line_i == mem_look_line_i);
  assign mem_claim_job_eq = (tp_wbb_claim_line_i == mem_job_line_i);

  // Per-entry state
  generate
    for (entry = 0; entry < NUM_WBB; entry = entry + 1) begin : g_entry
      wire [LINE_W-1:0] entry_line;
      wire [NUM_PWT-1:0] entry_dep;
      wire entry_unpoison;

      assign entry_line = mem_line_q[entry*LINE_W+:LINE_W];
      assign entry_dep = mem_waw_dep_q[entry*NUM_PWT+:NUM_PWT];
      assign entry_unpoison = (mem_unpoison_i[0] && (entry_line == mem_unpoison_line_i[0+:LINE_W])) ||
          (mem_unpoison_i[1] && (entry_line == mem_unpoison_line_i[LINE_W+:LINE_W]));

      // Compare against the lines of the next cycle, so results registered now stay exact
      // The claim arrives late, so it selects between compares that are already made.
      assign mem_look_eq_o[entry] = mem_claim_oh[entry] ? mem_claim_look_eq : (entry_line == mem_look_line_i);
      assign mem_job_eq_o[entry] = mem_claim_oh[entry] ? mem_claim_job_eq : (entry_line == mem_job_line_i);
      assign mem_claim_eq[entry] = !mem_claim_oh[entry] && (entry_line == tp_wbb_claim_line_i);

      // Ready for its write address once beat 0 is in and older writes of the line are done
      assign mem_aw_cand[entry] = mem_claimed_q[entry] &&
          mem_written_q[entry*BEATS_PER_LINE] && !mem_aw_done_q[entry] &&
          (entry_dep == {NUM_PWT{1'b0}}) && !mem_c2_set[entry] &&
          !(mem_cancel_q && mem_cancel_wbb_q[entry]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mem_claimed_q[entry] <= 1'b0;
          mem_fwd_q[entry] <= 1'b0;
          mem_pin_q[entry] <= 1'b0;
          mem_aw_done_q[entry] <= 1'b0;
          mem_poison_q[entry] <= 1'b0;
          mem_written_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <= {BEATS_PER_LINE{1'b0}};
          mem_waw_dep_q[entry*NUM_PWT+:NUM_PWT] <= {NUM_PWT{1'b0}};
        end else begin
          mem_claimed_q[entry] <= mem_claimed_d[entry];
          mem_fwd_q[entry] <= mem_fwd_d[entry];
          mem_pin_q[entry] <= mem_pin_d[entry];

          // Clear on claim and cancel, then collect beats
          if (mem_claim_oh[entry] || mem_cancel_oh[entry]) begin
            mem_written_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <= {BEATS_PER_LINE{1'b0}};
            mem_poison_q[entry] <= 1'b0;
          end else if (mem_wr_oh[entry]) begin
            mem_written_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] <=
                mem_written_q[entry*BEATS_PER_LINE+:BEATS_PER_LINE] | mem_wr_beat_oh;
            mem_poison_q[entry] <= mem_poison_q[entry] || mem_wr_poison_i;
          end else if (entry_unpoison) begin
            mem_poison_q[entry] <= 1'b0;
          end

          if (mem_claim_oh[entry]) begin
            mem_aw_done_q[entry] <= 1'b0;
          end else if (mem_aw_load && mem_aw_grant[entry]) begin
            mem_aw_done_q[entry] <= 1'b1;
          end

          // Wait for every older write of the line still in the table
          if (mem_claim_oh[entry]) begin
            mem_waw_dep_q[entry*NUM_PWT+:NUM_PWT] <= {NUM_PWT{1'b0}};
          end else if (mem_c2_set[entry]) begin
            mem_waw_dep_q[entry*NUM_PWT+:NUM_PWT] <=
                mem_c2_pwt_eq_q & mem_pwt_valid_i & ~mem_pwt_retire_i;
          end else begin
            mem_waw_dep_q[entry*NUM_PWT+:NUM_PWT] <= entry_dep & ~mem_pwt_retire_i;
          end
        end
      end

      // Record line and table entry at claim
      always @(posedge clk) begin
        if (mem_claim_oh[entry]) begin
          mem_line_q[entry*LINE_W+:LINE_W] <= tp_wbb_claim_line_i;
          mem_pwt_q[entry*PWT_W+:PWT_W] <= mem_pwt_free_id_i;
        end
      end
    end
  endgenerate

  // Register the claim compares
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_c2_valid_q <= 1'b0;
      mem_c2_wbb_q <= {WBB_W{1'b0}};
      mem_c2_wbb_eq_q <= {NUM_WBB{1'b0}};
      mem_c2_pwt_eq_q <= {NUM_PWT{1'b0}};
    end else begin
      mem_c2_valid_q <= mem_claim;
      if (mem_claim) begin
        mem_c2_wbb_q <= mem_free_id;
        mem_c2_wbb_eq_q <= mem_claim_eq;
        mem_c2_pwt_eq_q <= mem_pwt_claim_eq_i;
      end
    end
  end

  // Register cancels, the entry one-hot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_cancel_q <= 1'b0;
      mem_cancel_wbb_q <= {NUM_WBB{1'b0}};
    end else begin
      mem_cancel_q <= mem_cancel_req_i;
      if (mem_cancel_req_i) begin
        mem_cancel_wbb_q <= one_hot(1'b1, mem_cancel_req_wbb_i);
      end
    end
  end

  // Select the record of the cancelled entry
  always @(*) begin
    mem_cancel_pwt = {PWT_W{1'b0}};
    for (cancel_entry = 0; cancel_entry < NUM_WBB; cancel_entry = cancel_entry + 1) begin
      mem_cancel_pwt = mem_cancel_pwt |
          ({PWT_W{mem_cancel_wbb_q[cancel_entry]}} & mem_pwt_q[cancel_entry*PWT_W+:PWT_W]);
    end
  end

  assign mem_cancel_o = mem_cancel;
  assign mem_cancel_pwt_o = mem_cancel_pwt;

  // Offer entries without forwarding data first, then go round from the last claim so
  // that forwarding data is given up oldest first
  // The claim, the unpin and the end of a write arrive late, so the offer is worked out for
  // each of their eight outcomes from the other events of the cycle, and the three of them
  // only select. A claim can only take the entry on offer, which a register names, and the
  // entries that an unpin or a write end can free are named by registers too, so no variant
  // reads the three events. The pin of a read deciding this cycle arrives after the claim,
  // so each variant keeps a second choice and a count with one entry less.
  assign mem_above = ({NUM_WBB{1'b1}} << mem_last_claim_q) << 1;
  assign mem_unpin_any = one_hot(1'b1, mem_unpin_wbb_i);
  assign mem_wdone_any = one_hot(1'b1, mem_wdone_wbb_i);
  assign mem_offer_oh = one_hot(1'b1, mem_free_id);
  assign mem_fwd_base = ((mem_fwd_q & ~mem_c2_clear) | mem_c2_set) & ~mem_cancel_oh;

  generate
    for (variant = 0; variant < OFFER_VARIANTS; variant = variant + 1) begin : g_offer
      wire [NUM_WBB-1:0] pinned;
      wire [NUM_WBB-1:0] ended;
      wire [NUM_WBB-1:0] claimed;
      wire [NUM_WBB-1:0] claimable;
      wire [NUM_WBB-1:0] removable;
      wire [NUM_WBB-1:0] forwarding;
      wire [NUM_WBB-1:0] prefer;
      wire [NUM_WBB-1:0] claimable_above;
      wire prefer_above_any;
      wire [WBB_W-1:0] prefer_above_id;
      wire prefer_any;
      wire [WBB_W-1:0] prefer_id;
      wire claimable_above_any;
      wire [WBB_W-1:0] claimable_above_id;
      // The offer itself is qualified by the count of claimable entries
      wire claimable_any;
      wire [WBB_W-1:0] claimable_id;
      wire [NUM_WBB-1:0] claimable_above_rest;
      wire [NUM_WBB-1:0] claimable_rest;
      wire claimable_above_rest_any;
      wire [WBB_W-1:0] claimable_above_rest_id;
      wire claimable_rest_any;
      wire [WBB_W-1:0] claimable_rest_id;
      wire [WBB_W-1:0] first_id;
      wire [WBB_W-1:0] second_id;
      wire pin_taken;
      wire pin_first;
      wire [WBB_COUNT_W-1:0] claimable_count;

      // Apply the unpin
      if (variant % 2 == 0) begin : g_pinned
        assign pinned = mem_pin_q;
        assign removable = claimable;
      end else begin : g_unpinned
        assign pinned = mem_pin_q & ~mem_unpin_any;
        assign removable = claimable & ~mem_unpin_any;
      end

      // Apply the end of a write
      if ((variant / 2) % 2 == 0) begin : g_writing
        assign ended = mem_cancel_oh;
      end else begin : g_written
        assign ended = mem_wdone_any | mem_cancel_oh;
      end
      assign claimed = mem_claimed_q & ~ended;

      // Apply the claim
      if (variant / 4 == 0) begin : g_unclaimed
        assign claimable = ~claimed & ~pinned;
        assign forwarding = mem_fwd_base;
      end else begin : g_claimed
        assign claimable = ~claimed & ~pinned & ~(mem_offer_oh & ~ended);
        assign forwarding = mem_fwd_base & ~mem_offer_oh;
      end
      assign prefer = claimable & ~forwarding;
      assign claimable_above = claimable & mem_above;

      apl_prio_enc #(
          .WIDTH(NUM_WBB)
      ) u_prefer_above_enc (
          .in_i   (prefer & mem_above),
          .valid_o(prefer_above_any),
          .index_o(prefer_above_id)
      );

      apl_prio_enc #(
          .WIDTH(NUM_WBB)
      ) u_prefer_enc (
          .in_i   (prefer),
          .valid_o(prefer_any),
          .index_o(prefer_id)
      );

      apl_prio_enc #(
          .WIDTH(NUM_WBB)
      ) u_claimable_above_enc (
          .in_i   (claimable_above),
          .valid_o(claimable_above_any),
          .index_o(claimable_above_id)
      );

      apl_prio_enc #(
          .WIDTH(NUM_WBB)
      ) u_claimable_enc (
          .in_i   (claimable),
          .valid_o(claimable_any),
          .index_o(claimable_id)
      );

      // Find the next claimable entry, in case this cycle's pin takes the first
      assign claimable_above_rest = claimable_above & (claimable_above - 1'b1);
      assign claimable_rest = claimable & (claimable - 1'b1);

      apl_prio_enc #(
          .WIDTH(NUM_WBB)
      ) u_claimable_above_rest_enc (
          .in_i   (claimable_above_rest),
          .valid_o(claimable_above_rest_any),
          .index_o(claimable_above_rest_id)
      );

      apl_prio_enc #(
          .WIDTH(NUM_WBB)
      ) u_claimable_rest_enc (
          .in_i   (claimable_rest),
          .valid_o(claimable_rest_any),
          .index_o(claimable_rest_id)
      );

      assign first_id = prefer_above_any ? prefer_above_id : prefer_any ? prefer_id :
          claimable_above_any ? claimable_above_id : claimable_id;
      assign second_id = claimable_above_rest_any ? claimable_above_rest_id :
          (claimable_above_any && claimable_rest_any) ? claimable_id : claimable_rest_id;

      // Apply the pin last
      // A read pins only a forwarding entry, which is never preferred, so a pin moves the
      // offer only when it falls among the claimable tiers. The pin is a late input, so it
      // only compares and selects here.
      assign pin_taken = mem_pin_i && removable[mem_pin_wbb_i];
      assign pin_first = pin_taken && (mem_pin_wbb_i == first_id);
      assign mem_offer_ids[variant*WBB_W+:WBB_W] = pin_first ? second_id : first_id;

      // Count the claimable entries
      assign claimable_count = count_ones(claimable);
      assign mem_offer_free[variant] = pin_taken ? (claimable_count >= WBB_THREE) :
          (claimable_count >= WBB_TWO);
      assign mem_offer_free2[variant] = pin_taken ? (claimable_count >= WBB_FOUR) :
          (claimable_count >= WBB_THREE);
    end
  endgenerate

  // Remember the last claim
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_last_claim_q <= {WBB_W{1'b1}};
    end else if (mem_claim) begin
      mem_last_claim_q <= mem_free_id;
    end
  end

  // One claimable entry is held back for a read that pins it in the cycle the offer is used
  // The unpin and the write end select now, but the claim comes too late for these
  // registers, so the offers with and without it are both kept and the registered claim
  // picks one next cycle.
  generate
    for (outcome = 0; outcome < CLAIM_OUTCOMES; outcome = outcome + 1) begin : g_outcome
      localparam [0:0] CLAIMED = outcome;
      wire [OFFER_SEL_W-1:0] select;

      assign select = {CLAIMED, mem_wdone_i, mem_unpin_i};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mem_free_ids_q[outcome*WBB_W+:WBB_W] <= {WBB_W{1'b0}};
          mem_frees_q[outcome] <= 1'b0;
          mem_frees2_q[outcome] <= 1'b0;
        end else begin
          mem_free_ids_q[outcome*WBB_W+:WBB_W] <= mem_offer_ids[select*WBB_W+:WBB_W];
          mem_frees_q[outcome] <= mem_en_i && mem_offer_free[select];
          mem_frees2_q[outcome] <= mem_en_i && mem_offer_free2[select];
        end
      end
    end
  endgenerate

  // Flag entries freed this cycle. The unpin arrives late, so the flag is worked out with and
  // without it, from the entry that a register names, and the unpin only selects.
  assign mem_pin_kept = mem_pin_q | mem_pin_oh;
  assign mem_freed_kept = |(~mem_claimed_d & ~mem_pin_kept & ~mem_claimable_q);
  assign mem_freed_unpin = |(~mem_claimed_d & ~(mem_pin_kept & ~mem_unpin_any) & ~mem_claimable_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_freed_q <= 1'b0;
    end else begin
      mem_freed_q <= mem_en_i && ((mem_unpin_i ? mem_freed_unpin : mem_freed_kept) ||
          (|mem_pwt_retire_i));
    end
  end

  // Pick the offer for last cycle's claim
  assign mem_free_id = mem_free_ids_q[mem_c2_valid_q*WBB_W+:WBB_W];
  assign mem_free = mem_frees_q[mem_c2_valid_q];
  assign mem_free2 = mem_frees2_q[mem_c2_valid_q];

  assign mem_wbb_free_o = mem_free && mem_pwt_free_i;
  assign mem_wbb_free2_o = mem_free2 && mem_pwt_free2_i;
  assign mem_wbb_free_id_o = mem_free_id;
  assign mem_wbb_freed_o = mem_freed_q;

  // Pick the next write address
  apl_rr_arb #(
      .NUM_REQ(NUM_WBB)
  ) u_aw_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (mem_aw_cand),
      .accept_i     (mem_aw_load),
      .grant_o      (mem_aw_grant),
      .grant_index_o(mem_aw_pick),
      .grant_valid_o(mem_aw_any)
  );

  assign mem_aw_load = mem_aw_any && (!mem_aw_valid_q || m_axi_awready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_aw_valid_q <= 1'b0;
      mem_aw_id_q <= {WBB_W{1'b0}};
    end else if (mem_aw_load) begin
      mem_aw_valid_q <= 1'b1;
      mem_aw_id_q <= mem_aw_pick;
    end else if (m_axi_awready) begin
      mem_aw_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mem_aw_load) begin
      mem_aw_line_q <= mem_line_q[mem_aw_pick*LINE_W+:LINE_W];
    end
  end

  assign mem_issue_o = mem_aw_load;
  assign mem_issue_pwt_o = mem_pwt_q[mem_aw_pick*PWT_W+:PWT_W];
  assign mem_issue_wbb_o = mem_aw_pick;

  assign m_axi_awvalid = mem_aw_valid_q;
  assign m_axi_awid = mem_aw_id_q;
  assign m_axi_awaddr = {mem_aw_line_q, {LINE_OFFSET_W{1'b0}}};
  assign m_axi_awlen = AXI_LINE_LEN;
  assign m_axi_awsize = AXI_BEAT_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;

  assign mem_written_o = mem_written_q;
  assign mem_poison_o = mem_poison_q;

  // Line of the entry written, and whether this write poisons it first
  assign mem_wr_line_o = mem_line_q[mem_wr_wbb_i*LINE_W+:LINE_W];
  assign mem_wr_new_poison_o = mem_wr_i && mem_wr_poison_i && !mem_poison_q[mem_wr_wbb_i];

endmodule
