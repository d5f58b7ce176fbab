// Failed updates of shared walks

package zt_dir_svadu_faults;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_svadu_base::*;

  localparam logic [63:0] FAULT_VA = 64'h10_0000_0000;
  localparam logic [63:0] FAULT_GPA = 64'h1_0000_0000;
  localparam logic [PPN_W-1:0] FAULT_HOST = 44'h39_0000;
  localparam logic [63:0] PTE_RSW = 64'h100;

  // VS leaf with A set and D clear, X included for a fetch (D A G U X W R V)
  localparam logic [7:0] FLAGS_VS_DCLEAR = 8'h4F;

  // Trap cause of a fault for one access type, as the privileged architecture numbers them
  function automatic int unsigned trap_cause(zt_exc_e exc, zt_access_e access);
    unique case (exc)
      EXC_ACCESS: return (access == ACC_FETCH) ? 1 : (access == ACC_STORE) ? 7 : 5;
      EXC_PAGE: return (access == ACC_FETCH) ? 12 : (access == ACC_STORE) ? 15 : 13;
      EXC_GUEST_PAGE: return (access == ACC_FETCH) ? 20 : (access == ACC_STORE) ? 23 : 21;
      default: return 0;
    endcase
  endfunction

  // One access of the case and the core that makes it
  typedef struct {
    int unsigned core;
    zt_access_e kind;
    zt_fault_t expected;
    int unsigned cause;
  } zt_fault_access_t;

  // Two updates of one nested walk fail for different accesses. The VS leaf has A set and D
  // clear, and the G leaf of its table page lacks W, so a non-speculative store fails the VS
  // leaf's D update with a guest-page fault (implicit, GPA of the VS leaf PTE). The final G
  // leaf has A clear and the PMP denies its write, so a load or fetch fails that A update with
  // an access fault. Every access must get the fault of the first failed update it needed.
  virtual class zt_two_fault_test extends zt_svadu_test;
    zt_guest guest;
    logic [PA_W-1:0] vs_pte;
    logic [PA_W-1:0] table_pte;
    logic [PA_W-1:0] final_pte;

    // Map the case and deny the final G leaf's write
    function void build_case();
      logic [PPN_W-1:0] table_host;
      guest = new_guest(MODE_SV39, MODE_SV39, 16'h00B1, 14'h00B1);
      world.mem.map(guest.vsatp.ppn, MODE_SV39, FAULT_VA, PPN_W'(FAULT_GPA >> 12), SIZE_4K,
                    FLAGS_VS_DCLEAR, 2'd0);
      world.mem.gmap(guest.hgatp.ppn, MODE_SV39, FAULT_GPA, FAULT_HOST, SIZE_4K,
                     FLAGS_G_RWX_CLEAR, 2'd0);
      vs_pte = vs_leaf_pa(guest, FAULT_VA);
      table_host = vs_pte[PA_W-1:12];
      world.mem.gmap_pool(guest.hgatp.ppn, MODE_SV39);
      world.mem.gmap(guest.hgatp.ppn, MODE_SV39, {8'd0, table_host, 12'd0}, table_host, SIZE_4K,
                     FLAGS_G_RO, 2'd0);
      table_pte = g_leaf_pa(guest, {8'd0, table_host, 12'd0});
      final_pte = g_leaf_pa(guest, FAULT_GPA);
      deny_write(final_pte);
      zt_info($sformatf("VS leaf at %h, G leaf of its table at %h without W, final G leaf at %h with its write denied",
                        vs_pte, table_pte, final_pte));
    endfunction

    // Fault the specification gives each access: the store stops at the VS leaf, the others
    // at the final G leaf
    function zt_fault_access_t make_access(int unsigned core, zt_access_e kind);
      zt_fault_access_t item;
      item.core = core;
      item.kind = kind;
      item.expected = '0;
      if (kind == ACC_STORE) begin
        item.expected.exc = EXC_GUEST_PAGE;
        item.expected.reason = RSN_PERMISSION;
        item.expected.gpa = GPA_W'(vs_pte);
        item.expected.implicit = 1'b1;
      end else begin
        item.expected.exc = EXC_ACCESS;
        item.expected.reason = RSN_PMP;
      end
      item.cause = trap_cause(item.expected.exc, kind);
      return item;
    endfunction

    // Check the model's prediction of the shared walk against the faults above. The scoreboard
    // translates again at every answer, so the caller takes the model's words at once.
    function void check_model(zt_fault_access_t items[$]);
      zt_ref_access_t accesses[$];
      zt_ref_access_t access_item;
      zt_ref_result_t results[$];
      foreach (items[i]) begin
        access_item.priv = PRIV_S;
        access_item.access = items[i].kind;
        access_item.nonspec = 1'b1;
        accesses.push_back(access_item);
      end
      world.model.translate_walk(env.ctx[items[0].core], 1'b1, FAULT_VA, accesses, results);
      foreach (items[i])
        require(same_fault(results[i].fault, items[i].expected),
                $sformatf("model: %s of the shared walk gets %s, expected %s",
                          items[i].kind.name(), fault_text(results[i].fault),
                          fault_text(items[i].expected)));
      require(world.model.updates.size() == 0,
              $sformatf("model: the shared walk makes %0d updates, expected none:%s",
                        world.model.updates.size(), world.model.walk_text()));
    endfunction

    // Run one access of the case on its own port
    task automatic present(zt_fault_access_t item, int unsigned index, output zt_answer_t answer);
      access(item.core, port_of(item.kind), FAULT_VA + 64'h20 + 64'(8 * index), item.kind, PRIV_S,
             1'b1, 1'b1, answer);
    endtask

    // Present every access in one cycle, each on its own port, and check its answer
    task automatic run_case(zt_fault_access_t items[$], int unsigned walks_expected);
      zt_answer_t answers[3];
      logic [63:0] old_words[3];
      logic [63:0] model_words[3];
      logic [PA_W-1:0] ptes[3];
      longint unsigned walks_before[CORES_MAX];
      longint unsigned atomics_before[CORES_MAX];
      longint unsigned walks;
      longint unsigned made;
      bit cores_used[CORES_MAX];

      ptes = '{vs_pte, table_pte, final_pte};
      foreach (ptes[i]) old_words[i] = world.mem.read64(ptes[i]);
      foreach (items[i]) cores_used[items[i].core] = 1'b1;
      for (int c = 0; c < cfg.cores; c++) begin
        if (!cores_used[c]) continue;
        flush(c);
        counter_read(c, CNT_DEMAND_WALKS, walks_before[c]);
        atomics_before[c] = atomics(c);
      end
      check_model(items);
      foreach (ptes[i]) model_words[i] = world.model.word_after(ptes[i]);

      // present the accesses together
      fork
        if (items.size() > 0) present(items[0], 0, answers[0]);
        if (items.size() > 1) present(items[1], 1, answers[1]);
        if (items.size() > 2) present(items[2], 2, answers[2]);
      join
      for (int c = 0; c < cfg.cores; c++) if (cores_used[c]) wait_core_atomics(c);
      settle();

      // each access gets the fault of its own failed update
      foreach (items[i]) begin
        zt_info($sformatf("core %0d %s: %s, cause %0d, expected %s, cause %0d", items[i].core,
                          items[i].kind.name(), answer_text(answers[i]),
                          trap_cause(answers[i].fault.exc, items[i].kind),
                          fault_text(items[i].expected), items[i].cause));
        require(same_fault(answers[i].fault, items[i].expected),
                $sformatf("core %0d %s got %s, expected %s", items[i].core, items[i].kind.name(),
                          answer_text(answers[i]), fault_text(items[i].expected)));
        require(trap_cause(answers[i].fault.exc, items[i].kind) == items[i].cause,
                $sformatf("core %0d %s takes exception code %0d, expected %0d", items[i].core,
                          items[i].kind.name(), trap_cause(answers[i].fault.exc, items[i].kind),
                          items[i].cause));
      end

      // one walk on each core, and no atomic
      for (int c = 0; c < cfg.cores; c++) begin
        if (!cores_used[c]) continue;
        counter_read(c, CNT_DEMAND_WALKS, walks);
        walks -= walks_before[c];
        made = atomics(c) - atomics_before[c];
        zt_info($sformatf("core %0d: %0d demand walks, %0d atomics", c, walks, made));
        require(walks == walks_expected,
                $sformatf("core %0d made %0d demand walks, expected %0d", c, walks,
                          walks_expected));
        require(made == 0, $sformatf("core %0d sent %0d atomics, expected none", c, made));
      end

      // every PTE keeps its value, as the model predicts
      foreach (ptes[i]) begin
        expect_pte(ptes[i], old_words[i], $sformatf("PTE %0d after the walk", i));
        expect_pte(ptes[i], model_words[i], $sformatf("PTE %0d against the model", i));
      end
    endtask
  endclass

  // One core, one walk: a load and a non-speculative store (+with=load, the default), a fetch
  // and the store (+with=fetch), or all three (+with=both)
  class zt_dir_svadu_two_faults extends zt_two_fault_test;
    virtual function string name();
      return "dir_svadu_two_faults";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_two_faults test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      string with_access;
      zt_fault_access_t items[$];
      if (!$value$plusargs("with=%s", with_access)) with_access = "load";
      set_prefetch(1'b0);
      build_case();
      use_ctx(0, with_adue(guest_ctx(guest)));
      wait_cycles(2);
      if (with_access != "fetch") items.push_back(make_access(0, ACC_LOAD));
      if (with_access != "load") items.push_back(make_access(0, ACC_FETCH));
      items.push_back(make_access(0, ACC_STORE));
      zt_info($sformatf("%0d accesses share one walk on core 0", items.size()));
      run_case(items, 1);
    endtask
  endclass

  // The same tables with the load on core 0 and the store on core 1. Each core walks on its
  // own, so the answers must be those of the shared walk.
  class zt_dir_svadu_two_faults_cores extends zt_two_fault_test;
    virtual function string name();
      return "dir_svadu_two_faults_cores";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_two_faults_cores test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_fault_access_t items[$];
      if (cfg.cores < 2) $fatal(1, "%s needs two cores", name());
      set_prefetch(1'b0);
      build_case();
      for (int c = 0; c < 2; c++) use_ctx(c, with_adue(guest_ctx(guest)));
      wait_cycles(2);
      items.push_back(make_access(0, ACC_LOAD));
      items.push_back(make_access(1, ACC_STORE));
      run_case(items, 1);
    endtask
  endclass

  // Compare mismatches that end in one cycle. A load walks each of eight pages with A clear at
  // once, and the testbench adds a software bit to every leaf right after its read, so each
  // first atomic mismatches and the walker reads the leaf again. The memory's jitter makes some
  // of these atomics end in the same cycle at the port, and the counter check at the end of the
  // test must still find every mismatch in ATOMIC_MISMATCHES.
  class zt_dir_svadu_mismatch_overlap extends zt_svadu_test;
    virtual function string name();
      return "dir_svadu_mismatch_overlap";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_mismatch_overlap test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Mismatching atomics of one core whose R and B are both in by the same cycle as another's
    function int unsigned shared_ends(int unsigned core);
      int unsigned ends[longint unsigned];
      int unsigned shared;
      longint unsigned last;
      foreach (monitor.log[i]) begin
        if (monitor.log[i].core != core || !monitor.log[i].mismatch()) continue;
        last = (monitor.log[i].r_cycle > monitor.log[i].b_cycle) ? monitor.log[i].r_cycle :
            monitor.log[i].b_cycle;
        if (ends.exists(last)) ends[last]++;
        else ends[last] = 1;
      end
      shared = 0;
      foreach (ends[cycle]) if (ends[cycle] > 1) shared += ends[cycle];
      return shared;
    endfunction

    virtual task run();
      zt_space space;
      zt_page page;
      logic [63:0] va[$];
      int unsigned pages;
      int unsigned rounds;
      int unsigned index;
      longint unsigned mismatches_before;
      int unsigned shared;

      rounds = 16;
      void'($value$plusargs("rounds=%d", rounds));
      pages = (cfg.walk_ctx < 8) ? cfg.walk_ctx : 8;
      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h00B2);
      use_ctx(0, with_adue(plain_ctx(space), 1'b1, 1'b0), space);
      wait_cycles(2);
      for (int round = 0; round < rounds; round++) begin
        mismatches_before = mismatches(0);

        // map fresh pages and edit each leaf after its read
        va.delete();
        for (int i = 0; i < pages; i++) begin
          index = round * pages + i;
          va.push_back(region_va(3) + 64'(index) * 64'h1000);
          page = map_page(space, va[i], FAULT_HOST + 44'h100 + PPN_W'(index), SIZE_4K,
                          FLAGS_RW_CLEAR);
          env.sb.snapshot(space, page);
          edit_after_read(0, leaf_pa(space, va[i]), PTE_RSW, '0);
        end

        // queue the loads on ports 0 and 1
        for (int i = 0; i < pages; i++)
          lookup(0, i % 2, va[i] + 64'h28, ACC_LOAD, PRIV_S, 1'b0, 1'b1);
        settle();
        wait_core_atomics(0);
        require(env.axi[0].read_edits.size() == 0,
                $sformatf("round %0d: %0d leaves were never read", round,
                          env.axi[0].read_edits.size()));
        require(mismatches(0) - mismatches_before == pages,
                $sformatf("round %0d: %0d mismatches, expected %0d", round,
                          mismatches(0) - mismatches_before, pages));
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0));
      end
      shared = shared_ends(0);
      zt_info($sformatf("%0d mismatches in %0d rounds, %0d of them ended in a cycle with another",
                        mismatches(0), rounds, shared));
      require(shared != 0, "no two mismatches ended in one cycle");
    endtask
  endclass

endpackage
