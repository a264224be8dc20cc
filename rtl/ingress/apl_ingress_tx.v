// Outbound channel with credit counter

module apl_ingress_tx #(
    parameter integer WIDTH = 1
) (
    clk,
    rst_n,
    ig_src_valid_i,
    ig_src_ready_o,
    ig_src_flit_i,
    ig_crd_i,
    ig_valid_o,
    ig_flit_o
);

  `include "apl_cfg.vh"

  input wire clk;
  input wire rst_n;

  input wire ig_src_valid_i;
  output wire ig_src_ready_o;
  input wire [WIDTH-1:0] ig_src_flit_i;

  input wire ig_crd_i;
  output wire ig_valid_o;
  output wire [WIDTH-1:0] ig_flit_o;

  localparam [CRD_W-1:0] CRD_ONE = 1;

  reg [CRD_W-1:0] ig_crd_cnt_q;
  reg ig_valid_q;
  reg [WIDTH-1:0] ig_flit_q;
  wire ig_send;

  // Send only with a credit in hand
  assign ig_src_ready_o = (ig_crd_cnt_q != {CRD_W{1'b0}});
  assign ig_send = ig_src_valid_i && ig_src_ready_o;

  // Count credits from the receiver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_crd_cnt_q <= {CRD_W{1'b0}};
      ig_valid_q   <= 1'b0;
    end else begin
      ig_valid_q <= ig_send;
      case ({
        ig_crd_i, ig_send
      })
        2'b10:   ig_crd_cnt_q <= ig_crd_cnt_q + CRD_ONE;
        2'b01:   ig_crd_cnt_q <= ig_crd_cnt_q - CRD_ONE;
        default: ig_crd_cnt_q <= ig_crd_cnt_q;
      endcase
    end
  end

  // Register the flit
  always @(posedge clk) begin
    if (ig_send) begin
      ig_flit_q <= ig_src_flit_i;
    end
  end

  assign ig_valid_o = ig_valid_q;
  assign ig_flit_o  = ig_flit_q;

endmodule
