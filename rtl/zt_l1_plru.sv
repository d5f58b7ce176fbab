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
    input  logic [INDEX_W-1:0]              late_index,
    input  logic                            late_valid,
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
  logic [NODES-1:0] tree_late;
  logic [ENTRIES-1:0] late_touch;
  logic [INDEX_W-1:0] victim_left;
  logic [INDEX_W-1:0] victim_right;
  logic [INDEX_W-1:0] victim_early;
  logic [INDEX_W-1:0] victim_late;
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

  // Apply the late touch last
  always_comb begin
    late_touch = '0;
    late_touch[late_index] = 1'b1;
    tree_late = tree_d;
    for (int unsigned n = 0; n < NODES; n++) begin
      if (|(late_touch & left_leaves[n])) tree_late[n] = 1'b1;
      else if (|(late_touch & right_leaves[n])) tree_late[n] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge ret_rst_n) begin
    if (!ret_rst_n) tree_q <= '0;
    else if (!ret_hold && ((|touch) || late_valid)) tree_q <= late_valid ? tree_late : tree_d;
  end

  // Walk each half of the next tree, never into a half with no entries. The walks read the next
  // state, so that a fill touched last cycle is never chosen again although touches arrive late.
  // The late touch points the root away from its own half and changes nothing in the other half,
  // so its victim is the walk of that other half. It is taken from the two walks by the touch's top
  // index bit, because a walk of the touched tree missed the clock.
  always_comb begin
    int unsigned node_left;
    int unsigned node_right;
    node_left  = 1;
    node_right = 2;
    for (int unsigned l = 1; l < LEVELS; l++) begin
      node_left  = 2 * node_left + 1 + ((tree_d[node_left] && right_used[node_left]) ? 1 : 0);
      node_right = 2 * node_right + 1 + ((tree_d[node_right] && right_used[node_right]) ? 1 : 0);
    end
    victim_left  = INDEX_W'(node_left - NODES);
    victim_right = INDEX_W'(node_right - NODES);
  end

  assign victim_early = (tree_d[0] && right_used[0]) ? victim_right : victim_left;
  assign victim_late = late_index[INDEX_W-1] ? victim_left : victim_right;
  assign victim = late_valid ? victim_late : victim_early;

endmodule
