// Walker PTE decode

module zt_ptw_pte_decode
  import zt_pkg::*;
  import zt_ptw_pkg::*;
(
    // Bits 9:8 are left to software
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [PTE_W-1:0] pte,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [      1:0] level,
    input  logic                   pbmte,
    input  zt_vpn_t                vpn,
    output logic                   pte_leaf,
    output zt_size_e               pte_size,
    output zt_reason_e             pte_reason,
    output zt_ppn_t                pte_next_ppn,
    output zt_ppn_t                pte_leaf_ppn,
    output zt_perm_t               pte_perm,
    output logic       [      1:0] pte_pbmt
);

  logic valid;
  logic read;
  logic write;
  logic execute;
  logic pointer;
  logic napot;
  logic napot_page;
  logic reserved_set;
  logic nonleaf_bits;
  zt_ppn_t ppn;
  zt_ppn_t align_mask;
  zt_ppn_t low_mask;

  // Split the PTE fields
  assign valid = pte[0];
  assign read = pte[1];
  assign write = pte[2];
  assign execute = pte[3];
  assign pte_perm = zt_perm_t'(pte[7:1]);
  assign ppn = pte[53:10];
  assign reserved_set = |pte[60:54];
  assign pte_pbmt = pte[62:61];
  assign napot = pte[63];

  assign pte_leaf = valid && (read || execute);
  assign pointer = valid && !read && !write && !execute;
  assign nonleaf_bits = pte_perm.d || pte_perm.a || pte_perm.u || (pte_pbmt != 2'd0);
  assign pte_next_ppn = ppn;
  assign napot_page = pte_napot(pte, level);
  assign pte_size = napot_page ? SIZE_64K : zt_level_size(level);

  // Take the page offset bits of a superpage, and PPN[3:0] of a 64 KiB page, from the VPN
  always_comb begin
    unique case (level)
      2'd0: align_mask = '0;
      2'd1: align_mask = zt_ppn_t'({LEVEL_BITS{1'b1}});
      2'd2: align_mask = zt_ppn_t'({(2 * LEVEL_BITS) {1'b1}});
      default: align_mask = zt_ppn_t'({(3 * LEVEL_BITS) {1'b1}});
    endcase
    low_mask = napot_page ? zt_ppn_t'(4'hf) : align_mask;
    pte_leaf_ppn = (ppn & ~low_mask) | (zt_ppn_t'(vpn) & low_mask);
  end

  // Classify faults, first match wins. The walker checks the address range before any read,
  // and the PMP answer and bus errors before this.
  always_comb begin
    if (!valid) pte_reason = RSN_INVALID;
    else if (write && !read) pte_reason = RSN_RESERVED_ENC;
    else if (reserved_set || (napot && !napot_page)) pte_reason = RSN_RESERVED_BITS;
    else if (pointer && nonleaf_bits) pte_reason = RSN_RESERVED_BITS;
    else if (pte_leaf && !zt_pbmt_ok(pte_pbmt, pbmte)) pte_reason = RSN_PBMT;
    else if (pointer && level == 2'd0) pte_reason = RSN_NONLEAF_LAST;
    else if (pte_leaf && |(ppn & align_mask)) pte_reason = RSN_MISALIGNED;
    else if (pte_leaf && !pte_perm.a) pte_reason = RSN_A_CLEAR;
    else pte_reason = RSN_NONE;
  end

endmodule
