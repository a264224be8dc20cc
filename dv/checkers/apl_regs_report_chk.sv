// Slice error report checker

module apl_regs_report_chk (
    clk,
    rst_n,
    tp_ecc_valid_i,
    tp_ecc_more_i,
    dt_ecc_valid_i,
    dt_ecc_double_i,
    dt_wbb_valid_i,
    dt_wbb_poison_i,
    mem_pz_evt_valid_i,
    mem_err_valid_i,
    hm_err_valid_i,
    hm_err_more_i,
    rp_err_valid_o,
    rp_err_o
);

  `include "apl_cfg.vh"
  `include "apl_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic tp_ecc_valid_i;
  input logic [WAY_W-1:0] tp_ecc_more_i;
  input logic dt_ecc_valid_i;
  input logic dt_ecc_double_i;
  input logic dt_wbb_valid_i;
  input logic dt_wbb_poison_i;
  input logic mem_pz_evt_valid_i;
  input logic mem_err_valid_i;
  input logic hm_err_valid_i;
  input logic hm_err_more_i;
  input logic rp_err_valid_o;
  input logic [ERR_REC_W-1:0] rp_err_o;

  // Count every error of the cycle
  int errors;

  always_comb begin
    errors = int'(dt_ecc_valid_i && !(dt_ecc_double_i && dt_wbb_valid_i && dt_wbb_poison_i)) +
        int'(mem_pz_evt_valid_i) + int'(mem_err_valid_i) + int'(hm_err_valid_i) +
        int'(hm_err_valid_i && hm_err_more_i);
    if (tp_ecc_valid_i) begin
      errors = errors + 1 + int'(tp_ecc_more_i);
    end
  end

  // One report carries them all, the first in full and the rest as its count
  a_report_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      errors > 0 |=> rp_err_valid_o &&
      int'(rp_err_o[ERF_EXTRA_LSB+:ERR_EXTRA_W]) == $past(errors) - 1)
  else $error("error report counts %0d extra errors, expected %0d",
              rp_err_o[ERF_EXTRA_LSB+:ERR_EXTRA_W], $past(errors) - 1);
  a_report_only_errors :
  assert property (@(posedge clk) disable iff (!rst_n) errors == 0 |=> !rp_err_valid_o)
  else $error("error report without an error");

  // Two protocol errors in one cycle
  c_protocol_second :
  cover property (@(posedge clk) disable iff (!rst_n) hm_err_valid_i && hm_err_more_i);

endmodule
