// Hardware A/D update tests

package zt_rand_svadu;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_tb_tests::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_svadu_base::check_update_counters;
  import zt_dir_wcache::WALK_TARGET;

  // Random traffic with hardware update on in both stages, over tables whose leaves have A
  // and D clear at random. Plusargs: +nested adds the guest, +spec_pct the share of
  // speculative stores, +race_pct the share of leaf reads that the testbench follows with an
  // edit of the PTE, +adue_rate the per-mille rate of ADUE changes on a random core, and
  // +update_errors PMP write denials and atomic errors on some table pages.
  class zt_test_random_svadu extends zt_test_random;
    int unsigned a_clear_pct = 40;
    int unsigned d_clear_pct = 50;
    int unsigned spec_pct = 0;
    int unsigned race_pct = 0;
    int unsigned adue_rate = 0;
    bit update_errors;
    bit menv_adue[CORES_MAX];
    bit henv_adue[CORES_MAX];
    longint unsigned adue_changes;

    virtual function string name();
      return "random_svadu";
    endfunction

    static function zt_test_base make();
      zt_test_random_svadu test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      with_guest = $test$plusargs("nested");
      update_errors = $test$plusargs("update_errors");
      void'($value$plusargs("spec_pct=%d", spec_pct));
      void'($value$plusargs("race_pct=%d", race_pct));
      void'($value$plusargs("adue_rate=%d", adue_rate));
      void'($value$plusargs("a_clear_pct=%d", a_clear_pct));
      void'($value$plusargs("d_clear_pct=%d", d_clear_pct));
      super.build();

      // clear A and D in the tables built, and in the leaves that later edits write
      world.clear_ad(a_clear_pct, d_clear_pct);
      world.a_clear_pct = a_clear_pct;
      world.d_clear_pct = d_clear_pct;
      if (update_errors) add_update_errors();
      for (int c = 0; c < cfg.cores; c++) begin
        menv_adue[c] = 1'b1;
        henv_adue[c] = 1'b1;
        set_adue(c, 1'b1, 1'b1);
        env.lsu[c].spec_pct = spec_pct;
        env.axi[c].race_pct = race_pct;
        if (with_guest) env.lsu[c].guest_pct = 60;
      end
      cfg.aw_ready_pct = 70;
      cfg.w_ready_pct = 70;
      zt_info($sformatf("hardware update on, A clear in %0d%% and D clear in %0d%% of the leaves, %0d%% speculative stores, %0d%% edits after leaf reads, ADUE changes at %0d per mille",
                        a_clear_pct, d_clear_pct, spec_pct, race_pct, adue_rate));
    endfunction

    // Deny writes to a few table pages, and fail the atomics of a few others on R or on B
    function void add_update_errors();
      logic [PPN_W-1:0] pages[$];
      logic [PPN_W-1:0] ppn;
      logic [PA_W-1:0] base;
      if (!world.mem.table_page.first(ppn)) return;
      do pages.push_back(ppn); while (world.mem.table_page.next(ppn));
      pages.shuffle();
      for (int i = 0; i < 12 && i < pages.size(); i++) begin
        base = {pages[i], 12'd0};
        if (i < 4) world.mem.add_pmp_write_deny(base, base + 'hFFF);
        else world.mem.add_atomic_error(base, base + 'hFFF, i >= 8,
                                        chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
      end
      zt_info("writes denied on 4 table pages, atomics failed on R on 4 and on B on 4");
    endfunction

    // Keep each core's ADUE bits through context switches, and change them at random
    virtual task at_cycle(int unsigned cycle);
      int unsigned core;
      if (per_mille(adue_rate)) begin
        core = $urandom_range(cfg.cores - 1);
        menv_adue[core] = chance(75);
        henv_adue[core] = chance(75);
        adue_changes++;
      end
      for (int c = 0; c < cfg.cores; c++) set_adue(c, menv_adue[c], henv_adue[c]);
    endtask

    virtual task finish();
      super.finish();
      zt_info($sformatf("%0d ADUE changes", adue_changes));
      if (env.sb.atomics.size() == 0) zt_error("no atomic was sent");
      check_update_counters(this);
    endtask
  endclass

  // Demand walk throughput with every A and D bit clear and hardware update on, a figure
  // beside the target, which is measured with the bits set
  class zt_walk_throughput_adue extends zt_target_test;
    virtual function string name();
      return "walk_throughput_adue";
    endfunction

    static function zt_test_base make();
      zt_walk_throughput_adue test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      super.build();
      world.clear_ad(100, 100);
      for (int c = 0; c < cfg.cores; c++) set_adue(c, 1'b1, 1'b1);
    endfunction

    virtual task run();
      zt_window_t result;
      longint unsigned worst;
      longint unsigned atomics;
      zt_info($sformatf("warm-up for %0d cycles", warm_cycles));
      saturate(warm_cycles);
      atomics = env.sb.atomics.size();
      measure(window, result);
      atomics = env.sb.atomics.size() - atomics;
      drop_lookups();
      wait_idle();
      worst = report(result, "walk_throughput_adue");
      zt_info($sformatf("%0d atomics in the window", atomics));
      $display("FIGURE walk_throughput_adue slowest slice %s walks per 100 cycles with every A and D bit clear, target %0d with the bits set",
               hundredths(worst), WALK_TARGET);
      require(atomics != 0, "no atomic was sent in the window");
    endtask
  endclass

endpackage
