// L2 TLB replacement state

module zt_l2tlb_repl
  import zt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sets of the slot at L2, read a cycle ahead
    input logic                   valid_l2,
    input logic [   L2_SET_W-1:0] set_l2,
    input logic [L2_SP_SET_W-1:0] set_2m_l2,

    // sets of the slot at L3
    input logic [   L2_SET_W-1:0] set_l3,
    input logic [L2_SP_SET_W-1:0] set_2m_l3,

    // victims of those sets
    output logic [L2_WAY_W-1:0] victim_l3,
    output logic                victim_2m_l3,

    // hit or fill of one way
    input logic                touch_l3,
    input logic                touch_sp_l3,
    input logic [L2_WAY_W-1:0] touch_way_l3
);

  localparam int unsigned TREE_W = L2_WAYS - 1;

  // Tree bits: node n has children 2n+1 and 2n+2, and a set bit sends the victim right.
  // The two 2 MiB ways keep one bit per index, which names the victim. The 64 KiB and 1 GiB ways
  // have one candidate per index and keep no state.
  logic [L2_SETS-1:0][TREE_W-1:0] tree_q;
  logic [L2_SP_SETS-1:0] older_2m_q;
  logic [TREE_W-1:0] tree_l3;
  logic older_2m_l3;
  logic [TREE_W-1:0] tree_next;
  logic write_tree;
  logic write_2m;

  // Read the sets of the slot at L2, so that the set decode and the read are off the L3 path.
  // A write at L3 to the same set in the same cycle is taken in, so the slot sees the state
  // that a read at L3 would have seen.
  assign write_tree = touch_l3 && !touch_sp_l3;
  assign write_2m = touch_l3 && touch_sp_l3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_l3 <= '0;
      older_2m_l3 <= 1'b0;
    end else if (valid_l2) begin
      tree_l3 <= (write_tree && (set_l3 == set_l2)) ? tree_next : tree_q[set_l2];
      older_2m_l3 <= (write_2m && (set_2m_l3 == set_2m_l2)) ? !touch_way_l3[0] :
          older_2m_q[set_2m_l2];
    end
  end

  // Walk the tree of the set at L3
  always_comb begin
    int node;
    node = 0;
    for (int level = 0; level < L2_WAY_W; level++) begin
      victim_l3[L2_WAY_W-1-level] = tree_l3[node];
      node = 2 * node + 1 + int'(tree_l3[node]);
    end
    victim_2m_l3 = older_2m_l3;
  end

  // Point every node on the touched way's path away from it
  always_comb begin
    int node;
    tree_next = tree_l3;
    node = 0;
    for (int level = 0; level < L2_WAY_W; level++) begin
      tree_next[node] = !touch_way_l3[L2_WAY_W-1-level];
      node = 2 * node + 1 + int'(touch_way_l3[L2_WAY_W-1-level]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_q <= '0;
      older_2m_q <= '0;
    end else begin
      if (write_tree) tree_q[set_l3] <= tree_next;
      if (write_2m) older_2m_q[set_2m_l3] <= !touch_way_l3[0];
    end
  end

endmodule
