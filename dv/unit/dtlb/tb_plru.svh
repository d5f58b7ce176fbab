// Tree pseudo-LRU model of an L1

  // Node n has the children 2n and 2n+1, and entry e is the leaf ENTRIES + e, so the leaves lie
  // in entry order. A node's bit is 1 when the victim lies in its right half.
  bit plru_right[ENTRIES];

  function automatic void plru_touch(input int unsigned entry);
    int unsigned node;
    node = ENTRIES + entry;
    while (node > 1) begin
      plru_right[node / 2] = (node % 2 == 0);
      node = node / 2;
    end
  endfunction

  function automatic int unsigned plru_victim();
    int unsigned node;
    node = 1;
    while (node < ENTRIES) node = 2 * node + int'(plru_right[node]);
    return node - ENTRIES;
  endfunction

  // Pages of the replacement tests: 4 KiB pages in a region of their own, with the same host
  // page offset, that load, store and fetch in S mode
  localparam zt_vpn_t PLRU_REGION = 38'h31_0000;

  function automatic zt_vpn_t plru_page(input int unsigned n);
    return PLRU_REGION + zt_vpn_t'(n * 19);
  endfunction

  function automatic void plru_map(input int unsigned n);
    tb_world::world_map(WORLD_HOST, plru_page(n), SIZE_4K, 44'h51_0000 + zt_ppn_t'(n), 1'b1);
  endfunction

  // Random order of the entries
  function automatic void plru_shuffle(output int unsigned order[ENTRIES]);
    for (int unsigned e = 0; e < ENTRIES; e++) order[e] = e;
    for (int unsigned e = ENTRIES - 1; e > 0; e--) begin
      int unsigned pick;
      int unsigned held;
      pick = $urandom_range(0, e);
      held = order[e];
      order[e] = order[pick];
      order[pick] = held;
    end
  endfunction

  // Fill a full L1 after touching every entry in a random order, up to one touch a port each
  // cycle, and check that the fill replaced the tree's victim. The touches end at least five
  // cycles before the fill arrives, so that the tree has taken every hit when the fill chooses.
  task automatic test_replace();
    zt_access_e access;
    int unsigned held[ENTRIES];
    int unsigned victims[ENTRIES];
    int unsigned next_page;
    int unsigned rounds;
    int unsigned distinct;
    if ((ENTRIES & (ENTRIES - 1)) != 0) begin
      $fatal(1, "replace: the tree model needs a power-of-two entry count, not %0d", ENTRIES);
    end
    access = (PORTS == 1) ? ACC_FETCH : ACC_LOAD;
    flush();
    l2_ready_pct = 100;

    // Fill every entry from empty
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      plru_map(e);
      set_req(e % PORTS, page_va(plru_page(e), 12'h100), access, 1'b0, PRIV_S);
      tick();
      drain(200);
      held[e] = e;
      victims[e] = 0;
    end
    next_page = ENTRIES;
    rounds = 2 * ENTRIES + 16;
    $display("replace: %0d entries full, %0d rounds", ENTRIES, rounds);

    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned order[ENTRIES];
      int unsigned touched;
      int unsigned miss_after;
      int unsigned victim;
      bit miss_sent;
      zt_mq_tag_t tag;
      plru_shuffle(order);
      plru_map(next_page);
      l2_auto = 1'b0;
      touched = 0;
      miss_sent = 1'b0;
      miss_after = $urandom_range(0, ENTRIES);

      // Touch every entry, with the miss of a new page among the touches
      while (touched < ENTRIES || !miss_sent) begin
        int unsigned ports[$];
        int signed entry_at[PORTS];
        int signed miss_port;
        for (int unsigned p = 0; p < PORTS; p++) begin
          ports.push_back(p);
          entry_at[p] = -1;
        end
        ports.shuffle();
        miss_port = -1;
        foreach (ports[i]) begin
          int unsigned p;
          p = ports[i];
          if (PORTS > 1 && $urandom_range(0, 99) < 15) continue;
          if (!miss_sent && touched >= miss_after) begin
            set_req(p, page_va(plru_page(next_page), 12'h180), access, 1'b0, PRIV_S);
            miss_port = p;
            miss_sent = 1'b1;
          end else if (touched < ENTRIES) begin
            entry_at[p] = order[touched];
            set_req(p, page_va(plru_page(held[order[touched]]), 12'(12'h200 + 8 * p)), access,
                    1'b0, PRIV_S);
            touched++;
          end
        end
        tick();
        for (int unsigned p = 0; p < PORTS; p++) begin
          if (entry_at[p] >= 0) begin
            expect_kind(p, RSP_HIT, $sformatf("round %0d, touch of entry %0d", r, entry_at[p]));
            plru_touch(entry_at[p]);
          end
        end
        if (miss_port >= 0) begin
          expect_kind(miss_port, RSP_MISS, $sformatf("round %0d, new page", r));
          tag = last_rsp[miss_port].tag;
        end
      end

      // Answer the miss after a quiet spell
      ticks(5);
      while (find_l2(tag) < 0) tick();
      l2_send(find_l2(tag), 1'b0);
      tick();
      l2_auto = 1'b1;
      drain(200);
      victim = plru_victim();
      victims[victim]++;

      // Every other entry still hits, and so does the new page
      begin
        int unsigned checked;
        int signed lost;
        checked = 0;
        lost = -1;
        while (checked < ENTRIES) begin
          int signed entry_at[PORTS];
          for (int unsigned p = 0; p < PORTS; p++) begin
            entry_at[p] = -1;
            if (checked == victim) checked++;
            if (checked < ENTRIES) begin
              entry_at[p] = checked;
              set_req(p, page_va(plru_page(held[checked]), 12'h300), access, 1'b0, PRIV_S);
              checked++;
            end
          end
          tick();
          for (int unsigned p = 0; p < PORTS; p++) begin
            if (entry_at[p] >= 0 && last_rsp[p].kind != RSP_HIT && lost < 0) lost = entry_at[p];
          end
        end
        set_req(0, page_va(plru_page(next_page), 12'h380), access, 1'b0, PRIV_S);
        tick();
        expect_kind(0, RSP_HIT, $sformatf("round %0d, new page after its fill", r));
        if (lost >= 0) begin
          fail($sformatf("round %0d: the fill replaced entry %0d (vpn %h), the tree's victim is entry %0d (vpn %h)",
                         r, lost, plru_page(held[lost]), victim, plru_page(held[victim])));
          drain(200);
          return;
        end
      end
      held[victim] = next_page;
      next_page++;
      drain(200);
    end

    distinct = 0;
    foreach (victims[e]) distinct += (victims[e] != 0);
    $display("replace: %0d fills replaced the tree's victim, %0d entries were victims", rounds,
             distinct);
    if (distinct < 4) fail($sformatf("replace: only %0d entries were victims", distinct));
  endtask
