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
      if ($urandom_range(0, 299) == 0) begin
        ctx = make_ctx($urandom());
        if (random_adue) begin
          ctx.menv_adue = $urandom_range(0, 3) != 0;
          ctx.henv_adue = $urandom_range(0, 2) != 0;
        end
      end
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
        set_req(0, va, ACC_FETCH, $urandom_range(0, 1), $urandom_range(0, 4) == 0 ? PRIV_U : PRIV_S,
                random_adue && $urandom_range(0, 1));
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

  // Old and new host PPNs of the remap tests, aligned for every size
  localparam zt_ppn_t PPN_OLD = 44'h600_0000;
  localparam zt_ppn_t PPN_NEW = 44'h700_0000;

  // A 1 GiB region outside the hashed 512 GiB page, and a point inside it off every page base
  localparam zt_vpn_t REGION = 38'h28_0000;
  localparam zt_vpn_t POINT = REGION | 38'h2_4a35;

  function automatic int unsigned size_bits(input zt_size_e size);
    case (size)
      SIZE_4K: return 0;
      SIZE_64K: return 4;
      SIZE_2M: return 9;
      default: return 18;
    endcase
  endfunction

  task automatic forget();
    tb_world::world_override.delete();
  endtask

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

  // Fetches across the pieces of 64 KiB pages hit after one fill each
  task automatic test_napot_hits();
    int unsigned requests;
    int unsigned hits;
    for (int unsigned n = 0; n < 4; n++) begin
      tb_world::world_map(WORLD_HOST, REGION | zt_vpn_t'(38'h1230 * (n + 1)), SIZE_64K,
                          PPN_OLD + zt_ppn_t'(n * 32'h110), 1'b1);
      fetch(page_va(REGION | zt_vpn_t'(38'h1230 * (n + 1) + n), 12'h100));
      drain(100);
    end
    requests = l2_requests;
    hits = 0;
    for (int unsigned c = 0; c < 400; c++) begin
      fetch(page_va(REGION | zt_vpn_t'(38'h1230 * (c % 4 + 1) + (c / 4) % 16), 12'((c * 4) % 3968)));
      hits += (last_rsp[0].kind == RSP_HIT);
    end
    if (hits != 400) fail($sformatf("%0d of 400 fetches on 64 KiB pages hit", hits));
    if (l2_requests != requests) fail("a fetch in another 4 KiB piece of a 64 KiB page missed");
    forget();
    $display("napot_hits: 400 fetches hit four 64 KiB pages filled once each");
  endtask

  // A stale entry that a response overlaps never hits in the response's cycle. A new larger
  // page is reached by a demand fetch outside the stale entry, and the fetch of the response
  // cycle lies in both.
  task automatic double_hit_larger(input zt_size_e held, input zt_size_e fresh);
    zt_vpn_t trigger;
    flush();
    forget();
    tb_world::world_map(WORLD_HOST, POINT, held, PPN_OLD, 1'b1);
    fetch(page_va(POINT, 12'h100));
    drain(100);
    fetch(page_va(POINT, 12'h108));
    expect_kind(0, RSP_HIT, $sformatf("held %s page", held.name()));
    forget();
    tb_world::world_map(WORLD_HOST, POINT, fresh, PPN_NEW, 1'b1);
    trigger = POINT ^ (zt_vpn_t'(1) << size_bits(held));
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    fetch(page_va(trigger, 12'h100));
    expect_kind(0, RSP_MISS, "fetch that reaches the new page");
    while (find_l2(3'd0) < 0) tick();
    l2_send(find_l2(3'd0), 1'b0);
    fetch(page_va(POINT, 12'h110));
    expect_kind(0, RSP_HIT, $sformatf("fetch on a stale %s entry as a %s page arrives",
                                      held.name(), fresh.name()));
    l2_auto = 1'b1;
    drain(100);
    forget();
  endtask

  // A new smaller page inside a stale 2 MiB entry comes as the answer to a hint sent before
  // the 2 MiB page was filled. The fetch of the response cycle lies only in the stale entry.
  task automatic double_hit_smaller(input zt_size_e fresh);
    zt_vpn_t region_2m;
    zt_vpn_t page_before;
    zt_vpn_t in_stale;
    region_2m = POINT & ~zt_vpn_t'(38'h1ff);
    page_before = region_2m - 1;
    in_stale = region_2m | 38'h25;
    flush();
    forget();
    tb_world::world_map(WORLD_HOST, page_before, SIZE_4K, PPN_OLD + 44'h1_0001, 1'b1);
    tb_world::world_map(WORLD_HOST, region_2m, SIZE_2M, PPN_OLD, 1'b1);
    fetch(page_va(page_before, 12'h100));
    drain(100);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    fetch(page_va(page_before, 12'hfc8));
    expect_kind(0, RSP_HIT, "fetch at the end of the page before the 2 MiB page");
    while (find_l2(3'd1) < 0) tick();
    if (hint_vpn != region_2m) fail($sformatf("hint for vpn %h, expected %h", hint_vpn, region_2m));

    // fill the 2 MiB page by a demand fetch while the hint waits, then remap
    fetch(page_va(in_stale, 12'h100));
    expect_kind(0, RSP_MISS, "demand fetch in the 2 MiB page");
    while (find_l2(3'd0) < 0) tick();
    l2_send(find_l2(3'd0), 1'b0);
    ticks(4);
    forget();
    tb_world::world_map(WORLD_HOST, region_2m, fresh, PPN_NEW, 1'b1);
    tb_world::world_map(WORLD_HOST, in_stale, SIZE_4K, PPN_NEW + 44'h25, 1'b1);
    l2_send(find_l2(3'd1), 1'b0);
    fetch(page_va(in_stale, 12'h108));
    expect_kind(0, RSP_MISS, $sformatf("fetch on a stale 2 MiB entry as a %s page arrives",
                                       fresh.name()));
    l2_auto = 1'b1;
    drain(100);
    fetch(page_va(region_2m, 12'h40));
    expect_kind(0, RSP_HIT, $sformatf("%s page filled by the hint", fresh.name()));
    drain(100);
    forget();
  endtask

  task automatic test_double_hit();
    double_hit_larger(SIZE_4K, SIZE_64K);
    double_hit_larger(SIZE_4K, SIZE_2M);
    double_hit_larger(SIZE_64K, SIZE_2M);
    double_hit_larger(SIZE_2M, SIZE_1G);
    double_hit_smaller(SIZE_64K);
    double_hit_smaller(SIZE_4K);
    $display("double_hit: stale 4 KiB, 64 KiB and 2 MiB entries in the cycle of a response");
  endtask

  // The hint at the end of a large page asks for the page after it, not for VA plus the size
  task automatic hint_after(input zt_size_e size);
    zt_vpn_t base;
    zt_vpn_t next;
    int unsigned hints;
    flush();
    forget();
    base = POINT & tb_world::world_mask(size);
    next = base + (zt_vpn_t'(1) << size_bits(size));
    tb_world::world_map(WORLD_HOST, base, size, PPN_OLD, 1'b1);
    tb_world::world_map(WORLD_HOST, next, SIZE_4K, PPN_NEW, 1'b1);
    tb_world::world_map(WORLD_HOST, next + 1, SIZE_4K, PPN_NEW + 44'h1, 1'b1);
    fetch(page_va(base, 12'h100));
    drain(100);
    hints = hint_requests;
    fetch(page_va(base, 12'hfc0));
    ticks(6);
    if (hint_requests != hints) fail($sformatf("hint at the end of the first 4 KiB of a %s page",
                                               size.name()));
    fetch(page_va(next - 1, 12'hfd0));
    expect_kind(0, RSP_HIT, $sformatf("fetch at the end of a %s page", size.name()));
    ticks(6);
    if (hint_requests != hints + 1) fail($sformatf("no hint at the end of a %s page", size.name()));
    else if (hint_vpn != next) begin
      fail($sformatf("hint at the end of a %s page for vpn %h, expected %h", size.name(), hint_vpn,
                     next));
    end
    drain(100);
    fetch(page_va(next, 12'h80));
    expect_kind(0, RSP_HIT, "4 KiB page after the large page, filled by the hint");
    drain(100);
    $display("hint_napot: the hint at the end of a %s page asked for vpn %h", size.name(), next);
    forget();
  endtask

  task automatic test_hint_napot();
    hint_after(SIZE_64K);
    hint_after(SIZE_2M);
  endtask

  // Fences match ITLB entries at their VS leaf size
  task automatic test_napot_fence();
    zt_size_e vs_sizes[2] = '{SIZE_2M, SIZE_64K};
    foreach (vs_sizes[i]) begin
      zt_vpn_t gpn;
      flush();
      forget();
      gpn = 38'h12_0000 | (POINT & ~tb_world::world_mask(vs_sizes[i]));
      tb_world::world_map(WORLD_VS, POINT, vs_sizes[i], 44'h12_0000, 1'b1);
      tb_world::world_map(WORLD_G, gpn, vs_sizes[i] == SIZE_2M ? SIZE_64K : SIZE_4K, PPN_OLD, 1'b1);
      set_req(0, page_va(POINT, 12'h100), ACC_FETCH, 1'b1, PRIV_S);
      tick();
      drain(100);
      set_req(0, page_va(POINT, 12'h108), ACC_FETCH, 1'b1, PRIV_S);
      tick();
      expect_kind(0, RSP_HIT, "fractured entry before the fence");
      forget();
      tb_world::world_map(WORLD_VS, POINT, vs_sizes[i], 44'h12_0000, 1'b1);
      tb_world::world_map(WORLD_G, gpn, vs_sizes[i] == SIZE_2M ? SIZE_64K : SIZE_4K, PPN_NEW, 1'b1);
      fence.inval = 1'b1;
      fence.fence = '0;
      fence.fence.kind = FENCE_HFENCE_VVMA;
      fence.fence.vmid = ctx.hgatp.vmid;
      fence.fence.has_addr = 1'b1;
      fence.fence.addr = page_va(POINT ^ (vs_sizes[i] == SIZE_2M ? 38'h10 : 38'h1), 12'h0);
      tick();
      set_req(0, page_va(POINT, 12'h110), ACC_FETCH, 1'b1, PRIV_S);
      tick();
      expect_kind(0, RSP_MISS, $sformatf("fractured entry under a %s VS leaf after a fence at another piece",
                                         vs_sizes[i].name()));
      drain(100);
    end
    forget();
    $display("napot_fence: fractured entries under 2 MiB and 64 KiB VS leaves fenced at another piece");
  endtask

  `include "../dtlb/tb_plru.svh"

  // Pages of the no-fill tests: two held 4 KiB pages inside a 2 MiB page that the L2 answers
  // later, with the same host pages in both mappings
  localparam zt_vpn_t NOFILL_REGION = 38'h2c_0000;

  function automatic zt_ppn_t nofill_ppn(input zt_vpn_t vpn);
    return PPN_OLD | zt_ppn_t'(vpn & 38'h1ff);
  endfunction

  task automatic nofill_hold(input zt_vpn_t first, input zt_vpn_t second);
    flush();
    forget();
    tb_world::world_map(WORLD_HOST, first, SIZE_4K, nofill_ppn(first), 1'b1);
    tb_world::world_map(WORLD_HOST, second, SIZE_4K, nofill_ppn(second), 1'b1);
    fetch(page_va(first, 12'h100));
    drain(100);
    fetch(page_va(second, 12'h100));
    drain(100);
    fetch(page_va(first, 12'h108));
    expect_kind(0, RSP_HIT, "first held page");
    fetch(page_va(second, 12'h108));
    expect_kind(0, RSP_HIT, "second held page");

    // promote the region to one 2 MiB page without a fence
    forget();
    tb_world::world_map(WORLD_HOST, NOFILL_REGION, SIZE_2M, PPN_OLD, 1'b1);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
  endtask

  // Start a fence over ASID 1 while the tag waits in the L2. With no_fill clear the L2 answers
  // as if the fence had reached it only after the walk, so the L1 alone drops the answer.
  task automatic nofill_fence(input zt_mq_tag_t tag, input bit no_fill);
    while (find_l2(tag) < 0) tick();
    fence.start = 1'b1;
    fence.fence = '0;
    fence.fence.kind = FENCE_SFENCE_VMA;
    fence.fence.has_asid = 1'b1;
    fence.fence.asid = 16'd1;
    tick();
    if (!l2_queue[find_l2(tag)].covered) fail("the fence did not cover the waiting miss");
    l2_queue[find_l2(tag)].covered = no_fill;
    l2_send(find_l2(tag), 1'b0);
  endtask

  // An L2 answer marked nofill is not stored and leaves the held entries that it overlaps
  // in the hits of its cycle. An answer without nofill that the L1 drops because a fence
  // covers its miss still leaves them out.
  task automatic test_nofill();
    zt_vpn_t first;
    zt_vpn_t second;
    zt_vpn_t missing;
    first = NOFILL_REGION | 38'h40;
    second = NOFILL_REGION | 38'h90;
    missing = NOFILL_REGION | 38'h120;

    // answer of a killed demand walk
    nofill_hold(first, second);
    fetch(page_va(missing, 12'h100));
    expect_kind(0, RSP_MISS, "fetch in the 2 MiB page");
    nofill_fence(3'd0, 1'b1);
    fetch(page_va(first, 12'h110));
    expect_kind(0, RSP_HIT, "held page in the cycle of an overlapping nofill demand answer");
    fetch(page_va(second, 12'h110));
    expect_kind(0, RSP_HIT, "held page after an overlapping nofill demand answer");
    l2_auto = 1'b1;
    drain(100);
    fetch(page_va(missing, 12'h110));
    expect_kind(0, RSP_MISS, "page of the nofill answer");
    drain(100);
    $display("nofill: held 4 KiB pages hit as a nofill 2 MiB demand answer arrived");

    // answer of a killed next-page hint
    nofill_hold(first, second);
    fetch(page_va(first, 12'hfc8));
    expect_kind(0, RSP_HIT, "fetch at the end of a held page");
    while (find_l2(3'd1) < 0) tick();
    if (hint_vpn != first + 1) fail($sformatf("hint for vpn %h, expected %h", hint_vpn, first + 1));
    nofill_fence(3'd1, 1'b1);
    fetch(page_va(first, 12'h120));
    expect_kind(0, RSP_HIT, "held page in the cycle of an overlapping nofill hint answer");
    fetch(page_va(second, 12'h120));
    expect_kind(0, RSP_HIT, "other held page after an overlapping nofill hint answer");
    l2_auto = 1'b1;
    drain(100);
    $display("nofill: held 4 KiB pages hit as a nofill 2 MiB hint answer arrived");

    // answer without nofill that the L1 drops
    nofill_hold(first, second);
    fetch(page_va(missing, 12'h100));
    expect_kind(0, RSP_MISS, "fetch in the 2 MiB page");
    nofill_fence(3'd0, 1'b0);
    fetch(page_va(first, 12'h130));
    if (last_rsp[0].kind == RSP_HIT) begin
      fail("held page hit in the cycle of an overlapping answer that a fence made the L1 drop");
    end
    l2_auto = 1'b1;
    drain(100);
    fetch(page_va(missing, 12'h130));
    expect_kind(0, RSP_MISS, "page of the dropped answer");
    drain(100);
    forget();
    $display("nofill: a held page was left out as an answer that the L1 dropped arrived");
  endtask

  // A fetch merged into a sent hint is told to the L2. An A-clear answer that the L2 decided
  // before the notice reached it sends the entry again as a demand miss with update on, and is
  // returned to the fetch with update off.
  task automatic hint_merge_late(input bit adue);
    logic [VA_W-1:0] va;
    int index;
    int unsigned notices;
    int unsigned responses;
    zt_l2_rsp_t r;
    ctx.menv_adue = adue;
    va = find_code(adue ? zt_vpn_t'(38'h10100) : zt_vpn_t'(38'h14100), 1'b1);
    fetch(va);
    drain(100);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    fetch(va + 64'hfe0);
    ticks(4);
    if (find_l2(3'd1) < 0 || !l2_queue[find_l2(3'd1)].req.hint) fail("no hint request");
    notices = merge_notices;
    fetch(va + 64'h1010);
    expect_kind(0, RSP_MISS, "fetch of the hinted page");
    if (last_rsp[0].tag != 3'd1) fail("fetch did not merge into the hint");
    ticks(3);
    if (merge_notices != notices + 1) fail("merge into a sent hint not told to the L2");

    // answer the hint with the end of its walk at a leaf with A clear
    index = find_l2(3'd1);
    r = build_rsp(index, 1'b0);
    r.fault = '0;
    r.fault.exc = EXC_PAGE;
    r.fault.reason = RSN_A_CLEAR;
    if (!adue) foreach (waiters[1][i]) waiters[1][i] = '{tag: 3'd1, fault: r.fault, default: '0};
    l2_rsp = r;
    l2_queue.delete(index);
    l2_responses++;
    responses = miss_responses;
    ticks(8);
    if (adue) begin
      if (miss_responses != responses) fail("A-clear answer of the hint returned to the fetch");
      index = find_l2(3'd1);
      if (index < 0) fail("merged hint not sent again after an A-clear answer");
      else if (l2_queue[index].req.hint) fail("merged hint sent again as a hint");
      if (merge_notices != notices + 1) fail("second merge notice for one fetch");
    end else if (miss_responses != responses + 1) begin
      fail("A-clear answer with update off not returned to the fetch");
    end
    l2_auto = 1'b1;
    drain(100);
    if (adue) begin
      fetch(va + 64'h1000);
      expect_kind(0, RSP_HIT, "hinted page after the walk sent again");
    end
    ctx.menv_adue = 1'b0;
    ticks(2);
    $display("hint_merge_late: update %0s, merged hint answered A clear %0s", adue ? "on" : "off",
             adue ? "was sent again" : "faulted the fetch");
  endtask

  // A fetch that merges while the hint waits at the L2 port turns the request into a demand one
  task automatic hint_merge_unsent();
    logic [VA_W-1:0] va;
    int index;
    int unsigned notices;
    ctx.menv_adue = 1'b1;
    va = find_code(zt_vpn_t'(38'h18100), 1'b1);
    fetch(va);
    drain(100);
    l2_auto = 1'b0;
    l2_ready_pct = 0;
    fetch(va + 64'hfe0);
    ticks(4);
    if (!l2_req.valid || !l2_req.hint) fail("hint not waiting at the L2 port");
    notices = merge_notices;
    fetch(va + 64'h1010);
    expect_kind(0, RSP_MISS, "fetch of the hinted page");
    if (last_rsp[0].tag != 3'd1) fail("fetch did not merge into the hint");
    ticks(2);
    if (l2_req.hint) fail("waiting hint request kept its hint flag after a merge");
    l2_ready_pct = 100;
    ticks(3);
    index = find_l2(3'd1);
    if (index < 0) fail("merged hint request not taken");
    else if (l2_queue[index].req.hint) fail("merged hint request taken as a hint");
    if (merge_notices != notices + 1) fail("merge into a sent hint not told to the L2");
    l2_auto = 1'b1;
    l2_ready_pct = 80;
    drain(100);
    ctx.menv_adue = 1'b0;
    ticks(2);
    $display("hint_merge_unsent: a waiting hint request was sent as a demand miss");
  endtask

  // A fetch in the cycle of the hint's answer takes the demand entry, and the A-clear answer
  // drops the hint without a miss response
  task automatic hint_merge_answer_cycle();
    logic [VA_W-1:0] va;
    int index;
    int unsigned responses;
    zt_l2_rsp_t r;
    ctx.menv_adue = 1'b1;
    va = find_code(zt_vpn_t'(38'h1c100), 1'b1);
    fetch(va);
    drain(100);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    fetch(va + 64'hfe0);
    ticks(4);
    index = find_l2(3'd1);
    if (index < 0) fail("no hint request");
    r = build_rsp(index, 1'b0);
    r.fault = '0;
    r.fault.exc = EXC_PAGE;
    r.fault.reason = RSN_A_CLEAR;
    l2_rsp = r;
    l2_queue.delete(index);
    l2_responses++;
    responses = miss_responses;
    fetch(va + 64'h1010);
    expect_kind(0, RSP_MISS, "fetch of the hinted page in the cycle of the hint's answer");
    if (last_rsp[0].tag != 3'd0) fail("fetch merged into a hint in the cycle of its answer");
    ticks(4);
    if (miss_responses != responses) fail("miss response in the cycle after the hint's answer");
    if (find_l2(3'd0) < 0) fail("fetch in the cycle of the hint's answer not sent to the L2");
    l2_auto = 1'b1;
    drain(100);
    ctx.menv_adue = 1'b0;
    ticks(2);
    $display("hint_merge_late: a fetch in the cycle of the hint's answer took the demand entry");
  endtask

  // A fence that covers a sent hint closes it, so a later fetch of the page takes the demand
  // entry and no merge is told to the L2
  task automatic hint_merge_after_fence();
    logic [VA_W-1:0] va;
    int unsigned notices;
    ctx.menv_adue = 1'b1;
    va = find_code(zt_vpn_t'(38'h20100), 1'b1);
    fetch(va);
    drain(100);
    l2_auto = 1'b0;
    l2_ready_pct = 100;
    fetch(va + 64'hfe0);
    ticks(4);
    if (find_l2(3'd1) < 0) fail("no hint request");
    notices = merge_notices;
    fence.inval = 1'b1;
    fence.start = 1'b1;
    fence.fence.kind = FENCE_SFENCE_VMA;
    tick();
    fetch(va + 64'h1010);
    expect_kind(0, RSP_MISS, "fetch of the hinted page after a fence");
    if (last_rsp[0].tag != 3'd0) fail("fetch merged into a hint that a fence covered");
    ticks(3);
    if (merge_notices != notices) fail("merge notice for a hint that a fence covered");
    l2_auto = 1'b1;
    drain(100);
    ctx.menv_adue = 1'b0;
    ticks(2);
    $display("hint_merge_late: a fetch after a fence that covered the hint took the demand entry");
  endtask

  task automatic test_hint_merge_late();
    hint_merge_late(1'b1);
    hint_merge_late(1'b0);
    hint_merge_unsent();
    hint_merge_answer_cycle();
    hint_merge_after_fence();
  endtask

  task automatic run_test(input string name);
    case (name)
      "hint_merge_late": test_hint_merge_late();
      "hint": test_hint();
      "hint_fault": test_hint_fault();
      "hint_merge": test_hint_merge();
      "fill_bypass": test_fill_bypass();
      "retention": test_retention();
      "napot_hits": test_napot_hits();
      "double_hit": test_double_hit();
      "hint_napot": test_hint_napot();
      "napot_fence": test_napot_fence();
      "replace": test_replace();
      "nofill": test_nofill();
      "random": test_random(40000);
      "random_adue": begin
        random_adue = 1'b1;
        ctx.menv_adue = 1'b1;
        ctx.henv_adue = 1'b1;
        test_random(40000);
      end
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
