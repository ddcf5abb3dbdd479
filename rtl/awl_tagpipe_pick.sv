// Victim pick: highest score among the candidate ways, lowest way on a tie.
module awl_tagpipe_pick
  import awl_pkg::*;
#(
    parameter int WAYS = 16,
    parameter int SCORE_W = 4
) (
    input  logic [        WAYS-1:0]              i_cand,
    input  logic [        WAYS-1:0][SCORE_W-1:0] i_score,
    output logic                                 o_valid,
    output logic [        WAYS-1:0]              o_onehot,
    output logic [$clog2(WAYS)-1:0]              o_way,
    output logic [     SCORE_W-1:0]              o_score
);

  localparam int LEVELS = $clog2(WAYS);
  localparam int LEAVES = 1 << LEVELS;

  logic [LEAVES-1:0]              leaf_valid;
  logic [LEAVES-1:0][SCORE_W-1:0] leaf_score;

  always_comb begin
    leaf_valid = '0;
    leaf_score = '0;
    for (int way = 0; way < WAYS; way++) begin
      leaf_valid[way] = i_cand[way];
      leaf_score[way] = i_score[way];
    end
  end

  // TREE
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> (level + 1);
    logic [NODES-1:0]                 valid;
    logic [NODES-1:0][   SCORE_W-1:0] score;
    logic [NODES-1:0][       level:0] index;
    logic [NODES-1:0][(2<<level)-1:0] onehot;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      logic               left_valid;
      logic               right_valid;
      logic [SCORE_W-1:0] left_score;
      logic [SCORE_W-1:0] right_score;
      logic               take_right;

      if (level == 0) begin : g_leaf
        assign left_valid   = leaf_valid[2*node];
        assign right_valid  = leaf_valid[2*node+1];
        assign left_score   = leaf_score[2*node];
        assign right_score  = leaf_score[2*node+1];
        assign index[node]  = take_right;
        assign onehot[node] = {take_right, !take_right};
      end else begin : g_inner
        assign left_valid = g_level[level-1].valid[2*node];
        assign right_valid = g_level[level-1].valid[2*node+1];
        assign left_score = g_level[level-1].score[2*node];
        assign right_score = g_level[level-1].score[2*node+1];
        assign index[node] = take_right ? {1'b1, g_level[level-1].index[2*node+1]} :
            {1'b0, g_level[level-1].index[2*node]};
        assign onehot[node] = {
          g_level[level-1].onehot[2*node+1] & {(1 << level) {take_right}},
          g_level[level-1].onehot[2*node] & {(1 << level) {!take_right}}
        };
      end

      assign take_right  = right_valid && (!left_valid || right_score > left_score);
      assign valid[node] = left_valid | right_valid;
      assign score[node] = take_right ? right_score : left_score;
    end
  end

  assign o_valid = g_level[LEVELS-1].valid[0];
  assign o_way = g_level[LEVELS-1].index[0];
  assign o_score = g_level[LEVELS-1].score[0];
  assign o_onehot = WAYS'(g_level[LEVELS-1].onehot[0]);

endmodule
