// Home snoop fan-out and response collection checker

module apl_home_chk (
    clk,
    rst_n,
    trk_snp_valid_i,
    hm_trk_snp_ready_o,
    trk_snp_i,
    ev_snp_valid_i,
    hm_ev_snp_ready_o,
    ev_snp_i,
    st_snp_valid_i,
    hm_st_snp_ready_o,
    st_snp_i,
    st_xdone_valid_i,
    hm_xdone_ready_o,
    st_xdone_i,
    hm_snp_valid_o,
    ig_snp_ready_i,
    hm_snp_flit_o,
    ig_rsp_valid_i,
    ig_rsp_i,
    dt_drsp_valid_i,
    dt_drsp_i,
    hm_sdone_valid_o,
    hm_sdone_o,
    hm_err_valid_o,
    hm_err_trk_o,
    hm_err_hart_o,
    hm_err_more_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  // Cycles from an answer at the port to its error report
  localparam int ERR_LATENCY = 1;

  input logic clk;
  input logic rst_n;
  input logic trk_snp_valid_i;
  input logic hm_trk_snp_ready_o;
  input logic [SJOB_W-1:0] trk_snp_i;
  input logic ev_snp_valid_i;
  input logic hm_ev_snp_ready_o;
  input logic [SJOB_W-1:0] ev_snp_i;
  input logic st_snp_valid_i;
  input logic hm_st_snp_ready_o;
  input logic [SJOB_W-1:0] st_snp_i;
  input logic st_xdone_valid_i;
  input logic hm_xdone_ready_o;
  input logic [XDONE_W-1:0] st_xdone_i;
  input logic hm_snp_valid_o;
  input logic ig_snp_ready_i;
  input logic [SNP_FLIT_W-1:0] hm_snp_flit_o;
  input logic ig_rsp_valid_i;
  input logic [REVT_W-1:0] ig_rsp_i;
  input logic dt_drsp_valid_i;
  input logic [DRSP_W-1:0] dt_drsp_i;
  input logic hm_sdone_valid_o;
  input logic [SDONE_W-1:0] hm_sdone_o;
  input logic hm_err_valid_o;
  input logic [TRK_W-1:0] hm_err_trk_o;
  input logic [HART_W-1:0] hm_err_hart_o;
  input logic hm_err_more_o;

  // Decode the interfaces
  logic trk_take;
  logic ev_take;
  logic [TRK_W-1:0] trk_job_trk;
  logic [TRK_W-1:0] ev_job_trk;
  logic snp_take;
  logic [TRK_W-1:0] snp_trk;
  logic [HART_W-1:0] snp_hart;
  logic rsp_take;
  logic [TRK_W-1:0] rsp_trk;
  logic [HART_W-1:0] rsp_hart;
  logic [TRK_W-1:0] drsp_trk;
  logic [HART_W-1:0] drsp_hart;
  logic [TRK_W-1:0] done_trk;
  logic st_take;
  logic [TRK_W-1:0] st_job_trk;
  logic snp_offer;
  logic xdone_take;
  logic done_offer;

  assign trk_take = trk_snp_valid_i && hm_trk_snp_ready_o;
  assign ev_take = ev_snp_valid_i && hm_ev_snp_ready_o;
  assign trk_job_trk = trk_snp_i[SJF_TRK_LSB+:TRK_W];
  assign ev_job_trk = ev_snp_i[SJF_TRK_LSB+:TRK_W];
  assign snp_take = hm_snp_valid_o && ig_snp_ready_i;
  assign snp_trk = hm_snp_flit_o[SNPF_TRK_LSB+:TRK_W];
  assign snp_hart = hm_snp_flit_o[SNPF_HART_LSB+:HART_W];
  assign rsp_take = ig_rsp_valid_i && ig_rsp_i[REF_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP;
  assign rsp_trk = ig_rsp_i[REF_TRK_LSB+:TRK_W];
  assign rsp_hart = ig_rsp_i[REF_HART_LSB+:HART_W];
  assign drsp_trk = dt_drsp_i[DRF_TRK_LSB+:TRK_W];
  assign drsp_hart = dt_drsp_i[DRF_HART_LSB+:HART_W];
  assign done_trk = hm_sdone_o[SDF_TRK_LSB+:TRK_W];
  assign st_take = st_snp_valid_i && hm_st_snp_ready_o;
  assign st_job_trk = st_snp_i[SJF_TRK_LSB+:TRK_W];
  assign snp_offer = snp_take && hm_snp_flit_o[SNPF_OP_LSB+:SNP_OP_W] == SNP_STASH_OFFER;
  assign xdone_take = st_xdone_valid_i && hm_xdone_ready_o;
  assign done_offer = hm_sdone_o[SDF_SRC_LSB+:SJS_W] == SJS_STASH;

  // Offers queued and not yet sent, which take no collection row
  logic offer_out[NUM_TRK];
  logic [SJOB_W-1:0] offer_rec[NUM_TRK];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        offer_out[trk] <= 1'b0;
      end
    end else begin
      if (snp_offer && int'(snp_trk) < NUM_TRK) begin
        offer_out[snp_trk] <= 1'b0;
      end
      if (st_take && int'(st_job_trk) < NUM_TRK) begin
        offer_out[st_job_trk] <= 1'b1;
        offer_rec[st_job_trk] <= st_snp_i;
      end
    end
  end

  // Own record of every job: what was sent and what was answered
  logic job_out[NUM_TRK];
  logic [SJS_W-1:0] job_src[NUM_TRK];
  logic [SJOB_W-1:0] job_rec[NUM_TRK];
  logic [NUM_HARTS-1:0] sent[NUM_TRK];
  logic [NUM_HARTS-1:0] answered[NUM_TRK];
  logic [NUM_HARTS-1:0] imask[NUM_TRK];
  logic any_fwd[NUM_TRK];
  logic any_data[NUM_TRK];
  logic any_dirty[NUM_TRK];

  // An answer is due when its snoop went out and it has not been answered, a SnpResp also only
  // when the ingress judged it due at arrival, and snoop data only when the data array took it
  // and no SnpResp of its hart judged due is taken beside it
  logic rsp_due;
  logic drsp_due;
  logic rsp_bad;
  logic drsp_bad;

  assign rsp_due = ig_rsp_i[REF_ELIG_LSB] && int'(rsp_trk) < NUM_TRK && job_out[rsp_trk] &&
      sent[rsp_trk][rsp_hart] && !answered[rsp_trk][rsp_hart];
  assign drsp_due = dt_drsp_i[DRF_TAKE_LSB] && int'(drsp_trk) < NUM_TRK && job_out[drsp_trk] &&
      sent[drsp_trk][drsp_hart] && !answered[drsp_trk][drsp_hart] &&
      !(rsp_take && ig_rsp_i[REF_ELIG_LSB] && rsp_trk == drsp_trk && rsp_hart == drsp_hart);
  assign rsp_bad = rsp_take && !rsp_due;
  assign drsp_bad = dt_drsp_valid_i && !drsp_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        job_out[trk] <= 1'b0;
      end
    end else begin
      if (hm_sdone_valid_o && !done_offer && int'(done_trk) < NUM_TRK) begin
        job_out[done_trk] <= 1'b0;
      end
      if (trk_take) begin
        job_out[trk_job_trk] <= 1'b1;
        job_src[trk_job_trk] <= SJS_TRK;
        job_rec[trk_job_trk] <= trk_snp_i;
        sent[trk_job_trk] <= '0;
        answered[trk_job_trk] <= '0;
        imask[trk_job_trk] <= '0;
        any_fwd[trk_job_trk] <= 1'b0;
        any_data[trk_job_trk] <= 1'b0;
        any_dirty[trk_job_trk] <= 1'b0;
      end
      if (ev_take) begin
        job_out[ev_job_trk] <= 1'b1;
        job_src[ev_job_trk] <= SJS_EVICT;
        job_rec[ev_job_trk] <= ev_snp_i;
        sent[ev_job_trk] <= '0;
        answered[ev_job_trk] <= '0;
        imask[ev_job_trk] <= '0;
        any_fwd[ev_job_trk] <= 1'b0;
        any_data[ev_job_trk] <= 1'b0;
        any_dirty[ev_job_trk] <= 1'b0;
      end
      if (snp_take && !snp_offer && int'(snp_trk) < NUM_TRK) begin
        sent[snp_trk][snp_hart] <= 1'b1;
      end
      if (rsp_take && rsp_due) begin
        answered[rsp_trk][rsp_hart] <= 1'b1;
        if (ig_rsp_i[REF_STATE_LSB] == RESP_I) imask[rsp_trk][rsp_hart] <= 1'b1;
        if (ig_rsp_i[REF_FWD_LSB]) any_fwd[rsp_trk] <= 1'b1;
      end
      if (dt_drsp_valid_i && drsp_due) begin
        answered[drsp_trk][drsp_hart] <= 1'b1;
        if (dt_drsp_i[DRF_STATE_LSB] == RESP_I) imask[drsp_trk][drsp_hart] <= 1'b1;
        if (dt_drsp_i[DRF_FWD_LSB]) any_fwd[drsp_trk] <= 1'b1;
        any_data[drsp_trk] <= 1'b1;
        if (dt_drsp_i[DRF_DIRTY_LSB]) any_dirty[drsp_trk] <= 1'b1;
      end
    end
  end

  // Sources hold their offers, and the SNP output holds its flit
  a_trk_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_snp_valid_i && !hm_trk_snp_ready_o |=> trk_snp_valid_i && $stable(
      trk_snp_i
  ))
  else $error("tracker snoop job dropped or changed before ready");
  a_ev_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_snp_valid_i && !hm_ev_snp_ready_o |=> ev_snp_valid_i && $stable(
      ev_snp_i
  ))
  else $error("eviction snoop job dropped or changed before ready");
  a_st_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_snp_valid_i && !hm_st_snp_ready_o |=> st_snp_valid_i && $stable(
      st_snp_i
  ))
  else $error("stash offer job dropped or changed before ready");
  a_xdone_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_xdone_valid_i && !hm_xdone_ready_o |=> st_xdone_valid_i && $stable(
      st_xdone_i
  ))
  else $error("stash offer completion dropped or changed before ready");
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hm_snp_valid_o && !ig_snp_ready_i |=> hm_snp_valid_o && $stable(
      hm_snp_flit_o
  ))
  else $error("snoop flit dropped or changed before ready");

  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hm_trk_snp_ready_o, hm_ev_snp_ready_o, hm_snp_valid_o, hm_sdone_valid_o, hm_err_valid_o}
  ))
  else $error("home valid or ready unknown");

  // At most one job per tracker is outstanding
  a_trk_job_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_take |-> int'(trk_job_trk) < NUM_TRK && !job_out[trk_job_trk])
  else $error("snoop job for tracker %0d while its last one is outstanding", trk_job_trk);
  a_ev_job_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_take |-> int'(ev_job_trk) < NUM_TRK && !job_out[ev_job_trk] &&
      !(trk_take && trk_job_trk == ev_job_trk))
  else $error("snoop job for tracker %0d while its last one is outstanding", ev_job_trk);

  // Each snoop goes to a target of the job, once, and carries the job's fields
  a_snp_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_take && !snp_offer |-> int'(snp_trk) < NUM_TRK && job_out[snp_trk] &&
      job_rec[snp_trk][SJF_HARTS_LSB+int'(snp_hart)] && !sent[snp_trk][snp_hart])
  else $error("snoop to hart %0d for tracker %0d is not due", snp_hart, snp_trk);
  a_snp_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_take && !snp_offer |->
      hm_snp_flit_o[SNPF_OP_LSB+:SNP_OP_W] == job_rec[snp_trk][SJF_OP_LSB+:SNP_OP_W] &&
      hm_snp_flit_o[SNPF_LINE_LSB+:LINE_W] == job_rec[snp_trk][SJF_LINE_LSB+:LINE_W] &&
      hm_snp_flit_o[SNPF_FWD_HART_LSB+:HART_W] == job_rec[snp_trk][SJF_FWD_HART_LSB+:HART_W] &&
      hm_snp_flit_o[SNPF_FWD_TXN_LSB+:TXN_W] == job_rec[snp_trk][SJF_FWD_TXN_LSB+:TXN_W])
  else $error("snoop for tracker %0d does not carry its job's fields", snp_trk);

  // An offer goes once, to its one target, with its line
  a_offer_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) st_take |-> $onehot(
      st_snp_i[SJF_HARTS_LSB+:NUM_HARTS]
  ) && st_snp_i[SJF_OP_LSB+:SNP_OP_W] == SNP_STASH_OFFER && !offer_out[st_job_trk])
  else $error("stash offer job for tracker %0d is malformed or repeated", st_job_trk);
  a_offer_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_offer |-> int'(snp_trk) < NUM_TRK && offer_out[snp_trk] &&
      offer_rec[snp_trk][SJF_HARTS_LSB+int'(snp_hart)] &&
      hm_snp_flit_o[SNPF_LINE_LSB+:LINE_W] == offer_rec[snp_trk][SJF_LINE_LSB+:LINE_W])
  else $error("stash offer to hart %0d for tracker %0d is not due", snp_hart, snp_trk);

  // Offer completions pass through in order, one cycle late
  a_xdone_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      xdone_take |=> hm_sdone_valid_o && hm_sdone_o == $past(
      st_xdone_i
  ))
  else $error("stash offer completion lost on its way to the trackers");
  a_xdone_only :
  assert property (@(posedge clk) disable iff (!rst_n) hm_sdone_valid_o && done_offer |-> $past(
      xdone_take
  ))
  else $error("stash offer completion of tracker %0d without a source", done_trk);

  // A stray answer is a protocol error that the home drops and reports, so it is reached
  // here, not assumed away
  c_rsp_stray :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take && !rsp_due);
  c_drsp_stray :
  cover property (@(posedge clk) disable iff (!rst_n) dt_drsp_valid_i && !drsp_due);

  // Protocol errors are reported, and only those
  a_err_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_bad || drsp_bad |-> ##ERR_LATENCY hm_err_valid_o)
  else $error("answer that was not due is not reported");
  a_err_only_bad :
  assert property (@(posedge clk) disable iff (!rst_n) hm_err_valid_o |-> $past(
      rsp_bad || drsp_bad, ERR_LATENCY
  ))
  else
    $error(
        "error reported for tracker %0d hart %0d without a bad answer", hm_err_trk_o, hm_err_hart_o
    );

  // Two bad answers of one cycle are both reported, the second as a count
  a_err_second_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_bad && drsp_bad |-> ##ERR_LATENCY hm_err_valid_o && hm_err_more_o)
  else $error("second answer that was not due in the cycle is not reported");
  a_err_second_only_bad :
  assert property (@(posedge clk) disable iff (!rst_n) hm_err_more_o |-> hm_err_valid_o && $past(
      rsp_bad && drsp_bad, ERR_LATENCY
  ))
  else $error("second error reported without two bad answers");
  a_err_first_kept :
  assert property (@(posedge clk) disable iff (!rst_n) hm_err_more_o |->
      hm_err_trk_o == $past(rsp_trk, ERR_LATENCY) && hm_err_hart_o == $past(rsp_hart, ERR_LATENCY))
  else $error("SnpResp not kept in full beside a second error");
  a_err_record :
  assert property (@(posedge clk) disable iff (!rst_n) hm_err_valid_o |->
      hm_err_trk_o == $past(rsp_bad ? rsp_trk : drsp_trk, ERR_LATENCY) &&
      hm_err_hart_o == $past(rsp_bad ? rsp_hart : drsp_hart, ERR_LATENCY))
  else $error("error record does not name the bad answer");
  c_err_second :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_bad && drsp_bad);

  // Completion once every target has answered, with the job's source and summary
  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      hm_sdone_valid_o && !done_offer |-> int'(done_trk) < NUM_TRK && job_out[done_trk] &&
      sent[done_trk] == job_rec[done_trk][SJF_HARTS_LSB+:NUM_HARTS] &&
      answered[done_trk] == job_rec[done_trk][SJF_HARTS_LSB+:NUM_HARTS])
  else $error("snoop completion of tracker %0d before every target answered", done_trk);
  a_done_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
      hm_sdone_valid_o && !done_offer |-> hm_sdone_o[SDF_SRC_LSB+:SJS_W] == job_src[done_trk] &&
      hm_sdone_o[SDF_IMASK_LSB+:NUM_HARTS] == imask[done_trk] &&
      hm_sdone_o[SDF_FWD_LSB] == any_fwd[done_trk] && hm_sdone_o[SDF_DATA_LSB] == any_data[done_trk] &&
      hm_sdone_o[SDF_DIRTY_LSB] == any_dirty[done_trk])
  else $error("snoop completion of tracker %0d carries a wrong summary", done_trk);

endmodule
