dv/model/zt_ref_pkg.sv
dv/tb/zt_tb_if.sv
dv/tb/zt_tb_pkg.sv
dv/tb/zt_tb_pwr.sv
dv/tb/zt_tb_regs.sv
dv/tb/tests/zt_tb_tests.sv
dv/tb/tests/zt_dir_base.sv
dv/tb/tests/zt_walk_base.sv
dv/tb/tests/zt_dir_walk.sv
dv/tb/tests/zt_dir_fence.sv
dv/tb/tests/zt_dir_kill.sv
dv/tb/tests/zt_dir_reset.sv
dv/tb/tests/zt_dir_mode.sv
dv/tb/tests/zt_dir_wcache.sv
dv/tb/tests/zt_dir_wcache_race.sv
dv/tb/tests/zt_dir_pref.sv
dv/tb/tests/zt_dir_regs.sv
dv/tb/tests/zt_dir_iss.sv
dv/tb/tests/zt_dir_fault.sv
dv/tb/tests/zt_dir_hint.sv
dv/tb/tests/zt_dir_storm.sv
dv/tb/tests/zt_dir_power.sv
dv/tb/tests/zt_rand_power.sv
dv/tb/tests/zt_dir_rst_timing.sv
dv/tb/tests/zt_dir_race.sv
dv/tb/tests/zt_dir_cover.sv
dv/tb/tests/zt_napot_base.sv
dv/tb/tests/zt_dir_napot.sv
dv/tb/tests/zt_dir_cover_bins.sv
dv/tb/tests/zt_dir_mixed.sv
dv/tb/tests/zt_svadu_base.sv
dv/tb/tests/zt_rand_svadu.sv
dv/tb/tests/zt_dir_svadu.sv
dv/tb/tests/zt_dir_svadu_cover.sv
dv/tb/tests/zt_dir_svadu_faults.sv
dv/tb/tests/zt_dir_svadu_spec.sv
dv/tb/tests/zt_dir_rewalk.sv
dv/tb/tests/zt_dir_late_sweep.sv
dv/tb/tests/zt_dir_gwrite.sv
dv/tb/tb_cluster.sv
