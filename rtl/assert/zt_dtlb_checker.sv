// DTLB checker

module zt_dtlb_checker
  import zt_pkg::*;
#(
    parameter  int unsigned ENTRIES = DTLB_ENTRIES_DEFAULT,
    localparam int unsigned PORTS   = DTLB_PORTS,
    localparam int unsigned DEPTH   = DTLB_MQ_DEPTH,
    localparam int unsigned KEY_W   = VPN_W + 1 + $bits(zt_access_e) + $bits(zt_priv_e) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic ret_rst_n,
    input logic ret_hold,
    input logic ports_open,
    input zt_ctx_t ctx,
    input zt_lookup_req_t [PORTS-1:0] lookup_req,
    input logic [PORTS-1:0] lookup_fire,
    input logic [PORTS-1:0] array_hit,
    input zt_check_t [PORTS-1:0] array_check,
    input logic [PORTS-1:0] array_nonspec,
    input logic [PORTS-1:0] ready,
    input zt_lookup_rsp_t [PORTS-1:0] rsp,
    input logic [PORTS-1:0][ENTRIES-1:0] match,
    input logic [ENTRIES-1:0] valid_q,
    input zt_entry_t [ENTRIES-1:0] entry_q,
    input logic [ENTRIES-1:0] fill_onehot,
    input logic [ENTRIES-1:0] slot_q,
    input logic [PORTS-1:0] fill_match,
    input logic [PORTS-1:0] miss_valid,
    input logic [PORTS-1:0] miss_retry,
    input zt_mq_tag_t [PORTS-1:0] miss_tag,
    input logic [PORTS-1:0][DEPTH-1:0] staged_slot,
    input logic [DEPTH-1:0] staged_any,
    input logic [$clog2(PORTS+1)-1:0] staged_count,
    input logic [DEPTH-1:0] mq_valid,
    input logic [DEPTH-1:0] mq_sent,
    input logic [DEPTH-1:0] mq_answered,
    input logic [DEPTH-1:0] mq_cooldown_q,
    input logic [DEPTH-1:0] rsp_waiters,
    input logic [3:0] event_count_q,
    input logic fence_start,
    input zt_fence_t fence,
    input logic [DEPTH-1:0] mq_nofill,
    input zt_ctx_t [DEPTH-1:0] mq_ctx_q,
    input logic [DEPTH-1:0][KEY_W-1:0] mq_key,
    input logic [PORTS-1:0][KEY_W-1:0] port_key,
    input logic [PORTS-1:0][DEPTH-1:0] hit_entries,
    input logic [DEPTH-1:0] mq_open,
    input logic [PORTS-1:0][DEPTH-1:0] free_slot,
    input zt_ctx_t ctx_prev_q,
    input logic req_load,
    input logic send_found,
    input zt_mq_tag_t send_tag,
    input logic rsp_fill,
    // Only the handshake fields of the channels are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input zt_l2_req_t l2_req,
    input logic l2_ready,
    input zt_l2_rsp_t l2_rsp,
    input zt_miss_rsp_t miss_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Arm the checks once each reset has been seen and released, because the start
  // state is random and the slice resets may reach this unit some cycles late
  // Only a checker may start flags from declarations like these.
  /* verilator lint_off PROCASSINIT */
  bit rst_seen = 1'b0;
  bit ret_rst_seen = 1'b0;
  bit armed = 1'b0;
  bit ret_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) if (!rst_n) rst_seen <= 1'b1;
  always @(posedge clk or negedge ret_rst_n) if (!ret_rst_n) ret_rst_seen <= 1'b1;
  always @(posedge clk or negedge rst_n) armed <= rst_seen && rst_n;
  always @(posedge clk or negedge ret_rst_n) ret_armed <= ret_rst_seen && ret_rst_n;

  // Keep the last cycle's held and cooling entries for the checks of the staged ones
  logic [DEPTH-1:0] held_q;
  logic [DEPTH-1:0] busy_q;
  logic [DEPTH-1:0] cooling_q;

  always_ff @(posedge clk) begin
    held_q    <= mq_valid;
    busy_q    <= mq_valid | mq_cooldown_q;
    cooling_q <= mq_cooldown_q;
  end

  // Hit select and array contents
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_one_hit :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(
        {fill_match[p], match[p]}
    ))
    else $error("port %0d matches several entries: %b, fill %b", p, match[p], fill_match[p]);

    a_answer_next :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) rsp[p].valid == $past(
        lookup_fire[p]
    ))
    else $error("port %0d answer not one cycle after its request", p);

    a_ready_open :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) ready[p] == ports_open);

    // Ask for a non-speculative retry only for a speculative store that hit D clear in a stage
    // with update on, and never send it to the miss queue
    a_nonspec_store :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        (rsp[p].valid && (rsp[p].kind == RSP_NONSPEC)) |-> $past(
        lookup_fire[p] && array_hit[p] && (lookup_req[p].access == ACC_STORE) &&
        !lookup_req[p].nonspec && (array_check[p].reason == RSN_D_CLEAR) &&
        zt_update_on(ctx, lookup_req[p].virt, array_check[p].exc)
    ))
    else $error("port %0d answered retry non-speculative to a lookup that may not have it", p);

    a_nonspec_no_miss :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        array_nonspec[p] |-> !miss_valid[p])
    else $error("port %0d sent a store answered retry non-speculative to the miss queue", p);

    // Merge only into an entry of the current context, SUM, MXR and ADUE bits included
    for (genvar e = 0; e < DEPTH; e++) begin : g_merge_ctx
      a_merge_ctx :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
          hit_entries[p][e] |-> (mq_ctx_q[e] == ctx))
      else $error("port %0d merged into entry %0d of another context", p, e);
    end

    // Never merge into an entry that is answered, answered now or free. A tag that is not
    // merged into must be one that the next cycle stages.
    logic tagged_q;
    logic closed_q;
    logic retry_q;
    zt_mq_tag_t tag_q;

    always_ff @(posedge clk) begin
      tagged_q <= miss_valid[p] && !miss_retry[p];
      closed_q <= !mq_valid[miss_tag[p]] || mq_answered[miss_tag[p]] || rsp_waiters[miss_tag[p]];
      retry_q  <= miss_retry[p];
      tag_q    <= miss_tag[p];
    end

    a_merge_open :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        (tagged_q && closed_q) |-> staged_any[tag_q])
    else $error("port %0d merged into closed tag %0d", p, tag_q);

    // Stage only the tag of a port that missed without a retry
    a_staged_tag :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        (staged_slot[p] != '0) |-> (tagged_q && (staged_slot[p] == (DEPTH'(1) << tag_q))))
    else $error("port %0d staged slot %b for tag %0d", p, staged_slot[p], tag_q);

    // Retry only with every tag busy
    a_retry_full :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        retry_q |-> ((busy_q | staged_any) == '1))
    else $error("port %0d retried with a free tag", p);

    // Find a key in at most one open entry
    a_merge_unique :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(hit_entries[p]))
    else $error("port %0d key held by open entries %b", p, hit_entries[p]);

    // Share one tag between misses with one key, and never between two keys
    for (genvar q = 0; q < p; q++) begin : g_earlier
      a_same_key_tag :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
          (miss_valid[p] && miss_valid[q] && !miss_retry[p] && !miss_retry[q]) |->
          ((miss_tag[p] == miss_tag[q]) == (port_key[p] == port_key[q])))
      else $error("ports %0d and %0d got tags %0d and %0d", q, p, miss_tag[q], miss_tag[p]);
    end
  end

  // Stage one free slot for each allocating port, and count them for the free list
  logic [PORTS-1:0] staged_ports;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) staged_ports[p] = (staged_slot[p] != '0);
  end

  a_alloc_slots :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ($countones(staged_any) == $countones(staged_ports)) &&
      (32'(staged_count) == $countones(staged_ports)))
  else $error("staged entries %b, ports %b, count %0d", staged_any, staged_ports, staged_count);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (staged_any & held_q) == '0)
  else $error("staged entries %b were held", staged_any);

  // Keep the registered free list equal to the first free entries of the held state
  logic [PORTS-1:0][DEPTH-1:0] free_expect;
  logic [PORTS-1:0] found_expect;

  always_comb begin
    logic [DEPTH-1:0] taken;
    taken = mq_valid | mq_cooldown_q;
    free_expect = '0;
    found_expect = '0;
    for (int unsigned k = 0; k < PORTS; k++) begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (!found_expect[k] && !taken[e]) begin
          free_expect[k][e] = 1'b1;
          found_expect[k] = 1'b1;
        end
      end
      taken |= free_expect[k];
    end
  end

  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      free_slot == free_expect)
  else $error("free list %h does not match the held entries, expected %h", free_slot,
              free_expect);

  // Answered and open entries are held, open ones are not answered, and staged entries hold
  // the last cycle's context
  a_answered_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (mq_answered & (~mq_valid | staged_any)) == '0)
  else $error("answered entries %b not held or staged", mq_answered);

  a_open_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (mq_open & ~(mq_valid & ~mq_answered)) == '0)
  else $error("open entries %b not held or answered", mq_open);

  for (genvar e = 0; e < DEPTH; e++) begin : g_staged
    a_staged_ctx :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        staged_any[e] |-> (mq_ctx_q[e] == ctx_prev_q))
    else $error("staged entry %0d does not hold the last cycle's context", e);
  end

  // Check entry overlap and retention in the array
  zt_l1_entry_check #(
      .ENTRIES(ENTRIES)
  ) u_entry_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .ret_rst_n  (ret_rst_n),
      .armed      (armed),
      .ret_armed  (ret_armed),
      .ret_hold   (ret_hold),
      .valid_q    (valid_q),
      .entry_q    (entry_q),
      .fill_onehot(fill_onehot),
      .slot_q     (slot_q)
  );

  // Miss queue and L2 channel
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (l2_req.valid && !l2_ready) |=> (l2_req.valid && $stable(
      l2_req.tag
  ) && $stable(
      l2_req.vpn
  )))
  else $error("L2 request dropped or changed before ready");

  a_req_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      l2_req.valid |-> (mq_valid[l2_req.tag] && !mq_answered[l2_req.tag]))
  else $error("L2 request for tag %0d that is not waiting", l2_req.tag);

  a_rsp_waiters :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (rsp_waiters & ~(mq_valid & mq_sent & ~mq_answered)) == '0)
  else $error("L2 response for tags %b not waiting", rsp_waiters);

  a_tag_rest :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (staged_any & cooling_q) == '0)
  else $error("tag reused in the cycle after it was freed");

  logic [DEPTH-1:0] answered_prev_q;

  always_ff @(posedge clk) answered_prev_q <= mq_valid & mq_answered;

  a_miss_rsp_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      miss_rsp.valid |-> answered_prev_q[miss_rsp.tag])
  else $error("miss response for tag %0d that was not answered", miss_rsp.tag);

  // Answer every tag named by a miss exactly once: a named tag stays held until its miss
  // response, and a miss response closes the naming
  logic [DEPTH-1:0] named_now;
  logic [DEPTH-1:0] named_q;
  logic [DEPTH-1:0] answered_now;

  always_comb begin
    named_now = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (rsp[p].valid && (rsp[p].kind == RSP_MISS)) named_now[rsp[p].tag] = 1'b1;
    end
    answered_now = '0;
    if (miss_rsp.valid) answered_now[miss_rsp.tag] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) named_q <= '0;
    else named_q <= (named_q & ~answered_now) | named_now;
  end

  a_miss_answered_named :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      miss_rsp.valid |-> (named_q[miss_rsp.tag] && !named_now[miss_rsp.tag]))
  else $error("miss response for tag %0d that no lookup is waiting on", miss_rsp.tag);

  a_named_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ((named_q | named_now) & ~mq_valid & ~answered_now) == '0)
  else $error("tags %b freed without a miss response", (named_q | named_now) & ~mq_valid);

  // Give nonspec only to a speculative store of a context with update on, with no page
  localparam int unsigned PRIV_W = $bits(zt_priv_e);
  localparam int unsigned ACCESS_W = $bits(zt_access_e);

  a_miss_rsp_nonspec :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (miss_rsp.valid && miss_rsp.nonspec) |->
      (!mq_key[miss_rsp.tag][0] &&
       (zt_access_e'(mq_key[miss_rsp.tag][PRIV_W+ACCESS_W:PRIV_W+1]) == ACC_STORE) &&
       mq_ctx_q[miss_rsp.tag].menv_adue && (miss_rsp.ppn == '0) && (miss_rsp.pbmt == '0) &&
       (miss_rsp.fault.exc == EXC_NONE)))
  else $error("miss response of tag %0d asks for a non-speculative retry", miss_rsp.tag);

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) event_count_q < 4'd13)
  else $error("miss event backlog overflows");

  // Nofill marks of a fence start in the miss queue
  logic [DEPTH-1:0] mq_covered;
  logic [DEPTH-1:0] fill_waiters;
  logic fill_waiter_marked;
  logic [DEPTH-1:0] mq_marked_q;
  logic req_marked_q;

  // Leave the non-speculative flag out of the keys that the fence marks read
  logic [DEPTH-1:0][KEY_W-2:0] mark_key;

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) mark_key[e] = mq_key[e][KEY_W-1:1];
  end

  // Clear the marks of free entries, because an allocation shows only as a held entry in the
  // cycle after it
  zt_l1_mark_track #(
      .DEPTH(DEPTH)
  ) u_mark_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .fence_start  (fence_start),
      .fence        (fence),
      .valid_q      (mq_valid),
      .alloc        (~mq_valid),
      .key          (mark_key),
      .ctx_q        (mq_ctx_q),
      .l2_req       (l2_req),
      .req_load     (req_load),
      .send_found   (send_found),
      .send_tag     (send_tag),
      .l2_rsp       (l2_rsp),
      .covered      (mq_covered),
      .waiters      (fill_waiters),
      .waiter_marked(fill_waiter_marked),
      .marked_q     (mq_marked_q),
      .req_marked_q (req_marked_q)
  );

  a_mq_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (mq_valid & mq_marked_q & ~mq_nofill) == '0)
  else $error("miss queue entry covered by a fence start is not marked nofill");

  a_req_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      l2_req.valid && req_marked_q |-> l2_req.nofill)
  else $error("request of tag %0d covered by a fence start sent without nofill", l2_req.tag);

  a_fill_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      rsp_fill |-> l2_rsp.valid && !l2_rsp.nofill && !fill_waiter_marked)
  else $error("filled a response marked nofill or waited for by a fenced entry");

endmodule

bind zt_dtlb zt_dtlb_checker #(
    .ENTRIES(ENTRIES)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ret_rst_n    (ret_rst_n),
    .ret_hold     (ret_hold),
    .ports_open   (ports_open),
    .ctx          (core_dtlb_ctx),
    .lookup_req   (lsu_dtlb_req),
    .lookup_fire  (lookup_fire),
    .array_hit    (array_hit),
    .array_check  (array_check),
    .array_nonspec(array_nonspec),
    .ready        (dtlb_lsu_ready),
    .rsp          (dtlb_lsu_rsp),
    .match        (u_array.match),
    .valid_q      (u_array.valid_q),
    .entry_q      (u_array.entry_q),
    .fill_onehot  (u_array.fill_onehot),
    .slot_q       (u_array.slot_q),
    .fill_match   (u_array.fill_match),
    .miss_valid   (miss_valid),
    .miss_retry   (miss_retry),
    .miss_tag     (miss_tag),
    .staged_slot  (u_mq.staged_slot),
    .staged_any   (u_mq.staged_any),
    .staged_count (u_mq.staged_count),
    .mq_valid     (u_mq.entry_valid),
    .mq_sent      (u_mq.entry_sent),
    .mq_answered  (u_mq.answered_q),
    .mq_cooldown_q(u_mq.cooldown_q),
    .rsp_waiters  (u_mq.rsp_waiters),
    .event_count_q(u_mq.event_count_q),
    .fence_start  (fence_dtlb_req.start),
    .fence        (fence_dtlb_req.fence),
    .mq_nofill    (u_mq.entry_nofill),
    .mq_ctx_q     (u_mq.ctx_q),
    .mq_key       (u_mq.entry_key),
    .port_key     (u_mq.port_key),
    .hit_entries  (u_mq.hit_entries),
    .mq_open      (u_mq.entry_open),
    .free_slot    (u_mq.free_slot),
    .ctx_prev_q   (u_mq.ctx_prev_q),
    .req_load     (u_mq.req_load),
    .send_found   (u_mq.send_found),
    .send_tag     (u_mq.send_tag),
    .rsp_fill     (rsp_fill),
    .l2_req       (dtlb_l2_req),
    .l2_ready     (l2_dtlb_ready),
    .l2_rsp       (l2_dtlb_rsp),
    .miss_rsp     (dtlb_lsu_miss_rsp)
);
