// Directed test helpers

package zt_dir_base;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_tb_pwr::*;

  // Flags in PTE order (D A G U X W R V)
  localparam logic [7:0] FLAGS_RWX = 8'hCF;
  localparam logic [7:0] FLAGS_RW = 8'hC7;
  localparam logic [7:0] FLAGS_RO = 8'hC3;
  localparam logic [7:0] FLAGS_RW_DCLEAR = 8'h47;
  localparam logic [7:0] FLAGS_G_RWX = 8'hDF;
  localparam logic [7:0] FLAGS_G_RO = 8'hD3;
  localparam logic [7:0] FLAGS_G_RX = 8'hDB;

  virtual class zt_dir_test extends zt_test_base;
    int unsigned checks;

    // Build no random world; each test makes its own spaces
    virtual function void build();
    endfunction

    function zt_space new_space(logic [3:0] mode, zt_asid_t asid);
      zt_space space;
      space = new();
      space.satp = world.mem.new_root(mode, asid);
      world.spaces.push_back(space);
      return space;
    endfunction

    function zt_page map_page(zt_space space, logic [63:0] va, logic [PPN_W-1:0] ppn,
                              zt_size_e size = SIZE_4K, logic [7:0] flags = FLAGS_RWX);
      zt_page page;
      page = new(va, size);
      page.ppn = ppn;
      page.flags = flags;
      page.pbmt = 2'd0;
      space.pages.push_back(page);
      world.write_leaf(space, page);
      return page;
    endfunction

    // Address in the 1 GiB region of the given index, counted from 64 GiB
    function logic [63:0] region_va(int unsigned index);
      return 64'h10_0000_0000 + 64'(index) * 64'h4000_0000;
    endfunction

    // Map the first two pages of each region in two spaces that share an ASID, at other frames
    function void map_reuse_pages(zt_space old_space, zt_space new_space_, int unsigned regions,
                                  logic [PPN_W-1:0] old_ppn, logic [PPN_W-1:0] new_ppn);
      logic [63:0] va;
      for (int i = 0; i < regions; i++) begin
        va = region_va(i);
        void'(map_page(old_space, va, old_ppn + PPN_W'(i)));
        void'(map_page(old_space, va + 64'h1000, old_ppn + PPN_W'(32'h1000 + i)));
        void'(map_page(new_space_, va, new_ppn + PPN_W'(i)));
        void'(map_page(new_space_, va + 64'h1000, new_ppn + PPN_W'(32'h1000 + i)));
      end
    endfunction

    // Plain context of one first-stage space
    function zt_ctx_t plain_ctx(zt_space space);
      zt_ctx_t ctx;
      ctx = '0;
      ctx.satp = space.satp;
      ctx.menv_pbmte = 1'b1;
      ctx.henv_pbmte = 1'b1;
      return ctx;
    endfunction

    function void use_ctx(int unsigned core, zt_ctx_t ctx, zt_space space = null);
      env.ctx[core] = ctx;
      env.lsu[core].space = space;
    endfunction

    // Translation the model gives now, for messages and checks in the test itself
    function zt_ref_result_t expect_now(int unsigned core, logic [63:0] va,
                                        zt_access_e access = ACC_LOAD, zt_priv_e priv = PRIV_S,
                                        logic virt = 1'b0);
      return world.model.translate(env.ctx[core], virt, priv, access, va);
    endfunction

    function longint unsigned ar_reads(int unsigned core);
      return env.axi[core].reads;
    endfunction

    // Count one directed check and report it when it fails
    function void require(bit condition, string message);
      checks++;
      if (!condition) zt_error(message);
    endfunction

    function zt_pwr_ctl ctl(int unsigned core);
      return ctl_of(env, core);
    endfunction

    // Wake a sleeping core and wait until it is AWAKE with nothing left to do
    task wake_wait(int unsigned core);
      longint unsigned limit;
      ctl(core).wake();
      limit = zt_cycle + cfg.watchdog;
      wait_cycles(1);
      while (ctl(core).view != PV_AWAKE || ctl(core).phase != 0 || ctl(core).actions.size() != 0)
      begin
        if (zt_cycle > limit) $fatal(1, "watchdog: core %0d did not wake", core);
        wait_cycles(1);
      end
    endtask

    // Read a core's CORE_STATUS register, which must answer without PSLVERR
    task read_status(int unsigned core, output zt_core_status_t status);
      logic [APB_DATA_W-1:0] data;
      bit error;
      apb_read(CORE_STATUS_BASE + APB_ADDR_W'(4 * core), data, error);
      require(!error, $sformatf("CORE_STATUS[%0d] answered PSLVERR", core));
      status = decode_core_status(data);
    endtask

    // Wait until the testbench is idle, then a little longer
    task settle();
      wait_idle();
    endtask

    // Look up both reused pages twice on every port, so that each answer comes from the new root
    task lookup_reuse_pages(int unsigned core, logic [63:0] va);
      lookup_all_ports(core, va + 64'h100);
      lookup_all_ports(core, va + 64'h1100);
      settle();
      lookup_all_ports(core, va + 64'h200);
      lookup_all_ports(core, va + 64'h1200);
      settle();
    endtask

    // Queue one lookup on every DTLB port and the ITLB port in one cycle
    function void lookup_all_ports(int unsigned core, logic [63:0] va, logic virt = 1'b0);
      lookup(core, 0, va, ACC_LOAD, PRIV_S, virt);
      lookup(core, 1, va, ACC_LOAD, PRIV_S, virt);
      lookup(core, 2, va, ACC_STORE, PRIV_S, virt);
      lookup(core, ITLB_PORT, va, ACC_FETCH, PRIV_S, virt);
    endfunction

    virtual task finish();
      super.finish();
      zt_info($sformatf("%s: %0d directed checks", name(), checks));
    endtask
  endclass

endpackage
