// Late lookups swept across a walk answer

package zt_dir_late_sweep;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_svadu_base::*;
  import zt_dir_rewalk::*;

  // U page with A and D clear (D A G U X W R V)
  localparam logic [7:0] FLAGS_USER_CLEAR = 8'h17;

  localparam logic [PPN_W-1:0] HOST_SWEEP = 44'h58_0000;

  // Where the second access of a round was answered, told apart by the counter bank. A
  // speculative store's own retry is taken off the counts first.
  typedef enum int unsigned {
    TOOK_ALONE,
    TOOK_SERVED,
    TOOK_KEPT,
    TOOK_OWN,
    TOOK_OWN_KEPT,
    TOOK_L1,
    TOOK_OTHER,
    TOOK_KINDS
  } zt_took_e;

  // One round: the first access, and the second one an offset later. Cycles are counted from
  // the first lookup, and second_at and first_done from the first walk's last beat.
  typedef struct {
    int offset;
    int walk_end;
    int done;
    longint signed second_at;
    longint signed first_done;
    longint unsigned l2_misses;
    longint unsigned walks;
    longint unsigned atomics;
    zt_answer_t first;
    zt_answer_t second;
    zt_took_e took;
  } zt_round_t;

  function automatic string took_text(zt_took_e took);
    unique case (took)
      TOOK_ALONE: return "first access alone";
      TOOK_SERVED: return "served by the first walk";
      TOOK_KEPT: return "kept and walked again";
      TOOK_OWN: return "walked in an MSHR of its own";
      TOOK_OWN_KEPT: return "walked in an MSHR of its own, then kept and walked again";
      TOOK_L1: return "answered by the DTLB";
      default: return "unexpected counts";
    endcase
  endfunction

  // Two accesses to one fresh page per round, the second at every offset from BEFORE cycles
  // ahead of the first walk's last beat to AFTER cycles past the first miss response. The
  // window is measured on a page of its own before the sweep. Every page lies in a 1 GiB
  // region of its own, so that no walk-cache hit takes part, unless a test says otherwise.
  virtual class zt_late_sweep_test extends zt_rewalk_test;
    localparam int BEFORE = 12;
    localparam int AFTER = 6;

    zt_space space;
    int unsigned pages;
    logic [7:0] leaf_flags;
    logic [PA_W-1:0] leaf;
    logic [63:0] leaf_before;
    logic [PPN_W-1:0] page_ppn;

    zt_access_e first_kind = ACC_LOAD;
    zt_priv_e first_priv = PRIV_S;
    int unsigned first_port = 0;
    zt_access_e second_kind = ACC_STORE;
    zt_priv_e second_priv = PRIV_S;
    int unsigned second_port = 2;
    logic second_nonspec = 1'b1;

    int unsigned took_count[TOOK_KINDS];
    longint signed earliest;
    longint signed past_done;
    int sweep_first;
    int sweep_last;

    // Map the next page and note its leaf PTE
    virtual task fresh(output logic [63:0] va);
      va = region_va(pages);
      page_ppn = HOST_SWEEP + PPN_W'(pages);
      world.mem.map(space.satp.ppn, MODE_SV39, va, page_ppn, SIZE_4K, leaf_flags, 2'd0);
      leaf = leaf_pa(space, va);
      leaf_before = world.mem.read64(leaf);
      pages++;
    endtask

    pure virtual function void judge(string what, zt_round_t result);

    // Last R or B of the first walk on the leaf: its read, or the atomic sent before the next
    // read of the leaf
    function longint unsigned walk_end(longint unsigned since);
      longint unsigned beat;
      longint unsigned next;
      longint unsigned last;
      beat = monitor.first_beat(leaf, since);
      require(beat != 0, $sformatf("no read of the leaf at %h", leaf));
      next = monitor.first_beat(leaf, beat + 1);
      last = beat;
      foreach (monitor.log[i]) begin
        if (monitor.log[i].addr[PA_W-1:3] != leaf[PA_W-1:3] || monitor.log[i].aw_cycle < beat)
          continue;
        if (next != 0 && monitor.log[i].aw_cycle > next) continue;
        if (monitor.log[i].r_cycle > last) last = monitor.log[i].r_cycle;
        if (monitor.log[i].b_cycle > last) last = monitor.log[i].b_cycle;
      end
      return last;
    endfunction

    function zt_took_e classify(zt_round_t result);
      longint unsigned misses;
      longint unsigned walks;
      if (result.offset < 0) return TOOK_ALONE;
      if (result.second.nonspec_seen && !result.second.nonspec_by_miss) return TOOK_L1;
      if (!result.second.nonspec_seen && result.second.kind == RSP_HIT) return TOOK_L1;
      misses = result.l2_misses;
      walks = result.walks;
      if (result.second.nonspec_seen) begin
        misses--;
        walks--;
      end
      if (misses == 1 && walks == 1) return TOOK_SERVED;
      if (misses == 1 && walks == 2) return TOOK_KEPT;
      if (misses == 2 && walks == 2) return TOOK_OWN;
      if (misses == 2 && walks == 3) return TOOK_OWN_KEPT;
      return TOOK_OTHER;
    endfunction

    // One round on a fresh page; a negative offset leaves the second access out
    task automatic round(int offset, output zt_round_t result);
      logic [63:0] va;
      longint unsigned misses_before;
      longint unsigned walks_before;
      longint unsigned atomics_before;
      longint unsigned start;
      longint unsigned anchor;
      fresh(va);
      counter_read(0, CNT_L2_MISSES, misses_before);
      counter_read(0, CNT_DEMAND_WALKS, walks_before);
      atomics_before = atomics(0);
      result.offset = offset;
      start = zt_cycle;
      fork
        access(0, first_port, va + 64'h8, first_kind, first_priv, 1'b0, 1'b1, result.first);
        begin
          if (offset >= 0) begin
            wait_cycles(offset);
            access(0, second_port, va + 64'h10, second_kind, second_priv, 1'b0, second_nonspec,
                   result.second);
          end
        end
      join
      wait_core_atomics(0);
      settle();
      counter_read(0, CNT_L2_MISSES, result.l2_misses);
      counter_read(0, CNT_DEMAND_WALKS, result.walks);
      result.l2_misses -= misses_before;
      result.walks -= walks_before;
      result.atomics = atomics(0) - atomics_before;
      anchor = walk_end(start);
      result.walk_end = int'(anchor - start);
      result.done = int'(result.first.done - start);
      result.first_done = longint'(result.first.done) - longint'(anchor);
      result.second_at = (offset >= 0) ? longint'(result.second.taken) - longint'(anchor) : 0;
      result.took = classify(result);
    endtask

    function string round_text(zt_round_t result);
      string text;
      text = $sformatf("%0d L2 misses, %0d demand walks, %0d atomics, first %s", result.l2_misses,
                       result.walks, result.atomics, answer_text(result.first));
      if (result.offset < 0) return text;
      return $sformatf("second lookup %0d cycles from the first walk's last beat, first miss response at %0d, %s, second %s, %s",
                       result.second_at, result.first_done, text, answer_text(result.second),
                       took_text(result.took));
    endfunction

    // Time the first access alone and set the offsets of the sweep
    task automatic calibrate();
      zt_round_t result;
      round(-1, result);
      zt_info($sformatf("first access alone: last beat %0d cycles after its lookup, miss response after %0d, %s",
                        result.walk_end, result.done, round_text(result)));
      judge("first access alone", result);
      sweep_first = result.walk_end - BEFORE;
      if (sweep_first < 0) sweep_first = 0;
      sweep_last = result.done + AFTER;
    endtask

    task automatic sweep(string label);
      zt_round_t result;
      earliest = 64'sh7FFF_FFFF_FFFF_FFFF;
      past_done = -64'sh7FFF_FFFF_FFFF_FFFF;
      foreach (took_count[i]) took_count[i] = 0;
      for (int offset = sweep_first; offset <= sweep_last; offset++) begin
        round(offset, result);
        took_count[result.took]++;
        if (result.second_at < earliest) earliest = result.second_at;
        if (result.second_at - result.first_done > past_done)
          past_done = result.second_at - result.first_done;
        zt_info($sformatf("%s, offset %0d: %s", label, offset, round_text(result)));
        judge($sformatf("%s, offset %0d", label, offset), result);
      end

      // show that the sweep straddled the answer
      zt_info($sformatf("%s: offsets %0d to %0d, second lookup from %0d cycles before the first walk's last beat to %0d cycles after the first miss response",
                        label, sweep_first, sweep_last, -earliest, past_done));
      for (int i = TOOK_SERVED; i < TOOK_KINDS; i++)
        zt_info($sformatf("%s: %0d rounds %s", label, took_count[i], took_text(zt_took_e'(i))));
      require(earliest < 0, $sformatf("%s: no second lookup ahead of the first walk's last beat",
                                      label));
      require(past_done > 0, $sformatf("%s: no second lookup after the first miss response",
                                       label));
      require(took_count[TOOK_OTHER] == 0,
              $sformatf("%s: %0d rounds with unexpected counts", label, took_count[TOOK_OTHER]));
    endtask

    task start_space(bit adue);
      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h00D1);
      use_ctx(0, with_adue(plain_ctx(space), adue, 1'b0));
      wait_cycles(2);
    endtask
  endclass

  // Stale cached result. A load of page A caches the level-1 pointer of its 2 MiB region, and
  // software then points that PTE at a new table without a fence. Page B has D clear in the old
  // table and D set in the new one, at the same frame. A/D update is off. The load of B takes
  // the cached pointer and is answered from the old leaf, and the store to B fails its own
  // check of that cached result on D, so it must be walked again from memory and translate.
  // A store that misses after the answer walks in an MSHR of its own, which takes the same
  // cached pointer, so that walk is kept and sent again as well (two L2 misses, three walks).
  class zt_dir_late_sweep_stale extends zt_late_sweep_test;
    logic [PA_W-1:0] pointer_pa;
    longint unsigned pointer_reads;

    virtual function string name();
      return "dir_late_sweep_stale";
    endfunction

    static function zt_test_base make();
      zt_dir_late_sweep_stale test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task fresh(output logic [63:0] va);
      logic [63:0] va_a;
      logic [PPN_W-1:0] new_table;
      zt_answer_t answer;
      va_a = region_va(0) + 64'(pages) * 64'h20_0000 + 64'h1000;
      va = va_a + 64'h6000;
      page_ppn = HOST_SWEEP + PPN_W'(2 * pages + 1);
      world.mem.map(space.satp.ppn, MODE_SV39, va_a, page_ppn - 1, SIZE_4K, FLAGS_RW, 2'd0);
      world.mem.map(space.satp.ppn, MODE_SV39, va, page_ppn, SIZE_4K, FLAGS_RW_DCLEAR, 2'd0);
      leaf = leaf_pa(space, va);
      leaf_before = world.mem.read64(leaf);
      pointer_pa = leaf_pa(space, va, 1);
      new_table = world.mem.alloc_page();
      table_leaf(new_table, va_a, leaf_pte(page_ppn - 1, FLAGS_RW));
      table_leaf(new_table, va, leaf_pte(page_ppn, FLAGS_RW));
      pages++;

      // cache the pointer, then replace it
      access(0, 0, va_a + 64'h20, ACC_LOAD, PRIV_S, 1'b0, 1'b1, answer);
      expect_translation("load of A", answer, page_ppn - 1);
      settle();
      world.mem.write64(pointer_pa, pointer_pte(new_table));
      pointer_reads = monitor.read_count(pointer_pa);
    endtask

    virtual function void judge(string what, zt_round_t result);
      longint unsigned reads;
      reads = monitor.read_count(pointer_pa) - pointer_reads;
      expect_translation({what, " load of B"}, result.first, page_ppn);
      require(result.atomics == 0, $sformatf("%s: %0d atomics with update off", what,
                                             result.atomics));
      expect_pte(leaf, leaf_before, {what, " old leaf of B"});
      if (result.offset < 0) begin
        require(reads == 0 && result.walks == 1,
                $sformatf("%s: the load of B read the replaced pointer %0d times in %0d walks, expected a walk that takes it from the cache",
                          what, reads, result.walks));
        return;
      end
      expect_translation({what, " store to B"}, result.second, page_ppn);
      require(reads != 0, $sformatf("%s: the store to B was not walked from memory", what));
      require(result.took inside {TOOK_KEPT, TOOK_OWN_KEPT},
              $sformatf("%s: store %s", what, took_text(result.took)));
    endfunction

    virtual task run();
      start_space(1'b0);
      zt_info("host Sv39, update off, a 2 MiB region of its own for each round");
      calibrate();
      sweep("store to B");
      require(took_count[TOOK_KEPT] != 0, "no store was kept and walked again");
      require(took_count[TOOK_OWN_KEPT] != 0, "no store was walked in an MSHR of its own");
    endtask
  endclass

  // Late A. An S-mode load of a U page without SUM faults and takes no part in the update, so
  // its walk ends with the leaf's A clear. A U-mode load of the page on the other load port
  // needs A: it takes part when it joins ahead of the leaf, and is otherwise kept or walked in
  // an MSHR of its own. Either way A is set by exactly one atomic.
  class zt_dir_late_sweep_a extends zt_late_sweep_test;
    virtual function string name();
      return "dir_late_sweep_a";
    endfunction

    static function zt_test_base make();
      zt_dir_late_sweep_a test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void judge(string what, zt_round_t result);
      expect_fault({what, " S-mode load"}, ACC_LOAD, result.first,
                   make_fault(EXC_PAGE, RSN_PERMISSION), 13);
      if (result.offset < 0) begin
        require(result.atomics == 0 && result.walks == 1,
                $sformatf("%s: %0d atomics in %0d walks, expected one walk without an update",
                          what, result.atomics, result.walks));
        expect_pte(leaf, leaf_before, {what, " leaf"});
        return;
      end
      expect_translation({what, " U-mode load"}, result.second, page_ppn);
      require(result.atomics == 1, $sformatf("%s: %0d atomics, expected 1", what, result.atomics));
      expect_pte(leaf, leaf_before | PTE_A, {what, " leaf"});
      require(result.took inside {TOOK_SERVED, TOOK_KEPT, TOOK_OWN},
              $sformatf("%s: U-mode load %s", what, took_text(result.took)));
    endfunction

    virtual task run();
      leaf_flags = FLAGS_USER_CLEAR;
      second_kind = ACC_LOAD;
      second_priv = PRIV_U;
      second_port = 1;
      start_space(1'b1);
      zt_info("host Sv39, update on, SUM clear, U pages with A and D clear");
      calibrate();
      sweep("U-mode load");
      require(took_count[TOOK_KEPT] != 0, "no U-mode load was kept and walked again");
      require(took_count[TOOK_OWN] != 0, "no U-mode load was walked in an MSHR of its own");
    endtask
  endclass

  // Late D. A load of a page with A set and D clear leaves D clear. A non-speculative store
  // sets D through the shared walk, a walk sent again or a walk of its own. A speculative store
  // at the same offsets must never walk: it is answered retry once non-speculative, on a miss
  // response or at the DTLB, and only the LSU's non-speculative retry walks and sets D.
  class zt_dir_late_sweep_d extends zt_late_sweep_test;
    virtual function string name();
      return "dir_late_sweep_d";
    endfunction

    static function zt_test_base make();
      zt_dir_late_sweep_d test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void judge(string what, zt_round_t result);
      expect_translation({what, " load"}, result.first, page_ppn);
      if (result.offset < 0) begin
        require(result.atomics == 0 && result.walks == 1,
                $sformatf("%s: %0d atomics in %0d walks, expected one walk without an update",
                          what, result.atomics, result.walks));
        expect_pte(leaf, leaf_before, {what, " leaf"});
        return;
      end
      expect_translation({what, " store"}, result.second, page_ppn);
      require(result.atomics == 1, $sformatf("%s: %0d atomics, expected 1", what, result.atomics));
      expect_pte(leaf, leaf_before | PTE_D, {what, " leaf"});
      if (second_nonspec) begin
        require(!result.second.nonspec_seen,
                $sformatf("%s: non-speculative store answered retry once non-speculative", what));
        require(result.took inside {TOOK_SERVED, TOOK_KEPT, TOOK_OWN},
                $sformatf("%s: store %s", what, took_text(result.took)));
        return;
      end
      require(result.second.nonspec_seen,
              $sformatf("%s: speculative store was not answered retry once non-speculative", what));
      require(result.walks == 2 && result.took inside {TOOK_SERVED, TOOK_L1},
              $sformatf("%s: speculative store %s in %0d demand walks, expected the load's and the retry's",
                        what, took_text(result.took), result.walks));
    endfunction

    virtual task run();
      leaf_flags = FLAGS_RW_DCLEAR;
      start_space(1'b1);
      zt_info("host Sv39, update on, leaves with A set and D clear");
      calibrate();
      sweep("non-speculative store");
      require(took_count[TOOK_KEPT] != 0, "no non-speculative store was kept and walked again");
      require(took_count[TOOK_OWN] != 0,
              "no non-speculative store was walked in an MSHR of its own");

      second_nonspec = 1'b0;
      sweep("speculative store");
      require(took_count[TOOK_SERVED] != 0,
              "no speculative store was answered on a miss response");
      require(took_count[TOOK_L1] != 0, "no speculative store was answered at the DTLB");
    endtask
  endclass

  // Control. A load sets A in a leaf that has D set, and a non-speculative store to the page
  // is served by that walk's result at every offset, with no second walk and no second atomic.
  class zt_dir_late_sweep_serve extends zt_late_sweep_test;
    virtual function string name();
      return "dir_late_sweep_serve";
    endfunction

    static function zt_test_base make();
      zt_dir_late_sweep_serve test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void judge(string what, zt_round_t result);
      expect_translation({what, " load"}, result.first, page_ppn);
      require(result.atomics == 1 && result.walks == 1 && result.l2_misses == 1,
              $sformatf("%s: %0d atomics, %0d demand walks and %0d L2 misses, expected one each",
                        what, result.atomics, result.walks, result.l2_misses));
      expect_pte(leaf, leaf_before | PTE_A, {what, " leaf"});
      if (result.offset < 0) return;
      expect_translation({what, " store"}, result.second, page_ppn);
      require(result.took inside {TOOK_SERVED, TOOK_L1},
              $sformatf("%s: store %s", what, took_text(result.took)));
    endfunction

    virtual task run();
      leaf_flags = FLAGS_RW_ACLEAR;
      start_space(1'b1);
      zt_info("host Sv39, update on, leaves with A clear and D set");
      calibrate();
      sweep("store");
      require(took_count[TOOK_SERVED] != 0, "no store reached the L2");
      require(took_count[TOOK_L1] != 0, "no store hit the DTLB");
    endtask
  endclass

endpackage
