// Walk-cache race tests

package zt_dir_wcache_race;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;

  // Fence filters, in the order the sweeps cycle through them
  typedef enum int unsigned {
    FORM_NONE,
    FORM_ID,
    FORM_ADDR,
    FORM_BOTH,
    FORMS
  } zt_form_e;

  function automatic bit form_addr(zt_form_e form);
    return form == FORM_ADDR || form == FORM_BOTH;
  endfunction

  function automatic bit form_id(zt_form_e form);
    return form == FORM_ID || form == FORM_BOTH;
  endfunction

  // Held records, quiet waits and the read check shared by the race tests
  virtual class zt_race_test extends zt_walk_test;
    zt_stale held[CORES_MAX][$];
    logic [63:0] kept[CORES_MAX][$];
    longint unsigned last_due[CORES_MAX][1 << AXI_ID_W];
    longint unsigned reads_checked;
    int unsigned refused;

    // Record what a core may answer for a page until the test releases the record. The
    // sequence number is above every fence's, so that no fence done removes it.
    function void hold(int unsigned core, zt_ctx_t ctx, logic virt, logic [63:0] va);
      zt_stale item;
      item = new();
      item.result = world.model.translate(ctx, virt, PRIV_S, ACC_LOAD, va);
      item.virt = virt;
      item.vmid = zt_ctx_vmid(ctx, virt);
      item.asid = zt_ctx_asid(ctx, virt);
      item.mode = virt ? ctx.vsatp.mode : ctx.satp.mode;
      item.va = {va[63:12], 12'd0};
      item.span = 64'h1000;
      item.seq = SEQ_HELD;
      item.removed_at = -1;
      env.sb.stale[core].push_back(item);
      held[core].push_back(item);
    endfunction

    function bit is_kept(int unsigned core, logic [63:0] va);
      foreach (kept[core][i]) if (kept[core][i][63:12] == va[63:12]) return 1'b1;
      return 1'b0;
    endfunction

    // End the held records of a core, except those of the pages named in kept
    function void end_held(int unsigned core);
      zt_stale left[$];
      foreach (held[core][i]) begin
        if (is_kept(core, held[core][i].va)) left.push_back(held[core][i]);
        else if (held[core][i].removed_at < 0) held[core][i].removed_at = longint'(zt_cycle);
      end
      held[core] = left;
    endfunction

    function void release_all(int unsigned core);
      kept[core].delete();
      end_held(core);
    endfunction

    // Every read of a walk must be of a page-table page. A walk that used a wrong walk-cache
    // entry can read a data page as a table, and a fault found there is walked again from
    // the top, which hides it from the answer.
    function void check_reads(int unsigned core);
      logic [PA_W-1:0] addr;
      for (int id = 0; id < (1 << AXI_ID_W); id++) begin
        if (!env.axi[core].outstanding[id] || env.axi[core].due[id] == last_due[core][id]) continue;
        last_due[core][id] = env.axi[core].due[id];
        addr = env.axi[core].addr[id];
        reads_checked++;
        if (!world.mem.table_page.exists(addr[PA_W-1:12]))
          zt_error($sformatf("core %0d read %h on id %0d, which is in no page-table page", core, addr,
                             id));
      end
    endfunction

    // The scoreboard must now refuse the translation a page had before the edit, as a stale
    // walk-cache entry would give it, and take the new one
    function void probe(int unsigned c, zt_ctx_t ctx, logic virt, logic [63:0] va,
                       zt_ref_result_t previous);
      zt_lookup lookup;
      zt_outcome_t answer;
      zt_ref_result_t after;
      zt_accept_e old_judged;
      zt_accept_e new_judged;
      lookup = new();
      lookup.core = c;
      lookup.port = 0;
      lookup.req = '0;
      lookup.req.valid = 1'b1;
      lookup.req.va = va;
      lookup.req.access = ACC_LOAD;
      lookup.req.priv = PRIV_S;
      lookup.req.virt = virt;
      lookup.req.nonspec = 1'b1;
      lookup.ctx = ctx;
      lookup.cycle = zt_cycle + 1;
      after = world.model.translate(ctx, virt, PRIV_S, ACC_LOAD, va);
      answer = '0;
      answer.pa = previous.pa;
      answer.pbmt = previous.pbmt;
      old_judged = env.sb.judge(lookup, answer, 1'b0);
      answer.pa = after.pa;
      answer.pbmt = after.pbmt;
      new_judged = env.sb.judge(lookup, answer, 1'b0);
      require(previous.pa != after.pa,
              $sformatf("core %0d: the edit left %h at pa %h", c, va, after.pa));
      require(old_judged == ACCEPT_NONE && new_judged == ACCEPT_NOW,
              $sformatf("core %0d: after the fence the scoreboard judged the old translation of %h as %s and the new as %s",
                        c, va, old_judged.name(), new_judged.name()));
      if (old_judged == ACCEPT_NONE) refused++;
    endfunction

    // Nothing of a core left to answer: no lookup queued or in flight, no open miss, no fence
    function bit core_quiet(int unsigned core);
      if (!env.lsu[core].idle() || !env.fence[core].idle()) return 1'b0;
      for (int p = 0; p < LOOKUP_PORTS; p++) if (env.pending[core][p] != null) return 1'b0;
      for (int l1 = 0; l1 < 2; l1++)
        for (int t = 0; t < DTLB_MQ_DEPTH; t++) if (env.sb.tag_open[core][l1][t]) return 1'b0;
      return 1'b1;
    endfunction

    task wait_quiet(int unsigned core);
      longint unsigned limit;
      limit = zt_cycle + cfg.watchdog;
      wait_cycles(1);
      while (!core_quiet(core)) begin
        if (zt_cycle > limit)
          $fatal(1, "watchdog: core %0d not quiet after %0d cycles", core, cfg.watchdog);
        wait_cycles(1);
      end
    endtask

    // Counters of every core, read from the main thread only, because the APB helpers take the
    // next answer of the port
    task read_counters(output longint unsigned walks[CORES_MAX], output longint unsigned reads[CORES_MAX],
                       output longint unsigned killed[CORES_MAX]);
      for (int c = 0; c < cfg.cores; c++) begin
        counter_read(c, CNT_DEMAND_WALKS, walks[c]);
        counter_read(c, CNT_DEMAND_READS, reads[c]);
        counter_read(c, CNT_WALKS_KILLED, killed[c]);
      end
    endtask
  endclass

  // Fences at every cycle offset over a window, against walks that hit the walk caches, on
  // every core at once with tables of its own. Each iteration empties the walk-cache entries
  // of the edited stage, walks a warm-up page in the first 2 MiB region of a 1 GiB region, and
  // then a victim page in the second, which hits the upper levels and reads the rest from
  // memory. Every iteration uses pages that no earlier one looked up, so the TLBs hold none of
  // them.
  //
  // +anchor=lookup times the fence from the victim's lookup. Just before the fence the test
  // swaps the pointer that the victim's hit entry holds, so a walk that keeps going on the
  // stale entry after its kill fills the walk caches from the old tables. +anchor=beat times
  // the fence from the R beat of one PTE that the victim reads after its hit and writes into a
  // walk cache; the memory changes that PTE right after it returns the read, so the beat
  // carries the old value and the fence orders the change. Followers, lookups of sibling pages
  // around the fence, hit and fill the same entries.
  //
  // After the fence is done and the victim answered, every page checked must give the new
  // tables. A stale entry left in a walk cache makes the old translation, which the
  // scoreboard then refuses, and the test asks the scoreboard to judge that old translation
  // of one changed page each time to show that it does.
  //
  // +kind names the PTE edited:
  //   s1     first-stage pointer, V=0, SFENCE.VMA
  //   vs     VS-stage pointer of a nested walk, HFENCE.VVMA
  //   g      G-stage pointer of the final GPA, HFENCE.GVMA
  //   gleaf  G-stage leaf of the victim's final GPA (beat only), HFENCE.GVMA
  //   gtable G-stage leaf of the victim's VS level-0 table page (beat only), HFENCE.GVMA
  class zt_wcache_sweep extends zt_race_test;
    typedef enum int unsigned {
      KIND_S1,
      KIND_VS,
      KIND_G,
      KIND_GLEAF,
      KIND_GTABLE
    } zt_kind_e;

    localparam logic [63:0] VA_R = 64'h10_0000_0000;
    localparam logic [63:0] GPA_R = 64'h1_0000_0000;
    localparam logic [PPN_W-1:0] FRAME_BASE = 44'h40_0000;
    localparam logic [PPN_W-1:0] FRAME_ALT = 44'h800;
    localparam logic [PPN_W-1:0] COPY_BASE = 44'h6F_0000;
    localparam zt_asid_t ASID = 16'h0051;
    localparam zt_vmid_t VMID = 14'h0051;
    localparam int unsigned SLOTS = 512;

    zt_kind_e kind;
    bit at_beat;
    bit virt;
    logic [3:0] mode;
    int unsigned first;
    int unsigned count = 48;
    int unsigned form_shift;
    bit every_form;

    // tables of each core: first stage [subtree][2 MiB region], G stage [subtree][chunk]
    zt_ctx_t ctx[CORES_MAX];
    logic [PPN_W-1:0] s1_root[CORES_MAX];
    logic [PPN_W-1:0] s1_level1[CORES_MAX][2];
    logic [PPN_W-1:0] s1_level0[CORES_MAX][2][2];
    logic [PPN_W-1:0] g_level1[CORES_MAX][2];
    logic [PPN_W-1:0] g_level0[CORES_MAX][2][4];
    logic [PA_W-1:0] table_gleaf[CORES_MAX];
    int unsigned linked[CORES_MAX];
    bit flipped[CORES_MAX][SLOTS];

    // results
    int unsigned iterations;
    int unsigned edits;
    int unsigned beats_missed;
    int unsigned form_runs[FORMS];
    int unsigned finished;

    virtual function string name();
      return "wcache_sweep";
    endfunction

    static function zt_test_base make();
      zt_wcache_sweep test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function logic [63:0] page_va(int unsigned region, int unsigned slot);
      return VA_R + 64'(region) * 64'h20_0000 + 64'(slot) * 64'h1000;
    endfunction

    function logic [63:0] data_gpa(int unsigned chunk, int unsigned slot);
      return GPA_R + 64'(chunk) * 64'h20_0000 + 64'(slot) * 64'h1000;
    endfunction

    function logic [PPN_W-1:0] frame(int unsigned core, int unsigned subtree, int unsigned part,
                                     int unsigned slot);
      return FRAME_BASE + PPN_W'(core * 32'h2_0000 + subtree * 32'h1_0000 + part * 32'h1000 + slot);
    endfunction

    // Page a first-stage leaf maps: a guest-physical page of chunk 2 x subtree + region
    function logic [PPN_W-1:0] s1_target(int unsigned core, int unsigned subtree,
                                         int unsigned region, int unsigned slot);
      if (virt) return PPN_W'(data_gpa(2 * subtree + region, slot) >> 12);
      return frame(core, subtree, region, slot);
    endfunction

    function void build_core(int unsigned c);
      zt_guest guest;
      zt_space space;
      if (virt) begin
        guest = new_guest(mode, mode, ASID, VMID);
        s1_root[c] = guest.vsatp.ppn;
        ctx[c] = guest_ctx(guest);
      end else begin
        space = new_space(mode, ASID);
        s1_root[c] = space.satp.ppn;
        ctx[c] = plain_ctx(space);
      end

      // build two first-stage subtrees below the level-2 pointer of the 1 GiB region
      for (int x = 0; x < 2; x++) begin
        s1_level1[c][x] = world.mem.alloc_page();
        for (int m = 0; m < 2; m++) begin
          s1_level0[c][x][m] = world.mem.alloc_page();
          for (int i = 0; i < SLOTS; i++)
            table_leaf(s1_level0[c][x][m], page_va(m, i), leaf_pte(s1_target(c, x, m, i), FLAGS_RWX));
          world.mem.write64({s1_level1[c][x], 12'd0} + PA_W'(8 * m), pointer_pte(s1_level0[c][x][m]));
        end
      end
      world.mem.set_pte(s1_root[c], mode, VA_R, 2, pointer_pte(s1_level1[c][0]));
      linked[c] = 0;
      if (!virt) return;

      // build two G-stage subtrees below the level-2 pointer of the data, four chunks each
      for (int y = 0; y < 2; y++) begin
        g_level1[c][y] = world.mem.alloc_page();
        for (int k = 0; k < 4; k++) begin
          g_level0[c][y][k] = world.mem.alloc_page();
          for (int i = 0; i < SLOTS; i++)
            table_leaf(g_level0[c][y][k], data_gpa(k, i), leaf_pte(frame(c, y, k, i), FLAGS_G_RWX));
          world.mem.write64({g_level1[c][y], 12'd0} + PA_W'(8 * k), pointer_pte(g_level0[c][y][k]));
        end
      end
      world.mem.set_pte(ctx[c].hgatp.ppn, mode, GPA_R, 2, pointer_pte(g_level1[c][0]));

      // copy the victim region's level-0 table, mapping chunk 3 in place of chunk 1
      world.mem.table_page[COPY_BASE + PPN_W'(c)] = 1'b1;
      for (int i = 0; i < SLOTS; i++)
        table_leaf(COPY_BASE + PPN_W'(c), page_va(1, i),
                   leaf_pte(PPN_W'(data_gpa(3, i) >> 12), FLAGS_RWX));
    endfunction

    virtual function void build();
      string text;
      void'($value$plusargs("first=%d", first));
      void'($value$plusargs("count=%d", count));
      void'($value$plusargs("form_shift=%d", form_shift));
      every_form = $test$plusargs("every_form");
      if (!$value$plusargs("kind=%s", text)) text = "s1";
      if (text == "s1") kind = KIND_S1;
      else if (text == "vs") kind = KIND_VS;
      else if (text == "g") kind = KIND_G;
      else if (text == "gleaf") kind = KIND_GLEAF;
      else if (text == "gtable") kind = KIND_GTABLE;
      else $fatal(1, "wcache_sweep: unknown +kind=%s", text);
      if (!$value$plusargs("anchor=%s", text)) text = "lookup";
      at_beat = (text == "beat");
      if (!at_beat && (kind == KIND_GLEAF || kind == KIND_GTABLE))
        $fatal(1, "wcache_sweep: +kind=gleaf and gtable need +anchor=beat");
      virt = (kind != KIND_S1);
      mode = $test$plusargs("sv48") ? MODE_SV48 : MODE_SV39;
      env.sb.version_window = 0;
      for (int c = 0; c < cfg.cores; c++) build_core(c);
      if (virt) begin
        for (int c = 0; c < cfg.cores; c++) world.mem.gmap_pool(ctx[c].hgatp.ppn, mode);
        for (int c = 0; c < cfg.cores; c++)
          table_gleaf[c] = world.mem.pte_addr(ctx[c].hgatp.ppn, mode,
                                              {8'd0, s1_level0[c][0][1], 12'd0}, 0);
      end
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, ctx[c]);
    endfunction

    function string kind_text();
      unique case (kind)
        KIND_S1: return "first-stage pointer, V=0";
        KIND_VS: return "VS-stage pointer";
        KIND_G: return "G-stage pointer of the final GPA";
        KIND_GLEAF: return "G-stage leaf of the final GPA";
        default: return "G-stage leaf of the VS level-0 table page";
      endcase
    endfunction

    function zt_fence_t form_fence(zt_form_e form, logic [63:0] va, logic [63:0] gpa);
      unique case (kind)
        KIND_S1: return make_fence(FENCE_SFENCE_VMA, 1'b0, form_addr(form), va, form_id(form), ASID);
        KIND_VS:
          return make_fence(FENCE_HFENCE_VVMA, 1'b0, form_addr(form), va, form_id(form), ASID, 1'b1,
                            VMID);
        default:
          return make_fence(FENCE_HFENCE_GVMA, 1'b0, form_addr(form), gpa, 1'b0, 0, form_id(form),
                            VMID);
      endcase
    endfunction

    // Empty the walk-cache entries of the context with address fences, which invalidate every
    // non-leaf entry their other filters cover and keep the L2 sweep out of the iteration. A
    // G-stage fence also drops every G-stage leaf of the VS table page that gtable edits.
    function void flush(int unsigned c);
      if (!virt) begin
        send_fence(c, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, VA_R, 1'b1, ASID));
        return;
      end
      if (kind != KIND_VS)
        send_fence(c, make_fence(FENCE_HFENCE_GVMA, 1'b0, 1'b1, {8'd0, s1_level0[c][0][1], 12'd0},
                                 1'b0, 0, 1'b1, VMID));
      send_fence(c, make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b1, VA_R, 1'b0, 0, 1'b1, VMID));
    endfunction

    // Final guest-physical address of a page under the current tables
    function logic [63:0] final_gpa(int unsigned c, logic [63:0] va);
      zt_ref_result_t result;
      result = world.model.translate(ctx[c], 1'b1, PRIV_S, ACC_LOAD, va);
      return {14'd0, result.gpa};
    endfunction

    // Pages of the j-th iteration of a core: eight in the victim's region, the victim first and
    // its two followers next, and four in the warm-up region, the warm-up page first
    function logic [63:0] victim_page(int unsigned j, int unsigned k);
      return page_va(1, 8 * j + k);
    endfunction

    function logic [63:0] warm_page(int unsigned j, int unsigned k);
      return page_va(0, 4 * j + k);
    endfunction

    // Hold every page the iteration looks up, before the edit
    function void hold_pages(int unsigned c, int unsigned j);
      for (int k = 0; k < 8; k++) hold(c, ctx[c], virt, victim_page(j, k));
      for (int k = 0; k < 4; k++) hold(c, ctx[c], virt, warm_page(j, k));
    endfunction

    // Swap the pointer that the victim's hit entry holds
    function void swap_subtree(int unsigned c);
      linked[c] = 1 - linked[c];
      if (kind == KIND_G)
        world.mem.set_pte(ctx[c].hgatp.ppn, mode, GPA_R, 2, pointer_pte(g_level1[c][linked[c]]));
      else world.mem.set_pte(s1_root[c], mode, VA_R, 2, pointer_pte(s1_level1[c][linked[c]]));
    endfunction

    // The PTE read after the victim's hit, and its value after the edit
    function void beat_target(int unsigned c, int unsigned slot, output logic [PA_W-1:0] pa,
                              output logic [63:0] next);
      unique case (kind)
        KIND_S1, KIND_VS: begin
          pa = {s1_level1[c][0], 12'd0} + PA_W'(8);
          next = pointer_pte(s1_level0[c][1 - linked[c]][1]);
        end
        KIND_G: begin
          pa = {g_level1[c][0], 12'd0} + PA_W'(8);
          next = pointer_pte(g_level0[c][1 - linked[c]][1]);
        end
        KIND_GLEAF: begin
          pa = {g_level0[c][0][1], 12'd0} + PA_W'(8 * slot);
          next = leaf_pte(frame(c, 0, 1, slot) + (flipped[c][slot] ? '0 : FRAME_ALT), FLAGS_G_RWX);
        end
        default: begin
          pa = table_gleaf[c];
          next = leaf_pte((linked[c] != 0) ? s1_level0[c][0][1] : COPY_BASE + PPN_W'(c), FLAGS_G_RW);
        end
      endcase
    endfunction

    // Lookups of the iteration's pages on the three DTLB ports, all but those kept
    function void check_pages(int unsigned c, int unsigned j);
      int unsigned port;
      logic [63:0] va;
      port = 0;
      for (int k = 0; k < 12; k++) begin
        va = ((k < 8) ? victim_page(j, k) : warm_page(j, k - 8)) + 64'h40;
        if (is_kept(c, va)) continue;
        lookup(c, port, va, (port == 2) ? ACC_STORE : ACC_LOAD, PRIV_S, virt);
        port = (port + 1) % 3;
      end
    endfunction


    // Cold walk, warm-up walk and victim walk with no fence: the victim must hit a walk cache,
    // and with +anchor=beat read the PTE that the sweep edits
    task calibrate(int unsigned c);
      zt_ref_result_t result;
      logic [PA_W-1:0] target;
      logic [63:0] next;
      logic [63:0] victim;
      longint unsigned reads_before;
      longint unsigned start;
      bit seen;
      victim = victim_page(SLOTS / 8 - 1, 0) + 64'h20;
      beat_target(c, 8 * (SLOTS / 8 - 1), target, next);
      flush(c);
      wait_quiet(c);
      lookup(c, 0, warm_page(SLOTS / 8 - 1, 0) + 64'h10, ACC_LOAD, PRIV_S, virt);
      wait_quiet(c);
      result = world.model.translate(ctx[c], virt, PRIV_S, ACC_LOAD, victim);
      reads_before = env.axi[c].reads;
      lookup(c, 1, victim, ACC_LOAD, PRIV_S, virt);
      start = zt_cycle + 1;
      seen = 1'b0;
      wait_cycles(1);
      while (!core_quiet(c)) begin
        for (int id = 0; id < (1 << AXI_ID_W); id++)
          if (env.axi[c].outstanding[id] && env.axi[c].addr[id] == target) seen = 1'b1;
        wait_cycles(1);
      end
      zt_info($sformatf("core %0d: victim walk of %h answered in %0d cycles with %0d reads, %0d with nothing cached%s",
                        c, victim, zt_cycle - start, env.axi[c].reads - reads_before, result.reads,
                        seen ? ", edited PTE read" : ""));
      require(env.axi[c].reads - reads_before < longint'(result.reads),
              $sformatf("core %0d: the victim walk made %0d reads, no fewer than with nothing cached (%0d)",
                        c, env.axi[c].reads - reads_before, result.reads));
      if (at_beat)
        require(seen, $sformatf("core %0d: the victim walk did not read the edited PTE at %h", c,
                                target));
    endtask

    task iteration(int unsigned c, int unsigned n, int unsigned j);
      int unsigned offset;
      int unsigned victim_slot;
      logic [63:0] probe_va;
      zt_ref_result_t previous;
      zt_form_e form;
      logic [63:0] victim;
      logic [63:0] warm;
      logic [63:0] gpa;
      logic [63:0] next;
      logic [PA_W-1:0] target;
      zt_fence_t fence;
      zt_read_edit_t change;
      longint unsigned due;
      longint unsigned limit;
      bit seen;

      offset = first + (every_form ? n / FORMS : n);
      form = zt_form_e'(every_form ? n % FORMS : (n + form_shift) % FORMS);
      victim_slot = 8 * j;
      warm = warm_page(j, 0) + 64'h10;
      victim = victim_page(j, 0) + 64'h20;
      probe_va = (kind == KIND_GLEAF) ? victim : victim_page(j, 3);

      // empty the walk caches, end the records of the last iteration, warm the upper levels
      flush(c);
      wait_quiet(c);
      release_all(c);
      lookup(c, 0, warm, ACC_LOAD, PRIV_S, virt);
      wait_quiet(c);
      gpa = virt ? final_gpa(c, victim) : '0;
      if (kind == KIND_GTABLE) gpa = {8'd0, s1_level0[c][0][1], 12'd0};
      if (form_addr(form)) begin
        kept[c].push_back(warm);
        if (!at_beat) for (int k = 1; k <= 2; k++) kept[c].push_back(victim_page(j, k));
      end

      lookup(c, 1, victim, ACC_LOAD, PRIV_S, virt);
      if (!at_beat) begin
        // edit and fence offset cycles after the victim's lookup, followers around the fence
        if (offset != 0) wait_cycles(offset);
        hold_pages(c, j);
        previous = world.model.translate(ctx[c], virt, PRIV_S, ACC_LOAD, probe_va);
        swap_subtree(c);
        edits++;
        fence = form_fence(form, victim, gpa);
        send_fence(c, fence);
        for (int k = 1; k <= 2; k++) begin
          wait_cycles(1);
          lookup(c, (k == 1) ? 0 : 2, victim_page(j, k) + 64'h30, (k == 1) ? ACC_LOAD : ACC_STORE,
                 PRIV_S, virt);
        end
      end else begin
        // edit the PTE as its read returns, and fence offset cycles after that beat
        beat_target(c, victim_slot, target, next);
        seen = 1'b0;
        limit = zt_cycle + cfg.watchdog;
        do begin
          wait_cycles(1);
          for (int id = 0; id < (1 << AXI_ID_W); id++)
            if (!seen && env.axi[c].outstanding[id] && env.axi[c].addr[id] == target) begin
              seen = 1'b1;
              due = env.axi[c].due[id];
            end
        end while (!seen && !core_quiet(c) && zt_cycle < limit);
        if (!seen) begin
          beats_missed++;
          zt_info($sformatf("core %0d iteration %0d: the victim did not read %h", c, n, target));
        end else begin
          hold_pages(c, j);
          previous = world.model.translate(ctx[c], virt, PRIV_S, ACC_LOAD, probe_va);
          change.pa = target;
          change.set = next & ~world.mem.read64(target);
          change.clear = world.mem.read64(target) & ~next;
          env.axi[c].read_edits.push_back(change);
          unique case (kind)
            KIND_GLEAF: flipped[c][victim_slot] = !flipped[c][victim_slot];
            default: linked[c] = 1 - linked[c];
          endcase
          edits++;
          fence = form_fence(form, victim, gpa);
          while (zt_cycle + 1 < due + offset) wait_cycles(1);
          send_fence(c, fence);
        end
      end
      wait_quiet(c);
      if (at_beat && seen && env.axi[c].read_edits.size() != 0)
        zt_error($sformatf("core %0d iteration %0d: the edit of %h was not made", c, n, target));
      form_runs[form]++;
      iterations++;
      if (zt_trace || n % 16 == c)
        zt_info($sformatf("core %0d iteration %0d: offset %0d, %s", c, n, offset,
                          seen || !at_beat ? fence_text(fence) : "no fence"));

      // check the new tables, except on the pages an address fence leaves
      end_held(c);
      if (!at_beat || seen) probe(c, ctx[c], virt, probe_va, previous);
      check_pages(c, j);
      wait_quiet(c);
    endtask

    task sweep_core(int unsigned c);
      int unsigned j;
      calibrate(c);
      j = 0;
      for (int unsigned n = c; n < count; n += cfg.cores) begin
        iteration(c, n, j);
        j++;
      end
      wait_quiet(c);
      release_all(c);
      finished++;
    endtask

    virtual task run();
      longint unsigned walks[CORES_MAX];
      longint unsigned reads[CORES_MAX];
      longint unsigned killed[CORES_MAX];
      longint unsigned kills;
      set_prefetch(1'b0);
      cfg.max_cycles = 2000000;
      zt_info($sformatf("%s %s, fence %s offsets %0d to %0d, %s filters, memory latency %0d",
                        virt ? "guest" : "host", mode_text(mode, 1'b0), at_beat ? "after the R beat, at" : "after the lookup, at",
                        first, first + (every_form ? (count - 1) / FORMS : count - 1),
                        every_form ? "every offset with all four" : "one offset each with", cfg.mem_latency));
      zt_info($sformatf("edited PTE: %s", kind_text()));
      finished = 0;

      // run every core at once, each in its own tables, and check every walker read
      fork
        while (finished < cfg.cores) begin
          for (int c = 0; c < cfg.cores; c++) check_reads(c);
          wait_cycles(1);
        end
        if (cfg.cores > 0) sweep_core(0);
        if (cfg.cores > 1) sweep_core(1);
        if (cfg.cores > 2) sweep_core(2);
        if (cfg.cores > 3) sweep_core(3);
        if (cfg.cores > 4) sweep_core(4);
        if (cfg.cores > 5) sweep_core(5);
        if (cfg.cores > 6) sweep_core(6);
        if (cfg.cores > 7) sweep_core(7);
      join
      require(finished == cfg.cores, $sformatf("%0d of %0d cores finished", finished, cfg.cores));

      read_counters(walks, reads, killed);
      kills = 0;
      for (int c = 0; c < cfg.cores; c++) begin
        kills += killed[c];
        zt_info($sformatf("core %0d: %0d demand walks, %0d reads, %0d fence starts killed a walk",
                          c, walks[c], reads[c], killed[c]));
      end
      zt_info($sformatf("%0d iterations, %0d edits, %0d victims that did not read the edited PTE, filters none %0d id %0d address %0d both %0d, %0d old translations refused when judged, %0d walker reads checked",
                        iterations, edits, beats_missed, form_runs[FORM_NONE], form_runs[FORM_ID],
                        form_runs[FORM_ADDR], form_runs[FORM_BOTH], refused, reads_checked));
      require(iterations == count, $sformatf("%0d of %0d iterations ran", iterations, count));
      require(count <= cfg.cores * (SLOTS / 8 - 1),
              $sformatf("+count=%0d needs more fresh pages than the tables have", count));
      require(kills != 0, "no fence start killed a walk");
      require(beats_missed == 0, $sformatf("%0d victims did not read the edited PTE", beats_missed));
    endtask
  endclass

  // Constrained-random nested and host walks from four contexts per core, whose tables have
  // the same shape and map other frames, so that a walk that uses another context's or another
  // region's walk-cache entry gives a wrong translation. Every cycle a core may switch context.
  //
  // Two hosts (V=0) and four guests, two ASIDs under each of two VMIDs, use the same ASID
  // values, so an entry matched on the wrong V, VMID or ASID is also a wrong translation. Each
  // 2 MiB region of a space has two level-0 tables, and each 2 MiB guest-physical chunk of a
  // VMID two G-stage level-0 tables, or a 2 MiB G-stage leaf with two frames. Lookups favour a
  // few hot regions, so that concurrent walks hit the same entries back to back; +hot=0 spreads
  // them evenly and +regions sets how many regions each space has, for replacement pressure.
  //
  // Fences of every kind and filter arrive at random (+fence_min, +fence_max), the caches are
  // emptied every +flush_period cycles, and one table swap or G-stage leaf move at a time is
  // made and covered by a fence without an address. Its old answers are accepted until that
  // fence is done on every core and every miss open then is answered.
  //
  // +prefetch runs the prefetcher at level 3, sends page-stride streams of the guests on port 0
  // and host lookups on the other ports, because every demand miss of a context trains its
  // stream. A fence drops the prefetch walks it covers, which frees their walker contexts for
  // the demand walks waiting, so a context is taken again in the cycles after a kill.
  class zt_wcache_share extends zt_race_test;
    localparam logic [63:0] VA_BASE = 64'h10_0000_0000;
    localparam logic [63:0] GPA_BASE = 64'h1_0000_0000;
    localparam logic [PPN_W-1:0] GUEST_FRAMES = 44'h20_0000;
    localparam logic [PPN_W-1:0] HOST_FRAMES = 44'h60_0000;
    localparam logic [PPN_W-1:0] ALT_FRAMES = 44'h4_0000;
    localparam int unsigned HOSTS = 2;
    localparam int unsigned GUESTS = 4;
    localparam int unsigned VMIDS = 2;
    localparam int unsigned CONTEXTS = 4;

    int unsigned regions = 16;
    int unsigned pages = 32;
    int unsigned cycles = 4500;
    int unsigned guest_pct = 75;
    int unsigned rate_pct = 10;
    int unsigned switch_pct = 30;
    int unsigned hot_pct = 70;
    int unsigned fence_min = 600;
    int unsigned fence_max = 1800;
    int unsigned edit_gap = 100;
    int unsigned flush_period = 2500;
    bit prefetch;
    logic [3:0] vs_mode;
    logic [3:0] g_mode;

    // tables, keyed by (space x regions + region) x 2 + which and by (VMID x chunks + chunk) x 2 + which
    logic [PPN_W-1:0] host_root[HOSTS];
    logic [PPN_W-1:0] guest_root[GUESTS];
    zt_hgatp_t hgatp[VMIDS];
    logic [PPN_W-1:0] s1_table[int unsigned];
    int unsigned s1_linked[int unsigned];
    logic [PPN_W-1:0] g_table[int unsigned];
    int unsigned g_linked[int unsigned];
    zt_ctx_t ctxs[CONTEXTS];
    int unsigned current[CORES_MAX];
    int unsigned hot[4];
    longint unsigned next_fence[CORES_MAX];
    int unsigned stream_region[CORES_MAX][CONTEXTS];
    int unsigned stream_page[CORES_MAX][CONTEXTS];

    // the one edit open at a time
    bit edit_open;
    bit edit_broadcast;
    int unsigned edit_issuer;
    longint unsigned edit_target[CORES_MAX];
    bit edit_done[CORES_MAX];
    bit edit_wait[CORES_MAX][2][DTLB_MQ_DEPTH];
    longint unsigned edit_since[CORES_MAX][2][DTLB_MQ_DEPTH];
    longint unsigned next_edit;
    string edit_text;
    int unsigned probe_context;
    logic probe_virt;
    logic [63:0] probe_va;
    zt_ref_result_t probe_before;

    // counts
    longint unsigned host_swaps;
    longint unsigned guest_swaps;
    longint unsigned g_swaps;
    longint unsigned g_moves;
    longint unsigned noise_fences;
    longint unsigned flushes;
    longint unsigned released;
    longint unsigned longest_hold;
    longint unsigned edit_started;

    virtual function string name();
      return "wcache_share";
    endfunction

    static function zt_test_base make();
      zt_wcache_share test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Layout
    function int unsigned chunks();
      return 4 * regions;
    endfunction

    function logic [63:0] region_va(int unsigned region);
      return VA_BASE + 64'(region / 4) * 64'h4000_0000 + 64'(region % 4) * 64'h20_0000;
    endfunction

    function logic [63:0] page_va(int unsigned region, int unsigned page);
      return region_va(region) + 64'(page) * 64'h1000;
    endfunction

    function zt_asid_t host_asid(int unsigned host);
      return zt_asid_t'(16'h00A1 + host);
    endfunction

    function zt_asid_t guest_asid(int unsigned guest);
      return (guest % 2 != 0) ? 16'h00A2 : 16'h00A1;
    endfunction

    function zt_vmid_t vmid(int unsigned index);
      return zt_vmid_t'(14'h0031 + index);
    endfunction

    // Chunk of a guest's region: the guest's ASID slot, the region and which level-0 table
    function int unsigned chunk(int unsigned guest, int unsigned region, int unsigned which);
      return ((guest % 2) * regions + region) * 2 + which;
    endfunction

    function logic [63:0] chunk_gpa(int unsigned index);
      return GPA_BASE + 64'(index) * 64'h20_0000;
    endfunction

    // Every other region's chunks are 2 MiB G-stage leaves
    function bit big_chunk(int unsigned index);
      return ((index / 2) % regions) % 2 == 1;
    endfunction

    function logic [PPN_W-1:0] guest_frame(int unsigned vmid_index, int unsigned index,
                                           int unsigned which, int unsigned page);
      return GUEST_FRAMES + PPN_W'(vmid_index * 32'h10_0000 + index * 512 + page) +
          ((which != 0) ? ALT_FRAMES : '0);
    endfunction

    function logic [PPN_W-1:0] host_frame(int unsigned host, int unsigned region,
                                          int unsigned which, int unsigned page);
      return HOST_FRAMES + PPN_W'(host * 32'h10_0000 + region * 512 + page) +
          ((which != 0) ? ALT_FRAMES : '0);
    endfunction

    function int unsigned s1_key(int unsigned space, int unsigned region);
      return space * regions + region;
    endfunction

    function int unsigned g_key(int unsigned vmid_index, int unsigned index);
      return vmid_index * chunks() + index;
    endfunction

    // Spaces 0 and 1 are the hosts, 2 to 5 the guests
    function logic [PPN_W-1:0] space_root(int unsigned space);
      return (space < HOSTS) ? host_root[space] : guest_root[space - HOSTS];
    endfunction

    function logic [PPN_W-1:0] leaf_target(int unsigned space, int unsigned region,
                                           int unsigned which, int unsigned page);
      if (space < HOSTS) return host_frame(space, region, which, page);
      return PPN_W'(chunk_gpa(chunk(space - HOSTS, region, which)) >> 12) + PPN_W'(page);
    endfunction

    function void link_s1(int unsigned space, int unsigned region, int unsigned which);
      s1_linked[s1_key(space, region)] = which;
      world.mem.set_pte(space_root(space), vs_mode, region_va(region), 1,
                        pointer_pte(s1_table[2 * s1_key(space, region) + which]));
    endfunction

    function void link_g(int unsigned vmid_index, int unsigned index, int unsigned which);
      g_linked[g_key(vmid_index, index)] = which;
      if (big_chunk(index))
        world.mem.gmap(hgatp[vmid_index].ppn, g_mode, chunk_gpa(index),
                       guest_frame(vmid_index, index, which, 0), SIZE_2M, FLAGS_G_RWX, 2'd0);
      else
        world.mem.set_pte(hgatp[vmid_index].ppn, g_mode, chunk_gpa(index), 1,
                          pointer_pte(g_table[2 * g_key(vmid_index, index) + which]));
    endfunction

    virtual function void build();
      int unsigned vs_bits = 39;
      int unsigned g_bits = 39;
      logic [PPN_W-1:0] table_ppn;
      zt_satp_t satp;
      void'($value$plusargs("vs=%d", vs_bits));
      void'($value$plusargs("g=%d", g_bits));
      void'($value$plusargs("regions=%d", regions));
      void'($value$plusargs("pages=%d", pages));
      void'($value$plusargs("cycles=%d", cycles));
      void'($value$plusargs("hot=%d", hot_pct));
      void'($value$plusargs("fence_min=%d", fence_min));
      void'($value$plusargs("fence_max=%d", fence_max));
      void'($value$plusargs("flush_period=%d", flush_period));
      void'($value$plusargs("guest_pct=%d", guest_pct));
      void'($value$plusargs("rate_pct=%d", rate_pct));
      prefetch = $test$plusargs("prefetch");
      if (regions < 4 || regions > 128 || pages < 1 || pages > 512)
        $fatal(1, "wcache_share: +regions=%0d +pages=%0d out of range", regions, pages);
      vs_mode = mode_of(vs_bits);
      g_mode = mode_of(g_bits);
      env.sb.version_window = 0;
      cfg.max_cycles = cycles + 200000;

      for (int h = 0; h < HOSTS; h++) begin
        satp = world.mem.new_root(vs_mode, host_asid(h));
        host_root[h] = satp.ppn;
      end
      for (int j = 0; j < GUESTS; j++) begin
        satp = world.mem.new_root(vs_mode, guest_asid(j));
        guest_root[j] = satp.ppn;
      end
      for (int v = 0; v < VMIDS; v++) hgatp[v] = world.mem.new_groot(g_mode, vmid(v));

      // write the first-stage level-0 tables, the same slots in every region and space
      for (int s = 0; s < HOSTS + GUESTS; s++)
        for (int r = 0; r < regions; r++) begin
          for (int w = 0; w < 2; w++) begin
            table_ppn = world.mem.alloc_page();
            s1_table[2 * s1_key(s, r) + w] = table_ppn;
            for (int i = 0; i < pages; i++)
              table_leaf(table_ppn, page_va(r, i), leaf_pte(leaf_target(s, r, w, i), FLAGS_RWX));
          end
          link_s1(s, r, 0);
        end

      // map the G-stage chunks of both VMIDs
      for (int v = 0; v < VMIDS; v++)
        for (int q = 0; q < chunks(); q++) begin
          if (!big_chunk(q))
            for (int y = 0; y < 2; y++) begin
              table_ppn = world.mem.alloc_page();
              g_table[2 * g_key(v, q) + y] = table_ppn;
              for (int i = 0; i < pages; i++)
                table_leaf(table_ppn, chunk_gpa(q) + 64'(i) * 64'h1000,
                           leaf_pte(guest_frame(v, q, y, i), FLAGS_G_RWX));
            end
          link_g(v, q, 0);
        end
      for (int v = 0; v < VMIDS; v++) world.mem.gmap_pool(hgatp[v].ppn, g_mode);

      // pair host k mod 2 with guest k in context k
      for (int k = 0; k < CONTEXTS; k++) begin
        ctxs[k] = '0;
        ctxs[k].satp.mode = vs_mode;
        ctxs[k].satp.asid = host_asid(k % HOSTS);
        ctxs[k].satp.ppn = host_root[k % HOSTS];
        ctxs[k].vsatp.mode = vs_mode;
        ctxs[k].vsatp.asid = guest_asid(k);
        ctxs[k].vsatp.ppn = guest_root[k];
        ctxs[k].hgatp = hgatp[k / 2];
        ctxs[k].menv_pbmte = 1'b1;
        ctxs[k].henv_pbmte = 1'b1;
      end
      for (int c = 0; c < cfg.cores; c++) begin
        current[c] = c % CONTEXTS;
        use_ctx(c, ctxs[current[c]]);
      end
      foreach (hot[i]) hot[i] = $urandom_range(regions - 1);
      zt_info($sformatf("%s over %s, %0d regions of %0d pages in 2 hosts and 4 guests of 2 VMIDs, %0d table pages",
                        mode_text(vs_mode, 1'b0), mode_text(g_mode, 1'b1), regions, pages,
                        world.mem.next_free - POOL_BASE));
    endfunction

    function int unsigned pick_region();
      if (chance(hot_pct)) return hot[$urandom_range(3)];
      return $urandom_range(regions - 1);
    endfunction

    // Next page of the context's page-stride stream, moving to another region at its end
    function logic [63:0] stream_va(int unsigned c);
      int unsigned k;
      k = current[c];
      if (stream_page[c][k] >= pages) begin
        stream_page[c][k] = 0;
        stream_region[c][k] = pick_region();
      end
      stream_page[c][k]++;
      return page_va(stream_region[c][k], stream_page[c][k] - 1);
    endfunction

    // Lookups of the core's context on every free port, after a context switch now and then
    function void traffic_step(int unsigned c);
      logic [63:0] va;
      logic virt;
      zt_access_e access;
      if (chance(switch_pct)) current[c] = $urandom_range(CONTEXTS - 1);
      env.ctx[c] = ctxs[current[c]];
      for (int p = 0; p < LOOKUP_PORTS; p++) begin
        if (env.lsu[c].directed[p].size() != 0 || env.lsu[c].retry_queue[p].size() != 0) continue;
        if (!chance(rate_pct)) continue;
        virt = prefetch ? (p == 0) : chance(guest_pct);
        if (prefetch && p == 0) va = stream_va(c);
        else va = page_va(pick_region(), $urandom_range(pages - 1));
        va += 64'($urandom_range(479) * 8);
        access = (p == ITLB_PORT) ? ACC_FETCH : (p == 2) ? ACC_STORE : ACC_LOAD;
        lookup(c, p, va, access, PRIV_S, virt);
      end
    endfunction

    // A fence of any kind and filter
    function zt_fence_t random_fence(bit broadcast);
      int unsigned filter;
      int unsigned v;
      logic [63:0] va;
      filter = $urandom_range(3);
      v = $urandom_range(VMIDS - 1);
      va = page_va($urandom_range(regions - 1), $urandom_range(pages - 1));
      unique case ($urandom_range(2))
        0: return make_fence(FENCE_SFENCE_VMA, broadcast, filter[0], va, filter[1],
                             host_asid($urandom_range(HOSTS - 1)));
        1: return make_fence(FENCE_HFENCE_VVMA, broadcast, filter[0], va, filter[1],
                             guest_asid($urandom_range(1)), 1'b1, vmid(v));
        default:
          return make_fence(FENCE_HFENCE_GVMA, broadcast, filter[0],
                            chunk_gpa($urandom_range(chunks() - 1)) +
                            64'($urandom_range(pages - 1)) * 64'h1000, 1'b0, 0, filter[1], vmid(v));
      endcase
    endfunction

    function void fence_step(int unsigned c);
      if (next_fence[c] == 0) next_fence[c] = zt_cycle + $urandom_range(fence_min, fence_max);
      if (zt_cycle < next_fence[c] || !env.fence[c].idle()) return;
      next_fence[c] = zt_cycle + $urandom_range(fence_min, fence_max);
      send_fence(c, random_fence(chance(25)));
      noise_fences++;
    endfunction

    // Empty every walk cache and TLB of every core
    function void flush_all();
      for (int c = 0; c < cfg.cores; c++) begin
        send_fence(c, make_fence(FENCE_HFENCE_GVMA, 1'b0));
        for (int v = 0; v < VMIDS; v++)
          send_fence(c, make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b1, VA_BASE, 1'b0, 0, 1'b1, vmid(v)));
        send_fence(c, make_fence(FENCE_SFENCE_VMA, 1'b0));
      end
      foreach (hot[i]) hot[i] = $urandom_range(regions - 1);
      flushes++;
    endfunction

    // Hold the pages of one region of one context on every core
    function void hold_region(int unsigned k, logic virt, int unsigned region);
      for (int c = 0; c < cfg.cores; c++)
        for (int i = 0; i < pages; i++) hold(c, ctxs[k], virt, page_va(region, i));
      probe_context = k;
      probe_virt = virt;
      probe_va = page_va(region, $urandom_range(pages - 1));
      probe_before = world.model.translate(ctxs[k], virt, PRIV_S, ACC_LOAD, probe_va);
    endfunction

    // A covering fence, broadcast from one core or local on every core, and the fence count
    // each core must reach
    function void send_cover(zt_fence_t fence);
      int unsigned ahead;
      edit_broadcast = fence.broadcast;
      for (int c = 0; c < cfg.cores; c++) begin
        edit_done[c] = 1'b0;
        edit_target[c] = 0;
      end
      if (fence.broadcast) begin
        edit_issuer = $urandom_range(cfg.cores - 1);
        ahead = env.fence[edit_issuer].queue.size() + (env.fence[edit_issuer].busy ? 1 : 0);
        edit_target[edit_issuer] = env.fence[edit_issuer].done_count + ahead + 1;
        send_fence(edit_issuer, fence);
      end else begin
        for (int c = 0; c < cfg.cores; c++) begin
          ahead = env.fence[c].queue.size() + (env.fence[c].busy ? 1 : 0);
          edit_target[c] = env.fence[c].done_count + ahead + 1;
          send_fence(c, fence);
        end
      end
      edit_text = {edit_text, ", ", fence_text(fence)};
    endfunction

    // One page-table edit and its covering fence
    function void edit_step();
      int unsigned pick;
      int unsigned h;
      int unsigned j;
      int unsigned r;
      int unsigned q;
      int unsigned v;
      if (edit_open || zt_cycle < next_edit) return;
      pick = $urandom_range(99);
      r = pick_region();
      if (pick < 20) begin
        h = $urandom_range(HOSTS - 1);
        hold_region(h, 1'b0, r);
        link_s1(h, r, 1 - s1_linked[s1_key(h, r)]);
        edit_text = $sformatf("host %0d region %0d swapped", h, r);
        send_cover(make_fence(FENCE_SFENCE_VMA, chance(50), 1'b0, 0, chance(50), host_asid(h)));
        host_swaps++;
      end else if (pick < 55) begin
        j = $urandom_range(GUESTS - 1);
        hold_region(j, 1'b1, r);
        link_s1(HOSTS + j, r, 1 - s1_linked[s1_key(HOSTS + j, r)]);
        edit_text = $sformatf("guest %0d region %0d swapped", j, r);
        send_cover(make_fence(FENCE_HFENCE_VVMA, chance(50), 1'b0, 0, chance(50), guest_asid(j), 1'b1,
                         vmid(j / 2)));
        guest_swaps++;
      end else begin
        // move the G stage of the chunk a guest region maps now
        j = $urandom_range(GUESTS - 1);
        v = j / 2;
        q = chunk(j, r, s1_linked[s1_key(HOSTS + j, r)]);
        hold_region(j, 1'b1, r);
        link_g(v, q, 1 - g_linked[g_key(v, q)]);
        edit_text = $sformatf("VMID %0d chunk %0d %s", v, q, big_chunk(q) ? "2 MiB leaf moved" :
                              "table swapped");
        // a moved leaf may be fenced by an address inside it, a swapped pointer only without one
        if (big_chunk(q) && chance(50))
          send_cover(make_fence(FENCE_HFENCE_GVMA, chance(50), 1'b1,
                           chunk_gpa(q) + 64'($urandom_range(511)) * 64'h1000, 1'b0, 0, chance(50),
                           vmid(v)));
        else send_cover(make_fence(FENCE_HFENCE_GVMA, chance(50), 1'b0, 0, 1'b0, 0, chance(50), vmid(v)));
        if (big_chunk(q)) g_moves++;
        else g_swaps++;
      end
      edit_open = 1'b1;
      edit_started = zt_cycle;
      if (zt_trace) zt_info({"edit: ", edit_text});
    endfunction

    // End the edit's records once its fence is done everywhere and every miss open at that
    // time is answered, because such a miss may take a translation from before the fence
    function void release_step();
      bit all_done;
      if (!edit_open) return;
      all_done = 1'b1;
      for (int c = 0; c < cfg.cores; c++) begin
        if (!edit_done[c]) begin
          if (edit_broadcast ? env.fence[edit_issuer].done_count >= edit_target[edit_issuer] :
                               env.fence[c].done_count >= edit_target[c]) begin
            edit_done[c] = 1'b1;
            for (int l1 = 0; l1 < 2; l1++)
              for (int t = 0; t < DTLB_MQ_DEPTH; t++) begin
                edit_wait[c][l1][t] = env.sb.tag_open[c][l1][t];
                edit_since[c][l1][t] = env.sb.tag_since[c][l1][t];
              end
          end
        end
        if (!edit_done[c]) begin
          all_done = 1'b0;
          continue;
        end
        for (int l1 = 0; l1 < 2; l1++)
          for (int t = 0; t < DTLB_MQ_DEPTH; t++)
            if (edit_wait[c][l1][t] && env.sb.tag_open[c][l1][t] &&
                env.sb.tag_since[c][l1][t] == edit_since[c][l1][t])
              all_done = 1'b0;
      end
      if (!all_done) return;
      for (int c = 0; c < cfg.cores; c++) begin
        release_all(c);
        probe(c, ctxs[probe_context], probe_virt, probe_va, probe_before);
      end
      if (zt_cycle - edit_started > longest_hold) longest_hold = zt_cycle - edit_started;
      released++;
      edit_open = 1'b0;
      next_edit = zt_cycle + $urandom_range(edit_gap / 2, edit_gap);
    endfunction

    virtual task run();
      longint unsigned walks[CORES_MAX];
      longint unsigned reads[CORES_MAX];
      longint unsigned killed[CORES_MAX];
      longint unsigned walks_all;
      longint unsigned reads_all;
      longint unsigned kills;
      longint unsigned prefetches;
      longint unsigned count;

      // climb to prefetch level 3 with +prefetch, one step every 16 cycles. It stays there
      // because no interval counts as busy or inaccurate.
      if (prefetch) begin
        for (int c = 0; c < cfg.cores; c++) begin
          bank_write(c, BANK_PREF_THRESHOLD, 32'h00FF_0000);
          bank_write(c, BANK_PREF_INTERVAL, 32'd16);
          bank_write(c, BANK_CTRL, CTRL_COUNT_ENABLE | CTRL_PREF_ENABLE);
        end
        wait_cycles(80);
      end else begin
        set_prefetch(1'b0);
      end
      zt_info($sformatf("%0d cycles, %0d%% guest lookups, hot regions %0d%%, fences every %0d to %0d cycles a core, caches emptied every %0d cycles",
                        cycles, guest_pct, hot_pct, fence_min, fence_max, flush_period));
      next_edit = zt_cycle + 100;
      for (int unsigned cycle = 1; cycle <= cycles; cycle++) begin
        for (int c = 0; c < cfg.cores; c++) begin
          traffic_step(c);
          fence_step(c);
          check_reads(c);
        end
        if (cycle % flush_period == 0) flush_all();
        edit_step();
        release_step();
        wait_cycles(1);
        if (cycle % 2000 == 0)
          zt_info($sformatf("%0d of %0d cycles, %0d edits released, %s", cycle, cycles, released,
                            env.sb.summary()));
      end

      // let the last edit's records go, then count
      drop_lookups();
      for (int c = 0; c < cfg.cores; c++)
        for (int p = 0; p < LOOKUP_PORTS; p++) env.lsu[c].retry_queue[p].delete();
      while (edit_open) begin
        for (int c = 0; c < cfg.cores; c++) check_reads(c);
        release_step();
        wait_cycles(1);
      end
      wait_idle();
      read_counters(walks, reads, killed);
      walks_all = 0;
      reads_all = 0;
      kills = 0;
      for (int c = 0; c < cfg.cores; c++) begin
        walks_all += walks[c];
        reads_all += reads[c];
        kills += killed[c];
        zt_info($sformatf("core %0d: %0d demand walks, %0d reads, %0d fence starts killed a walk", c,
                          walks[c], reads[c], killed[c]));
      end
      zt_info($sformatf("edits: %0d host swaps, %0d guest swaps, %0d G-stage table swaps, %0d G-stage leaf moves, longest hold %0d cycles",
                        host_swaps, guest_swaps, g_swaps, g_moves, longest_hold));
      zt_info($sformatf("%0d random fences, %0d flushes, %0d walker reads checked, %0d old translations refused when judged, %s reads per walk",
                        noise_fences, flushes, reads_checked, refused,
                        hundredths((walks_all == 0) ? 0 : 100 * reads_all / walks_all)));
      require(walks_all != 0 && kills != 0, "no walk, or no fence start killed one");
      if (prefetch) begin
        prefetches = 0;
        for (int c = 0; c < cfg.cores; c++) begin
          counter_read(c, CNT_PREFETCH_WALKS, count);
          prefetches += count;
        end
        zt_info($sformatf("%0d prefetch walks", prefetches));
        require(prefetches != 0, "the prefetcher made no walk");
      end
      require(released != 0, "no edit was released");
      require(env.sb.miss_rsps != 0, "no miss was answered");
    endtask
  endclass

endpackage
