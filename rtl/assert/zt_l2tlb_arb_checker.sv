// L2 TLB arbiter assertions

// The checker reads a few fields of each request struct
/* verilator lint_off UNUSEDSIGNAL */
module zt_l2tlb_arb_checker
  import zt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input zt_l2_req_t   dtlb_l2_req,
    input logic         l2_dtlb_ready,
    input zt_l2_req_t   itlb_l2_req,
    input logic         l2_itlb_ready,
    input zt_pref_req_t pref_l2_req,
    input logic         l2_pref_ready,
    input logic         fence_step,
    input logic         grant_fence,
    input logic         fill_pending,
    input logic         grant_fill,
    input logic         write_slot,
    input logic         demand_ok,
    input logic         pref_ok,
    input logic         open,
    input logic         fence_turn_q
);
  /* verilator lint_on UNUSEDSIGNAL */

  logic checks_off;
  logic [2:0] grants;

  // Hold the checks off until a reset has been seen, because the start state is random
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checks_off = !rst_n || !reset_seen;
  assign grants = 3'(grant_fill) + 3'(grant_fence) + 3'(l2_dtlb_ready) + 3'(l2_itlb_ready) +
      3'(l2_pref_ready);

  // One slot, one owner
  a_one_grant :
  assert property (@(posedge clk) disable iff (checks_off) grants <= 3'd1)
  else $error("zt_l2tlb_arb: %0d grants in one slot", grants);

  a_write_slot :
  assert property (@(posedge clk) disable iff (checks_off) write_slot |-> grants == 3'd0)
  else $error("zt_l2tlb_arb: a grant in the slot of a fill write");

  // Ready only toward a valid request, with the ports open
  a_ready_dtlb :
  assert property (@(posedge clk) disable iff (checks_off)
      l2_dtlb_ready |-> dtlb_l2_req.valid && open && demand_ok)
  else $error("zt_l2tlb_arb: DTLB ready without request or MSHR");

  a_ready_itlb :
  assert property (@(posedge clk) disable iff (checks_off)
      l2_itlb_ready |-> itlb_l2_req.valid && open && demand_ok)
  else $error("zt_l2tlb_arb: ITLB ready without request or MSHR");

  a_ready_pref :
  assert property (@(posedge clk) disable iff (checks_off)
      l2_pref_ready |-> pref_l2_req.valid && open && pref_ok)
  else $error("zt_l2tlb_arb: prefetch ready without request or MSHR");

  // Fills go ahead of fence steps and lookups
  a_fill_first :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_pending && !write_slot |-> grant_fill)
  else $error("zt_l2tlb_arb: a waiting fill lost its slot");

  // A fence step passed over by demand takes the next free slot
  a_fence_turn :
  assert property (@(posedge clk) disable iff (checks_off)
      fence_step && (l2_dtlb_ready || l2_itlb_ready) |=> fence_turn_q)
  else $error("zt_l2tlb_arb: fence step lost its turn");

  a_fence_served :
  assert property (@(posedge clk) disable iff (checks_off)
      fence_step && fence_turn_q && !write_slot && !fill_pending |-> grant_fence)
  else $error("zt_l2tlb_arb: fence step waited on its turn");

  // Prefetch probes only in slots that nothing else wants
  a_pref_last :
  assert property (@(posedge clk) disable iff (checks_off)
      l2_pref_ready |-> !fence_step && !((dtlb_l2_req.valid || itlb_l2_req.valid) && demand_ok))
  else $error("zt_l2tlb_arb: prefetch probe ahead of demand or fence");

endmodule

bind zt_l2tlb_arb zt_l2tlb_arb_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .dtlb_l2_req  (dtlb_l2_req),
    .l2_dtlb_ready(l2_dtlb_ready),
    .itlb_l2_req  (itlb_l2_req),
    .l2_itlb_ready(l2_itlb_ready),
    .pref_l2_req  (pref_l2_req),
    .l2_pref_ready(l2_pref_ready),
    .fence_step   (fence_step),
    .grant_fence  (grant_fence),
    .fill_pending (fill_pending),
    .grant_fill   (grant_fill),
    .write_slot   (write_slot),
    .demand_ok    (demand_ok),
    .pref_ok      (pref_ok),
    .open         (open),
    .fence_turn_q (fence_turn_q)
);
