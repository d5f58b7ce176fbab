// Slice reset pulse timing tests

package zt_dir_rst_timing;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_tb_pwr::*;
  import zt_dir_power::*;

  // Edges after core_rst_n rises in which the ports must still be closed: the slice resets are
  // released five cycles after the rise and the port gate three cycles after that
  localparam int unsigned GATE_AFTER_RISE = 8;

  // Cycles a broadcast of another core may take while the core under test is reset
  localparam int unsigned BCAST_LIMIT = 400;

  // Cycles from the end of a reset to the core's ports opening
  localparam int unsigned OPEN_LIMIT = 600;

  // Core under test, broadcast issuer and bystanders
  localparam int unsigned TARGET = 0;
  localparam int unsigned ISSUER = 1;

  // Page areas: the target's held pages, the pages it waits on, and the bystanders' pages
  localparam int unsigned HELD_PAGES = 176;
  localparam int unsigned WAIT_BASE = 176;
  localparam int unsigned WAIT_PAGES = 24;
  localparam int unsigned BYSTANDER_BASE = 208;

  virtual class zt_rst_timing_test extends zt_power_test;
    int unsigned widths[$] = '{1, 2, 3};

    // Kinds of pulse: 0 core_rst_n alone, 1 with core_ret_rst_n
    bit kinds[$] = '{1'b1, 1'b0};

    int unsigned next_held;
    int unsigned next_wait;
    int unsigned rounds;
    string failed_rounds[$];

    // Monitor of the target's port gate and of the bystanders' lookup ports
    bit gate_low_seen;
    int unsigned edges_since_rise;
    int unsigned gate_errors;
    int unsigned bystander_errors;
    longint unsigned pulses_seen;
    bit core_rst_n_before = 1'b1;
    zt_pwr_ctl target_ctl;

    function void sample_gate();
      if (!env.vif.rst_n) return;
      if (!env.vif.core_rst_n[TARGET] && core_rst_n_before) pulses_seen++;
      core_rst_n_before = env.vif.core_rst_n[TARGET];
      if (!env.vif.core_rst_n[TARGET]) begin
        gate_low_seen = 1'b1;
        edges_since_rise = 0;
      end else if (gate_low_seen) begin
        if (edges_since_rise < GATE_AFTER_RISE && (lookup_open(TARGET) ||
                                                   env.vif.fence_core_ready[TARGET]) &&
            gate_errors < 8) begin
          gate_errors++;
          zt_error($sformatf("core %0d port ready %0d edges after core_rst_n rose, expected closed for %0d",
                             TARGET, edges_since_rise, GATE_AFTER_RISE));
        end
        edges_since_rise++;
        if (edges_since_rise >= GATE_AFTER_RISE) gate_low_seen = 1'b0;
      end
      for (int c = 0; c < cfg.cores; c++) begin
        if (c == TARGET) continue;
        for (int p = 0; p < DTLB_PORTS; p++)
          if (!env.vif.dtlb_lsu_ready[c][p] && bystander_errors < 8) begin
            bystander_errors++;
            zt_error($sformatf("core %0d DTLB port %0d not ready while core %0d is reset", c, p,
                               TARGET));
          end
        if (!env.vif.itlb_ifu_ready[c] && bystander_errors < 8) begin
          bystander_errors++;
          zt_error($sformatf("core %0d ITLB port not ready while core %0d is reset", c, TARGET));
        end
      end
    endfunction

    task watch_gate();
      fork
        forever begin
          @(posedge env.vif.clk);
          sample_gate();
        end
      join_none
    endtask

    // Map the pages, hold the bystanders' pages and start the monitors
    task prepare();
      string kind_name;
      zt_max_errors = 200;
      if ($test$plusargs("widths")) begin
        int unsigned width;
        void'($value$plusargs("widths=%d", width));
        widths = '{width};
      end

      // +kind=ret or +kind=plain runs one kind only
      if ($value$plusargs("kind=%s", kind_name)) kinds = '{kind_name == "ret"};
      setup(3);
      target_ctl = ctl(TARGET);
      watch_ports();
      watch_gate();
      for (int c = 0; c < cfg.cores; c++) if (c != TARGET) hold(c, BYSTANDER_BASE + 4 * c, 4);
    endtask

    // Next pages of the target, cycling through their areas
    function int unsigned take_held(int unsigned count);
      int unsigned first;
      if (next_held + count > HELD_PAGES) next_held = 0;
      first = next_held;
      next_held += count;
      return first;
    endfunction

    function int unsigned take_wait();
      next_wait = (next_wait + 1) % WAIT_PAGES;
      return WAIT_BASE + next_wait;
    endfunction

    // Drive core_rst_n low for exactly width edges, from the next edge on
    function void pulse(int unsigned width, bit ret);
      env.core_ret_lost[TARGET] = ret;
      env.core_hold[TARGET] = width + 1;
    endfunction

    // Bystanders look up their held pages, which must hit
    function void bystander_lookups();
      for (int c = 0; c < cfg.cores; c++)
        if (c != TARGET && c != ISSUER)
          lookup(c, $urandom_range(DTLB_PORTS - 1), page_va(BYSTANDER_BASE + 4 * c +
                                                            $urandom_range(3)) + 64'h18, ACC_LOAD);
    endfunction

    // Wait until the target's ports open after its last pulse, or report a hang
    task wait_open(string when, output bit opened);
      longint unsigned limit;
      while (env.core_hold[TARGET] != 0 || !env.vif.core_rst_n[TARGET]) wait_cycles(1);
      limit = zt_cycle + OPEN_LIMIT;
      while (!lookup_open(TARGET) && zt_cycle < limit) wait_cycles(1);
      opened = lookup_open(TARGET);
      if (!opened) begin
        zt_error($sformatf("%s: core %0d ports still closed %0d cycles after the reset ended", when,
                           TARGET, OPEN_LIMIT));
        recover(when);
      end
    endtask

    // Wake a hung core with a long reset that also clears retention, so the sweep can go on
    task recover(string when);
      longint unsigned limit;
      for (int p = 0; p < LOOKUP_PORTS; p++) env.lsu[TARGET].directed[p].delete();
      zt_info($sformatf("%s: 20-cycle reset with core_ret_rst_n to wake core %0d", when, TARGET));
      pulse(20, 1'b1);
      while (env.core_hold[TARGET] != 0) wait_cycles(1);
      env.core_ret_lost[TARGET] = 1'b0;
      limit = zt_cycle + OPEN_LIMIT;
      while (!lookup_open(TARGET) && zt_cycle < limit) wait_cycles(1);
      if (!lookup_open(TARGET))
        $fatal(1, "%s: core %0d ports still closed after a 20-cycle reset", when, TARGET);
    endtask

    // Wait for a broadcast of the issuer, within the limit
    task wait_bcast(longint unsigned count, string when);
      longint unsigned limit;
      limit = zt_cycle + BCAST_LIMIT;
      while (env.fence[ISSUER].done_count == count && zt_cycle < limit) wait_cycles(1);
      require(env.fence[ISSUER].done_count != count,
              $sformatf("%s: core %0d broadcast got no sync done in %0d cycles", when, ISSUER,
                        BCAST_LIMIT));
      fence_idle(ISSUER);
    endtask

    // Look up held pages on the DTLB ports at once; lost pages must miss and kept pages hit
    task expect_l1(int unsigned first, int unsigned count, bit lost, string when);
      longint unsigned answers_before[DTLB_PORTS];
      zt_lookup_rsp_t rsp;
      int unsigned done;
      longint unsigned limit;
      if (count > DTLB_PORTS) count = DTLB_PORTS;
      for (int p = 0; p < count; p++) begin
        answers_before[p] = env.answers[TARGET][p];
        lookup(TARGET, p, page_va(first + p) + 64'h48, (p == 2) ? ACC_STORE : ACC_LOAD);
      end
      limit = zt_cycle + 200;
      do begin
        wait_cycles(1);
        done = 0;
        for (int p = 0; p < count; p++) done += (env.answers[TARGET][p] != answers_before[p]);
      end while (done < count && zt_cycle < limit);
      for (int p = 0; p < count; p++) begin
        rsp = env.answered[TARGET][p];
        if (env.answers[TARGET][p] == answers_before[p]) begin
          require(1'b0, $sformatf("%s: core %0d port %0d lookup not answered", when, TARGET, p));
        end else if (lost) begin
          require(rsp.kind != RSP_HIT,
                  $sformatf("%s: core %0d page %h hit in the L1, which the reset with core_ret_rst_n must empty",
                            when, TARGET, page_va(first + p)));
        end else begin
          require(rsp.kind == RSP_HIT,
                  $sformatf("%s: core %0d page %h answered %s, the L1 must keep it through a reset without core_ret_rst_n",
                            when, TARGET, page_va(first + p), rsp.kind.name()));
        end
      end
      settle();
    endtask

    // A DTLB miss of a page the ITLB alone held must be walked, because the wake after a reset
    // clears the L2, where an L2 hit would answer within a few cycles
    task expect_walk(int unsigned page, string when);
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      longint unsigned start;
      start = zt_cycle;
      lookup_wait(TARGET, 0, page_va(page) + 64'h58, ACC_LOAD, PRIV_S, rsp, miss);
      require(rsp.kind == RSP_MISS && zt_cycle - start >= cfg.mem_latency,
              $sformatf("%s: core %0d page %h, held in the L2 only, answered %s after %0d cycles, expected a walk of at least %0d",
                        when, TARGET, page_va(page), rsp.kind.name(), zt_cycle - start,
                        cfg.mem_latency));
      require(answer_page(rsp, miss) == space.pages[page].ppn,
              $sformatf("%s: core %0d page %h answered frame %h, page table holds %h", when, TARGET,
                        page_va(page), answer_page(rsp, miss), space.pages[page].ppn));
    endtask

    // Note a round and whether it added errors
    function void end_round(string when, int unsigned errors_before);
      rounds++;
      if (zt_errors != errors_before) failed_rounds.push_back(when);
    endfunction

    virtual task finish();
      super.finish();
      zt_info($sformatf("%s: %0d rounds, %0d pulses seen on core %0d, %0d rounds with errors",
                        name(), rounds, pulses_seen, TARGET, failed_rounds.size()));
      foreach (failed_rounds[i]) zt_info($sformatf("failed round: %s", failed_rounds[i]));
    endtask
  endclass

  // A first core_rst_n pulse, then a second pulse at every offset from the first one's fall
  // until well after the core runs again. The second pulse asserts core_ret_rst_n too in the
  // retention kind, so the L1 entries held before must be gone; without it they must be kept.
  class zt_rst_pulse_pair extends zt_rst_timing_test;
    virtual function string name();
      return "rst_pulse_pair";
    endfunction

    static function zt_test_base make();
      zt_rst_pulse_pair test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    int unsigned first_width = 2;

    // One first pulse alone, to find when the core runs again
    task calibrate(output int unsigned open_after);
      longint unsigned start;
      bit opened;
      int unsigned first;
      first = take_held(3);
      hold(TARGET, first, 3);
      start = zt_cycle;
      pulse(first_width, 1'b0);
      wait_open("calibration", opened);
      open_after = zt_cycle - start;
      zt_info($sformatf("a %0d-cycle pulse alone: ports open %0d cycles after it was driven",
                        first_width, open_after));
      settle();
      expect_status(TARGET, CS_AWAKE, 0, 0, "after one pulse");
      expect_l1(first, 3, 1'b0, "after one pulse");
    endtask

    task round(int unsigned width, int unsigned offset, bit ret);
      string when;
      int unsigned first;
      int unsigned fence_at;
      int unsigned errors_before;
      longint unsigned dones;
      bit opened;
      when = $sformatf("second pulse %0d cycles wide%s, %0d cycles after the first", width,
                       ret ? " with core_ret_rst_n" : "", offset);
      errors_before = zt_errors;
      zt_info($sformatf("round: %s", when));
      first = take_held(4);
      lookup(TARGET, ITLB_PORT, page_va(first + 3) + 64'h40, ACC_FETCH);
      hold(TARGET, first, 3);

      // Send a broadcast of a held page only with retention lost, because a reset that cuts a
      // replay short leaves a flush-all that empties the L1s
      if (ret) remap(first);
      fence_at = 1 + offset % 9;
      dones = env.fence[ISSUER].done_count;

      // Both pulses, with the broadcast and the bystanders' lookups around them, and lookups
      // waiting on the target once the second pulse has closed its ports
      pulse(first_width, 1'b0);
      for (int n = 1; n <= offset + 1 || n <= fence_at; n++) begin
        wait_cycles(1);
        if (n == fence_at && ret) send_fence(ISSUER, page_fence(first));
        if (n % 4 == 1) bystander_lookups();
        if (n == offset) pulse(width, ret);
        if (n == offset + 1) wait_on_ports(TARGET, page_va(take_wait()) + 64'h30);
      end
      while (env.core_hold[TARGET] != 0) wait_cycles(1);
      env.core_ret_lost[TARGET] = 1'b0;
      wait_open(when, opened);
      if (opened) expect_first_take(TARGET, when);
      if (ret) wait_bcast(dones, when);
      settle();
      expect_status(TARGET, CS_AWAKE, 0, 0, when);
      if (ret) begin
        check_pages(TARGET, first, 1, when);
        expect_l1(first + 1, 2, 1'b1, when);
      end else begin
        expect_l1(first, 3, 1'b0, when);
      end
      expect_walk(first + 3, when);
      end_round(when, errors_before);
    endtask

    virtual task run();
      int unsigned open_after;
      int unsigned first_offset;
      int unsigned last_offset;
      prepare();
      void'($value$plusargs("first_width=%d", first_width));
      calibrate(open_after);

      // Offsets from one high edge between the pulses to 12 cycles past the ports opening
      first_offset = first_width + 1;
      last_offset = open_after + 12;
      void'($value$plusargs("first=%d", first_offset));
      void'($value$plusargs("last=%d", last_offset));
      foreach (widths[w]) begin
        zt_info($sformatf("second pulse %0d cycles wide, offsets %0d to %0d", widths[w],
                          first_offset, last_offset));
        for (int offset = first_offset; offset <= last_offset; offset++)
          foreach (kinds[k]) round(widths[w], offset, kinds[k]);
      end
    endtask
  endclass

  // Pulses while the core is asleep in RET or OFF, draining, replaying or waking from OFF
  class zt_rst_pulse_power extends zt_rst_timing_test;
    virtual function string name();
      return "rst_pulse_power";
    endfunction

    static function zt_test_base make();
      zt_rst_pulse_power test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    string phase = "asleep_ret";
    int first_offset;
    int last_offset;

    // Queued broadcasts of held pages, and a last one sent around the pulse
    localparam int unsigned QUEUED = 2;

    // Asleep after an accepted request, with core_rst_n high: a pulse keeps the core asleep,
    // keeps its queue in RET and drops it with core_ret_rst_n
    task round_asleep(zt_pwr_state_e state, int unsigned width, int offset, bit ret);
      string when;
      int unsigned first;
      int unsigned errors_before;
      longint unsigned dones;
      bit lost;
      when = $sformatf("%0d-cycle pulse%s in ASLEEP_%s, %0d cycles from the last broadcast", width,
                       ret ? " with core_ret_rst_n" : "", state.name(), offset);
      errors_before = zt_errors;
      zt_info($sformatf("round: %s", when));
      first = take_held(QUEUED + 2);
      target_ctl.hold_resets = 1'b0;
      hold(TARGET, first, QUEUED + 2);
      sleep_now(TARGET, state);
      queue_fences(ISSUER, first, QUEUED);

      // The last broadcast and the pulse, each at its own cycle
      remap(first + QUEUED);
      dones = env.fence[ISSUER].done_count;
      for (int n = -4; n <= 4 || n <= offset; n++) begin
        if (n == 0) send_fence(ISSUER, page_fence(first + QUEUED));
        if (n == offset) pulse(width, ret);
        if (n % 4 == 1) bystander_lookups();
        wait_cycles(1);
      end
      while (env.core_hold[TARGET] != 0) wait_cycles(1);
      env.core_ret_lost[TARGET] = 1'b0;
      wait_bcast(dones, when);
      wait_cycles(24);

      // A RET core stays asleep with its queue, and loses it with retention
      lost = ret || (state == PWR_OFF);
      if (lost) expect_status(TARGET, CS_ASLEEP_OFF, 0, 0, when);
      else expect_status(TARGET, CS_ASLEEP_RET, QUEUED + 1, 0, when);
      require(!lookup_open(TARGET), $sformatf("%s: core %0d ports open while asleep", when, TARGET));
      wake_wait(TARGET);
      target_ctl.hold_resets = 1'b1;
      wait_ready(TARGET);
      settle();
      expect_status(TARGET, CS_AWAKE, 0, 0, $sformatf("%s, after the wake", when));
      check_pages(TARGET, first, QUEUED + 1, when);
      expect_l1(first + QUEUED + 1, 1, lost, when);
      end_round(when, errors_before);
    endtask

    // A sleep request draining with misses in flight: a pulse before the accept denies it and
    // wakes the core without a request, and one after it finds the core asleep
    task round_drain(zt_pwr_state_e state, int unsigned width, int offset, bit ret);
      string when;
      int unsigned first;
      int unsigned cold;
      int unsigned errors_before;
      longint unsigned dones;
      longint unsigned count;
      bit accepted;
      bit lost;
      when = $sformatf("%0d-cycle pulse%s %0d cycles after a %s request", width,
                       ret ? " with core_ret_rst_n" : "", offset, state.name());
      errors_before = zt_errors;
      zt_info($sformatf("round: %s", when));
      first = take_held(4);
      hold(TARGET, first, 2);
      remap(first);
      cold = take_wait();

      // Cold misses keep the slice busy, and a broadcast of a held page runs across the pulse
      for (int p = 0; p < DTLB_PORTS; p++) lookup(TARGET, p, page_va(first + 2 + p % 2) + 64'h40, ACC_LOAD);
      lookup(TARGET, ITLB_PORT, page_va(cold) + 64'h80, ACC_FETCH);
      wait_cycles(2);
      count = ctl(TARGET).answers;
      dones = env.fence[ISSUER].done_count;
      ctl(TARGET).sleep(state, -1);
      for (int n = 0; n <= offset || n <= 3; n++) begin
        if (n == 3) send_fence(ISSUER, page_fence(first));
        if (n == offset) pulse(width, ret);
        if (n % 4 == 1) bystander_lookups();
        wait_cycles(1);
      end
      while (env.core_hold[TARGET] != 0) wait_cycles(1);
      env.core_ret_lost[TARGET] = 1'b0;
      wait_answer(TARGET, count, accepted);
      wait_bcast(dones, when);
      zt_info($sformatf("%s: %s", when, accepted ? "accepted" : "denied"));
      if (accepted) begin
        wait_cycles(12);
        wake_wait(TARGET);
      end
      wait_ready(TARGET);
      settle();
      expect_status(TARGET, CS_AWAKE, 0, 0, when);
      check_pages(TARGET, first, 1, when);

      // The L1s are lost with retention and after an accepted OFF
      lost = ret || (accepted && state == PWR_OFF);
      expect_l1(first + 1, 1, lost, when);
      end_round(when, errors_before);
    endtask

    // A wake with RUN raised: from RET with queued fences, the pulse may cut the replay short,
    // and from OFF it comes while the slice invalidates. RUN is kept and accepted in AWAKE.
    task round_wake(zt_pwr_state_e state, int unsigned width, int offset, bit ret);
      string when;
      int unsigned first;
      int unsigned queued;
      int unsigned errors_before;
      longint unsigned dones;
      when = $sformatf("%0d-cycle pulse%s %0d cycles after RUN from %s", width,
                       ret ? " with core_ret_rst_n" : "", offset, state.name());
      errors_before = zt_errors;
      zt_info($sformatf("round: %s", when));
      queued = (state == PWR_RET) ? 6 : 2;
      first = take_held(queued + 2);
      hold(TARGET, first, queued + 2);
      sleep_now(TARGET, state);
      queue_fences(ISSUER, first, queued);
      if (state == PWR_RET)
        expect_status(TARGET, CS_ASLEEP_RET, queued, 0, $sformatf("%s, before the wake", when));
      target_ctl.run_gap_min = 1;
      target_ctl.run_gap_max = 1;
      ctl(TARGET).wake();
      while (ctl(TARGET).view != PV_WAKING || ctl(TARGET).gap_running) wait_cycles(1);

      // A broadcast of a held page goes out with RUN, and the pulse follows at the offset
      remap(first + queued);
      dones = env.fence[ISSUER].done_count;
      send_fence(ISSUER, page_fence(first + queued));
      while (longint'(zt_cycle) < longint'(ctl(TARGET).run_at) + offset) begin
        if (zt_cycle % 4 == 1) bystander_lookups();
        wait_cycles(1);
      end
      pulse(width, ret);
      wait_cycles(2);
      wait_on_ports(TARGET, page_va(take_wait()) + 64'h30);
      while (env.core_hold[TARGET] != 0) wait_cycles(1);
      env.core_ret_lost[TARGET] = 1'b0;
      expect_first_take(TARGET, when);
      wait_bcast(dones, when);
      while (ctl(TARGET).phase != 0 || ctl(TARGET).view != PV_AWAKE) wait_cycles(1);
      wait_ready(TARGET);
      settle();
      expect_status(TARGET, CS_AWAKE, 0, 0, when);
      check_pages(TARGET, first, queued + 1, when);
      if (ret || state == PWR_OFF) expect_l1(first + queued + 1, 1, 1'b1, when);
      end_round(when, errors_before);
    endtask

    virtual task run();
      prepare();
      void'($value$plusargs("phase=%s", phase));
      first_offset = 0;
      last_offset = 24;
      void'($value$plusargs("first=%d", first_offset));
      void'($value$plusargs("last=%d", last_offset));
      foreach (widths[w]) begin
        zt_info($sformatf("%s: %0d-cycle pulses, offsets %0d to %0d", phase, widths[w],
                          first_offset, last_offset));
        for (int offset = first_offset; offset <= last_offset; offset++) begin
          foreach (kinds[k]) begin
            bit ret;
            ret = kinds[k];
            if (phase == "asleep_ret") round_asleep(PWR_RET, widths[w], offset, ret);
            else if (phase == "asleep_off") round_asleep(PWR_OFF, widths[w], offset, ret);
            else if (phase == "drain")
              round_drain((offset % 2) ? PWR_OFF : PWR_RET, widths[w], offset, ret);
            else if (phase == "replay") round_wake(PWR_RET, widths[w], offset, ret);
            else if (phase == "wake_off") round_wake(PWR_OFF, widths[w], offset, ret);
            else $fatal(1, "no phase named %s", phase);
          end
        end
      end
    endtask
  endclass

endpackage
