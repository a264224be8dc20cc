// Per-hart way-mask table

module apl_ingress_mask (
    clk,
    rst_n,
    ig_mask_wr_i,
    ig_mask_wr_hart_i,
    ig_mask_wr_data_i,
    ig_mask_rd_hart_i,
    ig_mask_rd_target_i,
    ig_mask_rd_hart_o,
    ig_mask_rd_target_o
);

  `include "apl_cfg.vh"

  input wire clk;
  input wire rst_n;

  input wire ig_mask_wr_i;
  input wire [HART_W-1:0] ig_mask_wr_hart_i;
  input wire [MASK_W-1:0] ig_mask_wr_data_i;

  input wire [HART_W-1:0] ig_mask_rd_hart_i;
  input wire [HART_W-1:0] ig_mask_rd_target_i;
  output wire [MASK_W-1:0] ig_mask_rd_hart_o;
  output wire [MASK_W-1:0] ig_mask_rd_target_o;

  localparam [MASK_W-1:0] MASK_ALL_WAYS = {MASK_W{1'b1}};

  reg [NUM_HARTS*MASK_W-1:0] ig_mask_table_q;
  wire ig_hart_hit_wr;
  wire ig_target_hit_wr;

  // Write one hart's mask
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_mask_table_q <= {NUM_HARTS{MASK_ALL_WAYS}};
    end else if (ig_mask_wr_i) begin
      ig_mask_table_q[ig_mask_wr_hart_i*MASK_W+:MASK_W] <= ig_mask_wr_data_i;
    end
  end

  // Read, passing this cycle's write through
  assign ig_hart_hit_wr = ig_mask_wr_i && (ig_mask_wr_hart_i == ig_mask_rd_hart_i);
  assign ig_target_hit_wr = ig_mask_wr_i && (ig_mask_wr_hart_i == ig_mask_rd_target_i);

  assign ig_mask_rd_hart_o = ig_hart_hit_wr ? ig_mask_wr_data_i :
      ig_mask_table_q[ig_mask_rd_hart_i*MASK_W+:MASK_W];
  assign ig_mask_rd_target_o = ig_target_hit_wr ? ig_mask_wr_data_i :
      ig_mask_table_q[ig_mask_rd_target_i*MASK_W+:MASK_W];

endmodule
