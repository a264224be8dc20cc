// Inbound credit return

module apl_ingress_crd #(
    parameter integer DEPTH = 16
) (
    clk,
    rst_n,
    ig_link_en_i,
    ig_pop_i,
    ig_crd_o
);

  `include "apl_cfg.vh"

  input wire clk;
  input wire rst_n;

  input wire ig_link_en_i;
  input wire ig_pop_i;
  output wire ig_crd_o;

  localparam [CRD_W-1:0] CRD_DEPTH = DEPTH[CRD_W-1:0];
  localparam [CRD_W-1:0] CRD_ONE = 1;

  reg [CRD_W-1:0] ig_owed_q;
  reg ig_crd_q;
  wire ig_send;

  // The buffer's whole depth is owed after reset and goes out once the link is enabled. A pop
  // is returned in the next cycle when nothing else is owed.
  assign ig_send = ig_link_en_i && (ig_pop_i || (ig_owed_q != {CRD_W{1'b0}}));

  // Count credits owed to the sender
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_owed_q <= CRD_DEPTH;
      ig_crd_q  <= 1'b0;
    end else begin
      ig_crd_q <= ig_send;
      case ({
        ig_pop_i, ig_send
      })
        2'b10:   ig_owed_q <= ig_owed_q + CRD_ONE;
        2'b01:   ig_owed_q <= ig_owed_q - CRD_ONE;
        default: ig_owed_q <= ig_owed_q;
      endcase
    end
  end

  assign ig_crd_o = ig_crd_q;

endmodule
