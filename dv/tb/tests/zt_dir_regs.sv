// Register tests

package zt_dir_regs;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_tb_pwr::*;
  import zt_tb_regs::REG_ID;
  import zt_tb_regs::REG_CONFIG;
  import zt_tb_regs::REG_BCAST_STATUS;
  import zt_tb_regs::REG_ERROR_STATUS;
  import zt_tb_regs::ID_VALUE;
  import zt_tb_regs::config_value_of;

  localparam logic [APB_ADDR_W-1:0] REG_CORE_STATUS = 16'h0100;

  virtual class zt_reg_test extends zt_walk_test;
    int unsigned transfers;

    // One read with its answer, error and wait states checked
    task expect_read(logic [APB_ADDR_W-1:0] addr, bit error_expected, logic [31:0] value,
                     logic [31:0] mask = '1, int unsigned waits = 0);
      logic [31:0] data;
      bit error;
      apb_read(addr, data, error);
      transfers++;
      require(error == error_expected,
              $sformatf("read of %h: PSLVERR %0d, expected %0d", addr, error, error_expected));
      if (error) require(data == 0, $sformatf("read of %h with PSLVERR gave PRDATA %h", addr, data));
      else require((data & mask) == (value & mask),
                   $sformatf("read of %h gave %h, expected %h under mask %h", addr, data, value,
                             mask));
      require(env.apb.wait_states == waits,
              $sformatf("read of %h took %0d wait states, expected %0d", addr, env.apb.wait_states,
                        waits));
    endtask

    task expect_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, bit error_expected,
                      int unsigned waits = 0);
      bit error;
      apb_write(addr, data, error);
      transfers++;
      require(error == error_expected,
              $sformatf("write of %h to %h: PSLVERR %0d, expected %0d", data, addr, error,
                        error_expected));
      require(env.apb.last_data == 0,
              $sformatf("write to %h returned PRDATA %h", addr, env.apb.last_data));
      require(env.apb.wait_states == waits,
              $sformatf("write to %h took %0d wait states, expected %0d", addr, env.apb.wait_states,
                        waits));
    endtask

    function bit hub_mapped(logic [APB_ADDR_W-1:0] addr);
      if (addr <= REG_ERROR_STATUS) return 1'b1;
      return addr >= REG_CORE_STATUS && addr < REG_CORE_STATUS + APB_ADDR_W'(4 * cfg.cores);
    endfunction
  endclass

  // Every hub register's reset value and access type, PSLVERR and PRDATA 0 on every unmapped
  // offset outside the counter banks, no wait states, and the effect of the status registers
  class zt_regs_hub extends zt_reg_test;
    virtual function string name();
      return "regs_hub";
    endfunction

    static function zt_test_base make();
      zt_regs_hub test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      logic [31:0] data;
      bit error;
      zt_space space;
      logic [APB_ADDR_W-1:0] addr;

      // reset values
      zt_info("reset values");
      expect_read(REG_ID, 1'b0, ID_VALUE);
      expect_read(REG_CONFIG, 1'b0, config_value_of(cfg));
      expect_read(REG_BCAST_STATUS, 1'b0, 32'h0);
      expect_read(REG_ERROR_STATUS, 1'b0, 32'h0);
      for (int c = 0; c < cfg.cores; c++)
        expect_read(REG_CORE_STATUS + APB_ADDR_W'(4 * c), 1'b0, 32'h10, 32'h0001_3F77);

      // every word offset below the counter banks, and a sample above them
      zt_info("offsets 0x0000 to 0x0FFC and 0x1800 to 0xFFFC");
      for (int unsigned offset = 0; offset < 32'h1000; offset += 4) begin
        addr = APB_ADDR_W'(offset);
        if (!hub_mapped(addr)) expect_read(addr, 1'b1, 0);
      end
      for (int unsigned offset = 32'h1800; offset < 32'h1_0000; offset += 32'h3C) begin
        addr = APB_ADDR_W'(offset & ~32'h3);
        expect_read(addr, 1'b1, 0);
      end
      expect_read(16'hFFFC, 1'b1, 0);
      for (int unsigned offset = 1; offset < 4; offset++) begin
        expect_read(REG_ID + APB_ADDR_W'(offset), 1'b1, 0);
        expect_write(REG_ERROR_STATUS + APB_ADDR_W'(offset), 32'hFFFF_FFFF, 1'b1);
      end

      // read-only registers refuse writes and keep their value
      zt_info("writes to read-only registers and unmapped offsets");
      expect_write(REG_ID, 32'h1234_5678, 1'b1);
      expect_write(REG_CONFIG, 32'h0, 1'b1);
      expect_write(REG_BCAST_STATUS, 32'hFFFF_FFFF, 1'b1);
      for (int c = 0; c < cfg.cores; c++)
        expect_write(REG_CORE_STATUS + APB_ADDR_W'(4 * c), 32'hFFFF_FFFF, 1'b1);
      expect_write(16'h0010, 32'h1, 1'b1);
      expect_write(16'h0800, 32'h1, 1'b1);
      expect_write(16'h2000, 32'h1, 1'b1);
      expect_read(REG_ID, 1'b0, ID_VALUE);
      expect_read(REG_CONFIG, 1'b0, config_value_of(cfg));
      expect_write(REG_ERROR_STATUS, 32'hFFFF_FFFF, 1'b0);
      expect_read(REG_ERROR_STATUS, 1'b0, 32'h0);

      // a broadcast leaves its issuer in BCAST_STATUS
      space = new_space(MODE_SV39, 16'h00A1);
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, plain_ctx(space));
      for (int c = 0; c < cfg.cores; c++) begin
        fence_wait(c, make_fence(FENCE_SFENCE_VMA, 1'b1));
        settle();
        expect_read(REG_BCAST_STATUS, 1'b0, 32'(c) << 4, 32'h00FF_0073);
      end

      // a slice reset with walker reads outstanding sets the core's DISCARD bit, which a
      // write of 0 keeps and a write of 1 clears
      zt_info("DISCARD after a slice reset with reads outstanding");
      for (int i = 0; i < 8; i++)
        void'(map_page(space, 64'h10_0000_0000 + 64'(i) * 64'h4000_0000, PPN_W'(32'h3C_0000 + i)));
      cfg.mem_latency = 150;
      for (int i = 0; i < 4; i++) lookup(0, i % 2, 64'h10_0000_0000 + 64'(i) * 64'h4000_0000, ACC_LOAD);
      wait_cycles(30);
      reset_core(0, 12, 1'b0);
      wait_cycles(200);
      cfg.mem_latency = 40;
      settle();
      apb_read(REG_ERROR_STATUS, data, error);
      zt_info($sformatf("ERROR_STATUS after the reset: %h", data));
      require(!error && data == 32'h1,
              $sformatf("ERROR_STATUS after a core 0 reset with reads outstanding is %h, expected 1",
                        data));
      expect_write(REG_ERROR_STATUS, 32'h0, 1'b0);
      expect_read(REG_ERROR_STATUS, 1'b0, 32'h1);
      expect_write(REG_ERROR_STATUS, 32'hFFFF_FFFE, 1'b0);
      expect_read(REG_ERROR_STATUS, 1'b0, 32'h1);
      expect_write(REG_ERROR_STATUS, 32'h1, 1'b0);
      expect_read(REG_ERROR_STATUS, 1'b0, 32'h0);

      // accesses while another slice is in reset complete normally
      if (cfg.cores > 1) begin
        zt_info("reads while core 1 is in reset");
        env.core_ret_lost[1] = 1'b1;
        env.core_hold[1] = 40;
        for (int n = 0; n < 10; n++) begin
          expect_read(REG_ID, 1'b0, ID_VALUE);
          expect_read(REG_CORE_STATUS + 16'h4, 1'b0, 0, 0);
        end
        settle();
      end
      zt_info($sformatf("%0d register transfers", transfers));
    endtask
  endclass

  // Counter bank of every core: reset values, access types, errors and wait states, CLEAR
  // and COUNT_ENABLE, and the walk, read, miss and fence counters against the ports
  class zt_regs_bank extends zt_reg_test;
    virtual function string name();
      return "regs_bank";
    endfunction

    static function zt_test_base make();
      zt_regs_bank test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function bit level_counter(int k);
      return k >= CNT_LEVEL0_CYCLES && k <= CNT_LEVEL3_CYCLES;
    endfunction

    // Count demand walks of new pages with prefetch off, each page looked up once
    task walk_pages(int unsigned first, int unsigned count);
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      for (int c = 0; c < cfg.cores; c++)
        for (int unsigned i = first; i < first + count; i++)
          lookup_wait_virt(c, 0, 64'h10_0000_0000 + 64'(i) * 64'h20_1000 + 64'h18, ACC_LOAD,
                           PRIV_S, 1'b0, rsp, miss);
      settle();
    endtask

    virtual task run();
      longint unsigned value;
      zt_counter_e counter;
      longint unsigned counts_start[CORES_MAX][COUNTERS];
      longint unsigned counts_end[CORES_MAX][COUNTERS];
      longint unsigned reads_before[CORES_MAX];
      longint unsigned delta;
      logic [31:0] pattern;
      zt_space space;

      // reset values, before the first throttle interval ends
      zt_info("reset values");
      for (int c = 0; c < cfg.cores; c++) begin
        expect_read(bank_addr(c, BANK_PREF_STATUS), 1'b0, 32'h0, '1, 1);
        expect_read(bank_addr(c, BANK_CTRL), 1'b0, 32'h0000_0101, '1, 1);
        expect_read(bank_addr(c, BANK_PREF_THRESHOLD), 1'b0, 32'h0007_C040, '1, 1);
        expect_read(bank_addr(c, BANK_PREF_INTERVAL), 1'b0, 32'h0000_0400, '1, 1);
        for (int k = 0; k < COUNTERS; k++) begin
          counter = zt_counter_e'(k);
          counter_read(c, counter, value);
          if (!level_counter(k))
            require(value == 0, $sformatf("core %0d counter %s is %0d after reset", c,
                                          counter.name(), value));
        end
      end

      // errors: holes in the bank, unaligned offsets, writes to counters and status, banks of
      // missing cores
      zt_info("errors and wait states");
      for (int c = 0; c < cfg.cores; c++) begin
        for (int unsigned offset = 8 * COUNTERS; offset < 32'h80; offset += 4)
          expect_read(bank_addr(c, 8'(offset)), 1'b1, 0, '1, 1);
        for (int unsigned offset = 32'h90; offset < 32'h100; offset += 4)
          expect_read(bank_addr(c, 8'(offset)), 1'b1, 0, '1, 1);
        expect_read(bank_addr(c, BANK_CTRL) + 16'd2, 1'b1, 0, '1, 1);
        expect_write(bank_addr(c, counter_offset(CNT_DEMAND_WALKS)), 32'h0, 1'b0, 1);
        expect_write(bank_addr(c, counter_offset(CNT_FENCES) + 8'd4), 32'h0, 1'b0, 1);
        expect_write(bank_addr(c, BANK_PREF_STATUS), 32'h3, 1'b1, 1);
      end
      for (int c = cfg.cores; c < CORES_MAX; c++) begin
        expect_read(bank_addr(c, BANK_CTRL), 1'b1, 0, '1, 0);
        expect_write(bank_addr(c, BANK_CTRL), 32'h0, 1'b1, 0);
      end

      // read-write fields read back, unused bits read 0
      zt_info("control registers");
      for (int c = 0; c < cfg.cores; c++) begin
        pattern = 32'($urandom);
        expect_write(bank_addr(c, BANK_PREF_INTERVAL), pattern, 1'b0, 1);
        expect_read(bank_addr(c, BANK_PREF_INTERVAL), 1'b0, {16'd0, pattern[15:0]}, '1, 1);
        expect_write(bank_addr(c, BANK_PREF_THRESHOLD), ~pattern, 1'b0, 1);
        expect_read(bank_addr(c, BANK_PREF_THRESHOLD), 1'b0, {8'd0, ~pattern[23:0]}, '1, 1);
        expect_write(bank_addr(c, BANK_CTRL), 32'hFFFF_FEFD, 1'b0, 1);
        expect_read(bank_addr(c, BANK_CTRL), 1'b0, 32'h0000_0001, '1, 1);
        expect_write(bank_addr(c, BANK_PREF_INTERVAL), 32'h400, 1'b0, 1);
        expect_write(bank_addr(c, BANK_PREF_THRESHOLD), 32'h0007_C040, 1'b0, 1);
      end

      // walks, reads, misses and fences against the ports, prefetch off from above
      space = new_space(MODE_SV39, 16'h00A2);
      for (int i = 0; i < 48; i++)
        void'(map_page(space, 64'h10_0000_0000 + 64'(i) * 64'h20_1000, PPN_W'(32'h3D_0000 + i)));
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, plain_ctx(space));
      wait_cycles(2);
      for (int c = 0; c < cfg.cores; c++) begin
        for (int k = 0; k < COUNTERS; k++) counter_read(c, zt_counter_e'(k), counts_start[c][k]);
        reads_before[c] = ar_reads(c);
      end
      walk_pages(0, 12);
      for (int c = 0; c < cfg.cores; c++) fence_wait(c, make_fence(FENCE_SFENCE_VMA, 1'b0));
      fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b1));
      settle();
      for (int c = 0; c < cfg.cores; c++) begin
        for (int k = 0; k < COUNTERS; k++) counter_read(c, zt_counter_e'(k), counts_end[c][k]);
        zt_info($sformatf("core %0d: demand walks %0d, demand reads %0d (AXI %0d), DTLB misses %0d, L2 misses %0d, fences %0d",
                          c, counts_end[c][CNT_DEMAND_WALKS] - counts_start[c][CNT_DEMAND_WALKS],
                          counts_end[c][CNT_DEMAND_READS] - counts_start[c][CNT_DEMAND_READS],
                          ar_reads(c) - reads_before[c],
                          counts_end[c][CNT_DTLB_MISSES] - counts_start[c][CNT_DTLB_MISSES],
                          counts_end[c][CNT_L2_MISSES] - counts_start[c][CNT_L2_MISSES],
                          counts_end[c][CNT_FENCES] - counts_start[c][CNT_FENCES]));
        foreach (counts_end[c][k]) begin
          counter = zt_counter_e'(k);
          delta = counts_end[c][k] - counts_start[c][k];
          unique case (counter)
            CNT_DEMAND_WALKS, CNT_DTLB_MISSES, CNT_L2_MISSES:
              require(delta == 12, $sformatf("core %0d %s moved %0d for 12 new pages", c,
                                            counter.name(), delta));
            CNT_DEMAND_READS:
              require(delta == ar_reads(c) - reads_before[c],
                      $sformatf("core %0d DEMAND_READS moved %0d, the AXI port carried %0d", c,
                                delta, ar_reads(c) - reads_before[c]));
            CNT_FENCES:
              require(delta == 2, $sformatf("core %0d FENCES moved %0d for one local fence and one broadcast",
                                           c, delta));
            CNT_LEVEL0_CYCLES, CNT_LEVEL1_CYCLES, CNT_LEVEL2_CYCLES, CNT_LEVEL3_CYCLES: ;
            default:
              require(delta == 0, $sformatf("core %0d %s moved %0d with prefetch off and no kill",
                                            c, counter.name(), delta));
          endcase
        end
      end

      // COUNT_ENABLE 0 holds every counter, CLEAR empties them
      zt_info("COUNT_ENABLE and CLEAR");
      for (int c = 0; c < cfg.cores; c++) begin
        expect_write(bank_addr(c, BANK_CTRL), 32'h0, 1'b0, 1);
        for (int k = 0; k < COUNTERS; k++) counter_read(c, zt_counter_e'(k), counts_end[c][k]);
      end
      walk_pages(12, 4);
      for (int c = 0; c < cfg.cores; c++) begin
        for (int k = 0; k < COUNTERS; k++) begin
          counter = zt_counter_e'(k);
          counter_read(c, counter, value);
          require(value == counts_end[c][k],
                  $sformatf("core %0d %s moved from %0d to %0d with COUNT_ENABLE 0", c,
                            counter.name(), counts_end[c][k], value));
        end
        expect_write(bank_addr(c, BANK_CTRL), CTRL_COUNT_ENABLE | CTRL_CLEAR, 1'b0, 1);
        expect_read(bank_addr(c, BANK_CTRL), 1'b0, CTRL_COUNT_ENABLE, '1, 1);
        for (int k = 0; k < COUNTERS; k++) begin
          counter = zt_counter_e'(k);
          counter_read(c, counter, value);
          if (!level_counter(k))
            require(value == 0, $sformatf("core %0d %s is %0d after CLEAR", c, counter.name(), value));
        end
      end
      walk_pages(16, 4);
      for (int c = 0; c < cfg.cores; c++) begin
        counter_read(c, CNT_DEMAND_WALKS, value);
        require(value == 4, $sformatf("core %0d counted %0d demand walks after CLEAR for 4 pages", c,
                                      value));
      end
    endtask
  endclass

  // Counters kept across slice resets that stand for RET (core_rst_n) and OFF (with
  // core_ret_rst_n), and across the power handshake with +handshake
  class zt_regs_keep extends zt_reg_test;
    virtual function string name();
      return "regs_keep";
    endfunction

    static function zt_test_base make();
      zt_regs_keep test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Sleep through the power controller model, which holds the resets of the sleep, and wake
    task sleep_cycle(int unsigned core, zt_pwr_state_e state);
      zt_pwr_ctl ctl;
      longint unsigned answers;
      longint unsigned limit;
      ctl = ctl_of(env, core);
      ctl.auto_wake = 1'b0;
      answers = ctl.answers;
      ctl.sleep(state, 1);
      limit = zt_cycle + cfg.watchdog;
      while (ctl.answers == answers || ctl.phase != 0) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: core %0d %s request not answered", core, state.name());
        wait_cycles(1);
      end
      require(ctl.last_accept, $sformatf("core %0d %s request was denied", core, state.name()));

      // Keep the slice in reset for a while before the RUN request
      wait_cycles(40);
      require(!env.vif.core_rst_n[core], $sformatf("core %0d not in reset while asleep", core));
      ctl.wake();
      wait_cycles(1);
      while (ctl.view != PV_AWAKE || ctl.phase != 0 || ctl.actions.size() != 0) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: core %0d did not wake", core);
        wait_cycles(1);
      end
      ctl.auto_wake = 1'b1;
      zt_info($sformatf("core %0d slept in %s and woke through the controller model", core,
                        state.name()));
    endtask

    virtual task run();
      longint unsigned counts_start[COUNTERS];
      longint unsigned counts_end[COUNTERS];
      zt_space space;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_counter_e counter;
      bit handshake;
      handshake = $test$plusargs("handshake");
      cfg.pwr_expect_deny = 1'b0;
      space = new_space(MODE_SV39, 16'h00A3);
      for (int i = 0; i < 16; i++)
        void'(map_page(space, 64'h10_0000_0000 + 64'(i) * 64'h20_1000, PPN_W'(32'h3E_0000 + i)));
      use_ctx(0, plain_ctx(space));
      wait_cycles(2);

      for (int round = 0; round < 4; round++) begin
        // count some events, then read every counter
        for (int i = 0; i < 4; i++)
          lookup_wait_virt(0, 0, 64'h10_0000_0000 + 64'(4 * round + i) * 64'h20_1000, ACC_LOAD,
                           PRIV_S, 1'b0, rsp, miss);
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0));
        settle();
        for (int k = 0; k < COUNTERS; k++) counter_read(0, zt_counter_e'(k), counts_start[k]);
        require(counts_start[CNT_DEMAND_WALKS] != 0, "no demand walk was counted");

        // RET on even rounds, OFF on odd ones
        if (handshake) begin
          sleep_cycle(0, (round % 2 == 0) ? PWR_RET : PWR_OFF);
        end else begin
          reset_core(0, 30, round % 2 == 1);
        end
        wait_ready();
        for (int k = 0; k < COUNTERS; k++) begin
          counter = zt_counter_e'(k);
          counter_read(0, counter, counts_end[k]);
          // the wake flush may count as a fence, and throttle residency counts every cycle
          if ((k >= CNT_LEVEL0_CYCLES && k <= CNT_LEVEL3_CYCLES) || k == CNT_FENCES) continue;
          require(counts_end[k] == counts_start[k],
                  $sformatf("round %0d: counter %s was %0d before the %s and is %0d after", round,
                            counter.name(), counts_start[k],
                            (round % 2 == 0) ? "RET" : "OFF", counts_end[k]));
        end
      end
    endtask
  endclass

  // Counter writes: a preload just below a carry across bit 32 read back after the carry, a write
  // in the cycle of an event, and a read pair across a carry. LEVEL0_CYCLES counts every cycle
  // with the prefetcher off, so it has an event in every cycle.
  class zt_regs_counter_load extends zt_reg_test;
    virtual function string name();
      return "regs_counter_load";
    endfunction

    static function zt_test_base make();
      zt_regs_counter_load test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Write the upper half, wait, then write the lower half
    task preload(int unsigned core, zt_counter_e counter, logic [47:0] value, int unsigned gap);
      bank_write(core, counter_offset(counter) + 8'd4, 32'(value[47:32]));
      wait_cycles(gap);
      bank_write(core, counter_offset(counter), value[31:0]);
    endtask

    virtual task run();
      longint unsigned value;
      longint unsigned write_start;
      logic [31:0] low;
      logic [31:0] high;
      set_prefetch(1'b0);
      wait_cycles(8);

      for (int c = 0; c < cfg.cores; c++) begin
        // the lower half wraps between the two writes of the preload
        zt_info($sformatf("core %0d: preload LEVEL0_CYCLES to 0x0012_FFFF_FFF0 over 20 cycles", c));
        preload(c, CNT_LEVEL0_CYCLES, 48'h0012_FFFF_FFF0, 20);
        wait_cycles(40);
        counter_read(c, CNT_LEVEL0_CYCLES, value);
        zt_info($sformatf("core %0d: LEVEL0_CYCLES reads %h after the carry", c, value));
        require(value[47:32] == 16'h0013 && value[31:0] < 32'd300,
                $sformatf("core %0d LEVEL0_CYCLES preloaded to 0x0012_FFFF_FFF0 reads %h", c, value));

        // the bank takes each transfer in its setup cycle, so the count read back is the written
        // value plus one for every cycle from the write to the read, the write's own included
        bank_write(c, counter_offset(CNT_LEVEL0_CYCLES), 32'h1000_0000);
        write_start = env.apb.last_start;
        bank_read(c, counter_offset(CNT_LEVEL0_CYCLES), low);
        zt_info($sformatf("core %0d: write of 0x1000_0000 read back as %h %0d cycles later", c, low,
                          env.apb.last_start - write_start));
        require(low == 32'h1000_0000 + 32'(env.apb.last_start - write_start),
                $sformatf("core %0d LEVEL0_CYCLES written 0x1000_0000 reads %h %0d cycles later, so the event of the write's cycle %s",
                          c, low, env.apb.last_start - write_start,
                          (low < 32'h1000_0000 + 32'(env.apb.last_start - write_start)) ?
                          "was lost" : "counted twice"));

        // the upper half read after the carry is the one held by the lower read
        preload(c, CNT_LEVEL0_CYCLES, 48'h0007_FFFF_FFC0, 0);
        bank_read(c, counter_offset(CNT_LEVEL0_CYCLES), low);
        wait_cycles(100);
        bank_read(c, counter_offset(CNT_LEVEL0_CYCLES) + 8'd4, high);
        zt_info($sformatf("core %0d: pair read across the carry gives %h_%h", c, high, low));
        require(low >= 32'hFFFF_FFC0 && high == 32'h7,
                $sformatf("core %0d pair read across a carry gives %h_%h, expected 7_FFFFFFxx", c,
                          high, low));
        counter_read(c, CNT_LEVEL0_CYCLES, value);
        require(value[47:32] == 16'h0008,
                $sformatf("core %0d LEVEL0_CYCLES reads %h after the carry", c, value));
      end
    endtask
  endclass

  // Writes with random PSTRB on every writable register, PPROT and idle gaps at random, and
  // transfers in flight when rst_n asserts and started in the first cycle after it rises
  class zt_regs_apb extends zt_reg_test;
    virtual function string name();
      return "regs_apb";
    endfunction

    static function zt_test_base make();
      zt_regs_apb test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
      logic [31:0] value;
      value = old;
      for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
      return value;
    endfunction

    // One write with a random strobe and its read-back
    task strobe_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] mask, logic [31:0] keep_zero);
      logic [31:0] old;
      logic [31:0] data;
      logic [3:0] strb;
      bit error;
      apb_read(addr, old, error);
      require(!error, $sformatf("read of %h answered PSLVERR", addr));
      data = 32'($urandom) & ~keep_zero;
      strb = env.apb.random_strobe();
      apb_write(addr, data, error, strb);
      transfers++;
      require(!error, $sformatf("write of %h to %h with PSTRB %b answered PSLVERR", data, addr, strb));
      expect_read(addr, 1'b0, merge(old, data, strb) & mask, '1, 1);
    endtask

    // One counter write pair with random strobes; the counter must not count meanwhile
    task strobe_counter(int unsigned core, zt_counter_e counter);
      longint unsigned old;
      longint unsigned value;
      logic [31:0] low;
      logic [31:0] high;
      logic [3:0] strb_high;
      logic [3:0] strb_low;
      logic [31:0] high_expected;
      bit error;
      counter_read(core, counter, old);
      high = 32'($urandom);
      low = 32'($urandom);
      strb_high = env.apb.random_strobe();
      strb_low = env.apb.random_strobe();
      apb_write(bank_addr(core, counter_offset(counter) + 8'd4), high, error, strb_high);
      require(!error, "counter upper-half write answered PSLVERR");
      apb_write(bank_addr(core, counter_offset(counter)), low, error, strb_low);
      require(!error, "counter lower-half write answered PSLVERR");
      counter_read(core, counter, value);
      high_expected = merge(32'(old[47:32]), high, strb_high);
      require(value == {high_expected[15:0], merge(old[31:0], low, strb_low)},
              $sformatf("core %0d %s was %h, written %h/%b then %h/%b, reads %h", core,
                        counter.name(), old, high, strb_high, low, strb_low, value));
      transfers += 2;
    endtask

    // Hold one transfer through a cluster reset, or start it in the first cycle after
    task across_reset(bit in_flight, bit bank, logic [31:0] data);
      longint unsigned count;
      longint unsigned delay;
      logic [APB_ADDR_W-1:0] addr;
      int unsigned expected;
      string kind;
      string when;
      // Count from the cycle rst_n rises: two synchronizer edges, the added wait state, the
      // access cycle that completes, and the bank's own wait state
      addr = bank ? bank_addr(0, BANK_PREF_INTERVAL) : REG_ID;
      expected = bank ? 5 : 4;
      kind = bank ? "write" : "read";
      when = in_flight ? "held through the reset" : "started after the reset";
      count = env.apb.transfers;
      env.apb.gap = 0;
      if (in_flight) begin
        if (bank) env.apb.write(addr, data);
        else env.apb.read(addr);
        while (env.apb.phase != 2) wait_cycles(1);
        zt_info($sformatf("rst_n asserts with the %s of %h in flight", kind, addr));
        env.cluster_hold = 8;
      end else begin
        env.cluster_hold = 8;
        wait_cycles(2);
        if (bank) env.apb.write(addr, data);
        else env.apb.read(addr);
      end
      while (env.apb.transfers == count) wait_cycles(1);
      delay = env.apb.last_done - env.apb.reset_end;
      zt_info($sformatf("%s of %h %s completed %0d cycles after rst_n rose (expected %0d)", kind,
                        addr, when, delay, expected));
      require(!env.apb.last_error, $sformatf("transfer to %h across the reset answered PSLVERR", addr));
      require(delay == expected, $sformatf("transfer to %h completed %0d cycles after rst_n rose, expected %0d",
                                          addr, delay, expected));
      if (!in_flight)
        require(env.apb.last_start == env.apb.reset_end,
                $sformatf("transfer started %0d cycles after rst_n rose, not in the first",
                          env.apb.last_start - env.apb.reset_end));
      if (!bank)
        require(env.apb.last_data == ID_VALUE,
                $sformatf("ID read across the reset gave %h", env.apb.last_data));
      wait_ready();
      settle();
      if (bank) expect_read(addr, 1'b0, {16'd0, data[15:0]}, '1, 1);
    endtask

    virtual task run();
      logic [31:0] data;
      bit error;
      set_prefetch(1'b0);

      // lanes with a clear strobe keep their value
      zt_info("writes with random PSTRB");
      for (int round = 0; round < 40; round++) begin
        int unsigned core;
        core = $urandom_range(cfg.cores - 1);
        unique case ($urandom_range(3))
          0: strobe_write(bank_addr(core, BANK_PREF_THRESHOLD), 32'h00FF_FFFF, '0);
          1: strobe_write(bank_addr(core, BANK_PREF_INTERVAL), 32'h0000_FFFF, '0);
          2: strobe_write(bank_addr(core, BANK_CTRL), 32'h0000_0101, ~CTRL_COUNT_ENABLE);
          default: strobe_counter(core, ($urandom_range(1) == 0) ? CNT_WALKS_KILLED : CNT_SQ_OVERFLOWS);
        endcase
      end

      // errors do not depend on the strobe
      zt_info("writes with every PSTRB bit clear");
      apb_write(REG_ID, 32'hFFFF_FFFF, error, 4'b0000);
      require(error, "write of ID with PSTRB 0 answered without PSLVERR");
      apb_write(bank_addr(0, BANK_PREF_STATUS), 32'hFFFF_FFFF, error, 4'b0000);
      require(error, "write of PREF_STATUS with PSTRB 0 answered without PSLVERR");
      apb_read(bank_addr(0, BANK_PREF_INTERVAL), data, error);
      apb_write(bank_addr(0, BANK_PREF_INTERVAL), ~data, error, 4'b0000);
      require(!error, "write of PREF_INTERVAL with PSTRB 0 answered PSLVERR");
      expect_read(bank_addr(0, BANK_PREF_INTERVAL), 1'b0, data, '1, 1);
      apb_write(REG_ERROR_STATUS, 32'hFFFF_FFFF, error, 4'b1110);
      require(!error, "write of ERROR_STATUS with PSTRB 1110 answered PSLVERR");

      // the hub reset
      env.apb.hold_through_reset = 1'b1;
      across_reset(1'b1, 1'b0, '0);
      across_reset(1'b1, 1'b1, 32'h0000_0123);
      across_reset(1'b0, 1'b0, '0);
      across_reset(1'b0, 1'b1, 32'h0000_0321);
      env.apb.hold_through_reset = 1'b0;
      zt_info($sformatf("%0d register transfers", transfers));
    endtask
  endclass

endpackage
