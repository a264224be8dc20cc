// APB register block checker

module apl_regs_chk #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS = 2048,
    parameter integer STASH_EN = 1,
    parameter integer ECC_EN = 1,
    parameter integer QUOTA_EN = 1,
    parameter integer AMO_EN = 1
) (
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
    cfg_quota_o,
    rp_err_valid_i,
    rp_err_i,
    rp_cnt_evt_i,
    rg_inj_dir_o,
    rg_inj_data_o,
    rg_inj_bit2_q,
    rg_fence_clear_o,
    rg_pz_clear_o,
    rg_flush_start_o,
    mt_flush_busy_i,
    mt_flush_done_i,
    irq_o,
    log_valid,
    log_rec,
    log_count,
    log_clear,
    irq_enable,
    flush_busy,
    flush_ctrl,
    occ
);

  `include "apl_cfg.vh"
  `include "apl_regs.vh"

  localparam integer COUNT_W = 16;
  localparam integer OCC_W = $clog2(SETS * NUM_WAYS + 1);

  localparam integer APB_STRB_W = APB_DATA_W / 8;

  localparam [APB_ADDR_W-1:0] OPTIONS_ADDR = 16'h0010;
  localparam [APB_DATA_W-1:0] OPTIONS_VALUE = {
    28'd0, AMO_EN != 0, QUOTA_EN != 0, ECC_EN != 0, STASH_EN != 0
  };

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
  input wire [NUM_SLICES-1:0] rp_err_valid_i;
  input wire [NUM_SLICES*ERR_REC_W-1:0] rp_err_i;
  input wire [NUM_SLICES*CNT_EVT_W-1:0] rp_cnt_evt_i;
  input wire [NUM_SLICES-1:0] rg_inj_dir_o;
  input wire [NUM_SLICES-1:0] rg_inj_data_o;
  input wire [APB_DATA_W-1:0] rg_inj_bit2_q;
  input wire [NUM_SLICES-1:0] rg_fence_clear_o;
  input wire [NUM_SLICES-1:0] rg_pz_clear_o;
  input wire [NUM_SLICES-1:0] rg_flush_start_o;
  input wire [NUM_SLICES-1:0] mt_flush_busy_i;
  input wire [NUM_SLICES-1:0] mt_flush_done_i;
  input wire irq_o;
  input wire [NUM_SLICES-1:0] log_valid;
  input wire [NUM_SLICES*ERR_REC_W-1:0] log_rec;
  input wire [NUM_SLICES*COUNT_W-1:0] log_count;
  input wire [NUM_SLICES-1:0] log_clear;
  input wire [NUM_SLICES-1:0] irq_enable;
  input wire [NUM_SLICES-1:0] flush_busy;
  input wire [NUM_SLICES*APB_DATA_W-1:0] flush_ctrl;
  input wire [NUM_SLICES*NUM_PARTS*OCC_W-1:0] occ;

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

  // Build options read back as built
  a_options_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done && !s_apb_pwrite && (s_apb_paddr == OPTIONS_ADDR) |->
      !s_apb_pslverr && (s_apb_prdata == OPTIONS_VALUE))
  else $error("OPTIONS read %h, the build has %h", s_apb_prdata, OPTIONS_VALUE);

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

  // The interrupt follows the enabled logs one cycle later
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq_o == $past(
      |(log_valid & irq_enable)
  ))
  else $error("irq_o does not follow the enabled error logs");

  // One request at a time to the slices
  a_inj_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rg_inj_dir_o, rg_inj_data_o}))
  else $error("injection requested of two structures or slices at once");

  // Without ECC nothing is injected, and INJ_BIT2 keeps its reset value like the other
  // injection registers
  if (ECC_EN == 0) begin : g_no_inject
    a_no_inject :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(|{rg_inj_dir_o, rg_inj_data_o}) && rg_inj_bit2_q == '0)
    else $error("injection state changed in a build without ECC");
  end

  // INJ_BIT2 holds nothing above its position field
  a_inj_bit2_field :
  assert property (@(posedge clk) disable iff (!rst_n) rg_inj_bit2_q[APB_DATA_W-1:INJ_SEL_W] == '0)
  else $error("INJ_BIT2 holds bits above BIT2");
  a_fence_clear_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rg_fence_clear_o))
  else $error("fence clears sent to two slices at once");
  a_pz_clear_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rg_pz_clear_o))
  else $error("poisoned-line clears sent to two slices at once");

  generate
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      // The first error stays until software clears it, and the count only grows meanwhile
      a_log_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          log_valid[slice] && !log_clear[slice] |=>
          log_valid[slice] && $stable(
          log_rec[slice*ERR_REC_W+:ERR_REC_W]
      ))
      else $error("error log of slice %0d changed without a clear", slice);
      a_log_count_grows :
      assert property (@(posedge clk) disable iff (!rst_n)
          !log_clear[slice] |=> log_count[slice*COUNT_W+:COUNT_W] >= $past(
          log_count[slice*COUNT_W+:COUNT_W]
      ))
      else $error("error count of slice %0d fell without a clear", slice);
      a_log_takes_report :
      assert property (@(posedge clk) disable iff (!rst_n) rp_err_valid_i[slice] |=> log_valid[slice])
      else $error("error report of slice %0d not logged", slice);
      a_log_empty_after_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          log_clear[slice] && !rp_err_valid_i[slice] |=> !log_valid[slice] &&
          log_count[slice*COUNT_W+:COUNT_W] == '0)
      else $error("error log of slice %0d not emptied by a clear", slice);

      // A walk starts only when idle, and its fields hold until it ends
      a_flush_start_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          rg_flush_start_o[slice] |-> !mt_flush_busy_i[slice] && flush_busy[slice])
      else $error("partition flush of slice %0d started while busy", slice);
      a_flush_fields_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          flush_busy[slice] && !mt_flush_done_i[slice] |=> $stable(
          flush_ctrl[slice*APB_DATA_W+:APB_DATA_W]
      ))
      else $error("partition flush fields of slice %0d changed during the walk", slice);

      // Recount the log: a kept report adds its extra errors, a counted one adds itself as well
      int count_next;
      int count_next_q;
      logic counted_q;

      always_comb begin
        int base;
        int added;

        base = (log_clear[slice] || !log_valid[slice]) ? 0 :
            int'(log_count[slice*COUNT_W+:COUNT_W]);
        added = int'(rp_err_i[slice*ERR_REC_W+ERF_EXTRA_LSB+:ERR_EXTRA_W]) +
            int'(log_valid[slice] && !log_clear[slice]);
        count_next = rp_err_valid_i[slice] ? base + added : base;
        if (count_next > (1 << COUNT_W) - 1) begin
          count_next = (1 << COUNT_W) - 1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counted_q <= 1'b0;
          count_next_q <= 0;
        end else begin
          counted_q <= 1'b1;
          count_next_q <= count_next;
        end
      end

      a_log_recount :
      assert property (@(posedge clk) disable iff (!rst_n)
          counted_q |-> int'(log_count[slice*COUNT_W+:COUNT_W]) == count_next_q)
      else $error("error count of slice %0d is %0d, recounted %0d", slice,
                  log_count[slice*COUNT_W+:COUNT_W], count_next_q);

      c_log_count :
      cover property (@(posedge clk) disable iff (!rst_n) log_valid[slice] && rp_err_valid_i[slice]);

      // Recount each occupancy from the events of the cycle before, every lost line included
      for (genvar part_index = 0; part_index < NUM_PARTS; part_index++) begin : g_occ
        logic [CNT_EVT_W-1:0] events;
        int count;
        int filled;
        int left;
        int next_count;
        int next_count_q;
        logic recounted_q;

        assign events = rp_cnt_evt_i[slice*CNT_EVT_W+:CNT_EVT_W];
        assign count = int'(occ[(slice*NUM_PARTS+part_index)*OCC_W+:OCC_W]);
        assign filled = int'(events[CEF_FILL_LSB] && int'(events[CEF_FILL_PART_LSB+:PART_W]) == part_index);
        assign left = int'(events[CEF_DROP_LSB] && int'(events[CEF_DROP_PART_LSB+:PART_W]) == part_index) +
            int'(events[CEF_MOVE_LSB] && int'(events[CEF_MOVE_PART_LSB+:PART_W]) == part_index) +
            int'(events[CEF_LOST_LSB+part_index*WAY_COUNT_W+:WAY_COUNT_W]);
        assign next_count = (count + filled > left) ? count + filled - left : 0;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            recounted_q  <= 1'b0;
            next_count_q <= 0;
          end else begin
            recounted_q  <= 1'b1;
            next_count_q <= next_count;
          end
        end

        a_occ_recount :
        assert property (@(posedge clk) disable iff (!rst_n) recounted_q |-> count == next_count_q)
        else $error("occupancy of slice %0d partition %0d is %0d, recounted %0d", slice, part_index,
                    count, next_count_q);
      end
    end
  endgenerate

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq_o);

endmodule
