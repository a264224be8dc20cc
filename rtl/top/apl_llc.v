// Last-level cache top level

module apl_llc #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS = 2048,
    parameter integer STASH_EN = 1,
    parameter integer ECC_EN = 1,
    parameter integer QUOTA_EN = 1,
    parameter integer AMO_EN = 1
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
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"
  `include "apl_regs.vh"

  localparam integer SET_W = $clog2(SETS);

  localparam integer APB_STRB_W = APB_DATA_W / 8;
  localparam integer APB_PROT_W = 3;

  input wire clk;
  input wire rst_n;

  // Mesh endpoints, one per slice
  input wire [NUM_SLICES-1:0] req_valid_i;
  input wire [NUM_SLICES*REQ_FLIT_W-1:0] req_flit_i;
  output wire [NUM_SLICES-1:0] req_crd_o;
  input wire [NUM_SLICES-1:0] rspi_valid_i;
  input wire [NUM_SLICES*RSPI_FLIT_W-1:0] rspi_flit_i;
  output wire [NUM_SLICES-1:0] rspi_crd_o;
  input wire [NUM_SLICES-1:0] dati_valid_i;
  input wire [NUM_SLICES*DATI_FLIT_W-1:0] dati_flit_i;
  output wire [NUM_SLICES-1:0] dati_crd_o;
  output wire [NUM_SLICES-1:0] snp_valid_o;
  output wire [NUM_SLICES*SNP_FLIT_W-1:0] snp_flit_o;
  input wire [NUM_SLICES-1:0] snp_crd_i;
  output wire [NUM_SLICES-1:0] rspo_valid_o;
  output wire [NUM_SLICES*RSPO_FLIT_W-1:0] rspo_flit_o;
  input wire [NUM_SLICES-1:0] rspo_crd_i;
  output wire [NUM_SLICES-1:0] dato_valid_o;
  output wire [NUM_SLICES*DATO_FLIT_W-1:0] dato_flit_o;
  input wire [NUM_SLICES-1:0] dato_crd_i;
  output wire [NUM_SLICES-1:0] link_up_o;

  // AXI4 masters, one per slice
  output wire [NUM_SLICES*AXI_WID_W-1:0] m_axi_awid;
  output wire [NUM_SLICES*ADDR_W-1:0] m_axi_awaddr;
  output wire [NUM_SLICES*AXI_LEN_W-1:0] m_axi_awlen;
  output wire [NUM_SLICES*AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [NUM_SLICES*AXI_BURST_W-1:0] m_axi_awburst;
  output wire [NUM_SLICES-1:0] m_axi_awvalid;
  input wire [NUM_SLICES-1:0] m_axi_awready;
  output wire [NUM_SLICES*DATA_W-1:0] m_axi_wdata;
  output wire [NUM_SLICES*STRB_W-1:0] m_axi_wstrb;
  output wire [NUM_SLICES-1:0] m_axi_wlast;
  output wire [NUM_SLICES-1:0] m_axi_wvalid;
  input wire [NUM_SLICES-1:0] m_axi_wready;
  input wire [NUM_SLICES*AXI_WID_W-1:0] m_axi_bid;
  input wire [NUM_SLICES*AXI_RESP_W-1:0] m_axi_bresp;
  input wire [NUM_SLICES-1:0] m_axi_bvalid;
  output wire [NUM_SLICES-1:0] m_axi_bready;
  output wire [NUM_SLICES*AXI_RID_W-1:0] m_axi_arid;
  output wire [NUM_SLICES*ADDR_W-1:0] m_axi_araddr;
  output wire [NUM_SLICES*AXI_LEN_W-1:0] m_axi_arlen;
  output wire [NUM_SLICES*AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [NUM_SLICES*AXI_BURST_W-1:0] m_axi_arburst;
  output wire [NUM_SLICES-1:0] m_axi_arvalid;
  input wire [NUM_SLICES-1:0] m_axi_arready;
  input wire [NUM_SLICES*AXI_RID_W-1:0] m_axi_rid;
  input wire [NUM_SLICES*DATA_W-1:0] m_axi_rdata;
  input wire [NUM_SLICES*AXI_RESP_W-1:0] m_axi_rresp;
  input wire [NUM_SLICES-1:0] m_axi_rlast;
  input wire [NUM_SLICES-1:0] m_axi_rvalid;
  output wire [NUM_SLICES-1:0] m_axi_rready;

  // APB4 slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [APB_ADDR_W-1:0] s_apb_paddr;
  input wire [APB_DATA_W-1:0] s_apb_pwdata;
  input wire [APB_STRB_W-1:0] s_apb_pstrb;
  input wire [APB_PROT_W-1:0] s_apb_pprot;
  output wire [APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire irq_o;

  wire rst_meta_n;
  wire [NUM_HARTS*PART_W-1:0] cfg_hart_part;
  wire [NUM_PARTS*TRK_W-1:0] cfg_quota;

  // Slice reports and register controls
  wire [NUM_SLICES-1:0] rp_err_valid;
  wire [NUM_SLICES*ERR_REC_W-1:0] rp_err;
  wire [NUM_SLICES*CNT_EVT_W-1:0] rp_cnt_evt;
  wire [NUM_SLICES-1:0] rg_inj_dir;
  wire [NUM_SLICES-1:0] rg_inj_data;
  wire [INJ_REQ_W-1:0] rg_inj_req;
  wire [NUM_SLICES*NUM_FENCE-1:0] tp_fence_valid;
  wire [NUM_SLICES*NUM_FENCE*SET_W-1:0] tp_fence_set;
  wire [NUM_SLICES*NUM_FENCE*WAY_W-1:0] tp_fence_way;
  wire [NUM_SLICES-1:0] rg_fence_clear;
  wire [FENCE_IDX_W-1:0] rg_fence_clear_index;
  wire [NUM_SLICES*NUM_POISON-1:0] mem_pz_valid;
  wire [NUM_SLICES*NUM_POISON*LINE_W-1:0] mem_pz_line;
  wire [NUM_SLICES-1:0] rg_pz_clear;
  wire [POISON_IDX_W-1:0] rg_pz_clear_index;
  wire [NUM_SLICES-1:0] rg_flush_start;
  wire [NUM_SLICES-1:0] rg_flush_flush;
  wire [NUM_SLICES-1:0] rg_flush_by_part;
  wire [NUM_SLICES*PART_W-1:0] rg_flush_part;
  wire [NUM_SLICES*NUM_WAYS-1:0] rg_flush_ways;
  wire [NUM_SLICES-1:0] mt_flush_busy;
  wire [NUM_SLICES-1:0] mt_flush_done;

  // Synchronize the reset release
  // Only the first stage is here. The register block and every slice hold
  // their own second stage, so each release is timed inside its unit.
  apl_rst_meta u_rst_meta (
      .clk(clk),
      .rst_n_i(rst_n),
      .rst_meta_n_o(rst_meta_n)
  );

  // Registers
  apl_regs #(
      .NUM_SLICES(NUM_SLICES),
      .SETS(SETS),
      .STASH_EN(STASH_EN),
      .ECC_EN(ECC_EN),
      .QUOTA_EN(QUOTA_EN),
      .AMO_EN(AMO_EN)
  ) u_regs (
      .clk(clk),
      .rst_async_n(rst_n),
      .rst_meta_n(rst_meta_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .cfg_hart_part_o(cfg_hart_part),
      .cfg_quota_o(cfg_quota),
      .rp_err_valid_i(rp_err_valid),
      .rp_err_i(rp_err),
      .rp_cnt_evt_i(rp_cnt_evt),
      .rg_inj_dir_o(rg_inj_dir),
      .rg_inj_data_o(rg_inj_data),
      .rg_inj_req_o(rg_inj_req),
      .tp_fence_valid_i(tp_fence_valid),
      .tp_fence_set_i(tp_fence_set),
      .tp_fence_way_i(tp_fence_way),
      .rg_fence_clear_o(rg_fence_clear),
      .rg_fence_clear_index_o(rg_fence_clear_index),
      .mem_pz_valid_i(mem_pz_valid),
      .mem_pz_line_i(mem_pz_line),
      .rg_pz_clear_o(rg_pz_clear),
      .rg_pz_clear_index_o(rg_pz_clear_index),
      .rg_flush_start_o(rg_flush_start),
      .rg_flush_flush_o(rg_flush_flush),
      .rg_flush_by_part_o(rg_flush_by_part),
      .rg_flush_part_o(rg_flush_part),
      .rg_flush_ways_o(rg_flush_ways),
      .mt_flush_busy_i(mt_flush_busy),
      .mt_flush_done_i(mt_flush_done),
      .irq_o(irq_o)
  );

  // Slices
  genvar slice;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_slice
      apl_slice #(
          .NUM_SLICES(NUM_SLICES),
          .SETS(SETS),
          .SLICE_ID(slice),
          .STASH_EN(STASH_EN),
          .ECC_EN(ECC_EN),
          .QUOTA_EN(QUOTA_EN),
          .AMO_EN(AMO_EN)
      ) u_slice (
          .clk(clk),
          .rst_async_n(rst_n),
          .rst_meta_n(rst_meta_n),
          .req_valid_i(req_valid_i[slice]),
          .req_flit_i(req_flit_i[slice*REQ_FLIT_W+:REQ_FLIT_W]),
          .req_crd_o(req_crd_o[slice]),
          .rspi_valid_i(rspi_valid_i[slice]),
          .rspi_flit_i(rspi_flit_i[slice*RSPI_FLIT_W+:RSPI_FLIT_W]),
          .rspi_crd_o(rspi_crd_o[slice]),
          .dati_valid_i(dati_valid_i[slice]),
          .dati_flit_i(dati_flit_i[slice*DATI_FLIT_W+:DATI_FLIT_W]),
          .dati_crd_o(dati_crd_o[slice]),
          .snp_valid_o(snp_valid_o[slice]),
          .snp_flit_o(snp_flit_o[slice*SNP_FLIT_W+:SNP_FLIT_W]),
          .snp_crd_i(snp_crd_i[slice]),
          .rspo_valid_o(rspo_valid_o[slice]),
          .rspo_flit_o(rspo_flit_o[slice*RSPO_FLIT_W+:RSPO_FLIT_W]),
          .rspo_crd_i(rspo_crd_i[slice]),
          .dato_valid_o(dato_valid_o[slice]),
          .dato_flit_o(dato_flit_o[slice*DATO_FLIT_W+:DATO_FLIT_W]),
          .dato_crd_i(dato_crd_i[slice]),
          .link_up_o(link_up_o[slice]),
          .m_axi_awid(m_axi_awid[slice*AXI_WID_W+:AXI_WID_W]),
          .m_axi_awaddr(m_axi_awaddr[slice*ADDR_W+:ADDR_W]),
          .m_axi_awlen(m_axi_awlen[slice*AXI_LEN_W+:AXI_LEN_W]),
          .m_axi_awsize(m_axi_awsize[slice*AXI_SIZE_W+:AXI_SIZE_W]),
          .m_axi_awburst(m_axi_awburst[slice*AXI_BURST_W+:AXI_BURST_W]),
          .m_axi_awvalid(m_axi_awvalid[slice]),
          .m_axi_awready(m_axi_awready[slice]),
          .m_axi_wdata(m_axi_wdata[slice*DATA_W+:DATA_W]),
          .m_axi_wstrb(m_axi_wstrb[slice*STRB_W+:STRB_W]),
          .m_axi_wlast(m_axi_wlast[slice]),
          .m_axi_wvalid(m_axi_wvalid[slice]),
          .m_axi_wready(m_axi_wready[slice]),
          .m_axi_bid(m_axi_bid[slice*AXI_WID_W+:AXI_WID_W]),
          .m_axi_bresp(m_axi_bresp[slice*AXI_RESP_W+:AXI_RESP_W]),
          .m_axi_bvalid(m_axi_bvalid[slice]),
          .m_axi_bready(m_axi_bready[slice]),
          .m_axi_arid(m_axi_arid[slice*AXI_RID_W+:AXI_RID_W]),
          .m_axi_araddr(m_axi_araddr[slice*ADDR_W+:ADDR_W]),
          .m_axi_arlen(m_axi_arlen[slice*AXI_LEN_W+:AXI_LEN_W]),
          .m_axi_arsize(m_axi_arsize[slice*AXI_SIZE_W+:AXI_SIZE_W]),
          .m_axi_arburst(m_axi_arburst[slice*AXI_BURST_W+:AXI_BURST_W]),
          .m_axi_arvalid(m_axi_arvalid[slice]),
          .m_axi_arready(m_axi_arready[slice]),
          .m_axi_rid(m_axi_rid[slice*AXI_RID_W+:AXI_RID_W]),
          .m_axi_rdata(m_axi_rdata[slice*DATA_W+:DATA_W]),
          .m_axi_rresp(m_axi_rresp[slice*AXI_RESP_W+:AXI_RESP_W]),
          .m_axi_rlast(m_axi_rlast[slice]),
          .m_axi_rvalid(m_axi_rvalid[slice]),
          .m_axi_rready(m_axi_rready[slice]),
          .cfg_hart_part_i(cfg_hart_part),
          .cfg_quota_i(cfg_quota),
          .flush_start_i(rg_flush_start[slice]),
          .flush_flush_i(rg_flush_flush[slice]),
          .flush_by_part_i(rg_flush_by_part[slice]),
          .flush_part_i(rg_flush_part[slice*PART_W+:PART_W]),
          .flush_ways_i(rg_flush_ways[slice*NUM_WAYS+:NUM_WAYS]),
          .flush_busy_o(mt_flush_busy[slice]),
          .flush_done_o(mt_flush_done[slice]),
          .err_valid_o(rp_err_valid[slice]),
          .err_o(rp_err[slice*ERR_REC_W+:ERR_REC_W]),
          .cnt_evt_o(rp_cnt_evt[slice*CNT_EVT_W+:CNT_EVT_W]),
          .inj_dir_i(rg_inj_dir[slice]),
          .inj_data_i(rg_inj_data[slice]),
          .inj_req_i(rg_inj_req),
          .fence_clear_i(rg_fence_clear[slice]),
          .fence_clear_index_i(rg_fence_clear_index),
          .fence_valid_o(tp_fence_valid[slice*NUM_FENCE+:NUM_FENCE]),
          .fence_set_o(tp_fence_set[slice*NUM_FENCE*SET_W+:NUM_FENCE*SET_W]),
          .fence_way_o(tp_fence_way[slice*NUM_FENCE*WAY_W+:NUM_FENCE*WAY_W]),
          .poison_clear_i(rg_pz_clear[slice]),
          .poison_clear_index_i(rg_pz_clear_index),
          .poison_valid_o(mem_pz_valid[slice*NUM_POISON+:NUM_POISON]),
          .poison_line_o(mem_pz_line[slice*NUM_POISON*LINE_W+:NUM_POISON*LINE_W])
      );
    end
  endgenerate

endmodule
