// Writeback buffer data path

module apl_mem_wdp (
    clk,
    rst_n,
    mem_wr_i,
    mem_wr_wbb_i,
    mem_wr_beat_i,
    mem_wr_data_i,
    mem_written_i,
    mem_poison_i,
    mem_worder_push_i,
    mem_worder_wbb_i,
    mem_fjob_valid_i,
    mem_fjob_ready_o,
    mem_fjob_wbb_i,
    mem_fjob_trk_i,
    mem_fjob_err_i,
    mem_wdone_o,
    mem_wdone_wbb_o,
    mem_unpin_o,
    mem_unpin_wbb_o,
    mem_fbeat_valid_o,
    mem_fbeat_ready_i,
    mem_fbeat_o,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer WRITTEN_W = NUM_WBB * BEATS_PER_LINE;
  localparam integer RAM_DEPTH = NUM_WBB * BEATS_PER_LINE;
  localparam integer RAM_ADDR_W = WBB_W + BEAT_W;

  // A queue of four covers the read latency at one beat per cycle
  localparam integer BEAT_Q_DEPTH = 4;
  localparam integer BEAT_Q_COUNT_W = $clog2(BEAT_Q_DEPTH + 1);
  localparam [BEAT_Q_COUNT_W-1:0] BEAT_Q_FULL = BEAT_Q_DEPTH[BEAT_Q_COUNT_W-1:0];
  localparam [BEAT_Q_COUNT_W-1:0] BEAT_Q_ONE = 1;
  localparam integer FJOB_DEPTH = NUM_WBB;
  localparam integer FJOB_W = 1 + TRK_W + WBB_W;
  localparam integer WORDER_COUNT_W = $clog2(NUM_WBB + 1);
  localparam integer FJOB_COUNT_W = $clog2(FJOB_DEPTH + 1);

  // Write beat queue fields
  localparam integer WQF_WBB_LSB = 0;
  localparam integer WQF_LAST_LSB = WQF_WBB_LSB + WBB_W;
  localparam integer WQF_DATA_LSB = WQF_LAST_LSB + 1;
  localparam integer WQ_W = WQF_DATA_LSB + DATA_W;

  input wire clk;
  input wire rst_n;

  // Data writes from the data array
  input wire mem_wr_i;
  input wire [WBB_W-1:0] mem_wr_wbb_i;
  input wire mem_wr_beat_i;
  input wire [DATA_W-1:0] mem_wr_data_i;
  input wire [WRITTEN_W-1:0] mem_written_i;
  input wire [NUM_WBB-1:0] mem_poison_i;

  // Write order and forwarding jobs
  input wire mem_worder_push_i;
  input wire [WBB_W-1:0] mem_worder_wbb_i;
  input wire mem_fjob_valid_i;
  output wire mem_fjob_ready_o;
  input wire [WBB_W-1:0] mem_fjob_wbb_i;
  input wire [TRK_W-1:0] mem_fjob_trk_i;
  input wire mem_fjob_err_i;

  // Entry events
  output wire mem_wdone_o;
  output wire [WBB_W-1:0] mem_wdone_wbb_o;
  output wire mem_unpin_o;
  output wire [WBB_W-1:0] mem_unpin_wbb_o;

  // Forwarded beats
  output wire mem_fbeat_valid_o;
  input wire mem_fbeat_ready_i;
  output wire [FILL_W-1:0] mem_fbeat_o;

  // AXI write data
  output wire [DATA_W-1:0] m_axi_wdata;
  output wire [STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;

  reg mem_w_beat_q;
  reg mem_f_beat_q;
  reg [BEAT_Q_COUNT_W-1:0] mem_w_used_q;
  reg [BEAT_Q_COUNT_W-1:0] mem_f_used_q;
  reg mem_rd1_valid_q;
  reg mem_rd1_to_w_q;
  reg [WBB_W-1:0] mem_rd1_wbb_q;
  reg [TRK_W-1:0] mem_rd1_trk_q;
  reg mem_rd1_beat_q;
  reg mem_rd1_err_q;
  reg mem_f_err_q;
  reg [WBB_W-1:0] mem_f_wbb_q;

  wire mem_worder_valid;
  wire [WBB_W-1:0] mem_worder_wbb;
  wire mem_fjob_valid;
  wire [FJOB_W-1:0] mem_fjob;
  wire [WBB_W-1:0] mem_f_wbb;
  wire [TRK_W-1:0] mem_f_trk;
  wire mem_f_table_err;
  wire mem_f_err;
  wire mem_w_req;
  wire mem_f_req;
  wire [1:0] mem_rd_grant;
  wire mem_w_rd;
  wire mem_f_rd;
  wire mem_ram_re;
  wire [RAM_ADDR_W-1:0] mem_ram_raddr;
  wire [DATA_W-1:0] mem_ram_rdata;
  wire mem_wq_valid;
  wire [WQ_W-1:0] mem_wq_out;
  wire mem_w_pop;
  wire mem_fq_valid;
  wire mem_f_pop;
  wire [FILL_W-1:0] mem_fq_in;

  // Status outputs of the queues that credits already cover
  wire mem_worder_in_ready;
  wire [WORDER_COUNT_W-1:0] mem_worder_count;
  wire [FJOB_COUNT_W-1:0] mem_fjob_count;
  wire mem_wq_in_ready;
  wire [BEAT_Q_COUNT_W-1:0] mem_wq_count;
  wire mem_fq_in_ready;
  wire [BEAT_Q_COUNT_W-1:0] mem_fq_count;
  wire mem_rd_grant_valid;
  wire mem_rd_grant_index;

  // Data RAM, two beats per entry
  apl_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk    (clk),
      .re_i   (mem_ram_re),
      .raddr_i(mem_ram_raddr),
      .rdata_o(mem_ram_rdata),
      .we_i   (mem_wr_i),
      .waddr_i({mem_wr_wbb_i, mem_wr_beat_i}),
      .wdata_i(mem_wr_data_i)
  );

  // Entries in write address order, one per issued write
  apl_fifo #(
      .WIDTH(WBB_W),
      .DEPTH(NUM_WBB)
  ) u_worder (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (mem_worder_push_i),
      .in_ready_o (mem_worder_in_ready),
      .in_data_i  (mem_worder_wbb_i),
      .out_valid_o(mem_worder_valid),
      .out_ready_i(mem_w_rd && mem_w_beat_q),
      .out_data_o (mem_worder_wbb),
      .count_o    (mem_worder_count)
  );

  // Forwarding jobs, each holding its entry pinned
  apl_fifo #(
      .WIDTH(FJOB_W),
      .DEPTH(FJOB_DEPTH)
  ) u_fjob (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (mem_fjob_valid_i),
      .in_ready_o (mem_fjob_ready_o),
      .in_data_i  ({mem_fjob_err_i, mem_fjob_trk_i, mem_fjob_wbb_i}),
      .out_valid_o(mem_fjob_valid),
      .out_ready_i(mem_f_rd && mem_f_beat_q),
      .out_data_o (mem_fjob),
      .count_o    (mem_fjob_count)
  );

  assign mem_f_wbb = mem_fjob[0+:WBB_W];
  assign mem_f_trk = mem_fjob[WBB_W+:TRK_W];
  assign mem_f_table_err = mem_fjob[WBB_W+TRK_W];

  // Take the error flag of a forward once, at its beat 0 read, and give beat 1 the same flag
  // The entry is whole by then, so only a removal from the poisoned-line table can change its
  // mark, and that must not split the flags of one line.
  assign mem_f_err = mem_f_beat_q ? mem_f_err_q : (mem_f_table_err || mem_poison_i[mem_f_wbb]);

  // Read a write beat once it is in, and forward only whole lines
  assign mem_w_req = mem_worder_valid &&
      mem_written_i[{mem_worder_wbb, mem_w_beat_q}] && (mem_w_used_q != BEAT_Q_FULL);
  assign mem_f_req = mem_fjob_valid &&
      (&mem_written_i[mem_f_wbb*BEATS_PER_LINE+:BEATS_PER_LINE]) && (mem_f_used_q != BEAT_Q_FULL);

  apl_rr_arb #(
      .NUM_REQ(2)
  ) u_rd_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        ({mem_f_req, mem_w_req}),
      .accept_i     (mem_ram_re),
      .grant_o      (mem_rd_grant),
      .grant_index_o(mem_rd_grant_index),
      .grant_valid_o(mem_rd_grant_valid)
  );

  assign mem_w_rd = mem_rd_grant[0];
  assign mem_f_rd = mem_rd_grant[1];
  assign mem_ram_re = mem_w_rd || mem_f_rd;
  assign mem_ram_raddr = mem_w_rd ? {mem_worder_wbb, mem_w_beat_q} : {mem_f_wbb, mem_f_beat_q};

  // Step beats and count queue places taken by reads in flight
  assign mem_w_pop = mem_wq_valid && m_axi_wready;
  assign mem_f_pop = mem_fq_valid && mem_fbeat_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_w_beat_q <= 1'b0;
      mem_f_beat_q <= 1'b0;
      mem_w_used_q <= {BEAT_Q_COUNT_W{1'b0}};
      mem_f_used_q <= {BEAT_Q_COUNT_W{1'b0}};
    end else begin
      if (mem_w_rd) begin
        mem_w_beat_q <= !mem_w_beat_q;
      end
      if (mem_f_rd) begin
        mem_f_beat_q <= !mem_f_beat_q;
      end
      case ({
        mem_w_rd, mem_w_pop
      })
        2'b10:   mem_w_used_q <= mem_w_used_q + BEAT_Q_ONE;
        2'b01:   mem_w_used_q <= mem_w_used_q - BEAT_Q_ONE;
        default: mem_w_used_q <= mem_w_used_q;
      endcase
      case ({
        mem_f_rd, mem_f_pop
      })
        2'b10:   mem_f_used_q <= mem_f_used_q + BEAT_Q_ONE;
        2'b01:   mem_f_used_q <= mem_f_used_q - BEAT_Q_ONE;
        default: mem_f_used_q <= mem_f_used_q;
      endcase
    end
  end

  // Tag the read in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd1_valid_q <= 1'b0;
      mem_rd1_to_w_q  <= 1'b0;
      mem_rd1_wbb_q   <= {WBB_W{1'b0}};
      mem_rd1_trk_q   <= {TRK_W{1'b0}};
      mem_rd1_beat_q  <= 1'b0;
      mem_rd1_err_q   <= 1'b0;
      mem_f_err_q     <= 1'b0;
      mem_f_wbb_q     <= {WBB_W{1'b0}};
    end else begin
      mem_rd1_valid_q <= mem_ram_re;
      if (mem_ram_re) begin
        mem_rd1_to_w_q <= mem_w_rd;
        mem_rd1_wbb_q  <= mem_w_rd ? mem_worder_wbb : mem_f_wbb;
        mem_rd1_trk_q  <= mem_f_trk;
        mem_rd1_beat_q <= mem_w_rd ? mem_w_beat_q : mem_f_beat_q;
        mem_rd1_err_q  <= mem_f_err;
      end
      if (mem_f_rd && !mem_f_beat_q) begin
        mem_f_err_q <= mem_f_err;
        mem_f_wbb_q <= mem_f_wbb;
      end
    end
  end

  // Write beats to AXI
  apl_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(BEAT_Q_DEPTH)
  ) u_wq (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (mem_rd1_valid_q && mem_rd1_to_w_q),
      .in_ready_o (mem_wq_in_ready),
      .in_data_i  ({mem_ram_rdata, mem_rd1_beat_q, mem_rd1_wbb_q}),
      .out_valid_o(mem_wq_valid),
      .out_ready_i(m_axi_wready),
      .out_data_o (mem_wq_out),
      .count_o    (mem_wq_count)
  );

  assign m_axi_wvalid = mem_wq_valid;
  assign m_axi_wdata = mem_wq_out[WQF_DATA_LSB+:DATA_W];
  assign m_axi_wlast = mem_wq_out[WQF_LAST_LSB];
  assign m_axi_wstrb = {STRB_W{1'b1}};

  // The entry is claimable again once its last beat is accepted
  assign mem_wdone_o = mem_w_pop && mem_wq_out[WQF_LAST_LSB];
  assign mem_wdone_wbb_o = mem_wq_out[WQF_WBB_LSB+:WBB_W];

  // The pin holds until beat 1 has been read out
  // The entry is taken from the copy made at beat 0, because the job queue head is too late
  // for the buffer's next offer. The head does not move between the two reads.
  assign mem_unpin_o = mem_f_rd && mem_f_beat_q;
  assign mem_unpin_wbb_o = mem_f_wbb_q;

  // Forwarded beats to the fill stream
  assign mem_fq_in[FLF_TRK_LSB+:TRK_W] = mem_rd1_trk_q;
  assign mem_fq_in[FLF_BEAT_LSB+:BEAT_W] = mem_rd1_beat_q;
  assign mem_fq_in[FLF_ERR_LSB] = mem_rd1_err_q;
  assign mem_fq_in[FLF_DATA_LSB+:DATA_W] = mem_ram_rdata;

  apl_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(BEAT_Q_DEPTH)
  ) u_fq (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (mem_rd1_valid_q && !mem_rd1_to_w_q),
      .in_ready_o (mem_fq_in_ready),
      .in_data_i  (mem_fq_in),
      .out_valid_o(mem_fq_valid),
      .out_ready_i(mem_fbeat_ready_i),
      .out_data_o (mem_fbeat_o),
      .count_o    (mem_fq_count)
  );

  assign mem_fbeat_valid_o = mem_fq_valid;

endmodule
