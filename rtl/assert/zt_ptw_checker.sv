// Walker protocol checker

module zt_ptw_checker
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    localparam int unsigned CTX_W = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic         clk,
    input logic         rst_n,
    input zt_walk_req_t l2_ptw_req,
    input logic         ptw_l2_ready,
    input logic         ptw_l2_pref_ready,
    input zt_walk_rsp_t ptw_l2_rsp,
    input zt_pmp_req_t  ptw_pmp_req,
    input logic         ptw_mem_arvalid,
    input logic         mem_ptw_arready,
    input zt_axi_ar_t   ptw_mem_ar,
    input logic         mem_ptw_rvalid,
    input logic         ptw_mem_rready,
    input zt_axi_r_t    mem_ptw_r,
    input logic         ptw_mem_awvalid,
    input logic         mem_ptw_awready,
    input zt_axi_aw_t   ptw_mem_aw,
    input logic         ptw_mem_wvalid,
    input logic         mem_ptw_wready,
    input zt_axi_w_t    ptw_mem_w,
    input logic         mem_ptw_bvalid,
    input zt_axi_b_t    mem_ptw_b,
    input logic         ptw_idle,
    input logic         ptw_event_demand_walk,
    input logic         ptw_event_prefetch_walk,
    // fence kills and protection
    input zt_fence_req_t       fence_ptw_kill,
    input zt_fence_req_t       fence_ptw_probe,
    input logic                ptw_fence_hold,
    input logic [WALK_CTX-1:0] kill_hit,
    input logic [WALK_CTX-1:0] protect,
    input logic [WALK_CTX-1:0] ctx_idle,
    input walk_ctx_t [WALK_CTX-1:0] ctx_q,
    input logic                rsp_grant_valid,
    input logic [WALK_CTX-1:0] rsp_onehot,
    input logic                rsp_nofill,
    input logic                beat_valid,
    input logic [WALK_CTX-1:0] beat_onehot,
    input logic                wcache_fill,
    input logic                pointer_fill,
    input logic                leaf_fill,
    input zt_size_e            leaf_fill_size,
    input logic                beat_napot,
    input logic [CTX_W-1:0]    alloc_index,
    input logic [CTX_W-1:0]    beat_index,
    input logic [AXI_ID_W-1:0] beat_id,
    input logic                fill_cancel,
    input logic [WALK_CTX-1:0][1:0] kills_q,
    input logic                step_valid,
    input logic [CTX_W-1:0]    step_index,
    input logic                answer_valid,
    input logic [CTX_W-1:0]    answer_index,
    input logic                step_grant_valid,
    input logic [CTX_W-1:0]    step_grant_index,
    input logic                vs_lookup_valid,
    input wc_vs_key_t          vs_compare_key,
    input logic                g_lookup_valid,
    input wc_g_key_t           g_compare_key
);

  localparam int unsigned IDS = 2 ** AXI_ID_W;
  localparam logic [IDS-1:0] CTX_IDS = IDS'((64'd1 << WALK_CTX) - 1);

  // Random start values mean nothing until a reset has been seen, because a reset held from
  // time zero gives no falling edge. The checker alone uses an initial value for this.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  localparam int unsigned MSHRS = 2 ** MSHR_W;

  logic [IDS-1:0] read_open_q;
  logic [WALK_CTX-1:0] hold_waits_q;
  logic probe_q;
  zt_fence_t probe_fence_q;
  logic [MSHRS-1:0] walk_open_q;
  logic ar_handshake;
  logic req_accept;
  logic aw_handshake;
  logic w_handshake;
  logic [IDS-1:0] atomic_open_q;
  logic [IDS-1:0] atomic_r_q;
  logic [IDS-1:0] atomic_b_q;
  logic [WALK_CTX-1:0] resent_q;
  logic w_second_q;
  logic [PTE_W-1:0] w_compare_q;

  assign ar_handshake = ptw_mem_arvalid && mem_ptw_arready;
  assign req_accept = l2_ptw_req.valid && (l2_ptw_req.prefetch ? ptw_l2_pref_ready : ptw_l2_ready);

  // Track open reads by ID and open walks by MSHR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= '0;
      walk_open_q <= '0;
    end else begin
      if (ar_handshake) read_open_q[ptw_mem_ar.id] <= 1'b1;
      if (mem_ptw_rvalid) read_open_q[mem_ptw_r.id] <= 1'b0;
      if (req_accept) walk_open_q[l2_ptw_req.mshr] <= 1'b1;
      if (ptw_l2_rsp.valid) walk_open_q[ptw_l2_rsp.mshr] <= 1'b0;
    end
  end

  // Track open atomics by ID until both R and B are in
  assign aw_handshake = ptw_mem_awvalid && mem_ptw_awready;
  assign w_handshake = ptw_mem_wvalid && mem_ptw_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atomic_open_q <= '0;
      atomic_r_q <= '0;
      atomic_b_q <= '0;
      w_second_q <= 1'b0;
      w_compare_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (aw_handshake && (ptw_mem_aw.id == AXI_ID_W'(id))) begin
          atomic_open_q[id] <= 1'b1;
          atomic_r_q[id] <= 1'b0;
          atomic_b_q[id] <= 1'b0;
        end else if (atomic_open_q[id]) begin
          if (mem_ptw_rvalid && (mem_ptw_r.id == AXI_ID_W'(id))) atomic_r_q[id] <= 1'b1;
          if (mem_ptw_bvalid && (mem_ptw_b.id == AXI_ID_W'(id))) atomic_b_q[id] <= 1'b1;
          if (atomic_r_q[id] && atomic_b_q[id]) atomic_open_q[id] <= 1'b0;
        end
      end
      if (w_handshake) begin
        w_second_q <= !w_second_q;
        w_compare_q <= ptw_mem_w.data;
      end
    end
  end

  // Count a walk sent again as killed once, without its kill mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resent_q <= '0;
    end else if (req_accept) begin
      resent_q[alloc_index] <= l2_ptw_req.resent && !l2_ptw_req.prefetch;
    end
  end

  // Track the protected walks that a held fence waits on, and the probe before each kill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_waits_q <= '0;
      probe_q <= 1'b0;
      probe_fence_q <= '0;
    end else begin
      if (ptw_fence_hold && (hold_waits_q == '0)) hold_waits_q <= protect & ~ctx_idle;
      else if (!ptw_fence_hold) hold_waits_q <= '0;
      else hold_waits_q <= hold_waits_q & ~ctx_idle;
      probe_q <= fence_ptw_probe.valid;
      probe_fence_q <= fence_ptw_probe.fence;
    end
  end

  // A kill other than the flush of a wake follows a probe of the same fence
  a_kill_after_probe :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_ptw_kill.valid && fence_ptw_kill.fence.kind != FENCE_FLUSH_ALL |->
      probe_q && probe_fence_q == fence_ptw_kill.fence);

  // A fence never kills a protected walk, except the flush of a wake, which finds no walk
  a_no_protected_kill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_ptw_kill.valid && probe_q |-> (kill_hit & protect) == '0);

  // A protected walk answers without a fill and writes no walk cache
  a_protected_nofill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rsp_grant_valid && |(rsp_onehot & protect) |-> rsp_nofill);

  a_protected_no_wcache_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      beat_valid && |(beat_onehot & protect) |-> !wcache_fill);

  // No walk becomes protected while a fence is held, and a held fence is released by the time
  // every protected walk seen at the start of the hold has answered, so it waits one walk
  a_hold_no_new_protect :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_fence_hold && $past(ptw_fence_hold) |-> (protect & ~$past(protect)) == '0);

  a_hold_within_one_walk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_fence_hold && $past(ptw_fence_hold) |-> (hold_waits_q & ~ctx_idle) != '0);

  // AR handshake
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_mem_arvalid && !mem_ptw_arready |=> ptw_mem_arvalid && $stable(
      ptw_mem_ar
  ));

  a_ar_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_mem_arvalid |-> ptw_mem_ar.len == 8'd0 && ptw_mem_ar.size == 3'd3 &&
          ptw_mem_ar.burst == 2'b01);

  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_mem_arvalid |-> int'(ptw_mem_ar.id) < WALK_CTX);

  // One read per ID, and every beat answers an open read
  a_one_read_per_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ar_handshake |-> !read_open_q[ptw_mem_ar.id]);

  a_beat_has_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_ptw_rvalid |-> (read_open_q[mem_ptw_r.id] ||
                          (atomic_open_q[mem_ptw_r.id] && !atomic_r_q[mem_ptw_r.id])) &&
          mem_ptw_r.last);

  // One transaction per context ID, read or atomic
  a_one_transaction_per_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ar_handshake |-> !atomic_open_q[ptw_mem_ar.id]) and
      (aw_handshake |-> !read_open_q[ptw_mem_aw.id] && !atomic_open_q[ptw_mem_aw.id]));

  a_b_has_atomic :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_ptw_bvalid |-> atomic_open_q[mem_ptw_b.id] && !atomic_b_q[mem_ptw_b.id]);

  // AtomicCompare of one PTE, sent only by a walk that some access waits on
  a_aw_compare :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_mem_awvalid |-> ptw_mem_aw.len == 8'd1 && ptw_mem_aw.size == 3'd3 &&
          ptw_mem_aw.atop == AXI_ATOP_COMPARE && ptw_mem_aw.addr[2:0] == 3'd0 &&
          ptw_mem_aw.burst == (ptw_mem_aw.addr[3] ? AXI_BURST_WRAP : AXI_BURST_INCR) &&
          int'(ptw_mem_aw.id) < WALK_CTX);

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_mem_awvalid && !mem_ptw_awready |=> ptw_mem_awvalid && $stable(ptw_mem_aw));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_mem_wvalid && !mem_ptw_wready |=> ptw_mem_wvalid && $stable(ptw_mem_w));

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_mem_wvalid |-> ptw_mem_w.last == w_second_q && ptw_mem_w.strb == '1);

  a_atomic_has_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      aw_handshake |-> ctx_q[CTX_W'(ptw_mem_aw.id)].access != '0 &&
          !ctx_q[CTX_W'(ptw_mem_aw.id)].prefetch)
  else $error("atomic from walk context %0d with an empty access set", ptw_mem_aw.id);

  // The swap value sets only A and D, and D only for a store, or in the G leaf written for
  // the update of a VS leaf
  a_swap_sets_ad :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      w_handshake && w_second_q |-> (ptw_mem_w.data & ~w_compare_q & ~64'hc0) == '0);

  a_swap_d_needs_store :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      w_handshake && w_second_q && ptw_mem_w.data[7] && !w_compare_q[7] |->
          (ctx_q[CTX_W'(ptw_mem_aw.id)].access.store != '0) ||
          ctx_q[CTX_W'(ptw_mem_aw.id)].update_gleaf)
  else $error("atomic of walk context %0d sets D with no store waiting", ptw_mem_aw.id);

  // Require the sampled reset high as well, because disable iff reads the reset after the edge,
  // and a slice reset asserted at one edge and released at the next would otherwise be missed
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && $past(rst_n) |-> ptw_mem_rready);

  a_pmp_address_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_pmp_req.valid |-> ptw_pmp_req.addr[2:0] == 3'd0);

  // One response per accepted walk
  a_walk_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      req_accept |-> !walk_open_q[l2_ptw_req.mshr]);

  a_response_has_walk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_l2_rsp.valid |-> walk_open_q[ptw_l2_rsp.mshr]);

  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_idle |-> walk_open_q == '0 && !ptw_l2_rsp.valid && read_open_q == '0 &&
          atomic_open_q == '0 && !ptw_mem_awvalid && !ptw_mem_wvalid);

  if (WALK_CTX < 3) begin : g_no_prefetch
    a_no_prefetch_below_three :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !ptw_l2_pref_ready);
  end

  a_pref_ready_implies_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ptw_l2_pref_ready |-> ptw_l2_ready);

  a_walk_event_class :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(ptw_event_demand_walk && ptw_event_prefetch_walk));

  // Track the walks covered by a kill. Protected walks count as covered.
  logic [WALK_CTX-1:0] slot_covered;
  logic [WALK_CTX-1:0] slot_killed_d;
  logic [WALK_CTX-1:0] slot_killed_q;
  logic [MSHRS-1:0] walk_killed_q;
  logic fill_q;
  logic [CTX_W-1:0] fill_index_q;

  zt_ptw_kill_track #(
      .WALK_CTX(WALK_CTX)
  ) u_kill_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .l2_ptw_req    (l2_ptw_req),
      .req_accept    (req_accept),
      .fence_ptw_kill(fence_ptw_kill),
      .ctx_q         (ctx_q),
      .alloc_index   (alloc_index),
      .beat_index    (beat_index),
      .wcache_fill   (wcache_fill),
      .slot_covered  (slot_covered),
      .slot_killed_d (slot_killed_d),
      .slot_killed_q (slot_killed_q),
      .walk_killed_q (walk_killed_q),
      .fill_q        (fill_q),
      .fill_index_q  (fill_index_q)
  );

  // Walk-kill rule: no walk cache write and no fillable L2 result from a covered walk
  a_kill_no_walk_cache_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_q && slot_killed_d[fill_index_q] |-> fill_cancel)
  else $error("walk cache written by walk context %0d after a kill", fill_index_q);

  a_kill_no_l2_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_l2_rsp.valid && walk_killed_q[ptw_l2_rsp.mshr] |-> ptw_l2_rsp.nofill)
  else $error("fillable result of MSHR %0d after a kill", ptw_l2_rsp.mshr);

  // Fill an update failure list in order, each used entry with a fault and its own accesses
  function automatic logic failures_ordered(input zt_update_failures_t failures);
    zt_access_set_t seen;
    logic ordered;
    seen = failures[0].access;
    ordered = !(|failures[0].access) || (failures[0].fault.exc != EXC_NONE);
    for (int k = 1; k < UPDATE_FAILURES; k++) begin
      if (|failures[k].access) begin
        ordered &= (|failures[k-1].access) && (failures[k].fault.exc != EXC_NONE) &&
            !(|(seen & failures[k].access));
      end
      seen |= failures[k].access;
    end
    return ordered;
  endfunction

  a_rsp_failures_ordered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_l2_rsp.valid |-> failures_ordered(ptw_l2_rsp.update_failures));

  // A failed update that finds the list full changes its last entry, so every used entry must
  // keep its value until the list empties
  for (genvar i = 0; i < WALK_CTX; i++) begin : g_update_failures
    a_ctx_failures_ordered :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !ctx_idle[i] |-> failures_ordered(ctx_q[i].update_failures))
    else $error("walk context %0d holds a malformed update failure list", i);

    for (genvar k = 0; k < UPDATE_FAILURES; k++) begin : g_entry
      a_update_failures_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          (|ctx_q[i].update_failures[k].access) |=>
              (ctx_q[i].update_failures[k] == $past(ctx_q[i].update_failures[k])) ||
              (ctx_q[i].update_failures == '0))
      else $error("walk context %0d changed update failure %0d", i, k);
    end
  end

  // Keep the kill marks of every live walk in its context, one walk to an MSHR
  for (genvar i = 0; i < WALK_CTX; i++) begin : g_kill_mark
    a_kill_marked :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !ctx_idle[i] && (slot_killed_q[i] || walk_killed_q[ctx_q[i].mshr] ||
                         (kills_q[i] > 2'(resent_q[i]))) |-> ctx_q[i].killed)
    else $error("walk context %0d covered by a kill without its mark", i);

    // A walk sent again ignores every walk-cache hit, also after a kill
    a_resent_uncached :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !ctx_idle[i] && resent_q[i] |-> ctx_q[i].uncached && !ctx_q[i].cache_used)
    else $error("walk context %0d sent again used a walk-cache hit", i);

    // A fault after a pointer hit in the G-stage walk for the VS leaf's write ends the walk so
    // that it is walked again, which needs the walk's own cache mark
    a_write_cached_marked :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !ctx_idle[i] && ctx_q[i].g_write_cached |-> ctx_q[i].cache_used)
    else $error("walk context %0d met a pointer hit for the write without its cache mark", i);

    a_ctx_walk_open :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !ctx_idle[i] |-> walk_open_q[ctx_q[i].mshr])
    else $error("walk context %0d holds MSHR %0d with no open walk", i, ctx_q[i].mshr);

    for (genvar j = i + 1; j < WALK_CTX; j++) begin : g_other
      a_ctx_mshr_unique :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          !ctx_idle[i] && !ctx_idle[j] |-> ctx_q[i].mshr != ctx_q[j].mshr)
      else $error("walk contexts %0d and %0d hold MSHR %0d", i, j, ctx_q[i].mshr);
    end

    a_read_in_read_state :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        read_open_q[i] |-> ctx_q[i].state == CTX_READ)
    else $error("read of walk context %0d open outside READ", i);

    a_atomic_in_atomic_state :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        atomic_open_q[i] |-> ctx_q[i].state == CTX_ATOMIC)
    else $error("atomic of walk context %0d open outside ATOMIC", i);
  end

  // Hold every read, step and PMP answer in flight against a context waiting for it
  a_read_id_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (read_open_q & ~CTX_IDS) == '0);

  a_ar_in_read_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_mem_arvalid |-> ctx_q[CTX_W'(ptw_mem_ar.id)].state == CTX_READ &&
          !read_open_q[ptw_mem_ar.id]);

  // The registered R beat belongs to a context in READ whose read is no longer open
  a_beat_in_read_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      beat_valid |-> int'(beat_id) < WALK_CTX && ctx_q[beat_index].state == CTX_READ &&
          !read_open_q[beat_id] && !(ptw_mem_arvalid && (ptw_mem_ar.id == beat_id)));

  a_step_in_look :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      step_valid |-> ctx_q[step_index].state == CTX_LOOK);

  a_answer_in_pmp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      answer_valid |-> ctx_q[answer_index].state == CTX_PMP);

  // A granted step compares the keys of its walk as it is now, though they were registered
  // in the cycle before
  a_step_vs_key :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      step_grant_valid && vs_lookup_valid |-> vs_compare_key == vs_key(ctx_q[step_grant_index]))
  else $error("walk context %0d looked up the first-stage cache with a stale key", step_grant_index);

  // A store merged since the pick may add the write flag to the live key; a key without it
  // only leaves the store to be walked again
  function automatic wc_g_key_t key_without_write(input wc_g_key_t key);
    wc_g_key_t plain;
    plain = key;
    plain.write = 1'b0;
    return plain;
  endfunction

  a_step_g_key :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      step_grant_valid && g_lookup_valid |->
          key_without_write(g_compare_key) == key_without_write(g_key(ctx_q[step_grant_index])) &&
          (!g_compare_key.write || g_key(ctx_q[step_grant_index]).write))
  else $error("walk context %0d looked up the G-stage caches with a stale key", step_grant_index);

  // N is kept only in a 64 KiB G leaf, never in a non-leaf cache
  a_no_napot_pointer_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pointer_fill |-> !beat_napot);

  a_napot_leaf_fill_size :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      leaf_fill && beat_napot |-> leaf_fill_size == SIZE_64K);

  // Page size a walk can still produce (walk_reach), against its level and mode
  logic [WALK_CTX-1:0] root_step;
  zt_size_e [WALK_CTX-1:0] reach;
  zt_size_e [WALK_CTX-1:0] reach_q;

  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      reach[i] = walk_reach(ctx_q[i]);
      root_step[i] = ((ctx_q[i].state == CTX_STEP) || (ctx_q[i].state == CTX_LOOK)) &&
          ctx_q[i].lookup &&
          (ctx_q[i].stage == (walk_vs_bare(ctx_q[i]) ? STAGE_G : STAGE_S1)) &&
          (ctx_q[i].level == top_level(walk_mode(ctx_q[i])));
    end
  end

  // Keep the reach of the previous cycle, starting from the root size at acceptance
  always_ff @(posedge clk) begin
    for (int i = 0; i < WALK_CTX; i++) reach_q[i] <= reach[i];
    if (req_accept) begin
      reach_q[alloc_index] <= zt_ctx_root_size(l2_ptw_req.ctx, l2_ptw_req.virt);
    end
  end

  for (genvar i = 0; i < WALK_CTX; i++) begin : g_reach
    a_reach_root :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !ctx_idle[i] && root_step[i] |-> reach[i] == zt_ctx_root_size(ctx_q[i].ctx, ctx_q[i].virt))
    else $error("walk context %0d starts from its root with reach %0d", i, reach[i]);

    a_reach_no_growth :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !ctx_idle[i] && !root_step[i] |-> reach[i] <= reach_q[i])
    else $error("reach of walk context %0d grew from %0d to %0d", i, reach_q[i], reach[i]);

    // Until its VS leaf is read, a walk can still produce a 64 KiB page
    a_reach_napot :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !ctx_idle[i] && !(ctx_q[i].nested ? ((ctx_q[i].stage == STAGE_G) && ctx_q[i].g_final) :
                          (ctx_q[i].state == CTX_DONE)) |-> reach[i] >= SIZE_64K)
    else $error("walk context %0d before its VS leaf has reach %0d", i, reach[i]);

    a_reach_leaf :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (ctx_q[i].state == CTX_DONE) && (ctx_q[i].fault.exc == EXC_NONE) |->
            (ctx_q[i].leaf.vs_size <= reach[i]) && (ctx_q[i].size <= ctx_q[i].leaf.vs_size))
    else $error("walk context %0d ended with a page above its reach %0d", i, reach[i]);
  end

endmodule

bind zt_ptw zt_ptw_checker #(
    .WALK_CTX(WALK_CTX)
) u_ptw_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .l2_ptw_req             (l2_ptw_req),
    .ptw_l2_ready           (ptw_l2_ready),
    .ptw_l2_pref_ready      (ptw_l2_pref_ready),
    .ptw_l2_rsp             (ptw_l2_rsp),
    .ptw_pmp_req            (ptw_pmp_req),
    .ptw_mem_arvalid        (ptw_mem_arvalid),
    .mem_ptw_arready        (mem_ptw_arready),
    .ptw_mem_ar             (ptw_mem_ar),
    .mem_ptw_rvalid         (mem_ptw_rvalid),
    .ptw_mem_rready         (ptw_mem_rready),
    .mem_ptw_r              (mem_ptw_r),
    .ptw_mem_awvalid        (ptw_mem_awvalid),
    .mem_ptw_awready        (mem_ptw_awready),
    .ptw_mem_aw             (ptw_mem_aw),
    .ptw_mem_wvalid         (ptw_mem_wvalid),
    .mem_ptw_wready         (mem_ptw_wready),
    .ptw_mem_w              (ptw_mem_w),
    .mem_ptw_bvalid         (mem_ptw_bvalid),
    .mem_ptw_b              (mem_ptw_b),
    .ptw_idle               (ptw_idle),
    .ptw_event_demand_walk  (ptw_event_demand_walk),
    .ptw_event_prefetch_walk(ptw_event_prefetch_walk),
    .fence_ptw_kill         (fence_ptw_kill),
    .fence_ptw_probe        (fence_ptw_probe),
    .ptw_fence_hold         (ptw_fence_hold),
    .kill_hit               (kill_hit),
    .protect                (protect),
    .ctx_idle               (ctx_idle),
    .ctx_q                  (ctx_q),
    .rsp_grant_valid        (rsp_grant_valid),
    .rsp_onehot             (WALK_CTX'(1) << rsp_index),
    .rsp_nofill             (rsp_d.nofill),
    .beat_valid             (beat_valid),
    .beat_onehot            (WALK_CTX'(1) << beat_index),
    .wcache_fill            (vs_fill_valid || gnode_fill_valid || gleaf_fill_valid),
    .pointer_fill           (vs_fill_valid || gnode_fill_valid),
    .leaf_fill              (gleaf_fill_valid),
    .leaf_fill_size         (gleaf_fill.size),
    .beat_napot             (beat_r_q.data[63]),
    .alloc_index            (alloc_index),
    .beat_index             (beat_index),
    .beat_id                (beat_r_q.id),
    .fill_cancel            (fill_cancel),
    .kills_q                (kills_q),
    .step_valid             (step_valid),
    .step_index             (step_index),
    .answer_valid           (answer_valid),
    .answer_index           (answer_index),
    .step_grant_valid       (step_grant_valid),
    .step_grant_index       (step_grant_index),
    .vs_lookup_valid        (vs_lookup_valid),
    .vs_compare_key         (vs_compare_key),
    .g_lookup_valid         (g_lookup_valid),
    .g_compare_key          (g_compare_key)
);
