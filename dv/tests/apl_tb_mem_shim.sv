// AXI latency shim in front of the memory model

module apl_tb_mem_shim #(
    parameter int ADDR_W = 48,
    parameter int DATA_W = 256,
    parameter int RID_W  = 6,
    parameter int WID_W  = 4,
    parameter int SLOTS  = 64,
    parameter int SLOT_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Settings, held steady by the testbench
    input logic [15:0] rd_lat,
    input logic [15:0] wr_lat,
    input logic [7:0] mode,
    input logic [7:0] gap_level,
    input logic [31:0] seed,
    input logic [ADDR_W-1:0] err_addr,
    input logic err_rd_en,
    input logic [1:0] err_rd_beats,
    input logic err_wr_en,
    input logic b_hold,
    input logic rd_hold_last,

    // From the slice
    input logic [WID_W-1:0] s_awid,
    input logic [ADDR_W-1:0] s_awaddr,
    input logic [7:0] s_awlen,
    input logic [2:0] s_awsize,
    input logic [1:0] s_awburst,
    input logic s_awvalid,
    output logic s_awready,
    input logic [DATA_W-1:0] s_wdata,
    input logic [DATA_W/8-1:0] s_wstrb,
    input logic s_wlast,
    input logic s_wvalid,
    output logic s_wready,
    output logic [WID_W-1:0] s_bid,
    output logic [1:0] s_bresp,
    output logic s_bvalid,
    input logic s_bready,
    input logic [RID_W-1:0] s_arid,
    input logic [ADDR_W-1:0] s_araddr,
    input logic [7:0] s_arlen,
    input logic [2:0] s_arsize,
    input logic [1:0] s_arburst,
    input logic s_arvalid,
    output logic s_arready,
    output logic [RID_W-1:0] s_rid,
    output logic [DATA_W-1:0] s_rdata,
    output logic [1:0] s_rresp,
    output logic s_rlast,
    output logic s_rvalid,
    input logic s_rready,

    // To the memory model
    output logic [SLOT_W-1:0] m_awid,
    output logic [ADDR_W-1:0] m_awaddr,
    output logic [7:0] m_awlen,
    output logic [2:0] m_awsize,
    output logic [1:0] m_awburst,
    output logic m_awvalid,
    input logic m_awready,
    output logic [DATA_W-1:0] m_wdata,
    output logic [DATA_W/8-1:0] m_wstrb,
    output logic m_wlast,
    output logic m_wvalid,
    input logic m_wready,
    input logic [SLOT_W-1:0] m_bid,
    input logic [1:0] m_bresp,
    input logic m_bvalid,
    output logic m_bready,
    output logic [SLOT_W-1:0] m_arid,
    output logic [ADDR_W-1:0] m_araddr,
    output logic [7:0] m_arlen,
    output logic [2:0] m_arsize,
    output logic [1:0] m_arburst,
    output logic m_arvalid,
    input logic m_arready,
    input logic [SLOT_W-1:0] m_rid,
    input logic [DATA_W-1:0] m_rdata,
    input logic [1:0] m_rresp,
    input logic m_rlast,
    input logic m_rvalid,
    output logic m_rready
);

  // Mode bits
  localparam int MODE_READY_GAPS = 0;
  localparam int MODE_VALID_GAPS = 1;
  localparam int MODE_REORDER_R = 2;
  localparam int MODE_INTERLEAVE_R = 3;
  localparam int MODE_REORDER_B = 4;
  localparam int MODE_BURSTY = 5;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int LINE_OFFSET_W = 6;

  // Free-running cycle count and random source
  logic [31:0] cycle;
  logic [31:0] rand_state;
  logic [31:0] rand_next;
  logic [15:0] burst_left;
  logic burst_stall;

  always_comb begin
    rand_next = rand_state;
    rand_next = rand_next ^ (rand_next << 13);
    rand_next = rand_next ^ (rand_next >> 17);
    rand_next = rand_next ^ (rand_next << 5);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      rand_state <= 32'h1;
      burst_left <= '0;
      burst_stall <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      rand_state <= (cycle == 0) ? (seed | 32'h1) : rand_next;
      if (burst_left == 0) begin
        burst_left  <= 16'd4 + {10'd0, rand_next[21:16]};
        burst_stall <= mode[MODE_BURSTY] && (rand_next[7:0] < gap_level);
      end else begin
        burst_left <= burst_left - 1;
      end
    end
  end

  function automatic logic gap(input logic [7:0] bits, input logic enabled);
    gap = enabled && (mode[MODE_BURSTY] ? burst_stall : (bits < gap_level));
  endfunction

  logic ar_gap;
  logic aw_gap;
  logic w_gap;
  logic r_gap;
  logic b_gap;
  assign ar_gap = gap(rand_state[7:0], mode[MODE_READY_GAPS]);
  assign aw_gap = gap(rand_state[15:8], mode[MODE_READY_GAPS]);
  assign w_gap  = gap(rand_state[23:16], mode[MODE_READY_GAPS]);
  assign r_gap  = gap(rand_state[31:24], mode[MODE_VALID_GAPS]);
  assign b_gap  = gap(rand_state[11:4], mode[MODE_VALID_GAPS]);

  // ---------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------
  logic rd_busy[SLOTS];
  logic [RID_W-1:0] rd_id[SLOTS];
  logic [ADDR_W-1:0] rd_addr[SLOTS];
  logic [31:0] rd_due[SLOTS];
  logic [31:0] rd_order[SLOTS];
  logic [1:0] rd_have[SLOTS];
  logic [DATA_W-1:0] rd_data0[SLOTS];
  logic [DATA_W-1:0] rd_data1[SLOTS];
  logic [1:0] rd_resp0[SLOTS];
  logic [1:0] rd_resp1[SLOTS];
  logic rd_sent0[SLOTS];
  logic rd_issued[SLOTS];
  logic [31:0] rd_count;

  // Pick a free slot for a new read
  logic rd_free_found;
  logic [SLOT_W-1:0] rd_free_slot;
  always_comb begin
    rd_free_found = 1'b0;
    rd_free_slot  = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (!rd_busy[k]) begin
        rd_free_found = 1'b1;
        rd_free_slot  = SLOT_W'(k);
      end
    end
  end

  assign s_arready = rst_n && rd_free_found && !ar_gap;

  // Oldest read not yet sent to memory
  logic rd_issue_found;
  logic [SLOT_W-1:0] rd_issue_slot;
  always_comb begin
    rd_issue_found = 1'b0;
    rd_issue_slot  = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (rd_busy[k] && !rd_issued[k] &&
          (!rd_issue_found || rd_order[k] < rd_order[rd_issue_slot])) begin
        rd_issue_found = 1'b1;
        rd_issue_slot  = SLOT_W'(k);
      end
    end
  end

  assign m_arvalid = rst_n && rd_issue_found;
  assign m_arid = rd_issue_slot;
  assign m_araddr = rd_addr[rd_issue_slot];
  assign m_arlen = 8'd1;
  assign m_arsize = 3'd5;
  assign m_arburst = 2'b01;
  assign m_rready = rst_n;

  // Choose the read whose beat goes out next
  logic [SLOT_W-1:0] r_cur;
  logic r_cur_valid;
  logic r_taken;
  logic r_out_valid;
  logic [SLOT_W-1:0] r_out_slot;
  logic r_out_beat;
  logic cur_valid_now;
  logic [SLOT_W-1:0] cur_now;
  logic r_pick_found;
  logic [SLOT_W-1:0] r_pick;
  logic [31:0] r_pick_key;
  logic [31:0] r_key;
  logic r_eligible;

  // Without interleaving, the line whose first beat just left goes on
  always_comb begin
    if (r_taken && r_out_beat) begin
      cur_valid_now = 1'b0;
      cur_now = r_out_slot;
    end else if (r_taken) begin
      cur_valid_now = 1'b1;
      cur_now = r_out_slot;
    end else begin
      cur_valid_now = r_cur_valid;
      cur_now = r_cur;
    end
  end

  // The slice has one read per ARID, so ID order needs no check here
  always_comb begin
    r_pick_found = 1'b0;
    r_pick = '0;
    r_pick_key = '0;
    for (int k = 0; k < SLOTS; k++) begin
      r_eligible = rd_busy[k] && rd_have[k] == 2'd2 && $signed(cycle - rd_due[k]) >= 0;
      if (!mode[MODE_INTERLEAVE_R] && cur_valid_now && SLOT_W'(k) != cur_now) begin
        r_eligible = 1'b0;
      end
      if (r_taken && r_out_beat && SLOT_W'(k) == r_out_slot) begin
        r_eligible = 1'b0;
      end
      if (rd_hold_last && (rd_sent0[k] || (r_taken && SLOT_W'(k) == r_out_slot)) &&
          rd_addr[k][ADDR_W-1:LINE_OFFSET_W] == err_addr[ADDR_W-1:LINE_OFFSET_W]) begin
        r_eligible = 1'b0;
      end
      r_key = mode[MODE_REORDER_R] ? (rd_order[k] * 32'h9E37_79B9) ^ rand_state : rd_order[k];
      if (r_eligible && (!r_pick_found || r_key < r_pick_key)) begin
        r_pick_found = 1'b1;
        r_pick = SLOT_W'(k);
        r_pick_key = r_key;
      end
    end
  end

  // R output register: a beat stays on the bus until it is taken
  assign s_rvalid = r_out_valid;
  assign s_rid = rd_id[r_out_slot];
  assign s_rdata = r_out_beat ? rd_data1[r_out_slot] : rd_data0[r_out_slot];
  assign s_rresp = r_out_beat ? rd_resp1[r_out_slot] : rd_resp0[r_out_slot];
  assign s_rlast = r_out_beat;

  assign r_taken = r_out_valid && s_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < SLOTS; k++) begin
        rd_busy[k]   <= 1'b0;
        rd_have[k]   <= '0;
        rd_issued[k] <= 1'b0;
        rd_sent0[k]  <= 1'b0;
      end
      rd_count <= '0;
      r_out_valid <= 1'b0;
      r_out_slot <= '0;
      r_out_beat <= 1'b0;
      r_cur_valid <= 1'b0;
      r_cur <= '0;
    end else begin
      // Accept a read from the slice
      if (s_arvalid && s_arready) begin
        rd_busy[rd_free_slot] <= 1'b1;
        rd_id[rd_free_slot] <= s_arid;
        rd_addr[rd_free_slot] <= s_araddr;
        rd_due[rd_free_slot] <= cycle + {16'd0, rd_lat} - 32'd1;
        rd_order[rd_free_slot] <= rd_count;
        rd_have[rd_free_slot] <= '0;
        rd_issued[rd_free_slot] <= 1'b0;
        rd_sent0[rd_free_slot] <= 1'b0;
        rd_count <= rd_count + 1;
      end
      if (m_arvalid && m_arready) begin
        rd_issued[rd_issue_slot] <= 1'b1;
      end

      // Collect data from memory
      if (m_rvalid) begin
        if (rd_have[m_rid] == 2'd0) begin
          rd_data0[m_rid] <= m_rdata;
          rd_resp0[m_rid] <= (err_rd_en && err_rd_beats[0] && rd_addr[m_rid][ADDR_W-1:LINE_OFFSET_W] ==
                              err_addr[ADDR_W-1:LINE_OFFSET_W]) ? RESP_SLVERR : m_rresp;
        end else begin
          rd_data1[m_rid] <= m_rdata;
          rd_resp1[m_rid] <= (err_rd_en && err_rd_beats[1] && rd_addr[m_rid][ADDR_W-1:LINE_OFFSET_W] ==
                              err_addr[ADDR_W-1:LINE_OFFSET_W]) ? RESP_SLVERR : m_rresp;
        end
        rd_have[m_rid] <= rd_have[m_rid] + 2'd1;
      end

      // Send beats to the slice
      if (r_taken) begin
        r_out_valid <= 1'b0;
        if (r_out_beat) begin
          rd_busy[r_out_slot] <= 1'b0;
          r_cur_valid <= 1'b0;
        end else begin
          rd_sent0[r_out_slot] <= 1'b1;
          r_cur_valid <= 1'b1;
          r_cur <= r_out_slot;
        end
      end
      if ((!r_out_valid || r_taken) && r_pick_found && !r_gap) begin
        r_out_valid <= 1'b1;
        r_out_slot  <= r_pick;
        r_out_beat  <= (r_taken && !r_out_beat && r_pick == r_out_slot) ? 1'b1 : rd_sent0[r_pick];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------
  // More slots than the slice has pending-write records, so the shim never hides an extra write
  localparam int WSLOTS = 40;
  localparam int WSLOT_W = 6;
  logic wr_busy[WSLOTS];
  logic [WID_W-1:0] wr_id[WSLOTS];
  logic [ADDR_W-1:0] wr_addr[WSLOTS];
  logic [31:0] wr_seq[WSLOTS];
  logic wr_aw_sent[WSLOTS];
  logic wr_mem_done[WSLOTS];
  logic [1:0] wr_resp[WSLOTS];
  logic [31:0] wr_aw_cycle[WSLOTS];
  logic [31:0] aw_count;
  logic [31:0] wlast_count;
  logic [31:0] wlast_cycle[1<<WSLOT_W];

  // W beats wait here in slice order
  localparam int WQ_DEPTH = 64;
  logic [DATA_W-1:0] wq_data[WQ_DEPTH];
  logic [DATA_W/8-1:0] wq_strb[WQ_DEPTH];
  logic wq_last[WQ_DEPTH];
  logic [6:0] wq_head;
  logic [6:0] wq_tail;
  logic wq_full;
  assign wq_full = (wq_tail - wq_head) >= 7'(WQ_DEPTH - 2);

  logic wr_free_found;
  logic [WSLOT_W-1:0] wr_free_slot;
  always_comb begin
    wr_free_found = 1'b0;
    wr_free_slot  = '0;
    for (int k = WSLOTS - 1; k >= 0; k--) begin
      if (!wr_busy[k]) begin
        wr_free_found = 1'b1;
        wr_free_slot  = WSLOT_W'(k);
      end
    end
  end

  assign s_awready = rst_n && wr_free_found && !aw_gap;
  assign s_wready  = rst_n && !wq_full && !w_gap;

  // Oldest write whose address is not yet sent to memory
  logic aw_issue_found;
  logic [WSLOT_W-1:0] aw_issue_slot;
  always_comb begin
    aw_issue_found = 1'b0;
    aw_issue_slot  = '0;
    for (int k = 0; k < WSLOTS; k++) begin
      if (wr_busy[k] && !wr_aw_sent[k] &&
          (!aw_issue_found || wr_seq[k] < wr_seq[aw_issue_slot])) begin
        aw_issue_found = 1'b1;
        aw_issue_slot  = WSLOT_W'(k);
      end
    end
  end

  assign m_awvalid = rst_n && aw_issue_found;
  assign m_awid = SLOT_W'(aw_issue_slot);
  assign m_awaddr = wr_addr[aw_issue_slot];
  assign m_awlen = 8'd1;
  assign m_awsize = 3'd5;
  assign m_awburst = 2'b01;
  assign m_wvalid = rst_n && (wq_head != wq_tail);
  assign m_wdata = wq_data[wq_head[5:0]];
  assign m_wstrb = wq_strb[wq_head[5:0]];
  assign m_wlast = wq_last[wq_head[5:0]];
  assign m_bready = rst_n;

  // Write response: due a set time after the last W beat and after AW
  logic b_pick_found;
  logic [WSLOT_W-1:0] b_pick;
  logic [31:0] b_pick_key;
  logic [31:0] b_key;
  logic b_eligible;
  logic [31:0] b_due;
  always_comb begin
    b_pick_found = 1'b0;
    b_pick = '0;
    b_pick_key = '0;
    for (int k = 0; k < WSLOTS; k++) begin
      b_due = wlast_cycle[wr_seq[k][WSLOT_W-1:0]] + {16'd0, wr_lat} - 32'd1;
      b_eligible = wr_busy[k] && wr_mem_done[k] && wlast_count > wr_seq[k] &&
          $signed(cycle - b_due) >= 0 && $signed(cycle - wr_aw_cycle[k]) > 0;
      for (int j = 0; j < WSLOTS; j++) begin
        if (wr_busy[j] && j != k && wr_id[j] == wr_id[k] && wr_seq[j] < wr_seq[k]) begin
          b_eligible = 1'b0;
        end
      end
      b_key = mode[MODE_REORDER_B] ? (wr_seq[k] * 32'h9E37_79B9) ^ rand_state : wr_seq[k];
      if (b_eligible && (!b_pick_found || b_key < b_pick_key)) begin
        b_pick_found = 1'b1;
        b_pick = WSLOT_W'(k);
        b_pick_key = b_key;
      end
    end
  end

  logic b_out_valid;
  logic [WSLOT_W-1:0] b_out_slot;
  assign s_bvalid = b_out_valid;
  assign s_bid = wr_id[b_out_slot];
  assign s_bresp = wr_resp[b_out_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < WSLOTS; k++) begin
        wr_busy[k] <= 1'b0;
        wr_aw_sent[k] <= 1'b0;
        wr_mem_done[k] <= 1'b0;
      end
      aw_count <= '0;
      wlast_count <= '0;
      wq_head <= '0;
      wq_tail <= '0;
      b_out_valid <= 1'b0;
      b_out_slot <= '0;
    end else begin
      if (s_awvalid && s_awready) begin
        wr_busy[wr_free_slot] <= 1'b1;
        wr_id[wr_free_slot] <= s_awid;
        wr_addr[wr_free_slot] <= s_awaddr;
        wr_seq[wr_free_slot] <= aw_count;
        wr_aw_sent[wr_free_slot] <= 1'b0;
        wr_mem_done[wr_free_slot] <= 1'b0;
        wr_aw_cycle[wr_free_slot] <= cycle;
        wr_resp[wr_free_slot] <= (err_wr_en && s_awaddr[ADDR_W-1:LINE_OFFSET_W] ==
                                  err_addr[ADDR_W-1:LINE_OFFSET_W]) ? RESP_SLVERR : RESP_OKAY;
        aw_count <= aw_count + 1;
      end
      if (s_wvalid && s_wready) begin
        wq_data[wq_tail[5:0]] <= s_wdata;
        wq_strb[wq_tail[5:0]] <= s_wstrb;
        wq_last[wq_tail[5:0]] <= s_wlast;
        wq_tail <= wq_tail + 1;
        if (s_wlast) begin
          wlast_cycle[wlast_count[WSLOT_W-1:0]] <= cycle;
          wlast_count <= wlast_count + 1;
        end
      end
      if (m_awvalid && m_awready) begin
        wr_aw_sent[aw_issue_slot] <= 1'b1;
      end
      if (m_wvalid && m_wready) begin
        wq_head <= wq_head + 1;
      end
      if (m_bvalid) begin
        wr_mem_done[m_bid[WSLOT_W-1:0]] <= 1'b1;
        if (m_bresp != RESP_OKAY) begin
          wr_resp[m_bid[WSLOT_W-1:0]] <= m_bresp;
        end
      end

      if (b_out_valid && s_bready) begin
        b_out_valid <= 1'b0;
        wr_busy[b_out_slot] <= 1'b0;
      end
      if ((!b_out_valid || s_bready) && b_pick_found && !b_gap && !b_hold &&
          !(b_out_valid && s_bready && b_pick == b_out_slot)) begin
        b_out_valid <= 1'b1;
        b_out_slot  <= b_pick;
      end
    end
  end

endmodule
