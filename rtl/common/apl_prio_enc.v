// Lowest-set-bit encoder

module apl_prio_enc #(
    parameter integer WIDTH   = 8,
    parameter integer INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  wire [  WIDTH-1:0] in_i,
    output wire               valid_o,
    output wire [INDEX_W-1:0] index_o
);

  genvar leaf;
  genvar node;

  generate
    if (WIDTH == 1) begin : g_single

      assign valid_o = in_i[0];
      assign index_o = {INDEX_W{1'b0}};

    end else begin : g_tree

      // Pad to a power of two
      localparam integer LEVELS = INDEX_W;
      localparam integer LEAVES = 1 << LEVELS;
      localparam integer NODES = 2 * LEAVES - 1;

      // Node n has children 2n+1 and 2n+2, and the leaves start at LEAVES-1
      wire [NODES-1:0] node_valid;
      wire [NODES*LEVELS-1:0] node_index;

      // Drive the leaves
      for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
        if (leaf < WIDTH) begin : g_used
          assign node_valid[LEAVES-1+leaf] = in_i[leaf];
        end else begin : g_pad
          assign node_valid[LEAVES-1+leaf] = 1'b0;
        end
        assign node_index[(LEAVES-1+leaf)*LEVELS+:LEVELS] = {LEVELS{1'b0}};
      end

      // Combine pairs, the lower half winning
      for (node = 0; node < LEAVES - 1; node = node + 1) begin : g_node
        localparam integer LEVEL = $clog2(node + 2) - 1;
        localparam [LEVELS-1:0] HIGH_BIT = {{(LEVELS - 1) {1'b0}}, 1'b1} << (LEVELS - 1 - LEVEL);
        wire low_valid;
        wire high_valid;
        wire [LEVELS-1:0] low_index;
        wire [LEVELS-1:0] high_index;

        assign low_valid = node_valid[2*node+1];
        assign high_valid = node_valid[2*node+2];
        assign low_index = node_index[(2*node+1)*LEVELS+:LEVELS];
        assign high_index = node_index[(2*node+2)*LEVELS+:LEVELS];
        assign node_valid[node] = low_valid || high_valid;
        assign node_index[node*LEVELS+:LEVELS] = low_valid ? low_index : (high_index | HIGH_BIT);
      end

      assign valid_o = node_valid[0];
      assign index_o = node_index[LEVELS-1:0];

    end
  endgenerate

endmodule
