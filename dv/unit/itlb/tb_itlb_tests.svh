// ITLB unit tests

  function automatic zt_vpn_t pool_vpn(input int unsigned n);
    zt_vpn_t v;
    v = zt_vpn_t'(((n % 5) << 18) | (((n / 5) % 4) << 9) | ((n / 20) % 4));
    if (n % 11 == 5) v = ~v;
    return v;
  endfunction

  // Executable supervisor 4 KiB page followed by another one
  function automatic logic [VA_W-1:0] find_code(input zt_vpn_t start, input bit next_valid);
    for (int unsigned n = 0; n < search_limit; n++) begin
      world_walk_t w;
      world_walk_t w_next;
      zt_vpn_t v;
      v = start + zt_vpn_t'(n * 38'h40003);
      w = tb_world::world_walk(1'b0, '0, 16'd1, 1'b0, 1'b1, v);
      w_next = tb_world::world_walk(1'b0, '0, 16'd1, 1'b0, 1'b1, v + 1);
      if (!w.fault && w.entry.tag.size == SIZE_4K && w.entry.leaf.perm_vs.x &&
          !w.entry.leaf.perm_vs.u && (next_valid ? (!w_next.fault &&
          w_next.entry.tag.size == SIZE_4K && w_next.entry.leaf.perm_vs.x &&
          !w_next.entry.leaf.perm_vs.u) : w_next.fault)) begin
        return page_va(v, 12'h0);
      end
    end
    $fatal(1, "no code page found in the world");
    return '0;
  endfunction

  task automatic fetch(input logic [VA_W-1:0] va);
    set_req(0, va, ACC_FETCH, 1'b0, PRIV_S);
    tick();
  endtask

  task automatic test_random(input int unsigned cycles);
    for (int unsigned c = 0; c < cycles; c++) begin
      if ($urandom_range(0, 299) == 0) ctx = make_ctx($urandom());
      if ($urandom_range(0, 499) == 0) begin
        fence.inval = 1'b1;
        fence.start = $urandom_range(0, 1);
        fence.fence.kind = zt_fence_kind_e'($urandom_range(0, 3));
        fence.fence.has_asid = $urandom_range(0, 1);
        fence.fence.asid = 16'($urandom_range(1, 6));
        fence.fence.has_vmid = 1'b1;
        fence.fence.vmid = 14'($urandom_range(3, 4));
      end
      if ($urandom_range(0, 99) < 70) begin
        logic [VA_W-1:0] va;
        va = page_va(pool_vpn($urandom_range(0, 79)), 12'($urandom()));
        if ($urandom_range(0, 2) == 0) va[11:6] = '1;
        if ($urandom_range(0, 49) == 0) va[60] = ~va[60];
        set_req(0, va, ACC_FETCH, $urandom_range(0, 1), $urandom_range(0, 4) == 0 ? PRIV_U : PRIV_S);
      end
      tick();
      if (c % 5000 == 0) begin
        $display("random: cycle %0d, hits %0d faults %0d misses %0d retries %0d, %0d L2 requests, %0d hints",
                 c, kinds[RSP_HIT], kinds[RSP_FAULT], kinds[RSP_MISS], kinds[RSP_RETRY],
                 l2_requests, hint_requests);
      end
    end
    drain(2000);
    if (!idle) fail("not idle after drain");
    if (hint_requests == 0) fail("no hint requests in the random test");
  endtask

  // Hint for the next page in the last 64 bytes, and the hit that follows
  task automatic test_hint();
    logic [VA_W-1:0] va;
    int unsigned hints;
    va = find_code(zt_vpn_t'(38'h4100), 1'b1);
    fetch(va + 64'h100);
    drain(100);
    hints = hint_requests;
    fetch(va + 64'hf80);
    ticks(6);
    if (hint_requests != hints) fail("hint outside the last 64 bytes");
    fetch(va + 64'hfc4);
    expect_kind(0, RSP_HIT, "fetch near the end of the page");
    ticks(6);
    if (hint_requests != hints + 1) fail("no hint in the last 64 bytes");
    drain(100);
    fetch(va + 64'h1000);
    expect_kind(0, RSP_HIT, "next page filled by the hint");
    hints = hint_requests;
    fetch(va + 64'hfc0);
    ticks(6);
    if (hint_requests != hints) fail("hint for a page already held");
    $display("hint: next page requested once and filled");
  endtask

  // A faulting hint is dropped without a miss response
  task automatic test_hint_fault();
    logic [VA_W-1:0] va;
    int unsigned responses;
    va = find_code(zt_vpn_t'(38'h8100), 1'b0);
    fetch(va);
    drain(100);
    responses = miss_responses;
    fetch(va + 64'hff0);
    ticks(4);
    drain(100);
    if (miss_responses != responses) fail("miss response for a faulting hint");
    if (hint_requests == 0) fail("no hint sent for the faulting page");
    fetch(va + 64'h1000);
    expect_kind(0, RSP_MISS, "demand fetch of the faulting page");
    drain(100);
    $display("hint_fault: faulting hint dropped, demand fetch got its fault");
  endtask

  // A demand fetch merges into the outstanding hint
  task automatic test_hint_merge();
    logic [VA_W-1:0] va;
    va = find_code(zt_vpn_t'(38'hc100), 1'b1);
    fetch(va);
    drain(100);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    fetch(va + 64'hfe0);
    ticks(4);
    if (find_l2(3'd1) < 0) fail("no hint request");
    fetch(va + 64'h1010);
    expect_kind(0, RSP_MISS, "demand fetch of the hinted page");
    if (last_rsp[0].tag != 3'd1) fail("demand fetch did not merge into the hint");
    fetch(va + 64'h2000);
    expect_kind(0, RSP_MISS, "demand fetch of a third page");
    fetch(va + 64'h3000);
    expect_kind(0, RSP_RETRY, "second demand miss");
    l2_send(find_l2(3'd1), 1'b0);
    tick();
    l2_auto = 1'b1;
    drain(100);
    fetch(va + 64'h1000);
    expect_kind(0, RSP_HIT, "hinted page");
    $display("hint_merge: demand fetch merged into the hint and was answered on tag 1");
  endtask

  // A fetch in the cycle its fill arrives hits
  task automatic test_fill_bypass();
    logic [VA_W-1:0] va;
    va = find_code(zt_vpn_t'(38'h10100), 1'b1);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    fetch(va);
    expect_kind(0, RSP_MISS, "first fetch");
    while (find_l2(3'd0) < 0) tick();
    l2_send(find_l2(3'd0), 1'b0);
    set_req(0, va + 64'h40, ACC_FETCH, 1'b0, PRIV_S);
    tick();
    expect_kind(0, RSP_HIT, "fetch as the fill arrives");
    l2_auto = 1'b1;
    drain(100);
    $display("fill_bypass: fetch hit in its fill cycle");
  endtask

  // Retention flops hold through ret_hold and a slice reset, fences clear
  task automatic test_retention();
    logic [VA_W-1:0] va;
    va = find_code(zt_vpn_t'(38'h14100), 1'b1);
    fetch(va);
    drain(100);
    ret_hold = 1'b1;
    ports_open = 1'b0;
    fence.inval = 1'b1;
    fence.fence.kind = FENCE_FLUSH_ALL;
    ticks(2);
    rst_n = 1'b0;
    l2_queue.delete();
    ticks(3);
    rst_n = 1'b1;
    ticks(2);
    ret_hold = 1'b0;
    ports_open = 1'b1;
    fetch(va);
    expect_kind(0, RSP_HIT, "entry kept through a slice reset");
    fence.inval = 1'b1;
    fence.fence = '0;
    fence.fence.kind = FENCE_SFENCE_VMA;
    fence.fence.has_asid = 1'b1;
    fence.fence.asid = 16'd1;
    tick();
    fetch(va);
    expect_kind(0, RSP_MISS, "entry after an ASID fence");
    drain(100);
    $display("retention: entry kept through a slice reset and cleared by a fence");
  endtask

  task automatic run_test(input string name);
    case (name)
      "hint": test_hint();
      "hint_fault": test_hint_fault();
      "hint_merge": test_hint_merge();
      "fill_bypass": test_fill_bypass();
      "retention": test_retention();
      "random": test_random(40000);
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
