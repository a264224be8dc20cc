// Memory port checker

module apl_mem_chk (
    clk,
    rst_n,
    trk_mjob_valid_i,
    mem_trk_mjob_ready_o,
    trk_mjob_i,
    ev_mjob_valid_i,
    mem_ev_mjob_ready_o,
    ev_mjob_i,
    mem_wbb_free_o,
    mem_wbb_free2_o,
    mem_wbb_free_id_o,
    mem_pwt_free_id,
    mem_pwt_free,
    mem_pwt_free2,
    mem_unpin,
    mem_wdone,
    tp_wbb_claim_i,
    dt_wbb_valid_i,
    dt_wbb_i,
    mem_fill_valid_o,
    dt_fill_ready_i,
    mem_fill_o,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    wbb_claimed,
    wbb_fwd,
    wbb_pin,
    wbb_pin_set,
    wbb_line,
    wbb_offer_ids,
    wdp_f_beat,
    wdp_f_wbb,
    wdp_f_wbb_copy,
    pwt_valid,
    pwt_issued,
    pwt_issue,
    pwt_line,
    pwt_b2_valid,
    pwt_b2_match,
    mem_pin_valid,
    mem_pin_wbb,
    mem_pin_ready,
    arq_push,
    arq_room,
    arq_count,
    mem_pwt_retire,
    mem_pwt_fail,
    mem_mdone_valid_o,
    mem_mdone_o,
    mem_ret_valid_o,
    mem_ret_line_o,
    mem_ret_err_o,
    mem_en_q,
    mem_cancel_req,
    mem_cancel_req_wbb,
    tp_pz_kill_i,
    tp_pz_kill_line_i,
    rg_pz_clear_i,
    rg_pz_clear_index_i,
    mem_pz_valid_o,
    mem_pz_line_o,
    mem_pz_evt_valid_o,
    mem_pz_evt_full_o,
    pz_ins,
    pz_ins_line,
    pz_full,
    pz_okay,
    pz_okay_line,
    pwt_b2_move,
    pwt_b2_err,
    mem_wfail_valid_q,
    mem_berr_line_q,
    mem_rd_poison_q,
    mem_fwd,
    mem_offer,
    mem_claim,
    mem_fbeat_valid,
    mem_fbeat_ready,
    mem_fbeat,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  // Offers of the writeback buffer, one for each outcome of the claim, the write end and the
  // unpin
  localparam integer OFFER_SEL_W = 3;
  localparam integer OFFER_VARIANTS = 1 << OFFER_SEL_W;

  input wire clk;
  input wire rst_n;
  input wire trk_mjob_valid_i;
  input wire mem_trk_mjob_ready_o;
  input wire [MJOB_W-1:0] trk_mjob_i;
  input wire ev_mjob_valid_i;
  input wire mem_ev_mjob_ready_o;
  input wire [MJOB_W-1:0] ev_mjob_i;
  input wire mem_wbb_free_o;
  input wire mem_wbb_free2_o;
  input wire [WBB_W-1:0] mem_wbb_free_id_o;
  input wire [$clog2(NUM_PWT)-1:0] mem_pwt_free_id;
  input wire mem_pwt_free;
  input wire mem_pwt_free2;
  input wire mem_unpin;
  input wire mem_wdone;
  input wire tp_wbb_claim_i;
  input wire dt_wbb_valid_i;
  // Only the entry field of buffer writes is checked here
  input wire [WBW_W-1:0] dt_wbb_i;
  input wire mem_fill_valid_o;
  input wire dt_fill_ready_i;
  input wire [FILL_W-1:0] mem_fill_o;
  input wire [AXI_WID_W-1:0] m_axi_awid;
  input wire [ADDR_W-1:0] m_axi_awaddr;
  input wire [AXI_LEN_W-1:0] m_axi_awlen;
  input wire [AXI_SIZE_W-1:0] m_axi_awsize;
  input wire [AXI_BURST_W-1:0] m_axi_awburst;
  input wire m_axi_awvalid;
  input wire m_axi_awready;
  input wire [DATA_W-1:0] m_axi_wdata;
  input wire [STRB_W-1:0] m_axi_wstrb;
  input wire m_axi_wlast;
  input wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [AXI_RID_W-1:0] m_axi_arid;
  input wire [ADDR_W-1:0] m_axi_araddr;
  input wire [AXI_LEN_W-1:0] m_axi_arlen;
  input wire [AXI_SIZE_W-1:0] m_axi_arsize;
  input wire [AXI_BURST_W-1:0] m_axi_arburst;
  input wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [NUM_WBB-1:0] wbb_claimed;
  input wire [NUM_WBB-1:0] wbb_fwd;
  input wire [NUM_WBB-1:0] wbb_pin;
  input wire [NUM_WBB-1:0] wbb_pin_set;
  input wire [NUM_WBB*LINE_W-1:0] wbb_line;
  input wire [OFFER_VARIANTS*WBB_W-1:0] wbb_offer_ids;
  input wire wdp_f_beat;
  input wire [WBB_W-1:0] wdp_f_wbb;
  input wire [WBB_W-1:0] wdp_f_wbb_copy;
  input wire [NUM_PWT-1:0] pwt_valid;
  input wire [NUM_PWT-1:0] pwt_issued;
  input wire [NUM_PWT-1:0] pwt_issue;
  input wire [NUM_PWT*LINE_W-1:0] pwt_line;
  input wire pwt_b2_valid;
  input wire [NUM_PWT-1:0] pwt_b2_match;
  input wire mem_pin_valid;
  input wire [WBB_W-1:0] mem_pin_wbb;
  input wire mem_pin_ready;
  input wire arq_push;
  input wire arq_room;
  input wire [2:0] arq_count;
  input wire [NUM_PWT-1:0] mem_pwt_retire;
  input wire [NUM_PWT-1:0] mem_pwt_fail;
  input wire mem_mdone_valid_o;
  input wire [MDONE_W-1:0] mem_mdone_o;
  input wire mem_ret_valid_o;
  input wire [LINE_W-1:0] mem_ret_line_o;
  input wire mem_ret_err_o;
  input wire mem_en_q;
  input wire mem_cancel_req;
  input wire [WBB_W-1:0] mem_cancel_req_wbb;
  input wire tp_pz_kill_i;
  input wire [LINE_W-1:0] tp_pz_kill_line_i;
  input wire rg_pz_clear_i;
  input wire [$clog2(NUM_POISON)-1:0] rg_pz_clear_index_i;
  input wire [NUM_POISON-1:0] mem_pz_valid_o;
  input wire [NUM_POISON*LINE_W-1:0] mem_pz_line_o;
  input wire mem_pz_evt_valid_o;
  input wire mem_pz_evt_full_o;
  input wire pz_ins;
  input wire [LINE_W-1:0] pz_ins_line;
  input wire pz_full;
  input wire pz_okay;
  input wire [LINE_W-1:0] pz_okay_line;
  input wire pwt_b2_move;
  input wire pwt_b2_err;
  input wire mem_wfail_valid_q;
  input wire [LINE_W-1:0] mem_berr_line_q;
  input wire [(1<<AXI_RID_W)-1:0] mem_rd_poison_q;
  // Forwarding before this cycle's claim, which takes the entry on offer
  input wire [NUM_WBB-1:0] mem_fwd;
  input wire [NUM_WBB-1:0] mem_offer;
  input wire mem_claim;
  input wire mem_fbeat_valid;
  input wire mem_fbeat_ready;
  input wire [FILL_W-1:0] mem_fbeat;
  input wire [AXI_RESP_W-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  input wire m_axi_bready;

  localparam integer TRK_SPACE = 1 << TRK_W;

  wire [WBB_W-1:0] write_wbb = dt_wbb_i[WBF_WBB_LSB+:WBB_W];
  wire [MJK_W-1:0] trk_kind = trk_mjob_i[MJF_KIND_LSB+:MJK_W];

  // Forwarding as a read deciding this cycle sees it
  wire [NUM_WBB-1:0] fwd_now = mem_claim ? (mem_fwd & ~mem_offer) : mem_fwd;
  wire [MJK_W-1:0] ev_kind = ev_mjob_i[MJF_KIND_LSB+:MJK_W];
  wire [WBB_W-1:0] ev_wbb = ev_mjob_i[MJF_WBB_LSB+:WBB_W];
  wire [WBB_W-1:0] trk_wbb = trk_mjob_i[MJF_WBB_LSB+:WBB_W];

  // Cancels offered and taken on each port
  wire trk_cancel = trk_mjob_valid_i && trk_kind == MJK_CANCEL;
  wire ev_cancel = ev_mjob_valid_i && ev_kind == MJK_CANCEL;
  wire trk_cancel_take = trk_cancel && mem_trk_mjob_ready_o;
  wire ev_cancel_take = ev_cancel && mem_ev_mjob_ready_o;
  wire trk_other_take = trk_mjob_valid_i && mem_trk_mjob_ready_o &&
      trk_kind != MJK_READ && trk_kind != MJK_FLUSH_WAIT;

  // Payloads of the AXI channels the port drives
  wire [AXI_WID_W+ADDR_W+AXI_LEN_W+AXI_SIZE_W+AXI_BURST_W-1:0] aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
  };
  wire [DATA_W+STRB_W:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  wire [AXI_RID_W+ADDR_W+AXI_LEN_W+AXI_SIZE_W+AXI_BURST_W-1:0] ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst
  };

  // Count write beats so the last flag can be checked
  logic w_second_beat;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_second_beat <= 1'b0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      w_second_beat <= !w_second_beat;
    end
  end

  // Line of the write address being issued this cycle
  logic [LINE_W-1:0] issue_line;
  always_comb begin
    issue_line = '0;
    for (int entry = 0; entry < NUM_PWT; entry++) begin
      if (pwt_issue[entry]) issue_line = pwt_line[entry*LINE_W+:LINE_W];
    end
  end

  // Offers made out of reset hold valid and payload until ready; the sender is reset
  // with the port, so an offer seen at the edge that ends reset is not held
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_payload
  ))
  else $error("AXI write address dropped or changed before ready");
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      w_payload
  ))
  else $error("AXI write data dropped or changed before ready");
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      ar_payload
  ))
  else $error("AXI read address dropped or changed before ready");

  // Every burst is one line of two full beats
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == AXI_LINE_LEN && m_axi_awsize == AXI_BEAT_SIZE &&
      m_axi_awburst == AXI_BURST_INCR && m_axi_awaddr[LINE_OFFSET_W-1:0] == '0)
  else $error("AXI write burst is not one aligned line");
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == AXI_LINE_LEN && m_axi_arsize == AXI_BEAT_SIZE &&
      m_axi_arburst == AXI_BURST_INCR && m_axi_araddr[LINE_OFFSET_W-1:0] == '0)
  else $error("AXI read burst is not one aligned line");
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast == w_second_beat && m_axi_wstrb == '1)
  else $error("WLAST not on beat 1, or a partial write strobe");

  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mem_fill_valid_o && !dt_fill_ready_i |=> mem_fill_valid_o && $stable(
      mem_fill_o
  ))
  else $error("fill beat dropped or changed before ready");

  a_trk_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && trk_mjob_valid_i && !mem_trk_mjob_ready_o |=> trk_mjob_valid_i && $stable(
      trk_mjob_i
  ))
  else $error("tracker memory job dropped or changed before ready");
  a_ev_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ev_mjob_valid_i && !mem_ev_mjob_ready_o |=> ev_mjob_valid_i && $stable(
      ev_mjob_i
  ))
  else $error("eviction memory job dropped or changed before ready");

  // Jobs come in the kinds each port carries
  a_trk_job_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mjob_valid_i |-> trk_kind == MJK_READ || trk_kind == MJK_FLUSH_WAIT ||
      trk_kind == MJK_CANCEL)
  else $error("tracker memory job of an unexpected kind");
  a_ev_job_kind :
  assert property (@(posedge clk) disable iff (!rst_n) ev_mjob_valid_i |-> ev_kind == MJK_CANCEL)
  else $error("eviction memory job of an unexpected kind");

  // A cancel names a claimed entry that no read is filled from
  a_cancel_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_cancel_take |-> wbb_claimed[ev_wbb] && !wbb_pin[ev_wbb])
  else $error("cancel of an entry that is free or pinned");
  a_trk_cancel_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_cancel_take |-> wbb_claimed[trk_wbb] && !wbb_pin[trk_wbb])
  else $error("tracker cancel of an entry that is free or pinned");

  // Cancels are taken one per cycle, and one waits only while the other port's is taken
  a_cancel_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(trk_cancel_take && ev_cancel_take))
  else $error("cancels taken from both ports in one cycle");
  a_trk_cancel_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_en_q && trk_cancel && !mem_trk_mjob_ready_o |-> ev_cancel_take)
  else $error("tracker cancel refused without an eviction cancel taken");
  a_ev_cancel_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_en_q && ev_cancel && !mem_ev_mjob_ready_o |-> trk_cancel_take)
  else $error("eviction cancel refused without a tracker cancel taken");

  // The cancel path gets exactly the cancel taken, with its entry
  a_cancel_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_cancel_req == (trk_cancel_take || ev_cancel_take) &&
      (!mem_cancel_req || mem_cancel_req_wbb == (trk_cancel_take ? trk_wbb : ev_wbb)))
  else $error("cancel path given no cancel, an extra one, or another entry");

  // A cancel that lost the arbitration wins it in the next cycle
  a_trk_cancel_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_en_q && trk_cancel && !mem_trk_mjob_ready_o |=> mem_trk_mjob_ready_o)
  else $error("tracker cancel refused in two cycles running");
  a_ev_cancel_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_en_q && ev_cancel && !mem_ev_mjob_ready_o |=> mem_ev_mjob_ready_o)
  else $error("eviction cancel refused in two cycles running");

  // Only reads queue a read address, two cycles after they are taken
  a_other_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) trk_other_take |-> ##2 !arq_push)
  else $error("tracker job other than a read queued a read address");

  // Buffer data goes only to claimed entries
  a_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) dt_wbb_valid_i |-> wbb_claimed[write_wbb])
  else $error("writeback buffer write to an unclaimed entry");

  // The tag pipeline claims at S4 against the offer of the same cycle. The offer is registered
  // from the next-state flags and already leaves out what was claimed one cycle earlier.
  a_claim_offered :
  assert property (@(posedge clk) disable iff (!rst_n) tp_wbb_claim_i |-> mem_wbb_free_o)
  else $error("writeback buffer claimed without an offer");

  // A claim takes a free entry and a free pending-write record
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wbb_claim_i |-> !wbb_claimed[mem_wbb_free_id_o] && !pwt_valid[mem_pwt_free_id])
  else
    $error(
        "writeback buffer entry %0d or pending-write record %0d claimed while in use",
        mem_wbb_free_id_o,
        mem_pwt_free_id
    );

  // Claims in back-to-back cycles take different entries and records
  a_claim_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wbb_claim_i ##1 tp_wbb_claim_i |->
      mem_wbb_free_id_o != $past(
      mem_wbb_free_id_o
  ) && mem_pwt_free_id != $past(
      mem_pwt_free_id
  ))
  else
    $error(
        "writeback buffer entry %0d or pending-write record %0d claimed twice",
        mem_wbb_free_id_o,
        mem_pwt_free_id
    );

  c_claim_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) tp_wbb_claim_i && !mem_wbb_free2_o ##1
      tp_wbb_claim_i);

  // An offered entry is free and unpinned, and a pinned entry is never claimed
  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_wbb_free_o |-> !wbb_claimed[mem_wbb_free_id_o] && !wbb_pin[mem_wbb_free_id_o])
  else $error("offered writeback buffer entry is in use");
  a_pinned_not_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wbb_claim_i |-> !wbb_pin[mem_wbb_free_id_o] && !wbb_pin_set[mem_wbb_free_id_o])
  else $error("pinned writeback buffer entry claimed");

  // The registered offer counts every entry that is free and unpinned after the events of the
  // cycle before, so an entry freed or claimed then is neither lost nor offered twice
  a_offer_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_wbb_free_o == (mem_pwt_free && $past(mem_en_q) && ($countones(~wbb_claimed & ~wbb_pin) >= 2)))
  else $error("writeback buffer offer disagrees with %0d free entries", $countones(~wbb_claimed & ~wbb_pin));
  a_offer_count2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_wbb_free2_o == (mem_pwt_free2 && $past(mem_en_q) && ($countones(~wbb_claimed & ~wbb_pin) >= 3)))
  else $error("second writeback buffer offer disagrees with %0d free entries",
      $countones(~wbb_claimed & ~wbb_pin));

  // A claim and an unpin in one cycle select one of the offers worked out
  c_claim_with_unpin :
  cover property (@(posedge clk) disable iff (!rst_n) tp_wbb_claim_i && mem_unpin ##1 mem_wbb_free_o);

  // The offered entry is the one worked out for last cycle's claim, write end and unpin,
  // although the buffer registers the offers of both claim outcomes and picks one only after
  // the register
  wire [OFFER_SEL_W-1:0] offer_select = {tp_wbb_claim_i && mem_en_q, mem_wdone, mem_unpin};
  wire [WBB_W-1:0] offer_next = wbb_offer_ids[offer_select*WBB_W+:WBB_W];
  a_offer_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> mem_wbb_free_id_o == $past(offer_next))
  else $error("writeback buffer offers entry %0d, not %0d", mem_wbb_free_id_o, $past(offer_next));
  c_offer_after_claim :
  cover property (@(posedge clk) disable iff (!rst_n) tp_wbb_claim_i ##1 mem_wbb_free_o);

  // The unpin names the entry of the forwarding job at the head, from the copy made at beat 0
  a_unpin_copy :
  assert property (@(posedge clk) disable iff (!rst_n) wdp_f_beat |-> wdp_f_wbb_copy == wdp_f_wbb)
  else $error("forwarding job copy names entry %0d, the head names %0d", wdp_f_wbb_copy, wdp_f_wbb);

  // A read pins only an entry that forwards, which the buffer's offer relies on
  a_pin_forwarding :
  assert property (@(posedge clk) disable iff (!rst_n) mem_pin_valid |-> fwd_now[mem_pin_wbb])
  else $error("read pins writeback buffer entry %0d, which does not forward", mem_pin_wbb);

  // An entry is pinned once at a time
  a_pin_once :
  assert property (@(posedge clk) disable iff (!rst_n) (wbb_pin_set & wbb_pin) == '0)
  else $error("writeback buffer entry pinned twice");

  // Decisions never wait: forwarding jobs and read addresses always have room
  a_fwd_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) mem_pin_valid |-> mem_pin_ready)
  else $error("forwarding job queue full");
  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) arq_push |-> arq_room)
  else $error("no read address place for a read");

  // A read queued behind nothing is on AR in the next cycle
  a_ar_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      arq_push && arq_count == '0 |=> m_axi_arvalid)
  else $error("read address queued behind nothing and not issued in the next cycle");

  // Memory jobs taken, and the answer each one gets three cycles later: a read address, a
  // forward, a completion, or a wait for a retirement of its line
  wire job_take = trk_mjob_valid_i && mem_trk_mjob_ready_o &&
      (trk_kind == MJK_READ || trk_kind == MJK_FLUSH_WAIT);
  wire [TRK_W-1:0] job_trk = trk_mjob_i[MJF_TRK_LSB+:TRK_W];
  wire [LINE_W-1:0] job_line = trk_mjob_i[MJF_LINE_LSB+:LINE_W];
  wire [TRK_W-1:0] done_trk = mem_mdone_o[MDF_TRK_LSB+:TRK_W];
  wire done_wait = mem_mdone_valid_o && mem_mdone_o[MDF_WAIT_LSB];
  logic [2:0] job_stage_valid;
  logic [2:0] job_stage_read;
  logic [TRK_W-1:0] job_stage_trk[3];
  logic [LINE_W-1:0] job_open_line[TRK_SPACE];
  logic [TRK_SPACE-1:0] waiting;
  logic [LINE_W-1:0] waiting_line[TRK_SPACE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_stage_valid <= '0;
      job_stage_read <= '0;
      waiting <= '0;
    end else begin
      job_stage_valid <= {job_stage_valid[1:0], job_take};
      job_stage_read <= {job_stage_read[1:0], trk_kind == MJK_READ};
      job_stage_trk[0] <= job_trk;
      job_stage_trk[1] <= job_stage_trk[0];
      job_stage_trk[2] <= job_stage_trk[1];
      for (int t = 0; t < TRK_SPACE; t++) begin
        if (mem_ret_valid_o && waiting_line[t] == mem_ret_line_o) waiting[t] <= 1'b0;
      end
      if (done_wait) begin
        waiting[done_trk] <= 1'b1;
        waiting_line[done_trk] <= job_open_line[done_trk];
      end
      if (job_take) begin
        job_open_line[job_trk] <= job_line;
        waiting[job_trk] <= 1'b0;
      end
    end
  end

  a_job_one_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_take |-> !(job_stage_valid[0] && job_stage_trk[0] == job_trk) &&
      !(job_stage_valid[1] && job_stage_trk[1] == job_trk) &&
      !(job_stage_valid[2] && job_stage_trk[2] == job_trk))
  else $error("tracker %0d sent a memory job before its last one was answered", job_trk);

  a_job_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_stage_valid[2] |-> (mem_mdone_valid_o && done_trk == job_stage_trk[2]) ||
      (job_stage_read[2] && $past(
      arq_push || mem_pin_valid
  )))
  else $error("memory job of tracker %0d got no answer", job_stage_trk[2]);

  a_answer_for_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_mdone_valid_o |-> job_stage_valid[2] && done_trk == job_stage_trk[2] &&
      mem_mdone_o[MDF_KIND_LSB+:MJK_W] == (job_stage_read[2] ? MJK_READ : MJK_FLUSH_WAIT))
  else $error("memory completion for tracker %0d matches no job answered now", done_trk);

  a_read_not_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_mdone_valid_o && mem_mdone_o[MDF_KIND_LSB+:MJK_W] == MJK_READ |->
      mem_mdone_o[MDF_WAIT_LSB])
  else $error("read completed on the memory completion port");

  // Write retirements: one a cycle, each announced in the next cycle with its line and result
  function automatic logic [LINE_W-1:0] pwt_pick(logic [NUM_PWT-1:0] pick,
                                                 logic [NUM_PWT*LINE_W-1:0] lines);
    pwt_pick = '0;
    for (int entry = 0; entry < NUM_PWT; entry++) begin
      if (pick[entry]) pwt_pick = lines[entry*LINE_W+:LINE_W];
    end
  endfunction

  a_one_retire :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mem_pwt_retire))
  else $error("two pending writes retired in one cycle");

  a_retire_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_pwt_retire != '0 |=> mem_ret_valid_o && mem_ret_line_o == $past(
      pwt_pick(mem_pwt_retire, pwt_line)
  ) && mem_ret_err_o == $past(
      mem_pwt_fail != '0
  ))
  else $error("retirement not announced with its line and result");

  a_no_false_announce :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_pwt_retire == '0 |=> !mem_ret_valid_o)
  else $error("retirement announced that did not happen");

  // A tracker told to wait has a pending write of its line until a retirement of the line is
  // announced, which wakes it
  function automatic logic pwt_holds(logic [NUM_PWT-1:0] valid,
                                     logic [NUM_PWT*LINE_W-1:0] lines, logic [LINE_W-1:0] line);
    pwt_holds = 1'b0;
    for (int entry = 0; entry < NUM_PWT; entry++) begin
      if (valid[entry] && lines[entry*LINE_W+:LINE_W] == line) pwt_holds = 1'b1;
    end
  endfunction

  generate
    for (genvar t = 0; t < TRK_SPACE; t++) begin : g_wait
      a_wait_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting[t] && !(mem_ret_valid_o && mem_ret_line_o == waiting_line[t]) |->
          pwt_holds(pwt_valid, pwt_line, waiting_line[t]))
      else $error("tracker %0d waits for line %h, which has no pending write", t, waiting_line[t]);
    end
  endgenerate

  // Every write response matches exactly one pending write
  a_b_matches :
  assert property (@(posedge clk) disable iff (!rst_n) pwt_b2_valid |-> $onehot(pwt_b2_match))
  else $error("write response matches no pending write, or several");

  // At most one forwarding entry per line
  generate
    for (genvar first = 0; first < NUM_WBB; first++) begin : g_fwd_first
      for (genvar second = first + 1; second < NUM_WBB; second++) begin : g_fwd_second
        a_one_fwd :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(wbb_fwd[first] && wbb_fwd[second] &&
              wbb_line[first*LINE_W+:LINE_W] == wbb_line[second*LINE_W+:LINE_W]))
        else $error("two writeback buffer entries forward line %h", wbb_line[first*LINE_W+:LINE_W]);
      end
    end
  endgenerate

  // A read deciding this cycle finds at most one forwarding entry of its line. Entries claimed
  // this cycle are left out of the forwarding flags, so every other entry keeps its line.
  generate
    for (genvar first = 0; first < NUM_WBB; first++) begin : g_fwd_decide_first
      for (genvar second = first + 1; second < NUM_WBB; second++) begin : g_fwd_decide_second
        a_one_fwd_decide :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(fwd_now[first] && fwd_now[second] &&
              wbb_line[first*LINE_W+:LINE_W] == wbb_line[second*LINE_W+:LINE_W]))
        else $error("reads deciding now find two entries forwarding line %h",
                    wbb_line[first*LINE_W+:LINE_W]);
      end
    end
  endgenerate

  // Both forwarded beats of one read carry the same error flag
  logic [TRK_SPACE-1:0] fbeat0_err;
  wire fbeat_take = mem_fbeat_valid && mem_fbeat_ready;
  wire [TRK_W-1:0] fbeat_trk = mem_fbeat[FLF_TRK_LSB+:TRK_W];
  wire fbeat_beat1 = mem_fbeat[FLF_BEAT_LSB];
  wire fbeat_err = mem_fbeat[FLF_ERR_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fbeat0_err <= '0;
    end else if (fbeat_take && !fbeat_beat1) begin
      fbeat0_err[fbeat_trk] <= fbeat_err;
    end
  end

  a_fwd_same_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      fbeat_take && fbeat_beat1 |-> fbeat_err == fbeat0_err[fbeat_trk])
  else $error("forwarded beats of tracker %0d carry different error flags", fbeat_trk);

  // At most one write per line between write address and response
  generate
    for (genvar entry = 0; entry < NUM_PWT; entry++) begin : g_pwt
      a_one_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          (pwt_issue != '0) && !pwt_issue[entry] && pwt_valid[entry] && pwt_issued[entry] |->
          pwt_line[entry*LINE_W+:LINE_W] != issue_line)
      else $error("second write of line %h issued before the first one's response", issue_line);
    end
  endgenerate

  // Poisoned-line table: one entry per line, entries grow by one at most, and stay put until a
  // removal names them
  generate
    for (genvar first = 0; first < NUM_POISON; first++) begin : g_pz_first
      for (genvar second = first + 1; second < NUM_POISON; second++) begin : g_pz_second
        a_pz_one_entry :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(mem_pz_valid_o[first] && mem_pz_valid_o[second] &&
              mem_pz_line_o[first*LINE_W+:LINE_W] == mem_pz_line_o[second*LINE_W+:LINE_W]))
        else $error("poisoned line %h held in two entries", mem_pz_line_o[first*LINE_W+:LINE_W]);
      end
    end
  endgenerate

  a_pz_grow_on_insert :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> $countones(
      mem_pz_valid_o
  ) <= $past(
      $countones(mem_pz_valid_o)
  ) + $past(
      32'(pz_ins) + 32'(mem_wfail_valid_q)
  ))
  else $error("poisoned-line table gained more entries than it was offered");

  // A failed write's line is in the table in the next cycle unless no entry was free or a
  // removal in the same cycle took the line's old entry
  function automatic logic pz_holds(logic [NUM_POISON-1:0] valid,
                                    logic [NUM_POISON*LINE_W-1:0] lines, logic [LINE_W-1:0] line);
    pz_holds = 1'b0;
    for (int entry = 0; entry < NUM_POISON; entry++) begin
      if (valid[entry] && lines[entry*LINE_W+:LINE_W] == line) pz_holds = 1'b1;
    end
  endfunction

  a_pz_fail_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_wfail_valid_q && !(&mem_pz_valid_o) && !tp_pz_kill_i && !rg_pz_clear_i |=>
      pz_holds(mem_pz_valid_o, mem_pz_line_o, $past(mem_berr_line_q)))
  else $error("line %h of a failed write did not enter the poisoned-line table",
              $past(mem_berr_line_q));

  // A failed write reaches the table within 6 cycles of its response, so the table holds the line
  // from the seventh. Failed writes are reported in response order, and at most four wait.
  localparam integer FAIL_WAIT_LIMIT = 6;
  localparam integer FAIL_SLOTS = 4;
  wire b_fail = m_axi_bvalid && m_axi_bready &&
      (m_axi_bresp == AXI_RESP_SLVERR || m_axi_bresp == AXI_RESP_DECERR);
  longint unsigned cycle_count;
  longint unsigned fail_birth[FAIL_SLOTS];
  int unsigned fail_head;
  int unsigned fail_tail;
  wire [31:0] fail_count = fail_tail - fail_head;
  wire [63:0] fail_wait = cycle_count - fail_birth[fail_head%FAIL_SLOTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      fail_head <= 0;
      fail_tail <= 0;
    end else begin
      cycle_count <= cycle_count + 1;
      if (b_fail) begin
        fail_birth[fail_tail%FAIL_SLOTS] <= cycle_count;
        fail_tail <= fail_tail + 1;
      end
      if (mem_wfail_valid_q) fail_head <= fail_head + 1;
    end
  end

  a_fail_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_count != 0 |-> fail_wait <= 64'(FAIL_WAIT_LIMIT))
  else $error("a failed write waited %0d cycles for its report", $sampled(fail_wait));

  a_fail_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_count <= FAIL_SLOTS && !(mem_wfail_valid_q && fail_count == 0))
  else $error("failed-write reports do not match the failed responses");

  // Failed lines that entered the table and were not removed since, kept apart from the table
  // so that an AR in the cycle of the entry is checked as well
  logic [NUM_POISON-1:0] failed_valid;
  logic [NUM_POISON*LINE_W-1:0] failed_line;
  wire [LINE_W-1:0] ar_line = m_axi_araddr[ADDR_W-1:LINE_OFFSET_W];
  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire fail_enters = mem_wfail_valid_q && !(&mem_pz_valid_o) &&
      !pz_holds(mem_pz_valid_o, mem_pz_line_o, mem_berr_line_q);
  wire [LINE_W-1:0] cleared_line = mem_pz_line_o[rg_pz_clear_index_i*LINE_W+:LINE_W];
  wire clear_named = mem_en_q && rg_pz_clear_i && mem_pz_valid_o[rg_pz_clear_index_i];
  wire okay_leaves = pz_okay && !(pz_ins && pz_ins_line == pz_okay_line);
  wire ar_after_fail = ar_take && !(okay_leaves && pz_okay_line == ar_line) &&
      (pz_holds(failed_valid, failed_line, ar_line) || (fail_enters && mem_berr_line_q == ar_line));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_valid <= '0;
    end else begin
      for (int entry = 0; entry < NUM_POISON; entry++) begin
        if (failed_valid[entry] &&
            ((mem_en_q && tp_pz_kill_i && tp_pz_kill_line_i == failed_line[entry*LINE_W+:LINE_W]) ||
             (clear_named && cleared_line == failed_line[entry*LINE_W+:LINE_W]) ||
             (okay_leaves && pz_okay_line == failed_line[entry*LINE_W+:LINE_W])) &&
            !(fail_enters && mem_berr_line_q == failed_line[entry*LINE_W+:LINE_W])) begin
          failed_valid[entry] <= 1'b0;
        end
      end
      if (fail_enters && !pz_holds(failed_valid, failed_line, mem_berr_line_q)) begin
        for (int entry = 0; entry < NUM_POISON; entry++) begin
          if (!failed_valid[entry]) begin
            failed_valid[entry] <= 1'b1;
            failed_line[entry*LINE_W+:LINE_W] <= mem_berr_line_q;
            break;
          end
        end
      end
    end
  end

  a_ar_after_fail_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_after_fail |=> mem_rd_poison_q[$past(m_axi_arid)])
  else $error("AR of line %h after its failed write was not marked poisoned", $past(ar_line));

  c_ar_in_fail_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_take && fail_enters && mem_berr_line_q == ar_line);

  c_pz_fail_full :
  cover property (@(posedge clk) disable iff (!rst_n) mem_wfail_valid_q && (&mem_pz_valid_o));

  c_pz_fail_with_ins :
  cover property (@(posedge clk) disable iff (!rst_n) mem_wfail_valid_q && pz_ins);

  generate
    for (genvar entry = 0; entry < NUM_POISON; entry++) begin : g_pz_hold
      a_pz_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          mem_pz_valid_o[entry] && !(rg_pz_clear_i && rg_pz_clear_index_i == entry) &&
          !(tp_pz_kill_i && tp_pz_kill_line_i == mem_pz_line_o[entry*LINE_W+:LINE_W]) &&
          !(pz_okay && pz_okay_line == mem_pz_line_o[entry*LINE_W+:LINE_W]) |=>
          mem_pz_valid_o[entry] && $stable(
          mem_pz_line_o[entry*LINE_W+:LINE_W]
      ))
      else $error("poisoned-line entry %0d changed without a removal", entry);
    end
  endgenerate

  a_pz_full_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) pz_full |-> &mem_pz_valid_o)
  else $error("poisoned-line table reported full with a free entry");

  a_pz_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      pz_ins |=> mem_pz_evt_valid_o && mem_pz_evt_full_o == $past(
      pz_full
  ))
  else $error("poisoned buffer write not reported");

  c_pz_full :
  cover property (@(posedge clk) disable iff (!rst_n) pz_ins && pz_full);

  // Pending writes of a line that a poisoned buffer line has entered since their claim. They
  // must not clear the line, because the poisoned write is theirs or younger.
  logic [NUM_PWT-1:0] keep_marked;
  logic [NUM_PWT-1:0] keep_now;

  always_comb begin
    for (int entry = 0; entry < NUM_PWT; entry++) begin
      keep_now[entry] = pz_ins && pwt_valid[entry] && pwt_line[entry*LINE_W+:LINE_W] == pz_ins_line;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_marked <= '0;
    end else begin
      keep_marked <= (keep_marked | keep_now) & pwt_valid;
    end
  end

  wire b_sound = pwt_b2_move && !pwt_b2_err && ((pwt_b2_match & (keep_marked | keep_now)) == '0);

  a_pz_okay_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwt_b2_move |=> pz_okay == $past(
      b_sound
  ) && (!pz_okay || pz_okay_line == $past(
      pwt_pick(pwt_b2_match, pwt_line)
  )))
  else $error("write response of line %h reported wrongly for the poisoned-line table",
              $past(pwt_pick(pwt_b2_match, pwt_line)));

  a_pz_okay_after_b :
  assert property (@(posedge clk) disable iff (!rst_n) !pwt_b2_move |=> !pz_okay)
  else $error("good write reported without a write response");

  a_pz_okay_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      okay_leaves |=> !pz_holds(mem_pz_valid_o, mem_pz_line_o, $past(pz_okay_line)))
  else $error("line %h stayed in the poisoned-line table after a good write", $past(pz_okay_line));

  a_pz_okay_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(pz_okay && mem_wfail_valid_q))
  else $error("good write and failed write reported in one cycle");

  c_pz_okay_removes :
  cover property (@(posedge clk) disable iff (!rst_n)
      okay_leaves && pz_holds(mem_pz_valid_o, mem_pz_line_o, pz_okay_line));

  c_pz_okay_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      pwt_b2_move && !pwt_b2_err && !b_sound);

  // Lines whose newest write was answered OKAY with sound data and that have not entered the
  // table since. Their reads from memory, from the cycle of the report on, are not poisoned.
  localparam integer CLEAN_SLOTS = 8;
  logic [CLEAN_SLOTS-1:0] clean_valid;
  logic [CLEAN_SLOTS*LINE_W-1:0] clean_line;
  int unsigned clean_next;
  wire clean_ar = ar_take && !(mem_wfail_valid_q && mem_berr_line_q == ar_line) &&
      (pz_holds(clean_valid, clean_line, ar_line) || (okay_leaves && pz_okay_line == ar_line));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_valid <= '0;
      clean_next  <= 0;
    end else begin
      for (int slot = 0; slot < CLEAN_SLOTS; slot++) begin
        if ((mem_wfail_valid_q && mem_berr_line_q == clean_line[slot*LINE_W+:LINE_W]) ||
            (pz_ins && pz_ins_line == clean_line[slot*LINE_W+:LINE_W])) begin
          clean_valid[slot] <= 1'b0;
        end
      end
      if (okay_leaves && !pz_holds(clean_valid, clean_line, pz_okay_line)) begin
        clean_valid[clean_next%CLEAN_SLOTS] <= 1'b1;
        clean_line[(clean_next%CLEAN_SLOTS)*LINE_W+:LINE_W] <= pz_okay_line;
        clean_next <= clean_next + 1;
      end
    end
  end

  a_ar_after_good_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      clean_ar |=> !mem_rd_poison_q[$past(m_axi_arid)])
  else $error("AR of line %h after a good write of it was marked poisoned", $past(ar_line));

  c_ar_in_okay_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_take && okay_leaves && pz_okay_line == ar_line);

endmodule
