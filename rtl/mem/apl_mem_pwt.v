// Pending-write table

module apl_mem_pwt (
    clk,
    rst_n,
    mem_en_i,
    mem_claim_i,
    mem_claim_line_i,
    mem_claim_wbb_i,
    mem_pwt_free_id_o,
    mem_pwt_free_o,
    mem_pwt_free2_o,
    mem_issue_i,
    mem_issue_pwt_i,
    mem_issue_wbb_i,
    mem_cancel_i,
    mem_cancel_pwt_i,
    mem_pwt_valid_o,
    mem_pwt_retire_o,
    mem_pwt_replied_o,
    mem_pwt_fail_o,
    mem_ret_valid_o,
    mem_ret_line_o,
    mem_ret_err_o,
    mem_keep_i,
    mem_keep_line_i,
    mem_okay_valid_o,
    mem_okay_line_o,
    mem_look_line_i,
    mem_look_eq_o,
    mem_job_line_i,
    mem_job_eq_o,
    mem_claim_eq_o,
    mem_berr_valid_o,
    mem_berr_line_o,
    mem_berr_ready_i,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer PWT_W = $clog2(NUM_PWT);
  localparam integer SEQ_W = PWT_W;
  localparam integer PWT_COUNT_W = PWT_W + 1;
  localparam [PWT_COUNT_W-1:0] PWT_TWO = 2;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire mem_en_i;

  // Allocation at claim
  input wire mem_claim_i;
  input wire [LINE_W-1:0] mem_claim_line_i;
  input wire [WBB_W-1:0] mem_claim_wbb_i;
  output wire [PWT_W-1:0] mem_pwt_free_id_o;
  output wire mem_pwt_free_o;
  output wire mem_pwt_free2_o;

  // Write address issue and cancel
  input wire mem_issue_i;
  input wire [PWT_W-1:0] mem_issue_pwt_i;
  input wire [WBB_W-1:0] mem_issue_wbb_i;
  input wire mem_cancel_i;
  input wire [PWT_W-1:0] mem_cancel_pwt_i;

  // Table state
  output wire [NUM_PWT-1:0] mem_pwt_valid_o;
  output wire [NUM_PWT-1:0] mem_pwt_retire_o;
  output wire [NUM_PWT-1:0] mem_pwt_replied_o;
  output wire [NUM_PWT-1:0] mem_pwt_fail_o;

  // Retirement of one entry, a cycle after it leaves the table
  output wire mem_ret_valid_o;
  output wire [LINE_W-1:0] mem_ret_line_o;
  output wire mem_ret_err_o;

  // Poisoned buffer line, which keeps every pending write of the line from clearing it
  input wire mem_keep_i;
  input wire [LINE_W-1:0] mem_keep_line_i;

  // Write of sound data answered OKAY, a cycle after it leaves the table
  output wire mem_okay_valid_o;
  output wire [LINE_W-1:0] mem_okay_line_o;

  // Line compares
  input wire [LINE_W-1:0] mem_look_line_i;
  output wire [NUM_PWT-1:0] mem_look_eq_o;
  input wire [LINE_W-1:0] mem_job_line_i;
  output wire [NUM_PWT-1:0] mem_job_eq_o;
  output wire [NUM_PWT-1:0] mem_claim_eq_o;

  // Write error report
  output wire mem_berr_valid_o;
  output wire [LINE_W-1:0] mem_berr_line_o;
  input wire mem_berr_ready_i;

  // AXI write response
  input wire [AXI_WID_W-1:0] m_axi_bid;
  input wire [AXI_RESP_W-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  // Entries
  reg [NUM_PWT-1:0] mem_valid_q;
  reg [NUM_PWT-1:0] mem_issued_q;
  reg [NUM_PWT*LINE_W-1:0] mem_line_q;
  reg [NUM_PWT*WBB_W-1:0] mem_wbb_q;
  reg [NUM_PWT*SEQ_W-1:0] mem_seq_q;
  reg [NUM_PWT-1:0] mem_keep_q;

  // Issue and response order per write ID
  reg [NUM_WBB*SEQ_W-1:0] mem_aw_seq_q;
  reg [NUM_WBB*SEQ_W-1:0] mem_b_seq_q;

  // Free entry offered to the next claim
  reg [PWT_W-1:0] mem_free_id_q;
  reg mem_free_q;
  reg mem_free2_q;

  // Write response pipeline
  reg mem_b1_valid_q;
  reg mem_b1_new_q;
  reg [WBB_W-1:0] mem_b1_id_q;
  reg [SEQ_W-1:0] mem_b1_seq_q;
  reg mem_b1_err_q;
  reg mem_b2_valid_q;
  reg [NUM_PWT-1:0] mem_b2_match_q;
  reg mem_b2_err_q;

  // Cancel held for its retirement cycle
  reg mem_cancel_valid_q;
  reg [NUM_PWT-1:0] mem_cancel_held_q;

  // Retirement announcement
  reg mem_ret_valid_q;
  reg [LINE_W-1:0] mem_ret_line_q;
  reg mem_ret_err_q;
  reg mem_okay_valid_q;

  wire [NUM_PWT-1:0] mem_alloc;
  wire [NUM_PWT-1:0] mem_issue;
  wire [NUM_PWT-1:0] mem_cancel;
  wire [NUM_PWT-1:0] mem_retire;
  wire [NUM_PWT-1:0] mem_valid_d;
  wire [NUM_PWT-1:0] mem_offer_oh;
  wire [NUM_PWT-1:0] mem_free_base;
  wire [NUM_PWT-1:0] mem_free_claimed;
  wire mem_free_base_any;
  wire mem_free_claimed_any;
  wire [PWT_W-1:0] mem_free_base_id;
  wire [PWT_W-1:0] mem_free_claimed_id;
  wire mem_free_any;
  wire mem_free2_any;
  wire [PWT_W-1:0] mem_free_id_d;
  wire [NUM_PWT-1:0] mem_b1_match;
  wire mem_b_accept;
  wire mem_b1_move;
  wire mem_b2_move;
  wire [NUM_PWT-1:0] mem_ret_pick;
  reg [LINE_W-1:0] mem_ret_line_or;
  wire [SEQ_W-1:0] mem_b_seq_sel;

  wire mem_claim_look_eq;
  wire mem_claim_job_eq;
  wire [NUM_PWT-1:0] mem_keep_set;
  wire mem_b2_keep;

  genvar entry;
  genvar id;
  integer bit_index;

  function automatic [PWT_COUNT_W-1:0] count_ones;
    input [NUM_PWT-1:0] bits;
    integer index;
    begin
      count_ones = {PWT_COUNT_W{1'b0}};
      for (index = 0; index < NUM_PWT; index = index + 1) begin
        count_ones = count_ones + {{(PWT_COUNT_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  // Decode this cycle's events
  assign mem_alloc = mem_claim_i ? ({{(NUM_PWT - 1) {1'b0}}, 1'b1} << mem_free_id_q) :
      {NUM_PWT{1'b0}};
  assign mem_issue = mem_issue_i ? ({{(NUM_PWT - 1) {1'b0}}, 1'b1} << mem_issue_pwt_i) :
      {NUM_PWT{1'b0}};
  assign mem_cancel = mem_cancel_i ? ({{(NUM_PWT - 1) {1'b0}}, 1'b1} << mem_cancel_pwt_i) :
      {NUM_PWT{1'b0}};
  assign mem_retire = (mem_b2_move ? mem_b2_match_q : {NUM_PWT{1'b0}}) | mem_cancel_held_q;
  assign mem_valid_d = (mem_valid_q | mem_alloc) & ~mem_retire;

  // Compare the claimed line once for every entry it may take
  assign mem_claim_look_eq = (mem_claim_line_i == mem_look_line_i);
  assign mem_claim_job_eq = (mem_claim_line_i == mem_job_line_i);

  // Per-entry state and line compares
  generate
    for (entry = 0; entry < NUM_PWT; entry = entry + 1) begin : g_entry
      wire [LINE_W-1:0] entry_line;

      assign entry_line = mem_line_q[entry*LINE_W+:LINE_W];

      // Compare against the lines of the next cycle, so results registered now stay exact
      // The claim arrives late, so it selects between compares that are already made.
      assign mem_look_eq_o[entry] = mem_alloc[entry] ? mem_claim_look_eq : (entry_line == mem_look_line_i);
      assign mem_job_eq_o[entry] = mem_alloc[entry] ? mem_claim_job_eq : (entry_line == mem_job_line_i);

      // The entry taken by this claim is not an older write of the line
      assign mem_claim_eq_o[entry] = !mem_alloc[entry] && (entry_line == mem_claim_line_i);

      // Mark a write of the line pending when a poisoned buffer line enters
      assign mem_keep_set[entry] = mem_keep_i && mem_valid_q[entry] && (entry_line == mem_keep_line_i);

      assign mem_b1_match[entry] = mem_valid_q[entry] && mem_issued_q[entry] &&
          (mem_wbb_q[entry*WBB_W+:WBB_W] == mem_b1_id_q) &&
          (mem_seq_q[entry*SEQ_W+:SEQ_W] == mem_b1_seq_q);

      // Track allocation and issue
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mem_valid_q[entry]  <= 1'b0;
          mem_issued_q[entry] <= 1'b0;
          mem_keep_q[entry]   <= 1'b0;
        end else begin
          mem_valid_q[entry] <= mem_valid_d[entry];
          if (mem_alloc[entry]) begin
            mem_issued_q[entry] <= 1'b0;
          end else if (mem_issue[entry]) begin
            mem_issued_q[entry] <= 1'b1;
          end
          if (mem_alloc[entry]) begin
            mem_keep_q[entry] <= 1'b0;
          end else if (mem_keep_set[entry]) begin
            mem_keep_q[entry] <= 1'b1;
          end
        end
      end

      // Record line, write ID and issue order
      always @(posedge clk) begin
        if (mem_alloc[entry]) begin
          mem_line_q[entry*LINE_W+:LINE_W] <= mem_claim_line_i;
          mem_wbb_q[entry*WBB_W+:WBB_W] <= mem_claim_wbb_i;
        end
        if (mem_issue[entry]) begin
          mem_seq_q[entry*SEQ_W+:SEQ_W] <= mem_aw_seq_q[mem_issue_wbb_i*SEQ_W+:SEQ_W];
        end
      end
    end
  endgenerate

  // Count issues and responses per write ID
  generate
    for (id = 0; id < NUM_WBB; id = id + 1) begin : g_id
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mem_aw_seq_q[id*SEQ_W+:SEQ_W] <= {SEQ_W{1'b0}};
          mem_b_seq_q[id*SEQ_W+:SEQ_W]  <= {SEQ_W{1'b0}};
        end else begin
          if (mem_issue_i && (mem_issue_wbb_i == id)) begin
            mem_aw_seq_q[id*SEQ_W+:SEQ_W] <= mem_aw_seq_q[id*SEQ_W+:SEQ_W] + SEQ_ONE;
          end
          if (mem_b_accept && (m_axi_bid == id)) begin
            mem_b_seq_q[id*SEQ_W+:SEQ_W] <= mem_b_seq_q[id*SEQ_W+:SEQ_W] + SEQ_ONE;
          end
        end
      end
    end
  endgenerate

  // Offer the lowest free entry
  // The claim arrives late, so the offer is worked out both without it and with the entry on
  // offer taken, and the claim selects.
  assign mem_offer_oh = {{(NUM_PWT - 1) {1'b0}}, 1'b1} << mem_free_id_q;
  assign mem_free_base = ~(mem_valid_q & ~mem_retire);
  assign mem_free_claimed = mem_free_base & ~(mem_offer_oh & ~mem_retire);

  apl_prio_enc #(
      .WIDTH(NUM_PWT)
  ) u_free_enc (
      .in_i   (mem_free_base),
      .valid_o(mem_free_base_any),
      .index_o(mem_free_base_id)
  );

  apl_prio_enc #(
      .WIDTH(NUM_PWT)
  ) u_free_claimed_enc (
      .in_i   (mem_free_claimed),
      .valid_o(mem_free_claimed_any),
      .index_o(mem_free_claimed_id)
  );

  assign mem_free_any = mem_claim_i ? mem_free_claimed_any : mem_free_base_any;
  assign mem_free_id_d = mem_claim_i ? mem_free_claimed_id : mem_free_base_id;
  assign mem_free2_any = mem_claim_i ? (count_ones(mem_free_claimed) >= PWT_TWO) :
      (count_ones(mem_free_base) >= PWT_TWO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_free_id_q <= {PWT_W{1'b0}};
      mem_free_q <= 1'b0;
      mem_free2_q <= 1'b0;
    end else begin
      mem_free_id_q <= mem_free_id_d;
      mem_free_q <= mem_en_i && mem_free_any;
      mem_free2_q <= mem_en_i && mem_free2_any;
    end
  end

  // Retire a cancel one cycle after it arrives, holding the response pipeline for that cycle
  // Waiting trackers learn of a retirement only from the announcement, which carries one line
  // a cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_cancel_valid_q <= 1'b0;
      mem_cancel_held_q  <= {NUM_PWT{1'b0}};
    end else begin
      mem_cancel_valid_q <= mem_cancel_i;
      mem_cancel_held_q  <= mem_cancel;
    end
  end

  // Match a response to the oldest write of its ID
  assign mem_b2_move   = mem_b2_valid_q && !mem_cancel_valid_q && !(mem_b2_err_q && !mem_berr_ready_i);
  assign mem_b1_move   = mem_b1_valid_q && (!mem_b2_valid_q || mem_b2_move);
  assign m_axi_bready  = mem_en_i && (!mem_b1_valid_q || mem_b1_move);
  assign mem_b_accept  = m_axi_bvalid && m_axi_bready;
  assign mem_b_seq_sel = mem_b_seq_q[m_axi_bid*SEQ_W+:SEQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_b1_valid_q <= 1'b0;
      mem_b1_new_q <= 1'b0;
      mem_b1_id_q <= {WBB_W{1'b0}};
      mem_b1_seq_q <= {SEQ_W{1'b0}};
      mem_b1_err_q <= 1'b0;
      mem_b2_valid_q <= 1'b0;
      mem_b2_match_q <= {NUM_PWT{1'b0}};
      mem_b2_err_q <= 1'b0;
    end else begin
      mem_b1_new_q <= mem_b_accept;
      if (mem_b_accept) begin
        mem_b1_valid_q <= 1'b1;
        mem_b1_id_q <= m_axi_bid;
        mem_b1_seq_q <= mem_b_seq_sel;
        mem_b1_err_q <= (m_axi_bresp == AXI_RESP_SLVERR) || (m_axi_bresp == AXI_RESP_DECERR);
      end else if (mem_b1_move) begin
        mem_b1_valid_q <= 1'b0;
      end
      if (mem_b1_move) begin
        mem_b2_valid_q <= 1'b1;
        mem_b2_match_q <= mem_b1_match;
        mem_b2_err_q   <= mem_b1_err_q;
      end else if (mem_b2_move) begin
        mem_b2_valid_q <= 1'b0;
      end
    end
  end

  // Select the line of the retiring entry
  assign mem_ret_pick = mem_cancel_valid_q ? mem_cancel_held_q : mem_b2_match_q;

  always @(*) begin
    mem_ret_line_or = {LINE_W{1'b0}};
    for (bit_index = 0; bit_index < NUM_PWT; bit_index = bit_index + 1) begin
      mem_ret_line_or = mem_ret_line_or |
          ({LINE_W{mem_ret_pick[bit_index]}} & mem_line_q[bit_index*LINE_W+:LINE_W]);
    end
  end

  assign mem_berr_valid_o = mem_b2_valid_q && mem_b2_err_q && !mem_cancel_valid_q;
  assign mem_berr_line_o = mem_ret_line_or;

  // Announce each retirement with its line and result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_ret_valid_q <= 1'b0;
      mem_ret_err_q   <= 1'b0;
    end else begin
      mem_ret_valid_q <= mem_cancel_valid_q || mem_b2_move;
      mem_ret_err_q   <= !mem_cancel_valid_q && mem_b2_move && mem_b2_err_q;
    end
  end

  // Report a write of sound data answered OKAY, for the poisoned-line table
  // A mark made in this cycle counts, because its poisoned line enters the table only now.
  assign mem_b2_keep = |(mem_b2_match_q & (mem_keep_q | mem_keep_set));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_okay_valid_q <= 1'b0;
    end else begin
      mem_okay_valid_q <= mem_b2_move && !mem_b2_err_q && !mem_b2_keep;
    end
  end

  always @(posedge clk) begin
    if (mem_cancel_valid_q || mem_b2_move) begin
      mem_ret_line_q <= mem_ret_line_or;
    end
  end

  assign mem_ret_valid_o = mem_ret_valid_q;
  assign mem_ret_line_o = mem_ret_line_q;
  assign mem_ret_err_o = mem_ret_err_q;
  assign mem_okay_valid_o = mem_okay_valid_q;
  assign mem_okay_line_o = mem_ret_line_q;

  assign mem_pwt_free_id_o = mem_free_id_q;
  assign mem_pwt_free_o = mem_free_q;
  assign mem_pwt_free2_o = mem_free2_q;
  assign mem_pwt_valid_o = mem_valid_q;
  assign mem_pwt_retire_o = mem_retire;

  // Entries answered two or more cycles ago that have not retired yet
  assign mem_pwt_replied_o = ((mem_b1_valid_q && !mem_b1_new_q) ? mem_b1_match : {NUM_PWT{1'b0}}) |
      (mem_b2_valid_q ? mem_b2_match_q : {NUM_PWT{1'b0}});

  // Entries retiring with an error response
  assign mem_pwt_fail_o = (mem_b2_move && mem_b2_err_q) ? mem_b2_match_q : {NUM_PWT{1'b0}};

endmodule
