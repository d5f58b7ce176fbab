// Faults after walk-cache hits and faults of the final GPA

package zt_dir_rewalk;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_svadu_base::*;
  import zt_dir_svadu_faults::*;

  // Leaf flags (D A G U X W R V)
  localparam logic [7:0] FLAGS_VS_USER = 8'hD7;
  localparam logic [7:0] FLAGS_VS_DCLEAR = 8'h47;
  localparam logic [7:0] FLAGS_G_INVALID = 8'hDE;

  localparam logic [63:0] PTE_W = 64'h4;

  virtual class zt_rewalk_test extends zt_svadu_test;
    zt_guest guest;

    function zt_fault_t make_fault(zt_exc_e exc, zt_reason_e reason, logic [63:0] gpa = '0);
      zt_fault_t fault;
      fault = '0;
      fault.exc = exc;
      fault.reason = reason;
      if (exc == EXC_GUEST_PAGE) fault.gpa = GPA_W'({gpa[63:12], 12'd0});
      return fault;
    endfunction

    function void expect_translation(string what, zt_answer_t answer, logic [PPN_W-1:0] ppn);
      zt_info($sformatf("%s: %s, expected ppn=%h", what, answer_text(answer), ppn));
      require(translated(answer) && answer.ppn == ppn,
              $sformatf("%s: got %s, expected the translation to ppn %h", what,
                        answer_text(answer), ppn));
    endfunction

    // Check the fault and the trap cause it gives the access
    function void expect_fault(string what, zt_access_e kind, zt_answer_t answer,
                               zt_fault_t expected, int unsigned cause);
      int unsigned seen_cause;
      seen_cause = trap_cause(answer.fault.exc, kind);
      zt_info($sformatf("%s: %s, cause %0d, expected %s, cause %0d", what, answer_text(answer),
                        seen_cause, fault_text(expected), cause));
      require(same_fault(answer.fault, expected),
              $sformatf("%s: got %s, expected %s", what, answer_text(answer),
                        fault_text(expected)));
      require(seen_cause == cause,
              $sformatf("%s: trap cause %0d, expected %0d", what, seen_cause, cause));
    endfunction

    // Check that the model agrees with the expected answer before the access is made
    function void check_model(string what, logic virt, logic [63:0] va, zt_access_e kind,
                              logic nonspec, bit want_fault, zt_fault_t fault,
                              logic [PPN_W-1:0] ppn, bit want_nonspec = 1'b0);
      zt_ref_result_t result;
      result = world.model.translate(env.ctx[0], virt, PRIV_S, kind, va, nonspec);
      if (want_nonspec)
        require(result.nonspec, $sformatf("model: %s gets %s, expected retry non-speculative",
                                          what, world.model.describe(result)));
      else if (want_fault)
        require(!result.nonspec && same_fault(result.fault, fault),
                $sformatf("model: %s gets %s, expected %s", what, world.model.describe(result),
                          fault_text(fault)));
      else
        require(!result.nonspec && result.fault.exc == EXC_NONE && result.pa[PA_W-1:12] == ppn,
                $sformatf("model: %s gets %s, expected ppn %h", what,
                          world.model.describe(result), ppn));
    endfunction

    task wait_read(logic [PA_W-1:0] pa, longint unsigned count);
      longint unsigned limit;
      limit = zt_cycle + cfg.watchdog;
      while (monitor.read_count(pa) <= count) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: no read of %h", pa);
        wait_cycles(1);
      end
    endtask
  endclass

  // A cached G-stage 2 MiB leaf that software has since widened without a fence. A load of
  // VS page P caches the leaf L in the G-stage leaf cache with D clear (or, with +grant_w,
  // without W). Software then sets D (or W) in L, and a non-speculative store to VS page Q
  // under L takes L from the cache, fails its check on the cached bits and must be walked
  // again from memory, where it gets the translation.
  class zt_dir_rewalk_gleaf extends zt_rewalk_test;
    localparam logic [63:0] VA_P = 64'h10_0000_3000;
    localparam logic [63:0] VA_Q = 64'h10_0000_9000;
    localparam logic [63:0] GPA_L = 64'h4000_0000;
    localparam logic [63:0] GPA_P = 64'h4000_3000;
    localparam logic [63:0] GPA_Q = 64'h4001_1000;
    localparam logic [PPN_W-1:0] HOST_L = 44'h50_0000;

    virtual function string name();
      return "dir_rewalk_gleaf";
    endfunction

    static function zt_test_base make();
      zt_dir_rewalk_gleaf test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_answer_t answer;
      logic [PA_W-1:0] leaf_pa;
      logic [63:0] grant;
      longint unsigned reads_before;
      bit grant_w;

      grant_w = $test$plusargs("grant_w");
      grant = grant_w ? PTE_W : PTE_D;
      set_prefetch(1'b0);

      // map P and Q through L
      guest = pooled_guest(MODE_SV39, MODE_SV39, 16'h00C1, 14'h00C1);
      world.mem.map(guest.vsatp.ppn, MODE_SV39, VA_P, PPN_W'(GPA_P >> 12), SIZE_4K, FLAGS_RW,
                    2'd0);
      world.mem.map(guest.vsatp.ppn, MODE_SV39, VA_Q, PPN_W'(GPA_Q >> 12), SIZE_4K, FLAGS_RW,
                    2'd0);
      world.mem.gmap(guest.hgatp.ppn, MODE_SV39, GPA_L, HOST_L, SIZE_2M,
                     grant_w ? FLAGS_G_RX : FLAGS_G_RWX_DCLEAR, 2'd0);
      leaf_pa = g_leaf_pa(guest, GPA_L, 1);
      use_ctx(0, guest_ctx(guest));
      wait_cycles(2);
      zt_info($sformatf("G-stage 2 MiB leaf at %h is %h, software grants %s later",
                        leaf_pa, world.mem.read64(leaf_pa), grant_w ? "W" : "D"));

      // cache L with a load of P
      check_model("load of P", 1'b1, VA_P, ACC_LOAD, 1'b1, 1'b0, '0, HOST_L + 44'h3);
      access(0, 0, VA_P + 64'h10, ACC_LOAD, PRIV_S, 1'b1, 1'b1, answer);
      expect_translation("load of P", answer, HOST_L + 44'h3);
      require(monitor.read_count(leaf_pa) == 1,
              $sformatf("load of P read L %0d times, expected once", monitor.read_count(leaf_pa)));
      settle();

      // widen L in memory without a fence
      world.mem.modify64(leaf_pa, grant, '0);
      zt_info($sformatf("L is now %h in memory, no fence", world.mem.read64(leaf_pa)));

      // store to Q
      check_model("store to Q", 1'b1, VA_Q, ACC_STORE, 1'b1, 1'b0, '0, HOST_L + 44'h11);
      reads_before = monitor.read_count(leaf_pa);
      access(0, 2, VA_Q + 64'h18, ACC_STORE, PRIV_S, 1'b1, 1'b1, answer);
      settle();
      expect_translation("non-speculative store to Q", answer, HOST_L + 44'h11);
      zt_info($sformatf("store to Q read L %0d times", monitor.read_count(leaf_pa) - reads_before));
      require(monitor.read_count(leaf_pa) > reads_before,
              "store to Q did not read L from memory");
    endtask
  endclass

  // A cached first-stage pointer that software has replaced without a fence. A load of page A
  // caches the level-1 pointer to the level-0 table of its 2 MiB region. Software then points
  // that PTE at a new table, where page B is writable with A and D set, or writes a 2 MiB leaf
  // with R, W, X, A and D in its place. A non-speculative store to B, whose PTE in the old table
  // is read-only or has D clear, must get the translation of the tables in memory. With +virt
  // the walk is nested Sv39 over Sv39x4, the old PTE of B is writable, and its GPA lies in a
  // G-stage page without W.
  class zt_dir_rewalk_pointer extends zt_rewalk_test;
    localparam logic [PPN_W-1:0] HOST_OLD = 44'h52_0000;
    localparam logic [PPN_W-1:0] HOST_NEW = 44'h53_0000;
    localparam logic [PPN_W-1:0] HOST_2M = 44'h54_0000;
    localparam logic [63:0] GPA_OLD = 64'h6000_0000;
    localparam logic [63:0] GPA_NEW = 64'h6800_0000;
    localparam logic [63:0] GPA_2M = 64'h7000_0000;

    typedef enum int unsigned {
      OLD_NO_W_NEW_TABLE,
      OLD_DCLEAR_NEW_TABLE,
      OLD_NO_W_NEW_LEAF,
      OLD_DCLEAR_NEW_LEAF,
      CASES
    } zt_case_e;

    bit virt;
    zt_space space;
    logic [PPN_W-1:0] root;

    virtual function string name();
      return "dir_rewalk_pointer";
    endfunction

    static function zt_test_base make();
      zt_dir_rewalk_pointer test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function bit new_leaf(zt_case_e kind);
      return kind == OLD_NO_W_NEW_LEAF || kind == OLD_DCLEAR_NEW_LEAF;
    endfunction

    // With V=1 the old GPA lies in a G-stage page without W, and the D-clear cases are skipped
    function bit applies(zt_case_e kind);
      return !virt || kind == OLD_NO_W_NEW_TABLE || kind == OLD_NO_W_NEW_LEAF;
    endfunction

    function logic [63:0] va_a(zt_case_e kind);
      return region_va(int'(kind)) + 64'h1000;
    endfunction

    function logic [63:0] va_b(zt_case_e kind);
      return region_va(int'(kind)) + 64'h7000;
    endfunction

    // Page of B under the 2 MiB leaf that replaces the pointer
    function logic [PPN_W-1:0] b_in_leaf(zt_case_e kind);
      logic [63:0] va;
      va = va_b(kind);
      return leaf_base(kind) + PPN_W'(va[20:12]);
    endfunction

    // Page a first-stage leaf names: a guest page for V=1, else a host page
    function logic [PPN_W-1:0] old_page(zt_case_e kind, int unsigned page);
      return virt ? PPN_W'((GPA_OLD >> 12) + 64'(16 * int'(kind) + page)) :
          HOST_OLD + PPN_W'(16 * int'(kind) + page);
    endfunction

    function logic [PPN_W-1:0] new_page(zt_case_e kind, int unsigned page);
      return virt ? PPN_W'((GPA_NEW >> 12) + 64'(16 * int'(kind) + page)) :
          HOST_NEW + PPN_W'(16 * int'(kind) + page);
    endfunction

    function logic [PPN_W-1:0] leaf_base(zt_case_e kind);
      return virt ? PPN_W'((GPA_2M >> 12) + 64'(PAGES_2M * int'(kind))) :
          HOST_2M + PPN_W'(PAGES_2M * int'(kind));
    endfunction

    // Host page behind a first-stage page; the G stage maps each guest page 1 MiB higher
    function logic [PPN_W-1:0] host_of(logic [PPN_W-1:0] page);
      return virt ? page + 44'h100 : page;
    endfunction

    function void gmap_page(logic [PPN_W-1:0] page, logic [7:0] flags);
      if (virt)
        world.mem.gmap(guest.hgatp.ppn, MODE_SV39, {8'd0, page, 12'd0}, host_of(page), SIZE_4K,
                       flags, 2'd0);
    endfunction

    // Expected page of the store to B once the new tables are in place
    function logic [PPN_W-1:0] b_after(zt_case_e kind);
      if (new_leaf(kind)) return host_of(b_in_leaf(kind));
      return host_of(new_page(kind, 1));
    endfunction

    // Old tables of one case, the new table or leaf that replaces the pointer, and the value
    // of that pointer PTE once replaced
    function logic [63:0] place(zt_case_e kind, output logic [PA_W-1:0] pointer_pa);
      logic [PPN_W-1:0] new_table;
      logic [7:0] old_b;
      old_b = virt ? FLAGS_RW :
          (kind == OLD_NO_W_NEW_TABLE || kind == OLD_NO_W_NEW_LEAF) ? FLAGS_RO : FLAGS_RW_DCLEAR;
      world.mem.map(root, MODE_SV39, va_a(kind), old_page(kind, 0), SIZE_4K, FLAGS_RW, 2'd0);
      world.mem.map(root, MODE_SV39, va_b(kind), old_page(kind, 1), SIZE_4K, old_b, 2'd0);
      gmap_page(old_page(kind, 0), FLAGS_G_RWX);
      gmap_page(old_page(kind, 1), FLAGS_G_RX);
      pointer_pa = world.mem.pte_addr(root, MODE_SV39, va_a(kind), 1);
      if (new_leaf(kind)) begin
        gmap_page(b_in_leaf(kind), FLAGS_G_RWX);
        return leaf_pte(leaf_base(kind), FLAGS_RWX);
      end
      new_table = world.mem.alloc_page();
      table_leaf(new_table, va_a(kind), leaf_pte(new_page(kind, 0), FLAGS_RW));
      table_leaf(new_table, va_b(kind), leaf_pte(new_page(kind, 1), FLAGS_RW));
      gmap_page(new_page(kind, 0), FLAGS_G_RWX);
      gmap_page(new_page(kind, 1), FLAGS_G_RWX);
      return pointer_pte(new_table);
    endfunction

    virtual task run();
      zt_answer_t answer;
      zt_case_e kind;
      logic [PA_W-1:0] pointer_pa[CASES];
      logic [63:0] replacement[CASES];
      longint unsigned reads_before;
      string what;

      virt = $test$plusargs("virt");
      set_prefetch(1'b0);
      if (virt) begin
        guest = pooled_guest(MODE_SV39, MODE_SV39, 16'h00C2, 14'h00C2);
        root = guest.vsatp.ppn;
        use_ctx(0, guest_ctx(guest));
      end else begin
        space = new_space(MODE_SV39, 16'h00C2);
        root = space.satp.ppn;
        use_ctx(0, plain_ctx(space));
      end
      for (int k = 0; k < CASES; k++)
        if (applies(zt_case_e'(k))) replacement[k] = place(zt_case_e'(k), pointer_pa[k]);
      wait_cycles(2);
      zt_info($sformatf("%s, one 1 GiB region for each case", virt ? "guest Sv39 over Sv39x4" :
                        "host Sv39"));

      for (int k = 0; k < CASES; k++) begin
        kind = zt_case_e'(k);
        if (!applies(kind)) continue;

        // cache the pointer with a load of A
        access(0, 0, va_a(kind) + 64'h20, ACC_LOAD, PRIV_S, virt, 1'b1, answer);
        expect_translation($sformatf("%s load of A", kind.name()), answer,
                           host_of(old_page(kind, 0)));
        settle();

        // replace the pointer without a fence
        world.mem.write64(pointer_pa[k], replacement[k]);
        zt_info($sformatf("%s: level-1 PTE at %h is now %h, no fence", kind.name(),
                          pointer_pa[k], replacement[k]));

        // store to B
        what = $sformatf("%s non-speculative store to B", kind.name());
        check_model(what, virt, va_b(kind), ACC_STORE, 1'b1, 1'b0, '0, b_after(kind));
        reads_before = monitor.read_count(pointer_pa[k]);
        access(0, 2, va_b(kind) + 64'h28, ACC_STORE, PRIV_S, virt, 1'b1, answer);
        settle();
        expect_translation(what, answer, b_after(kind));
        require(monitor.read_count(pointer_pa[k]) > reads_before,
                $sformatf("%s: the walk did not read the level-1 PTE from memory", what));
      end
    endtask
  endclass

  // A fault of the G-stage walk of the final GPA goes only to the accesses that the VS leaf
  // allows. Each page's final G-stage leaf is read with SLVERR, or with +pmp is denied by the
  // PMP/PMA check. Accesses that the VS leaf denies get their page fault, and those it allows
  // get the access fault. With +adue both ADUE bits are set, and a speculative store to a VS
  // leaf with D clear must get a miss response with nonspec 1. Its non-speculative lookup then
  // sets D in the VS leaf and gets the access fault.
  class zt_dir_final_gpa_fault extends zt_rewalk_test;
    localparam logic [63:0] VA_BASE = 64'h20_0000_0000;
    localparam logic [63:0] GPA_BASE = 64'h5000_0000;
    localparam logic [PPN_W-1:0] HOST_BASE = 44'h56_0000;

    typedef enum int unsigned {
      USER_LOAD,
      READ_ONLY_STORE,
      DCLEAR_STORE,
      ALLOWED_LOAD,
      ALLOWED_STORE,
      CASES
    } zt_case_e;

    bit pmp;
    bit adue;

    virtual function string name();
      return "dir_final_gpa_fault";
    endfunction

    static function zt_test_base make();
      zt_dir_final_gpa_fault test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function logic [63:0] page_va(zt_case_e kind);
      return VA_BASE + 64'(kind) * 64'h1000;
    endfunction

    function logic [63:0] page_gpa(zt_case_e kind);
      return GPA_BASE + 64'(kind) * 64'h1000;
    endfunction

    function logic [7:0] vs_flags(zt_case_e kind);
      unique case (kind)
        USER_LOAD: return FLAGS_VS_USER;
        READ_ONLY_STORE: return FLAGS_RO;
        DCLEAR_STORE: return FLAGS_VS_DCLEAR;
        default: return FLAGS_RW;
      endcase
    endfunction

    function zt_access_e kind_access(zt_case_e kind);
      return (kind == USER_LOAD || kind == ALLOWED_LOAD) ? ACC_LOAD : ACC_STORE;
    endfunction

    // The store to a leaf with D clear is speculative with update on
    function logic kind_nonspec(zt_case_e kind);
      return !(adue && kind == DCLEAR_STORE);
    endfunction

    function zt_fault_t final_fault();
      return make_fault(EXC_ACCESS, pmp ? RSN_PMP : RSN_BUS_ERROR);
    endfunction

    // Page fault of the VS leaf, or the access fault when the VS leaf allows the access
    function zt_fault_t expected(zt_case_e kind);
      unique case (kind)
        USER_LOAD, READ_ONLY_STORE: return make_fault(EXC_PAGE, RSN_PERMISSION);
        DCLEAR_STORE: return adue ? final_fault() : make_fault(EXC_PAGE, RSN_D_CLEAR);
        default: return final_fault();
      endcase
    endfunction

    function int unsigned expected_cause(zt_case_e kind);
      unique case (kind)
        USER_LOAD: return 13;
        READ_ONLY_STORE: return 15;
        DCLEAR_STORE: return adue ? 7 : 15;
        ALLOWED_LOAD: return 5;
        default: return 7;
      endcase
    endfunction

    virtual task run();
      zt_answer_t answer;
      zt_case_e kind;
      zt_access_e kind_of;
      logic [PA_W-1:0] g_pte[CASES];
      logic [PA_W-1:0] vs_pte;
      logic [63:0] vs_before;
      string what;

      pmp = $test$plusargs("pmp");
      adue = $test$plusargs("adue");
      set_prefetch(1'b0);
      guest = pooled_guest(MODE_SV39, MODE_SV39, 16'h00C3, 14'h00C3);
      for (int k = 0; k < CASES; k++) begin
        kind = zt_case_e'(k);
        world.mem.map(guest.vsatp.ppn, MODE_SV39, page_va(kind), PPN_W'(page_gpa(kind) >> 12),
                      SIZE_4K, vs_flags(kind), 2'd0);
        world.mem.gmap(guest.hgatp.ppn, MODE_SV39, page_gpa(kind), HOST_BASE + PPN_W'(k),
                       SIZE_4K, FLAGS_G_RWX, 2'd0);
        g_pte[k] = g_leaf_pa(guest, page_gpa(kind));
        if (pmp) world.mem.add_pmp_deny(g_pte[k], g_pte[k] + 7);
        else world.mem.add_bus_error(g_pte[k], g_pte[k] + 7, AXI_RESP_SLVERR);
      end
      use_ctx(0, with_adue(guest_ctx(guest), adue, adue));
      wait_cycles(2);
      zt_info($sformatf("guest Sv39 over Sv39x4, ADUE %0d, every final G-stage leaf %s", adue,
                        pmp ? "denied by the PMP/PMA check" : "read with SLVERR"));

      for (int k = 0; k < CASES; k++) begin
        kind = zt_case_e'(k);
        kind_of = kind_access(kind);
        what = $sformatf("%s%s", kind.name(), kind_nonspec(kind) ? "" : " speculative");
        vs_pte = vs_leaf_pa(guest, page_va(kind));
        vs_before = world.mem.read64(vs_pte);
        if (kind_nonspec(kind))
          check_model(what, 1'b1, page_va(kind), kind_of, 1'b1, 1'b1, expected(kind), '0);
        else
          check_model(what, 1'b1, page_va(kind), kind_of, 1'b0, 1'b0, '0, '0, 1'b1);
        access(0, port_of(kind_of), page_va(kind) + 64'h30, kind_of, PRIV_S, 1'b1,
               kind_nonspec(kind), answer);
        wait_core_atomics(0);
        settle();
        expect_fault(what, kind_of, answer, expected(kind), expected_cause(kind));
        if (kind_nonspec(kind)) begin
          require(!answer.nonspec_seen,
                  $sformatf("%s was answered retry once non-speculative", what));
          expect_pte(vs_pte, vs_before, $sformatf("%s VS leaf", what));
        end else begin
          require(answer.nonspec_by_miss,
                  $sformatf("%s got no miss response with nonspec 1", what));
          expect_pte(vs_pte, vs_before | PTE_D, $sformatf("%s VS leaf after the retry", what));
        end
      end
    endtask
  endclass

  // A non-speculative store that joins a walk after its VS leaf was decoded, where the G stage
  // does not map the final GPA. Nested Sv48 over Sv48x4, both ADUE bits set, and the VS leaf
  // of P has R, W and A set and D and U clear. An S-mode load of P walks, and the store to P
  // joins its MSHR once the walk is past the VS leaf. The store must be kept and walked again,
  // which sets D in the VS leaf, and get the guest-page fault of the final GPA.
  //
  // Every table of the walk lies in a top-level G-stage region of its own, so no walk-cache hit
  // takes part in the load's walk after a flush. A hit would have the walker walk again from
  // the top after the fault, and the store would then join ahead of the VS leaf.
  //
  // By default the memory holds the R beat of the final G-stage PTE read until the store has
  // missed in the DTLB, for a few delays of the store. With +sweep nothing is held, and the
  // store follows the load after each delay of a range that covers the walk.
  class zt_dir_final_gpa_late extends zt_rewalk_test;
    localparam zt_vmid_t VMID = 14'h00C4;

    // Cycles the held read waits after the store's lookup answer, for its miss to reach the L2
    localparam int unsigned HOLD_AFTER_STORE = 40;

    // Margins for counting a sweep delay as a late join: the store's lookup at least this many
    // cycles after the R beat of the VS leaf, and its miss ahead of the load's answer
    localparam int unsigned AFTER_LEAF = 4;
    localparam int unsigned BEFORE_END = 12;

    logic [63:0] va_p;
    logic [63:0] gpa_p;
    logic [PA_W-1:0] vs_pte;
    logic [PA_W-1:0] final_pte;
    logic [63:0] vs_before;
    int unsigned late_rounds;

    virtual function string name();
      return "dir_final_gpa_late";
    endfunction

    static function zt_test_base make();
      zt_dir_final_gpa_late test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function void check_answers(string what, zt_answer_t load, zt_answer_t store);
      zt_fault_t fault;
      fault = make_fault(EXC_GUEST_PAGE, RSN_INVALID, gpa_p);
      expect_fault({what, " load"}, ACC_LOAD, load, fault, 21);
      expect_fault({what, " store"}, ACC_STORE, store, fault, 23);
      require(!store.nonspec_seen, $sformatf("%s store was answered retry once non-speculative",
                                             what));
      expect_pte(vs_pte, vs_before | PTE_D, {what, " VS leaf"});
    endfunction

    // Clear D again in software and empty the caches, so that the next round walks cold
    task restore();
      world.mem.write64(vs_pte, vs_before);
      flush(0);
    endtask

    // The load, then the store once the held read of the final G-stage leaf is out
    task automatic held_round(int unsigned delay);
      zt_answer_t load;
      zt_answer_t store;
      longint unsigned reads_before;
      longint unsigned answers_before;
      string what;
      what = $sformatf("held, store %0d cycles after the final read", delay);
      reads_before = monitor.read_count(final_pte);
      env.axi[0].hold_reads(final_pte);
      fork
        access(0, 0, va_p + 64'h8, ACC_LOAD, PRIV_S, 1'b1, 1'b1, load);
        begin
          wait_read(final_pte, reads_before);
          wait_cycles(delay);
          answers_before = env.answers[0][2];
          fork
            access(0, 2, va_p + 64'h10, ACC_STORE, PRIV_S, 1'b1, 1'b1, store);
            begin
              while (env.answers[0][2] == answers_before) wait_cycles(1);
              require(env.answered[0][2].kind == RSP_MISS,
                      $sformatf("%s: store lookup answered %s, expected a miss", what,
                                env.answered[0][2].kind.name()));
              wait_cycles(HOLD_AFTER_STORE);
              env.axi[0].release_reads();
            end
          join
        end
      join
      wait_core_atomics(0);
      settle();
      check_answers(what, load, store);
    endtask

    // The load, then the store after a delay; returns the cycles from the load to the VS leaf
    // beat and to the load's answer
    task automatic swept_round(int delay, output longint unsigned leaf_at,
                               output longint unsigned end_at);
      zt_answer_t load;
      zt_answer_t store;
      longint unsigned start;
      string what;
      bit late;
      start = zt_cycle;
      fork
        access(0, 0, va_p + 64'h8, ACC_LOAD, PRIV_S, 1'b1, 1'b1, load);
        begin
          if (delay >= 0) begin
            wait_cycles(delay);
            access(0, 2, va_p + 64'h10, ACC_STORE, PRIV_S, 1'b1, 1'b1, store);
          end
        end
      join
      wait_core_atomics(0);
      settle();
      leaf_at = monitor.first_beat(vs_pte, start) - start;
      end_at = load.done - start;
      if (delay < 0) return;
      late = store.taken >= monitor.first_beat(vs_pte, start) + AFTER_LEAF &&
          store.taken + BEFORE_END <= load.done;
      if (late) late_rounds++;
      what = $sformatf("store %0d cycles after the load%s", delay, late ? ", late join" : "");
      check_answers(what, load, store);
    endtask

    virtual task run();
      zt_hgatp_t hgatp;
      logic [PPN_W-1:0] host[4];
      longint unsigned leaf_at;
      longint unsigned end_at;
      int delays[3];
      int first;
      int last;
      int step;

      set_prefetch(1'b0);
      hgatp = world.mem.new_groot(MODE_SV48, VMID);
      map_worst_walk(0, hgatp, FLAGS_VS_DCLEAR, FLAGS_G_RW, va_p, host);
      gpa_p = worst_gpa(0, 4);
      world.mem.gmap(hgatp.ppn, MODE_SV48, gpa_p, PPN_W'(32'h60_0000), SIZE_4K, FLAGS_G_INVALID,
                     2'd0);
      vs_pte = {host[3], 12'd0} + PA_W'({table_index(va_p, 0, 4, 1'b0), 3'd0});
      final_pte = world.mem.pte_addr(hgatp.ppn, MODE_SV48, gpa_p, 0);
      vs_before = world.mem.read64(vs_pte);
      use_ctx(0, with_adue(worst_ctx(0, hgatp)));
      wait_cycles(2);
      zt_info($sformatf("VS leaf at %h is %h, final G-stage PTE at %h is %h", vs_pte, vs_before,
                        final_pte, world.mem.read64(final_pte)));
      check_model("store to P", 1'b1, va_p, ACC_STORE, 1'b1, 1'b1,
                  make_fault(EXC_GUEST_PAGE, RSN_INVALID, gpa_p), '0);

      if (!$test$plusargs("sweep")) begin
        delays = '{0, 8, 30};
        foreach (delays[i]) begin
          held_round(delays[i]);
          restore();
        end
        return;
      end

      // time the walk of the load alone
      zt_max_errors = 1000;
      swept_round(-1, leaf_at, end_at);
      zt_info($sformatf("load alone: VS leaf beat %0d cycles after the load, answer after %0d",
                        leaf_at, end_at));
      require(world.mem.read64(vs_pte) == vs_before, "the load alone changed the VS leaf");
      flush(0);

      // sweep the store across the walk
      step = 4;
      void'($value$plusargs("step=%d", step));
      first = int'(leaf_at) - 24;
      last = int'(end_at) + 8;
      if (first < 0) first = 0;
      for (int delay = first; delay <= last; delay += step) begin
        swept_round(delay, leaf_at, end_at);
        restore();
      end
      zt_info($sformatf("%0d delays from %0d to %0d cycles, %0d of them joined after the VS leaf beat",
                        (last - first) / step + 1, first, last, late_rounds));
      require(late_rounds != 0, "no delay made the store join after the VS leaf was read");
    endtask
  endclass

endpackage
