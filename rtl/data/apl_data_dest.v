// Per-tracker destination table

module apl_data_dest #(
    parameter integer ENTRIES = 48,
    parameter integer ID_W    = 6,
    parameter integer WIDTH   = 8,
    parameter integer CLEARS  = 1,
    parameter integer LOOKS   = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   dt_set_a_i,
    input  wire [       ID_W-1:0] dt_set_a_id_i,
    input  wire [      WIDTH-1:0] dt_set_a_data_i,
    input  wire                   dt_set_b_i,
    input  wire [       ID_W-1:0] dt_set_b_id_i,
    input  wire [      WIDTH-1:0] dt_set_b_data_i,
    input  wire [     CLEARS-1:0] dt_clear_i,
    input  wire [CLEARS*ID_W-1:0] dt_clear_id_i,
    input  wire [    ENTRIES-1:0] dt_clear_oh_i,
    output wire [    ENTRIES-1:0] dt_valid_o,
    input  wire [ LOOKS*ID_W-1:0] dt_look_id_i,
    output wire [      LOOKS-1:0] dt_look_valid_o,
    output wire [LOOKS*WIDTH-1:0] dt_look_data_o
);

  reg [ENTRIES-1:0] dt_valid_q;
  reg [WIDTH-1:0] dt_data_q[0:ENTRIES-1];
  wire [ENTRIES-1:0] dt_set_a_hit;
  wire [ENTRIES-1:0] dt_set_b_hit;
  wire [ENTRIES-1:0] dt_clear_hit;

  genvar entry;
  genvar port;

  // Decode the writers, a set beating any clear of the same entry
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam integer ENTRY_ID = entry;

      wire [CLEARS-1:0] entry_clear_match;

      assign dt_set_a_hit[entry] = dt_set_a_i && (dt_set_a_id_i == ENTRY_ID[ID_W-1:0]);
      assign dt_set_b_hit[entry] = dt_set_b_i && (dt_set_b_id_i == ENTRY_ID[ID_W-1:0]);

      for (port = 0; port < CLEARS; port = port + 1) begin : g_clear
        assign entry_clear_match[port] = dt_clear_i[port] &&
            (dt_clear_id_i[port*ID_W+:ID_W] == ENTRY_ID[ID_W-1:0]);
      end

      assign dt_clear_hit[entry] = (|entry_clear_match) || dt_clear_oh_i[entry];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dt_valid_q[entry] <= 1'b0;
        end else if (dt_set_a_hit[entry] || dt_set_b_hit[entry]) begin
          dt_valid_q[entry] <= 1'b1;
        end else if (dt_clear_hit[entry]) begin
          dt_valid_q[entry] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (dt_set_b_hit[entry]) begin
          dt_data_q[entry] <= dt_set_b_data_i;
        end else if (dt_set_a_hit[entry]) begin
          dt_data_q[entry] <= dt_set_a_data_i;
        end
      end
    end
  endgenerate

  assign dt_valid_o = dt_valid_q;

  // Read by tracker, padding the mux past the last entry
  localparam integer SLOTS = 1 << ID_W;

  wire [SLOTS-1:0] dt_valid_flat;
  wire [SLOTS*WIDTH-1:0] dt_data_flat;

  generate
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin : g_look
      if (entry < ENTRIES) begin : g_used
        assign dt_valid_flat[entry] = dt_valid_q[entry];
        assign dt_data_flat[entry*WIDTH+:WIDTH] = dt_data_q[entry];
      end else begin : g_pad
        assign dt_valid_flat[entry] = 1'b0;
        assign dt_data_flat[entry*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  // The caller registers the result
  generate
    for (port = 0; port < LOOKS; port = port + 1) begin : g_port
      wire [ID_W-1:0] look_id;
      assign look_id = dt_look_id_i[port*ID_W+:ID_W];
      assign dt_look_valid_o[port] = dt_valid_flat[look_id];
      assign dt_look_data_o[port*WIDTH+:WIDTH] = dt_data_flat[look_id*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
