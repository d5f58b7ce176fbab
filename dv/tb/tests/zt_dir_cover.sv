// Replayed HFENCE, G-stage walk-cache and protected-walk tests

package zt_dir_cover;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_dir_storm::*;
  import zt_tb_pwr::*;

  // Shootdown target of the requirements, for one single-address broadcast with four cores awake
  localparam int unsigned TARGET_CYCLES = 40;

  // Each HFENCE kind and filter broadcast from core 0 while core 1 sleeps in RET, and delivered
  // to core 2 awake. Before each broadcast both cores hold five entries in their L1s: the fenced
  // page, a neighbour page of the same guest, the fenced VA under another ASID and under another
  // VMID, and the same VA with V=0. The fenced page is moved, so the scoreboard fails any lookup
  // that still returns its old frame. After core 1 wakes and replays its queue, a lookup of each
  // entry on both cores must miss when the fence covers it and hit when it does not.
  class zt_pwr_hfence_replay extends zt_walk_test;
    localparam zt_asid_t ASID = 16'h0081;
    localparam zt_asid_t OTHER_ASID = 16'h0082;
    localparam zt_vmid_t VMID = 14'h0081;
    localparam zt_vmid_t OTHER_VMID = 14'h0083;
    localparam logic [63:0] VA_BASE = 64'h4000_0000;
    localparam logic [63:0] GPA_BASE = 64'h2000_0000;
    localparam logic [63:0] OTHER_GPA_BASE = 64'h2010_0000;
    localparam logic [PPN_W-1:0] HOST_BASE = 44'h58_0000;
    localparam logic [PPN_W-1:0] OTHER_ASID_BASE = 44'h58_1000;
    localparam logic [PPN_W-1:0] OTHER_VMID_BASE = 44'h58_2000;
    localparam logic [PPN_W-1:0] V0_BASE = 44'h58_3000;
    localparam int unsigned ROUNDS = 8;

    // fenced pages are 0 to ROUNDS-1, their neighbours the next ROUNDS
    localparam int unsigned PAGES = 2 * ROUNDS;

    // entries held before each broadcast
    typedef enum int unsigned {
      VIEW_FENCED,
      VIEW_NEIGHBOUR,
      VIEW_OTHER_ASID,
      VIEW_OTHER_VMID,
      VIEW_V0,
      VIEW_COUNT
    } zt_view_e;

    zt_guest guest;
    zt_guest other_guest;
    zt_satp_t other_vsatp;
    zt_ctx_t ctx;
    zt_ctx_t other_asid_ctx;
    zt_ctx_t other_vmid_ctx;

    // per page: which of two guest-physical pages the VS leaf names, and which of two host
    // frames the G-stage leaf of that guest-physical page names
    bit vs_moved[PAGES];
    bit g_moved[PAGES][2];

    virtual function string name();
      return "pwr_hfence_replay";
    endfunction

    static function zt_test_base make();
      zt_pwr_hfence_replay test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function logic [63:0] page_va(int unsigned page);
      return VA_BASE + 64'(page) * 64'h1000;
    endfunction

    function logic [63:0] page_gpa(int unsigned page, int unsigned which);
      return GPA_BASE + 64'(2 * page + which) * 64'h1000;
    endfunction

    function logic [PPN_W-1:0] host_ppn(int unsigned page, int unsigned which);
      return HOST_BASE + PPN_W'(4 * page + 2 * which + g_moved[page][which]);
    endfunction

    function void map_vs(int unsigned page);
      world.mem.map(guest.vsatp.ppn, MODE_SV39, page_va(page),
                    PPN_W'(page_gpa(page, vs_moved[page]) >> 12), SIZE_4K, FLAGS_RWX, 2'd0);
    endfunction

    function void map_g(int unsigned page, int unsigned which);
      world.mem.gmap(guest.hgatp.ppn, MODE_SV39, page_gpa(page, which), host_ppn(page, which),
                     SIZE_4K, FLAGS_G_RWX, 2'd0);
    endfunction

    virtual function void build();
      logic [63:0] gpa;
      if (cfg.cores < 3) $fatal(1, "%s needs 3 cores, this build has %0d", name(), cfg.cores);
      guest = new_guest(MODE_SV39, MODE_SV39, ASID, VMID);
      other_guest = new_guest(MODE_SV39, MODE_SV39, ASID, OTHER_VMID);
      other_vsatp = world.mem.new_root(MODE_SV39, OTHER_ASID);
      ctx = guest_ctx(guest);
      ctx.satp = world.mem.new_root(MODE_SV39, ASID);

      // first-stage leaves of every space, before the pools are mapped
      for (int p = 0; p < PAGES; p++) map_vs(p);
      for (int p = 0; p < ROUNDS; p++) begin
        gpa = OTHER_GPA_BASE + 64'(p) * 64'h1000;
        world.mem.map(other_vsatp.ppn, MODE_SV39, page_va(p), PPN_W'(gpa >> 12), SIZE_4K,
                      FLAGS_RWX, 2'd0);
        world.mem.map(other_guest.vsatp.ppn, MODE_SV39, page_va(p), PPN_W'(page_gpa(p, 0) >> 12),
                      SIZE_4K, FLAGS_RWX, 2'd0);
        world.mem.map(ctx.satp.ppn, MODE_SV39, page_va(p), V0_BASE + PPN_W'(p), SIZE_4K, FLAGS_RWX,
                      2'd0);
      end

      // G-stage leaves, then the table pools
      for (int p = 0; p < PAGES; p++) begin
        map_g(p, 0);
        map_g(p, 1);
      end
      for (int p = 0; p < ROUNDS; p++) begin
        world.mem.gmap(guest.hgatp.ppn, MODE_SV39, OTHER_GPA_BASE + 64'(p) * 64'h1000,
                       OTHER_ASID_BASE + PPN_W'(p), SIZE_4K, FLAGS_G_RWX, 2'd0);
        world.mem.gmap(other_guest.hgatp.ppn, MODE_SV39, page_gpa(p, 0),
                       OTHER_VMID_BASE + PPN_W'(p), SIZE_4K, FLAGS_G_RWX, 2'd0);
      end
      world.mem.gmap_pool(guest.hgatp.ppn, MODE_SV39);
      world.mem.gmap_pool(other_guest.hgatp.ppn, MODE_SV39);

      other_asid_ctx = ctx;
      other_asid_ctx.vsatp = other_vsatp;
      other_vmid_ctx = ctx;
      other_vmid_ctx.vsatp = other_guest.vsatp;
      other_vmid_ctx.hgatp = other_guest.hgatp;
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, ctx);
    endfunction

    // Rounds 0 to 3 broadcast HFENCE.GVMA and move the G-stage leaf of page r, rounds 4 to 7
    // HFENCE.VVMA and move its VS leaf. Bit 0 of the round adds the address filter and bit 1
    // the VMID of HFENCE.GVMA or the ASID of HFENCE.VVMA.
    function bit is_gstage_round(int unsigned round);
      return round < 4;
    endfunction

    function zt_fence_t round_fence(int unsigned round);
      bit has_addr;
      bit has_id;
      has_addr = round[0];
      has_id = round[1];
      if (is_gstage_round(round))
        return make_fence(FENCE_HFENCE_GVMA, 1'b1, has_addr, page_gpa(round, vs_moved[round]), 1'b0,
                          0, has_id, VMID);
      return make_fence(FENCE_HFENCE_VVMA, 1'b1, has_addr, page_va(round), has_id, ASID, 1'b1,
                        VMID);
    endfunction

    function void move(int unsigned round);
      snapshot_va(ctx, 1'b1, page_va(round));
      if (is_gstage_round(round)) begin
        g_moved[round][vs_moved[round]] = !g_moved[round][vs_moved[round]];
        map_g(round, vs_moved[round]);
      end else begin
        vs_moved[round] = !vs_moved[round];
        map_vs(round);
      end
    endfunction

    function zt_ctx_t view_ctx(zt_view_e view);
      unique case (view)
        VIEW_OTHER_ASID: return other_asid_ctx;
        VIEW_OTHER_VMID: return other_vmid_ctx;
        default: return ctx;
      endcase
    endfunction

    function logic [63:0] view_va(zt_view_e view, int unsigned round);
      return page_va(view == VIEW_NEIGHBOUR ? round + ROUNDS : round);
    endfunction

    // Whether a fence covers the entry of a view, by the kind and filter rules of Fences
    function bit covers(zt_fence_t fence, zt_view_e view, int unsigned round);
      zt_vmid_t vmid;
      zt_asid_t asid;
      logic [63:0] va;
      if (view == VIEW_V0) return 1'b0;
      vmid = (view == VIEW_OTHER_VMID) ? OTHER_VMID : VMID;
      asid = (view == VIEW_OTHER_ASID) ? OTHER_ASID : ASID;
      va = view_va(view, round);
      if (fence.kind == FENCE_HFENCE_GVMA) return !fence.has_vmid || vmid == fence.vmid;
      return vmid == fence.vmid && (!fence.has_asid || asid == fence.asid) &&
             (!fence.has_addr || va[63:12] == fence.addr[63:12]);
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

      // stop at once, because every later step needs the core asleep
      if (!ctl(core).last_accept) $fatal(1, "core %0d RET request was not accepted", core);
    endtask

    // Bring every view's entry into every L1 of cores 1 and 2
    task hold_views(int unsigned round);
      for (int v = 0; v < VIEW_COUNT; v++) begin
        for (int c = 1; c <= 2; c++) begin
          use_ctx(c, view_ctx(zt_view_e'(v)));
          lookup_all_ports(c, view_va(zt_view_e'(v), round) + 64'h10, v != VIEW_V0);
        end
        settle();
      end
      for (int c = 1; c <= 2; c++) use_ctx(c, ctx);
      wait_cycles(2);
    endtask

    // Look up every view on port 0 of one core: a miss where the fence covers the entry, a hit
    // where it does not, and the frame the model gives now
    task check_views(int unsigned core, int unsigned round, zt_fence_t fence, string when);
      zt_ref_result_t result;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_view_e view;
      logic [63:0] va;
      bit virt;
      bit covered;
      for (int v = 0; v < VIEW_COUNT; v++) begin
        view = zt_view_e'(v);
        va = view_va(view, round) + 64'h28;
        virt = (view != VIEW_V0);
        covered = covers(fence, view, round);
        use_ctx(core, view_ctx(view));
        wait_cycles(2);
        result = world.model.translate(view_ctx(view), virt, PRIV_S, ACC_LOAD, va);
        lookup_wait_virt(core, 0, va, ACC_LOAD, PRIV_S, virt, rsp, miss);
        require(result.fault.exc == EXC_NONE && answer_page(rsp, miss) == result.pa[PA_W-1:12],
                $sformatf("%s: core %0d %s %h answered frame %h (%s), model %s", when, core,
                          view.name(), va, answer_page(rsp, miss), rsp.kind.name(),
                          world.model.describe(result)));
        require(rsp.kind == (covered ? RSP_MISS : RSP_HIT),
                $sformatf("%s: core %0d %s %h answered %s, expected %s because the fence %s it",
                          when, core, view.name(), va, rsp.kind.name(),
                          covered ? "RSP_MISS" : "RSP_HIT", covered ? "covers" : "does not cover"));
        settle();
      end
      use_ctx(core, ctx);
      wait_cycles(2);
    endtask

    virtual task run();
      zt_core_status_t status;
      zt_fence_t fence;
      set_prefetch(1'b0);
      ctl(1).auto_wake = 1'b0;
      for (int round = 0; round < ROUNDS; round++) begin
        fence = round_fence(round);
        hold_views(round);

        // move the page and broadcast while core 1 sleeps in RET
        sleep_ret(1);
        move(round);
        fence_wait(0, fence);
        read_status(1, status);
        require(status.state == CS_ASLEEP_RET && status.count == 1,
                $sformatf("%s: CORE_STATUS[1] state %0d and queue count %0d after the broadcast, expected ASLEEP_RET and 1",
                          fence_text(fence), status.state, status.count));
        zt_info($sformatf("round %0d: %s done in %0d cycles with core 1 asleep in RET", round,
                          fence_text(fence), env.fence[0].last_latency));

        // wake, replay and look every entry up again
        wake_wait(1);
        read_status(1, status);
        require(status.state == CS_AWAKE && status.count == 0,
                $sformatf("%s: CORE_STATUS[1] state %0d and queue count %0d after the wake, expected AWAKE and 0",
                          fence_text(fence), status.state, status.count));
        check_views(1, round, fence, $sformatf("after the replay of %s", fence_text(fence)));
        check_views(2, round, fence, $sformatf("after the delivery of %s", fence_text(fence)));
      end
    endtask
  endclass

  // G-stage walk-cache hits at every level and on a leaf, with Sv48x4. A nested Sv39 walk
  // warms the G-stage caches on the path of its final guest-physical page. Walks with vsatp
  // Bare of the same VMID then look up guest-physical pages that share that path down to the
  // leaf, level 1, level 2 and level 3, one walk alone on core 0 at a time, and each must make
  // exactly the reads below the deepest hit. An HFENCE.VVMA then drops the TLB entries but
  // not the G-stage caches, so a page walked before is answered by a leaf hit again.
  class zt_dir_gstage_wcache extends zt_walk_test;
    localparam zt_asid_t ASID = 16'h0082;
    localparam zt_vmid_t VMID = 14'h0082;
    localparam logic [63:0] GUEST_VA = 64'h1_2000_4000;
    localparam logic [PPN_W-1:0] HOST_BASE = 44'h5C_0000;

    // Guest-physical pages in the first 512 GiB region: the nested walk's final page, one in
    // another 1 GiB region, one in another 2 MiB region of the same 1 GiB, one in the same 2 MiB
    localparam int unsigned STEPS = 4;

    function logic [63:0] step_gpa(int unsigned step);
      unique case (step)
        0: return 64'h0_4000_5000;
        1: return 64'h0_8000_3000;
        2: return 64'h0_4060_2000;
        default: return 64'h0_4000_9000;
      endcase
    endfunction

    // Reads below the deepest hit of each step, for a 4 KiB leaf
    function int step_reads(int unsigned step);
      return (step == 0) ? 0 : 4 - int'(step);
    endfunction

    function string step_hit(int unsigned step);
      return (step == 0) ? "leaf" : $sformatf("level %0d", 4 - step);
    endfunction

    zt_hgatp_t hgatp;
    zt_satp_t vsatp;
    zt_ctx_t nested_ctx;
    zt_ctx_t gonly_ctx;

    virtual function string name();
      return "dir_gstage_wcache";
    endfunction

    static function zt_test_base make();
      zt_dir_gstage_wcache test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      hgatp = world.mem.new_groot(MODE_SV48, VMID);
      vsatp = world.mem.new_root(MODE_SV39, ASID);
      world.mem.map(vsatp.ppn, MODE_SV39, GUEST_VA, PPN_W'(step_gpa(0) >> 12), SIZE_4K, FLAGS_RWX,
                    2'd0);
      for (int k = 0; k < STEPS; k++)
        world.mem.gmap(hgatp.ppn, MODE_SV48, step_gpa(k), HOST_BASE + PPN_W'(k), SIZE_4K, FLAGS_G_RWX,
                       2'd0);
      world.mem.gmap_pool(hgatp.ppn, MODE_SV48);
      nested_ctx = '0;
      nested_ctx.vsatp = vsatp;
      nested_ctx.hgatp = hgatp;
      nested_ctx.menv_pbmte = 1'b1;
      nested_ctx.henv_pbmte = 1'b1;
      gonly_ctx = nested_ctx;
      gonly_ctx.vsatp = '0;
    endfunction

    // One lookup alone on core 0, its answer against the model and its reads on the AXI port
    task walk_alone(logic [63:0] va, int expected_reads, string what);
      zt_ref_result_t result;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      longint unsigned reads_before;
      longint unsigned reads;
      longint unsigned start;
      longint unsigned cycles;
      result = expect_now(0, va, ACC_LOAD, PRIV_S, 1'b1);
      reads_before = ar_reads(0);
      start = zt_cycle;
      lookup_wait_virt(0, 0, va, ACC_LOAD, PRIV_S, 1'b1, rsp, miss);
      cycles = zt_cycle - start;
      settle();
      reads = ar_reads(0) - reads_before;
      zt_info($sformatf("%s: %h answered %s frame %h after %0d cycles, %0d reads, model %0d without walk caches",
                        what, va, rsp.kind.name(), answer_page(rsp, miss), cycles, reads,
                        result.reads));
      require(rsp.kind == RSP_MISS, $sformatf("%s: %h answered %s, expected a miss", what, va,
                                              rsp.kind.name()));
      require(result.fault.exc == EXC_NONE && answer_page(rsp, miss) == result.pa[PA_W-1:12],
              $sformatf("%s: %h answered frame %h, model %s", what, va, answer_page(rsp, miss),
                        world.model.describe(result)));
      if (expected_reads < 0)
        require(reads <= result.reads,
                $sformatf("%s: %h made %0d reads, more than the %0d of a walk without caches",
                          what, va, reads, result.reads));
      else
        require(reads == expected_reads,
                $sformatf("%s: %h made %0d reads, expected %0d", what, va, reads, expected_reads));
    endtask

    virtual task run();
      set_prefetch(1'b0);
      settle();

      // warm the G-stage caches with a nested walk
      use_ctx(0, nested_ctx);
      wait_cycles(2);
      walk_alone(GUEST_VA + 64'h40, -1, "nested Sv39 over Sv48x4 walk");

      // then G-stage-only walks of the same VMID
      use_ctx(0, gonly_ctx);
      wait_cycles(2);
      for (int k = 0; k < STEPS; k++)
        walk_alone(step_gpa(k) + 64'h80, step_reads(k),
                   $sformatf("vsatp Bare, G-stage %s hit", step_hit(k)));

      // TLB entries gone, G-stage leaves kept
      fence_wait(0, make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b0, 0, 1'b0, 0, 1'b1, VMID));
      settle();
      walk_alone(step_gpa(1) + 64'h88, 0, "vsatp Bare after HFENCE.VVMA, G-stage leaf hit");
    endtask
  endclass

  // Single-address SFENCE.VMA broadcasts from core 0 while cores 1 to 3 keep V=0 walks of the
  // fenced ASID in flight in the same 2 MiB region as the fenced page. Every address fence
  // empties the first-stage walk cache of the ASID, so each walk reads from the root, and the
  // fence covers it until its last read. Walks are killed, and a walk killed twice is protected,
  // so a later broadcast waits for it. Each fenced page is moved first, and every moved page is
  // looked up again on every core at the end.
  class zt_bcast_protected_latency extends zt_storm_test;
    localparam int unsigned SAMPLES = 32;
    localparam int unsigned WALK_DEPTH = 2;
    localparam int unsigned WALK_LEVELS = 4;

    int unsigned moved_pages[$];

    virtual function string name();
      return "bcast_protected_latency";
    endfunction

    static function zt_test_base make();
      zt_bcast_protected_latency test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // One walk of this mode, counted per read as the miss bound counts it
    function longint unsigned mode_walk_cycles();
      return WALK_LEVELS * (cfg.mem_latency + cfg.mem_jitter + WALKER_READ_CYCLES +
                            3 * (cfg.walk_ctx - 1)) + MISS_PATH_CYCLES;
    endfunction

    task automatic killed_counts(output longint unsigned counts[CORES_MAX]);
      for (int c = 0; c < cfg.cores; c++) counter_read(c, CNT_WALKS_KILLED, counts[c]);
    endtask

    function void walk_step();
      for (int c = 1; c < cfg.cores; c++) keep_walking(c, WALK_DEPTH, 1'b0, 0, 1);
    endfunction

    virtual task run();
      longint unsigned at_start[CORES_MAX];
      longint unsigned at_end[CORES_MAX];
      longint unsigned worst;
      longint unsigned total;
      longint unsigned killed;
      longint unsigned bound;
      int unsigned over_target;
      int unsigned page;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      if (cfg.cores < 2) $fatal(1, "%s needs 2 cores, this build has %0d", name(), cfg.cores);
      set_prefetch(1'b0);
      killed_counts(at_start);
      worst = 0;
      total = 0;
      over_target = 0;
      for (int n = 0; n < SAMPLES; n++) begin
        // let the walks get under way, at a different point of each walk every time
        for (int k = 0; k < 20 + (37 * n) % 160; k++) begin
          walk_step();
          wait_cycles(1);
        end

        // move a page of the region and fence it
        page = $urandom_range(AREA_PAGES - 1);
        move_page(1'b0, page);
        moved_pages.push_back(page);
        send_fence(0, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, page_va(page), 1'b1, HOST_ASID));
        wait_cycles(1);
        while (!env.fence[0].idle()) begin
          walk_step();
          wait_cycles(1);
        end
        total += env.fence[0].last_latency;
        if (env.fence[0].last_latency > worst) worst = env.fence[0].last_latency;
        if (env.fence[0].last_latency > TARGET_CYCLES) over_target++;
        zt_info($sformatf("broadcast %0d to %h: %0d cycles to sync done", n, page_va(page),
                          env.fence[0].last_latency));
      end
      drop_lookups();
      wait_idle();
      wait_cycles(4);
      killed_counts(at_end);
      killed = 0;
      for (int c = 1; c < cfg.cores; c++) killed += at_end[c] - at_start[c];

      // every moved page again on every core
      foreach (moved_pages[i])
        for (int c = 0; c < cfg.cores; c++)
          lookup(c, i % DTLB_PORTS, page_va(moved_pages[i]) + 64'h30, ACC_LOAD, PRIV_S, 1'b0);
      wait_idle();

      bound = TARGET_CYCLES + mode_walk_cycles();
      $display("FIGURE bcast_protected_latency SFENCE.VMA worst %0d cycles, mean %0d, %0d of %0d over %0d, bound %0d (target plus one Sv48 walk)",
               worst, total / SAMPLES, over_target, SAMPLES, TARGET_CYCLES, bound);
      zt_info($sformatf("%0d fence starts on cores 1 to %0d killed a walk, %s", killed,
                        cfg.cores - 1, env.sb.summary()));
      require(killed != 0, "no broadcast killed a walk, so the case was not reached");
      require(over_target != 0,
              "no broadcast waited past the target, so no wait for a protected walk was seen");
      require(worst <= bound,
              $sformatf("single-address broadcast with walks of its ASID in its region took %0d cycles, more than the target plus one walk (%0d)",
                        worst, bound));
    endtask
  endclass

endpackage
