// APB register block checker

module apl_regs_chk (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    cfg_hart_part_o,
    cfg_quota_o
);

  `include "apl_cfg.vh"

  localparam integer APB_STRB_W = APB_DATA_W / 8;

  input wire clk;
  input wire rst_n;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [APB_STRB_W-1:0] s_apb_pstrb;
  input wire [APB_DATA_W-1:0] s_apb_prdata;
  input wire s_apb_pready;
  input wire s_apb_pslverr;
  input wire [NUM_HARTS*PART_W-1:0] cfg_hart_part_o;
  input wire [NUM_PARTS*TRK_W-1:0] cfg_quota_o;

  wire apb_setup = s_apb_psel && !s_apb_penable;
  wire apb_access = s_apb_psel && s_apb_penable;
  wire apb_done = apb_access && s_apb_pready;
  wire apb_write_done = apb_done && s_apb_pwrite && !s_apb_pslverr;

  // Requester side: setup, then access held until ready
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else $error("PENABLE without PSEL");
  a_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_access)
  else $error("setup phase not followed by access phase");
  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))
  else $error("transfer changed between setup and access");
  a_wait_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && !s_apb_pready |=> apb_access && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))
  else $error("transfer changed while waiting");
  a_done_leaves_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |=> !s_apb_penable)
  else $error("PENABLE held after completion");

  // Completer side: no wait states, ready only in the access phase, known outputs
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> s_apb_pready)
  else $error("wait state inserted");
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> apb_access)
  else $error("PREADY outside an access phase");
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("PREADY high in reset");
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> !$isunknown(
      {s_apb_pready, s_apb_pslverr, s_apb_prdata}
  ))
  else $error("unknown APB response");
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done && s_apb_pslverr |-> s_apb_prdata == {APB_DATA_W{1'b0}})
  else $error("failed access returned data");

  // Configuration changes only through a completed write
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_write_done |=> $stable(
      cfg_hart_part_o
  ) && $stable(
      cfg_quota_o
  ))
  else $error("configuration changed without a write");

  // Every quota stays in its legal range
  genvar part;
  generate
    for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_quota
      a_quota_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          cfg_quota_o[part*TRK_W+:TRK_W] >= 1 && int'(cfg_quota_o[part*TRK_W+:TRK_W]) <= NUM_TRK)
      else $error("quota of partition %0d out of range", part);
    end
  endgenerate

  // Reach the interesting responses
  c_write_done :
  cover property (@(posedge clk) disable iff (!rst_n) apb_write_done);
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) apb_done && s_apb_pslverr);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) apb_done ##1 apb_setup);

endmodule
