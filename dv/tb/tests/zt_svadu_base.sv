// Hardware A/D update test helpers

package zt_svadu_base;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_tb_pwr::*;
  import zt_dir_base::*;
  import zt_walk_base::*;

  localparam logic [63:0] PTE_A = 64'h40;
  localparam logic [63:0] PTE_D = 64'h80;

  // Leaf flags with A or D clear (D A G U X W R V)
  localparam logic [7:0] FLAGS_RWX_CLEAR = 8'h0F;
  localparam logic [7:0] FLAGS_RW_CLEAR = 8'h07;
  localparam logic [7:0] FLAGS_RO_CLEAR = 8'h03;
  localparam logic [7:0] FLAGS_RW_ACLEAR = 8'h87;
  localparam logic [7:0] FLAGS_RO_ASET = 8'h43;
  localparam logic [7:0] FLAGS_G_RWX_CLEAR = 8'h1F;
  localparam logic [7:0] FLAGS_G_RW_CLEAR = 8'h17;
  localparam logic [7:0] FLAGS_G_RWX_DCLEAR = 8'h5F;
  localparam logic [7:0] FLAGS_G_RO_ASET = 8'h53;

  // Reads and atomics of the worst nested walk
  localparam int unsigned WORST_READS = 24;
  localparam int unsigned WORST_ATOMICS = 7;

  // Counters of the update, after the fourteen others of each bank
  localparam int unsigned ATOMICS_COUNTER = 14;
  localparam int unsigned MISMATCHES_COUNTER = 15;

  // One AtomicCompare seen at a core's AXI port
  class zt_atomic;
    int unsigned core;
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0] addr;
    logic [63:0] compare;
    logic [63:0] swap;
    logic [63:0] old;
    int unsigned beats;
    bit r_done;
    bit b_done;
    logic [1:0] r_resp;
    logic [1:0] b_resp;
    longint unsigned aw_cycle;
    longint unsigned r_cycle;
    longint unsigned b_cycle;

    function bit mismatch();
      return r_done && r_resp == AXI_RESP_OKAY && old != compare;
    endfunction

    function string text();
      return $sformatf("core %0d atomic id %0d pa=%h compare=%h swap=%h old=%h resp R %0d B %0d, AW at %0d",
                       core, id, addr, compare, swap, old, r_resp, b_resp, aw_cycle);
    endfunction
  endclass

  // Watches the walker's AXI ports of every core: counts atomics and compare mismatches,
  // checks the attributes of each AtomicCompare and keeps the miss responses of every tag
  class zt_atomic_monitor;
    zt_vif_t vif;
    zt_world world;
    int unsigned cores;
    int unsigned walk_ctx;

    longint unsigned atomics[CORES_MAX];
    longint unsigned mismatches[CORES_MAX];
    longint unsigned reads[CORES_MAX];
    zt_atomic log[$];
    zt_atomic open_atomic[CORES_MAX][1 << AXI_ID_W];
    zt_atomic waiting_w[CORES_MAX][$];
    zt_axi_w_t beats[CORES_MAX][$];
    bit reading[CORES_MAX][1 << AXI_ID_W];
    logic [PA_W-1:0] read_addr[CORES_MAX][1 << AXI_ID_W];
    longint unsigned reads_of[bit [PA_W-4:0]];
    longint unsigned last_read[bit [PA_W-4:0]];
    longint unsigned beats_of[bit [PA_W-4:0]][$];

    zt_miss_rsp_t miss[CORES_MAX][2][DTLB_MQ_DEPTH];
    longint unsigned miss_cycle[CORES_MAX][2][DTLB_MQ_DEPTH];

    function new(zt_vif_t vif, zt_world world, int unsigned cores, int unsigned walk_ctx);
      this.vif = vif;
      this.world = world;
      this.cores = cores;
      this.walk_ctx = walk_ctx;
    endfunction

    function void check_aw(int unsigned core, zt_axi_aw_t aw);
      logic [1:0] burst;
      burst = aw.addr[3] ? AXI_BURST_WRAP : AXI_BURST_INCR;
      if (aw.atop != AXI_ATOP_COMPARE || aw.len != 8'd1 || aw.size != 3'd3 || aw.burst != burst ||
          aw.addr[2:0] != 3'd0)
        zt_error($sformatf("core %0d AW id %0d addr %h: atop %b len %0d size %0d burst %0d, expected an AtomicCompare of 8 bytes, len 1, burst %0d",
                           core, aw.id, aw.addr, aw.atop, aw.len, aw.size, aw.burst, burst));
      if (aw.id >= walk_ctx)
        zt_error($sformatf("core %0d AW id %0d is not a walker context", core, aw.id));
      if (open_atomic[core][aw.id] != null || reading[core][aw.id])
        zt_error($sformatf("core %0d AW id %0d while that ID has a transaction out", core, aw.id));
    endfunction

    // The swap value is the compare value with A, or A and D, added
    function void check_values(zt_atomic atomic, zt_axi_w_t first, zt_axi_w_t second);
      atomic.compare = first.data;
      atomic.swap = second.data;
      if (first.strb != '1 || second.strb != '1 || first.last || !second.last)
        zt_error($sformatf("%s: W beats strb %h %h last %0d %0d, expected all ones and last on the second",
                           atomic.text(), first.strb, second.strb, first.last, second.last));
      if ((atomic.swap & ~(PTE_A | PTE_D)) != (atomic.compare & ~(PTE_A | PTE_D)) ||
          (atomic.compare & ~atomic.swap) != 0 || atomic.swap == atomic.compare ||
          !atomic.swap[BIT_A])
        zt_error($sformatf("%s: the swap value does not add A, or A and D, to the compare value",
                           atomic.text()));
    endfunction

    function void close(int unsigned core, zt_atomic atomic);
      if (atomic.r_done && atomic.b_done) open_atomic[core][atomic.id] = null;
    endfunction

    function void sample();
      for (int c = 0; c < cores; c++) begin
        if (!vif.rst_n) begin
          for (int i = 0; i < (1 << AXI_ID_W); i++) begin
            open_atomic[c][i] = null;
            reading[c][i] = 1'b0;
          end
          waiting_w[c].delete();
          beats[c].delete();
          continue;
        end

        // miss responses of every tag
        if (vif.dtlb_lsu_miss_rsp[c].valid) begin
          miss[c][0][vif.dtlb_lsu_miss_rsp[c].tag] = vif.dtlb_lsu_miss_rsp[c];
          miss_cycle[c][0][vif.dtlb_lsu_miss_rsp[c].tag] = zt_cycle;
        end
        if (vif.itlb_ifu_miss_rsp[c].valid) begin
          miss[c][1][vif.itlb_ifu_miss_rsp[c].tag] = vif.itlb_ifu_miss_rsp[c];
          miss_cycle[c][1][vif.itlb_ifu_miss_rsp[c].tag] = zt_cycle;
        end

        // reads
        if (vif.ptw_mem_arvalid[c] && vif.mem_ptw_arready[c]) begin
          zt_axi_ar_t ar;
          ar = vif.ptw_mem_ar[c];
          if (open_atomic[c][ar.id] != null)
            zt_error($sformatf("core %0d AR id %0d addr %h while %s is out", c, ar.id, ar.addr,
                               open_atomic[c][ar.id].text()));
          reading[c][ar.id] = 1'b1;
          read_addr[c][ar.id] = ar.addr;
          reads[c]++;
          if (reads_of.exists(ar.addr[PA_W-1:3])) reads_of[ar.addr[PA_W-1:3]]++;
          else reads_of[ar.addr[PA_W-1:3]] = 1;
          last_read[ar.addr[PA_W-1:3]] = zt_cycle;
        end

        // atomics and their write beats, which may come before or after AW
        if (vif.ptw_mem_awvalid[c] && vif.mem_ptw_awready[c]) begin
          zt_atomic atomic;
          zt_axi_aw_t aw;
          aw = vif.ptw_mem_aw[c];
          check_aw(c, aw);
          atomic = new();
          atomic.core = c;
          atomic.id = aw.id;
          atomic.addr = aw.addr;
          atomic.aw_cycle = zt_cycle;
          open_atomic[c][aw.id] = atomic;
          waiting_w[c].push_back(atomic);
          log.push_back(atomic);
          atomics[c]++;
          if (zt_trace) zt_info($sformatf("core %0d AW id %0d pa=%h", c, aw.id, aw.addr));
        end
        if (vif.ptw_mem_wvalid[c] && vif.mem_ptw_wready[c]) beats[c].push_back(vif.ptw_mem_w[c]);
        while (waiting_w[c].size() != 0 && beats[c].size() >= 2) begin
          zt_atomic atomic;
          zt_axi_w_t first;
          atomic = waiting_w[c].pop_front();
          first = beats[c].pop_front();
          check_values(atomic, first, beats[c].pop_front());
        end
        if (waiting_w[c].size() == 0 && beats[c].size() > 2 * walk_ctx)
          zt_error($sformatf("core %0d sent %0d W beats with no AW", c, beats[c].size()));

        // R of a read or of an atomic
        if (vif.mem_ptw_rvalid[c] && vif.ptw_mem_rready[c]) begin
          zt_axi_r_t r;
          zt_atomic atomic;
          r = vif.mem_ptw_r[c];
          atomic = open_atomic[c][r.id];
          if (atomic != null && !atomic.r_done) begin
            atomic.old = r.data;
            atomic.r_resp = r.resp;
            atomic.r_done = 1'b1;
            atomic.r_cycle = zt_cycle;
            if (atomic.mismatch()) mismatches[c]++;
            if (zt_trace) zt_info($sformatf("%s: R", atomic.text()));
            close(c, atomic);
          end else begin
            reading[c][r.id] = 1'b0;
            beats_of[read_addr[c][r.id][PA_W-1:3]].push_back(zt_cycle);
          end
        end

        // B of an atomic
        if (vif.mem_ptw_bvalid[c] && vif.ptw_mem_bready[c]) begin
          zt_axi_b_t b;
          zt_atomic atomic;
          b = vif.mem_ptw_b[c];
          atomic = open_atomic[c][b.id];
          if (atomic == null || atomic.b_done) begin
            zt_error($sformatf("core %0d B id %0d with no atomic out on that ID", c, b.id));
          end else begin
            atomic.b_resp = b.resp;
            atomic.b_done = 1'b1;
            atomic.b_cycle = zt_cycle;
            close(c, atomic);
          end
        end
      end
    endfunction

    function longint unsigned read_count(logic [PA_W-1:0] pa);
      return reads_of.exists(pa[PA_W-1:3]) ? reads_of[pa[PA_W-1:3]] : 0;
    endfunction

    // Cycle of the first R beat of a read of a word at or after a cycle, 0 when none came
    function longint unsigned first_beat(logic [PA_W-1:0] pa, longint unsigned since);
      if (!beats_of.exists(pa[PA_W-1:3])) return 0;
      foreach (beats_of[pa[PA_W-1:3]][i])
        if (beats_of[pa[PA_W-1:3]][i] >= since) return beats_of[pa[PA_W-1:3]][i];
      return 0;
    endfunction

    function bit idle(int unsigned core);
      for (int i = 0; i < (1 << AXI_ID_W); i++) if (open_atomic[core][i] != null) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Read one 48-bit counter over APB, the low word first, which holds the high word
  task automatic read_counter(zt_test_base test, int unsigned core, zt_counter_e counter,
                              output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    bit error;
    value = '1;
    test.apb_read(bank_addr(core, counter_offset(counter)), low, error);
    if (error) begin
      zt_error($sformatf("core %0d counter %s low word answered PSLVERR", core, counter.name()));
      return;
    end
    test.apb_read(bank_addr(core, counter_offset(counter) + 8'd4), high, error);
    if (error) begin
      zt_error($sformatf("core %0d counter %s high word answered PSLVERR", core, counter.name()));
      return;
    end
    value = {high[15:0], low};
  endtask

  // Compare ATOMICS and ATOMIC_MISMATCHES of every core with the atomics that the memory model
  // performed and the compares among them that did not match on an OKAY answer. Call it once
  // every atomic has its R and B, and with no slice reset since the start of the test.
  task automatic check_update_counters(zt_test_base test);
    longint unsigned counted;
    int unsigned failures;
    failures = 0;
    test.wait_cycles(4);
    for (int c = 0; c < test.cfg.cores; c++) begin
      read_counter(test, c, CNT_ATOMICS, counted);
      zt_info($sformatf("core %0d: ATOMICS reads %0d, the memory performed %0d atomics", c,
                        counted, test.env.axi[c].atomics));
      if (counted != test.env.axi[c].atomics) begin
        failures++;
        zt_error($sformatf("core %0d: ATOMICS reads %0d, the memory performed %0d atomics", c,
                           counted, test.env.axi[c].atomics));
      end
      read_counter(test, c, CNT_ATOMIC_MISMATCHES, counted);
      zt_info($sformatf("core %0d: ATOMIC_MISMATCHES reads %0d, the memory found %0d compares that did not match",
                        c, counted, test.env.axi[c].compare_mismatches));
      if (counted != test.env.axi[c].compare_mismatches) begin
        failures++;
        zt_error($sformatf("core %0d: ATOMIC_MISMATCHES reads %0d, the memory found %0d compares that did not match",
                           c, counted, test.env.axi[c].compare_mismatches));
      end
    end
    zt_info($sformatf("update counters of %0d cores compared, %0d differ", test.cfg.cores,
                      failures));
  endtask

  // Answer of one access, after any miss response. A speculative store sent back
  // non-speculative is presented again by the LSU driver, and the answer is that of the second
  // lookup: nonspec_seen says so, and nonspec_by_miss that the first came on a miss response.
  typedef struct {
    zt_rsp_kind_e kind;
    bit nonspec_seen;
    bit nonspec_by_miss;
    zt_fault_t fault;
    logic [PPN_W-1:0] ppn;
    longint unsigned taken;
    longint unsigned done;
  } zt_answer_t;

  virtual class zt_svadu_test extends zt_walk_test;
    zt_atomic_monitor monitor;

    // The counter bank counts nothing while a slice is in reset, so a test that resets one
    // clears this
    bit compare_counters = 1'b1;

    virtual task start_up();
      monitor = new(env.vif, world, cfg.cores, cfg.walk_ctx);
      fork
        forever begin
          @(posedge env.vif.clk);
          monitor.sample();
        end
      join_none
      super.start_up();
    endtask

    function zt_ctx_t with_adue(zt_ctx_t ctx, bit menv = 1'b1, bit henv = 1'b1);
      ctx.menv_adue = menv;
      ctx.henv_adue = henv;
      return ctx;
    endfunction

    // Run one access to its answer. The LSU driver presents a retry again, and a speculative
    // store sent back non-speculative again as a non-speculative one, so the task waits for
    // the next answer of the port in both cases.
    task automatic access(int unsigned core, int unsigned port, logic [63:0] va,
                          zt_access_e kind, zt_priv_e priv, logic virt, logic nonspec,
                          output zt_answer_t answer);
      longint unsigned count;
      longint unsigned limit;
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      int unsigned l1;
      l1 = (port == ITLB_PORT) ? 1 : 0;
      answer.nonspec_seen = 1'b0;
      answer.nonspec_by_miss = 1'b0;
      answer.taken = zt_cycle;
      limit = zt_cycle + cfg.watchdog;
      count = env.answers[core][port];
      lookup(core, port, va, kind, priv, virt, nonspec);
      forever begin
        answer.fault = '0;
        answer.fault.exc = EXC_NONE;
        answer.fault.reason = RSN_NONE;
        answer.ppn = '1;
        while (env.answers[core][port] == count) begin
          if (zt_cycle > limit) $fatal(1, "watchdog: no answer on core %0d port %0d", core, port);
          wait_cycles(1);
        end
        count++;
        rsp = env.answered[core][port];
        answer.kind = rsp.kind;
        answer.done = zt_cycle;
        if (rsp.kind == RSP_RETRY) continue;
        if (rsp.kind == RSP_NONSPEC) begin
          answer.nonspec_seen = 1'b1;
          continue;
        end
        if (rsp.kind == RSP_HIT) begin
          answer.ppn = rsp.pa[PA_W-1:12];
          break;
        end
        if (rsp.kind == RSP_FAULT) begin
          answer.fault = rsp.fault;
          break;
        end
        while (env.sb.tag_open[core][l1][rsp.tag]) begin
          if (zt_cycle > limit)
            $fatal(1, "watchdog: no miss response on core %0d tag %0d", core, rsp.tag);
          wait_cycles(1);
        end
        miss = monitor.miss[core][l1][rsp.tag];
        answer.done = monitor.miss_cycle[core][l1][rsp.tag];
        if (miss.nonspec) begin
          if (!answer.nonspec_seen) answer.nonspec_by_miss = 1'b1;
          answer.nonspec_seen = 1'b1;
          continue;
        end
        answer.fault = miss.fault;
        if (miss.fault.exc == EXC_NONE) answer.ppn = miss.ppn;
        break;
      end
    endtask

    function string answer_text(zt_answer_t answer);
      string text;
      text = answer.nonspec_seen ? "retry once non-speculative, then " : "";
      if (answer.fault.exc != EXC_NONE) return {text, fault_text(answer.fault)};
      return {text, $sformatf("%s ppn=%h", answer.kind.name(), answer.ppn)};
    endfunction

    function bit translated(zt_answer_t answer);
      return answer.fault.exc == EXC_NONE;
    endfunction

    // Port of an access of the store port, the ITLB or load port 0
    function int unsigned port_of(zt_access_e kind);
      if (kind == ACC_STORE) return 2;
      if (kind == ACC_FETCH) return ITLB_PORT;
      return 0;
    endfunction

    // Bits an access sets in a leaf it passes
    function logic [63:0] bits_set(zt_access_e kind, logic nonspec);
      return (kind == ACC_STORE && nonspec) ? (PTE_A | PTE_D) : PTE_A;
    endfunction

    function longint unsigned atomics(int unsigned core);
      return monitor.atomics[core];
    endfunction

    function longint unsigned mismatches(int unsigned core);
      return monitor.mismatches[core];
    endfunction

    function void expect_pte(logic [PA_W-1:0] pa, logic [63:0] value, string what);
      logic [63:0] seen;
      seen = world.mem.read64(pa);
      require(seen == value, $sformatf("%s: PTE at %h is %h, expected %h", what, pa, seen, value));
    endfunction

    // Wait until every atomic of a core has its R and B
    task wait_core_atomics(int unsigned core);
      longint unsigned limit;
      limit = zt_cycle + cfg.watchdog;
      while (!monitor.idle(core)) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: core %0d atomic without R or B", core);
        wait_cycles(1);
      end
    endtask

    // Empty every TLB and walk cache of a core, so that the next walk reads every level
    task flush(int unsigned core);
      fence_wait(core, make_fence(FENCE_SFENCE_VMA, 1'b0));
      fence_wait(core, make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b0, 0, 1'b0, 0, 1'b1,
                                  env.ctx[core].hgatp.vmid));
      fence_wait(core, make_fence(FENCE_HFENCE_GVMA, 1'b0));
      settle();
    endtask

    task counter(int unsigned core, int unsigned index, output longint unsigned value);
      counter_read(core, zt_counter_e'(index), value);
    endtask

    // Guests whose first-stage tables lie in the pool, mapped at their own address
    function zt_guest pooled_guest(logic [3:0] vs_mode, logic [3:0] g_mode, zt_asid_t asid,
                                   zt_vmid_t vmid);
      zt_guest guest;
      guest = new_guest(vs_mode, g_mode, asid, vmid);
      gmap_pool_2m(guest);
      return guest;
    endfunction

    function void map_guest_page(zt_guest guest, logic [63:0] va, logic [63:0] gpa,
                                 logic [PPN_W-1:0] host, logic [7:0] vs_flags,
                                 logic [7:0] g_flags);
      if (guest.vsatp.mode != MODE_BARE)
        world.mem.map(guest.vsatp.ppn, guest.vsatp.mode, va, PPN_W'(gpa >> 12), SIZE_4K,
                      vs_flags, 2'd0);
      world.mem.gmap(guest.hgatp.ppn, guest.hgatp.mode, gpa, host, SIZE_4K, g_flags, 2'd0);
    endfunction

    // Host address of a guest's first-stage leaf, whose table lies in the pool
    function logic [PA_W-1:0] vs_leaf_pa(zt_guest guest, logic [63:0] va, int level = 0);
      return world.mem.pte_addr(guest.vsatp.ppn, guest.vsatp.mode, va, level);
    endfunction

    function logic [PA_W-1:0] g_leaf_pa(zt_guest guest, logic [63:0] gpa, int level = 0);
      return world.mem.pte_addr(guest.hgatp.ppn, guest.hgatp.mode, gpa, level);
    endfunction

    function logic [PA_W-1:0] leaf_pa(zt_space space, logic [63:0] va, int level = 0);
      return world.mem.pte_addr(space.satp.ppn, space.satp.mode, va, level);
    endfunction

    // Deny the update's write check of a PTE, which reads still pass
    function void deny_write(logic [PA_W-1:0] pa);
      world.mem.add_pmp_write_deny(pa, pa + 7);
    endfunction

    // Answer the atomics of a PTE with an error on R or on B
    function void fail_atomic(logic [PA_W-1:0] pa, logic [1:0] resp, bit on_b);
      world.mem.add_atomic_error(pa, pa + 7, on_b, resp);
    endfunction

    // Edit a PTE right after the memory returns a read of it, before the walk's atomic
    function void edit_after_read(int unsigned core, logic [PA_W-1:0] pa, logic [63:0] set,
                                  logic [63:0] clear);
      zt_read_edit_t edit;
      edit.pa = pa;
      edit.set = set;
      edit.clear = clear;
      env.axi[core].read_edits.push_back(edit);
    endfunction

    // A store through the worst nested walk, Sv48 over Sv48x4 with A and D clear in every leaf:
    // 24 reads and 7 atomics (3 for the G leaves of the upper VS tables, 2 for the G leaf of the
    // VS leaf's table, 1 for the VS leaf and 1 for the final G leaf). Every table lies in a
    // top-level region of its own, so no walk cache can help.
    task automatic worst_walk(int unsigned k, zt_hgatp_t hgatp);
      zt_ctx_t ctx;
      zt_answer_t answer;
      logic [PPN_W-1:0] host[4];
      logic [PA_W-1:0] g_pte[5];
      logic [PA_W-1:0] vs_pte;
      logic [63:0] g_before[5];
      logic [63:0] vs_before;
      logic [63:0] va;
      longint unsigned reads_before;
      longint unsigned atomics_before;
      longint unsigned reads;
      longint unsigned made;

      map_worst_walk(k, hgatp, FLAGS_RW_CLEAR, FLAGS_G_RW_CLEAR, va, host);
      for (int j = 0; j < 5; j++) begin
        g_pte[j] = world.mem.pte_addr(hgatp.ppn, MODE_SV48, worst_gpa(k, j), 0);
        g_before[j] = world.mem.read64(g_pte[j]);
      end
      vs_pte = {host[3], 12'd0} + PA_W'({table_index(va, 0, 4, 1'b0), 3'd0});
      vs_before = world.mem.read64(vs_pte);

      ctx = worst_ctx(k, hgatp);
      use_ctx(0, with_adue(ctx));
      wait_cycles(2);
      flush(0);
      reads_before = env.axi[0].reads;
      atomics_before = env.axi[0].atomics;
      access(0, 2, va + 64'h10, ACC_STORE, PRIV_S, 1'b1, 1'b1, answer);
      wait_core_atomics(0);
      settle();
      reads = env.axi[0].reads - reads_before;
      made = env.axi[0].atomics - atomics_before;
      $display("FIGURE svadu_worst_walk %0d reads %0d atomics, bound %0d reads %0d atomics", reads,
               made, WORST_READS, WORST_ATOMICS);
      require(translated(answer), $sformatf("worst walk of %h: %s", va, answer_text(answer)));
      require(reads == WORST_READS, $sformatf("worst walk of %h made %0d reads, expected %0d", va,
                                              reads, WORST_READS));
      require(made == WORST_ATOMICS, $sformatf("worst walk of %h made %0d atomics, expected %0d",
                                               va, made, WORST_ATOMICS));
      for (int j = 0; j < 5; j++)
        expect_pte(g_pte[j], g_before[j] | PTE_A | ((j >= 3) ? PTE_D : 64'h0),
                   $sformatf("G leaf of %s %0d", (j == 4) ? "the final page" : "VS table", j));
      expect_pte(vs_pte, vs_before | PTE_A | PTE_D, "VS leaf");
    endtask

    // Atomics and mismatches the monitor saw must be those the memory model counted, and the
    // counter bank must count them too
    virtual task finish();
      super.finish();
      for (int c = 0; c < cfg.cores; c++) begin
        require(env.axi[c].atomics == monitor.atomics[c] &&
                env.axi[c].atomic_mismatches == monitor.mismatches[c],
                $sformatf("core %0d: memory model counted %0d atomics and %0d mismatches, the port showed %0d and %0d",
                          c, env.axi[c].atomics, env.axi[c].atomic_mismatches, monitor.atomics[c],
                          monitor.mismatches[c]));
        zt_info($sformatf("core %0d: %0d atomics, %0d compare mismatches, %0d reads", c,
                          monitor.atomics[c], monitor.mismatches[c], monitor.reads[c]));
      end
      foreach (monitor.log[i])
        require(monitor.log[i].r_done && monitor.log[i].b_done,
                $sformatf("%s: R or B missing at the end", monitor.log[i].text()));
      if (compare_counters) check_update_counters(this);
      else zt_info("update counters not compared, because a slice was reset during the test");
    endtask
  endclass

endpackage
