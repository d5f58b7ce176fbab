// Zaragoza-TLB top-level tests

package zt_tb_tests;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_tb_regs::*;

  function automatic bit per_mille(int unsigned rate);
    return $urandom_range(999) < rate;
  endfunction

  // Random traffic with page-table edits, fences, context switches and power requests
  class zt_test_random extends zt_test_base;
    int unsigned cycles = 20000;
    int unsigned edit_rate = 8;
    int unsigned fence_after_edit_pct = 85;
    int unsigned fence_rate = 2;
    int unsigned ctx_rate = 3;
    int unsigned pwr_rate = 1;
    int unsigned apb_rate = 2;
    int unsigned rate_pct = 40;
    longint unsigned edits;
    zt_reg_model regs;
    longint unsigned guest_edits;
    longint unsigned gstage_edits;

    // Guest of both stages beside the host spaces. Each guest page has a guest-physical
    // region of 1 GiB of its own, so that the G-stage pages of two guest pages never share a
    // table that a larger G-stage leaf would replace.
    localparam logic [63:0] GUEST_GPA_BASE = 64'h40_0000_0000;
    bit with_guest;
    int unsigned guest_edit_pct = 30;
    zt_space guest;
    zt_space gstage;
    zt_hgatp_t hgatp;
    zt_page gpages[$];
    zt_page gowners[$];

    virtual function string name();
      return "random";
    endfunction

    static function zt_test_base make();
      zt_test_random test = new();
      test.with_guest = 1'b1;
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      void'($value$plusargs("cycles=%d", cycles));
      void'($value$plusargs("fence_after_edit_pct=%d", fence_after_edit_pct));
      void'($value$plusargs("rate_pct=%d", rate_pct));
      regs = install_model(env);
      if (with_guest) world.pages_napot_reserved = 3;
      world.build(4, 30);
      void'(world.add_space(MODE_BARE, '0));
      if (with_guest) build_guest();
      for (int c = 0; c < cfg.cores; c++) set_space(c, $urandom_range(world.spaces.size() - 2));
    endfunction

    // G-stage leaf flags: mostly full user access, some read-only, A clear or D clear
    function logic [7:0] g_flags();
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 80) return 8'hDF;
      if (pick < 90) return 8'hD3;
      if (pick < 95) return 8'h9F;
      return 8'h5F;
    endfunction

    // G-stage page size for a guest page: its own size, a larger one, or smaller pieces,
    // 64 KiB most often
    function zt_size_e g_size(zt_size_e vs_size);
      int unsigned pick;
      pick = $urandom_range(99);
      unique case (vs_size)
        SIZE_4K: return (pick < 40) ? SIZE_4K : (pick < 80) ? SIZE_64K : SIZE_2M;
        SIZE_64K: return (pick < 30) ? SIZE_4K : (pick < 75) ? SIZE_64K : SIZE_2M;
        SIZE_2M: return (pick < 30) ? SIZE_2M : (pick < 80) ? SIZE_64K : SIZE_4K;
        default: return (pick < 30) ? SIZE_1G : (pick < 80) ? SIZE_64K : SIZE_4K;
      endcase
    endfunction

    // Map one G-stage page and remember the guest page it backs
    function void add_gpage(zt_page owner, logic [63:0] gpa, zt_size_e size);
      zt_page gpage;
      gpage = new(gpa & ~(size_bytes(size) - 1), size);
      gpage.ppn = world.random_ppn(size);
      gpage.flags = g_flags();
      gpage.pbmt = world.random_pbmt();
      gpage.split = (size == SIZE_64K) && chance(world.split_64k_pct);
      if (world.pages_napot_reserved != 0 && chance(6)) begin
        if (size == SIZE_64K) world.make_reserved(gpage, chance(50) ? NAPOT_BAD_PPN : NAPOT_POINTER);
        else if (size == SIZE_2M) world.make_reserved(gpage, NAPOT_HIGH_LEAF);
      end
      world.write_leaf(gstage, gpage);
      gpages.push_back(gpage);
      gowners.push_back(owner);
      gstage.pages.push_back(gpage);
    endfunction

    // Back a guest page in the G stage: with one page of its size or larger, or with a few
    // smaller pieces, so that the combined entry is fractured
    function void gmap_page(zt_page page);
      zt_size_e size;
      logic [63:0] base;
      int unsigned pieces;
      int unsigned count;
      int unsigned piece;
      bit used[int unsigned];
      if (page.size == SIZE_512G) return;
      base = {8'd0, page.ppn, 12'd0} & ~(size_bytes(page.size) - 1);
      size = g_size(page.size);
      if (size >= page.size) begin
        add_gpage(page, base, size);
        return;
      end
      pieces = size_bytes(page.size) / size_bytes(size);
      count = (pieces < 4) ? pieces : 4;
      used[0] = 1'b1;
      add_gpage(page, base, size);
      for (int unsigned i = 1; i < count; i++) begin
        do piece = $urandom_range(pieces - 1); while (used.exists(piece));
        used[piece] = 1'b1;
        add_gpage(page, base + 64'(piece) * size_bytes(size), size);
      end
    endfunction

    function void build_guest();
      logic [3:0] mode;
      mode = chance(30) ? MODE_SV48 : MODE_SV39;
      hgatp = world.mem.new_groot(chance(30) ? MODE_SV48 : MODE_SV39, 14'h0155);
      gstage = new();
      gstage.satp.mode = hgatp.mode;
      gstage.satp.asid = '0;
      gstage.satp.ppn = hgatp.ppn;
      guest = world.add_space(mode, 16'h0077);
      void'(world.spaces.pop_back());

      // move every guest page to its own guest-physical region
      foreach (guest.pages[i]) begin
        guest.pages[i].ppn = PPN_W'((GUEST_GPA_BASE + 64'(i) * 64'h4000_0000) >> 12);
        world.write_leaf(guest, guest.pages[i]);
        gmap_page(guest.pages[i]);
      end
      foreach (world.globals[i])
        world.mem.gmap(hgatp.ppn, hgatp.mode, {8'd0, world.globals[i].ppn, 12'd0},
                       world.random_ppn(SIZE_4K), SIZE_4K, 8'hDF, 2'd0);
      world.mem.gmap_pool(hgatp.ppn, hgatp.mode, chance(50) ? SIZE_64K : SIZE_4K);
      for (int c = 0; c < cfg.cores; c++) env.lsu[c].guest = guest;
      zt_info($sformatf("guest %s over %s: %0d pages, %0d G-stage pages",
                        (mode == MODE_SV48) ? "Sv48" : "Sv39",
                        (hgatp.mode == MODE_SV48) ? "Sv48x4" : "Sv39x4", guest.pages.size(),
                        gpages.size()));
    endfunction

    virtual function zt_ctx_t adjust_ctx(zt_ctx_t ctx);
      if (guest == null) return ctx;
      ctx.vsatp = guest.satp;
      ctx.hgatp = hgatp;
      return ctx;
    endfunction

    function void send_cover(zt_fence_t fence);
      if (fence.broadcast) begin
        send_fence($urandom_range(cfg.cores - 1), fence);
      end else begin
        for (int c = 0; c < cfg.cores; c++) send_fence(c, fence);
      end
    endfunction

    // Edit a first-stage page of the guest, keeping its guest-physical page, and cover it
    // with HFENCE.VVMA most of the time
    function void edit_guest_page();
      zt_page page;
      page = guest.pages[$urandom_range(guest.pages.size() - 1)];
      if (page.napot != NAPOT_VALID || page.size == SIZE_512G) return;
      if (!$test$plusargs("unrecorded_edits")) env.sb.snapshot(guest, page, 1'b1, hgatp);
      if (page.size == SIZE_64K && chance(50)) page.split = !page.split;
      page.flags = world.random_flags(1'b0);
      world.write_leaf(guest, page);
      guest_edits++;
      if (chance(fence_after_edit_pct))
        send_cover(make_fence(FENCE_HFENCE_VVMA, chance(60), chance(60), page.random_va(),
                              chance(40), guest.satp.asid, 1'b1, hgatp.vmid));
    endfunction

    // Remap a 64 KiB G-stage page as 4 KiB pages, or back, and cover it with HFENCE.GVMA most
    // of the time, by an address anywhere in the page. Every guest address it backs is
    // recorded with the old G-stage leaf, which only a fence inside that leaf removes.
    function void edit_gstage_page();
      int unsigned index;
      zt_page gpage;
      zt_page owner;
      logic [63:0] owner_base;
      logic [63:0] low;
      logic [63:0] high;
      zt_ctx_t ctx;
      longint unsigned item_seq;
      index = $urandom_range(gpages.size() - 1);
      gpage = gpages[index];
      owner = gowners[index];
      if (gpage.size != SIZE_64K || gpage.napot != NAPOT_VALID) return;
      if (!$test$plusargs("unrecorded_edits")) begin
        ctx = world.make_ctx(guest);
        ctx.satp = '0;
        ctx.vsatp = guest.satp;
        ctx.hgatp = hgatp;
        item_seq = env.sb.next_seq();
        owner_base = {8'd0, owner.ppn, 12'd0} & ~(size_bytes(owner.size) - 1);
        low = (gpage.va > owner_base) ? gpage.va : owner_base;
        high = (gpage.va + 64'h1_0000 < owner_base + size_bytes(owner.size)) ?
            gpage.va + 64'h1_0000 : owner_base + size_bytes(owner.size);
        for (logic [63:0] gpa = low; gpa < high; gpa += 64'h1000)
          env.sb.snapshot_va(ctx, 1'b1, owner.va + (gpa - owner_base), 64'h1000, item_seq, 1'b1,
                             gpage.split ? gpa : gpage.va, gpage.split ? 64'h1000 : 64'h1_0000);

        // and every guest-physical address of it for the cores with vsatp Bare
        ctx.vsatp = '0;
        for (logic [63:0] gpa = gpage.va; gpa < gpage.va + 64'h1_0000; gpa += 64'h1000)
          env.sb.snapshot_va(ctx, 1'b1, gpa, 64'h1000, item_seq, 1'b1,
                             gpage.split ? gpa : gpage.va, gpage.split ? 64'h1000 : 64'h1_0000);
      end
      gpage.split = !gpage.split;
      gpage.flags = g_flags();
      world.write_leaf(gstage, gpage);
      gstage_edits++;
      if (chance(fence_after_edit_pct))
        send_cover(make_fence(FENCE_HFENCE_GVMA, chance(60), chance(60), gpage.random_va(), 1'b0,
                              '0, chance(50), hgatp.vmid));
    endfunction

    // Cover an edit with a fence most of the time, broadcast or local on every core
    function void cover_edit(zt_space space, zt_page page, bit glob);
      zt_fence_t fence;
      bit has_asid;
      has_asid = !glob && chance(40);
      fence = make_fence(FENCE_SFENCE_VMA, chance(60), chance(60), page.random_va(), has_asid,
                         space.satp.asid);
      if (chance(5)) fence = make_fence(FENCE_SFENCE_VMA, chance(60));
      send_cover(fence);
    endfunction

    function void random_edit();
      zt_space space;
      zt_page page;
      bit glob;
      if (guest != null && chance(guest_edit_pct)) begin
        if (chance(50)) edit_guest_page();
        else edit_gstage_page();
        return;
      end
      glob = chance(10);
      do space = world.spaces[$urandom_range(world.spaces.size() - 1)];
      while (space.pages.size() == 0);

      // edit a page some core has just used, so that the old translation is likely held
      if (!glob && chance(60)) begin
        zt_lsu_driver lsu = env.lsu[$urandom_range(cfg.cores - 1)];
        if (lsu.space != null && lsu.space.pages.size() != 0 && lsu.recent.size() != 0) begin
          logic [63:0] va = lsu.recent[$urandom_range(lsu.recent.size() - 1)];
          foreach (lsu.space.pages[i]) begin
            zt_page candidate = lsu.space.pages[i];
            if (va >= candidate.va && va - candidate.va < size_bytes(candidate.size)) begin
              space = lsu.space;
              page = candidate;
            end
          end
        end
      end
      if (page != null) begin
        edit_page(space, page, chance(50));
      end else if (glob) begin
        page = world.globals[$urandom_range(world.globals.size() - 1)];
        edit_global(page);
      end else begin
        page = space.pages[$urandom_range(space.pages.size() - 1)];
        edit_page(space, page, chance(50));
      end
      edits++;
      if (chance(fence_after_edit_pct)) cover_edit(space, page, glob);
    endfunction

    // Fences that no edit asked for, of every kind
    function void random_fence(int unsigned core);
      zt_fence_kind_e kind;
      zt_space space;
      int unsigned pick;
      pick = $urandom_range(9);
      kind = (pick < 6) ? FENCE_SFENCE_VMA : (pick < 8) ? FENCE_HFENCE_VVMA : FENCE_HFENCE_GVMA;
      space = world.spaces[$urandom_range(world.spaces.size() - 1)];
      send_fence(core, make_fence(kind, chance(50), chance(50), world.random_va(space), chance(50),
                                  space.satp.asid, chance(50), env.ctx[core].hgatp.vmid));
    endfunction

    // A quarter of the context switches with a guest leave vsatp Bare, so that the guest's
    // lookups name guest-physical addresses of the G-stage pages
    function void random_ctx(int unsigned core);
      if (chance(70)) begin
        set_space(core, $urandom_range(world.spaces.size() - 1));
        if (guest != null) begin
          env.lsu[core].guest = guest;
          if (chance(25)) begin
            env.ctx[core].vsatp = '0;
            env.lsu[core].guest = gstage;
          end
        end
      end else begin
        env.ctx[core].sum = chance(50);
        env.ctx[core].mxr = chance(30);
      end
    endfunction

    // Hook for subclasses, called once a cycle
    virtual task at_cycle(int unsigned cycle);
    endtask

    // Count the RUN requests that met a wake after a reset, which kept seeds require
    virtual task finish();
      longint unsigned runs_waking;
      super.finish();

      // every random register read is compared once its window has passed
      wait_cycles(SKEW + 1);
      regs.flush();
      zt_info(regs.summary());
      if (regs.compared == 0) zt_error("no register read was compared with the register model");
      runs_waking = 0;
      for (int c = 0; c < cfg.cores; c++) runs_waking += env.pwr[c].runs_waking;
      zt_info($sformatf("%0d RUN requests raised while a core woke from a reset", runs_waking));
      if ($test$plusargs("need_run_waking") && runs_waking == 0)
        zt_error("no RUN request was raised while a core woke from a reset");
    endtask

    virtual task run();
      int unsigned core;
      traffic(1'b1, rate_pct);
      for (int unsigned cycle = 1; cycle <= cycles; cycle++) begin
        wait_cycles(1);
        if (per_mille(edit_rate)) random_edit();
        core = $urandom_range(cfg.cores - 1);
        if (per_mille(fence_rate) && env.fence[core].idle()) random_fence(core);
        if (per_mille(ctx_rate)) random_ctx($urandom_range(cfg.cores - 1));
        if (per_mille(pwr_rate) && env.pwr[core].idle())
          env.pwr[core].queue.push_back(zt_pwr_state_e'($urandom_range(2)));
        if (per_mille(apb_rate)) env.apb.read(APB_ADDR_W'($urandom_range(1023) * 4), 1'b1);
        at_cycle(cycle);
        if (cycle % 5000 == 0)
          zt_info($sformatf("%0d of %0d cycles, edits=%0d guest=%0d gstage=%0d %s", cycle, cycles,
                            edits, guest_edits, gstage_edits, env.sb.summary()));
      end
    endtask
  endclass

  // A very short reset from the random start state
  class zt_test_random_init extends zt_test_random;
    virtual function string name();
      return "random_init";
    endfunction

    static function zt_test_base make();
      zt_test_random_init test = new();
      test.with_guest = 1'b1;
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function new();
      reset_from_start = 1'b1;
    endfunction

    virtual function void build();
      super.build();
      cycles = 6000;
      env.cluster_hold = 2;
    endfunction
  endclass

  // Walker reads under AR back-pressure, late and reordered data, bus errors and PMP denials
  class zt_test_errors extends zt_test_random;
    virtual function string name();
      return "errors";
    endfunction

    static function zt_test_base make();
      zt_test_errors test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      logic [PA_W-1:0] addr;
      zt_page page;
      super.build();
      cfg.mem_jitter = 24;
      for (int c = 0; c < cfg.cores; c++) env.axi[c].ready_pct = 35;

      // fail some leaf and pointer reads of every paged space
      foreach (world.spaces[i]) begin
        if (world.spaces[i].pages.size() == 0) continue;
        for (int k = 0; k < 4; k++) begin
          page = world.spaces[i].pages[$urandom_range(world.spaces[i].pages.size() - 1)];
          addr = world.mem.pte_addr(world.spaces[i].satp.ppn, world.spaces[i].satp.mode, page.va,
                                    size_level(page.size));
          unique case (k)
            0: world.mem.add_bus_error(addr, addr + 7, AXI_RESP_SLVERR);
            1: world.mem.add_bus_error(addr, addr + 7, AXI_RESP_DECERR);
            2: world.mem.add_pmp_deny(addr, addr + 7);
            default: begin
              if (page.size == SIZE_4K) begin
                addr = world.mem.pte_addr(world.spaces[i].satp.ppn, world.spaces[i].satp.mode,
                                          page.va, 1);
                world.mem.add_pmp_deny(addr, addr + 7);
              end
            end
          endcase
        end
      end
    endfunction
  endclass

  // Instruction fetch only, to exercise next-page hints
  class zt_test_fetch extends zt_test_random;
    virtual function string name();
      return "fetch";
    endfunction

    static function zt_test_base make();
      zt_test_fetch test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      for (int c = 0; c < cfg.cores; c++) env.lsu[c].data_enable = 1'b0;
      super.run();
    endtask

    virtual function void build();
      super.build();
      rate_pct = 90;
    endfunction
  endclass

  // Reset of the whole cluster in mid-traffic
  class zt_test_reset_cluster extends zt_test_random;
    virtual function string name();
      return "reset_cluster";
    endfunction

    static function zt_test_base make();
      zt_test_reset_cluster test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      super.build();
      cycles = 15000;
    endfunction

    virtual task at_cycle(int unsigned cycle);
      if (cycle % 4000 == 1000) reset_cluster($urandom_range(3, 40));
    endtask
  endclass

  // Reset of one slice alone, keeping or losing its retention flops
  class zt_test_reset_core extends zt_test_random;
    bit ret_lost;

    virtual function string name();
      return "reset_core";
    endfunction

    static function zt_test_base make();
      zt_test_reset_core test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      super.build();
      cycles = 15000;
    endfunction

    // A read that returns well inside the reset must be discarded and flagged
    virtual task at_cycle(int unsigned cycle);
      int unsigned core;
      int unsigned hold;
      bit expect_discard;
      logic [APB_DATA_W-1:0] status;
      bit error;
      if (cycle % 3000 != 700) return;
      core = $urandom_range(cfg.cores - 1);
      hold = $urandom_range(3, 60);
      expect_discard = 1'b0;
      for (int id = 0; id < (1 << AXI_ID_W); id++)
        if (env.axi[core].outstanding[id] && env.axi[core].due[id] > zt_cycle + RESET_SETTLE &&
            env.axi[core].due[id] + RESET_SETTLE < zt_cycle + hold)
          expect_discard = 1'b1;
      apb_write(16'h000C, 32'hFF, error);
      reset_core(core, hold, ret_lost);
      wait_cycles(60);
      apb_read(16'h000C, status, error);
      zt_info($sformatf("ERROR_STATUS %h after the reset of core %0d (discard expected: %0d)", status,
                        core, expect_discard));
      if (expect_discard && !status[core])
        zt_error($sformatf("core %0d: read data returned during its reset, but ERROR_STATUS.DISCARD is clear",
                           core));
    endtask
  endclass

  class zt_test_reset_core_ret extends zt_test_reset_core;
    virtual function string name();
      return "reset_core_ret";
    endfunction

    static function zt_test_base make();
      zt_test_reset_core_ret test = new();
      test.ret_lost = 1'b1;
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());
  endclass

  // Random register accesses over the whole map under random traffic and power cycling. Every
  // read and write is compared with the register model. The counter banks are quiesced first
  // (counting and the prefetcher off, every counter cleared), so that the model knows each
  // counter, the holding and pending registers and the prefetch level exactly, and the writes
  // keep them so.
  class zt_test_regs_random extends zt_test_random;
    int unsigned access_rate = 60;
    longint unsigned accesses;

    virtual function string name();
      return "regs_random";
    endfunction

    static function zt_test_base make();
      zt_test_regs_random test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      super.build();
      cycles = 6000;
      pwr_rate = 3;
    endfunction

    // Mostly registers of the map, the rest anywhere in the space
    function logic [APB_ADDR_W-1:0] random_offset();
      int unsigned pick;
      logic [APB_ADDR_W-1:0] addr;
      pick = $urandom_range(99);
      if (pick < 20) begin
        addr = APB_ADDR_W'(4 * $urandom_range(3));
      end else if (pick < 40) begin
        addr = APB_ADDR_W'(16'h0100) + APB_ADDR_W'(4 * $urandom_range(cfg.cores - 1));
      end else if (pick < 75) begin
        addr = REG_BANK_BASE + APB_ADDR_W'(16'h100 * $urandom_range(cfg.cores - 1)) +
            APB_ADDR_W'(4 * $urandom_range(2 * BANK_COUNTER_COUNT + 3));
      end else if (pick < 90) begin
        addr = REG_BANK_BASE + APB_ADDR_W'(16'h100 * $urandom_range(cfg.cores)) +
            APB_ADDR_W'($urandom_range(16'hFF));
      end else begin
        addr = APB_ADDR_W'($urandom_range(16'hFFFF));
      end
      if ($urandom_range(19) == 0) addr[1:0] = 2'($urandom_range(3));
      return addr;
    endfunction

    function void random_access();
      logic [APB_ADDR_W-1:0] addr;
      logic [APB_DATA_W-1:0] data;
      logic [APB_DATA_W/8-1:0] strb;
      addr = random_offset();
      accesses++;
      if (chance(50)) begin
        env.apb.read(addr, 1'b1);
        return;
      end
      data = $urandom();
      strb = APB_DATA_W/8'($urandom_range(15));
      if (strb == 0 && chance(80)) strb = '1;

      // keep every bank quiet: no counting, no prefetch
      if (addr >= REG_BANK_BASE && addr[7:0] == BANK_CTRL) begin
        data[0] = 1'b0;
        data[8] = 1'b0;
      end

      // a counter write that enables none of the counter's lanes leaves the pending register in a
      // state that the register description does not give
      if (addr >= REG_BANK_BASE && addr[7:0] < 8'(8 * BANK_COUNTER_COUNT) && strb[1:0] == 0)
        strb[0] = 1'b1;
      env.apb.write(addr, data, strb, 1'b1);
    endfunction

    virtual task run();
      // quiesce the banks, then let the prefetch level settle to 0
      for (int c = 0; c < cfg.cores; c++)
        env.apb.write(REG_BANK_BASE + APB_ADDR_W'(16'h100 * c) + APB_ADDR_W'(BANK_CTRL), 32'h2,
                      4'hF, 1'b1);
      wait_cycles(40);
      super.run();
    endtask

    // With +resets, a slice reset without a handshake every 1,500 cycles, with or without
    // core_ret_rst_n, so that the reads meet discards and the wake after such a reset
    virtual task at_cycle(int unsigned cycle);
      if (per_mille(access_rate)) random_access();
      if ($test$plusargs("resets") && cycle % 1500 == 700)
        reset_core($urandom_range(cfg.cores - 1), $urandom_range(3, 60), chance(50));
    endtask

    virtual task finish();
      super.finish();
      zt_info($sformatf("%0d random register accesses", accesses));
    endtask
  endclass

  // Three DTLB hits a cycle on every core for 1,000 cycles
  class zt_test_dtlb_hit_rate extends zt_test_base;
    localparam int unsigned WINDOW = 1000;
    zt_space space;

    virtual function string name();
      return "dtlb_hit_rate";
    endfunction

    static function zt_test_base make();
      zt_test_dtlb_hit_rate test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      zt_page page;
      space = new();
      space.satp = world.mem.new_root(MODE_SV39, 16'h0042);
      world.spaces.push_back(space);
      for (int i = 0; i < 16; i++) begin
        page = new(64'h10_0000_0000 + 64'(i) * 64'h3000, SIZE_4K);
        page.ppn = PPN_W'(32'h20_0000 + i * 7);
        page.flags = 8'hCF;
        page.pbmt = 2'd0;
        space.pages.push_back(page);
        world.write_leaf(space, page);
      end
      for (int c = 0; c < cfg.cores; c++) begin
        env.lsu[c].space = space;
        env.ctx[c] = world.make_ctx(space);
      end
    endfunction

    virtual task run();
      int unsigned full_cycles[CORES_MAX];
      int unsigned hits[CORES_MAX];
      int unsigned worst;
      int unsigned count;

      // warm every page through the load and store ports
      foreach (space.pages[i])
        for (int c = 0; c < cfg.cores; c++) begin
          lookup(c, 0, space.pages[i].va, ACC_LOAD);
          lookup(c, 2, space.pages[i].va + 8, ACC_STORE);
        end
      wait_idle();

      // queue one lookup per port per cycle
      for (int c = 0; c < cfg.cores; c++)
        for (int n = 0; n < WINDOW + 4; n++)
          for (int p = 0; p < DTLB_PORTS; p++)
            lookup(c, p, space.pages[$urandom_range(space.pages.size() - 1)].random_va(),
                   (p == 2) ? ACC_STORE : ACC_LOAD);

      // skip to the first answer, then count
      wait_cycles(3);
      for (int n = 0; n < WINDOW; n++) begin
        for (int c = 0; c < cfg.cores; c++) begin
          count = 0;
          for (int p = 0; p < DTLB_PORTS; p++)
            if (env.last_rsp[c][p].valid && env.last_rsp[c][p].kind == RSP_HIT) count++;
          hits[c] += count;
          if (count == DTLB_PORTS) full_cycles[c]++;
        end
        wait_cycles(1);
      end
      worst = WINDOW * DTLB_PORTS;
      for (int c = 0; c < cfg.cores; c++) begin
        zt_info($sformatf("core %0d DTLB hits %0d in %0d cycles, %0d.%03d a cycle, %0d cycles with three hits",
                          c, hits[c], WINDOW, hits[c] / WINDOW, (hits[c] % WINDOW), full_cycles[c]));
        if (hits[c] < worst) worst = hits[c];
        if (full_cycles[c] != WINDOW)
          zt_error($sformatf("core %0d: %0d of %0d cycles had fewer than three hits (target 3 a cycle, no bubble)",
                             c, WINDOW - full_cycles[c], WINDOW));
      end
      $display("FIGURE dtlb_hits_per_cycle %0d.%03d target 3.000", worst / WINDOW, worst % WINDOW);
    endtask
  endclass

  // Single-address broadcast from request to sync done, four cores awake
  class zt_test_bcast_latency extends zt_test_base;
    localparam int unsigned TARGET = 40;

    virtual function string name();
      return "bcast_latency";
    endfunction

    static function zt_test_base make();
      zt_test_bcast_latency test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_fence_kind_e kinds[3] = '{FENCE_SFENCE_VMA, FENCE_HFENCE_VVMA, FENCE_HFENCE_GVMA};
      longint unsigned worst;
      longint unsigned latency;
      zt_fence_t fence;
      if (cfg.cores != 4) zt_error($sformatf("the target is for four cores, this build has %0d", cfg.cores));

      // warm some translations so that the fences have entries to find
      traffic(1'b1, 30);
      wait_cycles(2000);
      traffic(1'b0);
      wait_idle();
      foreach (kinds[k]) begin
        worst = 0;
        for (int c = 0; c < cfg.cores; c++) begin
          for (int n = 0; n < 3; n++) begin
            fence = make_fence(kinds[k], 1'b1, 1'b1,
                               world.random_va(world.spaces[$urandom_range(world.spaces.size() - 1)]),
                               kinds[k] != FENCE_HFENCE_GVMA, zt_asid_t'($urandom),
                               kinds[k] == FENCE_HFENCE_GVMA, env.ctx[c].hgatp.vmid);
            if (kinds[k] == FENCE_HFENCE_GVMA) fence.addr[63:50] = '0;
            fence_wait(c, fence);
            latency = env.fence[c].last_latency;
            if (latency > worst) worst = latency;
            wait_cycles(10);
          end
        end
        $display("FIGURE bcast_latency %s %0d cycles target %0d", kinds[k].name(), worst, TARGET);
        if (worst > TARGET)
          zt_error($sformatf("%s broadcast took %0d cycles to sync done, target %0d",
                             kinds[k].name(), worst, TARGET));
      end
    endtask
  endclass

  // An edited page may answer old or new until a covering fence is done, then only new
  class zt_test_fence_stale extends zt_test_base;
    zt_space space;
    zt_page pages[$];

    virtual function string name();
      return "fence_stale";
    endfunction

    static function zt_test_base make();
      zt_test_fence_stale test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      zt_page page;
      world.build(2, 0);
      space = world.spaces[0];
      for (int i = 0; i < 8; i++) begin
        page = new(64'h10_0040_0000 + 64'(i) * 64'h5000, SIZE_4K);
        page.ppn = PPN_W'(32'h30_0000 + i * 16);
        page.flags = 8'hCF;
        page.pbmt = 2'd0;
        space.pages.push_back(page);
        pages.push_back(page);
        world.write_leaf(space, page);
      end
      for (int c = 0; c < cfg.cores; c++) set_space(c, 0);
    endfunction

    // Give a page a new frame, recorded as an edit
    function void remap(zt_page page);
      if (!$test$plusargs("unrecorded_edits")) env.sb.snapshot(space, page);
      page.ppn = page.ppn + 1;
      world.write_leaf(space, page);
    endfunction

    task load(int unsigned core, zt_page page, output logic [PPN_W-1:0] ppn);
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      lookup_wait(core, 0, page.va + 64'h18, ACC_LOAD, PRIV_S, rsp, miss);
      ppn = answer_page(rsp, miss);
    endtask

    virtual task run();
      logic [PPN_W-1:0] cached_ppn;
      logic [PPN_W-1:0] edited_ppn;
      logic [PPN_W-1:0] fenced_ppn;
      zt_fence_t fence;
      int unsigned issuer;
      int unsigned old_seen;

      old_seen = 0;
      foreach (pages[i]) begin
        // cache the page on every core
        for (int c = 0; c < cfg.cores; c++) begin
          load(c, pages[i], cached_ppn);
          load(c, pages[i], cached_ppn);
        end

        // edit without a fence; either frame is legal
        remap(pages[i]);
        for (int c = 0; c < cfg.cores; c++) begin
          load(c, pages[i], edited_ppn);
          if (edited_ppn == cached_ppn) old_seen++;
        end

        // cover it with one fence form per page
        issuer = i % cfg.cores;
        unique case (i % 4)
          0: fence = make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, pages[i].va);
          1: fence = make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b0, 0, 1'b1, space.satp.asid);
          2: fence = make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, pages[i].va, 1'b1, space.satp.asid);
          default: fence = make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, pages[i].va);
        endcase
        if (fence.broadcast) begin
          fence_wait(issuer, fence);
        end else begin
          for (int c = 0; c < cfg.cores; c++) send_fence(c, fence);
          wait_idle();
        end
        for (int c = 0; c < cfg.cores; c++) begin
          load(c, pages[i], fenced_ppn);
          if (fenced_ppn != pages[i].ppn)
            zt_error($sformatf("core %0d page %h answered frame %h fenced_ppn %s, expected %h", c,
                               pages[i].va, fenced_ppn, fence_text(fence), pages[i].ppn));
        end
        zt_info($sformatf("page %h: %s done, old frame seen on %0d lookups so far",
                          pages[i].va, fence_text(fence), old_seen));
      end
      if (old_seen == 0) zt_info("no lookup returned an old frame; the stale window was not exercised");
    endtask
  endclass

  // Register map, error answers and wait states of the APB4 port
  class zt_test_apb_regs extends zt_test_base;
    virtual function string name();
      return "apb_regs";
    endfunction

    static function zt_test_base make();
      zt_test_apb_regs test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    task expect_read(logic [APB_ADDR_W-1:0] addr, bit error_expected, logic [APB_DATA_W-1:0] value,
                     logic [APB_DATA_W-1:0] mask);
      logic [APB_DATA_W-1:0] data;
      bit error;
      apb_read(addr, data, error);
      if (error != error_expected)
        zt_error($sformatf("APB read of %h: PSLVERR %0d, expected %0d", addr, error, error_expected));
      else if (error && data != 0)
        zt_error($sformatf("APB read of %h with PSLVERR returned %h, expected 0", addr, data));
      else if (!error && (data & mask) != (value & mask))
        zt_error($sformatf("APB read of %h returned %h, expected %h under mask %h", addr, data, value,
                           mask));
      if (env.apb.wait_states != 0)
        zt_error($sformatf("APB read of %h took %0d wait states, expected none", addr,
                           env.apb.wait_states));
    endtask

    virtual task run();
      bit error;

      // identification and build parameters
      expect_read(REG_ID, 1'b0, ID_VALUE, '1);
      expect_read(REG_CONFIG, 1'b0, config_value_of(cfg), '1);
      expect_read(REG_BCAST_STATUS, 1'b0, 32'h0, 32'h1);
      expect_read(REG_ERROR_STATUS, 1'b0, 32'h0, '1);

      // every core awake and idle
      for (int c = 0; c < cfg.cores; c++) expect_read(16'h0100 + 16'(4 * c), 1'b0, 32'h10, 32'h17);

      // errors: unmapped, unaligned, missing cores, counter banks, read-only writes
      expect_read(16'h0010, 1'b1, 0, 0);
      expect_read(16'h0002, 1'b1, 0, 0);
      expect_read(16'h0FFC, 1'b1, 0, 0);
      if (cfg.cores < CORES_MAX) expect_read(16'h0100 + 16'(4 * cfg.cores), 1'b1, 0, 0);
      if (cfg.cores < CORES_MAX) begin
        expect_read(16'h1000 + 16'(256 * cfg.cores), 1'b1, 0, 0);
        expect_read(16'h17FC, 1'b1, 0, 0);
      end
      apb_write(REG_ID, 32'h1234_5678, error);
      if (!error) zt_error("APB write of ID answered without PSLVERR");
      expect_read(REG_ID, 1'b0, ID_VALUE, '1);
      apb_write(REG_ERROR_STATUS, 32'hFFFF_FFFF, error);
      if (error) zt_error("APB write of ERROR_STATUS answered PSLVERR");
      expect_read(REG_ERROR_STATUS, 1'b0, 32'h0, '1);

      // the status registers while traffic and fences run
      traffic(1'b1, 40);
      for (int n = 0; n < 200; n++) begin
        if (env.fence[n % cfg.cores].idle())
          send_fence(n % cfg.cores, make_fence(FENCE_SFENCE_VMA, 1'b1));
        expect_read(16'h0008, 1'b0, 0, 0);
        expect_read(16'h0100 + 16'(4 * (n % cfg.cores)), 1'b0, 0, 0);
      end
      traffic(1'b0);
    endtask
  endclass

  // Guest traffic through nested walks beside host traffic, with no page-table edits
  class zt_test_nested extends zt_test_random;
    virtual function string name();
      return "nested";
    endfunction

    static function zt_test_base make();
      zt_test_nested test = new();
      test.with_guest = 1'b1;
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      super.build();
      edit_rate = 0;
    endfunction
  endclass

endpackage
