// Walker and walk-cache tests

package zt_dir_wcache;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;

  // Walker target of the requirements, demand walks per 100 cycles per slice
  localparam int unsigned WALK_TARGET = 8;

  // Reads of the worst nested walk, Sv48 over Sv48x4 with nothing cached
  localparam int unsigned WORST_READS = 24;

  // Demand walk throughput with warm walk caches, counted as zt_target_test describes
  class zt_walk_throughput extends zt_target_test;
    virtual function string name();
      return "walk_throughput";
    endfunction

    static function zt_test_base make();
      zt_walk_throughput test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_window_t result;
      longint unsigned worst;
      zt_info($sformatf("warm-up for %0d cycles", warm_cycles));
      saturate(warm_cycles);
      measure(window, result);
      drop_lookups();
      wait_idle();
      worst = report(result, "walk_throughput");
      $display("FIGURE walk_throughput slowest slice %s walks per 100 cycles target %0d",
               hundredths(worst), WALK_TARGET);
      require(worst >= WALK_TARGET * 100,
              $sformatf("slowest slice completed %s demand walks per 100 cycles, target %0d",
                        hundredths(worst), WALK_TARGET));
    endtask
  endclass

  // Cold Sv48 over Sv48x4: the worst walk makes exactly 24 reads on the AXI port. Every
  // first-stage table and the final page sit in their own 512 GiB region of guest-physical
  // space, so that no G-stage walk of the five shares a table with another, and no walk cache
  // can save a read inside the walk.
  class zt_dir_cold_sv48x4 extends zt_walk_test;
    virtual function string name();
      return "dir_cold_sv48x4";
    endfunction

    static function zt_test_base make();
      zt_dir_cold_sv48x4 test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_hgatp_t hgatp;
      zt_ctx_t ctx;
      zt_ref_result_t result;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      logic [PPN_W-1:0] host[4];
      longint unsigned reads_before;
      longint unsigned reads;
      logic [63:0] va;

      hgatp = world.mem.new_groot(MODE_SV48, 14'h0048);
      for (int k = 0; k < 6; k++) begin
        map_worst_walk(k, hgatp, FLAGS_RW, FLAGS_G_RW, va, host);
        ctx = worst_ctx(k, hgatp);
        use_ctx(0, ctx);
        wait_cycles(2);

        // empty every walk cache of the guest: the G stage by HFENCE.GVMA, the first stage by
        // HFENCE.VVMA, except before the first walk after reset
        if (k != 0) begin
          fence_wait(0, make_fence(FENCE_HFENCE_GVMA, 1'b0));
          fence_wait(0, make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b0, 0, 1'b0, 0, 1'b1, 14'h0048));
          settle();
        end
        result = expect_now(0, va, ACC_LOAD, PRIV_S, 1'b1);
        reads_before = ar_reads(0);
        lookup_wait_virt(0, 0, va + 64'h10, ACC_LOAD, PRIV_S, 1'b1, rsp, miss);
        settle();
        reads = ar_reads(0) - reads_before;
        zt_info($sformatf("cold walk of %h: %0d reads on the AXI port, model %0d, answer %s", va,
                          reads, result.reads, fault_text(answer_fault(rsp, miss))));
        require(result.fault.exc == EXC_NONE && result.reads == WORST_READS,
                $sformatf("model gives %0d reads and %s for the worst walk, expected %0d reads",
                          result.reads, fault_text(result.fault), WORST_READS));
        require(reads == WORST_READS,
                $sformatf("cold Sv48 over Sv48x4 walk of %h made %0d reads, expected exactly %0d",
                          va, reads, WORST_READS));
      end
    endtask
  endclass

  // Every fault class with the upper levels of the walk already cached: a sibling page under
  // the same tables is walked first, then the faulting page, then the faulting page again,
  // because faults are never cached. +single runs the first-stage classes with V=0 and Sv48.
  class zt_dir_wcache_faults extends zt_walk_test;
    typedef enum int unsigned {
      VS_INVALID,
      VS_RESERVED_ENC,
      VS_RESERVED_BITS,
      VS_POINTER_RESERVED,
      VS_PBMT,
      VS_MISALIGNED,
      VS_NONLEAF_LAST,
      VS_A_CLEAR,
      VS_D_CLEAR,
      VS_PERMISSION,
      LEAF_PMP,
      LEAF_BUS_ERROR,
      G_INVALID,
      G_A_CLEAR,
      G_D_CLEAR,
      G_PERMISSION,
      G_RESERVED_BITS,
      G_PBMT,
      G_MISALIGNED,
      G_IMPLICIT,
      G_GPA_RANGE,
      G_LEAF_PMP,
      G_TABLE_BUS_ERROR,
      CASES
    } zt_case_e;

    localparam logic [63:0] BASE = 64'h4000_0000;
    localparam logic [63:0] GPA_BASE = 64'h2000_0000;
    localparam logic [63:0] GPA_SUPER = 64'h3000_0000;
    localparam logic [PPN_W-1:0] HOST_BASE = 44'h50_0000;

    bit nested;
    zt_guest guest;
    zt_space host;
    logic [PPN_W-1:0] root;
    logic [3:0] mode;

    virtual function string name();
      return "dir_wcache_faults";
    endfunction

    static function zt_test_base make();
      zt_dir_wcache_faults test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function bit applies(zt_case_e kind);
      return nested || kind < G_INVALID;
    endfunction

    // Two 2 MiB regions per case: the sibling and leaf faults in the first, level-1 faults in
    // the second
    function logic [63:0] region(zt_case_e kind, int unsigned half);
      return BASE + 64'(kind) * 64'h40_0000 + 64'(half) * 64'h20_0000;
    endfunction

    function logic [63:0] fault_va(zt_case_e kind);
      unique case (kind)
        VS_POINTER_RESERVED, VS_MISALIGNED, G_IMPLICIT, G_TABLE_BUS_ERROR:
          return region(kind, 1) + 64'h1000;
        default: return region(kind, 0) + 64'h1000;
      endcase
    endfunction

    function logic [63:0] gpa_of(logic [63:0] va);
      return GPA_BASE + (va - BASE);
    endfunction

    function logic [PPN_W-1:0] host_of(logic [63:0] va);
      return HOST_BASE + PPN_W'((va - BASE) >> 12);
    endfunction

    // Map one page through both stages with full access
    function void map_good(logic [63:0] va, logic [7:0] vs_flags = FLAGS_RW);
      if (nested) begin
        world.mem.map(root, mode, va, gpa_of(va) >> 12, SIZE_4K, vs_flags, 2'd0);
        world.mem.gmap(guest.hgatp.ppn, mode, gpa_of(va), host_of(va), SIZE_4K, FLAGS_G_RWX, 2'd0);
      end else begin
        world.mem.map(root, mode, va, host_of(va), SIZE_4K, vs_flags, 2'd0);
      end
    endfunction

    function logic [PPN_W-1:0] leaf_ppn(logic [63:0] va);
      return nested ? PPN_W'(gpa_of(va) >> 12) : host_of(va);
    endfunction

    // First-stage tables and leaves of one case; G-stage parts come after the pool is mapped
    function void place_first_stage(zt_case_e kind);
      logic [63:0] va;
      logic [PA_W-1:0] addr;
      va = fault_va(kind);
      map_good(region(kind, 0));
      if (va[21]) map_good(region(kind, 1));
      unique case (kind)
        VS_INVALID: world.mem.map(root, mode, va, leaf_ppn(va), SIZE_4K, 8'hC0, 2'd0);
        VS_RESERVED_ENC: world.mem.map(root, mode, va, leaf_ppn(va), SIZE_4K, 8'hC5, 2'd0);
        VS_RESERVED_BITS: begin
          addr = world.mem.pte_addr(root, mode, va, 0);
          world.mem.write64(addr, leaf_pte(leaf_ppn(va), FLAGS_RW) | (64'd1 << 60));
        end
        VS_POINTER_RESERVED: begin
          addr = world.mem.pte_addr(root, mode, va, 1);
          world.mem.write64(addr, world.mem.read64(addr) | (64'd1 << BIT_A));
        end
        VS_PBMT: world.mem.map(root, mode, va, leaf_ppn(va), SIZE_4K, FLAGS_RW, 2'd3);
        VS_MISALIGNED:
          world.mem.map(root, mode, region(kind, 1), leaf_ppn(region(kind, 1)) | 1, SIZE_2M,
                        FLAGS_RW, 2'd0);
        VS_NONLEAF_LAST: world.mem.map(root, mode, va, leaf_ppn(va), SIZE_4K, 8'h01, 2'd0);
        VS_A_CLEAR: map_good(va, 8'h87);
        VS_D_CLEAR: map_good(va, 8'h47);
        VS_PERMISSION: map_good(va, 8'hD7);
        G_GPA_RANGE:
          world.mem.map(root, mode, va, PPN_W'(64'h40_0000_0000 + (gpa_of(va) >> 12)), SIZE_4K,
                        FLAGS_RW, 2'd0);
        G_MISALIGNED:
          world.mem.map(root, mode, va, PPN_W'((GPA_SUPER + 64'(kind) * 64'h20_0000) >> 12),
                        SIZE_4K, FLAGS_RW, 2'd0);
        default: map_good(va);
      endcase
    endfunction

    // G-stage leaves, PMP windows and bus errors of one case
    function void place_second_stage(zt_case_e kind);
      logic [63:0] va;
      logic [63:0] gpa;
      logic [PA_W-1:0] addr;
      va = fault_va(kind);
      gpa = gpa_of(va);
      unique case (kind)
        LEAF_PMP: begin
          addr = world.mem.pte_addr(root, mode, va, 0);
          world.mem.add_pmp_deny(addr, addr + 7);
        end
        LEAF_BUS_ERROR: begin
          addr = world.mem.pte_addr(root, mode, va, 0);
          world.mem.add_bus_error(addr, addr + 7, AXI_RESP_SLVERR);
        end
        G_INVALID: world.mem.gmap(guest.hgatp.ppn, mode, gpa, host_of(va), SIZE_4K, 8'hDE, 2'd0);
        G_A_CLEAR: world.mem.gmap(guest.hgatp.ppn, mode, gpa, host_of(va), SIZE_4K, 8'h9F, 2'd0);
        G_D_CLEAR: world.mem.gmap(guest.hgatp.ppn, mode, gpa, host_of(va), SIZE_4K, 8'h5F, 2'd0);
        G_PERMISSION:
          world.mem.gmap(guest.hgatp.ppn, mode, gpa, host_of(va), SIZE_4K, 8'hCF, 2'd0);
        G_RESERVED_BITS: begin
          addr = world.mem.pte_addr(guest.hgatp.ppn, mode, gpa, 0);
          world.mem.write64(addr, world.mem.read64(addr) | (64'd1 << 57));
        end
        G_PBMT: world.mem.gmap(guest.hgatp.ppn, mode, gpa, host_of(va), SIZE_4K, FLAGS_G_RWX, 2'd3);
        G_MISALIGNED:
          world.mem.gmap(guest.hgatp.ppn, mode, GPA_SUPER + 64'(kind) * 64'h20_0000,
                         host_of(va) | 1, SIZE_2M, FLAGS_G_RWX, 2'd0);
        G_IMPLICIT, G_TABLE_BUS_ERROR: begin
          // the level-0 table of the second region, reached through the G stage
          logic [63:0] table_gpa;
          table_gpa = {8'd0, world.mem.pte_addr(root, mode, va, 0)} & ~64'hFFF;
          if (kind == G_IMPLICIT) begin
            world.mem.gmap(guest.hgatp.ppn, mode, table_gpa, table_gpa[55:12], SIZE_4K, 8'hD6, 2'd0);
          end else begin
            addr = world.mem.pte_addr(guest.hgatp.ppn, mode, table_gpa, 0);
            world.mem.add_bus_error(addr, addr + 7, AXI_RESP_DECERR);
          end
        end
        G_LEAF_PMP: begin
          addr = world.mem.pte_addr(guest.hgatp.ppn, mode, gpa, 0);
          world.mem.add_pmp_deny(addr, addr + 7);
        end
        default: ;
      endcase
    endfunction

    virtual task run();
      zt_ctx_t ctx;
      zt_ref_result_t result;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_fault_t seen;
      zt_access_e access;
      longint unsigned reads_before;
      longint unsigned reads;
      longint unsigned denials_before;
      logic [63:0] va;
      zt_case_e kind;

      zt_max_errors = 4 * CASES;
      nested = !$test$plusargs("single");
      mode = $test$plusargs("sv48") || !nested ? MODE_SV48 : MODE_SV39;
      if (nested) begin
        guest = new_guest(mode, mode, 16'h0071, 14'h0071);
        root = guest.vsatp.ppn;
        ctx = guest_ctx(guest);
      end else begin
        host = new_space(mode, 16'h0071);
        root = host.satp.ppn;
        ctx = plain_ctx(host);
      end
      for (int k = 0; k < CASES; k++) if (applies(zt_case_e'(k))) place_first_stage(zt_case_e'(k));
      if (nested) world.mem.gmap_pool(guest.hgatp.ppn, mode);
      for (int k = 0; k < CASES; k++) if (applies(zt_case_e'(k))) place_second_stage(zt_case_e'(k));
      use_ctx(0, ctx);
      wait_cycles(2);
      zt_info($sformatf("%s %s: each fault class after a walk of a sibling page",
                        nested ? "guest" : "host", mode_text(mode, 1'b0)));

      for (int k = 0; k < CASES; k++) begin
        kind = zt_case_e'(k);
        if (!applies(kind)) continue;
        va = fault_va(kind);
        access = (kind == VS_D_CLEAR || kind == G_D_CLEAR) ? ACC_STORE : ACC_LOAD;

        // warm the upper levels with the sibling page
        lookup_wait_virt(0, 0, region(kind, 0) + 64'h20, ACC_LOAD, PRIV_S, nested, rsp, miss);
        require(answer_fault(rsp, miss).exc == EXC_NONE,
                $sformatf("%s: sibling page %h faulted: %s", kind.name(), region(kind, 0),
                          fault_text(answer_fault(rsp, miss))));
        settle();

        // the faulting page, twice
        result = expect_now(0, va + 64'h40, access, PRIV_S, nested);
        for (int pass = 0; pass < 2; pass++) begin
          reads_before = ar_reads(0);
          denials_before = env.pmp[0].denials;
          lookup_wait_virt(0, (access == ACC_STORE) ? 2 : pass, va + 64'h40, access, PRIV_S,
                           nested, rsp, miss);
          settle();
          reads = ar_reads(0) - reads_before;
          seen = answer_fault(rsp, miss);
          zt_info($sformatf("%s pass %0d at %h: %s, %0d reads, %0d without walk caches",
                            kind.name(), pass, va, fault_text(seen), reads, result.reads));
          require(result.fault.exc != EXC_NONE,
                  $sformatf("%s: the model gives no fault at %h", kind.name(), va));
          require(same_fault(seen, result.fault),
                  $sformatf("%s at %h: seen %s, model %s", kind.name(), va, fault_text(seen),
                            fault_text(result.fault)));
          require(reads != 0 || kind == VS_PERMISSION,
                  $sformatf("%s pass %0d at %h: answered with no walk, so a fault was cached",
                            kind.name(), pass, va));
          // A walk that faults after a walk-cache hit is walked again from the top with the
          // caches ignored, so it makes more reads than a walk with nothing cached, or for a
          // PMP denial, which keeps the read off the port, meets the denial twice. A fault found
          // by the access's own check of a walk that succeeds is walked again the same way,
          // because the L2 sends the walk again for it.
          if (pass == 0 && result.fault.reason == RSN_PMP)
            require(env.pmp[0].denials - denials_before >= 2,
                    $sformatf("%s at %h: %0d PMP denials, no cached attempt before the walk from the top",
                              kind.name(), va, env.pmp[0].denials - denials_before));
          else if (pass == 0)
            require(reads > longint'(result.reads),
                    $sformatf("%s at %h: %0d reads, a walk with nothing cached makes %0d, so no cached attempt came first",
                              kind.name(), va, reads, result.reads));
        end
      end
    endtask
  endclass

  // Page tables whose level-0 tables can be swapped under a live walker: every 2 MiB region
  // of the first stage, and every 2 MiB chunk of guest-physical space in the G stage, has two
  // level-0 tables that map its pages to different pages, and one of them is linked
  virtual class zt_swap_test extends zt_walk_test;
    localparam logic [63:0] VA_BASE = 64'h4000_0000;
    localparam logic [63:0] GPA_BASE = 64'h1000_0000;
    localparam logic [PPN_W-1:0] HOST_BASE = 44'h70_0000;
    localparam zt_asid_t ASID = 16'h0091;
    localparam zt_vmid_t VMID = 14'h0091;

    bit virt;
    logic [3:0] vs_mode;
    logic [3:0] g_mode;
    zt_guest guest;
    zt_space host;
    zt_ctx_t ctx;
    logic [PPN_W-1:0] root;
    zt_region regions[$];
    zt_region chunks[$];
    logic [63:0] vas[$];
    int unsigned pages;

    function bit vs_paged();
      return vs_mode != MODE_BARE;
    endfunction

    function bit g_paged();
      return virt && g_mode != MODE_BARE;
    endfunction

    function string setup_text();
      if (!virt) return $sformatf("host %s", mode_text(vs_mode, 1'b0));
      return $sformatf("guest %s over %s", mode_text(vs_mode, 1'b0), mode_text(g_mode, 1'b1));
    endfunction

    // Page a first-stage table maps: a guest-physical page in chunk 2r+X, or a host page
    function logic [PPN_W-1:0] vs_target(int unsigned region, int unsigned which, int unsigned page);
      logic [PPN_W-1:0] chunk_base;
      chunk_base = PPN_W'((2 * region + which) * PAGES_2M);
      return (virt ? PPN_W'(GPA_BASE >> 12) : HOST_BASE) + chunk_base + PPN_W'(page);
    endfunction

    // G-stage tables map twice as many pages as a first-stage table, for leaf moves
    function logic [PPN_W-1:0] g_target(int unsigned chunk, int unsigned which, int unsigned page);
      return HOST_BASE + PPN_W'(32'h10_0000 + chunk * 2 * PAGES_2M + which * PAGES_2M + page);
    endfunction

    // vs_bits or g_bits 0 means Bare; g_bits 0 makes a host space with V=0
    function void build_swap(int unsigned vs_bits, int unsigned g_bits, int unsigned count,
                             int unsigned per_table);
      zt_region region;
      int unsigned chunk_count;
      pages = per_table;
      virt = (g_bits != 0);
      vs_mode = mode_of(vs_bits);
      g_mode = mode_of(g_bits);
      if (virt) begin
        guest = new_guest(vs_mode, g_mode, ASID, VMID);
        ctx = guest_ctx(guest);
        root = guest.vsatp.ppn;
      end else begin
        host = new_space(vs_mode, ASID);
        ctx = plain_ctx(host);
        root = host.satp.ppn;
      end

      // first-stage regions
      if (vs_paged()) begin
        for (int unsigned r = 0; r < count; r++) begin
          region = new();
          region.base = VA_BASE + 64'(r) * 64'h20_0000;
          for (int x = 0; x < 2; x++) begin
            region.tables[x] = world.mem.alloc_page();
            for (int unsigned i = 0; i < pages; i++)
              table_leaf(region.tables[x], region.base + 64'(i) * 64'h1000,
                         leaf_pte(vs_target(r, x, i), FLAGS_RWX));
          end
          link_region(root, vs_mode, region, 0);
          for (int unsigned i = 0; i < pages; i++) region.vas.push_back(region.base + 64'(i) * 64'h1000);
          foreach (region.vas[i]) vas.push_back(region.vas[i]);
          regions.push_back(region);
        end
      end

      // G-stage chunks of the guest-physical pages
      if (g_paged()) begin
        chunk_count = vs_paged() ? 2 * count : count;
        for (int unsigned c = 0; c < chunk_count; c++) begin
          region = new();
          region.base = GPA_BASE + 64'(c) * 64'h20_0000;
          for (int x = 0; x < 2; x++) begin
            region.tables[x] = world.mem.alloc_page();
            for (int unsigned i = 0; i < 2 * pages; i++)
              table_leaf(region.tables[x], region.base + 64'(i) * 64'h1000,
                         leaf_pte(g_target(c, x, i), FLAGS_G_RWX));
          end
          link_region(guest.hgatp.ppn, g_mode, region, 0);
          if (!vs_paged()) begin
            for (int unsigned i = 0; i < pages; i++) region.vas.push_back(region.base + 64'(i) * 64'h1000);
            foreach (region.vas[i]) vas.push_back(region.vas[i]);
          end
          chunks.push_back(region);
        end
        if (vs_paged()) world.mem.gmap_pool(guest.hgatp.ppn, g_mode);
      end
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, ctx);
    endfunction

    // Addresses whose translation goes through one G-stage chunk
    function void chunk_vas(int unsigned chunk, ref logic [63:0] list[$]);
      list.delete();
      if (vs_paged()) foreach (regions[chunk / 2].vas[i]) list.push_back(regions[chunk / 2].vas[i]);
      else foreach (chunks[chunk].vas[i]) list.push_back(chunks[chunk].vas[i]);
    endfunction

    // Swap the level-0 table of a region or a chunk, recording the old translations
    function void swap_region(int unsigned index, longint unsigned seq = 0);
      foreach (regions[index].vas[i]) snapshot_va(ctx, virt, regions[index].vas[i], seq);
      link_region(root, vs_mode, regions[index], 1 - regions[index].linked);
    endfunction

    function void swap_chunk(int unsigned index, longint unsigned seq = 0);
      logic [63:0] list[$];
      chunk_vas(index, list);
      foreach (list[i]) snapshot_va(ctx, virt, list[i], seq);
      link_region(guest.hgatp.ppn, g_mode, chunks[index], 1 - chunks[index].linked);
    endfunction

    // Fences for a first-stage change and for a G-stage change, without an address
    function zt_fence_t vs_fence(bit broadcast);
      if (virt)
        return make_fence(FENCE_HFENCE_VVMA, broadcast, 1'b0, 0, chance(50), ASID, 1'b1, VMID);
      return make_fence(FENCE_SFENCE_VMA, broadcast, 1'b0, 0, chance(50), ASID);
    endfunction

    function zt_fence_t g_fence(bit broadcast);
      return make_fence(FENCE_HFENCE_GVMA, broadcast, 1'b0, 0, 1'b0, 0, chance(60), VMID);
    endfunction

    // A broadcast from one core, or the local fence on every core
    function void fence_everywhere(zt_fence_t fence);
      if (fence.broadcast) send_fence($urandom_range(cfg.cores - 1), fence);
      else for (int c = 0; c < cfg.cores; c++) send_fence(c, fence);
    endfunction

    function bit fences_idle();
      for (int c = 0; c < cfg.cores; c++) if (!env.fence[c].idle()) return 1'b0;
      return 1'b1;
    endfunction

    task fences_wait(zt_fence_t fence);
      fence_everywhere(fence);
      wait_cycles(1);
      while (!fences_idle()) wait_cycles(1);
    endtask

    // Look up every page on every port of every core
    task touch_all();
      foreach (vas[i])
        for (int c = 0; c < cfg.cores; c++) begin
          lookup(c, i % 2, vas[i] + 64'h18, ACC_LOAD, PRIV_S, virt);
          if (i % 4 == 0) lookup(c, 2, vas[i] + 64'h20, ACC_STORE, PRIV_S, virt);
          if (i % 4 == 1) lookup(c, ITLB_PORT, vas[i] + 64'h40, ACC_FETCH, PRIV_S, virt);
        end
      settle();
    endtask
  endclass

  // Random traffic over swapped non-leaf PTEs, each swap followed by a fence without an
  // address. After the fence is done the next walk must use the new table. +vs and +g give
  // the first-stage and G-stage modes (39, 48, or 0 for Bare; +g=0 runs V=0).
  class zt_wcache_random extends zt_swap_test;
    int unsigned cycles = 30000;
    int unsigned rate_pct = 30;
    int unsigned edit_rate = 8;
    int unsigned edit_gap = 1500;
    longint unsigned last_edit;
    longint unsigned vs_swaps;
    longint unsigned g_swaps;

    virtual function string name();
      return "wcache_random";
    endfunction

    static function zt_test_base make();
      zt_wcache_random test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      int unsigned vs_bits = 39;
      int unsigned g_bits = 39;
      void'($value$plusargs("vs=%d", vs_bits));
      void'($value$plusargs("g=%d", g_bits));
      void'($value$plusargs("cycles=%d", cycles));
      void'($value$plusargs("edit_gap=%d", edit_gap));
      build_swap(vs_bits, g_bits, 12, 6);
    endfunction

    function void traffic_step();
      logic [63:0] va;
      for (int c = 0; c < cfg.cores; c++)
        for (int p = 0; p < LOOKUP_PORTS; p++)
          if (env.lsu[c].directed[p].size() == 0 && chance(rate_pct)) begin
            va = vas[$urandom_range(vas.size() - 1)] + 64'($urandom_range(511) * 8);
            lookup(c, p, va, (p == ITLB_PORT) ? ACC_FETCH : (p == 2) ? ACC_STORE : ACC_LOAD,
                   PRIV_S, virt);
          end
    endfunction

    function void random_swap();
      bit gstage;
      gstage = g_paged() && (!vs_paged() || chance(50));
      if (gstage) begin
        swap_chunk($urandom_range(chunks.size() - 1));
        fence_everywhere(g_fence(chance(50)));
        g_swaps++;
      end else begin
        swap_region($urandom_range(regions.size() - 1));
        fence_everywhere(vs_fence(chance(50)));
        vs_swaps++;
      end
    endfunction

    virtual task run();
      zt_info($sformatf("%s, %0d pages, %0d cycles, at least %0d cycles between edits",
                        setup_text(), vas.size(), cycles, edit_gap));
      if ($test$plusargs("bound_misses")) bound_misses(busy_rounds());
      for (int unsigned cycle = 1; cycle <= cycles; cycle++) begin
        traffic_step();
        // leave walks time to finish, because every covering fence restarts them
        if (fences_idle() && zt_cycle > last_edit + edit_gap && per_mille_rate(edit_rate)) begin
          random_swap();
          last_edit = zt_cycle;
        end
        wait_cycles(1);
        if (cycle % 5000 == 0)
          zt_info($sformatf("%0d of %0d cycles, first-stage swaps %0d, G-stage swaps %0d, %s", cycle,
                            cycles, vs_swaps, g_swaps, env.sb.summary()));
      end
      drop_lookups();
      wait_idle();
      report_wait("wcache_random");
      require(vs_swaps + g_swaps != 0, "no table was swapped");
    endtask

    function bit per_mille_rate(int unsigned rate);
      return $urandom_range(999) < rate;
    endfunction
  endclass

  // HFENCE.GVMA purging combined entries and the G-stage caches, with every cache warm: a
  // G-stage table swap, a G-stage leaf move, and a move of a guest page-table page in the G
  // stage, each followed by HFENCE.GVMA alone
  class zt_dir_gvma_purge extends zt_swap_test;
    virtual function string name();
      return "dir_gvma_purge";
    endfunction

    static function zt_test_base make();
      zt_dir_gvma_purge test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      build_swap($test$plusargs("sv48") ? 48 : 39, $test$plusargs("sv48") ? 48 : 39, 6, 8);
    endfunction

    // Point the G-stage leaf of one guest page elsewhere, in the linked table of its chunk
    function logic [63:0] move_data_leaf();
      int unsigned chunk;
      int unsigned page;
      logic [63:0] list[$];
      logic [63:0] gpa;
      zt_region target;
      chunk = $urandom_range(chunks.size() - 1);
      page = $urandom_range(pages - 1);
      target = chunks[chunk];
      gpa = target.base + 64'(page) * 64'h1000;
      chunk_vas(chunk, list);
      foreach (list[i]) snapshot_va(ctx, virt, list[i]);
      table_leaf(target.tables[target.linked], gpa,
                 leaf_pte(g_target(chunk, target.linked, page) + PPN_W'(32'h8_0000), FLAGS_G_RWX));
      return gpa;
    endfunction

    // Map the guest-physical page of a first-stage table onto a copy of the other table
    function logic [63:0] move_table_page();
      int unsigned index;
      zt_region region;
      logic [PPN_W-1:0] copy;
      logic [63:0] table_gpa;
      index = $urandom_range(regions.size() - 1);
      region = regions[index];
      table_gpa = {8'd0, region.tables[region.linked], 12'd0};
      foreach (region.vas[i]) snapshot_va(ctx, virt, region.vas[i]);
      copy = PPN_W'(32'h6F_0000) + PPN_W'($urandom_range(4095));
      for (int unsigned i = 0; i < pages; i++)
        table_leaf(copy, region.base + 64'(i) * 64'h1000,
                   world.mem.read64({region.tables[1 - region.linked], 12'd0} + PA_W'(i * 8)));
      world.mem.gmap(guest.hgatp.ppn, g_mode, table_gpa, copy, SIZE_4K, FLAGS_G_RW, 2'd0);
      return table_gpa;
    endfunction

    virtual task run();
      zt_fence_t fence;
      logic [63:0] gpa;
      string what;
      zt_info($sformatf("%s, %0d pages on %0d cores", setup_text(), vas.size(), cfg.cores));
      touch_all();
      touch_all();
      for (int round = 0; round < 24; round++) begin
        unique case (round % 6)
          0: begin
            swap_chunk($urandom_range(chunks.size() - 1));
            fence = make_fence(FENCE_HFENCE_GVMA, round % 12 < 6, 1'b0, 0, 1'b0, 0, 1'b1, VMID);
            what = "G-stage table swap";
          end
          1: begin
            foreach (chunks[c]) swap_chunk(c);
            fence = make_fence(FENCE_HFENCE_GVMA, round % 12 < 6);
            what = "every G-stage table swapped";
          end
          2: begin
            gpa = move_data_leaf();
            fence = make_fence(FENCE_HFENCE_GVMA, round % 12 < 6, 1'b1, gpa, 1'b0, 0, 1'b1, VMID);
            what = "G-stage leaf moved";
          end
          3: begin
            gpa = move_data_leaf();
            fence = make_fence(FENCE_HFENCE_GVMA, round % 12 < 6, 1'b0, 0, 1'b0, 0, 1'b1, VMID);
            what = "G-stage leaf moved";
          end
          4: begin
            gpa = move_table_page();
            fence = make_fence(FENCE_HFENCE_GVMA, round % 12 < 6, 1'b1, gpa, 1'b0, 0, 1'b1, VMID);
            what = "guest table page moved";
          end
          default: begin
            gpa = move_table_page();
            fence = make_fence(FENCE_HFENCE_GVMA, round % 12 < 6);
            what = "guest table page moved";
          end
        endcase
        zt_info($sformatf("round %0d: %s, then %s", round, what, fence_text(fence)));
        fences_wait(fence);
        touch_all();
        touch_all();
      end
    endtask
  endclass

  // A fence arriving while its victim walk waits on its last PTE, with the upper levels cached.
  // The victim may answer old or new, because it was waiting when the fence started; after
  // the fence is done and the victim has answered, only the new tables may be seen.
  class zt_dir_fence_last_pte extends zt_swap_test;
    typedef enum int unsigned {
      VS_LEAF,
      G_LEAF,
      G_TABLE,
      VS_TABLE,
      KINDS
    } zt_edit_e;

    virtual function string name();
      return "dir_fence_last_pte";
    endfunction

    static function zt_test_base make();
      zt_dir_fence_last_pte test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      build_swap($test$plusargs("sv48") ? 48 : 39, $test$plusargs("sv48") ? 48 : 39, 4, 16);
    endfunction

    // Host address of the G-stage leaf of a guest page, the last PTE of its walk
    function logic [PA_W-1:0] last_pte(logic [63:0] va);
      zt_ref_result_t result;
      result = world.model.translate(ctx, 1'b1, PRIV_S, ACC_LOAD, va);
      return world.mem.pte_addr(guest.hgatp.ppn, g_mode, {14'd0, result.gpa}, 0);
    endfunction

    // Apply one edit to the victim's tables and give the fence that covers it
    function zt_fence_t edit(zt_edit_e kind, int unsigned index, int unsigned page);
      zt_region region;
      zt_region chunk;
      logic [63:0] va;
      logic [63:0] gpa;
      int unsigned chunk_index;
      zt_ref_result_t result;
      region = regions[index];
      va = region.vas[page];
      result = world.model.translate(ctx, 1'b1, PRIV_S, ACC_LOAD, va);
      gpa = {14'd0, result.gpa};
      chunk_index = 2 * index + region.linked;
      chunk = chunks[chunk_index];
      unique case (kind)
        VS_LEAF: begin
          snapshot_va(ctx, 1'b1, va, SEQ_HELD);
          table_leaf(region.tables[region.linked], va,
                     leaf_pte(vs_target(index, region.linked, page ^ pages), FLAGS_RWX));
          return make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b1, va, 1'b1, ASID, 1'b1, VMID);
        end
        G_LEAF: begin
          snapshot_va(ctx, 1'b1, va, SEQ_HELD);
          table_leaf(chunk.tables[chunk.linked], gpa,
                     leaf_pte(pte_ppn(world.mem.read64(last_pte(va))) ^ 44'h4_0000, FLAGS_G_RWX));
          return make_fence(FENCE_HFENCE_GVMA, 1'b0, 1'b1, gpa, 1'b0, 0, 1'b1, VMID);
        end
        G_TABLE: begin
          swap_chunk(chunk_index, SEQ_HELD);
          return make_fence(FENCE_HFENCE_GVMA, 1'b0, 1'b0, 0, 1'b0, 0, 1'b1, VMID);
        end
        default: begin
          swap_region(index, SEQ_HELD);
          return make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b0, 0, 1'b0, 0, 1'b1, VMID);
        end
      endcase
    endfunction

    virtual task run();
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_fence_t fence;
      zt_edit_e kind;
      logic [PA_W-1:0] target;
      logic [63:0] victim;
      longint unsigned limit;
      int unsigned index;
      int unsigned page;
      int unsigned hit_window;
      int unsigned delay;
      bit seen;
      logic [AXI_ID_W-1:0] seen_id;
      zt_info($sformatf("%s, %0d pages", setup_text(), vas.size()));
      for (int iteration = 0; iteration < 4 * 12; iteration++) begin
        kind = zt_edit_e'(iteration % KINDS);
        delay = (iteration / KINDS) * 4;
        index = iteration % regions.size();
        page = 1 + iteration % (pages - 1);
        victim = regions[index].vas[page];

        // everything cold, then the upper levels warm through a sibling page
        fence_wait(0, make_fence(FENCE_HFENCE_GVMA, 1'b0));
        lookup_wait_virt(0, 1, regions[index].vas[0] + 64'h8, ACC_LOAD, PRIV_S, 1'b1, rsp, miss);
        settle();

        // the victim, and the fence once its last read has been issued
        target = last_pte(victim);
        lookup(0, 0, victim + 64'h30, ACC_LOAD, PRIV_S, 1'b1);
        seen = 1'b0;
        limit = zt_cycle + 2000;
        while (!seen && zt_cycle < limit) begin
          wait_cycles(1);
          seen = env.vif.ptw_mem_arvalid[0] && env.vif.mem_ptw_arready[0] &&
              env.vif.ptw_mem_ar[0].addr == target;
          seen_id = env.vif.ptw_mem_ar[0].id;
        end
        if (delay != 0) wait_cycles(delay);
        fence = edit(kind, index, page);
        if (seen && env.axi[0].outstanding[seen_id] && env.axi[0].addr[seen_id] == target)
          hit_window++;
        zt_info($sformatf("%s on %h, %s %0d cycles after the last read was issued%s", kind.name(),
                          victim, fence_text(fence), delay, seen ? "" : " (last read not seen)"));
        send_fence(0, fence);
        wait_cycles(1);
        while (!env.fence[0].idle() || env.sb.open_tags() != 0) wait_cycles(1);
        release_held();

        // only the new tables from now on
        lookup_all_ports(0, victim + 64'h80, 1'b1);
        lookup_all_ports(0, regions[index].vas[0] + 64'h80, 1'b1);
        settle();
        lookup_all_ports(0, victim + 64'hC0, 1'b1);
        settle();
      end
      zt_info($sformatf("%0d fences started with the victim's last read outstanding", hit_window));
      require(hit_window != 0, "no fence met its victim's last read in flight");
    endtask
  endclass

endpackage
