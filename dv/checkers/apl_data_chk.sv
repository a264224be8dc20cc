// Data array checker

module apl_data_chk #(
    parameter int NUM_SLICES = 8,
    parameter int SETS       = 2048,
    parameter int ECC_EN     = 1,
    parameter int AMO_EN     = 1
) (
    clk,
    rst_n,
    tp_start_valid_i,
    tp_start_i,
    trk_djob_valid_i,
    dt_trk_djob_ready_o,
    trk_djob_i,
    ev_djob_valid_i,
    dt_ev_djob_ready_o,
    ev_djob_i,
    dt_ddone_valid_o,
    dt_ddone_o,
    dt_drsp_valid_o,
    ig_dat_valid_i,
    dt_dat_ready_o,
    ig_dat_i,
    ig_dat_elig_i,
    mem_fill_valid_i,
    dt_fill_ready_o,
    mem_fill_i,
    dt_wbb_valid_o,
    dt_dato_valid_o,
    ig_dato_ready_i,
    dt_dato_flit_o,
    dt_ecc_valid_o,
    rg_inject_valid_i,
    dt_inject_ready_o,
    rg_inject_pos0_i,
    rg_inject_pos1_i,
    rg_inject_two_i,
    rg_inject_pos2_i,
    rg_inject_three_i,
    dt_rd_claim,
    dt_fill_claim,
    dt_in_claim,
    dt_scrub_claim,
    dt_out_push,
    dt_out_ready,
    dt_rd_valid_s2_q,
    dt_rd_last_s2_q,
    dt_rd_done_ready,
    dt_in_accept,
    dt_in_in_dest,
    dt_f_go,
    dt_f_write,
    dt_f_trk,
    dt_f_set,
    dt_f_way,
    dt_f_last,
    dt_i_write,
    dt_i_set,
    dt_i_way,
    dt_i_last,
    dt_i_held,
    dt_rd_issue,
    dt_rd_job,
    dt_rd_last,
    dt_fhead_look_valid,
    dt_rd_amo,
    dt_rd_bank,
    dt_rd_row,
    dt_rd_amo_s2_q,
    dt_amo_opnd_valid,
    dt_i_trk,
    dt_amo_valid_s5,
    dt_amo_fail_s5,
    dt_amo_write,
    dt_amo_done_ready,
    dt_second_row,
    dt_rd_valid_s1_q,
    dt_rd_hart_s1_q,
    dt_rd_hart_s2_q,
    dt_rd_amo_s1_q,
    dt_amo_push,
    dt_out_pend_q,
    hm_snp_exp_i,
    rspo_valid_i,
    rspo_op_i,
    rspo_trk_i,
    dt_in_take_oh,
    dt_trk_use_amo,
    dt_trk_use_wbb,
    dt_trk_use_arr,
    dt_in_entry,
    dt_i_go,
    dt_i_take,
    dt_i_wbb_write,
    dt_in_done_push
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam int INJ_POS_W = $clog2(DATA_W + DATA_ECC_W);
  localparam int SLICE_W = $clog2(NUM_SLICES);
  localparam int SET_W = $clog2(SETS);
  localparam int ROW_ADDR_W = SET_W + WAY_W + BEAT_W - BANK_W;

  `include "apl_data.vh"

  // Inbound queue entry, whose top bit is the hold bit looked up while the beat waits
  localparam int IN_ENTRY_W = DATI_FLIT_W + DEST_W + SET_W + WAY_W + 1 + WBB_W + 2;

  // Inbound data waits at most this long for banks and completion space
  localparam int IN_WAIT_MAX = 32;

  input logic clk;
  input logic rst_n;
  input logic tp_start_valid_i;
  input logic [START_W-1:0] tp_start_i;
  input logic trk_djob_valid_i;
  input logic dt_trk_djob_ready_o;
  input logic [DJOB_W-1:0] trk_djob_i;
  input logic ev_djob_valid_i;
  input logic dt_ev_djob_ready_o;
  input logic [DJOB_W-1:0] ev_djob_i;
  input logic dt_ddone_valid_o;
  input logic [DDONE_W-1:0] dt_ddone_o;
  input logic dt_drsp_valid_o;
  input logic ig_dat_valid_i;
  input logic dt_dat_ready_o;
  input logic [DATI_FLIT_W-1:0] ig_dat_i;
  input logic ig_dat_elig_i;
  input logic rspo_valid_i;
  input logic [RSPO_OP_W-1:0] rspo_op_i;
  input logic [TRK_W-1:0] rspo_trk_i;
  input logic mem_fill_valid_i;
  input logic dt_fill_ready_o;
  input logic [FILL_W-1:0] mem_fill_i;
  input logic dt_wbb_valid_o;
  input logic dt_dato_valid_o;
  input logic ig_dato_ready_i;
  input logic [DATO_FLIT_W-1:0] dt_dato_flit_o;
  input logic dt_ecc_valid_o;
  input logic rg_inject_valid_i;
  input logic dt_inject_ready_o;
  input logic [INJ_POS_W-1:0] rg_inject_pos0_i;
  input logic [INJ_POS_W-1:0] rg_inject_pos1_i;
  input logic rg_inject_two_i;
  input logic [INJ_POS_W-1:0] rg_inject_pos2_i;
  input logic rg_inject_three_i;
  input logic [NUM_BANKS-1:0] dt_rd_claim;
  input logic [NUM_BANKS-1:0] dt_fill_claim;
  input logic [NUM_BANKS-1:0] dt_in_claim;
  input logic [NUM_BANKS-1:0] dt_scrub_claim;
  input logic dt_out_push;
  input logic dt_out_ready;
  input logic dt_rd_valid_s2_q;
  input logic dt_rd_last_s2_q;
  input logic dt_rd_done_ready;
  input logic dt_in_accept;
  input logic [DEST_W-1:0] dt_in_in_dest;
  input logic dt_f_go;
  input logic dt_f_write;
  input logic [TRK_W-1:0] dt_f_trk;
  input logic [SET_W-1:0] dt_f_set;
  input logic [WAY_W-1:0] dt_f_way;
  input logic dt_f_last;
  input logic dt_i_write;
  input logic [SET_W-1:0] dt_i_set;
  input logic [WAY_W-1:0] dt_i_way;
  input logic dt_i_last;
  input logic dt_i_held;
  input logic dt_rd_issue;
  input logic [DJOB_W-1:0] dt_rd_job;
  input logic dt_rd_last;
  input logic dt_fhead_look_valid;
  input logic dt_rd_amo;
  input logic [BANK_W-1:0] dt_rd_bank;
  input logic [ROW_ADDR_W-1:0] dt_rd_row;
  input logic dt_rd_amo_s2_q;
  input logic dt_amo_opnd_valid;
  input logic [NUM_TRK*NUM_HARTS-1:0] hm_snp_exp_i;
  input logic [NUM_TRK_ALL-1:0] dt_in_take_oh;
  input logic [NUM_TRK_ALL-1:0] dt_trk_use_amo;
  input logic [NUM_TRK_ALL-1:0] dt_trk_use_wbb;
  input logic [NUM_TRK_ALL-1:0] dt_trk_use_arr;
  input logic [IN_ENTRY_W-1:0] dt_in_entry;
  input logic dt_i_go;
  input logic dt_i_take;
  input logic dt_i_wbb_write;
  input logic dt_in_done_push;
  input logic [TRK_W-1:0] dt_i_trk;
  input logic dt_amo_valid_s5;
  input logic dt_amo_fail_s5;
  input logic dt_amo_write;
  input logic dt_amo_done_ready;
  input logic [ROW_ADDR_W-1:0] dt_second_row;
  input logic dt_rd_valid_s1_q;
  input logic dt_rd_hart_s1_q;
  input logic dt_rd_hart_s2_q;
  input logic dt_rd_amo_s1_q;
  input logic dt_amo_push;
  input logic [1:0] dt_out_pend_q;

  // Writers hold valid and payload until taken
  a_trk_djob_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_djob_valid_i && !dt_trk_djob_ready_o |=> trk_djob_valid_i && $stable(
      trk_djob_i
  ));

  a_ev_djob_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_djob_valid_i && !dt_ev_djob_ready_o |=> ev_djob_valid_i && $stable(
      ev_djob_i
  ));

  a_dat_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_dat_valid_i && !dt_dat_ready_o |=> ig_dat_valid_i && $stable(
      ig_dat_i
  ));

  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_fill_valid_i && !dt_fill_ready_o |=> mem_fill_valid_i && $stable(
      mem_fill_i
  ));

  a_inject_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_inject_valid_i && !dt_inject_ready_o |=> rg_inject_valid_i &&
      $stable(
      {rg_inject_three_i, rg_inject_pos2_i, rg_inject_two_i, rg_inject_pos1_i, rg_inject_pos0_i}
  ));

  a_dat_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_dato_valid_o && !ig_dato_ready_i |=> dt_dato_valid_o && $stable(
      dt_dato_flit_o
  ));

  // Events and valids are never unknown
  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        dt_ddone_valid_o,
        dt_drsp_valid_o,
        dt_wbb_valid_o,
        dt_dato_valid_o,
        dt_ecc_valid_o,
        dt_dat_ready_o,
        dt_fill_ready_o
      }
  ));

  a_ddone_known :
  assert property (@(posedge clk) disable iff (!rst_n) dt_ddone_valid_o |-> !$isunknown(
      dt_ddone_o
  ));

  // Without check bits there are no error events
  if (ECC_EN == 0) begin : g_plain
    a_no_ecc_events :
    assert property (@(posedge clk) disable iff (!rst_n) !dt_ecc_valid_o);
  end

  // Each bank has at most one user a cycle
  a_rd_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dt_rd_claim));

  a_fill_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dt_fill_claim));

  a_in_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dt_in_claim));

  a_scrub_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dt_scrub_claim));

  a_bank_conflict_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((dt_rd_claim & dt_fill_claim) | (dt_rd_claim & dt_in_claim) | (dt_fill_claim & dt_in_claim) |
       (dt_scrub_claim & (dt_rd_claim | dt_fill_claim | dt_in_claim))) == '0);

  // Reserved queues never overflow
  a_out_space :
  assert property (@(posedge clk) disable iff (!rst_n) dt_out_push |-> dt_out_ready);

  a_rd_done_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_rd_valid_s2_q && dt_rd_last_s2_q && !dt_rd_amo_s2_q |-> dt_rd_done_ready);

  // The count of flits on their way holds every hit read in the first two stages and every
  // atomic in the first three
  a_out_pend_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(dt_out_pend_q) == int'(dt_rd_valid_s1_q && (dt_rd_hart_s1_q || dt_rd_amo_s1_q)) +
      int'(dt_rd_valid_s2_q && (dt_rd_hart_s2_q || dt_rd_amo_s2_q)) + int'(dt_amo_push));

  a_amo_done_space :
  assert property (@(posedge clk) disable iff (!rst_n) dt_amo_valid_s5 |-> dt_amo_done_ready);

  // Read the take of a beat at its own tracker, where every other flag must stay low
  logic [TRK_W-1:0] take_trk;
  logic dt_in_take;

  assign take_trk = ig_dat_i[DATIF_TRK_LSB+:TRK_W];
  assign dt_in_take = dt_in_take_oh[take_trk];

  a_in_take_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_dat_valid_i |-> (dt_in_take_oh & ~(NUM_TRK_ALL'(1) << take_trk)) == '0)
  else $error("take of a beat for tracker %0d flagged at another tracker", take_trk);

  // The clears follow the destination that the beat is queued with
  a_in_clear_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_dat_valid_i |-> dt_trk_use_amo[take_trk] == (dt_in_in_dest == DEST_AMO) &&
      dt_trk_use_wbb[take_trk] == (dt_in_in_dest == DEST_WBB) &&
      dt_trk_use_arr[take_trk] == (dt_in_in_dest == DEST_ARRAY))
  else $error("clear choice of tracker %0d differs from its queued destination", take_trk);

  // Inbound data that is taken always has a registered destination, and a fill beat moves only
  // with one
  a_dat_in_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_in_accept && dt_in_take |-> dt_in_in_dest != DEST_NONE);

  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dt_f_go |-> dt_fhead_look_valid);

  // Record every M or O victim from its tracker start, with the beats not yet read out of its
  // way and the beats that a later write already reached
  logic start_dirty;
  logic [TRK_W-1:0] start_trk;
  logic [HST_W-1:0] start_state;
  logic [LINE_W-1:0] start_line;
  logic readout;
  logic [TRK_W-1:0] readout_trk;
  logic vic_active[NUM_TRK];
  logic [SET_W-1:0] vic_set[NUM_TRK];
  logic [WAY_W-1:0] vic_way[NUM_TRK];
  logic [BEATS_PER_LINE-1:0] vic_unread[NUM_TRK];
  logic [BEATS_PER_LINE-1:0] vic_overwritten[NUM_TRK];
  logic fill_early;
  logic in_early;
  logic readout_late;

  assign start_trk = tp_start_i[STF_TRK_LSB+:TRK_W];
  assign start_state = tp_start_i[STF_VIC_STATE_LSB+:HST_W];
  assign start_line = tp_start_i[STF_VIC_LINE_LSB+:LINE_W];
  assign start_dirty = tp_start_valid_i && tp_start_i[STF_MODE_LSB+:STM_W] == STM_ACTIVE &&
      tp_start_i[STF_VIC_VALID_LSB] && (start_state == HST_M || start_state == HST_O);
  assign readout = dt_rd_issue && dt_rd_job[DJF_KIND_LSB+:DJK_W] == DJK_RD_WBB;
  assign readout_trk = dt_rd_job[DJF_TRK_LSB+:TRK_W];

  function automatic logic readout_of(int trk);
    return readout && readout_trk == TRK_W'(trk) &&
        dt_rd_job[DJF_LINE_LSB+SLICE_W+:SET_W] == vic_set[trk] &&
        dt_rd_job[DJF_WAY_LSB+:WAY_W] == vic_way[trk];
  endfunction

  always_comb begin
    fill_early = 1'b0;
    in_early = 1'b0;
    readout_late = 1'b0;
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      if (vic_active[trk]) begin
        if (dt_f_write && dt_f_set == vic_set[trk] && dt_f_way == vic_way[trk] &&
            vic_unread[trk][dt_f_last]) begin
          fill_early = 1'b1;
        end
        if (dt_i_write && dt_i_set == vic_set[trk] && dt_i_way == vic_way[trk] &&
            vic_unread[trk][dt_i_last]) begin
          in_early = 1'b1;
        end
        if (readout_of(trk) && vic_overwritten[trk][dt_rd_last]) begin
          readout_late = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        vic_active[trk] <= 1'b0;
        vic_unread[trk] <= '0;
        vic_overwritten[trk] <= '0;
      end
    end else begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        if (vic_active[trk]) begin
          if (dt_f_write && dt_f_set == vic_set[trk] && dt_f_way == vic_way[trk]) begin
            vic_overwritten[trk][dt_f_last] <= 1'b1;
          end
          if (dt_i_write && dt_i_set == vic_set[trk] && dt_i_way == vic_way[trk]) begin
            vic_overwritten[trk][dt_i_last] <= 1'b1;
          end
          if (readout_of(trk)) begin
            vic_unread[trk][dt_rd_last] <= 1'b0;
            vic_active[trk] <= !dt_rd_last;
          end
        end
        if (start_dirty && start_trk == TRK_W'(trk)) begin
          vic_active[trk] <= 1'b1;
          vic_set[trk] <= start_line[SLICE_W+:SET_W];
          vic_way[trk] <= tp_start_i[STF_WAY_LSB+:WAY_W];
          vic_unread[trk] <= '1;
          vic_overwritten[trk] <= '0;
        end
      end
    end
  end

  // Dirty victims start only in request trackers, and one at a time per tracker
  a_victim_in_request_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_dirty |-> int'(start_trk) < NUM_TRK && !vic_active[start_trk]);

  // A fill beat is never written into a way before the victim's read-out has read that beat
  a_fill_after_readout :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_early)
  else $error("fill beat written into a victim's way before its read-out read the beat");

  // Inbound data into a victim's way follows the read-out too
  a_in_after_readout :
  assert property (@(posedge clk) disable iff (!rst_n) !in_early)
  else $error("inbound beat written into a victim's way before its read-out read the beat");

  // An inbound beat is held only while its tracker's victim beat is unread, give or take the
  // two cycles that the flags and the head's registered look-up take to fall
  logic in_hold_due;
  int in_hold_late;

  assign in_hold_due = int'(dt_i_trk) < NUM_TRK && vic_active[dt_i_trk] && vic_unread[dt_i_trk][dt_i_last];

  always_ff @(posedge clk) begin
    if (!rst_n || !dt_i_held || in_hold_due) begin
      in_hold_late <= 0;
    end else if (in_hold_late < 3) begin
      in_hold_late <= in_hold_late + 1;
    end
  end

  a_in_hold_reason :
  assert property (@(posedge clk) disable iff (!rst_n) in_hold_late <= 2);

  // A read-out never reads a beat that a later write has reached
  a_readout_before_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !readout_late)
  else $error("victim read-out read a beat of a later write");

  // Inbound data is taken within a bound. Cycles in which the head beat waits for its victim's
  // read-out are not counted, because the read-out can wait for DAT out without limit.
  int in_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !ig_dat_valid_i || dt_dat_ready_o) begin
      in_wait <= 0;
    end else if (!dt_i_held && in_wait <= IN_WAIT_MAX) begin
      in_wait <= in_wait + 1;
    end
  end

  a_dat_in_progress :
  assert property (@(posedge clk) disable iff (!rst_n) in_wait <= IN_WAIT_MAX);

  // A waiting inbound beat keeps its flit, destination and choice, and only its hold bit can
  // change as its victim beat is read out
  a_in_entry_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_dat_valid_i && !dt_dat_ready_o |=> $stable(dt_in_entry[IN_ENTRY_W-2:0]));

  // Follow WriteData owed per tracker, set by the expectations of trackers that pull
  logic [BEATS_PER_LINE-1:0] pull_owed[NUM_TRK_ALL];
  logic [HART_W-1:0] pull_hart[NUM_TRK_ALL];
  logic pull_sent[NUM_TRK_ALL];
  logic pull_take;
  logic pull_out;
  logic [TRK_W-1:0] in_trk;
  logic [HART_W-1:0] in_hart;
  logic in_last;
  logic in_snp;
  logic in_pull_due;
  logic in_snp_due;

  assign pull_take = trk_djob_valid_i && dt_trk_djob_ready_o &&
      (trk_djob_i[DJF_KIND_LSB+:DJK_W] == DJK_EXP_AMO ||
       (trk_djob_i[DJF_KIND_LSB+:DJK_W] == DJK_EXP_ARRAY && trk_djob_i[DJF_PULL_LSB]));
  assign pull_out = rspo_valid_i && rspo_op_i == RSPO_DATA_PULL && int'(rspo_trk_i) < NUM_TRK_ALL;
  assign in_trk = ig_dat_i[DATIF_TRK_LSB+:TRK_W];
  assign in_hart = ig_dat_i[DATIF_HART_LSB+:HART_W];
  assign in_last = ig_dat_i[DATIF_BEAT_LSB];
  assign in_snp = ig_dat_i[DATIF_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP_DATA;
  assign in_pull_due = !in_snp && int'(in_trk) < NUM_TRK_ALL && pull_owed[in_trk][in_last] &&
      pull_sent[in_trk] && pull_hart[in_trk] == in_hart;
  assign in_snp_due = in_snp && int'(in_trk) < NUM_TRK &&
      hm_snp_exp_i[int'(in_trk)*NUM_HARTS+int'(in_hart)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int trk = 0; trk < NUM_TRK_ALL; trk++) begin
        pull_owed[trk] <= '0;
        pull_sent[trk] <= 1'b0;
      end
    end else begin
      if (pull_out) begin
        pull_sent[rspo_trk_i] <= 1'b1;
      end
      if (dt_in_accept && dt_in_take && !in_snp && int'(in_trk) < NUM_TRK_ALL) begin
        pull_owed[in_trk] <= (dt_in_in_dest == DEST_AMO) ? '0 :
            pull_owed[in_trk] & ~(BEATS_PER_LINE'(1) << in_last);
      end
      if (pull_take) begin
        pull_owed[trk_djob_i[DJF_TRK_LSB+:TRK_W]] <= '1;
        pull_sent[trk_djob_i[DJF_TRK_LSB+:TRK_W]] <= 1'b0;
        pull_hart[trk_djob_i[DJF_TRK_LSB+:TRK_W]] <= trk_djob_i[DJF_HART_LSB+:HART_W];
      end
    end
  end

  // WriteData is taken only from the pulled hart after its DataPull while its beat is owed, and
  // snoop data only from a hart whose answer the collector waits for. Both must also have been
  // due when the beat reached the slice.
  a_in_pull_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_in_accept && dt_in_take && !in_snp |-> in_pull_due && ig_dat_elig_i)
  else $error("WriteData of hart %0d taken for tracker %0d, which does not wait for it", in_hart, in_trk);

  a_in_pull_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_in_accept && !$past(ig_dat_valid_i && !dt_dat_ready_o) && in_pull_due && ig_dat_elig_i |->
      dt_in_take)
  else $error("owed WriteData of hart %0d for tracker %0d dropped", in_hart, in_trk);

  a_in_snp_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_in_accept && dt_in_take && in_snp |-> in_snp_due && ig_dat_elig_i)
  else $error("snoop data of hart %0d taken for tracker %0d, which did not snoop it", in_hart, in_trk);

  // A dropped beat writes nothing and completes nothing
  a_in_drop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_i_go && !dt_i_take |->
      !dt_i_write && !dt_i_wbb_write && !dt_amo_opnd_valid && !dt_in_done_push);

  // Count accepted jobs per kind and tracker so that every completion matches one, for request
  // and eviction trackers alike. A drop is not counted itself, it retires the tracker's
  // expectation of the same destination.
  localparam int KINDS = 1 << DJK_W;

  logic [1:0] job_count[KINDS][NUM_TRK_ALL];
  logic [DJK_W-1:0] done_kind;
  logic [TRK_W-1:0] done_trk;
  logic done_known;
  logic trk_take;
  logic ev_take;
  logic trk_counted;
  logic ev_counted;
  logic trk_drop;
  logic trk_drop_wbb;
  logic trk_drop_arr;
  logic ev_drop;
  logic [TRK_W-1:0] trk_job_trk;
  logic [TRK_W-1:0] ev_job_trk;

  assign trk_take = trk_djob_valid_i && dt_trk_djob_ready_o;
  assign ev_take = ev_djob_valid_i && dt_ev_djob_ready_o;
  assign trk_drop_wbb = trk_take && trk_djob_i[DJF_KIND_LSB+:DJK_W] == DJK_DROP_WBB;
  assign trk_drop_arr = trk_take && trk_djob_i[DJF_KIND_LSB+:DJK_W] == DJK_DROP_ARRAY;
  assign trk_drop = trk_drop_wbb || trk_drop_arr;
  assign ev_drop = ev_take && ev_djob_i[DJF_KIND_LSB+:DJK_W] == DJK_DROP_WBB;
  assign trk_counted = trk_take && !trk_drop;
  assign ev_counted = ev_take && !ev_drop;
  assign trk_job_trk = trk_djob_i[DJF_TRK_LSB+:TRK_W];
  assign ev_job_trk = ev_djob_i[DJF_TRK_LSB+:TRK_W];
  assign done_kind = dt_ddone_o[DDF_KIND_LSB+:DJK_W];
  assign done_trk = dt_ddone_o[DDF_TRK_LSB+:TRK_W];
  assign done_known = (int'(done_trk) < NUM_TRK_ALL) && (job_count[done_kind][done_trk] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int trk = 0; trk < NUM_TRK_ALL; trk++) begin
          job_count[kind][trk] <= '0;
        end
      end
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int trk = 0; trk < NUM_TRK_ALL; trk++) begin
          job_count[kind][trk] <= job_count[kind][trk] +
              2'(trk_counted && trk_djob_i[DJF_KIND_LSB+:DJK_W] == DJK_W'(kind) &&
                 trk_job_trk == TRK_W'(trk)) +
              2'(ev_counted && ev_djob_i[DJF_KIND_LSB+:DJK_W] == DJK_W'(kind) &&
                 ev_job_trk == TRK_W'(trk)) -
              2'(dt_ddone_valid_o && done_known && done_kind == DJK_W'(kind) &&
                 done_trk == TRK_W'(trk)) -
              2'(trk_drop_wbb && kind == int'(DJK_EXP_WBB) && trk_job_trk == TRK_W'(trk) &&
                 job_count[kind][trk] != '0) -
              2'(trk_drop_arr && kind == int'(DJK_EXP_ARRAY) && trk_job_trk == TRK_W'(trk) &&
                 job_count[kind][trk] != '0) -
              2'(ev_drop && kind == int'(DJK_EXP_WBB) && ev_job_trk == TRK_W'(trk) &&
                 job_count[kind][trk] != '0);
        end
      end
    end
  end

  a_ddone_registered :
  assert property (@(posedge clk) disable iff (!rst_n) dt_ddone_valid_o |-> done_known);

  // At most one job of a kind per tracker is outstanding
  a_trk_one_job_per_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_take |-> job_count[trk_djob_i[DJF_KIND_LSB+:DJK_W]][trk_djob_i[DJF_TRK_LSB+:TRK_W]] == '0);

  a_ev_one_job_per_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_take |-> job_count[ev_djob_i[DJF_KIND_LSB+:DJK_W]][ev_djob_i[DJF_TRK_LSB+:TRK_W]] == '0);

  // A drop retires an outstanding expectation whose data never comes
  a_trk_drop_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_drop_wbb |-> int'(trk_job_trk) < NUM_TRK_ALL && job_count[DJK_EXP_WBB][trk_job_trk] != '0);

  a_trk_drop_array_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_drop_arr |-> int'(trk_job_trk) < NUM_TRK_ALL && job_count[DJK_EXP_ARRAY][trk_job_trk] != '0);

  // Only trackers clear array destinations
  a_ev_no_array_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_take |-> ev_djob_i[DJF_KIND_LSB+:DJK_W] != DJK_DROP_ARRAY);

  a_ev_drop_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_drop |-> int'(ev_job_trk) < NUM_TRK && job_count[DJK_EXP_WBB][ev_job_trk] != '0);

  a_drop_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_drop_wbb && ev_drop |-> trk_job_trk != ev_job_trk);

  a_drop_without_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_drop_wbb || ev_drop) && dt_ddone_valid_o && done_kind == DJK_EXP_WBB |->
      (!trk_drop_wbb || done_trk != trk_job_trk) && (!ev_drop || done_trk != ev_job_trk));

  a_drop_array_without_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_drop_arr && dt_ddone_valid_o && done_kind == DJK_EXP_ARRAY |-> done_trk != trk_job_trk);

  // Atomic jobs come only in a build with atomics, and only from request trackers
  if (AMO_EN == 0) begin : g_no_amo
    a_no_amo_jobs :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_take |-> trk_djob_i[DJF_KIND_LSB+:DJK_W] != DJK_EXP_AMO &&
        trk_djob_i[DJF_KIND_LSB+:DJK_W] != DJK_AMO);
  end

  a_amo_request_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_take && trk_djob_i[DJF_KIND_LSB+:DJK_W] inside {DJK_EXP_AMO, DJK_AMO} |->
      int'(trk_job_trk) < NUM_TRK);

  a_ev_no_amo :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_take |-> !(ev_djob_i[DJF_KIND_LSB+:DJK_W] inside {DJK_EXP_AMO, DJK_AMO}));

  // The operand store takes data only for a tracker that expects an operand
  a_amo_operand_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_amo_opnd_valid |-> int'(dt_i_trk) < NUM_TRK && job_count[DJK_EXP_AMO][dt_i_trk] != '0)
  else $error("operand stored for tracker %0d without an operand expectation", dt_i_trk);

  // Follow every atomic that reads the array to the slot reserved for its write, five cycles on
  localparam int AMO_WRITE_DELAY = 5;

  logic amo_read;
  logic slot_valid[AMO_WRITE_DELAY];
  logic [BANK_W-1:0] slot_bank[AMO_WRITE_DELAY];
  logic [ROW_ADDR_W-1:0] slot_row[AMO_WRITE_DELAY];

  assign amo_read = dt_rd_issue && dt_rd_amo && !dt_rd_job[DJF_ERR_LSB];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < AMO_WRITE_DELAY; stage++) begin
        slot_valid[stage] <= 1'b0;
      end
    end else begin
      slot_valid[0] <= amo_read;
      slot_bank[0]  <= dt_rd_bank;
      slot_row[0]   <= dt_rd_row;
      for (int stage = 1; stage < AMO_WRITE_DELAY; stage++) begin
        slot_valid[stage] <= slot_valid[stage-1];
        slot_bank[stage]  <= slot_bank[stage-1];
        slot_row[stage]   <= slot_row[stage-1];
      end
    end
  end

  // An atomic writes exactly the bank and row that it read, in the reserved slot
  a_amo_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_amo_write |-> slot_valid[AMO_WRITE_DELAY-1] &&
      dt_in_claim == NUM_BANKS'(1) << slot_bank[AMO_WRITE_DELAY-1] &&
      dt_second_row == slot_row[AMO_WRITE_DELAY-1] && !dt_i_write)
  else $error("atomic write outside its reserved slot or to another row");

  // The reserved slot is used unless the beat could not be corrected
  a_amo_slot_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid[AMO_WRITE_DELAY-1] |-> dt_amo_valid_s5 && (dt_amo_write || dt_amo_fail_s5))
  else $error("reserved atomic write slot left unused");

  // Every atomic job sends exactly one AtomicData
  logic [NUM_TRK-1:0] amo_owed;
  logic amo_take;
  logic amo_data_out;
  logic [TRK_W-1:0] amo_data_trk;

  assign amo_take = trk_take && trk_djob_i[DJF_KIND_LSB+:DJK_W] == DJK_AMO;
  assign amo_data_out = dt_dato_valid_o && ig_dato_ready_i &&
      dt_dato_flit_o[DATOF_OP_LSB+:DATO_OP_W] == DATO_ATOMIC_DATA;
  assign amo_data_trk = dt_dato_flit_o[DATOF_TRK_LSB+:TRK_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amo_owed <= '0;
    end else begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        if (amo_take && trk_job_trk == TRK_W'(trk)) begin
          amo_owed[trk] <= 1'b1;
        end else if (amo_data_out && amo_data_trk == TRK_W'(trk)) begin
          amo_owed[trk] <= 1'b0;
        end
      end
    end
  end

  a_amo_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) amo_take |-> !amo_owed[trk_job_trk]);

  a_amo_data_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_data_out |-> int'(amo_data_trk) < NUM_TRK && amo_owed[amo_data_trk])
  else $error("AtomicData for tracker %0d without an atomic job", amo_data_trk);

  a_amo_data_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_data_out |-> dt_dato_flit_o[DATOF_GRANT_LSB+:GRANT_W] == GRANT_NONE &&
      dt_dato_flit_o[DATOF_DATA_LSB+AMO_DATA_W+:DATA_W-AMO_DATA_W] == '0);

endmodule
