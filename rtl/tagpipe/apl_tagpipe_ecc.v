// Directory row check and correction

module apl_tagpipe_ecc #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS       = 2048,
    parameter integer ECC_EN     = 1
) (
    clk,
    tp_check_s2_i,
    tp_row_s2_i,
    tp_row_s3_o,
    tp_single_s3_o,
    tp_double_s3_o,
    tp_syndrome_s3_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);
  localparam integer TAG_W = LINE_W - SLICE_W - SET_W;

  `include "apl_dir.vh"

  input wire clk;

  // Row read for an operation in S2 that uses it
  input wire tp_check_s2_i;
  input wire [ROW_STORE_W-1:0] tp_row_s2_i;

  output reg [ROW_DATA_W-1:0] tp_row_s3_o;
  output reg [NUM_WAYS-1:0] tp_single_s3_o;
  output reg [NUM_WAYS-1:0] tp_double_s3_o;
  output reg [NUM_WAYS*ECC_CHECK_W-1:0] tp_syndrome_s3_o;

  wire [ROW_DATA_W-1:0] tp_fixed;
  wire [NUM_WAYS-1:0] tp_single;
  wire [NUM_WAYS-1:0] tp_double;
  wire [NUM_WAYS*ECC_CHECK_W-1:0] tp_syndrome;

  genvar way;

  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_way
      wire [WAY_DATA_W-1:0] way_data;

      assign way_data = tp_row_s2_i[way*WAY_STORE_W+:WAY_DATA_W];

      if (ECC_EN != 0) begin : g_check
        wire [WAY_CHECK_W-1:0] way_check;
        wire [WAY_CHECK_W-1:0] way_check_fixed_unused;
        wire way_single;
        wire way_double;

        assign way_check = tp_row_s2_i[way*WAY_STORE_W+WAY_DATA_W+:WAY_CHECK_W];

        // Correct one bit, flag two
        apl_secded_dec #(
            .WIDTH  (WAY_DATA_W),
            .CHECK_W(WAY_CHECK_W)
        ) u_dec (
            .data_i(way_data),
            .check_i(way_check),
            .data_o(tp_fixed[way*WAY_DATA_W+:WAY_DATA_W]),
            .check_o(way_check_fixed_unused),
            .single_o(way_single),
            .double_o(way_double),
            .syndrome_o(tp_syndrome[way*ECC_CHECK_W+:ECC_CHECK_W])
        );

        assign tp_single[way] = tp_check_s2_i && way_single;
        assign tp_double[way] = tp_check_s2_i && way_double;
      end else begin : g_plain
        assign tp_fixed[way*WAY_DATA_W+:WAY_DATA_W] = way_data;
        assign tp_single[way] = 1'b0;
        assign tp_double[way] = 1'b0;
        assign tp_syndrome[way*ECC_CHECK_W+:ECC_CHECK_W] = {ECC_CHECK_W{1'b0}};
      end
    end

    if (ECC_EN == 0) begin : g_no_check
      wire tp_check_unused;

      assign tp_check_unused = tp_check_s2_i;
    end
  endgenerate

  // Register the corrected row for S3
  always @(posedge clk) begin
    tp_row_s3_o <= tp_fixed;
    tp_single_s3_o <= tp_single;
    tp_double_s3_o <= tp_double;
    tp_syndrome_s3_o <= tp_syndrome;
  end

endmodule
