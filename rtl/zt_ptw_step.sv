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

    // first cycle: a decoded beat goes first, then the step picked in the cycle before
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

    // walks that wait for a step in the next cycle without being in STEP now
    input logic                  beat_next,
    input logic [  WALK_CTX-1:0] step_restart,
    input logic                  alloc_valid,
    input logic [     CTX_W-1:0] alloc_index,
    // Only the key fields and the prefetch bit of a new walk are used
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_ctx_t             alloc_walk,
    /* verilator lint_on UNUSEDSIGNAL */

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

  logic [WALK_CTX-1:0] pick_request;
  logic [WALK_CTX-1:0] pick_urgent;
  logic [WALK_CTX-1:0] look_next;
  logic pick_valid;
  logic [CTX_W-1:0] pick_index;
  // Only the key fields of the picked walk are registered
  /* verilator lint_off UNUSEDSIGNAL */
  walk_ctx_t pick_walk;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pick_valid_q;
  logic [CTX_W-1:0] pick_index_q;
  wc_vs_key_t [WALK_CTX-1:0] ctx_vs_key;
  wc_vs_key_t pick_vs_key;
  wc_vs_key_t pick_vs_key_q;
  wc_g_key_t pick_g_key_q;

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

  // Find the walks that will be in STEP in the next cycle: those waiting now and not granted,
  // those that restart at this edge, a new walk, and a nested walk whose first-stage lookup ends
  // now and goes on to the G stage. A walk that enters STEP in another way, after a fault that
  // a cache hit led to, is picked one cycle later.
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      look_next[i] = s1_valid_q && (s1_index_q == CTX_W'(i)) && ctx_q[i].lookup &&
          (ctx_q[i].stage == STAGE_S1) && ctx_q[i].nested && !ctx_q[i].restart &&
          !ctx_q[i].drop;
      pick_request[i] = (step_request[i] && !(grant_valid && (grant_index == CTX_W'(i)))) ||
          step_restart[i] || look_next[i] || (alloc_valid && (alloc_index == CTX_W'(i)));
      pick_urgent[i] = (alloc_valid && (alloc_index == CTX_W'(i))) ? !alloc_walk.prefetch :
          ctx_demand[i];
    end
  end

  // Pick the next step one cycle ahead, so that its keys are registered before the compare.
  // A beat in the next cycle takes the compare ports, so the pointer waits for it.
  zt_ptw_arb #(
      .COUNT(WALK_CTX)
  ) u_step_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (pick_request),
      .urgent      (pick_urgent),
      .late_request('0),
      .late_select (1'b0),
      .advance     (!beat_next),
      .grant_valid (pick_valid),
      .grant_index (pick_index)
  );

  // Take the keys of the picked walk as it will be in the next cycle. The first-stage key
  // holds only fields that no restart or step changes, so it is formed from each context as it
  // is now and only selected, which keeps the step result off its path.
  always_comb begin
    pick_walk = ctx_q[pick_index];
    if (alloc_valid && (alloc_index == pick_index)) pick_walk = alloc_walk;
    else if (ctx_q[pick_index].restart) pick_walk = restart_walk(ctx_q[pick_index]);
    else if (s1_valid_q && (s1_index_q == pick_index)) pick_walk = step_walk_d;
  end

  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) ctx_vs_key[i] = vs_key(ctx_q[i]);
    pick_vs_key = ctx_vs_key[pick_index];
    if (alloc_valid && (alloc_index == pick_index)) pick_vs_key = vs_key(alloc_walk);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_index_q <= '0;
      pick_vs_key_q <= '0;
      pick_g_key_q <= '0;
    end else begin
      pick_valid_q <= pick_valid;
      pick_index_q <= pick_index;
      pick_vs_key_q <= pick_vs_key;
      pick_g_key_q <= g_key(pick_walk);
    end
  end

  // Grant the picked walk if it still waits for its step. A kill since the pick marks it and
  // takes it out of STEP, so no lookup uses a key of a killed step. Any beat holds the compare
  // ports, so that the keys never wait for the PTE checks.
  assign grant_valid = pick_valid_q && step_request[pick_index_q] && !beat_valid;
  assign grant_index = pick_index_q;

  // Form the beat's keys from its context and the raw PTE. The key is that of the next
  // lookup or of the fill, whichever the beat turns out to need.
  assign pte_leaf = beat_pte[0] && (beat_pte[1] || beat_pte[3]);
  assign pte_ppn = beat_pte[53:10];

  always_comb begin
    beat_vs_key = vs_key(beat_walk);
    beat_vs_key.any_asid = !beat_walk.restart && (beat_walk.glob || beat_pte[5]);
    beat_g_key = g_key(beat_walk);
    beat_g_key.write = (beat_walk.restart ? walk_vs_bare(beat_walk) :
                        ((beat_walk.stage == STAGE_S1) && pte_leaf)) &&
        beat_walk.ctx.menv_adue && (|beat_walk.access.store);
    if (beat_walk.restart) begin
      beat_g_key.vpn = beat_walk.vpn;
    end else if (beat_walk.stage == STAGE_G) begin
      beat_g_key.size = pte_leaf_size(beat_pte, beat_walk.level);
    end else begin
      beat_g_key.vpn = VPN_W'(pte_leaf ? leaf_page(pte_ppn, beat_walk.vpn, pte_leaf_size(
                                                   beat_pte, beat_walk.level)) : pte_ppn);
    end
  end

  // Look up the caches the step's stage needs, with the beat's keys or the registered ones
  assign s0_valid = beat_step || grant_valid;
  assign s0_index = beat_valid ? beat_index : pick_index_q;
  assign s0_walk = beat_valid ? beat_walk_d : ctx_q[pick_index_q];

  assign vs_lookup_valid = s0_valid && s0_walk.lookup && (s0_walk.stage == STAGE_S1);
  assign vs_compare_key = beat_valid ? beat_vs_key : pick_vs_key_q;
  assign g_lookup_valid = s0_valid && s0_walk.lookup && (s0_walk.stage == STAGE_G);
  assign g_compare_key = beat_valid ? beat_g_key : pick_g_key_q;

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
