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
  localparam int unsigned PLANS = 2 ** PORTS;

  typedef struct packed {
    zt_vpn_t vpn;
    logic virt;
    zt_access_e access;
    zt_priv_e priv;
  } mq_key_t;

  // Entry state
  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] sent_q;
  logic [DEPTH-1:0] answered_q;
  logic [DEPTH-1:0] closed_q;
  logic [DEPTH-1:0] nofill_q;
  logic [DEPTH-1:0] ctx_current_q;
  logic [DEPTH-1:0] cooldown_q;
  mq_key_t [DEPTH-1:0] key_q;
  mq_key_t [DEPTH-1:0] entry_key;
  mq_key_t [PORTS-1:0] staged_key_q;
  logic [PORTS-1:0][DEPTH-1:0] staged_slot_q;
  zt_ctx_t [DEPTH-1:0] ctx_q;
  zt_mq_answer_t [DEPTH-1:0] answer_q;

  zt_ctx_t ctx_prev_q;
  logic ctx_stable;
  mq_key_t [PORTS-1:0] port_key;
  logic [DEPTH-1:0] rsp_waiters;
  logic [DEPTH-1:0] fence_covered;
  logic [DEPTH-1:0] open_entries;
  logic [DEPTH-1:0] busy_entries;
  logic [PORTS-1:0][DEPTH-1:0] free_slot;
  logic [COUNT_W-1:0] free_count;
  logic [PORTS-1:0][DEPTH-1:0] alloc_slot;
  logic [PORTS-1:0] alloc;
  logic [COUNT_W-1:0] alloc_count;
  logic [DEPTH-1:0] alloc_any;
  logic [PORTS-1:0][DEPTH-1:0] hit_entries;
  logic [PORTS-1:0][PORTS-1:0] same_key;

  typedef struct packed {
    logic [PORTS-1:0] alloc;
    logic [PORTS-1:0][DEPTH-1:0] slot;
    logic [COUNT_W-1:0] count;
    logic [DEPTH-1:0] any;
    zt_mq_tag_t [PORTS-1:0] tag;
    logic [PORTS-1:0] retry;
  } alloc_plan_t;

  alloc_plan_t [PLANS-1:0] plan;
  alloc_plan_t chosen;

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

  // Close entries answered now or covered by a starting fence
  assign rsp_waiters = l2_rsp.valid ? l2_rsp.waiters[DEPTH-1:0] : '0;

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      fence_covered[e] = fence_start && valid_q[e] && zt_fence_hits_walk(
        fence,
        entry_key[e].virt,
        zt_ctx_vmid(
          ctx_q[e], entry_key[e].virt
        ),
        zt_ctx_asid(
          ctx_q[e], entry_key[e].virt),
        entry_key[e].vpn,
        zt_ctx_root_size(
          ctx_q[e], entry_key[e].virt)
      );
    end
  end

  assign open_entries = valid_q & ~answered_q & ~closed_q & ~rsp_waiters & ~fence_covered &
      ctx_current_q & {DEPTH{ctx_stable}};

  // Reserve up to one free tag per port from the state alone
  assign busy_entries = valid_q | cooldown_q;

  always_comb begin
    logic [DEPTH-1:0] taken;
    taken = busy_entries;
    free_count = '0;
    for (int unsigned k = 0; k < PORTS; k++) begin
      logic found;
      found = 1'b0;
      free_slot[k] = '0;
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (!found && !taken[e]) begin
          free_slot[k][e] = 1'b1;
          found = 1'b1;
        end
      end
      taken |= free_slot[k];
      free_count += COUNT_W'(found);
    end
  end

  // Compare each port's key with the stored and staged keys apart, and with the earlier ports
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      port_key[p] = {miss_vpn[p], miss_virt[p], miss_access[p], miss_priv[p]};
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        logic key_equal;
        key_equal = (key_q[e] == port_key[p]);
        for (int unsigned s = 0; s < PORTS; s++) begin
          if (staged_slot_q[s][e]) key_equal = (staged_key_q[s] == port_key[p]);
        end
        hit_entries[p][e] = open_entries[e] && key_equal;
      end
      for (int unsigned q = 0; q < PORTS; q++) begin
        same_key[p][q] = (q < p) && (port_key[q] == port_key[p]);
      end
    end
  end

  // Merge into an open entry, join an earlier port's new entry, or allocate
  // A plan is built for every set of missing ports and the real misses select one at the end.
  // The miss decision arrives late, after the array's compare and permission check, and must
  // not pass through the port-to-port allocation chain.
  always_comb begin
    for (int unsigned c = 0; c < PLANS; c++) begin
      logic [PORTS-1:0] missing;
      logic [PORTS-1:0] alloc_v;
      logic [PORTS-1:0][DEPTH-1:0] slot_v;
      logic [COUNT_W-1:0] count_v;
      missing = PORTS'(c);
      alloc_v = '0;
      slot_v = '0;
      count_v = '0;
      plan[c] = '0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        logic [DEPTH-1:0] join_entries;
        join_entries = '0;
        for (int unsigned q = 0; q < PORTS; q++) begin
          if (alloc_v[q] && same_key[p][q]) join_entries = slot_v[q];
        end
        for (int unsigned k = 0; k < PORTS; k++) begin
          if (count_v == COUNT_W'(k)) slot_v[p] = free_slot[k];
        end
        alloc_v[p] = missing[p] && !(|hit_entries[p]) && !(|join_entries) &&
            (count_v < free_count);
        plan[c].retry[p] = missing[p] && !(|hit_entries[p]) && !(|join_entries) && !alloc_v[p];
        for (int unsigned e = 0; e < DEPTH; e++) begin
          if (hit_entries[p][e] || join_entries[e] || (alloc_v[p] && slot_v[p][e])) begin
            plan[c].tag[p] = zt_mq_tag_t'(e);
          end
        end
        if (alloc_v[p]) plan[c].any |= slot_v[p];
        count_v += COUNT_W'(alloc_v[p]);
      end
      plan[c].alloc = alloc_v;
      plan[c].slot  = slot_v;
      plan[c].count = count_v;
    end
  end

  // Select the plan of this cycle's misses
  always_comb begin
    chosen      = plan[miss_valid];
    alloc       = chosen.alloc;
    alloc_slot  = chosen.slot;
    alloc_count = chosen.count;
    alloc_any   = chosen.any;
    miss_tag    = chosen.tag;
    miss_retry  = chosen.retry;
  end

  // Pick the next entry to send, round-robin
  assign send_pending = valid_q & ~sent_q;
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
        req_q.nofill <= nofill_q[send_tag] || fence_covered[send_tag];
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
        ctx_q[e]
      );
    end
  end

  // Fill only translations that no fence has touched
  assign rsp_fill = l2_rsp.valid && !l2_rsp.nofill && (l2_rsp.fault.exc == EXC_NONE) &&
      !(|(rsp_waiters & (nofill_q | fence_covered)));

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
      closed_q <= '0;
      nofill_q <= '0;
      ctx_current_q <= '0;
      cooldown_q <= '0;
    end else begin
      cooldown_q <= '0;
      ctx_current_q <= ctx_current_q & {DEPTH{ctx_stable}};
      closed_q <= closed_q | fence_covered;
      nofill_q <= nofill_q | fence_covered;
      answered_q <= answered_q | (rsp_waiters & valid_q);
      if (req_load && send_found) sent_q[send_tag] <= 1'b1;
      if (drain_found) begin
        valid_q[drain_tag] <= 1'b0;
        answered_q[drain_tag] <= 1'b0;
        cooldown_q[drain_tag] <= 1'b1;
      end
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (alloc_any[e]) begin
          valid_q[e] <= 1'b1;
          sent_q[e] <= 1'b0;
          answered_q[e] <= 1'b0;
          closed_q[e] <= 1'b0;
          nofill_q[e] <= 1'b0;
          ctx_current_q[e] <= 1'b1;
        end
      end
    end
  end

  // Store keys one cycle after allocation, and read a new entry's key from the staging
  // flops meanwhile. This keeps the late allocation decision off the wide key write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_key_q  <= '0;
      staged_slot_q <= '0;
    end else begin
      staged_key_q <= port_key;
      for (int unsigned p = 0; p < PORTS; p++) begin
        staged_slot_q[p] <= alloc[p] ? alloc_slot[p] : '0;
      end
    end
  end

  always_comb begin
    entry_key = key_q;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (staged_slot_q[p][e]) entry_key[e] = staged_key_q[p];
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
      else if (rsp_waiters[e] && valid_q[e]) answer_q[e] <= answer_d[e];
    end
  end

  // Spread simultaneous allocations over one event pulse each. The allocation count is
  // registered first, because it is decided at the end of the lookup path and the count's
  // adder does not fit behind it. The pulses come one cycle later.
  logic [COUNT_W-1:0] alloc_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alloc_count_q <= '0;
    else alloc_count_q <= alloc_count;
  end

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
      event_miss_q  <= (event_count_q != '0) || (alloc_count_q != '0);
      event_count_q <= event_next[alloc_count_q];
    end
  end

  assign event_miss = event_miss_q;
  assign idle = !(|valid_q) && !miss_rsp_q.valid;

endmodule
