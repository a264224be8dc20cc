// Data array atomic job checker

module apl_data_job_chk (
    clk,
    rst_n,
    dt_amo_issue_i,
    dt_amo_valid_s1_i,
    dt_amo_valid_s5_o,
    dt_amo_push_o,
    dt_amo_pend_q
);

  input logic clk;
  input logic rst_n;
  input logic dt_amo_issue_i;
  input logic dt_amo_valid_s1_i;
  input logic dt_amo_valid_s5_o;
  input logic dt_amo_push_o;
  input logic [2:0] dt_amo_pend_q;

  // A job reaches its old value two cycles after the bank read and its write four cycles after
  a_push_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dt_amo_valid_s1_i |-> ##2 dt_amo_push_o);

  a_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dt_amo_valid_s1_i |-> ##4 dt_amo_valid_s5_o);

  // The count of jobs on their way holds every job issued in the last five cycles
  a_pend_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 5) |-> int'(dt_amo_pend_q) == int'($past(dt_amo_issue_i, 1)) +
      int'($past(dt_amo_issue_i, 2)) + int'($past(dt_amo_issue_i, 3)) +
      int'($past(dt_amo_issue_i, 4)) + int'($past(dt_amo_issue_i, 5)));

endmodule
