// L2 TLB assertions

// The checker reads a few fields of each channel struct
/* verilator lint_off UNUSEDSIGNAL */
module zt_l2tlb_checker
  import zt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       read_l2,
    input zt_entry_t [   L2_WAYS-1:0] entry_l2,
    input logic      [   L2_WAYS-1:0] valid_l2,
    input zt_entry_t [L2_SP_WAYS-1:0] entry_sp_l2,
    input logic      [L2_SP_WAYS-1:0] valid_sp_l2,

    input logic                                                  lookup_l3,
    input logic                                                  hit_l3,
    input zt_entry_t                                             hit_entry_l3,
    input logic      [           L2_WAYS-1:0]                    match_l3,
    input logic      [        L2_SP_WAYS-1:0]                    match_sp_l3,
    input zt_entry_t [        L2_SP_WAYS-1:0]                    entry_sp_l3,
    input logic                                                  alloc_l3,
    input logic      [          L2_MSHRS-1:0]                    mshr_valid,
    input logic      [          L2_MSHRS-1:0]                    mshr_answered,
    input logic      [          L2_MSHRS-1:0]                    mshr_accepted,
    input logic      [          L2_MSHRS-1:0][DTLB_MQ_DEPTH-1:0] mshr_wait_dtlb,
    input logic      [          L2_MSHRS-1:0][ITLB_MQ_DEPTH-1:0] mshr_wait_itlb,
    input logic      [$clog2(L2_MSHRS+1)-1:0]                    pref_count,

    input zt_walk_req_t     l2_ptw_req,
    input logic             ptw_l2_ready,
    input logic             ptw_l2_pref_ready,
    input zt_walk_rsp_t     ptw_l2_rsp,
    input zt_walk_promote_t l2_ptw_promote,
    input zt_l2_rsp_t       l2_dtlb_rsp,
    input zt_l2_rsp_t       l2_itlb_rsp,
    input zt_l2_fence_req_t fence_l2_req,
    input logic             l2_fence_ready,

    input logic                                lookup_l0,
    input logic                                lookup_itlb_l0,
    input zt_mq_tag_t                          lookup_tag_l0,
    input logic                                resend_l3,
    input zt_mshr_id_t                         resend_id_l3,
    input logic         [   DTLB_MQ_DEPTH-1:0] resend_dtlb_l3,
    input logic         [   ITLB_MQ_DEPTH-1:0] resend_itlb_l3,
    input zt_ctx_t      [        L2_MSHRS-1:0] mshr_ctx,
    input zt_walk_rsp_t [        L2_MSHRS-1:0] mshr_result,
    input logic                                rsp_store,
    input zt_l2_rsp_t                          dtlb_rsp_d,
    input zt_l2_rsp_t                          itlb_rsp_d,

    input zt_l2_op_t                             op_l3,
    input zt_mshr_id_t                           merge_id_l3,
    input logic                                  late_keep_l3,
    input logic           [        L2_MSHRS-1:0] mshr_late_keep_l3,
    input logic           [        L2_MSHRS-1:0] mshr_late_a,
    input logic           [        L2_MSHRS-1:0] mshr_late_d,
    input zt_access_set_t [        L2_MSHRS-1:0] mshr_stale,
    input logic           [         L2_WAYS-2:0] repl_tree_l3,
    input logic           [         L2_WAYS-2:0] repl_tree_now,
    input logic                                  repl_older_2m_l3,
    input logic                                  repl_older_2m_now
);
  /* verilator lint_on UNUSEDSIGNAL */

  logic walk_xfer;
  zt_size_e smallest_l3;
  logic checks_off;
  logic duplicate_l2;
  logic [DTLB_MQ_DEPTH-1:0] dtlb_twice;
  logic [ITLB_MQ_DEPTH-1:0] itlb_twice;
  logic [DTLB_MQ_DEPTH-1:0] pending_dtlb_q;
  logic [ITLB_MQ_DEPTH-1:0] pending_itlb_q;
  logic [DTLB_MQ_DEPTH-1:0] lookup_dtlb;
  logic [ITLB_MQ_DEPTH-1:0] lookup_itlb;
  logic [DTLB_MQ_DEPTH-1:0] kept_dtlb_q;
  logic [ITLB_MQ_DEPTH-1:0] kept_itlb_q;
  zt_mshr_id_t [DTLB_MQ_DEPTH-1:0] kept_dtlb_id_q;
  zt_mshr_id_t [ITLB_MQ_DEPTH-1:0] kept_itlb_id_q;
  logic [DTLB_MQ_DEPTH-1:0] resent_dtlb_q;
  logic [ITLB_MQ_DEPTH-1:0] resent_itlb_q;
  logic [L2_MSHRS-1:0] stale_resend_q;
  logic [L2_MSHRS-1:0] late_keep_now;

  // Hold the checks off until a reset has been seen, because the start state is random
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checks_off = !rst_n || !reset_seen;

  assign walk_xfer  = l2_ptw_req.valid && (l2_ptw_req.prefetch ? ptw_l2_pref_ready : ptw_l2_ready);

  // Two valid ways of one set holding the same page under the same tag
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_page(input zt_entry_t a, input zt_entry_t b);
    zt_vpn_t mask;
    mask = zt_size_mask(a.tag.size);
    return (a.tag.size == b.tag.size) && (a.tag.virt == b.tag.virt) &&
        (!a.tag.virt || (a.tag.vmid == b.tag.vmid)) && (a.tag.asid == b.tag.asid) &&
        (a.tag.glob == b.tag.glob) && (a.tag.s1_bare == b.tag.s1_bare) &&
        (a.tag.g_bare == b.tag.g_bare) && ((a.tag.vpn & mask) == (b.tag.vpn & mask));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    duplicate_l2 = 1'b0;
    for (int a = 0; a < L2_WAYS; a++) begin
      for (int b = a + 1; b < L2_WAYS; b++) begin
        if (valid_l2[a] && valid_l2[b] && same_page(entry_l2[a], entry_l2[b])) duplicate_l2 = 1'b1;
      end
    end
    for (int a = 0; a < L2_SP_WAY_64K; a++) begin
      for (int b = a + 1; b < L2_SP_WAY_64K; b++) begin
        if (valid_sp_l2[a] && valid_sp_l2[b] && same_page(entry_sp_l2[a], entry_sp_l2[b])) begin
          duplicate_l2 = 1'b1;
        end
      end
    end
  end

  // Count the open MSHRs that every L1 tag waits on
  always_comb begin
    dtlb_twice = '0;
    itlb_twice = '0;
    for (int tag = 0; tag < DTLB_MQ_DEPTH; tag++) begin
      int count;
      count = 0;
      for (int i = 0; i < L2_MSHRS; i++) begin
        if (mshr_valid[i] && !mshr_answered[i] && mshr_wait_dtlb[i][tag]) count++;
      end
      dtlb_twice[tag] = (count > 1);
    end
    for (int tag = 0; tag < ITLB_MQ_DEPTH; tag++) begin
      int count;
      count = 0;
      for (int i = 0; i < L2_MSHRS; i++) begin
        if (mshr_valid[i] && !mshr_answered[i] && mshr_wait_itlb[i][tag]) count++;
      end
      itlb_twice[tag] = (count > 1);
    end
  end

  // Page held once per set
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (checks_off) read_l2 |-> !duplicate_l2)
  else $error("zt_l2tlb: a page is held twice in one set");

  // Every L1 miss finds or merges into an MSHR
  a_mshr_for_miss :
  assert property (@(posedge clk) disable iff (checks_off) lookup_l3 && alloc_l3 |-> !(&mshr_valid))
  else $error("zt_l2tlb: L1 miss found no free MSHR");

  a_pref_cap :
  assert property (@(posedge clk) disable iff (checks_off) 32'(pref_count) <= L2_PREF_MSHRS)
  else $error("zt_l2tlb: prefetches hold more than %0d MSHRs", L2_PREF_MSHRS);

  a_tag_once :
  assert property (@(posedge clk) disable iff (checks_off) dtlb_twice == '0 && itlb_twice == '0)
  else $error("zt_l2tlb: an L1 tag waits on two MSHRs");

  // Walk handshake
  a_walk_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      l2_ptw_req.valid && !walk_xfer |=> l2_ptw_req.valid && $stable(
      l2_ptw_req.mshr
  ))
  else $error("zt_l2tlb: walk request withdrawn");

  a_walk_rsp_known :
  assert property (@(posedge clk) disable iff (checks_off)
      ptw_l2_rsp.valid |-> mshr_valid[ptw_l2_rsp.mshr] && mshr_accepted[ptw_l2_rsp.mshr])
  else $error("zt_l2tlb: walk response for MSHR %0d without a walk", ptw_l2_rsp.mshr);

  a_promote_known :
  assert property (@(posedge clk) disable iff (checks_off)
      l2_ptw_promote.valid |-> mshr_valid[l2_ptw_promote.mshr] && mshr_accepted[l2_ptw_promote.mshr])
  else $error("zt_l2tlb: promotion of MSHR %0d without a walk", l2_ptw_promote.mshr);

  // Responses name at least one waiter
  a_dtlb_rsp_waiters :
  assert property (@(posedge clk) disable iff (checks_off) l2_dtlb_rsp.valid |-> l2_dtlb_rsp.waiters != '0)
  else $error("zt_l2tlb: DTLB response without waiters");

  a_itlb_rsp_waiters :
  assert property (@(posedge clk) disable iff (checks_off)
      l2_itlb_rsp.valid |-> (l2_itlb_rsp.waiters != '0) &&
      (l2_itlb_rsp.waiters[DTLB_MQ_DEPTH-1:ITLB_MQ_DEPTH] == '0))
  else $error("zt_l2tlb: bad ITLB response waiters");

  // Find the smallest page among the ways that hit
  always_comb begin
    smallest_l3 = SIZE_512G;
    if (|match_l3) smallest_l3 = SIZE_4K;
    for (int way = 0; way < L2_SP_WAYS; way++) begin
      if (match_sp_l3[way] && (entry_sp_l3[way].tag.size < smallest_l3)) begin
        smallest_l3 = entry_sp_l3[way].tag.size;
      end
    end
  end

  // A lookup that hits several ways is answered by the smallest page
  a_smallest_hit :
  assert property (@(posedge clk) disable iff (checks_off)
      lookup_l3 && hit_l3 |-> hit_entry_l3.tag.size == smallest_l3)
  else
    $error(
        "zt_l2tlb: hit answered by a %0d page, smallest hit %0d", hit_entry_l3.tag.size, smallest_l3
    );

  // Track the L1 tags with a miss in the L2, from the lookup to the answer
  always_comb begin
    lookup_dtlb = '0;
    lookup_itlb = '0;
    if (lookup_l0 && !lookup_itlb_l0) lookup_dtlb[lookup_tag_l0] = 1'b1;
    if (lookup_l0 && lookup_itlb_l0) lookup_itlb[lookup_tag_l0[$clog2(ITLB_MQ_DEPTH)-1:0]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_dtlb_q <= '0;
      pending_itlb_q <= '0;
    end else begin
      pending_dtlb_q <= (pending_dtlb_q & ~(l2_dtlb_rsp.valid ? l2_dtlb_rsp.waiters : '0)) |
          lookup_dtlb;
      pending_itlb_q <= (pending_itlb_q &
          ~(l2_itlb_rsp.valid ? l2_itlb_rsp.waiters[ITLB_MQ_DEPTH-1:0] : '0)) | lookup_itlb;
    end
  end

  // Hold the tags a walk response kept until their MSHR stores its next result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_dtlb_q <= '0;
      kept_itlb_q <= '0;
    end else begin
      for (int tag = 0; tag < DTLB_MQ_DEPTH; tag++) begin
        if (rsp_store && kept_dtlb_id_q[tag] == ptw_l2_rsp.mshr) kept_dtlb_q[tag] <= 1'b0;
        if (resend_l3 && resend_dtlb_l3[tag]) begin
          kept_dtlb_q[tag] <= 1'b1;
          kept_dtlb_id_q[tag] <= resend_id_l3;
        end
      end
      for (int tag = 0; tag < ITLB_MQ_DEPTH; tag++) begin
        if (rsp_store && kept_itlb_id_q[tag] == ptw_l2_rsp.mshr) kept_itlb_q[tag] <= 1'b0;
        if (resend_l3 && resend_itlb_l3[tag]) begin
          kept_itlb_q[tag] <= 1'b1;
          kept_itlb_id_q[tag] <= resend_id_l3;
        end
      end
    end
  end

  // Hold the tags that a walk was sent again for until their miss is answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resent_dtlb_q <= '0;
      resent_itlb_q <= '0;
    end else begin
      resent_dtlb_q <= (resent_dtlb_q & ~(l2_dtlb_rsp.valid ? l2_dtlb_rsp.waiters : '0)) |
          (resend_l3 ? resend_dtlb_l3 : '0);
      resent_itlb_q <= (resent_itlb_q &
          ~(l2_itlb_rsp.valid ? l2_itlb_rsp.waiters[ITLB_MQ_DEPTH-1:0] : '0)) |
          (resend_l3 ? resend_itlb_l3 : '0);
    end
  end

  // Every miss answered once: an answer names only tags with a miss, and a tag has one miss
  a_answer_once_dtlb :
  assert property (@(posedge clk) disable iff (checks_off)
      l2_dtlb_rsp.valid |-> (l2_dtlb_rsp.waiters & ~pending_dtlb_q) == '0)
  else $error("zt_l2tlb: DTLB answer %b for a tag without a miss", l2_dtlb_rsp.waiters);

  a_answer_once_itlb :
  assert property (@(posedge clk) disable iff (checks_off)
      l2_itlb_rsp.valid |-> (l2_itlb_rsp.waiters[ITLB_MQ_DEPTH-1:0] & ~pending_itlb_q) == '0)
  else $error("zt_l2tlb: ITLB answer %b for a tag without a miss", l2_itlb_rsp.waiters);

  a_one_miss_per_tag :
  assert property (@(posedge clk) disable iff (checks_off)
      ((lookup_dtlb & pending_dtlb_q) == '0) && ((lookup_itlb & pending_itlb_q) == '0))
  else $error("zt_l2tlb: a second miss for an L1 tag whose miss is not answered");

  // A waiter kept for a walk sent again is answered only by that walk's result
  a_kept_not_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      ((dtlb_rsp_d.valid ? dtlb_rsp_d.waiters : '0) & (kept_dtlb_q |
          (resend_l3 ? resend_dtlb_l3 : '0))) == '0 &&
      ((itlb_rsp_d.valid ? itlb_rsp_d.waiters[ITLB_MQ_DEPTH-1:0] : '0) & (kept_itlb_q |
          (resend_l3 ? resend_itlb_l3 : '0))) == '0)
  else $error("zt_l2tlb: a kept waiter answered by the walk that kept it");

  // Keep a waiter once. The walk sent again carries the waiter's access from its start and
  // ignores the walk caches, so a second keep means that the walker and the L2 disagree on the
  // accesses that take part, and the MSHR would walk the same page until the watchdog.
  a_keep_once :
  assert property (@(posedge clk) disable iff (checks_off)
      resend_l3 |-> (resend_dtlb_l3 & resent_dtlb_q) == '0 &&
      (resend_itlb_l3 & resent_itlb_q) == '0)
  else
    $error(
        "zt_l2tlb: MSHR %0d kept DTLB waiters %b and ITLB waiters %b again from the walk sent for them",
        resend_id_l3,
        resend_dtlb_l3 & resent_dtlb_q,
        resend_itlb_l3 & resent_itlb_q
    );

  // Walks are sent again with update off only after a result that a walk-cache hit took part in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale_resend_q <= '0;
    else if (resend_l3) stale_resend_q[resend_id_l3] <= mshr_result[resend_id_l3].cached;
  end

  a_resend_update_on :
  assert property (@(posedge clk) disable iff (checks_off)
      resend_l3 |-> mshr_ctx[resend_id_l3].menv_adue || mshr_result[resend_id_l3].cached)
  else $error("zt_l2tlb: MSHR %0d kept a waiter with update off", resend_id_l3);

  a_resent_walk_update_on :
  assert property (@(posedge clk) disable iff (checks_off)
      l2_ptw_req.valid && l2_ptw_req.resent |->
      l2_ptw_req.ctx.menv_adue || stale_resend_q[l2_ptw_req.mshr])
  else $error("zt_l2tlb: walk of MSHR %0d sent again with update off", l2_ptw_req.mshr);

  // Form the late keep of the lookup at L3 from the MSHR state of this cycle
  always_comb begin
    for (int i = 0; i < L2_MSHRS; i++) begin
      late_keep_now[i] = mshr_answered[i] && !op_l3.hint && (mshr_late_a[i] ||
          ((op_l3.access == ACC_STORE) && op_l3.nonspec && mshr_late_d[i]));
      late_keep_now[i] |= mshr_answered[i] && !op_l3.hint &&
          zt_access_in(mshr_stale[i], op_l3.access, op_l3.priv, op_l3.nonspec);
    end
  end

  // The late keep formed at L2 and registered is the one formed from the state at L3, for the
  // MSHR that the lookup merges into and for every other
  a_late_keep_decision :
  assert property (@(posedge clk) disable iff (checks_off)
      lookup_l3 |-> late_keep_l3 == late_keep_now[merge_id_l3])
  else $error("zt_l2tlb: late keep %b at L3 for MSHR %0d, %b from the state at L3", late_keep_l3,
              merge_id_l3, late_keep_now[merge_id_l3]);

  a_late_keep_match :
  assert property (@(posedge clk) disable iff (checks_off)
      lookup_l3 |-> mshr_late_keep_l3 == late_keep_now)
  else $error("zt_l2tlb: late keep match %b registered at L2, %b from the state at L3",
              mshr_late_keep_l3, late_keep_now);

  // The replacement state read at L2 is the state of the slot's sets at L3
  a_repl_read_ahead :
  assert property (@(posedge clk) disable iff (checks_off)
      op_l3.valid |-> (repl_tree_l3 == repl_tree_now) && (repl_older_2m_l3 == repl_older_2m_now))
  else $error("zt_l2tlb: replacement state read at L2 %b/%b, %b/%b at L3", repl_tree_l3,
              repl_older_2m_l3, repl_tree_now, repl_older_2m_now);

  // Ready only toward a valid request
  a_fence_ready :
  assert property (@(posedge clk) disable iff (checks_off) l2_fence_ready |-> fence_l2_req.valid)
  else $error("zt_l2tlb: fence ready without request");

endmodule

bind zt_l2tlb zt_l2tlb_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .read_l2          (op_l2.valid),
    .entry_l2         (entry_l2),
    .valid_l2         (valid_l2),
    .entry_sp_l2      (entry_sp_l2),
    .valid_sp_l2      (valid_sp_l2),
    .lookup_l3        (op_l3.valid && op_l3.kind == L2OP_LOOKUP),
    .hit_l3           (u_l3.hit_l3),
    .hit_entry_l3     (u_l3.hit_entry_l3),
    .match_l3         (match_l3),
    .match_sp_l3      (match_sp_l3),
    .entry_sp_l3      (entry_sp_l3),
    .alloc_l3         (alloc_l3),
    .mshr_valid       (mshr_valid),
    .mshr_answered    (mshr_answered),
    .mshr_accepted    (u_mshr.accepted_q),
    .mshr_wait_dtlb   (mshr_wait_dtlb),
    .mshr_wait_itlb   (mshr_wait_itlb),
    .pref_count       (pref_count),
    .l2_ptw_req       (l2_ptw_req),
    .ptw_l2_ready     (ptw_l2_ready),
    .ptw_l2_pref_ready(ptw_l2_pref_ready),
    .ptw_l2_rsp       (ptw_l2_rsp),
    .l2_ptw_promote   (l2_ptw_promote),
    .l2_dtlb_rsp      (l2_dtlb_rsp),
    .l2_itlb_rsp      (l2_itlb_rsp),
    .fence_l2_req     (fence_l2_req),
    .l2_fence_ready   (l2_fence_ready),
    .lookup_l0        (op_l0.valid && op_l0.kind == L2OP_LOOKUP),
    .lookup_itlb_l0   (op_l0.itlb),
    .lookup_tag_l0    (op_l0.tag),
    .resend_l3        (resend_l3),
    .resend_id_l3     (op_l3.mshr),
    .resend_dtlb_l3   (resend_dtlb_l3),
    .resend_itlb_l3   (resend_itlb_l3),
    .mshr_ctx         (mshr_ctx),
    .mshr_result      (mshr_result),
    .rsp_store        (u_mshr.rsp_store),
    .dtlb_rsp_d       (dtlb_rsp_d),
    .itlb_rsp_d       (itlb_rsp_d),
    .op_l3            (op_l3),
    .merge_id_l3      (merge_id_l3),
    .late_keep_l3     (u_l3.late_keep_l3),
    .mshr_late_keep_l3(mshr_late_keep_l3),
    .mshr_late_a      (u_mshr.late_a_q),
    .mshr_late_d      (u_mshr.late_d_q),
    .mshr_stale       (u_mshr.stale_q),
    .repl_tree_l3     (u_repl.tree_l3),
    .repl_tree_now    (u_repl.tree_q[op_l3.set]),
    .repl_older_2m_l3 (u_repl.older_2m_l3),
    .repl_older_2m_now(u_repl.older_2m_q[op_l3.set_2m])
);
