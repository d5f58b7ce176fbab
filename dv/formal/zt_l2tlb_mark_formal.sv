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

  logic [L2_MSHRS-1:0] mshr_covered;
  logic fill_marked;
  logic lookup_marked;
  logic [3:1] slot_marked_q;
  logic [L2_MSHRS-1:0] mshr_marked_q;
  logic req_marked_q;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  // Track the slots, MSHRs and walk request a fence start covers, as the L3 checker does
  zt_l2tlb_mark_track u_mark_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .fence_start  (fence_start),
      .fence        (fence),
      .op_l0        (op_l0),
      .op_l1        (op_l1),
      .op_l2        (op_l2),
      .op_l3        (op_l3),
      .alloc_l3     (alloc_l3),
      .free_id      (free_id),
      .walk_load    (walk_load),
      .walk_id      (walk_id),
      .walk_xfer    (walk_xfer),
      .mshr_valid   (mshr_valid),
      .mshr_virt    (mshr_virt),
      .mshr_vpn     (mshr_vpn),
      .mshr_ctx     (mshr_ctx),
      .l2_ptw_req   (l2_ptw_req),
      .mshr_covered (mshr_covered),
      .fill_marked  (fill_marked),
      .lookup_marked(lookup_marked),
      .slot_marked_q(slot_marked_q),
      .mshr_marked_q(mshr_marked_q),
      .req_marked_q (req_marked_q)
  );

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
    if (started_q && rst_n && fill_marked) begin
      assert (!fill_l3);
      if (dtlb_rsp_d.valid) assert (dtlb_rsp_d.nofill);
      if (itlb_rsp_d.valid) assert (itlb_rsp_d.nofill);
    end
    if (started_q && rst_n && lookup_marked) begin
      if (dtlb_rsp_d.valid) assert (dtlb_rsp_d.nofill);
      if (itlb_rsp_d.valid) assert (itlb_rsp_d.nofill);
    end
  end

  // Reach a marked slot at L3, a marked MSHR and a marked fill
  always_comb begin
    if (started_q && rst_n) begin
      cover (slot_marked_q[3] && op_l3.valid && (op_l3.kind == L2OP_LOOKUP));
      cover (mshr_covered != '0);
      cover (fill_marked);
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
