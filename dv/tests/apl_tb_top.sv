// Top-level testbench harness

module apl_tb_top (
    clk,
    rst_n,
    s0_req_valid,
    s0_req_flit,
    s0_req_crd,
    s0_rspi_valid,
    s0_rspi_flit,
    s0_rspi_crd,
    s0_dati_valid,
    s0_dati_flit,
    s0_dati_crd,
    s0_snp_valid,
    s0_snp_flit,
    s0_snp_crd,
    s0_rspo_valid,
    s0_rspo_flit,
    s0_rspo_crd,
    s0_dato_valid,
    s0_dato_flit,
    s0_dato_crd,
    s0_link_up,
    s1_req_valid,
    s1_req_flit,
    s1_req_crd,
    s1_rspi_valid,
    s1_rspi_flit,
    s1_rspi_crd,
    s1_dati_valid,
    s1_dati_flit,
    s1_dati_crd,
    s1_snp_valid,
    s1_snp_flit,
    s1_snp_crd,
    s1_rspo_valid,
    s1_rspo_flit,
    s1_rspo_crd,
    s1_dato_valid,
    s1_dato_flit,
    s1_dato_crd,
    s1_link_up,
    s0_axi_awid,
    s0_axi_awaddr,
    s0_axi_awlen,
    s0_axi_awsize,
    s0_axi_awburst,
    s0_axi_awvalid,
    s0_axi_awready,
    s0_axi_wdata,
    s0_axi_wstrb,
    s0_axi_wlast,
    s0_axi_wvalid,
    s0_axi_wready,
    s0_axi_bid,
    s0_axi_bresp,
    s0_axi_bvalid,
    s0_axi_bready,
    s0_axi_arid,
    s0_axi_araddr,
    s0_axi_arlen,
    s0_axi_arsize,
    s0_axi_arburst,
    s0_axi_arvalid,
    s0_axi_arready,
    s0_axi_rid,
    s0_axi_rresp,
    s0_axi_rlast,
    s0_axi_rvalid,
    s0_axi_rready,
    s1_axi_awid,
    s1_axi_awaddr,
    s1_axi_awlen,
    s1_axi_awsize,
    s1_axi_awburst,
    s1_axi_awvalid,
    s1_axi_awready,
    s1_axi_wdata,
    s1_axi_wstrb,
    s1_axi_wlast,
    s1_axi_wvalid,
    s1_axi_wready,
    s1_axi_bid,
    s1_axi_bresp,
    s1_axi_bvalid,
    s1_axi_bready,
    s1_axi_arid,
    s1_axi_araddr,
    s1_axi_arlen,
    s1_axi_arsize,
    s1_axi_arburst,
    s1_axi_arvalid,
    s1_axi_arready,
    s1_axi_rid,
    s1_axi_rresp,
    s1_axi_rlast,
    s1_axi_rvalid,
    s1_axi_rready,
    s0_ram_awid,
    s0_ram_awaddr,
    s0_ram_awlen,
    s0_ram_awsize,
    s0_ram_awburst,
    s0_ram_awvalid,
    s0_ram_awready,
    s0_ram_wdata,
    s0_ram_wstrb,
    s0_ram_wlast,
    s0_ram_wvalid,
    s0_ram_wready,
    s0_ram_bid,
    s0_ram_bresp,
    s0_ram_bvalid,
    s0_ram_bready,
    s0_ram_arid,
    s0_ram_araddr,
    s0_ram_arlen,
    s0_ram_arsize,
    s0_ram_arburst,
    s0_ram_arvalid,
    s0_ram_arready,
    s0_ram_rid,
    s0_ram_rdata,
    s0_ram_rresp,
    s0_ram_rlast,
    s0_ram_rvalid,
    s0_ram_rready,
    s1_ram_awid,
    s1_ram_awaddr,
    s1_ram_awlen,
    s1_ram_awsize,
    s1_ram_awburst,
    s1_ram_awvalid,
    s1_ram_awready,
    s1_ram_wdata,
    s1_ram_wstrb,
    s1_ram_wlast,
    s1_ram_wvalid,
    s1_ram_wready,
    s1_ram_bid,
    s1_ram_bresp,
    s1_ram_bvalid,
    s1_ram_bready,
    s1_ram_arid,
    s1_ram_araddr,
    s1_ram_arlen,
    s1_ram_arsize,
    s1_ram_arburst,
    s1_ram_arvalid,
    s1_ram_arready,
    s1_ram_rid,
    s1_ram_rdata,
    s1_ram_rresp,
    s1_ram_rlast,
    s1_ram_rvalid,
    s1_ram_rready,
    s0_shim_rd_lat,
    s0_shim_wr_lat,
    s0_shim_mode,
    s0_shim_gap_level,
    s0_shim_seed,
    s0_shim_err_addr,
    s0_shim_err_rd_en,
    s0_shim_err_rd_beats,
    s0_shim_err_wr_en,
    s0_shim_b_hold,
    s1_shim_rd_lat,
    s1_shim_wr_lat,
    s1_shim_mode,
    s1_shim_gap_level,
    s1_shim_seed,
    s1_shim_err_addr,
    s1_shim_err_rd_en,
    s1_shim_err_rd_beats,
    s1_shim_err_wr_en,
    s1_shim_b_hold,
    s0_meas_dato,
    s0_meas_rbeat,
    s1_meas_dato,
    s1_meas_rbeat,
    meas_cycles,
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

  parameter integer SETS = 256;
  parameter integer STASH_EN = 1;
  parameter integer ECC_EN = 1;
  parameter integer QUOTA_EN = 1;
  parameter integer AMO_EN = 1;

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"

  localparam integer NUM_SLICES = 2;
  localparam integer SHIM_ID_W = 6;
  localparam integer MEAS_W = 32;

  // Clock and reset
  input clk;
  input rst_n;

  // Mesh, slice 0
  input s0_req_valid;
  input [REQ_FLIT_W-1:0] s0_req_flit;
  output s0_req_crd;
  input s0_rspi_valid;
  input [RSPI_FLIT_W-1:0] s0_rspi_flit;
  output s0_rspi_crd;
  input s0_dati_valid;
  input [DATI_FLIT_W-1:0] s0_dati_flit;
  output s0_dati_crd;
  output s0_snp_valid;
  output [SNP_FLIT_W-1:0] s0_snp_flit;
  input s0_snp_crd;
  output s0_rspo_valid;
  output [RSPO_FLIT_W-1:0] s0_rspo_flit;
  input s0_rspo_crd;
  output s0_dato_valid;
  output [DATO_FLIT_W-1:0] s0_dato_flit;
  input s0_dato_crd;
  output s0_link_up;

  // Mesh, slice 1
  input s1_req_valid;
  input [REQ_FLIT_W-1:0] s1_req_flit;
  output s1_req_crd;
  input s1_rspi_valid;
  input [RSPI_FLIT_W-1:0] s1_rspi_flit;
  output s1_rspi_crd;
  input s1_dati_valid;
  input [DATI_FLIT_W-1:0] s1_dati_flit;
  output s1_dati_crd;
  output s1_snp_valid;
  output [SNP_FLIT_W-1:0] s1_snp_flit;
  input s1_snp_crd;
  output s1_rspo_valid;
  output [RSPO_FLIT_W-1:0] s1_rspo_flit;
  input s1_rspo_crd;
  output s1_dato_valid;
  output [DATO_FLIT_W-1:0] s1_dato_flit;
  input s1_dato_crd;
  output s1_link_up;

  // AXI between each slice and its shim, for the monitors
  output [AXI_WID_W-1:0] s0_axi_awid;
  output [ADDR_W-1:0] s0_axi_awaddr;
  output [AXI_LEN_W-1:0] s0_axi_awlen;
  output [AXI_SIZE_W-1:0] s0_axi_awsize;
  output [AXI_BURST_W-1:0] s0_axi_awburst;
  output s0_axi_awvalid;
  output s0_axi_awready;
  output [DATA_W-1:0] s0_axi_wdata;
  output [STRB_W-1:0] s0_axi_wstrb;
  output s0_axi_wlast;
  output s0_axi_wvalid;
  output s0_axi_wready;
  output [AXI_WID_W-1:0] s0_axi_bid;
  output [AXI_RESP_W-1:0] s0_axi_bresp;
  output s0_axi_bvalid;
  output s0_axi_bready;
  output [AXI_RID_W-1:0] s0_axi_arid;
  output [ADDR_W-1:0] s0_axi_araddr;
  output [AXI_LEN_W-1:0] s0_axi_arlen;
  output [AXI_SIZE_W-1:0] s0_axi_arsize;
  output [AXI_BURST_W-1:0] s0_axi_arburst;
  output s0_axi_arvalid;
  output s0_axi_arready;
  output [AXI_RID_W-1:0] s0_axi_rid;
  output [AXI_RESP_W-1:0] s0_axi_rresp;
  output s0_axi_rlast;
  output s0_axi_rvalid;
  output s0_axi_rready;
  output [AXI_WID_W-1:0] s1_axi_awid;
  output [ADDR_W-1:0] s1_axi_awaddr;
  output [AXI_LEN_W-1:0] s1_axi_awlen;
  output [AXI_SIZE_W-1:0] s1_axi_awsize;
  output [AXI_BURST_W-1:0] s1_axi_awburst;
  output s1_axi_awvalid;
  output s1_axi_awready;
  output [DATA_W-1:0] s1_axi_wdata;
  output [STRB_W-1:0] s1_axi_wstrb;
  output s1_axi_wlast;
  output s1_axi_wvalid;
  output s1_axi_wready;
  output [AXI_WID_W-1:0] s1_axi_bid;
  output [AXI_RESP_W-1:0] s1_axi_bresp;
  output s1_axi_bvalid;
  output s1_axi_bready;
  output [AXI_RID_W-1:0] s1_axi_arid;
  output [ADDR_W-1:0] s1_axi_araddr;
  output [AXI_LEN_W-1:0] s1_axi_arlen;
  output [AXI_SIZE_W-1:0] s1_axi_arsize;
  output [AXI_BURST_W-1:0] s1_axi_arburst;
  output s1_axi_arvalid;
  output s1_axi_arready;
  output [AXI_RID_W-1:0] s1_axi_rid;
  output [AXI_RESP_W-1:0] s1_axi_rresp;
  output s1_axi_rlast;
  output s1_axi_rvalid;
  output s1_axi_rready;

  // Memory model side of each shim
  output [SHIM_ID_W-1:0] s0_ram_awid;
  output [ADDR_W-1:0] s0_ram_awaddr;
  output [AXI_LEN_W-1:0] s0_ram_awlen;
  output [AXI_SIZE_W-1:0] s0_ram_awsize;
  output [AXI_BURST_W-1:0] s0_ram_awburst;
  output s0_ram_awvalid;
  input s0_ram_awready;
  output [DATA_W-1:0] s0_ram_wdata;
  output [STRB_W-1:0] s0_ram_wstrb;
  output s0_ram_wlast;
  output s0_ram_wvalid;
  input s0_ram_wready;
  input [SHIM_ID_W-1:0] s0_ram_bid;
  input [AXI_RESP_W-1:0] s0_ram_bresp;
  input s0_ram_bvalid;
  output s0_ram_bready;
  output [SHIM_ID_W-1:0] s0_ram_arid;
  output [ADDR_W-1:0] s0_ram_araddr;
  output [AXI_LEN_W-1:0] s0_ram_arlen;
  output [AXI_SIZE_W-1:0] s0_ram_arsize;
  output [AXI_BURST_W-1:0] s0_ram_arburst;
  output s0_ram_arvalid;
  input s0_ram_arready;
  input [SHIM_ID_W-1:0] s0_ram_rid;
  input [DATA_W-1:0] s0_ram_rdata;
  input [AXI_RESP_W-1:0] s0_ram_rresp;
  input s0_ram_rlast;
  input s0_ram_rvalid;
  output s0_ram_rready;
  output [SHIM_ID_W-1:0] s1_ram_awid;
  output [ADDR_W-1:0] s1_ram_awaddr;
  output [AXI_LEN_W-1:0] s1_ram_awlen;
  output [AXI_SIZE_W-1:0] s1_ram_awsize;
  output [AXI_BURST_W-1:0] s1_ram_awburst;
  output s1_ram_awvalid;
  input s1_ram_awready;
  output [DATA_W-1:0] s1_ram_wdata;
  output [STRB_W-1:0] s1_ram_wstrb;
  output s1_ram_wlast;
  output s1_ram_wvalid;
  input s1_ram_wready;
  input [SHIM_ID_W-1:0] s1_ram_bid;
  input [AXI_RESP_W-1:0] s1_ram_bresp;
  input s1_ram_bvalid;
  output s1_ram_bready;
  output [SHIM_ID_W-1:0] s1_ram_arid;
  output [ADDR_W-1:0] s1_ram_araddr;
  output [AXI_LEN_W-1:0] s1_ram_arlen;
  output [AXI_SIZE_W-1:0] s1_ram_arsize;
  output [AXI_BURST_W-1:0] s1_ram_arburst;
  output s1_ram_arvalid;
  input s1_ram_arready;
  input [SHIM_ID_W-1:0] s1_ram_rid;
  input [DATA_W-1:0] s1_ram_rdata;
  input [AXI_RESP_W-1:0] s1_ram_rresp;
  input s1_ram_rlast;
  input s1_ram_rvalid;
  output s1_ram_rready;

  // Shim settings
  input [15:0] s0_shim_rd_lat;
  input [15:0] s0_shim_wr_lat;
  input [7:0] s0_shim_mode;
  input [7:0] s0_shim_gap_level;
  input [31:0] s0_shim_seed;
  input [ADDR_W-1:0] s0_shim_err_addr;
  input s0_shim_err_rd_en;
  input [1:0] s0_shim_err_rd_beats;
  input s0_shim_err_wr_en;
  input s0_shim_b_hold;
  input [15:0] s1_shim_rd_lat;
  input [15:0] s1_shim_wr_lat;
  input [7:0] s1_shim_mode;
  input [7:0] s1_shim_gap_level;
  input [31:0] s1_shim_seed;
  input [ADDR_W-1:0] s1_shim_err_addr;
  input s1_shim_err_rd_en;
  input [1:0] s1_shim_err_rd_beats;
  input s1_shim_err_wr_en;
  input s1_shim_b_hold;

  // Measurement counters, free running from reset
  output reg [MEAS_W-1:0] s0_meas_dato;
  output reg [MEAS_W-1:0] s0_meas_rbeat;
  output reg [MEAS_W-1:0] s1_meas_dato;
  output reg [MEAS_W-1:0] s1_meas_rbeat;
  output reg [MEAS_W-1:0] meas_cycles;

  // APB and interrupt
  input s_apb_psel;
  input s_apb_penable;
  input s_apb_pwrite;
  input [APB_ADDR_W-1:0] s_apb_paddr;
  input [APB_DATA_W-1:0] s_apb_pwdata;
  input [APB_DATA_W/8-1:0] s_apb_pstrb;
  input [2:0] s_apb_pprot;
  output [APB_DATA_W-1:0] s_apb_prdata;
  output s_apb_pready;
  output s_apb_pslverr;
  output irq_o;

  // Flattened slice ports
  wire [NUM_SLICES-1:0] req_valid;
  wire [NUM_SLICES*REQ_FLIT_W-1:0] req_flit;
  wire [NUM_SLICES-1:0] req_crd;
  wire [NUM_SLICES-1:0] rspi_valid;
  wire [NUM_SLICES*RSPI_FLIT_W-1:0] rspi_flit;
  wire [NUM_SLICES-1:0] rspi_crd;
  wire [NUM_SLICES-1:0] dati_valid;
  wire [NUM_SLICES*DATI_FLIT_W-1:0] dati_flit;
  wire [NUM_SLICES-1:0] dati_crd;
  wire [NUM_SLICES-1:0] snp_valid;
  wire [NUM_SLICES*SNP_FLIT_W-1:0] snp_flit;
  wire [NUM_SLICES-1:0] snp_crd;
  wire [NUM_SLICES-1:0] rspo_valid;
  wire [NUM_SLICES*RSPO_FLIT_W-1:0] rspo_flit;
  wire [NUM_SLICES-1:0] rspo_crd;
  wire [NUM_SLICES-1:0] dato_valid;
  wire [NUM_SLICES*DATO_FLIT_W-1:0] dato_flit;
  wire [NUM_SLICES-1:0] dato_crd;
  wire [NUM_SLICES-1:0] link_up;

  wire [NUM_SLICES*AXI_WID_W-1:0] m_axi_awid;
  wire [NUM_SLICES*ADDR_W-1:0] m_axi_awaddr;
  wire [NUM_SLICES*AXI_LEN_W-1:0] m_axi_awlen;
  wire [NUM_SLICES*AXI_SIZE_W-1:0] m_axi_awsize;
  wire [NUM_SLICES*AXI_BURST_W-1:0] m_axi_awburst;
  wire [NUM_SLICES-1:0] m_axi_awvalid;
  wire [NUM_SLICES-1:0] m_axi_awready;
  wire [NUM_SLICES*DATA_W-1:0] m_axi_wdata;
  wire [NUM_SLICES*STRB_W-1:0] m_axi_wstrb;
  wire [NUM_SLICES-1:0] m_axi_wlast;
  wire [NUM_SLICES-1:0] m_axi_wvalid;
  wire [NUM_SLICES-1:0] m_axi_wready;
  wire [NUM_SLICES*AXI_WID_W-1:0] m_axi_bid;
  wire [NUM_SLICES*AXI_RESP_W-1:0] m_axi_bresp;
  wire [NUM_SLICES-1:0] m_axi_bvalid;
  wire [NUM_SLICES-1:0] m_axi_bready;
  wire [NUM_SLICES*AXI_RID_W-1:0] m_axi_arid;
  wire [NUM_SLICES*ADDR_W-1:0] m_axi_araddr;
  wire [NUM_SLICES*AXI_LEN_W-1:0] m_axi_arlen;
  wire [NUM_SLICES*AXI_SIZE_W-1:0] m_axi_arsize;
  wire [NUM_SLICES*AXI_BURST_W-1:0] m_axi_arburst;
  wire [NUM_SLICES-1:0] m_axi_arvalid;
  wire [NUM_SLICES-1:0] m_axi_arready;
  wire [NUM_SLICES*AXI_RID_W-1:0] m_axi_rid;
  wire [NUM_SLICES*DATA_W-1:0] m_axi_rdata;
  wire [NUM_SLICES*AXI_RESP_W-1:0] m_axi_rresp;
  wire [NUM_SLICES-1:0] m_axi_rlast;
  wire [NUM_SLICES-1:0] m_axi_rvalid;
  wire [NUM_SLICES-1:0] m_axi_rready;

  // Mesh inputs
  assign req_valid = {s1_req_valid, s0_req_valid};
  assign req_flit = {s1_req_flit, s0_req_flit};
  assign rspi_valid = {s1_rspi_valid, s0_rspi_valid};
  assign rspi_flit = {s1_rspi_flit, s0_rspi_flit};
  assign dati_valid = {s1_dati_valid, s0_dati_valid};
  assign dati_flit = {s1_dati_flit, s0_dati_flit};
  assign snp_crd = {s1_snp_crd, s0_snp_crd};
  assign rspo_crd = {s1_rspo_crd, s0_rspo_crd};
  assign dato_crd = {s1_dato_crd, s0_dato_crd};

  // Mesh outputs
  assign s0_req_crd = req_crd[0];
  assign s1_req_crd = req_crd[1];
  assign s0_rspi_crd = rspi_crd[0];
  assign s1_rspi_crd = rspi_crd[1];
  assign s0_dati_crd = dati_crd[0];
  assign s1_dati_crd = dati_crd[1];
  assign s0_snp_valid = snp_valid[0];
  assign s1_snp_valid = snp_valid[1];
  assign s0_snp_flit = snp_flit[0*SNP_FLIT_W+:SNP_FLIT_W];
  assign s1_snp_flit = snp_flit[1*SNP_FLIT_W+:SNP_FLIT_W];
  assign s0_rspo_valid = rspo_valid[0];
  assign s1_rspo_valid = rspo_valid[1];
  assign s0_rspo_flit = rspo_flit[0*RSPO_FLIT_W+:RSPO_FLIT_W];
  assign s1_rspo_flit = rspo_flit[1*RSPO_FLIT_W+:RSPO_FLIT_W];
  assign s0_dato_valid = dato_valid[0];
  assign s1_dato_valid = dato_valid[1];
  assign s0_dato_flit = dato_flit[0*DATO_FLIT_W+:DATO_FLIT_W];
  assign s1_dato_flit = dato_flit[1*DATO_FLIT_W+:DATO_FLIT_W];
  assign s0_link_up = link_up[0];
  assign s1_link_up = link_up[1];

  // AXI of each slice, seen by the monitors
  assign s0_axi_awid = m_axi_awid[0*AXI_WID_W+:AXI_WID_W];
  assign s0_axi_awaddr = m_axi_awaddr[0*ADDR_W+:ADDR_W];
  assign s0_axi_awlen = m_axi_awlen[0*AXI_LEN_W+:AXI_LEN_W];
  assign s0_axi_awsize = m_axi_awsize[0*AXI_SIZE_W+:AXI_SIZE_W];
  assign s0_axi_awburst = m_axi_awburst[0*AXI_BURST_W+:AXI_BURST_W];
  assign s0_axi_awvalid = m_axi_awvalid[0];
  assign s0_axi_awready = m_axi_awready[0];
  assign s0_axi_wdata = m_axi_wdata[0*DATA_W+:DATA_W];
  assign s0_axi_wstrb = m_axi_wstrb[0*STRB_W+:STRB_W];
  assign s0_axi_wlast = m_axi_wlast[0];
  assign s0_axi_wvalid = m_axi_wvalid[0];
  assign s0_axi_wready = m_axi_wready[0];
  assign s0_axi_bid = m_axi_bid[0*AXI_WID_W+:AXI_WID_W];
  assign s0_axi_bresp = m_axi_bresp[0*AXI_RESP_W+:AXI_RESP_W];
  assign s0_axi_bvalid = m_axi_bvalid[0];
  assign s0_axi_bready = m_axi_bready[0];
  assign s0_axi_arid = m_axi_arid[0*AXI_RID_W+:AXI_RID_W];
  assign s0_axi_araddr = m_axi_araddr[0*ADDR_W+:ADDR_W];
  assign s0_axi_arlen = m_axi_arlen[0*AXI_LEN_W+:AXI_LEN_W];
  assign s0_axi_arsize = m_axi_arsize[0*AXI_SIZE_W+:AXI_SIZE_W];
  assign s0_axi_arburst = m_axi_arburst[0*AXI_BURST_W+:AXI_BURST_W];
  assign s0_axi_arvalid = m_axi_arvalid[0];
  assign s0_axi_arready = m_axi_arready[0];
  assign s0_axi_rid = m_axi_rid[0*AXI_RID_W+:AXI_RID_W];
  assign s0_axi_rresp = m_axi_rresp[0*AXI_RESP_W+:AXI_RESP_W];
  assign s0_axi_rlast = m_axi_rlast[0];
  assign s0_axi_rvalid = m_axi_rvalid[0];
  assign s0_axi_rready = m_axi_rready[0];
  assign s1_axi_awid = m_axi_awid[1*AXI_WID_W+:AXI_WID_W];
  assign s1_axi_awaddr = m_axi_awaddr[1*ADDR_W+:ADDR_W];
  assign s1_axi_awlen = m_axi_awlen[1*AXI_LEN_W+:AXI_LEN_W];
  assign s1_axi_awsize = m_axi_awsize[1*AXI_SIZE_W+:AXI_SIZE_W];
  assign s1_axi_awburst = m_axi_awburst[1*AXI_BURST_W+:AXI_BURST_W];
  assign s1_axi_awvalid = m_axi_awvalid[1];
  assign s1_axi_awready = m_axi_awready[1];
  assign s1_axi_wdata = m_axi_wdata[1*DATA_W+:DATA_W];
  assign s1_axi_wstrb = m_axi_wstrb[1*STRB_W+:STRB_W];
  assign s1_axi_wlast = m_axi_wlast[1];
  assign s1_axi_wvalid = m_axi_wvalid[1];
  assign s1_axi_wready = m_axi_wready[1];
  assign s1_axi_bid = m_axi_bid[1*AXI_WID_W+:AXI_WID_W];
  assign s1_axi_bresp = m_axi_bresp[1*AXI_RESP_W+:AXI_RESP_W];
  assign s1_axi_bvalid = m_axi_bvalid[1];
  assign s1_axi_bready = m_axi_bready[1];
  assign s1_axi_arid = m_axi_arid[1*AXI_RID_W+:AXI_RID_W];
  assign s1_axi_araddr = m_axi_araddr[1*ADDR_W+:ADDR_W];
  assign s1_axi_arlen = m_axi_arlen[1*AXI_LEN_W+:AXI_LEN_W];
  assign s1_axi_arsize = m_axi_arsize[1*AXI_SIZE_W+:AXI_SIZE_W];
  assign s1_axi_arburst = m_axi_arburst[1*AXI_BURST_W+:AXI_BURST_W];
  assign s1_axi_arvalid = m_axi_arvalid[1];
  assign s1_axi_arready = m_axi_arready[1];
  assign s1_axi_rid = m_axi_rid[1*AXI_RID_W+:AXI_RID_W];
  assign s1_axi_rresp = m_axi_rresp[1*AXI_RESP_W+:AXI_RESP_W];
  assign s1_axi_rlast = m_axi_rlast[1];
  assign s1_axi_rvalid = m_axi_rvalid[1];
  assign s1_axi_rready = m_axi_rready[1];

  // Design under test
  // A netlist has no parameters, and was built at these values.
`ifdef APL_GATES
  apl_llc u_llc (
`else
  apl_llc #(
      .NUM_SLICES(NUM_SLICES),
      .SETS(SETS),
      .STASH_EN(STASH_EN),
      .ECC_EN(ECC_EN),
      .QUOTA_EN(QUOTA_EN),
      .AMO_EN(AMO_EN)
  ) u_llc (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .req_valid_i(req_valid),
      .req_flit_i(req_flit),
      .req_crd_o(req_crd),
      .rspi_valid_i(rspi_valid),
      .rspi_flit_i(rspi_flit),
      .rspi_crd_o(rspi_crd),
      .dati_valid_i(dati_valid),
      .dati_flit_i(dati_flit),
      .dati_crd_o(dati_crd),
      .snp_valid_o(snp_valid),
      .snp_flit_o(snp_flit),
      .snp_crd_i(snp_crd),
      .rspo_valid_o(rspo_valid),
      .rspo_flit_o(rspo_flit),
      .rspo_crd_i(rspo_crd),
      .dato_valid_o(dato_valid),
      .dato_flit_o(dato_flit),
      .dato_crd_i(dato_crd),
      .link_up_o(link_up),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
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
      .irq_o(irq_o)
  );

  // Latency shims in front of the two memory models
  apl_tb_mem_shim #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .RID_W (AXI_RID_W),
      .WID_W (AXI_WID_W),
      .SLOT_W(SHIM_ID_W)
  ) u_shim0 (
      .clk(clk),
      .rst_n(rst_n),
      .rd_lat(s0_shim_rd_lat),
      .wr_lat(s0_shim_wr_lat),
      .mode(s0_shim_mode),
      .gap_level(s0_shim_gap_level),
      .seed(s0_shim_seed),
      .err_addr(s0_shim_err_addr),
      .err_rd_en(s0_shim_err_rd_en),
      .err_rd_beats(s0_shim_err_rd_beats),
      .err_wr_en(s0_shim_err_wr_en),
      .b_hold(s0_shim_b_hold),
      .s_awid(m_axi_awid[0*AXI_WID_W+:AXI_WID_W]),
      .s_awaddr(m_axi_awaddr[0*ADDR_W+:ADDR_W]),
      .s_awlen(m_axi_awlen[0*AXI_LEN_W+:AXI_LEN_W]),
      .s_awsize(m_axi_awsize[0*AXI_SIZE_W+:AXI_SIZE_W]),
      .s_awburst(m_axi_awburst[0*AXI_BURST_W+:AXI_BURST_W]),
      .s_awvalid(m_axi_awvalid[0]),
      .s_awready(m_axi_awready[0]),
      .s_wdata(m_axi_wdata[0*DATA_W+:DATA_W]),
      .s_wstrb(m_axi_wstrb[0*STRB_W+:STRB_W]),
      .s_wlast(m_axi_wlast[0]),
      .s_wvalid(m_axi_wvalid[0]),
      .s_wready(m_axi_wready[0]),
      .s_bid(m_axi_bid[0*AXI_WID_W+:AXI_WID_W]),
      .s_bresp(m_axi_bresp[0*AXI_RESP_W+:AXI_RESP_W]),
      .s_bvalid(m_axi_bvalid[0]),
      .s_bready(m_axi_bready[0]),
      .s_arid(m_axi_arid[0*AXI_RID_W+:AXI_RID_W]),
      .s_araddr(m_axi_araddr[0*ADDR_W+:ADDR_W]),
      .s_arlen(m_axi_arlen[0*AXI_LEN_W+:AXI_LEN_W]),
      .s_arsize(m_axi_arsize[0*AXI_SIZE_W+:AXI_SIZE_W]),
      .s_arburst(m_axi_arburst[0*AXI_BURST_W+:AXI_BURST_W]),
      .s_arvalid(m_axi_arvalid[0]),
      .s_arready(m_axi_arready[0]),
      .s_rid(m_axi_rid[0*AXI_RID_W+:AXI_RID_W]),
      .s_rdata(m_axi_rdata[0*DATA_W+:DATA_W]),
      .s_rresp(m_axi_rresp[0*AXI_RESP_W+:AXI_RESP_W]),
      .s_rlast(m_axi_rlast[0]),
      .s_rvalid(m_axi_rvalid[0]),
      .s_rready(m_axi_rready[0]),
      .m_awid(s0_ram_awid),
      .m_awaddr(s0_ram_awaddr),
      .m_awlen(s0_ram_awlen),
      .m_awsize(s0_ram_awsize),
      .m_awburst(s0_ram_awburst),
      .m_awvalid(s0_ram_awvalid),
      .m_awready(s0_ram_awready),
      .m_wdata(s0_ram_wdata),
      .m_wstrb(s0_ram_wstrb),
      .m_wlast(s0_ram_wlast),
      .m_wvalid(s0_ram_wvalid),
      .m_wready(s0_ram_wready),
      .m_bid(s0_ram_bid),
      .m_bresp(s0_ram_bresp),
      .m_bvalid(s0_ram_bvalid),
      .m_bready(s0_ram_bready),
      .m_arid(s0_ram_arid),
      .m_araddr(s0_ram_araddr),
      .m_arlen(s0_ram_arlen),
      .m_arsize(s0_ram_arsize),
      .m_arburst(s0_ram_arburst),
      .m_arvalid(s0_ram_arvalid),
      .m_arready(s0_ram_arready),
      .m_rid(s0_ram_rid),
      .m_rdata(s0_ram_rdata),
      .m_rresp(s0_ram_rresp),
      .m_rlast(s0_ram_rlast),
      .m_rvalid(s0_ram_rvalid),
      .m_rready(s0_ram_rready)
  );

  apl_tb_mem_shim #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .RID_W (AXI_RID_W),
      .WID_W (AXI_WID_W),
      .SLOT_W(SHIM_ID_W)
  ) u_shim1 (
      .clk(clk),
      .rst_n(rst_n),
      .rd_lat(s1_shim_rd_lat),
      .wr_lat(s1_shim_wr_lat),
      .mode(s1_shim_mode),
      .gap_level(s1_shim_gap_level),
      .seed(s1_shim_seed),
      .err_addr(s1_shim_err_addr),
      .err_rd_en(s1_shim_err_rd_en),
      .err_rd_beats(s1_shim_err_rd_beats),
      .err_wr_en(s1_shim_err_wr_en),
      .b_hold(s1_shim_b_hold),
      .s_awid(m_axi_awid[1*AXI_WID_W+:AXI_WID_W]),
      .s_awaddr(m_axi_awaddr[1*ADDR_W+:ADDR_W]),
      .s_awlen(m_axi_awlen[1*AXI_LEN_W+:AXI_LEN_W]),
      .s_awsize(m_axi_awsize[1*AXI_SIZE_W+:AXI_SIZE_W]),
      .s_awburst(m_axi_awburst[1*AXI_BURST_W+:AXI_BURST_W]),
      .s_awvalid(m_axi_awvalid[1]),
      .s_awready(m_axi_awready[1]),
      .s_wdata(m_axi_wdata[1*DATA_W+:DATA_W]),
      .s_wstrb(m_axi_wstrb[1*STRB_W+:STRB_W]),
      .s_wlast(m_axi_wlast[1]),
      .s_wvalid(m_axi_wvalid[1]),
      .s_wready(m_axi_wready[1]),
      .s_bid(m_axi_bid[1*AXI_WID_W+:AXI_WID_W]),
      .s_bresp(m_axi_bresp[1*AXI_RESP_W+:AXI_RESP_W]),
      .s_bvalid(m_axi_bvalid[1]),
      .s_bready(m_axi_bready[1]),
      .s_arid(m_axi_arid[1*AXI_RID_W+:AXI_RID_W]),
      .s_araddr(m_axi_araddr[1*ADDR_W+:ADDR_W]),
      .s_arlen(m_axi_arlen[1*AXI_LEN_W+:AXI_LEN_W]),
      .s_arsize(m_axi_arsize[1*AXI_SIZE_W+:AXI_SIZE_W]),
      .s_arburst(m_axi_arburst[1*AXI_BURST_W+:AXI_BURST_W]),
      .s_arvalid(m_axi_arvalid[1]),
      .s_arready(m_axi_arready[1]),
      .s_rid(m_axi_rid[1*AXI_RID_W+:AXI_RID_W]),
      .s_rdata(m_axi_rdata[1*DATA_W+:DATA_W]),
      .s_rresp(m_axi_rresp[1*AXI_RESP_W+:AXI_RESP_W]),
      .s_rlast(m_axi_rlast[1]),
      .s_rvalid(m_axi_rvalid[1]),
      .s_rready(m_axi_rready[1]),
      .m_awid(s1_ram_awid),
      .m_awaddr(s1_ram_awaddr),
      .m_awlen(s1_ram_awlen),
      .m_awsize(s1_ram_awsize),
      .m_awburst(s1_ram_awburst),
      .m_awvalid(s1_ram_awvalid),
      .m_awready(s1_ram_awready),
      .m_wdata(s1_ram_wdata),
      .m_wstrb(s1_ram_wstrb),
      .m_wlast(s1_ram_wlast),
      .m_wvalid(s1_ram_wvalid),
      .m_wready(s1_ram_wready),
      .m_bid(s1_ram_bid),
      .m_bresp(s1_ram_bresp),
      .m_bvalid(s1_ram_bvalid),
      .m_bready(s1_ram_bready),
      .m_arid(s1_ram_arid),
      .m_araddr(s1_ram_araddr),
      .m_arlen(s1_ram_arlen),
      .m_arsize(s1_ram_arsize),
      .m_arburst(s1_ram_arburst),
      .m_arvalid(s1_ram_arvalid),
      .m_arready(s1_ram_arready),
      .m_rid(s1_ram_rid),
      .m_rdata(s1_ram_rdata),
      .m_rresp(s1_ram_rresp),
      .m_rlast(s1_ram_rlast),
      .m_rvalid(s1_ram_rvalid),
      .m_rready(s1_ram_rready)
  );

  // Count DAT out flits and R beats at the slice ports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_meas_dato  <= {MEAS_W{1'b0}};
      s1_meas_dato  <= {MEAS_W{1'b0}};
      s0_meas_rbeat <= {MEAS_W{1'b0}};
      s1_meas_rbeat <= {MEAS_W{1'b0}};
      meas_cycles   <= {MEAS_W{1'b0}};
    end else begin
      meas_cycles   <= meas_cycles + 1'b1;
      s0_meas_dato  <= s0_meas_dato + {{(MEAS_W - 1) {1'b0}}, dato_valid[0]};
      s1_meas_dato  <= s1_meas_dato + {{(MEAS_W - 1) {1'b0}}, dato_valid[1]};
      s0_meas_rbeat <= s0_meas_rbeat + {{(MEAS_W - 1) {1'b0}}, m_axi_rvalid[0] & m_axi_rready[0]};
      s1_meas_rbeat <= s1_meas_rbeat + {{(MEAS_W - 1) {1'b0}}, m_axi_rvalid[1] & m_axi_rready[1]};
    end
  end

endmodule
