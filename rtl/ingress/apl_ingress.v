// Slice mesh endpoint

module apl_ingress #(
    parameter integer STASH_EN = 1,
    parameter integer QUOTA_EN = 1,
    parameter integer AMO_EN   = 1
) (
    clk,
    rst_n,
    req_valid_i,
    req_flit_i,
    req_crd_o,
    rspi_valid_i,
    rspi_flit_i,
    rspi_crd_o,
    dati_valid_i,
    dati_flit_i,
    dati_crd_o,
    snp_valid_o,
    snp_flit_o,
    snp_crd_i,
    rspo_valid_o,
    rspo_flit_o,
    rspo_crd_i,
    dato_valid_o,
    dato_flit_o,
    dato_crd_i,
    link_up_o,
    mt_init_done_i,
    cfg_hart_part_i,
    ig_req_valid_o,
    tp_req_ready_i,
    ig_req_o,
    trk_free_i,
    trk_free_any_i,
    trk_free_id_i,
    evt_free_i,
    evt_free_id_i,
    trk_part_full_i,
    trk_hart_owed_i,
    ig_take_o,
    ig_take_granted_o,
    ig_take_part_o,
    ig_take_hart_o,
    ig_take_line_o,
    ig_evt_take_o,
    ig_refuse_o,
    ig_refuse_hart_o,
    ig_refuse_part_o,
    ig_amo_attr_valid_o,
    ig_amo_attr_trk_o,
    ig_amo_attr_o,
    ig_rsp_valid_o,
    ig_rsp_o,
    ig_dat_valid_o,
    dt_dat_ready_i,
    ig_dat_o,
    ig_dat_elig_o,
    hm_snp_exp_i,
    dt_pull_sent_i,
    dt_pull_wait_i,
    dt_pull_hart_i,
    hm_snp_valid_i,
    ig_snp_ready_o,
    hm_snp_flit_i,
    trk_rspo_valid_i,
    ig_rspo_ready_o,
    trk_rspo_flit_i,
    dt_dato_valid_i,
    ig_dato_ready_o,
    dt_dato_flit_i
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  input wire clk;
  input wire rst_n;

  // Mesh inbound
  input wire req_valid_i;
  input wire [REQ_FLIT_W-1:0] req_flit_i;
  output wire req_crd_o;
  input wire rspi_valid_i;
  input wire [RSPI_FLIT_W-1:0] rspi_flit_i;
  output wire rspi_crd_o;
  input wire dati_valid_i;
  input wire [DATI_FLIT_W-1:0] dati_flit_i;
  output wire dati_crd_o;

  // Mesh outbound
  output wire snp_valid_o;
  output wire [SNP_FLIT_W-1:0] snp_flit_o;
  input wire snp_crd_i;
  output wire rspo_valid_o;
  output wire [RSPO_FLIT_W-1:0] rspo_flit_o;
  input wire rspo_crd_i;
  output wire dato_valid_o;
  output wire [DATO_FLIT_W-1:0] dato_flit_o;
  input wire dato_crd_i;

  output wire link_up_o;
  input wire mt_init_done_i;
  input wire [NUM_HARTS*PART_W-1:0] cfg_hart_part_i;

  // New requests to the tag pipeline
  output wire ig_req_valid_o;
  input wire tp_req_ready_i;
  output wire [OP_W-1:0] ig_req_o;

  // Tracker reservation
  input wire trk_free_i;
  input wire trk_free_any_i;
  input wire [TRK_W-1:0] trk_free_id_i;
  input wire evt_free_i;
  input wire [TRK_W-1:0] evt_free_id_i;
  input wire [NUM_PARTS-1:0] trk_part_full_i;
  input wire [NUM_HARTS-1:0] trk_hart_owed_i;
  output wire ig_take_o;
  output wire ig_take_granted_o;
  output wire [PART_W-1:0] ig_take_part_o;
  output wire [HART_W-1:0] ig_take_hart_o;
  output wire [LINE_W-1:0] ig_take_line_o;
  output wire ig_evt_take_o;
  output wire ig_refuse_o;
  output wire [HART_W-1:0] ig_refuse_hart_o;
  output wire [PART_W-1:0] ig_refuse_part_o;

  // Atomic attributes to the operand store
  output wire ig_amo_attr_valid_o;
  output wire [TRK_W-1:0] ig_amo_attr_trk_o;
  output wire [AMO_ATTR_W-1:0] ig_amo_attr_o;

  // Inbound responses and data
  output wire ig_rsp_valid_o;
  output wire [REVT_W-1:0] ig_rsp_o;
  output wire ig_dat_valid_o;
  input wire dt_dat_ready_i;
  output wire [DATI_FLIT_W-1:0] ig_dat_o;
  output wire ig_dat_elig_o;

  // Answers awaited, for the check at arrival
  input wire [NUM_TRK*NUM_HARTS-1:0] hm_snp_exp_i;
  input wire [NUM_TRK_ALL-1:0] dt_pull_sent_i;
  input wire [NUM_TRK_ALL*BEATS_PER_LINE-1:0] dt_pull_wait_i;
  input wire [NUM_TRK_ALL*HART_W-1:0] dt_pull_hart_i;

  // Outbound sources
  input wire hm_snp_valid_i;
  output wire ig_snp_ready_o;
  input wire [SNP_FLIT_W-1:0] hm_snp_flit_i;
  input wire trk_rspo_valid_i;
  output wire ig_rspo_ready_o;
  input wire [RSPO_FLIT_W-1:0] trk_rspo_flit_i;
  input wire dt_dato_valid_i;
  output wire ig_dato_ready_o;
  input wire [DATO_FLIT_W-1:0] dt_dato_flit_i;

  localparam integer RSPO_SRC_TRK = 0;
  localparam integer RSPO_SRC_OWN = 1;
  localparam integer RSPO_SRCS = 2;
  localparam integer RSPO_IDX_W = $clog2(RSPO_SRCS);
  localparam integer REQ_COUNT_W = $clog2(REQ_BUF_DEPTH + 1);
  localparam integer DAT_COUNT_W = $clog2(DAT_BUF_DEPTH + 1);
  localparam [RSPO_IDX_W-1:0] RSPO_SRC_OWN_INDEX = 1'b1;
  localparam integer TRK_SLOTS = 1 << TRK_W;

  // Inbound DAT buffer entry
  localparam integer DBF_FLIT_LSB = 0;
  localparam integer DBF_ELIG_LSB = DBF_FLIT_LSB + DATI_FLIT_W;
  localparam integer DBUF_W = DBF_ELIG_LSB + 1;

  reg ig_link_up_q;

  // Credits keep the inbound buffers from overflowing, so their ready and count serve the checker
  wire ig_req_buf_ready;
  wire [REQ_COUNT_W-1:0] ig_req_buf_count;
  wire ig_dat_buf_ready;
  wire [DAT_COUNT_W-1:0] ig_dat_buf_count;

  wire ig_req_head_valid;
  wire [REQ_FLIT_W-1:0] ig_req_head;
  wire ig_req_pop;
  wire ig_req_decode;

  wire [RSPI_FLIT_W-1:0] ig_rsp_head;
  wire ig_rsp_pop;
  reg ig_rsp_valid_q;
  reg [REVT_W-1:0] ig_rsp_q;

  wire ig_dat_pop;
  wire [DBUF_W-1:0] ig_dat_entry;
  wire [DBUF_W-1:0] ig_dat_head;

  // Answer check at arrival
  wire [TRK_SLOTS*NUM_HARTS-1:0] ig_snp_exp_pad;
  wire [TRK_SLOTS-1:0] ig_pull_sent_pad;
  wire [TRK_SLOTS*BEATS_PER_LINE-1:0] ig_pull_wait_pad;
  wire [TRK_SLOTS*HART_W-1:0] ig_pull_hart_pad;
  wire ig_snp_out;
  wire [TRK_W-1:0] ig_snp_out_trk;
  wire [HART_W-1:0] ig_snp_out_hart;
  wire [TRK_W-1:0] ig_rsp_in_trk;
  wire [HART_W-1:0] ig_rsp_in_hart;
  wire ig_rsp_in_snp;
  wire ig_rsp_in_held;
  wire ig_rsp_in_again;
  wire ig_rsp_in_elig;
  wire [TRK_W-1:0] ig_dat_in_trk;
  wire [HART_W-1:0] ig_dat_in_hart;
  wire ig_dat_in_last;
  wire ig_dat_in_snp;
  wire ig_dat_snp_due;
  wire ig_dat_rsp_now;
  wire ig_dat_rsp_prev;
  wire ig_dat_first_elig;
  wire ig_dat_second_elig;
  wire ig_dat_snp_elig;
  wire ig_dat_pull_elig;
  wire ig_dat_in_elig;

  // Snoop data taken, one hart per tracker
  reg [NUM_TRK-1:0] ig_sdat_valid_q;
  reg [NUM_TRK*HART_W-1:0] ig_sdat_hart_q;
  wire [TRK_SLOTS-1:0] ig_sdat_valid_pad;
  wire [TRK_SLOTS*HART_W-1:0] ig_sdat_hart_pad;
  wire ig_sdat_valid_look;
  wire [HART_W-1:0] ig_sdat_hart_look;
  wire ig_sdat_record;

  wire ig_own_valid;
  wire ig_own_ready;
  wire [RSPO_FLIT_W-1:0] ig_own_flit;
  wire [RSPO_SRCS-1:0] ig_rspo_req;
  wire [RSPO_SRCS-1:0] ig_rspo_gnt;
  wire [RSPO_IDX_W-1:0] ig_rspo_gnt_index;
  wire ig_rspo_src_valid;
  wire ig_rspo_src_ready;
  wire [RSPO_FLIT_W-1:0] ig_rspo_src_flit;

  // Start credits with the end of the directory walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_link_up_q <= 1'b0;
    end else begin
      ig_link_up_q <= mt_init_done_i;
    end
  end

  assign link_up_o = ig_link_up_q;

  // Buffer inbound REQ
  apl_fifo #(
      .WIDTH(REQ_FLIT_W),
      .DEPTH(REQ_BUF_DEPTH)
  ) u_req_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid_i(req_valid_i),
      .in_ready_o(ig_req_buf_ready),
      .in_data_i(req_flit_i),
      .out_valid_o(ig_req_head_valid),
      .out_ready_i(ig_req_pop),
      .out_data_o(ig_req_head),
      .count_o(ig_req_buf_count)
  );

  // A request counts as buffered until its decode, so its credit follows the decode
  apl_ingress_crd #(
      .DEPTH(REQ_BUF_DEPTH)
  ) u_req_crd (
      .clk         (clk),
      .rst_n       (rst_n),
      .ig_link_en_i(mt_init_done_i),
      .ig_pop_i    (ig_req_decode),
      .ig_crd_o    (req_crd_o)
  );

  // Decode requests
  apl_ingress_req #(
      .STASH_EN(STASH_EN),
      .QUOTA_EN(QUOTA_EN),
      .AMO_EN  (AMO_EN)
  ) u_req (
      .clk                (clk),
      .rst_n              (rst_n),
      .ig_head_valid_i    (ig_req_head_valid),
      .ig_head_flit_i     (ig_req_head),
      .ig_head_pop_o      (ig_req_pop),
      .ig_decode_o        (ig_req_decode),
      .cfg_hart_part_i    (cfg_hart_part_i),
      .trk_free_i         (trk_free_i),
      .trk_free_any_i     (trk_free_any_i),
      .trk_free_id_i      (trk_free_id_i),
      .evt_free_i         (evt_free_i),
      .evt_free_id_i      (evt_free_id_i),
      .trk_part_full_i    (trk_part_full_i),
      .trk_hart_owed_i    (trk_hart_owed_i),
      .ig_take_o          (ig_take_o),
      .ig_take_granted_o  (ig_take_granted_o),
      .ig_take_part_o     (ig_take_part_o),
      .ig_take_hart_o     (ig_take_hart_o),
      .ig_take_line_o     (ig_take_line_o),
      .ig_evt_take_o      (ig_evt_take_o),
      .ig_refuse_o        (ig_refuse_o),
      .ig_refuse_hart_o   (ig_refuse_hart_o),
      .ig_refuse_part_o   (ig_refuse_part_o),
      .ig_req_valid_o     (ig_req_valid_o),
      .tp_req_ready_i     (tp_req_ready_i),
      .ig_req_o           (ig_req_o),
      .ig_own_valid_o     (ig_own_valid),
      .ig_own_ready_i     (ig_own_ready),
      .ig_own_flit_o      (ig_own_flit),
      .ig_amo_attr_valid_o(ig_amo_attr_valid_o),
      .ig_amo_attr_trk_o  (ig_amo_attr_trk_o),
      .ig_amo_attr_o      (ig_amo_attr_o)
  );

  // Take inbound RSP straight into the event register, which is free every cycle, so the
  // credit goes back the cycle after arrival
  apl_ingress_crd #(
      .DEPTH(RSP_BUF_DEPTH)
  ) u_rsp_crd (
      .clk         (clk),
      .rst_n       (rst_n),
      .ig_link_en_i(mt_init_done_i),
      .ig_pop_i    (ig_rsp_pop),
      .ig_crd_o    (rspi_crd_o)
  );

  assign ig_rsp_pop  = rspi_valid_i;
  assign ig_rsp_head = rspi_flit_i;

  // Pad the answer records to every tracker number
  assign ig_snp_exp_pad = {{((TRK_SLOTS - NUM_TRK) * NUM_HARTS) {1'b0}}, hm_snp_exp_i};
  assign ig_pull_sent_pad = {{(TRK_SLOTS - NUM_TRK_ALL) {1'b0}}, dt_pull_sent_i};
  assign ig_pull_wait_pad = {
    {((TRK_SLOTS - NUM_TRK_ALL) * BEATS_PER_LINE) {1'b0}}, dt_pull_wait_i
  };
  assign ig_pull_hart_pad = {{((TRK_SLOTS - NUM_TRK_ALL) * HART_W) {1'b0}}, dt_pull_hart_i};
  assign ig_sdat_valid_pad = {{(TRK_SLOTS - NUM_TRK) {1'b0}}, ig_sdat_valid_q};
  assign ig_sdat_hart_pad = {{((TRK_SLOTS - NUM_TRK) * HART_W) {1'b0}}, ig_sdat_hart_q};

  // Mask the snoop on the SNP port this cycle. The collector marks a snoop the cycle it
  // reaches the port, while its hart can answer only from the next cycle.
  assign ig_snp_out = snp_valid_o && (snp_flit_o[SNPF_OP_LSB+:SNP_OP_W] != SNP_STASH_OFFER);
  assign ig_snp_out_trk = snp_flit_o[SNPF_TRK_LSB+:TRK_W];
  assign ig_snp_out_hart = snp_flit_o[SNPF_HART_LSB+:HART_W];

  // Check a snoop answer against the snoops out at arrival. A SnpResp loses to snoop data
  // of its hart that the tracker already took.
  assign ig_rsp_in_trk = ig_rsp_head[RSPIF_TRK_LSB+:TRK_W];
  assign ig_rsp_in_hart = ig_rsp_head[RSPIF_HART_LSB+:HART_W];
  assign ig_rsp_in_snp = (ig_rsp_head[RSPIF_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP);
  assign ig_rsp_in_held = ig_sdat_valid_pad[ig_rsp_in_trk] &&
      (ig_sdat_hart_pad[ig_rsp_in_trk*HART_W+:HART_W] == ig_rsp_in_hart);
  // A repeat of the SnpResp in the event register is a stray, although its snoop still shows
  assign ig_rsp_in_again = ig_rsp_valid_q && ig_rsp_q[REF_ELIG_LSB] &&
      (ig_rsp_q[REF_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP) && ig_rsp_in_snp &&
      (ig_rsp_q[REF_TRK_LSB+:TRK_W] == ig_rsp_in_trk) &&
      (ig_rsp_q[REF_HART_LSB+:HART_W] == ig_rsp_in_hart);
  assign ig_rsp_in_elig = ig_snp_exp_pad[{ig_rsp_in_trk, ig_rsp_in_hart}] && !ig_rsp_in_held &&
      !ig_rsp_in_again &&
      !(ig_snp_out && (ig_snp_out_trk == ig_rsp_in_trk) && (ig_snp_out_hart == ig_rsp_in_hart));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_rsp_valid_q <= 1'b0;
    end else begin
      ig_rsp_valid_q <= ig_rsp_pop;
    end
  end

  always @(posedge clk) begin
    if (ig_rsp_pop) begin
      ig_rsp_q[REF_OP_LSB+:RSPI_OP_W] <= ig_rsp_head[RSPIF_OP_LSB+:RSPI_OP_W];
      ig_rsp_q[REF_HART_LSB+:HART_W] <= ig_rsp_head[RSPIF_HART_LSB+:HART_W];
      ig_rsp_q[REF_TRK_LSB+:TRK_W] <= ig_rsp_head[RSPIF_TRK_LSB+:TRK_W];
      ig_rsp_q[REF_STATE_LSB] <= ig_rsp_head[RSPIF_STATE_LSB];
      ig_rsp_q[REF_FWD_LSB] <= ig_rsp_head[RSPIF_FWD_LSB];
      ig_rsp_q[REF_ELIG_LSB] <= ig_rsp_in_elig;
    end
  end

  assign ig_rsp_valid_o = ig_rsp_valid_q;
  assign ig_rsp_o = ig_rsp_q;

  // Check each beat at arrival against the snoops and DataPulls out. A beat can wait in the
  // buffer while its snoop or DataPull leaves, and the data array takes it only if it was due
  // here as well as at its own input.
  assign ig_dat_in_trk = dati_flit_i[DATIF_TRK_LSB+:TRK_W];
  assign ig_dat_in_hart = dati_flit_i[DATIF_HART_LSB+:HART_W];
  assign ig_dat_in_last = dati_flit_i[DATIF_BEAT_LSB];
  assign ig_dat_in_snp = (dati_flit_i[DATIF_OP_LSB+:DATI_OP_W] == DATI_SNP_RESP_DATA);

  assign ig_dat_snp_due = ig_snp_exp_pad[{ig_dat_in_trk, ig_dat_in_hart}] &&
      !(ig_snp_out && (ig_snp_out_trk == ig_dat_in_trk) && (ig_snp_out_hart == ig_dat_in_hart));

  // Find a SnpResp of the same hart and tracker at the port or in the event register. At the
  // port it shares the beat's own look-ups, so matching fields are enough and it wins the tie.
  // In the register it is taken next, while the awaited answers still show its snoop.
  assign ig_dat_rsp_now = rspi_valid_i && ig_rsp_in_snp && (ig_rsp_in_trk == ig_dat_in_trk) &&
      (ig_rsp_in_hart == ig_dat_in_hart);
  assign ig_dat_rsp_prev = ig_rsp_valid_q && ig_rsp_q[REF_ELIG_LSB] &&
      (ig_rsp_q[REF_OP_LSB+:RSPI_OP_W] == RSPI_SNP_RESP) &&
      (ig_rsp_q[REF_TRK_LSB+:TRK_W] == ig_dat_in_trk) &&
      (ig_rsp_q[REF_HART_LSB+:HART_W] == ig_dat_in_hart);

  // Take beat 0 into a free record only, and beat 1 only from the hart whose beat 0 was taken
  assign ig_sdat_valid_look = ig_sdat_valid_pad[ig_dat_in_trk];
  assign ig_sdat_hart_look = ig_sdat_hart_pad[ig_dat_in_trk*HART_W+:HART_W];
  assign ig_dat_first_elig = !ig_dat_in_last && !ig_sdat_valid_look && !ig_dat_rsp_now &&
      !ig_dat_rsp_prev;
  assign ig_dat_second_elig = ig_dat_in_last && ig_sdat_valid_look &&
      (ig_sdat_hart_look == ig_dat_in_hart);
  assign ig_dat_snp_elig = ig_dat_snp_due && (ig_dat_first_elig || ig_dat_second_elig);
  assign ig_dat_pull_elig = ig_pull_sent_pad[ig_dat_in_trk] &&
      ig_pull_wait_pad[{ig_dat_in_trk, ig_dat_in_last}] &&
      (ig_pull_hart_pad[ig_dat_in_trk*HART_W+:HART_W] == ig_dat_in_hart);
  assign ig_dat_in_elig = ig_dat_in_snp ? ig_dat_snp_elig : ig_dat_pull_elig;

  // Record taken snoop data
  assign ig_sdat_record = dati_valid_i && ig_dat_in_snp && !ig_dat_in_last && ig_dat_snp_elig;

  genvar entry;

  generate
    for (entry = 0; entry < NUM_TRK; entry = entry + 1) begin : g_sdat
      localparam [TRK_W-1:0] ENTRY_TRK = entry;

      wire [NUM_HARTS-1:0] entry_exp;
      wire entry_set;
      wire entry_load;
      wire entry_free;

      assign entry_exp = hm_snp_exp_i[entry*NUM_HARTS+:NUM_HARTS];
      assign entry_set = ig_sdat_record && (ig_dat_in_trk == ENTRY_TRK);
      // Load the hart of every beat 0 into a free record to keep the check off its enable
      assign entry_load = !ig_sdat_valid_q[entry] && dati_valid_i && !ig_dat_in_last &&
          (ig_dat_in_trk == ENTRY_TRK);
      // Free the record once the collector stops waiting for its hart, as the data array does
      assign entry_free = ig_sdat_valid_q[entry] &&
          !entry_exp[ig_sdat_hart_q[entry*HART_W+:HART_W]];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ig_sdat_valid_q[entry] <= 1'b0;
        end else if (entry_set) begin
          ig_sdat_valid_q[entry] <= 1'b1;
        end else if (entry_free) begin
          ig_sdat_valid_q[entry] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (entry_load) begin
          ig_sdat_hart_q[entry*HART_W+:HART_W] <= ig_dat_in_hart;
        end
      end
    end
  endgenerate

  // Buffer inbound DAT with the check
  assign ig_dat_entry[DBF_FLIT_LSB+:DATI_FLIT_W] = dati_flit_i;
  assign ig_dat_entry[DBF_ELIG_LSB] = ig_dat_in_elig;

  apl_fifo #(
      .WIDTH(DBUF_W),
      .DEPTH(DAT_BUF_DEPTH)
  ) u_dat_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid_i(dati_valid_i),
      .in_ready_o(ig_dat_buf_ready),
      .in_data_i(ig_dat_entry),
      .out_valid_o(ig_dat_valid_o),
      .out_ready_i(dt_dat_ready_i),
      .out_data_o(ig_dat_head),
      .count_o(ig_dat_buf_count)
  );

  assign ig_dat_o = ig_dat_head[DBF_FLIT_LSB+:DATI_FLIT_W];
  assign ig_dat_elig_o = ig_dat_head[DBF_ELIG_LSB];

  apl_ingress_crd #(
      .DEPTH(DAT_BUF_DEPTH)
  ) u_dat_crd (
      .clk         (clk),
      .rst_n       (rst_n),
      .ig_link_en_i(mt_init_done_i),
      .ig_pop_i    (ig_dat_pop),
      .ig_crd_o    (dati_crd_o)
  );

  assign ig_dat_pop = ig_dat_valid_o && dt_dat_ready_i;

  // Send snoops
  apl_ingress_tx #(
      .WIDTH(SNP_FLIT_W)
  ) u_snp_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .ig_src_valid_i(hm_snp_valid_i),
      .ig_src_ready_o(ig_snp_ready_o),
      .ig_src_flit_i (hm_snp_flit_i),
      .ig_crd_i      (snp_crd_i),
      .ig_valid_o    (snp_valid_o),
      .ig_flit_o     (snp_flit_o)
  );

  // Merge tracker and own responses
  assign ig_rspo_req[RSPO_SRC_TRK] = trk_rspo_valid_i;
  assign ig_rspo_req[RSPO_SRC_OWN] = ig_own_valid;

  apl_rr_arb #(
      .NUM_REQ(RSPO_SRCS)
  ) u_rspo_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(ig_rspo_req),
      .accept_i(ig_rspo_src_ready),
      .grant_o(ig_rspo_gnt),
      .grant_index_o(ig_rspo_gnt_index),
      .grant_valid_o(ig_rspo_src_valid)
  );

  assign ig_rspo_src_flit = (ig_rspo_gnt_index == RSPO_SRC_OWN_INDEX) ? ig_own_flit : trk_rspo_flit_i;
  assign ig_rspo_ready_o = ig_rspo_src_ready && ig_rspo_gnt[RSPO_SRC_TRK];
  assign ig_own_ready = ig_rspo_src_ready && ig_rspo_gnt[RSPO_SRC_OWN];

  apl_ingress_tx #(
      .WIDTH(RSPO_FLIT_W)
  ) u_rspo_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .ig_src_valid_i(ig_rspo_src_valid),
      .ig_src_ready_o(ig_rspo_src_ready),
      .ig_src_flit_i (ig_rspo_src_flit),
      .ig_crd_i      (rspo_crd_i),
      .ig_valid_o    (rspo_valid_o),
      .ig_flit_o     (rspo_flit_o)
  );

  // Send data
  apl_ingress_tx #(
      .WIDTH(DATO_FLIT_W)
  ) u_dato_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .ig_src_valid_i(dt_dato_valid_i),
      .ig_src_ready_o(ig_dato_ready_o),
      .ig_src_flit_i (dt_dato_flit_i),
      .ig_crd_i      (dato_crd_i),
      .ig_valid_o    (dato_valid_o),
      .ig_flit_o     (dato_flit_o)
  );

endmodule
