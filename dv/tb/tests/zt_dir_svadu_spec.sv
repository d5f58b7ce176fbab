// Speculative stores in shared walks

package zt_dir_svadu_spec;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_svadu_base::*;
  import zt_dir_svadu_faults::trap_cause;

  localparam logic [63:0] SPEC_VA = 64'h20_0000_0000;
  localparam logic [63:0] SPEC_GPA = 64'h1_4000_0000;
  localparam logic [PPN_W-1:0] SPEC_HOST = 44'h3A_0000;
  localparam int unsigned STORE_PORT = 2;

  // One store of the pair and its answers
  typedef struct {
    logic nonspec;
    logic [63:0] va;
    bit expect_retry;
    zt_fault_t expected;
    zt_answer_t answer;
  } zt_spec_store_t;

  // A speculative and a non-speculative store to one page, presented on the store port in
  // consecutive cycles. With A/D update on they take two DTLB miss-queue entries and share one
  // L2 MSHR and one walk. The VS leaf has A and D clear. With +case=set the final G leaf has A
  // and D clear, and the non-speculative store's atomics set both bits in both leaves, so the
  // speculative store must get the translation from the walk's result. With +case=denied the
  // final G leaf has A set and D clear, and the PMP denies its write: the non-speculative store
  // gets an access fault, and the speculative store finds D clear in the G stage and gets a miss
  // response with nonspec 1. Presented again, it fails the same D update. Each case runs with
  // either store first, on a page of its own.
  class zt_dir_svadu_spec_shared extends zt_svadu_test;
    zt_guest guest;
    bit denied;

    virtual function string name();
      return "dir_svadu_spec_shared";
    endfunction

    static function zt_test_base make();
      zt_dir_svadu_spec_shared test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function logic [63:0] page_va(int unsigned index);
      return SPEC_VA + 64'(index) * 64'h1000;
    endfunction

    function logic [63:0] page_gpa(int unsigned index);
      return SPEC_GPA + 64'(index) * 64'h1000;
    endfunction

    // Map the pages of both rounds, then the table pool
    function void build_pages();
      logic [7:0] g_flags;
      g_flags = denied ? FLAGS_G_RWX_DCLEAR : FLAGS_G_RWX_CLEAR;
      guest = new_guest(MODE_SV39, MODE_SV39, 16'h00C1, 14'h00C1);
      for (int i = 0; i < 2; i++) begin
        world.mem.map(guest.vsatp.ppn, MODE_SV39, page_va(i), PPN_W'(page_gpa(i) >> 12), SIZE_4K,
                      FLAGS_RW_CLEAR, 2'd0);
        world.mem.gmap(guest.hgatp.ppn, MODE_SV39, page_gpa(i), SPEC_HOST + PPN_W'(i), SIZE_4K,
                       g_flags, 2'd0);
      end
      world.mem.gmap_pool(guest.hgatp.ppn, MODE_SV39);
      if (denied)
        for (int i = 0; i < 2; i++) deny_write(g_leaf_pa(guest, page_gpa(i)));
    endfunction

    function zt_spec_store_t make_store(int unsigned index, logic nonspec, int unsigned slot);
      zt_spec_store_t store;
      store.nonspec = nonspec;
      store.va = page_va(index) + 64'h40 + 64'(8 * slot);
      store.expect_retry = denied && !nonspec;
      store.expected = '0;
      store.expected.exc = EXC_NONE;
      store.expected.reason = RSN_NONE;
      if (denied) begin
        store.expected.exc = EXC_ACCESS;
        store.expected.reason = RSN_PMP;
      end
      store.answer.nonspec_seen = 1'b0;
      store.answer.nonspec_by_miss = 1'b0;
      return store;
    endfunction

    function string store_name(zt_spec_store_t store);
      return store.nonspec ? "non-speculative store" : "speculative store";
    endfunction

    // Check the model's answers for the shared walk against those of the case
    function void check_model(zt_spec_store_t stores[2]);
      zt_ref_access_t accesses[$];
      zt_ref_access_t item;
      zt_ref_result_t results[$];
      bit expect_nonspec;
      logic [PPN_W-1:0] host;
      host = SPEC_HOST + PPN_W'((stores[0].va - SPEC_VA) >> 12);
      foreach (stores[i]) begin
        item.priv = PRIV_S;
        item.access = ACC_STORE;
        item.nonspec = stores[i].nonspec;
        accesses.push_back(item);
      end
      world.model.translate_walk(env.ctx[0], 1'b1, stores[0].va, accesses, results);
      foreach (stores[i]) begin
        expect_nonspec = stores[i].expect_retry;
        require(results[i].nonspec == expect_nonspec &&
                (expect_nonspec || same_fault(results[i].fault, stores[i].expected)) &&
                (expect_nonspec || denied || results[i].pa[PA_W-1:12] == host),
                $sformatf("model: %s of the shared walk gets %s, expected %s", store_name(stores[i]),
                          world.model.describe(results[i]),
                          expect_nonspec ? "retry non-speculative" : fault_text(stores[i].expected)));
      end
    endfunction

    // Present both stores on the store port and follow each to its last answer. Lookups of one
    // port are answered in the order presented, and the LSU driver presents a store sent back
    // non-speculative again.
    task automatic present_pair(ref zt_spec_store_t stores[2]);
      int unsigned order[$];
      int unsigned tags[2];
      bit waiting_miss[2];
      bit done[2];
      longint unsigned count;
      longint unsigned limit;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      int unsigned index;

      count = env.answers[0][STORE_PORT];
      limit = zt_cycle + cfg.watchdog;
      foreach (stores[i]) begin
        lookup(0, STORE_PORT, stores[i].va, ACC_STORE, PRIV_S, 1'b1, stores[i].nonspec);
        order.push_back(i);
        stores[i].answer.taken = zt_cycle;
        stores[i].answer.fault = '0;
        stores[i].answer.fault.exc = EXC_NONE;
        stores[i].answer.fault.reason = RSN_NONE;
        stores[i].answer.ppn = '1;
        waiting_miss[i] = 1'b0;
        done[i] = 1'b0;
      end
      while (!(done[0] && done[1])) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: the store pair is not answered");
        wait_cycles(1);

        // lookup answers
        if (env.answers[0][STORE_PORT] > count + 1)
          zt_error($sformatf("%0d answers on the store port in one cycle",
                             env.answers[0][STORE_PORT] - count));
        if (env.answers[0][STORE_PORT] != count) begin
          count = env.answers[0][STORE_PORT];
          rsp = env.answered[0][STORE_PORT];
          if (order.size() == 0) begin
            zt_error($sformatf("%s on the store port with no store of the pair waiting",
                               rsp.kind.name()));
          end else begin
            index = order.pop_front();
            stores[index].answer.kind = rsp.kind;
            stores[index].answer.done = zt_cycle;
            zt_info($sformatf("%s: %s", store_name(stores[index]), rsp.kind.name()));
            unique case (rsp.kind)
              RSP_RETRY: order.push_back(index);
              RSP_NONSPEC: begin
                stores[index].answer.nonspec_seen = 1'b1;
                order.push_back(index);
              end
              RSP_HIT: begin
                stores[index].answer.ppn = rsp.pa[PA_W-1:12];
                done[index] = 1'b1;
              end
              RSP_FAULT: begin
                stores[index].answer.fault = rsp.fault;
                done[index] = 1'b1;
              end
              default: begin
                tags[index] = rsp.tag;
                waiting_miss[index] = 1'b1;
              end
            endcase
          end
        end

        // miss responses
        foreach (stores[i]) begin
          if (!waiting_miss[i] || env.sb.tag_open[0][0][tags[i]]) continue;
          waiting_miss[i] = 1'b0;
          miss = monitor.miss[0][0][tags[i]];
          stores[i].answer.done = monitor.miss_cycle[0][0][tags[i]];
          zt_info($sformatf("%s: miss response tag %0d nonspec %0d ppn %h %s", store_name(stores[i]),
                            tags[i], miss.nonspec, miss.ppn, fault_text(miss.fault)));
          if (miss.nonspec) begin
            if (!stores[i].answer.nonspec_seen) stores[i].answer.nonspec_by_miss = 1'b1;
            stores[i].answer.nonspec_seen = 1'b1;
            order.push_back(i);
            continue;
          end
          stores[i].answer.fault = miss.fault;
          if (miss.fault.exc == EXC_NONE) stores[i].answer.ppn = miss.ppn;
          done[i] = 1'b1;
        end
      end
    endtask

    // One round: both stores to one page, in the order given
    task automatic run_round(int unsigned index, bit speculative_first);
      zt_spec_store_t stores[2];
      logic [PA_W-1:0] ptes[3];
      logic [63:0] old_words[3];
      logic [63:0] model_words[3];
      longint unsigned walks_before;
      longint unsigned walks;
      longint unsigned atomics_before;
      longint unsigned made;
      int unsigned model_atomics;
      int unsigned walks_expected;
      logic [PA_W-1:0] vs_pte;
      zt_ref_result_t again;
      string expected_text;

      stores[0] = make_store(index, !speculative_first, 0);
      stores[1] = make_store(index, speculative_first, 1);
      vs_pte = vs_leaf_pa(guest, page_va(index));
      ptes = '{vs_pte, g_leaf_pa(guest, {8'd0, vs_pte[PA_W-1:12], 12'd0}),
               g_leaf_pa(guest, page_gpa(index))};
      zt_info($sformatf("round %0d: %s first, VS leaf at %h, G leaf of its table at %h, final G leaf at %h",
                        index, store_name(stores[0]), ptes[0], ptes[1], ptes[2]));
      foreach (ptes[i]) old_words[i] = world.mem.read64(ptes[i]);

      flush(0);
      counter_read(0, CNT_DEMAND_WALKS, walks_before);
      atomics_before = atomics(0);
      check_model(stores);
      foreach (ptes[i]) model_words[i] = world.model.word_after(ptes[i]);
      model_atomics = world.model.updates.size();

      // present the pair
      present_pair(stores);
      wait_core_atomics(0);
      settle();

      // answers of the shared walk, and of the store presented again
      foreach (stores[i]) begin
        if (denied) expected_text = fault_text(stores[i].expected);
        else expected_text = $sformatf("ppn=%h", SPEC_HOST + PPN_W'(index));
        if (stores[i].expect_retry)
          expected_text = {"a miss response with nonspec 1, then ", expected_text};
        zt_info($sformatf("%s: %s, expected %s", store_name(stores[i]),
                          answer_text(stores[i].answer), expected_text));
        if (stores[i].expect_retry)
          require(stores[i].answer.nonspec_by_miss,
                  $sformatf("%s was not sent back by a miss response with nonspec 1: %s",
                            store_name(stores[i]), answer_text(stores[i].answer)));
        else
          require(!stores[i].answer.nonspec_seen,
                  $sformatf("%s was sent back non-speculative: %s", store_name(stores[i]),
                            answer_text(stores[i].answer)));
        require(same_fault(stores[i].answer.fault, stores[i].expected),
                $sformatf("%s got %s, expected %s", store_name(stores[i]),
                          answer_text(stores[i].answer), fault_text(stores[i].expected)));
        if (denied)
          require(trap_cause(stores[i].answer.fault.exc, ACC_STORE) == 7,
                  $sformatf("%s takes exception code %0d, expected 7", store_name(stores[i]),
                            trap_cause(stores[i].answer.fault.exc, ACC_STORE)));
        else
          require(stores[i].answer.ppn == SPEC_HOST + PPN_W'(index),
                  $sformatf("%s got ppn %h, expected %h", store_name(stores[i]),
                            stores[i].answer.ppn, SPEC_HOST + PPN_W'(index)));
      end

      // the store presented again meets the same denied D update
      if (denied) begin
        again = world.model.translate(env.ctx[0], 1'b1, PRIV_S, ACC_STORE, page_va(index), 1'b1);
        require(same_fault(again.fault, stores[0].expected) && world.model.updates.size() == 0,
                $sformatf("model: the store presented again gets %s with %0d updates, expected %s and none",
                          world.model.describe(again), world.model.updates.size(),
                          fault_text(stores[0].expected)));
      end

      // one shared walk, one more for the store presented again, and the model's atomics
      walks_expected = denied ? 2 : 1;
      counter_read(0, CNT_DEMAND_WALKS, walks);
      walks -= walks_before;
      made = atomics(0) - atomics_before;
      zt_info($sformatf("round %0d: %0d demand walks, %0d atomics, expected %0d and %0d", index,
                        walks, made, walks_expected, model_atomics));
      require(walks == walks_expected,
              $sformatf("round %0d made %0d demand walks, expected %0d", index, walks,
                        walks_expected));
      require(made == model_atomics,
              $sformatf("round %0d sent %0d atomics, expected %0d", index, made, model_atomics));

      // PTEs as the model leaves them: A and D in the VS leaf, and in the final G leaf unless
      // its write is denied
      expect_pte(ptes[0], old_words[0] | PTE_A | PTE_D, "VS leaf");
      expect_pte(ptes[1], old_words[1], "G leaf of the VS leaf's table");
      expect_pte(ptes[2], denied ? old_words[2] : (old_words[2] | PTE_A | PTE_D), "final G leaf");
      foreach (ptes[i])
        expect_pte(ptes[i], model_words[i], $sformatf("PTE %0d against the model", i));
    endtask

    virtual task run();
      string which;
      if (!$value$plusargs("case=%s", which)) which = "set";
      if (which != "set" && which != "denied") $fatal(1, "%s: +case=%s is not set or denied",
                                                      name(), which);
      denied = (which == "denied");
      zt_info($sformatf("case %s: the final G leaf %s", which,
                        denied ? "has A set, D clear and its write denied" :
                        "has A and D clear"));
      set_prefetch(1'b0);
      build_pages();
      use_ctx(0, with_adue(guest_ctx(guest)));
      wait_cycles(2);
      run_round(0, 1'b1);
      run_round(1, 1'b0);
    endtask
  endclass

endpackage
