// Lowest set bit of a vector by a balanced tree, with a flag for two or more set bits.
module awl_tagpipe_first #(
    parameter int N = 64
) (
    input  logic [        N-1:0] i_vector,
    output logic                 o_any,
    output logic                 o_two,
    output logic [$clog2(N)-1:0] o_index
);

  localparam int LEVELS = $clog2(N);
  localparam int LEAVES = 1 << LEVELS;

  logic [LEAVES-1:0] leaf;

  assign leaf = LEAVES'(i_vector);

  // TREE
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> (level + 1);
    logic [NODES-1:0] any;
    logic [NODES-1:0] two;
    logic [NODES-1:0][level:0] index;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 0) begin : g_leaf
        assign any[node]   = leaf[2*node] | leaf[2*node+1];
        assign two[node]   = leaf[2*node] & leaf[2*node+1];
        assign index[node] = !leaf[2*node];
      end else begin : g_inner
        logic left_any;
        logic right_any;
        assign left_any = g_level[level-1].any[2*node];
        assign right_any = g_level[level-1].any[2*node+1];
        assign any[node] = left_any | right_any;
        assign two[node] = g_level[level-1].two[2*node] | g_level[level-1].two[2*node+1] |
            (left_any & right_any);
        assign index[node] = left_any ? {1'b0, g_level[level-1].index[2*node]} :
            {1'b1, g_level[level-1].index[2*node+1]};
      end
    end
  end

  assign o_any   = g_level[LEVELS-1].any[0];
  assign o_two   = g_level[LEVELS-1].two[0];
  assign o_index = g_level[LEVELS-1].index[0];

endmodule
