// Data array checker

module apl_data_chk #(
    parameter int ECC_EN = 1
) (
    clk,
    rst_n,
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
    dt_fhead_look_valid,
    dt_vic_pend_q
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam int INJ_POS_W = $clog2(DATA_W + DATA_ECC_W);
  localparam int DEST_W = 2;
  localparam logic [DEST_W-1:0] DEST_NONE = 2'd0;

  // Inbound data waits at most this long for banks and completion space
  localparam int IN_WAIT_MAX = 32;

  input logic clk;
  input logic rst_n;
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
  input logic dt_fhead_look_valid;
  input logic [NUM_TRK-1:0] dt_vic_pend_q;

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
      {rg_inject_two_i, rg_inject_pos1_i, rg_inject_pos0_i}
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
      dt_rd_valid_s2_q && dt_rd_last_s2_q |-> dt_rd_done_ready);

  // Inbound data always has a registered destination, and a fill beat moves only with one
  a_dat_in_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dt_in_accept |-> dt_in_in_dest != DEST_NONE);

  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dt_f_go |-> dt_fhead_look_valid);

  // A fill never writes its way before the victim there has been read out
  a_fill_after_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_f_write |-> int'(dt_f_trk) < NUM_TRK && !dt_vic_pend_q[dt_f_trk]);

  // Inbound data is taken within a bound
  a_dat_in_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_dat_valid_i |-> ##[0:IN_WAIT_MAX] dt_dat_ready_o);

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

endmodule
