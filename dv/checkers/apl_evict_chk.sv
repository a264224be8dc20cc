// Victim eviction checker

module apl_evict_chk (
    clk,
    rst_n,
    tp_start_valid_i,
    tp_start_i,
    ev_snp_valid_o,
    hm_ev_snp_ready_i,
    ev_snp_o,
    hm_sdone_valid_i,
    hm_sdone_i,
    ev_djob_valid_o,
    dt_ev_djob_ready_i,
    ev_djob_o,
    dt_ddone_valid_i,
    dt_ddone_i,
    ev_mjob_valid_o,
    mem_ev_mjob_ready_i,
    ev_mjob_o,
    ev_edone_valid_o,
    ev_edone_o,
    ev_busy_q
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  input logic clk;
  input logic rst_n;
  input logic tp_start_valid_i;
  input logic [START_W-1:0] tp_start_i;
  input logic ev_snp_valid_o;
  input logic hm_ev_snp_ready_i;
  input logic [SJOB_W-1:0] ev_snp_o;
  input logic hm_sdone_valid_i;
  input logic [SDONE_W-1:0] hm_sdone_i;
  input logic ev_djob_valid_o;
  input logic dt_ev_djob_ready_i;
  input logic [DJOB_W-1:0] ev_djob_o;
  input logic dt_ddone_valid_i;
  // The error flag of a completion is not checked here
  input logic [DDONE_W-1:0] dt_ddone_i;
  input logic ev_mjob_valid_o;
  input logic mem_ev_mjob_ready_i;
  input logic [MJOB_W-1:0] ev_mjob_o;
  input logic ev_edone_valid_o;
  input logic [EDONE_W-1:0] ev_edone_o;

  // Busy entries of the unit, whose victim record holds
  input logic [NUM_TRK-1:0] ev_busy_q;

  // Decode the interfaces
  logic start_take;
  logic [TRK_W-1:0] start_trk;
  logic [HST_W-1:0] start_state;
  logic start_wbb_valid;
  logic dj_take;
  logic [DJK_W-1:0] dj_kind;
  logic [TRK_W-1:0] dj_trk;
  logic sn_take;
  logic [TRK_W-1:0] sn_trk;
  logic mj_take;
  logic [TRK_W-1:0] mj_trk;
  logic [TRK_W-1:0] ed_trk;
  logic ed_safe;
  logic sd_take;
  logic [TRK_W-1:0] sd_trk;
  logic dd_rd;
  logic dd_exp;
  logic [TRK_W-1:0] dd_trk;

  assign start_take = tp_start_valid_i && tp_start_i[STF_MODE_LSB+:STM_W] == STM_ACTIVE &&
      tp_start_i[STF_VIC_VALID_LSB];
  assign start_trk = tp_start_i[STF_TRK_LSB+:TRK_W];
  assign start_state = tp_start_i[STF_VIC_STATE_LSB+:HST_W];
  assign start_wbb_valid = tp_start_i[STF_WBB_VALID_LSB];
  assign dj_take = ev_djob_valid_o && dt_ev_djob_ready_i;
  assign dj_kind = ev_djob_o[DJF_KIND_LSB+:DJK_W];
  assign dj_trk = ev_djob_o[DJF_TRK_LSB+:TRK_W];
  assign sn_take = ev_snp_valid_o && hm_ev_snp_ready_i;
  assign sn_trk = ev_snp_o[SJF_TRK_LSB+:TRK_W];
  assign mj_take = ev_mjob_valid_o && mem_ev_mjob_ready_i;
  assign mj_trk = ev_mjob_o[MJF_TRK_LSB+:TRK_W];
  assign ed_trk = ev_edone_o[EDF_TRK_LSB+:TRK_W];
  assign ed_safe = ev_edone_o[EDF_KIND_LSB+:EDK_W] == EDK_SAFE;
  assign sd_take = hm_sdone_valid_i && hm_sdone_i[SDF_SRC_LSB+:SJS_W] == SJS_EVICT;
  assign sd_trk = hm_sdone_i[SDF_TRK_LSB+:TRK_W];
  assign dd_rd = dt_ddone_valid_i && dt_ddone_i[DDF_KIND_LSB+:DJK_W] == DJK_RD_WBB;
  assign dd_exp = dt_ddone_valid_i && dt_ddone_i[DDF_KIND_LSB+:DJK_W] == DJK_EXP_WBB;
  assign dd_trk = dt_ddone_i[DDF_TRK_LSB+:TRK_W];

  // Own record of every victim in flight
  logic active[NUM_TRK];
  logic [HST_W-1:0] vic_state[NUM_TRK];
  logic [NUM_HARTS-1:0] vic_sharers[NUM_TRK];
  logic [LINE_W-1:0] vic_line[NUM_TRK];
  logic [WAY_W-1:0] vic_way[NUM_TRK];
  logic [WBB_W-1:0] vic_wbb[NUM_TRK];
  logic rd_sent[NUM_TRK];
  logic rd_done[NUM_TRK];
  logic exp_sent[NUM_TRK];
  logic exp_done[NUM_TRK];
  logic drop_sent[NUM_TRK];
  logic snp_sent[NUM_TRK];
  logic snp_done[NUM_TRK];
  logic snp_data[NUM_TRK];
  logic cancel_sent[NUM_TRK];
  logic safe_sent[NUM_TRK];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        active[trk] <= 1'b0;
      end
    end else begin
      if (start_take) begin
        active[start_trk] <= 1'b1;
        vic_state[start_trk] <= start_state;
        vic_sharers[start_trk] <= tp_start_i[STF_VIC_SHARERS_LSB+:NUM_HARTS];
        vic_line[start_trk] <= tp_start_i[STF_VIC_LINE_LSB+:LINE_W];
        vic_way[start_trk] <= tp_start_i[STF_WAY_LSB+:WAY_W];
        vic_wbb[start_trk] <= tp_start_i[STF_WBB_LSB+:WBB_W];
        rd_sent[start_trk] <= 1'b0;
        rd_done[start_trk] <= 1'b0;
        exp_sent[start_trk] <= 1'b0;
        exp_done[start_trk] <= 1'b0;
        drop_sent[start_trk] <= 1'b0;
        snp_sent[start_trk] <= 1'b0;
        snp_done[start_trk] <= 1'b0;
        snp_data[start_trk] <= 1'b0;
        cancel_sent[start_trk] <= 1'b0;
        safe_sent[start_trk] <= 1'b0;
      end
      if (dj_take && dj_kind == DJK_RD_WBB) rd_sent[dj_trk] <= 1'b1;
      if (dj_take && dj_kind == DJK_EXP_WBB) exp_sent[dj_trk] <= 1'b1;
      if (dj_take && dj_kind == DJK_DROP_WBB) drop_sent[dj_trk] <= 1'b1;
      if (dd_rd && int'(dd_trk) < NUM_TRK && active[dd_trk] && rd_sent[dd_trk]) begin
        rd_done[dd_trk] <= 1'b1;
      end
      if (dd_exp && int'(dd_trk) < NUM_TRK && active[dd_trk] && exp_sent[dd_trk]) begin
        exp_done[dd_trk] <= 1'b1;
      end
      if (sn_take) snp_sent[sn_trk] <= 1'b1;
      if (sd_take && int'(sd_trk) < NUM_TRK) begin
        snp_done[sd_trk] <= 1'b1;
        snp_data[sd_trk] <= hm_sdone_i[SDF_DATA_LSB];
      end
      if (mj_take) cancel_sent[mj_trk] <= 1'b1;
      if (ev_edone_valid_o && ed_safe) safe_sent[ed_trk] <= 1'b1;
      if (ev_edone_valid_o && !ed_safe) active[ed_trk] <= 1'b0;
    end
  end

  // Outputs hold valid and payload until taken
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_snp_valid_o && !hm_ev_snp_ready_i |=> ev_snp_valid_o && $stable(
      ev_snp_o
  ))
  else $error("eviction snoop job dropped or changed before ready");
  a_djob_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_djob_valid_o && !dt_ev_djob_ready_i |=> ev_djob_valid_o && $stable(
      ev_djob_o
  ))
  else $error("eviction data job dropped or changed before ready");
  a_mjob_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_mjob_valid_o && !mem_ev_mjob_ready_i |=> ev_mjob_valid_o && $stable(
      ev_mjob_o
  ))
  else $error("eviction memory job dropped or changed before ready");

  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ev_snp_valid_o, ev_djob_valid_o, ev_mjob_valid_o, ev_edone_valid_o}
  ))
  else $error("eviction valid unknown");

  // A tracker evicts one victim at a time, and a copy to keep has a buffer entry
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take |-> int'(start_trk) < NUM_TRK && !active[start_trk])
  else $error("victim started for tracker %0d while its last one is in flight", start_trk);
  // The victim record loads at any start of an idle entry, so a take must find it idle
  a_start_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take |-> int'(start_trk) < NUM_TRK && !ev_busy_q[start_trk])
  else $error("start for tracker %0d while its eviction entry is busy", start_trk);
  a_start_wbb :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take && (start_state == HST_M || start_state == HST_O || start_state == HST_E) |->
      start_wbb_valid)
  else $error("victim in state %0d without a writeback entry", start_state);

  // Read-out of a dirty copy into its own entry
  a_rd_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      dj_take && dj_kind == DJK_RD_WBB |-> active[dj_trk] && !rd_sent[dj_trk] &&
      (vic_state[dj_trk] == HST_M || vic_state[dj_trk] == HST_O) &&
      ev_djob_o[DJF_LINE_LSB+:LINE_W] == vic_line[dj_trk] &&
      ev_djob_o[DJF_WAY_LSB+:WAY_W] == vic_way[dj_trk] &&
      ev_djob_o[DJF_WBB_LSB+:WBB_W] == vic_wbb[dj_trk])
  else $error("read-out job of tracker %0d does not match its victim", dj_trk);

  // Owner data expected in the entry
  a_exp_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      dj_take && dj_kind == DJK_EXP_WBB |-> active[dj_trk] && !exp_sent[dj_trk] &&
      vic_state[dj_trk] == HST_E && vic_sharers[dj_trk] != '0 &&
      ev_djob_o[DJF_WBB_LSB+:WBB_W] == vic_wbb[dj_trk])
  else $error("expectation job of tracker %0d does not match its victim", dj_trk);

  // Owner data expectation dropped once the owner answered without data
  a_drop_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      dj_take && dj_kind == DJK_DROP_WBB |-> active[dj_trk] && exp_sent[dj_trk] &&
      !exp_done[dj_trk] && !drop_sent[dj_trk] && vic_state[dj_trk] == HST_E &&
      snp_done[dj_trk] && !snp_data[dj_trk])
  else $error("drop job of tracker %0d not allowed", dj_trk);

  a_djob_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_djob_valid_o |-> dj_kind == DJK_RD_WBB || dj_kind == DJK_EXP_WBB ||
      dj_kind == DJK_DROP_WBB)
  else $error("eviction data job of kind %0d", dj_kind);

  // Back-invalidation of every holder, after the owner data is expected
  a_snp_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_take |-> active[sn_trk] && !snp_sent[sn_trk] &&
      ev_snp_o[SJF_OP_LSB+:SNP_OP_W] == SNP_INVALID &&
      ev_snp_o[SJF_LINE_LSB+:LINE_W] == vic_line[sn_trk] &&
      ev_snp_o[SJF_HARTS_LSB+:NUM_HARTS] == vic_sharers[sn_trk] && vic_sharers[sn_trk] != '0)
  else $error("snoop job of tracker %0d does not match its victim", sn_trk);
  a_snp_after_exp :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_take && vic_state[sn_trk] == HST_E |-> exp_sent[sn_trk])
  else $error("owner of tracker %0d snooped before its data is expected", sn_trk);
  a_sdone_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_take |-> int'(sd_trk) < NUM_TRK && active[sd_trk] && snp_sent[sd_trk] && !snp_done[sd_trk])
  else $error("snoop completion for tracker %0d without its job", sd_trk);

  // Cancel only an owner entry that got no data, after its expectation is dropped
  a_cancel_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      mj_take |-> ev_mjob_o[MJF_KIND_LSB+:MJK_W] == MJK_CANCEL && active[mj_trk] &&
      !cancel_sent[mj_trk] && vic_state[mj_trk] == HST_E &&
      (vic_sharers[mj_trk] == '0 || (snp_done[mj_trk] && !snp_data[mj_trk] && drop_sent[mj_trk])) &&
      ev_mjob_o[MJF_WBB_LSB+:WBB_W] == vic_wbb[mj_trk])
  else $error("cancel of tracker %0d not allowed", mj_trk);

  // Safe once the data array holds the read-out, which it finishes before any fill of the
  // way, and done once nothing is left
  a_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_edone_valid_o && ed_safe |-> int'(ed_trk) < NUM_TRK && active[ed_trk] &&
      !safe_sent[ed_trk] &&
      (rd_sent[ed_trk] || (vic_state[ed_trk] != HST_M && vic_state[ed_trk] != HST_O)))
  else $error("safe event of tracker %0d too early", ed_trk);
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_edone_valid_o && !ed_safe |-> int'(ed_trk) < NUM_TRK && active[ed_trk] &&
      safe_sent[ed_trk] && (vic_sharers[ed_trk] == '0 || snp_done[ed_trk]) &&
      (rd_done[ed_trk] || (vic_state[ed_trk] != HST_M && vic_state[ed_trk] != HST_O)) &&
      (vic_state[ed_trk] != HST_E || exp_done[ed_trk] || cancel_sent[ed_trk]) &&
      (!exp_sent[ed_trk] || exp_done[ed_trk] || drop_sent[ed_trk]))
  else $error("done event of tracker %0d too early", ed_trk);

  // The owner data, when it comes, lands before done
  a_owner_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_edone_valid_o && !ed_safe && vic_state[ed_trk] == HST_E && snp_data[ed_trk] |->
      exp_done[ed_trk])
  else $error("done event of tracker %0d before its owner data is stored", ed_trk);

endmodule
