// Zaragoza-TLB cover points of the cluster testbench

// One miss answer of a page: the cg_svadu_fail value of a failed update, or -1 for a translation
typedef struct {
  logic [52:0] page;
  int outcome;
  longint unsigned opened;
  longint unsigned closed;
} zt_svadu_close_t;

// Every bin is listed explicitly, because the simulator gives an enum coverpoint 64 automatic bins.
// The bins are read from the coverage database by make coverage, not with get_coverage().
class zt_cov;
  zt_tb_cfg cfg;

  // sampled values
  int unsigned kind;
  int unsigned filter;
  int unsigned route;
  int unsigned port;
  int unsigned exc;
  int unsigned where;
  int unsigned reason_class;
  int unsigned size;
  int unsigned event_id;
  int unsigned level;
  int unsigned reset_kind;
  int unsigned core_state;
  int unsigned update_class;
  int unsigned svadu_event;

  // fence kinds with each filter, local, broadcast and replayed
  covergroup cg_fence;
    cp_kind: coverpoint kind {
      bins sfence_vma = {FENCE_SFENCE_VMA};
      bins hfence_vvma = {FENCE_HFENCE_VVMA};
      bins hfence_gvma = {FENCE_HFENCE_GVMA};
    }
    cp_filter: coverpoint filter {
      bins all = {0};
      bins addr = {1};
      bins id = {2};
      bins addr_id = {3};
    }
    cp_route: coverpoint route {
      bins local_fence = {0};
      bins broadcast = {1};
      bins replayed = {2};
    }
    x_fence: cross cp_kind, cp_filter, cp_route;
  endgroup

  // faults answered by a walk, per class and port
  covergroup cg_fault_walk;
    cp_exc: coverpoint exc {
      bins page = {EXC_PAGE};
      bins guest_page = {EXC_GUEST_PAGE};
      bins access = {EXC_ACCESS};
    }
    cp_port: coverpoint port {
      bins dtlb0 = {0};
      bins dtlb1 = {1};
      bins dtlb2 = {2};
      bins itlb = {3};
    }
    x_walk: cross cp_exc, cp_port;
  endgroup

  // faults answered at once by the lookup, which has no access faults
  covergroup cg_fault_lookup;
    cp_exc: coverpoint exc {
      bins page = {EXC_PAGE};
      bins guest_page = {EXC_GUEST_PAGE};
    }
    cp_port: coverpoint port {
      bins dtlb0 = {0};
      bins dtlb1 = {1};
      bins dtlb2 = {2};
      bins itlb = {3};
    }
    x_lookup: cross cp_exc, cp_port;
  endgroup

  // reason of each fault in the first stage, the G stage and the bus, as exc * 16 + reason
  covergroup cg_fault_reason;
    cp_reason: coverpoint reason_class {
      bins s1_invalid = {16 + RSN_INVALID};
      bins s1_reserved_enc = {16 + RSN_RESERVED_ENC};
      bins s1_reserved_bits = {16 + RSN_RESERVED_BITS};
      bins s1_nonleaf_last = {16 + RSN_NONLEAF_LAST};
      bins s1_permission = {16 + RSN_PERMISSION};
      bins s1_a_clear = {16 + RSN_A_CLEAR};
      bins s1_d_clear = {16 + RSN_D_CLEAR};
      bins s1_misaligned = {16 + RSN_MISALIGNED};
      bins s1_pbmt = {16 + RSN_PBMT};
      bins s1_noncanonical = {16 + RSN_NONCANONICAL};
      bins g_invalid = {32 + RSN_INVALID};
      bins g_reserved_enc = {32 + RSN_RESERVED_ENC};
      bins g_reserved_bits = {32 + RSN_RESERVED_BITS};
      bins g_nonleaf_last = {32 + RSN_NONLEAF_LAST};
      bins g_permission = {32 + RSN_PERMISSION};
      bins g_a_clear = {32 + RSN_A_CLEAR};
      bins g_d_clear = {32 + RSN_D_CLEAR};
      bins g_misaligned = {32 + RSN_MISALIGNED};
      bins g_pbmt = {32 + RSN_PBMT};
      bins g_gpa_range = {32 + RSN_GPA_RANGE};
      bins g_implicit = {64};
      bins access_pmp = {48 + RSN_PMP};
      bins access_bus_error = {48 + RSN_BUS_ERROR};
    }
  endgroup

  // page size of each hit, per DTLB port and the ITLB; 8 is added for a fractured entry
  covergroup cg_page;
    cp_size: coverpoint size {
      bins size_4k = {SIZE_4K};
      bins size_64k = {SIZE_64K};
      bins fractured_64k = {8 + SIZE_64K};
      bins size_2m = {SIZE_2M};
      bins size_1g = {SIZE_1G};
      bins size_512g = {SIZE_512G};
    }
    cp_port: coverpoint port {
      bins dtlb0 = {0};
      bins dtlb1 = {1};
      bins dtlb2 = {2};
      bins itlb = {3};
    }
    x_page: cross cp_size, cp_port;
  endgroup

  // page size of a miss answered by an L2 hit, by the array that holds it: the 4 KiB array,
  // superpage way 2, ways 0 and 1, and way 3
  covergroup cg_l2_page;
    cp_size: coverpoint size {
      bins l2_4k = {SIZE_4K};
      bins l2_way2_64k = {SIZE_64K};
      bins l2_ways01_2m = {SIZE_2M};
      bins l2_way3_1g = {SIZE_1G};
    }
  endgroup

  // page size of a G-stage leaf hit
  covergroup cg_gleaf;
    cp_size: coverpoint size {
      bins gleaf_4k = {SIZE_4K};
      bins gleaf_64k = {SIZE_64K};
      bins gleaf_2m = {SIZE_2M};
      bins gleaf_1g = {SIZE_1G};
    }
  endgroup

  // reserved uses of N in each stage, as exc * 16 + use: PPN[3:0] other than 1000, N in a
  // leaf above level 0, N in a pointer
  covergroup cg_napot_reserved;
    cp_use: coverpoint reason_class {
      bins s1_bad_ppn = {16 + 0};
      bins s1_leaf_above_0 = {16 + 1};
      bins s1_pointer = {16 + 2};
      bins g_bad_ppn = {32 + 0};
      bins g_leaf_above_0 = {32 + 1};
      bins g_pointer = {32 + 2};
    }
  endgroup

  // miss path events seen at the miss response ports
  covergroup cg_miss;
    cp_event: coverpoint event_id {
      bins l2_hit_under_miss = {0};
      bins l1_merge = {1};
      bins l2_merge = {2};
      bins promotion = {3};
      bins out_of_order = {4};
      bins protected_walk = {5};
    }
  endgroup

  // deepest walk-cache hit of a walk, by stage and level
  covergroup cg_wcache;
    cp_level: coverpoint level {
      bins s1_level1 = {1};
      bins s1_level2 = {2};
      bins s1_level3 = {3};
      bins g_level1 = {17};
      bins g_level2 = {18};
      bins g_level3 = {19};
      bins g_leaf = {16};
    }
  endgroup

  // power handshakes by the state they leave
  covergroup cg_power;
    cp_transition: coverpoint event_id {
      bins run_to_ret = {0};
      bins run_to_off = {1};
      bins ret_to_run = {2};
      bins off_to_run = {3};
      bins deny_sleep = {4};
      bins deny_run_awake = {5};
      bins deny_state_3 = {6};
      bins wake_done_ret = {7};
      bins wake_done_off = {8};
    }
  endgroup

  // every reset in every core state
  covergroup cg_reset;
    cp_kind: coverpoint reset_kind {
      bins slice = {0};
      bins slice_ret = {1};
      bins cluster = {2};
    }
    cp_state: coverpoint core_state {
      bins awake = {CS_AWAKE};
      bins draining = {CS_DRAINING};
      bins asleep_ret = {CS_ASLEEP_RET};
      bins asleep_off = {CS_ASLEEP_OFF};
      bins replay = {CS_REPLAY};
    }
    x_reset: cross cp_kind, cp_state;
  endgroup

  // sleep queue
  covergroup cg_queue;
    cp_queue: coverpoint event_id {
      bins exactly_full = {0};
      bins overflow = {1};
      bins overflow_in_replay = {2};
    }
  endgroup

  // prefetch throttle level
  covergroup cg_throttle;
    cp_level: coverpoint level {
      bins level0 = {0};
      bins level1 = {1};
      bins level2 = {2};
      bins level3 = {3};
    }
  endgroup

  // walker read errors and register port answers
  covergroup cg_bus;
    cp_event: coverpoint event_id {
      bins axi_slverr = {0};
      bins axi_decerr = {1};
      bins apb_pslverr_read = {2};
      bins apb_pslverr_write = {3};
      bins apb_no_wait = {4};
      bins apb_one_wait = {5};
      bins apb_two_waits = {6};
      bins apb_partial_pstrb = {7};
      bins apb_zero_pstrb = {8};
    }
  endgroup

  // A/D updates by kind (A alone, D alone, A and D) and by the stage of the leaf written, as
  // stage * 4 + kind. The G-stage leaf of a VS table gets A for the read and D for the write of
  // the VS leaf's update, so it has no bin for both.
  covergroup cg_svadu_update;
    cp_update: coverpoint update_class {
      bins v0_a = {0};
      bins v0_d = {1};
      bins v0_ad = {2};
      bins vs_a = {4};
      bins vs_d = {5};
      bins vs_ad = {6};
      bins g_table_a = {8};
      bins g_table_d = {9};
      bins g_final_a = {12};
      bins g_final_d = {13};
      bins g_final_ad = {14};
      bins g_bare_a = {16};
      bins g_bare_d = {17};
      bins g_bare_ad = {18};
    }
  endgroup

  // compare mismatches by stage and what the next read of the PTE still needs
  covergroup cg_svadu_mismatch;
    cp_mismatch: coverpoint svadu_event {
      bins s1_no_atomic = {0};
      bins s1_second_atomic = {1};
      bins g_no_atomic = {2};
      bins g_second_atomic = {3};
    }
  endgroup

  // failed updates in a walk shared with an access that gets its translation
  covergroup cg_svadu_fail;
    cp_failure: coverpoint svadu_event {
      bins pmp_denial = {0};
      bins r_slverr = {1};
      bins r_decerr = {2};
      bins b_slverr = {3};
      bins b_decerr = {4};
      bins g_no_write = {5};
    }
  endgroup

  // retry once non-speculative by answer path and by the stage with D clear, and the retry
  // that follows answered with the translation
  covergroup cg_svadu_nonspec;
    cp_nonspec: coverpoint svadu_event {
      bins hit_s1 = {0};
      bins hit_g = {1};
      bins l2_hit_s1 = {2};
      bins l2_hit_g = {3};
      bins walk_s1 = {4};
      bins walk_g = {5};
      bins retry_translated = {6};
    }
  endgroup

  // late waiters kept and walked again, and a walk sent again after a fence that fills nothing
  covergroup cg_svadu_resend;
    cp_resend: coverpoint svadu_event {
      bins kept_a_clear = {0};
      bins kept_d_clear = {1};
      bins resent_after_fence = {2};
    }
  endgroup

  // Miss-queue entries as the ports show them
  bit tag_open[CORES_MAX][2][DTLB_MQ_DEPTH];
  longint unsigned tag_opened[CORES_MAX][2][DTLB_MQ_DEPTH];
  bit [LOOKUP_PORTS-1:0] tag_ports[CORES_MAX][2][DTLB_MQ_DEPTH];
  int unsigned tag_lookups[CORES_MAX][2][DTLB_MQ_DEPTH];
  zt_lookup tag_first[CORES_MAX][2][DTLB_MQ_DEPTH];
  bit tag_alone[CORES_MAX][2][DTLB_MQ_DEPTH];
  bit tag_shared[CORES_MAX][2][DTLB_MQ_DEPTH];
  int unsigned tag_reads[CORES_MAX][2][DTLB_MQ_DEPTH];
  int tag_id[CORES_MAX][2][DTLB_MQ_DEPTH];
  int unsigned tag_fences[CORES_MAX][2][DTLB_MQ_DEPTH];
  zt_lookup misses_now[$];
  zt_mq_tag_t miss_tags_now[$];

  // pages answered on each core since its last fence or reset
  bit answered[CORES_MAX][logic [52:0]];

  // fence in flight on each core
  bit fence_busy[CORES_MAX];
  zt_fence_t fence_held[CORES_MAX];

  // power state as the handshake shows it
  zt_core_state_e state[CORES_MAX];
  bit req_seen[CORES_MAX];
  zt_pwr_state_e req_state[CORES_MAX];
  bit answer_seen[CORES_MAX];
  bit reset_unasked[CORES_MAX];
  bit in_reset[CORES_MAX];
  bit ret_low[CORES_MAX];
  bit cluster_in_reset;
  bit cluster_ran;
  int unsigned queued[CORES_MAX];
  int unsigned queued_at_wake[CORES_MAX];

  // register port
  int unsigned apb_waits;
  logic [7:0] overflows_read[CORES_MAX];

  // hits seen per port, to thin out the model calls for page sizes
  longint unsigned hit_count[LOOKUP_PORTS];
  bit size_seen[LOOKUP_PORTS][16];

  // Stage of each leaf the model's walks update, by PTE address: 0 first stage with V=0, 1 VS
  // stage, 2 G-stage leaf of a VS table, 3 G-stage leaf of the final GPA, 4 G stage with vsatp
  // Bare
  int unsigned leaf_stage[bit [PA_W-4:0]];

  // atomics at each core's AXI port, by ID
  bit atomic_open[CORES_MAX][1 << AXI_ID_W];
  bit atomic_r_seen[CORES_MAX][1 << AXI_ID_W];
  bit atomic_b_seen[CORES_MAX][1 << AXI_ID_W];
  logic [PA_W-1:0] atomic_pa[CORES_MAX][1 << AXI_ID_W];
  logic [63:0] atomic_compare[CORES_MAX][1 << AXI_ID_W];
  logic [63:0] atomic_swap[CORES_MAX][1 << AXI_ID_W];
  int unsigned atomic_w_wait[CORES_MAX][$];
  zt_axi_w_t w_beats[CORES_MAX][$];

  // compare mismatches waiting for the next read of their PTE: 1 until its AR, 2 until its R
  int unsigned mismatch_state[CORES_MAX][1 << AXI_ID_W];
  logic [PA_W-1:0] mismatch_pa[CORES_MAX][1 << AXI_ID_W];
  logic [63:0] mismatch_wanted[CORES_MAX][1 << AXI_ID_W];
  bit mismatch_gstage[CORES_MAX][1 << AXI_ID_W];

  // last failed update of each core, as the cg_svadu_fail value, and the PMP write check asked
  // in the last cycle
  int unsigned failure_kind[CORES_MAX];
  longint signed failure_cycle[CORES_MAX];
  longint signed denial_cycle[CORES_MAX];
  bit write_check_asked[CORES_MAX];

  // miss answers of the last cycles, to pair a failed update with a translation of the page
  zt_svadu_close_t closes[CORES_MAX][$];

  // per miss-queue entry: PTEs the model updates for it, a miss of the page answered before it,
  // reads of those PTEs since, a fence taken while it was open, and a non-speculative retry
  logic [PA_W-1:0] tag_update_pa[CORES_MAX][2][DTLB_MQ_DEPTH][$];
  bit tag_partner_done[CORES_MAX][2][DTLB_MQ_DEPTH];
  int unsigned tag_resend_reads[CORES_MAX][2][DTLB_MQ_DEPTH];
  bit tag_fenced[CORES_MAX][2][DTLB_MQ_DEPTH];
  bit tag_retry[CORES_MAX][2][DTLB_MQ_DEPTH];
  logic [PA_W-1:0] update_pa_now[$];

  // stores answered retry once non-speculative and not yet presented again, and pages whose
  // walk was sent again after a fence, until their next lookup
  bit retry_wait[CORES_MAX][logic [52:0]];
  bit resent_unfilled[CORES_MAX][2][logic [52:0]];

  function new(zt_tb_cfg cfg);
    this.cfg = cfg;
    cg_fence = new;
    cg_fault_walk = new;
    cg_fault_lookup = new;
    cg_fault_reason = new;
    cg_page = new;
    cg_l2_page = new;
    cg_gleaf = new;
    cg_napot_reserved = new;
    cg_miss = new;
    cg_wcache = new;
    cg_power = new;
    cg_reset = new;
    cg_queue = new;
    cg_throttle = new;
    cg_bus = new;
    cg_svadu_update = new;
    cg_svadu_mismatch = new;
    cg_svadu_fail = new;
    cg_svadu_nonspec = new;
    cg_svadu_resend = new;
    for (int c = 0; c < CORES_MAX; c++) begin
      state[c] = CS_AWAKE;
      failure_cycle[c] = -1;
      denial_cycle[c] = -1;
    end
  endfunction

  // Sample one lookup answer; the monitor calls this before the scoreboard checks it
  function void lookup_rsp(zt_world world, zt_lookup lookup, zt_lookup_rsp_t rsp);
    zt_ref_result_t result;
    int unsigned p;
    logic [52:0] page;
    p = lookup.port;
    port = p;
    page = {lookup.req.virt, lookup.req.va[63:12]};

    // a store presented again non-speculative, which a miss carries to its entry
    if (lookup.req.access == ACC_STORE && lookup.req.nonspec &&
        retry_wait[lookup.core].exists(page)) begin
      if (rsp.kind == RSP_HIT) svadu_sample(4, 6);
      if (rsp.kind == RSP_HIT || rsp.kind == RSP_FAULT) retry_wait[lookup.core].delete(page);
    end

    // the next lookup of a page whose walk was sent again after a fence misses
    if (resent_unfilled[lookup.core][(p == ITLB_PORT) ? 1 : 0].exists(page) &&
        rsp.kind != RSP_RETRY) begin
      if (rsp.kind == RSP_MISS) svadu_sample(5, 2);
      resent_unfilled[lookup.core][(p == ITLB_PORT) ? 1 : 0].delete(page);
    end

    unique case (rsp.kind)
      RSP_HIT: begin
        hit_count[p]++;
        answered[lookup.core][{lookup.req.virt, lookup.req.va[63:12]}] = 1'b1;

        // ask the model for the page size on every 8th hit until each size was seen
        if (!page_sizes_seen(p) && hit_count[p] % 8 == 1) begin
          result = world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                         lookup.req.access, lookup.req.va);
          if (!result.bare && result.entry_valid && result.fault.exc == EXC_NONE) begin
            size = page_class(result.entry);
            size_seen[p][size] = 1'b1;
            cg_page.sample();
          end
        end
      end
      RSP_FAULT: begin
        exc = rsp.fault.exc;
        cg_fault_lookup.sample();
        sample_reason(rsp.fault);
      end
      RSP_MISS: begin
        misses_now.push_back(lookup);
        miss_tags_now.push_back(rsp.tag);
      end
      RSP_NONSPEC: sample_nonspec(world, lookup, 0);
      default: ;
    endcase
  endfunction

  // Sample one bin of the A/D update groups, in the order of their declaration
  function void svadu_sample(int unsigned group, int unsigned value);
    svadu_event = value;
    unique case (group)
      1: cg_svadu_mismatch.sample();
      2: cg_svadu_fail.sample();
      4: cg_svadu_nonspec.sample();
      5: cg_svadu_resend.sample();
      default: begin
        update_class = value;
        cg_svadu_update.sample();
      end
    endcase
  endfunction

  // Stage of every leaf that the model's walk for a miss updates, kept by PTE address, and the
  // PTEs it updates in update_pa_now. The final G-stage walk gives the model's last G-stage read
  // when the walk made an entry.
  function void note_updates(zt_world world, zt_lookup lookup);
    zt_ref_result_t result;
    zt_regime_t regime;
    zt_pte_update_t update;
    logic [PA_W-1:0] final_pa;
    int vs_index;
    int last;
    int unsigned stage;
    update_pa_now.delete();
    if (!lookup.ctx.menv_adue) return;
    regime = zt_regime(lookup.ctx, lookup.req.virt, lookup.req.priv);
    result = world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                   lookup.req.access, lookup.req.va, lookup.nonspec());
    final_pa = '1;
    foreach (world.model.walk_reads[i])
      if (world.model.walk_reads[i].gstage) final_pa = world.model.walk_reads[i].pa;
    vs_index = -1;
    foreach (world.model.updates[i]) if (!world.model.updates[i].gstage) vs_index = i;
    last = world.model.updates.size() - 1;
    foreach (world.model.updates[i]) begin
      update = world.model.updates[i];
      if (!update.gstage) stage = lookup.req.virt ? 1 : 0;
      else if (regime.s1_bare) stage = 4;
      else if (vs_index >= 0) stage = (i > vs_index) ? 3 : 2;
      else stage = (result.entry_valid && i == last && update.pa == final_pa) ? 3 : 2;
      leaf_stage[update.pa[PA_W-1:3]] = stage;
      update_pa_now.push_back(update.pa);
    end
  endfunction

  // Retry once non-speculative on a hit (path 0), after an L2 hit (1) or after a walk (2), by
  // the stage in which the model finds D clear
  function void sample_nonspec(zt_world world, zt_lookup lookup, int unsigned path);
    zt_ref_result_t result;
    bit gstage;
    retry_wait[lookup.core][{lookup.req.virt, lookup.req.va[63:12]}] = 1'b1;
    result = world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv, ACC_STORE,
                                   lookup.req.va, 1'b0);
    if (!result.nonspec) return;
    gstage = result.entry.tag.s1_bare || result.entry.leaf.perm_vs.d;
    svadu_sample(4, 2 * path + (gstage ? 1 : 0));
  endfunction

  // An atomic whose W beats are in, by the bits it adds
  function void sample_update(int unsigned c, int unsigned id);
    logic [63:0] added;
    int unsigned kind;
    added = atomic_swap[c][id] & ~atomic_compare[c][id];
    if (added == (64'd1 << BIT_A)) kind = 0;
    else if (added == (64'd1 << BIT_D)) kind = 1;
    else if (added == ((64'd1 << BIT_A) | (64'd1 << BIT_D))) kind = 2;
    else return;
    if (!leaf_stage.exists(atomic_pa[c][id][PA_W-1:3])) return;
    svadu_sample(0, 4 * leaf_stage[atomic_pa[c][id][PA_W-1:3]] + kind);
  endfunction

  function void note_failure(int unsigned c, int unsigned kind);
    failure_kind[c] = kind;
    failure_cycle[c] = longint'(zt_cycle);
  endfunction

  // Atomics, their answers and the PMP write checks of one core's AXI port
  function void sample_atomics(zt_vif_t vif, int unsigned c);
    zt_axi_aw_t aw;
    zt_axi_r_t r;
    zt_axi_b_t b;
    zt_axi_w_t beat;
    logic [63:0] pte;
    int unsigned id;

    // write checks denied, answered in the cycle after the request
    if (write_check_asked[c] && vif.pmp_ptw_rsp[c].valid && !vif.pmp_ptw_rsp[c].allow)
      denial_cycle[c] = longint'(zt_cycle);
    write_check_asked[c] = vif.ptw_pmp_req[c].valid && vif.ptw_pmp_req[c].write;

    // AW and its two W beats, in either order
    if (vif.ptw_mem_awvalid[c] && vif.mem_ptw_awready[c]) begin
      aw = vif.ptw_mem_aw[c];
      atomic_open[c][aw.id] = 1'b1;
      atomic_r_seen[c][aw.id] = 1'b0;
      atomic_b_seen[c][aw.id] = 1'b0;
      atomic_pa[c][aw.id] = aw.addr;
      atomic_w_wait[c].push_back(int'(aw.id));
    end
    if (vif.ptw_mem_wvalid[c] && vif.mem_ptw_wready[c]) w_beats[c].push_back(vif.ptw_mem_w[c]);
    while (atomic_w_wait[c].size() != 0 && w_beats[c].size() >= 2) begin
      id = atomic_w_wait[c].pop_front();
      beat = w_beats[c].pop_front();
      atomic_compare[c][id] = beat.data;
      beat = w_beats[c].pop_front();
      atomic_swap[c][id] = beat.data;
      sample_update(c, id);
    end

    // next read of a PTE that lost its compare
    if (vif.ptw_mem_arvalid[c] && vif.mem_ptw_arready[c] &&
        mismatch_state[c][vif.ptw_mem_ar[c].id] == 1 &&
        vif.ptw_mem_ar[c].addr[PA_W-1:3] == mismatch_pa[c][vif.ptw_mem_ar[c].id][PA_W-1:3])
      mismatch_state[c][vif.ptw_mem_ar[c].id] = 2;

    // R of an atomic: an error, or an old value other than the compare value
    if (vif.mem_ptw_rvalid[c] && vif.ptw_mem_rready[c]) begin
      r = vif.mem_ptw_r[c];
      if (atomic_open[c][r.id] && !atomic_r_seen[c][r.id]) begin
        atomic_r_seen[c][r.id] = 1'b1;
        if (r.resp[1]) begin
          note_failure(c, (r.resp == AXI_RESP_SLVERR) ? 1 : 2);
        end else if (r.data != atomic_compare[c][r.id] &&
                     leaf_stage.exists(atomic_pa[c][r.id][PA_W-1:3])) begin
          mismatch_state[c][r.id] = 1;
          mismatch_pa[c][r.id] = atomic_pa[c][r.id];
          mismatch_wanted[c][r.id] = atomic_swap[c][r.id] & ~atomic_compare[c][r.id];
          mismatch_gstage[c][r.id] = leaf_stage[atomic_pa[c][r.id][PA_W-1:3]] >= 2;
        end
        if (atomic_b_seen[c][r.id]) atomic_open[c][r.id] = 1'b0;
      end else if (mismatch_state[c][r.id] == 2) begin
        // the PTE read again needs a second atomic when it is still a valid leaf without a bit
        // the first atomic would have set
        pte = r.data;
        if (!r.resp[1])
          svadu_sample(1, (mismatch_gstage[c][r.id] ? 2 : 0) +
                       ((pte[0] && (pte[1] || pte[3]) && (mismatch_wanted[c][r.id] & ~pte) != 0) ?
                        1 : 0));
        mismatch_state[c][r.id] = 0;
      end
    end

    // B of an atomic
    if (vif.mem_ptw_bvalid[c] && vif.ptw_mem_bready[c]) begin
      b = vif.mem_ptw_b[c];
      if (b.resp[1]) note_failure(c, (b.resp == AXI_RESP_SLVERR) ? 3 : 4);
      atomic_b_seen[c][b.id] = 1'b1;
      if (atomic_r_seen[c][b.id]) atomic_open[c][b.id] = 1'b0;
    end
  endfunction

  // A/D update points at a miss answer that is no retry: the retry answered, a late waiter
  // walked again, and a failed update paired with a translation of the same page
  function void close_svadu(int unsigned c, int unsigned l1, int unsigned t, zt_miss_rsp_t rsp,
                            logic [52:0] page);
    int outcome;
    zt_svadu_close_t answer;
    zt_lookup first;
    first = tag_first[c][l1][t];
    outcome = -2;
    if (rsp.fault.exc == EXC_NONE) outcome = -1;
    else if (rsp.fault.exc == EXC_ACCESS && rsp.fault.reason == RSN_PMP &&
             denial_cycle[c] >= longint'(tag_opened[c][l1][t]))
      outcome = 0;
    else if (rsp.fault.exc == EXC_ACCESS && rsp.fault.reason == RSN_BUS_ERROR &&
             failure_cycle[c] >= longint'(tag_opened[c][l1][t]))
      outcome = int'(failure_kind[c]);
    else if (rsp.fault.exc == EXC_GUEST_PAGE && rsp.fault.reason == RSN_PERMISSION &&
             rsp.fault.implicit)
      outcome = 5;

    if (outcome == -1 && tag_retry[c][l1][t]) svadu_sample(4, 6);

    // a page answered after another miss of it, with reads of its leaves in between
    if (outcome == -1 && tag_partner_done[c][l1][t] && tag_resend_reads[c][l1][t] != 0) begin
      svadu_sample(5, (first.req.access == ACC_STORE && first.req.nonspec) ? 1 : 0);
      if (tag_fenced[c][l1][t]) resent_unfilled[c][l1][page] = 1'b1;
    end
    for (int k = 0; k < 2; k++)
      for (int u = 0; u < DTLB_MQ_DEPTH; u++)
        if (tag_open[c][k][u] && !(k == l1 && u == t) &&
            {tag_first[c][k][u].req.virt, tag_first[c][k][u].req.va[63:12]} == page)
          tag_partner_done[c][k][u] = 1'b1;

    // a failed update and a translation of one page whose misses were open together
    if (outcome == -2) return;
    foreach (closes[c][i])
      if (closes[c][i].page == page && (closes[c][i].outcome == -1) != (outcome == -1) &&
          closes[c][i].closed >= tag_opened[c][l1][t])
        svadu_sample(2, (outcome == -1) ? closes[c][i].outcome : outcome);
    answer.page = page;
    answer.outcome = outcome;
    answer.opened = tag_opened[c][l1][t];
    answer.closed = zt_cycle;
    closes[c].push_back(answer);
    while (closes[c].size() != 0 && closes[c][0].closed + 1000 < zt_cycle)
      void'(closes[c].pop_front());
  endfunction

  // Size of an entry, plus 8 when its G-stage leaf is smaller than its first-stage leaf
  function int unsigned page_class(zt_entry_t entry);
    return int'(entry.tag.size) + ((!entry.tag.s1_bare && entry.tag.size < entry.leaf.vs_size) ? 8 : 0);
  endfunction

  function bit page_sizes_seen(int unsigned p);
    return size_seen[p][SIZE_4K] && size_seen[p][SIZE_64K] && size_seen[p][8 + SIZE_64K] &&
        size_seen[p][SIZE_2M] && size_seen[p][SIZE_1G] && size_seen[p][SIZE_512G];
  endfunction

  // L2 hit sizes, from a miss answered sooner than a memory read; fractured entries are held
  // in the L1s only
  function void sample_l2_page(zt_world world, zt_lookup lookup);
    zt_ref_result_t result;
    result = world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                   lookup.req.access, lookup.req.va);
    if (result.bare || !result.entry_valid || result.fault.exc != EXC_NONE) return;
    if (page_class(result.entry) >= 8 || result.entry.tag.size == SIZE_512G) return;
    size = result.entry.tag.size;
    cg_l2_page.sample();
  endfunction

  // Reserved use of N behind a reserved-bits fault, from the PTE the model found it in
  function void sample_napot_reserved(zt_world world, zt_lookup lookup);
    zt_ref_result_t result;
    bit leaf;
    result = world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                   lookup.req.access, lookup.req.va);
    if (result.fault.reason != RSN_RESERVED_BITS || !result.fault_pte[BIT_N]) return;
    leaf = result.fault_pte[BIT_R] || result.fault_pte[BIT_X];
    reason_class = 16 * int'(result.fault.exc) + (!leaf ? 2 : (result.fault_level != 0) ? 1 : 0);
    cg_napot_reserved.sample();
  endfunction

  function void sample_reason(zt_fault_t fault);
    if (fault.exc == EXC_NONE) return;
    reason_class = 16 * int'(fault.exc) + int'(fault.reason);
    cg_fault_reason.sample();
    if (fault.implicit && fault.exc == EXC_GUEST_PAGE) begin
      reason_class = 64;
      cg_fault_reason.sample();
    end
  endfunction

  function void miss_event(int unsigned id);
    event_id = id;
    cg_miss.sample();
  endfunction

  function void bus_event(int unsigned id);
    event_id = id;
    cg_bus.sample();
  endfunction

  function void power_event(int unsigned id);
    event_id = id;
    cg_power.sample();
  endfunction

  function void queue_event(int unsigned id);
    event_id = id;
    cg_queue.sample();
  endfunction

  function bit older_open(int unsigned c, int unsigned l1, int unsigned t, bit any_l1);
    for (int k = 0; k < 2; k++) begin
      if (!any_l1 && k != l1) continue;
      for (int u = 0; u < DTLB_MQ_DEPTH; u++)
        if (tag_open[c][k][u] && !(k == l1 && u == t) &&
            tag_opened[c][k][u] < tag_opened[c][l1][t])
          return 1'b1;
    end
    return 1'b0;
  endfunction

  function int unsigned open_count(int unsigned c);
    int unsigned count;
    count = 0;
    for (int k = 0; k < 2; k++)
      for (int u = 0; u < DTLB_MQ_DEPTH; u++) count += tag_open[c][k][u];
    return count;
  endfunction

  // Open or join miss-queue entries for the misses answered this cycle
  function void open_misses(zt_world world);
    int unsigned c;
    int unsigned l1;
    int unsigned t;
    foreach (misses_now[i]) begin
      zt_lookup lookup = misses_now[i];
      c = lookup.core;
      l1 = (lookup.port == ITLB_PORT) ? 1 : 0;
      t = miss_tags_now[i];
      note_updates(world, lookup);
      if (!tag_open[c][l1][t]) begin
        // a new entry shares the walker with every entry already open
        for (int k = 0; k < 2; k++)
          for (int u = 0; u < DTLB_MQ_DEPTH; u++)
            if (tag_open[c][k][u]) begin
              tag_alone[c][k][u] = 1'b0;
              if (tag_first[c][k][u].req.va[63:12] == lookup.req.va[63:12] && k != l1)
                tag_shared[c][k][u] = 1'b1;
            end
        tag_open[c][l1][t] = 1'b1;
        tag_opened[c][l1][t] = zt_cycle;
        tag_ports[c][l1][t] = '0;
        tag_lookups[c][l1][t] = 0;
        tag_first[c][l1][t] = lookup;
        tag_alone[c][l1][t] = (open_count(c) == 1);
        tag_shared[c][l1][t] = 1'b0;
        tag_reads[c][l1][t] = 0;
        tag_id[c][l1][t] = -1;
        tag_fences[c][l1][t] = 0;
        tag_update_pa[c][l1][t] = update_pa_now;
        tag_partner_done[c][l1][t] = 1'b0;
        tag_resend_reads[c][l1][t] = 0;
        tag_fenced[c][l1][t] = 1'b0;
        tag_retry[c][l1][t] = 1'b0;
        if (lookup.req.access == ACC_STORE && lookup.req.nonspec &&
            retry_wait[c].exists({lookup.req.virt, lookup.req.va[63:12]})) begin
          tag_retry[c][l1][t] = 1'b1;
          retry_wait[c].delete({lookup.req.virt, lookup.req.va[63:12]});
        end
        for (int u = 0; u < DTLB_MQ_DEPTH; u++)
          if (tag_open[c][1-l1][u] &&
              tag_first[c][1-l1][u].req.va[63:12] == lookup.req.va[63:12])
            tag_shared[c][l1][t] = 1'b1;
      end
      tag_ports[c][l1][t][lookup.port] = 1'b1;
      tag_lookups[c][l1][t]++;
    end
    misses_now.delete();
    miss_tags_now.delete();
  endfunction

  // Deepest walk-cache hit of a walk that ran alone on one walker context
  function void sample_wcache(zt_world world, int unsigned c, int unsigned l1, int unsigned t);
    zt_lookup lookup;
    zt_ref_result_t result;
    zt_regime_t regime;
    int unsigned leaf_level;
    lookup = tag_first[c][l1][t];
    regime = zt_regime(lookup.ctx, lookup.req.virt, lookup.req.priv);
    if (regime.s1_bare == regime.g_bare) return;
    result = world.model.translate(lookup.ctx, lookup.req.virt, lookup.req.priv,
                                   lookup.req.access, lookup.req.va);
    if (!result.entry_valid || result.bare || tag_reads[c][l1][t] >= result.reads) return;
    leaf_level = size_level(result.entry.tag.size);
    if (tag_reads[c][l1][t] == 0) begin
      // no read: a G-stage leaf hit, unless the L2 held the page from an earlier answer
      if (!regime.s1_bare || answered[c].exists({lookup.req.virt, lookup.req.va[63:12]})) return;
      if (zt_cycle - tag_opened[c][l1][t] < 12) return;
      level = 16;
      size = result.entry.tag.size;
      cg_gleaf.sample();
    end else begin
      level = tag_reads[c][l1][t] + leaf_level + (regime.s1_bare ? 16 : 0);
    end
    cg_wcache.sample();
  endfunction

  // Close an entry at its miss response
  function void close_miss(zt_world world, int unsigned c, int unsigned l1, zt_miss_rsp_t rsp);
    int unsigned t;
    longint unsigned latency;
    logic [52:0] page;
    t = rsp.tag;
    if (!tag_open[c][l1][t]) return;
    latency = zt_cycle - tag_opened[c][l1][t];
    page = {tag_first[c][l1][t].req.virt, tag_first[c][l1][t].req.va[63:12]};

    // retry once non-speculative after an L2 hit or a walk
    if (rsp.nonspec) begin
      if (tag_reads[c][l1][t] != 0) sample_nonspec(world, tag_first[c][l1][t], 2);
      else if (latency < 20) sample_nonspec(world, tag_first[c][l1][t], 1);
      else retry_wait[c][page] = 1'b1;
    end else begin
      close_svadu(c, l1, t, rsp, page);
    end
    if (rsp.fault.exc != EXC_NONE) begin
      exc = rsp.fault.exc;
      for (int p = 0; p < LOOKUP_PORTS; p++)
        if (tag_ports[c][l1][t][p]) begin
          port = p;
          cg_fault_walk.sample();
        end
      sample_reason(rsp.fault);
      if (rsp.fault.reason == RSN_RESERVED_BITS) sample_napot_reserved(world, tag_first[c][l1][t]);
    end else begin
      // a G-stage leaf hit can answer as fast, but not for a page answered before
      if (latency < 20 &&
          answered[c].exists({tag_first[c][l1][t].req.virt, tag_first[c][l1][t].req.va[63:12]}))
        sample_l2_page(world, tag_first[c][l1][t]);

      // sample before marking the page answered, which would hide its own G-stage leaf hit
      if (tag_alone[c][l1][t] && tag_id[c][l1][t] != -2) sample_wcache(world, c, l1, t);
      answered[c][{tag_first[c][l1][t].req.virt, tag_first[c][l1][t].req.va[63:12]}] = 1'b1;
    end
    if (tag_lookups[c][l1][t] > 1) miss_event(1);
    if (tag_shared[c][l1][t]) miss_event(2);
    if (older_open(c, l1, t, 1'b0)) miss_event(4);
    if (latency < 20 && older_open(c, l1, t, 1'b1)) miss_event(0);
    if (latency >= 20 && latency < cfg.mem_latency && cfg.mem_jitter == 0 &&
        !tag_shared[c][l1][t] && l1 == 0)
      miss_event(3);
    if (tag_fences[c][l1][t] >= 3) miss_event(5);
    tag_open[c][l1][t] = 1'b0;
    tag_first[c][l1][t] = null;
  endfunction

  function void forget_core(int unsigned c);
    for (int k = 0; k < 2; k++)
      for (int u = 0; u < DTLB_MQ_DEPTH; u++) begin
        tag_open[c][k][u] = 1'b0;
        tag_first[c][k][u] = null;
      end
    answered[c].delete();
    fence_busy[c] = 1'b0;
    retry_wait[c].delete();
    resent_unfilled[c][0].delete();
    resent_unfilled[c][1].delete();
    closes[c].delete();
  endfunction

  // Power handshake, resets and the sleep queue of one core
  function void sample_power(zt_vif_t vif, int unsigned c);
    bit reset_now;
    bit ret_now;
    bit rsp_now;

    // resets, sampled on their falling edge in the state the core was in
    reset_now = !vif.core_rst_n[c];
    if (reset_now && !in_reset[c] && vif.rst_n) begin
      reset_kind = vif.core_ret_rst_n[c] ? 0 : 1;
      core_state = state[c];
      cg_reset.sample();

      // a reset without a handshake puts the core to sleep, and it wakes by itself
      if (state[c] != CS_ASLEEP_RET && state[c] != CS_ASLEEP_OFF) begin
        reset_unasked[c] = 1'b1;
        if (state[c] != CS_REPLAY) queued[c] = 0;
        state[c] = CS_ASLEEP_RET;
      end
    end

    // A retention reset asserted later in a slice reset counts as one, in the state the core is in
    // then
    ret_now = !vif.core_ret_rst_n[c];
    if (reset_now && in_reset[c] && ret_now && !ret_low[c] && vif.rst_n) begin
      reset_kind = 1;
      core_state = state[c];
      cg_reset.sample();
    end
    if (reset_now && ret_now && state[c] == CS_ASLEEP_RET) state[c] = CS_ASLEEP_OFF;
    ret_low[c] = ret_now;
    if (!reset_now && in_reset[c] && reset_unasked[c]) begin
      reset_unasked[c] = 1'b0;
      if (state[c] == CS_ASLEEP_RET) state[c] = CS_REPLAY;
    end
    in_reset[c] = reset_now;

    // the lookup ports are open only in AWAKE
    if (!reset_now && !req_seen[c] && vif.dtlb_lsu_ready[c][0] && state[c] != CS_DRAINING)
      state[c] = CS_AWAKE;

    // handshake
    rsp_now = vif.pwr_pctl_rsp[c].accept || vif.pwr_pctl_rsp[c].deny;
    if (vif.pctl_pwr_req[c].req && !req_seen[c]) begin
      req_seen[c] = 1'b1;
      req_state[c] = vif.pctl_pwr_req[c].state;
      if ((req_state[c] == PWR_RET || req_state[c] == PWR_OFF) && state[c] == CS_AWAKE)
        state[c] = CS_DRAINING;
      if (req_state[c] == PWR_RUN && state[c] == CS_ASLEEP_RET) begin
        state[c] = CS_REPLAY;
        queued_at_wake[c] = queued[c];
        if (queued[c] == cfg.sq_depth) queue_event(0);
        if (queued[c] > cfg.sq_depth) queue_event(1);
      end
    end
    if (rsp_now && !answer_seen[c] && req_seen[c]) begin
      if (vif.pwr_pctl_rsp[c].accept) begin
        unique case (req_state[c])
          PWR_RET: begin
            power_event(0);
            state[c] = CS_ASLEEP_RET;
            queued[c] = 0;
          end
          PWR_OFF: begin
            power_event(1);
            state[c] = CS_ASLEEP_OFF;
          end
          default: begin
            if (state[c] == CS_REPLAY) begin
              power_event(2);
              power_event(7);
            end else begin
              power_event(3);
              power_event(8);
            end
            state[c] = CS_AWAKE;
          end
        endcase
      end else begin
        if (req_state[c] == PWR_RUN) power_event(5);
        else if (int'(req_state[c]) == 3) power_event(6);
        else power_event(4);
        if (state[c] == CS_DRAINING) state[c] = CS_AWAKE;
      end
    end
    answer_seen[c] = rsp_now;
    if (!vif.pctl_pwr_req[c].req && !rsp_now) req_seen[c] = 1'b0;
  endfunction

  // A broadcast served while a core sleeps in RET or replays is queued there
  function void broadcast_done(int unsigned issuer, zt_fence_t fence);
    bit queued_somewhere;
    queued_somewhere = 1'b0;
    for (int c = 0; c < cfg.cores; c++) begin
      if (c == issuer) continue;
      if (state[c] == CS_ASLEEP_RET || state[c] == CS_REPLAY) begin
        queued_somewhere = 1'b1;
        queued[c]++;
        if (state[c] == CS_REPLAY && queued_at_wake[c] >= cfg.sq_depth &&
            queued[c] > cfg.sq_depth)
          queue_event(2);
      end
    end
    if (queued_somewhere) sample_fence(fence, 2);
  endfunction

  function void sample_fence(zt_fence_t fence, int unsigned fence_route);
    if (fence.kind == FENCE_FLUSH_ALL) return;
    kind = fence.kind;
    filter = (fence.has_addr ? 1 : 0) +
             ((fence.kind == FENCE_HFENCE_GVMA ? fence.has_vmid : fence.has_asid) ? 2 : 0);
    route = fence_route;
    cg_fence.sample();
  endfunction

  // Register port: errors, wait states, strobes and the status fields read
  function void sample_apb(zt_vif_t vif);
    zt_apb_req_t req;
    zt_apb_rsp_t rsp;
    int unsigned offset;
    int unsigned c;
    req = vif.apb_hub_req;
    rsp = vif.hub_apb_rsp;
    if (!vif.rst_n || !req.psel || !req.penable) begin
      apb_waits = 0;
      return;
    end
    if (!rsp.pready) begin
      apb_waits++;
      return;
    end
    bus_event(apb_waits == 0 ? 4 : (apb_waits == 1 ? 5 : 6));
    apb_waits = 0;
    if (rsp.pslverr) bus_event(req.pwrite ? 3 : 2);
    if (req.pwrite && req.pstrb != '1) bus_event(req.pstrb == '0 ? 8 : 7);
    if (req.pwrite || rsp.pslverr) return;

    // CORE_STATUS
    if (req.paddr >= 16'h0100 && req.paddr < 16'h0100 + 4 * CORES_MAX) begin
      c = (req.paddr - 16'h0100) / 4;
      if (c < cfg.cores) begin
        if (rsp.prdata[13:8] == cfg.sq_depth && !rsp.prdata[16]) queue_event(0);
        if (rsp.prdata[16]) queue_event(1);
        if (rsp.prdata[2:0] == CS_REPLAY && rsp.prdata[31:24] != overflows_read[c])
          queue_event(2);
        overflows_read[c] = rsp.prdata[31:24];
      end
    end

    // PREF_STATUS and the cycle counters of each throttle level
    if (req.paddr >= 16'h1000) begin
      offset = req.paddr[7:0];
      if (offset == 8'h8C) begin
        level = rsp.prdata[1:0];
        cg_throttle.sample();
      end
      if (offset >= 8'h20 && offset <= 8'h38 && offset[2:0] == 0 && rsp.prdata != 0) begin
        level = (offset - 8'h20) / 8;
        cg_throttle.sample();
      end
    end
  endfunction

  // Sample the ports once a cycle, after the monitor has taken this cycle's lookups
  function void sample(zt_vif_t vif, zt_world world);
    if (!vif.rst_n) begin
      // a reset after the cluster has run, not the one it starts with
      if (!cluster_in_reset && cluster_ran) begin
        reset_kind = 2;
        for (int c = 0; c < cfg.cores; c++) begin
          core_state = state[c];
          cg_reset.sample();
        end
      end
      cluster_in_reset = 1'b1;
      for (int c = 0; c < CORES_MAX; c++) begin
        forget_core(c);
        state[c] = CS_AWAKE;
        req_seen[c] = 1'b0;
        answer_seen[c] = 1'b0;
        in_reset[c] = 1'b0;
        ret_low[c] = 1'b0;
        reset_unasked[c] = 1'b0;
        queued[c] = 0;
      end
      misses_now.delete();
      miss_tags_now.delete();
      for (int c = 0; c < CORES_MAX; c++) begin
        atomic_open[c] = '{default: 1'b0};
        mismatch_state[c] = '{default: 0};
        atomic_w_wait[c].delete();
        w_beats[c].delete();
        write_check_asked[c] = 1'b0;
      end
      return;
    end
    cluster_in_reset = 1'b0;
    cluster_ran = 1'b1;

    for (int c = 0; c < cfg.cores; c++) begin
      if (!vif.core_rst_n[c]) forget_core(c);

      // miss responses close entries before this cycle's misses open them
      if (vif.dtlb_lsu_miss_rsp[c].valid) close_miss(world, c, 0, vif.dtlb_lsu_miss_rsp[c]);
      if (vif.itlb_ifu_miss_rsp[c].valid) close_miss(world, c, 1, vif.itlb_ifu_miss_rsp[c]);

      // walker reads and read errors
      if (vif.ptw_mem_arvalid[c] && vif.mem_ptw_arready[c])
        for (int k = 0; k < 2; k++)
          for (int u = 0; u < DTLB_MQ_DEPTH; u++)
            if (tag_open[c][k][u]) begin
              tag_reads[c][k][u]++;
              if (tag_id[c][k][u] == -1) tag_id[c][k][u] = int'(vif.ptw_mem_ar[c].id);
              else if (tag_id[c][k][u] != int'(vif.ptw_mem_ar[c].id)) tag_id[c][k][u] = -2;
              if (tag_partner_done[c][k][u])
                foreach (tag_update_pa[c][k][u][i])
                  if (tag_update_pa[c][k][u][i][PA_W-1:3] == vif.ptw_mem_ar[c].addr[PA_W-1:3])
                    tag_resend_reads[c][k][u]++;
            end
      if (vif.mem_ptw_rvalid[c] && vif.ptw_mem_rready[c]) begin
        if (vif.mem_ptw_r[c].resp == AXI_RESP_SLVERR) bus_event(0);
        if (vif.mem_ptw_r[c].resp == AXI_RESP_DECERR) bus_event(1);
      end
      sample_atomics(vif, c);

      // fences taken and finished
      if (vif.core_fence_req[c].valid && vif.fence_core_ready[c]) begin
        fence_busy[c] = 1'b1;
        fence_held[c] = vif.core_fence_req[c].fence;
        sample_fence(fence_held[c], fence_held[c].broadcast ? 1 : 0);
        for (int k = 0; k < 2; k++)
          for (int u = 0; u < DTLB_MQ_DEPTH; u++)
            if (tag_open[c][k][u] && tag_partner_done[c][k][u]) tag_fenced[c][k][u] = 1'b1;
      end
      if (vif.fence_core_done[c] && fence_busy[c]) begin
        fence_busy[c] = 1'b0;
        if (fence_held[c].broadcast) broadcast_done(c, fence_held[c]);
        for (int d = 0; d < cfg.cores; d++) begin
          if (d != c && !fence_held[c].broadcast) continue;
          answered[d].delete();
          for (int k = 0; k < 2; k++)
            for (int u = 0; u < DTLB_MQ_DEPTH; u++)
              if (tag_open[d][k][u]) begin
                tag_fences[d][k][u]++;
                if (tag_partner_done[d][k][u]) tag_fenced[d][k][u] = 1'b1;
              end
        end
      end

      sample_power(vif, c);
    end
    open_misses(world);
    sample_apb(vif);
  endfunction
endclass

zt_cov zt_coverage;
