// Walker step pipeline

module zt_ptw_step
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter  int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    localparam int unsigned CTX_W    = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic clk,
    input logic rst_n,

    // first cycle: a decoded beat goes first, then the contexts waiting for a step
    input  logic                     beat_valid,
    input  logic      [   CTX_W-1:0] beat_index,
    input  walk_ctx_t                beat_walk,
    // The keys use the valid, type, G, PPN and N bits of the PTE
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [   PTE_W-1:0] beat_pte,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     beat_step,
    input  walk_ctx_t                beat_walk_d,
    input  logic      [WALK_CTX-1:0] step_request,
    input  logic      [WALK_CTX-1:0] ctx_demand,
    input  walk_ctx_t [WALK_CTX-1:0] ctx_q,
    output logic                     grant_valid,
    output logic      [   CTX_W-1:0] grant_index,

    // walk-cache lookups
    output logic          vs_lookup_valid,
    output wc_vs_key_t    vs_compare_key,
    output logic          g_lookup_valid,
    output wc_g_key_t     g_compare_key,
    input  wc_vs_result_t vs_result,
    input  wc_g_result_t  g_result,

    // second cycle: the step's outcome; the index is also that of a fill from the beat
    output logic                  step_valid,
    output logic      [CTX_W-1:0] step_index,
    output walk_ctx_t             step_walk_d
);

  logic arb_valid;
  logic [CTX_W-1:0] arb_index;
  logic s0_valid;
  logic [CTX_W-1:0] s0_index;
  // The step's own fields only decide which caches it looks up
  /* verilator lint_off UNUSEDSIGNAL */
  walk_ctx_t s0_walk;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s1_valid_q;
  logic [CTX_W-1:0] s1_index_q;
  logic pte_leaf;
  zt_ppn_t pte_ppn;
  wc_vs_key_t beat_vs_key;
  wc_g_key_t beat_g_key;

  zt_ptw_arb #(
      .COUNT(WALK_CTX)
  ) u_step_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (step_request),
      .urgent      (ctx_demand),
      .late_request('0),
      .late_select (1'b0),
      .advance     (!beat_valid),
      .grant_valid (arb_valid),
      .grant_index (arb_index)
  );

  // Any beat holds the compare ports, so that the keys never wait for the PTE checks
  assign grant_valid = arb_valid && !beat_valid;
  assign grant_index = arb_index;

  // Form the beat's keys from its context and the raw PTE. The key is that of the next
  // lookup or of the fill, whichever the beat turns out to need.
  assign pte_leaf = beat_pte[0] && (beat_pte[1] || beat_pte[3]);
  assign pte_ppn = beat_pte[53:10];

  always_comb begin
    beat_vs_key = vs_key(beat_walk);
    beat_vs_key.any_asid = !beat_walk.restart && (beat_walk.glob || beat_pte[5]);
    beat_g_key = g_key(beat_walk);
    if (beat_walk.restart) begin
      beat_g_key.vpn = beat_walk.vpn;
    end else if (beat_walk.stage == STAGE_G) begin
      beat_g_key.size = pte_leaf_size(beat_pte, beat_walk.level);
    end else begin
      beat_g_key.vpn = VPN_W'(pte_leaf ? leaf_page(
          pte_ppn, beat_walk.vpn, pte_leaf_size(beat_pte, beat_walk.level)
      ) : pte_ppn);
    end
  end

  // Pick the step and look up the caches its stage needs
  assign s0_valid = beat_step || grant_valid;
  assign s0_index = beat_valid ? beat_index : arb_index;
  assign s0_walk = beat_valid ? beat_walk_d : ctx_q[arb_index];

  assign vs_lookup_valid = s0_valid && s0_walk.lookup && (s0_walk.stage == STAGE_S1);
  assign vs_compare_key = beat_valid ? beat_vs_key : vs_key(ctx_q[arb_index]);
  assign g_lookup_valid = s0_valid && s0_walk.lookup && (s0_walk.stage == STAGE_G);
  assign g_compare_key = beat_valid ? beat_g_key : g_key(ctx_q[arb_index]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid_q <= 1'b0;
    else s1_valid_q <= s0_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_index_q <= '0;
    else if (s0_valid || beat_valid) s1_index_q <= s0_index;
  end

  // Finish the step from the cache answers
  assign step_valid  = s1_valid_q;
  assign step_index  = s1_index_q;
  assign step_walk_d = step_walk(ctx_q[s1_index_q], vs_result, g_result);

endmodule
