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
    input  zt_l2_req_t itlb_l2_req,
    output logic       l2_itlb_ready,
    output zt_l2_rsp_t l2_itlb_rsp,

    // prefetcher
    input  zt_pref_req_t   pref_l2_req,
    output logic           l2_pref_ready,
    output zt_pref_train_t l2_pref_train,

    // walker
    output zt_walk_req_t     l2_ptw_req,
    input  logic             ptw_l2_ready,
    input  logic             ptw_l2_pref_ready,
    output zt_walk_promote_t l2_ptw_promote,
    input  zt_walk_rsp_t     ptw_l2_rsp,

    // fence unit
    input  zt_l2_fence_req_t fence_l2_req,
    output logic             l2_fence_ready,

    // status
    output logic l2_idle,
    output logic l2_event_miss
);

  localparam int unsigned SET_W = $clog2(L2_SETS);
  localparam int unsigned SP_SET_W = $clog2(L2_SP_SETS);
  localparam int unsigned WAY_W = $clog2(L2_WAYS);
  localparam int unsigned COUNT_W = $clog2(L2_MSHRS + 1);
  localparam int unsigned SP_WAY_1G = L2_SP_WAYS - 1;
  localparam logic [1:0] DRAIN_DELAY = 2'd3;

  typedef enum logic [2:0] {
    OP_LOOKUP = 3'd0,
    OP_PREF   = 3'd1,
    OP_FILL   = 3'd2,
    OP_PROBE  = 3'd3,
    OP_SWEEP  = 3'd4
  } zt_l2_op_e;

  // One pipeline slot
  typedef struct packed {
    logic valid;
    zt_l2_op_e kind;
    logic itlb;
    zt_mq_tag_t tag;
    zt_access_e access;
    zt_priv_e priv;
    logic nofill;
    logic may_write;
    logic sp_read;
    logic virt;
    zt_vpn_t vpn;
    zt_vmid_t vmid;
    zt_asid_t asid;
    logic s1_bare;
    logic g_bare;
    zt_ctx_t ctx;
    zt_mshr_id_t mshr;
    logic [SET_W-1:0] set;
    logic [SP_SET_W-1:0] set_2m;
    logic [SP_SET_W-1:0] set_1g;
    zt_fence_t fence;
  } zt_l2_op_t;

  // Fill write waiting for the next L0 slot
  typedef struct packed {
    logic valid;
    logic sp;
    logic [WAY_W-1:0] way;
    logic [SET_W-1:0] set;
    logic [SP_SET_W-1:0] set_2m;
    logic [SP_SET_W-1:0] set_1g;
    zt_entry_t entry;
    logic pref;
    logic [L2_WAYS-1:0] dup;
    logic [L2_SP_WAYS-1:0] dup_sp;
    zt_mshr_id_t mshr;
  } zt_l2_write_t;

  // Pipeline
  zt_l2_op_t op_l0;
  zt_l2_op_t op_l1;
  zt_l2_op_t op_l2;
  zt_l2_op_t op_l3;
  zt_l2_write_t write_q;
  zt_l2_write_t write_d;

  // Arbiter
  logic open_q;
  logic fence_turn_q;
  logic itlb_turn_q;
  logic fill_busy_q;
  logic grant_fill;
  logic grant_fence;
  logic grant_dtlb;
  logic grant_itlb;
  logic grant_pref;
  logic demand_ok;
  logic pref_ok;
  logic fence_step;
  logic fill_may_write;
  logic [L2_MSHRS-1:0] result_held;
  logic [1:0] inflight;
  logic [1:0] pref_inflight;
  // only the Bare flags of the prefetch regime are used
  /* verilator lint_off UNUSEDSIGNAL */
  zt_regime_t pref_regime;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fence control
  logic fence_valid;
  logic fence_start;
  logic flash_all;
  logic flash_virt;
  logic drain_req;
  logic drain_armed_q;
  logic [L2_MSHRS-1:0] drain_mask_q;
  logic [1:0] drain_count_q;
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

  // L3 decisions
  logic nofill_l3;
  logic hit_l3;
  logic hit_sp_l3;
  zt_entry_t hit_entry_l3;
  logic hit_pref_l3;
  logic [L2_WAYS-1:0] first_l3;
  logic [L2_SP_WAYS-1:0] first_sp_l3;
  zt_check_t check_l3;
  logic good_hit_l3;
  logic [L2_MSHRS-1:0] open_l3;
  zt_mshr_id_t open_id_l3;
  logic [L2_WAYS-1:0] clear_l3;
  logic [L2_SP_WAYS-1:0] clear_sp_l3;
  logic [L2_WAYS-1:0] used_l3;
  logic [L2_SP_WAYS-1:0] used_sp_l3;
  zt_walk_rsp_t fill_result_l3;
  logic fill_writable_l3;
  logic [L2_WAYS-1:0] victim_l3;
  logic [L2_SP_WAYS-1:0] victim_sp_l3;
  logic [WAY_W-1:0] victim_q;
  logic [1:0] victim_2m_q;
  zt_l2_rsp_t dtlb_rsp_d;
  zt_l2_rsp_t itlb_rsp_d;
  zt_pref_train_t train_d;
  logic event_miss_d;

  // MSHR file interface
  logic alloc_l3;
  logic alloc_pref_l3;
  logic merge_l3;
  logic [DTLB_MQ_DEPTH-1:0] wait_dtlb_l3;
  logic [ITLB_MQ_DEPTH-1:0] wait_itlb_l3;
  logic answer_l3;
  logic retire_l3;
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

  // Decide whether a walk result is held
  /* verilator lint_off UNUSEDSIGNAL */
  // These helpers take whole structs and read a few fields of them
  function automatic logic result_writable(input zt_walk_rsp_t result);
    logic fractured;
    fractured = result.entry.tag.virt && !result.entry.tag.s1_bare && !result.entry.tag.g_bare &&
        (result.entry.leaf.vs_size > result.entry.tag.size);
    return !result.nofill && (result.fault.exc == EXC_NONE) &&
        (result.entry.tag.size != SIZE_512G) && !fractured;
  endfunction

  function automatic logic op_covered(input zt_fence_t fence, input zt_l2_op_t op);
    return zt_fence_hits_ctx(fence, op.virt, op.vmid, op.asid);
  endfunction

  function automatic logic op_allocates(input zt_l2_op_t op);
    return op.valid && (op.kind == OP_LOOKUP || op.kind == OP_PREF);
  endfunction

  function automatic logic op_fence(input zt_l2_op_t op);
    return op.valid && (op.kind == OP_PROBE || op.kind == OP_SWEEP);
  endfunction

  // Build a lookup slot from an L1 request
  function automatic zt_l2_op_t lookup_op(input zt_l2_req_t req, input logic itlb);
    zt_l2_op_t  op;
    zt_regime_t regime;
    regime = zt_regime(req.ctx, req.virt, req.priv);
    op = '0;
    op.valid = 1'b1;
    op.kind = OP_LOOKUP;
    op.itlb = itlb;
    op.tag = req.tag;
    op.access = req.access;
    op.priv = req.priv;
    op.nofill = req.nofill;
    op.virt = req.virt;
    op.vpn = req.vpn;
    op.vmid = zt_ctx_vmid(req.ctx, req.virt);
    op.asid = zt_ctx_asid(req.ctx, req.virt);
    op.s1_bare = regime.s1_bare;
    op.g_bare = regime.g_bare;
    op.ctx = req.ctx;
    op.set = req.vpn[SET_W-1:0];
    op.set_2m = req.vpn[9+:SP_SET_W];
    op.set_1g = req.vpn[18+:SP_SET_W];
    return op;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the fence operation
  always_comb begin
    fence_valid = fence_l2_req.valid && open_q;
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
    pref_inflight = 2'(op_l1.valid && op_l1.kind == OP_PREF) + 2'(op_l2.valid && op_l2.kind == OP_PREF) +
        2'(op_l3.valid && op_l3.kind == OP_PREF);
    demand_ok = free_count > COUNT_W'(inflight);
    pref_ok = demand_ok && ((pref_count + COUNT_W'(pref_inflight)) < COUNT_W'(L2_PREF_MSHRS));
  end

  // Decide for every MSHR beforehand, to keep the result mux off the ready path
  always_comb begin
    for (int i = 0; i < L2_MSHRS; i++) result_held[i] = result_writable(mshr_result[i]);
  end

  // Arbitrate the L0 slot
  // Fills go first, so that a fence start never waits behind lookups.
  always_comb begin
    logic demand_want;
    fill_may_write = result_held[fill_id] && !mshr_nofill[fill_id];
    grant_fill = !write_q.valid && fill_pending && !(fill_may_write && fill_busy_q);
    demand_want = (dtlb_l2_req.valid || itlb_l2_req.valid) && demand_ok && open_q;
    grant_fence = 1'b0;
    grant_dtlb = 1'b0;
    grant_itlb = 1'b0;
    grant_pref = 1'b0;
    if (!write_q.valid && !grant_fill) begin
      if (fence_step && (!demand_want || fence_turn_q)) begin
        grant_fence = 1'b1;
      end else if (demand_want) begin
        if (dtlb_l2_req.valid && (!itlb_l2_req.valid || !itlb_turn_q)) grant_dtlb = 1'b1;
        else grant_itlb = 1'b1;
      end else if (pref_l2_req.valid && pref_ok && open_q) begin
        grant_pref = 1'b1;
      end
    end
  end

  assign l2_dtlb_ready = grant_dtlb;
  assign l2_itlb_ready = grant_itlb;
  assign l2_pref_ready = grant_pref;

  // Form the L0 slot
  assign pref_regime   = zt_regime(pref_l2_req.ctx, pref_l2_req.virt, PRIV_S);

  always_comb begin
    op_l0 = '0;
    if (grant_fill) begin
      op_l0.valid = 1'b1;
      op_l0.kind = OP_FILL;
      op_l0.mshr = fill_id;
      op_l0.may_write = fill_may_write;
      op_l0.virt = mshr_virt[fill_id];
      op_l0.vpn = mshr_vpn[fill_id];
      op_l0.ctx = mshr_ctx[fill_id];
      op_l0.vmid = zt_ctx_vmid(op_l0.ctx, op_l0.virt);
      op_l0.asid = zt_ctx_asid(op_l0.ctx, op_l0.virt);
      op_l0.s1_bare = mshr_s1_bare[fill_id];
      op_l0.g_bare = mshr_g_bare[fill_id];
      op_l0.set = op_l0.vpn[SET_W-1:0];
      op_l0.set_2m = op_l0.vpn[9+:SP_SET_W];
      op_l0.set_1g = op_l0.vpn[18+:SP_SET_W];
    end else if (grant_fence) begin
      op_l0.valid = 1'b1;
      op_l0.kind  = (fence_l2_req.op == L2F_PROBE) ? OP_PROBE : OP_SWEEP;
      op_l0.fence = fence_l2_req.fence;
      if (fence_l2_req.op == L2F_PROBE) begin
        op_l0.set = fence_l2_req.fence.addr[OFFSET_W+:SET_W];
        op_l0.set_2m = fence_l2_req.fence.addr[21+:SP_SET_W];
        op_l0.set_1g = fence_l2_req.fence.addr[30+:SP_SET_W];
        op_l0.sp_read = 1'b1;
      end else begin
        op_l0.set = fence_l2_req.index;
        op_l0.set_2m = fence_l2_req.index[SP_SET_W-1:0];
        op_l0.set_1g = fence_l2_req.index[SP_SET_W-1:0];
        op_l0.sp_read = (fence_l2_req.index < 8'(L2_SP_SETS));
      end
    end else if (grant_dtlb) begin
      op_l0 = lookup_op(dtlb_l2_req, 1'b0);
    end else if (grant_itlb) begin
      op_l0 = lookup_op(itlb_l2_req, 1'b1);
    end else if (grant_pref) begin
      op_l0.valid = 1'b1;
      op_l0.kind = OP_PREF;
      op_l0.access = ACC_LOAD;
      op_l0.priv = PRIV_S;
      op_l0.virt = pref_l2_req.virt;
      op_l0.vpn = pref_l2_req.vpn;
      op_l0.ctx = pref_l2_req.ctx;
      op_l0.vmid = zt_ctx_vmid(pref_l2_req.ctx, pref_l2_req.virt);
      op_l0.asid = zt_ctx_asid(pref_l2_req.ctx, pref_l2_req.virt);
      op_l0.s1_bare = pref_regime.s1_bare;
      op_l0.g_bare = pref_regime.g_bare;
      op_l0.set = pref_l2_req.vpn[SET_W-1:0];
      op_l0.set_2m = pref_l2_req.vpn[9+:SP_SET_W];
      op_l0.set_1g = pref_l2_req.vpn[18+:SP_SET_W];
    end
  end

  // Read and write the arrays
  // A sweep step reads the superpage ways only below index 64.
  zt_l2tlb_array u_array (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_l0        (op_l0.valid),
      .read_sp_l0     (op_l0.kind != OP_SWEEP || op_l0.sp_read),
      .set_l0         (op_l0.set),
      .set_2m_l0      (op_l0.set_2m),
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
      .write_1g_l0    (write_q.set_1g),
      .set_l3         (op_l3.set),
      .set_2m_l3      (op_l3.set_2m),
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
      .alloc_l3         (alloc_l3),
      .alloc_virt_l3    (op_l3.virt),
      .alloc_vpn_l3     (op_l3.vpn),
      .alloc_ctx_l3     (op_l3.ctx),
      .alloc_s1_bare_l3 (op_l3.s1_bare),
      .alloc_g_bare_l3  (op_l3.g_bare),
      .alloc_pref_l3    (alloc_pref_l3),
      .alloc_nofill_l3  (nofill_l3),
      .merge_l3         (merge_l3),
      .merge_id_l3      (open_id_l3),
      .wait_dtlb_l3     (wait_dtlb_l3),
      .wait_itlb_l3     (wait_itlb_l3),
      .answer_l3        (answer_l3),
      .answer_id_l3     (op_l3.mshr),
      .retire_l3        (retire_l3),
      .written_l0       (write_q.valid),
      .written_id_l0    (write_q.mshr),
      .fence_start      (fence_start),
      .fence            (fence_l2_req.fence),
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
    end
  end

  // Select the hit at L3, 4 KiB ways first
  always_comb begin
    first_l3 = '0;
    first_sp_l3 = '0;
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (match_l3[way]) first_l3 = L2_WAYS'(1) << way;
    end
    for (int way = L2_SP_WAYS - 1; way >= 0; way--) begin
      if (match_sp_l3[way]) first_sp_l3 = L2_SP_WAYS'(1) << way;
    end
    hit_sp_l3 = !(|match_l3) && (|match_sp_l3);
    hit_l3 = (|match_l3) || (|match_sp_l3);
    hit_entry_l3 = '0;
    hit_pref_l3 = 1'b0;
    for (int way = 0; way < L2_WAYS; way++) begin
      if (first_l3[way]) begin
        hit_entry_l3 |= entry_l3[way];
        hit_pref_l3 |= pref_l3[way];
      end
    end
    for (int way = 0; way < L2_SP_WAYS; way++) begin
      if (hit_sp_l3 && first_sp_l3[way]) begin
        hit_entry_l3 |= entry_sp_l3[way];
        hit_pref_l3 |= pref_sp_l3[way];
      end
    end
    check_l3 = zt_perm_check(
      hit_entry_l3.leaf,
      op_l3.virt,
      op_l3.s1_bare,
      op_l3.g_bare,
      op_l3.access,
      op_l3.priv,
      op_l3.ctx
    );
    good_hit_l3 = hit_l3 && !zt_check_rewalk(check_l3);
  end

  // Pick the fill way
  // A fill overwrites its own page where it is held, else takes a free way, else the
  // round-robin victim. Other copies of the page are cleared with the write.
  always_comb begin
    logic [L2_WAYS-1:0] free_ways;
    logic [L2_SP_WAYS-1:0] free_sp_ways;
    zt_size_e size;
    fill_result_l3 = mshr_result[op_l3.mshr];
    size = fill_result_l3.entry.tag.size;
    victim_l3 = '0;
    victim_sp_l3 = '0;
    free_ways = ~valid_l3;
    free_sp_ways = ~valid_sp_l3;
    if (size == SIZE_4K) begin
      if (|match_l3) begin
        victim_l3 = first_l3;
      end else if (|free_ways) begin
        for (int way = L2_WAYS - 1; way >= 0; way--) begin
          if (free_ways[way]) victim_l3 = L2_WAYS'(1) << way;
        end
      end else begin
        victim_l3 = L2_WAYS'(1) << victim_q;
      end
    end else if (size == SIZE_2M) begin
      if (|match_sp_l3[SP_WAY_1G-1:0]) begin
        victim_sp_l3 = first_sp_l3;
      end else if (|free_sp_ways[SP_WAY_1G-1:0]) begin
        for (int way = SP_WAY_1G - 1; way >= 0; way--) begin
          if (free_sp_ways[way]) victim_sp_l3 = L2_SP_WAYS'(1) << way;
        end
      end else begin
        victim_sp_l3 = L2_SP_WAYS'(1) << victim_2m_q;
      end
    end else begin
      victim_sp_l3[SP_WAY_1G] = 1'b1;
    end
  end

  // Act at L3
  always_comb begin
    nofill_l3 = op_l3.nofill || (fence_start && op_covered(fence_l2_req.fence, op_l3));
    open_l3 = mshr_match_l3 & mshr_open;
    open_id_l3 = '0;
    for (int i = L2_MSHRS - 1; i >= 0; i--) begin
      if (open_l3[i]) open_id_l3 = zt_mshr_id_t'(i);
    end
    alloc_l3 = 1'b0;
    alloc_pref_l3 = 1'b0;
    merge_l3 = 1'b0;
    wait_dtlb_l3 = '0;
    wait_itlb_l3 = '0;
    answer_l3 = 1'b0;
    retire_l3 = 1'b0;
    fill_writable_l3 = 1'b0;
    clear_l3 = '0;
    clear_sp_l3 = '0;
    used_l3 = '0;
    used_sp_l3 = '0;
    write_d = '0;
    dtlb_rsp_d = '0;
    itlb_rsp_d = '0;
    train_d = '0;
    event_miss_d = 1'b0;

    if (op_l3.valid) begin
      unique case (op_l3.kind)
        OP_LOOKUP: begin
          zt_l2_rsp_t rsp;
          rsp = '0;
          rsp.valid = 1'b1;
          rsp.waiters = DTLB_MQ_DEPTH'(1) << op_l3.tag;
          if (good_hit_l3) begin
            // answer from the array
            rsp.entry  = hit_entry_l3;
            rsp.nofill = nofill_l3;
            if (hit_pref_l3) begin
              used_l3 = hit_sp_l3 ? '0 : first_l3;
              used_sp_l3 = hit_sp_l3 ? first_sp_l3 : '0;
              train_d.valid = 1'b1;
              train_d.pref_hit = 1'b1;
              train_d.useful = 1'b1;
            end
          end else if (!nofill_l3 && (|open_l3) && mshr_answered[open_id_l3]) begin
            // answer from a walk result whose fill has not landed yet
            rsp.entry = mshr_result[open_id_l3].entry;
            rsp.gpa = mshr_result[open_id_l3].gpa;
            rsp.fault = mshr_result[open_id_l3].fault;
            rsp.nofill = mshr_result[open_id_l3].nofill;
          end else begin
            rsp.valid = 1'b0;
            if (op_l3.itlb) wait_itlb_l3 = ITLB_MQ_DEPTH'(1) << op_l3.tag;
            else wait_dtlb_l3 = DTLB_MQ_DEPTH'(1) << op_l3.tag;
            if (!nofill_l3 && (|open_l3)) begin
              merge_l3 = 1'b1;
            end else begin
              alloc_l3 = 1'b1;
              event_miss_d = 1'b1;
              train_d.valid = 1'b1;
              train_d.demand_miss = 1'b1;
            end
          end
          if (op_l3.itlb) itlb_rsp_d = rsp;
          else dtlb_rsp_d = rsp;
        end

        OP_PREF: begin
          if (!nofill_l3 && !hit_l3 && !(|open_l3)) begin
            alloc_l3 = 1'b1;
            alloc_pref_l3 = 1'b1;
          end
        end

        OP_FILL: begin
          answer_l3 = 1'b1;
          fill_writable_l3 = result_writable(fill_result_l3) && !mshr_nofill[op_l3.mshr] &&
              !nofill_l3;
          retire_l3 = !fill_writable_l3;
          dtlb_rsp_d.valid = |mshr_wait_dtlb[op_l3.mshr];
          dtlb_rsp_d.waiters = mshr_wait_dtlb[op_l3.mshr];
          itlb_rsp_d.valid = |mshr_wait_itlb[op_l3.mshr];
          itlb_rsp_d.waiters = DTLB_MQ_DEPTH'(mshr_wait_itlb[op_l3.mshr]);
          for (int port = 0; port < 2; port++) begin
            zt_l2_rsp_t rsp;
            rsp = (port == 0) ? dtlb_rsp_d : itlb_rsp_d;
            rsp.entry = fill_result_l3.entry;
            rsp.gpa = fill_result_l3.gpa;
            rsp.fault = fill_result_l3.fault;
            rsp.nofill = fill_result_l3.nofill || mshr_nofill[op_l3.mshr] || nofill_l3;
            if (port == 0) dtlb_rsp_d = rsp;
            else itlb_rsp_d = rsp;
          end
          if (fill_writable_l3) begin
            write_d.valid = 1'b1;
            write_d.sp = (fill_result_l3.entry.tag.size != SIZE_4K);
            write_d.set = op_l3.set;
            write_d.set_2m = op_l3.set_2m;
            write_d.set_1g = op_l3.set_1g;
            write_d.entry = fill_result_l3.entry;
            write_d.entry.tag.vpn = op_l3.vpn;
            write_d.pref = mshr_pref[op_l3.mshr];
            write_d.mshr = op_l3.mshr;
            for (int way = 0; way < L2_WAYS; way++) begin
              if (victim_l3[way]) write_d.way = WAY_W'(way);
            end
            for (int way = 0; way < L2_SP_WAYS; way++) begin
              if (victim_sp_l3[way]) write_d.way = WAY_W'(way);
            end
            write_d.dup = match_l3 & ~victim_l3;
            write_d.dup_sp = match_sp_l3 & ~victim_sp_l3;
          end
        end

        default: begin
          // clear what the probe or sweep step matched
          clear_l3 = fence_hit_l3;
          clear_sp_l3 = op_l3.sp_read ? fence_hit_sp_l3 : '0;
        end
      endcase
    end

    // report useless prefetches
    if (array_useless) begin
      train_d.valid   = 1'b1;
      train_d.useless = 1'b1;
    end
    train_d.vpn  = op_l3.vpn;
    train_d.virt = op_l3.virt;
    train_d.vmid = op_l3.vmid;
    train_d.asid = op_l3.asid;
  end

  // Fill write and victim counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
      fill_busy_q <= 1'b0;
      victim_q <= '0;
      victim_2m_q <= '0;
    end else begin
      write_q.valid <= write_d.valid;
      if (write_d.valid) write_q <= write_d;
      if (grant_fill && fill_may_write) fill_busy_q <= 1'b1;
      else if (write_q.valid) fill_busy_q <= 1'b0;
      else if (op_l3.valid && op_l3.kind == OP_FILL && op_l3.may_write && !write_d.valid) begin
        fill_busy_q <= 1'b0;
      end
      if (write_d.valid && !write_d.sp) victim_q <= victim_q + WAY_W'(1);
      if (write_d.valid && write_d.sp && write_d.entry.tag.size == SIZE_2M) begin
        victim_2m_q <= (victim_2m_q == 2'd2) ? 2'd0 : victim_2m_q + 2'd1;
      end
    end
  end

  // Open the ports one cycle after reset, so that no transfer is taken in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // Arbiter turn flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_turn_q <= 1'b0;
      itlb_turn_q  <= 1'b0;
    end else begin
      if (grant_fence) fence_turn_q <= 1'b0;
      else if ((grant_dtlb || grant_itlb) && fence_step) fence_turn_q <= 1'b1;
      if (grant_dtlb && itlb_l2_req.valid) itlb_turn_q <= 1'b1;
      else if (grant_itlb) itlb_turn_q <= 1'b0;
    end
  end

  // Track the drain
  // The drain waits for every lookup that read valid bits at or before the last clear, and
  // for every walk answer that had arrived when it started.
  always_comb begin
    fence_in_flight = op_fence(op_l1) || op_fence(op_l2) || op_fence(op_l3);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_armed_q <= 1'b0;
      drain_mask_q  <= '0;
      drain_count_q <= '0;
    end else begin
      logic [L2_MSHRS-1:0] answered_now;
      answered_now = '0;
      if (answer_l3) answered_now[op_l3.mshr] = 1'b1;
      if (flash_all || flash_virt || (op_l3.valid && (op_l3.kind == OP_PROBE ||
                                                      op_l3.kind == OP_SWEEP))) begin
        drain_count_q <= DRAIN_DELAY;
      end else if (drain_count_q != '0) begin
        drain_count_q <= drain_count_q - 2'd1;
      end
      if (drain_req && l2_fence_ready) begin
        drain_armed_q <= 1'b0;
      end else if (drain_req && !drain_armed_q) begin
        drain_armed_q <= 1'b1;
        drain_mask_q  <= (mshr_unanswered | mshr_stored) & ~answered_now;
      end else begin
        drain_mask_q <= drain_mask_q & mshr_valid & ~answered_now;
      end
    end
  end

  always_comb begin
    l2_fence_ready = 1'b0;
    if (fence_valid) begin
      unique case (fence_l2_req.op)
        L2F_PROBE, L2F_SWEEP: l2_fence_ready = grant_fence;
        L2F_DRAIN: begin
          l2_fence_ready = drain_armed_q && (drain_mask_q == '0) && (drain_count_q == '0) &&
              !fence_in_flight;
        end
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
          !write_q.valid && !write_d.valid && !fill_pending && !(|mshr_valid) &&
          !ptw_l2_rsp.valid && !dtlb_rsp_d.valid && !itlb_rsp_d.valid;
    end
  end

endmodule
