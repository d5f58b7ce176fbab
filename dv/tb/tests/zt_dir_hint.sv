// Directed test of ITLB next-page hints, counters and prefetcher

package zt_dir_hint;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;

  // A fetch stream runs through consecutive pages, crossing the last 64 bytes of each, so that
  // every page after the first is asked for by a next-page hint. Hints are walked as demand
  // walks but are no demand misses, so they count in neither ITLB_MISSES nor L2_MISSES and do
  // not train the prefetcher: the stream of hinted pages, which would train a stride of one
  // page, must give no prefetch walk. The demand misses of the stream are 1 GiB apart, which no
  // stride learns. A stride of DTLB loads afterwards shows that three demand misses do train it.
  class zt_dir_fetch_hint extends zt_walk_test;
    localparam int unsigned INTERVAL = 64;
    localparam int unsigned SKEW = 24;
    localparam int unsigned REGIONS = 3;
    localparam int unsigned RUN_PAGES = 8;
    localparam int unsigned STRIDE_PAGES = 3;
    localparam int unsigned DEGREE_LEVEL3 = 4;
    localparam int unsigned HINT_WAIT = 1000;
    localparam logic [PPN_W-1:0] HOST_PPN = 44'h70_0000;

    zt_space space;

    // leaf PTE address of every page of the test, and what the walker did with each page
    logic [63:0] leaf_page[logic [PA_W-1:0]];
    int unsigned page_walks[logic [63:0]];
    bit mapped[logic [63:0]];
    logic [63:0] miss_page;
    bit miss_open;
    bit hinted[logic [63:0]];
    longint unsigned leaf_reads;
    longint unsigned hint_walks;
    longint unsigned itlb_misses;
    longint unsigned l2_misses;
    longint unsigned last_read_at;
    longint unsigned reads_seen;

    virtual function string name();
      return "dir_fetch_hint";
    endfunction

    static function zt_test_base make();
      zt_dir_fetch_hint test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Regions 1 GiB apart with a few pages more each time, and the stride region last
    function logic [63:0] region_va(int unsigned region);
      return 64'h4000_0000 * 64'(region + 1) + 64'h10_0000 * 64'(region);
    endfunction

    function logic [63:0] page_va(int unsigned region, int unsigned page);
      return region_va(region) + 64'h1000 * 64'(page);
    endfunction

    // Map RUN_PAGES pages of each fetch region, leaving the page after them invalid, and 16
    // pages of the stride region
    virtual function void build();
      logic [63:0] va;
      space = new_space(MODE_SV39, 16'h0081);
      for (int r = 0; r <= REGIONS; r++)
        for (int p = 0; p < ((r == REGIONS) ? 16 : RUN_PAGES + 1); p++) begin
          va = page_va(r, p);
          mapped[va] = (r == REGIONS || p < RUN_PAGES);
          if (mapped[va]) void'(map_page(space, va, HOST_PPN + PPN_W'(r * 256 + p)));
          leaf_page[world.mem.pte_addr(space.satp.ppn, MODE_SV39, va, 0)] = va;
          page_walks[va] = 0;
        end
      use_ctx(0, plain_ctx(space), space);

      // every read takes exactly the latency, so that its acceptance can be found
      cfg.mem_jitter = 0;
    endfunction

    // Wait one cycle and record the walker reads of leaf PTEs. A page first read while no miss
    // of it is open was asked for by a hint, and the hint's walk is counted once, because a walk
    // that faults after a walk-cache hit reads its PTEs again from the top.
    task step();
      logic [63:0] va;
      logic [PA_W-1:0] addr;
      bit found;
      wait_cycles(1);
      if (env.axi[0].reads == reads_seen) return;
      if (env.axi[0].reads != reads_seen + 1)
        zt_error($sformatf("%0d walker reads in one cycle, which the test cannot attribute",
                           env.axi[0].reads - reads_seen));
      reads_seen = env.axi[0].reads;
      last_read_at = zt_cycle;
      found = 1'b0;
      for (int id = 0; id < (1 << AXI_ID_W); id++)
        if (env.axi[0].outstanding[id] && env.axi[0].due[id] == zt_cycle + cfg.mem_latency) begin
          addr = env.axi[0].addr[id];
          found = 1'b1;
        end
      if (!found) begin
        zt_error("a walker read accepted at this edge is not in the memory model");
        return;
      end
      if (!leaf_page.exists(addr)) return;
      va = leaf_page[addr];
      leaf_reads++;
      page_walks[va]++;
      if (!(miss_open && miss_page == va) && !hinted[va]) begin
        hinted[va] = 1'b1;
        hint_walks++;
      end
    endtask

    task steps(int unsigned count);
      repeat (count) step();
    endtask

    // Wait until the walker has had no read in flight for a while
    task walker_quiet();
      longint unsigned limit;
      limit = zt_cycle + cfg.watchdog;
      do begin
        step();
        if (zt_cycle > limit) $fatal(1, "watchdog: walker reads never stopped");
      end while (!env.axi[0].idle() || zt_cycle < last_read_at + 64);
    endtask

    // One lookup to its answer, counting the miss-queue entries it opens and the L2 misses
    // they must make: a page that no walk has translated is in no L2, and faults are not held
    task access(int unsigned port, logic [63:0] va, output zt_rsp_kind_e kind);
      longint unsigned count;
      zt_lookup_rsp_t rsp;
      logic [63:0] page;
      int unsigned l1;
      page = {va[63:12], 12'd0};
      l1 = (port == ITLB_PORT) ? 1 : 0;
      do begin
        count = env.answers[0][port];
        lookup(0, port, va, (port == ITLB_PORT) ? ACC_FETCH : ACC_LOAD);
        while (env.answers[0][port] == count) step();
        rsp = env.answered[0][port];
      end while (rsp.kind == RSP_RETRY);
      kind = rsp.kind;
      if (rsp.kind != RSP_MISS) return;
      if (port == ITLB_PORT) itlb_misses++;
      if (page_walks[page] == 0 || !mapped[page]) l2_misses++;
      miss_page = page;
      miss_open = 1'b1;
      while (env.sb.tag_open[0][l1][rsp.tag]) step();
      miss_open = 1'b0;
    endtask

    task fetch(logic [63:0] va, output zt_rsp_kind_e kind);
      access(ITLB_PORT, va, kind);
    endtask

    task read_counters(output longint unsigned values[COUNTERS], output longint unsigned at);
      for (int n = 0; n < COUNTERS; n++) begin
        if (n == CNT_LEVEL3_CYCLES) at = zt_cycle;
        counter_read(0, zt_counter_e'(n), values[n]);
      end
    endtask

    function bit near(longint unsigned value, longint unsigned target);
      return value + SKEW >= target && value <= target + SKEW;
    endfunction

    function void expect_count(longint unsigned first[COUNTERS], longint unsigned last[COUNTERS],
                               zt_counter_e counter, longint unsigned expected, string phase);
      longint unsigned seen;
      seen = last[counter] - first[counter];
      zt_info($sformatf("%s: %s counted %0d, expected %0d", phase, counter.name(), seen, expected));
      require(seen == expected, $sformatf("%s: %s counted %0d, expected %0d", phase,
                                          counter.name(), seen, expected));
    endfunction

    task check_level(int unsigned level, string phase);
      logic [31:0] status;
      bank_read(0, BANK_PREF_STATUS, status);
      require(status == 32'(level), $sformatf("%s: PREF_STATUS reads %0d, expected level %0d",
                                              phase, status, level));
    endtask

    // Fetch through the pages of one region: the first misses, every later one was hinted
    task fetch_region(int unsigned region);
      zt_rsp_kind_e kind;
      logic [63:0] va;
      logic [63:0] next;
      longint unsigned limit;
      for (int p = 0; p < RUN_PAGES; p++) begin
        va = page_va(region, p);
        next = page_va(region, p + 1);
        fetch(va, kind);
        if (p == 0)
          require(kind == RSP_MISS, $sformatf("first fetch of new page %h answered %s", va,
                                              kind.name()));
        else
          require(kind == RSP_HIT, $sformatf("fetch of hinted page %h answered %s, not a hit", va,
                                             kind.name()));
        for (int offset = 'h400; offset < 'h1000; offset += 'h400) fetch(va + 64'(offset), kind);
        for (int offset = 'hFC0; offset < 'h1000; offset += 'h10) begin
          fetch(va + 64'(offset), kind);
          require(kind == RSP_HIT, $sformatf("fetch at %h answered %s, not a hit", va + offset,
                                             kind.name()));
        end

        // wait for the hint's walk of the next page, and for its fill
        limit = zt_cycle + HINT_WAIT;
        while (page_walks[next] == 0 && zt_cycle < limit) step();
        require(page_walks[next] != 0,
                $sformatf("no walk of page %h within %0d cycles of fetches in the last 64 bytes of %h",
                          next, HINT_WAIT, va));
        walker_quiet();
      end
    endtask

    virtual task run();
      longint unsigned start[COUNTERS];
      longint unsigned now[COUNTERS];
      longint unsigned start_at;
      longint unsigned now_at;
      longint unsigned reads_before;
      zt_rsp_kind_e kind;
      string phase;

      // restart the throttle from level 0 with short intervals and clear the counters
      env.apb.gap_max = 0;
      bank_write(0, BANK_PREF_INTERVAL, 32'(INTERVAL));
      bank_write(0, BANK_CTRL, CTRL_COUNT_ENABLE);
      bank_write(0, BANK_CTRL, CTRL_COUNT_ENABLE | CTRL_PREF_ENABLE | CTRL_CLEAR);
      start_at = zt_cycle;
      steps(6 * INTERVAL);

      // with no walks and no accuracy report the level climbs one step an interval
      phase = "idle climb";
      read_counters(now, now_at);
      zt_info($sformatf("%s: %0d %0d %0d %0d cycles at levels 0 to 3 in %0d cycles", phase,
                        now[CNT_LEVEL0_CYCLES], now[CNT_LEVEL1_CYCLES], now[CNT_LEVEL2_CYCLES],
                        now[CNT_LEVEL3_CYCLES], now_at - start_at));
      for (int l = 0; l < 3; l++)
        require(near(now[CNT_LEVEL0_CYCLES + l], INTERVAL),
                $sformatf("%s: level %0d lasted %0d cycles, one interval is %0d", phase, l,
                          now[CNT_LEVEL0_CYCLES + l], INTERVAL));
      require(near(now[CNT_LEVEL3_CYCLES] + 3 * INTERVAL, now_at - start_at),
              $sformatf("%s: level 3 counted %0d cycles of %0d", phase, now[CNT_LEVEL3_CYCLES],
                        now_at - start_at));
      check_level(3, phase);

      // fetch streams through the regions; the page after the last one is invalid, so its
      // hint faults and is dropped, and the demand fetch of it then walks and faults
      phase = "fetch stream";
      read_counters(start, start_at);
      reads_before = env.axi[0].reads;
      reads_seen = reads_before;
      for (int r = 0; r < REGIONS; r++) begin
        zt_info($sformatf("%s: pages %h to %h", phase, page_va(r, 0), page_va(r, RUN_PAGES - 1)));
        fetch_region(r);
      end
      fetch(page_va(REGIONS - 1, RUN_PAGES) + 64'h20, kind);
      require(kind == RSP_MISS,
              $sformatf("fetch of page %h after its hint faulted answered %s, not a miss",
                        page_va(REGIONS - 1, RUN_PAGES), kind.name()));
      walker_quiet();
      settle();
      read_counters(now, now_at);
      zt_info($sformatf("%s: %0d pages walked for hints, %0d ITLB misses, %0d of them L2 misses, %0d reads, %0d of leaf PTEs",
                        phase, hint_walks, itlb_misses, l2_misses,
                        env.axi[0].reads - reads_before, leaf_reads));
      require(hint_walks == REGIONS * RUN_PAGES,
              $sformatf("%s: %0d pages walked for hints, expected %0d", phase, hint_walks,
                        REGIONS * RUN_PAGES));
      expect_count(start, now, CNT_DEMAND_WALKS, l2_misses + hint_walks, phase);
      expect_count(start, now, CNT_DEMAND_READS, env.axi[0].reads - reads_before, phase);
      expect_count(start, now, CNT_ITLB_MISSES, itlb_misses, phase);
      expect_count(start, now, CNT_L2_MISSES, l2_misses, phase);
      expect_count(start, now, CNT_DTLB_MISSES, 0, phase);
      expect_count(start, now, CNT_PREFETCH_WALKS, 0, phase);
      expect_count(start, now, CNT_PREFETCH_READS, 0, phase);
      expect_count(start, now, CNT_FENCES, 0, phase);
      expect_count(start, now, CNT_WALKS_KILLED, 0, phase);
      for (int l = 0; l < 3; l++)
        expect_count(start, now, zt_counter_e'(CNT_LEVEL0_CYCLES + l), 0, phase);
      require(near(now[CNT_LEVEL3_CYCLES] - start[CNT_LEVEL3_CYCLES], now_at - start_at),
              $sformatf("%s: level 3 counted %0d cycles of %0d", phase,
                        now[CNT_LEVEL3_CYCLES] - start[CNT_LEVEL3_CYCLES], now_at - start_at));
      check_level(3, phase);

      // three DTLB demand misses one page apart train a stride, which then runs the degree of
      // level 3 ahead
      phase = "load stride";
      start = now;
      leaf_reads = 0;
      reads_before = env.axi[0].reads;
      reads_seen = reads_before;
      l2_misses = 0;
      for (int p = 0; p < STRIDE_PAGES; p++) begin
        access(0, page_va(REGIONS, p) + 64'h40, kind);
        require(kind == RSP_MISS, $sformatf("%s: first load of page %h answered %s", phase,
                                            page_va(REGIONS, p), kind.name()));
      end
      steps(200);
      walker_quiet();
      settle();
      read_counters(now, now_at);
      zt_info($sformatf("%s: %0d reads, %0d of leaf PTEs", phase, env.axi[0].reads - reads_before,
                        leaf_reads));
      for (int p = STRIDE_PAGES; p < STRIDE_PAGES + DEGREE_LEVEL3; p++)
        require(page_walks[page_va(REGIONS, p)] == 1,
                $sformatf("%s: page %h ahead of the stride walked %0d times, expected once", phase,
                          page_va(REGIONS, p), page_walks[page_va(REGIONS, p)]));
      expect_count(start, now, CNT_DTLB_MISSES, STRIDE_PAGES, phase);
      expect_count(start, now, CNT_L2_MISSES, l2_misses, phase);
      expect_count(start, now, CNT_DEMAND_WALKS, STRIDE_PAGES, phase);
      expect_count(start, now, CNT_PREFETCH_WALKS, DEGREE_LEVEL3, phase);
      expect_count(start, now, CNT_ITLB_MISSES, 0, phase);
      require(now[CNT_DEMAND_READS] + now[CNT_PREFETCH_READS] - start[CNT_DEMAND_READS] -
              start[CNT_PREFETCH_READS] == env.axi[0].reads - reads_before,
              $sformatf("%s: DEMAND_READS and PREFETCH_READS counted %0d and %0d, the walker made %0d",
                        phase, now[CNT_DEMAND_READS] - start[CNT_DEMAND_READS],
                        now[CNT_PREFETCH_READS] - start[CNT_PREFETCH_READS],
                        env.axi[0].reads - reads_before));
      check_level(3, phase);
    endtask
  endclass

endpackage
