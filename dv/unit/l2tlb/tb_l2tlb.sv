// L2 TLB unit testbench

module tb_l2tlb
  import zt_pkg::*;
#(
    parameter int unsigned WATCHDOG = 200000
);

  localparam int unsigned CTXS = 4;
  localparam int unsigned ALL_CTXS = CTXS + 4;

  // Contexts with hardware A/D update on, one for V=0 and one for V=1, and copies of context 0
  // and of the first of them with SUM set, which map the same pages
  localparam int CTX_ADUE = CTXS;
  localparam int CTX_ADUE_VIRT = CTXS + 1;
  localparam int CTX_SUM = CTXS + 2;
  localparam int CTX_ADUE_SUM = CTXS + 3;
  localparam int unsigned WALK_CTX = 8;

  logic clk;
  logic rst_n;

  zt_l2_req_t dtlb_l2_req;
  logic l2_dtlb_ready;
  zt_l2_rsp_t l2_dtlb_rsp;
  zt_l2_req_t itlb_l2_req;
  logic l2_itlb_ready;
  zt_l2_rsp_t l2_itlb_rsp;
  logic [ITLB_MQ_DEPTH-1:0] itlb_l2_merge = '0;
  zt_pref_req_t pref_l2_req;
  logic l2_pref_ready;
  zt_pref_train_t l2_pref_train;
  zt_walk_req_t l2_ptw_req;
  logic ptw_l2_ready;
  logic ptw_l2_pref_ready;
  zt_walk_promote_t l2_ptw_promote;
  logic [L2_MSHRS-1:0] l2_ptw_kill;
  zt_walk_rsp_t ptw_l2_rsp;
  logic pwr_l2_drain = 1'b0;
  zt_l2_fence_req_t fence_l2_req;
  logic l2_fence_ready;
  logic l2_idle;
  logic l2_event_miss;

  zt_l2tlb dut (.*);

  // Clock, cycle count and watchdog
  int unsigned cycle;
  int unsigned errors;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL %s: watchdog at cycle %0d", test_name, cycle);
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("%s (cycle %0d)", msg, cycle);
  endtask

  // Translation contexts
  zt_ctx_t ctx_table[ALL_CTXS];
  logic ctx_virt[ALL_CTXS];

  function automatic void build_contexts();
    for (int i = 0; i < ALL_CTXS; i++) begin
      zt_ctx_t ctx;
      ctx = '0;
      ctx.satp.mode = MODE_SV39;
      ctx.satp.asid = ASID_W'(i + 1);
      ctx.satp.ppn = PPN_W'(32'h1000 + i);
      ctx.vsatp.mode = MODE_SV39;
      ctx.vsatp.asid = ASID_W'(i + 5);
      ctx.vsatp.ppn = PPN_W'(32'h2000 + i);
      ctx.hgatp.mode = MODE_SV39;
      ctx.hgatp.vmid = VMID_W'(i + 3);
      ctx.hgatp.ppn = PPN_W'(32'h3000 + i);
      ctx.menv_adue = (i >= CTXS);
      ctx.henv_adue = (i >= CTXS);
      ctx_table[i] = ctx;
      ctx_virt[i] = (i >= 2) && (i != CTX_ADUE);
    end
    ctx_table[CTX_SUM] = ctx_table[0];
    ctx_table[CTX_SUM].sum = 1'b1;
    ctx_virt[CTX_SUM] = ctx_virt[0];
    ctx_table[CTX_ADUE_SUM] = ctx_table[CTX_ADUE];
    ctx_table[CTX_ADUE_SUM].sum = 1'b1;
    ctx_virt[CTX_ADUE_SUM] = ctx_virt[CTX_ADUE];
  endfunction

  function automatic int page_ctx(input int ctx_id);
    if (ctx_id == CTX_SUM) return 0;
    if (ctx_id == CTX_ADUE_SUM) return CTX_ADUE;
    return ctx_id;
  endfunction

  // Page table model: size by address region, PPN from a hash and a per-page version
  int unsigned version[longint unsigned];
  bit d_clear[longint unsigned];
  bit a_clear[longint unsigned];
  bit a_clear_seen[longint unsigned];
  bit update_deny[longint unsigned];
  bit deny_seen[longint unsigned];
  bit g_readonly[longint unsigned];
  bit vs_readonly[longint unsigned];
  bit force_4k[longint unsigned];
  bit walk_fault[longint unsigned];
  bit final_fault[longint unsigned];

  // Walk-cache view of a page: a walk that is not sent again reports a cache hit and sees the
  // listed permission bits of each stage clear, as after an edit that was not fenced
  zt_perm_t stale_vs[longint unsigned];
  zt_perm_t stale_g[longint unsigned];

  // Pages listed here take precedence over the regions, smallest first, so that pages of several
  // sizes can overlap
  zt_vpn_t region_base[$];
  zt_size_e region_size[$];

  // Regions by VPN[37:30]: 1 holds 2 MiB pages, 2 1 GiB, 3 512 GiB, 4 64 KiB, and 5 64 KiB pages
  // that V=1 contexts map as 64 KiB G pages under 2 MiB VS pages
  function automatic zt_size_e page_size(input zt_vpn_t vpn);
    if (force_4k.exists(longint'(vpn))) return SIZE_4K;
    foreach (region_base[i]) begin
      zt_vpn_t mask;
      mask = zt_size_mask(region_size[i]);
      if ((vpn & mask) == (region_base[i] & mask)) return region_size[i];
    end
    if (vpn[37:30] == 8'h01) return SIZE_2M;
    if (vpn[37:30] == 8'h02) return SIZE_1G;
    if (vpn[37:30] == 8'h03) return SIZE_512G;
    if (vpn[37:30] == 8'h04 || vpn[37:30] == 8'h05) return SIZE_64K;
    return SIZE_4K;
  endfunction

  function automatic zt_size_e leaf_vs_size(input int ctx_id, input zt_vpn_t vpn);
    if (ctx_virt[ctx_id] && vpn[37:30] == 8'h05 && !force_4k.exists(longint'(vpn))) return SIZE_2M;
    return page_size(vpn);
  endfunction

  function automatic longint unsigned page_key(input int ctx_id, input zt_vpn_t vpn);
    zt_vpn_t mask;
    ctx_id = page_ctx(ctx_id);
    mask = zt_size_mask(page_size(vpn));
    return {ctx_id[7:0], 3'(page_size(vpn)), 53'(vpn & mask)};
  endfunction

  // Clear A in a page's PTE, and remember that its A-clear fault is allowed from now on
  function automatic void clear_a(input longint unsigned key);
    a_clear[key] = 1'b1;
    a_clear_seen[key] = 1'b1;
  endfunction

  function automatic zt_entry_t page_entry(input int ctx_id, input zt_vpn_t vpn);
    zt_entry_t entry;
    zt_size_e size;
    zt_vpn_t mask;
    longint unsigned key;
    int unsigned ver;
    ctx_id = page_ctx(ctx_id);
    size = page_size(vpn);
    mask = zt_size_mask(size);
    key = page_key(ctx_id, vpn);
    ver = version.exists(key) ? version[key] : 0;
    entry = '0;
    entry.tag.virt = ctx_virt[ctx_id];
    entry.tag.vmid = ctx_virt[ctx_id] ? ctx_table[ctx_id].hgatp.vmid : '0;
    entry.tag.asid = zt_ctx_asid(ctx_table[ctx_id], ctx_virt[ctx_id]);
    entry.tag.s1_bare = 1'b0;
    entry.tag.g_bare = !ctx_virt[ctx_id];
    entry.tag.vpn = vpn;
    entry.tag.size = size;
    entry.leaf.ppn = PPN_W'((64'(vpn & mask) * 64'd7 + 64'(ctx_id) * 64'h10_0000 + 64'(ver) * 64'h100_0000 +
                             64'h8_0000) & ~64'(~mask));
    entry.leaf.vs_size = leaf_vs_size(ctx_id, vpn);
    entry.leaf.perm_vs = '{
        d: !d_clear.exists(key),
        a: !a_clear.exists(key),
        g: 1'b0,
        u: 1'b0,
        x: 1'b1,
        w: !vs_readonly.exists(key),
        r: 1'b1
    };
    entry.leaf.perm_g = ctx_virt[ctx_id] ?
    '{d: 1'b1, a: 1'b1, g: 1'b0, u: 1'b1, x: 1'b1, w: !g_readonly.exists(key), r: 1'b1}
    : '0;
    return entry;
  endfunction

  function automatic int ctx_of(input zt_ctx_t ctx, input logic virt);
    for (int i = 0; i < ALL_CTXS; i++) begin
      if (ctx_table[i] == ctx && ctx_virt[i] == virt) return i;
    end
    return -1;
  endfunction

  // L1 requesters
  typedef struct {
    int ctx_id;
    zt_vpn_t vpn;
    zt_access_e access;
    logic nofill;
    logic hint;
    logic nonspec;
    int unsigned accept;
  } req_info_t;

  typedef struct {
    int port;
    int tag;
    req_info_t info;
  } req_item_t;

  req_item_t req_queue[2][$];
  bit busy[2][DTLB_MQ_DEPTH];
  req_info_t outstanding[2][DTLB_MQ_DEPTH];
  int unsigned last_latency[2][DTLB_MQ_DEPTH];
  zt_l2_rsp_t last_rsp[2][DTLB_MQ_DEPTH];
  int unsigned answers;
  int unsigned hits_at_four;
  int unsigned accepts;
  int unsigned stalls;
  bit drive_in_reset;

  // Expected-version window per page for responses: any version in [min, current]
  int unsigned min_version[longint unsigned];

  function automatic zt_l2_req_t make_req(input req_item_t item);
    zt_l2_req_t req;
    req = '0;
    req.valid = 1'b1;
    req.tag = zt_mq_tag_t'(item.tag);
    req.vpn = item.info.vpn;
    req.access = item.info.access;
    req.priv = PRIV_S;
    req.virt = ctx_virt[item.info.ctx_id];
    req.ctx = ctx_table[item.info.ctx_id];
    req.nofill = item.info.nofill;
    req.hint = item.info.hint;
    req.nonspec = item.info.nonspec;
    return req;
  endfunction

  task automatic send(input int port, input int tag, input int ctx_id, input zt_vpn_t vpn,
                      input zt_access_e access = ACC_LOAD, input logic nofill = 1'b0,
                      input logic hint = 1'b0, input logic nonspec = 1'b1);
    req_item_t item;
    while (busy[port][tag]) @(posedge clk);
    busy[port][tag] = 1'b1;
    item.port = port;
    item.tag = tag;
    item.info.ctx_id = ctx_id;
    item.info.vpn = vpn;
    item.info.access = access;
    item.info.nofill = nofill;
    item.info.hint = hint;
    item.info.nonspec = nonspec;
    item.info.accept = 0;
    outstanding[port][tag] = item.info;
    req_queue[port].push_back(item);
  endtask

  // Drive the request ports and take the handshakes
  always @(posedge clk) begin
    if (rst_n) begin
      if (dtlb_l2_req.valid && l2_dtlb_ready) begin
        outstanding[0][dtlb_l2_req.tag].accept = cycle;
        accepts++;
        void'(req_queue[0].pop_front());
      end
      if (dtlb_l2_req.valid && !l2_dtlb_ready) stalls++;
      if (itlb_l2_req.valid && l2_itlb_ready) begin
        outstanding[1][itlb_l2_req.tag].accept = cycle;
        void'(req_queue[1].pop_front());
      end
    end
  end

  always @(negedge clk) begin
    dtlb_l2_req <= ((rst_n || drive_in_reset) && req_queue[0].size() != 0) ? make_req(
        req_queue[0][0]
    ) : '0;
    itlb_l2_req <= ((rst_n || drive_in_reset) && req_queue[1].size() != 0) ? make_req(
        req_queue[1][0]
    ) : '0;
  end

  // Check every answer against the page table model
  task automatic check_rsp(input int port, input zt_l2_rsp_t rsp);
    for (int tag = 0; tag < DTLB_MQ_DEPTH; tag++) begin
      if (rsp.waiters[tag]) begin
        req_info_t info;
        zt_entry_t expect_entry;
        zt_regime_t regime;
        longint unsigned key;
        if (!busy[port][tag] || outstanding[port][tag].accept == 0) begin
          fail($sformatf("%s: answer for idle tag %0d on port %0d", test_name, tag, port));
          continue;
        end
        info = outstanding[port][tag];
        key = page_key(info.ctx_id, info.vpn);
        expect_entry = page_entry(info.ctx_id, info.vpn);
        regime = zt_regime(ctx_table[info.ctx_id], ctx_virt[info.ctx_id], PRIV_S);
        if (rsp.fault.exc != EXC_NONE) begin
          if (!walk_fault.exists(key) && !final_fault.exists(key) &&
              !(rsp.fault.reason == RSN_A_CLEAR && a_clear_seen.exists(key))) begin
            fail($sformatf("%s: unexpected fault for vpn %h", test_name, info.vpn));
          end
        end else if (!zt_entry_match(
                rsp.entry.tag,
                info.vpn,
                ctx_virt[info.ctx_id],
                zt_ctx_vmid(
                    ctx_table[info.ctx_id], ctx_virt[info.ctx_id]
                ),
                zt_ctx_asid(
                    ctx_table[info.ctx_id], ctx_virt[info.ctx_id]
                ),
                regime
            )) begin
          fail($sformatf("%s: answer tag does not match vpn %h", test_name, info.vpn));
        end else if (rsp.entry.tag.size != expect_entry.tag.size) begin
          fail($sformatf(
               "%s: vpn %h size %0d, expected %0d",
               test_name,
               info.vpn,
               rsp.entry.tag.size,
               expect_entry.tag.size
               ));
        end else begin
          bit ok;
          int unsigned low;
          int unsigned high;
          high = version.exists(key) ? version[key] : 0;
          low  = min_version.exists(key) ? min_version[key] : high;
          ok   = 1'b0;
          for (int unsigned ver = low; ver <= high; ver++) begin
            int unsigned saved;
            saved = high;
            version[key] = ver;
            if (rsp.entry.leaf.ppn == page_entry(info.ctx_id, info.vpn).leaf.ppn) ok = 1'b1;
            version[key] = saved;
          end
          if (!ok) begin
            fail($sformatf(
                 "%s: vpn %h ppn %h, expected %h",
                 test_name,
                 info.vpn,
                 rsp.entry.leaf.ppn,
                 expect_entry.leaf.ppn
                 ));
          end
        end
        // with update on and no denied update, no demand miss ends on a bit it may set
        if (ctx_table[info.ctx_id].menv_adue && !info.hint && !deny_seen.exists(key)) begin
          zt_mq_answer_t answer;
          answer = zt_mq_answer(rsp, info.vpn, ctx_virt[info.ctx_id], info.access, PRIV_S,
                                info.nonspec, ctx_table[info.ctx_id]);
          if ((answer.fault.reason == RSN_A_CLEAR) || ((answer.fault.reason == RSN_D_CLEAR) &&
                                                        info.nonspec)) begin
            fail($sformatf("%s: vpn %h access %0d answered with reason %0d, update on", test_name,
                           info.vpn, info.access, answer.fault.reason));
          end
        end
        last_latency[port][tag] = cycle - info.accept;
        last_rsp[port][tag] = rsp;
        if (cycle - info.accept == 4) hits_at_four++;
        answers++;
        busy[port][tag] = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n && (l2_dtlb_ready || l2_itlb_ready || l2_pref_ready || l2_fence_ready)) begin
      fail("a port took a transfer in reset");
    end
    if (rst_n) begin
      if (l2_dtlb_rsp.valid) check_rsp(0, l2_dtlb_rsp);
      if (l2_itlb_rsp.valid) check_rsp(1, l2_itlb_rsp);
    end
  end

  // Walker model: answers after a random delay, in any order. With update on, a walk sets A
  // when any access of its set passes the page's permissions, and D when a non-speculative
  // store does. Notices add their access only up to the decode cycle, walk_leaf_lag cycles
  // before the answer.
  typedef struct {
    zt_walk_req_t req;
    int unsigned due;
    int unsigned decode;
    zt_access_set_t access;
    bit killed;
  } walk_t;

  walk_t walks[$];
  int unsigned walk_count;
  int unsigned pref_walk_count;
  int unsigned promotes;
  int unsigned merge_notices;
  int unsigned late_notices;
  int unsigned updates;
  int unsigned walk_leaf_lag = 0;
  int unsigned walk_min_delay = 5;
  int unsigned walk_max_delay = 40;
  bit walk_hold;
  bit walk_reverse;
  bit kill_prefetch;
  bit walk_throttle;
  bit pref_gate;
  int walk_gate = -1;
  int unsigned walks_per_page[longint unsigned];
  zt_walk_req_t walk_log[$];
  int unsigned walk_log_cycle[$];

  // Set A and D for the accesses that take part, or fail the update on a denied page. The
  // pages are S-mode pages with R and X set, so U-mode accesses and stores to read-only
  // pages take no part. Returns 0 when A stays clear for a walk that may not set it.
  function automatic bit model_update(input int ctx_id, input longint unsigned key,
                                      input zt_access_set_t access, inout zt_walk_rsp_t rsp);
    zt_access_set_t part;
    bit on;
    bit need_a;
    bit need_d;
    on = zt_update_on(ctx_table[ctx_id], ctx_virt[ctx_id], EXC_PAGE);
    part = access & zt_access_set_t'(10'b10_10_10_10_10);
    if (vs_readonly.exists(key)) begin
      part.store = '0;
      part.store_spec = '0;
    end
    need_a = a_clear.exists(key);
    if (need_a && (!on || part == '0)) return 1'b0;
    need_d = on && d_clear.exists(key) && (part.store != '0);
    if (!need_a && !need_d) return 1'b1;
    if (update_deny.exists(key)) begin
      rsp.update_failures[0].access = need_a ? part : '0;
      rsp.update_failures[0].access.store = part.store;
      rsp.update_failures[0].fault.exc = EXC_ACCESS;
      rsp.update_failures[0].fault.reason = RSN_PMP;
    end else begin
      updates++;
      if (need_a) a_clear.delete(key);
      if (need_d) d_clear.delete(key);
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    bit stall;
    stall = walk_throttle && ($urandom % 3 == 0);
    ptw_l2_ready <= rst_n && !stall && (walks.size() < WALK_CTX) && (walk_gate != 0);
    ptw_l2_pref_ready <= rst_n && !stall && (walks.size() + 3 <= WALK_CTX) && (walk_gate != 0) &&
        !pref_gate;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ptw_l2_rsp <= '0;
      walks.delete();
    end else begin
      zt_walk_rsp_t rsp;
      rsp = '0;

      // accept a walk
      if (l2_ptw_req.valid && (l2_ptw_req.prefetch ? ptw_l2_pref_ready : ptw_l2_ready)) begin
        walk_t walk;
        int ctx_id;
        walk.req = l2_ptw_req;
        walk.due = cycle + walk_min_delay + ($urandom % (walk_max_delay - walk_min_delay + 1));
        walk.decode = (walk.due > cycle + walk_leaf_lag) ? walk.due - walk_leaf_lag : cycle;
        walk.access = l2_ptw_req.access;
        walk.killed = (kill_prefetch || l2_ptw_kill[l2_ptw_req.mshr]) && l2_ptw_req.prefetch;
        walks.push_back(walk);
        walk_log.push_back(l2_ptw_req);
        walk_log_cycle.push_back(cycle);
        walk_count++;
        if (walk_gate > 0) walk_gate--;
        if (l2_ptw_req.prefetch) pref_walk_count++;
        ctx_id = ctx_of(l2_ptw_req.ctx, l2_ptw_req.virt);
        if (ctx_id < 0) fail("walk request with an unknown context");
        else walks_per_page[page_key(ctx_id, l2_ptw_req.vpn)]++;
      end
      // kill released prefetches, which answer soon with the drop marker
      foreach (walks[i]) begin
        if (l2_ptw_kill[walks[i].req.mshr] && walks[i].req.prefetch && !walks[i].killed) begin
          walks[i].killed = 1'b1;
          if (walks[i].due > cycle + 2) walks[i].due = cycle + 2;
        end
      end
      if (l2_ptw_promote.valid) begin
        if (l2_ptw_promote.promote) promotes++;
        else merge_notices++;
        foreach (walks[i]) begin
          if (walks[i].req.mshr == l2_ptw_promote.mshr) begin
            if (l2_ptw_promote.promote) walks[i].req.prefetch = 1'b0;
            if (cycle <= walks[i].decode) walks[i].access |= l2_ptw_promote.access;
            else late_notices++;
          end
        end
      end

      // answer one due walk
      if (!walk_hold && walks.size() != 0) begin
        int pick;
        pick = -1;
        for (int step = 0; step < walks.size(); step++) begin
          int i;
          i = walk_reverse ? walks.size() - 1 - step : step;
          if (walks[i].due <= cycle && (pick < 0 || ($urandom % 3 == 0))) pick = i;
        end
        if (pick >= 0) begin
          zt_walk_req_t req;
          int ctx_id;
          longint unsigned key;
          bit killed;
          zt_access_set_t access;
          req = walks[pick].req;
          killed = walks[pick].killed;
          access = walks[pick].access;
          walks.delete(pick);
          ctx_id = ctx_of(req.ctx, req.virt);
          key = page_key(ctx_id, req.vpn);
          rsp.valid = 1'b1;
          rsp.mshr = req.mshr;
          rsp.nofill = req.nofill;
          if (killed) begin
            rsp.nofill = 1'b1;
            rsp.fault.exc = EXC_ACCESS;
            rsp.fault.reason = RSN_NONE;
          end else if (walk_fault.exists(key)) begin
            rsp.fault.exc = EXC_PAGE;
            rsp.fault.reason = RSN_INVALID;
          end else if (final_fault.exists(key)) begin
            // update the VS leaf, then fail the final GPA, keeping only the VS leaf
            void'(model_update(ctx_id, key, access, rsp));
            rsp.entry = page_entry(ctx_id, req.vpn);
            rsp.entry.tag.size = SIZE_4K;
            rsp.entry.leaf.ppn = '0;
            rsp.entry.leaf.perm_g = '0;
            rsp.fault.exc = EXC_GUEST_PAGE;
            rsp.fault.reason = RSN_INVALID;
            rsp.fault.gpa = GPA_W'({page_entry(ctx_id, req.vpn).leaf.ppn[25:0], 12'd0});
            rsp.final_gpa_fault = 1'b1;
          end else if (!model_update(ctx_id, key, access, rsp)) begin
            rsp.fault.exc = EXC_PAGE;
            rsp.fault.reason = RSN_A_CLEAR;
          end else begin
            rsp.entry = page_entry(ctx_id, req.vpn);
            rsp.gpa   = ctx_virt[ctx_id] ? GPA_W'({rsp.entry.leaf.ppn[25:0], 12'd0}) : '0;
            if (!req.resent && stale_vs.exists(key)) begin
              rsp.entry.leaf.perm_vs &= ~stale_vs[key];
              rsp.cached = 1'b1;
            end
            if (!req.resent && stale_g.exists(key)) begin
              rsp.entry.leaf.perm_g &= ~stale_g[key];
              rsp.cached = 1'b1;
            end
          end
        end
      end
      ptw_l2_rsp <= rsp;
    end
  end

  // Prefetch port and training monitor
  int unsigned pref_accepts;
  int unsigned train_useful;
  int unsigned train_miss;
  int unsigned train_useless;
  int unsigned train_pref_hit;
  int unsigned pref_accept_cycle;
  int unsigned write_cycles[$];
  int unsigned event_misses;
  zt_pref_req_t pref_queue[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (pref_l2_req.valid && l2_pref_ready) begin
        pref_accepts++;
        pref_accept_cycle = cycle;
        void'(pref_queue.pop_front());
      end
      if (l2_pref_train.valid && l2_pref_train.useful) train_useful++;
      if (l2_pref_train.valid && l2_pref_train.demand_miss) train_miss++;
      if (l2_pref_train.valid && l2_pref_train.useless) train_useless++;
      if (l2_pref_train.valid && l2_pref_train.pref_hit) train_pref_hit++;
      if (dut.write_q.valid) write_cycles.push_back(cycle);
      if (l2_event_miss) event_misses++;
    end
  end

  always @(negedge clk) begin
    pref_l2_req <= ((rst_n || drive_in_reset) && pref_queue.size() != 0) ? pref_queue[0] : '0;
  end

  task automatic prefetch(input int ctx_id, input zt_vpn_t vpn);
    zt_pref_req_t req;
    req = '0;
    req.valid = 1'b1;
    req.vpn = vpn;
    req.virt = ctx_virt[ctx_id];
    req.ctx = ctx_table[ctx_id];
    pref_queue.push_back(req);
  endtask

  // Fence port
  int unsigned fence_done_cycle;

  task automatic fence_op(input zt_l2_fence_op_e op, input zt_fence_t fence,
                          input logic [7:0] index = '0);
    @(negedge clk);
    fence_l2_req.valid = 1'b1;
    fence_l2_req.op = op;
    fence_l2_req.index = index;
    fence_l2_req.fence = fence;
    do @(posedge clk); while (!l2_fence_ready);
    fence_done_cycle = cycle;
    @(negedge clk);
    fence_l2_req = '0;
  endtask

  function automatic zt_fence_t sfence(input logic has_addr, input zt_vpn_t vpn,
                                       input logic has_asid, input zt_asid_t asid);
    zt_fence_t fence;
    fence = '0;
    fence.kind = FENCE_SFENCE_VMA;
    fence.has_addr = has_addr;
    fence.addr = {14'd0, vpn, 12'd0};
    fence.has_asid = has_asid;
    fence.asid = asid;
    return fence;
  endfunction

  task automatic sweep(input zt_fence_t fence);
    for (int set = 0; set < L2_SETS; set++) fence_op(L2F_SWEEP, fence, 8'(set));
  endtask

  // Helpers
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int unsigned guard;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
      if (guard > 5000) begin
        fail("traffic did not finish");
        break;
      end
    end while (req_queue[0].size() != 0 || req_queue[1].size() != 0 || walks.size() != 0 ||
               pref_queue.size() != 0 || busy_any() || !l2_idle);
    wait_cycles(4);
  endtask

  function automatic bit busy_any();
    for (int port = 0; port < 2; port++) begin
      for (int tag = 0; tag < DTLB_MQ_DEPTH; tag++) if (busy[port][tag]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Touch a page and wait for its fill
  task automatic touch(input int ctx_id, input zt_vpn_t vpn);
    send(0, 0, ctx_id, vpn);
    wait_quiet();
  endtask

  function automatic zt_vpn_t vpn_of(input int set, input int upper);
    return zt_vpn_t'({upper[19:0], set[7:0]});
  endfunction

  // Expect one lookup to hit: answered at t+4 with no walk
  task automatic expect_hit(input int ctx_id, input zt_vpn_t vpn,
                            input zt_access_e access = ACC_LOAD, input logic nonspec = 1'b1);
    int unsigned walks_before;
    walks_before = walk_count;
    send(0, 1, ctx_id, vpn, access, 1'b0, 1'b0, nonspec);
    wait_quiet();
    if (walk_count != walks_before)
      fail($sformatf("%s: vpn %h walked, expected a hit", test_name, vpn));
    if (last_latency[0][1] != 4) begin
      fail($sformatf(
           "%s: vpn %h answered after %0d cycles, expected 4", test_name, vpn, last_latency[0][1]));
    end
  endtask

  task automatic expect_walk(input int ctx_id, input zt_vpn_t vpn,
                             input zt_access_e access = ACC_LOAD, input logic nonspec = 1'b1);
    int unsigned walks_before;
    walks_before = walk_count;
    send(0, 1, ctx_id, vpn, access, 1'b0, 1'b0, nonspec);
    wait_quiet();
    if (walk_count != walks_before + 1) begin
      fail($sformatf(
           "%s: vpn %h made %0d walks, expected 1", test_name, vpn, walk_count - walks_before));
    end
  endtask

  // Tests
  task automatic test_hit_latency();
    int unsigned walks_before;
    int unsigned fours;
    $display("hit_latency: fill 16 pages");
    for (int i = 0; i < 16; i++) touch(i % 2, vpn_of(i * 3, 5 + i));
    walks_before = walk_count;
    fours = hits_at_four;
    stalls = 0;
    $display("hit_latency: 64 back-to-back lookups");
    for (int i = 0; i < 64; i++) begin
      int page;
      page = i % 16;
      send(0, i % DTLB_MQ_DEPTH, page % 2, vpn_of(page * 3, 5 + page),
           (i % 3 == 0) ? ACC_STORE : ACC_LOAD);
    end
    wait_quiet();
    if (walk_count != walks_before) fail("hit_latency: lookups walked");
    if (hits_at_four - fours != 64)
      fail($sformatf("hit_latency: %0d of 64 answered at t+4", hits_at_four - fours));
    if (stalls != 0) fail($sformatf("hit_latency: lookups waited %0d cycles for ready", stalls));
  endtask

  task automatic test_hit_under_miss();
    int unsigned fours;
    $display("hit_under_miss: fill 4 pages, hold a miss, hit meanwhile");
    for (int i = 0; i < 4; i++) touch(0, vpn_of(10 + i, 1));
    walk_hold = 1'b1;
    send(0, 7, 0, vpn_of(50, 9));
    send(1, 0, 1, vpn_of(51, 9));
    wait_cycles(10);
    fours = hits_at_four;
    for (int i = 0; i < 4; i++) send(0, i, 0, vpn_of(10 + i, 1));
    wait_cycles(20);
    if (hits_at_four - fours != 4) fail("hit_under_miss: hits did not pass the miss");
    if (!busy[0][7] || !busy[1][0]) fail("hit_under_miss: held miss answered early");
    if (l2_idle) fail("hit_under_miss: idle with misses outstanding");
    walk_hold = 1'b0;
    wait_quiet();
  endtask

  task automatic test_merge();
    int unsigned walks_before;
    int unsigned misses_before;
    $display("merge: load and store to one page, plus an ITLB miss");
    walks_before   = walk_count;
    misses_before  = event_misses;
    walk_min_delay = 30;
    send(0, 2, 1, vpn_of(77, 3), ACC_LOAD);
    send(0, 3, 1, vpn_of(77, 3), ACC_STORE);
    send(0, 4, 1, vpn_of(77, 3), ACC_LOAD);
    send(1, 1, 1, vpn_of(77, 3), ACC_FETCH);
    wait_quiet();
    walk_min_delay = 5;
    if (walk_count != walks_before + 1)
      fail($sformatf("merge: %0d walks for one page", walk_count - walks_before));
    if (event_misses != misses_before + 1)
      fail($sformatf("merge: %0d miss events", event_misses - misses_before));
    if (last_rsp[0][2].waiters != 8'b0001_1100) begin
      fail($sformatf(
           "merge: waiters %b, expected one answer for tags 2 to 4", last_rsp[0][2].waiters));
    end
    expect_hit(1, vpn_of(77, 3), ACC_STORE);
  endtask

  // A miss to another page allocates while the first page's MSHR is still open, and a later
  // miss to the first page must still merge into it
  task automatic test_merge_after_alloc();
    int unsigned walks_before;
    $display("merge_after_alloc: a miss to a second page between two misses to the first");
    walks_before   = walk_count;
    walk_min_delay = 40;
    send(0, 2, 1, vpn_of(21, 4), ACC_LOAD);
    wait_cycles(6);
    send(0, 3, 1, vpn_of(22, 4), ACC_LOAD);
    wait_cycles(6);
    send(0, 4, 1, vpn_of(21, 4), ACC_LOAD);
    wait_quiet();
    walk_min_delay = 5;
    if (walk_count != walks_before + 2)
      fail($sformatf("merge_after_alloc: %0d walks for two pages", walk_count - walks_before));
    if (last_rsp[0][2].waiters != 8'b0001_0100) begin
      fail($sformatf("merge_after_alloc: waiters %b, expected one answer for tags 2 and 4",
                     last_rsp[0][2].waiters));
    end
  endtask

  task automatic test_out_of_order();
    $display("out_of_order: 8 DTLB and 2 ITLB misses answered in reverse");
    walk_hold = 1'b1;
    for (int i = 0; i < 8; i++) send(0, i, i % 4, vpn_of(100 + i, 20));
    for (int i = 0; i < 2; i++) send(1, i, 0, vpn_of(120 + i, 20));
    wait_cycles(30);
    walk_reverse = 1'b1;
    walk_hold = 1'b0;
    wait_quiet();
    walk_reverse = 1'b0;
    for (int i = 0; i < 8; i++) expect_hit(i % 4, vpn_of(100 + i, 20));
  endtask

  task automatic test_superpage();
    zt_vpn_t base_2m;
    zt_vpn_t base_1g;
    zt_vpn_t inner;
    $display("superpage: 2 MiB and 1 GiB hits, 4 KiB priority");
    base_2m = zt_vpn_t'({8'h01, 30'h0000_1200});
    base_1g = zt_vpn_t'({8'h02, 30'h0004_0000});
    touch(0, base_2m + 5);
    expect_hit(0, base_2m + 300);
    expect_hit(0, base_2m + 1);
    touch(2, base_1g + 17);
    expect_hit(2, base_1g + 200000);
    // a 4 KiB page inside a held 2 MiB range wins once filled
    inner = zt_vpn_t'({8'h01, 30'h0000_1400}) + 9;
    force_4k[longint'(inner)] = 1'b1;
    touch(1, inner);
    touch(1, zt_vpn_t'({8'h01, 30'h0000_1400}) + 3);
    send(0, 5, 1, inner);
    wait_quiet();
    if (last_rsp[0][5].entry.tag.size != SIZE_4K || last_latency[0][5] != 4) begin
      fail("superpage: 4 KiB entry did not win over the 2 MiB entry");
    end
    // two 4 KiB misses inside one new 2 MiB page walk twice and leave one copy
    walk_min_delay = 20;
    send(0, 2, 0, zt_vpn_t'({8'h01, 30'h0000_1600}) + 7);
    send(0, 3, 0, zt_vpn_t'({8'h01, 30'h0000_1600}) + 8);
    wait_quiet();
    walk_min_delay = 5;
    expect_hit(0, zt_vpn_t'({8'h01, 30'h0000_1600}) + 100);
    if (dut.u_array.valid_sp_q[11][0] + dut.u_array.valid_sp_q[11][1] +
        dut.u_array.valid_sp_q[11][2] != 2'd1) begin
      fail("superpage: 2 MiB page held more than once");
    end
    // 512 GiB leaves are answered but never held
    touch(0, zt_vpn_t'({8'h03, 30'h0}) + 4);
    expect_walk(0, zt_vpn_t'({8'h03, 30'h0}) + 4);
  endtask

  task automatic test_overwrite();
    longint unsigned key;
    zt_vpn_t vpn;
    $display("overwrite: D-clear store walks again and the fill replaces the way");
    vpn = vpn_of(33, 40);
    key = page_key(0, vpn);
    d_clear[key] = 1'b1;
    // fill the set with seven other pages so the set is nearly full
    for (int i = 0; i < 7; i++) touch(0, vpn_of(33, 41 + i));
    touch(0, vpn);
    expect_hit(0, vpn, ACC_LOAD);
    d_clear.delete(key);
    version[key] = 1;
    min_version[key] = 1;
    expect_walk(0, vpn, ACC_STORE);
    expect_hit(0, vpn, ACC_STORE);
    for (int i = 0; i < 7; i++) expect_hit(0, vpn_of(33, 41 + i));
  endtask

  task automatic test_gfail();
    longint unsigned key;
    zt_vpn_t vpn;
    $display("gfail: G-stage read-only page, load hits, store walks again");
    vpn = vpn_of(90, 60);
    key = page_key(2, vpn);
    g_readonly[key] = 1'b1;
    touch(2, vpn);
    expect_hit(2, vpn, ACC_LOAD);
    expect_walk(2, vpn, ACC_STORE);
    if (last_rsp[0][1].entry.leaf.perm_g.w) fail("gfail: store answer lost the G-stage permission");
    // a VS-stage failure still hits and leaves the fault to the L1
    vpn = vpn_of(91, 60);
    vs_readonly[page_key(2, vpn)] = 1'b1;
    touch(2, vpn);
    expect_hit(2, vpn, ACC_STORE);
    expect_hit(2, vpn, ACC_LOAD);
  endtask

  task automatic test_prefetch();
    int unsigned walks_before;
    int unsigned promotes_before;
    int unsigned useless_before;
    $display("prefetch: cap of six, promotion, drop of faults, training");
    walk_hold = 1'b1;
    walks_before = walk_count;
    for (int i = 0; i < 10; i++) prefetch(0, vpn_of(140 + i, 70));
    wait_cycles(60);
    if (pref_walk_count > 6 || dut.pref_count > 6) fail("prefetch: more than six prefetch MSHRs");
    if (pref_accepts != 6)
      fail($sformatf("prefetch: %0d probes accepted, expected 6", pref_accepts));
    // demand merges into a prefetch MSHR and promotes it
    promotes_before = promotes;
    send(0, 0, 0, vpn_of(141, 70));
    wait_cycles(20);
    if (promotes != promotes_before + 1) fail("prefetch: no promotion");
    // demand misses still find MSHRs with six prefetches held
    for (int i = 1; i < 8; i++) send(0, i, 1, vpn_of(160 + i, 70));
    for (int i = 0; i < 2; i++) send(1, i, 1, vpn_of(170 + i, 70));
    wait_cycles(40);
    walk_hold = 1'b0;
    wait_quiet();
    if (walk_count - walks_before != 6 + 4 + 7 + 2) begin
      fail($sformatf("prefetch: %0d walks, expected %0d", walk_count - walks_before, 19));
    end
    // a prefetched page hits for demand and trains as useful
    expect_hit(0, vpn_of(143, 70));
    if (train_useful == 0) fail("prefetch: no useful training on a prefetched hit");
    // probes of held pages and faulting prefetches make no answer
    walks_before = walk_count;
    prefetch(0, vpn_of(143, 70));
    walk_fault[page_key(0, vpn_of(180, 70))] = 1'b1;
    prefetch(0, vpn_of(180, 70));
    wait_quiet();
    if (walk_count != walks_before + 1) fail("prefetch: probe of a held page walked");
    expect_walk(0, vpn_of(181, 70));
    walk_fault.delete(page_key(0, vpn_of(180, 70)));
    // a killed prefetch walk frees its MSHR, or restarts once promoted
    kill_prefetch  = 1'b1;
    walk_min_delay = 30;
    prefetch(0, vpn_of(190, 70));
    prefetch(0, vpn_of(191, 70));
    wait_cycles(10);
    send(0, 2, 0, vpn_of(191, 70));
    wait_cycles(60);
    kill_prefetch = 1'b0;
    wait_quiet();
    walk_min_delay = 5;
    if (busy[0][2]) fail("prefetch: promoted killed walk never answered");
    expect_walk(0, vpn_of(190, 70));
    // dropping an unused prefetched entry trains as useless
    prefetch(0, vpn_of(195, 70));
    wait_quiet();
    useless_before = train_useless;
    fence_op(L2F_FLASH_ALL, sfence(0, '0, 0, '0));
    wait_cycles(4);
    if (train_useless != useless_before + 1) fail("prefetch: no useless training on a flash");
  endtask

  task automatic test_fence_probe();
    $display("fence_probe: address probe clears one page");
    for (int i = 0; i < 4; i++) touch(0, vpn_of(200 + i, 80));
    touch(0, zt_vpn_t'({8'h01, 30'h0000_5000}));
    touch(1, vpn_of(200, 81));
    fence_op(L2F_START, sfence(1, vpn_of(201, 80), 1, ASID_W'(1)));
    fence_op(L2F_PROBE, sfence(1, vpn_of(201, 80), 1, ASID_W'(1)));
    fence_op(L2F_PROBE, sfence(1, zt_vpn_t'({8'h01, 30'h0000_5000}) + 77, 1, ASID_W'(1)));
    fence_op(L2F_DRAIN, sfence(1, vpn_of(201, 80), 1, ASID_W'(1)));
    expect_walk(0, vpn_of(201, 80));
    expect_walk(0, zt_vpn_t'({8'h01, 30'h0000_5000}) + 3);
    expect_hit(0, vpn_of(200, 80));
    expect_hit(0, vpn_of(202, 80));
    expect_hit(1, vpn_of(200, 81));
  endtask

  task automatic test_fence_sweep();
    int unsigned start_cycle;
    int unsigned demand_before;
    $display("fence_sweep: ASID sweep shares L0 with demand");
    for (int i = 0; i < 6; i++) touch(0, vpn_of(i * 40 + 2, 90));
    for (int i = 0; i < 6; i++) touch(1, vpn_of(i * 40 + 2, 91));
    touch(0, zt_vpn_t'({8'h01, 30'h0000_7000}));
    fence_op(L2F_START, sfence(0, '0, 1, ASID_W'(1)));
    demand_before = accepts;
    start_cycle   = cycle;
    fork
      sweep(sfence(0, '0, 1, ASID_W'(1)));
      begin
        for (int i = 0; i < 200; i++) send(0, i % 8, 1, vpn_of((i % 6) * 40 + 2, 91));
      end
    join
    fence_op(L2F_DRAIN, sfence(0, '0, 1, ASID_W'(1)));
    $display("fence_sweep: 256 steps and 200 lookups in %0d cycles", cycle - start_cycle);
    if (cycle - start_cycle > 1100) fail("fence_sweep: sweep starved");
    wait_quiet();
    for (int i = 0; i < 6; i++) expect_walk(0, vpn_of(i * 40 + 2, 90));
    for (int i = 0; i < 6; i++) expect_hit(1, vpn_of(i * 40 + 2, 91));
    expect_walk(0, zt_vpn_t'({8'h01, 30'h0000_7000}) + 1);
  endtask

  task automatic test_fence_flash();
    zt_fence_t fence;
    $display("fence_flash: flash of V=1 entries, then of every entry");
    for (int i = 0; i < 4; i++) touch(i, vpn_of(220 + i, 100));
    fence = '0;
    fence.kind = FENCE_HFENCE_GVMA;
    fence_op(L2F_START, fence);
    fence_op(L2F_FLASH_VIRT, fence);
    fence_op(L2F_DRAIN, fence);
    expect_hit(0, vpn_of(220, 100));
    expect_hit(1, vpn_of(221, 100));
    expect_walk(2, vpn_of(222, 100));
    expect_walk(3, vpn_of(223, 100));
    fence.kind = FENCE_FLUSH_ALL;
    fence_op(L2F_START, fence);
    fence_op(L2F_FLASH_ALL, fence);
    fence_op(L2F_DRAIN, fence);
    for (int i = 0; i < 4; i++) expect_walk(i, vpn_of(220 + i, 100));
  endtask

  task automatic test_drain();
    int unsigned flash_cycle;
    zt_fence_t   fence;
    $display(
        "drain: a lookup that read valid bits before a flash is answered before the drain ends");
    touch(0, vpn_of(230, 110));
    fence = '0;
    fence.kind = FENCE_FLUSH_ALL;
    for (int offset = 0; offset < 5; offset++) begin
      touch(0, vpn_of(230, 110));
      fork
        send(0, 6, 0, vpn_of(230, 110));
        begin
          wait_cycles(offset);
          fence_op(L2F_FLASH_ALL, fence);
        end
      join
      flash_cycle = fence_done_cycle;
      fence_op(L2F_DRAIN, fence);
      $display("drain: lookup accepted at %0d, flash at %0d, drain done at %0d",
               outstanding[0][6].accept, flash_cycle, fence_done_cycle);
      if (busy[0][6] && outstanding[0][6].accept != 0 && outstanding[0][6].accept <= flash_cycle) begin
        fail($sformatf(
             "drain: lookup accepted at %0d before flash at %0d still open at drain end %0d",
             outstanding[0][6].accept,
             flash_cycle,
             fence_done_cycle
             ));
      end
      wait_quiet();
    end
    // walk answers issued before the drain are delivered first
    walk_min_delay = 20;
    send(0, 3, 1, vpn_of(231, 110));
    wait_cycles(8);
    fence_op(L2F_START, sfence(0, '0, 1, ASID_W'(1)));
    while (walks.size() != 0) @(posedge clk);
    fence_op(L2F_DRAIN, sfence(0, '0, 1, ASID_W'(1)));
    if (busy[0][3]) fail("drain: walk answer still open at drain end");
    walk_min_delay = 5;
    wait_quiet();
  endtask

  task automatic test_drain_prompt();
    zt_fence_t fence;
    fence = '0;
    fence.kind = FENCE_FLUSH_ALL;
    $display("drain_prompt: a drain that waits for one walk answer ends within 5 cycles");
    walk_min_delay = 1;
    for (int offset = 0; offset < 5; offset++) begin
      int unsigned arrived;
      int unsigned start;
      int unsigned answered;

      // Hold one walk, then start the drain a few cycles after its answer arrives
      walk_hold = 1'b1;
      send(0, 2, 0, vpn_of(40 + offset, 150));
      while (walks.size() == 0) @(posedge clk);
      wait_cycles(3);
      @(negedge clk);
      walk_hold = 1'b0;
      do @(posedge clk); while (!ptw_l2_rsp.valid);
      arrived = cycle;
      wait_cycles(offset);
      start = cycle;
      fence_op(L2F_DRAIN, fence);
      answered = outstanding[0][2].accept + last_latency[0][2];
      $display("drain_prompt: walk answer in at %0d, out at %0d, drain from %0d to %0d",
               arrived, answered, start, fence_done_cycle);
      if (busy[0][2]) fail("drain_prompt: walk answer still open at drain end");
      if (fence_done_cycle > start + 5) begin
        fail($sformatf("drain_prompt: drain took %0d cycles, at most 5 expected",
                       fence_done_cycle - start));
      end
      wait_quiet();
    end
    walk_min_delay = 5;
  endtask

  task automatic test_walk_order();
    int unsigned first;
    int unsigned pointer;
    int unsigned left[$];
    $display("walk_order: waiting demand walks leave round-robin from the last one sent");

    // Park walks behind a closed walker port, letting one through between two misses
    walk_gate = 0;
    send(0, 0, 0, vpn_of(60, 160));
    wait_cycles(8);
    send(0, 1, 0, vpn_of(61, 160));
    send(0, 2, 0, vpn_of(62, 160));
    wait_cycles(12);
    walk_gate = 1;
    while (walk_gate != 0) @(posedge clk);

    // Free the first walk's entry and take it again, below the pointer
    while (busy[0][0]) @(posedge clk);
    wait_cycles(8);
    first = walk_log.size();
    send(0, 0, 0, vpn_of(63, 160));
    send(0, 3, 0, vpn_of(64, 160));
    wait_cycles(12);
    walk_gate = -1;
    wait_quiet();

    // Compare the order with a round-robin pick over the entries sent after the release
    for (int i = first; i < walk_log.size(); i++) left.push_back(int'(walk_log[i].mshr));
    $display("walk_order: %0d walks after the release, from MSHR %0d", left.size(),
             walk_log[first - 1].mshr);
    pointer = (walk_log[first - 1].mshr + 1) % L2_MSHRS;
    for (int i = first; i < walk_log.size(); i++) begin
      int pick;
      pick = -1;
      for (int step = 0; step < L2_MSHRS && pick < 0; step++) begin
        foreach (left[k]) begin
          if (left[k] == (pointer + step) % L2_MSHRS) pick = k;
        end
      end
      $display("walk_order: MSHR %0d sent, round-robin expects %0d", walk_log[i].mshr,
               left[pick]);
      if (int'(walk_log[i].mshr) != left[pick]) begin
        fail($sformatf("walk_order: MSHR %0d sent ahead of MSHR %0d", walk_log[i].mshr,
                       left[pick]));
      end
      for (int k = 0; k < left.size(); k++) begin
        if (left[k] == int'(walk_log[i].mshr)) begin
          left.delete(k);
          break;
        end
      end
      pointer = (walk_log[i].mshr + 1) % L2_MSHRS;
    end
  endtask

  // Check MSHR 0 both at the round-robin pointer and below it. First park prefetch walks in
  // MSHRs 0 to 3 behind a closed prefetch port while the pointer holds its reset value of 0,
  // so that the first pick must take MSHR 0 with the others waiting above it. Then run the
  // walk_order case, where MSHR 0 lies below the pointer and must wait its turn.
  task automatic test_walk_rr_mshr0();
    int unsigned first;
    $display("walk_rr_mshr0: four parked prefetch walks leave from MSHR 0 up");
    if (walk_log.size() != 0) fail("walk_rr_mshr0: a walk was sent before the test");

    // Park the walks
    pref_gate = 1'b1;
    first = walk_log.size();
    for (int i = 0; i < 4; i++) prefetch(1, vpn_of(80 + i, 730));
    wait_cycles(40);
    if (pref_accepts != 4) begin
      fail($sformatf("walk_rr_mshr0: %0d probes taken, 4 expected", pref_accepts));
    end
    if (walk_log.size() != first) fail("walk_rr_mshr0: a prefetch walk passed the closed port");

    // Release them and check the order
    pref_gate = 1'b0;
    wait_quiet();
    if (walk_log.size() - first != 4) begin
      fail($sformatf("walk_rr_mshr0: %0d walks, 4 expected", walk_log.size() - first));
    end
    for (int i = first; i < walk_log.size(); i++) begin
      $display("walk_rr_mshr0: walk %0d from MSHR %0d", i - first, walk_log[i].mshr);
      if (int'(walk_log[i].mshr) != i - first) begin
        fail($sformatf("walk_rr_mshr0: walk %0d from MSHR %0d, MSHR %0d expected", i - first,
                       walk_log[i].mshr, i - first));
      end
    end

    // Then MSHR 0 below the pointer
    test_walk_order();
  endtask

  task automatic test_start_nofill();
    $display("start_nofill: covered MSHRs answer nofill and fill nothing");
    walk_hold = 1'b1;
    send(0, 0, 0, vpn_of(240, 120));
    send(0, 1, 1, vpn_of(241, 120));
    wait_cycles(10);
    fence_op(L2F_START, sfence(0, '0, 1, ASID_W'(1)));
    // a merge after the start takes a fresh MSHR
    send(0, 2, 0, vpn_of(240, 120));
    wait_cycles(10);
    walk_hold = 1'b0;
    wait_quiet();
    if (!last_rsp[0][0].nofill) fail("start_nofill: covered answer without nofill");
    if (last_rsp[0][1].nofill) fail("start_nofill: uncovered answer marked nofill");
    if (last_rsp[0][2].nofill) fail("start_nofill: request after the start answered nofill");
    if (walks_per_page[page_key(0, vpn_of(240, 120))] != 2)
      fail("start_nofill: no fresh walk after start");
    expect_hit(0, vpn_of(240, 120));
    expect_hit(1, vpn_of(241, 120));
    // a queued fill covered by a start is dropped
    walk_hold = 1'b1;
    send(0, 3, 0, vpn_of(242, 120));
    wait_cycles(10);
    walk_hold = 1'b0;
    while (walks.size() != 0) @(posedge clk);
    fence_op(L2F_START, sfence(0, '0, 1, ASID_W'(1)));
    wait_quiet();
    if (!last_rsp[0][3].nofill) fail("start_nofill: queued fill kept after start");
    expect_walk(0, vpn_of(242, 120));
    // a miss still in the pipeline at the start takes a nofill MSHR
    for (int offset = 0; offset < 5; offset++) begin
      zt_vpn_t vpn;
      vpn = vpn_of(244 + offset, 120);
      fork
        send(0, 5, 0, vpn);
        begin
          wait_cycles(offset);
          fence_op(L2F_START, sfence(0, '0, 1, ASID_W'(1)));
        end
      join
      wait_quiet();
      $display("start_nofill: miss accepted at %0d, start at %0d, nofill %0d",
               outstanding[0][5].accept, fence_done_cycle, last_rsp[0][5].nofill);
      if (fence_done_cycle >= outstanding[0][5].accept && !last_rsp[0][5].nofill) begin
        fail("start_nofill: miss in flight at the start answered without nofill");
      end
      if (fence_done_cycle < outstanding[0][5].accept && last_rsp[0][5].nofill) begin
        fail("start_nofill: miss after the start answered nofill");
      end
      if (fence_done_cycle >= outstanding[0][5].accept) expect_walk(0, vpn);
    end
    // an L1 request marked nofill is answered but fills nothing
    send(0, 4, 0, vpn_of(243, 120), ACC_LOAD, 1'b1);
    wait_quiet();
    if (!last_rsp[0][4].nofill) fail("start_nofill: nofill request answered as a fill");
    expect_walk(0, vpn_of(243, 120));
  endtask

  // Sweep a fence start over the cycles from a miss's accept to its walk request, so that one
  // start lands in the cycle the walk request is loaded. Every miss accepted before the start
  // must answer nofill, and a walk request taken after the start must ask the walker for
  // nofill too, so that the walk caches keep nothing from it.
  task automatic test_start_walk_load();
    $display("start_walk_load: a start in any cycle of a miss's way to the walker");
    for (int offset = 0; offset < 12; offset++) begin
      zt_vpn_t vpn;
      int walk_index;
      vpn = vpn_of(200 + offset, 121);
      walk_index = walk_log.size();
      fork
        send(0, 5, 0, vpn);
        begin
          wait_cycles(offset);
          fence_op(L2F_START, sfence(0, '0, 1, ASID_W'(1)));
        end
      join
      wait_quiet();
      $display("start_walk_load: miss accepted at %0d, start at %0d, nofill %0d",
               outstanding[0][5].accept, fence_done_cycle, last_rsp[0][5].nofill);
      if (fence_done_cycle >= outstanding[0][5].accept && !last_rsp[0][5].nofill) begin
        fail("start_walk_load: miss in flight at the start answered without nofill");
      end
      if (fence_done_cycle < outstanding[0][5].accept && last_rsp[0][5].nofill) begin
        fail("start_walk_load: miss after the start answered nofill");
      end
      if (walk_log.size() <= walk_index || walk_log[walk_index].vpn != vpn) begin
        fail("start_walk_load: no walk request for the miss");
      end else begin
        $display("start_walk_load: walk request taken at %0d, nofill %0d",
                 walk_log_cycle[walk_index], walk_log[walk_index].nofill);
        if (fence_done_cycle < walk_log_cycle[walk_index] && !walk_log[walk_index].nofill) begin
          fail("start_walk_load: walk request taken after the start without nofill");
        end
      end
      if (fence_done_cycle >= outstanding[0][5].accept) expect_walk(0, vpn);
    end
  endtask

  task automatic test_random();
    int unsigned target;
    int unsigned sent;
    target = 4000;
    sent = 0;
    walk_throttle = 1'b1;
    $display("random: %0d lookups with prefetches and fences", target);
    while (sent < target) begin
      int port;
      int tag;
      int ctx_id;
      zt_vpn_t vpn;
      int pick;
      int choice;
      port = ($urandom % 5 == 0) ? 1 : 0;
      tag = $urandom % ((port != 0) ? ITLB_MQ_DEPTH : DTLB_MQ_DEPTH);
      ctx_id = $urandom % CTXS;
      pick = $urandom % 100;
      if (pick < 5) vpn = zt_vpn_t'({8'h01, 30'h0000_2000}) + zt_vpn_t'(32'($urandom) % 2048);
      else if (pick < 7) vpn = zt_vpn_t'({8'h02, 30'h0}) + zt_vpn_t'(32'($urandom) % 300000);
      else if (pick < 11) vpn = zt_vpn_t'({8'h04, 30'h0000_2000}) + zt_vpn_t'(32'($urandom) % 2048);
      else if (pick < 13) vpn = zt_vpn_t'({8'h05, 30'h0000_2000}) + zt_vpn_t'(32'($urandom) % 2048);
      else vpn = vpn_of($urandom % 16, $urandom % 12);
      if ($urandom % 50 == 0) begin
        longint unsigned key;
        key = page_key(ctx_id, vpn);
        if (!min_version.exists(key)) min_version[key] = version.exists(key) ? version[key] : 0;
        version[key] = (version.exists(key) ? version[key] : 0) + 1;
        if ($urandom % 2 == 0) d_clear[key] = 1'b1;
        else d_clear.delete(key);
      end
      if ($urandom % 200 == 0) walk_hold = !walk_hold;
      if ($urandom % 300 == 0) kill_prefetch = !kill_prefetch;
      if (!busy[port][tag]) begin
        send(port, tag, ctx_id, vpn, zt_access_e'($urandom % 4), 1'($urandom % 20 == 0));
        sent++;
        if (sent % 1000 == 0)
          $display("random: %0d sent, %0d answers, %0d walks", sent, answers, walk_count);
      end else begin
        @(posedge clk);
      end
      if ($urandom % 10 == 0 && pref_queue.size() < 4) begin
        prefetch($urandom % CTXS, vpn_of($urandom % 16, $urandom % 12));
      end
      if ($urandom % 400 == 0) begin
        zt_fence_t fence;
        fence  = sfence(1'b0, '0, 1'b1, ASID_W'(1 + $urandom % 2));
        choice = $urandom % 3;
        fence_op(L2F_START, fence);
        unique case (choice)
          0: fence_op(L2F_FLASH_ALL, fence);
          1: fence_op(L2F_PROBE, sfence(1'b1, vpn, 1'b1, fence.asid));
          default: for (int set = 0; set < 16; set++) fence_op(L2F_SWEEP, fence, 8'(set));
        endcase
        fence_op(L2F_DRAIN, fence);
      end
      if ($urandom % 700 == 0) begin
        zt_fence_t fence;
        fence = '0;
        fence.kind = FENCE_HFENCE_GVMA;
        fence_op(L2F_START, fence);
        fence_op(L2F_FLASH_VIRT, fence);
        fence_op(L2F_DRAIN, fence);
      end
    end
    walk_hold = 1'b0;
    kill_prefetch = 1'b0;
    wait_quiet();
    $display("random: %0d answers, %0d walks, %0d prefetch walks", answers, walk_count,
             pref_walk_count);
  endtask

  task automatic test_reset();
    zt_fence_t   fence;
    int unsigned walks_before;
    $display("reset: reset in mid-traffic, then a miss in the first cycle after it");
    for (int i = 0; i < 6; i++) touch(0, vpn_of(20 + i, 130));
    walk_min_delay = 20;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 8; i++) send(0, i, i % CTXS, vpn_of(30 + i, 130 + round));
      send(1, 0, 1, vpn_of(40, 130 + round));
      prefetch(0, vpn_of(41, 130 + round));
      wait_cycles(6 + round * 5);
      $display("reset: round %0d, reset with %0d walks out", round, walks.size());
      @(negedge clk);
      rst_n = 1'b0;
      drive_in_reset = 1'b1;
      fence = '0;
      fence.kind = FENCE_FLUSH_ALL;
      fence_l2_req.valid = 1'b1;
      fence_l2_req.op = L2F_START;
      fence_l2_req.fence = fence;
      wait_cycles(3);
      for (int port = 0; port < 2; port++) begin
        for (int tag = 0; tag < DTLB_MQ_DEPTH; tag++) busy[port][tag] = 1'b0;
      end
      req_queue[0].delete();
      req_queue[1].delete();
      pref_queue.delete();
      send(0, 0, 0, vpn_of(20, 130));
      wait_cycles(2);
      @(negedge clk);
      fence_l2_req = '0;
      walks_before = walk_count;
      rst_n = 1'b1;
      drive_in_reset = 1'b0;
      wait_quiet();
      if (walk_count != walks_before + 1) fail("reset: first miss after reset did not walk");
      $display("reset: first miss after reset accepted at %0d", outstanding[0][0].accept);
    end
    walk_min_delay = 5;
    expect_hit(0, vpn_of(20, 130));
  endtask

  // Count the valid prefetched-unused entries of the 4 KiB array
  function automatic int unsigned pref_unused();
    int unsigned count;
    count = 0;
    for (int set = 0; set < L2_SETS; set++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        count += int'(dut.u_array.valid_q[set][way] && dut.u_array.pref_q[set][way]);
      end
    end
    return count;
  endfunction

  function automatic int unsigned mshrs_held();
    int unsigned count;
    count = 0;
    for (int i = 0; i < L2_MSHRS; i++) count += int'(dut.mshr_valid[i]);
    return count;
  endfunction

  task automatic test_hot_entry();
    zt_vpn_t hot;
    zt_vpn_t hot_2m;
    $display("l2_hot_entry: a hot 4 KiB entry survives 24 fills to its set");
    hot = vpn_of(150, 400);
    touch(0, hot);
    for (int i = 0; i < 24; i++) begin
      touch(0, vpn_of(150, 500 + i));
      expect_hit(0, hot);
    end

    $display("l2_hot_entry: a hot 2 MiB entry survives 10 fills to its index");
    hot_2m = zt_vpn_t'({8'h01, 30'h0}) + zt_vpn_t'(9 * 512);
    touch(1, hot_2m);
    for (int i = 1; i <= 10; i++) begin
      touch(1, hot_2m + zt_vpn_t'(i * 32768));
      expect_hit(1, hot_2m + 5);
    end
  endtask

  task automatic test_fill_rate();
    int unsigned first;
    int unsigned span;
    $display("fill_rate: 8 walk results in 8 cycles, then 8 into one full set");
    for (int round = 0; round < 2; round++) begin
      walk_hold = 1'b1;
      for (int i = 0; i < 8; i++) begin
        send(0, i, 0, (round == 0) ? vpn_of(10 + 20 * i, 600) : vpn_of(77, 610 + i));
      end
      while (walks.size() != 8) @(posedge clk);
      wait_cycles(walk_max_delay);
      first = write_cycles.size();
      @(negedge clk);
      walk_hold = 1'b0;
      wait_quiet();
      if (write_cycles.size() - first != 8) begin
        fail($sformatf("fill_rate: %0d writes for 8 results", write_cycles.size() - first));
      end else begin
        // Fills read four sets, then write four ways, so the writes come in groups of four
        span = write_cycles[write_cycles.size()-1] - write_cycles[first];
        $display("fill_rate: round %0d, 8 fills written over %0d cycles, %0.2f cycles apart",
                 round, span, real'(span) / 7.0);
        if (span > 14) fail($sformatf("fill_rate: 8 fills over %0d cycles, at most 14 expected",
                                      span));
      end
      // fill the set at set 77 first, so that the second round evicts
      if (round == 0) for (int i = 0; i < 8; i++) touch(0, vpn_of(77, 620 + i));
    end
    for (int i = 0; i < 8; i++) expect_hit(0, vpn_of(77, 610 + i));
    for (int i = 0; i < 8; i++) expect_hit(0, vpn_of(10 + 20 * i, 600));
  endtask

  task automatic test_pref_fill();
    int unsigned answers_before;
    int unsigned walks_before;
    int unsigned useful_before;
    $display("pref_fill: a prefetch walks as a prefetch, fills the L2 only and trains once");
    answers_before = answers;
    walks_before = walk_count;
    prefetch(0, vpn_of(33, 700));
    wait_quiet();
    if (walk_count != walks_before + 1 || !walk_log[walk_log.size()-1].prefetch) begin
      fail("pref_fill: no prefetch-class walk");
    end
    if (answers != answers_before) fail("pref_fill: a prefetch answered an L1");
    if (pref_unused() != 1) fail($sformatf("pref_fill: %0d prefetched entries", pref_unused()));
    useful_before = train_useful;
    expect_hit(0, vpn_of(33, 700));
    if (train_useful != useful_before + 1 || train_pref_hit != 1) begin
      fail("pref_fill: first demand hit did not train");
    end
    if (pref_unused() != 0) fail("pref_fill: bit still set after the demand hit");
    expect_hit(0, vpn_of(33, 700));
    if (train_useful != useful_before + 1) fail("pref_fill: second demand hit trained again");
    // a prefetch fault is dropped, and the page walks again on demand
    walk_fault[page_key(0, vpn_of(34, 700))] = 1'b1;
    prefetch(0, vpn_of(34, 700));
    wait_quiet();
    if (answers != answers_before + 2) fail("pref_fill: a prefetch fault reached an L1");
    expect_walk(0, vpn_of(34, 700));
    if (last_rsp[0][1].fault.exc != EXC_PAGE) fail("pref_fill: demand walk lost the fault");
  endtask

  task automatic test_pref_cap();
    int unsigned walks_before;
    $display("pref_cap: six prefetch MSHRs, then full DTLB and ITLB miss queues");
    walk_hold = 1'b1;
    walks_before = walk_count;
    for (int i = 0; i < 10; i++) prefetch(1, vpn_of(40 + i, 710));
    wait_cycles(40);
    $display("pref_cap: %0d probes taken, %0d prefetch MSHRs", pref_accepts, dut.pref_count);
    if (pref_accepts != 6 || dut.pref_count != 6) fail("pref_cap: prefetches not held at six");
    for (int i = 0; i < 8; i++) send(0, i, i % CTXS, vpn_of(60 + i, 711));
    for (int i = 0; i < 2; i++) send(1, i, 0, vpn_of(70 + i, 711));
    wait_cycles(30);
    $display("pref_cap: %0d MSHRs held, %0d probes waiting", mshrs_held(), pref_queue.size());
    for (int port = 0; port < 2; port++) begin
      for (int tag = 0; tag < ((port == 0) ? DTLB_MQ_DEPTH : ITLB_MQ_DEPTH); tag++) begin
        if (outstanding[port][tag].accept == 0) begin
          fail($sformatf("pref_cap: miss %0d of port %0d not taken", tag, port));
        end
      end
    end
    if (mshrs_held() != L2_MSHRS) fail("pref_cap: misses did not take the other ten MSHRs");
    if (pref_queue.size() != 4) fail("pref_cap: a probe passed the cap");
    walk_hold = 1'b0;
    wait_quiet();
    if (walk_count - walks_before != 20) begin
      fail($sformatf("pref_cap: %0d walks, 20 expected", walk_count - walks_before));
    end
    for (int i = 0; i < 8; i++) expect_hit(i % CTXS, vpn_of(60 + i, 711));
  endtask

  task automatic test_pref_promote();
    zt_vpn_t vpn;
    int unsigned promotes_before;
    int unsigned walks_before;
    $display("pref_promote: a demand miss on a faulting prefetch walk gets the fault");
    vpn = vpn_of(90, 720);
    walk_fault[page_key(0, vpn)] = 1'b1;
    walk_hold = 1'b1;
    promotes_before = promotes;
    walks_before = walk_count;
    prefetch(0, vpn);
    while (walks.size() == 0) @(posedge clk);
    send(0, 3, 0, vpn, ACC_STORE);
    wait_cycles(12);
    if (promotes != promotes_before + 1) fail("pref_promote: no promotion of the running walk");
    if (walks[0].req.prefetch) fail("pref_promote: walk still a prefetch after the merge");
    walk_hold = 1'b0;
    wait_quiet();
    if (busy[0][3]) fail("pref_promote: the load never got an answer");
    if (last_rsp[0][3].fault.exc != EXC_PAGE) fail("pref_promote: the fault was dropped");
    if (walk_count != walks_before + 1) fail("pref_promote: the demand miss walked again");

    $display("pref_promote: a merge before the walk starts sends it as demand");
    vpn = vpn_of(91, 720);
    walk_fault[page_key(0, vpn)] = 1'b1;
    pref_gate = 1'b1;
    prefetch(0, vpn);
    wait_cycles(10);
    send(0, 4, 0, vpn);
    wait_cycles(10);
    pref_gate = 1'b0;
    wait_quiet();
    if (walk_log[walk_log.size()-1].prefetch) fail("pref_promote: merged walk sent as prefetch");
    if (last_rsp[0][4].fault.exc != EXC_PAGE) fail("pref_promote: the fault was dropped");
  endtask

  task automatic test_pref_train();
    int unsigned useful_before;
    int unsigned useless_before;
    int unsigned misses_before;
    $display("pref_train: demand miss, useful and useless pulses");
    misses_before = train_miss;
    touch(0, vpn_of(100, 730));
    if (train_miss != misses_before + 1) fail("pref_train: no demand-miss pulse");

    // useful on the first demand hit
    prefetch(0, vpn_of(101, 730));
    wait_quiet();
    useful_before = train_useful;
    useless_before = train_useless;
    expect_hit(0, vpn_of(101, 730));
    expect_hit(0, vpn_of(101, 730));
    if (train_useful != useful_before + 1) fail("pref_train: useful pulses wrong");

    // useless on a fence clear of an unused entry
    prefetch(0, vpn_of(102, 730));
    wait_quiet();
    fence_op(L2F_START, sfence(1, vpn_of(102, 730), 1, ASID_W'(1)));
    fence_op(L2F_PROBE, sfence(1, vpn_of(102, 730), 1, ASID_W'(1)));
    fence_op(L2F_DRAIN, sfence(1, vpn_of(102, 730), 1, ASID_W'(1)));
    wait_cycles(4);
    if (train_useless != useless_before + 1) fail("pref_train: no useless pulse on a fence clear");

    // useless on eviction, and a used entry evicts silently
    prefetch(0, vpn_of(103, 730));
    wait_quiet();
    for (int i = 0; i < 9; i++) touch(0, vpn_of(103, 740 + i));
    if (train_useless != useless_before + 2) begin
      fail($sformatf("pref_train: %0d useless pulses, 2 expected", train_useless - useless_before));
    end
    expect_walk(0, vpn_of(103, 730));
    for (int i = 0; i < 9; i++) touch(0, vpn_of(101, 750 + i));
    if (train_useless != useless_before + 2) fail("pref_train: a used entry trained as useless");
    expect_walk(0, vpn_of(101, 730));
  endtask

  // An ITLB next-page hint fills like a demand miss, but it is not a demand miss for the
  // prefetcher or the counters, and it takes a prefetched entry without a useful report
  task automatic test_pref_hint();
    int unsigned useful_before;
    int unsigned misses_before;
    int unsigned events_before;
    int unsigned walks_before;
    int unsigned hits_before;
    $display("pref_hint: a hint that misses walks and fills without a demand-miss report");
    misses_before = train_miss;
    events_before = event_misses;
    walks_before = walk_count;
    send(1, 1, 0, vpn_of(110, 760), ACC_FETCH, 1'b0, 1'b1);
    wait_quiet();
    if (walk_count != walks_before + 1) fail("pref_hint: the hint did not walk");
    if (busy[1][1]) fail("pref_hint: the hint got no answer");
    if (train_miss != misses_before) fail("pref_hint: the hint reported a demand miss");
    if (event_misses != events_before) fail("pref_hint: the hint counted as an L2 miss");
    expect_hit(0, vpn_of(110, 760));

    $display("pref_hint: the same page as a demand miss reports one");
    send(1, 0, 0, vpn_of(111, 760), ACC_FETCH);
    wait_quiet();
    if (train_miss != misses_before + 1) fail("pref_hint: demand fetch miss not reported");
    if (event_misses != events_before + 1) fail("pref_hint: demand fetch miss not counted");

    $display("pref_hint: a hint that hits a prefetched entry is not a useful report");
    prefetch(0, vpn_of(112, 760));
    wait_quiet();
    if (pref_unused() != 1) fail($sformatf("pref_hint: %0d prefetched entries", pref_unused()));
    useful_before = train_useful;
    hits_before = train_pref_hit;
    walks_before = walk_count;
    send(1, 1, 0, vpn_of(112, 760), ACC_FETCH, 1'b0, 1'b1);
    wait_quiet();
    if (walk_count != walks_before) fail("pref_hint: the hint walked over a prefetched entry");
    if (train_useful != useful_before || train_pref_hit != hits_before)
      fail("pref_hint: the hint reported a prefetched entry as useful");
    if (pref_unused() != 0) fail("pref_hint: the hint left the prefetched bit set");
    expect_hit(0, vpn_of(112, 760));
    if (train_useful != useful_before) fail("pref_hint: a demand hit after the hint reported useful");
    $display("pref_hint: %0d demand-miss reports, %0d useful reports, %0d L2 miss events",
             train_miss - misses_before, train_useful - useful_before,
             event_misses - events_before);
  endtask

  task automatic test_pref_fence_cancel();
    zt_fence_t fence;
    $display("pref_fence_cancel: a fence start frees covered prefetch MSHRs before they walk");
    fence = sfence(0, '0, 1, ASID_W'(1));
    pref_gate = 1'b1;
    for (int i = 0; i < 4; i++) prefetch(0, vpn_of(110 + i, 760));
    for (int i = 0; i < 2; i++) prefetch(1, vpn_of(120 + i, 760));
    wait_cycles(30);
    if (dut.pref_count != 6) fail("pref_fence_cancel: prefetches not held");
    fence_op(L2F_START, fence);
    wait_cycles(1);
    if (dut.pref_count != 2) begin
      fail($sformatf("pref_fence_cancel: %0d prefetch MSHRs left, 2 expected", dut.pref_count));
    end
    pref_gate = 1'b0;
    wait_quiet();
    for (int i = 0; i < 4; i++) begin
      if (walks_per_page.exists(page_key(0, vpn_of(110 + i, 760)))) begin
        fail("pref_fence_cancel: a cancelled prefetch walked");
      end
    end
    for (int i = 0; i < 2; i++) expect_hit(1, vpn_of(120 + i, 760));

    // a probe taken at or before the start never walks
    for (int offset = 0; offset < 5; offset++) begin
      zt_vpn_t vpn;
      bit walked;
      vpn = vpn_of(130 + offset, 760);
      pref_gate = 1'b1;
      fork
        prefetch(0, vpn);
        begin
          wait_cycles(offset);
          fence_op(L2F_START, fence);
        end
      join
      wait_cycles(6);
      pref_gate = 1'b0;
      wait_quiet();
      walked = walks_per_page.exists(page_key(0, vpn));
      $display("pref_fence_cancel: probe taken at %0d, start at %0d, walked %0d", pref_accept_cycle,
               fence_done_cycle, walked);
      if (fence_done_cycle >= pref_accept_cycle && walked) begin
        fail("pref_fence_cancel: a probe taken before the start walked");
      end
      if (fence_done_cycle < pref_accept_cycle && !walked) begin
        fail("pref_fence_cancel: a probe taken after the start was dropped");
      end
    end
  endtask

  // A demand miss that merges into a prefetch MSHR at each cycle around the drain's arrival
  int drain_first;
  int merge_cycle;
  int release_cycle;
  int miss_cycle;
  int unsigned killed_walks;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pwr_l2_drain && drain_first < 0) drain_first = cycle;
      if (dut.merge_l3 && merge_cycle < 0) merge_cycle = cycle;
      if ((dut.merge_l3 || (dut.alloc_l3 && !dut.alloc_pref_l3)) && miss_cycle < 0) miss_cycle = cycle;
      if ((|dut.release_l3) && release_cycle < 0) release_cycle = cycle;
      if (ptw_l2_rsp.valid && ptw_l2_rsp.nofill && ptw_l2_rsp.fault.exc == EXC_ACCESS &&
          ptw_l2_rsp.fault.reason == RSN_NONE)
        killed_walks++;
    end
  end

  task automatic test_drain_merge();
    zt_vpn_t vpn;
    int unsigned walks_before;
    int unsigned guard;
    bit offsets[int];
    walk_min_delay = 30;
    walk_max_delay = 30;
    for (int sent = 0; sent < 2; sent++) begin
      for (int k = -7; k <= 3; k++) begin
        vpn = vpn_of(100 + k + 7, 730 + sent);
        pref_gate = !sent;
        prefetch(0, vpn);
        while (dut.pref_count == 0) @(posedge clk);
        if (sent) while (walks.size() == 0) @(posedge clk);
        wait_cycles(2);
        drain_first = -1;
        merge_cycle = -1;
        release_cycle = -1;
        miss_cycle = -1;
        walks_before = walk_count;

        // Present the demand miss k cycles after the drain reaches the L2
        if (k < 0) begin
          send(0, 5, 0, vpn);
          repeat (-k) @(negedge clk);
          pwr_l2_drain = 1'b1;
        end else begin
          @(negedge clk);
          pwr_l2_drain = 1'b1;
          repeat (k) @(negedge clk);
          send(0, 5, 0, vpn);
        end
        wait_cycles(12);
        pref_gate = 1'b0;

        guard = 0;
        while ((busy[0][5] || walks.size() != 0 || !l2_idle) && guard < 2000) begin
          @(posedge clk);
          guard++;
        end
        if (busy[0][5] || !l2_idle) begin
          fail($sformatf("drain_merge: walk %s, offset %0d: the demand miss or the L2 hung",
                         sent ? "sent" : "waiting", k));
        end
        if (dut.pref_count != 0) begin
          fail($sformatf("drain_merge: %0d prefetch MSHRs left in the drain", dut.pref_count));
        end
        if (miss_cycle < 0) fail("drain_merge: the demand miss never reached L3");
        offsets[miss_cycle - drain_first] = 1'b1;

        // A miss at L3 up to the release cycle merges, and a later one opens its own MSHR
        if ((miss_cycle <= drain_first) != (merge_cycle >= 0)) begin
          fail($sformatf("drain_merge: miss at L3 at offset %0d %s", miss_cycle - drain_first,
                         (merge_cycle >= 0) ? "merged after the release" : "did not merge"));
        end
        if (merge_cycle >= 0 && release_cycle >= 0 && release_cycle <= merge_cycle) begin
          fail("drain_merge: the MSHR was released before or in the cycle of its merge");
        end
        $display("drain_merge: walk %s, miss at L3 at %0d from the drain's arrival: %s, release at %0s, %0d walks",
                 sent ? "sent" : "waiting", miss_cycle - drain_first,
                 (merge_cycle >= 0) ? "merged" : "own MSHR",
                 (release_cycle >= 0) ? $sformatf("%0d", release_cycle - drain_first) : "none",
                 walk_count - walks_before);
        @(negedge clk);
        pwr_l2_drain = 1'b0;
        wait_quiet();
      end
    end
    for (int offset = -2; offset <= 2; offset++) begin
      if (!offsets.exists(offset)) begin
        fail($sformatf("drain_merge: no miss at L3 at offset %0d from the drain's arrival", offset));
      end
    end
    $display("drain_merge: %0d prefetch walks killed", killed_walks);
    if (killed_walks == 0) fail("drain_merge: no prefetch walk was killed by the drain");
  endtask

  // Count the valid entries of one superpage way, and those still prefetched and unused
  function automatic int unsigned sp_held(input int way);
    int unsigned count;
    count = 0;
    for (int index = 0; index < L2_SP_SETS; index++) begin
      count += int'(dut.u_array.valid_sp_q[index][way]);
    end
    return count;
  endfunction

  function automatic int unsigned sp_pref_unused(input int way);
    int unsigned count;
    count = 0;
    for (int index = 0; index < L2_SP_SETS; index++) begin
      count += int'(dut.u_array.valid_sp_q[index][way] && dut.u_array.pref_sp_q[index][way]);
    end
    return count;
  endfunction

  function automatic bit napot_held(input zt_vpn_t vpn);
    return dut.u_array.valid_sp_q[vpn[9:4]][L2_SP_WAY_64K];
  endfunction

  // Count the fill writes into way 2
  int unsigned napot_writes;

  always @(posedge clk) begin
    if (rst_n && dut.write_q.valid && dut.write_q.sp &&
        (32'(dut.write_q.way) == L2_SP_WAY_64K)) begin
      napot_writes++;
    end
  end

  task automatic test_napot_hit();
    zt_vpn_t base;
    zt_vpn_t other;
    $display("napot_hit: a 64 KiB page fills way 2 at VA[21:16] and hits from each 4 KiB page");
    base = zt_vpn_t'({8'h04, 30'h0000_1230});
    touch(0, base + 5);
    if (!napot_held(base)) fail("napot_hit: way 2 not written at the page's index");
    if (sp_held(0) + sp_held(1) + sp_held(L2_SP_WAY_1G) != 0) begin
      fail("napot_hit: a 64 KiB page was written to a 2 MiB or 1 GiB way");
    end
    for (int page = 0; page < 16; page++) expect_hit(0, base + zt_vpn_t'(page));

    // check the neighbours and another context
    $display("napot_hit: the next 64 KiB page and another ASID walk");
    expect_walk(0, base + 16);
    if (!napot_held(base + 16)) fail("napot_hit: next page not written at the next index");
    expect_walk(1, base + 1);

    // replace the entry at its index
    $display("napot_hit: a page with the same VA[21:16] replaces the entry");
    other = base + zt_vpn_t'(38'h400);
    if (other[9:4] != base[9:4]) fail("napot_hit: test pages do not share an index");
    expect_walk(0, other + 2);
    expect_hit(0, other + 9);
    expect_walk(0, base + 3);
    if (sp_held(L2_SP_WAY_64K) != 2) begin
      fail($sformatf("napot_hit: %0d entries in way 2, expected 2", sp_held(L2_SP_WAY_64K)));
    end

    // hit a V=1 page
    $display("napot_hit: a V=1 64 KiB page over a 64 KiB G page");
    touch(2, base + 7);
    expect_hit(2, base + 15);
    if (last_rsp[0][1].entry.tag.size != SIZE_64K || last_rsp[0][1].entry.leaf.vs_size != SIZE_64K) begin
      fail("napot_hit: V=1 answer is not a 64 KiB entry");
    end
  endtask

  task automatic test_victim_2m();
    zt_vpn_t base;
    zt_vpn_t step;
    zt_vpn_t napot;
    zt_vpn_t giga;
    int index;
    $display("victim_2m: 2 MiB pages of one index share ways 0 and 1 and leave ways 2 and 3 alone");
    base = zt_vpn_t'({8'h01, 30'h0000_3000});
    step = zt_vpn_t'(38'h8000);
    index = int'(base[14:9]);
    napot = zt_vpn_t'({8'h04, 30'h0}) + zt_vpn_t'(index << 4);
    giga = zt_vpn_t'({8'h02, 30'h0}) + zt_vpn_t'(index << 18);
    touch(0, napot);
    touch(0, giga);

    // fill both 2 MiB ways
    touch(0, base);
    touch(0, base + step);
    if (!dut.u_array.valid_sp_q[index][0] || !dut.u_array.valid_sp_q[index][1]) begin
      fail("victim_2m: two 2 MiB pages did not take ways 0 and 1");
    end

    // replace the older way, then the one touched longest ago
    $display("victim_2m: a third page replaces way 0, and hits move the victim");
    touch(0, base + 2 * step);
    expect_hit(0, base + step + 5);
    expect_hit(0, base + 2 * step + 5);
    expect_walk(0, base + 7);
    expect_walk(0, base + step + 1);
    expect_hit(0, base + 9);
    expect_walk(0, base + 2 * step + 3);

    // the 64 KiB and 1 GiB ways of the same index kept their pages
    expect_hit(0, napot + 3);
    expect_hit(0, giga + 100);
    if (sp_held(L2_SP_WAY_64K) != 1 || sp_held(L2_SP_WAY_1G) != 1) begin
      fail("victim_2m: a 2 MiB fill changed way 2 or way 3");
    end
    if (sp_held(0) + sp_held(1) != 2) begin
      fail($sformatf("victim_2m: %0d 2 MiB entries, expected 2", sp_held(0) + sp_held(1)));
    end
  endtask

  // Fill four nested pages at VPNs that the smaller pages do not cover, so that no fill removes
  // another, then look up VPNs that several of them cover
  task automatic test_hit_priority();
    zt_vpn_t base;
    $display("hit_priority: nested 4 KiB, 64 KiB, 2 MiB and 1 GiB entries hit together");
    base = zt_vpn_t'({8'h07, 12'h001, 18'h0});
    region_base.push_back(base + 38'hA13);
    region_size.push_back(SIZE_4K);
    region_base.push_back(base + 38'hA10);
    region_size.push_back(SIZE_64K);
    region_base.push_back(base + 38'hA00);
    region_size.push_back(SIZE_2M);
    region_base.push_back(base);
    region_size.push_back(SIZE_1G);
    touch(0, base + 38'hA13);
    touch(0, base + 38'hA17);
    touch(0, base + 38'hA55);
    touch(0, base + 38'h3_0001);
    if (!(|dut.u_array.valid_q[8'h13]) || !napot_held(base + 38'hA10) ||
        !(dut.u_array.valid_sp_q[5][0] || dut.u_array.valid_sp_q[5][1]) ||
        !dut.u_array.valid_sp_q[1][L2_SP_WAY_1G]) begin
      fail("hit_priority: the four nested pages are not all held");
    end

    // every lookup takes the smallest page that covers it
    expect_hit(0, base + 38'hA13);
    $display("hit_priority: four ways hit, answer size %0d", last_rsp[0][1].entry.tag.size);
    expect_hit(0, base + 38'hA1F);
    $display("hit_priority: three superpage ways hit, answer size %0d",
             last_rsp[0][1].entry.tag.size);
    expect_hit(0, base + 38'hA50);
    $display("hit_priority: 2 MiB and 1 GiB ways hit, answer size %0d",
             last_rsp[0][1].entry.tag.size);
    expect_hit(0, base + 38'h2_0000);
    $display("hit_priority: 1 GiB way hits, answer size %0d", last_rsp[0][1].entry.tag.size);
  endtask

  task automatic test_napot_fence_probe();
    zt_vpn_t base;
    zt_vpn_t fractured;
    zt_fence_t fence;
    $display("napot_fence_probe: a probe at another 4 KiB page clears the 64 KiB entry in way 2");
    base = zt_vpn_t'({8'h04, 30'h0000_2340});
    touch(0, base + 3);
    touch(0, base + 16 + 3);
    touch(2, base + 32 + 1);
    fence_op(L2F_START, sfence(1, base + 9, 1, ASID_W'(1)));
    fence_op(L2F_PROBE, sfence(1, base + 9, 1, ASID_W'(1)));
    fence_op(L2F_DRAIN, sfence(1, base + 9, 1, ASID_W'(1)));
    if (napot_held(base)) fail("napot_fence_probe: fenced 64 KiB entry still valid");
    expect_walk(0, base + 3);
    expect_hit(0, base + 16 + 3);

    // clear a V=1 entry by HFENCE.VVMA
    $display("napot_fence_probe: HFENCE.VVMA by an address in a V=1 64 KiB page");
    fence = '0;
    fence.kind = FENCE_HFENCE_VVMA;
    fence.has_vmid = 1'b1;
    fence.vmid = ctx_table[2].hgatp.vmid;
    fence.has_addr = 1'b1;
    fence.addr = {14'd0, base + 32 + 14, 12'd0};
    fence_op(L2F_START, fence);
    fence_op(L2F_PROBE, fence);
    fence_op(L2F_DRAIN, fence);
    expect_walk(2, base + 32 + 1);

    // keep a page the probe address lies outside of
    fence_op(L2F_START, sfence(1, base + 32 + 2, 1, ASID_W'(1)));
    fence_op(L2F_PROBE, sfence(1, base + 32 + 2, 1, ASID_W'(1)));
    fence_op(L2F_DRAIN, sfence(1, base + 32 + 2, 1, ASID_W'(1)));
    expect_hit(0, base + 16 + 3);

    // never hold a fractured 64 KiB entry
    $display("napot_fence_probe: a 2 MiB VS page over 64 KiB G pages is not held");
    fractured = zt_vpn_t'({8'h05, 30'h0000_4560});
    touch(2, fractured);
    expect_walk(2, fractured + 1);
    if (last_rsp[0][1].entry.tag.size != SIZE_64K || last_rsp[0][1].entry.leaf.vs_size != SIZE_2M) begin
      fail("napot_fence_probe: fractured answer lost its sizes");
    end
    if (napot_held(fractured)) fail("napot_fence_probe: fractured entry written to way 2");
  endtask

  task automatic test_napot_sweep_flash();
    zt_vpn_t base;
    int index_0[3] = '{0, 20, 63};
    int index_1[3] = '{1, 21, 62};
    int index_v[3] = '{2, 40, 41};
    zt_fence_t fence;
    $display("napot_sweep_flash: an ASID sweep, a V=1 flash and a full flash clear way 2");
    base = zt_vpn_t'({8'h04, 30'h0});
    for (int i = 0; i < 3; i++) begin
      touch(0, base + zt_vpn_t'(index_0[i] << 4) + zt_vpn_t'(i));
      touch(1, base + zt_vpn_t'(index_1[i] << 4));
      touch(2 + i % 2, base + zt_vpn_t'(index_v[i] << 4) + 5);
    end
    if (sp_held(L2_SP_WAY_64K) != 9) begin
      fail($sformatf("napot_sweep_flash: %0d entries in way 2, expected 9",
                     sp_held(L2_SP_WAY_64K)));
    end

    // sweep ASID 1
    fence_op(L2F_START, sfence(0, '0, 1, ASID_W'(1)));
    sweep(sfence(0, '0, 1, ASID_W'(1)));
    fence_op(L2F_DRAIN, sfence(0, '0, 1, ASID_W'(1)));
    for (int i = 0; i < 3; i++) begin
      if (dut.u_array.valid_sp_q[index_0[i]][L2_SP_WAY_64K]) begin
        fail($sformatf("napot_sweep_flash: ASID 1 entry at index %0d survived the sweep",
                       index_0[i]));
      end
      if (!dut.u_array.valid_sp_q[index_1[i]][L2_SP_WAY_64K] ||
          !dut.u_array.valid_sp_q[index_v[i]][L2_SP_WAY_64K]) begin
        fail("napot_sweep_flash: the sweep cleared an entry of another context");
      end
    end

    // flash the V=1 entries
    fence = '0;
    fence.kind = FENCE_HFENCE_GVMA;
    fence_op(L2F_START, fence);
    fence_op(L2F_FLASH_VIRT, fence);
    fence_op(L2F_DRAIN, fence);
    if (sp_held(L2_SP_WAY_64K) != 3) begin
      fail($sformatf("napot_sweep_flash: %0d entries after the V=1 flash, expected 3",
                     sp_held(L2_SP_WAY_64K)));
    end
    expect_hit(1, base + zt_vpn_t'(index_1[1] << 4) + 8);
    expect_walk(2, base + zt_vpn_t'(index_v[0] << 4));

    // flash every entry
    fence.kind = FENCE_FLUSH_ALL;
    fence_op(L2F_START, fence);
    fence_op(L2F_FLASH_ALL, fence);
    fence_op(L2F_DRAIN, fence);
    if (sp_held(L2_SP_WAY_64K) != 0) fail("napot_sweep_flash: way 2 not empty after the flash");
    expect_walk(1, base + zt_vpn_t'(index_1[2] << 4));
  endtask

  task automatic test_napot_two_misses();
    zt_vpn_t base;
    int unsigned walks_before;
    int unsigned writes_before;
    $display("napot_two_misses: two 4 KiB pages of one 64 KiB page take two MSHRs and two walks");
    base = zt_vpn_t'({8'h04, 30'h0000_5670});
    walks_before = walk_count;
    writes_before = napot_writes;
    walk_min_delay = 20;
    send(0, 2, 0, base + 1);
    send(0, 3, 0, base + 2);
    wait_cycles(12);
    if (mshrs_held() != 2) fail($sformatf("napot_two_misses: %0d MSHRs held", mshrs_held()));
    wait_quiet();
    walk_min_delay = 5;
    if (walk_count != walks_before + 2) begin
      fail($sformatf("napot_two_misses: %0d walks, expected 2", walk_count - walks_before));
    end
    if (napot_writes != writes_before + 2) begin
      fail($sformatf("napot_two_misses: %0d writes into way 2, expected 2",
                     napot_writes - writes_before));
    end
    if (sp_held(L2_SP_WAY_64K) != 1) fail("napot_two_misses: the page is held more than once");
    expect_hit(0, base + 15);
  endtask

  // An MSHR compares a fence address at the size of the VS leaf or more, never at the combined
  // size: a miss on a 64 KiB piece of a 2 MiB VS page is covered by a fence in another piece
  task automatic test_mshr_cover();
    zt_vpn_t fractured;
    zt_vpn_t napot;
    zt_fence_t fence;
    int unsigned walks_before;
    $display("mshr_cover: a fence in another 64 KiB piece of the VS page covers the MSHR");
    fractured = zt_vpn_t'({8'h05, 30'h0000_8123});
    fence = '0;
    fence.kind = FENCE_HFENCE_VVMA;
    fence.has_vmid = 1'b1;
    fence.vmid = ctx_table[2].hgatp.vmid;
    fence.has_addr = 1'b1;
    fence.addr = {14'd0, (fractured & ~zt_vpn_t'(38'h1FF)) + 38'h150, 12'd0};
    walks_before = walk_count;
    walk_hold = 1'b1;
    send(0, 0, 2, fractured);
    wait_cycles(10);
    fence_op(L2F_START, fence);
    send(0, 1, 2, fractured);
    wait_cycles(10);
    walk_hold = 1'b0;
    wait_quiet();
    if (!last_rsp[0][0].nofill) fail("mshr_cover: MSHR not covered by a fence in its VS page");
    if (last_rsp[0][1].nofill) fail("mshr_cover: miss after the start answered nofill");
    if (walk_count != walks_before + 2) fail("mshr_cover: a miss after the start merged");

    // leave an MSHR open for a fence outside its root region
    $display("mshr_cover: a fence in another 1 GiB region leaves the MSHR open");
    fence.addr = {14'd0, fractured + 38'h4_0000, 12'd0};
    walks_before = walk_count;
    walk_hold = 1'b1;
    send(0, 2, 2, fractured + 1);
    wait_cycles(10);
    fence_op(L2F_START, fence);
    send(0, 3, 2, fractured + 1);
    wait_cycles(10);
    walk_hold = 1'b0;
    wait_quiet();
    if (last_rsp[0][2].nofill) fail("mshr_cover: MSHR covered by a fence outside its region");
    if (walk_count != walks_before + 1) fail("mshr_cover: a miss did not merge");

    // cover a 64 KiB miss from another 4 KiB page of the page
    $display("mshr_cover: a fence at another 4 KiB page of a 64 KiB page covers the MSHR");
    napot = zt_vpn_t'({8'h04, 30'h0000_7770});
    walk_hold = 1'b1;
    send(0, 4, 0, napot + 2);
    wait_cycles(10);
    fence_op(L2F_START, sfence(1, napot + 9, 1, ASID_W'(1)));
    wait_cycles(4);
    walk_hold = 1'b0;
    wait_quiet();
    if (!last_rsp[0][4].nofill) fail("mshr_cover: 64 KiB MSHR not covered");
    if (napot_held(napot)) fail("mshr_cover: covered 64 KiB result was written");
  endtask

  task automatic test_napot_prefetch();
    zt_vpn_t base;
    int unsigned walks_before;
    int unsigned useful_before;
    $display("napot_prefetch: probes over 64 KiB pages fill way 2");
    base = zt_vpn_t'({8'h04, 30'h0000_9000});
    walks_before = walk_count;
    for (int page = 0; page < 4; page++) prefetch(0, base + zt_vpn_t'(16 * page));
    wait_quiet();
    if (walk_count != walks_before + 4) begin
      fail($sformatf("napot_prefetch: %0d walks, expected 4", walk_count - walks_before));
    end
    if (sp_pref_unused(L2_SP_WAY_64K) != 4) begin
      fail($sformatf("napot_prefetch: %0d prefetched entries in way 2, expected 4",
                     sp_pref_unused(L2_SP_WAY_64K)));
    end

    // probe pages that the held entries cover
    $display("napot_prefetch: probes of covered 4 KiB pages hit and walk nothing");
    walks_before = walk_count;
    for (int page = 0; page < 4; page++) prefetch(0, base + zt_vpn_t'(16 * page + 7));
    wait_quiet();
    if (walk_count != walks_before) begin
      fail($sformatf("napot_prefetch: %0d walks for covered pages", walk_count - walks_before));
    end

    // train on the first demand hit
    useful_before = train_useful;
    expect_hit(0, base + 33);
    if (train_useful != useful_before + 1) fail("napot_prefetch: demand hit did not train");
    if (sp_pref_unused(L2_SP_WAY_64K) != 3) fail("napot_prefetch: used entry still marked");
  endtask

  // Hardware A/D update

  // Answer of a tag's last response as its miss queue gives it
  function automatic zt_mq_answer_t l1_answer(input int port, input int tag);
    req_info_t info;
    info = outstanding[port][tag];
    return zt_mq_answer(last_rsp[port][tag], info.vpn, ctx_virt[info.ctx_id], info.access, PRIV_S,
                        info.nonspec, ctx_table[info.ctx_id]);
  endfunction

  task automatic set_walk_delay(input int unsigned delay, input int unsigned lag);
    walk_min_delay = delay;
    walk_max_delay = delay;
    walk_leaf_lag  = lag;
  endtask

  task automatic restore_walk_delay();
    walk_min_delay = 5;
    walk_max_delay = 40;
    walk_leaf_lag  = 0;
  endtask

  // Start a load walk, then merge a store once the walker has decoded the leaf
  task automatic late_store(input int ctx_id, input zt_vpn_t vpn, input int unsigned store_wait);
    int unsigned first;
    first = walk_log.size();
    send(0, 0, ctx_id, vpn, ACC_LOAD);
    while (walk_log.size() == first) @(posedge clk);
    wait_cycles(store_wait);
    send(0, 1, ctx_id, vpn, ACC_STORE);
  endtask

  task automatic test_adue_late_store();
    zt_vpn_t vpn;
    longint unsigned key;
    int unsigned walks_before;
    int unsigned late_before;
    int unsigned first;
    $display("adue_late_store: a store merged after the leaf decode is kept and walked again");
    vpn = vpn_of(60, 800);
    key = page_key(CTX_ADUE, vpn);
    d_clear[key] = 1'b1;
    set_walk_delay(30, 20);
    walks_before = walk_count;
    late_before = late_notices;
    first = walk_log.size();
    late_store(CTX_ADUE, vpn, 15);
    wait_quiet();
    restore_walk_delay();
    $display("adue_late_store: %0d walks, %0d late notices", walk_count - walks_before,
             late_notices - late_before);
    if (walk_count != walks_before + 2) fail("adue_late_store: expected the walk and one resend");
    if (late_notices != late_before + 1) fail("adue_late_store: the store did not merge late");
    if (walk_log.size() >= first + 2) begin
      if (walk_log[first].resent || walk_log[first].access != zt_access_one(ACC_LOAD, PRIV_S, 1'b0))
        fail("adue_late_store: first walk not a plain load walk");
      if (!walk_log[first+1].resent ||
          walk_log[first+1].access != zt_access_one(ACC_STORE, PRIV_S, 1'b1))
        fail("adue_late_store: second walk not resent for the store");
    end
    if (last_rsp[0][0].waiters != 8'b0000_0001) fail("adue_late_store: load not answered alone");
    if (last_rsp[0][1].waiters != 8'b0000_0010) fail("adue_late_store: store not answered alone");
    if (!last_rsp[0][1].entry.leaf.perm_vs.d) fail("adue_late_store: store answer with D clear");
    if (l1_answer(0, 1).fault.exc != EXC_NONE) fail("adue_late_store: store faulted");
    if (d_clear.exists(key)) fail("adue_late_store: D never set");
    expect_hit(CTX_ADUE, vpn, ACC_STORE);
  endtask

  task automatic test_adue_late_off();
    zt_vpn_t vpn;
    int unsigned walks_before;
    int unsigned notices_before;
    zt_mq_answer_t answer;
    $display("adue_late_off: with update off a late store takes the D-clear fault, no resend");
    vpn = vpn_of(61, 800);
    d_clear[page_key(0, vpn)] = 1'b1;
    set_walk_delay(30, 20);
    walks_before = walk_count;
    notices_before = merge_notices;
    late_store(0, vpn, 15);
    wait_quiet();
    restore_walk_delay();
    if (walk_count != walks_before + 1) fail("adue_late_off: the store was walked again");
    if (merge_notices != notices_before) fail("adue_late_off: merge notice with update off");
    if (last_rsp[0][1].waiters != 8'b0000_0011) fail("adue_late_off: not answered together");
    answer = l1_answer(0, 1);
    if (answer.fault.exc != EXC_PAGE || answer.fault.reason != RSN_D_CLEAR)
      fail("adue_late_off: store not answered with the D-clear fault");
    if (l1_answer(0, 0).fault.exc != EXC_NONE) fail("adue_late_off: load faulted");
  endtask

  task automatic test_adue_promote();
    zt_vpn_t vpn;
    longint unsigned key;
    int unsigned walks_before;
    int unsigned promotes_before;
    int unsigned updates_before;
    int unsigned first;
    $display("adue_promote: a promotion before the leaf decode sets A in the same walk");
    vpn = vpn_of(62, 800);
    key = page_key(CTX_ADUE, vpn);
    clear_a(key);
    set_walk_delay(40, 10);
    walks_before = walk_count;
    promotes_before = promotes;
    updates_before = updates;
    first = walk_log.size();
    prefetch(CTX_ADUE, vpn);
    while (walk_log.size() == first) @(posedge clk);
    wait_cycles(5);
    send(0, 2, CTX_ADUE, vpn, ACC_LOAD);
    wait_quiet();
    restore_walk_delay();
    if (walk_count != walks_before + 1) fail("adue_promote: expected one walk");
    if (promotes != promotes_before + 1) fail("adue_promote: no promotion");
    if (!walk_log[first].prefetch || walk_log[first].access != '0)
      fail("adue_promote: walk did not start as a prefetch with no access");
    if (updates != updates_before + 1 || a_clear.exists(key)) fail("adue_promote: A not set");
    if (last_rsp[0][2].fault.exc != EXC_NONE || !last_rsp[0][2].entry.leaf.perm_vs.a)
      fail("adue_promote: load not answered with A set");
    if (l1_answer(0, 2).fault.exc != EXC_NONE) fail("adue_promote: load faulted");
    expect_hit(CTX_ADUE, vpn);
  endtask

  task automatic test_adue_promote_late();
    zt_vpn_t vpn;
    longint unsigned key;
    int unsigned walks_before;
    int unsigned first;
    $display("adue_promote_late: a promotion after the leaf decode is kept and walked again");
    vpn = vpn_of(63, 800);
    key = page_key(CTX_ADUE, vpn);
    clear_a(key);
    set_walk_delay(40, 30);
    walks_before = walk_count;
    first = walk_log.size();
    prefetch(CTX_ADUE, vpn);
    while (walk_log.size() == first) @(posedge clk);
    wait_cycles(15);
    send(0, 2, CTX_ADUE, vpn, ACC_LOAD);
    wait_quiet();
    restore_walk_delay();
    if (walk_count != walks_before + 2) fail("adue_promote_late: expected the walk and one resend");
    if (walk_log.size() >= first + 2) begin
      if (!walk_log[first+1].resent ||
          walk_log[first+1].access != zt_access_one(ACC_LOAD, PRIV_S, 1'b0))
        fail("adue_promote_late: second walk not resent for the load");
    end
    if (a_clear.exists(key)) fail("adue_promote_late: A never set");
    if (l1_answer(0, 2).fault.exc != EXC_NONE) fail("adue_promote_late: load faulted");
    expect_hit(CTX_ADUE, vpn);
  endtask

  task automatic test_adue_hint_late();
    zt_vpn_t vpn;
    longint unsigned key;
    int unsigned walks_before;
    int unsigned first;
    $display("adue_hint_late: a fetch merged late into a hint walk is kept, the hint is not");
    vpn = vpn_of(65, 800);
    key = page_key(CTX_ADUE, vpn);
    clear_a(key);
    set_walk_delay(40, 30);
    walks_before = walk_count;
    first = walk_log.size();
    send(1, 1, CTX_ADUE, vpn, ACC_FETCH, 1'b0, 1'b1);
    while (walk_log.size() == first) @(posedge clk);
    wait_cycles(15);
    send(1, 0, CTX_ADUE, vpn, ACC_FETCH);
    wait_quiet();
    restore_walk_delay();
    if (walk_count != walks_before + 2) fail("adue_hint_late: expected the walk and one resend");
    if (walk_log.size() >= first + 2) begin
      if (walk_log[first].access != '0) fail("adue_hint_late: hint walk with an access");
      if (!walk_log[first+1].resent ||
          walk_log[first+1].access != zt_access_one(ACC_FETCH, PRIV_S, 1'b1))
        fail("adue_hint_late: second walk not resent for the fetch");
    end
    if (last_rsp[1][1].waiters != 8'b0000_0010 || last_rsp[1][1].fault.reason != RSN_A_CLEAR)
      fail("adue_hint_late: hint not answered alone with the A-clear fault");
    if (last_rsp[1][0].waiters != 8'b0000_0001 || l1_answer(1, 0).fault.exc != EXC_NONE)
      fail("adue_hint_late: fetch not answered alone with the page");
    if (a_clear.exists(key)) fail("adue_hint_late: A never set");
  endtask

  // Tell the L2 that a fetch merged into the hint of an ITLB tag
  task automatic merge_hint(input int tag);
    @(negedge clk);
    itlb_l2_merge[tag] = 1'b1;
    outstanding[1][tag].hint = 1'b0;
    @(negedge clk);
    itlb_l2_merge = '0;
  endtask

  // Merge a fetch into a hint of a page with A clear, merge_wait cycles after the hint's walk
  // started, or one cycle after the L2 took the hint for a negative merge_wait
  task automatic hint_merge_at(input int set, input int merge_wait, input bit fence_after);
    zt_vpn_t vpn;
    longint unsigned key;
    int unsigned walks_before;
    int unsigned first;
    string when;
    string fence_text;
    when = (merge_wait < 0) ? "one cycle after the L2 took the hint" :
        $sformatf("%0d cycles after the hint walk started", merge_wait);
    fence_text = fence_after ? ", then a covering fence" : "";
    $display("adue_hint_merge: fetch merged %s%s", when, fence_text);
    vpn = vpn_of(set, 801);
    key = page_key(CTX_ADUE, vpn);
    clear_a(key);
    set_walk_delay(40, 30);
    walks_before = walk_count;
    first = walk_log.size();
    send(1, 1, CTX_ADUE, vpn, ACC_FETCH, 1'b0, 1'b1);
    if (merge_wait < 0) begin
      while (outstanding[1][1].accept == 0) @(posedge clk);
    end else begin
      while (walk_log.size() == first) @(posedge clk);
      wait_cycles(merge_wait);
    end
    merge_hint(1);
    if (fence_after) fence_op(L2F_START, sfence(1'b0, '0, 1'b1, ctx_table[CTX_ADUE].satp.asid));
    wait_quiet();
    restore_walk_delay();
    if (walk_count != walks_before + 2) fail("adue_hint_merge: expected the walk and one resend");
    if (walk_log.size() >= first + 2) begin
      if (walk_log[first].access != '0) fail("adue_hint_merge: hint walk with an access");
      if (!walk_log[first+1].resent ||
          walk_log[first+1].access != zt_access_one(ACC_FETCH, PRIV_S, 1'b1))
        fail("adue_hint_merge: second walk not resent for the fetch");
      if (fence_after && !walk_log[first+1].nofill)
        fail("adue_hint_merge: resend after a covering fence not marked nofill");
    end
    if (last_rsp[1][1].waiters != 8'b0000_0010 || l1_answer(1, 1).fault.exc != EXC_NONE)
      fail("adue_hint_merge: merged fetch not answered with the page");
    if (fence_after && !last_rsp[1][1].nofill) fail("adue_hint_merge: covered answer without nofill");
    if (a_clear.exists(key)) fail("adue_hint_merge: A never set");
  endtask

  task automatic test_adue_hint_merge();
    zt_vpn_t vpn;
    int unsigned walks_before;
    hint_merge_at(72, -1, 1'b0);
    hint_merge_at(73, 5, 1'b0);
    hint_merge_at(74, 25, 1'b0);
    hint_merge_at(75, 25, 1'b1);

    $display("adue_hint_merge: a notice after the answer leaves the next hint of the tag alone");
    vpn = vpn_of(76, 801);
    clear_a(page_key(CTX_ADUE, vpn));
    send(1, 1, CTX_ADUE, vpn, ACC_FETCH, 1'b0, 1'b1);
    while (busy[1][1]) @(posedge clk);
    @(negedge clk);
    itlb_l2_merge[1] = 1'b1;
    @(negedge clk);
    itlb_l2_merge = '0;
    vpn = vpn_of(77, 801);
    clear_a(page_key(CTX_ADUE, vpn));
    walks_before = walk_count;
    send(1, 1, CTX_ADUE, vpn, ACC_FETCH, 1'b0, 1'b1);
    wait_quiet();
    if (walk_count != walks_before + 1) fail("adue_hint_merge: a later hint was walked again");
    if (last_rsp[1][1].fault.reason != RSN_A_CLEAR)
      fail("adue_hint_merge: a later hint not answered with the A-clear fault");
  endtask

  task automatic test_adue_fence_resend();
    zt_vpn_t vpn;
    longint unsigned key;
    int unsigned walks_before;
    int unsigned first;
    $display("adue_fence_resend: a walk sent again after a covering fence fills nothing");
    vpn = vpn_of(64, 800);
    key = page_key(CTX_ADUE, vpn);
    d_clear[key] = 1'b1;
    set_walk_delay(40, 25);
    walks_before = walk_count;
    first = walk_log.size();
    late_store(CTX_ADUE, vpn, 20);
    wait_cycles(8);
    fence_op(L2F_START, sfence(1'b0, '0, 1'b1, ctx_table[CTX_ADUE].satp.asid));
    wait_quiet();
    restore_walk_delay();
    if (walk_count != walks_before + 2) fail("adue_fence_resend: expected the walk and one resend");
    if (walk_log.size() >= first + 2) begin
      if (!walk_log[first+1].resent || !walk_log[first+1].nofill)
        fail("adue_fence_resend: resend not marked resent and nofill");
    end
    if (!last_rsp[0][0].nofill || !last_rsp[0][1].nofill)
      fail("adue_fence_resend: covered answers without nofill");
    if (l1_answer(0, 1).fault.exc != EXC_NONE) fail("adue_fence_resend: store faulted");
    expect_walk(CTX_ADUE, vpn);
  endtask

  task automatic test_adue_sum_merge();
    zt_vpn_t vpn;
    int unsigned walks_before;
    $display("adue_sum_merge: misses differing in SUM merge only with update off");
    set_walk_delay(30, 0);
    vpn = vpn_of(70, 800);
    walks_before = walk_count;
    send(0, 0, 0, vpn);
    send(0, 1, CTX_SUM, vpn);
    wait_quiet();
    if (walk_count != walks_before + 1) fail("adue_sum_merge: update off misses did not merge");
    vpn = vpn_of(71, 800);
    walks_before = walk_count;
    send(0, 2, CTX_ADUE, vpn);
    send(0, 3, CTX_ADUE_SUM, vpn);
    wait_quiet();
    restore_walk_delay();
    if (walk_count != walks_before + 2) fail("adue_sum_merge: update on misses merged");
    if (last_rsp[0][2].waiters != 8'b0000_0100 || last_rsp[0][3].waiters != 8'b0000_1000)
      fail("adue_sum_merge: update on misses answered together");
  endtask

  task automatic test_adue_hit_d_clear();
    zt_vpn_t vpn;
    longint unsigned key;
    zt_mq_answer_t answer;
    $display("adue_hit_d_clear: speculative store hits D clear, non-speculative store walks");
    vpn = vpn_of(66, 800);
    key = page_key(CTX_ADUE, vpn);
    d_clear[key] = 1'b1;
    touch(CTX_ADUE, vpn);
    expect_hit(CTX_ADUE, vpn, ACC_STORE, 1'b0);
    answer = l1_answer(0, 1);
    if (!answer.nonspec || answer.fault.exc != EXC_NONE)
      fail("adue_hit_d_clear: speculative store not asked back non-speculative");
    expect_walk(CTX_ADUE, vpn, ACC_STORE, 1'b1);
    if (walk_log[walk_log.size()-1].access != zt_access_one(ACC_STORE, PRIV_S, 1'b1))
      fail("adue_hit_d_clear: store walk without the store access");
    if (l1_answer(0, 1).fault.exc != EXC_NONE || d_clear.exists(key))
      fail("adue_hit_d_clear: non-speculative store did not set D");
    expect_hit(CTX_ADUE, vpn, ACC_STORE, 1'b1);

    $display("adue_hit_d_clear: with update off a speculative store walks as before");
    vpn = vpn_of(67, 800);
    d_clear[page_key(0, vpn)] = 1'b1;
    touch(0, vpn);
    expect_walk(0, vpn, ACC_STORE, 1'b0);
    answer = l1_answer(0, 1);
    if (answer.nonspec || answer.fault.reason != RSN_D_CLEAR)
      fail("adue_hit_d_clear: update off store not answered with the D-clear fault");
  endtask

  // Send a load and a store to a page, wait, and check that the store was walked again without
  // the walk caches and answered with the page as it is in memory
  task automatic stale_pair(input string label, input int ctx_id, input zt_vpn_t vpn);
    int unsigned walks_before;
    int unsigned first;
    walks_before = walk_count;
    first = walk_log.size();
    send(0, 0, ctx_id, vpn, ACC_LOAD);
    send(0, 1, ctx_id, vpn, ACC_STORE);
    wait_quiet();
    $display("stale_cache: %s made %0d walks", label, walk_count - walks_before);
    if (walk_count != walks_before + 2) fail({"stale_cache: ", label, " not walked twice"});
    if (walk_log.size() >= first + 2) begin
      if (walk_log[first].resent) fail({"stale_cache: ", label, " first walk marked resent"});
      if (!walk_log[first+1].resent ||
          walk_log[first+1].access != zt_access_one(ACC_STORE, PRIV_S, 1'b1))
        fail({"stale_cache: ", label, " second walk not sent again for the store alone"});
    end
    if (last_rsp[0][0].waiters != 8'b0000_0001) fail({"stale_cache: ", label, " load not answered alone"});
    if (last_rsp[0][1].waiters != 8'b0000_0010) fail({"stale_cache: ", label, " store not answered alone"});
    if (l1_answer(0, 0).fault.exc != EXC_NONE) fail({"stale_cache: ", label, " load faulted"});
    if (l1_answer(0, 1).fault.exc != EXC_NONE)
      fail($sformatf("stale_cache: %s store answered with exception %0d reason %0d", label,
                     l1_answer(0, 1).fault.exc, l1_answer(0, 1).fault.reason));
  endtask

  task automatic test_stale_cache();
    zt_vpn_t vpn;
    longint unsigned key;
    int unsigned walks_before;
    int unsigned first;
    $display("stale_cache: a store that fails on a cached leaf without W is walked again");
    set_walk_delay(30, 0);
    vpn = vpn_of(72, 800);
    key = page_key(0, vpn);
    stale_vs[key] = '{d: 1'b0, a: 1'b0, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b1, r: 1'b0};
    stale_pair("VS W clear", 0, vpn);
    expect_hit(0, vpn, ACC_STORE);

    $display("stale_cache: a store that fails on a cached G leaf with D clear is walked again");
    vpn = vpn_of(73, 800);
    key = page_key(2, vpn);
    stale_g[key] = '{d: 1'b1, a: 1'b0, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b0, r: 1'b0};
    stale_pair("G D clear", 2, vpn);

    $display("stale_cache: the same with update on");
    vpn = vpn_of(74, 800);
    key = page_key(CTX_ADUE, vpn);
    stale_vs[key] = '{d: 1'b0, a: 1'b0, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b1, r: 1'b0};
    stale_pair("update on", CTX_ADUE, vpn);

    $display("stale_cache: a fetch on the ITLB port is kept the same way");
    vpn = vpn_of(75, 800);
    key = page_key(0, vpn);
    stale_vs[key] = '{d: 1'b0, a: 1'b0, g: 1'b0, u: 1'b0, x: 1'b1, w: 1'b0, r: 1'b0};
    walks_before = walk_count;
    send(0, 0, 0, vpn, ACC_LOAD);
    send(1, 0, 0, vpn, ACC_FETCH);
    wait_quiet();
    if (walk_count != walks_before + 2) fail("stale_cache: fetch not walked again");
    if (last_rsp[1][0].entry.leaf.perm_vs.x != 1'b1 || last_rsp[1][0].fault.exc != EXC_NONE)
      fail("stale_cache: fetch answered from the cached leaf");

    $display("stale_cache: a result with a cache hit that every waiter passes is not walked again");
    vpn = vpn_of(76, 800);
    key = page_key(0, vpn);
    stale_vs[key] = '{d: 1'b0, a: 1'b0, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b1, r: 1'b0};
    walks_before = walk_count;
    send(0, 0, 0, vpn, ACC_LOAD);
    send(0, 1, CTX_SUM, vpn, ACC_LOAD);
    wait_quiet();
    if (walk_count != walks_before + 1) fail("stale_cache: passing waiters walked again");
    if (last_rsp[0][1].waiters != 8'b0000_0011) fail("stale_cache: loads not answered together");
    restore_walk_delay();

    $display("stale_cache: a store that finds the answered MSHR of a cached walk walks again");
    first = 0;
    for (int unsigned offset = 0; offset < 12; offset++) begin
      int unsigned answer_cycle;
      vpn = vpn_of(80 + offset, 800);
      key = page_key(0, vpn);
      stale_vs[key] = '{d: 1'b0, a: 1'b0, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b1, r: 1'b0};
      set_walk_delay(20, 0);
      walks_before = walk_count;
      send(0, 0, 0, vpn, ACC_LOAD);
      do @(posedge clk); while (!(ptw_l2_rsp.valid && walk_log[walk_log.size()-1].vpn == vpn));
      answer_cycle = cycle;
      wait_cycles(offset);
      send(0, 1, 0, vpn, ACC_STORE);
      wait_quiet();
      restore_walk_delay();
      $display("stale_cache: store %0d cycles after the walk result: %0d walks, latency %0d",
               offset, walk_count - walks_before, last_latency[0][1]);
      if (walk_count == walks_before + 3) first++;
      if (last_latency[0][1] != 4 && l1_answer(0, 1).fault.exc != EXC_NONE)
        fail($sformatf("stale_cache: store %0d cycles after the result answered with a fault",
                       offset));
    end
    if (first == 0) fail("stale_cache: no store found the answered MSHR");
  endtask

  task automatic test_adue_update_failed();
    zt_vpn_t vpn;
    longint unsigned key;
    int unsigned walks_before;
    zt_access_set_t failed;
    $display("adue_update_failed: a denied D update faults only the store");
    vpn = vpn_of(68, 800);
    key = page_key(CTX_ADUE, vpn);
    d_clear[key] = 1'b1;
    update_deny[key] = 1'b1;
    deny_seen[key] = 1'b1;
    set_walk_delay(30, 0);
    walks_before = walk_count;
    send(0, 0, CTX_ADUE, vpn, ACC_LOAD);
    send(0, 1, CTX_ADUE, vpn, ACC_STORE);
    wait_quiet();
    if (walk_count != walks_before + 1) fail("adue_update_failed: failed update walked again");
    if (last_rsp[0][0].waiters != 8'b0000_0011) fail("adue_update_failed: not answered together");
    if (last_rsp[0][0].update_failures[0].access != zt_access_one(ACC_STORE, PRIV_S, 1'b1))
      fail("adue_update_failed: update failure not passed on");
    if (l1_answer(0, 0).fault.exc != EXC_NONE) fail("adue_update_failed: load faulted");
    if (l1_answer(0, 1).fault.exc != EXC_ACCESS) fail("adue_update_failed: store not faulted");
    if (!d_clear.exists(key)) fail("adue_update_failed: D set by a denied update");

    $display("adue_update_failed: a denied A update faults the load and the speculative store");
    vpn = vpn_of(69, 800);
    key = page_key(CTX_ADUE, vpn);
    clear_a(key);
    update_deny[key] = 1'b1;
    deny_seen[key] = 1'b1;
    walks_before = walk_count;
    send(0, 2, CTX_ADUE, vpn, ACC_LOAD);
    send(0, 3, CTX_ADUE, vpn, ACC_STORE, 1'b0, 1'b0, 1'b0);
    wait_quiet();
    restore_walk_delay();
    failed = zt_access_one(ACC_LOAD, PRIV_S, 1'b0) | zt_access_one(ACC_STORE, PRIV_S, 1'b0);
    if (walk_count != walks_before + 1) fail("adue_update_failed: failed A update walked again");
    if (last_rsp[0][2].update_failures[0].access != failed)
      fail("adue_update_failed: A update set wrong");
    if (l1_answer(0, 2).fault.exc != EXC_ACCESS || l1_answer(0, 3).fault.exc != EXC_ACCESS)
      fail("adue_update_failed: A update failure not faulted");
    expect_walk(CTX_ADUE, vpn);
  endtask

  // A store to a page whose VS leaf has D clear and whose final GPA the G stage does not map,
  // at each delay from a load's walk. A store that misses the VS leaf's update is kept, or
  // walks on its own, so that D is set before it takes the guest-page fault of the final GPA.
  task automatic test_adue_final_fault();
    int unsigned delays[10] = '{0, 5, 15, 22, 28, 30, 32, 34, 38, 50};
    int unsigned resent;
    resent = 0;
    set_walk_delay(30, 20);
    foreach (delays[i]) begin
      zt_vpn_t vpn;
      longint unsigned key;
      int unsigned first;
      zt_mq_answer_t answer;
      vpn = vpn_of(80 + i, 800);
      key = page_key(CTX_ADUE_VIRT, vpn);
      d_clear[key] = 1'b1;
      final_fault[key] = 1'b1;
      first = walk_log.size();
      late_store(CTX_ADUE_VIRT, vpn, delays[i]);
      wait_quiet();
      for (int k = first; k < walk_log.size(); k++) if (walk_log[k].resent) resent++;
      $display("adue_final_fault: store %0d cycles after the walk, %0d walks", delays[i],
               walk_log.size() - first);
      for (int tag = 0; tag < 2; tag++) begin
        answer = l1_answer(0, tag);
        if (answer.fault.exc != EXC_GUEST_PAGE || answer.fault.reason != RSN_INVALID) begin
          fail($sformatf("adue_final_fault: delay %0d, %s answered %s/%s", delays[i],
                         (tag == 0) ? "load" : "store", answer.fault.exc.name(),
                         answer.fault.reason.name()));
        end
      end
      if (zt_cause(l1_answer(0, 1).fault.exc, ACC_STORE) != 5'd23)
        fail($sformatf("adue_final_fault: delay %0d, store cause not 23", delays[i]));
      if (d_clear.exists(key)) fail($sformatf("adue_final_fault: delay %0d, D never set", delays[i]));
    end
    restore_walk_delay();
    $display("adue_final_fault: %0d walks sent again", resent);
    if (resent == 0) fail("adue_final_fault: no store was kept and walked again");
  endtask

  // Cycle at which a fill of one MSHR and a late lookup of one tag first reach L3
  int watch_mshr = -1;
  int watch_port;
  int watch_tag;
  int unsigned watch_fill_cycle;
  int unsigned watch_lookup_cycle;

  always @(posedge clk) begin
    if (rst_n && dut.op_l3.valid) begin
      if (dut.op_l3.kind == L2OP_FILL && int'(dut.op_l3.mshr) == watch_mshr &&
          watch_fill_cycle == 0) begin
        watch_fill_cycle = cycle;
      end
      if (dut.op_l3.kind == L2OP_LOOKUP && int'(dut.op_l3.itlb) == watch_port &&
          int'(dut.op_l3.tag) == watch_tag && watch_lookup_cycle == 0) begin
        watch_lookup_cycle = cycle;
      end
    end
  end

  // Send a late lookup at every cycle offset around the first answer of an MSHR whose result
  // the late access fails on: a store after a cached load walk without W (stale), a fetch after
  // a hint walk that left A clear (late A) and a non-speculative store after a load walk that
  // left D clear (late D). Every answer is checked, and every offset of the lookup's L3 cycle
  // from the fill's in the range below must be seen.
  task automatic test_late_answer();
    string kinds[3] = '{"stale", "late A", "late D"};
    int unsigned delay;
    int unsigned sent_again;
    int unsigned own_walk;
    int unsigned array_hits;
    delay = 20;
    array_hits = 0;
    sent_again = 0;
    own_walk = 0;
    foreach (kinds[kind]) begin
      bit seen[int];
      int ctx_id;
      int port;
      zt_access_e first_access;
      zt_access_e late_access;
      bit first_hint;
      ctx_id = (kind == 0) ? 0 : CTX_ADUE;
      port = (kind == 1) ? 1 : 0;
      first_access = (kind == 1) ? ACC_FETCH : ACC_LOAD;
      late_access = (kind == 1) ? ACC_FETCH : ACC_STORE;
      first_hint = (kind == 1);
      for (int unsigned wait_after = delay - 6; wait_after <= delay + 16; wait_after++) begin
        zt_vpn_t vpn;
        longint unsigned key;
        int unsigned walks_before;
        int unsigned first;
        int offset;
        zt_mq_answer_t answer;
        zt_perm_t perm;
        vpn = vpn_of(100 + kind * 32 + int'(wait_after), 802);
        key = page_key(ctx_id, vpn);
        if (kind == 0) stale_vs[key] = '{d: 1'b0, a: 1'b0, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b1,
                                         r: 1'b0};
        if (kind == 1) clear_a(key);
        if (kind == 2) d_clear[key] = 1'b1;
        set_walk_delay(delay, 0);
        walks_before = walk_count;
        first = walk_log.size();
        watch_mshr = -1;
        watch_port = port;
        watch_tag = 0;
        watch_fill_cycle = 0;
        watch_lookup_cycle = 0;

        // first lookup and its walk
        send(port, 1, ctx_id, vpn, first_access, 1'b0, first_hint);
        while (walk_log.size() == first) @(posedge clk);
        watch_mshr = int'(walk_log[first].mshr);

        // late lookup
        wait_cycles(wait_after);
        send(port, 0, ctx_id, vpn, late_access);
        wait_quiet();
        restore_walk_delay();
        offset = int'(watch_lookup_cycle) - int'(watch_fill_cycle);
        seen[offset] = 1'b1;
        if (walk_count == walks_before + 2) begin
          if (walk_log[first+1].resent) sent_again++;
          else own_walk++;
        end
        $display("late_answer: %s, lookup at L3 %0d cycles after the fill, %0d walks, latency %0d",
                 kinds[kind], offset, walk_count - walks_before, last_latency[port][0]);

        // check both answers
        answer = l1_answer(port, 1);
        if (kind == 1) begin
          // a fetch merged ahead of the leaf decode sets A in the hint's walk
          if (last_rsp[port][1].fault.exc != EXC_NONE &&
              last_rsp[port][1].fault.reason != RSN_A_CLEAR)
            fail($sformatf("late_answer: %s, offset %0d, hint answered with reason %0d",
                           kinds[kind], offset, last_rsp[port][1].fault.reason));
        end else if (answer.fault.exc != EXC_NONE) begin
          fail($sformatf("late_answer: %s, offset %0d, first lookup answered with exception %0d",
                         kinds[kind], offset, answer.fault.exc));
        end
        answer = l1_answer(port, 0);
        perm = last_rsp[port][0].entry.leaf.perm_vs;
        if (kind == 0 && last_latency[port][0] == 4) begin
          // a hit on the filled entry answers from the array, as any later lookup would
          array_hits++;
        end else if (answer.fault.exc != EXC_NONE) begin
          fail($sformatf("late_answer: %s, offset %0d, late lookup answered with exception %0d reason %0d",
                         kinds[kind], offset, answer.fault.exc, answer.fault.reason));
        end
        if ((kind == 0 && !perm.w && last_latency[port][0] != 4) || (kind == 1 && !perm.a) || (kind == 2 && !perm.d)) begin
          fail($sformatf("late_answer: %s, offset %0d, late lookup answered without the bit it needs",
                         kinds[kind], offset));
        end
        if (kind == 1 && a_clear.exists(key)) fail("late_answer: late A, A never set");
        if (kind == 2 && d_clear.exists(key)) fail("late_answer: late D, D never set");
      end

      // Require every offset from 3 cycles ahead of the fill to 6 after it. Offset 4 cannot
      // occur after a fill that writes the array, because the write takes the next L0 slot.
      for (int offset = -3; offset <= 6; offset++) begin
        if (offset != 0 && !(offset == 4 && kind != 1) && !seen.exists(offset))
          fail($sformatf("late_answer: %s, no lookup reached L3 %0d cycles after the fill",
                         kinds[kind], offset));
      end
    end
    watch_mshr = -1;
    $display("late_answer: %0d late lookups kept and walked again, %0d walked in an MSHR of their own, %0d stale array hits",
             sent_again, own_walk, array_hits);
    if (sent_again == 0 || own_walk == 0) fail("late_answer: a way of walking again was never taken");
  endtask

  // Random lookups on contexts with update on, with A and D cleared, updates denied and
  // late merges, checking every answer against the page table model
  task automatic test_random_adue();
    int unsigned target;
    int unsigned sent;
    int unsigned resends;
    target = 3000;
    sent = 0;
    walk_throttle = 1'b1;
    walk_min_delay = 10;
    $display("random_adue: %0d lookups with update on", target);
    while (sent < target) begin
      int port;
      int tag;
      int ctx_id;
      zt_vpn_t vpn;
      longint unsigned key;
      zt_access_e access;
      int pick;
      port = ($urandom % 5 == 0) ? 1 : 0;
      tag = $urandom % ((port != 0) ? ITLB_MQ_DEPTH : DTLB_MQ_DEPTH);
      pick = $urandom % 4;
      ctx_id = (pick == 0) ? 0 : (pick == 1) ? CTX_ADUE_VIRT : CTX_ADUE;
      vpn = vpn_of($urandom % 8, 900 + $urandom % 6);
      key = page_key(ctx_id, vpn);
      if ($urandom % 20 == 0) clear_a(key);
      if ($urandom % 10 == 0) d_clear[key] = 1'b1;
      if ($urandom % 60 == 0) begin
        deny_seen[key] = 1'b1;
        if (update_deny.exists(key)) update_deny.delete(key);
        else update_deny[key] = 1'b1;
      end
      if ($urandom % 100 == 0) walk_leaf_lag = $urandom % 30;
      if ($urandom % 300 == 0) walk_hold = !walk_hold;
      access = (port != 0) ? ACC_FETCH : (($urandom % 2 == 0) ? ACC_STORE : ACC_LOAD);
      if (!busy[port][tag]) begin
        send(port, tag, ctx_id, vpn, access, 1'($urandom % 30 == 0), 1'b0, 1'($urandom % 3 != 0));
        sent++;
        if (sent % 1000 == 0)
          $display("random_adue: %0d sent, %0d answers, %0d walks", sent, answers, walk_count);
      end else begin
        @(posedge clk);
      end
      if ($urandom % 15 == 0 && pref_queue.size() < 4) begin
        prefetch(($urandom % 2 == 0) ? CTX_ADUE : 0, vpn_of($urandom % 8, 900 + $urandom % 6));
      end
      if ($urandom % 300 == 0) begin
        zt_fence_t fence;
        fence = sfence(1'b0, '0, 1'b1, ctx_table[CTX_ADUE].satp.asid);
        fence_op(L2F_START, fence);
        fence_op(L2F_FLASH_ALL, fence);
        fence_op(L2F_DRAIN, fence);
      end
    end
    walk_hold = 1'b0;
    wait_quiet();
    resends = 0;
    foreach (walk_log[i]) if (walk_log[i].resent) resends++;
    $display("random_adue: %0d answers, %0d walks, %0d resent, %0d updates, %0d late notices",
             answers, walk_count, resends, updates, late_notices);
    if (resends == 0) fail("random_adue: no walk was sent again");
  endtask

  // Run the test named by +test=
  initial begin
    errors = 0;
    cycle = 0;
    fence_l2_req = '0;
    build_contexts();
    if (!$value$plusargs("test=%s", test_name)) test_name = "hit_latency";
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    $display("%s: start", test_name);
    case (test_name)
      "hit_latency": test_hit_latency();
      "hit_under_miss": test_hit_under_miss();
      "merge": test_merge();
      "merge_after_alloc": test_merge_after_alloc();
      "out_of_order": test_out_of_order();
      "superpage": test_superpage();
      "overwrite": test_overwrite();
      "gfail": test_gfail();
      "prefetch": test_prefetch();
      "fence_probe": test_fence_probe();
      "fence_sweep": test_fence_sweep();
      "fence_flash": test_fence_flash();
      "drain": test_drain();
      "drain_prompt": test_drain_prompt();
      "walk_order": test_walk_order();
      "walk_rr_mshr0": test_walk_rr_mshr0();
      "start_nofill": test_start_nofill();
      "start_walk_load": test_start_walk_load();
      "random": test_random();
      "reset": test_reset();
      "l2_hot_entry": test_hot_entry();
      "fill_rate": test_fill_rate();
      "pref_fill": test_pref_fill();
      "pref_cap": test_pref_cap();
      "pref_promote": test_pref_promote();
      "pref_train": test_pref_train();
      "pref_fence_cancel": test_pref_fence_cancel();
      "pref_hint": test_pref_hint();
      "drain_merge": test_drain_merge();
      "napot_hit": test_napot_hit();
      "victim_2m": test_victim_2m();
      "hit_priority": test_hit_priority();
      "napot_fence_probe": test_napot_fence_probe();
      "napot_sweep_flash": test_napot_sweep_flash();
      "napot_two_misses": test_napot_two_misses();
      "mshr_cover": test_mshr_cover();
      "napot_prefetch": test_napot_prefetch();
      "adue_late_store": test_adue_late_store();
      "adue_late_off": test_adue_late_off();
      "adue_promote": test_adue_promote();
      "adue_promote_late": test_adue_promote_late();
      "adue_hint_late": test_adue_hint_late();
      "adue_hint_merge": test_adue_hint_merge();
      "adue_fence_resend": test_adue_fence_resend();
      "adue_hit_d_clear": test_adue_hit_d_clear();
      "adue_sum_merge": test_adue_sum_merge();
      "adue_update_failed": test_adue_update_failed();
      "adue_final_fault": test_adue_final_fault();
      "random_adue": test_random_adue();
      "stale_cache": test_stale_cache();
      "late_answer": test_late_answer();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_quiet();
    if (busy_any()) fail("requests left unanswered");
    if (errors == 0) $display("PASS %s: %0d answers, %0d walks", test_name, answers, walk_count);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
