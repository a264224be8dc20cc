// Two-level round-robin issue of tracker requests

module apl_trk_issue #(
    parameter integer NUM_REQ = 48,
    parameter integer GROUP_SIZE = 8,
    parameter integer WIDTH = 8,
    parameter integer INDEX_W = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1
) (
    clk,
    rst_n,
    trk_req_i,
    trk_data_i,
    trk_load_o,
    trk_sent_o,
    trk_valid_o,
    trk_ready_i,
    trk_data_o,
    trk_index_o
);

  localparam integer NUM_GROUPS = (NUM_REQ + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam integer PAD_REQ = NUM_GROUPS * GROUP_SIZE;
  localparam integer LOCAL_W = (GROUP_SIZE > 1) ? $clog2(GROUP_SIZE) : 1;
  localparam integer GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  input wire clk;
  input wire rst_n;

  // Requesters hold a request and its data until it is loaded
  input wire [NUM_REQ-1:0] trk_req_i;
  input wire [NUM_REQ*WIDTH-1:0] trk_data_i;
  output wire [NUM_REQ-1:0] trk_load_o;
  output wire [NUM_REQ-1:0] trk_sent_o;

  // Output port
  output wire trk_valid_o;
  input wire trk_ready_i;
  output wire [WIDTH-1:0] trk_data_o;
  output wire [INDEX_W-1:0] trk_index_o;

  // Group winners
  reg [NUM_GROUPS-1:0] is_cand_valid_q;
  reg [NUM_GROUPS*INDEX_W-1:0] is_cand_index_q;
  reg [NUM_GROUPS*WIDTH-1:0] is_cand_data_q;

  // Output register
  reg is_out_valid_q;
  reg [INDEX_W-1:0] is_out_index_q;
  reg [WIDTH-1:0] is_out_data_q;

  wire [PAD_REQ-1:0] is_req_pad;
  wire [PAD_REQ*WIDTH-1:0] is_data_pad;
  wire [PAD_REQ-1:0] is_load_pad;
  wire [NUM_GROUPS-1:0] is_cand_take;
  wire [NUM_GROUPS-1:0] is_top_grant;
  wire is_top_any;
  wire is_out_load;
  reg [INDEX_W-1:0] is_top_cand_index;
  reg [WIDTH-1:0] is_top_cand_data;

  wire [GROUP_W-1:0] is_top_index;

  genvar group;

  // Pad to whole groups
  generate
    if (PAD_REQ > NUM_REQ) begin : g_pad
      assign is_req_pad  = {{(PAD_REQ - NUM_REQ) {1'b0}}, trk_req_i};
      assign is_data_pad = {{((PAD_REQ - NUM_REQ) * WIDTH) {1'b0}}, trk_data_i};
    end else begin : g_no_pad
      assign is_req_pad  = trk_req_i;
      assign is_data_pad = trk_data_i;
    end
  endgenerate

  assign trk_load_o = is_load_pad[NUM_REQ-1:0];

  // Pick one requester per group into its candidate register
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      localparam integer BASE = group * GROUP_SIZE;
      localparam [INDEX_W-1:0] BASE_INDEX = BASE[INDEX_W-1:0];
      wire [GROUP_SIZE-1:0] grant;
      wire [GROUP_SIZE*WIDTH-1:0] group_data;
      wire [LOCAL_W-1:0] local_index;
      wire any;
      wire load;

      apl_rr_arb #(
          .NUM_REQ(GROUP_SIZE)
      ) u_arb (
          .clk          (clk),
          .rst_n        (rst_n),
          .req_i        (is_req_pad[BASE+:GROUP_SIZE]),
          .accept_i     (load),
          .grant_o      (grant),
          .grant_index_o(local_index),
          .grant_valid_o(any)
      );

      assign group_data = is_data_pad[BASE*WIDTH+:GROUP_SIZE*WIDTH];
      assign load = any && (!is_cand_valid_q[group] || is_cand_take[group]);
      assign is_load_pad[BASE+:GROUP_SIZE] = load ? grant : {GROUP_SIZE{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          is_cand_valid_q[group] <= 1'b0;
          is_cand_index_q[group*INDEX_W+:INDEX_W] <= {INDEX_W{1'b0}};
        end else if (load) begin
          is_cand_valid_q[group] <= 1'b1;
          is_cand_index_q[group*INDEX_W+:INDEX_W] <= BASE_INDEX +
              {{(INDEX_W - LOCAL_W) {1'b0}}, local_index};
        end else if (is_cand_take[group]) begin
          is_cand_valid_q[group] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (load) begin
          is_cand_data_q[group*WIDTH+:WIDTH] <= group_data[local_index*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  // Pick one group into the output register
  apl_rr_arb #(
      .NUM_REQ(NUM_GROUPS)
  ) u_top_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (is_cand_valid_q),
      .accept_i     (is_out_load),
      .grant_o      (is_top_grant),
      .grant_index_o(is_top_index),
      .grant_valid_o(is_top_any)
  );

  assign is_out_load  = is_top_any && (!is_out_valid_q || trk_ready_i);
  assign is_cand_take = is_out_load ? is_top_grant : {NUM_GROUPS{1'b0}};

  // Select the granted candidate with an AND-OR on the one-hot grant
  integer cand;
  always @* begin
    is_top_cand_index = {INDEX_W{1'b0}};
    is_top_cand_data  = {WIDTH{1'b0}};
    for (cand = 0; cand < NUM_GROUPS; cand = cand + 1) begin
      is_top_cand_index = is_top_cand_index |
          ({INDEX_W{is_top_grant[cand]}} & is_cand_index_q[cand*INDEX_W+:INDEX_W]);
      is_top_cand_data = is_top_cand_data |
          ({WIDTH{is_top_grant[cand]}} & is_cand_data_q[cand*WIDTH+:WIDTH]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_out_valid_q <= 1'b0;
      is_out_index_q <= {INDEX_W{1'b0}};
    end else if (is_out_load) begin
      is_out_valid_q <= 1'b1;
      is_out_index_q <= is_top_cand_index;
    end else if (trk_ready_i) begin
      is_out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (is_out_load) begin
      is_out_data_q <= is_top_cand_data;
    end
  end

  assign trk_valid_o = is_out_valid_q;
  assign trk_data_o = is_out_data_q;
  assign trk_index_o = is_out_index_q;
  assign trk_sent_o = (is_out_valid_q && trk_ready_i) ?
      ({{(NUM_REQ - 1) {1'b0}}, 1'b1} << is_out_index_q) : {NUM_REQ{1'b0}};

endmodule
