// Lowest-set-bit one-hot

module apl_low_one_hot #(
    parameter integer WIDTH   = 8,
    parameter integer INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  wire [  WIDTH-1:0] in_i,
    output wire               valid_o,
    output wire [  WIDTH-1:0] one_hot_o,
    output wire [INDEX_W-1:0] index_o
);

  localparam integer LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  genvar level;
  genvar bit_index;
  genvar index_bit;

  // Row 0 holds the bit below each position, row k the OR of the 2^k bits below it
  wire [(LEVELS+1)*WIDTH-1:0] below;

  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_first
      if (bit_index == 0) begin : g_bottom
        assign below[bit_index] = 1'b0;
      end else begin : g_above
        assign below[bit_index] = in_i[bit_index-1];
      end
    end

    // Widen the span in log2(WIDTH) steps, so no bit waits on a chain
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer SPAN = 1 << level;
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
        if (bit_index < SPAN) begin : g_keep
          assign below[(level+1)*WIDTH+bit_index] = below[level*WIDTH+bit_index];
        end else begin : g_merge
          assign below[(level+1)*WIDTH+bit_index] = below[level*WIDTH+bit_index] ||
              below[level*WIDTH+bit_index-SPAN];
        end
      end
    end
  endgenerate

  assign one_hot_o = in_i & ~below[LEVELS*WIDTH+:WIDTH];
  assign valid_o   = |in_i;

  // Encode the index from the one-hot
  generate
    for (index_bit = 0; index_bit < INDEX_W; index_bit = index_bit + 1) begin : g_index
      wire [WIDTH-1:0] has_bit;

      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
        assign has_bit[bit_index] = ((bit_index >> index_bit) & 1) != 0;
      end

      assign index_o[index_bit] = |(one_hot_o & has_bit);
    end
  endgenerate

endmodule
