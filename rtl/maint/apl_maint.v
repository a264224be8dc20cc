// Maintenance walks

module apl_maint #(
    parameter integer NUM_SLICES = 8,
    parameter integer SETS       = 2048
) (
    clk,
    rst_n,
    mt_op_valid_o,
    tp_mt_op_ready_i,
    mt_op_o,
    tp_init_ack_i,
    mt_init_done_o
);

  `include "apl_cfg.vh"
  `include "apl_state.vh"
  `include "apl_msg.vh"
  `include "apl_job.vh"

  localparam integer SLICE_W = $clog2(NUM_SLICES);
  localparam integer SET_W = $clog2(SETS);
  localparam integer COUNT_W = SET_W + 1;
  localparam [COUNT_W-1:0] SET_COUNT = SETS[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // Operations into the tag pipeline
  output wire mt_op_valid_o;
  input wire tp_mt_op_ready_i;
  output reg [OP_W-1:0] mt_op_o;

  // Directory initialization
  input wire tp_init_ack_i;
  output wire mt_init_done_o;

  reg [COUNT_W-1:0] mt_init_sent_q;
  reg [COUNT_W-1:0] mt_init_acked_q;
  reg mt_init_done_q;

  // Send one initialization per set
  assign mt_op_valid_o = (mt_init_sent_q != SET_COUNT);

  always @* begin
    mt_op_o = {OP_W{1'b0}};
    mt_op_o[OPF_KIND_LSB+:OPK_W] = OPK_INIT;
    mt_op_o[OPF_LINE_LSB+SLICE_W+:SET_W] = mt_init_sent_q[SET_W-1:0];
  end

  // Count the rows written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_init_sent_q  <= {COUNT_W{1'b0}};
      mt_init_acked_q <= {COUNT_W{1'b0}};
      mt_init_done_q  <= 1'b0;
    end else begin
      if (mt_op_valid_o && tp_mt_op_ready_i) begin
        mt_init_sent_q <= mt_init_sent_q + 1'b1;
      end
      if (tp_init_ack_i && (mt_init_acked_q != SET_COUNT)) begin
        mt_init_acked_q <= mt_init_acked_q + 1'b1;
      end
      if (mt_init_acked_q == SET_COUNT) begin
        mt_init_done_q <= 1'b1;
      end
    end
  end

  assign mt_init_done_o = mt_init_done_q;

endmodule
