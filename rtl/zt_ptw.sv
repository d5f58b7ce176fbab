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

  walk_ctx_t [WALK_CTX-1:0] ctx_q;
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
  logic [WALK_CTX-1:0] fence_kill_hit;
  logic [WALK_CTX-1:0] protect;
  logic [WALK_CTX-1:0][1:0] kills_q;

  logic ready_q;
  logic pref_ready_q;
  logic idle_q;
  logic req_accept;
  logic req_prefetch;
  logic req_killed;
  logic req_fence_killed;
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

  logic rready_q;
  logic event_demand_walk_q;
  logic event_prefetch_walk_q;
  logic event_demand_read_q;
  logic event_prefetch_read_q;
  logic event_killed_q;

  // Accept a walk into the lowest free context
  assign req_accept = l2_ptw_req.valid && (l2_ptw_req.prefetch ? pref_ready_q : ready_q);
  assign req_prefetch = l2_ptw_req.prefetch &&
      !(l2_ptw_promote.valid && l2_ptw_promote.promote &&
        (l2_ptw_promote.mshr == l2_ptw_req.mshr));
  assign req_fence_killed = fence_ptw_kill.valid && zt_fence_hits_walk(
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
  );
  assign req_killed = req_fence_killed || (l2_ptw_kill[l2_ptw_req.mshr] && req_prefetch);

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
    alloc_walk.uncached = l2_ptw_req.resent;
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
    rsp_d.final_gpa_fault = !rsp_drop && rsp_walk.nested && rsp_walk.g_final &&
        (rsp_walk.fault.exc != EXC_NONE);
    rsp_d.nofill = rsp_walk.nofill || rsp_walk.killed || kill_hit[rsp_index];
    rsp_d.update_failures = rsp_drop ? '0 : rsp_walk.update_failures;
    rsp_d.cached = !rsp_drop && rsp_walk.cache_used;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_q <= '0;
    else rsp_q <= rsp_d;
  end

  assign ptw_l2_rsp = rsp_q;

  // Keep the context table, its kill marks and the ready flags
  zt_ptw_ctx #(
      .WALK_CTX(WALK_CTX)
  ) u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .l2_ptw_req        (l2_ptw_req),
      .req_accept        (req_accept),
      .req_prefetch      (req_prefetch),
      .req_killed        (req_killed),
      .alloc_walk        (alloc_walk),
      .alloc_index       (alloc_index),
      .l2_ptw_promote    (l2_ptw_promote),
      .l2_ptw_kill       (l2_ptw_kill),
      .fence_ptw_kill    (fence_ptw_kill),
      .fence_ptw_probe   (fence_ptw_probe),
      .ptw_fence_hold    (ptw_fence_hold),
      .kill_hit          (kill_hit),
      .fence_kill_hit    (fence_kill_hit),
      .protect           (protect),
      .kills_q           (kills_q),
      .step_grant_valid  (step_grant_valid),
      .step_grant_index  (step_grant_index),
      .step_valid        (step_valid),
      .step_index        (step_index),
      .step_walk_d       (step_walk_d),
      .beat_valid        (beat_valid),
      .beat_index        (beat_index),
      .beat_walk_d       (beat_walk_d),
      .replay_load       (replay_load),
      .replay_index      (replay_index),
      .answer_valid      (answer_valid),
      .answer_index      (answer_index),
      .answer_allow      (answer_allow),
      .write_check_valid (write_check_valid),
      .write_check_index (write_check_index),
      .write_answer_valid(write_answer_valid),
      .write_answer_index(write_answer_index),
      .ar_load           (ar_load),
      .ar_index          (ar_index),
      .aw_load           (aw_load),
      .aw_index          (aw_index),
      .atomic_done       (atomic_done),
      .atomic_matched    (atomic_matched),
      .atomic_error      (atomic_error),
      .rsp_grant_valid   (rsp_grant_valid),
      .rsp_index         (rsp_index),
      .ctx_q             (ctx_q),
      .ctx_idle          (ctx_idle),
      .ctx_demand        (ctx_demand),
      .ctx_prefetch      (ctx_prefetch),
      .ctx_waiting       (ctx_waiting),
      .ctx_cancel        (ctx_cancel),
      .ctx_killed        (ctx_killed),
      .ctx_restart       (ctx_restart),
      .ctx_drop          (ctx_drop),
      .ctx_addr          (ctx_addr),
      .ready_q           (ready_q),
      .pref_ready_q      (pref_ready_q),
      .idle_q            (idle_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rready_q <= 1'b0;
    else rready_q <= 1'b1;
  end

  assign ptw_l2_ready = ready_q;
  assign ptw_idle = idle_q;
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
      // A prefetch that the L2 releases in a drain is killed but not counted, as no fence started
      event_killed_q <= (|fence_kill_hit) || (req_accept && req_fence_killed);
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
