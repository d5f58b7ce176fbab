// Walk-kill rule, bound into the walker

module zt_ptw_kill_formal
  import zt_pkg::*;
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
    input zt_walk_rsp_t     ptw_l2_rsp,
    input logic [CTX_W-1:0] alloc_index,
    input logic [CTX_W-1:0] step_index,
    input logic [CTX_W-1:0] beat_index,
    input logic             vs_fill_valid,
    input logic             gnode_fill_valid,
    input logic             gleaf_fill_valid,
    input logic             fill_cancel
);

  localparam int unsigned MSHRS = 2 ** MSHR_W;

  // context of a walk, as far as the fence filters see it
  typedef struct packed {
    logic virt;
    zt_vmid_t vmid;
    zt_asid_t asid;
  } walk_key_t;

  logic req_accept;
  walk_key_t req_key;
  logic req_covered;
  walk_key_t [WALK_CTX-1:0] slot_key_q;
  logic [WALK_CTX-1:0] slot_killed_q;
  logic [WALK_CTX-1:0] slot_killed_d;
  walk_key_t [MSHRS-1:0] walk_key_q;
  logic [MSHRS-1:0] walk_killed_q;
  logic [MSHRS-1:0] walk_killed_d;
  logic fill_q;
  logic [CTX_W-1:0] fill_index_q;
  logic started_q = 1'b0;

  function automatic logic covers(input zt_fence_req_t kill, input walk_key_t key);
    return kill.valid && zt_fence_hits_ctx(kill.fence, key.virt, key.vmid, key.asid);
  endfunction

  assign req_accept = l2_ptw_req.valid && (l2_ptw_req.prefetch ? ptw_l2_pref_ready : ptw_l2_ready);
  assign req_key = '{
      virt: l2_ptw_req.virt,
      vmid: zt_ctx_vmid(l2_ptw_req.ctx, l2_ptw_req.virt),
      asid: zt_ctx_asid(l2_ptw_req.ctx, l2_ptw_req.virt)
  };
  assign req_covered = covers(fence_ptw_kill, req_key);

  // Mark every walk that a kill covers, from its acceptance to its reuse
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      slot_killed_d[i] = slot_killed_q[i] || covers(fence_ptw_kill, slot_key_q[i]);
    end
    for (int m = 0; m < MSHRS; m++) begin
      walk_killed_d[m] = walk_killed_q[m] || covers(fence_ptw_kill, walk_key_q[m]);
    end
  end

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      slot_killed_q <= '0;
      walk_killed_q <= '0;
      fill_q <= 1'b0;
    end else begin
      slot_killed_q <= slot_killed_d;
      walk_killed_q <= walk_killed_d;
      if (req_accept) begin
        slot_key_q[alloc_index] <= req_key;
        slot_killed_q[alloc_index] <= req_covered;
        walk_key_q[l2_ptw_req.mshr] <= req_key;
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

  // Reach a cancelled fill and a response of a killed walk
  always_comb begin
    if (started_q && rst_n) begin
      cover (fill_q && slot_killed_d[fill_index_q]);
      cover (ptw_l2_rsp.valid && walk_killed_q[ptw_l2_rsp.mshr]);
      cover (ptw_l2_rsp.valid && !ptw_l2_rsp.nofill);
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
    .ptw_l2_rsp       (ptw_l2_rsp),
    .alloc_index      (alloc_index),
    .step_index       (step_index),
    .beat_index       (beat_index),
    .vs_fill_valid    (vs_fill_valid),
    .gnode_fill_valid (gnode_fill_valid),
    .gleaf_fill_valid (gleaf_fill_valid),
    .fill_cancel      (fill_cancel)
);
