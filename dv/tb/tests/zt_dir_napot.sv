// Directed tests of 64 KiB pages

package zt_dir_napot;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_napot_base::*;

  // DTLB hits of 64 KiB pages on all three ports at full rate, and L2 hits of them in way 2.
  // Every page is walked once from one 4 KiB piece, so each hit on another piece comes from the
  // 64 KiB entry. The ITLB, which never held the pages, then misses on another piece of each
  // and must be answered by the L2 without a read. A 2 MiB and a 4 KiB page at the same L2
  // indexes show that the other ways keep their entries.
  class zt_dir_napot_hits extends zt_napot_test;
    localparam int unsigned WINDOW = 1000;
    localparam int unsigned PAGES = 16;
    localparam logic [63:0] BASE = 64'h10_0000_0000;
    localparam logic [63:0] SUPER_VA = 64'h10_4000_0000;
    localparam logic [63:0] SMALL_VA = 64'h10_8000_3000;
    localparam logic [PPN_W-1:0] HOST = 44'h200_0000;

    virtual function string name();
      return "dir_napot_hits";
    endfunction

    static function zt_test_base make();
      zt_dir_napot_hits test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Pages 192 KiB apart, so that each takes its own index of way 2
    function logic [63:0] page_va(int unsigned page);
      return BASE + 64'(page) * 64'h3_0000;
    endfunction

    function logic [PPN_W-1:0] page_ppn(int unsigned page);
      return HOST + PPN_W'(page * 32'h40);
    endfunction

    virtual function void build();
      make_contexts(16'h00A1, 14'h00A1);
      for (int i = 0; i < PAGES; i++)
        put_page(world.mem, space.satp.ppn, mode, page_va(i), page_ppn(i), SIZE_64K, FLAGS_RWX);
      put_page(world.mem, space.satp.ppn, mode, SUPER_VA, HOST + PPN_W'(32'h1_0000), SIZE_2M,
               FLAGS_RWX);
      put_page(world.mem, space.satp.ppn, mode, SMALL_VA, HOST + PPN_W'(32'h2_0003), SIZE_4K,
               FLAGS_RWX);
    endfunction

    virtual task run();
      int unsigned full_cycles[CORES_MAX];
      int unsigned hits[CORES_MAX];
      int unsigned worst;
      int unsigned count;
      int unsigned page;
      logic [63:0] va;
      longint unsigned reads_before;

      // walk each page from piece 3 on every core
      zt_info($sformatf("%0d pages of 64 KiB on %0d cores", PAGES, cfg.cores));
      for (int i = 0; i < PAGES; i++)
        for (int c = 0; c < cfg.cores; c++) lookup(c, 0, page_va(i) + 64'h3010, ACC_LOAD);
      for (int c = 0; c < cfg.cores; c++) begin
        lookup(c, 1, SUPER_VA + 64'h5_4000, ACC_LOAD);
        lookup(c, 1, SMALL_VA + 64'h20, ACC_LOAD);
      end
      quiet();

      // every other piece hits on every port
      for (int piece = 0; piece < 16; piece++)
        for (int port = 0; port < DTLB_PORTS; port++) begin
          va = page_va(piece) + 64'(piece) * 64'h1000 + 64'(port * 8);
          expect_answer(0, port, va, 1'b0, page_ppn(piece) + PPN_W'(piece), RSP_HIT,
                        "other piece of a walked 64 KiB page");
        end

      // three lookups a cycle on every core, each of a random piece of a random page
      for (int c = 0; c < cfg.cores; c++)
        for (int n = 0; n < WINDOW + 4; n++)
          for (int p = 0; p < DTLB_PORTS; p++) begin
            page = $urandom_range(PAGES - 1);
            lookup(c, p, page_va(page) + 64'($urandom_range(32'hFFF8)), access_of(p));
          end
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
      quiet();
      worst = WINDOW * DTLB_PORTS;
      for (int c = 0; c < cfg.cores; c++) begin
        zt_info($sformatf("core %0d DTLB hits on 64 KiB pages %0d in %0d cycles, %0d cycles with three hits",
                          c, hits[c], WINDOW, full_cycles[c]));
        if (hits[c] < worst) worst = hits[c];
        require(full_cycles[c] == WINDOW,
                $sformatf("core %0d: %0d of %0d cycles had fewer than three hits on 64 KiB pages",
                          c, WINDOW - full_cycles[c], WINDOW));
      end
      $display("FIGURE dtlb_hits_per_cycle_napot %0d.%03d target 3.000", worst / WINDOW,
               worst % WINDOW);

      // the ITLB misses on another piece, and the L2 answers from way 2 without a read
      for (int i = 0; i < PAGES; i++) begin
        reads_before = ar_reads(0);
        expect_answer(0, ITLB_PORT, page_va(i) + 64'hB040, 1'b0, page_ppn(i) + PPN_W'(11),
                      RSP_MISS, "first fetch of a 64 KiB page held in the L2");
        require(ar_reads(0) == reads_before,
                $sformatf("fetch of %h made %0d reads, the L2 holds its 64 KiB page",
                          page_va(i) + 64'hB040, ar_reads(0) - reads_before));
      end
      reads_before = ar_reads(0);
      expect_answer(0, ITLB_PORT, SUPER_VA + 64'h5_4040, 1'b0, HOST + PPN_W'(32'h1_0054),
                    RSP_MISS, "first fetch of a 2 MiB page held in the L2");
      expect_answer(0, ITLB_PORT, SMALL_VA + 64'h40, 1'b0, HOST + PPN_W'(32'h2_0003), RSP_MISS,
                    "first fetch of a 4 KiB page held in the L2");
      require(ar_reads(0) == reads_before,
              $sformatf("fetches of the 2 MiB and 4 KiB pages made %0d reads, the L2 holds both",
                        ar_reads(0) - reads_before));
    endtask
  endclass

  // Every pairing of a 64 KiB page with the other sizes across the two stages. One page is
  // walked on the DTLB. The ITLB then looks up the same 4 KiB page and must be answered by the
  // L2 without a read, unless the entry is split below its VS leaf, which only the L1s hold.
  // Another 4 KiB page of the same 64 KiB piece hits when the entry is 64 KiB, and another
  // 64 KiB piece of a larger VS leaf misses when the entry is split.
  class zt_dir_napot_sizes extends zt_napot_test;
    localparam int unsigned COMBOS = 6;

    virtual function string name();
      return "dir_napot_sizes";
    endfunction

    static function zt_test_base make();
      zt_dir_napot_sizes test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function void combo(int unsigned index, output zt_size_e vs_size, output zt_size_e g_size);
      unique case (index)
        0: begin vs_size = SIZE_64K; g_size = SIZE_4K; end
        1: begin vs_size = SIZE_64K; g_size = SIZE_64K; end
        2: begin vs_size = SIZE_64K; g_size = SIZE_2M; end
        3: begin vs_size = SIZE_4K; g_size = SIZE_64K; end
        4: begin vs_size = SIZE_2M; g_size = SIZE_64K; end
        default: begin vs_size = SIZE_1G; g_size = SIZE_64K; end
      endcase
    endfunction

    virtual function void build();
      zt_size_e vs_size;
      zt_size_e g_size;
      make_contexts(16'h00A2, 14'h00A2);
      for (int i = 0; i < COMBOS; i++) begin
        combo(i, vs_size, g_size);
        void'(new_layout(1'b1, vs_size, g_size));
      end
      gmap_pool_levels();
    endfunction

    virtual task run();
      zt_napot_layout layout;
      logic [63:0] va;
      logic [63:0] other;
      longint unsigned reads;
      for (int i = 0; i < COMBOS; i++) begin
        layout = layouts[i];
        va = layout.va_base + 64'h5_3000;
        zt_info($sformatf("%s: entry of %s%s", layout.text(), size_text(layout.combined()),
                          layout.fractured() ? ", split below its VS leaf" : ""));

        // walk on the DTLB, then the same 4 KiB page on the ITLB
        expect_answer(0, 0, va + 64'h10, 1'b1, layout.host_of(va), RSP_MISS, layout.text());
        quiet();
        reads = ar_reads(0);
        expect_answer(0, ITLB_PORT, va + 64'h40, 1'b1, layout.host_of(va), RSP_MISS, layout.text());
        reads = ar_reads(0) - reads;
        if (layout.fractured())
          require(reads != 0, $sformatf("%s: split entry answered by the L2 without a read",
                                        layout.text()));
        else
          require(reads == 0, $sformatf("%s: ITLB miss made %0d reads, the L2 holds the %s entry",
                                        layout.text(), reads, size_text(layout.combined())));
        quiet();

        // the reach of the DTLB entry
        other = layout.va_base + 64'h5_C000;
        expect_answer(0, 1, other + 64'h18, 1'b1, layout.host_of(other),
                      (layout.combined() == SIZE_4K) ? RSP_MISS : RSP_HIT,
                      $sformatf("%s, other 4 KiB page of the 64 KiB piece", layout.text()));
        quiet();
        if (layout.vs_size >= SIZE_2M) begin
          other = layout.va_base + 64'h7_3000;
          expect_answer(0, 1, other + 64'h18, 1'b1, layout.host_of(other), RSP_MISS,
                        $sformatf("%s, other 64 KiB piece of the VS leaf", layout.text()));
          quiet();
        end
      end
    endtask
  endclass

  // Address fences of a page at another 4 KiB page than the one walked, with the translation
  // held in the L1s and the L2, and then with the fence started at every few cycles of the
  // victim's walk: while its miss-queue entry and MSHR are open, while it reads its last PTE,
  // and while its result is on the way to the L1. +vs and +g give the layout (+g=0 for V=0).
  // A 2 MiB VS leaf is fenced at its base and the victim sits in another 64 KiB piece of it.
  // +fine starts a fence on every cycle of the victim's last read.
  class zt_dir_napot_fence extends zt_napot_test;
    zt_napot_layout layout;
    logic virt;
    logic [63:0] victim;
    logic [63:0] sibling;
    logic [63:0] fence_va[2];
    bit sibling_covered;
    int unsigned round;

    virtual function string name();
      return "dir_napot_fence";
    endfunction

    static function zt_test_base make();
      zt_dir_napot_fence test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      string vs_text = "64k";
      string g_text = "0";
      void'($value$plusargs("vs=%s", vs_text));
      void'($value$plusargs("g=%s", g_text));
      make_contexts(16'h00A3, 14'h00A3);
      virt = (g_text != "0");
      layout = new_layout(virt, size_arg(vs_text), virt ? size_arg(g_text) : SIZE_4K);
      gmap_pool_levels();
      cfg.mem_jitter = 0;
      victim = layout.va_base + 64'h5_3000;
      sibling = layout.va_base + 64'h9_1000;
      if (layout.vs_size == SIZE_64K) begin
        fence_va[0] = layout.va_base + 64'h5_A123;
        fence_va[1] = layout.va_base + 64'h5_F000;
      end else begin
        fence_va[0] = layout.va_base;
        fence_va[1] = layout.va_base + 64'h17_0000;
      end
      sibling_covered = (layout.vs_size != SIZE_64K);
    endfunction

    function zt_fence_t address_fence(int unsigned which);
      if (virt)
        return make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b1, fence_va[which], round[0], 16'h00A3,
                          1'b1, 14'h00A3);
      return make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, fence_va[which], round[0], 16'h00A3);
    endfunction

    // Switch the first stage to the other target, holding what the fence must remove
    function void edit();
      logic [63:0] held[$];
      logic [63:0] kept[$];
      held = '{victim, fence_va[0], fence_va[1]};
      if (sibling_covered) held.push_back(sibling);
      else kept.push_back(sibling);
      hold(virt, held);
      keep(virt, kept);
      layout.link(1 - layout.linked);
    endfunction

    // After the fence, the victim's page answers only the new target on both L1s
    task check_new(string what);
      expect_page_any(ITLB_PORT, victim + 64'h40, what);
      expect_page_any(0, victim + 64'h80, what);
      expect_page_any(1, fence_va[0] + 64'h8, what);
      if (sibling_covered) begin
        expect_page_any(1, sibling + 64'h20, what);
        expect_page_any(ITLB_PORT, sibling + 64'h60, what);
      end
      quiet();
    endtask

    task expect_page_any(int unsigned port, logic [63:0] va, string what);
      zt_rsp_kind_e kind;
      expect_page(0, port, va, virt, layout.host_of(va), what, kind);
    endtask

    // Clear everything, then warm the upper levels through the sibling
    task prepare();
      fence_wait(0, clear_fence(virt));
      expect_page_any(2, sibling + 64'h30, "sibling");
      quiet();
    endtask

    virtual task run();
      longint unsigned start;
      longint unsigned reads;
      int unsigned last_read;
      int unsigned answer;
      int unsigned delay;
      int unsigned fine_last;
      bit fine;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      fine = $test$plusargs("fine");
      zt_info($sformatf("%s, victim %h, fences at %h and %h", layout.text(), victim, fence_va[0],
                        fence_va[1]));

      // translations held in the DTLB and the L2, and in the ITLB and the L2
      for (int which = 0; which < 2; which++)
        for (int holder = 0; holder < 2; holder++) begin
          round++;
          prepare();
          expect_page_any(holder ? ITLB_PORT : 0, victim + 64'h10, "victim");
          quiet();
          edit();
          fence_wait(0, address_fence(which));
          release_held();
          check_new($sformatf("held in the %s and the L2, %s", holder ? "ITLB" : "DTLB",
                              fence_text(address_fence(which))));
        end

      // time the victim's walk alone
      prepare();
      start = zt_cycle;
      reads = ar_reads(0);
      lookup(0, 0, victim + 64'h10, ACC_LOAD, PRIV_S, virt);
      last_read = 0;
      answer = 0;
      while (answer == 0) begin
        wait_cycles(1);
        if (ar_reads(0) != reads) last_read = int'(zt_cycle - start);
        reads = ar_reads(0);
        if (env.vif.dtlb_lsu_miss_rsp[0].valid) answer = int'(zt_cycle - start);
        if (zt_cycle - start > 5000) $fatal(1, "victim walk not answered");
      end
      quiet();
      zt_info($sformatf("victim walk: last read accepted %0d cycles after the lookup, answer after %0d",
                        last_read, answer));
      fine_last = last_read + cfg.mem_latency + 4;

      // a fence started at each offset from the victim's lookup
      delay = 0;
      while (delay <= answer + 12) begin
        round++;
        prepare();
        start = zt_cycle;
        lookup(0, 0, victim + 64'h10, ACC_LOAD, PRIV_S, virt);
        while (zt_cycle - start < delay) wait_cycles(1);
        edit();
        send_fence(0, address_fence(0));
        quiet();
        release_held();
        check_new($sformatf("%s sent %0d cycles after the victim's lookup",
                            fence_text(address_fence(0)), delay));
        delay += (fine && delay + 1 >= last_read && delay < fine_last) ? 1 : 4;
      end
      zt_info($sformatf("%0d rounds", round));
    endtask
  endclass

  // HFENCE.GVMA by a guest-physical address inside a 64 KiB G-stage page that no walk used.
  // The walks fill the G-stage leaf TLB with the 64 KiB leaf, which the fence must remove at its
  // own size, so the next walk of another 4 KiB page in it reads the new leaf. +vs gives the VS
  // page size over the 64 KiB G-stage pages.
  class zt_dir_napot_gvma extends zt_napot_test;
    localparam int unsigned ROUNDS = 6;
    zt_napot_layout layout;

    virtual function string name();
      return "dir_napot_gvma";
    endfunction

    static function zt_test_base make();
      zt_dir_napot_gvma test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      string vs_text = "4k";
      void'($value$plusargs("vs=%s", vs_text));
      make_contexts(16'h00A4, 14'h00A4);
      layout = new_layout(1'b1, size_arg(vs_text), SIZE_64K);
      gmap_pool_levels();
    endfunction

    function logic [63:0] fence_gpa(int unsigned r);
      unique case (r % 3)
        0: return layout.gpa_of(layout.va_base + 64'h5_A000);
        1: return layout.gpa_of(layout.va_base + 64'h5_0000);
        default: return layout.gpa_of(layout.va_base + 64'h5_FFF8);
      endcase
    endfunction

    virtual task run();
      zt_fence_t fence;
      logic [63:0] walked[$];
      logic [63:0] others[$];
      bit broadcast;
      int unsigned last_core;
      walked = '{layout.va_base + 64'h5_2000, layout.va_base + 64'h5_7000};
      others = '{layout.va_base + 64'h5_9000, layout.va_base + 64'h5_F000};
      zt_info($sformatf("%s, HFENCE.GVMA inside the 64 KiB G-stage page of %h", layout.text(),
                        walked[0]));
      for (int r = 0; r < ROUNDS; r++) begin
        broadcast = (r >= ROUNDS / 2);
        last_core = broadcast && cfg.cores > 1 ? 1 : 0;
        for (int c = 0; c <= last_core; c++) begin
          expect_answer_any(c, 0, walked[0]);
          expect_answer_any(c, 1, walked[1]);
        end
        quiet();
        hold(1'b1, walked);
        hold(1'b1, others);
        layout.move_gstage(PPN_W'(32'h2_0000));
        fence = make_fence(FENCE_HFENCE_GVMA, broadcast, 1'b1, fence_gpa(r), 1'b0, 0, r[0],
                           14'h00A4);
        zt_info($sformatf("round %0d: G-stage page moved, %s", r, fence_text(fence)));
        fence_wait(0, fence);
        release_held();
        for (int c = 0; c <= last_core; c++) begin
          expect_answer_any(c, 0, others[0]);
          expect_answer_any(c, 1, walked[0] + 64'h40);
          expect_answer_any(c, ITLB_PORT, walked[1] + 64'h80);
          expect_answer_any(c, 2, others[1] + 64'h18);
        end
        quiet();
      end
    endtask

    task expect_answer_any(int unsigned core, int unsigned port, logic [63:0] va);
      zt_rsp_kind_e kind;
      expect_page(core, port, va, 1'b1, layout.host_of(va), layout.text(), kind);
    endtask
  endclass

  // Every reserved use of N in each stage: N in a pointer PTE, N in a leaf above level 0, and
  // a level-0 leaf with N and PPN[3:0] other than 1000. A first-stage PTE, alone (V=0) or
  // nested, gives a page fault. A G-stage PTE of the final guest-physical address, nested or
  // with vsatp Bare, gives a guest-page fault with the page's GPA, and one that maps a VS
  // level-0 table gives an implicit guest-page fault with the GPA of the VS PTE. The reason is
  // reserved bits.
  class zt_dir_napot_reserved extends zt_napot_test;
    typedef enum int unsigned {
      STAGE_SINGLE,
      STAGE_VS,
      STAGE_G,
      STAGE_G_ONLY,
      STAGE_G_TABLE,
      STAGES
    } zt_stage_e;

    // Case 0 is the pointer, 1 the 2 MiB leaf, 2 to 17 the level-0 leaf with PPN[3:0] = case - 2
    localparam int unsigned CASES = 18;
    localparam logic [63:0] VA_BASE = 64'h10_0000_0000;
    localparam logic [63:0] GPA_BASE = 64'h2_0000_0000;
    localparam logic [PPN_W-1:0] HOST_BASE = 44'h300_0000;

    zt_ctx_t gonly_ctx;

    virtual function string name();
      return "dir_napot_reserved";
    endfunction

    static function zt_test_base make();
      zt_dir_napot_reserved test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function bit applies(int unsigned kind);
      return kind != 10;
    endfunction

    function logic [63:0] case_va(zt_stage_e stage, int unsigned kind);
      return VA_BASE + 64'(int'(stage) * CASES + kind) * 64'h20_0000 + 64'h3000;
    endfunction

    function logic [63:0] case_gpa(zt_stage_e stage, int unsigned kind);
      return GPA_BASE + 64'(int'(stage) * CASES + kind) * 64'h20_0000 + 64'h3000;
    endfunction

    function logic [PPN_W-1:0] case_host(zt_stage_e stage, int unsigned kind);
      return HOST_BASE + PPN_W'((int'(stage) * CASES + kind) * 512 + 3);
    endfunction

    // Write the bad PTE of one case into a table of the given root
    function void place(logic [PPN_W-1:0] root, logic [63:0] addr, logic [PPN_W-1:0] ppn,
                        logic [7:0] flags, int unsigned kind);
      logic [PA_W-1:0] pte_addr;
      unique case (kind)
        0: begin
          world.mem.set_pte(root, mode, addr, 0, leaf_pte(ppn, flags));
          pte_addr = world.mem.pte_addr(root, mode, addr, 1);
          world.mem.write64(pte_addr, world.mem.read64(pte_addr) | (64'd1 << BIT_N));
        end
        1: world.mem.set_pte(root, mode, addr, 1,
                             leaf_pte({ppn[PPN_W-1:9], 9'd0}, flags) | (64'd1 << BIT_N));
        default:
          world.mem.set_pte(root, mode, addr, 0,
                            leaf_pte({ppn[PPN_W-1:4], 4'(kind - 2)}, flags) | (64'd1 << BIT_N));
      endcase
    endfunction

    virtual function void build();
      zt_stage_e stage;
      make_contexts(16'h00A5, 14'h00A5);
      gonly_ctx = ctx;
      gonly_ctx.vsatp = '0;
      for (int k = 0; k < CASES; k++) begin
        if (!applies(k)) continue;
        stage = STAGE_SINGLE;
        place(space.satp.ppn, case_va(stage, k), case_host(stage, k), FLAGS_RWX, k);
        stage = STAGE_VS;
        place(guest.vsatp.ppn, case_va(stage, k), PPN_W'(case_gpa(stage, k) >> 12), FLAGS_RWX, k);
        world.mem.set_pte(guest.hgatp.ppn, mode, case_gpa(stage, k), 0,
                          leaf_pte(case_host(stage, k), FLAGS_G_RWX));
        stage = STAGE_G;
        world.mem.set_pte(guest.vsatp.ppn, mode, case_va(stage, k), 0,
                          leaf_pte(PPN_W'(case_gpa(stage, k) >> 12), FLAGS_RWX));
        place(guest.hgatp.ppn, case_gpa(stage, k), case_host(stage, k), FLAGS_G_RWX, k);
        stage = STAGE_G_ONLY;
        place(guest.hgatp.ppn, case_gpa(stage, k), case_host(stage, k), FLAGS_G_RWX, k);
        stage = STAGE_G_TABLE;
        world.mem.set_pte(guest.vsatp.ppn, mode, case_va(stage, k), 1,
                          pointer_pte(PPN_W'(case_gpa(stage, k) >> 12)));
        place(guest.hgatp.ppn, case_gpa(stage, k), case_host(stage, k), FLAGS_G_RW, k);
      end
      gmap_pool_levels();
    endfunction

    virtual task run();
      zt_stage_e stage;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_fault_t expected;
      zt_fault_t seen;
      logic [63:0] va;
      logic virt;
      for (int s = 0; s < STAGES; s++) begin
        stage = zt_stage_e'(s);
        virt = (stage != STAGE_SINGLE);
        use_ctx(0, (stage == STAGE_G_ONLY) ? gonly_ctx : ctx);
        wait_cycles(2);
        for (int k = 0; k < CASES; k++) begin
          if (!applies(k)) continue;
          va = (stage == STAGE_G_ONLY) ? case_gpa(stage, k) : case_va(stage, k);
          expected = '0;
          expected.exc = (stage == STAGE_SINGLE || stage == STAGE_VS) ? EXC_PAGE : EXC_GUEST_PAGE;
          expected.reason = RSN_RESERVED_BITS;
          if (stage == STAGE_G) expected.gpa = GPA_W'(case_gpa(stage, k) & ~64'hFFF);
          if (stage == STAGE_G_ONLY) expected.gpa = GPA_W'(va & ~64'hFFF);

          // the level-0 table's own PTE, read for the VA's index
          if (stage == STAGE_G_TABLE) begin
            expected.gpa = GPA_W'((case_gpa(stage, k) & ~64'hFFF) + 64'(va[20:12]) * 8);
            expected.implicit = 1'b1;
          end
          for (int pass = 0; pass < 2; pass++) begin
            lookup_wait(0, pass == 0 ? 0 : ITLB_PORT, va + 64'h40, pass == 0 ? ACC_LOAD : ACC_FETCH,
                        PRIV_S, rsp, miss, virt);
            seen = answer_fault(rsp, miss);
            zt_info($sformatf("%s case %0d at %h: %s", stage.name(), k, va, fault_text(seen)));
            require(same_fault(seen, expected),
                    $sformatf("%s case %0d at %h: seen %s, expected %s", stage.name(), k, va,
                              fault_text(seen), fault_text(expected)));
          end
          quiet();
        end
      end
    endtask
  endclass

  // Two misses to different 4 KiB pages of one 64 KiB page in one cycle take two miss-queue
  // entries and two walks, and both are answered with their own page. Every piece then hits,
  // and the ITLB is answered by the L2 without a read. +nested runs VS 64 KiB over G 64 KiB.
  class zt_dir_napot_two_misses extends zt_napot_test;
    zt_napot_layout layout;
    logic virt;

    virtual function string name();
      return "dir_napot_two_misses";
    endfunction

    static function zt_test_base make();
      zt_dir_napot_two_misses test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      virt = $test$plusargs("nested");
      make_contexts(16'h00A6, 14'h00A6);
      layout = new_layout(virt, SIZE_64K, SIZE_64K);
      gmap_pool_levels();
    endfunction

    virtual task run();
      logic [63:0] first;
      logic [63:0] second;
      logic [63:0] leaf[2];
      zt_lookup_rsp_t answers[2];
      longint unsigned counts[2];
      longint unsigned responses;
      longint unsigned limit;
      longint unsigned reads;
      bit leaf_read[2];
      zt_axi_ar_t ar;
      first = layout.va_base + 64'h5_3000;
      second = layout.va_base + 64'h5_9000;

      // first-stage leaves are never cached, so each walk reads its own
      leaf[0] = world.mem.pte_addr(layout.root, mode, first, 0);
      leaf[1] = world.mem.pte_addr(layout.root, mode, second, 0);
      zt_info($sformatf("%s: misses of %h and %h in one cycle", layout.text(), first, second));

      // both lookups in one cycle, then every read until both are answered
      counts[0] = env.answers[0][0];
      counts[1] = env.answers[0][1];
      lookup(0, 0, first + 64'h10, ACC_LOAD, PRIV_S, virt);
      lookup(0, 1, second + 64'h10, ACC_LOAD, PRIV_S, virt);
      while (env.answers[0][0] == counts[0] || env.answers[0][1] == counts[1]) wait_cycles(1);
      answers[0] = env.answered[0][0];
      answers[1] = env.answered[0][1];
      require(answers[0].kind == RSP_MISS && answers[1].kind == RSP_MISS &&
              answers[0].tag != answers[1].tag,
              $sformatf("lookups answered %s tag %0d and %s tag %0d, expected misses with two tags",
                        answers[0].kind.name(), answers[0].tag, answers[1].kind.name(),
                        answers[1].tag));
      responses = 0;
      limit = zt_cycle + 4000;
      while (env.sb.open_tags() != 0 && zt_cycle < limit) begin
        if (env.vif.dtlb_lsu_miss_rsp[0].valid) responses++;
        ar = env.vif.ptw_mem_ar[0];
        if (env.vif.ptw_mem_arvalid[0] && env.vif.mem_ptw_arready[0])
          for (int i = 0; i < 2; i++) if (ar.addr == leaf[i][PA_W-1:0]) leaf_read[i] = 1'b1;
        wait_cycles(1);
      end
      if (env.vif.dtlb_lsu_miss_rsp[0].valid) responses++;
      require(responses == 2, $sformatf("%0d miss responses, expected 2", responses));
      require(leaf_read[0] && leaf_read[1],
              $sformatf("leaf PTE of the first page read %0d, of the second %0d: two walks expected",
                        leaf_read[0], leaf_read[1]));
      quiet();

      // every piece hits on the DTLB, and the ITLB gets the page from the L2
      for (int piece = 0; piece < 16; piece++)
        expect_answer(0, piece % 3, layout.va_base + 64'h5_0000 + 64'(piece) * 64'h1000 + 64'h28,
                      virt, layout.host_of(layout.va_base + 64'h5_0000 + 64'(piece) * 64'h1000),
                      RSP_HIT, "piece of the 64 KiB page after two walks");
      reads = ar_reads(0);
      expect_answer(0, ITLB_PORT, layout.va_base + 64'h5_C040, virt,
                    layout.host_of(layout.va_base + 64'h5_C000), RSP_MISS,
                    "fetch of the 64 KiB page after two walks");
      require(ar_reads(0) == reads,
              $sformatf("fetch made %0d reads, the L2 holds the 64 KiB page", ar_reads(0) - reads));
    endtask
  endclass

  // A response that overlaps a stale L1 entry arrives in a cycle where that entry hits. The
  // pages are remapped without a fence, so the stale entry may still answer, but an answer that
  // is neither the old nor the new page (two entries' PPNs mixed) fails. The old and new frames
  // differ in bits that each lacks, so a mix of the two matches neither.
  //
  // Larger responses come from a miss of another page of the new page: a stale 4 KiB entry
  // under a new 64 KiB or 2 MiB page, and a stale 2 MiB entry under a new 1 GiB page, hit on
  // each DTLB port and on the ITLB. Smaller responses come from a store to a stale 2 MiB entry
  // with D clear, which the L1 treats as a miss, after the page was remapped as 64 KiB or
  // 4 KiB pages with D set. Loads on ports 0 and 1 hit the stale entry meanwhile. The ITLB has
  // no such miss of a held page, so it gets the larger cases only.
  class zt_dir_napot_double_hit extends zt_napot_test;
    typedef enum int unsigned {
      STALE_4K_NEW_64K,
      STALE_4K_NEW_2M,
      STALE_2M_NEW_1G,
      STALE_2M_NEW_64K,
      STALE_2M_NEW_4K,
      CASES
    } zt_case_e;

    int unsigned round;

    virtual function string name();
      return "dir_napot_double_hit";
    endfunction

    static function zt_test_base make();
      zt_dir_napot_double_hit test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      make_contexts(16'h00A7, 14'h00A7);
      cfg.mem_jitter = 0;
    endfunction

    function bit smaller(zt_case_e kind);
      return kind == STALE_2M_NEW_64K || kind == STALE_2M_NEW_4K;
    endfunction

    function logic [63:0] region(int unsigned index);
      return 64'h10_0000_0000 + 64'(index) * 64'h4000_0000;
    endfunction

    // 1 GiB-aligned frames, the old with bit 1 of the GiB number set and the new with bit 0
    function logic [PPN_W-1:0] old_frame(int unsigned index);
      return PPN_W'(32'h102 + 4 * index) << 18;
    endfunction

    function logic [PPN_W-1:0] new_frame(int unsigned index);
      return PPN_W'(32'h101 + 4 * index) << 18;
    endfunction

    // Stale page, the page whose miss brings the new one, and the old and new frames of the stale page
    task run_case(zt_case_e kind, int unsigned port);
      logic [PPN_W-1:0] root;
      logic [63:0] base;
      logic [63:0] stale;
      logic [63:0] other;
      logic [PPN_W-1:0] old_ppn;
      logic [PPN_W-1:0] new_ppn;
      logic [PPN_W-1:0] seen;
      int unsigned miss_port;
      int unsigned old_hits;
      int unsigned new_hits;
      int unsigned mixed;
      int unsigned after;
      longint unsigned limit;
      bit answered;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_access_e access;

      root = space.satp.ppn;
      base = region(round);
      access = access_of(port);

      // old mapping, and the stale entry on the port under test
      unique case (kind)
        STALE_4K_NEW_64K, STALE_4K_NEW_2M: begin
          for (int i = 0; i < 16; i++)
            put_page(world.mem, root, mode, base + 64'(i) * 64'h1000,
                     old_frame(round) + PPN_W'(i), SIZE_4K, FLAGS_RWX);
          stale = base + 64'h3000;
          old_ppn = old_frame(round) + PPN_W'(3);
        end
        STALE_2M_NEW_1G: begin
          put_page(world.mem, root, mode, base + 64'h20_0000, old_frame(round), SIZE_2M,
                   FLAGS_RWX);
          stale = base + 64'h20_3000;
          old_ppn = old_frame(round) + PPN_W'(3);
        end
        default: begin
          put_page(world.mem, root, mode, base, old_frame(round), SIZE_2M, FLAGS_RW_DCLEAR);
          stale = base + 64'h5_3000;
          old_ppn = old_frame(round) + PPN_W'(32'h53);
        end
      endcase
      lookup_wait(0, port, stale + 64'h8, smaller(kind) ? ACC_LOAD : access, PRIV_S, rsp, miss);
      require(answer_page(rsp, miss) == old_ppn,
              $sformatf("%s on %s: first lookup of %h answered page %h, expected %h", kind.name(),
                        port_text(port), stale, answer_page(rsp, miss), old_ppn));
      quiet();

      // remap without a fence, keeping the old answer allowed
      hold(1'b0, '{stale});
      unique case (kind)
        STALE_4K_NEW_64K: begin
          put_page(world.mem, root, mode, base, new_frame(round), SIZE_64K, FLAGS_RWX);
          other = base + 64'h9000;
          new_ppn = new_frame(round) + PPN_W'(3);
        end
        STALE_4K_NEW_2M: begin
          put_page(world.mem, root, mode, base, new_frame(round), SIZE_2M, FLAGS_RWX);
          other = base + 64'h10_0000;
          new_ppn = new_frame(round) + PPN_W'(3);
        end
        STALE_2M_NEW_1G: begin
          put_page(world.mem, root, mode, base, new_frame(round), SIZE_1G, FLAGS_RWX);
          other = base + 64'h1000_0000;
          new_ppn = new_frame(round) + PPN_W'(32'h203);
        end
        STALE_2M_NEW_64K: begin
          for (int piece = 0; piece < 32; piece++)
            put_page(world.mem, root, mode, base + 64'(piece) * NAPOT_BYTES,
                     new_frame(round) + PPN_W'(piece * 16), SIZE_64K, FLAGS_RWX);
          other = stale;
          new_ppn = new_frame(round) + PPN_W'(32'h53);
        end
        default: begin
          put_page(world.mem, root, mode, stale, new_frame(round) + PPN_W'(32'h53), SIZE_4K,
                   FLAGS_RWX);
          other = stale;
          new_ppn = new_frame(round) + PPN_W'(32'h53);
        end
      endcase

      // the miss, and a lookup of the stale page on the port in every cycle around its answer
      miss_port = smaller(kind) ? 2 : (port == ITLB_PORT) ? ITLB_PORT : (port == 0) ? 1 : 0;
      lookup(0, miss_port, other + 64'h100, access_of(miss_port));
      answered = 1'b0;
      after = 0;
      limit = zt_cycle + 3000;
      while (after < 8 && zt_cycle < limit) begin
        if (env.lsu[0].directed[port].size() == 0 && !answered)
          lookup(0, port, stale + 64'($urandom_range(511) * 8), smaller(kind) ? ACC_LOAD : access);
        wait_cycles(1);
        rsp = env.last_rsp[0][port];
        if (rsp.valid && rsp.kind == RSP_HIT) begin
          seen = rsp.pa[PA_W-1:12];
          if (seen == old_ppn) old_hits++;
          else if (seen == new_ppn) new_hits++;
          else begin
            mixed++;
            zt_error($sformatf("%s on %s: hit of %h answered page %h, neither old %h nor new %h",
                               kind.name(), port_text(port), stale, seen, old_ppn, new_ppn));
          end
        end
        if (env.vif.dtlb_lsu_miss_rsp[0].valid || env.vif.itlb_ifu_miss_rsp[0].valid)
          answered = 1'b1;
        if (answered) after++;
      end
      quiet();

      // the fill removed the stale entry
      expect_answer(0, port, stale + 64'h10, 1'b0, new_ppn, RSP_HIT,
                    $sformatf("%s on %s, after the fill", kind.name(), port_text(port)));
      zt_info($sformatf("%s on %s: %0d old hits, %0d new hits, %0d mixed", kind.name(),
                        port_text(port), old_hits, new_hits, mixed));
      require(old_hits != 0 && new_hits != 0,
              $sformatf("%s on %s: %0d old and %0d new hits, the stream did not cross the fill",
                        kind.name(), port_text(port), old_hits, new_hits));
      fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0));
      release_held();
      round++;
    endtask

    virtual task run();
      zt_case_e kind;
      for (int k = 0; k < CASES; k++) begin
        kind = zt_case_e'(k);
        for (int port = 0; port < LOOKUP_PORTS; port++) begin
          if (smaller(kind) && (port == 2 || port == ITLB_PORT)) continue;
          run_case(kind, port);
        end
      end
      zt_info($sformatf("%0d cases", round));
    endtask
  endclass

  // ITLB next-page hints at the end of a 64 KiB and of a 2 MiB page, each followed by 4 KiB
  // pages. The hint must ask for the page's base plus its size, so the 4 KiB page right after
  // the large page hits once the hint is done, and the 4 KiB page at the fetch's VA plus the
  // size is still unknown to the ITLB.
  class zt_dir_napot_hint extends zt_napot_test;
    localparam logic [63:0] SMALL_BASE = 64'h10_0000_0000;
    localparam logic [63:0] LARGE_BASE = 64'h10_4000_0000;
    localparam logic [PPN_W-1:0] HOST = 44'h400_0000;

    virtual function string name();
      return "dir_napot_hint";
    endfunction

    static function zt_test_base make();
      zt_dir_napot_hint test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function logic [63:0] page_base(int unsigned which);
      return which ? LARGE_BASE : SMALL_BASE;
    endfunction

    function zt_size_e page_size(int unsigned which);
      return which ? SIZE_2M : SIZE_64K;
    endfunction

    function logic [PPN_W-1:0] large_ppn(int unsigned which);
      return HOST + PPN_W'(which * 32'h1_0000);
    endfunction

    function logic [PPN_W-1:0] small_ppn(int unsigned which, int unsigned page);
      return HOST + PPN_W'(which * 32'h1_0000 + 32'h8000 + page);
    endfunction

    // The large page, then as many 4 KiB pages as it holds
    virtual function void build();
      logic [63:0] after;
      make_contexts(16'h00A8, 14'h00A8);
      for (int which = 0; which < 2; which++) begin
        put_page(world.mem, space.satp.ppn, mode, page_base(which), large_ppn(which),
                 page_size(which), FLAGS_RWX);
        after = page_base(which) + page_bytes(page_size(which));
        for (int page = 0; page < int'(page_bytes(page_size(which)) >> 12); page++)
          put_page(world.mem, space.satp.ppn, mode, after + 64'(page) * 64'h1000,
                   small_ppn(which, page), SIZE_4K, FLAGS_RWX);
      end
      cfg.mem_jitter = 0;
    endfunction

    virtual task run();
      logic [63:0] base;
      logic [63:0] bytes;
      logic [63:0] tail;
      logic [PPN_W-1:0] ppn;
      for (int which = 0; which < 2; which++) begin
        base = page_base(which);
        bytes = page_bytes(page_size(which));
        tail = base + bytes - 64'h40;
        zt_info($sformatf("%s page at %h, 4 KiB pages from %h", size_text(page_size(which)), base,
                          base + bytes));
        ppn = large_ppn(which) + PPN_W'(5);
        expect_answer(0, ITLB_PORT, base + 64'h5020, 1'b0, ppn, RSP_MISS, "first fetch");
        quiet();
        ppn = large_ppn(which) + PPN_W'((bytes - 64'h1000) >> 12);
        for (int offset = 0; offset < 64; offset += 16)
          expect_answer(0, ITLB_PORT, tail + 64'(offset), 1'b0, ppn, RSP_HIT,
                        "fetch in the last 64 bytes");
        wait_cycles(300);
        quiet();
        expect_answer(0, ITLB_PORT, base + bytes + 64'h20, 1'b0, small_ppn(which, 0), RSP_HIT,
                      $sformatf("fetch of the page after the %s page, asked for by the hint",
                                size_text(page_size(which))));
        expect_answer(0, ITLB_PORT, tail + bytes, 1'b0,
                      small_ppn(which, int'((bytes - 64'h1000) >> 12)), RSP_MISS,
                      "fetch of the page at the hinting VA plus the page size");
        quiet();
      end
    endtask
  endclass

  // Broadcasts that cover 64 KiB entries, replayed from the sleep queue of a core asleep in RET
  // and delivered to an awake core. Both cores hold the fenced translation and, where the fence
  // leaves it, a neighbour 64 KiB page in their L1s. After the wake the fenced page must miss
  // and give the new page, and the neighbour must still hit.
  class zt_pwr_napot_replay extends zt_napot_test;
    localparam int unsigned ROUNDS = 4;

    virtual function string name();
      return "pwr_napot_replay";
    endfunction

    static function zt_test_base make();
      zt_pwr_napot_replay test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      if (cfg.cores < 3) $fatal(1, "%s needs 3 cores, this build has %0d", name(), cfg.cores);
      make_contexts(16'h00A9, 14'h00A9);
      void'(new_layout(1'b0, SIZE_64K, SIZE_4K));
      void'(new_layout(1'b1, SIZE_64K, SIZE_64K));
      void'(new_layout(1'b1, SIZE_2M, SIZE_64K));
      void'(new_layout(1'b1, SIZE_4K, SIZE_64K));
      gmap_pool_levels();
    endfunction

    function zt_fence_t round_fence(int unsigned round);
      zt_napot_layout layout;
      layout = layouts[round];
      unique case (round)
        0: return make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, layout.va_base + 64'h5_A000, 1'b1,
                             16'h00A9);
        1: return make_fence(FENCE_HFENCE_VVMA, 1'b1, 1'b1, layout.va_base + 64'h5_A000, 1'b1,
                             16'h00A9, 1'b1, 14'h00A9);
        2: return make_fence(FENCE_HFENCE_VVMA, 1'b1, 1'b1, layout.va_base, 1'b0, 0, 1'b1,
                             14'h00A9);
        default: return make_fence(FENCE_HFENCE_GVMA, 1'b1, 1'b1,
                                   layout.gpa_of(layout.va_base + 64'h5_A000), 1'b0, 0, 1'b1,
                                   14'h00A9);
      endcase
    endfunction

    task sleep_ret(int unsigned core);
      longint unsigned count;
      longint unsigned limit;
      count = ctl(core).answers;
      ctl(core).sleep(PWR_RET, 1);
      limit = zt_cycle + cfg.watchdog;
      while (ctl(core).answers == count || ctl(core).phase != 0) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: core %0d power request not finished", core);
        wait_cycles(1);
      end
      if (!ctl(core).last_accept) $fatal(1, "core %0d RET request was not accepted", core);
    endtask

    virtual task run();
      zt_napot_layout layout;
      zt_fence_t fence;
      logic [63:0] victim;
      logic [63:0] neighbour;
      bit has_neighbour;
      set_prefetch(1'b0);
      ctl(1).auto_wake = 1'b0;
      for (int round = 0; round < ROUNDS; round++) begin
        layout = layouts[round];
        fence = round_fence(round);
        victim = layout.va_base + 64'h5_3000;
        neighbour = layout.va_base + 64'h9_3000;
        has_neighbour = (round < 2);
        zt_info($sformatf("round %0d: %s, %s", round, layout.text(), fence_text(fence)));

        // both cores hold the pages
        for (int c = 1; c <= 2; c++) begin
          lookup_all_ports(c, victim + 64'h10, layout.virt);
          if (has_neighbour) lookup_all_ports(c, neighbour + 64'h10, layout.virt);
        end
        quiet();

        // edit and broadcast while core 1 sleeps
        sleep_ret(1);
        keep(layout.virt, '{victim, neighbour});
        if (round == ROUNDS - 1) layout.move_gstage(PPN_W'(32'h2_0000));
        else layout.link(1 - layout.linked);
        fence_wait(0, fence);
        wake_wait(1);

        // the fenced page misses, the neighbour hits its old page
        for (int c = 1; c <= 2; c++) begin
          expect_answer(c, 0, victim + 64'h28, layout.virt, layout.host_of(victim), RSP_MISS,
                        $sformatf("core %0d after %s", c, fence_text(fence)));
          expect_answer(c, ITLB_PORT, victim + 64'h68, layout.virt, layout.host_of(victim),
                        RSP_MISS, $sformatf("core %0d after %s", c, fence_text(fence)));
          if (has_neighbour)
            expect_answer(c, 1, neighbour + 64'h28, layout.virt,
                          layout.host_of(neighbour, 1 - int'(layout.linked)), RSP_HIT,
                          $sformatf("core %0d neighbour after %s", c, fence_text(fence)));
          quiet();
        end
      end
    endtask
  endclass

  // Walker throughput with the guest's 4 KiB pages over 64 KiB G-stage pages, a figure beside
  // the target that zt_target_test measures over 2 MiB G-stage pages. The G-stage leaf TLB must
  // hold the 64 KiB leaves, or every walk reads the G stage for its final address.
  class zt_walk_throughput_napot extends zt_target_test;
    localparam int unsigned TARGET = 8;

    virtual function string name();
      return "walk_throughput_napot";
    endfunction

    static function zt_test_base make();
      zt_walk_throughput_napot test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      logic [3:0] mode;
      void'($value$plusargs("window=%d", window));
      void'($value$plusargs("warm=%d", warm_cycles));
      cfg.max_cycles = 4 * (warm_cycles + window) + 200000;
      mode = $test$plusargs("sv48") ? MODE_SV48 : MODE_SV39;
      guest = new_guest(mode, mode, 16'h0062, 14'h0062);
      for (int unsigned i = 0; i < REGION_PAGES; i++)
        world.mem.set_pte(guest.vsatp.ppn, mode, GUEST_VA + 64'(i) * 64'h1000, 0,
                          leaf_pte(GUEST_GPN + PPN_W'(i), FLAGS_RW));
      for (int unsigned j = 0; j < REGION_PAGES / 16; j++)
        put_page(world.mem, guest.hgatp.ppn, mode, {8'd0, GUEST_GPN + PPN_W'(j * 16), 12'd0},
                 HOST_PPN + PPN_W'(j * 16), SIZE_64K, FLAGS_G_RW);
      for (int unsigned page = 0; page < POOL_PAGES; page += PAGES_2M)
        world.mem.set_pte(guest.hgatp.ppn, mode, {8'd0, POOL_BASE + PPN_W'(page), 12'd0}, 1,
                          leaf_pte(POOL_BASE + PPN_W'(page), FLAGS_G_RW));
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, guest_ctx(guest));
      zt_info($sformatf("guest %s over %s, %0d pages of 4 KiB over 64 KiB G-stage pages, memory latency %0d",
                        mode_text(mode, 1'b0), mode_text(mode, 1'b1), REGION_PAGES,
                        cfg.mem_latency));
    endfunction

    virtual task run();
      zt_window_t result;
      longint unsigned worst;
      zt_info($sformatf("warm-up for %0d cycles", warm_cycles));
      saturate(warm_cycles);
      measure(window, result);
      drop_lookups();
      wait_idle();
      worst = report(result, "walk_throughput_napot");
      $display("FIGURE walk_throughput_napot slowest slice %s walks per 100 cycles, target %0d (over 2 MiB G-stage pages)",
               hundredths(worst), TARGET);
    endtask
  endclass

endpackage
