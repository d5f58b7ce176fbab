// 64 KiB page test helpers

package zt_napot_base;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;

  localparam logic [63:0] NAPOT_BYTES = 64'h1_0000;

  // Span of the leaves a layout writes below a 1 GiB page
  localparam logic [63:0] WINDOW_BYTES = 64'h20_0000;

  function automatic logic [63:0] page_bytes(zt_size_e size);
    unique case (size)
      SIZE_4K: return 64'h1000;
      SIZE_64K: return 64'h1_0000;
      SIZE_2M: return 64'h20_0000;
      SIZE_1G: return 64'h4000_0000;
      default: return 64'h80_0000_0000;
    endcase
  endfunction

  function automatic int page_level(zt_size_e size);
    unique case (size)
      SIZE_4K, SIZE_64K: return 0;
      SIZE_2M: return 1;
      SIZE_1G: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic string size_text(zt_size_e size);
    unique case (size)
      SIZE_4K: return "4K";
      SIZE_64K: return "64K";
      SIZE_2M: return "2M";
      SIZE_1G: return "1G";
      default: return "512G";
    endcase
  endfunction

  function automatic zt_size_e size_arg(string text);
    if (text == "4k") return SIZE_4K;
    if (text == "64k") return SIZE_64K;
    if (text == "2m") return SIZE_2M;
    if (text == "1g") return SIZE_1G;
    $fatal(1, "page size %s is not one of 4k, 64k, 2m and 1g", text);
    return SIZE_4K;
  endfunction

  // Leaf of a 64 KiB page: N set and PPN[3:0] 1000
  function automatic logic [63:0] napot_pte(logic [PPN_W-1:0] ppn, logic [7:0] flags,
                                            logic [1:0] pbmt = 2'd0);
    return leaf_pte({ppn[PPN_W-1:4], 4'b1000}, flags, pbmt) | (64'd1 << BIT_N);
  endfunction

  // Write one page of any size at its own level; a 64 KiB page is its 16 identical PTEs
  function automatic void put_page(zt_mem_image mem, logic [PPN_W-1:0] root, logic [3:0] mode,
                                   logic [63:0] va, logic [PPN_W-1:0] ppn, zt_size_e size,
                                   logic [7:0] flags);
    if (size == SIZE_64K) begin
      for (int i = 0; i < 16; i++)
        mem.set_pte(root, mode, {va[63:16], 4'(i), 12'd0}, 0, napot_pte(ppn, flags));
    end else begin
      mem.set_pte(root, mode, va, page_level(size), leaf_pte(ppn, flags));
    end
  endfunction

  // Pages of one size over a 2 MiB window of a VA (or a whole 1 GiB page) in one or two stages.
  // The first stage points at one of two guest-physical windows (two host windows for V=0),
  // and link switches between them.
  class zt_napot_layout;
    zt_mem_image mem;
    logic virt;
    zt_size_e vs_size;
    zt_size_e g_size;
    logic [3:0] mode;
    logic [PPN_W-1:0] root;
    logic [PPN_W-1:0] groot;
    logic [63:0] va_base;
    logic [63:0] gpa_base[2];
    logic [PPN_W-1:0] host_base[2];
    int unsigned linked;
    logic [7:0] vs_flags = FLAGS_RWX;
    logic [7:0] g_flags = FLAGS_G_RWX;

    function void map_window(logic [PPN_W-1:0] table_root, logic [63:0] base,
                             logic [PPN_W-1:0] ppn, zt_size_e size, logic [7:0] flags);
      longint unsigned span;
      span = (page_bytes(size) > WINDOW_BYTES) ? page_bytes(size) : WINDOW_BYTES;
      for (longint unsigned offset = 0; offset < span; offset += page_bytes(size))
        put_page(mem, table_root, mode, base + offset, ppn + PPN_W'(offset >> 12), size, flags);
    endfunction

    function void link(int unsigned which);
      linked = which;
      if (virt) map_window(root, va_base, PPN_W'(gpa_base[which] >> 12), vs_size, vs_flags);
      else map_window(root, va_base, host_base[which], vs_size, vs_flags);
    endfunction

    function void map_gstage(int unsigned which);
      map_window(groot, gpa_base[which], host_base[which], g_size, g_flags);
    endfunction

    // Give the G-stage window of the linked target other host pages
    function void move_gstage(logic [PPN_W-1:0] step);
      host_base[linked] += step;
      map_gstage(linked);
    endfunction

    function logic [PPN_W-1:0] host_of(logic [63:0] va, int which = -1);
      if (which < 0) which = int'(linked);
      return host_base[which] + PPN_W'((va - va_base) >> 12);
    endfunction

    function logic [63:0] gpa_of(logic [63:0] va);
      return gpa_base[linked] + (va - va_base);
    endfunction

    // Size of the entry a walk makes, and whether it is split below its VS leaf
    function zt_size_e combined();
      return (!virt || vs_size < g_size) ? vs_size : g_size;
    endfunction

    function bit fractured();
      return virt && g_size < vs_size;
    endfunction

    function string text();
      if (!virt) return $sformatf("V=0 %s pages at %h", size_text(vs_size), va_base);
      return $sformatf("VS %s over G %s pages at %h", size_text(vs_size), size_text(g_size),
                       va_base);
    endfunction
  endclass

  virtual class zt_napot_test extends zt_walk_test;
    zt_guest guest;
    zt_space space;
    zt_ctx_t ctx;
    logic [3:0] mode = MODE_SV39;
    zt_napot_layout layouts[$];

    // One V=0 space and one guest, both in the context of every core
    function void make_contexts(zt_asid_t asid, zt_vmid_t vmid);
      space = new_space(mode, asid);
      guest = new_guest(mode, mode, asid, vmid);
      ctx = guest_ctx(guest);
      ctx.satp = space.satp;
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, ctx);
    endfunction

    // Layout k takes a 1 GiB VA region, two 1 GiB guest-physical regions and 2 GiB of host
    function zt_napot_layout new_layout(logic virt, zt_size_e vs_size, zt_size_e g_size);
      zt_napot_layout layout;
      int unsigned k;
      k = layouts.size();
      layout = new();
      layout.mem = world.mem;
      layout.virt = virt;
      layout.vs_size = vs_size;
      layout.g_size = g_size;
      layout.mode = mode;
      layout.root = virt ? guest.vsatp.ppn : space.satp.ppn;
      layout.groot = guest.hgatp.ppn;
      layout.va_base = 64'h10_0000_0000 + 64'(k) * 64'h4000_0000;
      layout.gpa_base[0] = 64'h1_0000_0000 + 64'(k) * 64'h8000_0000;
      layout.gpa_base[1] = layout.gpa_base[0] + 64'h4000_0000;
      layout.host_base[0] = PPN_W'(32'h100_0000) + PPN_W'(k) * PPN_W'(32'h8_0000);
      layout.host_base[1] = layout.host_base[0] + PPN_W'(32'h4_0000);
      if (virt) begin
        layout.map_gstage(0);
        layout.map_gstage(1);
      end
      layout.link(0);
      layouts.push_back(layout);
      return layout;
    endfunction

    // Map the table pool with 2 MiB G-stage pages at their own address, after the tables exist
    function void gmap_pool_levels();
      for (int unsigned page = 0; page < POOL_PAGES; page += PAGES_2M)
        world.mem.set_pte(guest.hgatp.ppn, mode, {8'd0, POOL_BASE + PPN_W'(page), 12'd0}, 1,
                          leaf_pte(POOL_BASE + PPN_W'(page), FLAGS_G_RW));
    endfunction

    function zt_access_e access_of(int unsigned port);
      return (port == ITLB_PORT) ? ACC_FETCH : (port == 2) ? ACC_STORE : ACC_LOAD;
    endfunction

    function string port_text(int unsigned port);
      return (port == ITLB_PORT) ? "ITLB" : $sformatf("DTLB port %0d", port);
    endfunction

    // Run one lookup to its end and require the host page it names
    task expect_page(int unsigned core, int unsigned port, logic [63:0] va, logic virt,
                     logic [PPN_W-1:0] ppn, string what, output zt_rsp_kind_e kind);
      zt_lookup_rsp_t rsp;
      zt_miss_rsp_t miss;
      lookup_wait(core, port, va, access_of(port), PRIV_S, rsp, miss, virt);
      kind = rsp.kind;
      require(answer_page(rsp, miss) == ppn,
              $sformatf("%s: %h on core %0d %s answered page %h (%s), expected %h", what, va, core,
                        port_text(port), answer_page(rsp, miss), rsp.kind.name(), ppn));
    endtask

    // The same, and require the kind of the first answer
    task expect_answer(int unsigned core, int unsigned port, logic [63:0] va, logic virt,
                       logic [PPN_W-1:0] ppn, zt_rsp_kind_e want, string what);
      zt_rsp_kind_e kind;
      expect_page(core, port, va, virt, ppn, what, kind);
      require(kind == want, $sformatf("%s: %h on core %0d %s answered %s, expected %s", what, va,
                                      core, port_text(port), kind.name(), want.name()));
    endtask

    // Hold the old answers of some pages until release_held
    function void hold(logic virt, logic [63:0] vas[$]);
      foreach (vas[i]) snapshot_va(ctx, virt, vas[i], SEQ_HELD);
    endfunction

    // Keep the old answers of pages that no fence is meant to cover
    function void keep(logic virt, logic [63:0] vas[$]);
      foreach (vas[i]) snapshot_va(ctx, virt, vas[i]);
    endfunction

    function zt_fence_t clear_fence(logic virt);
      return virt ? make_fence(FENCE_HFENCE_GVMA, 1'b0) : make_fence(FENCE_SFENCE_VMA, 1'b0);
    endfunction

    // Wait until every fence is done and every miss answered
    task quiet();
      wait_cycles(1);
      while (!env.idle()) wait_cycles(1);
      wait_cycles(2);
    endtask
  endclass

endpackage
