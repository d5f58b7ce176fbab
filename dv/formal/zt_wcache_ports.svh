// Port list of the walk-cache stand-ins

(
    input  logic            clk,
    input  logic            rst_n,
    input  wc_vs_key_t      vs_compare_key,
    input  wc_g_key_t       g_compare_key,
    input  logic            vs_lookup_valid,
    output wc_vs_result_t   vs_result,
    input  logic            g_lookup_valid,
    output wc_g_result_t    g_result,
    input  logic            vs_fill_valid,
    input  wc_vs_entry_t    vs_fill,
    input  logic            gnode_fill_valid,
    input  wc_gnode_entry_t gnode_fill,
    input  logic            gleaf_fill_valid,
    input  wc_gleaf_entry_t gleaf_fill,
    input  logic            fill_cancel,
    input  zt_fence_req_t   fence
);
