// Walk-cache checker

module zt_wcache_checker
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter int unsigned VS_ENTRIES    = WC_VS_ENTRIES,
    parameter int unsigned GNODE_ENTRIES = WC_GNODE_ENTRIES,
    parameter int unsigned GLEAF_ENTRIES = WC_GLEAF_ENTRIES
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 vs_lookup_valid,
    input logic                                                 g_lookup_valid,
    input wc_g_key_t                                            g_compare_key,
    input wc_g_result_t                                         g_result,
    input logic                                                 vs_fill_valid,
    input logic                                                 gnode_fill_valid,
    input logic                                                 gleaf_fill_valid,
    input logic                                                 fill_cancel,
    input zt_fence_req_t                                        fence,
    input logic                                                 g_lookup_q,
    input logic          [              3:0][   VS_ENTRIES-1:0] vs_level_hit,
    input logic          [              3:0][GNODE_ENTRIES-1:0] gnode_level_hit,
    input logic          [GLEAF_ENTRIES-1:0]                    gleaf_match_q,
    input logic          [   VS_ENTRIES-1:0]                    vs_valid_q,
    input logic          [GNODE_ENTRIES-1:0]                    gnode_valid_q,
    input logic          [GLEAF_ENTRIES-1:0]                    gleaf_valid_q,
    input logic          [   VS_ENTRIES-1:0]                    vs_write,
    input logic          [GNODE_ENTRIES-1:0]                    gnode_write,
    input logic          [GLEAF_ENTRIES-1:0]                    gleaf_write,
    input logic                                                 gleaf_victim_taken,
    input logic          [$clog2(GLEAF_ENTRIES)-1:0]            gleaf_victim_q
);

  // Random start values mean nothing until a reset has been seen
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  logic flush;
  logic g_write_q;
  assign flush = fence.valid && (fence.fence.kind == FENCE_FLUSH_ALL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) g_write_q <= 1'b0;
    else g_write_q <= g_compare_key.write;
  end

  // A G leaf with D clear never answers a lookup for a write
  a_write_hit_has_d :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      g_lookup_q && g_write_q && g_result.leaf_hit |-> g_result.leaf_perm.d);

  // One compare per array and cycle
  a_vs_lookup_or_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(vs_lookup_valid && vs_fill_valid));

  a_g_lookup_or_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(g_lookup_valid && (gnode_fill_valid || gleaf_fill_valid)));

  a_g_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(gnode_fill_valid && gleaf_fill_valid));

  // A key is held once, so a lookup hits at most one entry per level. The first-stage levels
  // are picked in the cycle of the compare, the G-stage levels in the next.
  for (genvar l = 1; l < 4; l++) begin : g_level
    a_vs_one_hit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) vs_lookup_valid |->
        $onehot0(vs_level_hit[l]));

    a_gnode_one_hit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) g_lookup_q |-> $onehot0(
        gnode_level_hit[l]
    ));
  end

  a_no_level0_pointer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      vs_level_hit[0] == '0 && gnode_level_hit[0] == '0);

  a_gleaf_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) g_lookup_q |-> $onehot0(
      gleaf_match_q
  ));

  // A cancelled fill writes nothing, and a flush leaves only a fill of its own cycle
  a_cancel_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_cancel |-> vs_write == '0 && gnode_write == '0 && gleaf_write == '0);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush |=> vs_valid_q == $past(
      vs_write
  ) && gnode_valid_q == $past(
      gnode_write
  ) && gleaf_valid_q == $past(
      gleaf_write
  ));

  // A fill that takes the G leaf victim moves the victim elsewhere for the next cycle
  a_gleaf_victim_moves :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gleaf_victim_taken |=> gleaf_victim_q != $past(gleaf_victim_q));

  a_gleaf_victim_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gleaf_victim_taken |-> gleaf_write[gleaf_victim_q]);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      vs_write
  ) && $onehot0(
      gnode_write
  ) && $onehot0(
      gleaf_write
  ));

endmodule

bind zt_wcache zt_wcache_checker #(
    .VS_ENTRIES   (VS_ENTRIES),
    .GNODE_ENTRIES(GNODE_ENTRIES),
    .GLEAF_ENTRIES(GLEAF_ENTRIES)
) u_wcache_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .vs_lookup_valid (vs_lookup_valid),
    .g_lookup_valid  (g_lookup_valid),
    .g_compare_key   (g_compare_key),
    .g_result        (g_result),
    .vs_fill_valid   (vs_fill_valid),
    .gnode_fill_valid(gnode_fill_valid),
    .gleaf_fill_valid(gleaf_fill_valid),
    .fill_cancel     (fill_cancel),
    .fence           (fence),
    .g_lookup_q      (g_lookup_q),
    .vs_level_hit    (vs_level_hit),
    .gnode_level_hit (gnode_level_hit),
    .gleaf_match_q   (gleaf_match_q),
    .vs_valid_q      (vs_valid_q),
    .gnode_valid_q   (gnode_valid_q),
    .gleaf_valid_q   (gleaf_valid_q),
    .vs_write        (vs_write),
    .gnode_write     (gnode_write),
    .gleaf_write     (gleaf_write),
    .gleaf_victim_taken(gleaf_victim_taken),
    .gleaf_victim_q  (gleaf_victim_q)
);
