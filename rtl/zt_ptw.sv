// Page-table walker

module zt_ptw
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    localparam int unsigned CTX_W = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic clk,
    input logic rst_n,

    // walks from the L2 TLB
    input  zt_walk_req_t     l2_ptw_req,
    output logic             ptw_l2_ready,
    output logic             ptw_l2_pref_ready,
    input  zt_walk_promote_t l2_ptw_promote,
    input  logic [L2_MSHRS-1:0] l2_ptw_kill,
    output zt_walk_rsp_t     ptw_l2_rsp,
    input  zt_fence_req_t    fence_ptw_kill,
    input  zt_fence_req_t    fence_ptw_probe,
    output logic             ptw_fence_hold,

    // PMP/PMA check
    output zt_pmp_req_t ptw_pmp_req,
    input  zt_pmp_rsp_t pmp_ptw_rsp,

    // AXI4 read master
    output logic       ptw_mem_arvalid,
    input  logic       mem_ptw_arready,
    output zt_axi_ar_t ptw_mem_ar,
    input  logic       mem_ptw_rvalid,
    output logic       ptw_mem_rready,
    input  zt_axi_r_t  mem_ptw_r,

    // AXI5 atomics
    output logic       ptw_mem_awvalid,
    input  logic       mem_ptw_awready,
    output zt_axi_aw_t ptw_mem_aw,
    output logic       ptw_mem_wvalid,
    input  logic       mem_ptw_wready,
    output zt_axi_w_t  ptw_mem_w,
    input  logic       mem_ptw_bvalid,
    output logic       ptw_mem_bready,
    input  zt_axi_b_t  mem_ptw_b,

    // status and events
    output logic ptw_idle,
    output logic ptw_event_demand_walk,
    output logic ptw_event_prefetch_walk,
    output logic ptw_event_demand_read,
    output logic ptw_event_prefetch_read,
    output logic ptw_event_killed,
    output logic ptw_event_atomic,
    output logic [MISMATCH_COUNT_W-1:0] ptw_event_atomic_mismatch
);
  localparam int unsigned PREF_FREE_MIN = 3;
  localparam int unsigned COUNT_W = $clog2(WALK_CTX + 1);
  localparam logic [1:0] KILLS_PROTECT = 2'd2;

  walk_ctx_t [WALK_CTX-1:0] ctx_q;
  walk_ctx_t [WALK_CTX-1:0] ctx_d;
  walk_ctx_t [WALK_CTX-1:0] early_d;
  walk_ctx_t [WALK_CTX-1:0] answer_pass;
  walk_ctx_t [WALK_CTX-1:0] answer_deny;
  walk_ctx_t step_next;
  walk_ctx_t beat_next;
  logic [WALK_CTX-1:0] alloc_take;
  logic [WALK_CTX-1:0] step_take;
  logic [WALK_CTX-1:0] beat_take;
  logic [WALK_CTX-1:0] answer_allow_walk;
  logic [WALK_CTX-1:0] ctx_leaving;
  logic [WALK_CTX-1:0] ctx_en;
  logic [WALK_CTX-1:0] ctx_idle;
  logic [WALK_CTX-1:0] ctx_demand;
  logic [WALK_CTX-1:0] ctx_prefetch;
  logic [WALK_CTX-1:0] ctx_waiting;
  logic [WALK_CTX-1:0] ctx_cancel;
  logic [WALK_CTX-1:0] ctx_killed;
  logic [WALK_CTX-1:0] ctx_restart;
  logic [WALK_CTX-1:0] ctx_drop;
  logic [WALK_CTX-1:0][PA_W-1:0] ctx_addr;
  logic [WALK_CTX-1:0] kill_hit;
  logic kill_all;

  // fence compares, registered one cycle ahead of the kill
  logic probe_valid_q;
  logic probe_filter_q;
  logic [WALK_CTX-1:0] probe_ctx_d;
  logic [WALK_CTX-1:0] probe_ctx_q;
  zt_vpn_equal_t [WALK_CTX-1:0] probe_levels_d;
  zt_vpn_equal_t [WALK_CTX-1:0] probe_levels_q;
  logic [WALK_CTX-1:0] fence_hit;
  logic [WALK_CTX-1:0][1:0] kills_q;
  logic [WALK_CTX-1:0] protect;
  logic [WALK_CTX-1:0] promote_hit;

  logic ready_q;
  logic pref_ready_q;
  logic req_accept;
  logic req_prefetch;
  logic req_killed;
  logic [CTX_W-1:0] alloc_index;
  walk_ctx_t alloc_walk;
  logic req_vs_bare;
  logic req_nested;

  logic beat_valid_q;
  logic arrive_atomic;
  logic [WALK_CTX-1:0] resume_request;
  logic replay_load;
  logic [CTX_W-1:0] replay_index;
  zt_axi_r_t replay_r;
  walk_ctx_t replay_walk;
  logic write_check_valid;
  logic [CTX_W-1:0] write_check_index;
  logic [PA_W-1:0] write_check_addr;
  logic write_answer_valid;
  logic [CTX_W-1:0] write_answer_index;
  logic aw_load;
  logic [CTX_W-1:0] aw_index;
  logic aw_handshake;
  logic [WALK_CTX-1:0] atomic_done;
  logic [WALK_CTX-1:0] atomic_matched;
  logic [WALK_CTX-1:0] atomic_error;
  logic [MISMATCH_COUNT_W-1:0] mismatch_count;
  logic event_atomic_q;
  logic [MISMATCH_COUNT_W-1:0] event_mismatch_q;
  zt_axi_r_t beat_r_q;
  logic beat_valid;
  logic [CTX_W-1:0] beat_index;
  logic [CTX_W-1:0] arrive_index;
  // The kill marks and the prefetch bit are taken from the live context
  /* verilator lint_off UNUSEDSIGNAL */
  walk_ctx_t beat_ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  walk_ctx_t beat_walk;
  walk_ctx_t beat_walk_d;
  logic beat_step;

  logic vs_fill_valid;
  wc_vs_entry_t vs_fill;
  logic gnode_fill_valid;
  wc_gnode_entry_t gnode_fill;
  logic gleaf_fill_valid;
  wc_gleaf_entry_t gleaf_fill;
  logic fill_cancel;
  logic vs_lookup_valid;
  wc_vs_key_t vs_compare_key;
  logic g_lookup_valid;
  wc_g_key_t g_compare_key;
  wc_vs_result_t vs_result;
  wc_g_result_t g_result;

  logic [WALK_CTX-1:0] step_request;
  logic [WALK_CTX-1:0] step_restart;
  logic step_grant_valid;
  logic [CTX_W-1:0] step_grant_index;
  logic step_valid;
  logic [CTX_W-1:0] step_index;
  walk_ctx_t step_walk_d;
  logic check_valid;

  logic answer_valid;
  logic [CTX_W-1:0] answer_index;
  logic answer_allow;
  logic [WALK_CTX-1:0] answer_take;
  logic ar_load;
  logic [CTX_W-1:0] ar_index;
  logic ar_handshake;
  logic ar_prefetch;

  logic [WALK_CTX-1:0] rsp_request;
  logic rsp_grant_valid;
  logic [CTX_W-1:0] rsp_index;
  // The response uses the identity and result fields of the context
  /* verilator lint_off UNUSEDSIGNAL */
  walk_ctx_t rsp_walk;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rsp_drop;
  zt_walk_rsp_t rsp_q;
  zt_walk_rsp_t rsp_d;

  logic [WALK_CTX-1:0] free_next;
  logic [COUNT_W-1:0] free_count_d;
  logic idle_d;
  logic rready_q;
  logic event_demand_walk_q;
  logic event_prefetch_walk_q;
  logic event_demand_read_q;
  logic event_prefetch_read_q;
  logic event_killed_q;

  // Classify contexts
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      ctx_idle[i] = (ctx_q[i].state == CTX_IDLE);
      ctx_demand[i] = !ctx_q[i].prefetch;
      ctx_prefetch[i] = ctx_q[i].prefetch;
      ctx_cancel[i] = ctx_q[i].restart || ctx_q[i].drop;
      ctx_killed[i] = ctx_q[i].killed;
      ctx_restart[i] = ctx_q[i].restart;
      ctx_drop[i] = ctx_q[i].drop;
      ctx_waiting[i] = (ctx_q[i].state == CTX_ARQ);
      ctx_addr[i] = ctx_q[i].addr;
      promote_hit[i] = l2_ptw_promote.valid && !ctx_idle[i] &&
          (ctx_q[i].mshr == l2_ptw_promote.mshr);
    end
  end

  // Compare the fence about to start with every walk, and with a walk accepted now, one cycle
  // ahead, so that the kill only adds the level each walk has reached
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      if (req_accept && (alloc_index == CTX_W'(i))) begin
        probe_ctx_d[i] = zt_fence_hits_ctx(
            fence_ptw_probe.fence,
            l2_ptw_req.virt,
            zt_ctx_vmid(
                l2_ptw_req.ctx, l2_ptw_req.virt
            ),
            zt_ctx_asid(
                l2_ptw_req.ctx, l2_ptw_req.virt)
        );
        probe_levels_d[i] = zt_vpn_levels_equal(l2_ptw_req.vpn, zt_va_vpn(fence_ptw_probe.fence.addr));
      end else begin
        probe_ctx_d[i] = zt_fence_hits_ctx(
            fence_ptw_probe.fence,
            ctx_q[i].virt,
            zt_ctx_vmid(
                ctx_q[i].ctx, ctx_q[i].virt
            ),
            zt_ctx_asid(
                ctx_q[i].ctx, ctx_q[i].virt)
        );
        probe_levels_d[i] = zt_vpn_levels_equal(ctx_q[i].vpn, zt_va_vpn(fence_ptw_probe.fence.addr));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) probe_valid_q <= 1'b0;
    else probe_valid_q <= fence_ptw_probe.valid;
  end

  always_ff @(posedge clk) begin
    if (fence_ptw_probe.valid) begin
      probe_filter_q <= zt_fence_va_filter(fence_ptw_probe.fence);
      probe_ctx_q <= probe_ctx_d;
      probe_levels_q <= probe_levels_d;
    end
  end

  // Find the walks the fence covers, and the protected ones among them
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      fence_hit[i] = probe_ctx_q[i] &&
          (!probe_filter_q || zt_levels_same_page(probe_levels_q[i], walk_reach(ctx_q[i])));
      protect[i] = !ctx_idle[i] && !ctx_q[i].prefetch && (kills_q[i] == KILLS_PROTECT);
    end
  end

  assign ptw_fence_hold = probe_valid_q && (|(fence_hit & protect));

  // Kill the covered walks. The flush of a wake comes without a probe and kills every walk.
  // A protected walk that restarted from its root since the fence unit last saw the hold can
  // match here. It is left running, because it reads its tables after the start and fills
  // nothing.
  assign kill_all = (fence_ptw_kill.fence.kind == FENCE_FLUSH_ALL);

  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      kill_hit[i] = fence_ptw_kill.valid && !ctx_idle[i] && (kill_all || fence_hit[i]) &&
          !(probe_valid_q && protect[i]);

      // Kill a prefetch that the L2 released, once
      kill_hit[i] |= l2_ptw_kill[ctx_q[i].mshr] && !ctx_idle[i] && ctx_q[i].prefetch &&
          !ctx_q[i].drop;
    end
  end

  // Count the kills of each demand walk up to protection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kills_q <= '0;
    end else begin
      for (int i = 0; i < WALK_CTX; i++) begin
        if (req_accept && (alloc_index == CTX_W'(i))) begin
          kills_q[i] <= 2'(req_killed && !req_prefetch) + 2'(l2_ptw_req.resent && !req_prefetch);
        end else if (kill_hit[i] && !ctx_q[i].prefetch && (kills_q[i] != KILLS_PROTECT)) begin
          kills_q[i] <= kills_q[i] + 2'd1;
        end
      end
    end
  end

  // Accept a walk into the lowest free context
  assign req_accept = l2_ptw_req.valid && (l2_ptw_req.prefetch ? pref_ready_q : ready_q);
  assign req_prefetch = l2_ptw_req.prefetch &&
      !(l2_ptw_promote.valid && l2_ptw_promote.promote &&
        (l2_ptw_promote.mshr == l2_ptw_req.mshr));
  assign req_killed = (fence_ptw_kill.valid && zt_fence_hits_walk(
      fence_ptw_kill.fence,
      l2_ptw_req.virt,
      zt_ctx_vmid(
          l2_ptw_req.ctx, l2_ptw_req.virt
      ),
      zt_ctx_asid(
          l2_ptw_req.ctx, l2_ptw_req.virt),
      l2_ptw_req.vpn,
      zt_ctx_root_size(
          l2_ptw_req.ctx, l2_ptw_req.virt)
  )) || (l2_ptw_kill[l2_ptw_req.mshr] && req_prefetch);

  always_comb begin
    alloc_index = '0;
    for (int i = WALK_CTX - 1; i >= 0; i--) begin
      if (ctx_idle[i]) alloc_index = CTX_W'(i);
    end
  end

  // Build the new context; faults found before any read finish it at once
  assign req_vs_bare = l2_ptw_req.virt && (l2_ptw_req.ctx.vsatp.mode == MODE_BARE);
  assign req_nested  = l2_ptw_req.virt && !req_vs_bare && (l2_ptw_req.ctx.hgatp.mode != MODE_BARE);

  always_comb begin
    alloc_walk = '0;
    alloc_walk.nested = req_nested;
    alloc_walk.mshr = l2_ptw_req.mshr;
    alloc_walk.vpn = l2_ptw_req.vpn;
    alloc_walk.virt = l2_ptw_req.virt;
    alloc_walk.ctx = l2_ptw_req.ctx;
    alloc_walk.prefetch = req_prefetch;
    alloc_walk.nofill = l2_ptw_req.nofill;
    alloc_walk.access = l2_ptw_req.access;
    if (l2_ptw_promote.valid && (l2_ptw_promote.mshr == l2_ptw_req.mshr)) begin
      alloc_walk.access = l2_ptw_req.access | l2_ptw_promote.access;
    end
    alloc_walk.killed = req_killed;
    alloc_walk.drop = req_killed && req_prefetch;
    alloc_walk = restart_walk(alloc_walk);
    if (!paged(walk_mode(alloc_walk)) || (req_nested && !paged(l2_ptw_req.ctx.vsatp.mode))) begin
      alloc_walk = finish_fault(alloc_walk, EXC_ACCESS, RSN_NONE);
    end else if (!req_vs_bare && !vpn_canonical(
            l2_ptw_req.vpn[VPN_W-1:26],
            l2_ptw_req.virt ? l2_ptw_req.ctx.vsatp.mode : l2_ptw_req.ctx.satp.mode
        )) begin
      alloc_walk = finish_fault(alloc_walk, EXC_PAGE, RSN_NONCANONICAL);
    end else if (req_vs_bare && (l2_ptw_req.ctx.hgatp.mode == MODE_SV39) &&
                 (|l2_ptw_req.vpn[VPN_W-1:29])) begin
      alloc_walk = finish_fault(alloc_walk, EXC_GUEST_PAGE, RSN_GPA_RANGE);
    end
  end

  // Send a decided leaf back through the decode in a cycle without an R beat
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      resume_request[i] = (ctx_q[i].state == CTX_RESUME) && !ctx_cancel[i];
    end
    replay_index = '0;
    for (int i = WALK_CTX - 1; i >= 0; i--) begin
      if (resume_request[i]) replay_index = CTX_W'(i);
    end
    replay_load = !mem_ptw_rvalid && (|resume_request);
    replay_r = '0;
    replay_r.id = AXI_ID_W'(replay_index);
    replay_r.data = ctx_q[replay_index].pte;
    replay_r.resp = AXI_RESP_OKAY;
    replay_r.last = 1'b1;
    replay_walk = ctx_q[replay_index];
    replay_walk.state = CTX_READ;
  end

  // Register the R beat and its ID. The PTE decode starts from this register, because the
  // path from the bus through the decode into the contexts has no margin. The old value of an
  // atomic is registered the same way and only compared.
  assign arrive_index = CTX_W'(mem_ptw_r.id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid_q <= 1'b0;
    else beat_valid_q <= (mem_ptw_rvalid && !arrive_atomic) || replay_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_r_q <= '0;
    else if (mem_ptw_rvalid) beat_r_q <= mem_ptw_r;
    else if (replay_load) beat_r_q <= replay_r;
  end

  // Register the context of the arriving beat, selected by the bus ID alone. The decode then
  // starts from flops. A context in READ changes only in its kill marks, its prefetch bit and
  // its access set until its beat is decoded, so those are taken from the live context below.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_ctx_q <= '0;
    else if (mem_ptw_rvalid) beat_ctx_q <= ctx_q[arrive_index];
    else if (replay_load) beat_ctx_q <= replay_walk;
  end

  // Decode the registered beat of one context
  assign beat_valid = beat_valid_q;
  assign beat_index = CTX_W'(beat_r_q.id);

  always_comb begin
    beat_walk = beat_ctx_q;
    beat_walk.prefetch = ctx_prefetch[beat_index];
    beat_walk.killed = ctx_killed[beat_index];
    beat_walk.restart = ctx_restart[beat_index];
    beat_walk.drop = ctx_drop[beat_index];
    beat_walk.access = ctx_q[beat_index].access;
  end

  zt_ptw_beat u_beat (
      .beat_valid      (beat_valid),
      .beat_walk       (beat_walk),
      .beat_kill       (kill_hit[beat_index]),
      .mem_ptw_r       (beat_r_q),
      .beat_walk_d     (beat_walk_d),
      .beat_step       (beat_step),
      .vs_fill_valid   (vs_fill_valid),
      .vs_fill         (vs_fill),
      .gnode_fill_valid(gnode_fill_valid),
      .gnode_fill      (gnode_fill),
      .gleaf_fill_valid(gleaf_fill_valid),
      .gleaf_fill      (gleaf_fill)
  );

  // Find the walks waiting for a step, and those that restart at this edge and wait from the
  // next cycle; a decoded beat goes first
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      step_request[i] = (ctx_q[i].state == CTX_STEP) && !ctx_q[i].restart && !ctx_q[i].drop;
      step_restart[i] = ctx_q[i].restart && ((ctx_q[i].state == CTX_STEP) ||
          (ctx_q[i].state == CTX_ARQ) ||
          ((ctx_q[i].state == CTX_LOOK) && step_valid && (step_index == CTX_W'(i))) ||
          ((ctx_q[i].state == CTX_PMP) && answer_valid && (answer_index == CTX_W'(i))));
    end
  end

  zt_ptw_step #(
      .WALK_CTX(WALK_CTX)
  ) u_step (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (beat_valid),
      .beat_index     (beat_index),
      .beat_walk      (beat_walk),
      .beat_pte       (beat_r_q.data),
      .beat_step      (beat_step),
      .beat_walk_d    (beat_walk_d),
      .step_request   (step_request),
      .ctx_demand     (ctx_demand),
      .ctx_q          (ctx_q),
      .grant_valid    (step_grant_valid),
      .grant_index    (step_grant_index),
      .beat_next      (mem_ptw_rvalid || replay_load),
      .step_restart   (step_restart),
      .alloc_valid    (req_accept),
      .alloc_index    (alloc_index),
      .alloc_walk     (alloc_walk),
      .vs_lookup_valid(vs_lookup_valid),
      .vs_compare_key (vs_compare_key),
      .g_lookup_valid (g_lookup_valid),
      .g_compare_key  (g_compare_key),
      .vs_result      (vs_result),
      .g_result       (g_result),
      .step_valid     (step_valid),
      .step_index     (step_index),
      .step_walk_d    (step_walk_d)
  );

  // A walk killed up to the cycle its fill is written leaves the caches alone
  assign fill_cancel = kill_hit[step_index] || ctx_q[step_index].killed;

  zt_wcache u_wcache (
      .clk             (clk),
      .rst_n           (rst_n),
      .vs_lookup_valid (vs_lookup_valid),
      .vs_compare_key  (vs_compare_key),
      .vs_result       (vs_result),
      .g_lookup_valid  (g_lookup_valid),
      .g_compare_key   (g_compare_key),
      .g_result        (g_result),
      .vs_fill_valid   (vs_fill_valid),
      .vs_fill         (vs_fill),
      .gnode_fill_valid(gnode_fill_valid),
      .gnode_fill      (gnode_fill),
      .gleaf_fill_valid(gleaf_fill_valid),
      .gleaf_fill      (gleaf_fill),
      .fill_cancel     (fill_cancel),
      .fence           (fence_ptw_kill)
  );

  // Check and issue the read of a finished step
  assign check_valid = step_valid && (step_walk_d.state == CTX_PMP) && !ctx_cancel[step_index];

  // Check and send the atomics, and track their R and B
  zt_ptw_atomic #(
      .WALK_CTX(WALK_CTX)
  ) u_atomic (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_q            (ctx_q),
      .ctx_cancel       (ctx_cancel),
      .ctx_kill         (kill_hit),
      .step_valid       (step_valid),
      .write_check_valid(write_check_valid),
      .write_check_index(write_check_index),
      .write_check_addr (write_check_addr),
      .aw_load          (aw_load),
      .aw_index         (aw_index),
      .aw_handshake     (aw_handshake),
      .mem_ptw_rvalid   (mem_ptw_rvalid),
      .arrive_id        (mem_ptw_r.id),
      .arrive_atomic    (arrive_atomic),
      .beat_r           (beat_r_q),
      .mem_ptw_bvalid   (mem_ptw_bvalid),
      .mem_ptw_b        (mem_ptw_b),
      .atomic_done      (atomic_done),
      .atomic_matched   (atomic_matched),
      .atomic_error     (atomic_error),
      .mismatch_count   (mismatch_count),
      .ptw_mem_awvalid  (ptw_mem_awvalid),
      .mem_ptw_awready  (mem_ptw_awready),
      .ptw_mem_aw       (ptw_mem_aw),
      .ptw_mem_wvalid   (ptw_mem_wvalid),
      .mem_ptw_wready   (mem_ptw_wready),
      .ptw_mem_w        (ptw_mem_w)
  );

  zt_ptw_issue #(
      .WALK_CTX(WALK_CTX)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_valid    (check_valid),
      .check_index    (step_index),
      .check_addr     (step_walk_d.addr),
      .write_check_valid   (write_check_valid),
      .write_check_index   (write_check_index),
      .write_check_addr    (write_check_addr),
      .ctx_waiting    (ctx_waiting),
      .ctx_cancel     (ctx_cancel),
      .ctx_kill       (kill_hit),
      .ctx_demand     (ctx_demand),
      .ctx_prefetch   (ctx_prefetch),
      .ctx_addr       (ctx_addr),
      .answer_valid   (answer_valid),
      .answer_index   (answer_index),
      .answer_allow   (answer_allow),
      .write_answer_valid  (write_answer_valid),
      .write_answer_index  (write_answer_index),
      .ar_load        (ar_load),
      .ar_index       (ar_index),
      .ar_handshake   (ar_handshake),
      .ar_prefetch    (ar_prefetch),
      .ptw_pmp_req    (ptw_pmp_req),
      .pmp_ptw_rsp    (pmp_ptw_rsp),
      .ptw_mem_arvalid(ptw_mem_arvalid),
      .mem_ptw_arready(mem_ptw_arready),
      .ptw_mem_ar     (ptw_mem_ar)
  );

  // Return one finished walk per cycle
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) rsp_request[i] = (ctx_q[i].state == CTX_DONE);
  end

  zt_ptw_arb #(
      .COUNT(WALK_CTX)
  ) u_rsp_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (rsp_request),
      .urgent      ('0),
      .late_request('0),
      .late_select (1'b0),
      .advance     (1'b1),
      .grant_valid (rsp_grant_valid),
      .grant_index (rsp_index)
  );

  // A prefetch killed before its response leaves answers with the drop marker
  assign rsp_walk = ctx_q[rsp_index];

  always_comb begin
    rsp_drop = rsp_walk.drop || (kill_hit[rsp_index] && rsp_walk.prefetch);
    rsp_d = '0;
    rsp_d.valid = rsp_grant_valid;
    rsp_d.mshr = rsp_walk.mshr;
    rsp_d.entry.tag.virt = rsp_walk.virt;
    rsp_d.entry.tag.vmid = zt_ctx_vmid(rsp_walk.ctx, rsp_walk.virt);
    rsp_d.entry.tag.asid = zt_ctx_asid(rsp_walk.ctx, rsp_walk.virt);
    rsp_d.entry.tag.glob = rsp_drop ? 1'b0 : rsp_walk.glob;
    rsp_d.entry.tag.s1_bare = rsp_walk.virt && (rsp_walk.ctx.vsatp.mode == MODE_BARE);
    rsp_d.entry.tag.g_bare = !rsp_walk.virt || (rsp_walk.ctx.hgatp.mode == MODE_BARE);
    rsp_d.entry.tag.vpn = rsp_walk.vpn;
    rsp_d.entry.tag.size = rsp_drop ? SIZE_4K : rsp_walk.size;
    rsp_d.entry.leaf = rsp_drop ? '0 : rsp_walk.leaf;
    if (!rsp_walk.virt || rsp_drop || (rsp_walk.fault.exc != EXC_NONE)) rsp_d.gpa = '0;
    else if (rsp_walk.stage == STAGE_G) rsp_d.gpa = page_base(rsp_walk.gpa[GPA_W-1:OFFSET_W]);
    else rsp_d.gpa = GPA_W'({rsp_walk.leaf.ppn, {OFFSET_W{1'b0}}});
    rsp_d.fault  = rsp_drop ? make_fault(EXC_ACCESS, RSN_NONE, '0, 1'b0) : rsp_walk.fault;
    rsp_d.nofill = rsp_walk.nofill || rsp_walk.killed || kill_hit[rsp_index];
    rsp_d.update_failed = rsp_drop ? '0 : rsp_walk.update_failed;
    rsp_d.update_fault = rsp_drop ? '0 : rsp_walk.update_fault;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_q <= '0;
    else rsp_q <= rsp_d;
  end

  assign ptw_l2_rsp = rsp_q;

  // Finish the shared step and beat results, and walk a fault again without the walk caches
  // when a cache hit led to it
  always_comb begin
    step_next = step_walk_d;
    if (retry_wanted(step_walk_d)) step_next = retry_uncached(step_walk_d);
    beat_next = beat_walk_d;
    if (retry_wanted(beat_walk_d)) beat_next = retry_uncached(beat_walk_d);
  end

  // Advance every context. The step result, the beat, the PMP answer and the AR grant are
  // selected after the transitions that wait on none of them, each over only the fields it
  // changes, because all four arrive late in the cycle.
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      alloc_take[i] = req_accept && (alloc_index == CTX_W'(i));
      step_take[i] = (ctx_q[i].state == CTX_LOOK) && step_valid && (step_index == CTX_W'(i)) &&
          !ctx_cancel[i];
      beat_take[i] = (ctx_q[i].state == CTX_READ) && beat_valid && (beat_index == CTX_W'(i));
      answer_take[i] = !ctx_cancel[i] &&
          (((ctx_q[i].state == CTX_PMP) && answer_valid && (answer_index == CTX_W'(i))) ||
           ((ctx_q[i].state == CTX_WRITE_CHECK) && write_answer_valid &&
            (write_answer_index == CTX_W'(i))));
      ctx_leaving[i] = (rsp_grant_valid && (rsp_index == CTX_W'(i))) ||
          (ctx_q[i].state > CTX_LAST);

      // Take the transitions that wait on no late result
      early_d[i] = ctx_q[i];
      unique case (ctx_q[i].state)
        CTX_IDLE: begin
          if (alloc_take[i]) early_d[i] = alloc_walk;
        end
        CTX_STEP: begin
          if (ctx_q[i].restart) begin
            early_d[i] = restart_walk(ctx_q[i]);
          end else if (ctx_q[i].drop) begin
            early_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
          end else if (step_grant_valid && (step_grant_index == CTX_W'(i))) begin
            early_d[i].state = CTX_LOOK;
          end
        end
        CTX_LOOK, CTX_PMP, CTX_WRITE_CHECK: begin
          // A walk killed while its step or check is out waits for the result
          if ((step_valid && (step_index == CTX_W'(i)) && (ctx_q[i].state == CTX_LOOK)) ||
              (answer_valid && (answer_index == CTX_W'(i)) && (ctx_q[i].state == CTX_PMP)) ||
              (write_answer_valid && (write_answer_index == CTX_W'(i)) &&
               (ctx_q[i].state == CTX_WRITE_CHECK))) begin
            if (ctx_q[i].restart) begin
              early_d[i] = restart_walk(ctx_q[i]);
            end else if (ctx_q[i].drop) begin
              early_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
            end
          end
        end
        CTX_ARQ: begin
          if (ctx_q[i].restart) begin
            early_d[i] = restart_walk(ctx_q[i]);
          end else if (ctx_q[i].drop) begin
            early_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
          end
        end
        CTX_READ: ;
        CTX_DONE: begin
          if (rsp_grant_valid && (rsp_index == CTX_W'(i))) early_d[i].state = CTX_IDLE;
        end
        CTX_DECIDE, CTX_RESUME, CTX_WRITE_PMP, CTX_AWQ: begin
          if (ctx_q[i].restart) begin
            early_d[i] = restart_walk(ctx_q[i]);
          end else if (ctx_q[i].drop) begin
            early_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
          end else if (ctx_q[i].state == CTX_DECIDE) begin
            early_d[i] = decide_update(ctx_q[i]);
          end else if ((ctx_q[i].state == CTX_RESUME) && replay_load &&
                       (replay_index == CTX_W'(i))) begin
            early_d[i].state = CTX_READ;
          end else if ((ctx_q[i].state == CTX_WRITE_PMP) && write_check_valid &&
                       (write_check_index == CTX_W'(i))) begin
            early_d[i].state = CTX_WRITE_CHECK;
          end else if ((ctx_q[i].state == CTX_AWQ) && aw_load && (aw_index == CTX_W'(i))) begin
            early_d[i].state = CTX_ATOMIC;
          end
        end
        CTX_ATOMIC: begin
          if (atomic_done[i]) begin
            if (ctx_q[i].restart) early_d[i] = restart_walk(ctx_q[i]);
            else if (ctx_q[i].drop) early_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
            else early_d[i] = finish_atomic(ctx_q[i], atomic_matched[i], atomic_error[i]);
          end
        end
        default: early_d[i].state = CTX_IDLE;
      endcase
      if ((ctx_q[i].state != CTX_DONE) && retry_wanted(early_d[i])) begin
        early_d[i] = retry_uncached(early_d[i]);
      end

      // Prepare both outcomes of a PMP answer. A read check that allows, or whose walk is
      // killed in the cycle of the answer, waits in ARQ, whose mark then restarts or drops
      // the walk.
      answer_pass[i] = ctx_q[i];
      if (ctx_q[i].state == CTX_PMP) begin
        answer_pass[i].state = CTX_ARQ;
        answer_deny[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_PMP);
      end else begin
        answer_pass[i].state = CTX_AWQ;
        answer_deny[i] = fail_update(ctx_q[i], ctx_q[i].update_need,
                                     make_fault(EXC_ACCESS, RSN_PMP, '0, 1'b0));
      end
      if (retry_wanted(answer_deny[i])) answer_deny[i] = retry_uncached(answer_deny[i]);
      answer_allow_walk[i] = answer_allow || ((ctx_q[i].state == CTX_PMP) && kill_hit[i]);

      // Let the beat, the step result and the PMP answer select last
      ctx_d[i] = early_d[i];
      if (beat_take[i]) ctx_d[i] = beat_next;
      if (step_take[i]) ctx_d[i] = step_next;
      if (answer_take[i]) ctx_d[i] = answer_allow_walk[i] ? answer_pass[i] : answer_deny[i];
      if (ar_load && (ar_index == CTX_W'(i))) ctx_d[i].state = CTX_READ;

      // Write the kill marks, the prefetch bit and the access set from their own selects.
      // The state that sees a mark restarts or drops the walk.
      ctx_d[i].killed = alloc_take[i] ? alloc_walk.killed : ctx_q[i].killed;
      ctx_d[i].drop = alloc_take[i] ? alloc_walk.drop : ctx_q[i].drop;
      if (kill_hit[i] && !ctx_leaving[i]) begin
        ctx_d[i].killed = 1'b1;
        if (ctx_q[i].prefetch) ctx_d[i].drop = 1'b1;
        else ctx_d[i].restart = 1'b1;
      end

      ctx_d[i].prefetch = alloc_take[i] ? alloc_walk.prefetch : ctx_q[i].prefetch;
      ctx_d[i].access = alloc_take[i] ? alloc_walk.access : ctx_q[i].access;
      if (promote_hit[i] && l2_ptw_promote.promote) ctx_d[i].prefetch = 1'b0;
      if (promote_hit[i]) ctx_d[i].access = ctx_d[i].access | l2_ptw_promote.access;

      ctx_en[i] = !ctx_idle[i] || alloc_take[i];
    end
  end

  for (genvar i = 0; i < WALK_CTX; i++) begin : g_ctx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ctx_q[i] <= '0;
      else if (ctx_en[i]) ctx_q[i] <= ctx_d[i];
    end
  end

  // Count free contexts for the ready flags. Only a response frees a context and only a new
  // walk takes one, so the count leaves out the PMP answer and the R beat for timing.
  always_comb begin
    free_count_d = '0;
    for (int i = 0; i < WALK_CTX; i++) begin
      free_next[i] = (ctx_idle[i] && !(req_accept && (alloc_index == CTX_W'(i)))) ||
          (rsp_grant_valid && (rsp_index == CTX_W'(i))) || (ctx_q[i].state > CTX_LAST);
      free_count_d = free_count_d + COUNT_W'(free_next[i]);
    end
    idle_d = (free_count_d == COUNT_W'(WALK_CTX)) && !rsp_d.valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      pref_ready_q <= 1'b0;
      ptw_idle <= 1'b0;
      rready_q <= 1'b0;
    end else begin
      ready_q <= (free_count_d != '0);
      pref_ready_q <= (free_count_d >= COUNT_W'(PREF_FREE_MIN));
      ptw_idle <= idle_d;
      rready_q <= 1'b1;
    end
  end

  assign ptw_l2_ready = ready_q;
  assign ptw_l2_pref_ready = pref_ready_q;
  assign ptw_mem_rready = rready_q;

  assign ptw_mem_bready = 1'b1;

  // Register event pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_demand_walk_q <= 1'b0;
      event_prefetch_walk_q <= 1'b0;
      event_demand_read_q <= 1'b0;
      event_prefetch_read_q <= 1'b0;
      event_killed_q <= 1'b0;
      event_atomic_q <= 1'b0;
      event_mismatch_q <= '0;
    end else begin
      event_demand_walk_q <= req_accept && !req_prefetch;
      event_prefetch_walk_q <= req_accept && req_prefetch;
      event_demand_read_q <= ar_handshake && !ar_prefetch;
      event_prefetch_read_q <= ar_handshake && ar_prefetch;
      event_killed_q <= (|kill_hit) || (req_accept && req_killed);
      event_atomic_q <= aw_handshake;
      event_mismatch_q <= mismatch_count;
    end
  end

  assign ptw_event_demand_walk = event_demand_walk_q;
  assign ptw_event_prefetch_walk = event_prefetch_walk_q;
  assign ptw_event_demand_read = event_demand_read_q;
  assign ptw_event_prefetch_read = event_prefetch_read_q;
  assign ptw_event_killed = event_killed_q;
  assign ptw_event_atomic = event_atomic_q;
  assign ptw_event_atomic_mismatch = event_mismatch_q;

endmodule
