// L2 TLB miss status holding registers

module zt_l2tlb_mshr
  import zt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // key and late keep of the lookup at L2
    input  logic                   virt_l2,
    input  zt_vpn_t                vpn_l2,
    input  zt_ctx_t                ctx_l2,
    input  logic                   s1_bare_l2,
    input  logic                   g_bare_l2,
    output logic    [L2_MSHRS-1:0] match_l2,
    input  zt_access_set_t         access_l2,
    input  logic                   hint_l2,
    output logic    [L2_MSHRS-1:0] late_keep_l2,

    // allocate or merge at L3
    input logic                            alloc_l3,
    input logic                            alloc_virt_l3,
    input zt_vpn_t                         alloc_vpn_l3,
    input zt_ctx_t                         alloc_ctx_l3,
    input logic                            alloc_s1_bare_l3,
    input logic                            alloc_g_bare_l3,
    input logic                            alloc_pref_l3,
    input logic                            alloc_nofill_l3,
    input logic                            merge_l3,
    input zt_mshr_id_t                     merge_id_l3,
    input logic        [DTLB_MQ_DEPTH-1:0] wait_dtlb_l3,
    input logic        [ITLB_MQ_DEPTH-1:0] wait_itlb_l3,
    input zt_access_set_t                  access_l3,

    // waiter of a lookup at L0
    input logic       lookup_l0,
    input logic       lookup_itlb_l0,
    input zt_mq_tag_t lookup_tag_l0,
    input zt_access_e lookup_access_l0,
    input zt_priv_e   lookup_priv_l0,
    input logic       lookup_nonspec_l0,
    input logic       lookup_hint_l0,
    /* verilator lint_off UNUSEDSIGNAL */
    input zt_ctx_t    lookup_ctx_l0,
    /* verilator lint_on UNUSEDSIGNAL */

    // ITLB tags whose hint now has a fetch waiting
    input logic [ITLB_MQ_DEPTH-1:0] merge_itlb,

    // waiters a fill keeps, checked at L2
    input  logic                     fill_l2,
    input  zt_mshr_id_t              fill_id_l2,
    output logic [DTLB_MQ_DEPTH-1:0] keep_dtlb_l3,
    output logic [ITLB_MQ_DEPTH-1:0] keep_itlb_l3,

    // answers, walks sent again and retirement
    input logic                     answer_l3,
    input zt_mshr_id_t              answer_id_l3,
    input logic                     resend_l3,
    input logic [DTLB_MQ_DEPTH-1:0] resend_dtlb_l3,
    input logic [ITLB_MQ_DEPTH-1:0] resend_itlb_l3,
    input logic                     close_l3,
    input logic                     retire_l3,
    input logic        written_l0,
    input zt_mshr_id_t written_id_l0,

    // fence start
    input logic      fence_start,
    input zt_fence_t fence,

    // prefetch release of a drain
    input  logic [L2_MSHRS-1:0] release_l3,
    output logic [L2_MSHRS-1:0] mshr_releasable,

    // fill queue
    output logic        fill_pending,
    output zt_mshr_id_t fill_id,
    input  logic        fill_pop,

    // state seen by the pipeline
    output logic         [          L2_MSHRS-1:0]                    mshr_valid,
    output logic         [          L2_MSHRS-1:0]                    mshr_open,
    output logic         [          L2_MSHRS-1:0]                    mshr_answered,
    output logic         [          L2_MSHRS-1:0]                    mshr_pref,
    output logic         [          L2_MSHRS-1:0]                    mshr_nofill,
    output logic         [          L2_MSHRS-1:0]                    mshr_unanswered,
    output logic         [          L2_MSHRS-1:0]                    mshr_stored,
    output logic         [          L2_MSHRS-1:0][DTLB_MQ_DEPTH-1:0] mshr_wait_dtlb,
    output logic         [          L2_MSHRS-1:0][ITLB_MQ_DEPTH-1:0] mshr_wait_itlb,
    output logic         [          L2_MSHRS-1:0]                    mshr_virt,
    output zt_vpn_t      [          L2_MSHRS-1:0]                    mshr_vpn,
    output zt_ctx_t      [          L2_MSHRS-1:0]                    mshr_ctx,
    output logic         [          L2_MSHRS-1:0]                    mshr_s1_bare,
    output logic         [          L2_MSHRS-1:0]                    mshr_g_bare,
    output zt_walk_rsp_t [          L2_MSHRS-1:0]                    mshr_result,
    output logic         [$clog2(L2_MSHRS+1)-1:0]                    free_count,
    output logic         [$clog2(L2_MSHRS+1)-1:0]                    pref_count,

    // walker
    output zt_walk_req_t     l2_ptw_req,
    input  logic             ptw_l2_ready,
    input  logic             ptw_l2_pref_ready,
    output zt_walk_promote_t l2_ptw_promote,
    output logic [L2_MSHRS-1:0] l2_ptw_kill,
    input  zt_walk_rsp_t     ptw_l2_rsp
);

  localparam int unsigned COUNT_W = $clog2(L2_MSHRS + 1);
  localparam int unsigned FIFO_PTR_W = MSHR_W + 1;
  localparam logic [1:0] RETIRE_DELAY = 2'd3;

  // Per-entry control state
  logic [L2_MSHRS-1:0] valid_q;
  logic [L2_MSHRS-1:0] nomerge_q;
  logic [L2_MSHRS-1:0] nofill_q;
  logic [L2_MSHRS-1:0] pref_q;
  logic [L2_MSHRS-1:0] sent_q;
  logic [L2_MSHRS-1:0] accepted_q;
  logic [L2_MSHRS-1:0] result_q;
  logic [L2_MSHRS-1:0] answered_q;
  logic [L2_MSHRS-1:0] retiring_q;
  logic [L2_MSHRS-1:0] released_q;
  logic [L2_MSHRS-1:0][1:0] retire_count_q;
  logic [L2_MSHRS-1:0][DTLB_MQ_DEPTH-1:0] wait_dtlb_q;
  logic [L2_MSHRS-1:0][ITLB_MQ_DEPTH-1:0] wait_itlb_q;
  logic [L2_MSHRS-1:0] resent_q;
  zt_access_set_t [L2_MSHRS-1:0] access_q;
  zt_access_set_t [L2_MSHRS-1:0] sent_access_q;
  logic [L2_MSHRS-1:0] late_a_q;
  logic [L2_MSHRS-1:0] late_d_q;

  // Access of every L1 tag that may wait on an MSHR
  typedef struct packed {
    zt_access_e access;
    zt_priv_e priv;
    logic nonspec;
    logic hint;
  } waiter_t;

  waiter_t [DTLB_MQ_DEPTH-1:0] waiter_dtlb_q;
  waiter_t [ITLB_MQ_DEPTH-1:0] waiter_itlb_q;

  // SUM and MXR of every L1 tag's lookup, which differ between waiters with update off
  typedef struct packed {
    logic sum;
    logic mxr;
    logic vsum;
    logic vmxr;
  } view_t;

  view_t [DTLB_MQ_DEPTH-1:0] view_dtlb_q;
  view_t [ITLB_MQ_DEPTH-1:0] view_itlb_q;

  zt_access_set_t resend_access;
  logic [DTLB_MQ_DEPTH-1:0] keep_dtlb_d;
  logic [ITLB_MQ_DEPTH-1:0] keep_itlb_d;

  // Per-entry key and result
  logic [L2_MSHRS-1:0] virt_q;
  zt_vpn_t [L2_MSHRS-1:0] vpn_q;
  zt_ctx_t [L2_MSHRS-1:0] ctx_q;
  logic [L2_MSHRS-1:0] s1_bare_q;
  logic [L2_MSHRS-1:0] g_bare_q;
  zt_walk_rsp_t [L2_MSHRS-1:0] result_data_q;
  zt_access_set_t [L2_MSHRS-1:0] stale_q;

  // Fill queue of MSHR indexes
  zt_mshr_id_t [L2_MSHRS-1:0] fifo_q;
  logic [FIFO_PTR_W-1:0] fifo_wr_q;
  logic [FIFO_PTR_W-1:0] fifo_rd_q;

  // Allocation
  zt_mshr_id_t free_id;

  // Walk request
  zt_mshr_id_t rr_q;
  logic walk_xfer;
  logic walk_load;
  logic walk_found;
  zt_mshr_id_t walk_id;
  logic [L2_MSHRS-1:0] covered;
  logic [L2_MSHRS-1:0] cancel;
  logic [L2_MSHRS-1:0] release_free;
  logic [L2_MSHRS-1:0] need_walk;
  logic [L2_MSHRS-1:0] walk_demand;
  logic [L2_MSHRS-1:0] walk_pref;

  // Walk response decode
  logic rsp_marker;
  logic rsp_is_pref;
  logic rsp_store;
  logic rsp_drop;
  logic rsp_restart;
  logic [L2_MSHRS-1:0] promote_now;
  logic notice_now;
  zt_access_set_t merge_access;

  // Compare keys
  // SUM and MXR count only with update on, where they decide which waiters take part in an
  // update. Without it a walk does not depend on them.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic key_equal(input logic virt_a, input zt_vpn_t vpn_a, input zt_ctx_t ctx_a,
                                     input logic s1_a, input logic g_a, input logic virt_b,
                                     input zt_vpn_t vpn_b, input zt_ctx_t ctx_b, input logic s1_b,
                                     input logic g_b);
    logic same;
    same = (virt_a == virt_b) && (vpn_a == vpn_b) && (s1_a == s1_b) && (g_a == g_b) &&
        (ctx_a.menv_pbmte == ctx_b.menv_pbmte);
    if (virt_a) begin
      same &= (ctx_a.vsatp == ctx_b.vsatp) && (ctx_a.hgatp == ctx_b.hgatp) &&
          (ctx_a.henv_pbmte == ctx_b.henv_pbmte);
    end else begin
      same &= (ctx_a.satp == ctx_b.satp);
    end
    if (ctx_a.menv_adue || ctx_b.menv_adue) begin
      same &= (ctx_a.menv_adue == ctx_b.menv_adue) && (ctx_a.henv_adue == ctx_b.henv_adue) &&
          (ctx_a.sum == ctx_b.sum) && (ctx_a.mxr == ctx_b.mxr) && (ctx_a.vsum == ctx_b.vsum) &&
          (ctx_a.vmxr == ctx_b.vmxr);
    end
    return same;
  endfunction

  // Keep a waiter whose access can set the bit its check fails on, to walk again for it.
  // A walk whose set lacked the waiter's access ends with an A-clear fault where no access of
  // its set could set A (a prefetch promoted or a hint merged after the leaf was decoded), so
  // such a waiter is kept as well. A fault of the final GPA's walk comes after the VS leaf, whose
  // check then decides, because the G-stage bits of such a result are clear.
  function automatic logic keep_waiter(input zt_walk_rsp_t result, input logic virt,
                                       input zt_ctx_t ctx, input zt_access_set_t sent,
                                       input waiter_t waiter);
    zt_check_t check;
    logic settable;
    logic unsent;
    check = zt_perm_check(result.entry.leaf, virt, result.entry.tag.s1_bare,
                          result.entry.tag.g_bare, waiter.access, waiter.priv, ctx);
    settable = ((result.fault.exc == EXC_NONE) || result.final_gpa_fault) &&
        zt_update_on(ctx, virt, check.exc) &&
        ((check.reason == RSN_A_CLEAR) || ((check.reason == RSN_D_CLEAR) &&
        (waiter.access == ACC_STORE) && waiter.nonspec));
    unsent = (result.fault.reason == RSN_A_CLEAR) && (result.fault.exc != EXC_ACCESS) &&
        zt_update_on(ctx, virt, result.fault.exc) &&
        !zt_access_in(sent, waiter.access, waiter.priv, waiter.nonspec);
    return !waiter.hint && (settable || unsent) &&
        !zt_access_in(zt_failed_accesses(result.update_failures), waiter.access, waiter.priv,
                      waiter.nonspec);
  endfunction

  // Flag a result with A or D clear in a stage with update on
  function automatic logic [1:0] late_flags(input zt_walk_rsp_t result, input logic virt,
                                            input zt_ctx_t ctx);
    logic vs_on;
    logic g_on;
    logic a_clear;
    logic d_clear;
    vs_on = !result.entry.tag.s1_bare && zt_update_on(ctx, virt, EXC_PAGE);
    g_on = virt && !result.entry.tag.g_bare && zt_update_on(ctx, virt, EXC_GUEST_PAGE);
    a_clear = (vs_on && !result.entry.leaf.perm_vs.a) || (g_on && !result.entry.leaf.perm_g.a);
    d_clear = (vs_on && !result.entry.leaf.perm_vs.d) || (g_on && !result.entry.leaf.perm_g.d);
    // take the VS leaf alone ahead of a fault of the final GPA's walk
    if (result.fault.exc != EXC_NONE) begin
      a_clear = (result.fault.reason == RSN_A_CLEAR) && (result.fault.exc != EXC_ACCESS) &&
          zt_update_on(ctx, virt, result.fault.exc);
      d_clear = 1'b0;
      if (result.final_gpa_fault && vs_on) begin
        a_clear |= !result.entry.leaf.perm_vs.a;
        d_clear = !result.entry.leaf.perm_vs.d;
      end
    end
    return {a_clear, d_clear};
  endfunction

  // Keep a waiter whose own check of a result fails when a walk-cache hit took part, to walk
  // again without the walk caches. A waiter whose update failed keeps that failure's fault.
  function automatic logic stale_waiter(input zt_walk_rsp_t result, input logic virt,
                                        input zt_ctx_t ctx, input view_t view,
                                        input waiter_t waiter);
    zt_l2_rsp_t rsp;
    zt_ctx_t own;
    zt_mq_answer_t answer;
    logic failed;
    rsp = '0;
    rsp.entry = result.entry;
    rsp.gpa = result.gpa;
    rsp.fault = result.fault;
    rsp.final_gpa_fault = result.final_gpa_fault;
    own = ctx;
    {own.sum, own.mxr, own.vsum, own.vmxr} = view;
    answer = zt_mq_answer(rsp, result.entry.tag.vpn, virt, waiter.access, waiter.priv,
                          waiter.nonspec, own);
    failed = zt_access_in(zt_failed_accesses(result.update_failures), waiter.access, waiter.priv,
                          waiter.nonspec);
    return result.cached && !waiter.hint && !failed && (answer.fault.exc != EXC_NONE);
  endfunction

  // Accesses that stale_waiter keeps. With update off SUM and MXR are taken as 0, which keeps
  // every access that may fail under some waiter's context.
  function automatic zt_access_set_t stale_accesses(input zt_walk_rsp_t result, input logic virt,
                                                    input zt_ctx_t ctx);
    zt_access_set_t set;
    view_t view;
    set = '0;
    view = ctx.menv_adue ? '{ctx.sum, ctx.mxr, ctx.vsum, ctx.vmxr} : '0;
    // kinds 0 to 3 are those of zt_access_e with a speculative store, and kind 4 is a
    // non-speculative store
    for (int kind = 0; kind < 5; kind++) begin
      for (int mode = 0; mode < 2; mode++) begin
        waiter_t waiter;
        waiter.access = (kind == 4) ? ACC_STORE : zt_access_e'(kind);
        waiter.priv = (mode == 1) ? PRIV_S : PRIV_U;
        waiter.nonspec = (kind == 4);
        waiter.hint = 1'b0;
        if (stale_waiter(result, virt, ctx, view, waiter)) begin
          set |= zt_access_one(waiter.access, waiter.priv, waiter.nonspec);
        end
      end
    end
    return set;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Match the L2 key
  // An allocation made at L3 in this cycle is not in the flops yet, so it is compared directly.
  always_comb begin
    for (int i = 0; i < L2_MSHRS; i++) begin
      match_l2[i] = valid_q[i] && key_equal(
        virt_q[i],
        vpn_q[i],
        ctx_q[i],
        s1_bare_q[i],
        g_bare_q[i],
        virt_l2,
        vpn_l2,
        ctx_l2,
        s1_bare_l2,
        g_bare_l2
      );
    end
    if (alloc_l3 && key_equal(
            alloc_virt_l3,
            alloc_vpn_l3,
            alloc_ctx_l3,
            alloc_s1_bare_l3,
            alloc_g_bare_l3,
            virt_l2,
            vpn_l2,
            ctx_l2,
            s1_bare_l2,
            g_bare_l2
        )) begin
      match_l2[free_id] = 1'b1;
    end
  end

  // Record the access of every lookup as it enters
  // A tag has one request at a time, so its record stays put while the tag waits on an MSHR.
  always_ff @(posedge clk) begin
    if (lookup_l0) begin
      if (lookup_itlb_l0) begin
        waiter_itlb_q[lookup_tag_l0[$clog2(ITLB_MQ_DEPTH)-1:0]] <=
            '{lookup_access_l0, lookup_priv_l0, lookup_nonspec_l0, lookup_hint_l0};
      end else begin
        waiter_dtlb_q[lookup_tag_l0] <=
            '{lookup_access_l0, lookup_priv_l0, lookup_nonspec_l0, lookup_hint_l0};
      end
    end

    // Take a hint that a fetch merged into as that fetch
    for (int tag = 0; tag < ITLB_MQ_DEPTH; tag++) begin
      if (merge_itlb[tag]) waiter_itlb_q[tag].hint <= 1'b0;
    end
  end

  // Record the SUM and MXR bits of every lookup
  always_ff @(posedge clk) begin
    if (lookup_l0) begin
      if (lookup_itlb_l0) begin
        view_itlb_q[lookup_tag_l0[$clog2(ITLB_MQ_DEPTH)-1:0]] <=
            '{lookup_ctx_l0.sum, lookup_ctx_l0.mxr, lookup_ctx_l0.vsum, lookup_ctx_l0.vmxr};
      end else begin
        view_dtlb_q[lookup_tag_l0] <=
            '{lookup_ctx_l0.sum, lookup_ctx_l0.mxr, lookup_ctx_l0.vsum, lookup_ctx_l0.vmxr};
      end
    end
  end

  // Check every tag against the result of a fill at L2, and register the waiters to keep
  // Every tag is checked, not only the waiters, because a lookup merging at L3 in this cycle
  // joins the waiters after the check.
  always_comb begin
    for (int tag = 0; tag < DTLB_MQ_DEPTH; tag++) begin
      keep_dtlb_d[tag] = fill_l2 && keep_waiter(result_data_q[fill_id_l2], virt_q[fill_id_l2],
                                                ctx_q[fill_id_l2], sent_access_q[fill_id_l2],
                                                waiter_dtlb_q[tag]);
      keep_dtlb_d[tag] |= fill_l2 && stale_waiter(result_data_q[fill_id_l2], virt_q[fill_id_l2],
                                                  ctx_q[fill_id_l2], view_dtlb_q[tag],
                                                  waiter_dtlb_q[tag]);
    end
    for (int tag = 0; tag < ITLB_MQ_DEPTH; tag++) begin
      keep_itlb_d[tag] = fill_l2 && keep_waiter(result_data_q[fill_id_l2], virt_q[fill_id_l2],
                                                ctx_q[fill_id_l2], sent_access_q[fill_id_l2],
                                                waiter_itlb_q[tag]);
      keep_itlb_d[tag] |= fill_l2 && stale_waiter(result_data_q[fill_id_l2], virt_q[fill_id_l2],
                                                  ctx_q[fill_id_l2], view_itlb_q[tag],
                                                  waiter_itlb_q[tag]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_dtlb_l3 <= '0;
      keep_itlb_l3 <= '0;
    end else begin
      keep_dtlb_l3 <= keep_dtlb_d;
      keep_itlb_l3 <= keep_itlb_d;
    end
  end

  // Gather the access set of the waiters a walk is sent again for
  always_comb begin
    resend_access = '0;
    for (int tag = 0; tag < DTLB_MQ_DEPTH; tag++) begin
      if (resend_dtlb_l3[tag] && !waiter_dtlb_q[tag].hint) begin
        resend_access |= zt_access_one(waiter_dtlb_q[tag].access, waiter_dtlb_q[tag].priv,
                                       waiter_dtlb_q[tag].nonspec);
      end
    end
    for (int tag = 0; tag < ITLB_MQ_DEPTH; tag++) begin
      if (resend_itlb_l3[tag] && !waiter_itlb_q[tag].hint) begin
        resend_access |= zt_access_one(waiter_itlb_q[tag].access, waiter_itlb_q[tag].priv,
                                       waiter_itlb_q[tag].nonspec);
      end
    end
  end

  // Find a free entry and count occupancy
  always_comb begin
    free_id = '0;
    free_count = '0;
    pref_count = '0;
    for (int i = L2_MSHRS - 1; i >= 0; i--) begin
      if (!valid_q[i]) free_id = zt_mshr_id_t'(i);
    end
    for (int i = 0; i < L2_MSHRS; i++) begin
      free_count += COUNT_W'(!valid_q[i]);
      pref_count += COUNT_W'(valid_q[i] && pref_q[i]);
    end
  end

  // Decode the walk response
  always_comb begin
    promote_now = '0;
    if (merge_l3) promote_now[merge_id_l3] = pref_q[merge_id_l3];
    merge_access = merge_l3 ? access_l3 : '0;
    notice_now = merge_l3 && (promote_now[merge_id_l3] ||
        ((access_l3 != '0) && !result_q[merge_id_l3] && ctx_q[merge_id_l3].menv_adue));
    rsp_marker = ptw_l2_rsp.nofill && (ptw_l2_rsp.fault.exc == EXC_ACCESS) &&
        (ptw_l2_rsp.fault.reason == RSN_NONE);
    rsp_is_pref = pref_q[ptw_l2_rsp.mshr] && !promote_now[ptw_l2_rsp.mshr];
    rsp_restart = ptw_l2_rsp.valid && rsp_marker && !rsp_is_pref;
    rsp_drop = ptw_l2_rsp.valid && rsp_is_pref &&
        (rsp_marker || ptw_l2_rsp.nofill || (ptw_l2_rsp.fault.exc != EXC_NONE));
    rsp_store = ptw_l2_rsp.valid && !rsp_restart && !rsp_drop;
  end

  // Pick the next walk, demand before prefetch, round-robin within each
  // The round-robin pointer masks the lower entries instead of rotating the vector, which
  // keeps the pointer off the long select path.
  always_comb begin
    logic [L2_MSHRS-1:0] upper;
    logic [L2_MSHRS-1:0] pick;
    need_walk   = valid_q & ~sent_q & ~result_q & ~retiring_q;
    walk_demand = need_walk & ~pref_q;
    walk_pref   = need_walk & pref_q;
    walk_xfer   = l2_ptw_req.valid && (l2_ptw_req.prefetch ? ptw_l2_pref_ready : ptw_l2_ready);
    for (int i = 0; i < L2_MSHRS; i++) upper[i] = (zt_mshr_id_t'(i) >= rr_q);
    if (walk_demand != '0) pick = walk_demand;
    else if (ptw_l2_pref_ready && !walk_xfer) pick = walk_pref;
    else pick = '0;
    if ((pick & upper) != '0) pick &= upper;
    walk_found = (pick != '0);
    walk_id = '0;
    for (int i = L2_MSHRS - 1; i >= 0; i--) begin
      if (pick[i]) walk_id = zt_mshr_id_t'(i);
    end
    walk_load = walk_found && (!l2_ptw_req.valid || walk_xfer);
  end

  // Find the entries a fence start covers
  // A covered prefetch that has not gone to the walker is cancelled at once. No demand merges
  // into it in this cycle, because the lookup at L3 has the same context and page and is covered
  // too.
  always_comb begin
    for (int i = 0; i < L2_MSHRS; i++) begin
      covered[i] = fence_start && zt_fence_hits_walk(
          fence,
          virt_q[i],
          zt_ctx_vmid(
              ctx_q[i], virt_q[i]
          ),
          zt_ctx_asid(
              ctx_q[i], virt_q[i]),
          vpn_q[i],
          zt_ctx_root_size(
              ctx_q[i], virt_q[i])
      );
      cancel[i] = covered[i] && valid_q[i] && pref_q[i] && !sent_q[i] && !result_q[i] &&
          !retiring_q[i] && !(walk_load && (walk_id == zt_mshr_id_t'(i)));
    end
  end

  // Free a released prefetch at once if its walk has not been sent, and kill it in the walker
  // otherwise, where it answers with the drop marker
  always_comb begin
    for (int i = 0; i < L2_MSHRS; i++) begin
      release_free[i] = release_l3[i] && !sent_q[i] &&
          !(walk_load && (walk_id == zt_mshr_id_t'(i)));
    end
  end

  assign mshr_releasable = valid_q & pref_q & ~result_q & ~retiring_q & ~released_q;
  assign l2_ptw_kill = released_q & valid_q & ~result_q;

  // Update the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      nomerge_q <= '0;
      nofill_q <= '0;
      pref_q <= '0;
      sent_q <= '0;
      accepted_q <= '0;
      result_q <= '0;
      answered_q <= '0;
      retiring_q <= '0;
      released_q <= '0;
      retire_count_q <= '0;
      wait_dtlb_q <= '0;
      wait_itlb_q <= '0;
      resent_q <= '0;
      access_q <= '0;
    end else begin
      // count down retirement
      for (int i = 0; i < L2_MSHRS; i++) begin
        if (retiring_q[i]) begin
          retire_count_q[i] <= retire_count_q[i] - 2'd1;
          if (retire_count_q[i] == 2'd1) begin
            valid_q[i] <= 1'b0;
            retiring_q[i] <= 1'b0;
          end
        end
      end

      // mark entries covered by a fence start
      nomerge_q <= nomerge_q | covered | release_l3;
      if (close_l3) nomerge_q[merge_id_l3] <= 1'b1;
      nofill_q  <= nofill_q | covered | release_l3;
      released_q <= released_q | release_l3;

      // record a merge and promote a prefetch
      if (merge_l3) begin
        wait_dtlb_q[merge_id_l3] <= wait_dtlb_q[merge_id_l3] | wait_dtlb_l3;
        wait_itlb_q[merge_id_l3] <= wait_itlb_q[merge_id_l3] | wait_itlb_l3;
        access_q[merge_id_l3] <= access_q[merge_id_l3] | access_l3;
        pref_q[merge_id_l3] <= 1'b0;
      end

      // allocate
      if (alloc_l3) begin
        valid_q[free_id] <= 1'b1;
        nomerge_q[free_id] <= alloc_nofill_l3;
        nofill_q[free_id] <= alloc_nofill_l3;
        pref_q[free_id] <= alloc_pref_l3;
        sent_q[free_id] <= 1'b0;
        accepted_q[free_id] <= 1'b0;
        result_q[free_id] <= 1'b0;
        answered_q[free_id] <= 1'b0;
        retiring_q[free_id] <= 1'b0;
        released_q[free_id] <= 1'b0;
        wait_dtlb_q[free_id] <= wait_dtlb_l3;
        wait_itlb_q[free_id] <= wait_itlb_l3;
        resent_q[free_id] <= 1'b0;
        access_q[free_id] <= access_l3;
      end

      // send and accept walks
      if (walk_load) sent_q[walk_id] <= 1'b1;
      if (walk_xfer) accepted_q[l2_ptw_req.mshr] <= 1'b1;

      // take the walk response
      if (rsp_restart) begin
        sent_q[ptw_l2_rsp.mshr] <= 1'b0;
        accepted_q[ptw_l2_rsp.mshr] <= 1'b0;
      end
      if (rsp_drop) valid_q[ptw_l2_rsp.mshr] <= 1'b0;
      for (int i = 0; i < L2_MSHRS; i++) begin
        if (cancel[i] || release_free[i]) valid_q[i] <= 1'b0;
      end
      if (rsp_store) result_q[ptw_l2_rsp.mshr] <= 1'b1;

      // answer, then retire
      // An entry stays three more cycles, so that every lookup that read the set before the
      // fill was written still finds the result at L3 instead of walking again.
      if (answer_l3) answered_q[answer_id_l3] <= 1'b1;

      // keep the waiters the fill left and walk again for them
      if (resend_l3) begin
        wait_dtlb_q[answer_id_l3] <= resend_dtlb_l3;
        wait_itlb_q[answer_id_l3] <= resend_itlb_l3;
        access_q[answer_id_l3] <= resend_access;
        resent_q[answer_id_l3] <= 1'b1;
        result_q[answer_id_l3] <= 1'b0;
        sent_q[answer_id_l3] <= 1'b0;
        accepted_q[answer_id_l3] <= 1'b0;
      end
      if (retire_l3) begin
        retiring_q[answer_id_l3] <= 1'b1;
        retire_count_q[answer_id_l3] <= RETIRE_DELAY;
      end
      if (written_l0) begin
        retiring_q[written_id_l0] <= 1'b1;
        retire_count_q[written_id_l0] <= RETIRE_DELAY;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_l3) begin
      virt_q[free_id] <= alloc_virt_l3;
      vpn_q[free_id] <= alloc_vpn_l3;
      ctx_q[free_id] <= alloc_ctx_l3;
      s1_bare_q[free_id] <= alloc_s1_bare_l3;
      g_bare_q[free_id] <= alloc_g_bare_l3;
    end
    if (rsp_store) begin
      result_data_q[ptw_l2_rsp.mshr] <= ptw_l2_rsp;
      {late_a_q[ptw_l2_rsp.mshr], late_d_q[ptw_l2_rsp.mshr]} <=
          late_flags(ptw_l2_rsp, virt_q[ptw_l2_rsp.mshr], ctx_q[ptw_l2_rsp.mshr]);
      stale_q[ptw_l2_rsp.mshr] <=
          stale_accesses(ptw_l2_rsp, virt_q[ptw_l2_rsp.mshr], ctx_q[ptw_l2_rsp.mshr]);
    end
    if (rsp_store) fifo_q[fifo_wr_q[MSHR_W-1:0]] <= ptw_l2_rsp.mshr;
  end

  // Fill queue pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q <= '0;
      fifo_rd_q <= '0;
    end else begin
      if (rsp_store) fifo_wr_q <= fifo_wr_q + FIFO_PTR_W'(1);
      if (fill_pop) fifo_rd_q <= fifo_rd_q + FIFO_PTR_W'(1);
    end
  end

  assign fill_pending = (fifo_wr_q != fifo_rd_q);
  assign fill_id = fifo_q[fifo_rd_q[MSHR_W-1:0]];

  // Keep the access set each walk was sent with
  always_ff @(posedge clk) begin
    if (walk_load) begin
      sent_access_q[walk_id] <= access_q[walk_id] |
          ((merge_l3 && (merge_id_l3 == walk_id)) ? merge_access : '0);
    end else if (l2_ptw_req.valid && !walk_xfer && merge_l3 &&
                 (merge_id_l3 == l2_ptw_req.mshr)) begin
      sent_access_q[l2_ptw_req.mshr] <= l2_ptw_req.access | merge_access;
    end
  end

  // Walk request and promotion toward the walker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_ptw_req <= '0;
      l2_ptw_promote <= '0;
      rr_q <= '0;
    end else begin
      l2_ptw_promote <= '0;
      if (walk_load) begin
        l2_ptw_req.valid <= 1'b1;
        l2_ptw_req.mshr <= walk_id;
        l2_ptw_req.vpn <= vpn_q[walk_id];
        l2_ptw_req.virt <= virt_q[walk_id];
        l2_ptw_req.ctx <= ctx_q[walk_id];
        l2_ptw_req.prefetch <= pref_q[walk_id] && !promote_now[walk_id];
        l2_ptw_req.nofill <= nofill_q[walk_id] || covered[walk_id];
        l2_ptw_req.access <= access_q[walk_id] |
            ((merge_l3 && (merge_id_l3 == walk_id)) ? merge_access : '0);
        l2_ptw_req.resent <= resent_q[walk_id];
        rr_q <= walk_id + zt_mshr_id_t'(1);
      end else if (walk_xfer) begin
        l2_ptw_req.valid <= 1'b0;
      end else if (l2_ptw_req.valid) begin
        // update a waiting request
        if (promote_now[l2_ptw_req.mshr]) l2_ptw_req.prefetch <= 1'b0;
        if (merge_l3 && (merge_id_l3 == l2_ptw_req.mshr)) begin
          l2_ptw_req.access <= l2_ptw_req.access | merge_access;
        end
        if (fence_start && zt_fence_hits_walk(
                fence,
                l2_ptw_req.virt,
                zt_ctx_vmid(
                    l2_ptw_req.ctx, l2_ptw_req.virt
                ),
                zt_ctx_asid(
                    l2_ptw_req.ctx, l2_ptw_req.virt),
                l2_ptw_req.vpn,
                zt_ctx_root_size(
                    l2_ptw_req.ctx, l2_ptw_req.virt)
            )) begin
          l2_ptw_req.nofill <= 1'b1;
        end
      end
      // promote a walk still running, or add the access of a merge to it
      if (notice_now && !(ptw_l2_rsp.valid && ptw_l2_rsp.mshr == merge_id_l3) &&
          (accepted_q[merge_id_l3] || (walk_xfer && l2_ptw_req.mshr == merge_id_l3))) begin
        l2_ptw_promote.valid <= 1'b1;
        l2_ptw_promote.mshr <= merge_id_l3;
        l2_ptw_promote.promote <= promote_now[merge_id_l3];
        l2_ptw_promote.access <= access_l3;
      end
    end
  end

  // Match the lookup at L2 against every answered result that it must walk again for
  // The match is read at L3, so it is formed from the state that the entries will have then. An
  // answer decided at L3 in this cycle is taken in, and an allocation clears its entry's answer.
  // The result and its late and stale flags do not change while an entry is answered, because
  // no walk is out for it. A close, retire, kill or release changes only whether the entry is
  // open, which L3 reads from the entries itself.
  always_comb begin
    logic [L2_MSHRS-1:0] answered_next;
    answered_next = answered_q;
    if (alloc_l3) answered_next[free_id] = 1'b0;
    if (answer_l3) answered_next[answer_id_l3] = 1'b1;
    for (int i = 0; i < L2_MSHRS; i++) begin
      late_keep_l2[i] = answered_next[i] && !hint_l2 && (late_a_q[i] ||
          ((access_l2.store != '0) && late_d_q[i]) || ((stale_q[i] & access_l2) != '0));
    end
  end

  // State seen by the pipeline
  always_comb begin
    mshr_valid = valid_q;
    mshr_open = valid_q & ~nomerge_q;
    mshr_answered = answered_q;
    mshr_pref = pref_q;
    mshr_nofill = nofill_q;
    mshr_unanswered = valid_q & result_q & ~answered_q;
    mshr_stored = '0;
    if (rsp_store) mshr_stored[ptw_l2_rsp.mshr] = 1'b1;
    mshr_wait_dtlb = wait_dtlb_q;
    mshr_wait_itlb = wait_itlb_q;
    mshr_virt = virt_q;
    mshr_vpn = vpn_q;
    mshr_ctx = ctx_q;
    mshr_s1_bare = s1_bare_q;
    mshr_g_bare = g_bare_q;
    mshr_result = result_data_q;
  end

endmodule
