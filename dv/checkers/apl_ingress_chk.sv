// Mesh endpoint checker

module apl_ingress_chk #(
    parameter integer AMO_EN = 1
) (
    clk,
    rst_n,
    req_valid_i,
    req_crd_o,
    rspi_valid_i,
    rspi_flit_i,
    rspi_crd_o,
    dati_valid_i,
    dati_flit_i,
    dati_crd_o,
    snp_valid_o,
    snp_crd_i,
    rspo_valid_o,
    rspo_crd_i,
    dato_valid_o,
    dato_crd_i,
    link_up_o,
    ig_req_buf_ready,
    ig_req_buf_count,
    ig_dat_buf_ready,
    ig_dat_buf_count,
    req_owed,
    req_stage_valid,
    req_decode,
    rsp_owed,
    dat_owed,
    snp_crd_cnt,
    rspo_crd_cnt,
    dato_crd_cnt,
    ig_req_valid_o,
    tp_req_ready_i,
    ig_req_o,
    ig_dat_valid_o,
    dt_dat_ready_i,
    ig_dat_o,
    hm_snp_valid_i,
    ig_snp_ready_o,
    hm_snp_flit_i,
    trk_rspo_valid_i,
    ig_rspo_ready_o,
    trk_rspo_flit_i,
    dt_dato_valid_i,
    ig_dato_ready_o,
    dt_dato_flit_i,
    ig_own_valid,
    ig_own_ready,
    ig_own_flit,
    trk_free_i,
    trk_free_any_i,
    trk_free_id_i,
    evt_free_i,
    evt_free_id_i,
    ig_take_o,
    ig_take_granted_o,
    ig_evt_take_o,
    ig_refuse_o,
    mask_wr,
    mask_wr_data,
    ig_amo_attr_valid_o,
    ig_amo_attr_trk_o,
    ig_amo_attr_o,
    stage_op,
    stage_amo_attr,
    own_push,
    own_rec,
    hm_snp_exp_i,
    ig_rsp_in_elig,
    ig_dat_in_elig
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer REQ_COUNT_W = $clog2(REQ_BUF_DEPTH + 1);
  localparam integer DAT_COUNT_W = $clog2(DAT_BUF_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire req_valid_i;
  input wire req_crd_o;
  input wire rspi_valid_i;
  input wire [RSPI_FLIT_W-1:0] rspi_flit_i;
  input wire rspi_crd_o;
  input wire dati_valid_i;
  input wire [DATI_FLIT_W-1:0] dati_flit_i;
  input wire dati_crd_o;
  input wire snp_valid_o;
  input wire snp_crd_i;
  input wire rspo_valid_o;
  input wire rspo_crd_i;
  input wire dato_valid_o;
  input wire dato_crd_i;
  input wire link_up_o;
  input wire ig_req_buf_ready;
  input wire [REQ_COUNT_W-1:0] ig_req_buf_count;
  input wire ig_dat_buf_ready;
  input wire [DAT_COUNT_W-1:0] ig_dat_buf_count;
  input wire [CRD_W-1:0] req_owed;
  input wire req_stage_valid;
  input wire req_decode;
  input wire [CRD_W-1:0] rsp_owed;
  input wire [CRD_W-1:0] dat_owed;
  input wire [CRD_W-1:0] snp_crd_cnt;
  input wire [CRD_W-1:0] rspo_crd_cnt;
  input wire [CRD_W-1:0] dato_crd_cnt;
  input wire ig_req_valid_o;
  input wire tp_req_ready_i;
  input wire [OP_W-1:0] ig_req_o;
  input wire ig_dat_valid_o;
  input wire dt_dat_ready_i;
  input wire [DATI_FLIT_W-1:0] ig_dat_o;
  input wire hm_snp_valid_i;
  input wire ig_snp_ready_o;
  input wire [SNP_FLIT_W-1:0] hm_snp_flit_i;
  input wire trk_rspo_valid_i;
  input wire ig_rspo_ready_o;
  input wire [RSPO_FLIT_W-1:0] trk_rspo_flit_i;
  input wire dt_dato_valid_i;
  input wire ig_dato_ready_o;
  input wire [DATO_FLIT_W-1:0] dt_dato_flit_i;
  input wire ig_own_valid;
  input wire ig_own_ready;
  input wire [RSPO_FLIT_W-1:0] ig_own_flit;
  input wire trk_free_i;
  input wire trk_free_any_i;
  input wire [TRK_W-1:0] trk_free_id_i;
  input wire evt_free_i;
  input wire [TRK_W-1:0] evt_free_id_i;
  input wire ig_take_o;
  input wire ig_take_granted_o;
  input wire ig_evt_take_o;
  input wire ig_refuse_o;
  input wire mask_wr;
  input wire [MASK_W-1:0] mask_wr_data;
  input wire ig_amo_attr_valid_o;
  input wire [TRK_W-1:0] ig_amo_attr_trk_o;
  input wire [AMO_ATTR_W-1:0] ig_amo_attr_o;
  input wire [REQ_OP_W-1:0] stage_op;
  input wire [AMO_ATTR_W-1:0] stage_amo_attr;
  input wire own_push;
  input wire [RSPO_FLIT_W-1:0] own_rec;
  input wire [NUM_TRK*NUM_HARTS-1:0] hm_snp_exp_i;
  input wire ig_rsp_in_elig;
  input wire ig_dat_in_elig;

  localparam integer CRD_MAX = (1 << CRD_W) - 1;

  // Credits held by the mesh side, counted from the ports alone
  int req_sender_crd;
  int rsp_sender_crd;
  int dat_sender_crd;
  int snp_mesh_crd;
  int rspo_mesh_crd;
  int dato_mesh_crd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_sender_crd <= 0;
      rsp_sender_crd <= 0;
      dat_sender_crd <= 0;
      snp_mesh_crd   <= 0;
      rspo_mesh_crd  <= 0;
      dato_mesh_crd  <= 0;
    end else begin
      req_sender_crd <= req_sender_crd + int'(req_crd_o) - int'(req_valid_i);
      rsp_sender_crd <= rsp_sender_crd + int'(rspi_crd_o) - int'(rspi_valid_i);
      dat_sender_crd <= dat_sender_crd + int'(dati_crd_o) - int'(dati_valid_i);
      snp_mesh_crd   <= snp_mesh_crd + int'(snp_crd_i) - int'(snp_valid_o);
      rspo_mesh_crd  <= rspo_mesh_crd + int'(rspo_crd_i) - int'(rspo_valid_o);
      dato_mesh_crd  <= dato_mesh_crd + int'(dato_crd_i) - int'(dato_valid_o);
    end
  end

  // Inbound senders spend only credits they were given
  a_req_sender_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_i |-> req_sender_crd > 0)
  else $error("REQ flit received without a credit");
  a_rsp_sender_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rspi_valid_i |-> rsp_sender_crd > 0)
  else $error("RSP flit received without a credit");
  a_dat_sender_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dati_valid_i |-> dat_sender_crd > 0)
  else $error("DAT flit received without a credit");

  // Inbound buffers never overflow
  a_req_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_i |-> ig_req_buf_ready)
  else $error("REQ buffer overflow");
  a_dat_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) dati_valid_i |-> ig_dat_buf_ready)
  else $error("DAT buffer overflow");

  // Credits held, buffered, owed and in flight always add up to the depth. A request in the
  // decode stage still counts as buffered, and a response is taken as it arrives.
  a_req_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_sender_crd + int'(ig_req_buf_count) + int'(req_stage_valid) + int'(req_owed) +
      int'(req_crd_o) == REQ_BUF_DEPTH)
  else $error("REQ credits lost or duplicated");
  a_rsp_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_sender_crd + int'(rsp_owed) + int'(rspi_crd_o) == RSP_BUF_DEPTH)
  else $error("RSP credits lost or duplicated");
  a_dat_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_sender_crd + int'(ig_dat_buf_count) + int'(dat_owed) + int'(dati_crd_o) == DAT_BUF_DEPTH)
  else $error("DAT credits lost or duplicated");

  // Match each REQ credit after the link-up credits with the oldest decode still owed one.
  // No more than the buffer depth of decodes can be owed, so the ring never wraps onto itself.
  localparam integer REQ_RING = 2 * REQ_BUF_DEPTH;

  int req_linkup_left;
  int req_cycle;
  int req_head;
  int req_tail;
  int req_stamp[REQ_RING];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_linkup_left <= REQ_BUF_DEPTH;
      req_cycle <= 0;
      req_head <= 0;
      req_tail <= 0;
    end else begin
      req_cycle <= req_cycle + 1;
      if (req_crd_o && (req_linkup_left > 0)) begin
        req_linkup_left <= req_linkup_left - 1;
      end else if (req_crd_o && (req_head != req_tail)) begin
        req_head <= req_head + 1;
      end
      if (req_decode) begin
        req_stamp[req_tail%REQ_RING] <= req_cycle;
        req_tail <= req_tail + 1;
      end
    end
  end

  // A REQ credit goes out within the buffer depth of its decode, because at most one less than
  // the depth can be owed ahead of it
  a_req_credit_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_crd_o && (req_linkup_left == 0) |->
      (req_head != req_tail) && (req_cycle - req_stamp[req_head%REQ_RING] <= REQ_BUF_DEPTH))
  else $error("REQ credit without a decode, or more than %0d cycles after it", REQ_BUF_DEPTH);
  a_req_credit_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_head == req_tail) || (req_cycle - req_stamp[req_head%REQ_RING] <= REQ_BUF_DEPTH))
  else $error("REQ credit not returned within %0d cycles of its decode", REQ_BUF_DEPTH);
  a_req_ring :
  assert property (@(posedge clk) disable iff (!rst_n) req_tail - req_head < REQ_RING)
  else $error("REQ decodes owed a credit overflow the checker ring");

  // Credits flow only once the link is up, and the link stays up
  a_crd_after_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_crd_o || rspi_crd_o || dati_crd_o) |-> link_up_o)
  else $error("credit returned before link-up");
  a_link_holds :
  assert property (@(posedge clk) disable iff (!rst_n) link_up_o |=> link_up_o)
  else $error("link went down without reset");

  // Outbound flits leave only with a credit
  a_snp_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) snp_valid_o |-> snp_mesh_crd > 0)
  else $error("SNP flit sent without a credit");
  a_rspo_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rspo_valid_o |-> rspo_mesh_crd > 0)
  else $error("RSP flit sent without a credit");
  a_dato_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dato_valid_o |-> dato_mesh_crd > 0)
  else $error("DAT flit sent without a credit");

  // Outbound counters match the credits seen at the ports and never wrap
  a_snp_counter :
  assert property (@(posedge clk) disable iff (!rst_n) int'(snp_crd_cnt) == snp_mesh_crd - int'(snp_valid_o))
  else $error("SNP credit counter mismatch");
  a_rspo_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rspo_crd_cnt) == rspo_mesh_crd - int'(rspo_valid_o))
  else $error("RSP credit counter mismatch");
  a_dato_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(dato_crd_cnt) == dato_mesh_crd - int'(dato_valid_o))
  else $error("DAT credit counter mismatch");
  a_snp_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) snp_crd_i |-> int'(snp_crd_cnt) != CRD_MAX)
  else $error("SNP credit counter overflow");
  a_rspo_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) rspo_crd_i |-> int'(rspo_crd_cnt) != CRD_MAX)
  else $error("RSP credit counter overflow");
  a_dato_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) dato_crd_i |-> int'(dato_crd_cnt) != CRD_MAX)
  else $error("DAT credit counter overflow");

  // Hold valid and payload until ready
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_req_valid_o && !tp_req_ready_i |=> ig_req_valid_o && $stable(
      ig_req_o
  ))
  else $error("new request dropped or changed before ready");
  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_dat_valid_o && !dt_dat_ready_i |=> ig_dat_valid_o && $stable(
      ig_dat_o
  ))
  else $error("inbound data dropped or changed before ready");
  a_snp_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hm_snp_valid_i && !ig_snp_ready_o |=> hm_snp_valid_i && $stable(
      hm_snp_flit_i
  ))
  else $error("snoop source dropped or changed before ready");
  a_rspo_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rspo_valid_i && !ig_rspo_ready_o |=> trk_rspo_valid_i && $stable(
      trk_rspo_flit_i
  ))
  else $error("tracker response dropped or changed before ready");
  a_dato_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_dato_valid_i && !ig_dato_ready_o |=> dt_dato_valid_i && $stable(
      dt_dato_flit_i
  ))
  else $error("data source dropped or changed before ready");
  a_own_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_own_valid && !ig_own_ready |=> ig_own_valid && $stable(
      ig_own_flit
  ))
  else $error("own response dropped or changed before ready");

  // Take trackers only when offered, one decision per cycle
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_take_o && !ig_take_granted_o |-> trk_free_i)
  else $error("tracker taken while none is free");
  a_take_granted_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_take_o && ig_take_granted_o |-> trk_free_any_i)
  else $error("tracker taken for a grant while none is free");
  a_evt_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) ig_evt_take_o |-> evt_free_i)
  else $error("eviction tracker taken while none is free");
  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ig_take_o, ig_evt_take_o, ig_refuse_o}))
  else $error("more than one reservation decision in a cycle");
  a_take_new_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_take_o ##1 ig_take_o |-> trk_free_id_i != $past(
      trk_free_id_i
  ))
  else $error("one tracker taken twice");
  a_evt_take_new_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_evt_take_o ##1 ig_evt_take_o |-> evt_free_id_i != $past(
      evt_free_id_i
  ))
  else $error("one eviction tracker taken twice");

  // Never store a zero way mask
  a_mask_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) mask_wr |-> mask_wr_data != {MASK_W{1'b0}})
  else $error("zero way mask written");

  // Atomic in the decision stage, judged from its own fields
  wire [AMO_OP_W-1:0] stage_amo_op = stage_amo_attr[AMF_OP_LSB+:AMO_OP_W];
  wire [AMO_SIZE_W-1:0] stage_amo_size = stage_amo_attr[AMF_SIZE_LSB+:AMO_SIZE_W];
  wire [LINE_OFFSET_W-1:0] stage_amo_offset = stage_amo_attr[AMF_OFFSET_LSB+:LINE_OFFSET_W];
  wire stage_atomic = req_stage_valid && (stage_op == REQ_ATOMIC);
  wire stage_amo_ok = (AMO_EN != 0) && (stage_amo_op inside {[AMO_SWAP : AMO_MAXU]}) &&
      (stage_amo_size inside {AMO_SIZE_4, AMO_SIZE_8}) &&
      (int'(stage_amo_offset) % (1 << stage_amo_size) == 0);

  // Attributes go out with the take of a valid atomic and name its tracker
  a_amo_attr_with_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_amo_attr_valid_o |-> ig_take_o && stage_atomic && stage_amo_ok)
  else $error("atomic attributes written without the take of a valid atomic");
  a_amo_take_has_attr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_take_o && stage_atomic |-> ig_amo_attr_valid_o)
  else $error("atomic took a tracker without writing its attributes");
  a_amo_attr_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_amo_attr_valid_o |-> (ig_amo_attr_trk_o == trk_free_id_i) && (ig_amo_attr_o == stage_amo_attr))
  else $error("atomic attributes name another tracker or other fields");

  // An invalid atomic is answered at decode with an error Comp, as an unknown opcode
  a_amo_bad_no_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_atomic && !stage_amo_ok |-> !ig_take_o && !ig_evt_take_o && !ig_refuse_o)
  else $error("invalid atomic took or was refused a tracker");
  a_amo_bad_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_atomic && !stage_amo_ok && req_decode |-> own_push &&
      (own_rec[RSPOF_OP_LSB+:RSPO_OP_W] == RSPO_COMP) && own_rec[RSPOF_ERR_LSB] &&
      (own_rec[RSPOF_GRANT_LSB+:GRANT_W] == GRANT_NONE) &&
      (own_rec[RSPOF_TRK_LSB+:TRK_W] == {TRK_W{1'b0}}))
  else $error("invalid atomic not answered with an error Comp");

  // Snoop answers judged due at arrival: a SnpResp, or beat 0 of a SnpRespData
  wire [TRK_W-1:0] rsp_trk = rspi_flit_i[RSPIF_TRK_LSB+:TRK_W];
  wire [HART_W-1:0] rsp_hart = rspi_flit_i[RSPIF_HART_LSB+:HART_W];
  wire [TRK_W-1:0] dat_trk = dati_flit_i[DATIF_TRK_LSB+:TRK_W];
  wire [HART_W-1:0] dat_hart = dati_flit_i[DATIF_HART_LSB+:HART_W];
  wire rsp_answer = rspi_valid_i && (rspi_flit_i[RSPIF_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP) &&
      ig_rsp_in_elig;
  wire dat_answer = dati_valid_i && (dati_flit_i[DATIF_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP_DATA) &&
      !dati_flit_i[DATIF_BEAT_LSB] && ig_dat_in_elig;

  // Mark each snoop answered until the collector stops waiting for it
  logic [NUM_HARTS-1:0] answered[NUM_TRK];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        answered[trk] <= '0;
      end
    end else begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        for (int hart = 0; hart < NUM_HARTS; hart++) begin
          answered[trk][hart] <= hm_snp_exp_i[trk*NUM_HARTS+hart] && (answered[trk][hart] ||
              (rsp_answer && int'(rsp_trk) == trk && int'(rsp_hart) == hart) ||
              (dat_answer && int'(dat_trk) == trk && int'(dat_hart) == hart));
        end
      end
    end
  end

  // One answer of a hart to a snoop is due, whichever channel it comes on
  a_answer_once_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_answer && dat_answer |-> (rsp_trk != dat_trk) || (rsp_hart != dat_hart))
  else $error("SnpResp and SnpRespData of hart %0d to tracker %0d both due", rsp_hart, rsp_trk);
  a_answer_once_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_answer |-> int'(rsp_trk) < NUM_TRK && !answered[rsp_trk][rsp_hart])
  else $error("SnpResp of hart %0d to tracker %0d due after its answer", rsp_hart, rsp_trk);
  a_answer_once_dat :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_answer |-> int'(dat_trk) < NUM_TRK && !answered[dat_trk][dat_hart])
  else $error("SnpRespData of hart %0d to tracker %0d due after its answer", dat_hart, dat_trk);

  // Reach the special cases
  c_refuse :
  cover property (@(posedge clk) disable iff (!rst_n) ig_refuse_o);
  c_mask_write :
  cover property (@(posedge clk) disable iff (!rst_n) mask_wr);
  c_take_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) ig_take_o ##1 ig_take_o);
  c_evt_take_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) ig_evt_take_o ##1 ig_evt_take_o);
  c_amo_take :
  cover property (@(posedge clk) disable iff (!rst_n) ig_amo_attr_valid_o);
  c_amo_refused :
  cover property (@(posedge clk) disable iff (!rst_n) stage_atomic && stage_amo_ok && ig_refuse_o);
  c_amo_bad :
  cover property (@(posedge clk) disable iff (!rst_n) stage_atomic && !stage_amo_ok && req_decode);
  c_rspo_contended :
  cover property (@(posedge clk) disable iff (!rst_n) trk_rspo_valid_i && ig_own_valid);
  c_answer_both_channels :
  cover property (@(posedge clk) disable iff (!rst_n)
      rspi_valid_i && dati_valid_i && (rsp_trk == dat_trk) && (rsp_hart == dat_hart));

endmodule
