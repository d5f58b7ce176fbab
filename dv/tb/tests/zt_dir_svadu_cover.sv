// Hardware A/D update cover bin tests

package zt_dir_svadu_cover;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_tb_pwr::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_svadu_base::*;
  import zt_dir_svadu::*;

  localparam logic [63:0] COVER_GPA = 64'h2_0000_0000;
  localparam logic [PPN_W-1:0] COVER_PPN = 44'h39_0000;

  // Leaf flags with A set and D clear (D A G U X W R V)
  localparam logic [7:0] FLAGS_RWX_DCLEAR = 8'h4F;

  // Answers and counts of one round of a first access and a later one to the same page
  typedef struct {
    longint unsigned l2_misses;
    longint unsigned walks;
    longint unsigned kills;
    longint unsigned atomics;
    zt_answer_t first;
    zt_answer_t late;
  } zt_late_round_t;

  // A compare mismatch in a G-stage leaf with vsatp Bare. The memory edits the leaf right after
  // returning its read: a software bit added under a store and under a load, which leaves the
  // walk a second atomic to send, and A and D set under a store, which leaves it none.
  class zt_dir_svadu_cover_mismatch extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_cover_mismatch";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_cover_mismatch test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_guest guest;
      zt_answer_t answer;
      zt_access_e kind;
      logic [63:0] gpa;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      logic [63:0] set;
      logic [63:0] expected;
      longint unsigned atomics_before;
      longint unsigned mismatches_before;
      longint unsigned reads_before;
      int unsigned made;
      string what;

      set_prefetch(1'b0);
      guest = new_guest(MODE_BARE, MODE_SV39, 16'h00D1, 14'h00D1);
      gmap_pool_2m(guest);
      use_ctx(0, with_adue(guest_ctx(guest)));
      wait_cycles(2);
      for (int round = 0; round < 3; round++) begin
        gpa = COVER_GPA + 64'(round) * 64'h1000;
        world.mem.gmap(guest.hgatp.ppn, MODE_SV39, gpa, COVER_PPN + PPN_W'(round), SIZE_4K,
                       FLAGS_G_RW_CLEAR, 2'd0);
        pa = g_leaf_pa(guest, gpa);
        old_pte = world.mem.read64(pa);
        kind = (round == 2) ? ACC_LOAD : ACC_STORE;
        unique case (round)
          0: begin
            what = "software bit added under a store";
            set = PTE_RSW;
            expected = old_pte | PTE_RSW | PTE_A | PTE_D;
            made = 2;
          end
          1: begin
            what = "A and D set under a store";
            set = PTE_A | PTE_D;
            expected = old_pte | PTE_A | PTE_D;
            made = 1;
          end
          default: begin
            what = "software bit added under a load";
            set = PTE_RSW;
            expected = old_pte | PTE_RSW | PTE_A;
            made = 2;
          end
        endcase

        // run the access with the edit armed
        edit_after_read(0, pa, set, '0);
        atomics_before = atomics(0);
        mismatches_before = mismatches(0);
        reads_before = monitor.read_count(pa);
        access(0, port_of(kind), gpa + 64'h18, kind, PRIV_S, 1'b1, 1'b1, answer);
        wait_core_atomics(0);
        zt_info($sformatf("G leaf, %s: %s, %0d atomics, %0d mismatches, %0d reads of the leaf",
                          what, answer_text(answer), atomics(0) - atomics_before,
                          mismatches(0) - mismatches_before,
                          monitor.read_count(pa) - reads_before));

        // check the answer, the atomics and the PTE
        require(env.axi[0].read_edits.size() == 0, $sformatf("%s: the leaf was never read", what));
        require(translated(answer), $sformatf("%s: %s", what, answer_text(answer)));
        require(mismatches(0) - mismatches_before == 1,
                $sformatf("%s: %0d mismatches, expected 1", what,
                          mismatches(0) - mismatches_before));
        require(atomics(0) - atomics_before == made,
                $sformatf("%s: %0d atomics, expected %0d", what, atomics(0) - atomics_before,
                          made));
        require(monitor.read_count(pa) - reads_before == 2,
                $sformatf("%s: the leaf was read %0d times, expected twice", what,
                          monitor.read_count(pa) - reads_before));
        expect_pte(pa, expected, what);
      end
    endtask
  endclass

  // Every failed update in a walk that a load and a store share, for a single-stage leaf with A
  // set and D clear: a PMP write denial, SLVERR and DECERR on R, and SLVERR and DECERR on B of
  // the D update. The load must translate and then hit, and the store must take the access
  // fault.
  class zt_dir_svadu_cover_fail extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_cover_fail";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_cover_fail test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      typedef enum int unsigned {DENY, R_SLVERR, R_DECERR, B_SLVERR, B_DECERR} zt_failure_e;
      zt_failure_e failures[5] = '{DENY, R_SLVERR, R_DECERR, B_SLVERR, B_DECERR};
      zt_space space;
      zt_answer_t load;
      zt_answer_t store;
      zt_answer_t again;
      logic [63:0] va;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      longint unsigned atomics_before;
      zt_reason_e reason;

      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h00D2);
      use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      wait_cycles(2);
      foreach (failures[f]) begin
        va = region_va(11) + 64'(f) * 64'h1000;
        void'(map_page(space, va, COVER_PPN + PPN_W'(f), SIZE_4K, FLAGS_RW_DCLEAR));
        pa = leaf_pa(space, va);
        unique case (failures[f])
          DENY: deny_write(pa);
          R_SLVERR: fail_atomic(pa, AXI_RESP_SLVERR, 1'b0);
          R_DECERR: fail_atomic(pa, AXI_RESP_DECERR, 1'b0);
          B_SLVERR: fail_atomic(pa, AXI_RESP_SLVERR, 1'b1);
          default: fail_atomic(pa, AXI_RESP_DECERR, 1'b1);
        endcase
        reason = (failures[f] == DENY) ? RSN_PMP : RSN_BUS_ERROR;
        old_pte = world.mem.read64(pa);
        atomics_before = atomics(0);

        // a load and a store in one cycle
        fork
          access(0, 0, va + 64'h8, ACC_LOAD, PRIV_S, 1'b0, 1'b1, load);
          access(0, 2, va + 64'h10, ACC_STORE, PRIV_S, 1'b0, 1'b1, store);
        join
        wait_core_atomics(0);
        settle();
        zt_info($sformatf("%s: load %s, store %s, %0d atomics", failures[f].name(),
                          answer_text(load), answer_text(store), atomics(0) - atomics_before));
        require(translated(load), $sformatf("%s: the load did not translate: %s",
                                            failures[f].name(), answer_text(load)));
        require(store.fault.exc == EXC_ACCESS && store.fault.reason == reason,
                $sformatf("%s: the store got %s, expected an access fault with %s",
                          failures[f].name(), answer_text(store), reason.name()));
        require(atomics(0) - atomics_before == ((failures[f] == DENY) ? 0 : 1),
                $sformatf("%s: %0d atomics", failures[f].name(), atomics(0) - atomics_before));
        if (failures[f] == DENY) expect_pte(pa, old_pte, "denied update");

        // the load's page now hits
        access(0, 0, va + 64'h18, ACC_LOAD, PRIV_S, 1'b0, 1'b1, again);
        require(again.kind == RSP_HIT, $sformatf("%s: the load's page answered %s, expected a hit",
                                                 failures[f].name(), answer_text(again)));
      end
    endtask
  endclass

  // Retry once non-speculative on every path, for D clear in the first stage (V=0) and in the G
  // stage (vsatp Bare). A speculative store to a page with A set and D clear hits the DTLB entry
  // of a load (RSP_NONSPEC), hits the L2 entry of a fetch, or walks. Its non-speculative retry
  // must translate and set D with one atomic.
  class zt_dir_svadu_cover_nonspec extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_cover_nonspec";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_cover_nonspec test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      string paths[3] = '{"DTLB hit", "L2 hit", "walk"};
      zt_space space;
      zt_guest guest;
      zt_answer_t answer;
      logic [63:0] va;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      logic virt;
      longint unsigned atomics_before;
      int unsigned index;
      string what;

      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h00D3);
      guest = new_guest(MODE_BARE, MODE_SV39, 16'h00D4, 14'h00D4);
      gmap_pool_2m(guest);
      index = 0;
      for (int stage = 0; stage < 2; stage++)
        foreach (paths[path]) begin
          virt = (stage == 1);
          what = $sformatf("%s, D clear in the %s", paths[path], virt ? "G stage" : "first stage");
          if (virt) begin
            va = COVER_GPA + 64'h10_0000 + 64'(index) * 64'h1000;
            world.mem.gmap(guest.hgatp.ppn, MODE_SV39, va, COVER_PPN + 16 + PPN_W'(index),
                           SIZE_4K, FLAGS_G_RWX_DCLEAR, 2'd0);
            pa = g_leaf_pa(guest, va);
            use_ctx(0, with_adue(guest_ctx(guest)));
          end else begin
            va = region_va(12) + 64'(index) * 64'h1000;
            void'(map_page(space, va, COVER_PPN + 16 + PPN_W'(index), SIZE_4K,
                           FLAGS_RWX_DCLEAR));
            pa = leaf_pa(space, va);
            use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
          end
          index++;
          wait_cycles(2);
          old_pte = world.mem.read64(pa);
          atomics_before = atomics(0);

          // put the page in the DTLB with a load, or in the L2 with a fetch
          if (path == 0) begin
            access(0, 0, va + 64'h8, ACC_LOAD, PRIV_S, virt, 1'b1, answer);
            require(translated(answer), $sformatf("%s: the load got %s", what,
                                                  answer_text(answer)));
          end
          if (path == 1) begin
            access(0, ITLB_PORT, va + 64'h40, ACC_FETCH, PRIV_S, virt, 1'b1, answer);
            require(translated(answer), $sformatf("%s: the fetch got %s", what,
                                                  answer_text(answer)));
          end
          settle();

          // the speculative store and its retry
          access(0, 2, va + 64'h20, ACC_STORE, PRIV_S, virt, 1'b0, answer);
          wait_core_atomics(0);
          zt_info($sformatf("%s: speculative store %s%s, %0d atomics", what,
                            answer.nonspec_by_miss ? "(by a miss response) " : "",
                            answer_text(answer), atomics(0) - atomics_before));
          require(answer.nonspec_seen, $sformatf("%s: %s, expected retry once non-speculative",
                                                 what, answer_text(answer)));
          require(answer.nonspec_by_miss == (path != 0),
                  $sformatf("%s: retry once non-speculative came %s", what,
                            answer.nonspec_by_miss ? "on a miss response" : "on the lookup"));
          require(translated(answer), $sformatf("%s: the retry got %s", what,
                                                answer_text(answer)));
          require(atomics(0) - atomics_before == 1,
                  $sformatf("%s: %0d atomics, expected 1", what, atomics(0) - atomics_before));
          expect_pte(pa, old_pte | PTE_D, what);
        end
    endtask
  endclass

  // Late waiters kept by the L2 and walked again. A store to a read-only page with A clear faults
  // and leaves A clear, so a load that joins its walk late is kept for A. A load of a page with
  // D clear leaves D clear, so a store that joins late is kept for D, and with two covering
  // fences after the load's answer the walk sent again fills nothing, so the next load of the
  // page misses.
  class zt_dir_svadu_cover_resend extends zt_merge_test;
    virtual function string name();
      return "dir_svadu_cover_resend";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_cover_resend test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    int unsigned index = 1;
    int unsigned kept[$];

    // A first access and, some cycles later, a second one to the same page, with fences a
    // number of cycles after the second access
    task automatic late_round(logic [63:0] va, zt_access_e first, zt_access_e late,
                              int unsigned delay, int unsigned fence_after, int unsigned fences,
                              output zt_late_round_t round);
      longint unsigned misses_before;
      longint unsigned walks_before;
      longint unsigned kills_before;
      longint unsigned atomics_before;
      flush(0);
      counter_read(0, CNT_L2_MISSES, misses_before);
      counter_read(0, CNT_DEMAND_WALKS, walks_before);
      counter_read(0, CNT_WALKS_KILLED, kills_before);
      atomics_before = atomics(0);
      fork
        access(0, port_of(first), va + 64'h8, first, PRIV_S, 1'b0, 1'b1, round.first);
        begin
          wait_cycles(delay);
          access(0, port_of(late), va + 64'h10, late, PRIV_S, 1'b0, 1'b1, round.late);
        end
        begin
          if (fences != 0) begin
            wait_cycles(delay + fence_after);
            for (int f = 0; f < fences; f++)
              fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, va, 1'b1, space.satp.asid));
          end
        end
      join
      wait_core_atomics(0);
      settle();
      counter_read(0, CNT_L2_MISSES, round.l2_misses);
      counter_read(0, CNT_DEMAND_WALKS, round.walks);
      counter_read(0, CNT_WALKS_KILLED, round.kills);
      round.l2_misses -= misses_before;
      round.walks -= walks_before;
      round.kills -= kills_before;
      round.atomics = atomics(0) - atomics_before;
    endtask

    function string late_text(zt_late_round_t round);
      return $sformatf("%0d L2 misses, %0d demand walks, %0d kills, %0d atomics, first %s, late %s",
                       round.l2_misses, round.walks, round.kills, round.atomics,
                       answer_text(round.first), answer_text(round.late));
    endfunction

    // Sweep the late access across the first one's walk and keep the delays that kept it
    task automatic sweep(zt_access_e first, zt_access_e late, logic [7:0] flags, string what);
      zt_late_round_t round;
      logic [63:0] va;
      bit first_faults;
      first_faults = (first == ACC_STORE && !flags[2]);
      kept.delete();
      for (int delay = int'(walk_cycles) - 40; delay <= int'(walk_cycles) + 4; delay += 2) begin
        va = fresh_page(index++, flags);
        late_round(va, first, late, delay, 0, 0, round);
        zt_info($sformatf("%s, %0d cycles apart: %s", what, delay, late_text(round)));
        require(translated(round.late), $sformatf("%s, delay %0d: %s", what, delay,
                                                  late_text(round)));
        if (first_faults)
          require(round.first.fault.exc == EXC_PAGE && round.first.fault.reason == RSN_PERMISSION,
                  $sformatf("%s, delay %0d: the store to a read-only page got %s", what, delay,
                            answer_text(round.first)));
        else require(translated(round.first), $sformatf("%s, delay %0d: %s", what, delay,
                                                        late_text(round)));
        if (round.l2_misses == 1 && round.walks == 2) kept.push_back(delay);
      end
      zt_info($sformatf("%s: %0d delays kept the late access", what, kept.size()));
      require(kept.size() != 0, $sformatf("%s: no delay made the L2 keep the late access", what));
    endtask

    virtual task run();
      zt_late_round_t round;
      zt_answer_t again;
      logic [63:0] va;
      int unsigned kept_d[$];
      int unsigned unfilled;

      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h00D5);
      use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      measure_walk();

      // a load kept for A, and a store kept for D
      sweep(ACC_STORE, ACC_LOAD, FLAGS_RO_CLEAR, "load after a refused store");
      sweep(ACC_LOAD, ACC_STORE, FLAGS_RW_DCLEAR, "store after a load");
      kept_d = kept;

      // fences while the store waits for its walk sent again, then a load of the page
      unfilled = 0;
      foreach (kept_d[i])
        for (int after = 4; after <= 28; after += 8) begin
          va = fresh_page(index++, FLAGS_RW_DCLEAR);
          late_round(va, ACC_LOAD, ACC_STORE, kept_d[i], walk_cycles - kept_d[i] + after, 2, round);
          access(0, 0, va + 64'h30, ACC_LOAD, PRIV_S, 1'b0, 1'b1, again);
          zt_info($sformatf("store %0d cycles after the load, fences %0d cycles after the load's answer: %s, next load %s",
                            kept_d[i], after, late_text(round), again.kind.name()));
          require(translated(round.first) && translated(round.late),
                  $sformatf("fences at %0d: %s", after, late_text(round)));
          require(again.kind == RSP_MISS,
                  $sformatf("fences at %0d: the next load of the page answered %s, expected a miss",
                            after, answer_text(again)));
          if (round.l2_misses == 1 && round.walks >= 2) unfilled++;
        end
      zt_info($sformatf("%0d rounds kept the store across the fences", unfilled));
      require(unfilled != 0, "no round kept the store across the fences");
    endtask
  endclass

endpackage
