// Beat placement in the data banks

module apl_data_place #(
    parameter integer SETS = 2048
) (
    dt_set_i,
    dt_way_i,
    dt_beat_i,
    dt_bank_o,
    dt_row_o
);

  `include "apl_cfg.vh"

  localparam integer SET_W = $clog2(SETS);
  localparam integer ROW_ADDR_W = SET_W + WAY_W + BEAT_W - BANK_W;

  // Way bits that pick the bank, the rest pick the row
  localparam integer WAY_LOW_W = BANK_W - BEAT_W;

  input wire [SET_W-1:0] dt_set_i;
  input wire [WAY_W-1:0] dt_way_i;
  input wire [BEAT_W-1:0] dt_beat_i;
  output wire [BANK_W-1:0] dt_bank_o;
  output wire [ROW_ADDR_W-1:0] dt_row_o;

  // Beat b of way w in set s sits in bank {w[1:0] ^ s[1:0], b ^ s[2]} at row
  // {s, w[3:2]}. The beat bit keeps the two beats of a line in different banks,
  // ways 0 to 3 of a set cover all eight banks, and the set bits rotate the
  // banks so that lines streamed into one way of consecutive sets spread out.
  assign dt_bank_o = {
    dt_way_i[WAY_LOW_W-1:0] ^ dt_set_i[WAY_LOW_W-1:0], dt_beat_i ^ dt_set_i[WAY_LOW_W+:BEAT_W]
  };
  assign dt_row_o = {dt_set_i, dt_way_i[WAY_W-1:WAY_LOW_W]};

endmodule
