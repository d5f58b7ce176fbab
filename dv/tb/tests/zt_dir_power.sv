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

    // Port watch around resets, sampled at the clock edge as the monitor samples
    bit watching;
    bit port_open[CORES_MAX];
    bit reset_seen[CORES_MAX];
    bit open_taken[CORES_MAX];
    longint unsigned open_at[CORES_MAX];
    longint unsigned closed_cycles[CORES_MAX];
    int unsigned closed_errors;

    function bit lookup_open(int unsigned core);
      for (int p = 0; p < DTLB_PORTS; p++) if (env.vif.dtlb_lsu_ready[core][p]) return 1'b1;
      return env.vif.itlb_ifu_ready[core];
    endfunction

    function bit lookup_taken_now(int unsigned core);
      for (int p = 0; p < DTLB_PORTS; p++)
        if (env.vif.dtlb_lsu_ready[core][p] && env.vif.lsu_dtlb_req[core][p].valid) return 1'b1;
      return env.vif.itlb_ifu_ready[core] && env.vif.ifu_itlb_req[core].valid;
    endfunction

    function void sample_ports();
      bit in_reset;
      for (int c = 0; c < cfg.cores; c++) begin
        in_reset = !env.vif.rst_n || !env.vif.core_rst_n[c];
        port_open[c] = lookup_open(c);

        // no port takes a transfer in any cycle its reset input is asserted
        if (in_reset) begin
          if ((port_open[c] || env.vif.fence_core_ready[c]) && closed_errors < 8) begin
            closed_errors++;
            zt_error($sformatf("core %0d port ready with %s asserted", c,
                               env.vif.rst_n ? "core_rst_n" : "rst_n"));
          end
          reset_seen[c] = 1'b1;
          continue;
        end
        if (!port_open[c]) closed_cycles[c]++;

        // the first cycle the ports open after a reset
        if (reset_seen[c] && port_open[c]) begin
          reset_seen[c] = 1'b0;
          open_at[c] = zt_cycle;
          open_taken[c] = lookup_taken_now(c);
        end
      end
    endfunction

    task watch_ports();
      if (watching) return;
      watching = 1'b1;
      fork
        forever begin
          @(posedge env.vif.clk);
          sample_ports();
        end
      join_none
    endtask

    // Present a lookup on every port of a core whose reset has not ended yet
    function void wait_on_ports(int unsigned core, logic [63:0] va);
      open_taken[core] = 1'b0;
      lookup_all_ports(core, va);
    endfunction

    // After a reset, the lookups waiting on a core must be taken in the first cycle its ports open
    task expect_first_take(int unsigned core, string when);
      longint unsigned limit;
      limit = zt_cycle + cfg.watchdog;
      while (reset_seen[core] || !port_open[core]) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: core %0d ports never opened after %s", core, when);
        wait_cycles(1);
      end
      require(open_taken[core],
              $sformatf("%s: core %0d ports opened at cycle %0d without taking the waiting lookup",
                        when, core, open_at[core]));
    endtask

    // Wait until a reset the test asserted through the environment has ended
    task wait_core_reset(int unsigned core);
      while (env.core_hold[core] != 0) wait_cycles(1);
      wait_cycles(1);
      while (env.core_in_reset[core] && !ctl(core).holding_core) wait_cycles(1);
    endtask

    // Load pages and require every one of them to be walked again
    task check_walked(int unsigned core, int unsigned first, int unsigned count, string when);
      longint unsigned reads;
      reads = ar_reads(core);
      check_pages(core, first, count, when);
      require(ar_reads(core) >= reads + count,
              $sformatf("%s: core %0d read %0d PTEs for %0d pages, expected a walk each", when, core,
                        ar_reads(core) - reads, count));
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
      int unsigned overflows;
      zt_core_status_t status;
      setup(2);
      depth = cfg.sq_depth;
      counts = '{depth - 1, depth, depth + 1, depth + 3};
      read_status(1, status);
      overflows = status.overflows;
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

        // one append to a full queue is one overflow; later fences fold into the marker
        if (counts[r] > depth) overflows++;
        read_status(1, status);
        require(status.overflows == 8'(overflows),
                $sformatf("round %0d: CORE_STATUS[1].OVERFLOWS %0d, expected %0d", r,
                          status.overflows, overflows));
        check_pages(1, first, counts[r], $sformatf("round %0d after replay", r));
        check_pages(2 % cfg.cores, first, counts[r], $sformatf("round %0d on an awake core", r));
      end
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

  // The unused state encoding is denied in AWAKE, ASLEEP_RET and ASLEEP_OFF and changes nothing
  class zt_pwr_state3 extends zt_power_test;
    virtual function string name();
      return "pwr_state3";
    endfunction

    static function zt_test_base make();
      zt_pwr_state3 test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    task request_unused(int unsigned core, string when);
      longint unsigned closed;
      bit accepted;
      closed = closed_cycles[core];
      request_wait(core, zt_pwr_state_e'(PWR_STATE_UNUSED), 0, accepted);
      zt_info($sformatf("core %0d: state 3 %s", core, when));
      if (when == "while AWAKE")
        require(closed_cycles[core] == closed,
                $sformatf("core %0d ports closed for %0d cycles during a request for state 3", core,
                          closed_cycles[core] - closed));
    endtask

    virtual task run();
      longint unsigned reads;
      setup(2);
      watch_ports();

      // AWAKE keeps its ports open and its L1 entries
      hold(0, 0, 4);
      reads = ar_reads(0);
      request_unused(0, "while AWAKE");
      expect_status(0, CS_AWAKE, 0, 0, "after state 3 while AWAKE");
      check_pages(0, 0, 4, "after state 3 while AWAKE");
      require(ar_reads(0) == reads,
              $sformatf("core 0 walked %0d times after state 3 while AWAKE", ar_reads(0) - reads));

      // ASLEEP_RET keeps its queue and replays it on RUN
      hold(1, 8, 4);
      sleep_now(1, PWR_RET);
      queue_fences(0, 8, 2);
      request_unused(1, "while ASLEEP_RET");
      expect_status(1, CS_ASLEEP_RET, 2, 0, "after state 3 while ASLEEP_RET");
      wake_wait(1);
      expect_status(1, CS_AWAKE, 0, 0, "after the wake from RET");
      check_pages(1, 8, 4, "after state 3 while ASLEEP_RET");

      // ASLEEP_OFF stays asleep and wakes empty
      sleep_now(1, PWR_OFF);
      request_unused(1, "while ASLEEP_OFF");
      expect_status(1, CS_ASLEEP_OFF, 0, 0, "after state 3 while ASLEEP_OFF");
      wake_wait(1);
      check_walked(1, 8, 4, "after state 3 while ASLEEP_OFF");

      // a RET request right after the deny is served as usual
      sleep_now(0, PWR_RET);
      wake_wait(0);
      check_pages(0, 0, 4, "RET after state 3");
    endtask
  endclass

  // A slice reset with core_ret_rst_n while a sleep request drains: the request is denied and the
  // core wakes as from OFF
  class zt_pwr_reset_drain_ret extends zt_power_test;
    virtual function string name();
      return "pwr_reset_drain_ret";
    endfunction

    static function zt_test_base make();
      zt_pwr_reset_drain_ret test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned delays[3] = '{6, 9, 14};
      int unsigned first;
      longint unsigned count;
      bit accepted;
      setup(1);
      watch_ports();
      foreach (delays[r]) begin
        first = 24 * r;

        // two held pages change without a fence, which only the loss of the L1s makes visible
        hold(0, first, 4);
        remap(first);
        remap(first + 1);

        // cold misses keep the slice busy, so the drain cannot end before the reset
        for (int k = 0; k < 6; k++) lookup(0, k % 3, page_va(first + 8 + k) + 64'h40, ACC_LOAD);
        wait_cycles(2);
        count = ctl(0).answers;
        ctl(0).sleep((r % 2) ? PWR_OFF : PWR_RET, 0);
        wait_cycles(1);
        while (zt_cycle < ctl(0).since + delays[r]) wait_cycles(1);
        require(!port_open[0] && ctl(0).phase == 1,
                $sformatf("round %0d: core 0 not draining %0d cycles after the request", r,
                          delays[r]));
        zt_info($sformatf("round %0d: slice reset with core_ret_rst_n %0d cycles into the drain of %s",
                          r, delays[r], (r % 2) ? "OFF" : "RET"));
        env.core_ret_lost[0] = 1'b1;
        env.core_hold[0] = 10 + 7 * r;
        wait_cycles(2);
        wait_on_ports(0, page_va(first + 4) + 64'h30);
        wait_answer(0, count, accepted);
        require(!accepted, $sformatf("round %0d: sleep request accepted across the reset", r));
        wait_core_reset(0);
        env.core_ret_lost[0] = 1'b0;
        expect_first_take(0, $sformatf("round %0d reset end", r));
        wait_ready(0);
        settle();
        expect_status(0, CS_AWAKE, 0, 0, $sformatf("round %0d after the reset", r));
        check_walked(0, first, 4, $sformatf("round %0d after the reset", r));
        check_pages(0, first + 8, 6, $sformatf("round %0d misses lost to the reset", r));
      end
    endtask
  endclass

  // A slice reset with core_ret_rst_n during a replay: RUN is kept and accepted, and the core wakes
  // as from OFF with the queue gone
  class zt_pwr_reset_replay_ret extends zt_power_test;
    virtual function string name();
      return "pwr_reset_replay_ret";
    endfunction

    static function zt_test_base make();
      zt_pwr_reset_replay_ret test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned delays[$] = '{10, 12, 14};
      int unsigned first;
      int unsigned depth;
      int unsigned delay;
      bit keep_ret;

      // +delay=N runs one round with the reset N cycles after RUN, and +keep_ret leaves
      // core_ret_rst_n high so that the L1s keep their entries through the reset
      if ($value$plusargs("delay=%d", delay)) delays = '{delay};
      keep_ret = $test$plusargs("keep_ret");
      setup(2);
      watch_ports();
      depth = cfg.sq_depth;
      foreach (delays[r]) begin
        first = 40 * r;
        hold(1, first, depth + 2);
        sleep_now(1, PWR_RET);
        queue_fences(0, first, depth);
        remap(first + depth);
        remap(first + depth + 1);
        expect_status(1, CS_ASLEEP_RET, depth, 0, $sformatf("round %0d full queue", r));

        ctl(1).run_gap_min = 1;
        ctl(1).run_gap_max = 1;
        ctl(1).wake();
        while (ctl(1).view != PV_WAKING || ctl(1).gap_running) wait_cycles(1);
        while (zt_cycle < ctl(1).run_at + delays[r]) wait_cycles(1);
        require(!port_open[1] && ctl(1).phase == 1,
                $sformatf("round %0d: core 1 no longer replaying %0d cycles after RUN", r, delays[r]));
        zt_info($sformatf("round %0d: slice reset%s %0d cycles after RUN, %0d fences queued", r,
                          keep_ret ? "" : " with core_ret_rst_n", delays[r], depth));
        env.core_ret_lost[1] = !keep_ret;
        env.core_hold[1] = 6 + 5 * r;
        wait_cycles(2);
        wait_on_ports(1, page_va(first + 1) + 64'h30);
        wait_core_reset(1);
        env.core_ret_lost[1] = 1'b0;
        expect_first_take(1, $sformatf("round %0d reset end", r));
        while (ctl(1).phase != 0 || ctl(1).view != PV_AWAKE) wait_cycles(1);
        wait_ready(1);
        settle();
        expect_status(1, CS_AWAKE, 0, 0, $sformatf("round %0d after the reset", r));
        // Require walks of the fenced pages only with +keep_ret, because the L1s keep the two
        // pages remapped without a fence
        check_walked(1, first + 2, keep_ret ? depth - 2 : depth,
                     $sformatf("round %0d after the reset", r));
        check_pages(1, first, 2, $sformatf("round %0d waiting pages", r));
      end
    endtask
  endclass

  // A slice reset with core_ret_rst_n while asleep in RET: the core stays asleep with its queue, and
  // wakes on RUN with its L1s empty
  class zt_pwr_reset_asleep_ret extends zt_power_test;
    virtual function string name();
      return "pwr_reset_asleep_ret";
    endfunction

    static function zt_test_base make();
      zt_pwr_reset_asleep_ret test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Lost retention turns ASLEEP_RET into ASLEEP_OFF with an empty queue by the end of the reset.
    // During the reset the change may not have been made yet, so either state is taken there.
    task expect_asleep(int unsigned core, bit ended, string when);
      zt_core_status_t status;
      read_status(core, status);
      require((status.state == CS_ASLEEP_OFF && (status.count == 0 || !ended) && !status.marker) ||
              (status.state == CS_ASLEEP_RET && !ended && !status.marker),
              $sformatf("%s: CORE_STATUS[%0d] state %0d, %0d queued, marker %0d", when, core,
                        status.state, status.count, status.marker));
      zt_info($sformatf("%s: core %0d reads state %0d with %0d queued", when, core, status.state,
                        status.count));
    endtask

    virtual task run();
      string kinds[2] = '{"slice reset with core_ret_rst_n", "core_ret_rst_n inside the sleep's own reset"};
      int unsigned first;
      setup(2);
      watch_ports();
      foreach (kinds[k]) begin
        first = 16 * k;

        // the first kind sleeps with core_rst_n high, so that the reset starts while asleep
        ctl(1).hold_resets = (k == 1);
        hold(1, first, 8);
        sleep_now(1, PWR_RET);
        queue_fences(0, first, 3);
        remap(first + 3);
        remap(first + 4);
        if (k == 1) while (!env.core_in_reset[1]) wait_cycles(1);
        wait_cycles(5);
        zt_info($sformatf("core 1 asleep in RET with 3 fences queued: %s", kinds[k]));
        env.core_ret_lost[1] = 1'b1;
        env.core_hold[1] = 20;
        wait_cycles(4);
        expect_asleep(1, 1'b0, $sformatf("%s, during it", kinds[k]));
        wait_core_reset(1);
        env.core_ret_lost[1] = 1'b0;
        ctl(1).hold_resets = 1'b1;
        wait_cycles(12);
        expect_asleep(1, 1'b1, $sformatf("%s, after it", kinds[k]));
        require(!port_open[1], $sformatf("%s: core 1 ports open while asleep", kinds[k]));

        // the wake replays the queue into empty L1s
        wait_on_ports(1, page_va(first + 5) + 64'h30);
        wake_wait(1);
        expect_first_take(1, $sformatf("%s, wake", kinds[k]));
        settle();
        expect_status(1, CS_AWAKE, 0, 0, $sformatf("%s, after the wake", kinds[k]));
        check_walked(1, first, 5, $sformatf("%s, after the wake", kinds[k]));
        check_pages(1, first + 5, 3, $sformatf("%s, after the wake", kinds[k]));
      end
    endtask
  endclass

  // The cluster reset while a core replays a full queue: every core wakes as from OFF
  class zt_pwr_cluster_replay extends zt_power_test;
    virtual function string name();
      return "pwr_cluster_replay";
    endfunction

    static function zt_test_base make();
      zt_pwr_cluster_replay test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned delays[2] = '{3, 9};
      int unsigned first;
      int unsigned depth;
      setup(2);
      watch_ports();
      depth = cfg.sq_depth;
      foreach (delays[r]) begin
        first = 40 * r;
        hold(0, first + depth + 4, 4);
        hold(1, first, depth + 2);
        sleep_now(1, PWR_RET);
        queue_fences(0, first, depth);
        remap(first + depth);
        remap(first + depth + 1);

        ctl(1).run_gap_min = 1;
        ctl(1).run_gap_max = 1;
        ctl(1).wake();
        while (ctl(1).view != PV_WAKING || ctl(1).gap_running) wait_cycles(1);
        while (zt_cycle < ctl(1).run_at + delays[r]) wait_cycles(1);
        require(!port_open[1] && ctl(1).phase == 1,
                $sformatf("round %0d: core 1 no longer replaying %0d cycles after RUN", r, delays[r]));
        zt_info($sformatf("round %0d: cluster reset %0d cycles after RUN, %0d fences queued", r,
                          delays[r], depth));
        env.cluster_hold = 12;
        wait_cycles(2);
        for (int c = 0; c < cfg.cores; c++) wait_on_ports(c, page_va(first + depth + 2) + 64'h30);
        while (env.cluster_hold != 0 || !env.vif.rst_n) wait_cycles(1);
        for (int c = 0; c < cfg.cores; c++)
          expect_first_take(c, $sformatf("round %0d cluster reset end", r));
        for (int c = 0; c < cfg.cores; c++) wait_ready(c);
        settle();
        for (int c = 0; c < cfg.cores; c++)
          expect_status(c, CS_AWAKE, 0, 0, $sformatf("round %0d after the cluster reset", r));
        check_walked(1, first, depth + 2, $sformatf("round %0d after the cluster reset", r));
        check_walked(0, first + depth + 4, 4, $sformatf("round %0d after the cluster reset", r));
      end
    endtask
  endclass

  // The cluster reset while core 0 drains a RET or OFF request: the request is never answered,
  // every core wakes as from OFF with its L1s empty and its queue clear, and the handshake works
  // again after the reset
  class zt_pwr_cluster_drain extends zt_power_test;
    virtual function string name();
      return "pwr_cluster_drain";
    endfunction

    static function zt_test_base make();
      zt_pwr_cluster_drain test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned delays[2] = '{6, 11};
      int unsigned first;
      longint unsigned count;
      zt_pwr_state_e state;
      setup(2);
      watch_ports();
      foreach (delays[r]) begin
        first = 32 * r;
        state = (r % 2) ? PWR_OFF : PWR_RET;

        // held pages on both cores, two of them changed without a fence
        hold(0, first, 4);
        hold(1, first + 8, 4);
        remap(first);
        remap(first + 8);

        // cold misses keep the slice busy, so the drain cannot end before the reset
        for (int k = 0; k < 6; k++) lookup(0, k % 3, page_va(first + 16 + k) + 64'h40, ACC_LOAD);
        wait_cycles(2);
        count = ctl(0).answers;
        ctl(0).sleep(state, -1);
        wait_cycles(1);
        while (zt_cycle < ctl(0).since + delays[r]) wait_cycles(1);
        require(!port_open[0] && ctl(0).phase == 1,
                $sformatf("round %0d: core 0 not draining %0d cycles after the request", r,
                          delays[r]));
        zt_info($sformatf("round %0d: cluster reset %0d cycles into the drain of %s", r, delays[r],
                          state.name()));
        env.cluster_hold = 12;
        wait_cycles(2);
        for (int c = 0; c < cfg.cores; c++) wait_on_ports(c, page_va(first + 4) + 64'h30);
        while (env.cluster_hold != 0 || !env.vif.rst_n) wait_cycles(1);
        for (int c = 0; c < cfg.cores; c++)
          expect_first_take(c, $sformatf("round %0d cluster reset end", r));
        for (int c = 0; c < cfg.cores; c++) wait_ready(c);
        settle();
        require(ctl(0).answers == count,
                $sformatf("round %0d: %s request answered across the cluster reset", r,
                          state.name()));
        for (int c = 0; c < cfg.cores; c++)
          expect_status(c, CS_AWAKE, 0, 0, $sformatf("round %0d after the cluster reset", r));
        check_walked(0, first, 4, $sformatf("round %0d after the cluster reset", r));
        check_walked(1, first + 8, 4, $sformatf("round %0d after the cluster reset", r));
        check_pages(0, first + 16, 6, $sformatf("round %0d misses lost to the reset", r));

        // a sleep and wake after the reset
        hold(0, first + 24, 2);
        sleep_now(0, state);
        wake_wait(0);
        settle();
        expect_status(0, CS_AWAKE, 0, 0, $sformatf("round %0d after the next wake", r));
        check_pages(0, first + 24, 2, $sformatf("round %0d after the next wake", r));
      end
    endtask
  endclass

  // A demand miss into a prefetch walk's page, swept around a sleep request of the same core. At
  // the ports the prefetch MSHR counts as held at the drain when the prefetch walk's leaf read was
  // issued before the ports closed and its R beat came after the cycle following the close, since
  // the drain releases prefetch MSHRs one cycle after it closes the ports.
  class zt_pwr_drain_prefetch extends zt_power_test;
    virtual function string name();
      return "pwr_drain_prefetch";
    endfunction

    static function zt_test_base make();
      zt_pwr_drain_prefetch test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    localparam logic [63:0] STREAM_BASE = 64'h20_0000_0000;
    localparam int unsigned STREAM_PAGES = 8;

    // sleep request this many cycles after the prefetch's leaf read
    localparam int unsigned REQUEST_LEAD = 14;

    // walker reads of core 0 by address, with the first read and beat of each, and the close of
    // its ports
    int unsigned leaf_reads[logic [PA_W-1:0]];
    longint unsigned leaf_ar_at[logic [PA_W-1:0]];
    longint unsigned leaf_r_at[logic [PA_W-1:0]];
    bit close_armed;
    longint unsigned close_at;
    zt_page stream_pages[$];

    // variants: an OFF request, the swept miss a fetch, and the prefetch walk caught while it
    // still reads the pointer of a new 2 MiB region
    bit off;
    bit fetch;
    bit early;

    // Each round has a stream of its own. With early, the stream's fourth page opens a new 2 MiB
    // region, so that its prefetch walk reads a pointer PTE before the leaf.
    function logic [63:0] stream_va(int unsigned round, int unsigned index);
      if (early)
        return STREAM_BASE + 64'h40_0000 * 64'(round + 1) + 64'h1000 * 64'(index) - 64'h3000;
      return STREAM_BASE + 64'(round) * 64'h20_0000 + 64'(index) * 64'h1000;
    endfunction

    function void sample_reads();
      zt_axi_ar_t ar;
      logic [PA_W-1:0] addr;
      ar = env.vif.ptw_mem_ar[0];
      if (env.vif.ptw_mem_arvalid[0] && env.vif.mem_ptw_arready[0]) begin
        if (!leaf_reads.exists(ar.addr)) begin
          leaf_reads[ar.addr] = 0;
          leaf_ar_at[ar.addr] = zt_cycle;
        end
        leaf_reads[ar.addr]++;
      end
      if (env.vif.mem_ptw_rvalid[0] && env.vif.ptw_mem_rready[0]) begin
        addr = env.axi[0].addr[env.vif.mem_ptw_r[0].id];
        if (!leaf_r_at.exists(addr)) leaf_r_at[addr] = zt_cycle;
      end
      if (close_armed && !lookup_open(0)) begin
        close_armed = 1'b0;
        close_at = zt_cycle;
      end
    endfunction

    task watch_reads();
      fork
        forever begin
          @(posedge env.vif.clk);
          sample_reads();
        end
      join_none
    endtask

    // Let the throttle climb to level 3 after the wake
    task wait_level(int unsigned round);
      logic [APB_DATA_W-1:0] data;
      bit error;
      for (int n = 0; n < 60; n++) begin
        apb_read(zt_walk_base::bank_addr(0, zt_walk_base::BANK_PREF_STATUS), data, error);
        require(!error, "PREF_STATUS answered PSLVERR");
        if (data[1:0] == 2'd3) return;
        wait_cycles(4);
      end
      zt_info($sformatf("round %0d: prefetch level still %0d", round, data[1:0]));
    endtask

    function string plusarg_name();
      return $sformatf("pwr_drain_prefetch%s%s%s", off ? " off" : "", fetch ? " fetch" : "",
                       early ? " early" : "");
    endfunction

    // Read a counter of core 0, low word first
    task read_counter(zt_walk_base::zt_counter_e counter, output longint unsigned value);
      logic [APB_DATA_W-1:0] low;
      logic [APB_DATA_W-1:0] high;
      bit error;
      apb_read(zt_walk_base::bank_addr(0, zt_walk_base::counter_offset(counter)), low, error);
      require(!error, $sformatf("%s low word answered PSLVERR", counter.name()));
      apb_read(zt_walk_base::bank_addr(0, zt_walk_base::counter_offset(counter) + 8'd4), high,
               error);
      require(!error, $sformatf("%s high word answered PSLVERR", counter.name()));
      value = {high[15:0], low};
    endtask

    virtual task run();
      logic [PA_W-1:0] trigger;
      int unsigned port;
      zt_access_e access;
      longint unsigned answers_before;
      int first_offset;
      int last_offset;
      int offset;
      int unsigned round;
      logic [PA_W-1:0] leaf;
      longint unsigned start;
      longint unsigned limit;
      longint unsigned count;
      longint unsigned answers;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      bit seen;
      bit accepted;
      bit held;
      bit taken;
      int unsigned rounds;
      int unsigned found;
      int unsigned held_count;
      int unsigned merged;
      int unsigned own_walk;
      int unsigned after_wake;
      longint unsigned kills_before;
      longint unsigned kills;
      longint unsigned fences_before;
      longint unsigned fences;
      bit error;
      setup(1);
      watch_ports();
      watch_reads();
      off = $test$plusargs("off");
      fetch = $test$plusargs("fetch");
      early = $test$plusargs("early");
      port = fetch ? ITLB_PORT : 0;
      access = fetch ? ACC_FETCH : ACC_LOAD;
      zt_info($sformatf("%s request, swept miss on the %s, sleep timed from the prefetch walk's %s read",
                        off ? "OFF" : "RET", fetch ? "ITLB" : "DTLB", early ? "pointer" : "leaf"));
      first_offset = -12;
      last_offset = 6;
      void'($value$plusargs("first=%d", first_offset));
      void'($value$plusargs("last=%d", last_offset));
      rounds = 0;
      found = 0;
      held_count = 0;
      merged = 0;
      own_walk = 0;
      after_wake = 0;

      // short throttle intervals, so that the level climbs within each round
      apb_write(zt_walk_base::bank_addr(0, zt_walk_base::BANK_PREF_INTERVAL), 32'd8, error);
      require(!error, "PREF_INTERVAL write answered PSLVERR");
      for (int r = 0; r <= last_offset - first_offset; r++)
        for (int i = 0; i < STREAM_PAGES; i++)
          stream_pages.push_back(map_page(space, stream_va(r, i), PPN_W'(32'h50_0000 + r * 64 + i * 5)));
      read_counter(zt_walk_base::CNT_WALKS_KILLED, kills_before);
      read_counter(zt_walk_base::CNT_FENCES, fences_before);

      for (offset = first_offset; offset <= last_offset; offset++) begin
        round = offset - first_offset;
        rounds++;
        wait_ready(0);
        wait_level(round);

        // three demand misses one page apart train the stream; the third starts the prefetches
        lookup_wait(0, 0, stream_va(round, 0) + 64'h28, ACC_LOAD, PRIV_S, rsp, miss);
        lookup_wait(0, 0, stream_va(round, 1) + 64'h28, ACC_LOAD, PRIV_S, rsp, miss);
        leaf = world.mem.pte_addr(space.satp.ppn, space.satp.mode, stream_va(round, 3), 0);
        trigger = early ? world.mem.pte_addr(space.satp.ppn, space.satp.mode, stream_va(round, 3),
                                             1) : leaf;
        lookup(0, 0, stream_va(round, 2) + 64'h28, ACC_LOAD);

        // the prefetch walk of the next page reads its leaf PTE, or with early its pointer PTE
        limit = zt_cycle + 400;
        while (!leaf_reads.exists(trigger) && zt_cycle < limit) wait_cycles(1);
        seen = leaf_reads.exists(trigger);
        if (seen) found++;
        else zt_info($sformatf("offset %0d: no prefetch walk of page %h seen", offset,
                               stream_va(round, 3)));

        // the demand miss and the sleep request, each at its own cycle
        start = zt_cycle;
        answers = env.answers[0][port];
        count = ctl(0).answers;
        for (int n = 0; n <= REQUEST_LEAD + 12; n++) begin
          if (n == int'(REQUEST_LEAD) + offset) lookup(0, port, stream_va(round, 3) + 64'h30, access);
          if (n == int'(REQUEST_LEAD)) begin
            ctl(0).sleep(off ? PWR_OFF : PWR_RET, 1);
            close_at = 0;
            close_armed = 1'b1;
          end
          wait_cycles(1);
        end
        wait_answer(0, count, accepted);
        require(accepted, $sformatf("offset %0d: %s request denied", offset, off ? "OFF" : "RET"));
        taken = (env.answers[0][port] != answers);
        held = seen && close_at != 0 && leaf_ar_at[trigger] < close_at &&
            (!leaf_r_at.exists(leaf) || leaf_r_at[leaf] > close_at + 1);
        if (held) held_count++;
        wake_wait(0);
        settle();

        // the swept miss is answered, and a second miss response for its tag is a scoreboard
        // error
        require(env.answers[0][port] > answers && env.answered[0][port].kind != RSP_RETRY,
                $sformatf("offset %0d: swept lookup answered %0d times, last %s", offset,
                          env.answers[0][port] - answers, env.answered[0][port].kind.name()));
        require(env.sb.open_tags() == 0,
                $sformatf("offset %0d: %0d miss tags still open after the wake", offset,
                          env.sb.open_tags()));
        if (!taken) after_wake++;
        else if (leaf_reads.exists(leaf) && leaf_reads[leaf] == 1) merged++;
        else own_walk++;
        zt_info($sformatf("offset %0d: sleep %s, ports closed %0d cycles after the prefetch's %s read, prefetch MSHR %s at the drain, demand %s, %0d leaf reads",
                          offset, accepted ? "accepted" : "denied",
                          seen ? longint'(close_at) - longint'(leaf_ar_at[trigger]) : -1,
                          early ? "pointer" : "leaf",
                          held ? "held" : "not held",
                          !taken ? "taken after the wake" : "taken before the close",
                          leaf_reads.exists(leaf) ? leaf_reads[leaf] : 0));
        lookup_wait(0, fetch ? ITLB_PORT : 1, stream_va(round, 3) + 64'h38, access, PRIV_S, rsp,
                    miss);
        require(answer_page(rsp, miss) == stream_pages[round * STREAM_PAGES + 3].ppn,
                $sformatf("offset %0d: page %h answered frame %h after the wake", offset,
                          stream_va(round, 3), answer_page(rsp, miss)));
      end
      $display("FIGURE %s %0d offsets, prefetch walk seen in %0d, prefetch MSHR held at the drain in %0d, demand served by the prefetch walk in %0d, by its own walk in %0d, after the wake in %0d",
               plusarg_name(), rounds, found, held_count, merged, own_walk, after_wake);

      // The drains release prefetch walks but start no fence, so no kill is counted
      read_counter(zt_walk_base::CNT_WALKS_KILLED, kills);
      read_counter(zt_walk_base::CNT_FENCES, fences);
      zt_info($sformatf("WALKS_KILLED rose by %0d and FENCES by %0d over %0d drains",
                        kills - kills_before, fences - fences_before, rounds));
      require(kills == kills_before,
              $sformatf("WALKS_KILLED rose by %0d over %0d drains that started no fence",
                        kills - kills_before, rounds));
    endtask
  endclass

  // RUN while AWAKE is denied, and the controller drives another state (+change=1, 2 or 3) from
  // the cycle it sees the deny, with req still high for a few cycles. The state needs to be
  // stable only until the answer, so no check may fail, the ports stay open, and the handshakes
  // that follow work as usual.
  class zt_pwr_deny_change extends zt_power_test;
    virtual function string name();
      return "pwr_deny_change";
    endfunction

    static function zt_test_base make();
      zt_pwr_deny_change test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      int unsigned holds[3] = '{1, 3, 6};
      int change;
      longint unsigned reads;
      longint unsigned closed;
      bit accepted;
      change = 1;
      void'($value$plusargs("change=%d", change));
      setup(1);
      watch_ports();
      hold(0, 0, 4);
      reads = ar_reads(0);
      closed = closed_cycles[0];

      // deny with a changed state
      foreach (holds[n]) begin
        ctl(0).deny_state = change;
        ctl(0).deny_hold = holds[n];
        request_wait(0, PWR_RUN, 0, accepted);
        ctl(0).deny_state = -1;
        zt_info($sformatf("RUN denied, then %s driven for %0d cycles with req high",
                          state_text(zt_pwr_state_e'(change)), holds[n]));
        expect_status(0, CS_AWAKE, 0, 0, $sformatf("after a deny held %0d cycles", holds[n]));
      end
      require(closed_cycles[0] == closed,
              $sformatf("core 0 ports closed for %0d cycles after denied RUN requests",
                        closed_cycles[0] - closed));
      check_pages(0, 0, 4, "after the denies");
      require(ar_reads(0) == reads,
              $sformatf("core 0 walked %0d times for pages its L1s held", ar_reads(0) - reads));

      // later handshakes
      request_wait(0, PWR_RUN, 0, accepted);
      sleep_now(0, PWR_RET);
      expect_status(0, CS_ASLEEP_RET, 0, 0, "after RET");
      wake_wait(0);
      check_pages(0, 0, 4, "after RET");
      sleep_now(0, PWR_OFF);
      expect_status(0, CS_ASLEEP_OFF, 0, 0, "after OFF");
      wake_wait(0);
      check_walked(0, 0, 4, "after OFF");
    endtask
  endclass

  // A RET, RUN or OFF request (+request=ret, run or off) is accepted, and the controller drives
  // each other state from the cycle the accept arrives, with req still high for a few cycles.
  // The state needs to be stable only until the answer, so no check may fail, the sleep or wake
  // must be that of the state requested, and the cluster must hold accept until req drops.
  class zt_pwr_accept_change extends zt_power_test;
    virtual function string name();
      return "pwr_accept_change";
    endfunction

    static function zt_test_base make();
      zt_pwr_accept_change test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Port samples of core 0, taken at the clock edge while recording
    bit recording;
    zt_pwr_req_t req_seen[$];
    zt_pwr_rsp_t rsp_seen[$];

    task watch_handshake();
      fork
        forever begin
          @(posedge env.vif.clk);
          if (recording) begin
            req_seen.push_back(env.vif.pctl_pwr_req[0]);
            rsp_seen.push_back(env.vif.pwr_pctl_rsp[0]);
          end
        end
      join_none
    endtask

    function void start_recording();
      req_seen.delete();
      rsp_seen.delete();
      recording = 1'b1;
    endfunction

    // Check the recorded handshake against the requested and the changed state
    function void check_handshake(zt_pwr_state_e requested, int change, int unsigned cycles,
                                  string when);
      int rise = -1;
      int answer = -1;
      int fall = -1;
      int drop = -1;
      recording = 1'b0;

      // find the rise of req, the answer, the fall of req and the drop of the answer
      foreach (req_seen[i]) begin
        if (rise < 0 && req_seen[i].req) rise = i;
        if (rise >= 0 && answer < 0 && (rsp_seen[i].accept || rsp_seen[i].deny)) answer = i;
        if (answer >= 0 && fall < 0 && !req_seen[i].req) fall = i;
        if (answer >= 0 && drop < 0 && !rsp_seen[i].accept && !rsp_seen[i].deny) drop = i;
      end
      if (rise < 0 || answer < 0 || fall < 0 || drop < 0) begin
        zt_error($sformatf("%s: handshake incomplete in %0d samples (req at %0d, answer at %0d, req low at %0d, answer low at %0d)",
                           when, req_seen.size(), rise, answer, fall, drop));
        return;
      end
      zt_info($sformatf("%s: accept %0d cycles after req, req low %0d cycles after the accept, accept low %0d cycles after req",
                        when, answer - rise, fall - answer, drop - fall));

      // state stable until the answer, changed in the cycle the accept is first seen
      for (int i = rise; i < answer; i++)
        require(req_seen[i].req && req_seen[i].state == requested,
                $sformatf("%s: req %0b state %0d at %0d cycles after req, expected req with state %0d until the answer",
                          when, req_seen[i].req, req_seen[i].state, i - rise, requested));
      require(rsp_seen[answer].accept,
              $sformatf("%s: %s request denied, expected accept", when, requested.name()));
      require(fall - answer == cycles,
              $sformatf("%s: req held %0d cycles from the accept, expected %0d", when,
                        fall - answer, cycles));
      for (int i = answer; i < fall; i++)
        require(int'(req_seen[i].state) == change,
                $sformatf("%s: state %0d at %0d cycles after the accept, expected %0d", when,
                          req_seen[i].state, i - answer, change));

      // accept held until req drops, then dropped two to three cycles later
      for (int i = answer; i < drop; i++)
        require(rsp_seen[i].accept && !rsp_seen[i].deny,
                $sformatf("%s: answer accept %0b deny %0b at %0d cycles after the accept", when,
                          rsp_seen[i].accept, rsp_seen[i].deny, i - answer));
      require(drop - fall >= 2 && drop - fall <= 3,
              $sformatf("%s: accept dropped %0d cycles after req, expected 2 to 3", when,
                        drop - fall));
    endfunction

    virtual task run();
      int unsigned holds[3] = '{1, 3, 6};
      string request;
      zt_pwr_state_e requested;
      int changes[$];
      longint unsigned reads;
      string when;
      bit accepted;
      request = "ret";
      void'($value$plusargs("request=%s", request));
      case (request)
        "ret": requested = PWR_RET;
        "run": requested = PWR_RUN;
        "off": requested = PWR_OFF;
        default: $fatal(1, "+request=%s names no request, use ret, run or off", request);
      endcase
      for (int value = 0; value <= PWR_STATE_UNUSED; value++)
        if (value != int'(requested)) changes.push_back(value);
      setup(1);
      watch_handshake();

      foreach (changes[n]) begin
        when = $sformatf("%s accepted, then %s for %0d cycles", requested.name(),
                         state_text(zt_pwr_state_e'(changes[n])), holds[n]);
        hold(0, 8 * n, 4);
        reads = ar_reads(0);

        // accept with a changed state
        if (requested == PWR_RUN) begin
          sleep_now(0, PWR_RET);
          expect_status(0, CS_ASLEEP_RET, 0, 0, $sformatf("%s: before the wake", when));
        end
        ctl(0).accept_state = changes[n];
        ctl(0).accept_hold = holds[n];
        start_recording();
        if (requested == PWR_RUN) begin
          wake_wait(0);
        end else begin
          sleep_wait(0, requested, 1, accepted);
        end
        ctl(0).accept_state = -1;
        ctl(0).accept_hold = 0;
        check_handshake(requested, changes[n], holds[n], when);
        zt_info(when);

        // the sleep is that of the state requested
        if (requested != PWR_RUN) begin
          expect_status(0, (requested == PWR_RET) ? CS_ASLEEP_RET : CS_ASLEEP_OFF, 0, 0, when);
          wait_cycles(40);
          wake_wait(0);
        end
        expect_status(0, CS_AWAKE, 0, 0, $sformatf("%s: after the wake", when));

        // translation after the wake
        if (requested == PWR_OFF) begin
          check_walked(0, 8 * n, 4, when);
        end else begin
          check_pages(0, 8 * n, 4, when);
          require(ar_reads(0) == reads,
                  $sformatf("%s: core 0 walked %0d times for pages its L1s held through RET",
                            when, ar_reads(0) - reads));
        end
      end
    endtask
  endclass

endpackage
