// L2 TLB

module zt_l2tlb
  import zt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // L1 misses and answers
    input  zt_l2_req_t dtlb_l2_req,
    output logic       l2_dtlb_ready,
    output zt_l2_rsp_t l2_dtlb_rsp,
    input  zt_l2_req_t                     itlb_l2_req,
    output logic                           l2_itlb_ready,
    output zt_l2_rsp_t                     l2_itlb_rsp,
    input  logic       [ITLB_MQ_DEPTH-1:0] itlb_l2_merge,

    // prefetcher
    input  zt_pref_req_t   pref_l2_req,
    output logic           l2_pref_ready,
    output zt_pref_train_t l2_pref_train,

    // walker
    output zt_walk_req_t     l2_ptw_req,
    input  logic             ptw_l2_ready,
    input  logic             ptw_l2_pref_ready,
    output zt_walk_promote_t l2_ptw_promote,
    output logic [L2_MSHRS-1:0] l2_ptw_kill,
    input  zt_walk_rsp_t     ptw_l2_rsp,

    // power agent
    input logic pwr_l2_drain,

    // fence unit
    input  zt_l2_fence_req_t fence_l2_req,
    output logic             l2_fence_ready,

    // status
    output logic l2_idle,
    output logic l2_event_miss
);

  localparam int unsigned COUNT_W = $clog2(L2_MSHRS + 1);

  // Pipeline
  zt_l2_op_t op_l0;
  zt_l2_op_t op_l1;
  zt_l2_op_t op_l2;
  zt_l2_op_t op_l3;
  zt_l2_write_t write_q;

  // Arbiter
  logic open;
  logic grant_fill;
  logic grant_fence;
  logic demand_ok;
  logic pref_ok;
  logic [1:0] inflight;
  logic [1:0] pref_inflight;

  // Fence control
  logic fence_valid;
  logic fence_start;
  logic fence_step;
  logic flash_all;
  logic flash_virt;
  logic drain_req;
  logic drain_done;
  logic fence_in_flight;

  // Array at L2
  zt_entry_t [L2_WAYS-1:0] entry_l2;
  logic [L2_WAYS-1:0] valid_l2;
  logic [L2_WAYS-1:0] pref_l2;
  zt_entry_t [L2_SP_WAYS-1:0] entry_sp_l2;
  logic [L2_SP_WAYS-1:0] valid_sp_l2;
  logic [L2_SP_WAYS-1:0] pref_sp_l2;
  logic array_useless;

  // L2 compare results
  zt_regime_t regime_l2;
  logic [L2_WAYS-1:0] match_d;
  logic [L2_SP_WAYS-1:0] match_sp_d;
  logic [L2_WAYS-1:0] fence_hit_d;
  logic [L2_SP_WAYS-1:0] fence_hit_sp_d;
  logic [L2_MSHRS-1:0] mshr_match_d;
  zt_access_set_t access_l2;
  logic [L2_MSHRS-1:0] mshr_late_keep_d;

  // L3 stage
  zt_entry_t [L2_WAYS-1:0] entry_l3;
  logic [L2_WAYS-1:0] valid_l3;
  logic [L2_WAYS-1:0] pref_l3;
  zt_entry_t [L2_SP_WAYS-1:0] entry_sp_l3;
  logic [L2_SP_WAYS-1:0] valid_sp_l3;
  logic [L2_SP_WAYS-1:0] pref_sp_l3;
  logic [L2_WAYS-1:0] match_l3;
  logic [L2_SP_WAYS-1:0] match_sp_l3;
  logic [L2_WAYS-1:0] fence_hit_l3;
  logic [L2_SP_WAYS-1:0] fence_hit_sp_l3;
  logic [L2_MSHRS-1:0] mshr_match_l3;
  logic [L2_MSHRS-1:0] mshr_late_keep_l3;

  // L3 decisions
  logic nofill_l3;
  logic fill_l3;
  zt_entry_t fill_entry_l3;
  logic fill_pref_l3;
  logic [L2_WAYS-1:0] clear_l3;
  logic [L2_SP_WAYS-1:0] clear_sp_l3;
  logic [L2_WAYS-1:0] used_l3;
  logic [L2_SP_WAYS-1:0] used_sp_l3;
  zt_l2_rsp_t dtlb_rsp_d;
  zt_l2_rsp_t itlb_rsp_d;
  zt_pref_train_t train_d;
  logic event_miss_d;

  // Replacement
  logic [L2_WAY_W-1:0] victim_l3;
  logic victim_2m_l3;
  logic hit_touch_l3;
  logic hit_touch_sp_l3;
  logic [L2_WAY_W-1:0] hit_way_l3;
  logic fill_touch_l3;
  logic fill_touch_sp_l3;
  logic [L2_WAY_W-1:0] fill_way_l3;

  // MSHR file interface
  logic alloc_l3;
  logic alloc_pref_l3;
  logic merge_l3;
  zt_mshr_id_t merge_id_l3;
  logic [DTLB_MQ_DEPTH-1:0] wait_dtlb_l3;
  logic [ITLB_MQ_DEPTH-1:0] wait_itlb_l3;
  zt_access_set_t access_l3;
  logic close_l3;
  logic answer_l3;
  logic resend_l3;
  logic [DTLB_MQ_DEPTH-1:0] resend_dtlb_l3;
  logic [ITLB_MQ_DEPTH-1:0] resend_itlb_l3;
  logic [DTLB_MQ_DEPTH-1:0] keep_dtlb_l3;
  logic [ITLB_MQ_DEPTH-1:0] keep_itlb_l3;
  logic retire_l3;
  logic [L2_MSHRS-1:0] release_l3;
  logic [L2_MSHRS-1:0] mshr_releasable;
  logic fill_pending;
  zt_mshr_id_t fill_id;
  logic [L2_MSHRS-1:0] mshr_valid;
  logic [L2_MSHRS-1:0] mshr_open;
  logic [L2_MSHRS-1:0] mshr_answered;
  logic [L2_MSHRS-1:0] mshr_pref;
  logic [L2_MSHRS-1:0] mshr_nofill;
  logic [L2_MSHRS-1:0] mshr_unanswered;
  logic [L2_MSHRS-1:0] mshr_stored;
  logic [L2_MSHRS-1:0][DTLB_MQ_DEPTH-1:0] mshr_wait_dtlb;
  logic [L2_MSHRS-1:0][ITLB_MQ_DEPTH-1:0] mshr_wait_itlb;
  logic [L2_MSHRS-1:0] mshr_virt;
  zt_vpn_t [L2_MSHRS-1:0] mshr_vpn;
  zt_ctx_t [L2_MSHRS-1:0] mshr_ctx;
  logic [L2_MSHRS-1:0] mshr_s1_bare;
  logic [L2_MSHRS-1:0] mshr_g_bare;
  zt_walk_rsp_t [L2_MSHRS-1:0] mshr_result;
  logic [COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] pref_count;

  /* verilator lint_off UNUSEDSIGNAL */
  // These helpers take whole structs and read a few fields of them
  function automatic logic op_covered(input zt_fence_t fence, input zt_l2_op_t op);
    return zt_fence_hits_walk(fence, op.virt, op.vmid, op.asid, op.vpn,
                              zt_ctx_root_size(op.ctx, op.virt));
  endfunction

  function automatic logic op_allocates(input zt_l2_op_t op);
    return op.valid && (op.kind == L2OP_LOOKUP || op.kind == L2OP_PREF);
  endfunction

  function automatic logic op_fence(input zt_l2_op_t op);
    return op.valid && (op.kind == L2OP_PROBE || op.kind == L2OP_SWEEP);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the fence operation
  always_comb begin
    fence_valid = fence_l2_req.valid && open;
    fence_start = fence_valid && (fence_l2_req.op == L2F_START);
    flash_all   = fence_valid && (fence_l2_req.op == L2F_FLASH_ALL);
    flash_virt  = fence_valid && (fence_l2_req.op == L2F_FLASH_VIRT);
    drain_req   = fence_valid && (fence_l2_req.op == L2F_DRAIN);
    fence_step  = fence_valid && ((fence_l2_req.op == L2F_PROBE) || (fence_l2_req.op == L2F_SWEEP));
  end

  // Reserve MSHRs for lookups in flight
  // A miss is accepted only while a free MSHR is left for it and every lookup ahead of it,
  // so that a miss never reaches L3 without one.
  always_comb begin
    inflight = 2'(op_allocates(op_l1)) + 2'(op_allocates(op_l2)) + 2'(op_allocates(op_l3));
    pref_inflight = 2'(op_l1.valid && op_l1.kind == L2OP_PREF) +
        2'(op_l2.valid && op_l2.kind == L2OP_PREF) + 2'(op_l3.valid && op_l3.kind == L2OP_PREF);
    demand_ok = free_count > COUNT_W'(inflight);
    pref_ok = demand_ok && ((pref_count + COUNT_W'(pref_inflight)) < COUNT_W'(L2_PREF_MSHRS));
  end

  // Arbitrate and form the L0 slot
  zt_l2tlb_arb u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .dtlb_l2_req  (dtlb_l2_req),
      .l2_dtlb_ready(l2_dtlb_ready),
      .itlb_l2_req  (itlb_l2_req),
      .l2_itlb_ready(l2_itlb_ready),
      .pref_l2_req  (pref_l2_req),
      .l2_pref_ready(l2_pref_ready),
      .fence_l2_req (fence_l2_req),
      .fence_step   (fence_step),
      .grant_fence  (grant_fence),
      .fill_pending (fill_pending),
      .fill_id      (fill_id),
      .fill_virt    (mshr_virt[fill_id]),
      .fill_vpn     (mshr_vpn[fill_id]),
      .fill_ctx     (mshr_ctx[fill_id]),
      .fill_s1_bare (mshr_s1_bare[fill_id]),
      .fill_g_bare  (mshr_g_bare[fill_id]),
      .grant_fill   (grant_fill),
      .write_slot   (write_q.valid),
      .demand_ok    (demand_ok),
      .pref_ok      (pref_ok),
      .open         (open),
      .op_l0        (op_l0)
  );

  // Read and write the arrays
  zt_l2tlb_array u_array (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_l0        (op_l0.valid),
      .read_sp_l0     (op_l0.kind != L2OP_SWEEP || op_l0.sp_read),
      .set_l0         (op_l0.set),
      .set_2m_l0      (op_l0.set_2m),
      .set_64k_l0     (op_l0.set_64k),
      .set_1g_l0      (op_l0.set_1g),
      .write_l0       (write_q.valid),
      .write_sp_l0    (write_q.sp),
      .write_way_l0   (write_q.way),
      .write_set_l0   (write_q.set),
      .write_entry_l0 (write_q.entry),
      .write_pref_l0  (write_q.pref),
      .dup_clear_l0   (write_q.dup),
      .dup_clear_sp_l0(write_q.dup_sp),
      .write_2m_l0    (write_q.set_2m),
      .write_64k_l0   (write_q.set_64k),
      .write_1g_l0    (write_q.set_1g),
      .set_l3         (op_l3.set),
      .set_2m_l3      (op_l3.set_2m),
      .set_64k_l3     (op_l3.set_64k),
      .set_1g_l3      (op_l3.set_1g),
      .clear_l3       (clear_l3),
      .clear_sp_l3    (clear_sp_l3),
      .used_l3        (used_l3),
      .used_sp_l3     (used_sp_l3),
      .flash_all      (flash_all),
      .flash_virt     (flash_virt),
      .entry_l2       (entry_l2),
      .valid_l2       (valid_l2),
      .pref_l2        (pref_l2),
      .entry_sp_l2    (entry_sp_l2),
      .valid_sp_l2    (valid_sp_l2),
      .pref_sp_l2     (pref_sp_l2),
      .array_useless  (array_useless)
  );

  // Advance the pipeline
  // A fence start marks the covered slots nofill, so that a miss made with an old context
  // never fills.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_l1 <= '0;
      op_l2 <= '0;
      op_l3 <= '0;
    end else begin
      op_l1 <= op_l0;
      op_l2 <= op_l1;
      op_l3 <= op_l2;
      if (fence_start && op_covered(fence_l2_req.fence, op_l0)) op_l1.nofill <= 1'b1;
      if (fence_start && op_covered(fence_l2_req.fence, op_l1)) op_l2.nofill <= 1'b1;
      if (fence_start && op_covered(fence_l2_req.fence, op_l2)) op_l3.nofill <= 1'b1;
    end
  end

  // Compare every way at L2
  always_comb begin
    regime_l2 = '0;
    regime_l2.s1_bare = op_l2.s1_bare;
    regime_l2.g_bare = op_l2.g_bare;
    for (int way = 0; way < L2_WAYS; way++) begin
      match_d[way] = valid_l2[way] && zt_entry_match(entry_l2[way].tag, op_l2.vpn, op_l2.virt,
                                                     op_l2.vmid, op_l2.asid, regime_l2);
      fence_hit_d[way] = valid_l2[way] &&
          zt_fence_hits_entry(op_l2.fence, entry_l2[way].tag, entry_l2[way].leaf.vs_size);
    end
    for (int way = 0; way < L2_SP_WAYS; way++) begin
      match_sp_d[way] = valid_sp_l2[way] && zt_entry_match(
          entry_sp_l2[way].tag, op_l2.vpn, op_l2.virt, op_l2.vmid, op_l2.asid, regime_l2);
      fence_hit_sp_d[way] = valid_sp_l2[way] &&
          zt_fence_hits_entry(op_l2.fence, entry_sp_l2[way].tag, entry_sp_l2[way].leaf.vs_size);
    end
    access_l2 = zt_access_one(op_l2.access, op_l2.priv, op_l2.nonspec);
  end

  zt_l2tlb_mshr u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .virt_l2          (op_l2.virt),
      .vpn_l2           (op_l2.vpn),
      .ctx_l2           (op_l2.ctx),
      .s1_bare_l2       (op_l2.s1_bare),
      .g_bare_l2        (op_l2.g_bare),
      .match_l2         (mshr_match_d),
      .access_l2        (access_l2),
      .hint_l2          (op_l2.hint),
      .late_keep_l2     (mshr_late_keep_d),
      .alloc_l3         (alloc_l3),
      .alloc_virt_l3    (op_l3.virt),
      .alloc_vpn_l3     (op_l3.vpn),
      .alloc_ctx_l3     (op_l3.ctx),
      .alloc_s1_bare_l3 (op_l3.s1_bare),
      .alloc_g_bare_l3  (op_l3.g_bare),
      .alloc_pref_l3    (alloc_pref_l3),
      .alloc_nofill_l3  (nofill_l3),
      .merge_l3         (merge_l3),
      .merge_id_l3      (merge_id_l3),
      .wait_dtlb_l3     (wait_dtlb_l3),
      .wait_itlb_l3     (wait_itlb_l3),
      .access_l3        (access_l3),
      .lookup_l0        (op_l0.valid && op_l0.kind == L2OP_LOOKUP),
      .lookup_itlb_l0   (op_l0.itlb),
      .lookup_tag_l0    (op_l0.tag),
      .lookup_access_l0 (op_l0.access),
      .lookup_priv_l0   (op_l0.priv),
      .lookup_nonspec_l0(op_l0.nonspec),
      .lookup_hint_l0   (op_l0.hint),
      .merge_itlb       (itlb_l2_merge),
      .lookup_ctx_l0    (op_l0.ctx),
      .fill_l2          (op_l2.valid && op_l2.kind == L2OP_FILL),
      .fill_id_l2       (op_l2.mshr),
      .keep_dtlb_l3     (keep_dtlb_l3),
      .keep_itlb_l3     (keep_itlb_l3),
      .answer_l3        (answer_l3),
      .answer_id_l3     (op_l3.mshr),
      .resend_l3        (resend_l3),
      .resend_dtlb_l3   (resend_dtlb_l3),
      .resend_itlb_l3   (resend_itlb_l3),
      .close_l3         (close_l3),
      .retire_l3        (retire_l3),
      .written_l0       (write_q.valid),
      .written_id_l0    (write_q.mshr),
      .fence_start      (fence_start),
      .fence            (fence_l2_req.fence),
      .release_l3       (release_l3),
      .mshr_releasable  (mshr_releasable),
      .fill_pending     (fill_pending),
      .fill_id          (fill_id),
      .fill_pop         (grant_fill),
      .mshr_valid       (mshr_valid),
      .mshr_open        (mshr_open),
      .mshr_answered    (mshr_answered),
      .mshr_pref        (mshr_pref),
      .mshr_nofill      (mshr_nofill),
      .mshr_unanswered  (mshr_unanswered),
      .mshr_stored      (mshr_stored),
      .mshr_wait_dtlb   (mshr_wait_dtlb),
      .mshr_wait_itlb   (mshr_wait_itlb),
      .mshr_virt        (mshr_virt),
      .mshr_vpn         (mshr_vpn),
      .mshr_ctx         (mshr_ctx),
      .mshr_s1_bare     (mshr_s1_bare),
      .mshr_g_bare      (mshr_g_bare),
      .mshr_result      (mshr_result),
      .free_count       (free_count),
      .pref_count       (pref_count),
      .l2_ptw_req       (l2_ptw_req),
      .ptw_l2_ready     (ptw_l2_ready),
      .ptw_l2_pref_ready(ptw_l2_pref_ready),
      .l2_ptw_promote   (l2_ptw_promote),
      .l2_ptw_kill      (l2_ptw_kill),
      .ptw_l2_rsp       (ptw_l2_rsp)
  );

  // Register the compare results into L3
  always_ff @(posedge clk) begin
    if (op_l2.valid) begin
      entry_l3 <= entry_l2;
      valid_l3 <= valid_l2;
      pref_l3 <= pref_l2;
      entry_sp_l3 <= entry_sp_l2;
      valid_sp_l3 <= valid_sp_l2;
      pref_sp_l3 <= pref_sp_l2;
      match_l3 <= match_d;
      match_sp_l3 <= match_sp_d;
      fence_hit_l3 <= fence_hit_d;
      fence_hit_sp_l3 <= fence_hit_sp_d;
      mshr_match_l3 <= mshr_match_d;
      mshr_late_keep_l3 <= mshr_late_keep_d;
    end
  end

  // Decide at L3
  zt_l2tlb_l3 u_l3 (
      .op_l3            (op_l3),
      .entry_l3         (entry_l3),
      .pref_l3          (pref_l3),
      .entry_sp_l3      (entry_sp_l3),
      .pref_sp_l3       (pref_sp_l3),
      .match_l3         (match_l3),
      .match_sp_l3      (match_sp_l3),
      .fence_hit_l3     (fence_hit_l3),
      .fence_hit_sp_l3  (fence_hit_sp_l3),
      .mshr_match_l3    (mshr_match_l3),
      .mshr_late_keep_l3(mshr_late_keep_l3),
      .fence_start      (fence_start),
      .fence            (fence_l2_req.fence),
      .drain            (pwr_l2_drain),
      .mshr_open        (mshr_open),
      .mshr_answered    (mshr_answered),
      .mshr_pref        (mshr_pref),
      .mshr_nofill      (mshr_nofill),
      .mshr_wait_dtlb   (mshr_wait_dtlb),
      .mshr_wait_itlb   (mshr_wait_itlb),
      .mshr_result      (mshr_result),
      .mshr_releasable  (mshr_releasable),
      .keep_dtlb_l3     (keep_dtlb_l3),
      .keep_itlb_l3     (keep_itlb_l3),
      .nofill_l3        (nofill_l3),
      .alloc_l3         (alloc_l3),
      .alloc_pref_l3    (alloc_pref_l3),
      .merge_l3         (merge_l3),
      .merge_id_l3      (merge_id_l3),
      .wait_dtlb_l3     (wait_dtlb_l3),
      .wait_itlb_l3     (wait_itlb_l3),
      .access_l3        (access_l3),
      .close_l3         (close_l3),
      .answer_l3        (answer_l3),
      .resend_l3        (resend_l3),
      .resend_dtlb_l3   (resend_dtlb_l3),
      .resend_itlb_l3   (resend_itlb_l3),
      .retire_l3        (retire_l3),
      .release_l3       (release_l3),
      .fill_l3          (fill_l3),
      .fill_entry_l3    (fill_entry_l3),
      .fill_pref_l3     (fill_pref_l3),
      .clear_l3         (clear_l3),
      .clear_sp_l3      (clear_sp_l3),
      .used_l3          (used_l3),
      .used_sp_l3       (used_sp_l3),
      .hit_touch_l3     (hit_touch_l3),
      .hit_touch_sp_l3  (hit_touch_sp_l3),
      .hit_way_l3       (hit_way_l3),
      .array_useless    (array_useless),
      .dtlb_rsp_d       (dtlb_rsp_d),
      .itlb_rsp_d       (itlb_rsp_d),
      .train_d          (train_d),
      .event_miss_d     (event_miss_d)
  );

  // Choose the fill way and hold the write for the next slot
  zt_l2tlb_fill u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_l3     (fill_l3),
      .op_l3       (op_l3),
      .entry_l3    (fill_entry_l3),
      .pref_l3     (fill_pref_l3),
      .match_l3    (match_l3),
      .match_sp_l3 (match_sp_l3),
      .valid_l3    (valid_l3),
      .valid_sp_l3 (valid_sp_l3),
      .victim_l3   (victim_l3),
      .victim_2m_l3(victim_2m_l3),
      .touch_l3    (fill_touch_l3),
      .touch_sp_l3 (fill_touch_sp_l3),
      .touch_way_l3(fill_way_l3),
      .write_q     (write_q)
  );

  // Keep the replacement state; hits and fills never meet at L3
  zt_l2tlb_repl u_repl (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_l2    (op_l2.valid),
      .set_l2      (op_l2.set),
      .set_2m_l2   (op_l2.set_2m),
      .set_l3      (op_l3.set),
      .set_2m_l3   (op_l3.set_2m),
      .victim_l3   (victim_l3),
      .victim_2m_l3(victim_2m_l3),
      .touch_l3    (hit_touch_l3 || fill_touch_l3),
      .touch_sp_l3 (fill_touch_l3 ? fill_touch_sp_l3 : hit_touch_sp_l3),
      .touch_way_l3(fill_touch_l3 ? fill_way_l3 : hit_way_l3)
  );

  // Track the drain
  assign fence_in_flight = op_fence(op_l1) || op_fence(op_l2) || op_fence(op_l3);

  zt_l2tlb_drain u_drain (
      .clk            (clk),
      .rst_n          (rst_n),
      .flash          (flash_all || flash_virt),
      .fence_l3       (op_fence(op_l3)),
      .fence_in_flight(fence_in_flight),
      .mshr_answer    (answer_l3 || resend_l3),
      .mshr_answer_id (op_l3.mshr),
      .mshr_valid     (mshr_valid),
      .mshr_unanswered(mshr_unanswered),
      .mshr_stored    (mshr_stored),
      .drain_req      (drain_req),
      .drain_done     (drain_done)
  );

  // Answer the fence unit
  always_comb begin
    l2_fence_ready = 1'b0;
    if (fence_valid) begin
      unique case (fence_l2_req.op)
        L2F_PROBE, L2F_SWEEP: l2_fence_ready = grant_fence;
        L2F_DRAIN: l2_fence_ready = drain_done;
        default: l2_fence_ready = 1'b1;
      endcase
    end
  end

  // Register the outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_dtlb_rsp <= '0;
      l2_itlb_rsp <= '0;
      l2_pref_train <= '0;
      l2_event_miss <= 1'b0;
      l2_idle <= 1'b0;
    end else begin
      l2_dtlb_rsp <= dtlb_rsp_d;
      l2_itlb_rsp <= itlb_rsp_d;
      l2_pref_train <= train_d;
      l2_event_miss <= event_miss_d;
      l2_idle <= !op_l0.valid && !op_l1.valid && !op_l2.valid && !op_l3.valid &&
          !write_q.valid && !fill_l3 && !fill_pending && !(|mshr_valid) &&
          !ptw_l2_rsp.valid && !dtlb_rsp_d.valid && !itlb_rsp_d.valid;
    end
  end

endmodule
