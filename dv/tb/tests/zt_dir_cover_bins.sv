// Directed tests of the rarely sampled page-size bins

package zt_dir_cover_bins;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_napot_base::*;

  // G-stage leaf hits of 4 KiB, 64 KiB, 2 MiB and 1 GiB leaves for a guest with vsatp Bare.
  // Each leaf is walked once from cold. Each later round drops the TLB entries with an
  // HFENCE.VVMA, which leaves the G-stage leaf cache alone, and then walks another 4 KiB page of
  // the same leaf alone on core 0, on each lookup port in turn. That walk must be answered with
  // the leaf's page and without a read. +sv48 runs Sv48x4 in place of Sv39x4.
  class zt_dir_gleaf_sizes extends zt_napot_test;
    localparam int unsigned SIZES = 4;
    localparam int unsigned ROUNDS = 4;
    localparam logic [63:0] GPA_BASE = 64'h1_0000_0000;
    localparam logic [PPN_W-1:0] HOST_BASE = 44'h100_0000;
    localparam zt_vmid_t VMID = 14'h00B1;

    zt_ctx_t gonly_ctx;
    int unsigned leaf_hits;

    virtual function string name();
      return "dir_gleaf_sizes";
    endfunction

    static function zt_test_base make();
      zt_dir_gleaf_sizes test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function zt_size_e leaf_size(int unsigned index);
      unique case (index)
        0: return SIZE_4K;
        1: return SIZE_64K;
        2: return SIZE_2M;
        default: return SIZE_1G;
      endcase
    endfunction

    // Each leaf takes a 1 GiB guest-physical region and a 1 GiB host region of its own
    function logic [63:0] leaf_gpa(int unsigned index);
      return GPA_BASE + 64'(index) * 64'h4000_0000;
    endfunction

    function logic [PPN_W-1:0] leaf_host(int unsigned index);
      return HOST_BASE + PPN_W'(index) * PPN_W'(32'h4_0000);
    endfunction

    // 4 KiB page of a round inside the leaf, round 0 being the cold walk
    function logic [63:0] round_gpa(int unsigned index, int unsigned round);
      logic [63:0] step;
      unique case (leaf_size(index))
        SIZE_4K: step = 64'h0;
        SIZE_64K: step = 64'h3000;
        SIZE_2M: step = 64'h6_1000;
        default: step = 64'hC35_7000;
      endcase
      return leaf_gpa(index) + 64'(round) * step;
    endfunction

    function logic [PPN_W-1:0] host_page(int unsigned index, logic [63:0] gpa);
      return leaf_host(index) + PPN_W'((gpa - leaf_gpa(index)) >> 12);
    endfunction

    virtual function void build();
      mode = $test$plusargs("sv48") ? MODE_SV48 : MODE_SV39;
      make_contexts(16'h00B1, VMID);
      for (int i = 0; i < SIZES; i++)
        put_page(world.mem, guest.hgatp.ppn, mode, leaf_gpa(i), leaf_host(i), leaf_size(i),
                 FLAGS_G_RWX);
      gonly_ctx = ctx;
      gonly_ctx.vsatp = '0;
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, gonly_ctx);
    endfunction

    // One walk alone on core 0, with its page, its reads and the model's entry size checked
    task walk_page(int unsigned index, int unsigned round);
      zt_ref_result_t result;
      logic [63:0] gpa;
      int unsigned port;
      longint unsigned reads_before;
      longint unsigned reads;
      longint unsigned start;
      longint unsigned cycles;
      string what;
      port = round % LOOKUP_PORTS;
      gpa = round_gpa(index, round) + 64'h80 + 64'(8 * round);
      what = $sformatf("%s G-stage leaf, round %0d on %s", size_text(leaf_size(index)), round,
                       port_text(port));
      result = expect_now(0, gpa, access_of(port), PRIV_S, 1'b1);
      require(result.fault.exc == EXC_NONE && result.entry_valid &&
              result.entry.tag.size == leaf_size(index),
              $sformatf("%s: model gives %s, expected a %s entry", what,
                        world.model.describe(result), size_text(leaf_size(index))));
      reads_before = ar_reads(0);
      start = zt_cycle;
      expect_answer(0, port, gpa, 1'b1, host_page(index, gpa), RSP_MISS, what);
      cycles = zt_cycle - start;
      quiet();
      reads = ar_reads(0) - reads_before;
      zt_info($sformatf("%s: %h answered after %0d cycles with %0d reads, model %0d without walk caches",
                        what, gpa, cycles, reads, result.reads));
      if (round == 0) begin
        require(reads != 0 && reads <= result.reads,
                $sformatf("%s: cold walk of %h made %0d reads, expected 1 to %0d", what, gpa, reads,
                          result.reads));
      end else begin
        require(reads == 0,
                $sformatf("%s: walk of %h made %0d reads, expected a G-stage leaf hit", what, gpa,
                          reads));
        leaf_hits++;
      end
    endtask

    virtual task run();
      zt_fence_t fence;
      set_prefetch(1'b0);
      fence = make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b0, 0, 1'b0, 0, 1'b1, VMID);
      zt_info($sformatf("vsatp Bare over %s, G-stage leaves of 4K, 64K, 2M and 1G",
                        mode_text(mode, 1'b1)));
      quiet();
      for (int i = 0; i < SIZES; i++) begin
        walk_page(i, 0);
        for (int round = 1; round <= ROUNDS; round++) begin
          fence_wait(0, fence);
          quiet();
          walk_page(i, round);
        end
      end
      zt_info($sformatf("%0d G-stage leaf hits", leaf_hits));
    endtask
  endclass

  // Repeated hits of fractured 64 KiB entries on every DTLB port and on the ITLB: a VS 2 MiB
  // and a VS 1 GiB leaf, each over 64 KiB G-stage pages. One 64 KiB piece is walked on the
  // DTLB and then hit on every 4 KiB page from each port. The ITLB must walk the same piece
  // again, because the L2 never holds a fractured entry, and then hits every 4 KiB page of it.
  // Another piece of the VS leaf misses on both L1s.
  class zt_dir_fractured_hits extends zt_napot_test;
    localparam logic [63:0] PIECE = 64'h5_0000;
    localparam logic [63:0] OTHER_PIECE = 64'hB_0000;

    virtual function string name();
      return "dir_fractured_hits";
    endfunction

    static function zt_test_base make();
      zt_dir_fractured_hits test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      make_contexts(16'h00B2, 14'h00B2);
      void'(new_layout(1'b1, SIZE_2M, SIZE_64K));
      void'(new_layout(1'b1, SIZE_1G, SIZE_64K));
      gmap_pool_levels();
    endfunction

    task hit_piece(zt_napot_layout layout, int unsigned port);
      logic [63:0] va;
      for (int page = 0; page < 16; page++) begin
        va = layout.va_base + PIECE + 64'(page) * 64'h1000 + 64'(port) * 64'h100 + 64'h18;
        expect_answer(0, port, va, 1'b1, layout.host_of(va), RSP_HIT,
                      $sformatf("%s, 4 KiB page %0d of the fractured piece", layout.text(), page));
      end
    endtask

    virtual task run();
      zt_napot_layout layout;
      zt_ref_result_t result;
      logic [63:0] va;
      longint unsigned reads;
      set_prefetch(1'b0);
      quiet();
      foreach (layouts[i]) begin
        layout = layouts[i];
        va = layout.va_base + PIECE + 64'h3010;
        result = expect_now(0, va, ACC_LOAD, PRIV_S, 1'b1);
        require(result.fault.exc == EXC_NONE && result.entry.tag.size == SIZE_64K &&
                result.entry.leaf.vs_size == layout.vs_size,
                $sformatf("%s: model gives %s, expected a fractured 64 KiB entry", layout.text(),
                          world.model.describe(result)));
        zt_info($sformatf("%s: piece at %h", layout.text(), layout.va_base + PIECE));

        // walk on the DTLB, then hit from each DTLB port
        expect_answer(0, 0, va, 1'b1, layout.host_of(va), RSP_MISS,
                      $sformatf("%s, DTLB walk", layout.text()));
        quiet();
        for (int port = 0; port < DTLB_PORTS; port++) hit_piece(layout, port);

        // walk the same page on the ITLB, then hit from it
        reads = ar_reads(0);
        expect_answer(0, ITLB_PORT, va + 64'h30, 1'b1, layout.host_of(va), RSP_MISS,
                      $sformatf("%s, ITLB walk", layout.text()));
        require(ar_reads(0) != reads,
                $sformatf("%s: ITLB miss of a fractured page was answered without a read",
                          layout.text()));
        quiet();
        hit_piece(layout, ITLB_PORT);

        // another piece of the VS leaf is outside the entry
        va = layout.va_base + OTHER_PIECE + 64'h2028;
        expect_answer(0, 1, va, 1'b1, layout.host_of(va), RSP_MISS,
                      $sformatf("%s, other piece on the DTLB", layout.text()));
        quiet();
        expect_answer(0, ITLB_PORT, va + 64'h40, 1'b1, layout.host_of(va), RSP_MISS,
                      $sformatf("%s, other piece on the ITLB", layout.text()));
        quiet();
      end
    endtask
  endclass

  // Loads, stores and fetches through a 512 GiB page in Sv48. The page is walked on the store
  // port and then hit from each DTLB port at 16 places spread over it. The ITLB must walk it
  // again, because the L2 never holds a 512 GiB page, and then hits it at 16 places. +stage
  // gives the regime: v0 (satp Sv48), nested (VS 512 GiB over G 512 GiB in Sv48x4) or gonly
  // (vsatp Bare over a 512 GiB G-stage page). With vsatp Bare the ITLB walk may be answered by
  // the G-stage leaf cache without a read, so its reads are not checked there.
  class zt_dir_page_512g extends zt_napot_test;
    localparam logic [63:0] PAGE_BYTES = 64'h80_0000_0000;
    localparam logic [63:0] VA_BASE = 64'h100_0000_0000;
    localparam logic [63:0] GPA_BASE = 64'h200_0000_0000;
    localparam logic [PPN_W-1:0] HOST = 44'h1800_0000;

    string stage = "v0";
    logic virt;
    logic [63:0] base;

    virtual function string name();
      return "dir_page_512g";
    endfunction

    static function zt_test_base make();
      zt_dir_page_512g test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      void'($value$plusargs("stage=%s", stage));
      mode = MODE_SV48;
      make_contexts(16'h00B3, 14'h00B3);
      virt = (stage != "v0");
      base = (stage == "gonly") ? GPA_BASE : VA_BASE;
      unique case (stage)
        "v0": put_page(world.mem, space.satp.ppn, mode, VA_BASE, HOST, SIZE_512G, FLAGS_RWX);
        "nested": begin
          put_page(world.mem, guest.vsatp.ppn, mode, VA_BASE, PPN_W'(GPA_BASE >> 12), SIZE_512G,
                   FLAGS_RWX);
          put_page(world.mem, guest.hgatp.ppn, mode, GPA_BASE, HOST, SIZE_512G, FLAGS_G_RWX);
          gmap_pool_levels();
        end
        "gonly": begin
          put_page(world.mem, guest.hgatp.ppn, mode, GPA_BASE, HOST, SIZE_512G, FLAGS_G_RWX);
          ctx.vsatp = '0;
          for (int c = 0; c < cfg.cores; c++) use_ctx(c, ctx);
        end
        default: $fatal(1, "stage %s is not one of v0, nested and gonly", stage);
      endcase
    endfunction

    function logic [PPN_W-1:0] host_page(logic [63:0] va);
      return HOST + PPN_W'((va - base) >> 12);
    endfunction

    // Place n of a port, spread over the page and clear of the last 64 bytes of its 4 KiB page
    function logic [63:0] spread_va(int unsigned n, int unsigned port);
      logic [63:0] offset;
      offset = (64'(n * LOOKUP_PORTS + port + 1) * 64'h1F_3A5C_7000) & (PAGE_BYTES - 64'h1000);
      return base + offset + 64'h100 + 64'(port) * 64'h40;
    endfunction

    task hit_page(int unsigned port);
      logic [63:0] va;
      for (int n = 0; n < 16; n++) begin
        va = spread_va(n, port);
        expect_answer(0, port, va, virt, host_page(va), RSP_HIT,
                      $sformatf("%s 512 GiB page, place %0d", stage, n));
      end
    endtask

    virtual task run();
      zt_ref_result_t result;
      logic [63:0] va;
      longint unsigned reads;
      set_prefetch(1'b0);
      quiet();
      va = base + 64'h12_3456_7010;
      result = expect_now(0, va, ACC_STORE, PRIV_S, virt);
      require(result.fault.exc == EXC_NONE && result.entry.tag.size == SIZE_512G,
              $sformatf("%s: model gives %s, expected a 512 GiB entry", stage,
                        world.model.describe(result)));
      zt_info($sformatf("%s 512 GiB page at %h, host page %h", stage, base, HOST));

      // walk on the store port, then hit from each DTLB port
      expect_answer(0, 2, va, virt, host_page(va), RSP_MISS, $sformatf("%s store walk", stage));
      quiet();
      for (int port = 0; port < DTLB_PORTS; port++) hit_page(port);

      // walk on the ITLB, then hit from it
      reads = ar_reads(0);
      expect_answer(0, ITLB_PORT, va + 64'h30, virt, host_page(va), RSP_MISS,
                    $sformatf("%s fetch walk", stage));
      if (stage != "gonly")
        require(ar_reads(0) != reads,
                $sformatf("%s: ITLB miss of a 512 GiB page was answered without a read", stage));
      quiet();
      hit_page(ITLB_PORT);
    endtask
  endclass

endpackage
