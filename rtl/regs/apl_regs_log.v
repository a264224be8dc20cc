// Error log of one slice

module apl_regs_log (
    clk,
    rst_n,
    rp_err_valid_i,
    rp_err_i,
    rg_clear_i,
    rg_valid_o,
    rg_rec_o,
    rg_count_o
);

  `include "apl_cfg.vh"
  `include "apl_regs.vh"

  localparam integer COUNT_W = 16;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // Report of this cycle
  input wire rp_err_valid_i;
  input wire [ERR_REC_W-1:0] rp_err_i;

  // Software clear
  input wire rg_clear_i;

  // First error and the count of later ones
  output wire rg_valid_o;
  output wire [ERR_REC_W-1:0] rg_rec_o;
  output wire [COUNT_W-1:0] rg_count_o;

  reg rg_valid_q;
  reg [ERR_REC_W-1:0] rg_rec_q;
  reg [COUNT_W-1:0] rg_count_q;

  wire rg_empty;
  wire [ERR_EXTRA_W-1:0] rg_extra;
  wire [COUNT_W:0] rg_base;
  wire [COUNT_W:0] rg_sum;

  // A clear empties the log before this cycle's report is taken
  assign rg_empty = !rg_valid_q || rg_clear_i;
  assign rg_extra = rp_err_i[ERF_EXTRA_LSB+:ERR_EXTRA_W];

  // Add every report that is not kept, saturating
  assign rg_base = rg_clear_i ? {(COUNT_W + 1) {1'b0}} : {1'b0, rg_count_q};
  assign rg_sum = rg_base + {{(COUNT_W + 1 - ERR_EXTRA_W) {1'b0}}, rg_extra} +
      {{COUNT_W{1'b0}}, !rg_empty};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_valid_q <= 1'b0;
      rg_rec_q   <= {ERR_REC_W{1'b0}};
      rg_count_q <= {COUNT_W{1'b0}};
    end else if (rp_err_valid_i) begin
      rg_valid_q <= 1'b1;
      if (rg_empty) begin
        rg_rec_q <= rp_err_i;
      end
      rg_count_q <= rg_sum[COUNT_W] ? COUNT_MAX : rg_sum[COUNT_W-1:0];
    end else if (rg_clear_i) begin
      rg_valid_q <= 1'b0;
      rg_rec_q   <= {ERR_REC_W{1'b0}};
      rg_count_q <= {COUNT_W{1'b0}};
    end
  end

  assign rg_valid_o = rg_valid_q;
  assign rg_rec_o   = rg_rec_q;
  assign rg_count_o = rg_count_q;

endmodule
