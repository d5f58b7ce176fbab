// L1 instruction TLB

module zt_itlb
  import zt_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    ret_rst_n,
    input logic    ret_hold,
    input logic    ports_open,
    input zt_ctx_t core_itlb_ctx,

    // lookup port, whose non-speculative flag fetches leave unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  zt_lookup_req_t ifu_itlb_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           itlb_ifu_ready,
    output zt_lookup_rsp_t itlb_ifu_rsp,
    output zt_miss_rsp_t   itlb_ifu_miss_rsp,

    // L2 TLB
    output zt_l2_req_t                     itlb_l2_req,
    input  logic                           l2_itlb_ready,
    input  zt_l2_rsp_t                     l2_itlb_rsp,
    output logic       [ITLB_MQ_DEPTH-1:0] itlb_l2_merge,

    // fences and status
    input  zt_l1_fence_t fence_itlb_req,
    output logic         itlb_idle,
    output logic         itlb_event_miss
);

  localparam int unsigned HINT_WINDOW = 64;

  logic lookup_fire;
  zt_regime_t lookup_regime;
  zt_vpn_t lookup_vpn;
  zt_vmid_t lookup_vmid;
  zt_asid_t lookup_asid;
  logic bare;
  logic noncanonical;
  logic gpa_range;
  logic array_hit;
  zt_ppn_t array_ppn;
  logic [1:0] array_pbmt;
  zt_size_e [0:0] array_size;
  zt_check_t array_check;
  logic array_rewalk;
  // Fetches never write, so the array never asks for a non-speculative retry.
  /* verilator lint_off UNUSEDSIGNAL */
  logic array_nonspec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic miss_valid;
  zt_mq_tag_t miss_tag;
  logic miss_retry;
  logic rsp_fill;
  logic rsp_arrive;
  zt_lookup_rsp_t rsp_d;
  zt_lookup_rsp_t rsp_q;

  // next-page hint pipeline
  logic hint_fetch_valid_q;
  logic [VA_W-1:0] hint_fetch_va_q;
  zt_size_e hint_fetch_size_q;
  logic hint_fetch_virt_q;
  zt_priv_e hint_fetch_priv_q;
  logic [VA_W-1:0] hint_page_mask;
  logic hint_near_end;
  logic hint_next_valid_q;
  logic [VA_W-1:0] hint_next_va_q;
  logic hint_next_virt_q;
  zt_priv_e hint_next_priv_q;
  zt_regime_t hint_regime;
  logic hint_translated;
  logic probe_hit;
  logic hint_valid;

  assign itlb_ifu_ready = ports_open;

  // Decode the request
  assign lookup_fire = ifu_itlb_req.valid && ports_open;
  assign lookup_regime = zt_regime(core_itlb_ctx, ifu_itlb_req.virt, ifu_itlb_req.priv);
  assign lookup_vpn = zt_va_vpn(ifu_itlb_req.va);
  assign lookup_vmid = zt_ctx_vmid(core_itlb_ctx, ifu_itlb_req.virt);
  assign lookup_asid = zt_ctx_asid(core_itlb_ctx, ifu_itlb_req.virt);
  assign bare = lookup_regime.bare;
  assign noncanonical = !lookup_regime.s1_bare && !zt_va_canonical(
      ifu_itlb_req.va, lookup_regime.s1_mode
  );
  assign gpa_range = ifu_itlb_req.virt && lookup_regime.s1_bare && !lookup_regime.g_bare &&
      !zt_gpa_in_range(
      ifu_itlb_req.va, lookup_regime.g_mode
  );

  // Find an answer that may fill, from the L2's flops
  assign rsp_arrive = l2_itlb_rsp.valid && !l2_itlb_rsp.nofill &&
      (l2_itlb_rsp.fault.exc == EXC_NONE);

  zt_l1_array #(
      .ENTRIES(ITLB_ENTRIES),
      .PORTS  (1)
  ) u_array (
      .clk               (clk),
      .rst_n             (rst_n),
      .ret_rst_n         (ret_rst_n),
      .ret_hold          (ret_hold),
      .ctx               (core_itlb_ctx),
      .lookup_valid      (lookup_fire),
      .lookup_vpn        (lookup_vpn),
      .lookup_virt       (ifu_itlb_req.virt),
      .lookup_vmid       (lookup_vmid),
      .lookup_asid       (lookup_asid),
      .lookup_regime     (lookup_regime),
      .lookup_access     (ifu_itlb_req.access),
      .lookup_priv       (ifu_itlb_req.priv),
      .lookup_speculative(1'b0),
      .lookup_hit        (array_hit),
      .lookup_ppn        (array_ppn),
      .lookup_pbmt       (array_pbmt),
      .lookup_size       (array_size),
      .lookup_check      (array_check),
      .lookup_rewalk     (array_rewalk),
      .lookup_nonspec    (array_nonspec),
      .probe_vpn         (zt_va_vpn(hint_next_va_q)),
      .probe_virt        (hint_next_virt_q),
      .probe_vmid        (zt_ctx_vmid(core_itlb_ctx, hint_next_virt_q)),
      .probe_asid        (zt_ctx_asid(core_itlb_ctx, hint_next_virt_q)),
      .probe_regime      (hint_regime),
      .probe_hit         (probe_hit),
      .fill_arrive       (rsp_arrive),
      .fill_valid        (rsp_fill),
      .fill_entry        (l2_itlb_rsp.entry),
      .inval_valid       (fence_itlb_req.inval),
      .inval_fence       (fence_itlb_req.fence)
  );

  // Send misses and hits that need a fresh walk to the miss queue
  assign miss_valid = lookup_fire && !bare && !noncanonical && !gpa_range &&
      (!array_hit || array_rewalk);

  zt_itlb_mq u_mq (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx        (core_itlb_ctx),
      .miss_valid (miss_valid),
      .miss_vpn   (lookup_vpn),
      .miss_virt  (ifu_itlb_req.virt),
      .miss_access(ifu_itlb_req.access),
      .miss_priv  (ifu_itlb_req.priv),
      .miss_tag   (miss_tag),
      .miss_retry (miss_retry),
      .hint_valid (hint_valid),
      .hint_vpn   (zt_va_vpn(hint_next_va_q)),
      .hint_virt  (hint_next_virt_q),
      .hint_priv  (hint_next_priv_q),
      .fence_start(fence_itlb_req.start),
      .fence      (fence_itlb_req.fence),
      .l2_req     (itlb_l2_req),
      .l2_ready   (l2_itlb_ready),
      .l2_rsp     (l2_itlb_rsp),
      .l2_merge   (itlb_l2_merge),
      .rsp_fill   (rsp_fill),
      .miss_rsp   (itlb_ifu_miss_rsp),
      .idle       (itlb_idle),
      .event_miss (itlb_event_miss)
  );

  // Form the response
  always_comb begin
    rsp_d = '0;
    rsp_d.valid = lookup_fire;
    if (bare) begin
      rsp_d.kind = RSP_HIT;
      rsp_d.pa   = ifu_itlb_req.va[PA_W-1:0];
    end else if (noncanonical) begin
      rsp_d.kind = RSP_FAULT;
      rsp_d.fault.exc = EXC_PAGE;
      rsp_d.fault.reason = RSN_NONCANONICAL;
    end else if (gpa_range) begin
      rsp_d.kind = RSP_FAULT;
      rsp_d.fault.exc = EXC_GUEST_PAGE;
      rsp_d.fault.reason = RSN_GPA_RANGE;
      rsp_d.fault.gpa = zt_fault_gpa({ifu_itlb_req.va[VA_W-1:OFFSET_W], {OFFSET_W{1'b0}}});
    end else if (array_hit && (array_check.exc == EXC_NONE)) begin
      rsp_d.kind = RSP_HIT;
      rsp_d.pa   = {array_ppn, ifu_itlb_req.va[OFFSET_W-1:0]};
      rsp_d.pbmt = array_pbmt;
    end else if (array_hit && !zt_check_rewalk(array_check)) begin
      rsp_d.kind = RSP_FAULT;
      rsp_d.fault.exc = array_check.exc;
      rsp_d.fault.reason = array_check.reason;
    end else if (miss_retry) begin
      rsp_d.kind = RSP_RETRY;
    end else begin
      rsp_d.kind = RSP_MISS;
      rsp_d.tag  = miss_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_q <= '0;
    else rsp_q <= rsp_d;
  end

  assign itlb_ifu_rsp = rsp_q;

  // Note translated fetch hits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_fetch_valid_q <= 1'b0;
      hint_fetch_va_q <= '0;
      hint_fetch_size_q <= SIZE_4K;
      hint_fetch_virt_q <= 1'b0;
      hint_fetch_priv_q <= PRIV_U;
    end else begin
      hint_fetch_valid_q <= lookup_fire && !bare && !noncanonical && !gpa_range && array_hit &&
          (array_check.exc == EXC_NONE);
      if (lookup_fire) begin
        hint_fetch_va_q   <= ifu_itlb_req.va;
        hint_fetch_size_q <= array_size[0];
        hint_fetch_virt_q <= ifu_itlb_req.virt;
        hint_fetch_priv_q <= ifu_itlb_req.priv;
      end
    end
  end

  // Find fetches in the last bytes of their page and form the next page's address
  assign hint_page_mask = {
    {(VA_W - VPN_W - OFFSET_W) {1'b0}}, ~zt_size_mask(hint_fetch_size_q), {OFFSET_W{1'b1}}
  };
  assign hint_near_end = &(hint_fetch_va_q | ~hint_page_mask | VA_W'(HINT_WINDOW - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_next_valid_q <= 1'b0;
      hint_next_va_q <= '0;
      hint_next_virt_q <= 1'b0;
      hint_next_priv_q <= PRIV_U;
    end else begin
      hint_next_valid_q <= hint_fetch_valid_q && hint_near_end;
      if (hint_fetch_valid_q) begin
        hint_next_va_q   <= (hint_fetch_va_q | hint_page_mask) + 1'b1;
        hint_next_virt_q <= hint_fetch_virt_q;
        hint_next_priv_q <= hint_fetch_priv_q;
      end
    end
  end

  // Ask for the next page when it is translated, legal and not held
  assign hint_regime = zt_regime(core_itlb_ctx, hint_next_virt_q, hint_next_priv_q);
  assign hint_translated = !hint_regime.bare && (hint_regime.s1_bare || zt_va_canonical(
      hint_next_va_q, hint_regime.s1_mode
  )) && (!hint_next_virt_q || !hint_regime.s1_bare || hint_regime.g_bare || zt_gpa_in_range(
      hint_next_va_q, hint_regime.g_mode
  ));
  assign hint_valid = hint_next_valid_q && hint_translated && !probe_hit;

endmodule
