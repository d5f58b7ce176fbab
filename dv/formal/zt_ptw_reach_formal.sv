// Page size a walk can still produce, bound into the walker

module zt_ptw_reach_formal
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter int unsigned WALK_CTX = 2,
    localparam int unsigned CTX_W = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input zt_walk_req_t             l2_ptw_req,
    input logic                     ptw_l2_ready,
    input logic                     ptw_l2_pref_ready,
    input walk_ctx_t [WALK_CTX-1:0] ctx_q,
    input logic      [   CTX_W-1:0] alloc_index
);

  logic req_accept;
  logic [WALK_CTX-1:0] active;
  logic [WALK_CTX-1:0] root_step;
  zt_size_e [WALK_CTX-1:0] reach;
  zt_size_e [WALK_CTX-1:0] root_size;
  zt_size_e [WALK_CTX-1:0] reach_q;
  logic started_q = 1'b0;

  assign req_accept = l2_ptw_req.valid && (l2_ptw_req.prefetch ? ptw_l2_pref_ready : ptw_l2_ready);

  // Find each walk's reach, its root size, and whether it is at its first step from the root
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      active[i] = (ctx_q[i].state != CTX_IDLE);
      reach[i] = walk_reach(ctx_q[i]);
      root_size[i] = zt_ctx_root_size(ctx_q[i].ctx, ctx_q[i].virt);
      root_step[i] = ((ctx_q[i].state == CTX_STEP) || (ctx_q[i].state == CTX_LOOK)) &&
          ctx_q[i].lookup &&
          (ctx_q[i].stage == (walk_vs_bare(ctx_q[i]) ? STAGE_G : STAGE_S1)) &&
          (ctx_q[i].level == top_level(walk_mode(ctx_q[i])));
    end
  end

  // Keep the reach of the previous cycle, starting from the root size at acceptance
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    for (int i = 0; i < WALK_CTX; i++) reach_q[i] <= reach[i];
    if (req_accept) begin
      reach_q[alloc_index] <= zt_ctx_root_size(l2_ptw_req.ctx, l2_ptw_req.virt);
    end
  end

  // Start at the root size, never grow but from the root, and end within the reach
  always_comb begin
    if (started_q && rst_n) begin
      for (int i = 0; i < WALK_CTX; i++) begin
        if (active[i] && root_step[i]) assert (reach[i] == root_size[i]);
        if (active[i] && !root_step[i]) assert (reach[i] <= reach_q[i]);
        if ((ctx_q[i].state == CTX_DONE) && (ctx_q[i].fault.exc == EXC_NONE)) begin
          assert (ctx_q[i].leaf.vs_size <= reach[i]);
          assert (ctx_q[i].size <= ctx_q[i].leaf.vs_size);
        end
      end
    end
  end

  // Reach a leaf above 4 KiB, a nested leaf, a 64 KiB leaf and a walk that steps down a level
  always_comb begin
    if (started_q && rst_n) begin
      for (int i = 0; i < WALK_CTX; i++) begin
        cover ((ctx_q[i].state == CTX_DONE) && (ctx_q[i].fault.exc == EXC_NONE) &&
               (ctx_q[i].leaf.vs_size != SIZE_4K));
        cover ((ctx_q[i].state == CTX_DONE) && (ctx_q[i].fault.exc == EXC_NONE) &&
               ctx_q[i].nested);
        cover ((ctx_q[i].state == CTX_DONE) && (ctx_q[i].fault.exc == EXC_NONE) &&
               (ctx_q[i].leaf.vs_size == SIZE_64K));
        cover (active[i] && !root_step[i] && (reach[i] < reach_q[i]));
      end
    end
  end

endmodule

bind zt_ptw zt_ptw_reach_formal #(
    .WALK_CTX(WALK_CTX)
) u_reach_formal (
    .clk              (clk),
    .rst_n            (rst_n),
    .l2_ptw_req       (l2_ptw_req),
    .ptw_l2_ready     (ptw_l2_ready),
    .ptw_l2_pref_ready(ptw_l2_pref_ready),
    .ctx_q            (ctx_q),
    .alloc_index      (alloc_index)
);
