// SECDED check bit encoder

module apl_secded_enc #(
    parameter integer WIDTH   = 64,
    parameter integer CHECK_W = 8
) (
    input  wire [  WIDTH-1:0] data_i,
    output wire [CHECK_W-1:0] check_o
);

  // Build the Hsiao columns from the odd-weight vectors of weight 3 and up in ascending
  // order. WIDTH must not exceed 2**(CHECK_W-1) - CHECK_W, where the vectors run out.
  function [WIDTH*CHECK_W-1:0] enc_columns;
    input integer unused;
    integer weight;
    integer value;
    integer bit_index;
    integer ones;
    integer found;
    begin
      enc_columns = {(WIDTH * CHECK_W) {1'b0}};
      found = 0;
      for (weight = 3; weight <= CHECK_W; weight = weight + 2) begin
        for (value = 0; value < (1 << CHECK_W); value = value + 1) begin
          ones = 0;
          for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin
            ones = ones + ((value >> bit_index) & 1);
          end
          if ((ones == weight) && (found < WIDTH)) begin
            enc_columns[found*CHECK_W+:CHECK_W] = value[CHECK_W-1:0];
            found = found + 1;
          end
        end
      end
    end
  endfunction

  localparam [WIDTH*CHECK_W-1:0] COLUMNS = enc_columns(0);

  genvar row;
  genvar col;

  // XOR the data bits of each row
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_row
      wire [WIDTH-1:0] enc_mask;

      for (col = 0; col < WIDTH; col = col + 1) begin : g_col
        assign enc_mask[col] = COLUMNS[col*CHECK_W+row];
      end

      assign check_o[row] = ^(data_i & enc_mask);
    end
  endgenerate

endmodule
