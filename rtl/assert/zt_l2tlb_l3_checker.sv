// L2 fill decision assertions, bound into the L2

module zt_l2tlb_l3_checker
  import zt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input zt_l2_op_t                    op_l3,
    input logic                         fence_start,
    input zt_fence_t                    fence,
    input logic         [L2_MSHRS-1:0]  mshr_nofill,
    input zt_walk_rsp_t [L2_MSHRS-1:0]  mshr_result,
    input logic                         fill_l3,
    input zt_l2_rsp_t                   dtlb_rsp_d,
    input zt_l2_rsp_t                   itlb_rsp_d
);

  logic fill_slot;
  logic killed;
  logic reset_seen;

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

endmodule

bind zt_l2tlb zt_l2tlb_l3_checker u_l3_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .op_l3      (op_l3),
    .fence_start(fence_start),
    .fence      (fence_l2_req.fence),
    .mshr_nofill(mshr_nofill),
    .mshr_result(mshr_result),
    .fill_l3    (fill_l3),
    .dtlb_rsp_d (dtlb_rsp_d),
    .itlb_rsp_d (itlb_rsp_d)
);
