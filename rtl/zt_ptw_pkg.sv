// Walker types and step functions

package zt_ptw_pkg;
  import zt_pkg::*;

  localparam int unsigned LEVEL_BITS = 9;

  // Walk-cache prefixes: VS VPN bits 35:9 and G-stage GPA page bits 37:9
  localparam int unsigned VS_PREFIX_W = 27;
  localparam int unsigned G_PREFIX_W = 29;

  // Walk-cache sizes
  localparam int unsigned WC_VS_ENTRIES = 64;
  localparam int unsigned WC_GNODE_ENTRIES = 32;
  localparam int unsigned WC_GLEAF_ENTRIES = 128;

  // DECIDE to ATOMIC hold a leaf that may need A or D set. DECIDE picks the accesses that take
  // part, WRITE_PMP and WRITE_CHECK run the PMP check of the write, AWQ waits for the write
  // channels, ATOMIC waits for both R and B, and RESUME sends the leaf back through the decode.
  typedef enum logic [3:0] {
    CTX_IDLE        = 4'd0,
    CTX_STEP        = 4'd1,
    CTX_LOOK        = 4'd2,
    CTX_PMP         = 4'd3,
    CTX_ARQ         = 4'd4,
    CTX_READ        = 4'd5,
    CTX_DONE        = 4'd6,
    CTX_DECIDE      = 4'd7,
    CTX_RESUME      = 4'd8,
    CTX_WRITE_PMP   = 4'd9,
    CTX_WRITE_CHECK = 4'd10,
    CTX_AWQ         = 4'd11,
    CTX_ATOMIC      = 4'd12
  } ctx_state_e;

  // Table being read: the first stage, or the G stage for the GPA in gpa
  typedef enum logic [1:0] {
    STAGE_S1 = 2'd0,
    STAGE_G  = 2'd1
  } walk_stage_e;

  // lookup: the next step looks up the walk caches; otherwise addr holds the next PTE address.
  // cache_used: a walk-cache hit took part; uncached: the walk ignores walk-cache hits, also
  // after a restart.
  // pte holds a leaf between its read and its update, decided marks it as decided, and
  // g_write walks the G stage for the implicit write of the VS leaf, ignoring leaf hits.
  // g_write_cached: a G-stage pointer hit took part in that walk.
  // The kept G leaf is the last one that translated a VS table page (gleaf_valid when it was
  // read, not taken from the leaf cache).
  typedef struct packed {
    ctx_state_e       state;
    walk_stage_e      stage;
    logic             lookup;
    logic             cache_used;
    logic             uncached;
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
    zt_access_set_t   access;
    logic             decided;
    logic             g_write;
    logic             g_write_cached;
    logic [PTE_W-1:0] pte;
    logic             update_gleaf;
    logic             update_a;
    logic             update_d;
    zt_access_set_t   update_need;
    logic             gleaf_valid;
    logic [1:0]       gleaf_level;
    logic [PA_W-1:0]  gleaf_addr;
    logic [PTE_W-1:0] gleaf_pte;
    zt_perm_t         gleaf_perm;
    zt_update_failures_t update_failures;
  } walk_ctx_t;

  // First-stage non-leaf entry; level is that of the pointer PTE, glob covers the whole path
  typedef struct packed {
    logic                   virt;
    zt_vmid_t               vmid;
    zt_asid_t               asid;
    logic                   glob;
    logic                   g_bare;
    logic                   sv48;
    logic [1:0]             level;
    logic [VS_PREFIX_W-1:0] prefix;
    zt_ppn_t                ppn;
  } wc_vs_entry_t;

  // any_asid is set for a global fill, which overlaps the entries of every ASID
  typedef struct packed {
    logic                   virt;
    zt_vmid_t               vmid;
    zt_asid_t               asid;
    logic                   any_asid;
    logic                   g_bare;
    logic                   sv48;
    logic [VS_PREFIX_W-1:0] prefix;
  } wc_vs_key_t;

  typedef struct packed {
    zt_vmid_t              vmid;
    logic                  sv48;
    logic [1:0]            level;
    logic [G_PREFIX_W-1:0] prefix;
    zt_ppn_t               ppn;
  } wc_gnode_entry_t;

  // ppn is the aligned base of the G leaf
  typedef struct packed {
    zt_vmid_t   vmid;
    logic       sv48;
    zt_size_e   size;
    zt_vpn_t    vpn;
    zt_ppn_t    ppn;
    zt_perm_t   perm;
    logic [1:0] pbmt;
  } wc_gleaf_entry_t;

  // G-stage key: GPA page; size widens the compare for a superpage fill. write looks up a
  // leaf for a store that may set D, which a leaf with D clear does not serve.
  typedef struct packed {
    zt_vmid_t vmid;
    logic     sv48;
    zt_size_e size;
    zt_vpn_t  vpn;
    logic     write;
  } wc_g_key_t;

  typedef struct packed {
    logic       hit;
    logic [1:0] level;
    zt_ppn_t    ppn;
    logic       glob;
  } wc_vs_result_t;

  typedef struct packed {
    logic       leaf_hit;
    zt_size_e   leaf_size;
    zt_ppn_t    leaf_ppn;
    zt_perm_t   leaf_perm;
    logic [1:0] leaf_pbmt;
    logic       node_hit;
    logic [1:0] node_level;
    zt_ppn_t    node_ppn;
  } wc_g_result_t;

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

  // A leaf at level 0 with N set and PPN[3:0] = 1000 maps a 64 KiB page. Every other use of N
  // is reserved.
  localparam logic [3:0] NAPOT_64K_PPN = 4'b1000;

  function automatic logic pte_napot(input logic [PTE_W-1:0] pte, input logic [1:0] level);
    return pte[63] && pte[0] && (pte[1] || pte[3]) && (level == 2'd0) &&
        (pte[13:10] == NAPOT_64K_PPN);
  endfunction

  function automatic zt_size_e pte_leaf_size(input logic [PTE_W-1:0] pte, input logic [1:0] level);
    return pte_napot(pte, level) ? SIZE_64K : zt_level_size(level);
  endfunction

  // Largest leaf below a table level; level 0 can hold a 64 KiB page
  function automatic zt_size_e level_reach(input logic [1:0] level);
    return (level == 2'd0) ? SIZE_64K : zt_level_size(level);
  endfunction

  // PPN of the 4 KiB page inside a leaf, taking the low bits from the VPN
  function automatic zt_ppn_t leaf_page(input zt_ppn_t base, input zt_vpn_t vpn,
                                        input zt_size_e size);
    zt_vpn_t offset_bits;
    zt_ppn_t low;
    offset_bits = ~zt_size_mask(size);
    low = zt_ppn_t'(offset_bits);
    return (base & ~low) | (zt_ppn_t'(vpn) & low);
  endfunction

  // The G leaf of a VS page table must allow a user read
  function automatic logic implicit_ok(input zt_perm_t perm);
    return perm.r && perm.u;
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

  function automatic logic walk_vs_bare(input walk_ctx_t walk);
    return walk.virt && (walk.ctx.vsatp.mode == MODE_BARE);
  endfunction

  // Walk-cache keys of the next step
  function automatic wc_vs_key_t vs_key(input walk_ctx_t walk);
    wc_vs_key_t key;
    key.virt = walk.virt;
    key.vmid = zt_ctx_vmid(walk.ctx, walk.virt);
    key.asid = zt_ctx_asid(walk.ctx, walk.virt);
    key.any_asid = 1'b0;
    key.g_bare = !walk.nested;
    key.sv48 = ((walk.virt ? walk.ctx.vsatp.mode : walk.ctx.satp.mode) == MODE_SV48);
    key.prefix = walk.vpn[VS_PREFIX_W+LEVEL_BITS-1:LEVEL_BITS];
    return key;
  endfunction

  function automatic wc_g_key_t g_key(input walk_ctx_t walk);
    wc_g_key_t key;
    key.vmid = walk.ctx.hgatp.vmid;
    key.sv48 = (walk.ctx.hgatp.mode == MODE_SV48);
    key.size = SIZE_4K;
    key.vpn  = walk.gpa[GPA_W-1:OFFSET_W];
    key.write = walk.g_final && walk.ctx.menv_adue && (|walk.access.store);
    return key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Restart from the top, dropping what the walk has seen. The first step looks up the walk
  // caches: the first-stage cache, or the G-stage caches when vsatp is Bare. A walk that ignores
  // cache hits still ignores them after a kill, so that a walk sent again never has one.
  function automatic walk_ctx_t restart_walk(input walk_ctx_t walk);
    walk_ctx_t next;
    next = walk;
    next.state = CTX_STEP;
    next.lookup = 1'b1;
    next.cache_used = 1'b0;
    next.glob = 1'b0;
    next.restart = 1'b0;
    next.decided = 1'b0;
    next.g_write = 1'b0;
    next.g_write_cached = 1'b0;
    next.gleaf_valid = 1'b0;
    next.update_failures = '0;
    next.g_final = walk_vs_bare(walk);
    next.stage = walk_vs_bare(walk) ? STAGE_G : STAGE_S1;
    next.gpa = page_base(walk.vpn);
    next.level = top_level(walk_mode(next));
    return next;
  endfunction

  // Walk again from the top without the walk caches, so that no fault comes from a cached
  // pointer that software has changed but not yet fenced
  function automatic walk_ctx_t retry_uncached(input walk_ctx_t walk);
    walk_ctx_t next;
    next = restart_walk(walk);
    next.uncached = 1'b1;
    return next;
  endfunction

  // A fault that a walk-cache hit led to is walked again, unless the walk is dropped
  function automatic logic retry_wanted(input walk_ctx_t walk);
    return (walk.state == CTX_DONE) && (walk.fault.exc != EXC_NONE) && walk.cache_used &&
        !walk.drop;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Fault met in the stage being read. A guest-page fault names the final GPA's page, or the
  // full GPA of a VS table entry, which is then implicit.
  function automatic zt_fault_t stage_fault(input walk_ctx_t walk, input zt_exc_e exc,
                                            input zt_reason_e reason);
    if (exc != EXC_GUEST_PAGE) return make_fault(exc, reason, '0, 1'b0);
    return make_fault(
        exc,
        reason,
        walk.g_final ? page_base(
            walk.gpa[GPA_W-1:OFFSET_W]
        ) : walk.gpa,
        !walk.g_final
    );
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic walk_ctx_t finish_fault(input walk_ctx_t walk, input zt_exc_e exc,
                                             input zt_reason_e reason);
    walk_ctx_t next;
    next = walk;
    next.state = CTX_DONE;
    next.lookup = 1'b0;
    next.fault = stage_fault(walk, exc, reason);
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

  // Start the G-stage translation of a VS table entry or of the final GPA
  function automatic walk_ctx_t start_g(input walk_ctx_t walk, input logic [PA_W-1:0] gpa,
                                        input logic final_gpa);
    walk_ctx_t next;
    next = walk;
    next.g_final = final_gpa;
    next.gpa = GPA_W'(gpa);
    if (!gpa_fits(gpa, walk.ctx.hgatp.mode)) begin
      next.gpa = zt_fault_gpa(VA_W'(gpa));
      return finish_fault(next, EXC_GUEST_PAGE, RSN_GPA_RANGE);
    end
    next.state  = CTX_STEP;
    next.stage  = STAGE_G;
    next.lookup = 1'b1;
    next.level  = top_level(walk.ctx.hgatp.mode);
    return next;
  endfunction

  // End the walk with a leaf of the stage being read (ppn already holds the 4 KiB page)
  function automatic walk_ctx_t finish_leaf(input walk_ctx_t walk, input zt_ppn_t ppn,
                                            input zt_perm_t perm, input logic [1:0] pbmt,
                                            input zt_size_e size);
    walk_ctx_t next;
    next = walk;
    next.state = CTX_DONE;
    next.lookup = 1'b0;
    next.fault = make_fault(EXC_NONE, RSN_NONE, '0, 1'b0);
    next.leaf.ppn = ppn;
    next.leaf.perm_g = (walk.stage == STAGE_G) ? perm : '1;
    if (walk.nested) begin
      next.size = smaller(walk.vs_size, size);
      next.leaf.vs_size = walk.vs_size;
      next.leaf.perm_vs = walk.vs_perm;
      next.leaf.pbmt = zt_pbmt_combine(walk.vs_pbmt, pbmt);
    end else begin
      next.glob = (walk.stage == STAGE_S1) && (walk.glob || perm.g);
      next.size = size;
      next.leaf.vs_size = size;
      next.leaf.perm_vs = (walk.stage == STAGE_G) ? '1 : perm;
      next.leaf.pbmt = pbmt;
    end
    return next;
  endfunction

  // Second cycle of a step: begin below the deepest cache hit, or from the root
  function automatic walk_ctx_t step_walk(input walk_ctx_t walk, input wc_vs_result_t vs,
                                          input wc_g_result_t g);
    walk_ctx_t next;
    zt_vpn_t gpa_vpn;
    zt_ppn_t table_ppn;
    zt_ppn_t page;
    logic [1:0] level;
    logic [PA_W-1:0] addr;
    logic vs_hit;
    logic leaf_hit;
    logic node_hit;
    next = walk;
    next.state = CTX_PMP;
    next.lookup = 1'b0;
    gpa_vpn = walk.gpa[GPA_W-1:OFFSET_W];
    vs_hit = vs.hit && !walk.uncached;
    leaf_hit = g.leaf_hit && !(walk.uncached || walk.g_write) &&
        zt_pbmt_ok(g.leaf_pbmt, walk.ctx.menv_pbmte);
    node_hit = g.node_hit && !walk.uncached;
    if (!walk.lookup) return next;

    // first stage
    if (walk.stage == STAGE_S1) begin
      if (vs_hit) begin
        table_ppn = vs.ppn;
        level = vs.level - 2'd1;
        next.glob = vs.glob;
        next.cache_used = 1'b1;
      end else begin
        table_ppn = walk_root(walk);
        level = top_level(walk_mode(walk));
      end
      next.level = level;
      addr = pte_address(table_ppn, walk.vpn, level, 1'b0);
      if (walk.nested) begin
        next.vs_level = level;
        return start_g(next, addr, 1'b0);
      end
      next.addr = addr;
      return next;
    end

    // G stage: a leaf hit skips the whole translation
    if (leaf_hit) begin
      next.cache_used = 1'b1;
      page = leaf_page(g.leaf_ppn, gpa_vpn, g.leaf_size);
      if (walk.g_final) return finish_leaf(next, page, g.leaf_perm, g.leaf_pbmt, g.leaf_size);
      if (!implicit_ok(g.leaf_perm)) return finish_fault(next, EXC_GUEST_PAGE, RSN_PERMISSION);
      next.gleaf_valid = 1'b0;
      next.gleaf_perm = g.leaf_perm;
      next.stage = STAGE_S1;
      next.level = walk.vs_level;
      next.addr  = {page, walk.gpa[OFFSET_W-1:0]};
      return next;
    end
    if (node_hit) begin
      level = g.node_level - 2'd1;
      next.addr = pte_address(g.node_ppn, gpa_vpn, level, 1'b0);
      next.cache_used = 1'b1;
      next.g_write_cached = walk.g_write_cached || walk.g_write;
    end else begin
      level = top_level(walk.ctx.hgatp.mode);
      next.addr = pte_address(walk.ctx.hgatp.ppn, gpa_vpn, level, 1'b1);
    end
    next.level = level;
    return next;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Largest page size the walk can still produce: the VS leaf once it has been read, and before
  // that the largest leaf of the level that the first stage, or the only stage, has reached.
  // Level 0 counts as 64 KiB, because its leaf is not known before it is read.
  function automatic zt_size_e walk_reach(input walk_ctx_t walk);
    if (walk.nested && (walk.stage == STAGE_G)) begin
      return walk.g_final ? walk.vs_size : level_reach(walk.vs_level);
    end
    if (!walk.nested && (walk.state == CTX_DONE) && (walk.fault.exc == EXC_NONE)) begin
      return walk.leaf.vs_size;
    end
    return level_reach(walk.level);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Hardware update enable of the stage being read
  function automatic logic stage_update_on(input walk_ctx_t walk);
    if (walk.stage == STAGE_G) return walk.ctx.menv_adue;
    return walk.virt ? (walk.ctx.menv_adue && walk.ctx.henv_adue) : walk.ctx.menv_adue;
  endfunction

  // Accesses of a set that a leaf grants, A and D aside. The G stage treats every access as a
  // user access; bit 1 of each kind is S-mode and bit 0 U-mode.
  function automatic zt_access_set_t leaf_grants(input zt_access_set_t set, input zt_perm_t perm,
                                                 input logic g_stage, input logic virt,
                                                 input zt_ctx_t ctx);
    zt_access_set_t granted;
    logic sum;
    logic mxr;
    logic read_ok;
    sum = virt ? ctx.vsum : ctx.sum;
    mxr = (virt && !g_stage) ? (ctx.vmxr || ctx.mxr) : ctx.mxr;
    read_ok = perm.r || (mxr && perm.x);
    granted.load = {2{read_ok}};
    granted.hlvx = {2{perm.x}};
    granted.fetch = {2{perm.x}};
    granted.store_spec = {2{perm.w}};
    granted.store = {2{perm.w}};
    if (g_stage) begin
      if (!perm.u) granted = '0;
    end else begin
      granted.load[0] &= perm.u;
      granted.hlvx[0] &= perm.u;
      granted.fetch[0] &= perm.u;
      granted.store_spec[0] &= perm.u;
      granted.store[0] &= perm.u;
      granted.load[1] &= !perm.u || sum;
      granted.hlvx[1] &= !perm.u || sum;
      granted.fetch[1] &= !perm.u;
      granted.store_spec[1] &= !perm.u || sum;
      granted.store[1] &= !perm.u || sum;
    end
    return set & granted;
  endfunction

  // Accesses that an updated leaf passes with its A and D as they are
  function automatic zt_access_set_t ad_pass(input zt_access_set_t set, input zt_perm_t perm);
    zt_access_set_t passed;
    passed = perm.a ? set : '0;
    if (!perm.d) begin
      passed.store_spec = '0;
      passed.store = '0;
    end
    return passed;
  endfunction

  // A leaf read in a stage with update on needs a decision when it lacks A, or lacks D while
  // a store waits. A G leaf of a VS table page is read implicitly and needs A only.
  function automatic logic leaf_wants_update(input walk_ctx_t walk, input zt_perm_t perm,
                                             input zt_reason_e reason);
    logic translation;
    translation = (walk.stage == STAGE_S1) || walk.g_final;
    return !walk.decided && !walk.prefetch && (|walk.access) && stage_update_on(walk) &&
        ((reason == RSN_NONE) || (reason == RSN_A_CLEAR)) &&
        (!perm.a || (translation && !perm.d && (|walk.access.store)));
  endfunction

  // Send the held leaf back through the PTE decode as it is now
  function automatic walk_ctx_t resume_leaf(input walk_ctx_t walk);
    walk_ctx_t next;
    next = walk;
    next.state = CTX_RESUME;
    next.decided = 1'b1;
    return next;
  endfunction

  // An update that failed faults the accesses that needed it, and the leaf goes on as read
  function automatic walk_ctx_t fail_update(input walk_ctx_t walk, input zt_access_set_t need,
                                            input zt_fault_t fault);
    walk_ctx_t next;
    logic placed;
    next = resume_leaf(walk);
    placed = 1'b0;

    // record it in the first unused entry
    for (int i = 0; i < UPDATE_FAILURES; i++) begin
      if (!placed && !(|walk.update_failures[i].access)) begin
        next.update_failures[i].access = need;
        next.update_failures[i].fault = fault;
        placed = 1'b1;
      end
    end

    // A full list, which the walker checker rules out, joins the last entry so that the
    // accesses still fault rather than take the translation
    if (!placed) begin
      next.update_failures[UPDATE_FAILURES-1].access =
          walk.update_failures[UPDATE_FAILURES-1].access | need;
    end
    return next;
  endfunction

  // End the walk with a fault, except one met in the G-stage walk for the write of the VS
  // leaf. That one fails the update of the accesses that needed the write, and the walk goes
  // back to the VS leaf as read. After a G-stage pointer hit in that walk the fault ends the
  // walk all the same, so that it is walked again without the walk caches, because the
  // pointer may be stale.
  // The fault waits in fault for the decision step, which records the failure. Recording it
  // here would put the failure list behind the beat's PTE decode.
  function automatic walk_ctx_t fault_walk(input walk_ctx_t walk, input zt_exc_e exc,
                                           input zt_reason_e reason);
    walk_ctx_t next;
    if (!walk.g_write || walk.g_write_cached) return finish_fault(walk, exc, reason);
    next = walk;
    next.state = CTX_DECIDE;
    next.fault = stage_fault(walk, exc, reason);
    return next;
  endfunction

  // Decide the update of the held leaf. An access takes part when it passed every earlier
  // stage and this leaf's checks other than A and D. The VS leaf's update is a write through
  // the kept G leaf, which must grant W and gets D first.
  function automatic walk_ctx_t decide_update(input walk_ctx_t walk);
    walk_ctx_t next;
    zt_perm_t perm;
    zt_access_set_t live;
    zt_access_set_t part;
    zt_access_set_t need;
    logic need_a;
    logic need_d;
    next = walk;

    // fail the update after a fault of the G-stage walk for the write, and resume the VS leaf
    if (walk.g_write) begin
      next.stage = STAGE_S1;
      next.level = walk.vs_level;
      next.g_write = 1'b0;
      return fail_update(next, walk.update_need, walk.fault);
    end

    perm = zt_perm_t'(walk.pte[7:1]);
    live = walk.access & ~zt_failed_accesses(walk.update_failures);
    part = '0;

    // accesses taking part
    if (walk.stage == STAGE_S1) begin
      part = leaf_grants(live, perm, 1'b0, walk.virt, walk.ctx);
    end else if (walk.g_final && walk.nested) begin
      part = leaf_grants(ad_pass(leaf_grants(live, walk.vs_perm, 1'b0, 1'b1, walk.ctx),
                                 walk.vs_perm), perm, 1'b1, 1'b1, walk.ctx);
    end else if (walk.g_final) begin
      part = leaf_grants(live, perm, 1'b1, 1'b1, walk.ctx);
    end else if (implicit_ok(perm)) begin
      part = live;
    end
    need_a = (|part) && !perm.a;
    need_d = (|part.store) && !perm.d && ((walk.stage == STAGE_S1) || walk.g_final);
    need = '0;
    need.store = part.store;
    if (need_a) need = part;
    if (!need_a && !need_d) return resume_leaf(walk);

    next.update_a = need_a;
    next.update_d = need_d;
    next.update_need = need;
    next.update_gleaf = 1'b0;
    next.state = CTX_WRITE_PMP;
    if ((walk.stage != STAGE_S1) || !walk.nested) return next;

    // the implicit write of the VS leaf
    if (!(walk.gleaf_perm.w && walk.gleaf_perm.u)) begin
      return fail_update(walk, need, make_fault(EXC_GUEST_PAGE, RSN_PERMISSION, walk.gpa, 1'b1));
    end
    if (walk.gleaf_perm.a && walk.gleaf_perm.d) return next;
    if (!walk.gleaf_valid) begin
      next = start_g(next, PA_W'(walk.gpa), 1'b0);
      next.g_write = 1'b1;
      next.g_write_cached = 1'b0;
      return next;
    end
    next.update_gleaf = 1'b1;
    return next;
  endfunction

  // Compare and swap values of a context's atomic
  function automatic logic [PTE_W-1:0] atomic_compare(input walk_ctx_t walk);
    return walk.update_gleaf ? walk.gleaf_pte : walk.pte;
  endfunction

  function automatic logic [PTE_W-1:0] atomic_swap(input walk_ctx_t walk);
    logic [PTE_W-1:0] value;
    value = atomic_compare(walk);
    if (walk.update_gleaf) value[7:6] = 2'b11;
    else value[7:6] = value[7:6] | {walk.update_d, walk.update_a};
    return value;
  endfunction

  function automatic logic [PA_W-1:0] atomic_address(input walk_ctx_t walk);
    return walk.update_gleaf ? walk.gleaf_addr : walk.addr;
  endfunction

  // Finish an atomic once R and B are both in: go on with the swapped PTE, fault the accesses
  // that needed it after an error, or read the PTE again after a compare mismatch
  function automatic walk_ctx_t finish_atomic(input walk_ctx_t walk, input logic matched,
                                              input logic error);
    walk_ctx_t next;
    next = walk;
    if (error) begin
      return fail_update(next, walk.update_need, make_fault(EXC_ACCESS, RSN_BUS_ERROR, '0, 1'b0));
    end
    if (matched && walk.update_gleaf) begin
      next.gleaf_pte = atomic_swap(walk);
      next.gleaf_perm = zt_perm_t'(next.gleaf_pte[7:1]);
      next.state = CTX_DECIDE;
      return next;
    end
    if (matched) begin
      next.pte = atomic_swap(walk);
      return resume_leaf(next);
    end

    // read the kept G leaf again for the implicit write, or the leaf itself
    next.state = CTX_STEP;
    next.lookup = 1'b0;
    if (walk.update_gleaf) begin
      next.stage = STAGE_G;
      next.g_final = 1'b0;
      next.g_write = 1'b1;
      next.level = walk.gleaf_level;
      next.addr = walk.gleaf_addr;
    end
    return next;
  endfunction

endpackage
