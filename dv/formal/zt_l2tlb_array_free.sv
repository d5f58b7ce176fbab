// L2 arrays with free contents, for the nofill-mark proof

// The outputs are left undriven, so the proof takes any ways, valids and prefetch flags in
// every cycle. Writes, clears and flushes go nowhere.
module zt_l2tlb_array
  import zt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          read_l0,
    input logic                          read_sp_l0,
    input logic [   $clog2(L2_SETS)-1:0] set_l0,
    input logic [$clog2(L2_SP_SETS)-1:0] set_2m_l0,
    input logic [$clog2(L2_SP_SETS)-1:0] set_64k_l0,
    input logic [$clog2(L2_SP_SETS)-1:0] set_1g_l0,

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

    input logic [   $clog2(L2_SETS)-1:0] set_l3,
    input logic [$clog2(L2_SP_SETS)-1:0] set_2m_l3,
    input logic [$clog2(L2_SP_SETS)-1:0] set_64k_l3,
    input logic [$clog2(L2_SP_SETS)-1:0] set_1g_l3,
    input logic [           L2_WAYS-1:0] clear_l3,
    input logic [        L2_SP_WAYS-1:0] clear_sp_l3,
    input logic [           L2_WAYS-1:0] used_l3,
    input logic [        L2_SP_WAYS-1:0] used_sp_l3,

    input logic flash_all,
    input logic flash_virt,

    output zt_entry_t [   L2_WAYS-1:0] entry_l2,
    output logic      [   L2_WAYS-1:0] valid_l2,
    output logic      [   L2_WAYS-1:0] pref_l2,
    output zt_entry_t [L2_SP_WAYS-1:0] entry_sp_l2,
    output logic      [L2_SP_WAYS-1:0] valid_sp_l2,
    output logic      [L2_SP_WAYS-1:0] pref_sp_l2,

    output logic array_useless
);
endmodule
