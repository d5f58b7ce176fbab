// Walk caches with free answers of a possible level, for the walk-reach proof

// Each answer is a free value held in a flop, so that the proof can bound it. A hit takes a
// level from 1 up to the root of the mode named by the key of the previous cycle's lookup, and
// a G leaf is no larger than that mode's root page, as in a cache filled by walks of the same
// mode. Fills and fence invalidations go nowhere.
module zt_wcache
  import zt_pkg::*;
  import zt_ptw_pkg::*;
`include "zt_wcache_ports.svh"

  // Left undriven, so each flop below takes a free value in every cycle
  wc_vs_result_t vs_free;
  wc_g_result_t g_free;

  wc_vs_result_t vs_result_q;
  wc_g_result_t g_result_q;
  logic vs_sv48_q;
  logic g_sv48_q;

  always_ff @(posedge clk) begin
    vs_result_q <= vs_free;
    g_result_q <= g_free;
    vs_sv48_q <= vs_compare_key.sv48;
    g_sv48_q <= g_compare_key.sv48;
  end

  assign vs_result = vs_result_q;
  assign g_result  = g_result_q;

  // Bound each answer by the mode of its lookup
  always_comb begin
    if (vs_result_q.hit) begin
      assume (vs_result_q.level != 2'd0);
      assume (vs_result_q.level <= (vs_sv48_q ? 2'd3 : 2'd2));
    end
    if (g_result_q.node_hit) begin
      assume (g_result_q.node_level != 2'd0);
      assume (g_result_q.node_level <= (g_sv48_q ? 2'd3 : 2'd2));
    end
    if (g_result_q.leaf_hit) begin
      assume (g_result_q.leaf_size <= (g_sv48_q ? SIZE_512G : SIZE_1G));
    end
  end

endmodule
