// Reset synchronizer

module apl_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_n_i,
    output wire rst_n_o
);

  // Assert at once, release after STAGES clock edges
  reg [STAGES-1:0] sync_chain_q;

  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sync_chain_q <= {STAGES{1'b0}};
    end else begin
      sync_chain_q <= {sync_chain_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_o = sync_chain_q[STAGES-1];

endmodule
