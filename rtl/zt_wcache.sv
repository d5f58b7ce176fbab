// Walk caches

module zt_wcache
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter int unsigned VS_ENTRIES    = WC_VS_ENTRIES,
    parameter int unsigned GNODE_ENTRIES = WC_GNODE_ENTRIES,
    parameter int unsigned GLEAF_ENTRIES = WC_GLEAF_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // The key of a lookup, or of a fill in its first cycle; lookups answer in the next cycle
    input  wc_vs_key_t    vs_compare_key,
    input  wc_g_key_t     g_compare_key,
    input  logic          vs_lookup_valid,
    output wc_vs_result_t vs_result,
    input  logic          g_lookup_valid,
    output wc_g_result_t  g_result,

    // fills, written in the next cycle unless cancelled then
    input logic            vs_fill_valid,
    input wc_vs_entry_t    vs_fill,
    input logic            gnode_fill_valid,
    input wc_gnode_entry_t gnode_fill,
    input logic            gleaf_fill_valid,
    input wc_gleaf_entry_t gleaf_fill,
    input logic            fill_cancel,

    // invalidation by fence filter
    input zt_fence_req_t fence
);

  localparam int unsigned VS_INDEX_W = $clog2(VS_ENTRIES);
  localparam int unsigned GNODE_INDEX_W = $clog2(GNODE_ENTRIES);
  localparam int unsigned GLEAF_INDEX_W = $clog2(GLEAF_ENTRIES);
  localparam int unsigned LEVELS = 4;

  // VPN prefix bits above the index of the table below a pointer at this level
  function automatic logic [VS_PREFIX_W-1:0] vs_mask(input logic [1:0] level);
    return {VS_PREFIX_W{1'b1}} << (LEVEL_BITS * (int'(level) - 1));
  endfunction

  function automatic logic [G_PREFIX_W-1:0] g_mask(input logic [1:0] level);
    return {G_PREFIX_W{1'b1}} << (LEVEL_BITS * (int'(level) - 1));
  endfunction

  function automatic logic vs_match(input wc_vs_entry_t entry, input wc_vs_key_t key);
    return (entry.virt == key.virt) && (!key.virt || (entry.vmid == key.vmid)) &&
        (entry.glob || key.any_asid || (entry.asid == key.asid)) &&
        (entry.g_bare == key.g_bare) && (entry.sv48 == key.sv48) &&
        (((entry.prefix ^ key.prefix) & vs_mask(entry.level)) == '0);
  endfunction

  function automatic logic gnode_match(input wc_gnode_entry_t entry, input wc_g_key_t key);
    return (entry.vmid == key.vmid) && (entry.sv48 == key.sv48) &&
        (((entry.prefix ^ key.vpn[VPN_W-1:LEVEL_BITS]) & g_mask(entry.level)) == '0);
  endfunction

  function automatic logic gleaf_match(input wc_gleaf_entry_t entry, input wc_g_key_t key);
    return (entry.vmid == key.vmid) && (entry.sv48 == key.sv48) &&
        (((entry.vpn ^ key.vpn) & zt_size_mask(entry.size) & zt_size_mask(key.size)) == '0) &&
        (!key.write || entry.perm.d);
  endfunction

  // Fence coverage of each kind of entry; an address fence spares no non-leaf entry
  function automatic logic vs_fenced(input zt_fence_t filter, input wc_vs_entry_t entry);
    logic asid_ok;
    asid_ok = !filter.has_asid || (!entry.glob && (entry.asid == filter.asid));
    unique case (filter.kind)
      FENCE_SFENCE_VMA: return !entry.virt && asid_ok;
      FENCE_HFENCE_VVMA: return entry.virt && (entry.vmid == filter.vmid) && asid_ok;
      FENCE_HFENCE_GVMA: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic g_fenced(input zt_fence_t filter, input zt_vmid_t vmid);
    unique case (filter.kind)
      FENCE_HFENCE_GVMA: return !filter.has_vmid || (vmid == filter.vmid);
      FENCE_FLUSH_ALL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic gleaf_fenced(input zt_fence_t filter, input wc_gleaf_entry_t entry);
    zt_vpn_t mask;
    mask = zt_size_mask(entry.size);
    if (filter.kind != FENCE_HFENCE_GVMA) return g_fenced(filter, entry.vmid);
    return g_fenced(
        filter, entry.vmid
    ) && (!filter.has_addr || (((entry.vpn ^ zt_va_vpn(
        filter.addr
    )) & mask) == '0));
  endfunction

  // Entries
  logic            [   VS_ENTRIES-1:0]                    vs_valid_q;
  logic            [   VS_ENTRIES-1:0]                    vs_valid_d;
  wc_vs_entry_t    [   VS_ENTRIES-1:0]                    vs_entry_q;
  logic            [GNODE_ENTRIES-1:0]                    gnode_valid_q;
  logic            [GNODE_ENTRIES-1:0]                    gnode_valid_d;
  wc_gnode_entry_t [GNODE_ENTRIES-1:0]                    gnode_entry_q;
  logic            [GLEAF_ENTRIES-1:0]                    gleaf_valid_q;
  logic            [GLEAF_ENTRIES-1:0]                    gleaf_valid_d;
  wc_gleaf_entry_t [GLEAF_ENTRIES-1:0]                    gleaf_entry_q;

  // First cycle: compare keys
  logic            [   VS_ENTRIES-1:0]                    vs_match_now;
  logic            [GNODE_ENTRIES-1:0]                    gnode_match_now;
  logic            [GLEAF_ENTRIES-1:0]                    gleaf_match_now;
  logic                                                   vs_fill_match;
  logic                                                   gnode_fill_match;
  logic                                                   gleaf_fill_match;
  logic            [   VS_ENTRIES-1:0][              1:0] vs_level_next;
  logic            [       LEVELS-1:0][   VS_ENTRIES-1:0] vs_level_hit;
  logic                                                   vs_hit_d;
  logic            [              1:0]                    vs_level_d;

  // Second cycle: registered matches, fills and selection
  logic                                                   g_lookup_q;
  logic            [   VS_ENTRIES-1:0]                    vs_match_q;
  logic            [GNODE_ENTRIES-1:0]                    gnode_match_q;
  logic            [GLEAF_ENTRIES-1:0]                    gleaf_match_q;
  logic                                                   vs_fill_q;
  logic                                                   gnode_fill_q;
  logic                                                   gleaf_fill_q;
  wc_vs_entry_t                                           vs_fill_entry_q;
  wc_gnode_entry_t                                        gnode_fill_entry_q;
  wc_gleaf_entry_t                                        gleaf_fill_entry_q;
  logic                                                   vs_hit_q;
  logic            [              1:0]                    vs_level_q;

  logic            [   VS_ENTRIES-1:0]                    vs_select;
  logic            [       LEVELS-1:0][GNODE_ENTRIES-1:0] gnode_level_hit;
  logic            [GNODE_ENTRIES-1:0]                    gnode_select;
  logic            [GLEAF_ENTRIES-1:0]                    gleaf_select;

  logic            [   VS_ENTRIES-1:0]                    vs_write;
  logic            [GNODE_ENTRIES-1:0]                    gnode_write;
  logic            [GLEAF_ENTRIES-1:0]                    gleaf_write;
  logic            [   VS_ENTRIES-1:0]                    vs_overlap;
  logic            [GNODE_ENTRIES-1:0]                    gnode_overlap;
  logic            [GLEAF_ENTRIES-1:0]                    gleaf_overlap;
  logic            [   VS_INDEX_W-1:0]                    vs_victim;
  logic            [GNODE_INDEX_W-1:0]                    gnode_victim;
  logic            [GLEAF_INDEX_W-1:0]                    gleaf_victim;
  logic            [GLEAF_INDEX_W-1:0]                    gleaf_victim_q;
  logic                                                   gleaf_victim_taken;
  logic            [              1:0][   VS_ENTRIES-1:0] vs_touch_q;
  logic            [              1:0][GNODE_ENTRIES-1:0] gnode_touch_q;
  logic            [              1:0][GLEAF_ENTRIES-1:0] gleaf_touch_q;

  // Match the next contents of each entry, so that an entry written or invalidated at this
  // edge answers with what it will hold. The entry being written is compared once, on the side.
  always_comb begin
    vs_fill_match = vs_match(vs_fill_entry_q, vs_compare_key);
    gnode_fill_match = gnode_match(gnode_fill_entry_q, g_compare_key);
    gleaf_fill_match = gleaf_match(gleaf_fill_entry_q, g_compare_key);
    for (int e = 0; e < VS_ENTRIES; e++) begin
      vs_match_now[e] = vs_valid_d[e] &&
          (vs_write[e] ? vs_fill_match : vs_match(vs_entry_q[e], vs_compare_key));
    end
    for (int e = 0; e < GNODE_ENTRIES; e++) begin
      gnode_match_now[e] = gnode_valid_d[e] &&
          (gnode_write[e] ? gnode_fill_match : gnode_match(gnode_entry_q[e], g_compare_key));
    end
    for (int e = 0; e < GLEAF_ENTRIES; e++) begin
      gleaf_match_now[e] = gleaf_valid_d[e] &&
          (gleaf_write[e] ? gleaf_fill_match : gleaf_match(gleaf_entry_q[e], g_compare_key));
    end
  end

  // Find the deepest first-stage level that hits a cycle ahead of the read, from the same next
  // contents, so that the read selects by a registered level and not by a search of the matches
  always_comb begin
    for (int e = 0; e < VS_ENTRIES; e++) begin
      vs_level_next[e] = vs_write[e] ? vs_fill_entry_q.level : vs_entry_q[e].level;
    end
    for (int l = 0; l < LEVELS; l++) begin
      for (int e = 0; e < VS_ENTRIES; e++) begin
        vs_level_hit[l][e] = vs_match_now[e] && (vs_level_next[e] == 2'(l));
      end
    end
    vs_hit_d = 1'b0;
    vs_level_d = '0;
    for (int l = LEVELS - 1; l >= 1; l--) begin
      if (|vs_level_hit[l]) begin
        vs_hit_d = 1'b1;
        vs_level_d = 2'(l);
      end
    end
    if (!vs_lookup_valid || vs_fill_valid) begin
      vs_hit_d = 1'b0;
      vs_level_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vs_hit_q   <= 1'b0;
      vs_level_q <= '0;
    end else begin
      vs_hit_q   <= vs_hit_d;
      vs_level_q <= vs_level_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_lookup_q   <= 1'b0;
      vs_fill_q    <= 1'b0;
      gnode_fill_q <= 1'b0;
      gleaf_fill_q <= 1'b0;
    end else begin
      g_lookup_q   <= g_lookup_valid && !gnode_fill_valid && !gleaf_fill_valid;
      vs_fill_q    <= vs_fill_valid;
      gnode_fill_q <= gnode_fill_valid;
      gleaf_fill_q <= gleaf_fill_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vs_match_q    <= '0;
      gnode_match_q <= '0;
      gleaf_match_q <= '0;
    end else begin
      vs_match_q    <= vs_match_now;
      gnode_match_q <= gnode_match_now;
      gleaf_match_q <= gleaf_match_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vs_fill_entry_q <= '0;
    else if (vs_fill_valid) vs_fill_entry_q <= vs_fill;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gnode_fill_entry_q <= '0;
    else if (gnode_fill_valid) gnode_fill_entry_q <= gnode_fill;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gleaf_fill_entry_q <= '0;
    else if (gleaf_fill_valid) gleaf_fill_entry_q <= gleaf_fill;
  end

  // Select the first-stage entries that match at the registered level, and pick the deepest
  // G-stage level that hits
  always_comb begin
    for (int e = 0; e < VS_ENTRIES; e++) begin
      vs_select[e] = vs_hit_q && vs_match_q[e] && (vs_entry_q[e].level == vs_level_q);
    end
    for (int l = 0; l < LEVELS; l++) begin
      for (int e = 0; e < GNODE_ENTRIES; e++) begin
        gnode_level_hit[l][e] = gnode_match_q[e] && (gnode_entry_q[e].level == 2'(l));
      end
    end
    gnode_select = '0;
    for (int l = LEVELS - 1; l >= 1; l--) begin
      if (|gnode_level_hit[l]) gnode_select = gnode_level_hit[l];
    end
    if (!g_lookup_q) gnode_select = '0;
    gleaf_select = g_lookup_q ? gleaf_match_q : '0;
  end

  // Read the selected entry with a one-hot OR
  always_comb begin
    vs_result = '0;
    vs_result.hit = vs_hit_q;
    vs_result.level = vs_level_q;
    for (int e = 0; e < VS_ENTRIES; e++) begin
      if (vs_select[e]) begin
        vs_result.ppn   = vs_result.ppn | vs_entry_q[e].ppn;
        vs_result.glob  = vs_result.glob | vs_entry_q[e].glob;
      end
    end
    g_result = '0;
    for (int e = 0; e < GNODE_ENTRIES; e++) begin
      if (gnode_select[e]) begin
        g_result.node_hit   = 1'b1;
        g_result.node_level = g_result.node_level | gnode_entry_q[e].level;
        g_result.node_ppn   = g_result.node_ppn | gnode_entry_q[e].ppn;
      end
    end
    for (int e = 0; e < GLEAF_ENTRIES; e++) begin
      if (gleaf_select[e]) begin
        g_result.leaf_hit  = 1'b1;
        g_result.leaf_size = zt_size_e'(g_result.leaf_size | gleaf_entry_q[e].size);
        g_result.leaf_ppn  = g_result.leaf_ppn | gleaf_entry_q[e].ppn;
        g_result.leaf_perm = g_result.leaf_perm | gleaf_entry_q[e].perm;
        g_result.leaf_pbmt = g_result.leaf_pbmt | gleaf_entry_q[e].pbmt;
      end
    end
  end

  // Find the entries a fill overlaps, which it overwrites or drops
  always_comb begin
    for (int e = 0; e < VS_ENTRIES; e++) begin
      vs_overlap[e] = vs_match_q[e] && (vs_entry_q[e].level == vs_fill_entry_q.level);
    end
    for (int e = 0; e < GNODE_ENTRIES; e++) begin
      gnode_overlap[e] = gnode_match_q[e] && (gnode_entry_q[e].level == gnode_fill_entry_q.level);
    end
    gleaf_overlap = gleaf_match_q;
  end

  // Store entries, each fill over the entry that holds its key, an invalid entry or the
  // pseudo-LRU victim
  zt_wcache_store #(
      .ENTRIES(VS_ENTRIES),
      .entry_t(wc_vs_entry_t)
  ) u_vs_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill      (vs_fill_q && !fill_cancel),
      .fill_entry(vs_fill_entry_q),
      .overlap   (vs_overlap),
      .valid     (vs_valid_q),
      .victim    (vs_victim),
      .write     (vs_write),
      .entry_q   (vs_entry_q)
  );

  zt_wcache_store #(
      .ENTRIES(GNODE_ENTRIES),
      .entry_t(wc_gnode_entry_t)
  ) u_gnode_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill      (gnode_fill_q && !fill_cancel),
      .fill_entry(gnode_fill_entry_q),
      .overlap   (gnode_overlap),
      .valid     (gnode_valid_q),
      .victim    (gnode_victim),
      .write     (gnode_write),
      .entry_q   (gnode_entry_q)
  );

  zt_wcache_store #(
      .ENTRIES(GLEAF_ENTRIES),
      .entry_t(wc_gleaf_entry_t)
  ) u_gleaf_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill      (gleaf_fill_q && !fill_cancel),
      .fill_entry(gleaf_fill_entry_q),
      .overlap   (gleaf_overlap),
      .valid     (gleaf_valid_q),
      .victim    (gleaf_victim_q),
      .write     (gleaf_write),
      .entry_q   (gleaf_entry_q)
  );

  // Update valid bits; a fill wins over a fence in the same cycle. A fence that covers the
  // fill's walk kills it and so cancels the fill, and an address fence that leaves the walk
  // running orders only leaf PTEs, which these caches never hold.
  always_comb begin
    for (int e = 0; e < VS_ENTRIES; e++) begin
      vs_valid_d[e] = vs_valid_q[e] && !(fence.valid && vs_fenced(fence.fence, vs_entry_q[e])) &&
          !(vs_fill_q && !fill_cancel && vs_overlap[e]);
    end
    for (int e = 0; e < GNODE_ENTRIES; e++) begin
      gnode_valid_d[e] = gnode_valid_q[e] &&
          !(fence.valid && g_fenced(fence.fence, gnode_entry_q[e].vmid)) &&
          !(gnode_fill_q && !fill_cancel && gnode_overlap[e]);
    end
    for (int e = 0; e < GLEAF_ENTRIES; e++) begin
      gleaf_valid_d[e] = gleaf_valid_q[e] &&
          !(fence.valid && gleaf_fenced(fence.fence, gleaf_entry_q[e])) &&
          !(gleaf_fill_q && !fill_cancel && gleaf_overlap[e]);
    end
    vs_valid_d = vs_valid_d | vs_write;
    gnode_valid_d = gnode_valid_d | gnode_write;
    gleaf_valid_d = gleaf_valid_d | gleaf_write;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vs_valid_q <= '0;
      gnode_valid_q <= '0;
      gleaf_valid_q <= '0;
    end else begin
      vs_valid_q <= vs_valid_d;
      gnode_valid_q <= gnode_valid_d;
      gleaf_valid_q <= gleaf_valid_d;
    end
  end

  // Replacement follows hits and fills, one cycle late to keep the victim off the fill path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vs_touch_q <= '0;
      gnode_touch_q <= '0;
      gleaf_touch_q <= '0;
    end else begin
      vs_touch_q <= {vs_write, vs_select};
      gnode_touch_q <= {gnode_write, gnode_select};
      gleaf_touch_q <= {gleaf_write, gleaf_select};
    end
  end

  zt_l1_plru #(
      .ENTRIES(VS_ENTRIES),
      .TOUCHES(2)
  ) u_vs_plru (
      .clk       (clk),
      .ret_rst_n (rst_n),
      .ret_hold  (1'b0),
      .touch     (vs_touch_q),
      .late_index('0),
      .late_valid(1'b0),
      .victim    (vs_victim)
  );

  zt_l1_plru #(
      .ENTRIES(GNODE_ENTRIES),
      .TOUCHES(2)
  ) u_gnode_plru (
      .clk       (clk),
      .ret_rst_n (rst_n),
      .ret_hold  (1'b0),
      .touch     (gnode_touch_q),
      .late_index('0),
      .late_valid(1'b0),
      .victim    (gnode_victim)
  );

  // Register the G leaf victim, so that a fill never waits on this cycle's touch
  // The victim that a fill takes is touched in the same cycle, so a fill in the next cycle takes
  // another one. An entry that a fill wrote as a match or a free slot reaches the tree a cycle
  // later, and a fill in the next cycle can take it as the victim, which loses that entry and
  // nothing more.
  assign gleaf_victim_taken = gleaf_fill_q && !fill_cancel && !(|gleaf_overlap) &&
      (&gleaf_valid_q);

  zt_l1_plru #(
      .ENTRIES(GLEAF_ENTRIES),
      .TOUCHES(2)
  ) u_gleaf_plru (
      .clk       (clk),
      .ret_rst_n (rst_n),
      .ret_hold  (1'b0),
      .touch     (gleaf_touch_q),
      .late_index(gleaf_victim_q),
      .late_valid(gleaf_victim_taken),
      .victim    (gleaf_victim)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gleaf_victim_q <= '0;
    else gleaf_victim_q <= gleaf_victim;
  end

endmodule
