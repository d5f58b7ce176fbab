// Zaragoza-TLB synthesis file list

// shared definitions
rtl/zt_pkg.sv
rtl/zt_ptw_pkg.sv
rtl/zt_l1_tree_pkg.sv

// wrappers
rtl/lib/zt_sync.sv
rtl/lib/zt_rst_sync.sv
rtl/lib/zt_ram_sp.sv

// L1 TLBs
rtl/zt_l1_array.sv
rtl/zt_l1_plru.sv
rtl/zt_l1_repl.sv
rtl/zt_dtlb_mq.sv
rtl/zt_dtlb.sv
rtl/zt_itlb_mq.sv
rtl/zt_itlb.sv

// L2 TLB
rtl/zt_l2tlb_array.sv
rtl/zt_l2tlb_mshr.sv
rtl/zt_l2tlb_arb.sv
rtl/zt_l2tlb_l3.sv
rtl/zt_l2tlb_fill.sv
rtl/zt_l2tlb_repl.sv
rtl/zt_l2tlb_drain.sv
rtl/zt_l2tlb.sv

// walker
rtl/zt_ptw_arb.sv
rtl/zt_ptw_pte_decode.sv
rtl/zt_ptw_beat.sv
rtl/zt_ptw_step.sv
rtl/zt_ptw_issue.sv
rtl/zt_ptw_atomic.sv
rtl/zt_ptw_ctx.sv
rtl/zt_wcache_store.sv
rtl/zt_wcache.sv
rtl/zt_ptw.sv

// fences
rtl/zt_fence.sv

// prefetcher and counter banks
rtl/zt_pref.sv
rtl/zt_perf.sv

// always-on region
rtl/zt_axi_guard.sv
rtl/zt_hub_apb.sv
rtl/zt_hub_core.sv
rtl/zt_hub.sv
rtl/zt_slice_rst.sv
rtl/zt_pwr.sv

// tops
rtl/zt_slice.sv
rtl/zt_cluster.sv
