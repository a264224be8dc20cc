// SECDED decoder and corrector

module apl_secded_dec #(
    parameter integer WIDTH   = 64,
    parameter integer CHECK_W = 8
) (
    input  wire [  WIDTH-1:0] data_i,
    input  wire [CHECK_W-1:0] check_i,
    output wire [  WIDTH-1:0] data_o,
    output wire [CHECK_W-1:0] check_o,
    output wire               single_o,
    output wire               double_o,
    output wire [CHECK_W-1:0] syndrome_o
);

  // Same column order as apl_secded_enc
  function [WIDTH*CHECK_W-1:0] dec_columns;
    input integer unused;
    integer weight;
    integer value;
    integer bit_index;
    integer ones;
    integer found;
    begin
      dec_columns = {(WIDTH * CHECK_W) {1'b0}};
      found = 0;
      for (weight = 3; weight <= CHECK_W; weight = weight + 2) begin
        for (value = 0; value < (1 << CHECK_W); value = value + 1) begin
          ones = 0;
          for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin
            ones = ones + ((value >> bit_index) & 1);
          end
          if ((ones == weight) && (found < WIDTH)) begin
            dec_columns[found*CHECK_W+:CHECK_W] = value[CHECK_W-1:0];
            found = found + 1;
          end
        end
      end
    end
  endfunction

  localparam [WIDTH*CHECK_W-1:0] COLUMNS = dec_columns(0);

  wire [CHECK_W-1:0] dec_expected;
  wire [CHECK_W-1:0] dec_syndrome;
  wire [  WIDTH-1:0] dec_data_flip;
  wire [CHECK_W-1:0] dec_check_flip;

  // Recompute the check bits
  apl_secded_enc #(
      .WIDTH  (WIDTH),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_i (data_i),
      .check_o(dec_expected)
  );

  assign dec_syndrome = dec_expected ^ check_i;

  genvar col;

  // Match the syndrome against every column
  generate
    for (col = 0; col < WIDTH; col = col + 1) begin : g_data
      assign dec_data_flip[col] = (dec_syndrome == COLUMNS[col*CHECK_W+:CHECK_W]);
    end
    for (col = 0; col < CHECK_W; col = col + 1) begin : g_check
      assign dec_check_flip[col] = (dec_syndrome == ({{(CHECK_W - 1) {1'b0}}, 1'b1} << col));
    end
  endgenerate

  // Flip the one bad bit, flag anything else as uncorrectable
  assign data_o = data_i ^ dec_data_flip;
  assign check_o = check_i ^ dec_check_flip;
  assign single_o = (|dec_data_flip) || (|dec_check_flip);
  assign double_o = (dec_syndrome != {CHECK_W{1'b0}}) && !single_o;
  assign syndrome_o = dec_syndrome;

endmodule
