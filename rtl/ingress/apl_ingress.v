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
    end
  end

  assign ig_rsp_valid_o = ig_rsp_valid_q;
  assign ig_rsp_o = ig_rsp_q;

  // Buffer inbound DAT
  apl_fifo #(
      .WIDTH(DATI_FLIT_W),
      .DEPTH(DAT_BUF_DEPTH)
  ) u_dat_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid_i(dati_valid_i),
      .in_ready_o(ig_dat_buf_ready),
      .in_data_i(dati_flit_i),
      .out_valid_o(ig_dat_valid_o),
      .out_ready_i(dt_dat_ready_i),
      .out_data_o(ig_dat_o),
      .count_o(ig_dat_buf_count)
  );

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
