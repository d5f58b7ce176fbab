// Prefetcher tests

package zt_dir_pref;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_tb_pwr::*;
  import zt_dir_base::*;
  import zt_walk_base::*;

  // Prefetch targets of the requirements, in percent
  localparam int unsigned STRIDE_CUT_TARGET = 50;
  localparam int unsigned RANDOM_LOSS_TARGET = 5;

  // Page-stride streams over the walker target's guest. A demand miss counts as a demand walk
  // when the read of its page's first-stage leaf PTE is issued after the miss, because every
  // walk of a 4 KiB guest page reads that PTE and no walk cache holds leaves. A miss answered
  // without such a read was served by a prefetch walk, finished or under way. A walk that
  // started as a prefetch but reads the leaf after the miss counts as a demand walk here, so
  // the count is never below the walks that started with a demand waiting.
  virtual class zt_stream_test extends zt_target_test;
    int unsigned stream_pages = 400;
    int unsigned gap = 24;
    int unsigned depth = 4;
    longint unsigned walked[CORES_MAX];
    longint unsigned quick[CORES_MAX];
    longint unsigned first_hits[CORES_MAX];
    longint unsigned leaf_read_at[bit [63:0]];

    // One block of 1,024 pages per core and phase, kept out of the random streams
    function int unsigned stream_base(int unsigned phase, int unsigned core);
      return (phase * cfg.cores + core) * 1024;
    endfunction

    virtual function void build();
      super.build();
      cfg.max_cycles = 600000;
      for (int phase = 0; phase < 4; phase++)
        for (int c = 0; c < cfg.cores; c++) reserve(stream_base(phase, c), 1024);
    endfunction

    // Host address of the first-stage leaf PTE of a page; the pool is mapped at its own address
    function bit [63:0] leaf_key(int unsigned core, logic [63:0] va);
      logic [PA_W-1:0] addr;
      addr = world.mem.pte_addr(guest.vsatp.ppn, guest.vsatp.mode, va, 0);
      return {5'(core), 3'd0, addr};
    endfunction

    // Record the reads of this edge and sort its miss responses
    function void classify();
      zt_miss_rsp_t rsp;
      zt_axi_ar_t ar;
      bit [63:0] key;
      for (int c = 0; c < cfg.cores; c++) begin
        ar = env.vif.ptw_mem_ar[c];
        if (env.vif.ptw_mem_arvalid[c] && env.vif.mem_ptw_arready[c])
          leaf_read_at[{5'(c), 3'd0, ar.addr}] = zt_cycle + 1;
        rsp = env.vif.dtlb_lsu_miss_rsp[c];
        if (!rsp.valid || !env.sb.tag_open[c][0][rsp.tag]) continue;
        key = leaf_key(c, env.sb.tag_waiters[c][0][rsp.tag][0].req.va);
        if (leaf_read_at.exists(key) && leaf_read_at[key] + 1 >= env.sb.tag_since[c][0][rsp.tag])
          walked[c]++;
        else quick[c]++;
      end
    endfunction

    // A first lookup of a page may miss or fault, but never hit, because no demand has
    // filled an L1 with it
    function void check_first(int unsigned core, int unsigned port);
      if (env.answered[core][port].kind == RSP_HIT) begin
        first_hits[core]++;
        zt_error($sformatf("core %0d port %0d: first lookup of a page hit in the L1", core, port));
      end
    endfunction

    // Stream misses of a core still waiting for their answer
    function int unsigned open_misses(int unsigned core);
      int unsigned count;
      count = 0;
      for (int t = 0; t < DTLB_MQ_DEPTH; t++) count += env.sb.tag_open[core][0][t];
      return count;
    endfunction

    // Whether a core's stream may take its next page now: gap cycles after the last one, and
    // with fewer than depth misses open, as a core stalls when its loads wait
    function bit stream_ready(int unsigned core, longint unsigned last, int unsigned port);
      return zt_cycle >= last + gap && open_misses(core) < depth &&
          env.lsu[core].directed[port].size() == 0;
    endfunction

    // One page every gap cycles on port 0 of every core, each page looked up once
    task stream(int unsigned phase);
      int unsigned base[CORES_MAX];
      int unsigned next[CORES_MAX];
      longint unsigned last[CORES_MAX];
      bit running;
      for (int c = 0; c < cfg.cores; c++) begin
        base[c] = stream_base(phase, c);
        next[c] = 0;
        last[c] = zt_cycle + c * 5;
        walked[c] = 0;
        quick[c] = 0;
      end
      running = 1'b1;
      for (int unsigned n = 0; running; n++) begin
        running = 1'b0;
        for (int c = 0; c < cfg.cores; c++) begin
          if (next[c] < stream_pages && stream_ready(c, last[c], 0)) begin
            lookup(c, 0, page_va(base[c] + next[c]) + 64'h28, ACC_LOAD, PRIV_S, 1'b1);
            next[c]++;
            last[c] = zt_cycle;
          end
          if (next[c] < stream_pages) running = 1'b1;
        end
        wait_cycles(1);
        classify();
        stream_step(n);
      end
      while (!env.idle()) begin
        wait_cycles(1);
        classify();
      end
      wait_idle();
    endtask

    // Hook for tests that act while a stream runs
    virtual task stream_step(int unsigned cycle);
    endtask
  endclass

  // Demand walks of a page-stride stream with prefetch off and on
  class zt_pref_stride extends zt_stream_test;
    virtual function string name();
      return "pref_stride";
    endfunction

    static function zt_test_base make();
      zt_pref_stride test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      longint unsigned off[CORES_MAX];
      longint unsigned cut;
      longint unsigned worst;
      void'($value$plusargs("gap=%d", gap));
      worst = 100;
      for (int phase = 0; phase < 2; phase++) begin
        set_prefetch(phase == 1);
        saturate(warm_cycles / 2);
        drop_lookups();
        wait_idle();
        zt_info($sformatf("phase %0d: stream of %0d pages, one every %0d cycles, prefetch %s",
                          phase, stream_pages, gap, (phase == 1) ? "on" : "off"));
        stream(phase);
        for (int c = 0; c < cfg.cores; c++) begin
          zt_info($sformatf("core %0d prefetch %s: %0d demand walks, %0d misses answered without one",
                            c, (phase == 1) ? "on" : "off", walked[c], quick[c]));
          if (phase == 0) off[c] = walked[c];
        end
      end
      for (int c = 0; c < cfg.cores; c++) begin
        cut = (off[c] == 0 || walked[c] >= off[c]) ? 0 : 100 - walked[c] * 100 / off[c];
        if (cut < worst) worst = cut;
        $display("FIGURE pref_stride core %0d demand walks %0d off %0d on, cut %0d%% target %0d%%",
                 c, off[c], walked[c], cut, STRIDE_CUT_TARGET);
      end
      require(worst >= STRIDE_CUT_TARGET,
              $sformatf("prefetch cut demand walks of a page-stride stream by %0d%%, target %0d%%",
                        worst, STRIDE_CUT_TARGET));
    endtask
  endclass

  // Demand walk throughput of a random stream with prefetch off and on
  class zt_pref_random_rate extends zt_target_test;
    virtual function string name();
      return "pref_random_rate";
    endfunction

    static function zt_test_base make();
      zt_pref_random_rate test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_window_t result[2];
      longint unsigned rates[2];
      longint unsigned loss;
      longint unsigned worst;
      worst = 0;
      for (int phase = 0; phase < 2; phase++) begin
        set_prefetch(phase == 1);
        saturate(warm_cycles);
        measure(window, result[phase]);
        void'(report(result[phase], (phase == 1) ? "pref_random_on" : "pref_random_off"));
        drop_lookups();
        wait_idle();
      end
      for (int c = 0; c < cfg.cores; c++) begin
        rates[0] = rate(result[0], c);
        rates[1] = rate(result[1], c);
        loss = (rates[1] >= rates[0] || rates[0] == 0) ? 0 : (rates[0] - rates[1]) * 100 / rates[0];
        if (loss > worst) worst = loss;
        $display("FIGURE pref_random_rate core %0d %s off %s on walks per 100 cycles, loss %0d%% target at most %0d%%",
                 c, hundredths(rates[0]), hundredths(rates[1]), loss, RANDOM_LOSS_TARGET);
        require(rates[0] != 0, $sformatf("core %0d completed no walk with prefetch off", c));
      end
      require(worst <= RANDOM_LOSS_TARGET,
              $sformatf("prefetch cost %0d%% of demand walk throughput on a random stream, target at most %0d%%",
                        worst, RANDOM_LOSS_TARGET));
    endtask
  endclass

  // With prefetch on: no first lookup hits in an L1, no answer appears that no lookup asked
  // for, pages ahead of the streams fault silently, and covering fences race the prefetch
  // walks of pages ahead of the streams
  class zt_pref_invariants extends zt_stream_test;
    longint unsigned edits;
    longint unsigned last_edit;
    int unsigned edit_gap = 1500;
    int unsigned base[CORES_MAX];
    int unsigned next[CORES_MAX];

    virtual function string name();
      return "pref_invariants";
    endfunction

    static function zt_test_base make();
      zt_pref_invariants test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());


    // Move a page a few pages ahead of a stream, or make it invalid, then fence it
    virtual task stream_step(int unsigned cycle);
      int unsigned core;
      int unsigned page;
      zt_fence_t fence;
      logic [63:0] va;
      // leave walks time to finish, because every covering fence restarts them
      if (zt_cycle < last_edit + edit_gap || cycle % 97 != 50) return;
      core = $urandom_range(cfg.cores - 1);
      if (!env.fence[core].idle()) return;
      last_edit = zt_cycle;
      page = base[core] + next[core] + 2 + $urandom_range(3);
      va = page_va(page);
      snapshot_va(guest_ctx(guest), 1'b1, va);
      world.mem.map(guest.vsatp.ppn, guest.vsatp.mode, va, GUEST_GPN + PPN_W'(page ^ 32'h8000),
                    SIZE_4K, chance(25) ? 8'hC6 : FLAGS_RW, 2'd0);
      fence = make_fence(FENCE_HFENCE_VVMA, chance(50), chance(60), va, chance(50), 16'h0061, 1'b1,
                         14'h0061);
      if (fence.broadcast) send_fence(core, fence);
      else for (int c = 0; c < cfg.cores; c++) send_fence(c, fence);
      edits++;
    endtask

    virtual task run();
      void'($value$plusargs("gap=%d", gap));
      void'($value$plusargs("edit_gap=%d", edit_gap));
      zt_info($sformatf("at least %0d cycles between page edits", edit_gap));
      if ($test$plusargs("bound_misses")) bound_misses(busy_rounds());
      set_prefetch(1'b1);
      saturate(warm_cycles / 2);
      drop_lookups();
      wait_idle();

      // every eighth page past the stream's end is invalid, so prefetches run into faults
      for (int c = 0; c < cfg.cores; c++) begin
        base[c] = stream_base(0, c);
        for (int unsigned i = 0; i < stream_pages + 64; i += 8)
          world.mem.map(guest.vsatp.ppn, guest.vsatp.mode, page_va(base[c] + i + 7),
                        GUEST_GPN + PPN_W'(base[c] + i + 7), SIZE_4K,
                        (i >= stream_pages) ? 8'hC6 : FLAGS_RW, 2'd0);
      end
      for (int round = 0; round < 2; round++) begin
        zt_info($sformatf("round %0d: streams with page moves and fences ahead of them", round));
        stream_first_lookups(round);
      end
      zt_info($sformatf("%0d pages moved or invalidated ahead of the streams", edits));
      report_wait("pref_invariants");
      require(edits != 0, "no page was edited ahead of a stream");
    endtask

    // Run the streams and check the answer of every first lookup
    task stream_first_lookups(int unsigned round);
      longint unsigned last[CORES_MAX];
      bit running;
      for (int c = 0; c < cfg.cores; c++) begin
        if (round != 0) base[c] = stream_base(round, c);
        next[c] = 0;
        last[c] = zt_cycle;
      end
      running = 1'b1;
      for (int unsigned n = 0; running; n++) begin
        running = 1'b0;
        for (int c = 0; c < cfg.cores; c++) begin
          if (next[c] < stream_pages && stream_ready(c, last[c], 1)) begin
            lookup(c, 1, page_va(base[c] + next[c]) + 64'h30, ACC_LOAD, PRIV_S, 1'b1);
            next[c]++;
            last[c] = zt_cycle;
          end
          if (next[c] < stream_pages) running = 1'b1;
        end
        wait_cycles(1);
        for (int c = 0; c < cfg.cores; c++) if (zt_cycle == last[c] + 3) check_first(c, 1);
        stream_step(n);
      end
      wait_idle();
    endtask
  endclass

  // DR-12: a trained page-stride stream reaches a page whose PTE is invalid, and the demand
  // load of that page, at several delays after the stream's last page, gets its page fault
  class zt_dir_pref_fault extends zt_target_test;
    virtual function string name();
      return "dir_pref_fault";
    endfunction

    static function zt_test_base make();
      zt_dir_pref_fault test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned delays[10] = '{0, 1, 2, 4, 8, 16, 30, 45, 80, 200};
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_ref_result_t result;
      zt_fault_t seen;
      int unsigned first;
      logic [63:0] victim;
      cfg.watchdog = 4000;
      foreach (delays[k]) reserve(1024 + k * 256, 16);
      set_prefetch(1'b1);
      saturate(warm_cycles / 2);
      drop_lookups();
      wait_idle();
      foreach (delays[k]) begin
        first = 1024 + k * 256;
        victim = page_va(first + 8);
        world.mem.map(guest.vsatp.ppn, guest.vsatp.mode, victim, GUEST_GPN + PPN_W'(first + 8),
                      SIZE_4K, 8'hC6, 2'd0);
        result = expect_now(0, victim + 64'h10, ACC_LOAD, PRIV_S, 1'b1);

        // train on eight pages, then touch the invalid ninth
        for (int i = 0; i < 8; i++) begin
          lookup_wait_virt(0, 0, page_va(first + i) + 64'h10, ACC_LOAD, PRIV_S, 1'b1, rsp, miss);
          wait_cycles(6);
        end
        if (delays[k] != 0) wait_cycles(delays[k]);
        lookup_wait_virt(0, k % 2, victim + 64'h10, ACC_LOAD, PRIV_S, 1'b1, rsp, miss);
        seen = answer_fault(rsp, miss);
        zt_info($sformatf("invalid page %h looked up %0d cycles after the stream: %s", victim,
                          delays[k], fault_text(seen)));
        require(same_fault(seen, result.fault),
                $sformatf("invalid page %h after a stride stream: seen %s, model %s", victim,
                          fault_text(seen), fault_text(result.fault)));
        settle();
      end
    endtask
  endclass

  // DR-5: every DTLB miss-queue entry and the ITLB demand and hint entries busy while
  // page-stride streams run with prefetch on; every miss must find its answer
  class zt_dir_pref_full_mq extends zt_stream_test;
    virtual function string name();
      return "dir_pref_full_mq";
    endfunction

    static function zt_test_base make();
      zt_dir_pref_full_mq test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned base[CORES_MAX];
      longint unsigned retries_before;
      logic [63:0] fetch_va;
      set_prefetch(1'b1);
      saturate(warm_cycles / 2);
      drop_lookups();
      wait_idle();
      cfg.mem_latency = 120;
      retries_before = env.sb.retries;
      for (int c = 0; c < cfg.cores; c++) base[c] = stream_base(0, c);
      zt_info("streams on port 0, random pages on ports 1 and 2, fetches at page ends, memory latency 120");
      for (int unsigned n = 0; n < 6000; n++) begin
        for (int c = 0; c < cfg.cores; c++) begin
          if (n % 6 == 0 && n / 6 < stream_pages)
            lookup(c, 0, page_va(base[c] + n / 6) + 64'h48, ACC_LOAD, PRIV_S, 1'b1);
          for (int p = 1; p < DTLB_PORTS; p++)
            if (env.lsu[c].directed[p].size() == 0)
              lookup(c, p, fresh_va(), (p == 2) ? ACC_STORE : ACC_LOAD, PRIV_S, 1'b1);
          if (env.lsu[c].directed[ITLB_PORT].size() == 0) begin
            fetch_va = fresh_va();
            fetch_va[11:0] = 12'hFC0 | 12'($urandom_range(15) * 4);
            lookup(c, ITLB_PORT, fetch_va, ACC_FETCH, PRIV_S, 1'b1);
          end
        end
        wait_cycles(1);
      end
      drop_lookups();
      wait_idle();
      zt_info($sformatf("%0d retries while the miss queues were full", env.sb.retries - retries_before));
      require(env.sb.retries != retries_before, "the miss queues were never full");
    endtask
  endclass

  // WALK_CTX=2: the prefetcher trains but never walks, so every first miss of a stream is
  // walked on demand
  class zt_pref_two_contexts extends zt_stream_test;
    virtual function string name();
      return "pref_two_contexts";
    endfunction

    static function zt_test_base make();
      zt_pref_two_contexts test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      if (cfg.walk_ctx != 2) zt_error($sformatf("this test needs WALK_CTX=2, the build has %0d",
                                                cfg.walk_ctx));
      stream_pages = 100;
      gap = 60;
      set_prefetch(1'b1);
      saturate(warm_cycles / 2);
      drop_lookups();
      wait_idle();
      stream(0);
      for (int c = 0; c < cfg.cores; c++) begin
        zt_info($sformatf("core %0d: %0d demand walks, %0d misses answered without one", c,
                          walked[c], quick[c]));
        require(quick[c] == 0,
                $sformatf("core %0d: %0d stream misses answered without a demand walk with two contexts",
                          c, quick[c]));
        require(walked[c] == stream_pages,
                $sformatf("core %0d: %0d demand walks for %0d pages", c, walked[c], stream_pages));
      end
    endtask
  endclass

  // Throttle: each of the four levels reached and left, with the residency counters. With no
  // walker read outstanding for READS_HIGH of 255 and no accuracy report while the core is
  // idle, the level climbs by one each interval; with READS_HIGH of 0 every cycle is busy and
  // it falls by one each interval. Each level between the ends lasts exactly one interval.
  class zt_pref_throttle_levels extends zt_walk_test;
    localparam int unsigned INTERVAL = 64;
    localparam int unsigned SETTLE = 8 * INTERVAL;
    localparam int unsigned SKEW = 24;

    virtual function string name();
      return "pref_throttle_levels";
    endfunction

    static function zt_test_base make();
      zt_pref_throttle_levels test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    task read_levels(int unsigned core, output longint unsigned levels[4]);
      for (int l = 0; l < 4; l++) counter_read(core, zt_counter_e'(CNT_LEVEL0_CYCLES + l), levels[l]);
    endtask

    function bit near(longint unsigned value, longint unsigned target);
      return value + SKEW >= target && value <= target + SKEW;
    endfunction

    virtual task run();
      longint unsigned start[4];
      longint unsigned now[4];
      longint unsigned start_at;
      longint unsigned now_at;
      longint unsigned moved;
      longint unsigned spent[4];
      logic [31:0] status;

      // Read without idle gaps, so that each counter is read at the same offset in its group
      env.apb.gap_max = 0;
      for (int c = 0; c < cfg.cores; c++) begin
        bank_write(c, BANK_PREF_INTERVAL, 32'(INTERVAL));
        bank_write(c, BANK_PREF_THRESHOLD, 32'h00FF_C040);
        bank_write(c, BANK_CTRL, CTRL_COUNT_ENABLE | CTRL_PREF_ENABLE);
      end

      // fall first from wherever the level is, then climb, then fall again
      for (int phase = 0; phase < 3; phase++) begin
        for (int c = 0; c < cfg.cores; c++) begin
          bank_write(c, BANK_PREF_THRESHOLD, (phase % 2 == 0) ? 32'h0000_C040 : 32'h00FF_C040);
        end
        // each counter is read at the same offset from the start of its group of reads
        start_at = zt_cycle;
        read_levels(0, start);
        wait_cycles(SETTLE);
        now_at = zt_cycle;
        read_levels(0, now);
        moved = 0;
        for (int l = 0; l < 4; l++) begin
          spent[l] = now[l] - start[l];
          moved += spent[l];
        end
        zt_info($sformatf("phase %0d (%s): %0d %0d %0d %0d cycles at levels 0 to 3 over %0d cycles",
                          phase, (phase % 2 == 0) ? "busy, falling" : "idle, climbing", spent[0],
                          spent[1], spent[2], spent[3], now_at - start_at));
        require(near(moved, now_at - start_at),
                $sformatf("phase %0d: residency counters moved %0d cycles in %0d", phase, moved,
                          now_at - start_at));
        for (int c = 0; c < cfg.cores; c++) begin
          bank_read(c, BANK_PREF_STATUS, status);
          require(status == ((phase % 2 == 0) ? 32'd0 : 32'd3),
                  $sformatf("core %0d: level %0d after phase %0d, expected %0d", c, status, phase,
                            (phase % 2 == 0) ? 0 : 3));
        end
        if (phase != 0) begin
          require(near(spent[1], INTERVAL) && near(spent[2], INTERVAL),
                  $sformatf("phase %0d: levels 1 and 2 lasted %0d and %0d cycles, one interval is %0d",
                            phase, spent[1], spent[2], INTERVAL));
          require(spent[(phase % 2 == 0) ? 0 : 3] + 3 * INTERVAL + SKEW >= SETTLE,
                  $sformatf("phase %0d: the level did not stay at its end", phase));
        end
      end
    endtask
  endclass

  // A page stride trains the prefetcher, and the memory holds the leaf reads of the pages ahead,
  // so the prefetch walks are still out when a RET request drains the slice. The drain kills
  // those walks but executes no fence, so FENCES and WALKS_KILLED must not move across it.
  class zt_dir_drain_counters extends zt_walk_test;
    localparam int unsigned STREAM_PAGES = 12;
    localparam int unsigned TRAIN_PAGES = 3;
    localparam int unsigned INTERVAL = 16;
    localparam int unsigned HOLD_CYCLES = 80;
    localparam logic [PPN_W-1:0] FRAME = 44'h62_0000;

    zt_space space;

    virtual function string name();
      return "dir_drain_counters";
    endfunction

    static function zt_test_base make();
      zt_dir_drain_counters test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Each drain has a 1 GiB region of its own, because RET keeps the L1 entries
    function logic [63:0] stream_va(int unsigned round, int unsigned index);
      return region_va(round) + 64'h1000 * 64'(index);
    endfunction

    function logic [PPN_W-1:0] frame(int unsigned round, int unsigned index);
      return FRAME + PPN_W'(round * STREAM_PAGES + index);
    endfunction

    function logic [PA_W-1:0] leaf_of(int unsigned round, int unsigned index);
      return world.mem.pte_addr(space.satp.ppn, MODE_SV39, stream_va(round, index), 0);
    endfunction

    // Wait until the throttle reports level 3, which it reaches from 0 in three quiet intervals
    task wait_level();
      logic [31:0] status;
      for (int n = 0; n < 64; n++) begin
        bank_read(0, BANK_PREF_STATUS, status);
        if (status == 32'd3) return;
        wait_cycles(INTERVAL);
      end
      zt_error($sformatf("prefetch level %0d, not 3, after %0d intervals", status, 64));
    endtask

    virtual task run();
      int unsigned drains;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_core_status_t status;
      longint unsigned fences_before;
      longint unsigned kills_before;
      longint unsigned prefetch_before;
      longint unsigned fences_after;
      longint unsigned kills_after;
      longint unsigned prefetch_after;
      longint unsigned answers;
      longint unsigned limit;
      int unsigned held;

      drains = 4;
      void'($value$plusargs("drains=%d", drains));
      space = new_space(MODE_SV39, 16'h00B1);
      for (int r = 0; r < drains; r++)
        for (int p = 0; p < STREAM_PAGES; p++)
          void'(map_page(space, stream_va(r, p), frame(r, p), SIZE_4K, FLAGS_RW));
      use_ctx(0, plain_ctx(space), space);
      ctl(0).auto_wake = 1'b0;

      // short throttle intervals, so that the level climbs again after each wake
      bank_write(0, BANK_PREF_INTERVAL, 32'(INTERVAL));
      bank_write(0, BANK_CTRL, CTRL_COUNT_ENABLE | CTRL_PREF_ENABLE);
      wait_cycles(2);

      for (int r = 0; r < drains; r++) begin
        wait_level();

        // hold the leaf reads of the pages ahead, then train the stride with three misses
        for (int p = TRAIN_PAGES; p < STREAM_PAGES; p++) env.axi[0].hold_reads(leaf_of(r, p));
        counter_read(0, CNT_PREFETCH_WALKS, prefetch_before);
        for (int p = 0; p < TRAIN_PAGES; p++) begin
          lookup_wait(0, 0, stream_va(r, p) + 64'h30, ACC_LOAD, PRIV_S, rsp, miss);
          require(answer_page(rsp, miss) == frame(r, p),
                  $sformatf("drain %0d: load of %h answered frame %h (%s), expected %h", r,
                            stream_va(r, p), answer_page(rsp, miss), rsp.kind.name(), frame(r, p)));
        end

        // wait for the prefetch walks to reach their held reads
        limit = zt_cycle + 400;
        while (env.axi[0].held_reads() == 0 && zt_cycle < limit) wait_cycles(1);
        wait_cycles(40);
        held = env.axi[0].held_reads();
        counter_read(0, CNT_PREFETCH_WALKS, prefetch_after);
        counter_read(0, CNT_FENCES, fences_before);
        counter_read(0, CNT_WALKS_KILLED, kills_before);
        zt_info($sformatf("drain %0d: %0d prefetch walks started, %0d leaf reads held", r,
                          prefetch_after - prefetch_before, held));
        require(held != 0 && prefetch_after > prefetch_before,
                $sformatf("drain %0d: %0d prefetch walks and %0d held reads, so the drain meets no prefetch walk",
                          r, prefetch_after - prefetch_before, held));

        // drain, and let the reads return once the slice is DRAINING
        answers = ctl(0).answers;
        ctl(0).sleep(PWR_RET, 1);
        limit = zt_cycle + 400;
        do begin
          read_status(0, status);
        end while (status.state != CS_DRAINING && ctl(0).answers == answers && zt_cycle < limit);
        require(status.state == CS_DRAINING,
                $sformatf("drain %0d: CORE_STATUS[0] reads %s, not DRAINING", r,
                          status.state.name()));
        wait_cycles(HOLD_CYCLES);
        require(ctl(0).answers == answers,
                $sformatf("drain %0d: RET answered with %0d walker reads unanswered", r,
                          env.axi[0].held_reads()));
        env.axi[0].release_reads();
        limit = zt_cycle + cfg.watchdog;
        while (ctl(0).answers == answers || ctl(0).phase != 0) begin
          if (zt_cycle > limit) $fatal(1, "watchdog: drain %0d RET request not finished", r);
          wait_cycles(1);
        end
        require(ctl(0).last_accept, $sformatf("drain %0d: RET denied", r));
        wake_wait(0);
        settle();

        counter_read(0, CNT_FENCES, fences_after);
        counter_read(0, CNT_WALKS_KILLED, kills_after);
        zt_info($sformatf("drain %0d: FENCES %0d to %0d, WALKS_KILLED %0d to %0d", r,
                          fences_before, fences_after, kills_before, kills_after));
        require(fences_after == fences_before,
                $sformatf("drain %0d: FENCES rose by %0d with no fence executed", r,
                          fences_after - fences_before));
        require(kills_after == kills_before,
                $sformatf("drain %0d: WALKS_KILLED rose by %0d with no fence started", r,
                          kills_after - kills_before));

        // a page whose prefetch walk was killed is walked on demand after the wake
        lookup_wait(0, 0, stream_va(r, TRAIN_PAGES) + 64'h30, ACC_LOAD, PRIV_S, rsp, miss);
        require(answer_page(rsp, miss) == frame(r, TRAIN_PAGES),
                $sformatf("drain %0d: load of %h after the wake answered frame %h, expected %h", r,
                          stream_va(r, TRAIN_PAGES), answer_page(rsp, miss),
                          frame(r, TRAIN_PAGES)));
      end
    endtask
  endclass

endpackage
