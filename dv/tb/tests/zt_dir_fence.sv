// Directed fence tests

package zt_dir_fence;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;

  // Shootdown target of the requirements, for one single-address broadcast with four cores awake
  localparam int unsigned SHOOTDOWN_TARGET = 40;

  // Bound of an ASID-wide sweep: 256 sets alternating 1:1 with demand, plus the fixed steps
  localparam int unsigned SWEEP_BOUND = 2 * 256 + SHOOTDOWN_TARGET;

  // DR-1: a walk in flight across a satp switch to a reused ASID and SFENCE.VMA
  class zt_dir_asid_reuse extends zt_dir_test;
    virtual function string name();
      return "dir_asid_reuse";
    endfunction

    static function zt_test_base make();
      zt_dir_asid_reuse test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space old_space;
      zt_space new_space_;
      zt_fence_t fence;
      logic [63:0] va;
      int unsigned delays[8] = '{1, 5, 20, 45, 60, 90, 130, 2};
      old_space = new_space(MODE_SV39, 16'h0005);
      new_space_ = new_space(MODE_SV39, 16'h0005);
      map_reuse_pages(old_space, new_space_, 8, PPN_W'(32'h34_0000), PPN_W'(32'h35_0000));

      foreach (delays[i]) begin
        va = region_va(i);
        use_ctx(0, plain_ctx(old_space));
        wait_cycles(2);

        // a load, or a fetch whose next-page hint walks the following page
        if (i % 2 == 0) lookup(0, 0, va + 64'h80, ACC_LOAD);
        else lookup(0, ITLB_PORT, va + 64'hFC8, ACC_FETCH);
        wait_cycles(delays[i]);

        // switch to the new root with the same ASID, then fence
        use_ctx(0, plain_ctx(new_space_));
        unique case (i % 3)
          0: fence = make_fence(FENCE_SFENCE_VMA, 1'b0);
          1: fence = make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b0, 0, 1'b1, 16'h0005);
          default: fence = make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, va + 64'h1000, 1'b1, 16'h0005);
        endcase
        zt_info($sformatf("walk under the old root in flight for %0d cycles, then %s", delays[i],
                          fence_text(fence)));
        fence_wait(0, fence);

        // both pages must now come from the new root
        lookup_reuse_pages(0, va);
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0));
      end
    endtask
  endclass

  // Second review case 1: with every walker context busy, a miss under the old root waits for
  // a context across the satp switch and the fence. The case names WALK_CTX=2; with more
  // contexts the DTLB fills them and the waiting miss comes from the ITLB.
  class zt_dir_waiting_miss extends zt_dir_test;
    virtual function string name();
      return "dir_waiting_miss";
    endfunction

    static function zt_test_base make();
      zt_dir_waiting_miss test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      cfg.mem_latency = 120;
    endfunction

    function logic [63:0] page_va(int unsigned round, int unsigned index);
      return 64'h10_0000_0000 + 64'(round * 10 + index) * 64'h4000_0000;
    endfunction

    virtual task run();
      zt_space old_space;
      zt_space new_space_;
      int unsigned busy;
      busy = (cfg.walk_ctx < DTLB_MQ_DEPTH) ? cfg.walk_ctx : DTLB_MQ_DEPTH;
      zt_info($sformatf("WALK_CTX=%0d: %0d DTLB misses take the contexts, then misses wait",
                        cfg.walk_ctx, busy));
      old_space = new_space(MODE_SV39, 16'h0005);
      new_space_ = new_space(MODE_SV39, 16'h0005);
      for (int i = 0; i < 60; i++) begin
        void'(map_page(old_space, page_va(0, i), PPN_W'(32'h36_0000 + i)));
        void'(map_page(new_space_, page_va(0, i), PPN_W'(32'h37_0000 + i)));
      end

      for (int round = 0; round < 6; round++) begin
        use_ctx(0, plain_ctx(old_space));
        wait_cycles(2);

        // walks that take every context, then misses that must wait for one
        for (int k = 0; k < busy; k++) begin
          lookup(0, k % 2, page_va(round, k) + 64'h40, ACC_LOAD);
          if (k % 2 == 1) wait_cycles(1);
        end
        wait_cycles(2);
        lookup(0, ITLB_PORT, page_va(round, 8) + 64'h40, ACC_FETCH);
        if (busy < DTLB_MQ_DEPTH) lookup(0, 2, page_va(round, 9) + 64'h40, ACC_STORE);
        wait_cycles(4 + round * 3);
        use_ctx(0, plain_ctx(new_space_));
        fence_wait(0, (round % 2 == 0) ? make_fence(FENCE_SFENCE_VMA, 1'b0) :
                   make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b0, 0, 1'b1, 16'h0005));
        zt_info($sformatf("round %0d: fence done, loads under the new root", round));
        for (int k = 0; k < 10; k++) lookup_all_ports(0, page_va(round, k) + 64'h80);
        settle();
        for (int k = 0; k < 10; k++) lookup_all_ports(0, page_va(round, k) + 64'hC0);
        settle();
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0));
      end
    endtask
  endclass

  // Second review case 3: a DTLB miss that reads an L2 entry just before the fence clears it
  class zt_dir_drain_l2_hit extends zt_dir_test;
    virtual function string name();
      return "dir_drain_l2_hit";
    endfunction

    static function zt_test_base make();
      zt_dir_drain_l2_hit test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space space;
      zt_page page;
      zt_fence_t fence;
      logic [63:0] va;
      int offset;
      space = new_space(MODE_SV39, 16'h0033);
      use_ctx(0, plain_ctx(space), space);
      for (int k = 0; k < 30; k++) begin
        va = 64'h10_0000_0000 + 64'(k) * 64'h1000;
        page = map_page(space, va, PPN_W'(32'h38_0000 + k * 2));
        wait_cycles(2);

        // the fetch fills the ITLB and the L2, so the load below misses in the DTLB only
        lookup(0, ITLB_PORT, va + 64'h100, ACC_FETCH);
        settle();
        env.sb.snapshot(space, page);
        page.ppn = PPN_W'(32'h39_0000 + k * 2);
        world.write_leaf(space, page);

        // fence offset from the load, from 3 cycles before to 11 after
        offset = k % 15 - 3;
        unique case (k / 15)
          0: fence = make_fence(FENCE_SFENCE_VMA, 1'b0);
          default: fence = make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, va, 1'b1, 16'h0033);
        endcase
        if (k % 5 == 4) fence = make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b0, 0, 1'b1, 16'h0033);
        if (offset < 0) begin
          send_fence(0, fence);
          wait_cycles(-offset);
          lookup(0, 0, va + 64'h200, ACC_LOAD);
        end else begin
          lookup(0, 0, va + 64'h200, ACC_LOAD);
          if (offset != 0) wait_cycles(offset);
          send_fence(0, fence);
        end
        while (!env.fence[0].idle()) wait_cycles(1);
        lookup_all_ports(0, va + 64'h300);
        settle();
        lookup_all_ports(0, va + 64'h400);
        settle();
      end
    endtask
  endclass

  // DR-8: fence latency under sustained L2-hit traffic with fills queued
  class zt_dir_fence_under_hits extends zt_dir_test;
    localparam int unsigned PAGES = 160;
    zt_space space;

    virtual function string name();
      return "dir_fence_under_hits";
    endfunction

    static function zt_test_base make();
      zt_dir_fence_under_hits test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function logic [63:0] page_va(int unsigned index);
      return 64'h10_0000_0000 + 64'(index) * 64'h1000;
    endfunction

    // Queue DTLB lookups of random pages on every port of every core
    function void queue_traffic(int unsigned cycles);
      for (int c = 0; c < cfg.cores; c++)
        for (int n = 0; n < cycles; n++)
          for (int p = 0; p < DTLB_PORTS; p++)
            lookup(c, p, page_va($urandom_range(PAGES - 1)) + 64'($urandom_range(511) * 8),
                   (p == 2) ? ACC_STORE : ACC_LOAD);
    endfunction

    function void drop_traffic();
      for (int c = 0; c < cfg.cores; c++)
        for (int p = 0; p < DTLB_PORTS; p++) env.lsu[c].directed[p].delete();
    endfunction

    virtual task run();
      zt_fence_t fences[6];
      string names[6] = '{"local address", "local unfiltered", "local ASID", "broadcast address",
                          "broadcast unfiltered", "broadcast ASID"};
      longint unsigned worst[6];
      longint unsigned bound;
      space = new_space(MODE_SV39, 16'h0044);
      for (int i = 0; i < PAGES; i++) void'(map_page(space, page_va(i), PPN_W'(32'h3A_0000 + i)));
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, plain_ctx(space), space);
      wait_cycles(2);

      // warm the L2 of every slice with every page
      for (int i = 0; i < PAGES; i++)
        for (int c = 0; c < cfg.cores; c++) lookup(c, i % 2, page_va(i), ACC_LOAD);
      settle();
      zt_info("L2s warm, starting L2-hit traffic on every port");

      for (int round = 0; round < 3; round++) begin
        foreach (fences[f]) begin
          logic [63:0] va;
          va = page_va($urandom_range(PAGES - 1));
          unique case (f)
            0: fences[f] = make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, va, 1'b1, 16'h0044);
            1: fences[f] = make_fence(FENCE_SFENCE_VMA, 1'b0);
            2: fences[f] = make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b0, 0, 1'b1, 16'h0044);
            3: fences[f] = make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, va, 1'b1, 16'h0044);
            4: fences[f] = make_fence(FENCE_SFENCE_VMA, 1'b1);
            default: fences[f] = make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b0, 0, 1'b1, 16'h0044);
          endcase
          queue_traffic(1200);
          wait_cycles(150);
          fence_wait(round % cfg.cores, fences[f]);
          if (env.fence[round % cfg.cores].last_latency > worst[f])
            worst[f] = env.fence[round % cfg.cores].last_latency;
          zt_info($sformatf("%s fence under L2-hit traffic took %0d cycles", names[f],
                            env.fence[round % cfg.cores].last_latency));
          drop_traffic();
          settle();
        end
      end
      foreach (worst[f]) begin
        bound = (f == 2 || f == 5) ? SWEEP_BOUND : SHOOTDOWN_TARGET;
        $display("FIGURE fence_under_hits %s %0d cycles bound %0d", names[f], worst[f], bound);
        require(worst[f] <= bound,
                $sformatf("%s fence under L2-hit traffic took %0d cycles, bound %0d", names[f],
                          worst[f], bound));
      end
    endtask
  endclass

  // DR-10: a burst of broadcasts for one ASID while another ASID's walks keep completing
  class zt_dir_bcast_burst extends zt_dir_test;
    localparam int unsigned PAGES = 2048;
    localparam int unsigned WINDOW = 1500;

    virtual function string name();
      return "dir_bcast_burst";
    endfunction

    static function zt_test_base make();
      zt_dir_bcast_burst test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // One new page every four cycles on each core, so that every lookup needs a walk
    function void queue_misses(int unsigned first, int unsigned count);
      for (int c = 0; c < cfg.cores; c++)
        for (int n = 0; n < count; n++) begin
          lookup(c, 0, 64'h10_0000_0000 + 64'((first + n) % PAGES) * 64'h1000 + 64'h10, ACC_LOAD);
          for (int gap = 0; gap < 3; gap++) env.lsu[c].directed[0].push_back('0);
        end
    endfunction

    function void drop_traffic();
      for (int c = 0; c < cfg.cores; c++) env.lsu[c].directed[0].delete();
    endfunction

    virtual task run();
      zt_space walked;
      zt_space fenced;
      longint unsigned start_rsps;
      longint unsigned baseline;
      longint unsigned during;
      longint unsigned started;
      longint unsigned burst_cycles;
      walked = new_space(MODE_SV39, 16'h00B0);
      fenced = new_space(MODE_SV39, 16'h00A0);
      for (int i = 0; i < PAGES; i++)
        void'(map_page(walked, 64'h10_0000_0000 + 64'(i) * 64'h1000, PPN_W'(32'h3C_0000 + i)));
      for (int i = 0; i < 64; i++)
        void'(map_page(fenced, 64'h20_0000_0000 + 64'(i) * 64'h1000, PPN_W'(32'h3D_0000 + i)));
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, plain_ctx(walked), walked);
      wait_cycles(2);

      // miss responses per window without fences
      queue_misses(0, WINDOW / 4 + 200);
      wait_cycles(200);
      start_rsps = env.sb.miss_rsps;
      wait_cycles(WINDOW);
      baseline = env.sb.miss_rsps - start_rsps;
      drop_traffic();
      settle();

      // the same traffic with eight single-address broadcasts for the other ASID from each core
      queue_misses(WINDOW / 4 + 200, 1200);
      wait_cycles(200);
      start_rsps = env.sb.miss_rsps;
      started = zt_cycle;
      for (int c = 0; c < cfg.cores; c++)
        for (int n = 0; n < 8; n++)
          send_fence(c, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1,
                                   64'h20_0000_0000 + 64'(n * 4 + c) * 64'h1000, 1'b1, 16'h00A0));
      for (int c = 0; c < cfg.cores; c++) while (!env.fence[c].idle()) wait_cycles(1);
      burst_cycles = zt_cycle - started;
      during = env.sb.miss_rsps - start_rsps;
      drop_traffic();
      settle();

      // compare rates per 1,000 cycles
      zt_info($sformatf("baseline %0d miss responses in %0d cycles, %0d during a burst of %0d",
                        baseline, WINDOW, during, burst_cycles));
      $display("FIGURE bcast_burst walks_per_1000 baseline %0d during_burst %0d",
               baseline * 1000 / WINDOW, (burst_cycles == 0) ? 0 : during * 1000 / burst_cycles);
      require(baseline != 0, "no walks completed without fences");
      require(during * WINDOW * 2 >= baseline * burst_cycles,
              "walks of another ASID fell below half their rate during the broadcast burst");
    endtask
  endclass

  // DR-7: HFENCE.GVMA broadcast with an address, four cores, V=1 entries held. The entries
  // come from first-stage walks with the G stage Bare, because HFENCE.GVMA covers every
  // combined entry of the VMID whatever its G stage. With +no_virt the slices hold V=0
  // entries instead, which measures the latency where V=1 walks are missing.
  class zt_dir_gvma_latency extends zt_dir_test;
    virtual function string name();
      return "dir_gvma_latency";
    endfunction

    static function zt_test_base make();
      zt_dir_gvma_latency test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_satp_t vsatp;
      zt_ctx_t ctx;
      longint unsigned worst;
      longint unsigned latency;
      logic [63:0] gpa;
      logic virt;
      if (cfg.cores != 4)
        zt_info($sformatf("note: the target is for four cores, this build has %0d", cfg.cores));
      virt = !$test$plusargs("no_virt");
      vsatp = world.mem.new_root(MODE_SV39, 16'h0003);
      for (int i = 0; i < 64; i++)
        world.mem.map(vsatp.ppn, MODE_SV39, 64'h8000_0000 + 64'(i) * 64'h1000,
                      PPN_W'(32'h3E_0000 + i), SIZE_4K, FLAGS_RWX, 2'd0);
      ctx = '0;
      if (virt) ctx.vsatp = vsatp;
      else ctx.satp = vsatp;
      ctx.hgatp.vmid = 14'h0007;
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, ctx);
      wait_cycles(2);

      worst = 0;
      for (int pass = 0; pass < 2; pass++) begin
        for (int c = 0; c < cfg.cores; c++) begin
          for (int n = 0; n < 3; n++) begin
            // hold V=1 entries in every L1 and L2, then shoot one guest page down
            for (int i = 0; i < 32; i++)
              for (int core = 0; core < cfg.cores; core++)
                lookup(core, i % 2, 64'h8000_0000 + 64'(i) * 64'h1000 + 64'h20, ACC_LOAD, PRIV_S,
                       virt);
            settle();
            gpa = 64'h3_E000_0000 + 64'($urandom_range(31)) * 64'h1000;

            // the second pass keeps V=1 hits running on every port during the fence
            if (pass == 1)
              for (int core = 0; core < cfg.cores; core++)
                for (int k = 0; k < 120; k++)
                  lookup(core, k % 3, 64'h8000_0000 + 64'($urandom_range(31)) * 64'h1000,
                         (k % 3 == 2) ? ACC_STORE : ACC_LOAD, PRIV_S, virt);
            fence_wait(c, make_fence(FENCE_HFENCE_GVMA, 1'b1, 1'b1, gpa, 1'b0, 0, 1'b1, 14'h0007));
            latency = env.fence[c].last_latency;
            zt_info($sformatf("HFENCE.GVMA broadcast from core %0d for GPA %h: %0d cycles", c, gpa,
                              latency));
            if (latency > worst) worst = latency;
            settle();

            // every core must walk again after the fence
            for (int core = 0; core < cfg.cores; core++)
              lookup(core, 0, 64'h8000_0000 + 64'h40, ACC_LOAD, PRIV_S, virt);
            settle();
          end
        end
      end
      $display("FIGURE gvma_bcast_latency %0d cycles target %0d", worst, SHOOTDOWN_TARGET);
      require(worst <= SHOOTDOWN_TARGET,
              $sformatf("HFENCE.GVMA broadcast took %0d cycles to sync done, target %0d", worst,
                        SHOOTDOWN_TARGET));
    endtask
  endclass

endpackage
