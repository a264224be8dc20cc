// Hit, miss and occupancy counters of one slice

module apl_regs_cnt #(
    parameter integer SETS = 2048
) (
    clk,
    rst_n,
    rp_cnt_evt_i,
    rg_write_hit_i,
    rg_write_miss_i,
    rg_write_data_i,
    rg_hit_o,
    rg_miss_o,
    rg_occ_o
);

  `include "apl_cfg.vh"
  `include "apl_regs.vh"

  localparam integer CNT_W = 32;
  localparam integer OCC_W = $clog2(SETS * NUM_WAYS + 1);
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam integer DOWN_W = WAY_COUNT_W + 1;

  input wire clk;
  input wire rst_n;

  // Events of this slice, registered at the slice
  input wire [CNT_EVT_W-1:0] rp_cnt_evt_i;

  // Software writes, one bit per partition
  input wire [NUM_PARTS-1:0] rg_write_hit_i;
  input wire [NUM_PARTS-1:0] rg_write_miss_i;
  input wire [CNT_W-1:0] rg_write_data_i;

  output wire [NUM_PARTS*CNT_W-1:0] rg_hit_o;
  output wire [NUM_PARTS*CNT_W-1:0] rg_miss_o;
  output wire [NUM_PARTS*OCC_W-1:0] rg_occ_o;

  wire ct_read;
  wire ct_hit;
  wire [PART_W-1:0] ct_part;
  wire ct_fill;
  wire [PART_W-1:0] ct_fill_part;
  wire ct_drop;
  wire [PART_W-1:0] ct_drop_part;
  wire ct_move;
  wire [PART_W-1:0] ct_move_part;

  genvar part;

  // Unpack the events
  assign ct_read = rp_cnt_evt_i[CEF_READ_LSB];
  assign ct_hit = rp_cnt_evt_i[CEF_HIT_LSB];
  assign ct_part = rp_cnt_evt_i[CEF_PART_LSB+:PART_W];
  assign ct_fill = rp_cnt_evt_i[CEF_FILL_LSB];
  assign ct_fill_part = rp_cnt_evt_i[CEF_FILL_PART_LSB+:PART_W];
  assign ct_drop = rp_cnt_evt_i[CEF_DROP_LSB];
  assign ct_drop_part = rp_cnt_evt_i[CEF_DROP_PART_LSB+:PART_W];
  assign ct_move = rp_cnt_evt_i[CEF_MOVE_LSB];
  assign ct_move_part = rp_cnt_evt_i[CEF_MOVE_PART_LSB+:PART_W];

  generate
    for (part = 0; part < NUM_PARTS; part = part + 1) begin : g_part
      localparam [PART_W-1:0] PART_ID = part;

      reg [CNT_W-1:0] hit_q;
      reg [CNT_W-1:0] miss_q;
      reg [OCC_W-1:0] occ_q;
      wire read_here;
      wire up;
      wire [WAY_COUNT_W-1:0] lost;
      wire [DOWN_W-1:0] down;
      wire [OCC_W:0] occ_up;

      assign read_here = ct_read && (ct_part == PART_ID);
      assign up = ct_fill && (ct_fill_part == PART_ID);

      // Lines leaving the partition, every lost one included
      assign lost = rp_cnt_evt_i[CEF_LOST_LSB+part*WAY_COUNT_W+:WAY_COUNT_W];
      assign down = {{(DOWN_W - 1) {1'b0}}, ct_drop && (ct_drop_part == PART_ID)} +
          {{(DOWN_W - 1) {1'b0}}, ct_move && (ct_move_part == PART_ID)} + {1'b0, lost};
      assign occ_up = {1'b0, occ_q} + {{OCC_W{1'b0}}, up};

      // Count reads, a write replacing the value
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hit_q  <= {CNT_W{1'b0}};
          miss_q <= {CNT_W{1'b0}};
        end else begin
          if (rg_write_hit_i[part]) begin
            hit_q <= rg_write_data_i;
          end else if (read_here && ct_hit) begin
            hit_q <= hit_q + CNT_ONE;
          end
          if (rg_write_miss_i[part]) begin
            miss_q <= rg_write_data_i;
          end else if (read_here && !ct_hit) begin
            miss_q <= miss_q + CNT_ONE;
          end
        end
      end

      // Track resident lines, stopping at zero
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          occ_q <= {OCC_W{1'b0}};
        end else if (occ_up < {{(OCC_W + 1 - DOWN_W) {1'b0}}, down}) begin
          occ_q <= {OCC_W{1'b0}};
        end else begin
          occ_q <= occ_up[OCC_W-1:0] - {{(OCC_W - DOWN_W) {1'b0}}, down};
        end
      end

      assign rg_hit_o[part*CNT_W+:CNT_W]  = hit_q;
      assign rg_miss_o[part*CNT_W+:CNT_W] = miss_q;
      assign rg_occ_o[part*OCC_W+:OCC_W]  = occ_q;
    end
  endgenerate

endmodule
