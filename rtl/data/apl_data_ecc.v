// Data SECDED check, scrub and injection

module apl_data_ecc #(
    parameter integer SETS   = 2048,
    parameter integer ECC_EN = 1
) (
    clk,
    rst_n,
    dt_rd_valid_s1_i,
    dt_rd_bank_s1_i,
    dt_rd_row_s1_i,
    dt_rd_valid_s2_i,
    dt_rd_bank_s2_i,
    dt_rd_row_s2_i,
    dt_rd_set_s2_i,
    dt_rd_way_s2_i,
    dt_rd_row_data_s2_i,
    dt_rd_data_s2_o,
    dt_rd_double_s2_o,
    dt_fill_claim_i,
    dt_fill_row_i,
    dt_in_claim_i,
    dt_in_row_i,
    dt_fill_write_i,
    dt_in_write_i,
    dt_scrub_grant_i,
    dt_scrub_valid_o,
    dt_scrub_bank_o,
    dt_scrub_row_o,
    dt_scrub_data_o,
    dt_fill_flip_o,
    dt_in_flip_o,
    dt_ecc_valid_o,
    dt_ecc_double_o,
    dt_ecc_set_o,
    dt_ecc_way_o,
    dt_ecc_syndrome_o,
    rg_inject_valid_i,
    dt_inject_ready_o,
    rg_inject_pos0_i,
    rg_inject_pos1_i,
    rg_inject_two_i,
    rg_inject_pos2_i,
    rg_inject_three_i
);

  `include "apl_cfg.vh"

  localparam integer SET_W = $clog2(SETS);
  localparam integer ROW_ADDR_W = SET_W + WAY_W + BEAT_W - BANK_W;
  localparam integer CHECK_BITS = (ECC_EN != 0) ? DATA_ECC_W : 0;
  localparam integer ROW_W = DATA_W + CHECK_BITS;
  localparam integer ECC_WORDS = DATA_W / ECC_WORD_W;
  localparam integer INJ_POS_W = $clog2(DATA_W + DATA_ECC_W);

  input wire clk;
  input wire rst_n;
  input wire dt_rd_valid_s1_i;
  input wire [BANK_W-1:0] dt_rd_bank_s1_i;
  input wire [ROW_ADDR_W-1:0] dt_rd_row_s1_i;
  input wire dt_rd_valid_s2_i;
  input wire [BANK_W-1:0] dt_rd_bank_s2_i;
  input wire [ROW_ADDR_W-1:0] dt_rd_row_s2_i;
  input wire [SET_W-1:0] dt_rd_set_s2_i;
  input wire [WAY_W-1:0] dt_rd_way_s2_i;
  input wire [ROW_W-1:0] dt_rd_row_data_s2_i;
  output wire [DATA_W-1:0] dt_rd_data_s2_o;
  output wire dt_rd_double_s2_o;
  input wire [NUM_BANKS-1:0] dt_fill_claim_i;
  input wire [ROW_ADDR_W-1:0] dt_fill_row_i;
  input wire [NUM_BANKS-1:0] dt_in_claim_i;
  input wire [ROW_ADDR_W-1:0] dt_in_row_i;
  input wire dt_fill_write_i;
  input wire dt_in_write_i;
  input wire dt_scrub_grant_i;
  output wire dt_scrub_valid_o;
  output wire [BANK_W-1:0] dt_scrub_bank_o;
  output wire [ROW_ADDR_W-1:0] dt_scrub_row_o;
  output wire [ROW_W-1:0] dt_scrub_data_o;
  output wire [ROW_W-1:0] dt_fill_flip_o;
  output wire [ROW_W-1:0] dt_in_flip_o;
  output wire dt_ecc_valid_o;
  output wire dt_ecc_double_o;
  output wire [SET_W-1:0] dt_ecc_set_o;
  output wire [WAY_W-1:0] dt_ecc_way_o;
  output wire [ECC_CHECK_W-1:0] dt_ecc_syndrome_o;
  input wire rg_inject_valid_i;
  output wire dt_inject_ready_o;
  input wire [INJ_POS_W-1:0] rg_inject_pos0_i;
  input wire [INJ_POS_W-1:0] rg_inject_pos1_i;
  input wire rg_inject_two_i;
  input wire [INJ_POS_W-1:0] rg_inject_pos2_i;
  input wire rg_inject_three_i;

  genvar word;
  genvar bit_index;

  generate
    if (ECC_EN != 0) begin : g_ecc

      wire    [            ECC_WORDS-1:0] dt_word_single;
      wire    [            ECC_WORDS-1:0] dt_word_double;
      wire    [               DATA_W-1:0] dt_fixed_data;
      wire    [           CHECK_BITS-1:0] dt_fixed_check;
      wire                                dt_single;
      wire                                dt_double;
      wire                                dt_s1_hit;
      wire                                dt_s2_hit;
      wire                                dt_scrub_hit;
      wire                                dt_scrub_load;
      wire    [                ROW_W-1:0] dt_inject_mask;
      wire                                dt_inject_in;
      wire                                dt_inject_fill;
      reg                                 dt_kill_s2_q;
      reg                                 dt_scrub_valid_q;
      reg     [               BANK_W-1:0] dt_scrub_bank_q;
      reg     [           ROW_ADDR_W-1:0] dt_scrub_row_q;
      reg     [                ROW_W-1:0] dt_scrub_data_q;
      reg                                 dt_inject_valid_q;
      reg     [            INJ_POS_W-1:0] dt_inject_pos0_q;
      reg     [            INJ_POS_W-1:0] dt_inject_pos1_q;
      reg                                 dt_inject_two_q;
      reg     [            INJ_POS_W-1:0] dt_inject_pos2_q;
      reg                                 dt_inject_three_q;
      reg                                 dt_ecc_valid_q;
      reg                                 dt_ecc_double_q;
      reg     [                SET_W-1:0] dt_ecc_set_q;
      reg     [                WAY_W-1:0] dt_ecc_way_q;
      reg     [          ECC_CHECK_W-1:0] dt_ecc_syndrome_q;
      wire    [ECC_WORDS*ECC_CHECK_W-1:0] dt_word_syndrome;
      reg     [          ECC_CHECK_W-1:0] dt_first_syndrome;
      integer                             dt_scan;

      // Decode each word of the registered beat
      for (word = 0; word < ECC_WORDS; word = word + 1) begin : g_word
        apl_secded_dec #(
            .WIDTH  (ECC_WORD_W),
            .CHECK_W(ECC_CHECK_W)
        ) u_dec (
            .data_i(dt_rd_row_data_s2_i[word*ECC_WORD_W+:ECC_WORD_W]),
            .check_i(dt_rd_row_data_s2_i[DATA_W+word*ECC_CHECK_W+:ECC_CHECK_W]),
            .data_o(dt_fixed_data[word*ECC_WORD_W+:ECC_WORD_W]),
            .check_o(dt_fixed_check[word*ECC_CHECK_W+:ECC_CHECK_W]),
            .single_o(dt_word_single[word]),
            .double_o(dt_word_double[word]),
            .syndrome_o(dt_word_syndrome[word*ECC_CHECK_W+:ECC_CHECK_W])
        );
      end

      // Keep the syndrome of the lowest damaged word
      always @* begin
        dt_first_syndrome = {ECC_CHECK_W{1'b0}};
        for (dt_scan = ECC_WORDS - 1; dt_scan >= 0; dt_scan = dt_scan - 1) begin
          if (dt_word_syndrome[dt_scan*ECC_CHECK_W+:ECC_CHECK_W] != {ECC_CHECK_W{1'b0}}) begin
            dt_first_syndrome = dt_word_syndrome[dt_scan*ECC_CHECK_W+:ECC_CHECK_W];
          end
        end
      end

      assign dt_double = |dt_word_double;
      assign dt_single = (|dt_word_single) && !dt_double;
      assign dt_rd_data_s2_o = dt_fixed_data;
      assign dt_rd_double_s2_o = dt_double;

      // A scrub must not land on a row written since its read, so track writes to it
      assign dt_s1_hit = (dt_fill_claim_i[dt_rd_bank_s1_i] && (dt_fill_row_i == dt_rd_row_s1_i)) ||
          (dt_in_claim_i[dt_rd_bank_s1_i] && (dt_in_row_i == dt_rd_row_s1_i));
      assign dt_s2_hit = (dt_fill_claim_i[dt_rd_bank_s2_i] && (dt_fill_row_i == dt_rd_row_s2_i)) ||
          (dt_in_claim_i[dt_rd_bank_s2_i] && (dt_in_row_i == dt_rd_row_s2_i));
      assign dt_scrub_hit = (dt_fill_claim_i[dt_scrub_bank_q] && (dt_fill_row_i == dt_scrub_row_q)) ||
          (dt_in_claim_i[dt_scrub_bank_q] && (dt_in_row_i == dt_scrub_row_q));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_kill_s2_q <= 1'b0;
        end else begin
          dt_kill_s2_q <= dt_rd_valid_s1_i && dt_s1_hit;
        end
      end

      // Hold one corrected beat for write-back, dropping further ones while it waits
      assign dt_scrub_load = dt_rd_valid_s2_i && dt_single && !dt_kill_s2_q && !dt_s2_hit &&
          (!dt_scrub_valid_q || dt_scrub_grant_i);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_scrub_valid_q <= 1'b0;
        end else if (dt_scrub_load) begin
          dt_scrub_valid_q <= 1'b1;
        end else if (dt_scrub_grant_i || dt_scrub_hit) begin
          dt_scrub_valid_q <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (dt_scrub_load) begin
          dt_scrub_bank_q <= dt_rd_bank_s2_i;
          dt_scrub_row_q  <= dt_rd_row_s2_i;
          dt_scrub_data_q <= {dt_fixed_check, dt_fixed_data};
        end
      end

      assign dt_scrub_valid_o = dt_scrub_valid_q;
      assign dt_scrub_bank_o  = dt_scrub_bank_q;
      assign dt_scrub_row_o   = dt_scrub_row_q;
      assign dt_scrub_data_o  = dt_scrub_data_q;

      // Report every corrected or uncorrectable beat
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_ecc_valid_q <= 1'b0;
        end else begin
          dt_ecc_valid_q <= dt_rd_valid_s2_i && (dt_single || dt_double);
        end
      end

      always @(posedge clk) begin
        if (dt_rd_valid_s2_i) begin
          dt_ecc_double_q <= dt_double;
          dt_ecc_set_q <= dt_rd_set_s2_i;
          dt_ecc_way_q <= dt_rd_way_s2_i;
          dt_ecc_syndrome_q <= dt_first_syndrome;
        end
      end

      assign dt_ecc_valid_o = dt_ecc_valid_q;
      assign dt_ecc_double_o = dt_ecc_double_q;
      assign dt_ecc_set_o = dt_ecc_set_q;
      assign dt_ecc_way_o = dt_ecc_way_q;
      assign dt_ecc_syndrome_o = dt_ecc_syndrome_q;

      // Take one injection request and flip its bits in the next array write,
      // the inbound path first when both write in one cycle
      assign dt_inject_ready_o = !dt_inject_valid_q;
      assign dt_inject_in = dt_inject_valid_q && dt_in_write_i;
      assign dt_inject_fill = dt_inject_valid_q && dt_fill_write_i && !dt_in_write_i;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_inject_valid_q <= 1'b0;
        end else if (rg_inject_valid_i && dt_inject_ready_o) begin
          dt_inject_valid_q <= 1'b1;
        end else if (dt_inject_in || dt_inject_fill) begin
          dt_inject_valid_q <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (rg_inject_valid_i && dt_inject_ready_o) begin
          dt_inject_pos0_q  <= rg_inject_pos0_i;
          dt_inject_pos1_q  <= rg_inject_pos1_i;
          dt_inject_two_q   <= rg_inject_two_i;
          dt_inject_pos2_q  <= rg_inject_pos2_i;
          dt_inject_three_q <= rg_inject_three_i;
        end
      end

      for (bit_index = 0; bit_index < ROW_W; bit_index = bit_index + 1) begin : g_mask
        localparam integer POSITION = bit_index;

        assign dt_inject_mask[bit_index] = (dt_inject_pos0_q == POSITION[INJ_POS_W-1:0]) ||
            (dt_inject_two_q && (dt_inject_pos1_q == POSITION[INJ_POS_W-1:0])) ||
            (dt_inject_three_q && (dt_inject_pos2_q == POSITION[INJ_POS_W-1:0]));
      end

      assign dt_in_flip_o   = dt_inject_in ? dt_inject_mask : {ROW_W{1'b0}};
      assign dt_fill_flip_o = dt_inject_fill ? dt_inject_mask : {ROW_W{1'b0}};

    end else begin : g_plain

      // Pass data through and drop injections
      wire dt_ecc_unused;

      assign dt_ecc_unused = ^{
        dt_rd_valid_s1_i,
        dt_rd_bank_s1_i,
        dt_rd_row_s1_i,
        dt_rd_valid_s2_i,
        dt_rd_bank_s2_i,
        dt_rd_row_s2_i,
        dt_rd_set_s2_i,
        dt_rd_way_s2_i,
        dt_fill_claim_i,
        dt_fill_row_i,
        dt_in_claim_i,
        dt_in_row_i,
        dt_fill_write_i,
        dt_in_write_i,
        dt_scrub_grant_i,
        rg_inject_valid_i,
        rg_inject_pos0_i,
        rg_inject_pos1_i,
        rg_inject_two_i,
        rg_inject_pos2_i,
        rg_inject_three_i,
        clk,
        rst_n
      };

      assign dt_rd_data_s2_o = dt_rd_row_data_s2_i;
      assign dt_rd_double_s2_o = 1'b0;
      assign dt_scrub_valid_o = 1'b0;
      assign dt_scrub_bank_o = {BANK_W{1'b0}};
      assign dt_scrub_row_o = {ROW_ADDR_W{1'b0}};
      assign dt_scrub_data_o = {ROW_W{1'b0}};
      assign dt_fill_flip_o = {ROW_W{1'b0}};
      assign dt_in_flip_o = {ROW_W{1'b0}};
      assign dt_ecc_valid_o = 1'b0;
      assign dt_ecc_double_o = 1'b0;
      assign dt_ecc_set_o = {SET_W{1'b0}};
      assign dt_ecc_way_o = {WAY_W{1'b0}};
      assign dt_ecc_syndrome_o = {ECC_CHECK_W{1'b0}};
      assign dt_inject_ready_o = 1'b1;

    end
  endgenerate

endmodule
