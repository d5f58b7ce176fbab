// Nofill marks of a fence start, bound into the L2

module zt_l2tlb_mark_formal
  import zt_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          fence_start,
    input zt_fence_t                     fence,
    input zt_l2_op_t                     op_l0,
    input zt_l2_op_t                     op_l1,
    input zt_l2_op_t                     op_l2,
    input zt_l2_op_t                     op_l3,
    input logic                          alloc_l3,
    input zt_mshr_id_t                   free_id,
    input logic                          walk_load,
    input zt_mshr_id_t                   walk_id,
    input logic                          walk_xfer,
    input logic         [L2_MSHRS-1:0]   mshr_valid,
    input logic         [L2_MSHRS-1:0]   mshr_nofill,
    input logic         [L2_MSHRS-1:0]   mshr_virt,
    input zt_vpn_t      [L2_MSHRS-1:0]   mshr_vpn,
    input zt_ctx_t      [L2_MSHRS-1:0]   mshr_ctx,
    input zt_walk_req_t                  l2_ptw_req,
    input logic                          fill_l3,
    input zt_l2_rsp_t                    dtlb_rsp_d,
    input zt_l2_rsp_t                    itlb_rsp_d
);

  // Reference marks: set when a fence start covers the slot, MSHR or request
  logic [3:1] slot_marked_q;
  logic [L2_MSHRS-1:0] mshr_marked_q;
  logic req_marked_q;
  logic [L2_MSHRS-1:0] mshr_covered;
  logic [3:0] slot_covered;
  logic req_covered;
  logic alloc_marked;
  logic started_q = 1'b0;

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

  always_ff @(posedge clk) started_q <= 1'b1;

  // Find what a fence start covers in this cycle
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
  end

  // Carry the marks with the slots, into new MSHRs and into the walk request
  always_ff @(posedge clk) begin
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

  // Mark every covered slot, MSHR and waiting walk request nofill
  always_comb begin
    if (started_q && rst_n) begin
      if (slot_marked_q[1]) assert (op_l1.nofill);
      if (slot_marked_q[2]) assert (op_l2.nofill);
      if (slot_marked_q[3]) assert (op_l3.nofill);
      for (int i = 0; i < L2_MSHRS; i++) begin
        if (mshr_valid[i] && mshr_marked_q[i]) assert (mshr_nofill[i]);
      end
      if (l2_ptw_req.valid && req_marked_q) assert (l2_ptw_req.nofill);
    end
  end

  // Fill nothing marked, and answer the L1s for it only with nofill
  always_comb begin
    if (started_q && rst_n && op_l3.valid) begin
      if ((op_l3.kind == L2OP_FILL) && mshr_valid[op_l3.mshr] && mshr_marked_q[op_l3.mshr]) begin
        assert (!fill_l3);
        if (dtlb_rsp_d.valid) assert (dtlb_rsp_d.nofill);
        if (itlb_rsp_d.valid) assert (itlb_rsp_d.nofill);
      end
      if ((op_l3.kind == L2OP_LOOKUP) && alloc_marked) begin
        if (dtlb_rsp_d.valid) assert (dtlb_rsp_d.nofill);
        if (itlb_rsp_d.valid) assert (itlb_rsp_d.nofill);
      end
    end
  end

  // Reach a marked slot at L3, a marked MSHR and a marked fill
  always_comb begin
    if (started_q && rst_n) begin
      cover (slot_marked_q[3] && op_l3.valid && (op_l3.kind == L2OP_LOOKUP));
      cover (mshr_covered != '0);
      cover (op_l3.valid && (op_l3.kind == L2OP_FILL) && mshr_valid[op_l3.mshr] &&
             mshr_marked_q[op_l3.mshr]);
    end
  end

endmodule

bind zt_l2tlb zt_l2tlb_mark_formal u_mark_formal (
    .clk        (clk),
    .rst_n      (rst_n),
    .fence_start(fence_start),
    .fence      (fence_l2_req.fence),
    .op_l0      (op_l0),
    .op_l1      (op_l1),
    .op_l2      (op_l2),
    .op_l3      (op_l3),
    .alloc_l3   (alloc_l3),
    .free_id    (u_mshr.free_id),
    .walk_load  (u_mshr.walk_load),
    .walk_id    (u_mshr.walk_id),
    .walk_xfer  (u_mshr.walk_xfer),
    .mshr_valid (mshr_valid),
    .mshr_nofill(mshr_nofill),
    .mshr_virt  (mshr_virt),
    .mshr_vpn   (mshr_vpn),
    .mshr_ctx   (mshr_ctx),
    .l2_ptw_req (l2_ptw_req),
    .fill_l3    (fill_l3),
    .dtlb_rsp_d (dtlb_rsp_d),
    .itlb_rsp_d (itlb_rsp_d)
);
