// Faults of the G-stage walk for a VS leaf's write

package zt_dir_gwrite;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_svadu_base::*;
  import zt_dir_svadu_faults::*;
  import zt_dir_rewalk::*;

  // A load and a non-speculative store of VS page P share one nested Sv39 over Sv39x4 walk in
  // U mode, with both ADUE bits set. Each VS table page and the data page lie in a 1 GiB
  // G-stage region of their own, each mapped by a 1 GiB G-stage leaf, and the VMID is new, so
  // no walk-cache hit takes part. The VS leaf of P has A set and D clear, and so has the
  // G-stage leaf L that maps the VS leaf's table, so the store's update of the VS leaf needs D
  // in L first. When the memory takes the walk's read of the VS leaf, the testbench sets a
  // software bit of L, so the atomic on L mismatches and L is read again for the write. That
  // read is answered SLVERR (+case=bus_error), denied by the PMP/PMA check (+case=pmp), finds
  // V clear in L because the same edit cleared it (+case=invalid), or is answered OKAY
  // (+case=okay). The store alone needed the write, so only the store takes its fault.
  class zt_dir_gwrite extends zt_rewalk_test;
    localparam zt_vmid_t VMID = 14'h00C5;
    localparam zt_asid_t ASID = 16'h00C5;
    localparam logic [63:0] VA_P = 64'h10_0000_5000;
    localparam logic [63:0] REGION = 64'h4000_0000;
    localparam logic [63:0] GPA_P = 4 * REGION + 64'h5000;
    localparam logic [PPN_W-1:0] HOST_DATA = 44'h40_0000;
    localparam logic [63:0] PTE_RSW = 64'h100;
    localparam logic [63:0] PTE_V = 64'h1;

    // Leaf flags (D A G U X W R V)
    localparam logic [7:0] FLAGS_VS_P = 8'h5F;
    localparam logic [7:0] FLAGS_L = 8'h57;

    string kind;
    logic [PPN_W-1:0] host[3];
    logic [PA_W-1:0] vs_pte;
    logic [PA_W-1:0] l_pte;
    logic [63:0] vs_gpa;

    virtual function string name();
      return "dir_gwrite";
    endfunction

    static function zt_test_base make();
      zt_dir_gwrite test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // GPA of VS table j, in G-stage region j + 1, which maps the host region of the pool
    function logic [63:0] table_gpa(int unsigned j);
      return 64'(j + 1) * REGION + {34'd0, host[j][17:0], 12'd0};
    endfunction

    function logic [PPN_W-1:0] region_host(logic [PPN_W-1:0] ppn);
      return {ppn[PPN_W-1:18], 18'd0};
    endfunction

    // Build the VS tables, the G-stage leaves and the context
    function zt_ctx_t build_case(zt_hgatp_t hgatp);
      zt_ctx_t ctx;
      logic [63:0] pte;
      for (int j = 0; j < 3; j++) host[j] = world.mem.alloc_page();
      for (int j = 0; j < 3; j++) begin
        pte = (j == 2) ? leaf_pte(PPN_W'(GPA_P >> 12), FLAGS_VS_P) :
            pointer_pte(PPN_W'(table_gpa(j + 1) >> 12));
        world.mem.write64({host[j], 12'd0} + PA_W'({table_index(VA_P, 2 - j, 3, 1'b0), 3'd0}),
                          pte);
        world.mem.gmap(hgatp.ppn, MODE_SV39, table_gpa(j), region_host(host[j]), SIZE_1G,
                       (j == 2) ? FLAGS_L : FLAGS_G_RW, 2'd0);
      end
      world.mem.gmap(hgatp.ppn, MODE_SV39, GPA_P, HOST_DATA, SIZE_1G, FLAGS_G_RWX, 2'd0);
      vs_pte = {host[2], 12'd0} + PA_W'({table_index(VA_P, 0, 3, 1'b0), 3'd0});
      vs_gpa = table_gpa(2) + 64'({table_index(VA_P, 0, 3, 1'b0), 3'd0});
      l_pte = world.mem.pte_addr(hgatp.ppn, MODE_SV39, table_gpa(2), 2);

      ctx = '0;
      ctx.vsatp.mode = MODE_SV39;
      ctx.vsatp.asid = ASID;
      ctx.vsatp.ppn = PPN_W'(table_gpa(0) >> 12);
      ctx.hgatp = hgatp;
      ctx.menv_pbmte = 1'b1;
      ctx.henv_pbmte = 1'b1;
      return with_adue(ctx);
    endfunction

    // Answer the specification gives the store
    function zt_fault_t store_fault();
      unique case (kind)
        "bus_error": return make_fault(EXC_ACCESS, RSN_BUS_ERROR);
        "pmp": return make_fault(EXC_ACCESS, RSN_PMP);
        "invalid": begin
          zt_fault_t fault;
          fault = make_fault(EXC_GUEST_PAGE, RSN_INVALID);
          fault.gpa = GPA_W'(vs_gpa);
          fault.implicit = 1'b1;
          return fault;
        end
        default: return make_fault(EXC_NONE, RSN_NONE);
      endcase
    endfunction

    // Compare one answer with the model's, and the model's with the specification's
    function void check_answer(string what, zt_access_e access, zt_answer_t answer,
                               zt_ref_result_t model, zt_fault_t spec, int unsigned cause);
      require(!model.nonspec && same_fault(model.fault, spec) &&
              (spec.exc != EXC_NONE || model.pa[PA_W-1:12] == HOST_DATA + 44'h5),
              $sformatf("model: %s gets %s, expected %s", what, world.model.describe(model),
                        (spec.exc == EXC_NONE) ? $sformatf("ppn %h", HOST_DATA + 44'h5) :
                        fault_text(spec)));
      if (model.fault.exc == EXC_NONE) expect_translation(what, answer, model.pa[PA_W-1:12]);
      else expect_fault(what, access, answer, model.fault, cause);
      require(!answer.nonspec_seen, $sformatf("%s was answered retry once non-speculative",
                                              what));
    endfunction

    virtual task run();
      zt_hgatp_t hgatp;
      zt_ar_edit_t edit;
      zt_answer_t load;
      zt_answer_t store;
      zt_ref_access_t item;
      zt_ref_access_t accesses[$];
      zt_ref_result_t results[$];
      zt_atomic first;
      logic [63:0] l_before;
      logic [63:0] vs_before;
      logic [63:0] l_edited;
      longint unsigned walks_before;
      longint unsigned walks;
      longint unsigned atomics_before;
      longint unsigned rereads_before;
      longint unsigned denials_before;
      bit okay;

      if (!$value$plusargs("case=%s", kind)) kind = "okay";
      if (kind != "bus_error" && kind != "pmp" && kind != "invalid" && kind != "okay")
        $fatal(1, "%s: unknown +case=%s", name(), kind);
      okay = (kind == "okay");
      set_prefetch(1'b0);

      // map the case and arm the edit of L
      hgatp = world.mem.new_groot(MODE_SV39, VMID);
      use_ctx(0, build_case(hgatp));
      l_before = world.mem.read64(l_pte);
      vs_before = world.mem.read64(vs_pte);
      l_edited = (l_before | PTE_RSW) & ~((kind == "invalid") ? PTE_V : 64'h0);
      edit = '0;
      edit.trigger = vs_pte;
      edit.pa = l_pte;
      edit.set = PTE_RSW;
      edit.clear = (kind == "invalid") ? PTE_V : 64'h0;
      env.axi[0].ar_edits.push_back(edit);
      if (kind == "bus_error") world.mem.add_reread_error(l_pte, l_pte + 7, AXI_RESP_SLVERR);
      if (kind == "pmp") world.mem.add_reread_deny(l_pte, l_pte + 7);
      wait_cycles(2);
      zt_info($sformatf("case %s: VS leaf at %h is %h (GPA %h), G leaf L at %h is %h, set to %h at the read of the VS leaf",
                        kind, vs_pte, vs_before, vs_gpa, l_pte, l_before, l_edited));

      // the load and the store in one cycle
      counter_read(0, CNT_DEMAND_WALKS, walks_before);
      atomics_before = atomics(0);
      rereads_before = env.axi[0].rereads;
      denials_before = env.pmp[0].reread_denials;
      fork
        access(0, 0, VA_P + 64'h10, ACC_LOAD, PRIV_U, 1'b1, 1'b1, load);
        access(0, 2, VA_P + 64'h18, ACC_STORE, PRIV_U, 1'b1, 1'b1, store);
      join
      wait_core_atomics(0);
      settle();

      // the edit landed between the read of the VS leaf and the atomic on L, which mismatched
      require(env.axi[0].ar_edits.size() == 0 && env.axi[0].ar_edits_made.size() == 1,
              "the walk never read the VS leaf, so L was not edited");
      if (env.axi[0].ar_edits_made.size() == 0) return;
      edit = env.axi[0].ar_edits_made[0];
      first = null;
      foreach (monitor.log[i])
        if (monitor.log[i].core == 0 && monitor.log[i].addr[PA_W-1:3] == l_pte[PA_W-1:3]) begin
          first = monitor.log[i];
          break;
        end
      require(first != null, "no atomic on L");
      if (first == null) return;
      zt_info($sformatf("L edited at cycle %0d, %s", edit.cycle, first.text()));
      require(first.aw_cycle > edit.cycle && first.mismatch(),
              $sformatf("the first atomic on L did not mismatch after the edit at cycle %0d: %s",
                        edit.cycle, first.text()));
      if (kind == "pmp")
        require(env.pmp[0].reread_denials - denials_before == 1 &&
                env.axi[0].rereads == rereads_before,
                $sformatf("L read again %0d times, %0d of its checks denied, expected one denied",
                          env.axi[0].rereads - rereads_before,
                          env.pmp[0].reread_denials - denials_before));
      else
        require(env.axi[0].rereads - rereads_before == 1,
                $sformatf("L read again %0d times after the mismatch, expected once",
                          env.axi[0].rereads - rereads_before));

      // the model's shared walk on the tables the walk read, with the atomic on L compared
      // with L as it is now. The bits that this walk's own atomics set are left out, because
      // the walk found them clear.
      item.priv = PRIV_U;
      item.nonspec = 1'b1;
      item.access = ACC_LOAD;
      accesses.push_back(item);
      item.access = ACC_STORE;
      accesses.push_back(item);
      world.model.compare_now = 1'b1;
      world.model.without_updates = 1'b1;
      world.model.translate_walk_at(env.ctx[0], 1'b1, VA_P, accesses, longint'(edit.version),
                                    results);
      world.model.compare_now = 1'b0;
      world.model.without_updates = 1'b0;
      zt_info($sformatf("model read%s", world.model.walk_text()));
      check_answer("load of P", ACC_LOAD, load, results[0], make_fault(EXC_NONE, RSN_NONE), 0);
      check_answer("store to P", ACC_STORE, store, results[1], store_fault(),
                   trap_cause(store_fault().exc, ACC_STORE));

      // one walk, and D in L and the VS leaf only when the read again was answered
      counter_read(0, CNT_DEMAND_WALKS, walks);
      require(walks - walks_before == 1,
              $sformatf("%0d demand walks, expected one shared walk", walks - walks_before));
      require(atomics(0) - atomics_before == (okay ? 3 : 1),
              $sformatf("%0d atomics, expected %0d", atomics(0) - atomics_before, okay ? 3 : 1));
      expect_pte(l_pte, okay ? (l_edited | PTE_D) : l_edited, "L");
      expect_pte(vs_pte, okay ? (vs_before | PTE_D) : vs_before, "VS leaf");
      expect_pte(l_pte, world.model.word_after(l_pte), "L against the model");
      expect_pte(vs_pte, world.model.word_after(vs_pte), "VS leaf against the model");
    endtask
  endclass

endpackage
