// Reset from unknown state, gate level

// Clock, reset and the check window, shared by both benches
`define APL_RESET_X_BENCH(design) \
  localparam integer RESET_CYCLES = 16; \
  localparam integer CHECK_CYCLES = 1200; \
  reg clk = 1'b0; \
  reg rst_n = 1'b0; \
  integer cycle; \
  integer unknown_cycles = 0; \
  integer unknown_outputs = 0; \
  integer control_count = 0; \
  always #1 clk = ~clk; \
  initial begin \
    $display("reset_x: %s netlist, every register unknown, reset held %0d cycles", design, RESET_CYCLES); \
    repeat (RESET_CYCLES) @(posedge clk); \
    @(negedge clk); \
    rst_n = 1'b1; \
    $display("reset_x: reset released at %0t", $time); \
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin \
      @(negedge clk); \
      check_outputs(cycle); \
      if (cycle % 200 == 0) $display("reset_x: cycle %0d after reset, %0d unknown so far", cycle, unknown_outputs); \
    end \
    if (unknown_outputs == 0) \
      $display("reset_x: PASS %s, %0d control ports known in all %0d cycles after reset", design, control_count, CHECK_CYCLES); \
    else \
      $error("reset_x: FAIL %s, %0d unknown control ports over %0d cycles", design, unknown_outputs, unknown_cycles); \
    $finish; \
  end

// Report one control output that is not 0 or 1
`define APL_RESET_X_CHECK(name) \
  if (at_cycle == 1) control_count = control_count + 1; \
  if ($isunknown(name)) begin \
    if (unknown_outputs < 20) $display("reset_x: cycle %0d after reset: %s = %b", at_cycle, `"name`", name); \
    unknown_outputs = unknown_outputs + 1; \
    any_unknown = 1'b1; \
  end

// Mesh credits, valids and link state, which both designs have
`define APL_RESET_X_MESH_CHECKS \
  `APL_RESET_X_CHECK(req_crd_o) \
  `APL_RESET_X_CHECK(rspi_crd_o) \
  `APL_RESET_X_CHECK(dati_crd_o) \
  `APL_RESET_X_CHECK(snp_valid_o) \
  `APL_RESET_X_CHECK(rspo_valid_o) \
  `APL_RESET_X_CHECK(dato_valid_o) \
  `APL_RESET_X_CHECK(link_up_o)

// Memory port valids and readies, which both designs have
`define APL_RESET_X_AXI_CHECKS \
  `APL_RESET_X_CHECK(m_axi_awvalid) \
  `APL_RESET_X_CHECK(m_axi_wvalid) \
  `APL_RESET_X_CHECK(m_axi_bready) \
  `APL_RESET_X_CHECK(m_axi_arvalid) \
  `APL_RESET_X_CHECK(m_axi_rready)

// One slice, as laid out
module apl_reset_x_slice_tb;

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_regs.vh"

  localparam integer SETS = 256;
  localparam integer SET_W = $clog2(SETS);

  `APL_RESET_X_BENCH("apl_slice")

  // First reset stage, which the top level holds outside the slice
  reg rst_meta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
    end
  end

  // Control outputs
  wire req_crd_o;
  wire rspi_crd_o;
  wire dati_crd_o;
  wire snp_valid_o;
  wire rspo_valid_o;
  wire dato_valid_o;
  wire link_up_o;
  wire flush_busy_o;
  wire flush_done_o;
  wire err_valid_o;
  wire [CNT_EVT_W-1:0] cnt_evt_o;
  wire [NUM_FENCE-1:0] fence_valid_o;
  wire [NUM_POISON-1:0] poison_valid_o;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;

  // Data outputs, not checked
  wire [SNP_FLIT_W-1:0] snp_flit_o;
  wire [RSPO_FLIT_W-1:0] rspo_flit_o;
  wire [DATO_FLIT_W-1:0] dato_flit_o;
  wire [ERR_REC_W-1:0] err_o;
  wire [NUM_FENCE*SET_W-1:0] fence_set_o;
  wire [NUM_FENCE*WAY_W-1:0] fence_way_o;
  wire [NUM_POISON*LINE_W-1:0] poison_line_o;
  wire [AXI_WID_W-1:0] m_axi_awid;
  wire [ADDR_W-1:0] m_axi_awaddr;
  wire [AXI_LEN_W-1:0] m_axi_awlen;
  wire [AXI_SIZE_W-1:0] m_axi_awsize;
  wire [AXI_BURST_W-1:0] m_axi_awburst;
  wire [DATA_W-1:0] m_axi_wdata;
  wire [STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire [AXI_RID_W-1:0] m_axi_arid;
  wire [ADDR_W-1:0] m_axi_araddr;
  wire [AXI_LEN_W-1:0] m_axi_arlen;
  wire [AXI_SIZE_W-1:0] m_axi_arsize;
  wire [AXI_BURST_W-1:0] m_axi_arburst;

  // Idle inputs, with every partition at the full quota
  apl_slice u_slice (
      .clk(clk),
      .rst_async_n(rst_n),
      .rst_meta_n(rst_meta_q),
      .req_valid_i(1'b0),
      .req_flit_i({REQ_FLIT_W{1'b0}}),
      .req_crd_o(req_crd_o),
      .rspi_valid_i(1'b0),
      .rspi_flit_i({RSPI_FLIT_W{1'b0}}),
      .rspi_crd_o(rspi_crd_o),
      .dati_valid_i(1'b0),
      .dati_flit_i({DATI_FLIT_W{1'b0}}),
      .dati_crd_o(dati_crd_o),
      .snp_valid_o(snp_valid_o),
      .snp_flit_o(snp_flit_o),
      .snp_crd_i(1'b0),
      .rspo_valid_o(rspo_valid_o),
      .rspo_flit_o(rspo_flit_o),
      .rspo_crd_i(1'b0),
      .dato_valid_o(dato_valid_o),
      .dato_flit_o(dato_flit_o),
      .dato_crd_i(1'b0),
      .link_up_o(link_up_o),
      .cfg_hart_part_i({NUM_HARTS * PART_W{1'b0}}),
      .cfg_quota_i({NUM_PARTS{NUM_TRK[TRK_W-1:0]}}),
      .flush_start_i(1'b0),
      .flush_flush_i(1'b0),
      .flush_by_part_i(1'b0),
      .flush_part_i({PART_W{1'b0}}),
      .flush_ways_i({NUM_WAYS{1'b0}}),
      .flush_busy_o(flush_busy_o),
      .flush_done_o(flush_done_o),
      .err_valid_o(err_valid_o),
      .err_o(err_o),
      .cnt_evt_o(cnt_evt_o),
      .inj_dir_i(1'b0),
      .inj_data_i(1'b0),
      .inj_req_i({INJ_REQ_W{1'b0}}),
      .fence_clear_i(1'b0),
      .fence_clear_index_i({FENCE_IDX_W{1'b0}}),
      .fence_valid_o(fence_valid_o),
      .fence_set_o(fence_set_o),
      .fence_way_o(fence_way_o),
      .poison_clear_i(1'b0),
      .poison_clear_index_i({POISON_IDX_W{1'b0}}),
      .poison_valid_o(poison_valid_o),
      .poison_line_o(poison_line_o),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b0),
      .m_axi_bid({AXI_WID_W{1'b0}}),
      .m_axi_bresp({AXI_RESP_W{1'b0}}),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rid({AXI_RID_W{1'b0}}),
      .m_axi_rdata({DATA_W{1'b0}}),
      .m_axi_rresp({AXI_RESP_W{1'b0}}),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready)
  );

  task check_outputs(input integer at_cycle);
    reg any_unknown;
    begin
      any_unknown = 1'b0;
      `APL_RESET_X_MESH_CHECKS
      `APL_RESET_X_CHECK(flush_busy_o)
      `APL_RESET_X_CHECK(flush_done_o)
      `APL_RESET_X_CHECK(err_valid_o)
      `APL_RESET_X_CHECK(cnt_evt_o[CEF_READ_LSB])
      `APL_RESET_X_CHECK(cnt_evt_o[CEF_FILL_LSB])
      `APL_RESET_X_CHECK(cnt_evt_o[CEF_DROP_LSB])
      `APL_RESET_X_CHECK(cnt_evt_o[CEF_LOST_LSB])
      `APL_RESET_X_CHECK(cnt_evt_o[CEF_MOVE_LSB])
      `APL_RESET_X_CHECK(fence_valid_o)
      `APL_RESET_X_CHECK(poison_valid_o)
      `APL_RESET_X_AXI_CHECKS
      if (any_unknown) unknown_cycles = unknown_cycles + 1;
    end
  endtask

endmodule

// Two slices and the register block, at the size of the top-level tests
module apl_reset_x_llc_tb;

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"

  localparam integer NUM_SLICES = 2;

  `APL_RESET_X_BENCH("apl_llc")

  // Control outputs
  wire [NUM_SLICES-1:0] req_crd_o;
  wire [NUM_SLICES-1:0] rspi_crd_o;
  wire [NUM_SLICES-1:0] dati_crd_o;
  wire [NUM_SLICES-1:0] snp_valid_o;
  wire [NUM_SLICES-1:0] rspo_valid_o;
  wire [NUM_SLICES-1:0] dato_valid_o;
  wire [NUM_SLICES-1:0] link_up_o;
  wire [NUM_SLICES-1:0] m_axi_awvalid;
  wire [NUM_SLICES-1:0] m_axi_wvalid;
  wire [NUM_SLICES-1:0] m_axi_bready;
  wire [NUM_SLICES-1:0] m_axi_arvalid;
  wire [NUM_SLICES-1:0] m_axi_rready;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq_o;

  // Data outputs, not checked
  wire [NUM_SLICES*SNP_FLIT_W-1:0] snp_flit_o;
  wire [NUM_SLICES*RSPO_FLIT_W-1:0] rspo_flit_o;
  wire [NUM_SLICES*DATO_FLIT_W-1:0] dato_flit_o;
  wire [NUM_SLICES*AXI_WID_W-1:0] m_axi_awid;
  wire [NUM_SLICES*ADDR_W-1:0] m_axi_awaddr;
  wire [NUM_SLICES*AXI_LEN_W-1:0] m_axi_awlen;
  wire [NUM_SLICES*AXI_SIZE_W-1:0] m_axi_awsize;
  wire [NUM_SLICES*AXI_BURST_W-1:0] m_axi_awburst;
  wire [NUM_SLICES*DATA_W-1:0] m_axi_wdata;
  wire [NUM_SLICES*STRB_W-1:0] m_axi_wstrb;
  wire [NUM_SLICES-1:0] m_axi_wlast;
  wire [NUM_SLICES*AXI_RID_W-1:0] m_axi_arid;
  wire [NUM_SLICES*ADDR_W-1:0] m_axi_araddr;
  wire [NUM_SLICES*AXI_LEN_W-1:0] m_axi_arlen;
  wire [NUM_SLICES*AXI_SIZE_W-1:0] m_axi_arsize;
  wire [NUM_SLICES*AXI_BURST_W-1:0] m_axi_arburst;
  wire [APB_DATA_W-1:0] s_apb_prdata;

  // Idle inputs
  apl_llc u_llc (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid_i({NUM_SLICES{1'b0}}),
      .req_flit_i({NUM_SLICES * REQ_FLIT_W{1'b0}}),
      .req_crd_o(req_crd_o),
      .rspi_valid_i({NUM_SLICES{1'b0}}),
      .rspi_flit_i({NUM_SLICES * RSPI_FLIT_W{1'b0}}),
      .rspi_crd_o(rspi_crd_o),
      .dati_valid_i({NUM_SLICES{1'b0}}),
      .dati_flit_i({NUM_SLICES * DATI_FLIT_W{1'b0}}),
      .dati_crd_o(dati_crd_o),
      .snp_valid_o(snp_valid_o),
      .snp_flit_o(snp_flit_o),
      .snp_crd_i({NUM_SLICES{1'b0}}),
      .rspo_valid_o(rspo_valid_o),
      .rspo_flit_o(rspo_flit_o),
      .rspo_crd_i({NUM_SLICES{1'b0}}),
      .dato_valid_o(dato_valid_o),
      .dato_flit_o(dato_flit_o),
      .dato_crd_i({NUM_SLICES{1'b0}}),
      .link_up_o(link_up_o),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready({NUM_SLICES{1'b0}}),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready({NUM_SLICES{1'b0}}),
      .m_axi_bid({NUM_SLICES * AXI_WID_W{1'b0}}),
      .m_axi_bresp({NUM_SLICES * AXI_RESP_W{1'b0}}),
      .m_axi_bvalid({NUM_SLICES{1'b0}}),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready({NUM_SLICES{1'b0}}),
      .m_axi_rid({NUM_SLICES * AXI_RID_W{1'b0}}),
      .m_axi_rdata({NUM_SLICES * DATA_W{1'b0}}),
      .m_axi_rresp({NUM_SLICES * AXI_RESP_W{1'b0}}),
      .m_axi_rlast({NUM_SLICES{1'b0}}),
      .m_axi_rvalid({NUM_SLICES{1'b0}}),
      .m_axi_rready(m_axi_rready),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr({APB_ADDR_W{1'b0}}),
      .s_apb_pwdata({APB_DATA_W{1'b0}}),
      .s_apb_pstrb({APB_DATA_W / 8{1'b0}}),
      .s_apb_pprot(3'b000),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq_o(irq_o)
  );

  task check_outputs(input integer at_cycle);
    reg any_unknown;
    begin
      any_unknown = 1'b0;
      `APL_RESET_X_MESH_CHECKS
      `APL_RESET_X_AXI_CHECKS
      `APL_RESET_X_CHECK(s_apb_pready)
      `APL_RESET_X_CHECK(s_apb_pslverr)
      `APL_RESET_X_CHECK(irq_o)
      if (any_unknown) unknown_cycles = unknown_cycles + 1;
    end
  endtask

endmodule
