// L2 walk-kill assertions, bound into the L2

module zt_l2tlb_l3_checker
  import zt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input zt_l2_op_t                    op_l0,
    input zt_l2_op_t                    op_l1,
    input zt_l2_op_t                    op_l2,
    input zt_l2_op_t                    op_l3,
    input logic                         fence_start,
    input zt_fence_t                    fence,
    input logic                         alloc_l3,
    input zt_mshr_id_t                  free_id,
    input logic                         walk_load,
    input zt_mshr_id_t                  walk_id,
    input logic                         walk_xfer,
    input logic         [L2_MSHRS-1:0]  mshr_valid,
    input logic         [L2_MSHRS-1:0]  mshr_nofill,
    input logic         [L2_MSHRS-1:0]  mshr_virt,
    input zt_vpn_t      [L2_MSHRS-1:0]  mshr_vpn,
    input zt_ctx_t      [L2_MSHRS-1:0]  mshr_ctx,
    input zt_walk_rsp_t [L2_MSHRS-1:0]  mshr_result,
    input zt_walk_req_t                 l2_ptw_req,
    input logic                         fill_l3,
    input zt_l2_rsp_t                   dtlb_rsp_d,
    input zt_l2_rsp_t                   itlb_rsp_d
);

  logic fill_slot;
  logic killed;
  logic reset_seen;
  logic [L2_MSHRS-1:0] mshr_covered;
  logic fill_marked;
  logic lookup_marked;
  logic [3:1] slot_marked_q;
  logic [L2_MSHRS-1:0] mshr_marked_q;
  logic req_marked_q;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Kill a slot's walk by its own mark, its MSHR's, its result's or a fence starting now
  assign fill_slot = op_l3.valid && (op_l3.kind == L2OP_FILL);
  assign killed = op_l3.nofill || mshr_nofill[op_l3.mshr] || mshr_result[op_l3.mshr].nofill ||
      (fence_start && zt_fence_hits_ctx(fence, op_l3.virt, op_l3.vmid, op_l3.asid));

  // Walk-kill rule: no killed result lands in the L2, and the L1s get it marked nofill
  a_kill_no_l2_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_l3 |-> fill_slot && !killed)
  else $error("L2 filled from a killed walk, MSHR %0d", op_l3.mshr);

  a_kill_marked_to_l1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_slot && killed |-> (!dtlb_rsp_d.valid || dtlb_rsp_d.nofill) &&
          (!itlb_rsp_d.valid || itlb_rsp_d.nofill))
  else $error("killed walk result of MSHR %0d sent to an L1 without nofill", op_l3.mshr);

  // Track the marks a fence start owes to slots, MSHRs and the walk request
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
  a_slot_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!slot_marked_q[1] || op_l1.nofill) && (!slot_marked_q[2] || op_l2.nofill) &&
      (!slot_marked_q[3] || op_l3.nofill))
  else $error("zt_l2tlb: pipeline slot covered by a fence start is not marked nofill");

  a_mshr_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (mshr_valid & mshr_marked_q & ~mshr_nofill) == '0)
  else $error("zt_l2tlb: MSHR covered by a fence start is not marked nofill");

  a_walk_req_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      l2_ptw_req.valid && req_marked_q |-> l2_ptw_req.nofill)
  else $error("zt_l2tlb: walk request of MSHR %0d covered by a fence start without nofill",
              l2_ptw_req.mshr);

  // Fill nothing marked, and answer the L1s for it only with nofill
  a_marked_no_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_marked |-> !fill_l3 && (!dtlb_rsp_d.valid || dtlb_rsp_d.nofill) &&
          (!itlb_rsp_d.valid || itlb_rsp_d.nofill))
  else $error("zt_l2tlb: fill of marked MSHR %0d not killed", op_l3.mshr);

  a_marked_lookup_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lookup_marked |->
          (!dtlb_rsp_d.valid || dtlb_rsp_d.nofill) && (!itlb_rsp_d.valid || itlb_rsp_d.nofill))
  else $error("zt_l2tlb: lookup covered by a fence start answered without nofill");

endmodule

bind zt_l2tlb zt_l2tlb_l3_checker u_l3_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .op_l0      (op_l0),
    .op_l1      (op_l1),
    .op_l2      (op_l2),
    .op_l3      (op_l3),
    .fence_start(fence_start),
    .fence      (fence_l2_req.fence),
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
    .mshr_result(mshr_result),
    .l2_ptw_req (l2_ptw_req),
    .fill_l3    (fill_l3),
    .dtlb_rsp_d (dtlb_rsp_d),
    .itlb_rsp_d (itlb_rsp_d)
);
