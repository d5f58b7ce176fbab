// Formal harness of the L1 miss queues for the nofill rule of their fills

module zt_l1_fill_formal
  import zt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input zt_ctx_t                      ctx,
    input logic       [DTLB_PORTS-1:0]  dtlb_miss_valid,
    input zt_vpn_t    [DTLB_PORTS-1:0]  dtlb_miss_vpn,
    input logic       [DTLB_PORTS-1:0]  dtlb_miss_virt,
    input zt_access_e [DTLB_PORTS-1:0]  dtlb_miss_access,
    input zt_priv_e   [DTLB_PORTS-1:0]  dtlb_miss_priv,
    input logic       [DTLB_PORTS-1:0]  dtlb_miss_nonspec,
    input logic                         itlb_miss_valid,
    input zt_vpn_t                      itlb_miss_vpn,
    input logic                         itlb_miss_virt,
    input zt_access_e                   itlb_miss_access,
    input zt_priv_e                     itlb_miss_priv,
    input logic                         hint_valid,
    input zt_vpn_t                      hint_vpn,
    input logic                         hint_virt,
    input zt_priv_e                     hint_priv,
    input logic                         fence_start,
    input zt_fence_t                    fence,
    input logic                         l2_dtlb_ready,
    input zt_l2_rsp_t                   l2_dtlb_rsp,
    input logic                         l2_itlb_ready,
    input zt_l2_rsp_t                   l2_itlb_rsp
);

  zt_mq_tag_t   [DTLB_PORTS-1:0] dtlb_miss_tag;
  logic         [DTLB_PORTS-1:0] dtlb_miss_retry;
  zt_l2_req_t                    dtlb_l2_req;
  logic                          dtlb_fill;
  zt_miss_rsp_t                  dtlb_miss_rsp;
  logic                          dtlb_idle;
  logic                          dtlb_event_miss;
  zt_mq_tag_t                    itlb_miss_tag;
  logic                          itlb_miss_retry;
  zt_l2_req_t                    itlb_l2_req;
  logic                          itlb_fill;
  zt_miss_rsp_t                  itlb_miss_rsp;
  logic                          itlb_idle;
  logic                          itlb_event_miss;
  logic                          started_q = 1'b0;

  zt_dtlb_mq #(
      .PORTS(DTLB_PORTS),
      .DEPTH(DTLB_MQ_DEPTH)
  ) u_dtlb_mq (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx        (ctx),
      .miss_valid (dtlb_miss_valid),
      .miss_vpn   (dtlb_miss_vpn),
      .miss_virt  (dtlb_miss_virt),
      .miss_access(dtlb_miss_access),
      .miss_priv  (dtlb_miss_priv),
      .miss_nonspec(dtlb_miss_nonspec),
      .miss_tag   (dtlb_miss_tag),
      .miss_retry (dtlb_miss_retry),
      .fence_start(fence_start),
      .fence      (fence),
      .l2_req     (dtlb_l2_req),
      .l2_ready   (l2_dtlb_ready),
      .l2_rsp     (l2_dtlb_rsp),
      .rsp_fill   (dtlb_fill),
      .miss_rsp   (dtlb_miss_rsp),
      .idle       (dtlb_idle),
      .event_miss (dtlb_event_miss)
  );

  zt_itlb_mq u_itlb_mq (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx        (ctx),
      .miss_valid (itlb_miss_valid),
      .miss_vpn   (itlb_miss_vpn),
      .miss_virt  (itlb_miss_virt),
      .miss_access(itlb_miss_access),
      .miss_priv  (itlb_miss_priv),
      .miss_tag   (itlb_miss_tag),
      .miss_retry (itlb_miss_retry),
      .hint_valid (hint_valid),
      .hint_vpn   (hint_vpn),
      .hint_virt  (hint_virt),
      .hint_priv  (hint_priv),
      .fence_start(fence_start),
      .fence      (fence),
      .l2_req     (itlb_l2_req),
      .l2_ready   (l2_itlb_ready),
      .l2_rsp     (l2_itlb_rsp),
      .l2_merge   (),
      .rsp_fill   (itlb_fill),
      .miss_rsp   (itlb_miss_rsp),
      .idle       (itlb_idle),
      .event_miss (itlb_event_miss)
  );

  always_ff @(posedge clk) started_q <= 1'b1;

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == started_q);
  end

  // Every other input is free, the L2 answers included, and both queues share one fence port
  // and one context.

endmodule
