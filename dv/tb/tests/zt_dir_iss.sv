// Directed tests of simulator cross-check differences

package zt_dir_iss;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;

  // Guest-physical addresses with bits above 49 set do not fit fault.gpa, so the range fault
  // reports gpa 0 and the core writes htval 0
  class zt_dir_iss_wide_gpa extends zt_dir_test;
    virtual function string name();
      return "dir_iss_wide_gpa";
    endfunction

    static function zt_test_base make();
      zt_dir_iss_wide_gpa test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Check the model's range fault for a load and a store, then look the address up on
    // every L1 port kind, where the scoreboard compares the cluster's gpa with the model's
    task expect_range_fault(zt_ctx_t ctx, logic [63:0] va, logic [GPA_W-1:0] gpa,
                            bit implicit, string what);
      zt_ref_result_t result;
      zt_access_e accesses[2];
      accesses = '{ACC_LOAD, ACC_STORE};
      use_ctx(0, ctx);
      wait_cycles(2);
      foreach (accesses[i]) begin
        result = expect_now(0, va, accesses[i], PRIV_S, 1'b1);
        zt_info($sformatf("%s: %s at va %h gives %s", what, accesses[i].name(), va,
                          world.model.describe(result)));
        require(result.fault.exc == EXC_GUEST_PAGE && result.fault.reason == RSN_GPA_RANGE &&
                result.fault.gpa == gpa && result.fault.implicit == implicit,
                $sformatf("%s: %s: the model gives %s, the specification a range fault at gpa %h",
                          what, accesses[i].name(), world.model.describe(result), gpa));
      end
      lookup(0, 0, va, ACC_LOAD, PRIV_S, 1'b1);
      lookup(0, 2, va, ACC_STORE, PRIV_S, 1'b1);
      lookup(0, ITLB_PORT, va, ACC_FETCH, PRIV_S, 1'b1);
      settle();
    endtask

    virtual task run();
      zt_satp_t vsatp;
      zt_hgatp_t hgatp;
      zt_hgatp_t hgatp39;
      zt_ctx_t ctx;
      vsatp = world.mem.new_root(MODE_SV48, 16'h0031);
      hgatp = world.mem.new_groot(MODE_SV48, 14'h0031);
      hgatp39 = world.mem.new_groot(MODE_SV39, 14'h0033);

      // first-stage leaf and pointer whose PPN bits 43 to 38 are set
      world.mem.map(vsatp.ppn, MODE_SV48, 64'h1000_0000, 44'h100_0009_0002, SIZE_4K, FLAGS_RWX,
                    2'd0);
      world.mem.map(vsatp.ppn, MODE_SV48, 64'h1000_1000, 44'h9_0003, SIZE_4K, FLAGS_RWX, 2'd0);
      world.mem.set_pte(vsatp.ppn, MODE_SV48, 64'h1020_0000, 1,
                        pointer_pte(44'h100_0000_0000));
      world.mem.gmap(hgatp.ppn, MODE_SV48, 64'h9000_3000, 44'h9_0003, SIZE_4K, FLAGS_G_RWX,
                     2'd0);
      world.mem.gmap_pool(hgatp.ppn, MODE_SV48);

      ctx = '0;
      ctx.hgatp = hgatp;
      ctx.menv_pbmte = 1'b1;
      ctx.henv_pbmte = 1'b1;

      // V=1 with vsatp Bare, where the VA is the guest-physical address
      expect_range_fault(ctx, 64'h0004_0000_1234_5000, '0, 1'b0, "G stage only, bit 50");
      expect_range_fault(ctx, 64'hFFFF_8000_1234_5678, '0, 1'b0, "G stage only, bits 63 to 47");

      // Sv39x4 range fault on a GPA that fits keeps its page base
      ctx.hgatp = hgatp39;
      expect_range_fault(ctx, 64'h0000_0200_1234_5678, 50'h0_0200_1234_5000, 1'b0,
                         "G stage only, bit 41");
      ctx.hgatp = hgatp;

      // nested, with a final GPA and a first-stage table address above bit 49
      ctx.vsatp = vsatp;
      expect_range_fault(ctx, 64'h1000_0008, '0, 1'b0, "nested, final GPA");
      expect_range_fault(ctx, 64'h1020_5000, '0, 1'b1, "nested, first-stage table");

      // check that an in-range neighbour still translates
      lookup(0, 0, 64'h1000_1008, ACC_LOAD, PRIV_S, 1'b1);
      settle();
    endtask
  endclass

  // Implicit reads of first-stage tables through an execute-only G-stage leaf, where
  // neither MXR bit may let the read pass
  class zt_dir_iss_implicit_mxr extends zt_dir_test;
    virtual function string name();
      return "dir_iss_implicit_mxr";
    endfunction

    static function zt_test_base make();
      zt_dir_iss_implicit_mxr test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_satp_t vsatp;
      zt_hgatp_t hgatp;
      zt_ctx_t ctx;
      zt_ref_result_t result;
      logic [PA_W-1:0] pte_gpa;
      logic [PA_W-1:0] gleaf_pa;
      logic [63:0] va;
      vsatp = world.mem.new_root(MODE_SV39, 16'h0032);
      hgatp = world.mem.new_groot(MODE_SV39, 14'h0032);

      // first-stage leaves in their own table, over G-stage RWX pages
      for (int i = 0; i < 4; i++) begin
        va = 64'h3120_0000 + 64'(i) * 64'h1000;
        world.mem.map(vsatp.ppn, MODE_SV39, va, PPN_W'(32'h3_1200 + i), SIZE_4K, FLAGS_RWX, 2'd0);
        world.mem.gmap(hgatp.ppn, MODE_SV39, {20'd0, 32'h3_1200 + i, 12'd0},
                       PPN_W'(32'h9_0312 + i), SIZE_4K, FLAGS_G_RWX, 2'd0);
      end
      world.mem.gmap_pool(hgatp.ppn, MODE_SV39);

      // make the G-stage leaf of that table execute-only with U
      pte_gpa = world.mem.pte_addr(vsatp.ppn, MODE_SV39, 64'h3120_0000, 0);
      gleaf_pa = world.mem.pte_addr(hgatp.ppn, MODE_SV39, 64'(pte_gpa), 0);
      world.mem.write64(gleaf_pa, (world.mem.read64(gleaf_pa) | 64'h08) & ~64'h06);

      ctx = '0;
      ctx.vsatp = vsatp;
      ctx.hgatp = hgatp;
      ctx.menv_pbmte = 1'b1;
      ctx.henv_pbmte = 1'b1;

      // MXR clear: an implicit guest-page fault on the PTE's own address
      use_ctx(0, ctx);
      wait_cycles(2);
      result = expect_now(0, 64'h3120_0000, ACC_LOAD, PRIV_S, 1'b1);
      require(result.fault.exc == EXC_GUEST_PAGE && result.fault.reason == RSN_PERMISSION &&
              result.fault.implicit && result.fault.gpa == GPA_W'(pte_gpa),
              $sformatf("MXR clear: the model gives %s", world.model.describe(result)));
      lookup(0, 0, 64'h3120_0008, ACC_LOAD, PRIV_S, 1'b1);
      lookup(0, 2, 64'h3120_1008, ACC_STORE, PRIV_S, 1'b1);
      lookup(0, ITLB_PORT, 64'h3120_2000, ACC_FETCH, PRIV_S, 1'b1);
      settle();

      // sstatus.MXR set: still the implicit guest-page fault
      ctx.mxr = 1'b1;
      use_ctx(0, ctx);
      wait_cycles(2);
      result = expect_now(0, 64'h3120_0000, ACC_LOAD, PRIV_S, 1'b1);
      require(result.fault.exc == EXC_GUEST_PAGE && result.fault.implicit,
              $sformatf("sstatus.MXR set: the model gives %s", world.model.describe(result)));
      lookup(0, 0, 64'h3120_0010, ACC_LOAD, PRIV_S, 1'b1);
      lookup(0, 1, 64'h3120_3010, ACC_LOAD, PRIV_U, 1'b1);
      lookup(0, 2, 64'h3120_1010, ACC_STORE, PRIV_S, 1'b1);
      lookup(0, ITLB_PORT, 64'h3120_2040, ACC_FETCH, PRIV_S, 1'b1);
      settle();

      // vsstatus.MXR alone never applies to the G stage
      ctx.mxr = 1'b0;
      ctx.vmxr = 1'b1;
      use_ctx(0, ctx);
      wait_cycles(2);
      result = expect_now(0, 64'h3120_0000, ACC_LOAD, PRIV_S, 1'b1);
      require(result.fault.exc == EXC_GUEST_PAGE && result.fault.implicit,
              $sformatf("vsstatus.MXR set: the model gives %s", world.model.describe(result)));
      lookup(0, 0, 64'h3120_0018, ACC_LOAD, PRIV_S, 1'b1);
      settle();
    endtask
  endclass

endpackage
