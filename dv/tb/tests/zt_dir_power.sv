// Directed power tests

package zt_dir_power;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_tb_pwr::*;

  // Replay target of the requirements, for a full queue at the default depth
  localparam int unsigned REPLAY_TARGET = 64;
  localparam int unsigned REPLAY_TARGET_DEPTH = 16;

  localparam logic [63:0] PAGE_BASE = 64'h10_0000_0000;
  localparam zt_asid_t POWER_ASID = 16'h0071;

  virtual class zt_power_test extends zt_dir_test;
    zt_space space;
    int unsigned page_count = 256;

    function zt_pwr_ctl ctl(int unsigned core);
      return ctl_of(env, core);
    endfunction

    function logic [63:0] page_va(int unsigned index);
      return PAGE_BASE + 64'(index) * 64'h1000;
    endfunction

    // Map one space for every core and take the controllers off automatic wake
    task setup(int unsigned cores_needed);
      if (cfg.cores < cores_needed)
        $fatal(1, "%s needs %0d cores, this build has %0d", name(), cores_needed, cfg.cores);
      world.make_globals();
      space = new_space(MODE_SV39, POWER_ASID);
      for (int i = 0; i < page_count; i++)
        void'(map_page(space, page_va(i), PPN_W'(32'h40_0000 + i * 3)));
      foreach (world.globals[i]) world.write_leaf(space, world.globals[i]);
      for (int c = 0; c < cfg.cores; c++) begin
        use_ctx(c, plain_ctx(space), space);
        ctl(c).auto_wake = 1'b0;
      end
      wait_cycles(2);
    endtask

    // Bring pages into the L1s of one core through every port
    task hold(int unsigned core, int unsigned first, int unsigned count);
      for (int i = first; i < first + count; i++) lookup_all_ports(core, page_va(i) + 64'h10);
      settle();
    endtask

    // Give a page a new frame; old answers stay legal until a covering fence is done
    function void remap(int unsigned index);
      zt_page page;
      page = space.pages[index];
      env.sb.snapshot(space, page);
      page.ppn = page.ppn + PPN_W'(32'h1000);
      world.write_leaf(space, page);
    endfunction

    function zt_fence_t page_fence(int unsigned index);
      return make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, page_va(index) + 64'h100, 1'b1, POWER_ASID);
    endfunction

    task wait_answer(int unsigned core, longint unsigned count, output bit accepted);
      longint unsigned limit;
      limit = zt_cycle + cfg.watchdog;
      while (ctl(core).answers == count || ctl(core).phase != 0) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: core %0d power request not finished", core);
        wait_cycles(1);
      end
      accepted = ctl(core).last_accept;
    endtask

    task sleep_wait(int unsigned core, zt_pwr_state_e state, int wanted, output bit accepted);
      longint unsigned count;
      count = ctl(core).answers;
      ctl(core).sleep(state, wanted);
      wait_answer(core, count, accepted);
    endtask

    task sleep_now(int unsigned core, zt_pwr_state_e state);
      bit accepted;
      sleep_wait(core, state, 1, accepted);

      // Stop at once, because every later step of the test needs the core asleep
      if (!accepted) $fatal(1, "core %0d %s request was not accepted", core, state.name());
    endtask

    task request_wait(int unsigned core, zt_pwr_state_e state, int wanted, output bit accepted);
      longint unsigned count;
      count = ctl(core).answers;
      ctl(core).request(state, wanted);
      wait_answer(core, count, accepted);
    endtask

    task wake_wait(int unsigned core);
      longint unsigned limit;
      ctl(core).wake();
      limit = zt_cycle + cfg.watchdog;
      wait_cycles(1);
      while (ctl(core).view != PV_AWAKE || ctl(core).phase != 0 || ctl(core).actions.size() != 0)
      begin
        if (zt_cycle > limit) $fatal(1, "watchdog: core %0d did not wake", core);
        wait_cycles(1);
      end
    endtask

    task wait_ready(int unsigned core);
      longint unsigned limit;
      limit = zt_cycle + cfg.watchdog;
      while (!env.ports_ready(core)) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: core %0d ports never opened", core);
        wait_cycles(1);
      end
    endtask

    task fence_idle(int unsigned core);
      while (!env.fence[core].idle()) wait_cycles(1);
    endtask

    task read_status(int unsigned core, output zt_core_status_t status);
      logic [APB_DATA_W-1:0] data;
      bit error;
      apb_read(CORE_STATUS_BASE + APB_ADDR_W'(4 * core), data, error);
      require(!error, $sformatf("CORE_STATUS[%0d] answered PSLVERR", core));
      status = decode_core_status(data);
    endtask

    // Compare CORE_STATUS; a count or marker of -1 is not compared
    task expect_status(int unsigned core, zt_core_state_e state, int count, int marker,
                       string when);
      zt_core_status_t status;
      read_status(core, status);
      require(status.state == state,
              $sformatf("%s: CORE_STATUS[%0d].STATE %0d, expected %0d (%s)", when, core,
                        status.state, state, state.name()));
      if (count >= 0)
        require(int'(status.count) == count,
                $sformatf("%s: CORE_STATUS[%0d].SQ_COUNT %0d, expected %0d", when, core,
                          status.count, count));
      if (marker >= 0)
        require(int'(status.marker) == marker,
                $sformatf("%s: CORE_STATUS[%0d].MARKER %0d, expected %0d", when, core,
                          status.marker, marker));
    endtask

    // Load pages on one core and require the frames the page tables hold now
    task check_pages(int unsigned core, int unsigned first, int unsigned count, string when);
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      for (int i = first; i < first + count; i++) begin
        lookup_wait(core, 0, page_va(i) + 64'h28, ACC_LOAD, PRIV_S, rsp, miss);
        require(answer_page(rsp, miss) == space.pages[i].ppn,
                $sformatf("%s: core %0d page %h answered frame %h (%s), page table holds %h", when,
                          core, page_va(i), answer_page(rsp, miss), rsp.kind.name(),
                          space.pages[i].ppn));
      end
    endtask

    // Fill a sleeping core's queue with broadcasts from another core, one page each
    task queue_fences(int unsigned issuer, int unsigned first, int unsigned count);
      for (int i = first; i < first + count; i++) begin
        remap(i);
        fence_wait(issuer, page_fence(i));
      end
    endtask

    virtual task finish();
      super.finish();
      for (int c = 0; c < cfg.cores; c++) zt_info($sformatf("core %0d power: %s", c, ctl(c).summary()));
    endtask
  endclass

  // Sleep and wake of every core, RET keeping the L1s and OFF losing them
  class zt_pwr_sleep_wake extends zt_power_test;
    virtual function string name();
      return "pwr_sleep_wake";
    endfunction

    static function zt_test_base make();
      zt_pwr_sleep_wake test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      longint unsigned reads;
      bit accepted;
      setup(1);
      for (int c = 0; c < cfg.cores; c++) begin
        hold(c, 8 * c, 8);
        reads = ar_reads(c);

        // RUN while AWAKE makes no sense
        request_wait(c, PWR_RUN, 0, accepted);

        // RET keeps the L1 entries
        sleep_now(c, PWR_RET);
        expect_status(c, CS_ASLEEP_RET, 0, 0, "after RET");
        wait_cycles(40);
        wake_wait(c);
        expect_status(c, CS_AWAKE, 0, 0, "after the wake from RET");
        check_pages(c, 8 * c, 8, "after RET");
        require(ar_reads(c) == reads,
                $sformatf("core %0d walked %0d times for pages its L1s held through RET", c,
                          ar_reads(c) - reads));

        // OFF loses them
        sleep_now(c, PWR_OFF);
        expect_status(c, CS_ASLEEP_OFF, 0, 0, "after OFF");
        wait_cycles(40);
        wake_wait(c);
        expect_status(c, CS_AWAKE, 0, 0, "after the wake from OFF");
        reads = ar_reads(c);
        check_pages(c, 8 * c, 8, "after OFF");
        require(ar_reads(c) >= reads + 8,
                $sformatf("core %0d read %0d PTEs for 8 pages after OFF, expected a walk each", c,
                          ar_reads(c) - reads));
        zt_info($sformatf("core %0d: RET and OFF done, wake latency %0d cycles", c,
                          ctl(c).wake_latency));
      end
    endtask
  endclass

  // Sleep queue exactly full, one over, and several over, with CORE_STATUS after each
  class zt_pwr_queue extends zt_power_test;
    virtual function string name();
      return "pwr_queue";
    endfunction

    static function zt_test_base make();
      zt_pwr_queue test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned counts[4];
      int unsigned depth;
      int unsigned first;
      setup(2);
      depth = cfg.sq_depth;
      counts = '{depth - 1, depth, depth + 1, depth + 3};
      foreach (counts[r]) begin
        first = 40 * r;
        hold(1, first, counts[r]);
        sleep_now(1, PWR_RET);
        queue_fences(0, first, counts[r]);
        zt_info($sformatf("round %0d: %0d broadcasts while core 1 sleeps in RET, queue depth %0d", r,
                          counts[r], depth));
        if (counts[r] <= depth)
          expect_status(1, CS_ASLEEP_RET, counts[r], 0, $sformatf("%0d queued", counts[r]));
        else
          expect_status(1, CS_ASLEEP_RET, 0, 1, $sformatf("%0d queued", counts[r]));
        wake_wait(1);
        expect_status(1, CS_AWAKE, 0, 0, "after replay");
        check_pages(1, first, counts[r], $sformatf("round %0d after replay", r));
        check_pages(2 % cfg.cores, first, counts[r], $sformatf("round %0d on an awake core", r));
      end
      zt_info("the overflow counter is not read: its register is not specified yet");
    endtask
  endclass

  // DR-13: a broadcast at every offset from the RUN request to past the end of replay
  class zt_pwr_replay_sweep extends zt_power_test;
    virtual function string name();
      return "pwr_replay_sweep";
    endfunction

    static function zt_test_base make();
      zt_pwr_replay_sweep test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      localparam int unsigned GAP = 4;
      int unsigned queued;
      int last;
      int unsigned page;
      longint unsigned pushed;
      setup(2);

      // +queued=N fences wait in the queue at the wake; +full fills it
      queued = 4;
      void'($value$plusargs("queued=%d", queued));
      if ($test$plusargs("full")) queued = cfg.sq_depth;
      last = 64;
      void'($value$plusargs("last=%d", last));
      ctl(1).run_gap_min = GAP;
      ctl(1).run_gap_max = GAP;

      for (int offset = -2; offset <= last; offset++) begin
        page = 200 + (offset + 2) % 40;
        hold(1, page, 1);
        sleep_now(1, PWR_RET);
        queue_fences(0, 100 + (offset + 2) % 3 * 33, queued);
        remap(page);

        // RUN reaches the port GAP + 1 cycles after the wake starts, the fence one cycle after
        // it is queued
        ctl(1).wake();
        pushed = zt_cycle;
        while (longint'(zt_cycle) < longint'(pushed) + longint'(GAP) + longint'(offset)) wait_cycles(1);
        send_fence(0, page_fence(page));
        wait_cycles(1);
        while (ctl(1).view != PV_AWAKE || ctl(1).phase != 0) wait_cycles(1);
        fence_idle(0);
        zt_info($sformatf("offset %0d: broadcast taken %0d cycles after RUN, %0d queued, first lookup after %0d cycles",
                          offset, longint'(env.fence[0].started) - longint'(ctl(1).run_at),
                          queued, ctl(1).wake_latency));
        check_pages(1, page, 1, $sformatf("offset %0d", offset));
      end
    endtask
  endclass

  // DR-4: a sleep request 0 to 4 cycles after the core's own broadcast is taken
  class zt_pwr_deny_bcast extends zt_power_test;
    virtual function string name();
      return "pwr_deny_bcast";
    endfunction

    static function zt_test_base make();
      zt_pwr_deny_bcast test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Keep the hub busy with ASID-wide sweeps from the other cores
    function void busy_hub();
      for (int c = 1; c < cfg.cores && c < 4; c++)
        send_fence(c, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b0, 0, 1'b1, 16'h0990 + 16'(c)));
    endfunction

    task others_idle();
      for (int c = 1; c < cfg.cores; c++) fence_idle(c);
    endtask

    virtual task run();
      bit accepted;
      longint unsigned pushed;
      longint unsigned answers;
      setup(2);
      for (int busy = 1; busy >= 0; busy--) begin
        for (int delay = 0; delay <= 4; delay++) begin
          hold(0, delay, 1);
          if (busy) begin
            busy_hub();
            wait_cycles(4);
          end

          // the fence and the request are driven in the same cycle at delay 0
          remap(delay);
          send_fence(0, page_fence(delay));
          pushed = zt_cycle;
          while (zt_cycle < pushed + delay) wait_cycles(1);
          sleep_wait(0, PWR_RET, busy ? 0 : -1, accepted);
          zt_info($sformatf("%s hub: RET %0d cycles after the broadcast, %s", busy ? "busy" : "idle",
                            delay, accepted ? "accepted" : "denied"));

          // a second request while the broadcast is still pending is denied again
          if (busy && !accepted && env.fence[0].busy) begin
            wait_cycles(1 + delay % 4);
            sleep_wait(0, PWR_RET, env.fence[0].busy ? 0 : -1, accepted);
          end
          if (accepted) wake_wait(0);
          fence_idle(0);
          others_idle();
          check_pages(0, delay, 1, "after the broadcast");

          // with nothing pending the same request is accepted
          sleep_now(0, PWR_RET);
          wake_wait(0);
        end
      end

      // a broadcast presented in each of the first DRAINING cycles
      for (int delay = 0; delay <= 5; delay++) begin
        busy_hub();
        wait_cycles(4);
        remap(10 + delay);
        answers = ctl(0).answers;
        ctl(0).sleep(PWR_RET, -1);
        pushed = zt_cycle;
        while (zt_cycle < pushed + delay) wait_cycles(1);
        send_fence(0, page_fence(10 + delay));
        wait_answer(0, answers, accepted);
        zt_info($sformatf("broadcast %0d cycles into the drain: %s, fence %s", delay,
                          ctl(0).last_accept ? "accepted" : "denied",
                          env.fence[0].busy ? "taken" : "not taken"));
        if (ctl(0).last_accept) wake_wait(0);
        fence_idle(0);
        others_idle();
      end
    endtask
  endclass

  // Requests that make no sense in the core's state
  class zt_pwr_deny_state extends zt_power_test;
    virtual function string name();
      return "pwr_deny_state";
    endfunction

    static function zt_test_base make();
      zt_pwr_deny_state test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_pwr_state_e kinds[2] = '{PWR_RET, PWR_OFF};
      zt_core_status_t status;
      bit accepted;
      bit seen;
      int unsigned depth;
      setup(2);
      depth = cfg.sq_depth;

      // RUN while AWAKE
      for (int c = 0; c < cfg.cores; c++) request_wait(c, PWR_RUN, 0, accepted);

      // sleep while REPLAY: a reset without a handshake fills the queue, and its end replays it
      foreach (kinds[k]) begin
        ctl(1).reset(60 + 40 * depth, 1'b0);
        wait_cycles(12);
        queue_fences(0, 100, depth);
        while (ctl(1).resetting) wait_cycles(1);
        seen = 1'b0;
        for (int n = 0; n < 40 && !seen; n++) begin
          read_status(1, status);
          seen = (status.state == CS_REPLAY);
        end
        require(seen, "core 1 never read REPLAY after a reset with a full queue");
        if (seen) begin
          request_wait(1, kinds[k], (depth >= 16) ? 0 : -1, accepted);
          zt_info($sformatf("%s during REPLAY of %0d fences: %s", kinds[k].name(), depth,
                            accepted ? "accepted" : "denied"));
          if (accepted) wake_wait(1);
        end
        wait_ready(1);
        check_pages(1, 100, depth, "after the replay");
      end
      zt_info("a sleep request while DRAINING needs a second request during the first, which the four-phase handshake does not allow; not tested");
    endtask
  endclass

  // A drain with walks, fills, a hint and a fence in flight
  class zt_pwr_drain extends zt_power_test;
    virtual function string name();
      return "pwr_drain";
    endfunction

    static function zt_test_base make();
      zt_pwr_drain test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned delays[8] = '{0, 2, 8, 20, 38, 44, 50, 70};
      int unsigned first;
      bit accepted;
      setup(1);
      foreach (delays[r]) begin
        first = 16 * r;
        for (int k = 0; k < 6; k++)
          lookup(0, k % 3, page_va(first + k) + 64'h40, (k % 3 == 2) ? ACC_STORE : ACC_LOAD);
        lookup(0, ITLB_PORT, page_va(first + 6) + 64'hFC8, ACC_FETCH);
        send_fence(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b0, 0, 1'b1, (r % 2) ? POWER_ASID : 16'h0123));
        wait_cycles(delays[r]);
        sleep_wait(0, (r % 2) ? PWR_OFF : PWR_RET, 1, accepted);
        zt_info($sformatf("round %0d: sleep requested %0d cycles after the misses, %s", r, delays[r],
                          accepted ? "accepted" : "denied"));
        if (accepted) wake_wait(0);
        settle();
        check_pages(0, first, 8, $sformatf("round %0d after the wake", r));
      end
    endtask
  endclass

  // DR-6: OFF with core_ret_rst_n left high, and OFF with both resets
  class zt_pwr_off_ret_high extends zt_power_test;
    virtual function string name();
      return "pwr_off_ret_high";
    endfunction

    static function zt_test_base make();
      zt_pwr_off_ret_high test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned first;
      setup(2);
      for (int r = 0; r < 6; r++) begin
        first = 16 * r;
        ctl(1).ret_high_in_off = (r % 3 != 2);
        hold(1, first, 8);
        sleep_now(1, PWR_OFF);

        // half the edits are fenced while core 1 is off, half never
        queue_fences(0, first, 4);
        for (int i = 4; i < 8; i++) remap(first + i);
        wait_cycles(30);
        wake_wait(1);
        check_pages(1, first, 8, $sformatf("round %0d after OFF with core_ret_rst_n %s", r,
                                           ctl(1).ret_high_in_off ? "high" : "low"));
      end
    endtask
  endclass

  // The first lookup is taken in the cycle the ports open after each kind of wake
  class zt_pwr_first_lookup extends zt_power_test;
    virtual function string name();
      return "pwr_first_lookup";
    endfunction

    static function zt_test_base make();
      zt_pwr_first_lookup test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      string kinds[4] = '{"RET", "OFF", "reset", "reset with retention"};
      int unsigned gaps[2] = '{1, 10};
      int unsigned first;
      longint unsigned limit;
      setup(1);
      foreach (kinds[k]) begin
        foreach (gaps[g]) begin
          first = 16 * (2 * k + g);
          hold(0, first, 4);
          ctl(0).run_gap_min = gaps[g];
          ctl(0).run_gap_max = gaps[g];
          if (k < 2) begin
            sleep_now(0, (k == 0) ? PWR_RET : PWR_OFF);
            if (!ctl(0).asleep()) continue;
          end else begin
            ctl(0).reset(30, k == 3);
          end
          wait_cycles(6);

          // lookups wait on every port while the core is down
          lookup_all_ports(0, page_va(first + 1) + 64'h30);
          if (k < 2) wake_wait(0);
          limit = zt_cycle + cfg.watchdog;
          while (ctl(0).resetting || ctl(0).view != PV_AWAKE || !ctl(0).wake_measured) begin
            if (zt_cycle > limit) $fatal(1, "watchdog: no lookup taken after the wake");
            wait_cycles(1);
          end
          require(ctl(0).first_take_at == ctl(0).first_ready_at,
                  $sformatf("%s: ports ready at cycle %0d, first waiting lookup taken at %0d",
                            kinds[k], ctl(0).first_ready_at, ctl(0).first_take_at));
          zt_info($sformatf("%s, RUN %0d cycles after release: first lookup %0d cycles after %s", kinds[k],
                            gaps[g], ctl(0).wake_latency, (k < 2) ? "RUN" : "the reset ended"));
          settle();
          check_pages(0, first, 4, kinds[k]);
        end
      end
    endtask
  endclass

  // Each reset alone under traffic and broadcasts, and resets inside the power sequence
  class zt_pwr_resets extends zt_power_test;
    virtual function string name();
      return "pwr_resets";
    endfunction

    static function zt_test_base make();
      zt_pwr_resets test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    int unsigned next_page;

    // Broadcast a remapped page from a random awake core other than the one under test
    task background_fence(int unsigned target);
      int unsigned issuer;
      if (cfg.cores < 2) return;
      issuer = (target + 1 + $urandom_range(cfg.cores - 2)) % cfg.cores;
      if (!env.fence[issuer].idle() || ctl(issuer).view != PV_AWAKE) return;
      next_page = (next_page + 1) % 64;
      remap(128 + next_page);
      send_fence(issuer, page_fence(128 + next_page));
    endtask

    task run_traffic(int unsigned target, int unsigned cycles);
      for (int n = 0; n < cycles; n++) begin
        if (n % 37 == 5) background_fence(target);
        wait_cycles(1);
      end
    endtask

    virtual task run();
      longint unsigned reads;
      int unsigned hold_cycles;
      setup(1);
      for (int c = 0; c < cfg.cores; c++) begin
        env.lsu[c].reuse_pct = 60;
      end
      traffic(1'b1, 30);
      for (int round = 0; round < 2; round++) begin
        for (int c = 0; c < cfg.cores; c++) begin
          // core_rst_n alone
          hold_cycles = $urandom_range(3, 40);
          zt_info($sformatf("core %0d: core_rst_n alone for %0d cycles", c, hold_cycles));
          ctl(c).reset(hold_cycles, 1'b0);
          run_traffic(c, hold_cycles + 200);

          // both slice resets
          hold_cycles = $urandom_range(3, 40);
          zt_info($sformatf("core %0d: core_rst_n and core_ret_rst_n for %0d cycles", c, hold_cycles));
          ctl(c).reset(hold_cycles, 1'b1);
          run_traffic(c, hold_cycles + 200);

          // core_ret_rst_n alone changes nothing
          zt_info($sformatf("core %0d: core_ret_rst_n alone for 40 cycles", c));
          ctl(c).reset(40, 1'b1, 1'b0);
          wait_cycles(1);
          for (int n = 0; n < 44; n++) begin
            if (!ctl(c).resetting) break;
            for (int p = 0; p < DTLB_PORTS; p++)
              require(env.vif.dtlb_lsu_ready[c][p],
                      $sformatf("core %0d DTLB port %0d closed under core_ret_rst_n alone", c, p));
            wait_cycles(1);
          end
          run_traffic(c, 100);

          // a reset while the slice drains for sleep
          hold_cycles = $urandom_range(3, 30);
          ctl(c).sleep(PWR_RET, -1);
          wait_cycles($urandom_range(2, 8));
          zt_info($sformatf("core %0d: reset for %0d cycles during the drain", c, hold_cycles));
          env.core_hold[c] = hold_cycles;
          while (ctl(c).phase != 0 || env.core_hold[c] != 0) wait_cycles(1);
          if (ctl(c).asleep()) wake_wait(c);
          run_traffic(c, 200);
        end
      end
      traffic(1'b0);
      settle();

      // a reset in each of the first cycles of a replay
      if (cfg.cores >= 2) begin
        for (int k = 1; k <= 8; k++) begin
          hold(1, 16, 4);
          sleep_now(1, PWR_RET);
          queue_fences(0, 16, 4);
          ctl(1).run_gap_min = 1;
          ctl(1).run_gap_max = 1;
          ctl(1).wake();
          while (ctl(1).view != PV_WAKING || ctl(1).gap_running) wait_cycles(1);
          while (zt_cycle < ctl(1).run_at + k + 8) wait_cycles(1);
          zt_info($sformatf("core 1: reset %0d cycles after RUN, during the replay", k + 8));
          env.core_hold[1] = 6;
          while (env.core_hold[1] != 0 || ctl(1).phase != 0) wait_cycles(1);
          wait_ready(1);
          check_pages(1, 16, 4, $sformatf("reset %0d cycles into the replay", k + 8));
        end
      end

      // the cluster reset while cores sleep wakes every core
      for (int c = 1; c < cfg.cores; c++) sleep_now(c, (c % 2) ? PWR_RET : PWR_OFF);
      reset_cluster(12);
      for (int c = 0; c < cfg.cores; c++) begin
        wait_ready(c);
        expect_status(c, CS_AWAKE, 0, 0, "after the cluster reset");
      end
      reads = ar_reads(0);
      check_pages(0, 0, 4, "after the cluster reset");
      require(ar_reads(0) > reads, "the L1s kept entries through the cluster reset");
    endtask
  endclass

  // Broadcasts that complete while a core is reset without a handshake, over pages it holds
  class zt_pwr_reset_bcast extends zt_power_test;
    virtual function string name();
      return "pwr_reset_bcast";
    endfunction

    static function zt_test_base make();
      zt_pwr_reset_bcast test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned holds[4] = '{12, 60, 250, 700};
      int unsigned first;
      int unsigned fenced;
      setup(2);
      foreach (holds[h]) begin
        for (int ret = 0; ret < 2; ret++) begin
          first = 32 * (2 * h + ret);
          hold(1, first, 16);
          ctl(1).reset(holds[h], ret);
          wait_cycles(4);

          // fence as many held pages as the reset lasts, one broadcast at a time
          fenced = 0;
          while (ctl(1).resetting && fenced < 16) begin
            remap(first + fenced);
            fence_wait(0, page_fence(first + fenced));
            fenced++;
          end
          while (ctl(1).resetting) wait_cycles(1);
          wait_ready(1);
          zt_info($sformatf("core 1 reset for %0d cycles%s, %0d broadcasts done during it",
                            holds[h], ret ? " with retention" : "", fenced));
          check_pages(1, first, 16, $sformatf("after a %0d-cycle reset%s", holds[h],
                                               ret ? " with retention" : ""));
        end
      end
    endtask
  endclass

  // A full sleep queue replays within the target, from RUN at the power port to the first lookup
  class zt_replay_latency extends zt_power_test;
    virtual function string name();
      return "replay_latency";
    endfunction

    static function zt_test_base make();
      zt_replay_latency test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned gaps[2] = '{1, 16};
      int unsigned depth;
      longint unsigned worst;
      setup(2);
      depth = cfg.sq_depth;
      worst = 0;
      foreach (gaps[g]) begin
        hold(1, 0, depth);
        sleep_now(1, PWR_RET);
        queue_fences(0, 0, depth);
        expect_status(1, CS_ASLEEP_RET, depth, 0, "full queue");

        // lookups wait on every port; RUN follows the release of the resets after the gap
        lookup_all_ports(1, page_va(depth + 4) + 64'h30);
        ctl(1).run_gap_min = gaps[g];
        ctl(1).run_gap_max = gaps[g];
        wake_wait(1);
        while (!ctl(1).wake_measured) wait_cycles(1);
        zt_info($sformatf("RUN %0d cycles after the reset release: first lookup %0d cycles after RUN",
                          gaps[g], ctl(1).wake_latency));
        if (ctl(1).wake_latency > worst) worst = ctl(1).wake_latency;
        settle();
        check_pages(1, 0, depth, "after the replay");
      end

      // The figure counts from RUN at the cluster's power port, so it includes the two-flop
      // synchronizer of that port
      $display("FIGURE replay_latency %0d cycles for %0d fences target %0d at %0d fences", worst,
               depth, REPLAY_TARGET, REPLAY_TARGET_DEPTH);
      if (depth <= REPLAY_TARGET_DEPTH && worst > REPLAY_TARGET)
        zt_error($sformatf("a full queue of %0d fences took %0d cycles from RUN to the first lookup, target %0d",
                           depth, worst, REPLAY_TARGET));
    endtask
  endclass

endpackage
