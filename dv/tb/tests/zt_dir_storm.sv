// Fence storm and broadcast latency tests

package zt_dir_storm;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;

  // Shootdown target of the requirements, for one single-address broadcast with four cores awake
  localparam int unsigned SHOOTDOWN_TARGET = 40;

  // A guest Sv48 over Sv48x4 and a host Sv48 space. Each has 16 areas of 128 pages, and every
  // area has its own 512 GiB region, 1 GiB region and 2 MiB region, so no two areas share a
  // table below the root. The G stage maps every guest-physical page with a 4 KiB page, the
  // guest's page tables included, so a guest walk with nothing cached reads four G-stage levels
  // for its first table and its final page.
  virtual class zt_storm_test extends zt_walk_test;
    localparam int unsigned AREAS = 16;
    localparam int unsigned AREA_PAGES = 128;
    localparam int unsigned PAGES = AREAS * AREA_PAGES;
    localparam zt_asid_t GUEST_ASID = 16'h0071;
    localparam zt_asid_t HOST_ASID = 16'h0072;
    localparam zt_vmid_t VMID = 14'h0071;
    localparam logic [PPN_W-1:0] GUEST_HOST_BASE = 44'h80_0000;
    localparam logic [PPN_W-1:0] HOST_BASE = 44'h90_0000;

    zt_guest guest;
    zt_space host;
    zt_ctx_t ctx;

    // per V (0 host, 1 guest) and page: looked up yet, and which of two frames it maps
    bit used[2][PAGES];
    bit moved[2][PAGES];

    function logic [63:0] page_va(int unsigned page);
      int unsigned area;
      area = page / AREA_PAGES;
      return 64'(area + 1) * 64'h80_0000_0000 + 64'(area) * 64'h4020_0000 +
          64'(page % AREA_PAGES) * 64'h1000;
    endfunction

    // Guest-physical page j of an area, with j below 2 x AREA_PAGES
    function logic [63:0] area_gpa(int unsigned area, int unsigned j);
      return 64'(area + 2) * 64'h80_0000_0000 + 64'(area) * 64'h4020_0000 + 64'(j) * 64'h1000;
    endfunction

    function logic [63:0] page_gpa(int unsigned page);
      return area_gpa(page / AREA_PAGES, page % AREA_PAGES + (moved[1][page] ? AREA_PAGES : 0));
    endfunction

    function logic [PPN_W-1:0] host_ppn(int unsigned page);
      return HOST_BASE + PPN_W'(2 * page + moved[0][page]);
    endfunction

    virtual function void build();
      guest = new_guest(MODE_SV48, MODE_SV48, GUEST_ASID, VMID);
      host = new_space(MODE_SV48, HOST_ASID);
      for (int unsigned page = 0; page < PAGES; page++) begin
        world.mem.map(guest.vsatp.ppn, MODE_SV48, page_va(page), page_gpa(page) >> 12, SIZE_4K,
                      FLAGS_RW, 2'd0);
        world.mem.map(host.satp.ppn, MODE_SV48, page_va(page), host_ppn(page), SIZE_4K, FLAGS_RW,
                      2'd0);
      end
      for (int unsigned area = 0; area < AREAS; area++)
        for (int unsigned j = 0; j < 2 * AREA_PAGES; j++)
          world.mem.gmap(guest.hgatp.ppn, MODE_SV48, area_gpa(area, j),
                         GUEST_HOST_BASE + PPN_W'(area * 2 * AREA_PAGES + j), SIZE_4K, FLAGS_G_RW,
                         2'd0);
      world.mem.gmap_pool(guest.hgatp.ppn, MODE_SV48);
      ctx = guest_ctx(guest);
      ctx.satp = host.satp;
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, ctx);
      zt_info($sformatf("guest Sv48 over Sv48x4 and host Sv48, %0d pages each in %0d areas", PAGES,
                        AREAS));
    endfunction

    // A page of the given areas that no core has looked up yet, or any of them once all are
    function int unsigned fresh_page(bit virt, int unsigned first_area, int unsigned areas);
      int unsigned first;
      int unsigned count;
      int unsigned page;
      first = first_area * AREA_PAGES;
      count = areas * AREA_PAGES;
      page = first + $urandom_range(count - 1);
      for (int unsigned n = 0; n < count && used[virt][page]; n++)
        page = first + (page - first + ((n < 16) ? $urandom_range(count - 1) : 1)) % count;
      used[virt][page] = 1'b1;
      return page;
    endfunction

    // Give a page its other frame, recording what every core may still answer
    function void move_page(bit virt, int unsigned page);
      snapshot_va(ctx, virt, page_va(page));
      moved[virt][page] = !moved[virt][page];
      if (virt)
        world.mem.map(guest.vsatp.ppn, MODE_SV48, page_va(page), page_gpa(page) >> 12, SIZE_4K,
                      FLAGS_RW, 2'd0);
      else
        world.mem.map(host.satp.ppn, MODE_SV48, page_va(page), host_ppn(page), SIZE_4K, FLAGS_RW,
                      2'd0);
    endfunction

    function int unsigned open_misses(int unsigned core);
      int unsigned count;
      count = 0;
      for (int t = 0; t < DTLB_MQ_DEPTH; t++) count += env.sb.tag_open[core][0][t];
      for (int p = 0; p < DTLB_PORTS; p++) count += env.lsu[core].directed[p].size();
      return count;
    endfunction

    // Keep up to depth misses of fresh pages open on a core's DTLB ports
    function void keep_walking(int unsigned core, int unsigned depth, bit virt,
                               int unsigned first_area, int unsigned areas);
      int unsigned port;
      if (open_misses(core) >= depth) return;
      port = $urandom_range(DTLB_PORTS - 1);
      lookup(core, port, page_va(fresh_page(virt, first_area, areas)) + 64'($urandom_range(511) * 8),
             (port == 2) ? ACC_STORE : ACC_LOAD, PRIV_S, virt);
    endfunction

    function void empty_walk_caches_all();
      for (int c = 0; c < cfg.cores; c++) begin
        send_fence(c, make_fence(FENCE_HFENCE_GVMA, 1'b0));
        send_fence(c, make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b0, 0, 1'b0, 0, 1'b1, VMID));
        send_fence(c, make_fence(FENCE_SFENCE_VMA, 1'b0));
      end
    endfunction

    function bit fences_idle();
      for (int c = 0; c < cfg.cores; c++) if (!env.fence[c].idle()) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Fences of every kind and filter, local and broadcast, from every core 20 to 100 cycles
  // apart, over cold nested walks and some V=0 walks. Pages are moved now and then and fenced
  // by a fence that covers them, and moved pages are looked up again. Every miss must be
  // answered within the bound of bound_misses, and the scoreboard accepts an old translation
  // only until a covering fence is done.
  class zt_fence_storm extends zt_storm_test;
    int unsigned cycles = 20000;
    int unsigned depth = 4;
    int unsigned v0_pct = 25;
    int unsigned move_period = 300;
    longint unsigned next_fence[CORES_MAX];
    bit gap_chosen[CORES_MAX];
    int unsigned moved_pages[$];
    bit moved_virt[$];
    int unsigned recent[2][$];
    longint unsigned counts[3][4];
    longint unsigned broadcasts;
    longint unsigned moves;

    virtual function string name();
      return "fence_storm";
    endfunction

    static function zt_test_base make();
      zt_fence_storm test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      void'($value$plusargs("cycles=%d", cycles));
      super.build();
      cfg.max_cycles = cycles + 200000;
    endfunction

    // A page in flight or just used, or any page
    function int unsigned target_page(bit virt);
      if (recent[virt].size() != 0 && chance(70))
        return recent[virt][$urandom_range(recent[virt].size() - 1)];
      return $urandom_range(PAGES - 1);
    endfunction

    function zt_fence_t random_fence(bit broadcast);
      zt_fence_kind_e kind;
      int unsigned filter;
      bit has_addr;
      bit has_id;
      zt_fence_t fence;
      kind = zt_fence_kind_e'($urandom_range(2));
      filter = $urandom_range(3);
      has_addr = filter[0];
      has_id = filter[1];
      counts[int'(kind)][filter]++;
      unique case (kind)
        FENCE_SFENCE_VMA:
          fence = make_fence(kind, broadcast, has_addr, page_va(target_page(1'b0)), has_id,
                             chance(80) ? HOST_ASID : zt_asid_t'($urandom));
        FENCE_HFENCE_VVMA:
          fence = make_fence(kind, broadcast, has_addr, page_va(target_page(1'b1)), has_id,
                             chance(80) ? GUEST_ASID : zt_asid_t'($urandom), 1'b1,
                             chance(90) ? VMID : zt_vmid_t'($urandom));
        default:
          fence = make_fence(kind, broadcast, has_addr, page_gpa(target_page(1'b1)), 1'b0, 0,
                             has_id, chance(90) ? VMID : zt_vmid_t'($urandom));
      endcase
      return fence;
    endfunction

    // A fence of a random form that covers a moved page
    function zt_fence_t covering_fence(bit virt, int unsigned page, bit broadcast);
      bit has_addr;
      bit has_id;
      has_addr = chance(50);
      has_id = chance(50);
      if (!virt)
        return make_fence(FENCE_SFENCE_VMA, broadcast, has_addr, page_va(page), has_id, HOST_ASID);
      if (chance(25))
        return make_fence(FENCE_HFENCE_GVMA, broadcast, has_addr, page_gpa(page), 1'b0, 0, has_id,
                          VMID);
      return make_fence(FENCE_HFENCE_VVMA, broadcast, has_addr, page_va(page), has_id, GUEST_ASID,
                        1'b1, VMID);
    endfunction

    function void note_recent(bit virt, int unsigned page);
      recent[virt].push_back(page);
      if (recent[virt].size() > 24) void'(recent[virt].pop_front());
    endfunction

    // Keep depth misses open on each core, a few of them lookups of moved pages
    function void traffic_step(int unsigned core);
      int unsigned port;
      int unsigned page;
      int unsigned pick;
      bit virt;
      if (open_misses(core) >= depth) return;
      port = $urandom_range(DTLB_PORTS - 1);
      if (moved_pages.size() != 0 && chance(15)) begin
        pick = $urandom_range(moved_pages.size() - 1);
        page = moved_pages[pick];
        virt = moved_virt[pick];
      end else begin
        virt = !chance(v0_pct);
        page = fresh_page(virt, 0, AREAS);
        note_recent(virt, page);
      end
      lookup(core, port, page_va(page) + 64'($urandom_range(511) * 8),
             (port == 2) ? ACC_STORE : ACC_LOAD, PRIV_S, virt);
    endfunction

    // The next fence of a core 20 to 100 cycles after its last one is done
    function void fence_step(int unsigned core);
      bit broadcast;
      if (!env.fence[core].idle()) return;
      if (!gap_chosen[core]) begin
        next_fence[core] = zt_cycle + $urandom_range(20, 100);
        gap_chosen[core] = 1'b1;
      end
      if (zt_cycle < next_fence[core]) return;
      gap_chosen[core] = 1'b0;
      broadcast = chance(50);
      broadcasts += broadcast;
      send_fence(core, random_fence(broadcast));
    endfunction

    // Move a used page and queue a covering fence behind the core's own fence
    function void move_step();
      bit virt;
      bit broadcast;
      int unsigned page;
      virt = !chance(v0_pct);
      if (recent[virt].size() == 0) return;
      page = recent[virt][$urandom_range(recent[virt].size() - 1)];
      move_page(virt, page);
      moved_pages.push_back(page);
      moved_virt.push_back(virt);
      moves++;
      broadcast = chance(50);
      if (broadcast) send_fence($urandom_range(cfg.cores - 1), covering_fence(virt, page, 1'b1));
      else for (int c = 0; c < cfg.cores; c++) send_fence(c, covering_fence(virt, page, 1'b0));
    endfunction

    virtual task run();
      set_prefetch(1'b0);
      bound_misses(1);
      zt_info($sformatf("storm of %0d cycles, %0d misses open a core, fences 20 to 100 cycles apart",
                        cycles, depth));
      for (int unsigned cycle = 1; cycle <= cycles; cycle++) begin
        for (int c = 0; c < cfg.cores; c++) begin
          traffic_step(c);
          fence_step(c);
        end
        if (cycle % move_period == 0) move_step();
        wait_cycles(1);
        if (cycle % 2000 == 0)
          zt_info($sformatf("%0d of %0d cycles, %0d broadcasts, %0d pages moved, longest miss wait %0d, %s",
                            cycle, cycles, broadcasts, moves, env.sb.longest_wait,
                            env.sb.summary()));
      end

      // every moved page again on every core, after its fences
      drop_lookups();
      wait_idle();
      foreach (moved_pages[i])
        for (int c = 0; c < cfg.cores; c++)
          lookup(c, i % DTLB_PORTS, page_va(moved_pages[i]) + 64'h30, ACC_LOAD, PRIV_S,
                 moved_virt[i]);
      wait_idle();

      for (int k = 0; k < 3; k++) begin
        zt_fence_kind_e kind;
        kind = zt_fence_kind_e'(k);
        zt_info($sformatf("%s fences: none %0d, address %0d, ASID or VMID %0d, both %0d",
                          kind.name(), counts[k][0], counts[k][1], counts[k][2], counts[k][3]));
      end
      report_wait("fence_storm");
      require(moves != 0 && env.sb.fences_done != 0, "the storm moved no page or ran no fence");
      require(env.sb.miss_rsps != 0, "no miss was answered during the storm");
    endtask
  endclass

  // DR-16: single-address broadcasts, each from one core while every core keeps walks of the
  // same ASID to pages of other areas in flight. The walks share no 512 GiB region with the
  // fenced page, so no walk is killed and the 40-cycle target holds. HFENCE.GVMA kills every
  // guest walk of its VMID, so its figure is checked only against one walk of delay. Then a
  // burst of single-address broadcasts to other pages runs while one cold walk completes,
  // which must not be killed.
  class zt_bcast_walks_latency extends zt_storm_test;
    localparam int unsigned SAMPLES = 24;
    localparam int unsigned WALK_DEPTH = 2;

    virtual function string name();
      return "bcast_walks_latency";
    endfunction

    static function zt_test_base make();
      zt_bcast_walks_latency test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      super.build();
      cfg.max_cycles = 400000;
    endfunction

    // Broadcasts to pages of areas 0 to 3, walks in areas 4 to 15
    function zt_fence_t single_fence(zt_fence_kind_e kind);
      int unsigned page;
      page = $urandom_range(4 * AREA_PAGES - 1);
      unique case (kind)
        FENCE_SFENCE_VMA: return make_fence(kind, 1'b1, 1'b1, page_va(page), 1'b1, HOST_ASID);
        FENCE_HFENCE_VVMA:
          return make_fence(kind, 1'b1, 1'b1, page_va(page), 1'b1, GUEST_ASID, 1'b1, VMID);
        default: return make_fence(kind, 1'b1, 1'b1, page_gpa(page), 1'b0, 0, 1'b1, VMID);
      endcase
    endfunction

    // Worst latency of SAMPLES broadcasts of one kind, issuers in turn, walks on every core
    task automatic measure(zt_fence_kind_e kind, output longint unsigned worst,
                           output longint unsigned walks);
      bit virt;
      int unsigned issuer;
      longint unsigned rsps;
      virt = (kind != FENCE_SFENCE_VMA);
      worst = 0;
      rsps = env.sb.miss_rsps;
      for (int n = 0; n < SAMPLES; n++) begin
        issuer = n % cfg.cores;

        // let the walks get under way, at a different point of each walk every time
        for (int k = 0; k < 40 + (53 * n) % 400; k++) begin
          for (int c = 0; c < cfg.cores; c++) keep_walking(c, WALK_DEPTH, virt, 4, AREAS - 4);
          wait_cycles(1);
        end
        send_fence(issuer, single_fence(kind));
        while (!env.fence[issuer].idle()) begin
          for (int c = 0; c < cfg.cores; c++) keep_walking(c, WALK_DEPTH, virt, 4, AREAS - 4);
          wait_cycles(1);
        end
        if (env.fence[issuer].last_latency > worst) worst = env.fence[issuer].last_latency;
      end
      drop_lookups();
      wait_idle();
      walks = env.sb.miss_rsps - rsps;
      zt_info($sformatf("%s: worst of %0d single-address broadcasts %0d cycles, %0d walks answered",
                        kind.name(), SAMPLES, worst, walks));
    endtask

    task automatic killed_counts(output longint unsigned counts[CORES_MAX]);
      for (int c = 0; c < cfg.cores; c++) counter_read(c, CNT_WALKS_KILLED, counts[c]);
    endtask

    // One cold walk on core 1, alone or under a burst of broadcasts from every other core
    task automatic lone_walk(bit virt, bit burst, output longint unsigned answer,
                             output longint unsigned killed);
      longint unsigned at_start[CORES_MAX];
      longint unsigned at_end[CORES_MAX];
      longint unsigned start;
      longint unsigned sent;
      longint unsigned count;
      zt_lookup_rsp_t rsp;
      bit done;
      int unsigned walker;
      walker = (cfg.cores > 1) ? 1 : 0;
      empty_walk_caches_all();
      wait_idle();
      killed_counts(at_start);
      count = env.answers[walker][0];
      lookup(walker, 0, page_va(fresh_page(virt, 4, AREAS - 4)) + 64'h48, ACC_LOAD, PRIV_S, virt);
      start = zt_cycle;
      sent = 0;
      done = 1'b0;
      while (!done) begin
        // stop the burst after two walks, so that a restarted walk still ends
        if (burst && zt_cycle - start < 2 * worst_walk_cycles())
          for (int c = 0; c < cfg.cores; c++)
            if (c != walker && env.fence[c].idle()) begin
              send_fence(c, single_fence(virt ? FENCE_HFENCE_VVMA : FENCE_SFENCE_VMA));
              sent++;
            end
        wait_cycles(1);
        if (env.answers[walker][0] != count && env.answered[walker][0].kind != RSP_RETRY) begin
          rsp = env.answered[walker][0];
          done = (rsp.kind != RSP_MISS) || !env.sb.tag_open[walker][0][rsp.tag];
        end
      end
      answer = zt_cycle - start;
      wait_idle();
      wait_cycles(4);
      killed_counts(at_end);
      killed = 0;
      for (int c = 0; c < cfg.cores; c++) killed += at_end[c] - at_start[c];
      zt_info($sformatf("%s cold walk on core %0d %s: answered after %0d cycles, %0d broadcasts, %0d fence starts killed a walk",
                        virt ? "nested" : "V=0", walker, burst ? "under a burst" : "alone", answer,
                        sent, killed));
    endtask

    virtual task run();
      longint unsigned worst[3];
      longint unsigned walks[3];
      longint unsigned alone;
      longint unsigned under;
      longint unsigned killed;
      zt_fence_kind_e kinds[3] = '{FENCE_SFENCE_VMA, FENCE_HFENCE_VVMA, FENCE_HFENCE_GVMA};
      if (cfg.cores != 4)
        zt_info($sformatf("note: the target is for four cores, this build has %0d", cfg.cores));
      set_prefetch(1'b0);

      foreach (kinds[k]) measure(kinds[k], worst[k], walks[k]);
      $display("FIGURE bcast_walks_latency SFENCE.VMA %0d cycles target %0d", worst[0],
               SHOOTDOWN_TARGET);
      $display("FIGURE bcast_walks_latency HFENCE.VVMA %0d cycles target %0d", worst[1],
               SHOOTDOWN_TARGET);
      $display("FIGURE bcast_walks_latency HFENCE.GVMA %0d cycles bound %0d (target plus one walk)",
               worst[2], SHOOTDOWN_TARGET + worst_walk_cycles());
      require(worst[0] <= SHOOTDOWN_TARGET,
              $sformatf("SFENCE.VMA single-address broadcast with walks of its ASID in flight took %0d cycles, target %0d",
                        worst[0], SHOOTDOWN_TARGET));
      require(worst[1] <= SHOOTDOWN_TARGET,
              $sformatf("HFENCE.VVMA single-address broadcast with walks of its ASID in flight took %0d cycles, target %0d",
                        worst[1], SHOOTDOWN_TARGET));
      require(worst[2] <= SHOOTDOWN_TARGET + worst_walk_cycles(),
              $sformatf("HFENCE.GVMA broadcast with guest walks in flight took %0d cycles, more than one walk over the target",
                        worst[2]));
      foreach (walks[k])
        require(walks[k] != 0, $sformatf("no walk was answered while %s broadcasts ran",
                                         kinds[k].name()));

      // a walk under a burst of broadcasts to other pages is never restarted
      for (int v = 0; v < 2; v++) begin
        lone_walk(v, 1'b0, alone, killed);
        lone_walk(v, 1'b1, under, killed);
        $display("FIGURE bcast_walks_latency %s walk alone %0d cycles, under a burst %0d cycles",
                 v ? "nested" : "V=0", alone, under);
        require(killed == 0,
                $sformatf("%0d fence starts of a burst to other pages killed a walk", killed));
        require(under <= worst_walk_cycles(),
                $sformatf("walk under a burst of broadcasts to other pages answered after %0d cycles, more than one walk (%0d)",
                          under, worst_walk_cycles()));
      end
    endtask
  endclass

endpackage
