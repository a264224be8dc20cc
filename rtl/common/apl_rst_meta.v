// Reset synchronizer, first stage

module apl_rst_meta (
    clk,
    rst_n_i,
    rst_meta_n_o
);

  input wire clk;
  input wire rst_n_i;
  output wire rst_meta_n_o;

  reg rst_meta_q;

  // Sample the released reset
  // This register may go metastable when rst_n_i rises near a clock edge. It
  // feeds only the D inputs of the second stages, which get the rest of the
  // period to resolve it.
  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rst_meta_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
    end
  end

  assign rst_meta_n_o = rst_meta_q;

endmodule
