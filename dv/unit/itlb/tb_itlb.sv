// ITLB unit testbench

module tb_itlb
  import zt_pkg::*;
();

  localparam int unsigned ENTRIES = ITLB_ENTRIES;
  localparam int unsigned PORTS = 1;
  localparam int unsigned DEPTH = ITLB_MQ_DEPTH;
  localparam int unsigned WATCHDOG = 200000;

  `include "../dtlb/tb_world.svh"

  logic clk = 1'b0;
  logic rst_n;
  logic ret_rst_n;
  logic ret_hold;
  logic ports_open;
  zt_ctx_t ctx;
  zt_lookup_req_t [PORTS-1:0] req;
  logic ready;
  zt_lookup_rsp_t [PORTS-1:0] rsp;
  zt_miss_rsp_t miss_rsp;
  zt_l2_req_t l2_req;
  logic l2_ready;
  zt_l2_rsp_t l2_rsp;
  logic [DEPTH-1:0] l2_merge;
  zt_l1_fence_t fence;
  logic idle;
  logic event_miss;

  always #5 clk = ~clk;

  zt_itlb u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ret_rst_n        (ret_rst_n),
      .ret_hold         (ret_hold),
      .ports_open       (ports_open),
      .core_itlb_ctx    (ctx),
      .ifu_itlb_req     (req[0]),
      .itlb_ifu_ready   (ready),
      .itlb_ifu_rsp     (rsp[0]),
      .itlb_ifu_miss_rsp(miss_rsp),
      .itlb_l2_req      (l2_req),
      .l2_itlb_ready    (l2_ready),
      .l2_itlb_rsp      (l2_rsp),
      .itlb_l2_merge    (l2_merge),
      .fence_itlb_req   (fence),
      .itlb_idle        (idle),
      .itlb_event_miss  (event_miss)
  );

  // Scoreboard state
  typedef struct {
    zt_l2_req_t req;
    int unsigned due;
    int unsigned fence_epoch;
    int unsigned ctx_epoch;
    bit covered;
  } l2_pending_t;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned fence_epoch = 0;
  int unsigned ctx_epoch = 0;
  world_expect_t expect_now[PORTS];
  zt_lookup_req_t req_now[PORTS];
  zt_miss_rsp_t waiters[DEPTH][$];
  int unsigned named_at[DEPTH];
  int signed freed_at[DEPTH];
  l2_pending_t l2_queue[$];
  bit l2_auto = 1'b1;
  int unsigned l2_latency_max = 12;
  int unsigned search_limit = 20000;
  int unsigned l2_ready_pct = 80;
  int unsigned l2_merge_pct = 50;
  int unsigned l2_requests = 0;
  int unsigned l2_responses = 0;
  int unsigned miss_responses = 0;
  int unsigned events = 0;
  int unsigned hint_requests = 0;
  int unsigned merge_notices = 0;
  bit random_adue = 1'b0;
  zt_vpn_t hint_vpn;
  int unsigned kinds[4];
  zt_lookup_rsp_t last_rsp[PORTS];
  zt_miss_rsp_t last_miss_rsp;
  zt_l2_req_t last_l2_req;
  bit last_l2_req_taken;
  zt_ctx_t ctx_prev;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Context presets
  function automatic zt_ctx_t make_ctx(input int unsigned id);
    zt_ctx_t c;
    c = '0;
    c.satp = '{mode: MODE_SV39, asid: 16'd1, ppn: 44'h100};
    c.vsatp = '{mode: MODE_SV39, asid: 16'd5, ppn: 44'h200};
    c.hgatp = '{mode: MODE_SV39, zero: 2'd0, vmid: 14'd3, ppn: 44'h300};
    c.menv_pbmte = 1'b1;
    c.henv_pbmte = 1'b1;
    case (id % 8)
      1: c.satp.asid = 16'd2;
      2: c.satp.mode = MODE_SV48;
      3: c.hgatp.vmid = 14'd4;
      4: c.vsatp.mode = MODE_BARE;
      5: c.hgatp.mode = MODE_BARE;
      6: c.satp.mode = MODE_BARE;
      7: begin
        c.hgatp.mode = MODE_SV48;
        c.vsatp.mode = MODE_SV48;
        c.vsatp.asid = 16'd6;
      end
      default: ;
    endcase
    c.sum  = id[3];
    c.mxr  = id[4];
    c.vsum = id[5];
    c.vmxr = id[6];
    return c;
  endfunction

  // L2 responder
  function automatic bit same_walk(input zt_l2_req_t a, input zt_l2_req_t b);
    return a.vpn == b.vpn && a.virt == b.virt && a.ctx == b.ctx && a.priv == b.priv;
  endfunction

  // An address fence of SFENCE.VMA or HFENCE.VVMA covers a miss when the fenced page and the
  // miss share the root page of the miss's mode (1 GiB for Sv39, 512 GiB for Sv48)
  function automatic bit covers(input zt_fence_t f, input zt_l2_req_t r);
    zt_asid_t asid;
    bit addr_ok;
    zt_vpn_t mask;
    asid = r.virt ? r.ctx.vsatp.asid : r.ctx.satp.asid;
    mask = zt_size_mask(zt_ctx_root_size(r.ctx, r.virt));
    addr_ok = !f.has_addr || ((r.vpn & mask) == (f.addr[49:12] & mask));
    case (f.kind)
      FENCE_SFENCE_VMA: return !r.virt && (!f.has_asid || asid == f.asid) && addr_ok;
      FENCE_HFENCE_VVMA:
      return r.virt && r.ctx.hgatp.vmid == f.vmid && (!f.has_asid || asid == f.asid) && addr_ok;
      FENCE_HFENCE_GVMA: return r.virt && (!f.has_vmid || r.ctx.hgatp.vmid == f.vmid);
      default: return 1'b1;
    endcase
  endfunction

  function automatic zt_l2_rsp_t build_rsp(input int unsigned index, input bit merge);
    zt_l2_rsp_t r;
    world_walk_t w;
    zt_l2_req_t q;
    bit s1_bare;
    bit g_bare;
    q = l2_queue[index].req;
    s1_bare = (q.virt ? q.ctx.vsatp.mode : q.ctx.satp.mode) == MODE_BARE || q.priv == PRIV_M;
    g_bare = !q.virt || q.ctx.hgatp.mode == MODE_BARE || q.priv == PRIV_M;
    w = tb_world::world_walk(
        q.virt,
        q.virt ? q.ctx.hgatp.vmid : '0,
        q.virt ? q.ctx.vsatp.asid : q.ctx.satp.asid,
        s1_bare,
        g_bare,
        q.vpn
    );
    r = '0;
    r.valid = 1'b1;
    r.waiters[q.tag] = 1'b1;
    r.nofill = q.nofill || l2_queue[index].covered;
    if (w.fault) begin
      r.fault = w.fault_info;
      r.final_gpa_fault = w.final_gpa;
      r.entry = w.entry;
    end else begin
      r.entry = w.entry;
      r.gpa   = w.gpa;
    end
    if (merge) begin
      foreach (l2_queue[i]) begin
        if (i != index && same_walk(l2_queue[i].req, q)) begin
          r.waiters[l2_queue[i].req.tag] = 1'b1;
          r.nofill |= l2_queue[i].req.nofill || l2_queue[i].covered;
        end
      end
    end
    return r;
  endfunction

  // Drive the response for one queued request, and any merged with it
  task automatic l2_send(input int unsigned index, input bit merge);
    zt_l2_rsp_t r;
    r = build_rsp(index, merge);
    l2_rsp = r;
    for (int i = l2_queue.size() - 1; i >= 0; i--) begin
      if (r.waiters[l2_queue[i].req.tag]) l2_queue.delete(i);
    end
    l2_responses++;
  endtask

  function automatic int find_l2(input zt_mq_tag_t tag);
    foreach (l2_queue[i]) if (l2_queue[i].req.tag == tag) return i;
    return -1;
  endfunction

  // Record what is presented before the clock edge
  task automatic commit();
    for (int unsigned p = 0; p < PORTS; p++) begin
      req_now[p] = req[p];
      expect_now[p] = '{default: '0};
      if (req[p].valid && ports_open) begin
        expect_now[p] =
            tb_world::world_expect(req[p].va, req[p].virt, req[p].access, req[p].priv, ctx);
      end
    end
    if (ctx != ctx_prev) ctx_epoch++;
    ctx_prev = ctx;
    last_l2_req_taken = l2_req.valid && l2_ready;
    if (last_l2_req_taken) begin
      l2_pending_t entry;
      foreach (l2_queue[i]) begin
        zt_l2_req_t q;
        q = l2_queue[i].req;
        if (q.vpn == l2_req.vpn && q.virt == l2_req.virt && q.access == l2_req.access &&
            q.priv == l2_req.priv && q.ctx == l2_req.ctx && !q.nofill && !l2_req.nofill && !l2_queue[i].covered &&
            l2_queue[i].fence_epoch == fence_epoch && l2_queue[i].ctx_epoch == ctx_epoch) begin
          fail($sformatf(
               "second L2 request for one key, vpn %h tags %0d and %0d", q.vpn, q.tag, l2_req.tag));
        end
        if (q.tag == l2_req.tag) fail($sformatf("L2 request reuses open tag %0d", q.tag));
      end
      entry.req = l2_req;
      entry.due = cycle + 1 + $urandom_range(0, l2_latency_max);
      entry.fence_epoch = fence_epoch;
      entry.ctx_epoch = ctx_epoch;
      entry.covered = 1'b0;
      l2_queue.push_back(entry);
      l2_requests++;
      if (!l2_req.nonspec) fail($sformatf("L2 request of tag %0d sent as speculative", l2_req.tag));
      if (l2_req.hint) begin
        hint_requests++;
        hint_vpn = l2_req.vpn;
      end
    end
    if (l2_merge != '0) begin
      merge_notices++;
      if (l2_merge != DEPTH'(2)) fail($sformatf("merge notice for tags %b", l2_merge));
    end
    if (fence.start) begin
      fence_epoch++;
      foreach (l2_queue[i]) if (covers(fence.fence, l2_queue[i].req)) l2_queue[i].covered = 1'b1;
    end
  endtask

  // Check what came out after the clock edge
  task automatic check();
    bit [DEPTH-1:0] named_now;
    bit [DEPTH-1:0] busy;
    named_now = '0;
    for (int unsigned t = 0; t < DEPTH; t++) begin
      busy[t] = (waiters[t].size() != 0) || (freed_at[t] >= int'(cycle) - 1);
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (rsp[p].kind == RSP_MISS && rsp[p].valid) busy[rsp[p].tag] = 1'b1;
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      world_expect_t x;
      x = expect_now[p];
      last_rsp[p] = rsp[p];
      if (rsp[p].valid != x.valid) begin
        fail($sformatf("port %0d answer valid %0b, expected %0b", p, rsp[p].valid, x.valid));
        continue;
      end
      if (!x.valid) continue;
      kinds[rsp[p].kind]++;
      case (rsp[p].kind)
        RSP_HIT: begin
          if (!x.may_hit) fail($sformatf("port %0d va %h hit, not allowed", p, req_now[p].va));
          else if (rsp[p].pa != x.pa || rsp[p].pbmt != x.pbmt) begin
            fail($sformatf(
                 "port %0d va %h pa %h pbmt %0d, expected %h %0d",
                 p,
                 req_now[p].va,
                 rsp[p].pa,
                 rsp[p].pbmt,
                 x.pa,
                 x.pbmt
                 ));
          end
        end
        RSP_FAULT: begin
          if (!x.may_fault && !x.must_fault) begin
            fail($sformatf("port %0d va %h faulted %p, not allowed", p, req_now[p].va, rsp[p].fault
                 ));
          end else if (rsp[p].fault != x.fault) begin
            fail($sformatf(
                 "port %0d va %h fault %p, expected %p", p, req_now[p].va, rsp[p].fault, x.fault));
          end
        end
        RSP_MISS: begin
          if (x.bare_like)
            fail($sformatf("port %0d va %h missed, expected an answer", p, req_now[p].va));
          else begin
            zt_miss_rsp_t m;
            m = x.miss;
            m.tag = rsp[p].tag;
            waiters[rsp[p].tag].push_back(m);
            named_now[rsp[p].tag] = 1'b1;
            named_at[rsp[p].tag]  = cycle;
          end
        end
        default: begin
          if (x.bare_like)
            fail($sformatf("port %0d va %h retried, expected an answer", p, req_now[p].va));
          else if (!busy[0]) fail($sformatf("port %0d retried with tags %b busy", p, busy));
        end
      endcase
      if (x.must_fault && rsp[p].kind != RSP_FAULT) begin
        fail($sformatf("port %0d va %h expected a fault", p, req_now[p].va));
      end
      if (x.bare_like && x.may_hit && rsp[p].kind != RSP_HIT) begin
        fail($sformatf("port %0d va %h expected a bare hit", p, req_now[p].va));
      end
    end

    // Miss responses
    last_miss_rsp = miss_rsp;
    if (miss_rsp.valid) begin
      zt_mq_tag_t t;
      t = miss_rsp.tag;
      miss_responses++;
      if (miss_rsp.nonspec) fail($sformatf("miss response of tag %0d asks for a retry", t));
      if (waiters[t].size() == 0) fail($sformatf("miss response for idle tag %0d", t));
      if (named_now[t]) fail($sformatf("miss response for tag %0d with its lookup answer", t));
      foreach (waiters[t][i]) begin
        zt_miss_rsp_t m;
        m = waiters[t][i];
        if (m.fault != miss_rsp.fault ||
            (m.fault.exc == EXC_NONE && (m.ppn != miss_rsp.ppn || m.pbmt != miss_rsp.pbmt))) begin
          fail($sformatf(
               "tag %0d miss response ppn %h pbmt %0d fault %p, expected %h %0d %p",
               t,
               miss_rsp.ppn,
               miss_rsp.pbmt,
               miss_rsp.fault,
               m.ppn,
               m.pbmt,
               m.fault
               ));
          break;
        end
      end
      waiters[t].delete();
      freed_at[t] = int'(cycle);
    end
    if (event_miss) events++;
  endtask

  // One clock cycle, run by one process so that the scoreboard code exists once
  bit tick_request = 1'b0;

  task automatic tick();
    tick_request = 1'b1;
    wait (!tick_request);
  endtask

  always begin
    wait (tick_request);
    commit();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: cycle limit reached");
    check();
    req = '0;
    fence = '0;
    l2_rsp = '0;
    if (l2_auto) begin
      for (int unsigned i = 0; i < l2_queue.size(); i++) begin
        if (l2_queue[i].due <= cycle) begin
          l2_send(i, $urandom_range(0, 99) < l2_merge_pct);
          break;
        end
      end
    end
    l2_ready = $urandom_range(0, 99) < l2_ready_pct;
    tick_request = 1'b0;
  end

  task automatic ticks(input int unsigned n);
    repeat (n) tick();
  endtask

  task automatic set_req(input int unsigned port, input logic [VA_W-1:0] va,
                         input zt_access_e access, input bit virt, input zt_priv_e priv,
                         input bit nonspec = 1'b0);
    req[port] = '{valid: 1'b1, va: va, access : access, virt: virt, priv: priv, nonspec: nonspec};
  endtask

  task automatic expect_kind(input int unsigned port, input zt_rsp_kind_e kind, input string what);
    if (!last_rsp[port].valid || last_rsp[port].kind != kind) begin
      fail($sformatf(
           "%s: port %0d answered %s, expected %s",
           what,
           port,
           last_rsp[port].kind.name(),
           kind.name()
           ));
    end
  endtask

  // Wait for every miss to be answered
  task automatic drain(input int unsigned limit);
    int unsigned n;
    bit busy;
    n = 0;
    do begin
      tick();
      n++;
      busy = l2_queue.size() != 0 || !idle;
      for (int unsigned t = 0; t < DEPTH; t++) if (waiters[t].size() != 0) busy = 1'b1;
    end while (busy && n < limit);
    if (busy) fail("misses not answered at the end");
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    ret_rst_n = 1'b0;
    ret_hold = 1'b0;
    ports_open = 1'b0;
    req = '0;
    fence = '0;
    l2_rsp = '0;
    l2_ready = 1'b0;
    ctx = make_ctx(0);
    ctx_prev = ctx;
    for (int unsigned t = 0; t < DEPTH; t++) freed_at[t] = -10;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ret_rst_n = 1'b1;
    @(negedge clk);
    ports_open = 1'b1;
  endtask

  // VA of a 4 KiB page in the lower half, or sign-extended
  function automatic logic [VA_W-1:0] page_va(input zt_vpn_t vpn, input logic [11:0] offset);
    return {{(VA_W - 50) {vpn[37]}}, vpn, offset};
  endfunction

  `include "tb_itlb_tests.svh"

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    $display("tb_itlb: test %s, %0d entries", test, ENTRIES);
    tb_world::world_g_errors = $test$plusargs("g_errors");
    reset_all();
    run_test(test);
    if (tb_world::world_g_errors) begin
      $display("tb_itlb: %0d lookups of accesses that the VS leaf denies over a failed final GPA",
               tb_world::world_g_error_denied);
      if (tb_world::world_g_error_denied == 0) fail("no failed final GPA met a denied access");
    end
    if (errors == 0) begin
      $display("PASS tb_itlb %s entries %0d: %0d cycles, %0d L2 requests, %0d miss responses",
               test, ENTRIES, cycle, l2_requests, miss_responses);
    end else begin
      $display("FAIL tb_itlb %s: %0d errors", test, errors);
    end
    $finish;
  end

endmodule
