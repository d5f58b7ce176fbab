// Directed hardware A/D update tests

package zt_dir_svadu;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_tb_pwr::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_svadu_base::*;

  localparam logic [63:0] PTE_RSW = 64'h100;
  localparam logic [63:0] GUEST_VA = 64'h10_0000_0000;
  localparam logic [63:0] GUEST_GPA = 64'h1_0000_0000;
  localparam logic [PPN_W-1:0] HOST_PPN = 44'h38_0000;

  // Counts of one late-merge round
  typedef struct {
    longint unsigned l2_misses;
    longint unsigned walks;
    longint unsigned kills;
    longint unsigned atomics;
    zt_answer_t load;
    zt_answer_t store;
  } zt_merge_round_t;

  // One page per access kind and privilege in every stage: single stage (V=0), the VS stage,
  // the G stage under a VS leaf and the G stage with vsatp Bare (+stage=v0, vs, g, gonly).
  // The first access of each page sets A, or A and D for a store, with one atomic, and a
  // load's page then takes a store that sets D with a second one.
  class zt_dir_svadu_touch extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_touch";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_touch test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      string stage;
      zt_space space;
      zt_guest guest;
      zt_access_e kinds[$];
      zt_priv_e privs[2] = '{PRIV_S, PRIV_U};
      zt_answer_t answer;
      logic virt;
      logic [63:0] va;
      logic [63:0] gpa;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      logic [7:0] user;
      longint unsigned atomics_before;
      int unsigned index;

      if (!$value$plusargs("stage=%s", stage)) stage = "v0";
      set_prefetch(1'b0);
      virt = (stage != "v0");
      kinds = '{ACC_LOAD, ACC_STORE, ACC_FETCH};
      if (virt) kinds.push_back(ACC_HLVX);
      if (stage == "v0") begin
        space = new_space(MODE_SV39, 16'h0031);
        use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      end else begin
        guest = (stage == "gonly") ? new_guest(MODE_BARE, MODE_SV39, 16'h0032, 14'h0032) :
            pooled_guest(MODE_SV39, MODE_SV39, 16'h0032, 14'h0032);
        if (stage == "gonly") gmap_pool_2m(guest);
        use_ctx(0, with_adue(guest_ctx(guest)));
      end
      zt_info($sformatf("first touch in stage %s", stage));

      index = 0;
      foreach (privs[p])
        foreach (kinds[k]) begin
          user = (privs[p] == PRIV_U) ? 8'h10 : 8'h00;
          va = GUEST_VA + 64'(index) * 64'h1000;
          gpa = GUEST_GPA + 64'(index) * 64'h1000;
          if (stage == "gonly") va = gpa;
          unique case (stage)
            "v0": begin
              void'(map_page(space, va, HOST_PPN + PPN_W'(index), SIZE_4K, FLAGS_RWX_CLEAR | user));
              pa = leaf_pa(space, va);
            end
            "vs": begin
              map_guest_page(guest, va, gpa, HOST_PPN + PPN_W'(index), FLAGS_RWX_CLEAR | user,
                             FLAGS_G_RWX);
              pa = vs_leaf_pa(guest, va);
            end
            default: begin
              map_guest_page(guest, va, gpa, HOST_PPN + PPN_W'(index), FLAGS_RWX | user,
                             FLAGS_G_RWX_CLEAR);
              pa = g_leaf_pa(guest, gpa);
            end
          endcase
          index++;
          old_pte = world.mem.read64(pa);
          atomics_before = atomics(0);

          // first touch
          access(0, port_of(kinds[k]), va + 64'h40, kinds[k], privs[p], virt, 1'b1, answer);
          zt_info($sformatf("%s %s first touch of %h: %s, %0d atomics", privs[p].name(),
                            kinds[k].name(), va, answer_text(answer), atomics(0) - atomics_before));
          require(translated(answer), $sformatf("%s %s first touch of %h did not translate",
                                                privs[p].name(), kinds[k].name(), va));
          expect_pte(pa, old_pte | bits_set(kinds[k], 1'b1),
                     $sformatf("%s %s first touch", privs[p].name(), kinds[k].name()));
          require(atomics(0) - atomics_before == 1,
                  $sformatf("%s %s first touch made %0d atomics, expected 1", privs[p].name(),
                            kinds[k].name(), atomics(0) - atomics_before));

          // the same access again needs no update
          access(0, port_of(kinds[k]), va + 64'h80, kinds[k], privs[p], virt, 1'b1, answer);
          require(translated(answer) && atomics(0) - atomics_before == 1,
                  $sformatf("%s %s second access of %h: %s, %0d atomics in all", privs[p].name(),
                            kinds[k].name(), va, answer_text(answer), atomics(0) - atomics_before));

          // a store after a load sets D
          if (kinds[k] == ACC_LOAD) begin
            access(0, 2, va + 64'h100, ACC_STORE, privs[p], virt, 1'b1, answer);
            require(translated(answer), $sformatf("store after a load of %h: %s", va,
                                                  answer_text(answer)));
            expect_pte(pa, old_pte | PTE_A | PTE_D, "store after a load");
            require(atomics(0) - atomics_before == 2,
                    $sformatf("load then store of %h made %0d atomics, expected 2", va,
                              atomics(0) - atomics_before));
          end
        end
      require(mismatches(0) == 0, $sformatf("%0d compare mismatches with no other writer",
                                            mismatches(0)));
    endtask
  endclass

  // Two cores update one PTE: core 0 loads and core 1 stores to a page with A and D clear,
  // 0 to 3 cycles apart, so both walks read the PTE before either atomic. The leaf ends with A
  // and D set, and every atomic that lost the compare is followed by a read of the PTE.
  class zt_dir_svadu_two_cores extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_two_cores";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_two_cores test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space space;
      zt_answer_t load;
      zt_answer_t store;
      logic [63:0] va;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      longint unsigned atomics_before;
      longint unsigned mismatches_before;
      longint unsigned done;
      longint unsigned lost;
      longint unsigned reads_before;

      if (cfg.cores < 2) $fatal(1, "%s needs two cores", name());
      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h0041);
      for (int c = 0; c < 2; c++) use_ctx(c, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      lost = 0;
      for (int round = 0; round < 12; round++) begin
        va = region_va(1) + 64'(round) * 64'h1000;
        void'(map_page(space, va, HOST_PPN + PPN_W'(round), SIZE_4K, FLAGS_RW_CLEAR));
        pa = leaf_pa(space, va);
        old_pte = world.mem.read64(pa);
        atomics_before = atomics(0) + atomics(1);
        mismatches_before = mismatches(0) + mismatches(1);
        reads_before = monitor.read_count(pa);
        fork
          access(0, 0, va + 64'h8, ACC_LOAD, PRIV_S, 1'b0, 1'b1, load);
          begin
            wait_cycles(round % 4);
            access(1, (round >= 8) ? 0 : 2, va + 64'h10, (round >= 8) ? ACC_LOAD : ACC_STORE,
                   PRIV_S, 1'b0, 1'b1, store);
          end
        join
        wait_core_atomics(0);
        wait_core_atomics(1);
        done = atomics(0) + atomics(1) - atomics_before;
        lost += mismatches(0) + mismatches(1) - mismatches_before;
        zt_info($sformatf("round %0d, core 1 %0d cycles later: %0d atomics, %0d mismatches, %0d reads of the leaf, PTE %h",
                          round, round % 4, done,
                          mismatches(0) + mismatches(1) - mismatches_before,
                          monitor.read_count(pa) - reads_before, world.mem.read64(pa)));
        require(translated(load) && translated(store),
                $sformatf("round %0d: core 0 %s, core 1 %s", round, answer_text(load),
                          answer_text(store)));
        expect_pte(pa, old_pte | PTE_A | ((round >= 8) ? 64'h0 : PTE_D),
                   $sformatf("round %0d", round));
        require(done - (mismatches(0) + mismatches(1) - mismatches_before) >= 1 &&
                done - (mismatches(0) + mismatches(1) - mismatches_before) <= 2,
                $sformatf("round %0d: %0d atomics succeeded, expected 1 or 2", round,
                          done - (mismatches(0) + mismatches(1) - mismatches_before)));
        require(monitor.read_count(pa) - reads_before >=
                2 + mismatches(0) + mismatches(1) - mismatches_before,
                $sformatf("round %0d: a lost compare was not followed by a read", round));
      end
      zt_info($sformatf("%0d compare mismatches in 12 rounds", lost));
      require(lost != 0, "no round made the two atomics race");
    endtask
  endclass

  // The testbench edits the PTE right after the memory returns its read, so the atomic's compare
  // value is stale. The walker must read the PTE again and decide again: a software bit added
  // keeps the update (two atomics), A and D set by software need no second atomic, and a cleared
  // V bit ends the walk with a page fault.
  class zt_dir_svadu_mismatch extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_mismatch";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_mismatch test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space space;
      zt_page page;
      zt_answer_t answer;
      zt_access_e kind;
      logic [63:0] va;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      logic [63:0] set;
      logic [63:0] clear;
      logic [63:0] expected;
      longint unsigned atomics_before;
      longint unsigned mismatches_before;
      longint unsigned reads_before;
      string what;

      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h0051);
      use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      for (int round = 0; round < 4; round++) begin
        va = region_va(2) + 64'(round) * 64'h1000;
        page = map_page(space, va, HOST_PPN + PPN_W'(round), SIZE_4K, FLAGS_RW_CLEAR);
        pa = leaf_pa(space, va);
        old_pte = world.mem.read64(pa);
        kind = (round == 3) ? ACC_LOAD : ACC_STORE;
        set = '0;
        clear = '0;
        unique case (round)
          0: begin
            what = "software bit added";
            set = PTE_RSW;
            expected = old_pte | PTE_RSW | PTE_A | PTE_D;
          end
          1: begin
            what = "A and D set by software";
            set = PTE_A | PTE_D;
            expected = old_pte | PTE_A | PTE_D;
          end
          2: begin
            what = "V cleared";
            clear = 64'h1;
            expected = old_pte & ~64'h1;
          end
          default: begin
            what = "software bit added under a load";
            set = PTE_RSW;
            expected = old_pte | PTE_RSW | PTE_A;
          end
        endcase

        // the edit is recorded, so the old translation stays acceptable until a fence
        env.sb.snapshot(space, page);
        edit_after_read(0, pa, set, clear);
        atomics_before = atomics(0);
        mismatches_before = mismatches(0);
        reads_before = monitor.read_count(pa);
        access(0, port_of(kind), va + 64'h18, kind, PRIV_S, 1'b0, 1'b1, answer);
        wait_core_atomics(0);
        zt_info($sformatf("%s: %s, %0d atomics, %0d mismatches, %0d reads of the leaf", what,
                          answer_text(answer), atomics(0) - atomics_before,
                          mismatches(0) - mismatches_before,
                          monitor.read_count(pa) - reads_before));
        require(env.axi[0].read_edits.size() == 0, $sformatf("%s: the leaf was never read", what));
        require(mismatches(0) - mismatches_before == 1,
                $sformatf("%s: %0d mismatches, expected 1", what,
                          mismatches(0) - mismatches_before));
        require(atomics(0) - atomics_before == ((round == 1 || round == 2) ? 1 : 2),
                $sformatf("%s: %0d atomics", what, atomics(0) - atomics_before));
        require(monitor.read_count(pa) - reads_before == 2,
                $sformatf("%s: the leaf was read %0d times, expected twice", what,
                          monitor.read_count(pa) - reads_before));
        if (round == 2)
          require(answer.fault.exc == EXC_PAGE && answer.fault.reason == RSN_INVALID,
                  $sformatf("%s: %s, expected an invalid-PTE page fault", what,
                            answer_text(answer)));
        else require(translated(answer), $sformatf("%s: %s", what, answer_text(answer)));
        expect_pte(pa, expected, what);
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, va, 1'b1, space.satp.asid));
      end
    endtask
  endclass

  // A denied write check, an error on R and an error on B of the atomic. A load of a page with
  // A clear and a store of a page with D clear each take an access fault of their own type, no
  // atomic is sent after a denial, and the PTE keeps its value after a denial.
  class zt_dir_svadu_bus extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_bus";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_bus test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      typedef enum int unsigned {DENY, R_SLVERR, R_DECERR, B_SLVERR, B_DECERR} zt_failure_e;
      zt_failure_e failures[5] = '{DENY, R_SLVERR, R_DECERR, B_SLVERR, B_DECERR};
      zt_space space;
      zt_answer_t answer;
      zt_access_e kind;
      logic [63:0] va;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      longint unsigned atomics_before;
      int unsigned index;

      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h0061);
      use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      index = 0;
      foreach (failures[f])
        for (int store = 0; store < 2; store++) begin
          kind = store ? ACC_STORE : ACC_LOAD;
          va = region_va(3) + 64'(index) * 64'h1000;
          void'(map_page(space, va, HOST_PPN + PPN_W'(index), SIZE_4K,
                         store ? FLAGS_RW_DCLEAR : FLAGS_RW_CLEAR));
          index++;
          pa = leaf_pa(space, va);
          unique case (failures[f])
            DENY: deny_write(pa);
            R_SLVERR: fail_atomic(pa, AXI_RESP_SLVERR, 1'b0);
            R_DECERR: fail_atomic(pa, AXI_RESP_DECERR, 1'b0);
            B_SLVERR: fail_atomic(pa, AXI_RESP_SLVERR, 1'b1);
            default: fail_atomic(pa, AXI_RESP_DECERR, 1'b1);
          endcase
          old_pte = world.mem.read64(pa);
          atomics_before = atomics(0);
          access(0, port_of(kind), va + 64'h20, kind, PRIV_S, 1'b0, 1'b1, answer);
          wait_core_atomics(0);
          zt_info($sformatf("%s with %s: %s, %0d atomics", kind.name(), failures[f].name(),
                            answer_text(answer), atomics(0) - atomics_before));
          require(answer.fault.exc == EXC_ACCESS &&
                  answer.fault.reason == ((failures[f] == DENY) ? RSN_PMP : RSN_BUS_ERROR),
                  $sformatf("%s with %s: %s, expected an access fault", kind.name(),
                            failures[f].name(), answer_text(answer)));
          require(atomics(0) - atomics_before == ((failures[f] == DENY) ? 0 : 1),
                  $sformatf("%s with %s: %0d atomics", kind.name(), failures[f].name(),
                            atomics(0) - atomics_before));
          if (failures[f] == DENY) expect_pte(pa, old_pte, "denied update");
        end
    endtask
  endclass

  // A fence to the walk's page at every cycle from 10 before to 10 after the cycle in which the
  // walk's atomic is sent. A walk killed with its atomic out restarts only after its R and B, and
  // reads the PTE again. Every round makes exactly one atomic and sets A once.
  class zt_dir_svadu_fence extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_fence";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_fence test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Cycles from queueing a cold load to its atomic's AW
    task automatic calibrate(zt_space space, logic [63:0] va, output longint unsigned cycles);
      zt_answer_t answer;
      longint unsigned start;
      int unsigned first;
      flush(0);
      first = monitor.log.size();
      start = zt_cycle;
      access(0, 0, va, ACC_LOAD, PRIV_S, 1'b0, 1'b1, answer);
      if (monitor.log.size() != first + 1)
        $fatal(1, "calibration load made %0d atomics, expected 1", monitor.log.size() - first);
      cycles = monitor.log[first].aw_cycle - start;
      zt_info($sformatf("a cold load sends its atomic %0d cycles after it is queued", cycles));
    endtask

    virtual task run();
      zt_space space;
      zt_answer_t answer;
      logic [63:0] va;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      longint unsigned to_atomic;
      longint unsigned atomics_before;
      longint unsigned kills_before;
      longint unsigned kills;
      longint unsigned reads_before;
      longint unsigned leaf_reads;
      int unsigned first;
      int unsigned reread;

      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h0071);
      use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      void'(map_page(space, region_va(4), HOST_PPN, SIZE_4K, FLAGS_RW_CLEAR));
      calibrate(space, region_va(4), to_atomic);
      reread = 0;
      for (int offset = -10; offset <= 10; offset++) begin
        va = region_va(4) + 64'(offset + 11) * 64'h1000;
        void'(map_page(space, va, HOST_PPN + PPN_W'(offset + 11), SIZE_4K, FLAGS_RW_CLEAR));
        pa = leaf_pa(space, va);
        old_pte = world.mem.read64(pa);
        flush(0);
        counter_read(0, CNT_WALKS_KILLED, kills_before);
        atomics_before = atomics(0);
        reads_before = monitor.read_count(pa);
        first = monitor.log.size();
        fork
          access(0, 0, va + 64'h28, ACC_LOAD, PRIV_S, 1'b0, 1'b1, answer);
          begin
            wait_cycles(int'(to_atomic) + offset);
            fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, va, 1'b1, space.satp.asid));
          end
        join
        settle();
        counter_read(0, CNT_WALKS_KILLED, kills);
        kills -= kills_before;
        leaf_reads = monitor.read_count(pa) - reads_before;
        zt_info($sformatf("fence %0d cycles from the atomic: %0d kills, %0d reads of the leaf, %0d atomics, %s",
                          offset, kills, leaf_reads, atomics(0) - atomics_before,
                          answer_text(answer)));
        require(translated(answer), $sformatf("offset %0d: %s", offset, answer_text(answer)));
        require(atomics(0) - atomics_before == 1,
                $sformatf("offset %0d: %0d atomics, expected exactly 1", offset,
                          atomics(0) - atomics_before));
        expect_pte(pa, old_pte | PTE_A, $sformatf("offset %0d", offset));

        // a walk killed with its atomic out reads the PTE again only after both responses
        if (kills != 0 && leaf_reads == 2 && monitor.log.size() == first + 1)
          if (monitor.last_read[pa[PA_W-1:3]] > monitor.log[first].aw_cycle) begin
            reread++;
            require(monitor.last_read[pa[PA_W-1:3]] > monitor.log[first].r_cycle &&
                    monitor.last_read[pa[PA_W-1:3]] > monitor.log[first].b_cycle,
                    $sformatf("offset %0d: the PTE was read again before the atomic's R and B",
                              offset));
          end
      end
      zt_info($sformatf("%0d rounds killed the walk with its atomic out or done", reread));
      require(reread != 0, "no fence killed a walk after its atomic was sent");
      require(mismatches(0) == 0, "a compare mismatched with no other writer");
    endtask
  endclass

  // A RET sleep request and a slice reset, each from 4 cycles before to 8 cycles after a walk's
  // atomic is sent. The sleep is accepted only once the atomic's R and B are in, and the atomic
  // of a reset slice still completes on the bus. Either way the PTE ends with A set by exactly
  // one atomic.
  class zt_dir_svadu_sleep extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_sleep";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_sleep test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space space;
      zt_answer_t answer;
      logic [63:0] va;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      longint unsigned to_atomic;
      longint unsigned start;
      longint unsigned atomics_before;
      longint unsigned count;
      longint unsigned accepted_at;
      int unsigned first;
      int unsigned index;

      // counts of a reset slice are not kept, see compare_counters
      compare_counters = 1'b0;
      ctl(0).auto_wake = 1'b0;
      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h0081);
      use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      void'(map_page(space, region_va(5), HOST_PPN, SIZE_4K, FLAGS_RW_CLEAR));
      flush(0);
      first = monitor.log.size();
      start = zt_cycle;
      access(0, 0, region_va(5), ACC_LOAD, PRIV_S, 1'b0, 1'b1, answer);
      if (monitor.log.size() != first + 1)
        $fatal(1, "calibration load made %0d atomics, expected 1", monitor.log.size() - first);
      to_atomic = monitor.log[first].aw_cycle - start;
      zt_info($sformatf("a cold load sends its atomic %0d cycles after it is queued", to_atomic));

      index = 1;
      for (int reset = 0; reset < 2; reset++)
        for (int offset = -4; offset <= 8; offset++) begin
          va = region_va(5) + 64'(index) * 64'h1000;
          void'(map_page(space, va, HOST_PPN + PPN_W'(index), SIZE_4K, FLAGS_RW_CLEAR));
          index++;
          pa = leaf_pa(space, va);
          old_pte = world.mem.read64(pa);
          flush(0);
          atomics_before = atomics(0);
          first = monitor.log.size();
          lookup(0, 0, va + 64'h30, ACC_LOAD, PRIV_S, 1'b0, 1'b1);
          wait_cycles(int'(to_atomic) + offset);
          if (reset) begin
            reset_core(0, 6, 1'b0);
            wait_ready();
            wait_core_atomics(0);
          end else begin
            count = ctl(0).answers;
            ctl(0).sleep(PWR_RET, -1);
            while (ctl(0).answers == count || ctl(0).phase != 0) wait_cycles(1);
            accepted_at = zt_cycle;
            if (ctl(0).last_accept) begin
              require(monitor.log.size() == first + 1 && monitor.log[first].r_done &&
                      monitor.log[first].b_done && monitor.log[first].b_cycle < accepted_at &&
                      monitor.log[first].r_cycle < accepted_at,
                      $sformatf("offset %0d: sleep accepted at %0d before the atomic's R and B",
                                offset, accepted_at));
              wake_wait(0);
            end
          end
          settle();

          // the page translates with A set, whatever the cut left
          access(0, 0, va + 64'h38, ACC_LOAD, PRIV_S, 1'b0, 1'b1, answer);
          wait_core_atomics(0);
          zt_info($sformatf("%s %0d cycles from the atomic: %0d atomics, then %s",
                            reset ? "slice reset" : "RET request", offset,
                            atomics(0) - atomics_before, answer_text(answer)));
          require(translated(answer), $sformatf("offset %0d: %s", offset, answer_text(answer)));
          require(atomics(0) - atomics_before == 1,
                  $sformatf("%s at offset %0d: %0d atomics, expected exactly 1",
                            reset ? "reset" : "sleep", offset, atomics(0) - atomics_before));
          expect_pte(pa, old_pte | PTE_A, $sformatf("offset %0d", offset));
        end
    endtask
  endclass

  // ADUE changed while misses are in flight: each miss is decided by the context it was looked
  // up with. A load on each load port, a store and a fetch are taken in one cycle, and ADUE is
  // flipped in the next. Accesses sent with ADUE set translate and set A (and D for the store)
  // after the bit is cleared, and those sent with it clear take the A-clear fault after it is set.
  class zt_dir_svadu_adue extends zt_svadu_test;
    zt_access_e kinds[4] = '{ACC_LOAD, ACC_LOAD, ACC_STORE, ACC_FETCH};

    virtual function string name();
      return "dir_svadu_adue";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_adue test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function logic [63:0] page_va(int unsigned index);
      return region_va(6) + 64'(index) * 64'h1000;
    endfunction

    task automatic burst(zt_space space, int unsigned first_page, bit adue,
                         output zt_answer_t answers[4]);
      use_ctx(0, with_adue(plain_ctx(space), adue, 1'b0), space);
      fork
        access(0, 0, page_va(first_page), kinds[0], PRIV_S, 1'b0, 1'b1, answers[0]);
        access(0, 1, page_va(first_page + 1), kinds[1], PRIV_S, 1'b0, 1'b1, answers[1]);
        access(0, 2, page_va(first_page + 2), kinds[2], PRIV_S, 1'b0, 1'b1, answers[2]);
        access(0, ITLB_PORT, page_va(first_page + 3), kinds[3], PRIV_S, 1'b0, 1'b1, answers[3]);
        begin
          // flip the bit in the cycle after the lookups are taken
          wait_cycles(1);
          while (env.lsu[0].directed[0].size() != 0) wait_cycles(1);
          wait_cycles(1);
          env.ctx[0] = with_adue(plain_ctx(space), !adue, 1'b0);
        end
      join
      wait_core_atomics(0);
    endtask

    virtual task run();
      zt_space space;
      zt_answer_t answers[4];
      logic [PA_W-1:0] pa[8];
      logic [63:0] old_pte[8];
      longint unsigned atomics_before;

      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h0091);
      for (int i = 0; i < 8; i++) begin
        void'(map_page(space, page_va(i), HOST_PPN + PPN_W'(i), SIZE_4K, FLAGS_RWX_CLEAR));
        pa[i] = leaf_pa(space, page_va(i));
        old_pte[i] = world.mem.read64(pa[i]);
      end

      // sent with ADUE set, then cleared
      atomics_before = atomics(0);
      burst(space, 0, 1'b1, answers);
      for (int i = 0; i < 4; i++) begin
        zt_info($sformatf("%s of page %0d sent with ADUE set: %s", kinds[i].name(), i,
                          answer_text(answers[i])));
        require(translated(answers[i]), $sformatf("page %0d sent with ADUE set: %s", i,
                                                  answer_text(answers[i])));
        expect_pte(pa[i], old_pte[i] | bits_set(kinds[i], 1'b1),
                   $sformatf("page %0d sent with ADUE set", i));
      end
      require(atomics(0) - atomics_before == 4,
              $sformatf("%0d atomics for four accesses sent with ADUE set",
                        atomics(0) - atomics_before));

      // sent with ADUE clear, then set
      atomics_before = atomics(0);
      burst(space, 4, 1'b0, answers);
      for (int i = 0; i < 4; i++) begin
        zt_info($sformatf("%s of page %0d sent with ADUE clear: %s", kinds[i].name(), i + 4,
                          answer_text(answers[i])));
        require(answers[i].fault.exc == EXC_PAGE && answers[i].fault.reason == RSN_A_CLEAR,
                $sformatf("page %0d sent with ADUE clear: %s", i + 4, answer_text(answers[i])));
        expect_pte(pa[i + 4], old_pte[i + 4], $sformatf("page %0d sent with ADUE clear", i + 4));
      end
      require(atomics(0) == atomics_before,
              $sformatf("%0d atomics for accesses sent with ADUE clear",
                        atomics(0) - atomics_before));

      // the same pages now translate with ADUE set
      use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      for (int i = 4; i < 8; i++) begin
        access(0, port_of(kinds[i - 4]), page_va(i), kinds[i - 4], PRIV_S, 1'b0, 1'b1,
               answers[0]);
        require(translated(answers[0]), $sformatf("page %0d with ADUE set: %s", i,
                                                  answer_text(answers[0])));
        expect_pte(pa[i], old_pte[i] | bits_set(kinds[i - 4], 1'b1),
                   $sformatf("page %0d with ADUE set", i));
      end
      require(atomics(0) - atomics_before == 4,
              $sformatf("%0d atomics for four accesses with ADUE set",
                        atomics(0) - atomics_before));
    endtask
  endclass

  // The worst nested walk, Sv48 over Sv48x4 with A and D clear in every leaf, for a
  // non-speculative store, three times (see worst_walk)
  class zt_dir_svadu_worst extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_worst";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_worst test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_hgatp_t hgatp;
      set_prefetch(1'b0);
      hgatp = world.mem.new_groot(MODE_SV48, 14'h0048);
      for (int k = 0; k < 3; k++) worst_walk(k, hgatp);
      require(mismatches(0) == 0, "a compare mismatched with no other writer");
    endtask
  endclass

  // Late merges: a load walks a page, and a store to the page follows it after a delay. The
  // counter bank tells the cases apart: one L2 miss means the store merged into the load's
  // MSHR, and two demand walks with one L2 miss mean the store was kept and walked again.
  virtual class zt_merge_test extends zt_svadu_test;
    zt_space space;

    // Cycles from queueing a cold load to its miss response
    longint unsigned walk_cycles;

    task automatic merge_round(logic [63:0] va, int unsigned delay, logic nonspec,
                               int unsigned fence_after, int unsigned fences,
                               output zt_merge_round_t round);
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
        access(0, 0, va + 64'h8, ACC_LOAD, PRIV_S, 1'b0, 1'b1, round.load);
        begin
          wait_cycles(delay);
          access(0, 2, va + 64'h10, ACC_STORE, PRIV_S, 1'b0, nonspec, round.store);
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

    function string round_text(zt_merge_round_t round);
      return $sformatf("%0d L2 misses, %0d demand walks, %0d kills, %0d atomics, load %s, store %s",
                       round.l2_misses, round.walks, round.kills, round.atomics,
                       answer_text(round.load), answer_text(round.store));
    endfunction

    // A new page of the test's space with the given flags
    function logic [63:0] fresh_page(int unsigned index, logic [7:0] flags);
      logic [63:0] va;
      va = region_va(8) + 64'(index) * 64'h1000;
      void'(map_page(space, va, HOST_PPN + PPN_W'(index), SIZE_4K, flags));
      return va;
    endfunction

    task automatic measure_walk();
      zt_answer_t answer;
      logic [63:0] va;
      va = fresh_page(0, FLAGS_RW);
      flush(0);
      access(0, 0, va, ACC_LOAD, PRIV_S, 1'b0, 1'b1, answer);
      walk_cycles = answer.done - answer.taken;
      zt_info($sformatf("a cold load is answered %0d cycles after it is queued", walk_cycles));
    endtask
  endclass

  // DR-30: a load and a non-speculative store share the walk of a leaf with A set and D clear,
  // and the D update fails: denied by PMP, failed on B, or refused by the G stage because the G
  // leaf of the VS leaf's table lacks W. The load must translate and the store must fault.
  class zt_dir_svadu_dr30 extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_dr30";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_dr30 test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Load on port 0 and store on port 2 in one cycle
    task automatic shared_walk(logic [63:0] va, logic virt, output zt_answer_t load,
                               output zt_answer_t store);
      fork
        access(0, 0, va + 64'h8, ACC_LOAD, PRIV_S, virt, 1'b1, load);
        access(0, 2, va + 64'h10, ACC_STORE, PRIV_S, virt, 1'b1, store);
      join
      wait_core_atomics(0);
    endtask

    virtual task run();
      zt_space space;
      zt_guest guest;
      zt_answer_t load;
      zt_answer_t store;
      zt_answer_t again;
      zt_fault_t expected;
      logic [63:0] va;
      logic [63:0] gpa;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      logic [PPN_W-1:0] table_host;
      longint unsigned atomics_before;
      longint unsigned walks_before;
      longint unsigned walks;
      string what;

      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h00A1);
      for (int round = 0; round < 3; round++) begin
        expected = '0;
        expected.exc = EXC_ACCESS;
        if (round < 2) begin
          what = (round == 0) ? "PMP denial" : "error on B";
          use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
          va = region_va(9) + 64'(round) * 64'h1000;
          void'(map_page(space, va, HOST_PPN + PPN_W'(round), SIZE_4K, FLAGS_RW_DCLEAR));
          pa = leaf_pa(space, va);
          if (round == 0) deny_write(pa);
          else fail_atomic(pa, AXI_RESP_SLVERR, 1'b1);
          expected.reason = (round == 0) ? RSN_PMP : RSN_BUS_ERROR;
        end else begin
          // the VS leaf's table page is mapped read-only in the G stage
          what = "G stage refusal";
          guest = new_guest(MODE_SV39, MODE_SV39, 16'h00A2, 14'h00A2);
          va = GUEST_VA;
          gpa = GUEST_GPA;
          world.mem.map(guest.vsatp.ppn, MODE_SV39, va, PPN_W'(gpa >> 12), SIZE_4K,
                        FLAGS_RW_DCLEAR, 2'd0);
          world.mem.gmap(guest.hgatp.ppn, MODE_SV39, gpa, HOST_PPN + 2, SIZE_4K, FLAGS_G_RWX,
                         2'd0);
          pa = vs_leaf_pa(guest, va);
          table_host = pa[PA_W-1:12];
          world.mem.gmap_pool(guest.hgatp.ppn, MODE_SV39);
          world.mem.gmap(guest.hgatp.ppn, MODE_SV39, {8'd0, table_host, 12'd0}, table_host,
                         SIZE_4K, FLAGS_G_RO, 2'd0);
          use_ctx(0, with_adue(guest_ctx(guest)));
          expected.exc = EXC_GUEST_PAGE;
          expected.reason = RSN_PERMISSION;
          expected.gpa = GPA_W'(pa);
          expected.implicit = 1'b1;
        end
        wait_cycles(2);
        old_pte = world.mem.read64(pa);
        atomics_before = atomics(0);
        counter_read(0, CNT_DEMAND_WALKS, walks_before);
        shared_walk(va, round == 2, load, store);
        settle();
        counter_read(0, CNT_DEMAND_WALKS, walks);
        walks -= walks_before;
        zt_info($sformatf("%s: load %s, store %s, %0d atomics, %0d demand walks", what,
                          answer_text(load), answer_text(store), atomics(0) - atomics_before,
                          walks));
        require(translated(load), $sformatf("%s: the load did not translate: %s", what,
                                            answer_text(load)));
        require(same_fault(store.fault, expected),
                $sformatf("%s: the store got %s, expected %s", what, answer_text(store),
                          fault_text(expected)));
        require(walks == 1, $sformatf("%s: %0d demand walks, expected one shared walk", what,
                                      walks));
        require(atomics(0) - atomics_before == ((round == 1) ? 1 : 0),
                $sformatf("%s: %0d atomics", what, atomics(0) - atomics_before));
        if (round != 1) expect_pte(pa, old_pte, what);

        // the load's page now hits
        access(0, 0, va + 64'h18, ACC_LOAD, PRIV_S, round == 2, 1'b1, again);
        require(again.kind == RSP_HIT, $sformatf("%s: the load's page answered %s, expected a hit",
                                                 what, answer_text(again)));
      end
    endtask
  endclass

  // DR-31: a speculative store is the first access of a page with A clear. With D set it sets A
  // and translates. With D clear it sets A and is answered retry once non-speculative, and the
  // LSU driver's non-speculative retry sets D. The same in the G stage with vsatp Bare.
  class zt_dir_svadu_dr31 extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_dr31";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_dr31 test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space space;
      zt_guest guest;
      zt_answer_t answer;
      logic [63:0] va;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      logic virt;
      bit dirty;
      longint unsigned atomics_before;
      int unsigned first;
      string what;

      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h00B1);
      guest = new_guest(MODE_BARE, MODE_SV39, 16'h00B2, 14'h00B2);
      gmap_pool_2m(guest);
      for (int round = 0; round < 4; round++) begin
        virt = (round >= 2);
        dirty = (round % 2 == 0);
        what = $sformatf("%s, D %s", virt ? "G stage" : "single stage", dirty ? "set" : "clear");
        if (virt) begin
          va = GUEST_GPA + 64'(round) * 64'h1000;
          world.mem.gmap(guest.hgatp.ppn, MODE_SV39, va, HOST_PPN + PPN_W'(round), SIZE_4K,
                         dirty ? 8'h9F : FLAGS_G_RWX_CLEAR, 2'd0);
          pa = g_leaf_pa(guest, va);
          use_ctx(0, with_adue(guest_ctx(guest)));
        end else begin
          va = region_va(10) + 64'(round) * 64'h1000;
          void'(map_page(space, va, HOST_PPN + PPN_W'(round), SIZE_4K,
                         dirty ? FLAGS_RW_ACLEAR : FLAGS_RW_CLEAR));
          pa = leaf_pa(space, va);
          use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
        end
        wait_cycles(2);
        old_pte = world.mem.read64(pa);
        atomics_before = atomics(0);

        // the speculative store, and its non-speculative retry when D is clear
        first = monitor.log.size();
        access(0, 2, va + 64'h20, ACC_STORE, PRIV_S, virt, 1'b0, answer);
        wait_core_atomics(0);
        zt_info($sformatf("%s: speculative store %s, %0d atomics", what, answer_text(answer),
                          atomics(0) - atomics_before));
        require(translated(answer), $sformatf("%s: %s", what, answer_text(answer)));
        require(answer.nonspec_seen == !dirty,
                $sformatf("%s: %s, retry once non-speculative %s", what, answer_text(answer),
                          dirty ? "not expected" : "expected"));
        expect_pte(pa, old_pte | PTE_A | PTE_D, what);
        require(atomics(0) - atomics_before == (dirty ? 1 : 2),
                $sformatf("%s: %0d atomics, expected %0d", what, atomics(0) - atomics_before,
                          dirty ? 1 : 2));

        // A first, by the speculative store, then D by its retry
        if (monitor.log.size() == first + (dirty ? 1 : 2)) begin
          require(monitor.log[first].addr == pa &&
                  (monitor.log[first].swap & ~monitor.log[first].compare) == PTE_A,
                  $sformatf("%s: the first atomic is not A alone: %s", what,
                            monitor.log[first].text()));
          if (!dirty)
            require((monitor.log[first + 1].swap & ~monitor.log[first + 1].compare) == PTE_D,
                    $sformatf("%s: the retry's atomic is not D alone: %s", what,
                              monitor.log[first + 1].text()));
        end
      end
    endtask
  endclass

  // DR-32: an access takes part in a stage's update only after passing every check before it.
  // A guest store to a copy-on-write VS page (W clear) over a G leaf with D clear faults in the
  // VS stage and leaves the G leaf's D clear. A misaligned superpage with A clear, in the VS
  // stage and in the G stage, faults without an atomic.
  class zt_dir_svadu_dr32 extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_dr32";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_dr32 test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_guest guest;
      zt_answer_t answer;
      zt_access_e kind;
      logic [63:0] va;
      logic [63:0] gpa;
      logic [PA_W-1:0] vs_pa;
      logic [PA_W-1:0] g_pa;
      logic [63:0] vs_before;
      logic [63:0] g_before;
      zt_exc_e exc;
      zt_reason_e reason;
      longint unsigned atomics_before;
      string what;

      set_prefetch(1'b0);
      guest = pooled_guest(MODE_SV39, MODE_SV39, 16'h00C1, 14'h00C1);
      use_ctx(0, with_adue(guest_ctx(guest)));
      for (int round = 0; round < 4; round++) begin
        va = GUEST_VA + 64'(round) * 64'h4000_0000;
        gpa = GUEST_GPA + 64'(round) * 64'h4000_0000;
        kind = ACC_STORE;
        unique case (round)
          0: begin
            what = "copy-on-write VS page over a G leaf with D clear";
            map_guest_page(guest, va, gpa, HOST_PPN, FLAGS_RO_ASET, FLAGS_G_RWX_DCLEAR);
            exc = EXC_PAGE;
            reason = RSN_PERMISSION;
          end
          1: begin
            what = "copy-on-write VS page with A clear over a G leaf with A and D clear";
            map_guest_page(guest, va, gpa, HOST_PPN + 1, FLAGS_RO_CLEAR, FLAGS_G_RWX_CLEAR);
            exc = EXC_PAGE;
            reason = RSN_PERMISSION;
          end
          2: begin
            what = "misaligned 2 MiB VS leaf with A clear";
            kind = ACC_LOAD;
            world.mem.set_pte(guest.vsatp.ppn, MODE_SV39, va, 1,
                              leaf_pte(PPN_W'(gpa >> 12) | 44'h3, FLAGS_RW_CLEAR));
            world.mem.gmap(guest.hgatp.ppn, MODE_SV39, gpa, HOST_PPN + 2, SIZE_4K,
                           FLAGS_G_RWX_CLEAR, 2'd0);
            exc = EXC_PAGE;
            reason = RSN_MISALIGNED;
          end
          default: begin
            what = "misaligned 2 MiB G leaf with A clear";
            kind = ACC_LOAD;
            world.mem.map(guest.vsatp.ppn, MODE_SV39, va, PPN_W'(gpa >> 12), SIZE_4K, FLAGS_RW,
                          2'd0);
            world.mem.set_pte(guest.hgatp.ppn, MODE_SV39, gpa, 1,
                              leaf_pte(HOST_PPN + 44'h203, FLAGS_G_RWX_CLEAR));
            exc = EXC_GUEST_PAGE;
            reason = RSN_MISALIGNED;
          end
        endcase
        vs_pa = vs_leaf_pa(guest, va, (round == 2) ? 1 : 0);
        g_pa = g_leaf_pa(guest, gpa, (round == 3) ? 1 : 0);
        vs_before = world.mem.read64(vs_pa);
        g_before = world.mem.read64(g_pa);
        atomics_before = atomics(0);
        access(0, port_of(kind), va + 64'h8, kind, PRIV_S, 1'b1, 1'b1, answer);
        wait_core_atomics(0);
        zt_info($sformatf("%s: %s, %0d atomics", what, answer_text(answer),
                          atomics(0) - atomics_before));
        require(answer.fault.exc == exc && answer.fault.reason == reason,
                $sformatf("%s: %s, expected %s %s", what, answer_text(answer), exc.name(),
                          reason.name()));
        require(atomics(0) == atomics_before, $sformatf("%s: %0d atomics, expected none", what,
                                                        atomics(0) - atomics_before));
        expect_pte(vs_pa, vs_before, {what, ", VS leaf"});
        expect_pte(g_pa, g_before, {what, ", G leaf"});
      end
    endtask
  endclass

  // DR-33: a store merged late into a finished walk is kept and walked again, and that walk
  // starts with one kill counted. Two covering fences after the store then kill it at most once,
  // and the store is answered within three walks and the fences. DR-1 with the walk sent again:
  // after a switch to a new root with the same ASID and a fence, the kept walk fills nothing and
  // a lookup walks the new root. Last, the worst nested walk with every bit clear.
  class zt_dir_svadu_dr33 extends zt_merge_test;
    virtual function string name();
      return "dir_svadu_dr33";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_dr33 test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_merge_round_t round;
      zt_space new_space_;
      zt_answer_t answer;
      logic [63:0] va;
      int unsigned resent_delays[$];
      int unsigned index;
      int unsigned killed_once;
      longint unsigned one_walk;
      longint unsigned misses_before;
      longint unsigned walks_before;

      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h0005);
      use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      measure_walk();

      // find the delays at which the store is kept and walked again
      index = 1;
      for (int delay = int'(walk_cycles) - 40; delay <= int'(walk_cycles) + 4; delay += 2) begin
        va = fresh_page(index++, FLAGS_RW_DCLEAR);
        merge_round(va, delay, 1'b1, 0, 0, round);
        zt_info($sformatf("store %0d cycles after the load: %s", delay, round_text(round)));
        require(translated(round.load) && translated(round.store),
                $sformatf("delay %0d: %s", delay, round_text(round)));
        if (round.l2_misses == 1 && round.walks == 2) resent_delays.push_back(delay);
      end
      zt_info($sformatf("%0d delays made a walk sent again", resent_delays.size()));
      require(resent_delays.size() != 0, "no delay made the L2 keep the store and walk again");

      // two covering fences after the store, with every miss bounded at three walks
      // three reads and one atomic of a cold Sv39 walk
      one_walk = 4 * (cfg.mem_latency + cfg.mem_jitter + cfg.atomic_jitter + WALKER_READ_CYCLES) +
          MISS_PATH_CYCLES;
      env.sb.bound_base = 3 * one_walk;
      env.sb.bound_per_fence = FENCE_OWN_CYCLES;
      env.sb.bound_max_fences = FENCES_BETWEEN_WALKS;
      killed_once = 0;
      foreach (resent_delays[i])
        for (int after = 4; after <= 44; after += 8) begin
          va = fresh_page(index++, FLAGS_RW_DCLEAR);
          merge_round(va, resent_delays[i], 1'b1, walk_cycles - resent_delays[i] + after, 2,
                      round);
          zt_info($sformatf("store %0d cycles after the load, fences %0d cycles after the load's answer: %s",
                            resent_delays[i], after, round_text(round)));
          require(translated(round.load) && translated(round.store),
                  $sformatf("fences at %0d: %s", after, round_text(round)));
          require(round.kills <= 1, $sformatf("fences at %0d killed %0d times a walk sent again",
                                              after, round.kills));
          if (round.kills == 1) killed_once++;
        end
      report_wait("svadu_dr33_resent");
      require(killed_once != 0, "no fence killed a walk sent again");
      env.sb.bound_base = 0;

      // DR-1 with the walk sent again
      new_space_ = new_space(MODE_SV39, 16'h0005);
      map_reuse_pages(space, new_space_, 1, PPN_W'(32'h36_0000), PPN_W'(32'h37_0000));
      va = region_va(0);
      begin
        logic [PA_W-1:0] pa;
        pa = leaf_pa(space, va);
        world.mem.write64(pa, world.mem.read64(pa) & ~PTE_D);
      end
      flush(0);
      counter_read(0, CNT_L2_MISSES, misses_before);
      counter_read(0, CNT_DEMAND_WALKS, walks_before);
      fork
        access(0, 0, va + 64'h8, ACC_LOAD, PRIV_S, 1'b0, 1'b1, round.load);
        begin
          wait_cycles(resent_delays[0]);
          access(0, 2, va + 64'h10, ACC_STORE, PRIV_S, 1'b0, 1'b1, round.store);
        end
        begin
          // switch root once the load is answered and the store has been kept
          wait_cycles(walk_cycles + 2);
          use_ctx(0, with_adue(plain_ctx(new_space_), 1'b1, 1'b0), new_space_);
          fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b0, 0, 1'b1, 16'h0005));
        end
      join
      settle();
      counter_read(0, CNT_L2_MISSES, round.l2_misses);
      counter_read(0, CNT_DEMAND_WALKS, round.walks);
      round.l2_misses -= misses_before;
      round.walks -= walks_before;
      zt_info($sformatf("ASID reuse with the store kept: %s", round_text(round)));
      require(translated(round.load) && translated(round.store),
              $sformatf("ASID reuse: load %s, store %s", answer_text(round.load),
                        answer_text(round.store)));
      require(round.l2_misses == 1 && round.walks >= 2,
              "ASID reuse: the store was not kept and walked again");
      lookup_reuse_pages(0, va);
      access(0, 2, va + 64'h20, ACC_STORE, PRIV_S, 1'b0, 1'b1, answer);
      require(answer.ppn == PPN_W'(32'h37_0000),
              $sformatf("after the switch a store to %h answered %s, expected the new root's frame",
                        va, answer_text(answer)));

      // the worst nested walk with every bit clear
      worst_walk(0, world.mem.new_groot(MODE_SV48, 14'h0033));
    endtask
  endclass

  // DR-34: under Svade a store merged late into a walk takes the D-clear fault with no second
  // walk. With update on, a speculative store, which cannot set D, is answered retry once
  // non-speculative without a walk sent again, so only its non-speculative retry walks. A demand
  // load that merges into a prefetch walk before its leaf is decoded has A set by that walk.
  class zt_dir_svadu_dr34 extends zt_merge_test;
    virtual function string name();
      return "dir_svadu_dr34";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_dr34 test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Train a page stream of stride 1 on three pages of a fresh context, then load the page
    // that the prefetcher walks next. The leaf of that page has A clear.
    task automatic promotion(int unsigned round, int unsigned delay, output bit same_walk);
      zt_space stream;
      zt_answer_t answer;
      zt_answer_t third;
      logic [63:0] base;
      logic [PA_W-1:0] pa;
      logic [63:0] old_pte;
      longint unsigned misses_before;
      longint unsigned misses;
      longint unsigned walks_before;
      longint unsigned walks;
      longint unsigned pref_before;
      longint unsigned pref;
      longint unsigned atomics_before;
      stream = new_space(MODE_SV39, 16'h0100 + 16'(round));
      base = region_va(12);
      for (int i = 0; i < 4; i++)
        void'(map_page(stream, base + 64'(i) * 64'h1000, HOST_PPN + PPN_W'(i), SIZE_4K,
                       (i == 3) ? FLAGS_RW_CLEAR : FLAGS_RW));
      pa = leaf_pa(stream, base + 64'h3000);
      old_pte = world.mem.read64(pa);
      use_ctx(0, with_adue(plain_ctx(stream), 1'b1, 1'b0), stream);
      wait_cycles(2);
      for (int i = 0; i < 2; i++)
        access(0, 0, base + 64'(i) * 64'h1000, ACC_LOAD, PRIV_S, 1'b0, 1'b1, answer);
      counter_read(0, CNT_L2_MISSES, misses_before);
      counter_read(0, CNT_DEMAND_WALKS, walks_before);
      counter_read(0, CNT_PREFETCH_WALKS, pref_before);
      atomics_before = atomics(0);
      fork
        access(0, 0, base + 64'h2000, ACC_LOAD, PRIV_S, 1'b0, 1'b1, third);
        begin
          wait_cycles(delay);
          access(0, 1, base + 64'h3008, ACC_LOAD, PRIV_S, 1'b0, 1'b1, answer);
        end
      join
      wait_core_atomics(0);
      settle();
      counter_read(0, CNT_L2_MISSES, misses);
      counter_read(0, CNT_DEMAND_WALKS, walks);
      counter_read(0, CNT_PREFETCH_WALKS, pref);
      misses -= misses_before;
      walks -= walks_before;
      pref -= pref_before;
      zt_info($sformatf("load %0d cycles after the third miss: %s, %0d L2 misses, %0d demand walks, %0d prefetch walks, %0d atomics",
                        delay, answer_text(answer), misses, walks, pref,
                        atomics(0) - atomics_before));
      require(translated(third) && translated(answer),
              $sformatf("promotion at %0d: third load %s, load %s", delay, answer_text(third),
                        answer_text(answer)));
      expect_pte(pa, old_pte | PTE_A, $sformatf("promotion at %0d", delay));
      require(atomics(0) - atomics_before == 1,
              $sformatf("promotion at %0d: %0d atomics", delay, atomics(0) - atomics_before));

      // the third load's miss and walk, and the prefetch walks, one of which the load joined;
      // the throttle may be at a level that prefetches more pages than the next
      same_walk = (misses == 1 && walks == 1 && pref >= 1);
    endtask

    virtual task run();
      zt_merge_round_t round;
      logic [63:0] va;
      int unsigned index;
      int unsigned merged;
      int unsigned promoted;
      bit same_walk;

      space = new_space(MODE_SV39, 16'h00E1);
      use_ctx(0, plain_ctx(space), space);
      set_prefetch(1'b0);
      measure_walk();

      // Svade, then update on with a speculative store
      index = 1;
      for (int adue = 0; adue < 2; adue++) begin
        use_ctx(0, with_adue(plain_ctx(space), adue, 1'b0), space);
        merged = 0;
        for (int delay = int'(walk_cycles) - 40; delay <= int'(walk_cycles) + 4; delay += 4) begin
          va = fresh_page(index++, FLAGS_RW_DCLEAR);
          merge_round(va, delay, adue ? 1'b0 : 1'b1, 0, 0, round);
          zt_info($sformatf("%s store %0d cycles after the load: %s",
                            adue ? "speculative" : "Svade", delay, round_text(round)));
          require(translated(round.load), $sformatf("delay %0d: %s", delay, round_text(round)));
          if (adue) begin
            // the retry walks again and sets D, and the merged store was not walked again
            require(translated(round.store) && round.store.nonspec_seen,
                    $sformatf("delay %0d: speculative store %s", delay, answer_text(round.store)));
            require(round.atomics == 1 && round.walks == 2,
                    $sformatf("delay %0d: %0d atomics and %0d demand walks, expected 1 and 2",
                              delay, round.atomics, round.walks));
            if (round.store.nonspec_by_miss) merged++;
          end else begin
            require(round.store.fault.exc == EXC_PAGE && round.store.fault.reason == RSN_D_CLEAR,
                    $sformatf("delay %0d: Svade store %s", delay, answer_text(round.store)));
            require(round.atomics == 0, $sformatf("delay %0d: %0d atomics", delay, round.atomics));
            if (round.l2_misses == 1) begin
              merged++;
              require(round.walks == 1, $sformatf("delay %0d: a merged store was walked again",
                                                  delay));
            end
          end
        end
        require(merged != 0, $sformatf("no %s store merged into the load's walk",
                                       adue ? "speculative" : "Svade"));
      end

      // promotion of a prefetch walk, once the throttle has risen from level 0 over two quiet
      // intervals
      set_prefetch(1'b1);
      wait_cycles(2 * 1024 + 100);
      promoted = 0;
      for (int delay = 2; delay <= 40; delay += 2) begin
        promotion(delay, delay, same_walk);
        if (same_walk) promoted++;
      end
      zt_info($sformatf("%0d loads joined a prefetch walk that then set A", promoted));
      require(promoted != 0, "no load joined a prefetch walk before its leaf");
    endtask
  endclass

  // A fetch hit in the last 64 bytes of page P sends a next-page hint for P+1, whose leaf has A
  // clear, so the hint's walk ends at that leaf without a result. A fetch of P+1 (a load with
  // +load) is taken each delay of the sweep after the hit, and must get the translation from a
  // walk that sets A. Every round has pages of its own, and in every second round P+1 opens a
  // new 2 MiB region, so that the hint's walk reads a pointer PTE before the leaf. The sweep runs
  // past the end of the hint's walk, which at the default memory latency takes up to about 250
  // cycles, because the walk is made again from the top after its walk-cache hit.
  class zt_dir_svadu_hint_merge extends zt_svadu_test;
    localparam logic [63:0] ROUND_SPAN = 64'h40_0000;
    localparam logic [PPN_W-1:0] FRAME = 44'h3A_0000;

    zt_space space;

    virtual function string name();
      return "dir_svadu_hint_merge";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_hint_merge test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function logic [63:0] hinted_page(int unsigned round);
      return region_va(16) + ROUND_SPAN * 64'(round) + ((round % 2) ? 64'h20_0000 : 64'h2000);
    endfunction

    virtual task run();
      bit load;
      int unsigned first;
      int unsigned last;
      int unsigned rounds;
      int unsigned delay;
      int unsigned port;
      int unsigned hint_first;
      int unsigned failed;
      zt_access_e kind;
      zt_answer_t hit;
      zt_answer_t answer;
      logic [63:0] page;
      logic [63:0] next;
      logic [PA_W-1:0] page_pte;
      logic [PA_W-1:0] next_pte;
      logic [PA_W-1:0] trigger;
      logic [63:0] page_before;
      logic [63:0] next_before;
      longint unsigned atomics_before;
      bit hint_seen;
      string what;
      string walk;

      load = $test$plusargs("load");
      // with a delay of 1 the fetch of P+1 would take the hit's answer on the same port as its own
      first = 2;
      last = 280;
      void'($value$plusargs("first=%d", first));
      void'($value$plusargs("last=%d", last));
      port = load ? 0 : ITLB_PORT;
      kind = load ? ACC_LOAD : ACC_FETCH;
      if (load) what = "load";
      else what = "fetch";
      rounds = 2 * (last - first + 1);
      cfg.max_cycles = 400000 + 1500 * rounds;

      // map every round's pair, P with A set and P+1 with A and D clear
      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h00C1);
      for (int r = 0; r < rounds; r++) begin
        next = hinted_page(r);
        void'(map_page(space, next - 64'h1000, FRAME + PPN_W'(2 * r), SIZE_4K, FLAGS_RWX));
        void'(map_page(space, next, FRAME + PPN_W'(2 * r + 1), SIZE_4K, FLAGS_RWX_CLEAR));
      end
      use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      wait_cycles(2);
      zt_info($sformatf("%s of P+1 taken %0d to %0d cycles after a fetch hit in the last 64 bytes of P",
                        what, first, last));

      hint_first = 0;
      failed = 0;
      for (int r = 0; r < rounds; r++) begin
        delay = first + r / 2;
        next = hinted_page(r);
        page = next - 64'h1000;
        page_pte = leaf_pa(space, page);
        next_pte = leaf_pa(space, next);
        trigger = (r % 2) ? leaf_pa(space, next, 1) : next_pte;
        page_before = world.mem.read64(page_pte);
        next_before = world.mem.read64(next_pte);

        // bring P into the ITLB
        access(0, ITLB_PORT, page + 64'h40, ACC_FETCH, PRIV_S, 1'b0, 1'b1, answer);
        require(translated(answer), $sformatf("round %0d: fetch of P %h: %s", r, page,
                                              answer_text(answer)));
        atomics_before = atomics(0);

        // hit in the last 64 bytes, and the access of P+1 delay cycles later
        fork
          access(0, ITLB_PORT, page + 64'hFC8, ACC_FETCH, PRIV_S, 1'b0, 1'b1, hit);
          begin
            wait_cycles(delay);
            hint_seen = monitor.read_count(trigger) != 0;
            access(0, port, next + 64'h80, kind, PRIV_S, 1'b0, 1'b1, answer);
          end
        join
        wait_core_atomics(0);
        settle();
        if (hint_seen) hint_first++;
        if (hint_seen) walk = "under way";
        else walk = "not yet seen";

        zt_info($sformatf("round %0d: %s of %h %0d cycles after the hit, hint walk %s: %s, %0d atomics",
                          r, kind.name(), next, delay, walk,
                          answer_text(answer), atomics(0) - atomics_before));
        require(hit.kind == RSP_HIT, $sformatf("round %0d: fetch in the last 64 bytes of %h: %s, not a hit",
                                               r, page, answer_text(hit)));
        if (!translated(answer) || answer.ppn != FRAME + PPN_W'(2 * r + 1)) failed++;
        require(translated(answer),
                $sformatf("round %0d: %s of %h %0d cycles after the hit: %s, expected the translation",
                          r, kind.name(), next, delay, answer_text(answer)));
        if (translated(answer))
          require(answer.ppn == FRAME + PPN_W'(2 * r + 1),
                  $sformatf("round %0d: %s of %h answered frame %h, expected %h", r, kind.name(),
                            next, answer.ppn, FRAME + PPN_W'(2 * r + 1)));
        expect_pte(next_pte, next_before | PTE_A, $sformatf("round %0d: P+1", r));
        expect_pte(page_pte, page_before, $sformatf("round %0d: P", r));
        require(atomics(0) - atomics_before == 1,
                $sformatf("round %0d: %0d atomics, expected one that sets A in P+1", r,
                          atomics(0) - atomics_before));
      end
      $display("FIGURE dir_svadu_hint_merge %s %0d rounds, hint walk seen before the access in %0d, %0d not translated",
               what, rounds, hint_first, failed);
      require(hint_first != 0, "no round saw the hint's walk before the access of P+1");
    endtask
  endclass

endpackage
