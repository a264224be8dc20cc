// Read job queues and read slots

module apl_data_rdq #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS       = 2048,
    parameter integer AMO_EN     = 1
) (
    clk,
    rst_n,
    dt_trk_rd_valid_i,
    dt_trk_rdq_ready_o,
    trk_djob_i,
    dt_ev_rd_valid_i,
    dt_ev_rdq_ready_o,
    ev_djob_i,
    dt_out_ok_i,
    dt_hart_ok_i,
    dt_wbb_ok_i,
    dt_rd_done_ok_i,
    dt_amo_ok_i,
    dt_amo_look_trk_o,
    am_look_beat_i,
    dt_rd_issue_i,
    dt_rd_slot_i,
    dt_slot_ready_o,
    dt_slot_bank_o,
    dt_slot_first_o,
    dt_slot_nobank_o,
    dt_rd_hart_o,
    dt_rd_amo_o,
    dt_rd_last_o,
    dt_rd_bank_o,
    dt_rd_row_o,
    dt_rd_job_o,
    dt_rd_victim_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);
  localparam integer ROW_ADDR_W = SET_W + WAY_W + BEAT_W - BANK_W;
  localparam integer READ_SLOTS = 2;
  localparam integer RDQ_DEPTH = 4;
  localparam integer RDQ_COUNT_W = $clog2(RDQ_DEPTH + 1);

  // A tracker read that lost this many refills in a row to victim read-outs takes the next one
  localparam integer TRK_WAIT_LIMIT = 4;
  localparam integer TRK_WAIT_W = 3;
  localparam [TRK_WAIT_W-1:0] TRK_WAIT_MAX = TRK_WAIT_LIMIT[TRK_WAIT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire dt_trk_rd_valid_i;
  output wire dt_trk_rdq_ready_o;
  input wire [DJOB_W-1:0] trk_djob_i;
  input wire dt_ev_rd_valid_i;
  output wire dt_ev_rdq_ready_o;
  input wire [DJOB_W-1:0] ev_djob_i;
  input wire dt_out_ok_i;
  input wire dt_hart_ok_i;
  input wire dt_wbb_ok_i;
  input wire dt_rd_done_ok_i;
  input wire dt_amo_ok_i;
  output wire [TRK_W-1:0] dt_amo_look_trk_o;
  input wire am_look_beat_i;
  input wire dt_rd_issue_i;
  input wire dt_rd_slot_i;
  output wire [READ_SLOTS-1:0] dt_slot_ready_o;
  output wire [READ_SLOTS*BANK_W-1:0] dt_slot_bank_o;
  output wire dt_slot_first_o;
  output wire [READ_SLOTS-1:0] dt_slot_nobank_o;
  output wire dt_rd_hart_o;
  output wire dt_rd_amo_o;
  output wire dt_rd_last_o;
  output wire [BANK_W-1:0] dt_rd_bank_o;
  output wire [ROW_ADDR_W-1:0] dt_rd_row_o;
  output wire [DJOB_W-1:0] dt_rd_job_o;
  output wire dt_rd_victim_o;

  wire dt_trk_rdq_valid;
  wire [DJOB_W-1:0] dt_trk_rdq_job;
  wire dt_ev_rdq_valid;
  wire [DJOB_W-1:0] dt_ev_rdq_job;
  wire dt_trk_direct;
  wire dt_ev_direct;
  wire dt_trk_head_valid;
  wire [DJOB_W-1:0] dt_trk_head_job;
  wire dt_ev_head_valid;
  wire [DJOB_W-1:0] dt_ev_head_job;
  wire dt_trk_take;
  wire dt_ev_take;
  wire [1:0] dt_rdq_grant;
  wire dt_rdq_grant_index;
  wire dt_rdq_grant_valid;
  reg [TRK_WAIT_W-1:0] dt_trk_wait_q;
  wire dt_trk_due;
  wire [DJOB_W-1:0] dt_rdq_job;
  wire dt_slot_refill;
  wire dt_slot_target;
  reg [READ_SLOTS-1:0] dt_slot_valid_q;
  reg [READ_SLOTS-1:0] dt_slot_beat_q;
  reg [READ_SLOTS-1:0] dt_slot_victim_q;
  reg [DJOB_W-1:0] dt_slot_job_q[0:READ_SLOTS-1];
  reg dt_slot_old_q;
  reg dt_slot_old_d;
  reg dt_slot_first_q;
  reg [READ_SLOTS-1:0] dt_slot_victim_d;
  wire dt_slot_split_d;
  wire [READ_SLOTS-1:0] dt_slot_hart;
  wire [READ_SLOTS-1:0] dt_slot_amo;
  wire dt_trk_in_amo;
  wire dt_trk_rdq_beat;
  wire dt_rdq_beat;
  wire [READ_SLOTS*BANK_W-1:0] dt_slot_bank;
  wire [READ_SLOTS*ROW_ADDR_W-1:0] dt_slot_row;
  wire [READ_SLOTS-1:0] dt_slot_next_valid;

  wire [RDQ_COUNT_W-1:0] dt_trk_rdq_count;
  wire [RDQ_COUNT_W-1:0] dt_ev_rdq_count;

  genvar slot;

  // Offer a job to the slots as it arrives when its queue is empty, and queue it if not taken
  // An atomic always goes through the queue, which takes its beat from the operand store
  assign dt_trk_in_amo = (AMO_EN != 0) && (trk_djob_i[DJF_KIND_LSB+:DJK_W] == DJK_AMO);
  assign dt_amo_look_trk_o = trk_djob_i[DJF_TRK_LSB+:TRK_W];
  assign dt_trk_direct = dt_trk_rd_valid_i && (dt_trk_rdq_count == {RDQ_COUNT_W{1'b0}}) && !dt_trk_in_amo;
  assign dt_ev_direct = dt_ev_rd_valid_i && (dt_ev_rdq_count == {RDQ_COUNT_W{1'b0}});
  assign dt_trk_head_valid = dt_trk_rdq_valid || dt_trk_direct;
  assign dt_trk_head_job = dt_trk_rdq_valid ? dt_trk_rdq_job : trk_djob_i;
  assign dt_ev_head_valid = dt_ev_rdq_valid || dt_ev_direct;
  assign dt_ev_head_job = dt_ev_rdq_valid ? dt_ev_rdq_job : ev_djob_i;
  assign dt_trk_take = dt_slot_refill && dt_rdq_grant[0];
  assign dt_ev_take = dt_slot_refill && dt_rdq_grant[1];

  // Queue read jobs per port
  apl_fifo #(
      .WIDTH(DJOB_W + 1),
      .DEPTH(RDQ_DEPTH)
  ) u_trk_rdq (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (dt_trk_rd_valid_i && !(dt_trk_direct && dt_trk_take)),
      .in_ready_o (dt_trk_rdq_ready_o),
      .in_data_i  ({dt_trk_in_amo && am_look_beat_i, trk_djob_i}),
      .out_valid_o(dt_trk_rdq_valid),
      .out_ready_i(dt_trk_take),
      .out_data_o ({dt_trk_rdq_beat, dt_trk_rdq_job}),
      .count_o    (dt_trk_rdq_count)
  );

  apl_fifo #(
      .WIDTH(DJOB_W),
      .DEPTH(RDQ_DEPTH)
  ) u_ev_rdq (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (dt_ev_rd_valid_i && !(dt_ev_direct && dt_ev_take)),
      .in_ready_o (dt_ev_rdq_ready_o),
      .in_data_i  (ev_djob_i),
      .out_valid_o(dt_ev_rdq_valid),
      .out_ready_i(dt_ev_take),
      .out_data_o (dt_ev_rdq_job),
      .count_o    (dt_ev_rdq_count)
  );

  // Refill a free slot, victim read-outs first so that they end long before their fill can
  // come back, and bound the wait of a tracker read behind them
  assign dt_trk_due = (dt_trk_wait_q == TRK_WAIT_MAX);
  assign dt_rdq_grant_valid = dt_ev_head_valid || dt_trk_head_valid;
  assign dt_rdq_grant_index = dt_ev_head_valid && !(dt_trk_head_valid && dt_trk_due);
  assign dt_rdq_grant = {dt_rdq_grant_index, dt_trk_head_valid && !dt_rdq_grant_index};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_trk_wait_q <= {TRK_WAIT_W{1'b0}};
    end else if (dt_slot_refill) begin
      if (dt_rdq_grant_index && dt_trk_head_valid) begin
        dt_trk_wait_q <= dt_trk_wait_q + 1'b1;
      end else begin
        dt_trk_wait_q <= {TRK_WAIT_W{1'b0}};
      end
    end
  end

  assign dt_rdq_job = dt_rdq_grant_index ? dt_ev_head_job : dt_trk_head_job;

  // An atomic reads the one beat that holds its bytes
  assign dt_rdq_beat = !dt_rdq_grant_index && dt_trk_rdq_valid && dt_trk_rdq_beat;
  assign dt_slot_refill = dt_rdq_grant_valid && !(&dt_slot_valid_q);
  assign dt_slot_target = dt_slot_valid_q[0];

  generate
    for (slot = 0; slot < READ_SLOTS; slot = slot + 1) begin : g_slot

      // Place the next beat and decide whether it may issue
      apl_data_place #(
          .SETS(SETS)
      ) u_place (
          .dt_set_i (dt_slot_job_q[slot][DJF_LINE_LSB+SLICE_W+:SET_W]),
          .dt_way_i (dt_slot_job_q[slot][DJF_WAY_LSB+:WAY_W]),
          .dt_beat_i(dt_slot_beat_q[slot]),
          .dt_bank_o(dt_slot_bank[slot*BANK_W+:BANK_W]),
          .dt_row_o (dt_slot_row[slot*ROW_ADDR_W+:ROW_ADDR_W])
      );

      assign dt_slot_hart[slot] = (dt_slot_job_q[slot][DJF_KIND_LSB+:DJK_W] == DJK_RD_HART);
      assign dt_slot_amo[slot] = (AMO_EN != 0) && (dt_slot_job_q[slot][DJF_KIND_LSB+:DJK_W] == DJK_AMO);
      assign dt_slot_ready_o[slot] = dt_slot_valid_q[slot] &&
          ((dt_slot_hart[slot] || dt_slot_amo[slot]) ? dt_out_ok_i : dt_wbb_ok_i) &&
          (dt_slot_amo[slot] ? dt_amo_ok_i : ((!dt_slot_hart[slot] || dt_hart_ok_i) &&
          (!dt_slot_beat_q[slot] || dt_rd_done_ok_i)));
      assign dt_slot_nobank_o[slot] = dt_slot_amo[slot] && dt_slot_job_q[slot][DJF_ERR_LSB];
      assign dt_slot_next_valid[slot] = (dt_slot_refill && (dt_slot_target == slot)) ||
          (dt_slot_valid_q[slot] && !(dt_rd_issue_i && (dt_rd_slot_i == slot) &&
          (dt_slot_beat_q[slot] || dt_slot_amo[slot])));

      // Advance the slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_slot_valid_q[slot] <= 1'b0;
          dt_slot_beat_q[slot]  <= 1'b0;
        end else if (dt_slot_refill && (dt_slot_target == slot)) begin
          dt_slot_valid_q[slot] <= 1'b1;
          dt_slot_beat_q[slot]  <= dt_rdq_beat;
        end else if (dt_rd_issue_i && (dt_rd_slot_i == slot)) begin
          dt_slot_valid_q[slot] <= !dt_slot_beat_q[slot] && !dt_slot_amo[slot];
          dt_slot_beat_q[slot]  <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (dt_slot_refill && (dt_slot_target == slot)) begin
          dt_slot_job_q[slot] <= dt_rdq_job;
          dt_slot_victim_q[slot] <= dt_rdq_grant_index;
        end
      end
    end
  endgenerate

  // Keep the older job first
  always @* begin
    dt_slot_old_d = dt_slot_old_q;
    if (dt_slot_refill) begin
      dt_slot_old_d = dt_slot_next_valid[!dt_slot_target] ? !dt_slot_target : dt_slot_target;
    end else if (!dt_slot_next_valid[dt_slot_old_q]) begin
      dt_slot_old_d = !dt_slot_old_q;
    end
  end

  // Issue a victim read-out ahead of a tracker read, else the older job first. The choice is
  // registered because the scheduler's bank claims sit behind it.
  always @* begin
    dt_slot_victim_d = dt_slot_victim_q;
    if (dt_slot_refill) begin
      dt_slot_victim_d[dt_slot_target] = dt_rdq_grant_index;
    end
  end

  assign dt_slot_split_d = (&dt_slot_next_valid) && (dt_slot_victim_d[0] != dt_slot_victim_d[1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_slot_old_q   <= 1'b0;
      dt_slot_first_q <= 1'b0;
    end else begin
      dt_slot_old_q   <= dt_slot_old_d;
      dt_slot_first_q <= dt_slot_split_d ? dt_slot_victim_d[1] : dt_slot_old_d;
    end
  end

  assign dt_slot_bank_o = dt_slot_bank;
  assign dt_slot_first_o = dt_slot_first_q;

  // Hand the issued beat to the pipeline
  assign dt_rd_hart_o = dt_slot_hart[dt_rd_slot_i];
  assign dt_rd_amo_o = dt_slot_amo[dt_rd_slot_i];
  assign dt_rd_last_o = dt_slot_beat_q[dt_rd_slot_i];
  assign dt_rd_bank_o = dt_slot_bank[dt_rd_slot_i*BANK_W+:BANK_W];
  assign dt_rd_row_o = dt_slot_row[dt_rd_slot_i*ROW_ADDR_W+:ROW_ADDR_W];
  assign dt_rd_job_o = dt_slot_job_q[dt_rd_slot_i];
  assign dt_rd_victim_o = dt_slot_victim_q[dt_rd_slot_i];

endmodule
