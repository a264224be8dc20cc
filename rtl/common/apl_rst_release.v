// Reset synchronizer, second stage

module apl_rst_release (
    clk,
    rst_n_i,
    rst_meta_n_i,
    rst_n_o
);

  input wire clk;
  input wire rst_n_i;
  input wire rst_meta_n_i;
  output wire rst_n_o;

  reg rst_release_q;

  // Release one edge after the first stage
  // rst_n_i is the raw reset, so assertion reaches the unit at once. Its
  // release is not timed, because this register stays 0 until the first
  // stage has risen at a later edge.
  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rst_release_q <= 1'b0;
    end else begin
      rst_release_q <= rst_meta_n_i;
    end
  end

  assign rst_n_o = rst_release_q;

endmodule
