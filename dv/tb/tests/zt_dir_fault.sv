// Directed tests of G-stage PTE faults

package zt_dir_fault;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;

  // G-stage leaf flags: W without R (D A U W V), and execute-only with U (D A U X V)
  localparam logic [7:0] FLAGS_G_W_ONLY = 8'hD5;
  localparam logic [7:0] FLAGS_G_X_ONLY = 8'hD9;

  // Pointer flags with W set and R clear
  localparam logic [63:0] POINTER_W = 64'h4;

  // One victim page of the test: its guest VA, GPA and the fault its walk must end in
  typedef enum int unsigned {
    CASE_GOOD,
    CASE_FINAL_NONLEAF,
    CASE_FINAL_LEAF_W,
    CASE_FINAL_L1_W,
    CASE_FINAL_L2_W,
    CASE_TABLE_NONLEAF,
    CASE_TABLE_LEAF_W,
    CASE_MID_TABLE_NONLEAF,
    CASE_HIT_G_DENY,
    CASES
  } zt_gcase_e;

  // G-stage PTE faults with reasons RSN_NONLEAF_LAST and RSN_RESERVED_ENC, on the final GPA
  // and on the implicit read of a VS page table, in Sv39 over Sv39x4 and Sv48 over Sv48x4,
  // and with vsatp Bare. Then an L1 hit whose G-stage permissions deny a load on DTLB port 1,
  // and GPA range faults that every lookup port answers at once.
  class zt_dir_gstage_faults extends zt_walk_test;
    zt_guest guest;
    logic [3:0] mode;

    virtual function string name();
      return "dir_gstage_faults";
    endfunction

    static function zt_test_base make();
      zt_dir_gstage_faults test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Each case in its own 1 GiB of VA and of GPA, so that no two share a table of either stage
    function logic [63:0] case_va(zt_gcase_e which);
      return 64'h4000_0000 * 64'(int'(which) + 1) + 64'h5000;
    endfunction

    function logic [63:0] case_gpa(zt_gcase_e which);
      return 64'h1_0000_0000 + 64'h4000_0000 * 64'(int'(which)) + 64'h7000;
    endfunction

    function logic [PPN_W-1:0] case_host(zt_gcase_e which);
      return PPN_W'(32'h60_0000 + 32'h100 * int'(which));
    endfunction

    // Reason the model must give for each case, RSN_NONE for a translation
    function zt_reason_e case_reason(zt_gcase_e which, zt_access_e access);
      unique case (which)
        CASE_FINAL_NONLEAF, CASE_TABLE_NONLEAF, CASE_MID_TABLE_NONLEAF: return RSN_NONLEAF_LAST;
        CASE_FINAL_LEAF_W, CASE_FINAL_L1_W, CASE_FINAL_L2_W, CASE_TABLE_LEAF_W:
          return RSN_RESERVED_ENC;
        CASE_HIT_G_DENY: return (access == ACC_HLVX || access == ACC_FETCH) ? RSN_NONE :
            RSN_PERMISSION;
        default: return RSN_NONE;
      endcase
    endfunction

    function bit case_implicit(zt_gcase_e which);
      return which inside {CASE_TABLE_NONLEAF, CASE_TABLE_LEAF_W, CASE_MID_TABLE_NONLEAF};
    endfunction

    // Replace the G-stage leaf that maps one page-table page of the VS stage
    function void corrupt_table(logic [63:0] va, int level, logic [63:0] pte);
      logic [PA_W-1:0] table_pte;
      logic [PA_W-1:0] gleaf;
      table_pte = world.mem.pte_addr(guest.vsatp.ppn, mode, va, level);
      gleaf = world.mem.pte_addr(guest.hgatp.ppn, mode, 64'({table_pte[PA_W-1:12], 12'd0}), 0);
      world.mem.write64(gleaf, pte);
    endfunction

    function void build_guest(int unsigned bits, zt_asid_t asid, zt_vmid_t vmid);
      zt_gcase_e which;
      mode = mode_of(bits);
      guest = new_guest(mode, mode, asid, vmid);

      // VS leaves and normal G leaves first, so that the pool map covers every table
      for (int i = 0; i < CASES; i++) begin
        which = zt_gcase_e'(i);
        world.mem.map(guest.vsatp.ppn, mode, case_va(which), case_gpa(which) >> 12, SIZE_4K,
                      FLAGS_RWX, 2'd0);
        world.mem.gmap(guest.hgatp.ppn, mode, case_gpa(which), case_host(which), SIZE_4K,
                       (which == CASE_HIT_G_DENY) ? FLAGS_G_X_ONLY : FLAGS_G_RWX, 2'd0);
      end
      world.mem.gmap_pool(guest.hgatp.ppn, mode);

      // bad G-stage PTEs on final GPAs
      world.mem.set_pte(guest.hgatp.ppn, mode, case_gpa(CASE_FINAL_NONLEAF), 0,
                        pointer_pte(case_host(CASE_FINAL_NONLEAF)));
      world.mem.set_pte(guest.hgatp.ppn, mode, case_gpa(CASE_FINAL_LEAF_W), 0,
                        leaf_pte(case_host(CASE_FINAL_LEAF_W), FLAGS_G_W_ONLY));
      world.mem.set_pte(guest.hgatp.ppn, mode, case_gpa(CASE_FINAL_L1_W), 1,
                        pointer_pte(world.mem.alloc_page()) | POINTER_W);
      world.mem.set_pte(guest.hgatp.ppn, mode, case_gpa(CASE_FINAL_L2_W), 2,
                        pointer_pte(world.mem.alloc_page()) | POINTER_W);

      // bad G-stage PTEs on VS page-table pages: the leaf table, and the table above it
      corrupt_table(case_va(CASE_TABLE_NONLEAF), 0, pointer_pte(world.mem.alloc_page()));
      corrupt_table(case_va(CASE_TABLE_LEAF_W), 0,
                    leaf_pte(world.mem.alloc_page(), FLAGS_G_W_ONLY));
      corrupt_table(case_va(CASE_MID_TABLE_NONLEAF), 1, pointer_pte(world.mem.alloc_page()));
    endfunction

    // Look a case up on DTLB port 1 to its answer, check it against the model and the
    // reason the image was built for, then on the other ports, where the scoreboard checks it
    task check_case(zt_gcase_e which, logic virt_bare, string what);
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_ref_result_t result;
      zt_fault_t seen;
      zt_reason_e reason;
      logic [63:0] va;
      logic [63:0] gpa;
      gpa = case_gpa(which);
      va = virt_bare ? gpa + 64'h18 : case_va(which) + 64'h18;
      result = expect_now(0, va, ACC_LOAD, PRIV_S, 1'b1);
      reason = case_reason(which, ACC_LOAD);
      require(result.fault.reason == reason &&
              result.fault.exc == ((reason == RSN_NONE) ? EXC_NONE : EXC_GUEST_PAGE) &&
              result.fault.implicit == (case_implicit(which) && !virt_bare),
              $sformatf("%s %s: the model gives %s, the image was built for %s", what,
                        which.name(), world.model.describe(result), reason.name()));
      if (reason != RSN_NONE && !case_implicit(which))
        require(result.fault.gpa == GPA_W'({gpa[63:12], 12'd0}),
                $sformatf("%s %s: the model gives gpa %h for a fault on gpa %h", what,
                          which.name(), result.fault.gpa, gpa));
      lookup_wait_virt(0, 1, va, ACC_LOAD, PRIV_S, 1'b1, rsp, miss);
      seen = answer_fault(rsp, miss);
      zt_info($sformatf("%s %s: port 1 load at %h gave %s (%s)", what, which.name(), va,
                        fault_text(seen), rsp.kind.name()));
      require(rsp.kind != RSP_FAULT || reason == RSN_NONE,
              $sformatf("%s %s: a walk fault answered at once on an L1 miss", what, which.name()));
      require(same_fault(seen, result.fault),
              $sformatf("%s %s: port 1 load saw %s, model %s", what, which.name(),
                        fault_text(seen), fault_text(result.fault)));

      // every other port in one cycle
      lookup(0, 0, va + 64'h8, ACC_LOAD, PRIV_S, 1'b1);
      lookup(0, 2, va + 64'h10, ACC_STORE, PRIV_S, 1'b1);
      lookup(0, ITLB_PORT, va & ~64'h3F, ACC_FETCH, PRIV_S, 1'b1);
      settle();
    endtask

    // A DTLB entry filled by HLVX of a page the G stage maps execute-only: a load on port 1
    // hits it but fails the G-stage check, so it must miss and take the walk's guest-page fault
    task check_hit_deny(string what);
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_ref_result_t result;
      zt_fault_t seen;
      logic [63:0] va;
      va = case_va(CASE_HIT_G_DENY) + 64'h40;
      lookup_wait_virt(0, 0, va, ACC_HLVX, PRIV_S, 1'b1, rsp, miss);
      lookup_wait_virt(0, 0, va + 64'h8, ACC_HLVX, PRIV_S, 1'b1, rsp, miss);
      require(rsp.kind == RSP_HIT,
              $sformatf("%s: HLVX at %h after its fill answered %s, not a hit", what, va,
                        rsp.kind.name()));
      result = expect_now(0, va, ACC_LOAD, PRIV_S, 1'b1);
      require(result.fault.exc == EXC_GUEST_PAGE && result.fault.reason == RSN_PERMISSION &&
              !result.fault.implicit,
              $sformatf("%s: the model gives %s for a load of an execute-only G page", what,
                        world.model.describe(result)));
      lookup_wait_virt(0, 1, va + 64'h10, ACC_LOAD, PRIV_S, 1'b1, rsp, miss);
      seen = answer_fault(rsp, miss);
      zt_info($sformatf("%s: port 1 load hitting the HLVX entry gave %s (%s)", what,
                        fault_text(seen), rsp.kind.name()));
      require(rsp.kind == RSP_MISS,
              $sformatf("%s: a G-stage permission failure on an L1 hit answered %s, not a miss",
                        what, rsp.kind.name()));
      require(same_fault(seen, result.fault),
              $sformatf("%s: port 1 load saw %s, model %s", what, fault_text(seen),
                        fault_text(result.fault)));
      settle();
    endtask

    // A guest-physical address out of range for hgatp, with vsatp Bare, is answered at once
    task check_range(logic [63:0] va, string what);
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      zt_ref_result_t result;
      result = expect_now(0, va, ACC_LOAD, PRIV_S, 1'b1);
      require(result.fault.exc == EXC_GUEST_PAGE && result.fault.reason == RSN_GPA_RANGE,
              $sformatf("%s: the model gives %s at %h", what, world.model.describe(result), va));
      lookup_wait_virt(0, 1, va, ACC_LOAD, PRIV_S, 1'b1, rsp, miss);
      zt_info($sformatf("%s: port 1 load at %h gave %s (%s)", what, va,
                        fault_text(answer_fault(rsp, miss)), rsp.kind.name()));
      require(rsp.kind == RSP_FAULT,
              $sformatf("%s: range fault at %h answered %s, not at once", what, va,
                        rsp.kind.name()));
      require(same_fault(answer_fault(rsp, miss), result.fault),
              $sformatf("%s: port 1 load saw %s, model %s", what,
                        fault_text(answer_fault(rsp, miss)), fault_text(result.fault)));
      lookup(0, 0, va + 64'h8, ACC_LOAD, PRIV_S, 1'b1);
      lookup(0, 1, va + 64'h10, ACC_HLVX, PRIV_U, 1'b1);
      lookup(0, 2, va + 64'h18, ACC_STORE, PRIV_S, 1'b1);
      lookup(0, ITLB_PORT, va + 64'h20, ACC_FETCH, PRIV_S, 1'b1);
      settle();
    endtask

    virtual task run();
      int unsigned widths[2] = '{39, 48};
      zt_ctx_t ctx;
      string what;
      foreach (widths[w]) begin
        build_guest(widths[w], 16'h0071 + 16'(w), 14'h0071 + 14'(w));
        what = $sformatf("%s over %s", mode_text(mode, 1'b0), mode_text(mode, 1'b1));
        use_ctx(0, guest_ctx(guest));
        wait_cycles(2);
        zt_info($sformatf("%s: bad G-stage PTEs on final GPAs and on VS page tables", what));
        for (int i = 0; i < CASES; i++)
          if (zt_gcase_e'(i) != CASE_HIT_G_DENY) check_case(zt_gcase_e'(i), 1'b0, what);
        check_hit_deny(what);

        // the same final GPAs with vsatp Bare
        ctx = guest_ctx(guest);
        ctx.vsatp = '0;
        use_ctx(0, ctx);
        wait_cycles(2);
        what = $sformatf("%s alone", mode_text(mode, 1'b1));
        zt_info($sformatf("%s: bad G-stage PTEs on GPAs looked up directly", what));
        for (int i = 0; i <= int'(CASE_FINAL_L2_W); i++) check_case(zt_gcase_e'(i), 1'b1, what);
        check_range((widths[w] == 39) ? 64'h0000_0200_0000_3000 : 64'h0004_0000_0000_3000, what);
      end
    endtask
  endclass

endpackage
