// Data banks with write encode

module apl_data_array #(
    parameter integer SETS   = 2048,
    parameter integer ECC_EN = 1
) (
    clk,
    dt_rd_claim_i,
    dt_rd_row_i,
    dt_fill_claim_i,
    dt_fill_row_i,
    dt_fill_data_i,
    dt_fill_flip_i,
    dt_in_claim_i,
    dt_in_row_i,
    dt_in_data_i,
    dt_in_flip_i,
    dt_amo_write_i,
    dt_amo_row_data_i,
    dt_scrub_claim_i,
    dt_scrub_row_i,
    dt_scrub_data_i,
    dt_rd_valid_s1_i,
    dt_rd_bank_s1_i,
    dt_rd_data_s2_o
);

  `include "apl_cfg.vh"

  localparam integer SET_W = $clog2(SETS);
  localparam integer ROW_ADDR_W = SET_W + WAY_W + BEAT_W - BANK_W;
  localparam integer BANK_ROWS = SETS * NUM_WAYS * BEATS_PER_LINE / NUM_BANKS;
  localparam integer CHECK_BITS = (ECC_EN != 0) ? DATA_ECC_W : 0;
  localparam integer ROW_W = DATA_W + CHECK_BITS;
  localparam integer ECC_WORDS = DATA_W / ECC_WORD_W;

  input wire clk;
  input wire [NUM_BANKS-1:0] dt_rd_claim_i;
  input wire [ROW_ADDR_W-1:0] dt_rd_row_i;
  input wire [NUM_BANKS-1:0] dt_fill_claim_i;
  input wire [ROW_ADDR_W-1:0] dt_fill_row_i;
  input wire [DATA_W-1:0] dt_fill_data_i;
  input wire [ROW_W-1:0] dt_fill_flip_i;
  input wire [NUM_BANKS-1:0] dt_in_claim_i;
  input wire [ROW_ADDR_W-1:0] dt_in_row_i;
  input wire [DATA_W-1:0] dt_in_data_i;
  input wire [ROW_W-1:0] dt_in_flip_i;
  input wire dt_amo_write_i;
  input wire [ROW_W-1:0] dt_amo_row_data_i;
  input wire [NUM_BANKS-1:0] dt_scrub_claim_i;
  input wire [ROW_ADDR_W-1:0] dt_scrub_row_i;
  input wire [ROW_W-1:0] dt_scrub_data_i;
  input wire dt_rd_valid_s1_i;
  input wire [BANK_W-1:0] dt_rd_bank_s1_i;
  output wire [ROW_W-1:0] dt_rd_data_s2_o;

  wire [          ROW_W-1:0] dt_fill_row_data;
  wire [          ROW_W-1:0] dt_in_row_data;
  wire [NUM_BANKS*ROW_W-1:0] dt_bank_rdata;
  reg  [          ROW_W-1:0] dt_rd_data_s2_q;

  genvar word;
  genvar bank;

  // Encode both write paths, the second one carrying an atomic's beat already encoded
  generate
    if (ECC_EN != 0) begin : g_ecc
      wire [CHECK_BITS-1:0] dt_fill_check;
      wire [CHECK_BITS-1:0] dt_in_check;

      for (word = 0; word < ECC_WORDS; word = word + 1) begin : g_word
        apl_secded_enc #(
            .WIDTH  (ECC_WORD_W),
            .CHECK_W(ECC_CHECK_W)
        ) u_fill_enc (
            .data_i (dt_fill_data_i[word*ECC_WORD_W+:ECC_WORD_W]),
            .check_o(dt_fill_check[word*ECC_CHECK_W+:ECC_CHECK_W])
        );

        apl_secded_enc #(
            .WIDTH  (ECC_WORD_W),
            .CHECK_W(ECC_CHECK_W)
        ) u_in_enc (
            .data_i (dt_in_data_i[word*ECC_WORD_W+:ECC_WORD_W]),
            .check_o(dt_in_check[word*ECC_CHECK_W+:ECC_CHECK_W])
        );
      end

      assign dt_fill_row_data = {dt_fill_check, dt_fill_data_i} ^ dt_fill_flip_i;
      assign dt_in_row_data   = (dt_amo_write_i ? dt_amo_row_data_i : {dt_in_check, dt_in_data_i}) ^
          dt_in_flip_i;
    end else begin : g_plain
      assign dt_fill_row_data = dt_fill_data_i ^ dt_fill_flip_i;
      assign dt_in_row_data   = (dt_amo_write_i ? dt_amo_row_data_i : dt_in_data_i) ^ dt_in_flip_i;
    end
  endgenerate

  // Steer each bank to its one user of the cycle
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire                  dt_bank_en;
      wire                  dt_bank_we;
      wire [ROW_ADDR_W-1:0] dt_bank_addr;
      wire [     ROW_W-1:0] dt_bank_wdata;

      assign dt_bank_en = dt_rd_claim_i[bank] || dt_fill_claim_i[bank] ||
          dt_in_claim_i[bank] || dt_scrub_claim_i[bank];
      assign dt_bank_we = !dt_rd_claim_i[bank];
      assign dt_bank_addr = dt_rd_claim_i[bank] ? dt_rd_row_i :
          (dt_fill_claim_i[bank] ? dt_fill_row_i :
          (dt_in_claim_i[bank] ? dt_in_row_i : dt_scrub_row_i));
      assign dt_bank_wdata = dt_fill_claim_i[bank] ? dt_fill_row_data :
          (dt_in_claim_i[bank] ? dt_in_row_data : dt_scrub_data_i);

      apl_ram_sp #(
          .WIDTH(ROW_W),
          .DEPTH(BANK_ROWS)
      ) u_ram (
          .clk    (clk),
          .en_i   (dt_bank_en),
          .we_i   (dt_bank_we),
          .addr_i (dt_bank_addr),
          .wdata_i(dt_bank_wdata),
          .rdata_o(dt_bank_rdata[bank*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // Register the bank that was read before any decode
  always @(posedge clk) begin
    if (dt_rd_valid_s1_i) begin
      dt_rd_data_s2_q <= dt_bank_rdata[dt_rd_bank_s1_i*ROW_W+:ROW_W];
    end
  end

  assign dt_rd_data_s2_o = dt_rd_data_s2_q;

endmodule
