// Page-table walker

module zt_ptw
  import zt_pkg::*;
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
    output zt_walk_rsp_t     ptw_l2_rsp,
    input  zt_fence_req_t    fence_ptw_kill,

    // PMP/PMA check
    output zt_pmp_req_t ptw_pmp_req,
    input  zt_pmp_rsp_t pmp_ptw_rsp,

    // AXI4 read master
    output logic       ptw_mem_arvalid,
    input  logic       mem_ptw_arready,
    output zt_axi_ar_t ptw_mem_ar,
    input  logic       mem_ptw_rvalid,
    output logic       ptw_mem_rready,
    // Reads are single beats, so RLAST is left to the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  zt_axi_r_t  mem_ptw_r,
    /* verilator lint_on UNUSEDSIGNAL */

    // status and events
    output logic ptw_idle,
    output logic ptw_event_demand_walk,
    output logic ptw_event_prefetch_walk,
    output logic ptw_event_demand_read,
    output logic ptw_event_prefetch_read,
    output logic ptw_event_killed
);

  localparam int unsigned LEVEL_BITS = 9;
  localparam int unsigned PREF_FREE_MIN = 3;
  localparam int unsigned COUNT_W = $clog2(WALK_CTX + 1);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_8B = 3'd3;
  localparam logic [2:0] AXI_PROT_PRIV_DATA = 3'b001;

  typedef enum logic [2:0] {
    CTX_IDLE = 3'd0,
    CTX_STEP = 3'd1,
    CTX_PMP  = 3'd2,
    CTX_ARQ  = 3'd3,
    CTX_READ = 3'd4,
    CTX_DONE = 3'd5
  } ctx_state_e;

  // Table being read: the first stage, or the G stage for the GPA in gpa
  typedef enum logic [1:0] {
    STAGE_S1 = 2'd0,
    STAGE_G  = 2'd1
  } walk_stage_e;

  typedef struct packed {
    ctx_state_e       state;
    walk_stage_e      stage;
    zt_mshr_id_t      mshr;
    zt_vpn_t          vpn;
    logic             virt;
    zt_ctx_t          ctx;
    logic             prefetch;
    logic             nofill;
    logic             killed;
    logic             restart;
    logic             drop;
    logic [1:0]       level;
    logic [PA_W-1:0]  addr;
    logic             glob;
    logic             nested;
    logic             g_final;
    logic [1:0]       vs_level;
    logic [GPA_W-1:0] gpa;
    zt_size_e         vs_size;
    zt_perm_t         vs_perm;
    logic [1:0]       vs_pbmt;
    zt_size_e         size;
    zt_leaf_t         leaf;
    zt_fault_t        fault;
  } walk_ctx_t;

  // Address of the PTE for a VPN at one level; the G-stage root takes two more index bits
  function automatic logic [PA_W-1:0] pte_address(input zt_ppn_t ppn, input zt_vpn_t vpn,
                                                  input logic [1:0] level, input logic wide);
    logic [LEVEL_BITS+1:0] index;
    unique case (level)
      2'd0: index = {2'b00, vpn[LEVEL_BITS-1:0]};
      2'd1: index = {2'b00, vpn[2*LEVEL_BITS-1:LEVEL_BITS]};
      2'd2:
      index = {wide ? vpn[3*LEVEL_BITS+1:3*LEVEL_BITS] : 2'b00, vpn[3*LEVEL_BITS-1:2*LEVEL_BITS]};
      default:
      index = {wide ? vpn[4*LEVEL_BITS+1:4*LEVEL_BITS] : 2'b00, vpn[4*LEVEL_BITS-1:3*LEVEL_BITS]};
    endcase
    return {
      ppn[PPN_W-1:2],
      wide ? index[LEVEL_BITS+1:LEVEL_BITS] : ppn[1:0],
      index[LEVEL_BITS-1:0],
      3'b000
    };
  endfunction

  function automatic logic [1:0] top_level(input logic [3:0] mode);
    return (mode == MODE_SV48) ? 2'd3 : 2'd2;
  endfunction

  function automatic logic paged(input logic [3:0] mode);
    return (mode == MODE_SV39) || (mode == MODE_SV48);
  endfunction

  // Sign extension of the VA bits that the VPN still holds
  function automatic logic vpn_canonical(input logic [VPN_W-1:26] upper, input logic [3:0] mode);
    if (mode == MODE_SV39) return (&upper) || !(|upper);
    return (&upper[VPN_W-1:35]) || !(|upper[VPN_W-1:35]);
  endfunction

  function automatic logic [GPA_W-1:0] page_base(input zt_vpn_t vpn);
    return {vpn, {OFFSET_W{1'b0}}};
  endfunction

  // A GPA must fit the x4 mode of the G stage
  function automatic logic gpa_fits(input logic [PA_W-1:0] gpa, input logic [3:0] mode);
    if (mode == MODE_SV39) return !(|gpa[PA_W-1:41]);
    return !(|gpa[PA_W-1:GPA_W]);
  endfunction

  function automatic zt_size_e smaller(input zt_size_e first, input zt_size_e second);
    return (first < second) ? first : second;
  endfunction

  function automatic zt_fault_t make_fault(input zt_exc_e exc, input zt_reason_e reason,
                                           input logic [GPA_W-1:0] gpa, input logic implicit);
    zt_fault_t fault;
    fault.exc = exc;
    fault.reason = reason;
    fault.gpa = gpa;
    fault.implicit = implicit;
    return fault;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Each of these reads a few fields of a whole context
  function automatic zt_ppn_t walk_root(input walk_ctx_t walk);
    if (walk.stage == STAGE_G) return walk.ctx.hgatp.ppn;
    return walk.virt ? walk.ctx.vsatp.ppn : walk.ctx.satp.ppn;
  endfunction

  function automatic logic [3:0] walk_mode(input walk_ctx_t walk);
    if (walk.stage == STAGE_G) return walk.ctx.hgatp.mode;
    return walk.virt ? walk.ctx.vsatp.mode : walk.ctx.satp.mode;
  endfunction

  function automatic logic walk_pbmte(input walk_ctx_t walk);
    return (walk.virt && walk.stage == STAGE_S1) ? walk.ctx.henv_pbmte : walk.ctx.menv_pbmte;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Restart from the root table, dropping what the walk has seen. A nested walk first
  // translates the GPA of the root VS PTE through the G stage.
  function automatic walk_ctx_t restart_walk(input walk_ctx_t walk);
    walk_ctx_t next;
    next = walk;
    next.glob = 1'b0;
    next.restart = 1'b0;
    if (walk.nested) begin
      next.stage = STAGE_G;
      next.g_final = 1'b0;
      next.vs_level = top_level(walk.ctx.vsatp.mode);
      next.gpa = GPA_W'(pte_address(walk.ctx.vsatp.ppn, walk.vpn, next.vs_level, 1'b0));
    end
    next.level = top_level(walk_mode(next));
    if (next.stage == STAGE_G) begin
      next.addr = pte_address(walk.ctx.hgatp.ppn, next.gpa[GPA_W-1:OFFSET_W], next.level, 1'b1);
    end else begin
      next.addr = pte_address(walk_root(next), walk.vpn, next.level, 1'b0);
    end
    return next;
  endfunction

  function automatic walk_ctx_t finish_fault(input walk_ctx_t walk, input zt_exc_e exc,
                                             input zt_reason_e reason);
    walk_ctx_t next;
    next = walk;
    next.state = CTX_DONE;
    if (exc == EXC_GUEST_PAGE) begin
      next.fault = make_fault(
          exc,
          reason,
          walk.g_final ? page_base(
              walk.gpa[GPA_W-1:OFFSET_W]
          ) : walk.gpa,
          !walk.g_final
      );
    end else begin
      next.fault = make_fault(exc, reason, '0, 1'b0);
    end
    next.leaf = '0;
    next.size = SIZE_4K;
    next.glob = 1'b0;

    // Keep the VS leaf when the final GPA fails, so that the requester can check the first
    // stage before it reports this fault, as the privileged architecture orders them
    if (walk.nested && walk.g_final) begin
      next.leaf.vs_size = walk.vs_size;
      next.leaf.perm_vs = walk.vs_perm;
    end
    return next;
  endfunction

  walk_ctx_t [WALK_CTX-1:0] ctx_q;
  walk_ctx_t [WALK_CTX-1:0] ctx_d;
  logic [WALK_CTX-1:0] ctx_en;
  logic [WALK_CTX-1:0] ctx_idle;
  logic [WALK_CTX-1:0] ctx_demand;
  logic [WALK_CTX-1:0] kill_hit;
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

  logic beat_valid;
  logic [CTX_W-1:0] beat_index;
  walk_ctx_t beat_walk;
  logic beat_error;
  zt_exc_e beat_exc;
  zt_vpn_t beat_vpn;
  logic [PA_W-1:0] beat_vs_gpa;
  logic [PA_W-1:0] beat_final_gpa;
  logic pte_leaf;
  zt_reason_e pte_reason;
  zt_ppn_t pte_next_ppn;
  zt_ppn_t pte_leaf_ppn;
  zt_perm_t pte_perm;
  logic [1:0] pte_pbmt;
  logic beat_bypass;
  logic [PA_W-1:0] beat_next_addr;
  walk_ctx_t beat_walk_d;

  logic [WALK_CTX-1:0] step_request;
  logic step_grant_valid;
  logic [CTX_W-1:0] step_index;
  logic s1_valid_q;
  logic s1_valid_d;
  logic [CTX_W-1:0] s1_index_q;
  logic [CTX_W-1:0] s1_index_d;
  logic [PA_W-1:0] s1_addr_q;
  logic [PA_W-1:0] s1_addr_d;
  logic s2_valid_q;
  logic [CTX_W-1:0] s2_index_q;
  logic s2_allow;
  logic s2_to_ar;

  logic [WALK_CTX-1:0] ar_request;
  logic ar_grant_valid;
  logic [CTX_W-1:0] ar_index;
  logic ar_load;
  logic arvalid_q;
  zt_axi_ar_t ar_q;
  logic ar_prefetch_q;
  logic ar_handshake;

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
      kill_hit[i] = fence_ptw_kill.valid && !ctx_idle[i] && zt_fence_hits_ctx(
        fence_ptw_kill.fence,
        ctx_q[i].virt,
        zt_ctx_vmid(
          ctx_q[i].ctx, ctx_q[i].virt
        ),
        zt_ctx_asid(
          ctx_q[i].ctx, ctx_q[i].virt)
      );
      promote_hit[i] = l2_ptw_promote.valid && !ctx_idle[i] &&
          (ctx_q[i].mshr == l2_ptw_promote.mshr);
    end
  end

  // Accept a walk into the lowest free context
  assign req_accept = l2_ptw_req.valid && (l2_ptw_req.prefetch ? pref_ready_q : ready_q);
  assign req_prefetch = l2_ptw_req.prefetch &&
      !(l2_ptw_promote.valid && (l2_ptw_promote.mshr == l2_ptw_req.mshr));
  assign req_killed = fence_ptw_kill.valid && zt_fence_hits_ctx(
      fence_ptw_kill.fence,
      l2_ptw_req.virt,
      zt_ctx_vmid(
          l2_ptw_req.ctx, l2_ptw_req.virt
      ),
      zt_ctx_asid(
          l2_ptw_req.ctx, l2_ptw_req.virt)
  );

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
    alloc_walk.state = CTX_STEP;
    alloc_walk.stage = (req_vs_bare || req_nested) ? STAGE_G : STAGE_S1;
    alloc_walk.nested = req_nested;
    alloc_walk.g_final = req_vs_bare;
    alloc_walk.gpa = page_base(l2_ptw_req.vpn);
    alloc_walk.mshr = l2_ptw_req.mshr;
    alloc_walk.vpn = l2_ptw_req.vpn;
    alloc_walk.virt = l2_ptw_req.virt;
    alloc_walk.ctx = l2_ptw_req.ctx;
    alloc_walk.prefetch = req_prefetch;
    alloc_walk.nofill = l2_ptw_req.nofill;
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
    end else if (req_nested && !gpa_fits(
            pte_address(
                l2_ptw_req.ctx.vsatp.ppn, l2_ptw_req.vpn, top_level(l2_ptw_req.ctx.vsatp.mode), 1'b0
            ),
            l2_ptw_req.ctx.hgatp.mode
        )) begin
      alloc_walk = finish_fault(alloc_walk, EXC_GUEST_PAGE, RSN_GPA_RANGE);
    end
  end

  // Decode the R beat of one context
  assign beat_valid = mem_ptw_rvalid;
  assign beat_index = CTX_W'(mem_ptw_r.id);
  assign beat_walk = ctx_q[beat_index];
  assign beat_error = mem_ptw_r.resp[1];
  assign beat_vpn = (beat_walk.stage == STAGE_G) ? beat_walk.gpa[GPA_W-1:OFFSET_W] : beat_walk.vpn;

  zt_ptw_pte_decode u_pte_decode (
      .pte         (mem_ptw_r.data),
      .level       (beat_walk.level),
      .pbmte       (walk_pbmte(beat_walk)),
      .vpn         (beat_vpn),
      .pte_leaf    (pte_leaf),
      .pte_reason  (pte_reason),
      .pte_next_ppn(pte_next_ppn),
      .pte_leaf_ppn(pte_leaf_ppn),
      .pte_perm    (pte_perm),
      .pte_pbmt    (pte_pbmt)
  );

  // Fault order per PTE: PMP, bus error, then the decoder's order
  assign beat_exc = (beat_walk.stage == STAGE_G) ? EXC_GUEST_PAGE : EXC_PAGE;
  assign beat_vs_gpa = pte_address(pte_next_ppn, beat_walk.vpn, beat_walk.level - 2'd1, 1'b0);
  assign beat_final_gpa = {pte_leaf_ppn, {OFFSET_W{1'b0}}};

  always_comb begin
    beat_walk_d = beat_walk;
    beat_bypass = 1'b0;
    beat_next_addr = '0;
    if (beat_walk.restart) begin
      beat_walk_d = restart_walk(beat_walk);
      beat_walk_d.state = CTX_PMP;
      beat_bypass = 1'b1;
    end else if (beat_walk.drop) begin
      beat_walk_d = finish_fault(beat_walk, EXC_ACCESS, RSN_NONE);
    end else if (beat_error) begin
      beat_walk_d = finish_fault(beat_walk, EXC_ACCESS, RSN_BUS_ERROR);
    end else if (pte_reason != RSN_NONE) begin
      beat_walk_d = finish_fault(beat_walk, beat_exc, pte_reason);
    end else if (pte_leaf && beat_walk.nested && (beat_walk.stage == STAGE_G) &&
                 !beat_walk.g_final) begin
      // The G leaf of a VS table must allow a user read, then the VS PTE is read
      if (!pte_perm.r || !pte_perm.u) begin
        beat_walk_d = finish_fault(beat_walk, EXC_GUEST_PAGE, RSN_PERMISSION);
      end else begin
        beat_walk_d.state = CTX_PMP;
        beat_walk_d.stage = STAGE_S1;
        beat_walk_d.level = beat_walk.vs_level;
        beat_walk_d.addr = {pte_leaf_ppn, beat_walk.gpa[OFFSET_W-1:0]};
        beat_bypass = 1'b1;
      end
    end else if (pte_leaf && beat_walk.nested && (beat_walk.stage == STAGE_S1)) begin
      // Keep the VS leaf and translate the final GPA
      beat_walk_d.vs_perm = pte_perm;
      beat_walk_d.vs_size = zt_size_e'(beat_walk.level);
      beat_walk_d.vs_pbmt = pte_pbmt;
      beat_walk_d.glob = beat_walk.glob || pte_perm.g;
      beat_walk_d.g_final = 1'b1;
      beat_walk_d.gpa = GPA_W'(beat_final_gpa);
      if (!gpa_fits(beat_final_gpa, beat_walk.ctx.hgatp.mode)) begin
        beat_walk_d = finish_fault(beat_walk_d, EXC_GUEST_PAGE, RSN_GPA_RANGE);
      end else begin
        beat_walk_d.state = CTX_PMP;
        beat_walk_d.stage = STAGE_G;
        beat_walk_d.level = top_level(beat_walk.ctx.hgatp.mode);
        beat_walk_d.addr = pte_address(
          beat_walk.ctx.hgatp.ppn,
          beat_final_gpa[GPA_W-1:OFFSET_W],
          top_level(
            beat_walk.ctx.hgatp.mode
          ),
          1'b1
        );
        beat_bypass = 1'b1;
      end
    end else if (pte_leaf) begin
      beat_walk_d.state = CTX_DONE;
      beat_walk_d.fault = make_fault(EXC_NONE, RSN_NONE, '0, 1'b0);
      beat_walk_d.leaf.ppn = pte_leaf_ppn;
      beat_walk_d.leaf.perm_g = (beat_walk.stage == STAGE_G) ? pte_perm : '1;
      if (beat_walk.nested) begin
        beat_walk_d.size = smaller(beat_walk.vs_size, zt_size_e'(beat_walk.level));
        beat_walk_d.leaf.vs_size = beat_walk.vs_size;
        beat_walk_d.leaf.perm_vs = beat_walk.vs_perm;
        beat_walk_d.leaf.pbmt = zt_pbmt_combine(beat_walk.vs_pbmt, pte_pbmt);
      end else begin
        beat_walk_d.glob = (beat_walk.stage == STAGE_S1) && (beat_walk.glob || pte_perm.g);
        beat_walk_d.size = zt_size_e'(beat_walk.level);
        beat_walk_d.leaf.vs_size = zt_size_e'(beat_walk.level);
        beat_walk_d.leaf.perm_vs = (beat_walk.stage == STAGE_G) ? '1 : pte_perm;
        beat_walk_d.leaf.pbmt = pte_pbmt;
      end
    end else if (beat_walk.nested && (beat_walk.stage == STAGE_S1)) begin
      // Translate the GPA of the next VS table entry
      beat_walk_d.glob = beat_walk.glob || pte_perm.g;
      beat_walk_d.vs_level = beat_walk.level - 2'd1;
      beat_walk_d.g_final = 1'b0;
      beat_walk_d.gpa = GPA_W'(beat_vs_gpa);
      if (!gpa_fits(beat_vs_gpa, beat_walk.ctx.hgatp.mode)) begin
        beat_walk_d = finish_fault(beat_walk_d, EXC_GUEST_PAGE, RSN_GPA_RANGE);
      end else begin
        beat_walk_d.state = CTX_PMP;
        beat_walk_d.stage = STAGE_G;
        beat_walk_d.level = top_level(beat_walk.ctx.hgatp.mode);
        beat_walk_d.addr = pte_address(
          beat_walk.ctx.hgatp.ppn,
          beat_vs_gpa[GPA_W-1:OFFSET_W],
          top_level(
            beat_walk.ctx.hgatp.mode
          ),
          1'b1
        );
        beat_bypass = 1'b1;
      end
    end else begin
      beat_walk_d.state = CTX_PMP;
      beat_walk_d.glob = beat_walk.glob || ((beat_walk.stage == STAGE_S1) && pte_perm.g);
      beat_walk_d.level = beat_walk.level - 2'd1;
      beat_walk_d.addr = pte_address(pte_next_ppn, beat_vpn, beat_walk.level - 2'd1, 1'b0);
      beat_bypass = 1'b1;
    end
    beat_bypass = beat_bypass && beat_valid;
    beat_next_addr = beat_walk_d.addr;
  end

  // Pick the next step; a decoded pointer goes first
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      step_request[i] = (ctx_q[i].state == CTX_STEP) && !ctx_q[i].restart && !ctx_q[i].drop;
    end
  end

  zt_ptw_arb #(
      .COUNT(WALK_CTX)
  ) u_step_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (step_request),
      .urgent     (ctx_demand),
      .advance    (!beat_bypass),
      .grant_valid(step_grant_valid),
      .grant_index(step_index)
  );

  assign s1_valid_d = beat_bypass || step_grant_valid;
  assign s1_index_d = beat_bypass ? beat_index : step_index;
  assign s1_addr_d  = beat_bypass ? beat_next_addr : ctx_q[step_index].addr;

  // Check the PTE address, answer one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s1_valid_d;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_index_q <= '0;
      s1_addr_q  <= '0;
    end else if (s1_valid_d) begin
      s1_index_q <= s1_index_d;
      s1_addr_q  <= s1_addr_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_index_q <= '0;
    else if (s1_valid_q) s2_index_q <= s1_index_q;
  end

  assign ptw_pmp_req.valid = s1_valid_q;
  assign ptw_pmp_req.addr = s1_addr_q;

  assign s2_allow = pmp_ptw_rsp.valid && pmp_ptw_rsp.allow;
  assign s2_to_ar = s2_valid_q && s2_allow && !ctx_q[s2_index_q].restart && !ctx_q[s2_index_q].drop;

  // Arbitrate AR, demand before prefetch
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      ar_request[i] = ((ctx_q[i].state == CTX_ARQ) && !ctx_q[i].restart && !ctx_q[i].drop) ||
          (s2_to_ar && (s2_index_q == CTX_W'(i)));
    end
  end

  zt_ptw_arb #(
      .COUNT(WALK_CTX)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ar_request),
      .urgent     (ctx_demand),
      .advance    (ar_load),
      .grant_valid(ar_grant_valid),
      .grant_index(ar_index)
  );

  assign ar_load = ar_grant_valid && (!arvalid_q || mem_ptw_arready);
  assign ar_handshake = arvalid_q && mem_ptw_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (ar_load || ar_handshake) begin
      arvalid_q <= ar_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q <= '0;
      ar_prefetch_q <= 1'b0;
    end else if (ar_load) begin
      ar_q.id <= AXI_ID_W'(ar_index);
      ar_q.addr <= ctx_q[ar_index].addr;
      ar_q.len <= 8'd0;
      ar_q.size <= AXI_SIZE_8B;
      ar_q.burst <= AXI_BURST_INCR;
      ar_q.prot <= AXI_PROT_PRIV_DATA;
      ar_prefetch_q <= ctx_q[ar_index].prefetch;
    end
  end

  assign ptw_mem_arvalid = arvalid_q;
  assign ptw_mem_ar = ar_q;

  // Return one finished walk per cycle
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) rsp_request[i] = (ctx_q[i].state == CTX_DONE);
  end

  zt_ptw_arb #(
      .COUNT(WALK_CTX)
  ) u_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rsp_request),
      .urgent     ('0),
      .advance    (1'b1),
      .grant_valid(rsp_grant_valid),
      .grant_index(rsp_index)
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
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_q <= '0;
    else rsp_q <= rsp_d;
  end

  assign ptw_l2_rsp = rsp_q;

  // Advance every context
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      ctx_d[i] = ctx_q[i];
      unique case (ctx_q[i].state)
        CTX_IDLE: begin
          if (req_accept && (alloc_index == CTX_W'(i))) ctx_d[i] = alloc_walk;
        end
        CTX_STEP: begin
          if (ctx_q[i].restart) begin
            ctx_d[i] = restart_walk(ctx_q[i]);
          end else if (ctx_q[i].drop) begin
            ctx_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
          end else if (!beat_bypass && step_grant_valid && (step_index == CTX_W'(i))) begin
            ctx_d[i].state = CTX_PMP;
          end
        end
        CTX_PMP: begin
          if (s2_valid_q && (s2_index_q == CTX_W'(i))) begin
            if (ctx_q[i].restart) begin
              ctx_d[i] = restart_walk(ctx_q[i]);
              ctx_d[i].state = CTX_STEP;
            end else if (ctx_q[i].drop) begin
              ctx_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
            end else if (!s2_allow) begin
              ctx_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_PMP);
            end else if (ar_load && (ar_index == CTX_W'(i))) begin
              ctx_d[i].state = CTX_READ;
            end else begin
              ctx_d[i].state = CTX_ARQ;
            end
          end
        end
        CTX_ARQ: begin
          if (ctx_q[i].restart) begin
            ctx_d[i] = restart_walk(ctx_q[i]);
            ctx_d[i].state = CTX_STEP;
          end else if (ctx_q[i].drop) begin
            ctx_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
          end else if (ar_load && (ar_index == CTX_W'(i))) begin
            ctx_d[i].state = CTX_READ;
          end
        end
        CTX_READ: begin
          if (beat_valid && (beat_index == CTX_W'(i))) ctx_d[i] = beat_walk_d;
        end
        CTX_DONE: begin
          if (rsp_grant_valid && (rsp_index == CTX_W'(i))) ctx_d[i].state = CTX_IDLE;
        end
        default: ctx_d[i].state = CTX_IDLE;
      endcase

      // Mark kills; the state that sees the mark restarts or drops the walk
      if (kill_hit[i] && (ctx_d[i].state != CTX_IDLE)) begin
        ctx_d[i].killed = 1'b1;
        if (ctx_q[i].prefetch) ctx_d[i].drop = 1'b1;
        else ctx_d[i].restart = 1'b1;
      end

      if (promote_hit[i]) ctx_d[i].prefetch = 1'b0;

      ctx_en[i] = !ctx_idle[i] || (req_accept && (alloc_index == CTX_W'(i)));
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
          (rsp_grant_valid && (rsp_index == CTX_W'(i))) || (ctx_q[i].state > CTX_DONE);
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

  // Register event pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_demand_walk_q <= 1'b0;
      event_prefetch_walk_q <= 1'b0;
      event_demand_read_q <= 1'b0;
      event_prefetch_read_q <= 1'b0;
      event_killed_q <= 1'b0;
    end else begin
      event_demand_walk_q <= req_accept && !req_prefetch;
      event_prefetch_walk_q <= req_accept && req_prefetch;
      event_demand_read_q <= ar_handshake && !ar_prefetch_q;
      event_prefetch_read_q <= ar_handshake && ar_prefetch_q;
      event_killed_q <= (|kill_hit) || (req_accept && req_killed);
    end
  end

  assign ptw_event_demand_walk = event_demand_walk_q;
  assign ptw_event_prefetch_walk = event_prefetch_walk_q;
  assign ptw_event_demand_read = event_demand_read_q;
  assign ptw_event_prefetch_read = event_prefetch_read_q;
  assign ptw_event_killed = event_killed_q;

endmodule
