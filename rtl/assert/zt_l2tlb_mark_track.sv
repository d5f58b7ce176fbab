// L2 nofill mark tracking for checkers

module zt_l2tlb_mark_track
  import zt_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        fence_start,
    input  zt_fence_t                   fence,
    input  zt_l2_op_t                   op_l0,
    input  zt_l2_op_t                   op_l1,
    input  zt_l2_op_t                   op_l2,
    input  zt_l2_op_t                   op_l3,
    input  logic                        alloc_l3,
    input  zt_mshr_id_t                 free_id,
    input  logic                        walk_load,
    input  zt_mshr_id_t                 walk_id,
    input  logic                        walk_xfer,
    input  logic         [L2_MSHRS-1:0] mshr_valid,
    input  logic         [L2_MSHRS-1:0] mshr_virt,
    input  zt_vpn_t      [L2_MSHRS-1:0] mshr_vpn,
    input  zt_ctx_t      [L2_MSHRS-1:0] mshr_ctx,
    input  zt_walk_req_t                l2_ptw_req,
    output logic         [L2_MSHRS-1:0] mshr_covered,
    output logic                        fill_marked,
    output logic                        lookup_marked,
    output logic         [         3:1] slot_marked_q,
    output logic         [L2_MSHRS-1:0] mshr_marked_q,
    output logic                        req_marked_q
);

  logic [3:0] slot_covered;
  logic req_covered;
  logic alloc_marked;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic op_covered(input zt_fence_t fence_in, input zt_l2_op_t op);
    return zt_fence_hits_walk(fence_in, op.virt, op.vmid, op.asid, op.vpn,
                              zt_ctx_root_size(op.ctx, op.virt));
  endfunction

  function automatic logic key_covered(input zt_fence_t fence_in, input logic virt,
                                       input zt_vpn_t vpn, input zt_ctx_t ctx);
    return zt_fence_hits_walk(fence_in, virt, zt_ctx_vmid(ctx, virt), zt_ctx_asid(ctx, virt),
                              vpn, zt_ctx_root_size(ctx, virt));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Find what a fence start covers in this cycle, and the marked fills and lookups at L3
  always_comb begin
    slot_covered[0] = fence_start && op_covered(fence, op_l0);
    slot_covered[1] = fence_start && op_covered(fence, op_l1);
    slot_covered[2] = fence_start && op_covered(fence, op_l2);
    slot_covered[3] = fence_start && op_covered(fence, op_l3);
    for (int i = 0; i < L2_MSHRS; i++) begin
      mshr_covered[i] = fence_start && mshr_valid[i] &&
          key_covered(fence, mshr_virt[i], mshr_vpn[i], mshr_ctx[i]);
    end
    req_covered = fence_start && key_covered(fence, l2_ptw_req.virt, l2_ptw_req.vpn,
                                             l2_ptw_req.ctx);
    alloc_marked = slot_marked_q[3] || slot_covered[3];
    fill_marked = op_l3.valid && (op_l3.kind == L2OP_FILL) && mshr_valid[op_l3.mshr] &&
        mshr_marked_q[op_l3.mshr];
    lookup_marked = op_l3.valid && (op_l3.kind == L2OP_LOOKUP) && alloc_marked;
  end

  // Carry the marks with the slots, into new MSHRs and into the walk request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_marked_q <= '0;
      mshr_marked_q <= '0;
      req_marked_q  <= 1'b0;
    end else begin
      slot_marked_q[1] <= slot_covered[0];
      slot_marked_q[2] <= slot_marked_q[1] || slot_covered[1];
      slot_marked_q[3] <= slot_marked_q[2] || slot_covered[2];
      for (int i = 0; i < L2_MSHRS; i++) begin
        if (alloc_l3 && (free_id == zt_mshr_id_t'(i))) mshr_marked_q[i] <= alloc_marked;
        else mshr_marked_q[i] <= mshr_marked_q[i] || mshr_covered[i];
      end
      if (walk_load) begin
        req_marked_q <= mshr_marked_q[walk_id] || mshr_covered[walk_id];
      end else if (walk_xfer) begin
        req_marked_q <= 1'b0;
      end else if (l2_ptw_req.valid) begin
        req_marked_q <= req_marked_q || req_covered;
      end
    end
  end

endmodule
