// Formal miter of the DTLB miss queue and a faulty copy

module zt_dtlb_mq_fault_formal
  import zt_pkg::*;
#(
    localparam int unsigned PORTS = DTLB_PORTS,
    localparam int unsigned DEPTH = DTLB_MQ_DEPTH
) (
    input logic                         clk,
    input logic                         rst_n,
    input zt_ctx_t                      ctx,
    input logic       [PORTS-1:0]       miss_valid,
    input zt_vpn_t    [PORTS-1:0]       miss_vpn,
    input logic       [PORTS-1:0]       miss_virt,
    input zt_access_e [PORTS-1:0]       miss_access,
    input zt_priv_e   [PORTS-1:0]       miss_priv,
    input logic       [PORTS-1:0]       miss_nonspec,
    input logic                         fence_start,
    input zt_fence_t                    fence,
    input logic                         l2_ready,
    input zt_l2_rsp_t                   l2_rsp
);

  zt_mq_tag_t   [PORTS-1:0] ref_miss_tag;
  logic         [PORTS-1:0] ref_miss_retry;
  zt_l2_req_t               ref_l2_req;
  logic                     ref_rsp_fill;
  zt_miss_rsp_t             ref_miss_rsp;
  logic                     ref_idle;
  logic                     ref_event_miss;
  zt_mq_tag_t   [PORTS-1:0] fault_miss_tag;
  logic         [PORTS-1:0] fault_miss_retry;
  zt_l2_req_t               fault_l2_req;
  logic                     fault_rsp_fill;
  zt_miss_rsp_t             fault_miss_rsp;
  logic                     fault_idle;
  logic                     fault_event_miss;
  logic         [DEPTH-1:0] taken_q;
  logic         [DEPTH-1:0] taking;
  logic         [DEPTH-1:0] waiters;
  logic                     started_q = 1'b0;

  zt_dtlb_mq #(
      .PORTS(PORTS),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx        (ctx),
      .miss_valid (miss_valid),
      .miss_vpn   (miss_vpn),
      .miss_virt  (miss_virt),
      .miss_access(miss_access),
      .miss_priv  (miss_priv),
      .miss_nonspec(miss_nonspec),
      .miss_tag   (ref_miss_tag),
      .miss_retry (ref_miss_retry),
      .fence_start(fence_start),
      .fence      (fence),
      .l2_req     (ref_l2_req),
      .l2_ready   (l2_ready),
      .l2_rsp     (l2_rsp),
      .rsp_fill   (ref_rsp_fill),
      .miss_rsp   (ref_miss_rsp),
      .idle       (ref_idle),
      .event_miss (ref_event_miss)
  );

  zt_dtlb_mq_fault #(
      .PORTS(PORTS),
      .DEPTH(DEPTH)
  ) u_fault (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx        (ctx),
      .miss_valid (miss_valid),
      .miss_vpn   (miss_vpn),
      .miss_virt  (miss_virt),
      .miss_access(miss_access),
      .miss_priv  (miss_priv),
      .miss_nonspec(miss_nonspec),
      .miss_tag   (fault_miss_tag),
      .miss_retry (fault_miss_retry),
      .fence_start(fence_start),
      .fence      (fence),
      .l2_req     (fault_l2_req),
      .l2_ready   (l2_ready),
      .l2_rsp     (l2_rsp),
      .rsp_fill   (fault_rsp_fill),
      .miss_rsp   (fault_miss_rsp),
      .idle       (fault_idle),
      .event_miss (fault_event_miss)
  );

  always_ff @(posedge clk) started_q <= 1'b1;

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == started_q);
  end

  // Track the tags whose requests the L2 has taken and not answered
  assign waiters = l2_rsp.valid ? l2_rsp.waiters[DEPTH-1:0] : '0;
  assign taking  = (ref_l2_req.valid && l2_ready) ? DEPTH'(1) << ref_l2_req.tag : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_q <= '0;
    else taken_q <= (taken_q | taking) & ~waiters;
  end

  // Answer only taken requests, each once, as the DTLB checker requires. An answer may come in
  // the cycle its request is taken. Every other input is free.
  always_comb begin
    if (started_q && rst_n) assume ((waiters & ~(taken_q | taking)) == '0);
  end

  // Give the same outputs from both queues
  always_comb begin
    if (started_q && rst_n) begin
      assert (fault_miss_tag == ref_miss_tag);
      assert (fault_miss_retry == ref_miss_retry);
      assert (fault_l2_req == ref_l2_req);
      assert (fault_rsp_fill == ref_rsp_fill);
      assert (fault_miss_rsp == ref_miss_rsp);
      assert (fault_idle == ref_idle);
      assert (fault_event_miss == ref_event_miss);
    end
  end

  // Hold equal state in both queues, apart from the nofill flags of free entries. These and
  // the rules of the unchanged queue below make the proof inductive.
  always_comb begin
    if (started_q && rst_n) begin
      assert (u_fault.ctx_prev_q == u_ref.ctx_prev_q);
      assert (u_fault.valid_q == u_ref.valid_q);
      assert (u_fault.sent_q == u_ref.sent_q);
      assert (u_fault.answered_q == u_ref.answered_q);
      assert (u_fault.open_q == u_ref.open_q);
      assert (((u_fault.nofill_q ^ u_ref.nofill_q) & u_ref.valid_q) == '0);
      assert (u_fault.cooldown_q == u_ref.cooldown_q);
      assert (u_fault.key_q == u_ref.key_q);
      assert (u_fault.staged_key_q == u_ref.staged_key_q);
      assert (u_fault.staged_miss_q == u_ref.staged_miss_q);
      assert (u_fault.plan_slot_q == u_ref.plan_slot_q);
      assert (u_fault.count_plan_q == u_ref.count_plan_q);
      assert (u_fault.ctx_q == u_ref.ctx_q);
      assert (u_fault.answer_q == u_ref.answer_q);
      assert (u_fault.free_next_q == u_ref.free_next_q);
      assert (u_fault.req_q == u_ref.req_q);
      assert (u_fault.req_ptr_q == u_ref.req_ptr_q);
      assert (u_fault.drain_ptr_q == u_ref.drain_ptr_q);
      assert (u_fault.miss_rsp_q == u_ref.miss_rsp_q);
      assert (u_fault.event_count_q == u_ref.event_count_q);
      assert (u_fault.event_miss_q == u_ref.event_miss_q);
    end
  end

  // List the first free entries of the held and cooling ones, as the DTLB checker does. The
  // staged slots come from the plans and the free list from the count, so the induction needs
  // the list in this order.
  logic [PORTS-1:0][DEPTH-1:0] free_expect;

  always_comb begin
    logic [DEPTH-1:0] busy;
    busy = u_ref.entry_valid | u_ref.cooldown_q;
    free_expect = '0;
    for (int unsigned k = 0; k < PORTS; k++) begin
      logic found;
      found = 1'b0;
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (!found && !busy[e]) begin
          free_expect[k][e] = 1'b1;
          found = 1'b1;
        end
      end
      busy |= free_expect[k];
    end
  end

  // Keep open, answered and taken entries held, the request on the channel waiting, the
  // entries staged from the last cycle free before it, and the free list in order
  always_comb begin
    if (started_q && rst_n) begin
      assert ((u_ref.entry_open & ~(u_ref.entry_valid & ~u_ref.answered_q)) == '0);
      assert ((u_ref.answered_q & ~(u_ref.entry_valid & u_ref.entry_sent)) == '0);
      assert ((taken_q & ~(u_ref.entry_valid & u_ref.entry_sent & ~u_ref.answered_q)) == '0);
      assert ((u_ref.staged_any & (u_ref.valid_q | u_ref.cooldown_q | u_ref.answered_q)) == '0);
      assert (u_ref.free_slot == free_expect);
      if (ref_l2_req.valid) begin
        assert (u_ref.entry_valid[ref_l2_req.tag] && u_ref.entry_sent[ref_l2_req.tag]);
        assert (!u_ref.answered_q[ref_l2_req.tag] && !taken_q[ref_l2_req.tag]);
      end
    end
  end

  // Reach a fault that changes the cover or the flags, and a fill, so the miter is not vacuous
  always_comb begin
    if (started_q && rst_n) begin
      cover (u_fault.fence_covered != u_ref.fence_covered);
      cover ((u_fault.nofill_q ^ u_ref.nofill_q) != '0);
      cover (ref_rsp_fill && (waiters != '0) && ((u_fault.nofill_q ^ u_ref.nofill_q) != '0));
    end
  end

endmodule
