// Walker kill tracking for checkers

module zt_ptw_kill_track
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    localparam int unsigned CTX_W = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1,
    localparam int unsigned MSHRS = 2 ** MSHR_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  zt_walk_req_t                 l2_ptw_req,
    input  logic                         req_accept,
    input  zt_fence_req_t                fence_ptw_kill,
    input  walk_ctx_t     [WALK_CTX-1:0] ctx_q,
    input  logic          [   CTX_W-1:0] alloc_index,
    input  logic          [   CTX_W-1:0] beat_index,
    input  logic                         wcache_fill,
    output logic          [WALK_CTX-1:0] slot_covered,
    output logic          [WALK_CTX-1:0] slot_killed_d,
    output logic          [WALK_CTX-1:0] slot_killed_q,
    output logic          [   MSHRS-1:0] walk_killed_q,
    output logic                         fill_q,
    output logic          [   CTX_W-1:0] fill_index_q
);

  logic req_covered;

  // Find the walks the kill covers, by context and, for an address fence, at the page size the
  // walk can still produce. A protected walk is covered the same way, though not killed.
  assign req_covered = fence_ptw_kill.valid && zt_fence_hits_walk(
      fence_ptw_kill.fence,
      l2_ptw_req.virt,
      zt_ctx_vmid(l2_ptw_req.ctx, l2_ptw_req.virt),
      zt_ctx_asid(l2_ptw_req.ctx, l2_ptw_req.virt),
      l2_ptw_req.vpn,
      zt_ctx_root_size(l2_ptw_req.ctx, l2_ptw_req.virt)
  );

  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      slot_covered[i] = fence_ptw_kill.valid && (ctx_q[i].state != CTX_IDLE) && zt_fence_hits_walk(
          fence_ptw_kill.fence,
          ctx_q[i].virt,
          zt_ctx_vmid(ctx_q[i].ctx, ctx_q[i].virt),
          zt_ctx_asid(ctx_q[i].ctx, ctx_q[i].virt),
          ctx_q[i].vpn,
          walk_reach(ctx_q[i])
      );
      slot_killed_d[i] = slot_killed_q[i] || slot_covered[i];
    end
  end

  // Mark every covered walk, by walk context and by MSHR, from its acceptance to its reuse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_killed_q <= '0;
      walk_killed_q <= '0;
      fill_q <= 1'b0;
      fill_index_q <= '0;
    end else begin
      slot_killed_q <= slot_killed_d;
      for (int i = 0; i < WALK_CTX; i++) begin
        if (slot_covered[i]) walk_killed_q[ctx_q[i].mshr] <= 1'b1;
      end
      if (req_accept) begin
        slot_killed_q[alloc_index] <= req_covered;
        walk_killed_q[l2_ptw_req.mshr] <= req_covered;
      end
      fill_q <= wcache_fill;
      fill_index_q <= beat_index;
    end
  end

endmodule
