// Mixed first-stage and G-stage edits

package zt_dir_mixed;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;

  // A guest load walks while both stages of its page are edited without a fence. The VS leaf
  // is moved to another guest-physical page and the G-stage leaf of the old one to another host
  // page, both in the cycle in which the walk's read of the old VS leaf returns, so the walk
  // meets the old VS leaf and the new G-stage leaf. Its answer is neither the old translation
  // nor the new one. The answer must not be a fault, because a walk that faults after a
  // walk-cache hit is walked again and would then read the new VS leaf. The test requires that
  // answer, that the scoreboard accepted it as a mix, that the scoreboard refuses answers that
  // no combination gives, and every old answer once HFENCE.VVMA and HFENCE.GVMA are done.
  class zt_dir_mixed_stages extends zt_walk_test;
    localparam logic [63:0] VA = 64'h4020_3000;
    localparam logic [63:0] GPA = 64'h8060_5000;
    localparam logic [63:0] NEW_GPA = 64'h8060_6000;
    localparam logic [PPN_W-1:0] HOST_PPN = 44'h33_0123;
    localparam logic [PPN_W-1:0] MOVED_PPN = 44'h33_0456;
    localparam logic [PPN_W-1:0] NEW_PPN = 44'h33_0789;

    zt_guest guest;
    zt_ctx_t ctx;

    virtual function string name();
      return "dir_mixed_stages";
    endfunction

    static function zt_test_base make();
      zt_dir_mixed_stages test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function void build();
      guest = new_guest(MODE_SV39, MODE_SV39, 16'h0042, 14'h0042);
      world.mem.map(guest.vsatp.ppn, MODE_SV39, VA, GPA[55:12], SIZE_4K, FLAGS_RW, 2'd0);
      world.mem.gmap(guest.hgatp.ppn, MODE_SV39, GPA, HOST_PPN, SIZE_4K, FLAGS_G_RW, 2'd0);
      world.mem.gmap(guest.hgatp.ppn, MODE_SV39, NEW_GPA, NEW_PPN, SIZE_4K, FLAGS_G_RW, 2'd0);
      gmap_pool_2m(guest);
      ctx = guest_ctx(guest);
      use_ctx(0, ctx);
    endfunction

    function zt_lookup probe();
      zt_lookup lookup;
      lookup = new();
      lookup.core = 0;
      lookup.port = 0;
      lookup.req = '0;
      lookup.req.valid = 1'b1;
      lookup.req.va = VA;
      lookup.req.access = ACC_LOAD;
      lookup.req.priv = PRIV_S;
      lookup.req.virt = 1'b1;
      lookup.ctx = ctx;
      lookup.cycle = zt_cycle;
      return lookup;
    endfunction

    function zt_outcome_t fault_outcome(zt_exc_e exc, zt_reason_e reason);
      zt_outcome_t outcome;
      outcome = '0;
      outcome.fault = 1'b1;
      outcome.exc = exc;
      outcome.reason = reason;
      outcome.gpa = (exc == EXC_GUEST_PAGE) ? GPA_W'(GPA) : '0;
      return outcome;
    endfunction

    function zt_outcome_t page_outcome(logic [PPN_W-1:0] ppn);
      zt_outcome_t outcome;
      outcome = '0;
      outcome.pa = {ppn, VA[11:0]};
      return outcome;
    endfunction

    // Ask the scoreboard how it takes an answer to the probe lookup, without checking one
    function void expect_judge(zt_outcome_t answer, zt_accept_e want, string what);
      zt_accept_e seen;
      seen = env.sb.judge(probe(), answer, 1'b0);
      zt_info($sformatf("%s: %s judged %s", what, env.sb.outcome_text(answer), seen.name()));
      require(seen == want, $sformatf("%s: scoreboard judged %s as %s, expected %s", what,
                                      env.sb.outcome_text(answer), seen.name(), want.name()));
    endfunction

    // Move the VS leaf, then the G-stage leaf of its old page, each recorded first
    function void edit_both();
      env.sb.snapshot_va(ctx, 1'b1, VA, 64'h1000, env.sb.next_seq());
      world.mem.map(guest.vsatp.ppn, MODE_SV39, VA, NEW_GPA[55:12], SIZE_4K, FLAGS_RW, 2'd0);
      env.sb.snapshot_va(ctx, 1'b1, VA, 64'h1000, env.sb.next_seq(), 1'b1, GPA, 64'h1000);
      world.mem.gmap(guest.hgatp.ppn, MODE_SV39, GPA, MOVED_PPN, SIZE_4K, FLAGS_G_RW, 2'd0);
    endfunction

    virtual task run();
      logic [PA_W-1:0] vs_leaf;
      logic [PA_W-1:0] g_leaf;
      logic [PA_W-1:0] addr;
      longint unsigned edited_at;
      longint unsigned g_leaf_at;
      longint unsigned mixed_before;
      longint unsigned count;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;

      // the table pool sits at its own address in the G stage
      vs_leaf = world.mem.pte_addr(guest.vsatp.ppn, MODE_SV39, VA, 0);
      g_leaf = world.mem.pte_addr(guest.hgatp.ppn, MODE_SV39, GPA, 0);
      zt_info($sformatf("VS leaf at %h, G-stage leaf at %h", vs_leaf, g_leaf));

      // walk and edit both stages as the old VS leaf returns
      mixed_before = env.sb.mixed_accepted;
      edited_at = 0;
      g_leaf_at = 0;
      do begin
        count = env.answers[0][0];
        lookup(0, 0, VA, ACC_LOAD, PRIV_S, 1'b1);
        while (env.answers[0][0] == count) wait_cycles(1);
        rsp = env.answered[0][0];
      end while (rsp.kind == RSP_RETRY);
      require(rsp.kind == RSP_MISS, $sformatf("first lookup answered %s, expected a miss",
                                              rsp.kind.name()));
      while (env.sb.tag_open[0][0][rsp.tag]) begin
        if (env.vif.mem_ptw_rvalid[0] && env.vif.ptw_mem_rready[0]) begin
          addr = env.axi[0].addr[env.vif.mem_ptw_r[0].id];
          if (addr == vs_leaf && edited_at == 0) begin
            edit_both();
            edited_at = zt_cycle;
            zt_info("old VS leaf returned, both stages edited");
          end
          if (addr == g_leaf) g_leaf_at = zt_cycle;
        end
        wait_cycles(1);
      end
      miss = env.last_miss_rsp[0][0];
      require(edited_at != 0, "the walk never read the VS leaf");
      require(g_leaf_at > edited_at, "the walk read no G-stage leaf after the edits");
      require(miss.fault.exc == EXC_NONE && miss.ppn == MOVED_PPN,
              $sformatf("miss answered page %h (%s), expected the mix's page %h", miss.ppn,
                        fault_text(miss.fault), MOVED_PPN));
      require(env.sb.mixed_accepted == mixed_before + 1,
              $sformatf("scoreboard accepted %0d answers as a mix, expected 1",
                        env.sb.mixed_accepted - mixed_before));

      // every combination of the two stages, and nothing else, before the fences
      expect_judge(page_outcome(NEW_PPN), ACCEPT_NOW, "new VS leaf");
      expect_judge(page_outcome(HOST_PPN), ACCEPT_OLD, "old VS and G-stage leaves");
      expect_judge(page_outcome(MOVED_PPN), ACCEPT_MIXED, "old VS leaf, new G-stage leaf");
      expect_judge(page_outcome(HOST_PPN + 1), ACCEPT_NONE, "another page");
      expect_judge(fault_outcome(EXC_GUEST_PAGE, RSN_INVALID), ACCEPT_NONE, "G-stage fault");
      expect_judge(fault_outcome(EXC_PAGE, RSN_PERMISSION), ACCEPT_NONE, "VS permission fault");

      // no old VS leaf once HFENCE.VVMA is done, judged before the scoreboard drops its records
      fence_wait(0, make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b1, VA, 1'b1, guest.vsatp.asid, 1'b1,
                               guest.hgatp.vmid));
      wait_cycles(1);
      expect_judge(page_outcome(NEW_PPN), ACCEPT_NOW, "new VS leaf, VS fenced");
      expect_judge(page_outcome(HOST_PPN), ACCEPT_NONE, "old leaves, VS fenced");
      expect_judge(page_outcome(MOVED_PPN), ACCEPT_NONE,
                   "old VS leaf, new G-stage leaf, VS fenced");

      // only the current tables once HFENCE.GVMA is done too
      fence_wait(0, make_fence(FENCE_HFENCE_GVMA, 1'b0, 1'b1, GPA, 1'b0, '0, 1'b1,
                               guest.hgatp.vmid));
      wait_cycles(1);
      expect_judge(page_outcome(NEW_PPN), ACCEPT_NOW, "new VS leaf, fenced");
      expect_judge(page_outcome(HOST_PPN), ACCEPT_NONE, "old leaves, fenced");
      expect_judge(page_outcome(MOVED_PPN), ACCEPT_NONE, "old VS leaf, new G-stage leaf, fenced");
      lookup_wait_virt(0, 0, VA, ACC_LOAD, PRIV_S, 1'b1, rsp, miss);
      require(answer_page(rsp, miss) == NEW_PPN,
              $sformatf("lookup after the fences answered page %h (%s), expected %h",
                        answer_page(rsp, miss), rsp.kind.name(), NEW_PPN));
      settle();
    endtask
  endclass

endpackage
