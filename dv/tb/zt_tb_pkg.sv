// Zaragoza-TLB top-level testbench classes

package zt_tb_pkg;
  import zt_pkg::*;
  import zt_ref_pkg::*;

  localparam int unsigned LOOKUP_PORTS = DTLB_PORTS + 1;
  localparam int unsigned ITLB_PORT = DTLB_PORTS;

  // Edges after a reset input changes in which the design may still finish old work
  localparam int unsigned RESET_SETTLE = 8;

  typedef virtual zt_tb_if zt_vif_t;

  // Run state shared by every class
  longint unsigned zt_cycle;
  int unsigned zt_errors;
  bit zt_trace;
  int unsigned zt_max_errors = 20;

  function automatic void zt_error(string message);
    zt_errors++;
    $display("ERROR [cycle %0d] %s", zt_cycle, message);
    if (zt_errors >= zt_max_errors) $fatal(1, "stopping after %0d errors", zt_errors);
  endfunction

  function automatic void zt_info(string message);
    $display("[cycle %0d] %s", zt_cycle, message);
  endfunction

  function automatic int unsigned chance(int unsigned percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic logic [63:0] size_bytes(zt_size_e size);
    unique case (size)
      SIZE_4K: return 64'h1000;
      SIZE_64K: return 64'h1_0000;
      SIZE_2M: return 64'h20_0000;
      SIZE_1G: return 64'h4000_0000;
      default: return 64'h80_0000_0000;
    endcase
  endfunction

  function automatic string fence_text(zt_fence_t fence);
    return $sformatf("%s%s addr=%s asid=%s vmid=%s", fence.kind.name(),
                     fence.broadcast ? " broadcast" : "",
                     fence.has_addr ? $sformatf("%h", fence.addr) : "-",
                     fence.has_asid ? $sformatf("%h", fence.asid) : "-",
                     fence.has_vmid ? $sformatf("%h", fence.vmid) : "-");
  endfunction

  class zt_tb_cfg;
    int unsigned cores;
    int unsigned dtlb_entries;
    int unsigned walk_ctx;
    int unsigned sq_depth;

    // memory model
    int unsigned mem_latency = 40;
    int unsigned mem_jitter = 0;
    int unsigned ar_ready_pct = 100;

    // atomics: R and B each come after the latency plus up to atomic_jitter cycles, in
    // either order
    int unsigned atomic_jitter = 16;
    int unsigned aw_ready_pct = 100;
    int unsigned w_ready_pct = 100;

    // progress limits
    int unsigned watchdog = 20000;
    longint unsigned max_cycles = 400000;

    // power controller, which denies every request in this build
    bit pwr_expect_deny = 1'b1;

    function new(int unsigned cores, int unsigned dtlb_entries, int unsigned walk_ctx,
                 int unsigned sq_depth);
      this.cores = cores;
      this.dtlb_entries = dtlb_entries;
      this.walk_ctx = walk_ctx;
      this.sq_depth = sq_depth;
      void'($value$plusargs("mem_latency=%d", mem_latency));
      void'($value$plusargs("mem_jitter=%d", mem_jitter));
      void'($value$plusargs("ar_ready_pct=%d", ar_ready_pct));
      void'($value$plusargs("atomic_jitter=%d", atomic_jitter));
      void'($value$plusargs("aw_ready_pct=%d", aw_ready_pct));
      void'($value$plusargs("w_ready_pct=%d", w_ready_pct));
      void'($value$plusargs("watchdog=%d", watchdog));
      zt_trace = $test$plusargs("trace");
      void'($value$plusargs("max_errors=%d", zt_max_errors));
    endfunction
  endclass

  // Uses of the N bit a page can be built with, the valid one first
  typedef enum int unsigned {
    NAPOT_VALID,
    NAPOT_BAD_PPN,
    NAPOT_HIGH_LEAF,
    NAPOT_POINTER
  } zt_napot_use_e;

  // One mapped page of an address space. A 64 KiB page can instead be split into its 16
  // pages of 4 KiB, which map its frames in reverse order, so that every one of them differs
  // from the 64 KiB mapping.
  class zt_page;
    logic [63:0] va;
    zt_size_e size;
    logic [PPN_W-1:0] ppn;
    logic [7:0] flags;
    logic [1:0] pbmt;
    bit split;
    zt_napot_use_e napot = NAPOT_VALID;
    logic [3:0] napot_low;

    function new(logic [63:0] va, zt_size_e size);
      this.va = va;
      this.size = size;
    endfunction

    function logic [63:0] random_va();
      return va + ({$urandom, $urandom} & (size_bytes(size) - 1));
    endfunction

    function logic [PPN_W-1:0] split_ppn(int unsigned index);
      return {ppn[PPN_W-1:4], 4'(15 - index)};
    endfunction

    function bit is_split();
      return size == SIZE_64K && split;
    endfunction
  endclass

  // One first-stage address space with its own root and ASID
  class zt_space;
    zt_satp_t satp;
    zt_page pages[$];
  endclass

  // Page tables, address spaces and the reference model
  class zt_world;
    zt_mem_image mem;
    zt_ref_model model;
    zt_space spaces[$];
    zt_page globals[$];
    bit pbmte;

    // page mix; reserved uses of N are built only on request
    int unsigned pages_4k = 40;
    int unsigned pages_64k = 12;
    int unsigned split_64k_pct = 25;
    int unsigned pages_napot_reserved = 0;
    int unsigned pages_2m = 6;
    int unsigned pages_1g = 2;
    int unsigned pages_negative = 6;
    int unsigned pages_global = 6;
    int unsigned odd_flags_pct = 12;
    int unsigned pbmt_pct = 10;

    // leaves written with A clear, and with D clear, for hardware update
    int unsigned a_clear_pct = 0;
    int unsigned d_clear_pct = 0;

    function new();
      mem = new();
      model = new(mem);
      pbmte = 1'b1;
      if ($test$plusargs("final_g_first")) model.final_g_first = 1'b1;
    endfunction

    // Mostly valid leaves, with a share of faulting encodings
    function logic [7:0] random_flags(bit glob);
      logic [7:0] flags;
      int unsigned pick;
      flags = 8'hC1;
      pick = $urandom_range(9);
      unique case (pick)
        0, 1, 2: flags[3:1] = 3'b011;
        3, 4: flags[3:1] = 3'b001;
        5: flags[3:1] = 3'b101;
        6, 7: flags[3:1] = 3'b111;
        default: flags[3:1] = 3'b100;
      endcase
      flags[4] = chance(50);
      flags[5] = glob;
      if (chance(a_clear_pct)) flags[6] = 1'b0;
      if (chance(d_clear_pct)) flags[7] = 1'b0;
      if (chance(odd_flags_pct)) begin
        pick = $urandom_range(3);
        unique case (pick)
          0: flags[6] = 1'b0;
          1: flags[7] = 1'b0;
          2: flags[0] = 1'b0;
          default: flags[3:1] = 3'b010;
        endcase
      end
      return flags;
    endfunction

    function logic [1:0] random_pbmt();
      if (!chance(pbmt_pct)) return 2'd0;
      if (chance(5)) return 2'd3;
      return chance(50) ? 2'd1 : 2'd2;
    endfunction

    // Data pages sit far from the page-table pool; a few superpages are misaligned
    function logic [PPN_W-1:0] random_ppn(zt_size_e size);
      logic [PPN_W-1:0] ppn;
      ppn = PPN_W'($urandom_range(32'h10_0000, 32'h8F_FFFF));
      unique case (size)
        SIZE_64K: ppn[3:0] = '0;
        SIZE_2M: ppn[8:0] = '0;
        SIZE_1G: ppn[17:0] = '0;
        SIZE_512G: ppn = PPN_W'($urandom_range(1, 3)) << 27;
        default: ;
      endcase
      if (size != SIZE_4K && chance(4)) ppn[0] = 1'b1;
      return ppn;
    endfunction

    function void randomize_leaf(zt_page page, bit glob);
      page.ppn = random_ppn(page.size);
      page.flags = random_flags(glob);
      page.pbmt = random_pbmt();
    endfunction

    // Write a page's PTEs under a root of either stage
    function void write_leaf(zt_space space, zt_page page);
      logic [PPN_W-1:0] root;
      logic [3:0] mode;
      root = space.satp.ppn;
      mode = space.satp.mode;
      if (page.is_split()) begin
        for (int unsigned i = 0; i < 16; i++)
          mem.map(root, mode, page.va + 64'(i) * 64'h1000, page.split_ppn(i), SIZE_4K, page.flags,
                  page.pbmt);
        return;
      end
      if (page.napot == NAPOT_BAD_PPN)
        mem.map_napot(root, mode, page.va, page.ppn, page.napot_low, page.flags, page.pbmt);
      else mem.map(root, mode, page.va, page.ppn, page.size, page.flags, page.pbmt);
      if (page.napot == NAPOT_HIGH_LEAF) mem.set_n(root, mode, page.va, size_level(page.size));
      if (page.napot == NAPOT_POINTER) mem.set_n(root, mode, page.va, size_level(page.size) + 1);
    endfunction

    // Give a page a reserved use of N; a pointer with N takes the whole 2 MiB region above it
    function void make_reserved(zt_page page, zt_napot_use_e kind);
      page.napot = kind;
      do page.napot_low = 4'($urandom); while (page.napot_low == NAPOT_PPN);
      page.split = 1'b0;
    endfunction

    // Pick distinct slots in a region
    function void add_pages(zt_space space, logic [63:0] base, zt_size_e size, int unsigned count,
                            int unsigned slots);
      bit used[int unsigned];
      int unsigned slot;
      zt_page page;
      repeat (count) begin
        do slot = $urandom_range(slots - 1); while (used.exists(slot));
        used[slot] = 1'b1;
        page = new(base + 64'(slot) * size_bytes(size), size);
        randomize_leaf(page, 1'b0);
        space.pages.push_back(page);
      end
    endfunction

    // 64 KiB pages, then 4 KiB pages in the slots they leave, so that both share level-0 tables
    function void add_mixed(zt_space space, logic [63:0] base, int unsigned count_4k,
                            int unsigned count_64k, int unsigned slots);
      bit used[int unsigned];
      int unsigned slot;
      zt_page page;
      repeat (count_64k) begin
        do slot = 16 * $urandom_range(slots / 16 - 1); while (used.exists(slot));
        for (int unsigned i = 0; i < 16; i++) used[slot + i] = 1'b1;
        page = new(base + 64'(slot) * 64'h1000, SIZE_64K);
        randomize_leaf(page, 1'b0);
        page.split = chance(split_64k_pct);
        space.pages.push_back(page);
      end
      repeat (count_4k) begin
        do slot = $urandom_range(slots - 1); while (used.exists(slot));
        used[slot] = 1'b1;
        page = new(base + 64'(slot) * 64'h1000, SIZE_4K);
        randomize_leaf(page, 1'b0);
        space.pages.push_back(page);
      end
    endfunction

    // Reserved uses of N, one page in each 2 MiB region: PPN[3:0] other than 1000, N in a
    // 2 MiB leaf, and N in the pointer above a 64 KiB page
    function void add_reserved(zt_space space, logic [63:0] base, int unsigned count);
      bit used[int unsigned];
      int unsigned slot;
      zt_napot_use_e kind;
      zt_page page;
      repeat (count) begin
        do slot = $urandom_range(63); while (used.exists(slot));
        used[slot] = 1'b1;
        kind = zt_napot_use_e'($urandom_range(NAPOT_BAD_PPN, NAPOT_POINTER));
        page = new(base + 64'(slot) * 64'h20_0000, (kind == NAPOT_HIGH_LEAF) ? SIZE_2M : SIZE_64K);
        randomize_leaf(page, 1'b0);
        make_reserved(page, kind);
        space.pages.push_back(page);
      end
    endfunction

    // Global pages are mapped alike in every space, as the architecture requires
    function void make_globals();
      bit used[int unsigned];
      int unsigned slot;
      zt_page page;
      repeat (pages_global) begin
        do slot = $urandom_range(255); while (used.exists(slot));
        used[slot] = 1'b1;
        page = new(64'h38_0000_0000 + 64'(slot) * 64'h1000, SIZE_4K);
        randomize_leaf(page, 1'b1);
        globals.push_back(page);
      end
    endfunction

    function zt_space add_space(logic [3:0] mode, zt_asid_t asid);
      zt_space space;
      space = new();
      space.satp = mem.new_root(mode, asid);
      if (mode == MODE_BARE) begin
        spaces.push_back(space);
        return space;
      end
      add_mixed(space, 64'h10_0000_0000, pages_4k, pages_64k, 4096);
      add_reserved(space, 64'h28_0000_0000, pages_napot_reserved);
      add_pages(space, 64'h20_0000_0000, SIZE_2M, pages_2m, 64);
      add_pages(space, 64'h30_0000_0000, SIZE_1G, pages_1g, 4);
      add_pages(space, 64'hFFFF_FFF0_0000_0000, SIZE_4K, pages_negative, 512);
      if (mode == MODE_SV48) add_pages(space, 64'h0000_0100_0000_0000, SIZE_512G, 1, 1);
      foreach (space.pages[i]) write_leaf(space, space.pages[i]);
      foreach (globals[i]) write_leaf(space, globals[i]);
      spaces.push_back(space);
      return space;
    endfunction

    // Build a pool of spaces with distinct ASIDs
    function void build(int unsigned count, int unsigned sv48_pct);
      make_globals();
      for (int unsigned i = 0; i < count; i++) begin
        void'(add_space(chance(sv48_pct) ? MODE_SV48 : MODE_SV39, zt_asid_t'(16'h100 + i * 16'h11)));
      end
    endfunction

    // A VA that the space maps, misses or cannot translate
    function logic [63:0] random_va(zt_space space);
      int unsigned pick;
      pick = $urandom_range(99);
      if (space.pages.size() == 0 || pick < 4) return {$urandom, $urandom};
      if (pick < 74) return space.pages[$urandom_range(space.pages.size() - 1)].random_va();
      if (pick < 84) return globals[$urandom_range(globals.size() - 1)].random_va();
      if (pick < 94) return 64'h10_0000_0000 + 64'($urandom_range(8191)) * 64'h1000 +
          64'($urandom_range(4095));
      if (pick < 97) return 64'h0000_4000_0000_0000 | 64'($urandom) << 12;
      return 64'h8000_0000_0000_0000 | 64'($urandom);
    endfunction

    function zt_ctx_t make_ctx(zt_space space);
      zt_ctx_t ctx;
      ctx = '0;
      ctx.satp = space.satp;
      ctx.vsatp.asid = zt_asid_t'($urandom);
      ctx.hgatp.vmid = zt_vmid_t'($urandom);
      ctx.sum = chance(50);
      ctx.mxr = chance(30);
      ctx.vsum = chance(50);
      ctx.vmxr = chance(30);
      ctx.menv_pbmte = pbmte;
      ctx.henv_pbmte = pbmte;
      return ctx;
    endfunction

    // Clear A and D at random in the leaves already written, of either stage. The 16 PTEs of
    // a 64 KiB range lose the same bits, as software keeps them alike.
    function void clear_ad(int unsigned a_pct, int unsigned d_pct);
      logic [PA_W-4:0] index;
      logic [63:0] pte;
      logic [63:0] clear;
      logic [63:0] napot_clear[bit [PA_W-8:0]];
      int unsigned count;
      count = 0;
      if (!mem.words.first(index)) return;
      do begin
        pte = mem.words[index];
        if (mem.table_page.exists(index[PA_W-4:9]) && pte[BIT_V] && (pte[BIT_R] || pte[BIT_X])) begin
          clear = '0;
          if (chance(a_pct)) clear[BIT_A] = 1'b1;
          if (chance(d_pct)) clear[BIT_D] = 1'b1;
          if (pte[BIT_N]) begin
            if (napot_clear.exists(index[PA_W-4:4])) clear = napot_clear[index[PA_W-4:4]];
            else napot_clear[index[PA_W-4:4]] = clear;
          end
          if (clear != 0) begin
            mem.modify64({index, 3'd0}, '0, clear);
            count++;
          end
        end
      end while (mem.words.next(index));
      zt_info($sformatf("cleared A or D in %0d leaves", count));
    endfunction

    // PTE of one level on the path of an address, read without building tables, or 0 when
    // the path ends above that level
    function logic [PA_W-1:0] find_pte(logic [PPN_W-1:0] root_ppn, logic [3:0] mode,
                                       logic [63:0] va, int unsigned level);
      int unsigned levels;
      bit gstage;
      logic [PPN_W-1:0] table_ppn;
      logic [PA_W-1:0] addr;
      logic [63:0] pte;
      levels = mode_levels(mode);
      gstage = mem.is_groot(root_ppn);
      table_ppn = root_ppn;
      for (int i = levels - 1; i >= 0; i--) begin
        addr = {table_ppn, 12'd0} + PA_W'({table_index(va, i, levels, gstage), 3'd0});
        if (i == int'(level)) return addr;
        pte = mem.read64(addr);
        if (!pte[BIT_V] || pte[BIT_R] || pte[BIT_X]) return '0;
        table_ppn = pte_ppn(pte);
      end
      return '0;
    endfunction
  endclass

  // One accepted lookup
  class zt_lookup;
    int unsigned core;
    int unsigned port;
    zt_lookup_req_t req;
    zt_ctx_t ctx;
    longint unsigned cycle;

    function string text();
      return $sformatf("core %0d port %0d %s%s va=%h virt=%0d priv=%s satp=%h asid=%h sum=%0d mxr=%0d adue=%0d%0d",
                       core, port, req.access.name(),
                       (req.access == ACC_STORE && !req.nonspec) ? " speculative" : "", req.va,
                       req.virt, req.priv.name(), ctx.satp.ppn, ctx.satp.asid, ctx.sum, ctx.mxr,
                       ctx.menv_adue, ctx.henv_adue);
    endfunction

    // Loads and fetches count as non-speculative
    function logic nonspec();
      return req.access != ACC_STORE || req.nonspec;
    endfunction
  endclass

`include "zt_tb_cov.svh"

  // An answer the design may still give from a translation made before a page-table edit
  class zt_stale;
    zt_ref_result_t result;
    logic virt;
    zt_vmid_t vmid;
    zt_asid_t asid;
    logic [3:0] mode;
    logic [63:0] va;
    logic [63:0] span;
    longint unsigned seq;
    longint signed removed_at;

    // Tables before the edit, as the image's write count, or -1 when not recorded
    longint signed version = -1;

    // A G-stage edit, which only an HFENCE.GVMA removes, and with an address only inside
    // the old G-stage leaf
    bit gstage;
    logic [63:0] gpa_base;
    logic [63:0] gpa_span;
  endclass

  // Expected outcome of one access
  typedef struct packed {
    logic fault;
    zt_exc_e exc;
    zt_reason_e reason;
    logic [GPA_W-1:0] gpa;
    logic [PA_W-1:0] pa;
    logic [1:0] pbmt;
    logic nonspec;
  } zt_outcome_t;

  // One atomic as the memory took it
  typedef struct packed {
    int unsigned core;
    longint unsigned cycle;
    logic [PA_W-1:0] pa;
    logic [63:0] compare;
    logic [63:0] swap;
    logic [63:0] old;
    bit written;
  } zt_atomic_t;

  // Image version before a change that hardware update or the testbench made to A, D or
  // the software bits of a PTE
  typedef struct packed {
    longint unsigned version;
    longint unsigned cycle;
  } zt_version_t;

  // How the scoreboard accepted an answer
  typedef enum int unsigned {
    ACCEPT_NONE,
    ACCEPT_NOW,
    ACCEPT_OLD,
    ACCEPT_MIXED
  } zt_accept_e;

  // Lookup, miss and fence checks against the reference model
  class zt_scoreboard;
    zt_world world;
    int unsigned cores;
    zt_stale stale[CORES_MAX][$];
    longint unsigned seq;

    // open miss tags, per core and L1 (0 DTLB, 1 ITLB)
    bit tag_open[CORES_MAX][2][DTLB_MQ_DEPTH];
    int unsigned fences_in_flight[CORES_MAX];
    longint unsigned tag_since[CORES_MAX][2][DTLB_MQ_DEPTH];
    zt_lookup tag_waiters[CORES_MAX][2][DTLB_MQ_DEPTH][$];

    // counts
    longint unsigned hits;
    longint unsigned faults;
    longint unsigned misses;
    longint unsigned retries;
    longint unsigned miss_rsps;
    longint unsigned stale_accepted;
    longint unsigned mixed_accepted;
    longint unsigned fences_done;

    // hardware update: the A and D bits each PTE may get from the lookups seen, the atomics
    // the memories performed, and recent image versions a walk may have read
    logic [63:0] update_allowed[bit [PA_W-4:0]];
    zt_atomic_t atomics[$];
    zt_version_t versions[$];
    int unsigned version_window = 6000;
    longint unsigned nonspec_answers;
    longint unsigned updates_required;
    longint unsigned recent_accepted;
    longint unsigned global_accepted;

    // miss answer bound of the test, off while bound_base is 0
    longint unsigned bound_base;
    longint unsigned bound_per_fence;
    int unsigned bound_max_fences;
    int unsigned tag_fences[CORES_MAX][2][DTLB_MQ_DEPTH];
    longint unsigned longest_wait;
    int unsigned longest_wait_fences;

    function new(zt_world world, int unsigned cores);
      this.world = world;
      this.cores = cores;
    endfunction

    function zt_outcome_t from_model(zt_ref_result_t result);
      zt_outcome_t outcome;
      outcome.fault = (result.fault.exc != EXC_NONE);
      outcome.exc = result.fault.exc;
      outcome.reason = result.fault.reason;
      outcome.gpa = result.fault.gpa;
      outcome.pa = result.pa;
      outcome.pbmt = result.pbmt;
      outcome.nonspec = result.nonspec;
      return outcome;
    endfunction

    // Answer a stale translation gives now for this access, or 0 when it does not apply
    function bit from_stale(zt_stale item, zt_lookup lookup, output zt_outcome_t outcome);
      zt_regime_t regime;
      zt_check_t check;
      logic [63:0] mask;
      regime = zt_regime(lookup.ctx, lookup.req.virt, lookup.req.priv);
      outcome = '0;
      if (item.result.entry_valid) begin
        if (!zt_entry_match(item.result.entry.tag, zt_va_vpn(lookup.req.va), lookup.req.virt,
                            zt_ctx_vmid(lookup.ctx, lookup.req.virt),
                            zt_ctx_asid(lookup.ctx, lookup.req.virt), regime))
          return 1'b0;
        check = zt_perm_check(item.result.entry.leaf, lookup.req.virt, regime.s1_bare,
                              regime.g_bare, lookup.req.access, lookup.req.priv, lookup.ctx);

        // with update on, a missing A or D is walked again, or sends a speculative store back
        if ((check.reason == RSN_A_CLEAR || check.reason == RSN_D_CLEAR) &&
            zt_update_on(lookup.ctx, lookup.req.virt, check.exc)) begin
          if (check.reason == RSN_A_CLEAR || lookup.nonspec()) return 1'b0;
          outcome.nonspec = 1'b1;
          return 1'b1;
        end
        if (check.exc != EXC_NONE) begin
          outcome.fault = 1'b1;
          outcome.exc = check.exc;
          outcome.reason = check.reason;
          outcome.gpa = item.result.gpa;
          return 1'b1;
        end
        mask = size_bytes(item.result.entry.tag.size) - 1;
        outcome.pa = PA_W'(({item.result.entry.leaf.ppn, 12'd0} & ~mask) | (lookup.req.va & mask));
        outcome.pbmt = item.result.entry.leaf.pbmt;
        return 1'b1;
      end
      if (item.virt != lookup.req.virt || item.asid != zt_ctx_asid(lookup.ctx, lookup.req.virt) ||
          (item.virt && item.vmid != zt_ctx_vmid(lookup.ctx, lookup.req.virt)) ||
          ((item.va ^ lookup.req.va) & ~(item.span - 1)) != 0)
        return 1'b0;
      outcome = from_model(item.result);
      return 1'b1;
    endfunction

    // Compare an answer, where miss responses carry the 4 KiB page. Every guest-page fault
    // carries its GPA, including the range fault that a lookup answers at once.
    function bit same(zt_outcome_t seen, zt_outcome_t expected, bit miss_rsp);
      if (seen.nonspec != expected.nonspec) return 1'b0;
      if (seen.nonspec) return 1'b1;
      if (seen.fault != expected.fault) return 1'b0;
      if (seen.fault) begin
        if (seen.exc != expected.exc || seen.reason != expected.reason) return 1'b0;
        if (seen.exc == EXC_GUEST_PAGE && seen.gpa != expected.gpa) return 1'b0;
        return 1'b1;
      end
      if (miss_rsp) return (seen.pa[PA_W-1:12] == expected.pa[PA_W-1:12]) &&
          (seen.pbmt == expected.pbmt);
      return (seen.pa == expected.pa) && (seen.pbmt == expected.pbmt);
    endfunction

    function string outcome_text(zt_outcome_t outcome);
      if (outcome.nonspec) return "retry non-speculative";
      if (outcome.fault)
        return $sformatf("fault %s %s gpa=%h", outcome.exc.name(), outcome.reason.name(), outcome.gpa);
      return $sformatf("pa=%h pbmt=%0d", outcome.pa, outcome.pbmt);
    endfunction

    // A miss response is checked in the cycle after the design gave it
    function bit removed_for(zt_stale item, zt_lookup lookup, bit miss_rsp);
      return item.removed_at >= 0 &&
          longint'(miss_rsp ? zt_cycle - 1 : lookup.cycle) > item.removed_at;
    endfunction

    // Edit whose old tables a walk for this access may still read
    function bit edit_applies(zt_stale item, zt_lookup lookup);
      if (item.version < 0 || item.virt != lookup.req.virt) return 1'b0;
      if (item.virt && item.vmid != zt_ctx_vmid(lookup.ctx, 1'b1)) return 1'b0;
      if (((item.va ^ lookup.req.va) & ~(item.span - 1)) != 0) return 1'b0;
      return item.asid == zt_ctx_asid(lookup.ctx, lookup.req.virt) ||
          (item.result.entry_valid && item.result.entry.tag.glob);
    endfunction

    // Accept a walk that read each stage's tables as they are now or as they were before an
    // edit that no covering fence has removed, in any combination of the two stages.
    // HFENCE.VVMA and HFENCE.GVMA order the PTE stores of the two stages separately, so a walk
    // can meet an old first-stage leaf with a new G-stage leaf, or the reverse.
    function bit mixed(zt_lookup lookup, zt_outcome_t seen, bit miss_rsp);
      longint signed first_stage[$];
      longint signed gstage[$];
      zt_ref_result_t result;
      first_stage.push_back(-1);
      gstage.push_back(-1);
      foreach (stale[lookup.core][i]) begin
        zt_stale item = stale[lookup.core][i];
        if (removed_for(item, lookup, miss_rsp) || !edit_applies(item, lookup)) continue;
        if (item.gstage) gstage.push_back(item.version);
        else first_stage.push_back(item.version);
      end
      first_stage = first_stage.unique();
      gstage = gstage.unique();
      foreach (first_stage[i])
        foreach (gstage[j]) begin
          if (first_stage[i] < 0 && gstage[j] < 0) continue;
          result = world.model.translate_at(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                            lookup.req.access, lookup.req.va, first_stage[i],
                                            gstage[j], lookup.nonspec());
          if (!same(seen, from_model(result), miss_rsp)) continue;
          if (zt_trace)
            zt_info($sformatf("mixed answer accepted for %s: first stage at write %0d, G stage at write %0d (-1 now), read%s",
                              lookup.text(), first_stage[i], gstage[j],
                              world.model.walk_text()));
          return 1'b1;
        end
      return 1'b0;
    endfunction

    // Accept a walk that read the tables as they were before a recent change of A, D or the
    // software bits. A walk of another core, or the testbench, may set a bit that this
    // lookup's walk found clear, and which of the two came first is free.
    function bit recent(zt_lookup lookup, zt_outcome_t seen, bit miss_rsp);
      zt_ref_result_t result;
      bit changed;
      foreach (versions[i]) begin
        if (versions[i].cycle + version_window < lookup.cycle) continue;
        result = world.model.translate_at(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                          lookup.req.access, lookup.req.va,
                                          longint'(versions[i].version),
                                          longint'(versions[i].version), lookup.nonspec());
        note_allowed();
        changed = world.model.vs_write_changed;
        if (!same(seen, from_model(result), miss_rsp) && changed) begin

          // the G leaf of the VS leaf's table changed after the walk read it, so the atomic
          // for the VS leaf's write may have mismatched and the G stage been walked again
          world.model.compare_now = 1'b1;
          result = world.model.translate_at(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                            lookup.req.access, lookup.req.va,
                                            longint'(versions[i].version),
                                            longint'(versions[i].version), lookup.nonspec());
          world.model.compare_now = 1'b0;
          note_allowed();
        end
        if (!same(seen, from_model(result), miss_rsp)) continue;
        if (zt_trace)
          zt_info($sformatf("answer accepted for %s from the tables at write %0d, read%s",
                            lookup.text(), versions[i].version, world.model.walk_text()));
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Accept a 64 KiB leaf judged by the A and D bits of any PTE of its range
    function bit napot_any(zt_lookup lookup, zt_outcome_t seen, bit miss_rsp);
      zt_ref_result_t result;
      world.model.napot_ad_any = 1'b1;
      result = world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                     lookup.req.access, lookup.req.va, lookup.nonspec());
      world.model.napot_ad_any = 1'b0;
      if (!same(seen, from_model(result), miss_rsp)) return 1'b0;
      if (zt_trace)
        zt_info($sformatf("answer accepted for %s with A and D of any PTE of a 64 KiB range",
                          lookup.text()));
      return 1'b1;
    endfunction

    function void note_version();
      zt_version_t version;
      version.version = world.mem.writes;
      version.cycle = zt_cycle;
      versions.push_back(version);
      while (versions.size() != 0 && versions[0].cycle + 2 * version_window < zt_cycle)
        void'(versions.pop_front());
    endfunction

    // Record the A and D bits the model's last translation sets
    function void note_allowed();
      foreach (world.model.updates[i])
        update_allowed[world.model.updates[i].pa[PA_W-1:3]] |=
            world.model.updates[i].new_pte & ~world.model.updates[i].old_pte;
    endfunction

    // A lookup taken: its walk may make the updates the tables ask for now
    function void lookup_taken(zt_lookup lookup);
      if (!lookup.ctx.menv_adue) return;
      void'(world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv, lookup.req.access,
                                  lookup.req.va, lookup.nonspec()));
      note_allowed();
    endfunction

    // An atomic the memory took; an update never clears a bit nor changes one other than A and D
    function void atomic_taken(zt_atomic_t atomic);
      logic [63:0] ad;
      ad = (64'd1 << BIT_A) | (64'd1 << BIT_D);
      if ((atomic.compare & ~atomic.swap) != 0 || ((atomic.compare ^ atomic.swap) & ~ad) != 0)
        zt_error($sformatf("core %0d atomic on %h swaps %h for %h, which changes more than setting A and D",
                           atomic.core, atomic.pa, atomic.compare, atomic.swap));
      if (!atomic.swap[BIT_A])
        zt_error($sformatf("core %0d atomic on %h swaps in %h, which has A clear", atomic.core,
                           atomic.pa, atomic.swap));
      if (atomic.compare == atomic.swap)
        zt_error($sformatf("core %0d atomic on %h sets no bit (compare and swap %h)", atomic.core,
                           atomic.pa, atomic.compare));
      atomics.push_back(atomic);
    endfunction

    // Check every bit the atomics set against the lookups that could ask for it: A for any
    // access that passed every other check of its leaf, D only for a non-speculative store
    function void check_updates();
      logic [63:0] set;
      logic [63:0] allowed;
      int unsigned written;
      written = 0;
      foreach (atomics[i]) begin
        if (!atomics[i].written) continue;
        written++;
        set = atomics[i].swap & ~atomics[i].old;
        allowed = update_allowed.exists(atomics[i].pa[PA_W-1:3]) ?
            update_allowed[atomics[i].pa[PA_W-1:3]] : '0;
        if (set[BIT_A] && !allowed[BIT_A])
          zt_error($sformatf("core %0d set A in the PTE at %h at cycle %0d, which no access could ask for",
                             atomics[i].core, atomics[i].pa, atomics[i].cycle));
        if (set[BIT_D] && !allowed[BIT_D])
          zt_error($sformatf("core %0d set D in the PTE at %h at cycle %0d, which no non-speculative store that passed its checks could ask for",
                             atomics[i].core, atomics[i].pa, atomics[i].cycle));
      end
      zt_info($sformatf("update check: %0d atomics, %0d written, %0d answers needed an update in memory, %0d answers from tables before a recent change, %0d from another space's global leaf",
                        atomics.size(), written, updates_required, recent_accepted, global_accepted));
    endfunction

    // Every update of the model's last translation is to a 64 KiB leaf, and some PTE of its
    // range has the bits set
    function bit napot_updates_found();
      logic [63:0] bits;
      logic [PA_W-1:0] base;
      bit found;
      foreach (world.model.updates[i]) begin
        if (!world.model.updates[i].old_pte[BIT_N]) return 1'b0;
        bits = world.model.updates[i].new_pte & ~world.model.updates[i].old_pte;
        base = {world.model.updates[i].pa[PA_W-1:7], 7'd0};
        found = 1'b0;
        for (int unsigned j = 0; j < 16; j++)
          if ((world.mem.read64(base + PA_W'(8 * j)) & bits) == bits) found = 1'b1;
        if (!found) return 1'b0;
      end
      return 1'b1;
    endfunction

    // A translation answered now must find its A and D bits in memory
    function void check_required(zt_lookup lookup, zt_outcome_t seen);
      zt_outcome_t old;
      zt_ref_result_t result;
      string walk;
      if (seen.fault || !lookup.ctx.menv_adue) return;
      foreach (stale[lookup.core][i])
        if (stale[lookup.core][i].removed_at < 0 &&
            (edit_applies(stale[lookup.core][i], lookup) ||
             from_stale(stale[lookup.core][i], lookup, old)))
          return;
      result = world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                     lookup.req.access, lookup.req.va, lookup.nonspec());
      if (world.model.updates.size() == 0) return;

      // the update of a 64 KiB leaf may be in any of the 16 PTEs of its range, and a cached
      // entry made from one of them serves every page of the range
      if (napot_updates_found()) return;
      walk = world.model.walk_text();
      if (global_update_found(lookup, result)) return;
      updates_required++;
      zt_error($sformatf("%s answered %s while the PTE update it needs is not in memory:%s",
                         lookup.text(), outcome_text(seen), walk));
    endfunction

    // A global entry serves every ASID, so a lookup can take one made from the global leaf of
    // another address space's tables, whose PTE then holds the update
    function bit global_update_found(zt_lookup lookup, zt_ref_result_t own);
      zt_ctx_t ctx;
      zt_ref_result_t other;
      if (own.fault.exc != EXC_NONE || !own.entry.tag.glob) return 1'b0;
      foreach (world.spaces[i]) begin
        ctx = lookup.ctx;
        if (lookup.req.virt) ctx.vsatp = world.spaces[i].satp;
        else ctx.satp = world.spaces[i].satp;
        other = world.model.translate(ctx, lookup.req.virt, lookup.req.priv, lookup.req.access,
                                      lookup.req.va, lookup.nonspec());
        if (other.fault.exc == EXC_NONE && other.entry.tag.glob && other.pa == own.pa &&
            world.model.updates.size() == 0) begin
          global_accepted++;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // An answer given: the walk behind it may have made the updates that the tables without
    // the hardware's own updates ask for
    function void note_answered(zt_lookup lookup);
      if (!lookup.ctx.menv_adue) return;
      world.model.without_updates = 1'b1;
      void'(world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv, lookup.req.access,
                                  lookup.req.va, lookup.nonspec()));
      world.model.without_updates = 1'b0;
      note_allowed();
    endfunction

    // Accept the model's answer now, an old one no covering fence has removed yet, or a walk
    // that read old tables of either stage
    function zt_accept_e judge(zt_lookup lookup, zt_outcome_t seen, bit miss_rsp);
      zt_outcome_t old;
      if (same(seen, from_model(world.model.translate(lookup.ctx, lookup.req.virt,
                                                       lookup.req.priv, lookup.req.access,
                                                       lookup.req.va, lookup.nonspec())),
               miss_rsp)) begin
        note_allowed();
        return ACCEPT_NOW;
      end
      note_allowed();
      foreach (stale[lookup.core][i]) begin
        zt_stale item = stale[lookup.core][i];
        if (removed_for(item, lookup, miss_rsp)) continue;

        // An old fault was found for the context of the edit, which need not be the lookup's
        // (SUM, MXR, privilege, access), so an edit with a version is judged as a mix below
        if (!item.result.entry_valid && item.version >= 0) continue;
        if (!from_stale(item, lookup, old)) continue;
        if (same(seen, old, miss_rsp)) return ACCEPT_OLD;
      end
      if (mixed(lookup, seen, miss_rsp)) return ACCEPT_MIXED;
      if (recent(lookup, seen, miss_rsp)) begin
        recent_accepted++;
        return ACCEPT_MIXED;
      end
      if (napot_any(lookup, seen, miss_rsp)) begin
        recent_accepted++;
        return ACCEPT_MIXED;
      end
      return ACCEPT_NONE;
    endfunction

    function void check(zt_lookup lookup, zt_outcome_t seen, bit miss_rsp, string what);
      zt_ref_result_t result;
      zt_outcome_t old;
      note_answered(lookup);
      unique case (judge(lookup, seen, miss_rsp))
        ACCEPT_NOW: begin
          check_required(lookup, seen);
          return;
        end
        ACCEPT_OLD: begin
          stale_accepted++;
          return;
        end
        ACCEPT_MIXED: begin
          mixed_accepted++;
          return;
        end
        default: ;
      endcase
      result = world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                     lookup.req.access, lookup.req.va, lookup.nonspec());
      zt_error($sformatf("%s mismatch for %s: seen %s, model %s", what, lookup.text(),
                         outcome_text(seen), world.model.describe(result)));
      zt_info($sformatf("model read%s", world.model.walk_text()));
      foreach (stale[lookup.core][i]) begin
        zt_stale item = stale[lookup.core][i];
        if (!from_stale(item, lookup, old)) continue;
        zt_info($sformatf("old answer of edit seq %0d%s removed at %0d: %s", item.seq,
                          item.gstage ? " (G stage)" : "", item.removed_at, outcome_text(old)));
      end
    endfunction

    // Check one lookup response
    function void lookup_rsp(zt_lookup lookup, zt_lookup_rsp_t rsp);
      zt_outcome_t seen;
      zt_ref_result_t result;
      int unsigned l1;
      l1 = (lookup.port == ITLB_PORT) ? 1 : 0;
      seen = '0;
      unique case (rsp.kind)
        RSP_HIT: begin
          hits++;
          seen.pa = rsp.pa;
          seen.pbmt = rsp.pbmt;
          check(lookup, seen, 1'b0, "hit");
        end
        RSP_FAULT: begin
          faults++;
          seen.fault = 1'b1;
          seen.exc = rsp.fault.exc;
          seen.reason = rsp.fault.reason;
          seen.gpa = rsp.fault.gpa;
          check(lookup, seen, 1'b0, "fault");
        end
        RSP_NONSPEC: begin
          nonspec_answers++;
          if (!(lookup.req.access == ACC_STORE && lookup.port != ITLB_PORT && !lookup.req.nonspec))
            zt_error($sformatf("retry non-speculative answered to a lookup other than a speculative store, %s",
                               lookup.text()));
          seen.nonspec = 1'b1;
          check(lookup, seen, 1'b0, "retry non-speculative");
        end
        default: begin
          result = world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                         lookup.req.access, lookup.req.va);
          if (result.bare)
            zt_error($sformatf("%s answered for a Bare translation, %s", rsp.kind.name(),
                               lookup.text()));
          if (rsp.kind == RSP_RETRY) begin
            retries++;
          end else begin
            misses++;
            if (l1 == 1 && rsp.tag >= ITLB_MQ_DEPTH)
              zt_error($sformatf("ITLB miss tag %0d out of range, %s", rsp.tag, lookup.text()));
            if (!tag_open[lookup.core][l1][rsp.tag]) begin
              tag_open[lookup.core][l1][rsp.tag] = 1'b1;
              tag_since[lookup.core][l1][rsp.tag] = zt_cycle;
              tag_fences[lookup.core][l1][rsp.tag] = fences_in_flight[lookup.core];
            end
            tag_waiters[lookup.core][l1][rsp.tag].push_back(lookup);
            if (zt_trace) zt_info($sformatf("miss tag %0d for %s", rsp.tag, lookup.text()));
          end
        end
      endcase
    endfunction

    // Check one miss response against every lookup waiting on its tag
    function void miss_rsp(int unsigned core, int unsigned l1, zt_miss_rsp_t rsp);
      zt_outcome_t seen;
      miss_rsps++;
      if (zt_trace)
        zt_info($sformatf("core %0d %s miss response tag %0d ppn=%h fault %s %s", core,
                          l1 ? "ITLB" : "DTLB", rsp.tag, rsp.ppn, rsp.fault.exc.name(),
                          rsp.fault.reason.name()));
      if (!tag_open[core][l1][rsp.tag]) begin
        zt_error($sformatf("core %0d %s miss response for tag %0d, which no lookup is waiting on",
                           core, l1 ? "ITLB" : "DTLB", rsp.tag));
        return;
      end
      seen = '0;
      seen.fault = (rsp.fault.exc != EXC_NONE);
      seen.exc = rsp.fault.exc;
      seen.reason = rsp.fault.reason;
      seen.gpa = rsp.fault.gpa;
      seen.pa = {rsp.ppn, 12'd0};
      seen.pbmt = rsp.pbmt;
      seen.nonspec = rsp.nonspec;
      if (rsp.nonspec) begin
        nonspec_answers++;
        if (l1 == 1 || rsp.ppn != '0 || rsp.pbmt != '0 || rsp.fault != '0)
          zt_error($sformatf("core %0d %s miss response tag %0d asks for a non-speculative retry with ppn %h pbmt %0d fault %s",
                             core, l1 ? "ITLB" : "DTLB", rsp.tag, rsp.ppn, rsp.pbmt,
                             rsp.fault.exc.name()));
        seen.fault = 1'b0;
      end
      foreach (tag_waiters[core][l1][rsp.tag][i])
        check(tag_waiters[core][l1][rsp.tag][i], seen, 1'b1, "miss response");
      if (zt_cycle - tag_since[core][l1][rsp.tag] > longest_wait) begin
        longest_wait = zt_cycle - tag_since[core][l1][rsp.tag];
        longest_wait_fences = tag_fences[core][l1][rsp.tag];
      end
      tag_open[core][l1][rsp.tag] = 1'b0;
      tag_waiters[core][l1][rsp.tag].delete();
    endfunction

    function int unsigned open_tags();
      int unsigned count;
      count = 0;
      for (int c = 0; c < cores; c++)
        for (int l1 = 0; l1 < 2; l1++)
          for (int t = 0; t < DTLB_MQ_DEPTH; t++) count += tag_open[c][l1][t];
      return count;
    endfunction

    // Fail a tag that has waited past the watchdog
    function void check_ages(int unsigned limit);
      for (int c = 0; c < cores; c++)
        for (int l1 = 0; l1 < 2; l1++)
          for (int t = 0; t < DTLB_MQ_DEPTH; t++)
            if (tag_open[c][l1][t] && zt_cycle - tag_since[c][l1][t] == limit)
              zt_error($sformatf("core %0d %s miss tag %0d got no response in %0d cycles, first %s",
                                 c, l1 ? "ITLB" : "DTLB", t, limit,
                                 tag_waiters[c][l1][t][0].text()));
    endfunction

    // Count a fence against every miss of the slices it reaches
    function void fence_started(zt_fence_t fence, int unsigned core);
      for (int c = 0; c < cores; c++) begin
        if (!fence.broadcast && c != core) continue;
        fences_in_flight[c]++;
        for (int l1 = 0; l1 < 2; l1++)
          for (int t = 0; t < DTLB_MQ_DEPTH; t++)
            if (tag_open[c][l1][t]) tag_fences[c][l1][t]++;
      end
    endfunction

    function void fence_ended(zt_fence_t fence, int unsigned core);
      for (int c = 0; c < cores; c++)
        if ((fence.broadcast || c == core) && fences_in_flight[c] != 0) fences_in_flight[c]--;
    endfunction

    // Fail a miss that has waited past the test's bound. The bound grows by bound_per_fence for
    // each fence that reached the slice while the miss waited, up to bound_max_fences of them.
    function void check_bound();
      longint unsigned limit;
      if (bound_base == 0) return;
      for (int c = 0; c < cores; c++)
        for (int l1 = 0; l1 < 2; l1++)
          for (int t = 0; t < DTLB_MQ_DEPTH; t++) begin
            if (!tag_open[c][l1][t]) continue;
            limit = bound_base + bound_per_fence *
                ((tag_fences[c][l1][t] < bound_max_fences) ? tag_fences[c][l1][t] : bound_max_fences);
            if (zt_cycle - tag_since[c][l1][t] == limit + 1)
              zt_error($sformatf("core %0d %s miss tag %0d not answered within its bound of %0d cycles (%0d fences reached the slice meanwhile), first %s",
                                 c, l1 ? "ITLB" : "DTLB", t, limit, tag_fences[c][l1][t],
                                 tag_waiters[c][l1][t][0].text()));
          end
    endfunction

    // A reset of the core drops what its LSU and IFU were waiting for
    function void core_reset(int unsigned core);
      for (int l1 = 0; l1 < 2; l1++)
        for (int t = 0; t < DTLB_MQ_DEPTH; t++) begin
          tag_open[core][l1][t] = 1'b0;
          tag_waiters[core][l1][t].delete();
        end
    endfunction

    function void cluster_reset();
      for (int c = 0; c < cores; c++) begin
        core_reset(c);
        stale[c].delete();
      end
    endfunction

    // Record what every core may still hold for one address before an edit
    function void snapshot_va(zt_ctx_t ctx, logic virt, logic [63:0] va, logic [63:0] span,
                              longint unsigned item_seq, bit gstage = 1'b0,
                              logic [63:0] gpa_base = '0, logic [63:0] gpa_span = '0);
      zt_ref_result_t result;
      zt_stale item;
      result = world.model.translate(ctx, virt, PRIV_S, ACC_LOAD, va);
      if (zt_trace)
        zt_info($sformatf("edit seq %0d at write %0d: va=%h span=%h virt=%0d gstage=%0d old %s",
                          item_seq, world.mem.writes, va, span, virt, gstage,
                          world.model.describe(result)));
      for (int c = 0; c < cores; c++) begin
        item = new();
        item.result = result;
        item.virt = virt;
        item.vmid = zt_ctx_vmid(ctx, virt);
        item.asid = zt_ctx_asid(ctx, virt);
        item.mode = virt ? ctx.vsatp.mode : ctx.satp.mode;
        item.va = va & ~(span - 1);
        item.span = span;
        item.seq = item_seq;
        item.removed_at = -1;
        item.version = longint'(world.mem.writes);
        item.gstage = gstage;
        item.gpa_base = gpa_base;
        item.gpa_span = gpa_span;
        stale[c].push_back(item);
      end
    endfunction

    // Record what every core may still hold for a page before it is edited, for a guest
    // page (virt set) through the given G stage. A split page is recorded per 4 KiB page.
    function void snapshot(zt_space space, zt_page page, bit virt = 1'b0, zt_hgatp_t hgatp = '0);
      zt_ctx_t ctx;
      longint unsigned item_seq;
      ctx = world.make_ctx(space);
      if (virt) begin
        ctx.satp = '0;
        ctx.vsatp = space.satp;
        ctx.hgatp = hgatp;
      end
      item_seq = next_seq();
      if (page.is_split()) begin
        for (int unsigned i = 0; i < 16; i++)
          snapshot_va(ctx, virt, page.va + 64'(i) * 64'h1000, 64'h1000, item_seq);
      end else begin
        snapshot_va(ctx, virt, page.va, size_bytes(page.size), item_seq);
      end
    endfunction

    function longint unsigned next_seq();
      seq++;
      return seq;
    endfunction

    // An address fence other than HFENCE.GVMA kills only the walks whose VA shares its page at
    // the largest size the walk can still produce. A faulting walk may have gone below the top
    // level, so only a fence in the item's own 4 KiB page is sure to have killed it.
    function bit fence_misses_walk(zt_fence_t fence, zt_stale item);
      if (!fence.has_addr || fence.kind == FENCE_HFENCE_GVMA) return 1'b0;
      return item.span != 64'h1000 || ((64'(fence.addr) ^ item.va) >> 12) != 0;
    endfunction

    // A fence done removes what it covers from the given cores
    function void fence_done(zt_fence_t fence, longint unsigned fence_seq, bit all_cores,
                             int unsigned core);
      bit covered;
      fences_done++;
      for (int c = 0; c < cores; c++) begin
        if (!all_cores && c != core) continue;
        foreach (stale[c][i]) begin
          zt_stale item = stale[c][i];
          if (item.seq >= fence_seq || item.removed_at >= 0) continue;
          if (item.gstage)
            covered = (fence.kind == FENCE_HFENCE_GVMA &&
                       (!fence.has_vmid || fence.vmid == item.vmid) &&
                       (!fence.has_addr || ((fence.addr ^ item.gpa_base) & ~(item.gpa_span - 1)) == 0)) ||
                fence.kind == FENCE_FLUSH_ALL;
          else if (item.result.entry_valid)
            covered = zt_fence_hits_entry(fence, item.result.entry.tag,
                                          item.result.entry.leaf.vs_size);
          else covered = zt_fence_hits_ctx(fence, item.virt, item.vmid, item.asid) &&
              !fence_misses_walk(fence, item);
          if (covered) item.removed_at = longint'(zt_cycle);
        end
      end
    endfunction

    // Drop removed items once no answer in flight can use them
    function void purge();
      for (int c = 0; c < cores; c++) begin
        for (int i = stale[c].size() - 1; i >= 0; i--)
          if (stale[c][i].removed_at >= 0 && longint'(zt_cycle) > stale[c][i].removed_at + 4)
            stale[c].delete(i);
      end
    endfunction

    function string summary();
      return $sformatf("hits=%0d faults=%0d misses=%0d retries=%0d nonspec=%0d miss_rsps=%0d stale_ok=%0d mixed_ok=%0d fences=%0d atomics=%0d",
                       hits, faults, misses, retries, nonspec_answers, miss_rsps, stale_accepted,
                       mixed_accepted, fences_done, atomics.size());
    endfunction
  endclass

  // LSU and IFU of one core: three DTLB ports and the ITLB port
  class zt_lsu_driver;
    zt_vif_t vif;
    zt_world world;
    int unsigned core;

    // traffic knobs
    bit enable;
    int unsigned rate_pct = 70;
    int unsigned virt_pct = 4;
    int unsigned machine_pct = 3;
    bit fetch_enable = 1'b1;
    bit data_enable = 1'b1;
    zt_space space;
    zt_space guest;
    int unsigned guest_pct = 40;

    // stores presented speculative, and presented again non-speculative when the TLB asks
    int unsigned spec_pct = 0;
    longint unsigned spec_stores;
    longint unsigned nonspec_retries;

    // per-port state
    zt_lookup_req_t driven[LOOKUP_PORTS];
    bit taken[LOOKUP_PORTS];
    zt_lookup_req_t retry_queue[LOOKUP_PORTS][$];
    zt_lookup_req_t directed[LOOKUP_PORTS][$];
    logic [63:0] fetch_pc;
    logic [63:0] recent[$];
    int unsigned reuse_pct = 95;

    function new(zt_vif_t vif, zt_world world, int unsigned core);
      this.vif = vif;
      this.world = world;
      this.core = core;
      for (int p = 0; p < LOOKUP_PORTS; p++) begin
        driven[p] = '0;
        taken[p] = 1'b1;
      end

      // Start the fetch stream from the seed, so that no fetch is sent from an unknown address
      fetch_pc = {$urandom, $urandom};
    endfunction

    function zt_priv_e random_priv();
      if (chance(machine_pct)) return PRIV_M;
      return chance(50) ? PRIV_U : PRIV_S;
    endfunction

    function zt_lookup_req_t random_req(int unsigned port);
      zt_lookup_req_t req;
      req.valid = 1'b1;
      req.virt = chance(virt_pct);
      req.priv = random_priv();
      req.nonspec = 1'b1;
      if (port == 2 && spec_pct != 0 && chance(spec_pct)) begin
        req.nonspec = 1'b0;
        spec_stores++;
      end

      // guest accesses go through both stages
      if (guest != null && chance(guest_pct)) begin
        req.virt = 1'b1;
        req.va = world.random_va(guest);
        req.access = (port == ITLB_PORT) ? ACC_FETCH : (port == 2) ? ACC_STORE :
            chance(10) ? ACC_HLVX : ACC_LOAD;
        if (req.priv == PRIV_M) req.priv = PRIV_S;
        return req;
      end

      if (port == ITLB_PORT) begin
        req.access = ACC_FETCH;
        if (chance(10) || space == null) begin
          fetch_pc = (space == null) ? {$urandom, $urandom} : world.random_va(space);
          if (chance(40)) fetch_pc[11:0] = 12'hFC0 | 12'($urandom_range(63));
        end else begin
          fetch_pc += 16;
        end
        req.va = fetch_pc;
        return req;
      end
      req.access = (port == 2) ? ACC_STORE : (req.virt && chance(20)) ? ACC_HLVX : ACC_LOAD;
      if (space == null || req.virt) begin
        req.va = {$urandom, $urandom};
      end else if (recent.size() != 0 && chance(reuse_pct)) begin
        req.va = {recent[$urandom_range(recent.size() - 1)][63:12], 12'($urandom)};
      end else begin
        req.va = world.random_va(space);
        recent.push_back(req.va);
        if (recent.size() > 16) void'(recent.pop_front());
      end
      return req;
    endfunction

    // Keep an untaken request on the port, so one is waiting when ready rises after reset
    function void drive();
      for (int p = 0; p < LOOKUP_PORTS; p++) begin
        if (taken[p]) begin
          driven[p] = '0;
          if (retry_queue[p].size() != 0) driven[p] = retry_queue[p].pop_front();
          else if (directed[p].size() != 0) driven[p] = directed[p].pop_front();
          else if (enable && ((p == ITLB_PORT) ? fetch_enable : data_enable) && chance(rate_pct))
            driven[p] = random_req(p);
          taken[p] = !driven[p].valid;
        end
        if (p == ITLB_PORT) vif.ifu_itlb_req[core] = driven[p];
        else vif.lsu_dtlb_req[core][p] = driven[p];
      end
    endfunction

    function bit idle();
      for (int p = 0; p < LOOKUP_PORTS; p++)
        if (!taken[p] || retry_queue[p].size() != 0 || directed[p].size() != 0) return 1'b0;
      return 1'b1;
    endfunction

    // Present a speculative store again once it is non-speculative
    function void retry_nonspec(int unsigned port, zt_lookup_req_t req);
      if (req.access != ACC_STORE || req.nonspec) return;
      req.nonspec = 1'b1;
      nonspec_retries++;
      retry_queue[port].push_back(req);
    endfunction

    function void core_reset();
      for (int p = 0; p < LOOKUP_PORTS; p++) retry_queue[p].delete();
    endfunction
  endclass

  // A PTE edit the testbench makes right after the memory returns a read of the word, so
  // that the walk's atomic finds it changed
  typedef struct packed {
    logic [PA_W-1:0] pa;
    logic [63:0] set;
    logic [63:0] clear;
  } zt_read_edit_t;

  // A PTE edit the testbench makes when the memory takes a read of another word (the
  // trigger), so that it lands while the walk that made that read holds the PTE as it read
  // it. The memory notes the cycle and the image's write count before the edit.
  typedef struct packed {
    logic [PA_W-1:0] trigger;
    logic [PA_W-1:0] pa;
    logic [63:0] set;
    logic [63:0] clear;
    longint unsigned cycle;
    longint unsigned version;
  } zt_ar_edit_t;

  // AXI memory of one core: fixed latency reads returned out of order, AR back-pressure, and
  // AXI5 AtomicCompare of one PTE on AW and W, answered on R and B in either order
  class zt_axi_mem;
    zt_vif_t vif;
    zt_world world;
    zt_tb_cfg cfg;
    zt_scoreboard sb;
    int unsigned core;

    bit outstanding[1 << AXI_ID_W];
    logic [PA_W-1:0] addr[1 << AXI_ID_W];
    longint unsigned due[1 << AXI_ID_W];
    bit held;
    zt_axi_ar_t held_ar;
    bit rvalid;
    zt_axi_r_t beat;
    longint unsigned reads;
    longint unsigned errors_returned;
    int unsigned ready_pct;

    // atomics, out from AW until both R and B are sent
    bit atomic_out[1 << AXI_ID_W];
    bit r_due_set[1 << AXI_ID_W];
    bit b_due_set[1 << AXI_ID_W];
    longint unsigned r_due[1 << AXI_ID_W];
    longint unsigned b_due[1 << AXI_ID_W];
    logic [63:0] atomic_old[1 << AXI_ID_W];
    logic [PA_W-1:0] atomic_addr[1 << AXI_ID_W];
    zt_axi_aw_t aw_waiting[$];
    zt_axi_w_t w_waiting[$];
    bit aw_held;
    zt_axi_aw_t held_aw;
    bit w_held;
    zt_axi_w_t held_w;
    bit bvalid;
    zt_axi_b_t b;
    longint unsigned atomics;
    longint unsigned atomic_mismatches;
    longint unsigned atomic_errors;

    // Mismatches answered OKAY on both R and B, which the walker reads again and counts
    longint unsigned compare_mismatches;

    // PTE edits after reads: one-shot edits of given words, and random edits of leaves with A
    // or D clear (software bits toggled, or A or D set as software would)
    zt_read_edit_t read_edits[$];
    int unsigned race_pct;
    longint unsigned races;

    // one-shot edits made at the AR of their trigger, and those made so far
    zt_ar_edit_t ar_edits[$];
    zt_ar_edit_t ar_edits_made[$];

    // Words whose last atomic mismatched on an OKAY answer, until their next read, which
    // is the walker's read again and takes the image's reread faults
    bit mismatched[bit [PA_W-4:0]];
    bit reread[1 << AXI_ID_W];
    longint unsigned rereads;

    // PMP checks for a write that allowed the address, each taken by one atomic
    int unsigned write_checks[bit [PA_W-4:0]];

    // reads of these words are left unanswered until release_reads
    bit hold_at[bit [PA_W-4:0]];
    bit holding[1 << AXI_ID_W];

    function new(zt_vif_t vif, zt_world world, zt_tb_cfg cfg, int unsigned core);
      this.vif = vif;
      this.world = world;
      this.cfg = cfg;
      this.core = core;
      ready_pct = cfg.ar_ready_pct;
    endfunction

    function longint unsigned latency();
      return zt_cycle + cfg.mem_latency + ((cfg.mem_jitter != 0) ? $urandom_range(cfg.mem_jitter) : 0);
    endfunction

    function void sample();
      zt_axi_ar_t ar;
      zt_axi_aw_t aw;
      zt_axi_w_t w;
      if (!vif.rst_n) begin
        reset();
        return;
      end

      // check R and B
      if (vif.mem_ptw_rvalid[core] && !vif.ptw_mem_rready[core])
        zt_error($sformatf("core %0d RREADY low while RVALID is high", core));
      if (vif.mem_ptw_bvalid[core] && !vif.ptw_mem_bready[core])
        zt_error($sformatf("core %0d BREADY low while BVALID is high", core));

      // check and take AR
      ar = vif.ptw_mem_ar[core];
      if (held && (!vif.ptw_mem_arvalid[core] || ar != held_ar))
        zt_error($sformatf("core %0d AR changed or dropped before it was accepted (was id %0d addr %h)",
                           core, held_ar.id, held_ar.addr));
      held = 1'b0;
      if (vif.ptw_mem_arvalid[core]) begin
        if (vif.mem_ptw_arready[core]) begin
          if (outstanding[ar.id])
            zt_error($sformatf("core %0d AR id %0d issued while its read of %h is outstanding",
                               core, ar.id, addr[ar.id]));
          if (atomic_out[ar.id])
            zt_error($sformatf("core %0d AR id %0d issued while its atomic on %h is outstanding",
                               core, ar.id, atomic_addr[ar.id]));
          if (ar.id >= cfg.walk_ctx)
            zt_error($sformatf("core %0d AR id %0d is not a walker context (WALK_CTX=%0d)", core,
                               ar.id, cfg.walk_ctx));
          if (ar.len != 0 || ar.size != 3'd3 || ar.addr[2:0] != 0)
            zt_error($sformatf("core %0d AR is not one aligned 64-bit beat: addr %h len %0d size %0d",
                               core, ar.addr, ar.len, ar.size));
          outstanding[ar.id] = 1'b1;
          addr[ar.id] = ar.addr;
          due[ar.id] = latency();
          holding[ar.id] = hold_at.exists(ar.addr[PA_W-1:3]);
          reread[ar.id] = mismatched.exists(ar.addr[PA_W-1:3]);
          if (reread[ar.id]) begin
            mismatched.delete(ar.addr[PA_W-1:3]);
            rereads++;
          end
          reads++;
          edit_at_ar(ar.addr);
        end else begin
          held = 1'b1;
          held_ar = ar;
        end
      end

      // check and take AW
      aw = vif.ptw_mem_aw[core];
      if (aw_held && (!vif.ptw_mem_awvalid[core] || aw != held_aw))
        zt_error($sformatf("core %0d AW changed or dropped before it was accepted (was id %0d addr %h)",
                           core, held_aw.id, held_aw.addr));
      aw_held = 1'b0;
      if (vif.ptw_mem_awvalid[core]) begin
        if (vif.mem_ptw_awready[core]) take_aw(aw);
        else begin
          aw_held = 1'b1;
          held_aw = aw;
        end
      end

      // check and take W
      w = vif.ptw_mem_w[core];
      if (w_held && (!vif.ptw_mem_wvalid[core] || w != held_w))
        zt_error($sformatf("core %0d W changed or dropped before it was accepted", core));
      w_held = 1'b0;
      if (vif.ptw_mem_wvalid[core]) begin
        if (vif.mem_ptw_wready[core]) w_waiting.push_back(w);
        else begin
          w_held = 1'b1;
          held_w = w;
        end
      end
      perform();

      // B taken; an AR or AW on the ID in this cycle was decided before the B was seen
      if (bvalid && vif.ptw_mem_bready[core]) begin
        b_due_set[b.id] = 1'b0;
        if (!r_due_set[b.id]) atomic_out[b.id] = 1'b0;
        bvalid = 1'b0;
      end
    endfunction

    // Check the fields of an atomic's AW
    function void take_aw(zt_axi_aw_t aw);
      logic [1:0] burst;
      burst = aw.addr[3] ? AXI_BURST_WRAP : AXI_BURST_INCR;
      if (outstanding[aw.id] || atomic_out[aw.id])
        zt_error($sformatf("core %0d AW id %0d issued while a transaction on it is outstanding",
                           core, aw.id));
      if (aw.id >= cfg.walk_ctx)
        zt_error($sformatf("core %0d AW id %0d is not a walker context (WALK_CTX=%0d)", core, aw.id,
                           cfg.walk_ctx));
      if (aw.atop != AXI_ATOP_COMPARE || aw.len != 8'd1 || aw.size != 3'd3 ||
          aw.burst != burst || aw.addr[2:0] != 0 || aw.prot != 3'b001)
        zt_error($sformatf("core %0d AW is not an AtomicCompare of one PTE: addr %h len %0d size %0d burst %0d prot %b atop %b",
                           core, aw.addr, aw.len, aw.size, aw.burst, aw.prot, aw.atop));
      if (!write_checks.exists(aw.addr[PA_W-1:3]) || write_checks[aw.addr[PA_W-1:3]] == 0)
        zt_error($sformatf("core %0d atomic on %h with no PMP check for a write that allowed it",
                           core, aw.addr));
      else write_checks[aw.addr[PA_W-1:3]]--;
      atomic_out[aw.id] = 1'b1;
      atomic_addr[aw.id] = aw.addr;
      aw_waiting.push_back(aw);
    endfunction

    // Perform an atomic once its AW and both W beats are in: W beats belong to AWs in order
    function void perform();
      zt_axi_aw_t aw;
      zt_axi_w_t compare;
      zt_axi_w_t swap;
      zt_atomic_t atomic;
      while (aw_waiting.size() != 0 && w_waiting.size() >= 2) begin
        aw = aw_waiting.pop_front();
        compare = w_waiting.pop_front();
        swap = w_waiting.pop_front();
        if (compare.last || !swap.last || compare.strb != '1 || swap.strb != '1)
          zt_error($sformatf("core %0d atomic on %h: W beats with last %0d%0d and strobes %h %h",
                             core, aw.addr, compare.last, swap.last, compare.strb, swap.strb));
        atomics++;
        atomic.core = core;
        atomic.cycle = zt_cycle;
        atomic.pa = aw.addr;
        atomic.compare = compare.data;
        atomic.swap = swap.data;
        atomic.old = world.mem.read64(aw.addr);
        atomic.written = atomic.old == compare.data && !world.mem.atomic_fails(aw.addr);
        if (atomic.old != compare.data) atomic_mismatches++;
        if (atomic.old != compare.data && !world.mem.atomic_fails(aw.addr)) begin
          compare_mismatches++;
          mismatched[aw.addr[PA_W-1:3]] = 1'b1;
        end
        if (atomic.written) begin
          sb.note_version();
          world.mem.update64(aw.addr, swap.data);
        end
        sb.atomic_taken(atomic);
        if (zt_trace)
          zt_info($sformatf("core %0d atomic id %0d pa=%h compare=%h swap=%h old=%h%s", core,
                            aw.id, aw.addr, compare.data, swap.data, atomic.old,
                            atomic.written ? " written" : ""));
        atomic_old[aw.id] = atomic.old;
        r_due_set[aw.id] = 1'b1;
        b_due_set[aw.id] = 1'b1;
        r_due[aw.id] = latency() + $urandom_range(cfg.atomic_jitter);
        b_due[aw.id] = latency() + $urandom_range(cfg.atomic_jitter);
      end
    endfunction

    // Return one due read or atomic old value on R, chosen at random among those due, and
    // one due B
    function void drive();
      int unsigned ids[$];
      int unsigned id;
      bit atomic;
      rvalid = 1'b0;
      beat = '0;
      for (int i = 0; i < (1 << AXI_ID_W); i++) begin
        if (outstanding[i] && !holding[i] && due[i] <= zt_cycle + 1) ids.push_back(i);
        if (r_due_set[i] && r_due[i] <= zt_cycle + 1) ids.push_back(i);
      end
      if (ids.size() != 0 && vif.rst_n) begin
        id = ids[$urandom_range(ids.size() - 1)];
        atomic = r_due_set[id] && r_due[id] <= zt_cycle + 1;
        rvalid = 1'b1;
        beat.id = AXI_ID_W'(id);
        beat.last = 1'b1;
        if (atomic) begin
          beat.resp = world.mem.atomic_resp(atomic_addr[id], 1'b0);
          beat.data = atomic_old[id];
          r_due_set[id] = 1'b0;
          if (!b_due_set[id]) atomic_out[id] = 1'b0;
          if (beat.resp[1]) atomic_errors++;
        end else begin
          beat.resp = world.mem.bus_resp(addr[id]);
          if (reread[id] && !beat.resp[1]) beat.resp = world.mem.reread_resp(addr[id]);
          reread[id] = 1'b0;
          beat.data = (beat.resp[1]) ? {$urandom, $urandom} : world.mem.read64(addr[id]);
          outstanding[id] = 1'b0;
          if (beat.resp[1]) errors_returned++;
          else edit_after_read(addr[id], beat.data);
        end
        if (zt_trace)
          zt_info($sformatf("core %0d %s id %0d pa=%h data=%h resp=%0d", core,
                            atomic ? "atomic R" : "read", id, atomic ? atomic_addr[id] : addr[id],
                            beat.data, beat.resp));
      end
      vif.mem_ptw_rvalid[core] = rvalid;
      vif.mem_ptw_r[core] = beat;
      vif.mem_ptw_arready[core] = chance(ready_pct);

      // hold B until it is taken
      if (!bvalid && vif.rst_n) begin
        ids.delete();
        for (int i = 0; i < (1 << AXI_ID_W); i++)
          if (b_due_set[i] && b_due[i] <= zt_cycle + 1) ids.push_back(i);
        if (ids.size() != 0) begin
          id = ids[$urandom_range(ids.size() - 1)];
          bvalid = 1'b1;
          b.id = AXI_ID_W'(id);
          b.resp = world.mem.atomic_resp(atomic_addr[id], 1'b1);
          if (b.resp[1]) atomic_errors++;
          if (zt_trace)
            zt_info($sformatf("core %0d atomic B id %0d pa=%h resp=%0d", core, id,
                              atomic_addr[id], b.resp));
        end
      end
      vif.mem_ptw_bvalid[core] = bvalid;
      vif.mem_ptw_b[core] = bvalid ? b : '0;
      vif.mem_ptw_awready[core] = chance(cfg.aw_ready_pct);
      vif.mem_ptw_wready[core] = chance(cfg.w_ready_pct);
    endfunction

    // Edit a PTE right after its read is returned
    function void edit_after_read(logic [PA_W-1:0] pa, logic [63:0] data);
      logic [63:0] set;
      logic [63:0] clear;
      foreach (read_edits[i]) begin
        if (read_edits[i].pa[PA_W-1:3] != pa[PA_W-1:3]) continue;
        sb.note_version();
        world.mem.modify64(pa, read_edits[i].set, read_edits[i].clear);
        read_edits.delete(i);
        return;
      end
      if (race_pct == 0 || !world.mem.table_page.exists(pa[PA_W-1:12])) return;
      if (!data[BIT_V] || !(data[BIT_R] || data[BIT_X]) || (data[BIT_A] && data[BIT_D])) return;
      if (!chance(race_pct)) return;
      set = '0;
      clear = '0;
      unique case ($urandom_range(3))
        0: set[BIT_A] = 1'b1;
        1: set[BIT_D] = 1'b1;
        2: set[8] = 1'b1;
        default: clear[8] = 1'b1;
      endcase
      if (data[8] && set[8]) begin
        set[8] = 1'b0;
        clear[8] = 1'b1;
      end
      races++;
      sb.note_version();
      world.mem.modify64(pa, set, clear);
    endfunction

    // Make the edit whose trigger a read just named
    function void edit_at_ar(logic [PA_W-1:0] pa);
      zt_ar_edit_t edit;
      int found[$];
      found = ar_edits.find_first_index(item) with (item.trigger[PA_W-1:3] == pa[PA_W-1:3]);
      if (found.size() == 0) return;
      edit = ar_edits[found[0]];
      ar_edits.delete(found[0]);
      edit.cycle = zt_cycle;
      edit.version = world.mem.writes;
      sb.note_version();
      world.mem.modify64(edit.pa, edit.set, edit.clear);
      ar_edits_made.push_back(edit);
      if (zt_trace)
        zt_info($sformatf("core %0d read of %h: PTE at %h edited to %h", core, pa, edit.pa,
                          world.mem.read64(edit.pa)));
    endfunction

    // Hold every later read of a word, and answer the held ones after the usual latency from
    // their release
    function void hold_reads(logic [PA_W-1:0] pa);
      hold_at[pa[PA_W-1:3]] = 1'b1;
    endfunction

    function int unsigned held_reads();
      int unsigned count;
      count = 0;
      for (int i = 0; i < (1 << AXI_ID_W); i++) count += holding[i];
      return count;
    endfunction

    function void release_reads();
      hold_at.delete();
      for (int i = 0; i < (1 << AXI_ID_W); i++)
        if (holding[i]) begin
          holding[i] = 1'b0;
          due[i] = latency();
        end
    endfunction

    function void reset();
      for (int i = 0; i < (1 << AXI_ID_W); i++) begin
        outstanding[i] = 1'b0;
        holding[i] = 1'b0;
        reread[i] = 1'b0;
        atomic_out[i] = 1'b0;
        r_due_set[i] = 1'b0;
        b_due_set[i] = 1'b0;
      end
      aw_waiting.delete();
      w_waiting.delete();
      held = 1'b0;
      aw_held = 1'b0;
      w_held = 1'b0;
      bvalid = 1'b0;
      write_checks.delete();
      mismatched.delete();
    endfunction

    function bit idle();
      for (int i = 0; i < (1 << AXI_ID_W); i++) if (outstanding[i] || atomic_out[i]) return 1'b0;
      return 1'b1;
    endfunction

    function bit atomics_idle();
      for (int i = 0; i < (1 << AXI_ID_W); i++) if (atomic_out[i]) return 1'b0;
      return aw_waiting.size() == 0 && w_waiting.size() == 0;
    endfunction
  endclass

  // PMP/PMA check of walker reads, answered one cycle after the request
  class zt_pmp_model;
    zt_vif_t vif;
    zt_world world;
    int unsigned core;
    zt_pmp_rsp_t answer;
    longint unsigned denials;
    longint unsigned write_checks;
    longint unsigned reread_denials;
    zt_axi_mem axi;

    function new(zt_vif_t vif, zt_world world, int unsigned core, zt_axi_mem axi);
      this.vif = vif;
      this.world = world;
      this.core = core;
      this.axi = axi;
      answer = '0;
    endfunction

    function void sample();
      zt_pmp_req_t req;
      answer = '0;
      req = vif.ptw_pmp_req[core];
      if (vif.rst_n && req.valid) begin
        answer.valid = 1'b1;
        answer.allow = world.mem.pmp_allow(req.addr, req.write);

        // deny the read again after a compare mismatch where the image asks for it
        if (!req.write && answer.allow && axi.mismatched.exists(req.addr[PA_W-1:3]) &&
            !world.mem.reread_allow(req.addr)) begin
          answer.allow = 1'b0;
          axi.mismatched.delete(req.addr[PA_W-1:3]);
          reread_denials++;
        end
        if (req.write) write_checks++;
        if (!answer.allow) denials++;
        if (req.write && answer.allow) begin
          if (axi.write_checks.exists(req.addr[PA_W-1:3])) axi.write_checks[req.addr[PA_W-1:3]]++;
          else axi.write_checks[req.addr[PA_W-1:3]] = 1;
        end
      end
    endfunction

    function void drive();
      vif.pmp_ptw_rsp[core] = answer;
    endfunction
  endclass

  // Fence port of one core
  class zt_fence_driver;
    zt_vif_t vif;
    zt_scoreboard sb;
    int unsigned core;

    zt_fence_t queue[$];
    bit busy;
    bit driving;
    zt_fence_t active;
    longint unsigned active_seq;
    longint unsigned started;
    longint unsigned last_latency;
    longint unsigned max_latency;
    longint unsigned done_count;

    function new(zt_vif_t vif, zt_scoreboard sb, int unsigned core);
      this.vif = vif;
      this.sb = sb;
      this.core = core;
    endfunction

    function void sample(bit settling);
      // done first: ready may rise in the cycle of the done pulse
      if (vif.fence_core_done[core]) begin
        if (!busy) begin
          if (!settling) zt_error($sformatf("core %0d fence done with no fence in flight", core));
        end else begin
          busy = 1'b0;
          done_count++;
          last_latency = zt_cycle - started;
          if (last_latency > max_latency) max_latency = last_latency;
          if (zt_trace) zt_info($sformatf("core %0d fence done seq %0d %s", core, active_seq,
                                          fence_text(active)));
          sb.fence_done(active, active_seq, active.broadcast, core);
          sb.fence_ended(active, core);
        end
      end
      if (driving && vif.core_fence_req[core].valid && vif.fence_core_ready[core]) begin
        active = queue.pop_front();
        active_seq = sb.next_seq();
        if (zt_trace) zt_info($sformatf("core %0d fence taken seq %0d %s", core, active_seq,
                                        fence_text(active)));
        sb.fence_started(active, core);
        busy = 1'b1;
        driving = 1'b0;
        started = zt_cycle;
      end else if (busy && vif.fence_core_ready[core] && !settling) begin
        zt_error($sformatf("core %0d fence port ready %0d cycles after it took %s, still in flight",
                           core, zt_cycle - started, fence_text(active)));
      end
    endfunction

    function void drive();
      zt_fence_req_t req;
      req = '0;
      driving = !busy && queue.size() != 0;
      if (driving) begin
        req.valid = 1'b1;
        req.fence = queue[0];
      end
      vif.core_fence_req[core] = req;
    endfunction

    function void core_reset();
      if (busy) sb.fence_ended(active, core);
      busy = 1'b0;
    endfunction

    function bit idle();
      return !busy && queue.size() == 0;
    endfunction
  endclass

  // Four-phase power handshake of one core
  class zt_pwr_driver;
    zt_vif_t vif;
    zt_tb_cfg cfg;
    int unsigned core;

    zt_pwr_state_e queue[$];
    int unsigned phase;
    zt_pwr_state_e state;
    longint unsigned since;
    longint unsigned denied;
    longint unsigned accepted;

    // RUN requests raised while the core woke from a reset
    longint unsigned runs_waking;

    function new(zt_vif_t vif, zt_tb_cfg cfg, int unsigned core);
      this.vif = vif;
      this.cfg = cfg;
      this.core = core;
    endfunction

    virtual function void sample();
      zt_pwr_rsp_t rsp;
      rsp = vif.pwr_pctl_rsp[core];
      if (!vif.rst_n) begin
        phase = 0;
        return;
      end
      if (rsp.accept && rsp.deny) zt_error($sformatf("core %0d power accept and deny together", core));
      unique case (phase)
        1: begin
          if (rsp.accept || rsp.deny) begin
            if (rsp.accept) accepted++;
            else denied++;
            if (rsp.accept && cfg.pwr_expect_deny)
              zt_error($sformatf("core %0d power request %s accepted, every request is denied in this build",
                                 core, state.name()));
            phase = 2;
          end else if (zt_cycle - since > cfg.watchdog) begin
            zt_error($sformatf("core %0d power request %s got no answer", core, state.name()));
            phase = 2;
          end
        end
        2: if (!rsp.accept && !rsp.deny) phase = 0;
        default: if (rsp.accept || rsp.deny)
            zt_error($sformatf("core %0d power answer with no request", core));
      endcase
    endfunction

    virtual function void drive();
      zt_pwr_req_t req;
      if (phase == 0 && queue.size() != 0) begin
        state = queue.pop_front();
        phase = 1;
        since = zt_cycle;
      end
      req.req = (phase == 1);
      req.state = state;
      vif.pctl_pwr_req[core] = req;
    endfunction

    virtual function bit idle();
      return phase == 0 && queue.size() == 0;
    endfunction
  endclass

  // Register model hook: sees every cycle and every completed transfer, and compares the reads
  // it was asked to check
  virtual class zt_apb_observer;
    pure virtual function void cycle();
    pure virtual function void transfer(bit write, logic [APB_ADDR_W-1:0] addr,
                                        logic [APB_DATA_W-1:0] wdata,
                                        logic [APB_DATA_W/8-1:0] strb,
                                        logic [APB_DATA_W-1:0] rdata, bit error,
                                        longint unsigned setup, longint unsigned done, bit checked);
  endclass

  // APB4 master
  class zt_apb_driver;
    zt_vif_t vif;
    zt_tb_cfg cfg;

    typedef struct {
      bit write;
      logic [APB_ADDR_W-1:0] addr;
      logic [APB_DATA_W-1:0] data;
      logic [APB_DATA_W/8-1:0] strb;
      bit checked;
    } zt_apb_op_t;

    zt_apb_observer observer;

    zt_apb_op_t queue[$];
    zt_apb_op_t op;
    int unsigned phase;
    longint unsigned since;
    logic [APB_ADDR_W-1:0] last_addr;
    logic [APB_DATA_W-1:0] last_data;
    bit last_error;
    longint unsigned last_start;
    longint unsigned last_done;
    longint unsigned wait_states;
    longint unsigned transfers;

    // Idle gaps and PPROT come from a generator of the driver's own, so that the other agents'
    // random streams stay as they were
    int unsigned gap_max = 3;
    int unsigned gap;
    logic [2:0] prot;
    logic [31:0] state = 32'h2545_F491;

    // A transfer in flight when rst_n asserts is abandoned, or held through the reset
    bit hold_through_reset;
    bit rst_n_before;
    longint unsigned reset_end;

    function new(zt_vif_t vif, zt_tb_cfg cfg);
      int unsigned seed;
      this.vif = vif;
      this.cfg = cfg;
      if ($value$plusargs("seed=%d", seed)) state ^= seed * 32'h9E37_79B9;
    endfunction

    function logic [31:0] next_random();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function void sample();
      if (observer != null) observer.cycle();
      if (!vif.rst_n && phase == 2 && vif.hub_apb_rsp.pready)
        zt_error($sformatf("APB transfer to %h saw PREADY during the hub reset", op.addr));
      if (!vif.rst_n && !hold_through_reset) begin
        phase = 0;
        return;
      end
      if (phase == 2 && vif.hub_apb_rsp.pready) begin
        last_addr = op.addr;
        last_data = vif.hub_apb_rsp.prdata;
        last_error = vif.hub_apb_rsp.pslverr;
        last_start = since;
        last_done = zt_cycle;
        wait_states = zt_cycle - since - 2;
        transfers++;
        phase = 0;
        if (observer != null)
          observer.transfer(op.write, op.addr, op.data, op.strb, last_data, last_error, since + 1,
                            zt_cycle, op.checked);
      end else if (phase == 2 && zt_cycle - since > 256) begin
        zt_error($sformatf("APB transfer to %h got no PREADY in 256 cycles", op.addr));
        phase = 0;
      end else if (phase == 1) begin
        phase = 2;
      end
    endfunction

    function void drive();
      zt_apb_req_t req;
      if (vif.rst_n && !rst_n_before) reset_end = zt_cycle;
      rst_n_before = vif.rst_n;

      // start the next transfer after its idle gap
      if (phase == 0 && queue.size() != 0 && vif.rst_n) begin
        if (gap != 0) begin
          gap--;
        end else begin
          op = queue.pop_front();
          phase = 1;
          since = zt_cycle;
          prot = 3'(next_random());
          gap = next_random() % (gap_max + 1);
        end
      end

      // hold every signal through the wait states
      req = '0;
      if (phase != 0) begin
        req.psel = 1'b1;
        req.penable = (phase == 2);
        req.pwrite = op.write;
        req.paddr = op.addr;
        req.pwdata = op.data;
        req.pstrb = op.write ? op.strb : '0;
        req.pprot = prot;
      end
      vif.apb_hub_req = req;
    endfunction

    // A checked read is compared with the register model, when the test has installed one
    function void read(logic [APB_ADDR_W-1:0] addr, bit checked = 1'b0);
      zt_apb_op_t read_op;
      read_op.write = 1'b0;
      read_op.addr = addr;
      read_op.data = '0;
      read_op.strb = '0;
      read_op.checked = checked;
      queue.push_back(read_op);
    endfunction

    function void write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                        logic [APB_DATA_W/8-1:0] strb = '1, bit checked = 1'b0);
      zt_apb_op_t write_op;
      write_op.write = 1'b1;
      write_op.addr = addr;
      write_op.data = data;
      write_op.strb = strb;
      write_op.checked = checked;
      queue.push_back(write_op);
    endfunction

    function logic [APB_DATA_W/8-1:0] random_strobe();
      return (APB_DATA_W / 8)'(next_random());
    endfunction

    function bit idle();
      return phase == 0 && queue.size() == 0;
    endfunction
  endclass

  // Everything the testbench drives and checks
  class zt_env;
    zt_vif_t vif;
    zt_tb_cfg cfg;
    zt_world world;
    zt_scoreboard sb;
    zt_lsu_driver lsu[CORES_MAX];
    zt_axi_mem axi[CORES_MAX];
    zt_pmp_model pmp[CORES_MAX];
    zt_fence_driver fence[CORES_MAX];
    zt_pwr_driver pwr[CORES_MAX];
    zt_apb_driver apb;

    // context of each core
    zt_ctx_t ctx[CORES_MAX];

    // reset requests, in cycles still to hold
    int unsigned cluster_hold;
    int unsigned core_hold[CORES_MAX];
    bit core_ret_lost[CORES_MAX];
    int unsigned settle[CORES_MAX];
    bit core_in_reset[CORES_MAX];

    // lookups accepted at the last edge, answered at this one
    zt_lookup pending[CORES_MAX][LOOKUP_PORTS];

    // hooks a test may observe
    zt_lookup_rsp_t last_rsp[CORES_MAX][LOOKUP_PORTS];
    zt_lookup_rsp_t answered[CORES_MAX][LOOKUP_PORTS];
    longint unsigned answers[CORES_MAX][LOOKUP_PORTS];
    zt_miss_rsp_t last_miss_rsp[CORES_MAX][2];
    bit miss_rsp_now[CORES_MAX][2][DTLB_MQ_DEPTH];
    bit first_accept_after_reset[CORES_MAX];
    longint unsigned released_at[CORES_MAX];
    longint unsigned last_progress;

    function new(zt_vif_t vif, zt_tb_cfg cfg);
      this.vif = vif;
      this.cfg = cfg;
      world = new();
      sb = new(world, cfg.cores);
      for (int c = 0; c < cfg.cores; c++) begin
        lsu[c] = new(vif, world, c);
        axi[c] = new(vif, world, cfg, c);
        axi[c].sb = sb;
        pmp[c] = new(vif, world, c, axi[c]);
        fence[c] = new(vif, sb, c);
        pwr[c] = new(vif, cfg, c);
        ctx[c] = '0;
        settle[c] = RESET_SETTLE;
      end
      apb = new(vif, cfg);
      cluster_hold = 10;
      zt_coverage = new(cfg);
    endfunction

    static function void idle_inputs(zt_vif_t vif);
      vif.rst_n = 1'b0;
      vif.core_rst_n = '0;
      vif.core_ret_rst_n = '0;
      vif.lsu_dtlb_req = '0;
      vif.ifu_itlb_req = '0;
      vif.core_tlb_ctx = '0;
      vif.core_fence_req = '0;
      vif.mem_ptw_arready = '0;
      vif.mem_ptw_rvalid = '0;
      vif.mem_ptw_r = '0;
      vif.mem_ptw_awready = '0;
      vif.mem_ptw_wready = '0;
      vif.mem_ptw_bvalid = '0;
      vif.mem_ptw_b = '0;
      vif.pmp_ptw_rsp = '0;
      vif.pctl_pwr_req = '0;
      vif.apb_hub_req = '0;
    endfunction

    // Check one lookup port at this edge
    function void sample_port(int unsigned c, int unsigned p);
      zt_lookup_req_t req;
      zt_lookup_rsp_t rsp;
      bit ready;
      zt_lookup lookup;
      req = (p == ITLB_PORT) ? vif.ifu_itlb_req[c] : vif.lsu_dtlb_req[c][p];
      rsp = (p == ITLB_PORT) ? vif.itlb_ifu_rsp[c] : vif.dtlb_lsu_rsp[c][p];
      ready = (p == ITLB_PORT) ? vif.itlb_ifu_ready[c] : vif.dtlb_lsu_ready[c][p];
      last_rsp[c][p] = rsp;

      // answer of the lookup taken at the last edge
      if (rsp.valid) begin
        if (pending[c][p] == null) begin
          if (settle[c] == RESET_SETTLE)
            zt_error($sformatf("core %0d port %0d response with no lookup one cycle earlier", c, p));
        end else begin
          if (rsp.kind == RSP_MISS && miss_rsp_now[c][(p == ITLB_PORT) ? 1 : 0][rsp.tag])
            zt_error($sformatf("MISS with tag %0d in the cycle of that tag's miss response, %s",
                               rsp.tag, pending[c][p].text()));
          zt_coverage.lookup_rsp(world, pending[c][p], rsp);
          sb.lookup_rsp(pending[c][p], rsp);
          answered[c][p] = rsp;
          answers[c][p]++;
          if (rsp.kind == RSP_RETRY) lsu[c].retry_queue[p].push_back(pending[c][p].req);
          if (rsp.kind == RSP_NONSPEC) lsu[c].retry_nonspec(p, pending[c][p].req);
          if (rsp.kind != RSP_MISS && rsp.kind != RSP_RETRY) last_progress = zt_cycle;
        end
      end else if (pending[c][p] != null && settle[c] == RESET_SETTLE) begin
        zt_error($sformatf("no response one cycle after the lookup, %s", pending[c][p].text()));
      end
      pending[c][p] = null;

      // no port takes a transfer while its slice has been in reset for a while
      if (ready && core_in_reset[c] && settle[c] == RESET_SETTLE)
        zt_error($sformatf("core %0d port %0d ready while the slice is in reset", c, p));

      // lookup taken now
      if (req.valid && ready) begin
        lookup = new();
        lookup.core = c;
        lookup.port = p;
        lookup.req = req;
        lookup.ctx = vif.core_tlb_ctx[c];
        lookup.cycle = zt_cycle;
        pending[c][p] = lookup;
        sb.lookup_taken(lookup);
        lsu[c].taken[p] = 1'b1;
        if (first_accept_after_reset[c]) begin
          first_accept_after_reset[c] = 1'b0;
          zt_info($sformatf("core %0d first lookup after reset taken %0d cycles after release", c,
                            zt_cycle - released_at[c]));
        end
      end
    endfunction

    function void sample();
      bit in_reset;
      zt_cycle++;

      // trace the image's writes once the test has built its tables
      if (zt_cycle == 1) world.mem.trace = zt_trace;
      if (!vif.rst_n) begin
        sb.cluster_reset();
      end
      for (int c = 0; c < cfg.cores; c++) begin
        in_reset = !vif.rst_n || !vif.core_rst_n[c];
        if (in_reset && !core_in_reset[c]) begin
          sb.core_reset(c);
          lsu[c].core_reset();
          fence[c].core_reset();
          for (int p = 0; p < LOOKUP_PORTS; p++) pending[c][p] = null;
        end
        if (!in_reset && core_in_reset[c]) begin
          first_accept_after_reset[c] = 1'b1;
          released_at[c] = zt_cycle;
        end
        if (in_reset != core_in_reset[c]) settle[c] = 0;
        else if (settle[c] < RESET_SETTLE) settle[c]++;
        core_in_reset[c] = in_reset;
        if (in_reset) begin
          sb.core_reset(c);
          for (int p = 0; p < LOOKUP_PORTS; p++) pending[c][p] = null;
        end

        // miss responses before lookups, so that a same-cycle tag is caught
        miss_rsp_now[c] = '{default: '0};
        if (vif.dtlb_lsu_miss_rsp[c].valid) miss_rsp_seen(c, 0, vif.dtlb_lsu_miss_rsp[c]);
        if (vif.itlb_ifu_miss_rsp[c].valid) miss_rsp_seen(c, 1, vif.itlb_ifu_miss_rsp[c]);
        for (int p = 0; p < LOOKUP_PORTS; p++) sample_port(c, p);

        axi[c].sample();
        pmp[c].sample();
        fence[c].sample(settle[c] != RESET_SETTLE || core_in_reset[c]);
        pwr[c].sample();
        if (vif.fence_core_done[c]) last_progress = zt_cycle;
      end
      zt_coverage.sample(vif, world);
      apb.sample();
      sb.check_ages(cfg.watchdog);
      sb.check_bound();
      sb.purge();
      watchdog();
    endfunction

    function void miss_rsp_seen(int unsigned c, int unsigned l1, zt_miss_rsp_t rsp);
      last_progress = zt_cycle;
      last_miss_rsp[c][l1] = rsp;
      miss_rsp_now[c][l1][rsp.tag] = 1'b1;
      if (core_in_reset[c] || settle[c] != RESET_SETTLE) begin
        if (!sb.tag_open[c][l1][rsp.tag]) return;
      end
      if (rsp.nonspec && l1 == 0)
        foreach (sb.tag_waiters[c][l1][rsp.tag][i])
          lsu[c].retry_nonspec(sb.tag_waiters[c][l1][rsp.tag][i].port,
                               sb.tag_waiters[c][l1][rsp.tag][i].req);
      sb.miss_rsp(c, l1, rsp);
    endfunction

    // Fail when work is waiting and nothing has moved
    function void watchdog();
      if (busy() && zt_cycle - last_progress > cfg.watchdog)
        $fatal(1, "watchdog: no progress for %0d cycles with work outstanding (open tags %0d)",
               cfg.watchdog, sb.open_tags());
      if (!busy()) last_progress = zt_cycle;
      if (zt_cycle > cfg.max_cycles) $fatal(1, "watchdog: test ran past %0d cycles", cfg.max_cycles);
    endfunction

    function bit busy();
      if (sb.open_tags() != 0) return 1'b1;
      for (int c = 0; c < cfg.cores; c++)
        if (!fence[c].idle() || !pwr[c].idle() || !lsu[c].idle()) return 1'b1;
      return !apb.idle();
    endfunction

    function void drive();
      // resets
      if (cluster_hold != 0) cluster_hold--;
      vif.rst_n = (cluster_hold == 0);
      for (int c = 0; c < cfg.cores; c++) begin
        if (core_hold[c] != 0) core_hold[c]--;
        vif.core_rst_n[c] = (core_hold[c] == 0);
        vif.core_ret_rst_n[c] = (core_hold[c] == 0) || !core_ret_lost[c];
        if (cluster_hold != 0) vif.core_ret_rst_n[c] = 1'b0;
        vif.core_tlb_ctx[c] = ctx[c];
        lsu[c].drive();
        axi[c].drive();
        pmp[c].drive();
        fence[c].drive();
        pwr[c].drive();
      end
      apb.drive();
    endfunction

    function bit idle();
      if (sb.open_tags() != 0) return 1'b0;
      for (int c = 0; c < cfg.cores; c++) begin
        if (!lsu[c].idle() || !fence[c].idle() || !pwr[c].idle()) return 1'b0;
        for (int p = 0; p < LOOKUP_PORTS; p++) if (pending[c][p] != null) return 1'b0;
      end
      return apb.idle();
    endfunction

    function bit ports_ready(int unsigned c);
      for (int p = 0; p < DTLB_PORTS; p++) if (!vif.dtlb_lsu_ready[c][p]) return 1'b0;
      return vif.itlb_ifu_ready[c] && vif.fence_core_ready[c];
    endfunction
  endclass

  // Base of every test, registered by name with zt_test_registry::add
  virtual class zt_test_base;
    zt_env env;
    zt_tb_cfg cfg;
    zt_world world;

    bit reset_from_start;
    longint unsigned apb_waits;

    // the last lookup_wait met a retry-once-non-speculative answer
    bit nonspec_seen;

    pure virtual function string name();

    function void attach(zt_env env);
      this.env = env;
      this.cfg = env.cfg;
      this.world = env.world;
    endfunction

    // Build page tables and set knobs before reset ends
    virtual function void build();
      world.build(4, 30);
      for (int c = 0; c < cfg.cores; c++) set_space(c, $urandom_range(world.spaces.size() - 1));
    endfunction

    // Leave reset and wait until every port is open
    virtual task start_up();
      wait_cycles(12);
      wait_ready();
      zt_info("every port is ready");
    endtask

    pure virtual task run();

    // Stop traffic, let every miss and fence finish, and report
    virtual task finish();
      traffic(1'b0);
      wait_idle();
      zt_info(env.sb.summary());
      for (int c = 0; c < cfg.cores; c++) begin
        zt_info($sformatf("core %0d: axi reads=%0d errors=%0d pmp denials=%0d fences=%0d max fence latency=%0d",
                          c, env.axi[c].reads, env.axi[c].errors_returned, env.pmp[c].denials,
                          env.fence[c].done_count, env.fence[c].max_latency));
        if (env.axi[c].atomics != 0 || env.lsu[c].spec_stores != 0)
          zt_info($sformatf("core %0d: atomics=%0d mismatches=%0d errors=%0d pmp write checks=%0d edits after reads=%0d speculative stores=%0d presented again=%0d",
                            c, env.axi[c].atomics, env.axi[c].atomic_mismatches,
                            env.axi[c].atomic_errors, env.pmp[c].write_checks, env.axi[c].races,
                            env.lsu[c].spec_stores, env.lsu[c].nonspec_retries));
      end
      wait_atomics();
      env.sb.check_updates();
    endtask

    // Let every atomic's R and B return
    task wait_atomics();
      longint unsigned limit;
      limit = zt_cycle + cfg.watchdog;
      for (int c = 0; c < cfg.cores; c++)
        while (!env.axi[c].atomics_idle()) begin
          if (zt_cycle > limit) $fatal(1, "watchdog: core %0d atomics still out", c);
          wait_cycles(1);
        end
    endtask

    // Steps run after the sampling edge, between the model's sample and drive
    task wait_cycles(int unsigned count);
      repeat (count) @(posedge env.vif.clk);
      #1;
    endtask

    task wait_ready();
      longint unsigned limit;
      limit = zt_cycle + cfg.watchdog;
      for (int c = 0; c < cfg.cores; c++) begin
        while (!env.ports_ready(c)) begin
          if (zt_cycle > limit) $fatal(1, "watchdog: core %0d ports never became ready", c);
          wait_cycles(1);
        end
      end
    endtask

    task wait_idle();
      longint unsigned limit;
      limit = zt_cycle + cfg.watchdog;
      wait_cycles(2);
      while (!env.idle()) begin
        if (zt_cycle > limit)
          $fatal(1, "watchdog: testbench not idle after %0d cycles (open tags %0d)", cfg.watchdog,
                 env.sb.open_tags());
        wait_cycles(1);
      end
      wait_cycles(2);
    endtask

    // Traffic and context
    function void traffic(bit on, int unsigned rate_pct = 70);
      for (int c = 0; c < cfg.cores; c++) begin
        env.lsu[c].enable = on;
        env.lsu[c].rate_pct = rate_pct;
      end
    endfunction

    function void set_space(int unsigned core, int unsigned index);
      env.lsu[core].space = world.spaces[index];
      env.lsu[core].recent.delete();
      env.ctx[core] = adjust_ctx(world.make_ctx(world.spaces[index]));
    endfunction

    // Hook for tests that run a guest beside the host spaces
    virtual function zt_ctx_t adjust_ctx(zt_ctx_t ctx);
      return ctx;
    endfunction

    function void set_ctx(int unsigned core, zt_ctx_t ctx);
      env.ctx[core] = ctx;
    endfunction

    // Hardware A/D update of one core: menvcfg.ADUE and henvcfg.ADUE, taken by the next lookup
    function void set_adue(int unsigned core, bit menv_adue, bit henv_adue);
      env.ctx[core].menv_adue = menv_adue;
      env.ctx[core].henv_adue = henv_adue;
    endfunction

    // Queue one lookup on a port; port 3 is the ITLB. A store with nonspec 0 is speculative.
    function void lookup(int unsigned core, int unsigned port, logic [63:0] va, zt_access_e access,
                         zt_priv_e priv = PRIV_S, logic virt = 1'b0, logic nonspec = 1'b1);
      zt_lookup_req_t req;
      req.valid = 1'b1;
      req.va = va;
      req.access = access;
      req.priv = priv;
      req.virt = virt;
      req.nonspec = nonspec;
      env.lsu[core].directed[port].push_back(req);
    endfunction

    // Run one lookup to its end: the answer, and for a miss the miss response. A speculative
    // store sent back non-speculative is presented again by the LSU driver, and the answers
    // returned are those of that second lookup; nonspec_seen says that this happened.
    task lookup_wait(int unsigned core, int unsigned port, logic [63:0] va, zt_access_e access,
                     zt_priv_e priv, output zt_lookup_rsp_t rsp, output zt_miss_rsp_t miss,
                     input logic virt = 1'b0, input logic nonspec = 1'b1);
      longint unsigned count;
      int unsigned l1;
      l1 = (port == ITLB_PORT) ? 1 : 0;
      nonspec_seen = 1'b0;
      count = env.answers[core][port];
      lookup(core, port, va, access, priv, virt, nonspec);
      forever begin
        miss = '0;
        while (env.answers[core][port] == count) wait_cycles(1);
        count = env.answers[core][port];
        rsp = env.answered[core][port];
        if (rsp.kind == RSP_RETRY) begin
          lookup(core, port, va, access, priv, virt, nonspec);
          continue;
        end
        if (rsp.kind == RSP_MISS) begin
          while (env.sb.tag_open[core][l1][rsp.tag]) wait_cycles(1);
          miss = env.last_miss_rsp[core][l1];
        end
        if (rsp.kind != RSP_NONSPEC && !(rsp.kind == RSP_MISS && miss.nonspec)) break;
        nonspec_seen = 1'b1;
      end
    endtask

    // Physical page an answer names, or all ones for a fault
    function logic [PPN_W-1:0] answer_page(zt_lookup_rsp_t rsp, zt_miss_rsp_t miss);
      if (rsp.kind == RSP_HIT) return rsp.pa[PA_W-1:12];
      if (rsp.kind == RSP_MISS && miss.fault.exc == EXC_NONE) return miss.ppn;
      return '1;
    endfunction

    // Fences
    function zt_fence_t make_fence(zt_fence_kind_e kind, bit broadcast, bit has_addr = 0,
                                   logic [63:0] addr = 0, bit has_asid = 0, zt_asid_t asid = 0,
                                   bit has_vmid = 0, zt_vmid_t vmid = 0);
      zt_fence_t fence;
      fence = '0;
      fence.kind = kind;
      fence.broadcast = broadcast;
      fence.has_addr = has_addr;
      fence.addr = addr;
      fence.has_asid = has_asid;
      fence.asid = asid;
      fence.has_vmid = has_vmid || (kind == FENCE_HFENCE_VVMA);
      fence.vmid = vmid;
      return fence;
    endfunction

    function void send_fence(int unsigned core, zt_fence_t fence);
      env.fence[core].queue.push_back(fence);
    endfunction

    task fence_wait(int unsigned core, zt_fence_t fence);
      longint unsigned count;
      count = env.fence[core].done_count;
      send_fence(core, fence);
      while (env.fence[core].done_count == count) wait_cycles(1);
    endtask

    // Record what the cores may hold, then edit the page table. With resplit, a 64 KiB page
    // is remapped as 4 KiB pages, or back.
    function void edit_page(zt_space space, zt_page page, bit resplit = 1'b0);
      if (!$test$plusargs("unrecorded_edits")) env.sb.snapshot(space, page);
      if (resplit && page.size == SIZE_64K && page.napot == NAPOT_VALID) page.split = !page.split;
      world.randomize_leaf(page, 1'b0);
      world.write_leaf(space, page);
    endfunction

    function void edit_global(zt_page page);
      foreach (world.spaces[i]) if (world.spaces[i].pages.size() != 0)
        env.sb.snapshot(world.spaces[i], page);
      world.randomize_leaf(page, 1'b1);
      foreach (world.spaces[i]) if (world.spaces[i].pages.size() != 0)
        world.write_leaf(world.spaces[i], page);
    endfunction

    // Register access through the APB4 port
    task apb_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                  output bit error);
      longint unsigned count;
      wait_apb_idle();
      count = env.apb.transfers;
      env.apb.read(addr);
      while (env.apb.transfers == count) wait_cycles(1);
      check_apb_answer(addr);
      data = env.apb.last_data;
      error = env.apb.last_error;
    endtask

    task apb_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, output bit error,
                   input logic [APB_DATA_W/8-1:0] strb = '1);
      longint unsigned count;
      wait_apb_idle();
      count = env.apb.transfers;
      env.apb.write(addr, data, strb);
      while (env.apb.transfers == count) wait_cycles(1);
      check_apb_answer(addr);
      error = env.apb.last_error;
    endtask

    // Let queued transfers finish first, because the answer taken is that of the next transfer
    // to complete, and the random tests queue reads of their own
    task wait_apb_idle();
      if (!env.apb.idle()) apb_waits++;
      while (!env.apb.idle()) wait_cycles(1);
    endtask

    function void check_apb_answer(logic [APB_ADDR_W-1:0] addr);
      if (env.apb.last_addr != addr)
        zt_error($sformatf("APB answer for %h taken from the transfer to %h", addr,
                           env.apb.last_addr));
    endfunction

    // Resets, held for a number of cycles
    task reset_cluster(int unsigned cycles);
      zt_info($sformatf("cluster reset for %0d cycles", cycles));
      env.cluster_hold = cycles;
      wait_cycles(cycles + 2);
    endtask

    task reset_core(int unsigned core, int unsigned cycles, bit ret_lost);
      zt_info($sformatf("core %0d reset%s for %0d cycles", core, ret_lost ? " with retention" : "",
                        cycles));
      env.core_ret_lost[core] = ret_lost;
      env.core_hold[core] = cycles;
      wait_cycles(cycles + 2);
    endtask
  endclass

  // Tests by name
  class zt_test_registry;
    static zt_test_base tests[string];

    static function bit add(zt_test_base test);
      tests[test.name()] = test;
      return 1'b1;
    endfunction

    static function zt_test_base create(string name);
      if (!tests.exists(name)) return null;
      return tests[name];
    endfunction

    static function string names();
      string text;
      text = "";
      foreach (tests[name]) text = {text, " ", name};
      return text;
    endfunction
  endclass

endpackage
