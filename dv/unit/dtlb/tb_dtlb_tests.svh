// DTLB unit tests

  // Pages that the random test draws from, across sizes and both halves
  function automatic zt_vpn_t pool_vpn(input int unsigned n);
    zt_vpn_t v;
    v = zt_vpn_t'(((n % 6) << 18) | (((n / 6) % 4) << 9) | ((n / 24) % 4));
    if (n % 11 == 5) v = ~v;
    if (n % 13 == 7) v = zt_vpn_t'(38'd7 << 27) | zt_vpn_t'(n);
    return v;
  endfunction

  // Host page of ASID 1 that loads without a fault, and stores too when asked
  function automatic logic [VA_W-1:0] find_page(input zt_vpn_t start, input bit dirty);
    for (int unsigned n = 0; n < search_limit; n++) begin
      world_walk_t w;
      zt_vpn_t v;
      v = start + zt_vpn_t'(n * 38'h1003);
      w = tb_world::world_walk(1'b0, '0, 16'd1, 1'b0, 1'b1, v);
      if (!w.fault && w.entry.leaf.perm_vs.r && !w.entry.leaf.perm_vs.u &&
          (!dirty || (w.entry.leaf.perm_vs.w && w.entry.leaf.perm_vs.d))) begin
        return page_va(v, 12'h0);
      end
    end
    $fatal(1, "no usable page found in the world");
    return '0;
  endfunction

  // Wait for the L2 request of a tag, with a bound
  task automatic wait_l2(input zt_mq_tag_t tag);
    int unsigned n;
    n = 0;
    while (find_l2(tag) < 0 && n < 100) begin
      tick();
      n++;
    end
    if (find_l2(tag) < 0) $fatal(1, "no L2 request for tag %0d", tag);
  endtask

  // Empty the DTLB between directed tests
  task automatic flush();
    l2_auto = 1'b1;
    l2_ready_pct = 80;
    drain(500);
    fence.inval = 1'b1;
    fence.fence = '0;
    fence.fence.kind = FENCE_FLUSH_ALL;
    tick();
    ctx = make_ctx(0);
    tick();
  endtask

  // Fill one page through a load on the given port and wait for it
  task automatic warm(input int unsigned port, input logic [VA_W-1:0] va, input bit virt,
                      input zt_priv_e priv);
    set_req(port, va, ACC_LOAD, virt, priv);
    tick();
    drain(200);
  endtask

  task automatic test_random(input int unsigned cycles);
    int unsigned fence_at;
    zt_l1_fence_t pending_inval;
    fence_at = 0;
    pending_inval = '0;
    if (random_adue) ctx = random_adue_ctx(ctx);
    for (int unsigned c = 0; c < cycles; c++) begin
      if ($urandom_range(0, 299) == 0) begin
        ctx = make_ctx($urandom());
        if (random_adue) ctx = random_adue_ctx(ctx);
      end
      if (fence_at == 0 && $urandom_range(0, 399) == 0) begin
        fence.start = 1'b1;
        fence.fence.kind = zt_fence_kind_e'($urandom_range(0, 3));
        fence.fence.has_asid = $urandom_range(0, 1);
        fence.fence.asid = 16'($urandom_range(1, 6));
        fence.fence.has_vmid = $urandom_range(0, 1);
        fence.fence.vmid = 14'($urandom_range(3, 4));
        fence.fence.has_addr = $urandom_range(0, 1);
        fence.fence.addr = page_va(pool_vpn($urandom_range(0, 95)), 12'd0);
        pending_inval = fence;
        pending_inval.start = 1'b0;
        pending_inval.inval = 1'b1;
        fence_at = c + $urandom_range(2, 20);
      end else if (fence_at != 0 && c == fence_at) begin
        fence = pending_inval;
        fence_at = 0;
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        if ($urandom_range(0, 99) < 70) begin
          logic [VA_W-1:0] va;
          zt_access_e access;
          bit virt;
          va = page_va(pool_vpn($urandom_range(0, 95)), 12'($urandom()));
          if ($urandom_range(0, 49) == 0) va[60] = ~va[60];
          if ($urandom_range(0, 49) == 0) va[45:40] = 6'($urandom());
          access = (p == 2) ? (($urandom_range(0, 3) != 0) ? ACC_STORE : ACC_LOAD) :
              (($urandom_range(0, 9) == 0) ? ACC_STORE : ACC_LOAD);
          virt = (ctx.vsatp.mode != MODE_SV39 || ctx.hgatp.mode != MODE_SV39 ||
                  ctx.hgatp.vmid != 3 || ctx.vsatp.asid != 5) ? $urandom_range(0, 1) :
              ($urandom_range(0, 3) == 0);
          if (virt && access == ACC_LOAD && $urandom_range(0, 7) == 0) access = ACC_HLVX;
          set_req(p, va, access, virt, $urandom_range(0, 5) == 0 ? PRIV_U : PRIV_S,
                  !random_adue || $urandom_range(0, 1));
        end
      end
      tick();
      if (c % 5000 == 0) begin
        $display("random: cycle %0d, hits %0d faults %0d misses %0d retries %0d, %0d L2 requests",
                 c, kinds[RSP_HIT], kinds[RSP_FAULT], kinds[RSP_MISS], kinds[RSP_RETRY],
                 l2_requests);
        if (random_adue) begin
          $display("random: %0d non-speculative retries on hits, %0d in miss responses",
                   kinds[RSP_NONSPEC], nonspec_responses);
        end
      end
    end
    drain(2000);
    if (!idle) fail("not idle after drain");
    if (events != l2_requests) begin
      fail($sformatf("%0d miss events for %0d L2 requests", events, l2_requests));
    end
    if (random_adue && (kinds[RSP_NONSPEC] == 0 || nonspec_responses == 0)) begin
      fail($sformatf("%0d non-speculative retries on hits and %0d in miss responses, want some",
                     kinds[RSP_NONSPEC], nonspec_responses));
    end
  endtask

  // Turn hardware A/D update on for some stages, henvcfg.ADUE also without menvcfg.ADUE
  function automatic zt_ctx_t random_adue_ctx(input zt_ctx_t c);
    c.menv_adue = $urandom_range(0, 3) != 0;
    c.henv_adue = $urandom_range(0, 2) != 0;
    return c;
  endfunction

  // Bare translation, non-canonical addresses and guest-physical range
  task automatic test_bare();
    ctx = make_ctx(6);
    set_req(0, 64'h0123_4567_89ab_cdef, ACC_LOAD, 1'b0, PRIV_S);
    set_req(1, 64'h0000_0000_8000_0010, ACC_STORE, 1'b0, PRIV_U);
    set_req(2, 64'h0000_0000_8000_0010, ACC_LOAD, 1'b0, PRIV_M);
    tick();
    for (int unsigned p = 0; p < PORTS; p++) expect_kind(p, RSP_HIT, "bare");
    ctx = make_ctx(0);
    set_req(0, 64'h0000_0040_0000_0000, ACC_LOAD, 1'b0, PRIV_S);
    set_req(1, 64'hffff_ffbf_ffff_f000, ACC_LOAD, 1'b0, PRIV_S);
    set_req(2, 64'h1234_0000_0000_0000, ACC_STORE, 1'b0, PRIV_M);
    tick();
    expect_kind(0, RSP_FAULT, "noncanonical Sv39");
    expect_kind(1, RSP_FAULT, "noncanonical Sv39 upper");
    expect_kind(2, RSP_HIT, "machine mode");
    ctx = make_ctx(4);
    set_req(0, 64'h0000_0200_0000_0000, ACC_LOAD, 1'b1, PRIV_S);
    set_req(1, 64'h0000_01ff_ffff_f000, ACC_LOAD, 1'b1, PRIV_S);
    tick();
    expect_kind(0, RSP_FAULT, "GPA out of range");
    drain(200);
  endtask

  // A lookup on each port in the cycle its page's fill arrives
  task automatic test_fill_bypass();
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    for (int unsigned p = 0; p < PORTS; p++) begin
      logic [VA_W-1:0] va;
      world_walk_t w;
      int index;
      zt_mq_tag_t tag;
      // find a page that loads and stores without faults
      for (int unsigned n = 0; n < search_limit; n++) begin
        va = page_va(zt_vpn_t'(38'h1000 * (p + 1) + n * 38'h40001), 12'h10);
        w = tb_world::world_walk(1'b0, '0, 16'd1, 1'b0, 1'b1, va[49:12]);
        if (!w.fault && w.entry.leaf.perm_vs.r && w.entry.leaf.perm_vs.w &&
            w.entry.leaf.perm_vs.d && !w.entry.leaf.perm_vs.u) break;
      end
      set_req(p, va, ACC_LOAD, 1'b0, PRIV_S);
      tick();
      expect_kind(p, RSP_MISS, "first load");
      tag = last_rsp[p].tag;
      wait_l2(tag);
      index = find_l2(tag);
      l2_send(index, 1'b0);
      for (int unsigned q = 0; q < PORTS; q++) begin
        set_req(q, va + 64'(q * 8), q == 2 ? ACC_STORE : ACC_LOAD, 1'b0, PRIV_S);
      end
      tick();
      for (int unsigned q = 0; q < PORTS; q++) expect_kind(q, RSP_HIT, "lookup as fill arrives");
      drain(50);
      $display("fill_bypass: port %0d page %h hit on every port in its fill cycle", p, va);
    end

    // A store that needs a fresh walk in the arrival cycle takes a new tag
    begin
      logic [VA_W-1:0] va;
      world_walk_t w;
      zt_mq_tag_t tag;
      for (int unsigned n = 0; n < search_limit; n++) begin
        va = page_va(zt_vpn_t'(38'h9000 + n * 38'h40001), 12'h20);
        w = tb_world::world_walk(1'b0, '0, 16'd1, 1'b0, 1'b1, va[49:12]);
        if (!w.fault && w.entry.leaf.perm_vs.r && w.entry.leaf.perm_vs.w &&
            !w.entry.leaf.perm_vs.d && !w.entry.leaf.perm_vs.u) break;
      end
      set_req(0, va, ACC_STORE, 1'b0, PRIV_S);
      tick();
      expect_kind(0, RSP_MISS, "first store");
      tag = last_rsp[0].tag;
      wait_l2(tag);
      l2_send(find_l2(tag), 1'b0);
      set_req(2, va, ACC_STORE, 1'b0, PRIV_S);
      set_req(1, va, ACC_LOAD, 1'b0, PRIV_S);
      tick();
      expect_kind(2, RSP_MISS, "store to a D-clear page as it arrives");
      expect_kind(1, RSP_HIT, "load as the fill arrives");
      if (last_rsp[2].tag == tag) fail("store merged into the answered tag");
      l2_auto = 1'b1;
      drain(50);
    end
    l2_auto = 1'b1;
  endtask

  // A load and a store missing on one new page, and two loads merging
  task automatic test_same_page();
    logic [VA_W-1:0] va;
    int unsigned requests_before;
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    va = page_va(zt_vpn_t'(38'h23456), 12'h40);
    requests_before = l2_requests;
    set_req(0, va, ACC_LOAD, 1'b0, PRIV_S);
    set_req(1, va + 8, ACC_LOAD, 1'b0, PRIV_S);
    set_req(2, va + 16, ACC_STORE, 1'b0, PRIV_S);
    tick();
    for (int unsigned p = 0; p < PORTS; p++) expect_kind(p, RSP_MISS, "first touch");
    if (last_rsp[0].tag != last_rsp[1].tag) fail("two loads to one new page got two tags");
    if (last_rsp[0].tag == last_rsp[2].tag) fail("load and store share one tag");
    set_req(2, va + 24, ACC_LOAD, 1'b0, PRIV_S);
    set_req(0, va + 32, ACC_STORE, 1'b0, PRIV_S);
    tick();
    expect_kind(2, RSP_MISS, "later load");
    expect_kind(0, RSP_MISS, "later store");
    ticks(4);
    if (l2_requests - requests_before != 2) begin
      fail($sformatf("%0d L2 requests for one load key and one store key", l2_requests - requests_before));
    end
    $display("same_page: %0d L2 requests for a load and a store on one page", l2_requests - requests_before);
    l2_auto = 1'b1;
    drain(100);
  endtask

  // Retry once every tag is taken, merging still allowed
  task automatic test_retry_full();
    logic [VA_W-1:0] first_va;
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    for (int unsigned n = 0; n < DEPTH; n++) begin
      set_req(n % PORTS, page_va(zt_vpn_t'(38'h50000 + n * 38'h1001), 12'h0), ACC_LOAD, 1'b0,
              PRIV_S);
      if (n == 0) first_va = page_va(zt_vpn_t'(38'h50000), 12'h0);
      if (n % PORTS == PORTS - 1 || n == DEPTH - 1) tick();
    end
    tick();
    set_req(0, page_va(zt_vpn_t'(38'h60000), 12'h0), ACC_LOAD, 1'b0, PRIV_S);
    set_req(1, first_va + 64'h100, ACC_LOAD, 1'b0, PRIV_S);
    set_req(2, page_va(zt_vpn_t'(38'h60001), 12'h0), ACC_STORE, 1'b0, PRIV_S);
    tick();
    expect_kind(0, RSP_RETRY, "ninth miss");
    expect_kind(1, RSP_MISS, "merge with a full queue");
    expect_kind(2, RSP_RETRY, "tenth miss");
    $display("retry_full: retry with %0d tags open", DEPTH);
    ticks(3);
    l2_auto = 1'b1;
    drain(100);
    set_req(0, page_va(zt_vpn_t'(38'h60000), 12'h0), ACC_LOAD, 1'b0, PRIV_S);
    tick();
    expect_kind(0, RSP_MISS, "miss after the queue drained");
    drain(100);
  endtask

  // A fill whose range overlaps held entries replaces them
  task automatic test_overlap();
    zt_vpn_t base;
    logic [VA_W-1:0] va_small;
    logic [VA_W-1:0] va_other;
    base = zt_vpn_t'(38'h40000);
    va_small = page_va(base | 38'h1, 12'h8);
    va_other = page_va(base | 38'h5, 12'h8);
    tb_world::world_map(WORLD_HOST, base | 38'h1, SIZE_4K, 44'h80011, 1'b1);
    tb_world::world_map(WORLD_HOST, base, SIZE_4K, 44'h80000, 1'b1);
    tb_world::world_map(WORLD_HOST, base | 38'h5, SIZE_4K, 44'h80055, 1'b1);
    warm(0, va_small, 1'b0, PRIV_S);
    warm(1, va_other, 1'b0, PRIV_S);
    set_req(0, va_small, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    expect_kind(0, RSP_HIT, "4 KiB page held");

    // replace the table by one 2 MiB leaf without a fence
    tb_world::world_override.delete();
    tb_world::world_map(WORLD_HOST, base, SIZE_2M, 44'h90200, 1'b0);
    set_req(2, page_va(base | 38'h7, 12'h0), ACC_LOAD, 1'b0, PRIV_S);
    tick();
    drain(200);
    set_req(0, va_small, ACC_LOAD, 1'b0, PRIV_S);
    set_req(1, va_other, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    expect_kind(0, RSP_HIT, "4 KiB page after the 2 MiB fill");
    expect_kind(1, RSP_HIT, "second 4 KiB page after the 2 MiB fill");
    $display("overlap: 2 MiB fill replaced two 4 KiB entries, pa %h", last_rsp[0].pa);

    // and back to 4 KiB pages inside the held 2 MiB page, reached by a store that
    // finds the 2 MiB entry with D clear
    tb_world::world_override.delete();
    tb_world::world_map(WORLD_HOST, base | 38'h3, SIZE_4K, 44'h70033, 1'b1);
    tb_world::world_map(WORLD_HOST, base | 38'h1, SIZE_4K, 44'h70011, 1'b1);
    set_req(0, page_va(base | 38'h3, 12'h0), ACC_STORE, 1'b0, PRIV_S);
    tick();
    drain(200);
    set_req(0, va_small, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    expect_kind(0, RSP_MISS, "other 4 KiB page after the 2 MiB entry was replaced");
    drain(200);
    tb_world::world_override.delete();
  endtask

  // ASID fence over global entries
  task automatic test_fence_global();
    logic [VA_W-1:0] va_glob;
    logic [VA_W-1:0] va_local;
    logic [VA_W-1:0] va_open;
    world_walk_t w;
    zt_mq_tag_t tag;
    ctx = make_ctx(0);
    for (int unsigned n = 0; n < search_limit; n++) begin
      va_glob = page_va(zt_vpn_t'(n << 18), 12'h0);
      w = tb_world::world_walk(1'b0, '0, 16'd1, 1'b0, 1'b1, va_glob[49:12]);
      if (!w.fault && w.entry.tag.glob && w.entry.leaf.perm_vs.r && !w.entry.leaf.perm_vs.u) break;
    end
    for (int unsigned n = 0; n < search_limit; n++) begin
      va_local = page_va(zt_vpn_t'((n << 18) | 38'h77), 12'h0);
      w = tb_world::world_walk(1'b0, '0, 16'd1, 1'b0, 1'b1, va_local[49:12]);
      if (!w.fault && !w.entry.tag.glob && w.entry.leaf.perm_vs.r && !w.entry.leaf.perm_vs.u) begin
        break;
      end
    end
    warm(0, va_glob, 1'b0, PRIV_S);
    warm(0, va_local, 1'b0, PRIV_S);
    set_req(0, va_glob, ACC_LOAD, 1'b0, PRIV_S);
    set_req(1, va_local, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    expect_kind(0, RSP_HIT, "global page held");
    expect_kind(1, RSP_HIT, "local page held");
    fence.inval = 1'b1;
    fence.fence = '0;
    fence.fence.kind = FENCE_SFENCE_VMA;
    fence.fence.has_asid = 1'b1;
    fence.fence.asid = 16'd1;
    tick();
    set_req(0, va_glob, ACC_LOAD, 1'b0, PRIV_S);
    set_req(1, va_local, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    expect_kind(0, RSP_HIT, "global page after an ASID fence");
    expect_kind(1, RSP_MISS, "local page after an ASID fence");
    drain(200);
    $display("fence_global: global entry kept and local entry cleared by an ASID fence");
  endtask

  // Fence start on an open miss, and HFENCE.GVMA by VMID
  task automatic test_fence();
    logic [VA_W-1:0] va_open;
    world_walk_t w;
    zt_mq_tag_t tag;
    ctx = make_ctx(0);
    // an open miss covered by a fence start takes no merge and fills nothing
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    va_open = find_page(zt_vpn_t'(38'h8123), 1'b0);
    w = tb_world::world_walk(1'b0, '0, 16'd1, 1'b0, 1'b1, va_open[49:12]);
    set_req(0, va_open, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    tag = last_rsp[0].tag;
    wait_l2(tag);
    fence.start = 1'b1;
    fence.fence = '0;
    fence.fence.kind = FENCE_SFENCE_VMA;
    set_req(1, va_open, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    set_req(1, va_open, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    if (last_rsp[1].kind == RSP_MISS && last_rsp[1].tag == tag) fail("merge after fence start");
    l2_queue[find_l2(tag)].covered = 1'b0;
    l2_send(find_l2(tag), 1'b0);
    set_req(2, va_open, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    if (!w.fault) expect_kind(2, RSP_MISS, "lookup as a fenced miss is answered");
    set_req(0, va_open, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    if (!w.fault) expect_kind(0, RSP_MISS, "page answered under fence start was not filled");
    l2_auto = 1'b1;
    drain(200);
    $display("fence: covered miss took no merge and filled nothing");

    // an address fence of the same ASID outside the miss's 1 GiB page leaves the miss open
    l2_auto = 1'b0;
    va_open = find_page(zt_vpn_t'(38'h9321), 1'b0);
    set_req(0, va_open, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    tag = last_rsp[0].tag;
    wait_l2(tag);
    fence.start = 1'b1;
    fence.fence = '0;
    fence.fence.kind = FENCE_SFENCE_VMA;
    fence.fence.has_addr = 1'b1;
    fence.fence.addr = va_open ^ (VA_W'(1) << 30);
    tick();
    set_req(1, va_open, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    if (!(last_rsp[1].kind == RSP_MISS && last_rsp[1].tag == tag)) begin
      fail("an address fence to another 1 GiB page closed the miss");
    end
    l2_auto = 1'b1;
    drain(200);
    $display("fence: an address fence to another 1 GiB page left the miss open");

    // HFENCE.GVMA of one VMID clears only that VMID's combined entries
    ctx = make_ctx(0);
    for (int unsigned n = 0; n < 200; n++) begin
      ctx.hgatp.vmid = 14'(3 + n % 2);
      set_req(n % 3, page_va(pool_vpn(n), 12'h0), ACC_LOAD, 1'b1, PRIV_S);
      tick();
    end
    drain(400);
    fence.inval = 1'b1;
    fence.fence = '0;
    fence.fence.kind = FENCE_HFENCE_GVMA;
    fence.fence.has_vmid = 1'b1;
    fence.fence.vmid = 14'd3;
    tick();
    ctx.hgatp.vmid = 14'd3;
    l2_auto = 1'b0;
    for (int unsigned n = 0; n < 200; n += 2) begin
      set_req(0, page_va(pool_vpn(n), 12'h0), ACC_LOAD, 1'b1, PRIV_S);
      tick();
      if (last_rsp[0].kind == RSP_HIT) fail("VMID 3 entry hit after HFENCE.GVMA");
    end
    l2_auto = 1'b1;
    drain(400);
    $display("fence: HFENCE.GVMA cleared every VMID 3 entry");
  endtask

  // Entries made with one stage Bare never hit after the mode changes
  task automatic test_mode_change();
    logic [VA_W-1:0] va;
    va = page_va(zt_vpn_t'(38'h12345), 12'h10);
    for (int unsigned step = 0; step < 4; step++) begin
      ctx = make_ctx(step[0] ? 4 : 0);
      if (step >= 2) ctx = make_ctx(step[0] ? 5 : 0);
      warm(0, va, 1'b1, PRIV_S);
      set_req(0, va, ACC_LOAD, 1'b1, PRIV_S);
      tick();
      ctx = make_ctx(step[0] ? 0 : 4);
      if (step >= 2) ctx = make_ctx(step[0] ? 0 : 5);
      set_req(1, va, ACC_LOAD, 1'b1, PRIV_S);
      tick();
      if (last_rsp[1].kind == RSP_HIT) begin
        fail($sformatf("step %0d: entry of the other mode hit", step));
      end
      drain(200);
    end
    $display("mode_change: vsatp and hgatp Bare switches never hit the other mode's entry");
  endtask

  // Retention flops hold through ret_hold and a slice reset
  task automatic test_retention();
    logic [VA_W-1:0] va[4];
    for (int unsigned n = 0; n < 4; n++) begin
      va[n] = find_page(zt_vpn_t'(38'h3000 + n * 38'h40001), 1'b0);
      warm(n % 3, va[n], 1'b0, PRIV_S);
    end
    l2_auto = 1'b0;
    set_req(0, page_va(zt_vpn_t'(38'h7777), 12'h0), ACC_LOAD, 1'b0, PRIV_S);
    tick();
    while (l2_queue.size() == 0) tick();
    ret_hold = 1'b1;
    tick();
    l2_send(0, 1'b0);
    fence.inval = 1'b1;
    fence.fence.kind = FENCE_FLUSH_ALL;
    tick();
    ticks(2);
    ret_hold = 1'b0;
    l2_auto = 1'b1;
    drain(50);
    for (int unsigned n = 0; n < 4; n++) begin
      set_req(n % 3, va[n], ACC_LOAD, 1'b0, PRIV_S);
      tick();
      expect_kind(n % 3, RSP_HIT, "entry kept through ret_hold");
    end

    // slice reset with ret_hold around it
    ret_hold = 1'b1;
    ports_open = 1'b0;
    ticks(2);
    rst_n = 1'b0;
    l2_queue.delete();
    ticks(3);
    rst_n = 1'b1;
    ticks(2);
    ret_hold = 1'b0;
    ports_open = 1'b1;
    for (int unsigned n = 0; n < 4; n++) begin
      set_req(n % 3, va[n], ACC_LOAD, 1'b0, PRIV_S);
      tick();
      expect_kind(n % 3, RSP_HIT, "entry kept through a slice reset");
    end
    drain(50);
    $display("retention: entries kept through ret_hold and a slice reset");
  endtask

  // Three hits a cycle with no bubble
  task automatic test_three_hits();
    logic [VA_W-1:0] va[12];
    int unsigned hits;
    int unsigned cycles;
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; n < 12 && i < search_limit; i++) begin
      world_walk_t w;
      logic [VA_W-1:0] v;
      v = page_va(zt_vpn_t'(38'h2000 + i * 38'h1003), 12'h0);
      w = tb_world::world_walk(1'b0, '0, 16'd1, 1'b0, 1'b1, v[49:12]);
      if (!w.fault && w.entry.leaf.perm_vs.r && w.entry.leaf.perm_vs.w &&
          w.entry.leaf.perm_vs.d && !w.entry.leaf.perm_vs.u) begin
        va[n] = v;
        n++;
      end
    end
    for (int unsigned i = 0; i < 12; i++) warm(i % 3, va[i], 1'b0, PRIV_S);
    hits = 0;
    cycles = 2000;
    for (int unsigned c = 0; c < cycles; c++) begin
      set_req(0, va[(c * 3) % 12] + 64'(c % 512), ACC_LOAD, 1'b0, PRIV_S);
      set_req(1, va[(c * 3 + 1) % 12] + 64'(c % 512), ACC_LOAD, 1'b0, PRIV_S);
      set_req(2, va[(c * 3 + 2) % 12] + 64'(c % 512), ACC_STORE, 1'b0, PRIV_S);
      tick();
      for (int unsigned p = 0; p < PORTS; p++) hits += (last_rsp[p].kind == RSP_HIT);
    end
    $display("three_hits: %0d hits in %0d cycles, %0.2f hits per cycle", hits, cycles,
             real'(hits) / real'(cycles));
    if (hits != 3 * cycles) fail("fewer than three hits a cycle");
  endtask

  // Svade and G-stage failures take the miss path
  task automatic test_rewalk();
    world_walk_t w;
    logic [VA_W-1:0] va;
    bit found;
    found = 0;
    ctx = make_ctx(0);
    for (int unsigned n = 0; n < search_limit && !found; n++) begin
      va = page_va(zt_vpn_t'(38'h100 + n * 38'h201), 12'h0);
      w = tb_world::world_walk(1'b1, 14'd3, 16'd5, 1'b0, 1'b0, va[49:12]);
      found = !w.fault && w.entry.leaf.perm_vs.r && w.entry.leaf.perm_vs.w &&
          w.entry.leaf.perm_vs.d && !w.entry.leaf.perm_vs.u && w.entry.leaf.perm_g.r &&
          !w.entry.leaf.perm_g.w;
    end
    if (!found) fail("no G-stage read-only page in the world");
    warm(0, va, 1'b1, PRIV_S);
    set_req(0, va, ACC_LOAD, 1'b1, PRIV_S);
    set_req(2, va, ACC_STORE, 1'b1, PRIV_S);
    tick();
    expect_kind(0, RSP_HIT, "load to a G-stage read-only page");
    expect_kind(2, RSP_MISS, "store to a G-stage read-only page");
    drain(100);
    found = 0;
    for (int unsigned n = 0; n < search_limit && !found; n++) begin
      va = page_va(zt_vpn_t'(38'h300 + n * 38'h201), 12'h0);
      w = tb_world::world_walk(1'b0, '0, 16'd1, 1'b0, 1'b1, va[49:12]);
      found = !w.fault && w.entry.leaf.perm_vs.r && w.entry.leaf.perm_vs.w &&
          !w.entry.leaf.perm_vs.d && !w.entry.leaf.perm_vs.u;
    end
    warm(1, va, 1'b0, PRIV_S);
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S);
    tick();
    expect_kind(2, RSP_MISS, "store to a D-clear page");
    drain(100);
    $display("rewalk: G-stage store failure and D-clear store went to the miss path");
  endtask

  // Bits of the VPN inside a page of each size
  function automatic int unsigned size_bits(input zt_size_e size);
    case (size)
      SIZE_4K: return 0;
      SIZE_64K: return 4;
      SIZE_2M: return 9;
      default: return 18;
    endcase
  endfunction

  // Old and new host PPNs of the remap tests, aligned for every size
  localparam zt_ppn_t PPN_OLD = 44'h600_0000;
  localparam zt_ppn_t PPN_NEW = 44'h700_0000;

  // A 1 GiB region outside the hashed 512 GiB page, and a point inside it off every page base
  localparam zt_vpn_t REGION = 38'h28_0000;
  localparam zt_vpn_t POINT = REGION | 38'h2_4a35;

  task automatic forget();
    tb_world::world_override.delete();
  endtask

  // 64 KiB pages hit on all three ports every cycle
  task automatic test_napot_hits();
    zt_vpn_t base[4];
    int unsigned hits;
    int unsigned cycles;
    int unsigned requests;
    for (int unsigned n = 0; n < 4; n++) begin
      base[n] = REGION | zt_vpn_t'(38'h1230 * (n + 1));
      tb_world::world_map(WORLD_HOST, base[n], SIZE_64K, PPN_OLD + zt_ppn_t'(n * 32'h110), 1'b1);
      warm(n % PORTS, page_va(base[n] | zt_vpn_t'(n * 5), 12'h40), 1'b0, PRIV_S);
    end

    // guest 64 KiB over G 64 KiB
    ctx = make_ctx(0);
    tb_world::world_map(WORLD_VS, POINT, SIZE_64K, 44'h12_3450, 1'b1);
    tb_world::world_map(WORLD_G, 38'h12_3450, SIZE_64K, PPN_NEW, 1'b1);
    warm(0, page_va(POINT, 12'h80), 1'b1, PRIV_S);

    requests = l2_requests;
    hits = 0;
    cycles = 2000;
    for (int unsigned c = 0; c < cycles; c++) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        zt_vpn_t page;
        bit virt;
        virt = ((c + p) % 5) == 0;
        page = virt ? (POINT & ~zt_vpn_t'(38'hf)) : base[(c * 3 + p) % 4];
        page |= zt_vpn_t'((c + 7 * p) % 16);
        set_req(p, page_va(page, 12'((c * 8 + p * 24) % 4096)), p == 2 ? ACC_STORE : ACC_LOAD,
                virt, PRIV_S);
      end
      tick();
      for (int unsigned p = 0; p < PORTS; p++) hits += (last_rsp[p].kind == RSP_HIT);
    end
    $display("napot_hits: %0d hits in %0d cycles on 64 KiB pages, %0.2f hits per cycle", hits,
             cycles, real'(hits) / real'(cycles));
    if (hits != 3 * cycles) fail("fewer than three 64 KiB hits a cycle");
    if (l2_requests != requests) fail("a lookup in another 4 KiB piece of a 64 KiB page missed");
    forget();
  endtask

  // Remap the page of POINT from one size to another without a fence, and fill the new page.
  // A new larger page is reached by a load outside the held entry. A new smaller page is
  // reached by a store that finds the held entry with D clear and walks again.
  task automatic remap(input zt_size_e held, input zt_size_e fresh, input int unsigned port,
                       output zt_vpn_t trigger, output bit store);
    forget();
    tb_world::world_map(WORLD_HOST, POINT, held, PPN_OLD, fresh < held ? 1'b0 : 1'b1);
    warm(port, page_va(POINT, 12'h10), 1'b0, PRIV_S);
    set_req(port, page_va(POINT, 12'h18), ACC_LOAD, 1'b0, PRIV_S);
    tick();
    expect_kind(port, RSP_HIT, $sformatf("held %s page", held.name()));
    forget();
    tb_world::world_map(WORLD_HOST, POINT, fresh, PPN_NEW, 1'b1);
    store = fresh < held;
    trigger = store ? POINT : POINT ^ (zt_vpn_t'(1) << size_bits(held));
  endtask

  // A fill removes every held entry it overlaps, whichever page is the larger
  task automatic test_napot_overlap();
    zt_size_e sizes[4] = '{SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G};
    int unsigned cases;
    cases = 0;
    foreach (sizes[h]) begin
      foreach (sizes[f]) begin
        zt_vpn_t trigger;
        zt_vpn_t outside;
        bit store;
        if (h == f) continue;
        flush();
        remap(sizes[h], sizes[f], h % PORTS, trigger, store);
        set_req(store ? 2 : 0, page_va(trigger, 12'h20), store ? ACC_STORE : ACC_LOAD, 1'b0, PRIV_S);
        tick();
        expect_kind(store ? 2 : 0, RSP_MISS, "lookup that reaches the new page");
        drain(200);

        // the new page hits, and the rest of an old larger page no longer does
        set_req(1, page_va(POINT, 12'h28), ACC_LOAD, 1'b0, PRIV_S);
        tick();
        expect_kind(1, RSP_HIT, $sformatf("%s page over a held %s entry", sizes[f].name(),
                                          sizes[h].name()));
        if (store) begin
          outside = POINT ^ (zt_vpn_t'(1) << size_bits(sizes[f]));
          set_req(0, page_va(outside, 12'h28), ACC_LOAD, 1'b0, PRIV_S);
          tick();
          expect_kind(0, RSP_MISS, $sformatf("rest of the %s page replaced by a %s page",
                                             sizes[h].name(), sizes[f].name()));
        end
        drain(200);
        cases++;
      end
    end
    forget();
    $display("napot_overlap: %0d pairs of held and new page sizes", cases);
  endtask

  // A stale entry that a response overlaps never hits in the response's cycle. A lookup inside
  // the new page takes the response, and one inside only the stale entry misses.
  task automatic double_hit_case(input int unsigned port, input zt_size_e held,
                                 input zt_size_e fresh);
    zt_vpn_t trigger;
    zt_vpn_t outside;
    zt_mq_tag_t tag;
    int unsigned other;
    bit store;
    flush();
    other = (port + 1) % PORTS;
    remap(held, fresh, other, trigger, store);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    set_req(store ? 2 : other, page_va(trigger, 12'h30), store ? ACC_STORE : ACC_LOAD, 1'b0,
            PRIV_S);
    tick();
    expect_kind(store ? 2 : other, RSP_MISS, "lookup that reaches the new page");
    tag = last_rsp[store ? 2 : other].tag;
    wait_l2(tag);
    l2_send(find_l2(tag), 1'b0);
    if (!store) begin
      set_req(port, page_va(POINT, 12'h38), port == 2 ? ACC_STORE : ACC_LOAD, 1'b0, PRIV_S);
      tick();
      expect_kind(port, RSP_HIT, $sformatf("port %0d on a stale %s entry as a %s page arrives",
                                           port, held.name(), fresh.name()));
    end else begin
      outside = POINT ^ (zt_vpn_t'(1) << size_bits(fresh));
      set_req(port, page_va(outside, 12'h38), ACC_LOAD, 1'b0, PRIV_S);
      set_req(other, page_va(POINT, 12'h40), other == 2 ? ACC_STORE : ACC_LOAD, 1'b0, PRIV_S);
      tick();
      expect_kind(port, RSP_MISS, $sformatf("port %0d on a stale %s entry as a %s page arrives",
                                            port, held.name(), fresh.name()));
      expect_kind(other, RSP_HIT, $sformatf("port %0d in the arriving %s page", other,
                                            fresh.name()));
    end
    l2_auto = 1'b1;
    drain(200);
  endtask

  task automatic test_double_hit();
    for (int unsigned p = 0; p < PORTS; p++) begin
      double_hit_case(p, SIZE_4K, SIZE_64K);
      double_hit_case(p, SIZE_4K, SIZE_2M);
      double_hit_case(p, SIZE_64K, SIZE_2M);
      double_hit_case(p, SIZE_2M, SIZE_1G);
      double_hit_case(p, SIZE_2M, SIZE_64K);
      double_hit_case(p, SIZE_2M, SIZE_4K);
      double_hit_case(p, SIZE_64K, SIZE_4K);
      $display("double_hit: port %0d, stale 4 KiB, 64 KiB and 2 MiB entries in a response cycle",
               p);
    end
    forget();
  endtask

  // Address fences match every entry at its VS leaf size. The entry is filled from one piece of
  // the leaf, the G stage is remapped, and the fence names another piece.
  task automatic fence_piece(input bit virt, input zt_size_e vs_size, input zt_size_e g_size);
    zt_vpn_t piece;
    zt_size_e size;
    flush();
    forget();
    size = (virt && g_size < vs_size) ? g_size : vs_size;
    if (virt) begin
      tb_world::world_map(WORLD_VS, POINT, vs_size, 44'h12_0000, 1'b1);
      tb_world::world_map(WORLD_G, 38'h12_0000 | (POINT & ~tb_world::world_mask(vs_size)),
                          g_size, PPN_OLD, 1'b1);
    end else begin
      tb_world::world_map(WORLD_HOST, POINT, vs_size, PPN_OLD, 1'b1);
    end
    warm(0, page_va(POINT, 12'h10), virt, PRIV_S);
    set_req(1, page_va(POINT, 12'h18), ACC_LOAD, virt, PRIV_S);
    tick();
    expect_kind(1, RSP_HIT, "entry before the fence");

    // remap under the same VS leaf, so that a surviving entry would answer the old page
    forget();
    if (virt) begin
      tb_world::world_map(WORLD_VS, POINT, vs_size, 44'h12_0000, 1'b1);
      tb_world::world_map(WORLD_G, 38'h12_0000 | (POINT & ~tb_world::world_mask(vs_size)),
                          g_size, PPN_NEW, 1'b1);
    end else begin
      tb_world::world_map(WORLD_HOST, POINT, vs_size, PPN_NEW, 1'b1);
    end
    piece = (size < vs_size) ? POINT ^ (zt_vpn_t'(1) << size_bits(size)) : POINT ^ zt_vpn_t'(1);
    fence.inval = 1'b1;
    fence.fence = '0;
    fence.fence.kind = virt ? FENCE_HFENCE_VVMA : FENCE_SFENCE_VMA;
    fence.fence.vmid = ctx.hgatp.vmid;
    fence.fence.has_addr = 1'b1;
    fence.fence.addr = page_va(piece, 12'h0);
    tick();
    set_req(2, page_va(POINT, 12'h20), ACC_LOAD, virt, PRIV_S);
    tick();
    expect_kind(2, RSP_MISS, $sformatf("%s entry under a %s VS leaf, fenced at another piece",
                                       size.name(), vs_size.name()));
    drain(200);
    $display("napot_fence: %s entry under a %s VS leaf cleared by a fence at vpn %h",
             size.name(), vs_size.name(), piece);
  endtask

  // An open miss covered by a fence at another piece of its page takes no merge and no fill
  task automatic fence_open_miss();
    zt_mq_tag_t tag;
    flush();
    forget();
    tb_world::world_map(WORLD_VS, POINT, SIZE_2M, 44'h12_0000, 1'b1);
    tb_world::world_map(WORLD_G, 38'h12_0000 | (POINT & 38'h1ff), SIZE_64K, PPN_OLD, 1'b1);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    set_req(0, page_va(POINT, 12'h10), ACC_LOAD, 1'b1, PRIV_S);
    tick();
    expect_kind(0, RSP_MISS, "miss under a 2 MiB VS leaf");
    tag = last_rsp[0].tag;
    wait_l2(tag);
    fence.start = 1'b1;
    fence.fence = '0;
    fence.fence.kind = FENCE_HFENCE_VVMA;
    fence.fence.vmid = ctx.hgatp.vmid;
    fence.fence.has_addr = 1'b1;
    fence.fence.addr = page_va(POINT ^ 38'h100, 12'h0);
    tick();
    set_req(1, page_va(POINT, 12'h18), ACC_LOAD, 1'b1, PRIV_S);
    tick();
    if (last_rsp[1].kind == RSP_MISS && last_rsp[1].tag == tag) begin
      fail("merge into a miss fenced at another 64 KiB piece of its VS leaf");
    end
    l2_queue[find_l2(tag)].covered = 1'b0;
    l2_send(find_l2(tag), 1'b0);
    tick();
    set_req(2, page_va(POINT, 12'h20), ACC_LOAD, 1'b1, PRIV_S);
    tick();
    expect_kind(2, RSP_MISS, "page answered after the fence start was not filled");
    l2_auto = 1'b1;
    drain(200);
    $display("napot_fence: a miss fenced at another 64 KiB piece took no merge and no fill");
  endtask

  task automatic test_napot_fence();
    ctx = make_ctx(0);
    fence_piece(1'b0, SIZE_64K, SIZE_4K);
    fence_piece(1'b1, SIZE_64K, SIZE_64K);
    fence_piece(1'b1, SIZE_2M, SIZE_64K);
    fence_piece(1'b1, SIZE_2M, SIZE_4K);
    fence_piece(1'b1, SIZE_64K, SIZE_4K);
    fence_open_miss();
    forget();
  endtask


  // Pages of the A/D update tests: a host page, and a guest page over its G-stage page
  localparam zt_vpn_t ADUE_HOST = 38'h30_0000;
  localparam zt_vpn_t ADUE_GUEST = 38'h31_0000;
  localparam zt_vpn_t ADUE_GPA = 38'h32_0000;
  localparam zt_ppn_t ADUE_PPN = 44'h650_0000;

  function automatic zt_ctx_t adue_ctx(input bit menv, input bit henv);
    zt_ctx_t c;
    c = make_ctx(0);
    c.menv_adue = menv;
    c.henv_adue = henv;
    return c;
  endfunction

  // Map a host page, and a guest page with the D bit of each stage
  task automatic map_host(input int unsigned n, input bit dirty);
    tb_world::world_map(WORLD_HOST, ADUE_HOST + zt_vpn_t'(n), SIZE_4K,
                        ADUE_PPN + zt_ppn_t'(n), dirty);
  endtask

  task automatic map_guest(input int unsigned n, input bit vs_dirty, input bit g_dirty);
    tb_world::world_map(WORLD_VS, ADUE_GUEST + zt_vpn_t'(n), SIZE_4K,
                        zt_ppn_t'(ADUE_GPA + zt_vpn_t'(n)), vs_dirty);
    tb_world::world_map(WORLD_G, ADUE_GPA + zt_vpn_t'(n), SIZE_4K,
                        ADUE_PPN + zt_ppn_t'(38'h100 + n), g_dirty);
  endtask

  // Check that no L2 request goes out for some cycles
  task automatic expect_no_request(input int unsigned since, input string what);
    ticks(20);
    if (l2_requests != since) fail($sformatf("%s: sent %0d L2 requests", what, l2_requests - since));
  endtask

  // A store on a D-clear entry with update on: speculative retries, non-speculative walks
  task automatic test_nonspec_hit();
    logic [VA_W-1:0] va;
    int unsigned requests;

    // Retry a speculative store without a walk
    ctx = adue_ctx(1'b1, 1'b1);
    map_host(0, 1'b0);
    va = page_va(ADUE_HOST, 12'h80);
    warm(0, va, 1'b0, PRIV_S);
    requests = l2_requests;
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_NONSPEC, "speculative store on a D-clear entry");
    expect_no_request(requests, "speculative store on a D-clear entry");

    // Walk the store presented again non-speculative, which sets D in the page tables
    map_host(0, 1'b1);
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b1);
    tick();
    expect_kind(2, RSP_MISS, "non-speculative store on a D-clear entry");
    drain(100);
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_HIT, "speculative store after the walk set D");

    // Retry on a G-stage D clear under menvcfg.ADUE alone
    ctx = adue_ctx(1'b1, 1'b0);
    map_guest(0, 1'b1, 1'b0);
    va = page_va(ADUE_GUEST, 12'h40);
    warm(0, va, 1'b1, PRIV_S);
    requests = l2_requests;
    set_req(2, va, ACC_STORE, 1'b1, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_NONSPEC, "speculative store on a G-stage D-clear entry");
    expect_no_request(requests, "speculative store on a G-stage D-clear entry");
    set_req(2, va, ACC_STORE, 1'b1, PRIV_S, 1'b1);
    tick();
    expect_kind(2, RSP_MISS, "non-speculative store on a G-stage D-clear entry");
    drain(100);

    // Walk a speculative store on a VS-stage D clear with henvcfg.ADUE clear, and fault
    map_guest(1, 1'b0, 1'b1);
    va = page_va(ADUE_GUEST + 38'd1, 12'h40);
    warm(0, va, 1'b1, PRIV_S);
    set_req(2, va, ACC_STORE, 1'b1, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_MISS, "speculative store on a VS-stage D-clear entry, VS update off");
    drain(100);
    forget();
    $display("nonspec_hit: %0d retries on hits, %0d miss responses", kinds[RSP_NONSPEC],
             miss_responses);
  endtask

  // With update off a store on a D-clear entry walks and faults whatever its flag, and a
  // speculative and a non-speculative store share one entry
  task automatic test_nonspec_off();
    logic [VA_W-1:0] va;
    zt_mq_tag_t tag;
    int unsigned requests;
    ctx = adue_ctx(1'b0, 1'b1);
    map_host(1, 1'b0);
    va = page_va(ADUE_HOST + 38'd1, 12'h100);
    warm(0, va, 1'b0, PRIV_S);
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_MISS, "speculative store on a D-clear entry, update off");
    drain(100);
    if (last_answer.fault.reason != RSN_D_CLEAR || last_answer.nonspec) begin
      fail($sformatf("miss response fault %p nonspec %0b, expected the D-clear fault",
                     last_answer.fault, last_answer.nonspec));
    end

    l2_auto = 1'b0;
    l2_ready_pct = 100;
    requests = l2_requests;
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_MISS, "speculative store, update off");
    tag = last_rsp[2].tag;
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b1);
    tick();
    expect_kind(2, RSP_MISS, "non-speculative store, update off");
    if (last_rsp[2].tag != tag) fail("stores with update off took two entries");
    wait_l2(tag);
    if (l2_requests != requests + 1) fail("stores with update off sent two L2 requests");
    l2_send(find_l2(tag), 1'b1);
    l2_auto = 1'b1;
    drain(100);
    forget();
    $display("nonspec_off: D-clear stores walked and faulted, one entry for both flags");
  endtask

  // With update on a speculative and a non-speculative store to one page take two entries
  task automatic test_nonspec_entries();
    logic [VA_W-1:0] va;
    zt_mq_tag_t tag_spec;
    zt_mq_tag_t tag_nonspec;
    int index;
    ctx = adue_ctx(1'b1, 1'b0);
    map_host(2, 1'b0);
    va = page_va(ADUE_HOST + 38'd2, 12'h200);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_MISS, "speculative store miss");
    tag_spec = last_rsp[2].tag;
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b1);
    tick();
    expect_kind(2, RSP_MISS, "non-speculative store miss");
    tag_nonspec = last_rsp[2].tag;
    if (tag_spec == tag_nonspec) fail("speculative and non-speculative stores share a tag");

    // Check the flag on each L2 request, then answer both with one walk
    wait_l2(tag_spec);
    wait_l2(tag_nonspec);
    if (l2_queue[find_l2(tag_spec)].req.nonspec) fail("speculative store sent as non-speculative");
    if (!l2_queue[find_l2(tag_nonspec)].req.nonspec) fail("non-speculative store sent as speculative");
    index = find_l2(tag_spec);
    l2_send(index, 1'b1);
    l2_auto = 1'b1;
    drain(100);
    forget();
    $display("nonspec_entries: tags %0d and %0d, %0d miss responses with nonspec", tag_spec,
             tag_nonspec, nonspec_responses);
  endtask

  // A failed D update faults only the non-speculative store waiting on it, while a load and a
  // speculative store on the same answer get the page and a retry
  task automatic test_update_failed();
    logic [VA_W-1:0] va;
    zt_mq_tag_t tag_load;
    zt_mq_tag_t tag_store;
    zt_mq_tag_t tag_spec;
    zt_l2_rsp_t r;
    int unsigned responses;
    ctx = adue_ctx(1'b1, 1'b1);
    map_host(3, 1'b0);
    va = page_va(ADUE_HOST + 38'd3, 12'h300);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    set_req(0, va, ACC_LOAD, 1'b0, PRIV_S);
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b1);
    tick();
    expect_kind(0, RSP_MISS, "load miss");
    expect_kind(2, RSP_MISS, "non-speculative store miss");
    tag_load = last_rsp[0].tag;
    tag_store = last_rsp[2].tag;
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_MISS, "speculative store miss");
    tag_spec = last_rsp[2].tag;
    wait_l2(tag_load);
    wait_l2(tag_store);
    wait_l2(tag_spec);

    // Answer all three with the D update of the non-speculative S-mode store failed
    r = build_rsp(find_l2(tag_load), 1'b1);
    if (!r.waiters[tag_store] || !r.waiters[tag_spec]) fail("answer does not reach every tag");
    r.update_failures = '0;
    r.update_failures[0].access.store = 2'b10;
    r.update_failures[0].fault.exc = EXC_ACCESS;
    r.update_failures[0].fault.reason = RSN_PMP;
    foreach (waiters[tag_store][i]) begin
      waiters[tag_store][i].fault = r.update_failures[0].fault;
      waiters[tag_store][i].ppn = '0;
      waiters[tag_store][i].pbmt = '0;
    end
    responses = miss_responses;
    l2_send_rsp(r);
    l2_auto = 1'b1;
    drain(100);
    if (miss_responses != responses + 3) fail("expected three miss responses");

    // The page as read fills the DTLB
    set_req(0, va, ACC_LOAD, 1'b0, PRIV_S);
    tick();
    expect_kind(0, RSP_HIT, "load after the failed update");
    drain(50);
    forget();
    $display("update_failed: store tag %0d faulted, load tag %0d and speculative tag %0d not",
             tag_store, tag_load, tag_spec);
  endtask

  // Two failed updates of one nested walk: the non-speculative store's VS D update was refused
  // by the G leaf of the VS leaf's table, and the load's A update of the final G leaf was
  // denied by the PMP. Each waiter must take the fault of its own failure.
  task automatic test_update_failures();
    logic [VA_W-1:0] va;
    zt_mq_tag_t tag_load;
    zt_mq_tag_t tag_store;
    zt_l2_rsp_t r;
    int unsigned responses;
    ctx = adue_ctx(1'b1, 1'b1);
    map_guest(4, 1'b0, 1'b1);
    va = page_va(ADUE_GUEST + 38'd4, 12'h240);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    set_req(0, va, ACC_LOAD, 1'b1, PRIV_S);
    set_req(2, va, ACC_STORE, 1'b1, PRIV_S, 1'b1);
    tick();
    expect_kind(0, RSP_MISS, "load miss");
    expect_kind(2, RSP_MISS, "non-speculative store miss");
    tag_load = last_rsp[0].tag;
    tag_store = last_rsp[2].tag;
    wait_l2(tag_load);
    wait_l2(tag_store);

    // answer both with the two failures in walk order, and no fill from the A-clear leaf
    r = build_rsp(find_l2(tag_load), 1'b1);
    if (!r.waiters[tag_store]) fail("answer does not reach the store");
    r.nofill = 1'b1;
    r.update_failures = '0;
    r.update_failures[0].access.store = 2'b10;
    r.update_failures[0].fault.exc = EXC_GUEST_PAGE;
    r.update_failures[0].fault.reason = RSN_PERMISSION;
    r.update_failures[0].fault.gpa = {ADUE_GPA + 38'd4, 12'h018};
    r.update_failures[0].fault.implicit = 1'b1;
    r.update_failures[1].access.load = 2'b10;
    r.update_failures[1].fault.exc = EXC_ACCESS;
    r.update_failures[1].fault.reason = RSN_PMP;
    foreach (waiters[tag_store][i]) begin
      waiters[tag_store][i].fault = r.update_failures[0].fault;
      waiters[tag_store][i].ppn = '0;
      waiters[tag_store][i].pbmt = '0;
    end
    foreach (waiters[tag_load][i]) begin
      waiters[tag_load][i].fault = r.update_failures[1].fault;
      waiters[tag_load][i].ppn = '0;
      waiters[tag_load][i].pbmt = '0;
    end
    responses = miss_responses;
    l2_send_rsp(r);
    l2_auto = 1'b1;
    drain(100);
    if (miss_responses != responses + 2) fail("expected two miss responses");
    forget();
    $display("update_failures: store tag %0d took cause %0d, load tag %0d took cause %0d",
             tag_store, zt_cause(r.update_failures[0].fault.exc, ACC_STORE), tag_load,
             zt_cause(r.update_failures[1].fault.exc, ACC_LOAD));
  endtask

  // A speculative store's walk that finds D clear with update on answers nonspec on its miss
  // response, and with the stage's update off the D-clear fault
  task automatic test_answer_nonspec();
    logic [VA_W-1:0] va;
    int unsigned counted;

    // V=0 under menvcfg.ADUE
    ctx = adue_ctx(1'b1, 1'b0);
    map_host(4, 1'b0);
    va = page_va(ADUE_HOST + 38'd4, 12'h400);
    counted = nonspec_responses;
    set_req(2, va, ACC_STORE, 1'b0, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_MISS, "speculative store miss, V=0");
    drain(100);
    if (nonspec_responses != counted + 1) fail("V=0 speculative store miss not answered nonspec");

    // G stage under menvcfg.ADUE with henvcfg.ADUE clear
    map_guest(2, 1'b1, 1'b0);
    va = page_va(ADUE_GUEST + 38'd2, 12'h400);
    counted = nonspec_responses;
    set_req(2, va, ACC_STORE, 1'b1, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_MISS, "speculative store miss, G-stage D clear");
    drain(100);
    if (nonspec_responses != counted + 1) fail("G-stage D clear not answered nonspec");

    // VS stage with henvcfg.ADUE clear faults
    map_guest(3, 1'b0, 1'b1);
    va = page_va(ADUE_GUEST + 38'd3, 12'h400);
    counted = nonspec_responses;
    set_req(2, va, ACC_STORE, 1'b1, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_MISS, "speculative store miss, VS-stage D clear, VS update off");
    drain(100);
    if (nonspec_responses != counted || last_answer.fault.reason != RSN_D_CLEAR) begin
      fail("VS-stage D clear with henvcfg.ADUE clear not answered with the fault");
    end

    // VS stage with both bits set
    ctx = adue_ctx(1'b1, 1'b1);
    map_guest(4, 1'b0, 1'b1);
    va = page_va(ADUE_GUEST + 38'd4, 12'h400);
    counted = nonspec_responses;
    set_req(2, va, ACC_STORE, 1'b1, PRIV_S, 1'b0);
    tick();
    expect_kind(2, RSP_MISS, "speculative store miss, VS-stage D clear");
    drain(100);
    if (nonspec_responses != counted + 1) fail("VS-stage D clear not answered nonspec");
    forget();
    $display("answer_nonspec: %0d miss responses with nonspec", nonspec_responses);
  endtask

  `include "tb_plru.svh"

  task automatic run_test(input string name);
    case (name)
      "bare": test_bare();
      "fill_bypass": test_fill_bypass();
      "same_page": test_same_page();
      "retry_full": test_retry_full();
      "overlap": test_overlap();
      "fence": test_fence();
      "fence_global": test_fence_global();
      "mode_change": test_mode_change();
      "retention": test_retention();
      "three_hits": test_three_hits();
      "rewalk": test_rewalk();
      "napot_hits": test_napot_hits();
      "napot_overlap": test_napot_overlap();
      "double_hit": test_double_hit();
      "napot_fence": test_napot_fence();
      "replace": test_replace();
      "random": test_random(40000);
      "random_long": test_random(150000);
      "nonspec_hit": test_nonspec_hit();
      "nonspec_off": test_nonspec_off();
      "nonspec_entries": test_nonspec_entries();
      "update_failed": test_update_failed();
      "update_failures": test_update_failures();
      "answer_nonspec": test_answer_nonspec();
      "random_adue": begin
        random_adue = 1'b1;
        test_random(40000);
      end
      "directed": begin
        test_bare();
        flush();
        test_fill_bypass();
        flush();
        test_same_page();
        flush();
        test_retry_full();
        flush();
        test_overlap();
        flush();
        test_fence();
        flush();
        test_fence_global();
        flush();
        test_mode_change();
        flush();
        test_retention();
        flush();
        test_three_hits();
        flush();
        test_rewalk();
        flush();
        test_napot_hits();
        test_napot_overlap();
        test_double_hit();
        test_napot_fence();
      end
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
