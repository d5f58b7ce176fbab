// Directed translation mode tests

package zt_dir_mode;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;

  // Second review case 2: vsatp between Bare and Sv39 without a fence, in both directions
  // The G-stage part needs G-stage and nested walks; the G-Bare part needs first-stage
  // walks with V=1 only
  class zt_dir_vsatp_bare extends zt_dir_test;
    bit gstage = 1'b1;

    virtual function string name();
      return "dir_vsatp_bare";
    endfunction

    static function zt_test_base make();
      zt_dir_vsatp_bare test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    // Load one address on every DTLB port and fetch it, V=1, twice
    task touch(logic [63:0] va);
      lookup_all_ports(0, va, 1'b1);
      settle();
      lookup_all_ports(0, va + 64'h8, 1'b1);
      settle();
    endtask

    virtual task run();
      zt_satp_t vsatp;
      zt_hgatp_t hgatp;
      zt_ctx_t paged;
      zt_ctx_t bare;
      vsatp = world.mem.new_root(MODE_SV39, 16'h0000);
      hgatp = world.mem.new_groot(MODE_SV39, 14'h0001);

      // first stage: 0x80200000 to GPA 0x90000000, global 0x80400000 to GPA 0x90001000
      world.mem.map(vsatp.ppn, MODE_SV39, 64'h8020_0000, 44'h9_0000, SIZE_4K, FLAGS_RWX, 2'd0);
      world.mem.map(vsatp.ppn, MODE_SV39, 64'h8040_0000, 44'h9_0001, SIZE_4K, FLAGS_G_RWX, 2'd0);

      // G stage: both VAs and both GPAs on distinct host pages
      world.mem.gmap(hgatp.ppn, MODE_SV39, 64'h8020_0000, 44'h26_0001, SIZE_4K, 8'hDF, 2'd0);
      world.mem.gmap(hgatp.ppn, MODE_SV39, 64'h8040_0000, 44'h26_0002, SIZE_4K, 8'hDF, 2'd0);
      world.mem.gmap(hgatp.ppn, MODE_SV39, 64'h9000_0000, 44'h26_0003, SIZE_4K, 8'hDF, 2'd0);
      world.mem.gmap(hgatp.ppn, MODE_SV39, 64'h9000_1000, 44'h26_0004, SIZE_4K, 8'hDF, 2'd0);
      world.mem.gmap_pool(hgatp.ppn, MODE_SV39);

      paged = '0;
      paged.vsatp = vsatp;
      paged.hgatp = hgatp;
      bare = paged;
      bare.vsatp = '0;

      for (int round = 0; round < 3 && gstage; round++) begin
        zt_info($sformatf("round %0d: Bare to Sv39", round));
        use_ctx(0, bare);
        wait_cycles(2);
        touch(64'h8020_0040);
        use_ctx(0, paged);
        wait_cycles(1);
        touch(64'h8020_0080);

        zt_info($sformatf("round %0d: Sv39 with a global page to Bare", round));
        touch(64'h8040_0040);
        use_ctx(0, bare);
        wait_cycles(1);
        touch(64'h8040_0080);
        touch(64'h8020_00C0);
      end

      // the same with the G stage Bare, where vsatp Bare means no translation at all
      paged.hgatp = '0;
      bare.hgatp = '0;
      for (int round = 0; round < 2; round++) begin
        zt_info($sformatf("G stage Bare, round %0d", round));
        use_ctx(0, paged);
        wait_cycles(2);
        touch(64'h8020_0040);
        touch(64'h8040_0040);
        use_ctx(0, bare);
        wait_cycles(1);
        touch(64'h8020_0080);
        touch(64'h8040_0080);
      end
    endtask
  endclass

  class zt_dir_vsatp_bare_gbare extends zt_dir_vsatp_bare;
    virtual function string name();
      return "dir_vsatp_bare_gbare";
    endfunction

    static function zt_test_base make();
      zt_dir_vsatp_bare_gbare test = new();
      test.gstage = 1'b0;
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());
  endclass

endpackage
