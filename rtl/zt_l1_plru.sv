// L1 tree pseudo-LRU

module zt_l1_plru
  import zt_l1_tree_pkg::*;
#(
    parameter  int unsigned ENTRIES = 48,
    parameter  int unsigned TOUCHES = 4,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                            clk,
    input  logic                            ret_rst_n,
    input  logic                            ret_hold,
    input  logic [TOUCHES-1:0][ENTRIES-1:0] touch,
    output logic [INDEX_W-1:0]              victim
);

  localparam int unsigned LEVELS = INDEX_W;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned NODES = LEAVES - 1;

  if (ENTRIES > TREE_ENTRIES_MAX) begin : g_bad_entries
    $error("zt_l1_plru: ENTRIES is more than the tree helpers take");
  end

  logic [NODES-1:0] tree_q;
  logic [NODES-1:0] tree_d;
  logic [NODES-1:0][ENTRIES-1:0] left_leaves;
  logic [NODES-1:0][ENTRIES-1:0] right_leaves;
  logic [NODES-1:0] right_used;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    assign left_leaves[n]  = ENTRIES'(zt_tree_half(ENTRIES, n, 1'b0));
    assign right_leaves[n] = ENTRIES'(zt_tree_half(ENTRIES, n, 1'b1));
    assign right_used[n]   = |right_leaves[n];
  end

  // Point each node on a touched path away from it, later touches last
  always_comb begin
    tree_d = tree_q;
    for (int unsigned t = 0; t < TOUCHES; t++) begin
      for (int unsigned n = 0; n < NODES; n++) begin
        if (|(touch[t] & left_leaves[n])) tree_d[n] = 1'b1;
        else if (|(touch[t] & right_leaves[n])) tree_d[n] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge ret_rst_n) begin
    if (!ret_rst_n) tree_q <= '0;
    else if (!ret_hold && (|touch)) tree_q <= tree_d;
  end

  // Follow the tree, never into a half with no entries. The walk reads the next state,
  // so that a fill touched last cycle is never chosen again although touches arrive late.
  always_comb begin
    int unsigned node;
    node = 0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      node = 2 * node + 1 + ((tree_d[node] && right_used[node]) ? 1 : 0);
    end
    victim = INDEX_W'(node - NODES);
  end

endmodule
