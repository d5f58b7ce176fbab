// Directed tests of misses, walks and fills

package zt_dir_walk;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;

  // DR-15: a load and a store miss to one new page share one walk
  class zt_dir_one_walk extends zt_dir_test;
    virtual function string name();
      return "dir_one_walk";
    endfunction

    static function zt_test_base make();
      zt_dir_one_walk test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space space;
      zt_ref_result_t result;
      longint unsigned reads_before;
      longint unsigned reads;
      int unsigned gaps[8] = '{0, 0, 1, 2, 3, 5, 8, 13};
      logic [63:0] va;

      space = new_space(MODE_SV39, 16'h0021);
      for (int i = 0; i < 8; i++)
        void'(map_page(space, 64'h10_0000_0000 + 64'(i) * 64'h4000_0000, PPN_W'(32'h30_0000 + i)));
      void'(map_page(space, 64'h20_0000_0000, PPN_W'(32'h40_0000), SIZE_2M));
      use_ctx(0, plain_ctx(space), space);
      wait_cycles(2);

      // each page in its own 1 GiB region, so that every walk reads three levels
      foreach (gaps[i]) begin
        va = 64'h10_0000_0000 + 64'(i) * 64'h4000_0000 + 64'h123;
        result = expect_now(0, va);
        reads_before = ar_reads(0);
        lookup(0, 0, va, ACC_LOAD);
        if (i % 2 == 1) lookup(0, ITLB_PORT, va, ACC_FETCH);
        if (gaps[i] != 0) wait_cycles(gaps[i]);
        lookup(0, 2, va + 8, ACC_STORE);
        lookup(0, 1, va + 16, ACC_LOAD);
        settle();
        reads = ar_reads(0) - reads_before;
        zt_info($sformatf("page %h: load and store %0d cycles apart made %0d reads, a walk %0d",
                          va, gaps[i], reads, result.reads));
        require(reads != 0, $sformatf("no walker read for the new page %h", va));
        require(reads <= longint'(result.reads),
                $sformatf("load and store %0d cycles apart to page %h made %0d reads, a walk %0d",
                          gaps[i], va, reads, result.reads));
      end

      // two 4 KiB pages of one 2 MiB page must answer alike
      lookup(0, 0, 64'h20_0000_0040, ACC_LOAD);
      lookup(0, 1, 64'h20_0000_5040, ACC_LOAD);
      lookup(0, 2, 64'h20_0001_0040, ACC_STORE);
      settle();
      for (int n = 0; n < 8; n++)
        lookup(0, n % 3, 64'h20_0000_0000 + 64'(n) * 64'h1_1000, ACC_LOAD);
      settle();
    endtask
  endclass

  // DR-14: lookups of a page on every port around the cycle its fill arrives
  class zt_dir_fill_arrival extends zt_dir_test;
    virtual function string name();
      return "dir_fill_arrival";
    endfunction

    static function zt_test_base make();
      zt_dir_fill_arrival test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space space;
      logic [63:0] page_va;
      logic [63:0] other_va;
      cfg.mem_jitter = 6;
      space = new_space(MODE_SV39, 16'h0014);
      for (int i = 0; i < 64; i++)
        void'(map_page(space, 64'h10_0000_0000 + 64'(i) * 64'h1000, PPN_W'(32'h31_0000 + i * 3)));
      use_ctx(0, plain_ctx(space), space);
      wait_cycles(2);

      // one page at a time, every port asking for it every cycle until well after the fill
      for (int k = 0; k < 16; k++) begin
        page_va = 64'h10_0000_0000 + 64'(k) * 64'h1000;
        zt_info($sformatf("page %h looked up on every port for 220 cycles", page_va));
        for (int n = 0; n < 220; n++) begin
          lookup(0, 0, page_va + 64'(n * 8), ACC_LOAD);
          lookup(0, 2, page_va + 64'(n * 8), ACC_STORE);
          lookup(0, ITLB_PORT, page_va + 64'(n * 4 % 2048), ACC_FETCH);

          // port 1 mixes the page with new pages, so that freed tags are taken again at once
          other_va = 64'h10_0000_0000 + 64'(16 + (k * 3 + n / 40) % 48) * 64'h1000;
          lookup(0, 1, (n % 4 == 0) ? other_va : page_va + 64'(n * 8), ACC_LOAD);
        end
        settle();
      end
    endtask
  endclass

  // DR-2: a store to a page whose D bit is clear, held only in the L2, and then set
  class zt_dir_dirty_l2 extends zt_dir_test;
    virtual function string name();
      return "dir_dirty_l2";
    endfunction

    static function zt_test_base make();
      zt_dir_dirty_l2 test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space space;
      zt_page page;
      zt_ref_result_t result;
      longint unsigned reads_before;
      logic [63:0] va;
      space = new_space(MODE_SV39, 16'h0031);
      use_ctx(0, plain_ctx(space), space);
      for (int i = 0; i < 4; i++) begin
        va = 64'h10_0000_0000 + 64'(i) * 64'h20_0000;
        page = map_page(space, va, PPN_W'(32'h32_0000 + i), SIZE_4K, 8'h4F);
        wait_cycles(2);

        // fetch fills the ITLB and the L2 but not the DTLB
        lookup(0, ITLB_PORT, va + 64'h100, ACC_FETCH);
        settle();
        if (i % 2 == 1) begin
          lookup(0, 0, va + 64'h200, ACC_LOAD);
          settle();
        end
        reads_before = ar_reads(0);
        lookup(0, 2, va + 64'h300, ACC_STORE);
        settle();
        result = expect_now(0, va + 64'h300, ACC_STORE);
        require(result.fault.reason == RSN_D_CLEAR, "model gives no D-clear fault");
        require(ar_reads(0) > reads_before,
                $sformatf("store to D-clear page %h%s answered without a walk", va,
                          (i % 2 == 1) ? " held in the DTLB" : " held in the L2"));

        // set D without a fence: the next store walks again and succeeds
        page.flags = 8'hCF;
        world.write_leaf(space, page);
        reads_before = ar_reads(0);
        lookup(0, 2, va + 64'h308, ACC_STORE);
        settle();
        require(ar_reads(0) > reads_before,
                $sformatf("store after D was set at %h did not walk", va));
        lookup(0, 2, va + 64'h310, ACC_STORE);
        lookup(0, 0, va + 64'h310, ACC_LOAD);
        settle();
      end
    endtask
  endclass

  // DR-2: load then store to a guest page that the G stage maps read-only
  class zt_dir_guest_ro extends zt_dir_test;
    virtual function string name();
      return "dir_guest_ro";
    endfunction

    static function zt_test_base make();
      zt_dir_guest_ro test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_satp_t vsatp;
      zt_hgatp_t hgatp;
      zt_ctx_t ctx;
      logic [63:0] va;
      logic [63:0] gpa;
      vsatp = world.mem.new_root(MODE_SV39, 16'h0005);
      hgatp = world.mem.new_groot(MODE_SV39, 14'h0011);
      for (int i = 0; i < 4; i++) begin
        va = 64'h4000_0000 + 64'(i) * 64'h1000;
        gpa = 64'h8000_0000 + 64'(i) * 64'h2_0000;
        world.mem.map(vsatp.ppn, MODE_SV39, va, gpa[55:12], SIZE_4K, FLAGS_RW, 2'd0);
        world.mem.gmap(hgatp.ppn, MODE_SV39, gpa, PPN_W'(32'h33_0000 + i), SIZE_4K,
                       (i < 2) ? FLAGS_G_RO : 8'h57, 2'd0);
      end
      world.mem.gmap_pool(hgatp.ppn, MODE_SV39);

      // nested first, then the G stage alone; +gonly skips the nested pass
      for (int pass = $test$plusargs("gonly") ? 1 : 0; pass < 2; pass++) begin
        ctx = '0;
        ctx.vsatp = (pass == 0) ? vsatp : '0;
        ctx.hgatp = hgatp;
        use_ctx(0, ctx);
        wait_cycles(2);
        zt_info($sformatf("%s: load then store to G read-only and G D-clear pages",
                          (pass == 0) ? "nested" : "G stage only"));
        for (int i = 0; i < 4; i++) begin
          va = (pass == 0) ? 64'h4000_0000 + 64'(i) * 64'h1000 :
              64'h8000_0000 + 64'(i) * 64'h2_0000;
          lookup(0, 0, va + 64'h40, ACC_LOAD, PRIV_S, 1'b1);
          settle();
          lookup(0, 2, va + 64'h48, ACC_STORE, PRIV_S, 1'b1);
          settle();
          lookup(0, 2, va + 64'h50, ACC_STORE, PRIV_U, 1'b1);
          lookup(0, 1, va + 64'h58, ACC_LOAD, PRIV_U, 1'b1);
          settle();
        end
      end
    endtask
  endclass

  // Second review case 5: old 4 KiB and new 2 MiB entries over one page without a fence
  class zt_dir_overlap extends zt_dir_test;
    virtual function string name();
      return "dir_overlap";
    endfunction

    static function zt_test_base make();
      zt_dir_overlap test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Ask for one address on ports 1 and 2 for a while, to meet the fill's arrival cycle
    function void hammer(logic [63:0] va, int unsigned cycles);
      for (int n = 0; n < cycles; n++) begin
        lookup(0, 1, va + 64'(n * 8 % 4096), ACC_LOAD);
        lookup(0, 2, va + 64'(n * 8 % 4096), ACC_STORE);
      end
    endfunction

    virtual task run();
      zt_space space;
      zt_page old_page;
      zt_page new_page;
      logic [63:0] base;
      space = new_space(MODE_SV39, 16'h0055);
      use_ctx(0, plain_ctx(space), space);
      for (int i = 0; i < 4; i++) begin
        base = 64'h4000_0000 + 64'(i) * 64'h20_0000;

        // 4 KiB page 1 of the region, held in the DTLB
        old_page = map_page(space, base + 64'h1000, PPN_W'(32'h8_0011 + i * 32'h100));
        wait_cycles(2);
        lookup(0, 0, base + 64'h1010, ACC_LOAD);
        settle();

        // replace the table by a 2 MiB leaf and miss on another page of it
        env.sb.snapshot(space, old_page);
        new_page = new(base, SIZE_2M);
        new_page.ppn = PPN_W'(32'h9_0200 + i * 32'h200);
        new_page.flags = FLAGS_RWX;
        new_page.pbmt = 2'd0;
        world.write_leaf(space, new_page);
        zt_info($sformatf("region %h: 4 KiB entry at PPN %h, now a 2 MiB leaf at PPN %h", base,
                          old_page.ppn, new_page.ppn));
        lookup(0, 0, base + 64'h5010, ACC_LOAD);
        hammer(base + 64'h1000, 200);
        settle();
        hammer(base + 64'h1000, 8);
        settle();
      end

      // a D-clear entry walked again after its PPN changed
      for (int i = 0; i < 4; i++) begin
        base = 64'h8000_0000 + 64'(i) * 64'h1000;
        old_page = map_page(space, base, PPN_W'(32'h8_0011 + i * 32'h20), SIZE_4K, FLAGS_RW_DCLEAR);
        wait_cycles(2);
        lookup(0, 0, base + 64'h10, ACC_LOAD);
        settle();
        env.sb.snapshot(space, old_page);
        old_page.ppn = PPN_W'(32'h8_0106 + i * 32'h40);
        old_page.flags = FLAGS_RW;
        world.write_leaf(space, old_page);
        lookup(0, 2, base + 64'h18, ACC_STORE);
        for (int n = 0; n < 200; n++) lookup(0, 1, base + 64'(n * 8 % 4096), ACC_LOAD);
        settle();
      end
    endtask
  endclass

  // DR-18: a covering fence starts at each cycle around the PMP/PMA answer of a walk's second
  // read, allowed and denied. The walker's issue checker asserts that no read is loaded for a
  // killed context, and the scoreboard that each miss is answered once, as the tables give it.
  class zt_dir_pmp_kill extends zt_dir_test;
    localparam int FIRST_OFFSET = -16;
    localparam int LAST_OFFSET = 4;
    localparam zt_asid_t ASID = 16'h0018;

    virtual function string name();
      return "dir_pmp_kill";
    endfunction

    static function zt_test_base make();
      zt_dir_pmp_kill test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Map one page in its own 1 GiB region, and deny the PTE of its second read when asked
    function logic [63:0] victim(zt_space space, int unsigned index, bit deny);
      logic [63:0] va;
      logic [PA_W-1:0] pte;
      va = 64'h08_0000_0000 + 64'(index) * 64'h4000_0000;
      void'(map_page(space, va, PPN_W'(32'h50_0000 + index)));
      pte = world.mem.pte_addr(space.satp.ppn, MODE_SV39, va, 1);
      if (deny) world.mem.add_pmp_deny(pte, pte + 7);
      return va;
    endfunction

    virtual task run();
      zt_space space;
      zt_fence_t fence;
      logic [63:0] va;
      longint unsigned start;
      longint unsigned done_count;
      int unsigned index;
      int unsigned checks_seen;
      int unsigned delay;

      space = new_space(MODE_SV39, ASID);
      use_ctx(0, plain_ctx(space), space);
      fence = make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b0, 0, 1'b1, ASID);
      wait_cycles(2);
      index = 0;
      for (int deny = 0; deny < 2; deny++) begin
        // Time the second check of an undisturbed walk
        va = victim(space, index++, deny);
        start = zt_cycle;
        lookup(0, 0, va + 64'h40, ACC_LOAD);
        checks_seen = 0;
        while (checks_seen < 2 && zt_cycle < start + 1000) begin
          wait_cycles(1);
          if (env.vif.ptw_pmp_req[0].valid) checks_seen++;
        end
        require(checks_seen == 2, "no second PMP/PMA check seen");
        delay = int'(zt_cycle - start);
        settle();
        zt_info($sformatf("%s second check %0d cycles after the lookup", deny ? "denied" : "allowed",
                          delay));

        // Fence at each cycle around it
        for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
          va = victim(space, index++, deny);
          done_count = env.fence[0].done_count;
          lookup(0, 0, va + 64'h40, ACC_LOAD);
          wait_cycles(delay + offset);
          send_fence(0, fence);
          while (env.fence[0].done_count == done_count) wait_cycles(1);
          settle();
        end
        zt_info($sformatf("%s check: fences sent from %0d cycles before it to %0d after",
                          deny ? "denied" : "allowed", -FIRST_OFFSET, LAST_OFFSET));
      end
    endtask
  endclass

endpackage
