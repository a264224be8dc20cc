// Shared proof environment

// Reset asserted in the first cycle only
module fv_reset (
    clk,
    rst_n,
    init_o
);

  input wire clk;
  input wire rst_n;
  output wire init_o;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @* begin
    assume (rst_n == !init_q);
  end

  assign init_o = init_q;

endmodule

// Sources that hold valid and payload until taken
module fv_hold #(
    parameter integer COUNT = 1,
    parameter integer WIDTH = 1
) (
    clk,
    rst_n,
    valid_i,
    ready_i,
    data_i
);

  input wire clk;
  input wire rst_n;
  input wire [COUNT-1:0] valid_i;
  input wire [COUNT-1:0] ready_i;
  input wire [COUNT*WIDTH-1:0] data_i;

  reg [COUNT-1:0] wait_q;
  reg [COUNT*WIDTH-1:0] data_q;

  always @(posedge clk) begin
    wait_q <= {COUNT{rst_n}} & valid_i & ~ready_i;
    data_q <= data_i;
  end

  // Assume each waiting source holds
  integer source;
  always @* begin
    for (source = 0; source < COUNT; source = source + 1) begin
      if (rst_n && wait_q[source]) begin
        assume (valid_i[source] && data_i[source*WIDTH+:WIDTH] == data_q[source*WIDTH+:WIDTH]);
      end
    end
  end

endmodule
