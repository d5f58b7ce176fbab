// Walk-kill rule, bound into the walker

module zt_ptw_kill_formal
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter int unsigned WALK_CTX = 2,
    localparam int unsigned CTX_W = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input zt_walk_req_t     l2_ptw_req,
    input logic             ptw_l2_ready,
    input logic             ptw_l2_pref_ready,
    input zt_fence_req_t    fence_ptw_kill,
    input logic             ptw_fence_hold,
    input zt_walk_rsp_t     ptw_l2_rsp,
    input walk_ctx_t [WALK_CTX-1:0] ctx_q,
    input logic [CTX_W-1:0] alloc_index,
    input logic [CTX_W-1:0] step_index,
    input logic [CTX_W-1:0] beat_index,
    input logic             vs_fill_valid,
    input logic             gnode_fill_valid,
    input logic             gleaf_fill_valid,
    input logic             fill_cancel
);

  localparam int unsigned MSHRS = 2 ** MSHR_W;

  logic req_accept;
  logic req_covered;
  logic [WALK_CTX-1:0] slot_covered;
  logic [WALK_CTX-1:0] slot_killed_q;
  logic [WALK_CTX-1:0] slot_killed_d;
  logic [MSHRS-1:0] walk_killed_q;
  logic fill_q;
  logic [CTX_W-1:0] fill_index_q;
  logic started_q = 1'b0;

  assign req_accept = l2_ptw_req.valid && (l2_ptw_req.prefetch ? ptw_l2_pref_ready : ptw_l2_ready);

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
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      slot_killed_q <= '0;
      walk_killed_q <= '0;
      fill_q <= 1'b0;
    end else begin
      slot_killed_q <= slot_killed_d;
      for (int i = 0; i < WALK_CTX; i++) begin
        if (slot_covered[i]) walk_killed_q[ctx_q[i].mshr] <= 1'b1;
      end
      if (req_accept) begin
        slot_killed_q[alloc_index] <= req_covered;
        walk_killed_q[l2_ptw_req.mshr] <= req_covered;
      end
      fill_q <= vs_fill_valid || gnode_fill_valid || gleaf_fill_valid;
      fill_index_q <= beat_index;
    end
  end

  // Write no walk cache from a killed walk, up to the cycle of the write
  always_comb begin
    if (started_q && rst_n && fill_q) assert (fill_cancel || !slot_killed_d[fill_index_q]);
  end

  // Send no fillable result of a killed walk to the L2
  always_comb begin
    if (started_q && rst_n && ptw_l2_rsp.valid && walk_killed_q[ptw_l2_rsp.mshr]) begin
      assert (ptw_l2_rsp.nofill);
    end
  end

  // Reach a cancelled fill, a response of a killed walk, an address kill and a held fence
  always_comb begin
    if (started_q && rst_n) begin
      cover (fill_q && slot_killed_d[fill_index_q]);
      cover (ptw_l2_rsp.valid && walk_killed_q[ptw_l2_rsp.mshr]);
      cover (ptw_l2_rsp.valid && !ptw_l2_rsp.nofill);
      cover (fence_ptw_kill.valid && zt_fence_va_filter(fence_ptw_kill.fence) &&
             (slot_covered != '0));
      cover (ptw_fence_hold);
    end
  end

endmodule

bind zt_ptw zt_ptw_kill_formal #(
    .WALK_CTX(WALK_CTX)
) u_kill_formal (
    .clk              (clk),
    .rst_n            (rst_n),
    .l2_ptw_req       (l2_ptw_req),
    .ptw_l2_ready     (ptw_l2_ready),
    .ptw_l2_pref_ready(ptw_l2_pref_ready),
    .fence_ptw_kill   (fence_ptw_kill),
    .ptw_fence_hold   (ptw_fence_hold),
    .ptw_l2_rsp       (ptw_l2_rsp),
    .ctx_q            (ctx_q),
    .alloc_index      (alloc_index),
    .step_index       (step_index),
    .beat_index       (beat_index),
    .vs_fill_valid    (vs_fill_valid),
    .gnode_fill_valid (gnode_fill_valid),
    .gleaf_fill_valid (gleaf_fill_valid),
    .fill_cancel      (fill_cancel)
);
