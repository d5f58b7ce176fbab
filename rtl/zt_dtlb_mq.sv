// DTLB miss queue

module zt_dtlb_mq
  import zt_pkg::*;
#(
    parameter int unsigned PORTS = DTLB_PORTS,
    parameter int unsigned DEPTH = DTLB_MQ_DEPTH
) (
    input logic    clk,
    input logic    rst_n,
    input zt_ctx_t ctx,

    // misses from the lookup ports
    input  logic       [PORTS-1:0] miss_valid,
    input  zt_vpn_t    [PORTS-1:0] miss_vpn,
    input  logic       [PORTS-1:0] miss_virt,
    input  zt_access_e [PORTS-1:0] miss_access,
    input  zt_priv_e   [PORTS-1:0] miss_priv,
    input  logic       [PORTS-1:0] miss_nonspec,
    output zt_mq_tag_t [PORTS-1:0] miss_tag,
    output logic       [PORTS-1:0] miss_retry,

    // fence start
    input logic      fence_start,
    input zt_fence_t fence,

    // L2 side
    output zt_l2_req_t l2_req,
    input  logic       l2_ready,
    input  zt_l2_rsp_t l2_rsp,
    output logic       rsp_fill,

    // miss responses and status
    output zt_miss_rsp_t miss_rsp,
    output logic         idle,
    output logic         event_miss
);

  localparam int unsigned COUNT_W = $clog2(PORTS + 1);
  localparam int unsigned EVENT_W = 4;
  localparam int unsigned PLANS = 2 ** (PORTS - 1);
  localparam int unsigned MISS_SETS = 2 ** PORTS;

  typedef struct packed {
    zt_vpn_t vpn;
    logic virt;
    zt_access_e access;
    zt_priv_e priv;
    logic nonspec;
  } mq_key_t;

  // Entry state
  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] sent_q;
  logic [DEPTH-1:0] answered_q;
  logic [DEPTH-1:0] open_q;
  logic [DEPTH-1:0] nofill_q;
  logic [DEPTH-1:0] cooldown_q;
  mq_key_t [DEPTH-1:0] key_q;
  mq_key_t [DEPTH-1:0] entry_key;
  mq_key_t [PORTS-1:0] staged_key_q;
  zt_ctx_t [DEPTH-1:0] ctx_q;
  zt_mq_answer_t [DEPTH-1:0] answer_q;

  // The first free entries in entry order, one for each port that may allocate
  typedef logic [PORTS-1:0][DEPTH-1:0] free_slots_t;

  // Find the first free entries of a busy mask, each from the count of free entries below it
  function automatic free_slots_t first_free(input logic [DEPTH-1:0] busy);
    free_slots_t slots;
    slots = '0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      int unsigned below;
      below = $countones(~busy & ((DEPTH'(1) << e) - DEPTH'(1)));
      for (int unsigned k = 0; k < PORTS; k++) begin
        if (!busy[e] && (below == k)) slots[k][e] = 1'b1;
      end
    end
    return slots;
  endfunction

  // What one port does when it misses, for one set of misses on the earlier ports
  typedef struct packed {
    logic alloc;
    logic retry;
    zt_mq_tag_t tag;
    logic [DEPTH-1:0] slot;
  } port_plan_t;

  zt_ctx_t ctx_prev_q;
  logic ctx_stable;
  mq_key_t [PORTS-1:0] port_key;
  logic [DEPTH-1:0] rsp_waiters;
  zt_vpn_equal_t [DEPTH-1:0] stored_equal;
  zt_vpn_equal_t [PORTS-1:0] staged_equal;
  logic [DEPTH-1:0] fence_covered;
  logic [DEPTH-1:0] open_entries;
  logic [DEPTH-1:0] busy_entries;
  logic [PORTS-1:0] staged_miss_q;
  logic [PORTS-1:0][PLANS-1:0][DEPTH-1:0] plan_slot;
  logic [PORTS-1:0][PLANS-1:0][DEPTH-1:0] plan_slot_q;
  logic [MISS_SETS-1:0][COUNT_W-1:0] count_plan_q;
  logic [PORTS-1:0][DEPTH-1:0] staged_slot;
  logic [DEPTH-1:0] staged_any;
  logic [COUNT_W-1:0] staged_count;
  logic [DEPTH-1:0] entry_valid;
  logic [DEPTH-1:0] entry_sent;
  logic [DEPTH-1:0] entry_open;
  logic [DEPTH-1:0] entry_nofill;
  free_slots_t free_slot;
  zt_mq_tag_t [PORTS-1:0] free_tag;
  logic [PORTS-1:0] free_found;
  free_slots_t [PORTS:0] free_next;
  free_slots_t [PORTS:0] free_next_q;
  logic [PORTS-1:0][DEPTH-1:0] hit_entries;
  logic [PORTS-1:0] hit_any;
  zt_mq_tag_t [PORTS-1:0] hit_tag;
  logic [PORTS-1:0][PORTS-1:0] same_key;
  port_plan_t [PORTS-1:0][PLANS-1:0] plan;
  logic [MISS_SETS-1:0][COUNT_W-1:0] count_plan;

  zt_l2_req_t req_q;
  logic [MQ_TAG_W-1:0] req_ptr_q;
  logic [DEPTH-1:0] send_pending;
  logic send_found;
  zt_mq_tag_t send_tag;
  logic req_load;

  logic [MQ_TAG_W-1:0] drain_ptr_q;
  logic drain_found;
  zt_mq_tag_t drain_tag;
  zt_mq_answer_t [DEPTH-1:0] answer_d;
  zt_miss_rsp_t miss_rsp_q;
  logic [EVENT_W-1:0] event_count_q;
  logic [PORTS:0][EVENT_W-1:0] event_next;
  logic event_miss_q;

  // Track whether each entry's context equals the current one
  assign ctx_stable = (ctx == ctx_prev_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_prev_q <= '0;
    else ctx_prev_q <= ctx;
  end

  // Pick the last cycle's new entries from its registered miss flags and plans, and lay their
  // fresh state over the entry flops for this cycle. Allocation is written to the flops one
  // cycle late, so the array's hit result never reaches the slot or state flops. The drain
  // clears a freed entry's answered flag, so that flag needs no staged view and the drain
  // search reads its flops.
  always_comb begin
    staged_any = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      logic [PLANS-1:0] earlier;
      earlier = PLANS'(staged_miss_q) & PLANS'((1 << p) - 1);
      staged_slot[p] = staged_miss_q[p] ? plan_slot_q[p][earlier] : '0;
      staged_any |= staged_slot[p];
    end
  end

  assign staged_count = count_plan_q[staged_miss_q];
  assign entry_valid = valid_q | staged_any;
  assign entry_sent = sent_q & ~staged_any;
  assign entry_open = open_q | staged_any;
  assign entry_nofill = nofill_q & ~staged_any;

  // Close entries answered now or covered by a starting fence
  assign rsp_waiters = l2_rsp.valid ? l2_rsp.waiters[DEPTH-1:0] : '0;

  // Compare the stored and the staged VPNs with the fence apart and let the staged slot pick the
  // result, which keeps the staging flops off the wide compare. The context side is formed for
  // both values of the entry's virt bit, which the staged slot also picks late.
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      stored_equal[e] = zt_vpn_levels_equal(key_q[e].vpn, zt_va_vpn(fence.addr));
    end
    for (int unsigned s = 0; s < PORTS; s++) begin
      staged_equal[s] = zt_vpn_levels_equal(staged_key_q[s].vpn, zt_va_vpn(fence.addr));
    end
    for (int unsigned e = 0; e < DEPTH; e++) begin
      zt_vpn_equal_t equal;
      logic virt;
      logic [1:0] hits;
      equal = stored_equal[e];
      virt  = key_q[e].virt;
      for (int unsigned s = 0; s < PORTS; s++) begin
        if (staged_slot[s][e]) begin
          equal = staged_equal[s];
          virt  = staged_key_q[s].virt;
        end
      end
      for (int unsigned v = 0; v < 2; v++) begin
        hits[v] = zt_fence_hits_ctx(
            fence, v[0], zt_ctx_vmid(ctx_q[e], v[0]), zt_ctx_asid(ctx_q[e], v[0])
        ) && (!zt_fence_va_filter(fence) ||
              zt_levels_same_page(equal, zt_ctx_root_size(ctx_q[e], v[0])));
      end
      fence_covered[e] = fence_start && entry_valid[e] && hits[virt];
    end
  end

  assign open_entries = entry_open & ~rsp_waiters & ~fence_covered & {DEPTH{ctx_stable}};

  // Compare each port's key with the stored and staged keys apart, and with the earlier ports.
  // Only stores are keyed by the non-speculative flag, and only while menvcfg.ADUE lets some
  // stage update, so with update off every store shares one entry as before.
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      port_key[p] = {
        miss_vpn[p],
        miss_virt[p],
        miss_access[p],
        miss_priv[p],
        miss_nonspec[p] || (miss_access[p] != ACC_STORE) || !ctx.menv_adue
      };
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        logic key_equal;
        key_equal = (key_q[e] == port_key[p]);
        for (int unsigned s = 0; s < PORTS; s++) begin
          if (staged_slot[s][e]) key_equal = (staged_key_q[s] == port_key[p]);
        end
        hit_entries[p][e] = open_entries[e] && key_equal;
      end
      for (int unsigned q = 0; q < PORTS; q++) begin
        same_key[p][q] = (q < p) && (port_key[q] == port_key[p]);
      end
    end
  end

  // Reduce each port's merge to a flag and a tag. At most one open entry holds a key.
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      hit_any[p] = |hit_entries[p];
      hit_tag[p] = '0;
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (hit_entries[p][e]) hit_tag[p] |= zt_mq_tag_t'(e);
      end
    end
  end

  // Encode the free list
  always_comb begin
    for (int unsigned k = 0; k < PORTS; k++) begin
      free_found[k] = |free_slot[k];
      free_tag[k] = '0;
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (free_slot[k][e]) free_tag[k] |= zt_mq_tag_t'(e);
      end
    end
  end

  // Plan each port's miss for every set of misses on the earlier ports: merge into an open
  // entry, join an earlier port's new entry, take the next free tag, or retry. The array's
  // hit results come last in the cycle and only select among the plans.
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned c = 0; c < PLANS; c++) begin
        logic [PORTS-1:0] opens;
        logic [PORTS-1:0][PORTS-1:0] rank;
        logic [PORTS-1:0] rank_next;
        logic joined;
        opens = '0;
        rank = '0;
        rank_next = PORTS'(1);

        // Rank the new entries of the earlier ports and this one in port order
        for (int unsigned q = 0; q <= p; q++) begin
          logic wants;
          wants = ((q == p) || c[q]) && !hit_any[q];
          joined = 1'b0;
          rank[q] = rank_next;
          for (int unsigned r = 0; r < q; r++) begin
            if (!joined && opens[r] && same_key[q][r]) begin
              rank[q] = rank[r];
              joined = 1'b1;
            end
          end
          opens[q] = wants && !joined;
          if (opens[q]) rank_next = rank_next << 1;
        end

        // Read the tag and slot of the rank from the free list
        plan[p][c] = '0;
        for (int unsigned k = 0; k < PORTS; k++) begin
          if (rank[p][k]) begin
            plan[p][c].tag = free_tag[k];
            plan[p][c].slot = free_slot[k];
            plan[p][c].alloc = opens[p] && free_found[k];
            plan[p][c].retry = !hit_any[p] && !free_found[k];
          end
        end
        if (hit_any[p]) plan[p][c].tag = hit_tag[p];
      end
    end
  end

  // Select each port's plan by the misses of the earlier ports
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      logic [PLANS-1:0] earlier;
      earlier = PLANS'(miss_valid) & PLANS'((1 << p) - 1);
      miss_tag[p] = plan[p][earlier].tag;
      miss_retry[p] = miss_valid[p] && plan[p][earlier].retry;
    end
  end

  // Keep the slot of each plan that allocates, for the next cycle to pick
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned c = 0; c < PLANS; c++) begin
        plan_slot[p][c] = plan[p][c].alloc ? plan[p][c].slot : '0;
      end
    end
  end

  // Count the new entries of every set of misses. Allocations take the free list in order, so
  // the count alone gives the entries taken.
  always_comb begin
    for (int unsigned c = 0; c < MISS_SETS; c++) begin
      count_plan[c] = '0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (c[p]) count_plan[c] += COUNT_W'(plan[p][c & ((1 << p) - 1)].alloc);
      end
    end
  end

  // List the next cycle's free entries for each count of allocations now, and let the count
  // picked in that cycle choose the list. This keeps the late misses off the wide list.
  // Entries held now and those allocated now are busy then, and an entry drained now cools
  // down. A drained entry is answered and so held, which keeps the drain search off this path.
  assign busy_entries = entry_valid | cooldown_q;

  always_comb begin
    for (int unsigned t = 0; t <= PORTS; t++) begin
      logic [DEPTH-1:0] taken;
      taken = entry_valid;
      for (int unsigned k = 0; k < PORTS; k++) begin
        if (k < t) taken |= free_slot[k];
      end
      free_next[t] = first_free(taken);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_next_q <= {(PORTS + 1) {first_free('0)}};
    else free_next_q <= free_next;
  end

  assign free_slot = free_next_q[staged_count];

  // Pick the next entry to send, round-robin
  assign send_pending = entry_valid & ~entry_sent;
  assign req_load = !req_q.valid || l2_ready;

  always_comb begin
    send_found = 1'b0;
    send_tag   = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      zt_mq_tag_t index;
      index = zt_mq_tag_t'(req_ptr_q + MQ_TAG_W'(i));
      if (!send_found && send_pending[index]) begin
        send_found = 1'b1;
        send_tag   = index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      req_ptr_q <= '0;
    end else if (req_load) begin
      req_q <= '0;
      if (send_found) begin
        req_q.valid <= 1'b1;
        req_q.tag <= send_tag;
        req_q.vpn <= entry_key[send_tag].vpn;
        req_q.access <= entry_key[send_tag].access;
        req_q.priv <= entry_key[send_tag].priv;
        req_q.virt <= entry_key[send_tag].virt;
        req_q.ctx <= ctx_q[send_tag];
        req_q.nonspec <= entry_key[send_tag].nonspec;
        req_q.nofill <= entry_nofill[send_tag] || fence_covered[send_tag];
        req_ptr_q <= send_tag + 1'b1;
      end
    end else if (fence_covered[req_q.tag]) begin
      req_q.nofill <= 1'b1;
    end
  end

  assign l2_req = req_q;

  // Check each answered entry's own access against the returned leaf
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      answer_d[e] = zt_mq_answer(
        l2_rsp,
        entry_key[e].vpn,
        entry_key[e].virt,
        entry_key[e].access,
        entry_key[e].priv,
        entry_key[e].nonspec,
        ctx_q[e]
      );
    end
  end

  // Fill only translations that no fence has touched
  assign rsp_fill = l2_rsp.valid && !l2_rsp.nofill && (l2_rsp.fault.exc == EXC_NONE) &&
      !(|(rsp_waiters & (entry_nofill | fence_covered)));

  // Pick the next answered entry to return, round-robin
  always_comb begin
    drain_found = 1'b0;
    drain_tag   = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      zt_mq_tag_t index;
      index = zt_mq_tag_t'(drain_ptr_q + MQ_TAG_W'(i));
      if (!drain_found && answered_q[index]) begin
        drain_found = 1'b1;
        drain_tag   = index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_rsp_q  <= '0;
      drain_ptr_q <= '0;
    end else begin
      miss_rsp_q <= '0;
      if (drain_found) begin
        miss_rsp_q.valid <= 1'b1;
        miss_rsp_q.tag <= drain_tag;
        miss_rsp_q.ppn <= answer_q[drain_tag].ppn;
        miss_rsp_q.pbmt <= answer_q[drain_tag].pbmt;
        miss_rsp_q.fault <= answer_q[drain_tag].fault;
        miss_rsp_q.nonspec <= answer_q[drain_tag].nonspec;
        drain_ptr_q <= drain_tag + 1'b1;
      end
    end
  end

  assign miss_rsp = miss_rsp_q;

  // Update entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      sent_q <= '0;
      answered_q <= '0;
      open_q <= '0;
      nofill_q <= '0;
      cooldown_q <= '0;
    end else begin
      valid_q <= entry_valid;
      sent_q <= entry_sent;
      answered_q <= answered_q | (rsp_waiters & entry_valid);
      open_q <= open_entries;
      nofill_q <= entry_nofill | fence_covered;
      cooldown_q <= '0;
      if (req_load && send_found) sent_q[send_tag] <= 1'b1;
      if (drain_found) begin
        valid_q[drain_tag] <= 1'b0;
        answered_q[drain_tag] <= 1'b0;
        cooldown_q[drain_tag] <= 1'b1;
      end
    end
  end

  // Register the port keys, the miss flags and the plans of every set of misses. A new entry's
  // key is read from the staging flops in the next cycle and stored one cycle later, which
  // keeps the late allocation decision off the wide key write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_key_q  <= '0;
      staged_miss_q <= '0;
      plan_slot_q   <= '0;
      count_plan_q  <= '0;
    end else begin
      staged_key_q  <= port_key;
      staged_miss_q <= miss_valid;
      plan_slot_q   <= plan_slot;
      count_plan_q  <= count_plan;
    end
  end

  always_comb begin
    entry_key = key_q;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (staged_slot[p][e]) entry_key[e] = staged_key_q[p];
      end
    end
  end

  // Store contexts in every free entry, keys and answers
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        key_q[e] <= '0;
        ctx_q[e] <= '0;
      end else begin
        if (!busy_entries[e]) ctx_q[e] <= ctx;
        key_q[e] <= entry_key[e];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) answer_q[e] <= '0;
      else if (rsp_waiters[e] && entry_valid[e]) answer_q[e] <= answer_d[e];
    end
  end

  // Spread simultaneous allocations over one event pulse each. The count is picked in the cycle
  // after the lookup, because it is decided at the end of the lookup path, so the pulses come one
  // cycle later.
  always_comb begin
    for (int unsigned k = 0; k <= PORTS; k++) begin
      event_next[k] = event_count_q + EVENT_W'(k) - EVENT_W'((event_count_q != '0) || (k != 0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_count_q <= '0;
      event_miss_q  <= 1'b0;
    end else begin
      event_miss_q  <= (event_count_q != '0) || (staged_count != '0);
      event_count_q <= event_next[staged_count];
    end
  end

  assign event_miss = event_miss_q;
  assign idle = !(|entry_valid) && !miss_rsp_q.valid;

endmodule
