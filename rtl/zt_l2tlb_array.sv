// L2 TLB entry arrays and state flops

module zt_l2tlb_array
  import zt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // read issue at L0
    input logic                          read_l0,
    input logic                          read_sp_l0,
    input logic [   $clog2(L2_SETS)-1:0] set_l0,
    input logic [$clog2(L2_SP_SETS)-1:0] set_2m_l0,
    input logic [$clog2(L2_SP_SETS)-1:0] set_64k_l0,
    input logic [$clog2(L2_SP_SETS)-1:0] set_1g_l0,

    // fill write at L0
    input logic                               write_l0,
    input logic                               write_sp_l0,
    input logic      [   $clog2(L2_WAYS)-1:0] write_way_l0,
    input logic      [   $clog2(L2_SETS)-1:0] write_set_l0,
    input zt_entry_t                          write_entry_l0,
    input logic                               write_pref_l0,
    input logic      [           L2_WAYS-1:0] dup_clear_l0,
    input logic      [        L2_SP_WAYS-1:0] dup_clear_sp_l0,
    input logic      [$clog2(L2_SP_SETS)-1:0] write_2m_l0,
    input logic      [$clog2(L2_SP_SETS)-1:0] write_64k_l0,
    input logic      [$clog2(L2_SP_SETS)-1:0] write_1g_l0,

    // clears and prefetched-unused updates from L3
    input logic [   $clog2(L2_SETS)-1:0] set_l3,
    input logic [$clog2(L2_SP_SETS)-1:0] set_2m_l3,
    input logic [$clog2(L2_SP_SETS)-1:0] set_64k_l3,
    input logic [$clog2(L2_SP_SETS)-1:0] set_1g_l3,
    input logic [           L2_WAYS-1:0] clear_l3,
    input logic [        L2_SP_WAYS-1:0] clear_sp_l3,
    input logic [           L2_WAYS-1:0] used_l3,
    input logic [        L2_SP_WAYS-1:0] used_sp_l3,

    // one-cycle flushes
    input logic flash_all,
    input logic flash_virt,

    // ways at L2
    output zt_entry_t [   L2_WAYS-1:0] entry_l2,
    output logic      [   L2_WAYS-1:0] valid_l2,
    output logic      [   L2_WAYS-1:0] pref_l2,
    output zt_entry_t [L2_SP_WAYS-1:0] entry_sp_l2,
    output logic      [L2_SP_WAYS-1:0] valid_sp_l2,
    output logic      [L2_SP_WAYS-1:0] pref_sp_l2,

    // unused prefetched entry dropped
    output logic array_useless
);

  localparam int unsigned SET_W = $clog2(L2_SETS);
  localparam int unsigned SP_SET_W = $clog2(L2_SP_SETS);
  localparam int unsigned VPN_HI_W = VPN_W - SET_W;

  // Widths of the stored formats, which must fit the macro words
  localparam int unsigned WAY_BITS = VMID_W + ASID_W + 3 + VPN_HI_W + $bits(zt_leaf_t);
  localparam int unsigned SP_BITS = $bits(zt_entry_t);

  // 4 KiB way format; the set, the size and V are implied
  typedef struct packed {
    logic [L2_WIDTH-WAY_BITS-1:0] pad;
    zt_vmid_t vmid;
    zt_asid_t asid;
    logic glob;
    logic s1_bare;
    logic g_bare;
    logic [VPN_HI_W-1:0] vpn_hi;
    zt_leaf_t leaf;
  } zt_l2_way_t;

  if (WAY_BITS > L2_WIDTH || SP_BITS > L2_SP_WIDTH) begin : g_width_check
    $error("zt_l2tlb_array: an entry does not fit its macro word");
  end

  // Index of one superpage way: way 2 by VA[21:16], way 3 by VA[35:30], the others by VA[26:21]
  function automatic logic [SP_SET_W-1:0] sp_index(input int way, input logic [SP_SET_W-1:0] set_2m,
                                                   input logic [SP_SET_W-1:0] set_64k,
                                                   input logic [SP_SET_W-1:0] set_1g);
    if (way == L2_SP_WAY_1G) return set_1g;
    if (way == L2_SP_WAY_64K) return set_64k;
    return set_2m;
  endfunction

  // Per-entry state flops
  logic [L2_SETS-1:0][L2_WAYS-1:0] valid_q;
  logic [L2_SETS-1:0][L2_WAYS-1:0] virt_q;
  logic [L2_SETS-1:0][L2_WAYS-1:0] pref_q;
  logic [L2_SP_SETS-1:0][L2_SP_WAYS-1:0] valid_sp_q;
  logic [L2_SP_SETS-1:0][L2_SP_WAYS-1:0] virt_sp_q;
  logic [L2_SP_SETS-1:0][L2_SP_WAYS-1:0] pref_sp_q;

  // Macro ports
  logic [L2_WAYS-1:0] ram_ce;
  logic [L2_WAYS-1:0] ram_we;
  logic [SET_W-1:0] ram_addr;
  zt_l2_way_t ram_wdata;
  logic [L2_WAYS-1:0][L2_WIDTH-1:0] ram_rdata;
  logic [L2_SP_WAYS-1:0] sp_ce;
  logic [L2_SP_WAYS-1:0] sp_we;
  logic [L2_SP_WAYS-1:0][SP_SET_W-1:0] sp_addr;
  logic [L2_SP_WIDTH-1:0] sp_wdata;
  logic [L2_SP_WAYS-1:0][L2_SP_WIDTH-1:0] sp_rdata;

  // Stage registers
  logic read_l1;
  logic [SET_W-1:0] set_l1;
  logic [L2_SP_WAYS-1:0][SP_SET_W-1:0] read_sp_index;
  logic [L2_SP_WAYS-1:0][SP_SET_W-1:0] write_sp_index;
  logic [L2_SP_WAYS-1:0][SP_SET_W-1:0] clear_sp_index;
  logic [L2_WAYS-1:0] valid_l1;
  logic [L2_WAYS-1:0] virt_l1;
  logic [L2_WAYS-1:0] pref_l1;
  logic [L2_SP_WAYS-1:0] valid_sp_l1;
  logic [L2_SP_WAYS-1:0] virt_sp_l1;
  logic [L2_SP_WAYS-1:0] pref_sp_l1;

  logic [L2_SETS-1:0][L2_WAYS-1:0] valid_d;
  logic [L2_SETS-1:0][L2_WAYS-1:0] virt_d;
  logic [L2_SETS-1:0][L2_WAYS-1:0] pref_d;
  logic [L2_SP_SETS-1:0][L2_SP_WAYS-1:0] valid_sp_d;
  logic [L2_SP_SETS-1:0][L2_SP_WAYS-1:0] virt_sp_d;
  logic [L2_SP_SETS-1:0][L2_SP_WAYS-1:0] pref_sp_d;
  logic useless_d;

  // Select each superpage way's index
  always_comb begin
    for (int way = 0; way < L2_SP_WAYS; way++) begin
      read_sp_index[way]  = sp_index(way, set_2m_l0, set_64k_l0, set_1g_l0);
      write_sp_index[way] = sp_index(way, write_2m_l0, write_64k_l0, write_1g_l0);
      clear_sp_index[way] = sp_index(way, set_2m_l3, set_64k_l3, set_1g_l3);
    end
  end

  // Drive the macros
  always_comb begin
    ram_ce = '0;
    ram_we = '0;
    ram_addr = write_l0 ? write_set_l0 : set_l0;
    ram_wdata = '0;
    ram_wdata.vmid = write_entry_l0.tag.vmid;
    ram_wdata.asid = write_entry_l0.tag.asid;
    ram_wdata.glob = write_entry_l0.tag.glob;
    ram_wdata.s1_bare = write_entry_l0.tag.s1_bare;
    ram_wdata.g_bare = write_entry_l0.tag.g_bare;
    ram_wdata.vpn_hi = write_entry_l0.tag.vpn[VPN_W-1:SET_W];
    ram_wdata.leaf = write_entry_l0.leaf;
    sp_ce = '0;
    sp_we = '0;
    sp_wdata = '0;
    sp_wdata[SP_BITS-1:0] = write_entry_l0;
    sp_addr = read_sp_index;
    if (write_l0) begin
      if (write_sp_l0) begin
        sp_addr = write_sp_index;
        for (int way = 0; way < L2_SP_WAYS; way++) begin
          if (write_way_l0 == way[$clog2(L2_WAYS)-1:0]) begin
            sp_ce[way] = 1'b1;
            sp_we[way] = 1'b1;
          end
        end
      end else begin
        ram_ce[write_way_l0] = 1'b1;
        ram_we[write_way_l0] = 1'b1;
      end
    end else if (read_l0) begin
      ram_ce = '1;
      sp_ce  = {L2_SP_WAYS{read_sp_l0}};
    end
  end

  for (genvar way = 0; way < L2_WAYS; way++) begin : g_way
    zt_ram_sp #(
        .DEPTH(L2_SETS),
        .WIDTH(L2_WIDTH)
    ) u_ram (
        .clk  (clk),
        .ce   (ram_ce[way]),
        .we   (ram_we[way]),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata[way])
    );
  end

  for (genvar way = 0; way < L2_SP_WAYS; way++) begin : g_sp_way
    zt_ram_sp #(
        .DEPTH(L2_SP_SETS),
        .WIDTH(L2_SP_WIDTH)
    ) u_ram (
        .clk  (clk),
        .ce   (sp_ce[way]),
        .we   (sp_we[way]),
        .addr (sp_addr[way]),
        .wdata(sp_wdata),
        .rdata(sp_rdata[way])
    );
  end

  // Update the state flops
  // A fence clear in the cycle of a fill write wins, which can only drop a fresh entry.
  always_comb begin
    valid_d = valid_q;
    virt_d = virt_q;
    pref_d = pref_q;
    valid_sp_d = valid_sp_q;
    virt_sp_d = virt_sp_q;
    pref_sp_d = pref_sp_q;
    useless_d = 1'b0;

    // write a fill
    if (write_l0) begin
      if (write_sp_l0) begin
        for (int way = 0; way < L2_SP_WAYS; way++) begin
          if (write_way_l0 == way[$clog2(L2_WAYS)-1:0]) begin
            useless_d |= valid_sp_q[write_sp_index[way]][way] &&
                pref_sp_q[write_sp_index[way]][way];
            valid_sp_d[write_sp_index[way]][way] = 1'b1;
            virt_sp_d[write_sp_index[way]][way]  = write_entry_l0.tag.virt;
            pref_sp_d[write_sp_index[way]][way]  = write_pref_l0;
          end
        end
      end else begin
        useless_d |= valid_q[write_set_l0][write_way_l0] && pref_q[write_set_l0][write_way_l0];
        valid_d[write_set_l0][write_way_l0] = 1'b1;
        virt_d[write_set_l0][write_way_l0]  = write_entry_l0.tag.virt;
        pref_d[write_set_l0][write_way_l0]  = write_pref_l0;
      end

      // drop other copies of the page
      useless_d |= |(dup_clear_l0 & valid_q[write_set_l0] & pref_q[write_set_l0]);
      valid_d[write_set_l0] &= ~dup_clear_l0;
      for (int way = 0; way < L2_SP_WAYS; way++) begin
        if (dup_clear_sp_l0[way]) begin
          useless_d |= valid_sp_q[write_sp_index[way]][way] && pref_sp_q[write_sp_index[way]][way];
          valid_sp_d[write_sp_index[way]][way] = 1'b0;
        end
      end
    end

    // mark used entries
    pref_d[set_l3] &= ~used_l3;
    for (int way = 0; way < L2_SP_WAYS; way++) begin
      if (used_sp_l3[way]) pref_sp_d[clear_sp_index[way]][way] = 1'b0;
    end

    // clear fenced entries
    useless_d |= |(clear_l3 & valid_q[set_l3] & pref_q[set_l3]);
    valid_d[set_l3] &= ~clear_l3;
    for (int way = 0; way < L2_SP_WAYS; way++) begin
      if (clear_sp_l3[way]) begin
        useless_d |= valid_sp_q[clear_sp_index[way]][way] && pref_sp_q[clear_sp_index[way]][way];
        valid_sp_d[clear_sp_index[way]][way] = 1'b0;
      end
    end

    // flash clears
    if (flash_all) begin
      useless_d |= |(valid_q & pref_q) || |(valid_sp_q & pref_sp_q);
      valid_d = '0;
      valid_sp_d = '0;
    end else if (flash_virt) begin
      useless_d |= |(valid_q & pref_q & virt_q) || |(valid_sp_q & pref_sp_q & virt_sp_q);
      valid_d &= ~virt_q;
      valid_sp_d &= ~virt_sp_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      virt_q <= '0;
      pref_q <= '0;
      valid_sp_q <= '0;
      virt_sp_q <= '0;
      pref_sp_q <= '0;
      array_useless <= 1'b0;
    end else begin
      valid_q <= valid_d;
      virt_q <= virt_d;
      pref_q <= pref_d;
      valid_sp_q <= valid_sp_d;
      virt_sp_q <= virt_sp_d;
      pref_sp_q <= pref_sp_d;
      array_useless <= useless_d;
    end
  end

  // Read the state flops at L0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_l1 <= 1'b0;
    end else begin
      read_l1 <= read_l0 && !write_l0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_l0 && !write_l0) begin
      set_l1   <= set_l0;
      valid_l1 <= valid_q[set_l0];
      virt_l1  <= virt_q[set_l0];
      pref_l1  <= pref_q[set_l0];
      for (int way = 0; way < L2_SP_WAYS; way++) begin
        valid_sp_l1[way] <= valid_sp_q[read_sp_index[way]][way] && read_sp_l0;
        virt_sp_l1[way]  <= virt_sp_q[read_sp_index[way]][way];
        pref_sp_l1[way]  <= pref_sp_q[read_sp_index[way]][way];
      end
    end
  end

  // Capture the read data at L1
  always_ff @(posedge clk) begin
    if (read_l1) begin
      valid_l2 <= valid_l1;
      pref_l2 <= pref_l1;
      valid_sp_l2 <= valid_sp_l1;
      pref_sp_l2 <= pref_sp_l1;
      for (int way = 0; way < L2_WAYS; way++) begin
        // the pad bits of a way are never read
        /* verilator lint_off UNUSEDSIGNAL */
        zt_l2_way_t stored;
        /* verilator lint_on UNUSEDSIGNAL */
        stored = ram_rdata[way];
        entry_l2[way].tag.virt <= virt_l1[way];
        entry_l2[way].tag.vmid <= stored.vmid;
        entry_l2[way].tag.asid <= stored.asid;
        entry_l2[way].tag.glob <= stored.glob;
        entry_l2[way].tag.s1_bare <= stored.s1_bare;
        entry_l2[way].tag.g_bare <= stored.g_bare;
        entry_l2[way].tag.vpn <= {stored.vpn_hi, set_l1};
        entry_l2[way].tag.size <= SIZE_4K;
        entry_l2[way].leaf <= stored.leaf;
      end
      for (int way = 0; way < L2_SP_WAYS; way++) begin
        entry_sp_l2[way] <= sp_rdata[way][SP_BITS-1:0];
        entry_sp_l2[way].tag.virt <= virt_sp_l1[way];
      end
    end
  end

endmodule
