// L1 tree helpers

package zt_l1_tree_pkg;

  // Widest tree that the helpers serve, in entries
  localparam int unsigned TREE_ENTRIES_MAX = 256;

  typedef logic [TREE_ENTRIES_MAX-1:0] zt_tree_leaves_t;

  // Leaves under one half of a node, clipped to the real entries. Nodes count from the root in
  // level order, and the tree has the next power of two of leaves.
  function automatic zt_tree_leaves_t zt_tree_half(input int unsigned entries,
                                                   input int unsigned node, input bit right);
    int unsigned level;
    int unsigned span;
    int unsigned first;
    zt_tree_leaves_t leaves;
    level  = $clog2(node + 2) - 1;
    span   = (1 << $clog2(entries)) >> level;
    first  = (node - ((1 << level) - 1)) * span + (right ? span / 2 : 0);
    leaves = '0;
    for (int unsigned i = 0; i < entries; i++) begin
      if (i >= first && i < first + span / 2) leaves[i] = 1'b1;
    end
    return leaves;
  endfunction

endpackage
