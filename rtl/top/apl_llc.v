// Last-level cache top level

module apl_llc #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS = 2048,
    parameter integer STASH_EN = 1,
    parameter integer ECC_EN = 1,
    parameter integer QUOTA_EN = 1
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

  wire rst_sync_n;
  wire [NUM_HARTS*PART_W-1:0] cfg_hart_part;
  wire [NUM_PARTS*TRK_W-1:0] cfg_quota;

  // Partition flush stays idle until the register block drives it
  localparam [PART_W-1:0] FLUSH_PART_NONE = {PART_W{1'b0}};
  localparam [NUM_WAYS-1:0] FLUSH_WAYS_NONE = {NUM_WAYS{1'b0}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_SLICES-1:0] flush_busy;
  wire [NUM_SLICES-1:0] flush_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // Synchronize the reset release
  apl_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n)
  );

  // Registers
  apl_regs #(
      .NUM_SLICES(NUM_SLICES),
      .SETS(SETS),
      .STASH_EN(STASH_EN),
      .ECC_EN(ECC_EN),
      .QUOTA_EN(QUOTA_EN)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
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
          .QUOTA_EN(QUOTA_EN)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_sync_n),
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
          .flush_start_i(1'b0),
          .flush_flush_i(1'b0),
          .flush_by_part_i(1'b0),
          .flush_part_i(FLUSH_PART_NONE),
          .flush_ways_i(FLUSH_WAYS_NONE),
          .flush_busy_o(flush_busy[slice]),
          .flush_done_o(flush_done[slice])
      );
    end
  endgenerate

endmodule
