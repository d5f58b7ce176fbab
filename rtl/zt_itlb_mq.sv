// ITLB miss queue, one demand entry and one hint entry

module zt_itlb_mq
  import zt_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input zt_ctx_t ctx,

    // demand miss from the lookup port
    input  logic       miss_valid,
    input  zt_vpn_t    miss_vpn,
    input  logic       miss_virt,
    input  zt_access_e miss_access,
    input  zt_priv_e   miss_priv,
    output zt_mq_tag_t miss_tag,
    output logic       miss_retry,

    // next-page hint
    input logic     hint_valid,
    input zt_vpn_t  hint_vpn,
    input logic     hint_virt,
    input zt_priv_e hint_priv,

    // fence start
    input logic      fence_start,
    input zt_fence_t fence,

    // L2 side
    output zt_l2_req_t                     l2_req,
    input  logic                           l2_ready,
    input  zt_l2_rsp_t                     l2_rsp,
    output logic       [ITLB_MQ_DEPTH-1:0] l2_merge,
    output logic                           rsp_fill,

    // miss responses and status
    output zt_miss_rsp_t miss_rsp,
    output logic         idle,
    output logic         event_miss
);

  localparam int unsigned DEPTH = ITLB_MQ_DEPTH;
  localparam int unsigned DEMAND = 0;
  localparam int unsigned HINT = 1;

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
  logic hint_demand_q;
  mq_key_t [DEPTH-1:0] key_q;
  zt_ctx_t [DEPTH-1:0] ctx_q;
  zt_mq_answer_t [DEPTH-1:0] answer_q;
  zt_mq_answer_t [DEPTH-1:0] answer_d;

  zt_ctx_t ctx_prev_q;
  logic ctx_stable;
  mq_key_t demand_key;
  mq_key_t hint_key;
  logic [DEPTH-1:0] rsp_waiters;
  logic [DEPTH-1:0] fence_covered;
  logic [DEPTH-1:0] open_entries;
  logic [DEPTH-1:0] busy_entries;
  logic [DEPTH-1:0] merge_entries;
  logic demand_alloc;
  logic hint_alloc;
  logic hint_blocked;
  logic hint_block_valid_q;
  mq_key_t hint_block_key_q;

  zt_l2_req_t req_q;
  logic [DEPTH-1:0] send_pending;
  logic send_found;
  logic send_index;
  logic req_load;

  logic [DEPTH-1:0] drain_ready;
  logic drain_found;
  logic drain_index;
  logic hint_drop;
  logic hint_drop_fault;
  logic hint_redo;
  logic [DEPTH-1:0] l2_merge_q;
  zt_miss_rsp_t miss_rsp_q;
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
        key_q[e].virt,
        zt_ctx_vmid(
          ctx_q[e], key_q[e].virt
        ),
        zt_ctx_asid(
          ctx_q[e], key_q[e].virt),
        key_q[e].vpn,
        zt_ctx_root_size(
          ctx_q[e], key_q[e].virt)
      );
    end
  end

  assign open_entries = valid_q & ~answered_q & ~closed_q & ~rsp_waiters & ~fence_covered &
      ctx_current_q & {DEPTH{ctx_stable}};
  assign busy_entries = valid_q | cooldown_q;

  // Merge a demand miss into either entry, or allocate the demand entry
  assign demand_key = '{vpn: miss_vpn, virt: miss_virt, access : miss_access, priv: miss_priv};

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      merge_entries[e] = miss_valid && open_entries[e] && (key_q[e] == demand_key);
    end
  end

  assign demand_alloc = miss_valid && !(|merge_entries) && !busy_entries[DEMAND];
  assign miss_retry = miss_valid && !(|merge_entries) && !demand_alloc;
  assign miss_tag = merge_entries[HINT] ? zt_mq_tag_t'(HINT) : zt_mq_tag_t'(DEMAND);

  // Take a hint unless its page is already asked for or it faulted last time
  assign hint_key = '{vpn: hint_vpn, virt: hint_virt, access : ACC_FETCH, priv: hint_priv};
  assign hint_blocked = hint_block_valid_q && (hint_block_key_q == hint_key);
  assign hint_alloc = hint_valid && !busy_entries[HINT] && !hint_blocked &&
      !(miss_valid && (miss_vpn == hint_vpn)) &&
      !(valid_q[DEMAND] && (key_q[DEMAND].vpn == hint_vpn));

  // Send the demand entry first
  assign send_pending = valid_q & ~sent_q;
  assign req_load = !req_q.valid || l2_ready;
  assign send_found = |send_pending;
  assign send_index = !send_pending[DEMAND];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (req_load) begin
      req_q <= '0;
      if (send_found) begin
        req_q.valid <= 1'b1;
        req_q.tag <= zt_mq_tag_t'(send_index);
        req_q.vpn <= key_q[send_index].vpn;
        req_q.access <= key_q[send_index].access;
        req_q.priv <= key_q[send_index].priv;
        req_q.virt <= key_q[send_index].virt;
        req_q.ctx <= ctx_q[send_index];
        req_q.nonspec <= 1'b1;
        req_q.hint <= send_index && !hint_demand_q && !merge_entries[HINT];
        req_q.nofill <= nofill_q[send_index] || fence_covered[send_index];
      end
    end else begin
      if (fence_covered[req_q.tag[0]]) req_q.nofill <= 1'b1;
      if (merge_entries[HINT]) req_q.hint <= 1'b0;
    end
  end

  assign l2_req = req_q;

  // Tell the L2 of a fetch that merged into a hint it was already sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) l2_merge_q <= '0;
    else l2_merge_q <= {merge_entries[HINT] && sent_q[HINT] && !hint_demand_q, 1'b0};
  end

  assign l2_merge = l2_merge_q;

  // Check each answered entry's own access against the returned leaf
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      answer_d[e] = zt_mq_answer(
        l2_rsp,
        key_q[e].vpn,
        key_q[e].virt,
        key_q[e].access,
        key_q[e].priv,
        1'b1,
        ctx_q[e]
      );
    end
  end

  // Fill only translations that no fence has touched
  assign rsp_fill = l2_rsp.valid && !l2_rsp.nofill && (l2_rsp.fault.exc == EXC_NONE) &&
      !(|(rsp_waiters & (nofill_q | fence_covered)));

  // Send a merged hint again, as a demand miss, when it is answered with an A-clear fault that
  // the fetch may clear. The L2 checks its waiters two cycles before the answer arrives here, so
  // it does not keep a fetch that merged in the last three cycles.
  assign hint_redo = answered_q[HINT] && hint_demand_q &&
      (answer_q[HINT].fault.reason == RSN_A_CLEAR) && (answer_q[HINT].fault.exc != EXC_ACCESS) &&
      zt_update_on(ctx_q[HINT], key_q[HINT].virt, answer_q[HINT].fault.exc);

  // Return answered demand entries, drop answered hints nobody waits for
  assign drain_ready = answered_q & {hint_demand_q && !hint_redo, 1'b1};
  assign drain_found = |drain_ready;
  assign drain_index = !drain_ready[DEMAND];
  assign hint_drop = answered_q[HINT] && !hint_demand_q;
  assign hint_drop_fault = hint_drop && (answer_q[HINT].fault.exc != EXC_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_rsp_q <= '0;
    end else begin
      miss_rsp_q <= '0;
      if (drain_found) begin
        miss_rsp_q.valid <= 1'b1;
        miss_rsp_q.tag   <= zt_mq_tag_t'(drain_index);
        miss_rsp_q.ppn   <= answer_q[drain_index].ppn;
        miss_rsp_q.pbmt  <= answer_q[drain_index].pbmt;
        miss_rsp_q.fault <= answer_q[drain_index].fault;
      end
    end
  end

  assign miss_rsp = miss_rsp_q;

  // Remember a faulting hint until the next fence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_block_valid_q <= 1'b0;
      hint_block_key_q   <= '0;
    end else if (hint_drop_fault) begin
      hint_block_valid_q <= 1'b1;
      hint_block_key_q   <= key_q[HINT];
    end else if (fence_start) begin
      hint_block_valid_q <= 1'b0;
    end
  end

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
      hint_demand_q <= 1'b0;
    end else begin
      cooldown_q <= '0;
      ctx_current_q <= ctx_current_q & {DEPTH{ctx_stable}};
      closed_q <= closed_q | fence_covered;
      nofill_q <= nofill_q | fence_covered;
      answered_q <= answered_q | (rsp_waiters & valid_q);
      if (merge_entries[HINT]) hint_demand_q <= 1'b1;
      if (req_load && send_found) sent_q[send_index] <= 1'b1;
      if (hint_redo) begin
        sent_q[HINT] <= 1'b0;
        answered_q[HINT] <= 1'b0;
      end
      if (drain_found) begin
        valid_q[drain_index] <= 1'b0;
        answered_q[drain_index] <= 1'b0;
        if (drain_index == 1'(HINT)) hint_demand_q <= 1'b0;
        cooldown_q[drain_index] <= 1'b1;
      end
      if (hint_drop) begin
        valid_q[HINT] <= 1'b0;
        answered_q[HINT] <= 1'b0;
        cooldown_q[HINT] <= 1'b1;
      end
      if (demand_alloc) begin
        valid_q[DEMAND] <= 1'b1;
        sent_q[DEMAND] <= 1'b0;
        answered_q[DEMAND] <= 1'b0;
        closed_q[DEMAND] <= 1'b0;
        nofill_q[DEMAND] <= 1'b0;
        ctx_current_q[DEMAND] <= 1'b1;
      end
      if (hint_alloc) begin
        valid_q[HINT] <= 1'b1;
        sent_q[HINT] <= 1'b0;
        answered_q[HINT] <= 1'b0;
        closed_q[HINT] <= 1'b0;
        nofill_q[HINT] <= 1'b0;
        ctx_current_q[HINT] <= 1'b1;
        hint_demand_q <= 1'b0;
      end
    end
  end

  // Store keys, contexts and answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q <= '0;
      ctx_q <= '0;
      answer_q <= '0;
    end else begin
      if (demand_alloc) begin
        key_q[DEMAND] <= demand_key;
        ctx_q[DEMAND] <= ctx;
      end
      if (hint_alloc) begin
        key_q[HINT] <= hint_key;
        ctx_q[HINT] <= ctx;
      end
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (rsp_waiters[e] && valid_q[e]) answer_q[e] <= answer_d[e];
      end
    end
  end

  // Count demand misses that need the L2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) event_miss_q <= 1'b0;
    else event_miss_q <= demand_alloc || (merge_entries[HINT] && !hint_demand_q);
  end

  assign event_miss = event_miss_q;
  assign idle = !(|valid_q) && !miss_rsp_q.valid;

endmodule
