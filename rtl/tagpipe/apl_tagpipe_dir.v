// Directory set-banks and write queue

module apl_tagpipe_dir #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS       = 2048,
    parameter integer ECC_EN     = 1
) (
    clk,
    rst_n,
    tp_rd_en_i,
    tp_rd_set_i,
    tp_cap_i,
    tp_cap_bank_i,
    tp_row_s2_o,
    tp_block_s1_i,
    tp_block_set_s1_i,
    tp_block_s2_i,
    tp_block_set_s2_i,
    tp_push_i,
    tp_push_set_i,
    tp_push_row_i,
    tp_byp_set_i,
    tp_byp_hit_o,
    tp_byp_row_o,
    tp_wq_count_o,
    tp_inject_i,
    tp_inject_ways_i,
    tp_inject_bit_a_i,
    tp_inject_bit_b_i
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);
  localparam integer TAG_W = LINE_W - SLICE_W - SET_W;

  `include "apl_dir.vh"

  localparam integer BANK_ROWS = SETS / DIR_BANKS;
  localparam integer BANK_ADDR_W = SET_W - DIR_BANK_W;

  input wire clk;
  input wire rst_n;

  // Read of this cycle, data in the next
  input wire tp_rd_en_i;
  input wire [SET_W-1:0] tp_rd_set_i;

  // Capture the read data as S1 advances
  input wire tp_cap_i;
  input wire [DIR_BANK_W-1:0] tp_cap_bank_i;
  output reg [ROW_STORE_W-1:0] tp_row_s2_o;

  // Sets whose rows were read but not yet bypassed
  input wire tp_block_s1_i;
  input wire [SET_W-1:0] tp_block_set_s1_i;
  input wire tp_block_s2_i;
  input wire [SET_W-1:0] tp_block_set_s2_i;

  // Row written by S4
  input wire tp_push_i;
  input wire [SET_W-1:0] tp_push_set_i;
  input wire [ROW_STORE_W-1:0] tp_push_row_i;

  // Bypass lookup for S3
  input wire [SET_W-1:0] tp_byp_set_i;
  output wire tp_byp_hit_o;
  output reg [ROW_DATA_W-1:0] tp_byp_row_o;

  output reg [DIR_WQ_COUNT_W-1:0] tp_wq_count_o;

  // Error injection into the next write
  input wire tp_inject_i;
  input wire [NUM_WAYS-1:0] tp_inject_ways_i;
  input wire [INJ_BIT_W-1:0] tp_inject_bit_a_i;
  input wire [INJ_BIT_W-1:0] tp_inject_bit_b_i;

  // Write queue, at most one entry per set
  reg [DIR_WQ_DEPTH-1:0] tp_wq_valid_q;
  reg [DIR_WQ_DEPTH*SET_W-1:0] tp_wq_sets_q;
  reg [ROW_STORE_W-1:0] tp_wq_row_q[0:DIR_WQ_DEPTH-1];

  wire [DIR_WQ_DEPTH-1:0] tp_push_match;
  wire [DIR_WQ_DEPTH-1:0] tp_byp_match;
  wire [DIR_WQ_DEPTH-1:0] tp_blocked;
  wire [DIR_WQ_DEPTH-1:0] tp_free_oh;
  wire [DIR_WQ_DEPTH-1:0] tp_push_oh;
  wire tp_free_found_unused;
  wire [DIR_WQ_W-1:0] tp_free_index_unused;
  reg [DIR_WQ_DEPTH-1:0] tp_drain_oh;
  wire [ROW_STORE_W-1:0] tp_flip;
  wire [DIR_BANKS-1:0] tp_bank_wr;
  wire [DIR_BANKS*DIR_WQ_DEPTH-1:0] tp_bank_drain;
  wire [DIR_BANKS-1:0] tp_inject_here;
  wire [DIR_BANKS*ROW_STORE_W-1:0] tp_bank_rdata;
  reg [ROW_STORE_W-1:0] tp_cap_rdata;
  wire tp_inject_armed;
  reg [ROW_STORE_W-1:0] tp_byp_store;

  genvar entry;
  genvar bank;
  integer index;

  // Compare queued sets with the push, the bypass and the blocked sets
  generate
    for (entry = 0; entry < DIR_WQ_DEPTH; entry = entry + 1) begin : g_match
      assign tp_push_match[entry] = tp_wq_valid_q[entry] && (tp_wq_sets_q[entry*SET_W+:SET_W] == tp_push_set_i);
      assign tp_byp_match[entry] = tp_wq_valid_q[entry] && (tp_wq_sets_q[entry*SET_W+:SET_W] == tp_byp_set_i);
      assign tp_blocked[entry] =
          (tp_block_s1_i && (tp_wq_sets_q[entry*SET_W+:SET_W] == tp_block_set_s1_i)) ||
          (tp_block_s2_i && (tp_wq_sets_q[entry*SET_W+:SET_W] == tp_block_set_s2_i));
    end
  endgenerate

  // Merge a push into the entry of its set, else take the lowest free one
  apl_low_one_hot #(
      .WIDTH(DIR_WQ_DEPTH)
  ) u_free_pick (
      .in_i     (~tp_wq_valid_q),
      .valid_o  (tp_free_found_unused),
      .one_hot_o(tp_free_oh),
      .index_o  (tp_free_index_unused)
  );

  assign tp_push_oh = (|tp_push_match) ? tp_push_match : tp_free_oh;

  // Drain the lowest eligible entry of every bank that is not read
  generate
    for (bank = 0; bank < DIR_BANKS; bank = bank + 1) begin : g_bank
      localparam [DIR_BANK_W-1:0] BANK_ID = bank;

      wire [DIR_WQ_DEPTH-1:0] bank_ready;
      wire bank_found;
      wire [DIR_WQ_DEPTH-1:0] bank_pick;
      wire [DIR_WQ_W-1:0] bank_index;
      wire bank_read;
      wire bank_en;
      wire [BANK_ADDR_W-1:0] bank_addr;
      wire [ROW_STORE_W-1:0] bank_wdata;

      for (entry = 0; entry < DIR_WQ_DEPTH; entry = entry + 1) begin : g_ready
        assign bank_ready[entry] = tp_wq_valid_q[entry] && !tp_blocked[entry] &&
            (tp_wq_sets_q[entry*SET_W+:DIR_BANK_W] == BANK_ID);
      end

      apl_low_one_hot #(
          .WIDTH(DIR_WQ_DEPTH)
      ) u_drain_pick (
          .in_i     (bank_ready),
          .valid_o  (bank_found),
          .one_hot_o(bank_pick),
          .index_o  (bank_index)
      );

      assign bank_read = tp_rd_en_i && (tp_rd_set_i[DIR_BANK_W-1:0] == BANK_ID);
      assign tp_bank_wr[bank] = bank_found && !bank_read;
      assign tp_bank_drain[bank*DIR_WQ_DEPTH+:DIR_WQ_DEPTH] = bank_pick & {DIR_WQ_DEPTH{tp_bank_wr[bank]}};
      assign bank_addr = tp_bank_wr[bank] ? tp_wq_sets_q[bank_index*SET_W+DIR_BANK_W+:BANK_ADDR_W] :
          tp_rd_set_i[SET_W-1:DIR_BANK_W];
      assign bank_en = bank_read || tp_bank_wr[bank];

      // Only the first bank written takes the injected flips
      if (bank == 0) begin : g_first
        assign tp_inject_here[bank] = tp_inject_armed && tp_bank_wr[bank];
      end else begin : g_later
        assign tp_inject_here[bank] = tp_inject_armed && tp_bank_wr[bank] && !(|tp_bank_wr[bank-1:0]);
      end

      assign bank_wdata = tp_wq_row_q[bank_index] ^ (tp_inject_here[bank] ? tp_flip : {ROW_STORE_W{1'b0}});

      apl_ram_sp #(
          .WIDTH(ROW_STORE_W),
          .DEPTH(BANK_ROWS)
      ) u_ram (
          .clk    (clk),
          .en_i   (bank_en),
          .we_i   (tp_bank_wr[bank]),
          .addr_i (bank_addr),
          .wdata_i(bank_wdata),
          .rdata_o(tp_bank_rdata[bank*ROW_STORE_W+:ROW_STORE_W])
      );
    end
  endgenerate

  // Entries leaving the queue this cycle
  always @* begin
    tp_drain_oh = {DIR_WQ_DEPTH{1'b0}};
    for (index = 0; index < DIR_BANKS; index = index + 1) begin
      tp_drain_oh = tp_drain_oh | tp_bank_drain[index*DIR_WQ_DEPTH+:DIR_WQ_DEPTH];
    end
  end

  // Queue state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_wq_valid_q <= {DIR_WQ_DEPTH{1'b0}};
    end else begin
      tp_wq_valid_q <= (tp_wq_valid_q & ~tp_drain_oh) | (tp_push_i ? tp_push_oh : {DIR_WQ_DEPTH{1'b0}});
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < DIR_WQ_DEPTH; index = index + 1) begin
      if (tp_push_i && tp_push_oh[index]) begin
        tp_wq_sets_q[index*SET_W+:SET_W] <= tp_push_set_i;
        tp_wq_row_q[index] <= tp_push_row_i;
      end
    end
  end

  // Occupancy for admission at S0
  always @* begin
    tp_wq_count_o = {DIR_WQ_COUNT_W{1'b0}};
    for (index = 0; index < DIR_WQ_DEPTH; index = index + 1) begin
      tp_wq_count_o = tp_wq_count_o + {{(DIR_WQ_COUNT_W - 1) {1'b0}}, tp_wq_valid_q[index]};
    end
  end

  // Bypass the queued row of a set
  assign tp_byp_hit_o = |tp_byp_match;

  always @* begin
    tp_byp_store = {ROW_STORE_W{1'b0}};
    for (index = 0; index < DIR_WQ_DEPTH; index = index + 1) begin
      tp_byp_store = tp_byp_store | (tp_wq_row_q[index] & {ROW_STORE_W{tp_byp_match[index]}});
    end
  end

  // Strip the check bits, which a queued row has right
  always @* begin
    for (index = 0; index < NUM_WAYS; index = index + 1) begin
      tp_byp_row_o[index*WAY_DATA_W+:WAY_DATA_W] = tp_byp_store[index*WAY_STORE_W+:WAY_DATA_W];
    end
  end

  // Register the read row of the bank S1 read
  always @* begin
    tp_cap_rdata = {ROW_STORE_W{1'b0}};
    for (index = 0; index < DIR_BANKS; index = index + 1) begin
      if (tp_cap_bank_i == index[DIR_BANK_W-1:0]) begin
        tp_cap_rdata = tp_bank_rdata[index*ROW_STORE_W+:ROW_STORE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (tp_cap_i) begin
      tp_row_s2_o <= tp_cap_rdata;
    end
  end

  // Injection, armed until the next row write
  generate
    if (ECC_EN != 0) begin : g_inject
      reg tp_inject_armed_q;
      reg [NUM_WAYS-1:0] tp_inject_ways_q;
      reg [INJ_BIT_W-1:0] tp_inject_bit_a_q;
      reg [INJ_BIT_W-1:0] tp_inject_bit_b_q;
      genvar way;
      genvar position;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tp_inject_armed_q <= 1'b0;
          tp_inject_ways_q  <= {NUM_WAYS{1'b0}};
          tp_inject_bit_a_q <= {INJ_BIT_W{1'b0}};
          tp_inject_bit_b_q <= {INJ_BIT_W{1'b0}};
        end else if (tp_inject_i) begin
          tp_inject_armed_q <= 1'b1;
          tp_inject_ways_q  <= tp_inject_ways_i;
          tp_inject_bit_a_q <= tp_inject_bit_a_i;
          tp_inject_bit_b_q <= tp_inject_bit_b_i;
        end else if (|tp_inject_here) begin
          tp_inject_armed_q <= 1'b0;
        end
      end

      assign tp_inject_armed = tp_inject_armed_q;

      for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_way
        for (position = 0; position < WAY_STORE_W; position = position + 1) begin : g_bit
          localparam [INJ_BIT_W-1:0] BIT_ID = position;
          assign tp_flip[way*WAY_STORE_W+position] = tp_inject_ways_q[way] &&
              ((tp_inject_bit_a_q == BIT_ID) || (tp_inject_bit_b_q == BIT_ID));
        end
      end
    end else begin : g_no_inject
      wire tp_inject_unused;

      assign tp_inject_unused = ^{tp_inject_i, tp_inject_ways_i, tp_inject_bit_a_i,
          tp_inject_bit_b_i};
      assign tp_inject_armed = 1'b0;
      assign tp_flip = {ROW_STORE_W{1'b0}};
    end
  endgenerate

endmodule
