// Zaragoza-TLB simulation file list

-f rtl/zt_cluster.f

// macro models
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_64x256.sv

// checkers
rtl/assert/zt_l1_entry_check.sv
rtl/assert/zt_l1_mark_track.sv
rtl/assert/zt_dtlb_checker.sv
rtl/assert/zt_itlb_checker.sv
rtl/assert/zt_l2tlb_checker.sv
rtl/assert/zt_l2tlb_mark_track.sv
rtl/assert/zt_l2tlb_l3_checker.sv
rtl/assert/zt_l2tlb_arb_checker.sv
rtl/assert/zt_l2tlb_fill_checker.sv
rtl/assert/zt_l2tlb_drain_checker.sv
rtl/assert/zt_ptw_kill_track.sv
rtl/assert/zt_ptw_checker.sv
rtl/assert/zt_ptw_issue_checker.sv
rtl/assert/zt_ptw_atomic_checker.sv
rtl/assert/zt_wcache_checker.sv
rtl/assert/zt_fence_checker.sv
rtl/assert/zt_axi_guard_checker.sv
rtl/assert/zt_hub_held_track.sv
rtl/assert/zt_hub_checker.sv
rtl/assert/zt_hub_core_checker.sv
rtl/assert/zt_hub_replay_track.sv
rtl/assert/zt_hub_replay_checker.sv
rtl/assert/zt_pwr_checker.sv
rtl/assert/zt_slice_rst_checker.sv
rtl/assert/zt_slice_checker.sv
rtl/assert/zt_pref_checker.sv
rtl/assert/zt_perf_checker.sv
rtl/assert/zt_cluster_checker.sv
rtl/assert/zt_cluster_pwr_checker.sv
