// L1 TLB entry array

module zt_l1_array
  import zt_pkg::*;
#(
    parameter int unsigned ENTRIES = 48,
    parameter int unsigned PORTS   = 3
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
    input  logic       [PORTS-1:0]      lookup_speculative,
    output logic       [PORTS-1:0]      lookup_hit,
    output zt_ppn_t    [PORTS-1:0]      lookup_ppn,
    output logic       [PORTS-1:0][1:0] lookup_pbmt,
    output zt_size_e   [PORTS-1:0]      lookup_size,
    output zt_check_t  [PORTS-1:0]      lookup_check,
    output logic       [PORTS-1:0]      lookup_rewalk,
    output logic       [PORTS-1:0]      lookup_nonspec,

    // presence probe, no permission check and no replacement update
    input  zt_vpn_t    probe_vpn,
    input  logic       probe_virt,
    input  zt_vmid_t   probe_vmid,
    input  zt_asid_t   probe_asid,
    input  zt_regime_t probe_regime,
    output logic       probe_hit,

    // fill and invalidate; fill_arrive is an answer that may fill, known early from its flops
    input logic      fill_arrive,
    input logic      fill_valid,
    input zt_entry_t fill_entry,
    input logic      inval_valid,
    input zt_fence_t inval_fence
);

  localparam int unsigned CHECK_W = $bits(zt_check_t);
  localparam int unsigned PIECES = VPN_PIECES - 1;

  // VPN pieces below level 3 that a page compares: VPN[3:0], VPN[8:4], VPN[17:9], VPN[26:18]
  typedef logic [PIECES-1:0] care_t;

  function automatic care_t size_care(input zt_size_e size);
    return {size <= SIZE_1G, size <= SIZE_2M, size <= SIZE_64K, size == SIZE_4K};
  endfunction

  // Host PPN mask of the compared pieces
  function automatic zt_ppn_t ppn_mask(input care_t care);
    return {{(PPN_W - 27) {1'b1}}, {9{care[3]}}, {9{care[2]}}, {5{care[1]}}, {4{care[0]}}};
  endfunction

  // Two VPNs equal on every compared piece
  function automatic logic vpn_same(input zt_vpn_t a, input zt_vpn_t b, input care_t care);
    zt_vpn_equal_t equal;
    equal = zt_vpn_levels_equal(a, b);
    return equal[PIECES] && (&(equal[PIECES-1:0] | ~care));
  endfunction

  // Lookup match of a tag against the current context
  function automatic logic tag_hit(input zt_etag_t tag, input care_t care, input zt_vpn_t vpn,
                                   input logic virt, input zt_vmid_t vmid, input zt_asid_t asid,
                                   input zt_regime_t regime);
    return (tag.virt == virt) && (!virt || (tag.vmid == vmid)) &&
        (tag.s1_bare == regime.s1_bare) && (tag.g_bare == (regime.g_bare || !virt)) &&
        (tag.glob || (tag.asid == asid)) && vpn_same(tag.vpn, vpn, care);
  endfunction

  // Two tags that one lookup could match at once, compared at the larger page
  function automatic logic tags_overlap(input zt_etag_t a, input care_t a_care, input zt_etag_t b,
                                        input care_t b_care);
    logic same_space;
    same_space = (a.virt == b.virt) && (!a.virt || (a.vmid == b.vmid)) &&
        (a.s1_bare == b.s1_bare) && (a.g_bare == b.g_bare) &&
        (a.glob || b.glob || (a.asid == b.asid));
    return same_space && vpn_same(a.vpn, b.vpn, a_care & b_care);
  endfunction

  logic      [ENTRIES-1:0]              valid_q;
  logic      [ENTRIES-1:0]              valid_d;
  zt_entry_t [ENTRIES-1:0]              entry_q;
  care_t     [ENTRIES-1:0]              care_q;

  logic      [  PORTS-1:0][ENTRIES-1:0] match;
  logic      [  PORTS-1:0][ENTRIES-1:0] touch_q;
  logic      [  PORTS-1:0]              fill_match;
  zt_check_t [  PORTS-1:0]              fill_check;
  care_t                                fill_care;
  logic      [  PORTS-1:0]              fill_update;

  logic      [ENTRIES-1:0]              overlap;
  logic      [ENTRIES-1:0]              fence_hit;
  logic      [ENTRIES-1:0]              fill_onehot;
  logic                                 fill_write;
  logic      [ENTRIES-1:0]              slot_q;

  // Find held entries that the arriving fill overlaps
  assign fill_care = size_care(fill_entry.tag.size);

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      overlap[e] = valid_q[e] && tags_overlap(entry_q[e].tag, care_q[e], fill_entry.tag, fill_care);
    end
  end

  // Compare every entry and the arriving fill in parallel. Entries that an arriving answer
  // overlaps are left out of the hits, so a stale entry never joins the fill in the one-hot OR.
  // The mask uses fill_arrive because fill_valid comes late from the miss queue's fence marks.
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      zt_ppn_t ppn_any;
      zt_ppn_t mask_any;
      logic [1:0] pbmt_any;
      logic [$bits(zt_size_e)-1:0] size_any;
      logic [CHECK_W-1:0] check_any;
      logic rewalk_any;
      logic update_any;
      ppn_any = '0;
      mask_any = '0;
      pbmt_any = '0;
      size_any = '0;
      check_any = '0;
      rewalk_any = 1'b0;
      update_any = 1'b0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        zt_check_t check;
        logic update;
        match[p][e] = lookup_valid[p] && valid_q[e] && !(fill_arrive && overlap[e]) && tag_hit(
          entry_q[e].tag,
          care_q[e],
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
        update = (check.reason == RSN_D_CLEAR) && zt_update_on(ctx, lookup_virt[p], check.exc);
        ppn_any |= {PPN_W{match[p][e]}} & entry_q[e].leaf.ppn & ppn_mask(care_q[e]);
        mask_any |= {PPN_W{match[p][e]}} & ppn_mask(care_q[e]);
        pbmt_any |= {2{match[p][e]}} & entry_q[e].leaf.pbmt;
        size_any |= {$bits(zt_size_e) {match[p][e]}} & entry_q[e].tag.size;
        check_any |= {CHECK_W{match[p][e]}} & check;
        rewalk_any |= match[p][e] && zt_check_rewalk(check);
        update_any |= match[p][e] && update;
      end

      fill_match[p] = lookup_valid[p] && fill_valid && tag_hit(
        fill_entry.tag,
        fill_care,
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
      fill_update[p] = (fill_check[p].reason == RSN_D_CLEAR) &&
          zt_update_on(ctx, lookup_virt[p], fill_check[p].exc);
      ppn_any |= {PPN_W{fill_match[p]}} & fill_entry.leaf.ppn & ppn_mask(fill_care);
      mask_any |= {PPN_W{fill_match[p]}} & ppn_mask(fill_care);
      pbmt_any |= {2{fill_match[p]}} & fill_entry.leaf.pbmt;
      size_any |= {$bits(zt_size_e) {fill_match[p]}} & fill_entry.tag.size;
      check_any |= {CHECK_W{fill_match[p]}} & fill_check[p];
      rewalk_any |= fill_match[p] && zt_check_rewalk(fill_check[p]);
      update_any |= fill_match[p] && fill_update[p];

      lookup_hit[p] = fill_match[p] || (|match[p]);
      lookup_ppn[p] = ppn_any | ({{(PPN_W - VPN_W) {1'b0}}, lookup_vpn[p]} & ~mask_any);
      lookup_pbmt[p] = pbmt_any;
      lookup_size[p] = zt_size_e'(size_any);
      lookup_check[p] = zt_check_t'(check_any);

      // Decode the fresh-walk cases per entry, ahead of the OR, for the miss queue's late input.
      // A speculative store that meets a D clear the update may set takes no walk and is
      // answered retry once non-speculative, because its walk could not set D. The store flag
      // joins after the OR, which keeps it off the per-entry decode of every port.
      lookup_nonspec[p] = lookup_speculative[p] && update_any;
      lookup_rewalk[p] = rewalk_any && !lookup_nonspec[p];
    end
  end

  // Probe for presence
  always_comb begin
    probe_hit = fill_valid && tag_hit(fill_entry.tag, fill_care, probe_vpn, probe_virt, probe_vmid,
                                      probe_asid, probe_regime);
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && tag_hit(
              entry_q[e].tag, care_q[e], probe_vpn, probe_virt, probe_vmid, probe_asid, probe_regime
          )) begin
        probe_hit = 1'b1;
      end
    end
  end

  // Find fenced entries, matched at their VS leaf size
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      fence_hit[e] = inval_valid && valid_q[e] &&
          zt_fence_hits_entry(inval_fence, entry_q[e].tag, entry_q[e].leaf.vs_size);
    end
  end

  // Drop a fill that the same cycle's invalidate covers
  assign fill_write = fill_valid && !(inval_valid && zt_fence_hits_entry(
      inval_fence, fill_entry.tag, fill_entry.leaf.vs_size
  ));

  // Write the fill into the slot chosen last cycle, and remove every entry it overlaps
  assign fill_onehot = slot_q & {ENTRIES{fill_write}};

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
      if (!ret_rst_n) begin
        entry_q[e] <= '0;
        care_q[e]  <= '0;
      end else if (!ret_hold && fill_onehot[e]) begin
        entry_q[e] <= fill_entry;
        care_q[e]  <= fill_care;
      end
    end
  end

  // Update replacement one cycle after each hit and in the cycle of each fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) touch_q <= '0;
    else touch_q <= match;
  end

  zt_l1_repl #(
      .ENTRIES(ENTRIES),
      .TOUCHES(PORTS)
  ) u_repl (
      .clk       (clk),
      .rst_n     (rst_n),
      .ret_rst_n (ret_rst_n),
      .ret_hold  (ret_hold),
      .touch     (touch_q),
      .valid     (valid_q),
      .fill      (fill_write),
      .fill_touch(fill_arrive),
      .slot_q    (slot_q)
  );

endmodule
