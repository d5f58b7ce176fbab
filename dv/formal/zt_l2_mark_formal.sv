// Formal harness of the L2 for the nofill marks of a fence start

module zt_l2_mark_formal
  import zt_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input zt_l2_req_t       dtlb_l2_req,
    input zt_l2_req_t       itlb_l2_req,
    input zt_pref_req_t     pref_l2_req,
    input logic             ptw_l2_ready,
    input logic             ptw_l2_pref_ready,
    input zt_walk_rsp_t     ptw_l2_rsp,
    input logic             pwr_l2_drain,
    input zt_l2_fence_req_t fence_l2_req
);

  logic             l2_dtlb_ready;
  zt_l2_rsp_t       l2_dtlb_rsp;
  logic             l2_itlb_ready;
  zt_l2_rsp_t       l2_itlb_rsp;
  logic             l2_pref_ready;
  zt_pref_train_t   l2_pref_train;
  zt_walk_req_t     l2_ptw_req;
  zt_walk_promote_t l2_ptw_promote;
  logic [L2_MSHRS-1:0] l2_ptw_kill;
  logic             l2_fence_ready;
  logic             l2_idle;
  logic             l2_event_miss;
  logic             started_q = 1'b0;

  zt_l2tlb u_l2tlb (
      .clk              (clk),
      .rst_n            (rst_n),
      .dtlb_l2_req      (dtlb_l2_req),
      .l2_dtlb_ready    (l2_dtlb_ready),
      .l2_dtlb_rsp      (l2_dtlb_rsp),
      .itlb_l2_req      (itlb_l2_req),
      .l2_itlb_ready    (l2_itlb_ready),
      .l2_itlb_rsp      (l2_itlb_rsp),
      .itlb_l2_merge    ('0),
      .pref_l2_req      (pref_l2_req),
      .l2_pref_ready    (l2_pref_ready),
      .l2_pref_train    (l2_pref_train),
      .l2_ptw_req       (l2_ptw_req),
      .ptw_l2_ready     (ptw_l2_ready),
      .ptw_l2_pref_ready(ptw_l2_pref_ready),
      .l2_ptw_promote   (l2_ptw_promote),
      .l2_ptw_kill      (l2_ptw_kill),
      .ptw_l2_rsp       (ptw_l2_rsp),
      .pwr_l2_drain     (pwr_l2_drain),
      .fence_l2_req     (fence_l2_req),
      .l2_fence_ready   (l2_fence_ready),
      .l2_idle          (l2_idle),
      .l2_event_miss    (l2_event_miss)
  );

  always_ff @(posedge clk) started_q <= 1'b1;

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == started_q);
  end

  // Every other input is free: requests, walk responses, drain and fence steps in any order.

endmodule
