// Synchronous valid/ready FIFO

module apl_fifo #(
    parameter integer WIDTH         = 8,
    parameter integer DEPTH         = 2,
    parameter integer COUNT_W       = $clog2(DEPTH + 1),
    // Set to 1 where the writer may change an entry while it waits for in_ready_o. Only the
    // bound checker reads it, because the queue stores an entry as it is taken.
    /* verilator lint_off UNUSEDPARAM */
    parameter integer IN_MAY_CHANGE = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid_i,
    output wire               in_ready_o,
    input  wire [  WIDTH-1:0] in_data_i,
    output wire               out_valid_o,
    input  wire               out_ready_i,
    output wire [  WIDTH-1:0] out_data_o,
    output wire [COUNT_W-1:0] count_o
);

  // Storage over this many bits goes into a RAM wrapper
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_ENTRY[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  reg  [COUNT_W-1:0] fifo_count_q;
  wire               fifo_push;
  wire               fifo_pop;

  assign in_ready_o = (fifo_count_q != FULL_COUNT);
  assign fifo_push = in_valid_i && in_ready_o;
  assign fifo_pop = out_valid_o && out_ready_i;
  assign count_o = fifo_count_q;

  // Count entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= {COUNT_W{1'b0}};
    end else if (fifo_push && !fifo_pop) begin
      fifo_count_q <= fifo_count_q + 1'b1;
    end else if (fifo_pop && !fifo_push) begin
      fifo_count_q <= fifo_count_q - 1'b1;
    end
  end

  genvar entry;

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flop

      reg [WIDTH-1:0] fifo_store_q  [0:DEPTH-1];
      reg [PTR_W-1:0] fifo_wr_ptr_q;
      reg [PTR_W-1:0] fifo_rd_ptr_q;

      assign out_valid_o = (fifo_count_q != {COUNT_W{1'b0}});

      // Read the head, padding the mux so that no pointer value reads past the end
      if (DEPTH == (1 << PTR_W)) begin : g_full
        assign out_data_o = fifo_store_q[fifo_rd_ptr_q];
      end else begin : g_padded
        wire [(1<<PTR_W)*WIDTH-1:0] fifo_flat;

        for (entry = 0; entry < (1 << PTR_W); entry = entry + 1) begin : g_entry
          if (entry < DEPTH) begin : g_used
            assign fifo_flat[entry*WIDTH+:WIDTH] = fifo_store_q[entry];
          end else begin : g_pad
            assign fifo_flat[entry*WIDTH+:WIDTH] = {WIDTH{1'b0}};
          end
        end

        assign out_data_o = fifo_flat[fifo_rd_ptr_q*WIDTH+:WIDTH];
      end

      // Advance pointers
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_wr_ptr_q <= {PTR_W{1'b0}};
          fifo_rd_ptr_q <= {PTR_W{1'b0}};
        end else begin
          if (fifo_push) begin
            fifo_wr_ptr_q <= (fifo_wr_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : fifo_wr_ptr_q + 1'b1;
          end
          if (fifo_pop) begin
            fifo_rd_ptr_q <= (fifo_rd_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
          end
        end
      end

      // Write payload
      always @(posedge clk) begin
        if (fifo_push) begin
          fifo_store_q[fifo_wr_ptr_q] <= in_data_i;
        end
      end

    end else begin : g_ram

      // Entries sit in the RAM, then in a two-entry output stage read one cycle ahead
      localparam [1:0] STAGE_FULL = 2'd2;

      reg  [  PTR_W-1:0] fifo_wr_ptr_q;
      reg  [  PTR_W-1:0] fifo_rd_ptr_q;
      reg  [COUNT_W-1:0] fifo_ram_count_q;
      reg                fifo_inflight_q;
      reg  [        1:0] fifo_stage_count_q;
      reg                fifo_stage_head_q;
      reg  [  WIDTH-1:0] fifo_stage_data_q  [0:1];
      wire [  WIDTH-1:0] fifo_ram_rdata;
      wire               fifo_ram_read;
      wire               fifo_bypass;
      wire               fifo_to_ram;
      wire               fifo_stage_push;
      wire [  WIDTH-1:0] fifo_stage_in;
      wire               fifo_stage_tail;
      wire [        1:0] fifo_stage_claim;

      assign fifo_stage_claim = fifo_stage_count_q + {1'b0, fifo_inflight_q};
      assign fifo_bypass = fifo_push && (fifo_ram_count_q == {COUNT_W{1'b0}}) &&
          !fifo_inflight_q && (fifo_stage_count_q != STAGE_FULL);
      assign fifo_to_ram = fifo_push && !fifo_bypass;
      assign fifo_ram_read = (fifo_ram_count_q != {COUNT_W{1'b0}}) &&
          ((fifo_stage_claim < STAGE_FULL) || (fifo_pop && fifo_stage_claim == STAGE_FULL));
      assign fifo_stage_push = fifo_inflight_q || fifo_bypass;
      assign fifo_stage_in = fifo_inflight_q ? fifo_ram_rdata : in_data_i;
      assign fifo_stage_tail = fifo_stage_head_q ^ (fifo_stage_count_q == 2'd1);

      assign out_valid_o = (fifo_stage_count_q != 2'd0);
      assign out_data_o = fifo_stage_data_q[fifo_stage_head_q];

      apl_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk    (clk),
          .re_i   (fifo_ram_read),
          .raddr_i(fifo_rd_ptr_q),
          .rdata_o(fifo_ram_rdata),
          .we_i   (fifo_to_ram),
          .waddr_i(fifo_wr_ptr_q),
          .wdata_i(in_data_i)
      );

      // Track RAM and output stage occupancy
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_wr_ptr_q <= {PTR_W{1'b0}};
          fifo_rd_ptr_q <= {PTR_W{1'b0}};
          fifo_ram_count_q <= {COUNT_W{1'b0}};
          fifo_inflight_q <= 1'b0;
          fifo_stage_count_q <= 2'd0;
          fifo_stage_head_q <= 1'b0;
        end else begin
          if (fifo_to_ram) begin
            fifo_wr_ptr_q <= (fifo_wr_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : fifo_wr_ptr_q + 1'b1;
          end
          if (fifo_ram_read) begin
            fifo_rd_ptr_q <= (fifo_rd_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
          end
          fifo_ram_count_q <= fifo_ram_count_q + {{(COUNT_W - 1) {1'b0}}, fifo_to_ram} -
              {{(COUNT_W - 1) {1'b0}}, fifo_ram_read};
          fifo_inflight_q <= fifo_ram_read;
          fifo_stage_count_q <= fifo_stage_count_q + {1'b0, fifo_stage_push} - {1'b0, fifo_pop};
          if (fifo_pop) begin
            fifo_stage_head_q <= !fifo_stage_head_q;
          end
        end
      end

      // Write the output stage
      always @(posedge clk) begin
        if (fifo_stage_push) begin
          fifo_stage_data_q[fifo_stage_tail] <= fifo_stage_in;
        end
      end

    end
  endgenerate

endmodule
