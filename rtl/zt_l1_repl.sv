// L1 fill slot choice

module zt_l1_repl
  import zt_l1_tree_pkg::*;
#(
    parameter  int unsigned ENTRIES = 48,
    parameter  int unsigned TOUCHES = 3,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ret_rst_n,
    input  logic                            ret_hold,
    input  logic [TOUCHES-1:0][ENTRIES-1:0] touch,
    input  logic [ENTRIES-1:0]              valid,
    input  logic                            fill,
    input  logic                            fill_touch,
    output logic [ENTRIES-1:0]              slot_q
);

  localparam int unsigned LEVELS = INDEX_W;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned NODES = LEAVES - 1;

  if (ENTRIES > TREE_ENTRIES_MAX) begin : g_bad_entries
    $error("zt_l1_repl: ENTRIES is more than the tree helpers take");
  end

  logic [NODES-1:0] tree_q;
  logic [NODES-1:0] tree_hit;
  logic [NODES-1:0] tree_fill;
  logic [NODES-1:0][ENTRIES-1:0] left_leaves;
  logic [NODES-1:0][ENTRIES-1:0] right_leaves;
  logic [NODES-1:0] right_used;
  logic [INDEX_W-1:0] victim_hit;
  logic [INDEX_W-1:0] victim_fill;
  logic [ENTRIES-1:0] slot_d;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    assign left_leaves[n]  = ENTRIES'(zt_tree_half(ENTRIES, n, 1'b0));
    assign right_leaves[n] = ENTRIES'(zt_tree_half(ENTRIES, n, 1'b1));
    assign right_used[n]   = |right_leaves[n];
  end

  // Point each node on a touched path away from it, in port order
  always_comb begin
    tree_hit = tree_q;
    for (int unsigned t = 0; t < TOUCHES; t++) begin
      for (int unsigned n = 0; n < NODES; n++) begin
        if (|(touch[t] & left_leaves[n])) tree_hit[n] = 1'b1;
        else if (|(touch[t] & right_leaves[n])) tree_hit[n] = 1'b0;
      end
    end
  end

  // Apply this cycle's fill last
  always_comb begin
    tree_fill = tree_hit;
    for (int unsigned n = 0; n < NODES; n++) begin
      if (|(slot_q & left_leaves[n])) tree_fill[n] = 1'b1;
      else if (|(slot_q & right_leaves[n])) tree_fill[n] = 1'b0;
    end
  end

  // Touch the fill slot on every answer that may fill. The fill itself is known late, from the
  // fence marks, and a dropped fill that still moves the tree changes only the replacement order.
  always_ff @(posedge clk or negedge ret_rst_n) begin
    if (!ret_rst_n) tree_q <= '0;
    else if (!ret_hold && ((|touch) || fill_touch)) tree_q <= fill_touch ? tree_fill : tree_hit;
  end

  // Walk both next trees, never into a half with no entries
  always_comb begin
    int unsigned node_hit;
    int unsigned node_fill;
    node_hit  = 0;
    node_fill = 0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      node_hit  = 2 * node_hit + 1 + ((tree_hit[node_hit] && right_used[node_hit]) ? 1 : 0);
      node_fill = 2 * node_fill + 1 + ((tree_fill[node_fill] && right_used[node_fill]) ? 1 : 0);
    end
    victim_hit  = INDEX_W'(node_hit - NODES);
    victim_fill = INDEX_W'(node_fill - NODES);
  end

  // Choose the next fill's slot a cycle ahead, so that the write decode starts from a flop: the
  // first free entry, else the victim. This cycle's fill is known late and only selects
  // between the outcomes with and without it. Each entry sees an OR of the free bits below it
  // rather than a running flag, so that the 64-entry search is a tree and not a chain.
  always_comb begin
    logic [ENTRIES-1:0] free_hit;
    logic [ENTRIES-1:0] free_fill;
    logic [ENTRIES-1:0] slot_hit;
    logic [ENTRIES-1:0] slot_fill;
    logic [ENTRIES-1:0] below;
    logic found_hit;
    logic found_fill;
    free_hit  = ~valid;
    free_fill = ~valid & ~slot_q;
    slot_hit  = '0;
    slot_fill = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      below      = (ENTRIES'(1) << e) - ENTRIES'(1);
      found_hit  = |(free_hit & below);
      found_fill = |(free_fill & below);
      if (!found_hit && free_hit[e]) begin
        slot_hit[e] = 1'b1;
      end
      if (!found_fill && free_fill[e]) begin
        slot_fill[e] = 1'b1;
      end
    end
    if (!(|free_hit)) slot_hit[victim_hit] = 1'b1;
    if (!(|free_fill)) slot_fill[victim_fill] = 1'b1;
    slot_d = (fill && !ret_hold) ? slot_fill : slot_hit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_q <= ENTRIES'(1);
    else slot_q <= slot_d;
  end

endmodule
