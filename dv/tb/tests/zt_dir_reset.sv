// Directed slice reset tests

package zt_dir_reset;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;

  // DR-3: reset of one slice with reads outstanding and an AR stalled, then misses at once
  class zt_dir_reset_reads extends zt_dir_test;
    virtual function string name();
      return "dir_reset_reads";
    endfunction

    static function zt_test_base make();
      zt_dir_reset_reads test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function int unsigned outstanding(int unsigned core);
      int unsigned count;
      count = 0;
      for (int i = 0; i < (1 << AXI_ID_W); i++) count += env.axi[core].outstanding[i];
      return count;
    endfunction

    // Report walker reads while the misses after the reset are open
    task watch(int unsigned round);
      for (int n = 0; n < 12 && !env.idle(); n++) begin
        zt_info($sformatf("round %0d: open tags %0d, AR reads %0d, outstanding %0d, ARVALID %0d",
                          round, env.sb.open_tags(), env.axi[0].reads, outstanding(0),
                          env.vif.ptw_mem_arvalid[0]));
        zt_info($sformatf("round %0d: AR id %0d, ports ready %0d", round, env.vif.ptw_mem_ar[0].id,
                          env.ports_ready(0)));
        wait_cycles(200);
      end
    endtask

    virtual task run();
      zt_space space;
      int unsigned lengths[6] = '{20, 60, 8, 40, 12, 30};
      bit ar_late;
      longint unsigned limit;
      logic [63:0] before_va;
      logic [63:0] after_va;
      ar_late = $test$plusargs("ar_late");

      // +short pulses core_rst_n for two or three cycles only
      if ($test$plusargs("short")) lengths = '{3, 2, 3, 2, 3, 2};
      space = new_space(MODE_SV39, 16'h0061);
      for (int i = 0; i < 96; i++)
        void'(map_page(space, 64'h10_0000_0000 + 64'(i) * 64'h20_0000,
                       PPN_W'(32'h3F_0000 + i * 5)));
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, plain_ctx(space), space);
      wait_cycles(2);

      foreach (lengths[r]) begin
        // start six walks on core 0 and wait for reads in flight
        for (int k = 0; k < 6; k++) begin
          before_va = 64'h10_0000_0000 + 64'(r * 16 + k) * 64'h20_0000 + 64'h40;
          lookup(0, k % 3, before_va, (k % 3 == 2) ? ACC_STORE : ACC_LOAD);
        end
        limit = zt_cycle + 300;
        while (outstanding(0) < 2 && zt_cycle < limit) wait_cycles(1);

        // stall AR and wait until one is held
        env.axi[0].ready_pct = 0;
        limit = zt_cycle + 300;
        while (!env.vif.ptw_mem_arvalid[0] && zt_cycle < limit) wait_cycles(1);
        zt_info($sformatf("round %0d: %0d reads outstanding, AR %s, reset for %0d cycles%s", r,
                          outstanding(0), env.vif.ptw_mem_arvalid[0] ? "stalled" : "idle",
                          lengths[r], (r % 2 == 1) ? " losing retention" : ""));
        require(outstanding(0) >= 1,
                $sformatf("round %0d: no read outstanding before the reset", r));

        // reset the slice; misses for other pages wait on the ports for the first ready cycle
        env.core_ret_lost[0] = (r % 2 == 1);
        env.core_hold[0] = lengths[r];
        wait_cycles(2);
        for (int k = 0; k < 6; k++) begin
          after_va = 64'h10_0000_0000 + 64'(r * 16 + 8 + k) * 64'h20_0000 + 64'h80;
          if (k < 3) lookup(0, k, after_va, (k == 2) ? ACC_STORE : ACC_LOAD);
          else lookup(0, k - 3, after_va + 64'h40, (k == 5) ? ACC_STORE : ACC_LOAD);
        end
        lookup(0, ITLB_PORT, 64'h10_0000_0000 + 64'(r * 16 + 15) * 64'h20_0000, ACC_FETCH);

        // release AR during the reset, or with +ar_late some cycles after it
        if (!ar_late) begin
          wait_cycles(lengths[r] / 2);
          env.axi[0].ready_pct = 100;
          while (env.core_hold[0] != 0) wait_cycles(1);
        end else begin
          while (env.core_hold[0] != 0) wait_cycles(1);
          wait_cycles(30);
          env.axi[0].ready_pct = 100;
        end
        watch(r);
        settle();

        // the same pages once more, now from the L1s
        for (int k = 0; k < 6; k++)
          lookup(0, k % 3, 64'h10_0000_0000 + 64'(r * 16 + 8 + k) * 64'h20_0000 + 64'hC0,
                 ACC_LOAD);
        settle();
      end
    endtask
  endclass

  // Second review case 4: a broadcast queued in the hub from a core that is then reset
  class zt_dir_orphan_bcast extends zt_dir_test;
    virtual function string name();
      return "dir_orphan_bcast";
    endfunction

    static function zt_test_base make();
      zt_dir_orphan_bcast test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space space;
      zt_page page;
      int unsigned delays[4] = '{10, 40, 200, 3};
      logic [63:0] va;
      if (cfg.cores < 4) begin
        zt_error($sformatf("the case needs four cores, this build has %0d", cfg.cores));
        return;
      end
      space = new_space(MODE_SV39, 16'h0041);
      for (int i = 0; i < 8; i++)
        void'(map_page(space, 64'h10_0000_0000 + 64'(i) * 64'h1000, PPN_W'(32'h2A_0000 + i)));
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, plain_ctx(space), space);
      wait_cycles(2);

      foreach (delays[r]) begin
        va = 64'h10_0000_0000 + 64'(r) * 64'h1000;
        page = space.pages[r];

        // core 1 holds the page
        lookup_all_ports(1, va + 64'h10);
        settle();

        // cores 1 to 3 keep the hub busy with ASID-wide sweeps; core 0's broadcast A queues
        for (int c = 1; c < 4; c++)
          send_fence(c, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b0, 0, 1'b1, 16'h0990 + 16'(c)));
        wait_cycles(4);
        send_fence(0, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b0, 0, 1'b1, 16'h0998));
        wait_cycles(delays[r]);
        zt_info($sformatf("round %0d: core 0 reset %0d cycles after its broadcast", r, delays[r]));
        reset_core(0, 50, 1'b0);
        while (!env.ports_ready(0)) wait_cycles(1);
        require(!env.fence[1].idle() || !env.fence[2].idle() || !env.fence[3].idle(),
                $sformatf("round %0d: the other broadcasts finished before core 0 woke", r));

        // edit the page and shoot it down from core 0 with broadcast B
        env.sb.snapshot(space, page);
        page.ppn = PPN_W'(32'h2B_0000 + r);
        world.write_leaf(space, page);
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, va, 1'b1, 16'h0041));
        zt_info($sformatf("round %0d: broadcast B done after %0d cycles", r,
                          env.fence[0].last_latency));

        // core 1 must now see the new page
        lookup_all_ports(1, va + 64'h20);
        settle();
        for (int c = 1; c < 4; c++) while (!env.fence[c].idle()) wait_cycles(1);
        settle();
      end
    endtask
  endclass

endpackage
