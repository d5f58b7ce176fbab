// L1 TLB entry array

module zt_l1_array
  import zt_pkg::*;
#(
    parameter  int unsigned ENTRIES = 48,
    parameter  int unsigned PORTS   = 3,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic    clk,
    input logic    rst_n,
    input logic    ret_rst_n,
    input logic    ret_hold,
    input zt_ctx_t ctx,

    // lookups
    input  logic       [PORTS-1:0]      lookup_valid,
    input  zt_vpn_t    [PORTS-1:0]      lookup_vpn,
    input  logic       [PORTS-1:0]      lookup_virt,
    input  zt_vmid_t   [PORTS-1:0]      lookup_vmid,
    input  zt_asid_t   [PORTS-1:0]      lookup_asid,
    input  zt_regime_t [PORTS-1:0]      lookup_regime,
    input  zt_access_e [PORTS-1:0]      lookup_access,
    input  zt_priv_e   [PORTS-1:0]      lookup_priv,
    output logic       [PORTS-1:0]      lookup_hit,
    output zt_ppn_t    [PORTS-1:0]      lookup_ppn,
    output logic       [PORTS-1:0][1:0] lookup_pbmt,
    output zt_size_e   [PORTS-1:0]      lookup_size,
    output zt_check_t  [PORTS-1:0]      lookup_check,

    // presence probe, no permission check and no replacement update
    input  zt_vpn_t    probe_vpn,
    input  logic       probe_virt,
    input  zt_vmid_t   probe_vmid,
    input  zt_asid_t   probe_asid,
    input  zt_regime_t probe_regime,
    output logic       probe_hit,

    // fill and invalidate
    input logic      fill_valid,
    input zt_entry_t fill_entry,
    input logic      inval_valid,
    input zt_fence_t inval_fence
);

  localparam int unsigned CHECK_W = $bits(zt_check_t);

  // Host PPN mask of a page size
  function automatic zt_ppn_t ppn_mask(input zt_size_e size);
    return {{(PPN_W - VPN_W) {1'b1}}, zt_size_mask(size)};
  endfunction

  // Two tags that one lookup could match at once
  function automatic logic tags_overlap(input zt_etag_t a, input zt_etag_t b);
    logic same_space;
    same_space = (a.virt == b.virt) && (!a.virt || (a.vmid == b.vmid)) &&
        (a.s1_bare == b.s1_bare) && (a.g_bare == b.g_bare) &&
        (a.glob || b.glob || (a.asid == b.asid));
    return same_space && (((a.vpn ^ b.vpn) & zt_size_mask(a.size) & zt_size_mask(b.size)) == '0);
  endfunction

  logic      [ENTRIES-1:0]              valid_q;
  logic      [ENTRIES-1:0]              valid_d;
  zt_entry_t [ENTRIES-1:0]              entry_q;

  logic      [  PORTS-1:0][ENTRIES-1:0] match;
  logic      [  PORTS-1:0][ENTRIES-1:0] touch_q;
  logic      [  PORTS-1:0]              fill_match;
  zt_check_t [  PORTS-1:0]              fill_check;

  logic      [ENTRIES-1:0]              overlap;
  logic      [ENTRIES-1:0]              fence_hit;
  logic      [ENTRIES-1:0]              fill_onehot;
  logic      [ENTRIES-1:0]              fill_touch_q;
  logic      [INDEX_W-1:0]              fill_index;
  logic      [INDEX_W-1:0]              victim;
  logic                                 fill_write;

  // Compare tags and check permissions of every entry in parallel
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      zt_ppn_t ppn_any;
      zt_ppn_t mask_any;
      logic [1:0] pbmt_any;
      logic [$bits(zt_size_e)-1:0] size_any;
      logic [CHECK_W-1:0] check_any;
      ppn_any   = '0;
      mask_any  = '0;
      pbmt_any  = '0;
      size_any  = '0;
      check_any = '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        zt_check_t check;
        match[p][e] = lookup_valid[p] && valid_q[e] && zt_entry_match(
          entry_q[e].tag,
          lookup_vpn[p],
          lookup_virt[p],
          lookup_vmid[p],
          lookup_asid[p],
          lookup_regime[p]
        );
        check = zt_perm_check(
          entry_q[e].leaf,
          lookup_virt[p],
          entry_q[e].tag.s1_bare,
          entry_q[e].tag.g_bare,
          lookup_access[p],
          lookup_priv[p],
          ctx
        );
        ppn_any |= {PPN_W{match[p][e]}} & entry_q[e].leaf.ppn & ppn_mask(entry_q[e].tag.size);
        mask_any |= {PPN_W{match[p][e]}} & ppn_mask(entry_q[e].tag.size);
        pbmt_any |= {2{match[p][e]}} & entry_q[e].leaf.pbmt;
        size_any |= {$bits(zt_size_e){match[p][e]}} & entry_q[e].tag.size;
        check_any |= {CHECK_W{match[p][e]}} & check;
      end

      // Let an arriving fill override the stored entries
      fill_match[p] = lookup_valid[p] && fill_valid && zt_entry_match(
        fill_entry.tag,
        lookup_vpn[p],
        lookup_virt[p],
        lookup_vmid[p],
        lookup_asid[p],
        lookup_regime[p]
      );
      fill_check[p] = zt_perm_check(
        fill_entry.leaf,
        lookup_virt[p],
        fill_entry.tag.s1_bare,
        fill_entry.tag.g_bare,
        lookup_access[p],
        lookup_priv[p],
        ctx
      );
      if (fill_match[p]) begin
        ppn_any   = fill_entry.leaf.ppn & ppn_mask(fill_entry.tag.size);
        mask_any  = ppn_mask(fill_entry.tag.size);
        pbmt_any  = fill_entry.leaf.pbmt;
        size_any  = fill_entry.tag.size;
        check_any = fill_check[p];
      end

      lookup_hit[p]   = fill_match[p] || (|match[p]);
      lookup_ppn[p]   = ppn_any | ({{(PPN_W - VPN_W) {1'b0}}, lookup_vpn[p]} & ~mask_any);
      lookup_pbmt[p]  = pbmt_any;
      lookup_size[p]  = zt_size_e'(size_any);
      lookup_check[p] = zt_check_t'(check_any);
    end
  end

  // Probe for presence
  always_comb begin
    probe_hit = fill_valid &&
        zt_entry_match(fill_entry.tag, probe_vpn, probe_virt, probe_vmid, probe_asid, probe_regime);
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && zt_entry_match(
              entry_q[e].tag, probe_vpn, probe_virt, probe_vmid, probe_asid, probe_regime
          )) begin
        probe_hit = 1'b1;
      end
    end
  end

  // Find overlapping and fenced entries
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      overlap[e] = valid_q[e] && tags_overlap(entry_q[e].tag, fill_entry.tag);
      fence_hit[e] = inval_valid && valid_q[e] &&
          zt_fence_hits_entry(inval_fence, entry_q[e].tag, entry_q[e].leaf.vs_size);
    end
  end

  // Drop a fill that the same cycle's invalidate covers
  assign fill_write = fill_valid && !(inval_valid && zt_fence_hits_entry(
      inval_fence, fill_entry.tag, fill_entry.leaf.vs_size
  ));

  // Choose the slot: an overlapped entry, then a free one, then the victim
  always_comb begin
    logic found;
    found = 1'b0;
    fill_index = victim;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (!found && overlap[e]) begin
        fill_index = INDEX_W'(e);
        found = 1'b1;
      end
    end
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (!found && !valid_q[e]) begin
        fill_index = INDEX_W'(e);
        found = 1'b1;
      end
    end
    fill_onehot = '0;
    fill_onehot[fill_index] = fill_write;
  end

  always_comb begin
    valid_d = valid_q & ~fence_hit;
    if (fill_write) valid_d = (valid_d & ~overlap) | fill_onehot;
  end

  // Store entries in retention flops
  always_ff @(posedge clk or negedge ret_rst_n) begin
    if (!ret_rst_n) valid_q <= '0;
    else if (!ret_hold) valid_q <= valid_d;
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    always_ff @(posedge clk or negedge ret_rst_n) begin
      if (!ret_rst_n) entry_q[e] <= '0;
      else if (!ret_hold && fill_onehot[e]) entry_q[e] <= fill_entry;
    end
  end

  // Update replacement one cycle after each hit and fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_q <= '0;
      fill_touch_q <= '0;
    end else begin
      touch_q <= match;
      fill_touch_q <= fill_onehot & {ENTRIES{!ret_hold}};
    end
  end

  zt_l1_plru #(
      .ENTRIES(ENTRIES),
      .TOUCHES(PORTS + 1)
  ) u_plru (
      .clk      (clk),
      .ret_rst_n(ret_rst_n),
      .ret_hold (ret_hold),
      .touch    ({fill_touch_q, touch_q}),
      .victim   (victim)
  );

endmodule
