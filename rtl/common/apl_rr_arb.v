// Round-robin arbiter

module apl_rr_arb #(
    parameter integer NUM_REQ = 4,
    parameter integer INDEX_W = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [NUM_REQ-1:0] req_i,
    input  wire               accept_i,
    output wire [NUM_REQ-1:0] grant_o,
    output wire [INDEX_W-1:0] grant_index_o,
    output wire               grant_valid_o
);

  // Requesters above the last accepted one
  reg  [NUM_REQ-1:0] rr_mask_q;
  wire [NUM_REQ-1:0] rr_masked_req;
  wire               rr_masked_valid;
  wire [INDEX_W-1:0] rr_masked_index;
  wire               rr_any_valid;
  wire [INDEX_W-1:0] rr_any_index;
  wire [INDEX_W-1:0] rr_index;
  wire [NUM_REQ-1:0] rr_above;

  assign rr_masked_req = req_i & rr_mask_q;

  apl_prio_enc #(
      .WIDTH(NUM_REQ)
  ) u_masked_enc (
      .in_i   (rr_masked_req),
      .valid_o(rr_masked_valid),
      .index_o(rr_masked_index)
  );

  apl_prio_enc #(
      .WIDTH(NUM_REQ)
  ) u_any_enc (
      .in_i   (req_i),
      .valid_o(rr_any_valid),
      .index_o(rr_any_index)
  );

  // Take the first requester above the pointer, else wrap
  assign rr_index = rr_masked_valid ? rr_masked_index : rr_any_index;
  assign grant_valid_o = rr_any_valid;
  assign grant_index_o = rr_index;

  genvar req;
  generate
    for (req = 0; req < NUM_REQ; req = req + 1) begin : g_req
      localparam integer REQ_ID = req;

      assign grant_o[req] = rr_any_valid && (rr_index == REQ_ID[INDEX_W-1:0]);
      if (req == 0) begin : g_first
        assign rr_above[req] = 1'b0;
      end else begin : g_rest
        assign rr_above[req] = (rr_index < REQ_ID[INDEX_W-1:0]);
      end
    end
  endgenerate

  // Advance past the accepted requester
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask_q <= {NUM_REQ{1'b1}};
    end else if (accept_i && rr_any_valid) begin
      rr_mask_q <= rr_above;
    end
  end

endmodule
