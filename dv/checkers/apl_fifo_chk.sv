// FIFO checker

module apl_fifo_chk #(
    parameter int WIDTH         = 8,
    parameter int DEPTH         = 2,
    parameter int COUNT_W       = $clog2(DEPTH + 1),
    parameter int IN_MAY_CHANGE = 0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid_i,
    input logic               in_ready_o,
    input logic [  WIDTH-1:0] in_data_i,
    input logic               out_valid_o,
    input logic               out_ready_i,
    input logic [  WIDTH-1:0] out_data_o,
    input logic [COUNT_W-1:0] count_o
);

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Occupancy stays in range and follows the transfers
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_o <= COUNT_W'(DEPTH));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count_o == $past(
      count_o
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  // No push when full
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) count_o == COUNT_W'(DEPTH) |-> !in_ready_o);

  // No pop when empty
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count_o == '0 |-> !out_valid_o);

  // A RAM-backed FIFO shows its head two cycles after the write
  a_valid_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) count_o != '0 |-> ##[0:2] out_valid_o);

  // Output valid and data hold until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  // The writer holds valid until taken, and the entry too unless IN_MAY_CHANGE is set. The
  // data unit's fill queue sets it, because a waiting beat can learn its destination there,
  // and apl_data_chk checks that the fill beat itself holds.
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i && !in_ready_o |=> in_valid_i && (IN_MAY_CHANGE != 0 || $stable(
      in_data_i
  )));

endmodule
