// Walker unit testbench

module tb_ptw;
  import zt_pkg::*;

  parameter int unsigned WALK_CTX = 8;

  localparam int unsigned MEM_LATENCY = 40;
  localparam int ATOMIC_HOLD_CYCLES = 1000000;
  localparam int unsigned MSHR_COUNT = 2 ** MSHR_W;
  localparam logic [PA_W-1:0] TABLE_BASE = 56'h0000_0080_0000_0000;
  localparam logic [7:0] PTE_V = 8'h01;
  localparam logic [7:0] PTE_R = 8'h02;
  localparam logic [7:0] PTE_W = 8'h04;
  localparam logic [7:0] PTE_X = 8'h08;
  localparam logic [7:0] PTE_U = 8'h10;
  localparam logic [7:0] PTE_G = 8'h20;
  localparam logic [7:0] PTE_A = 8'h40;
  localparam logic [7:0] PTE_D = 8'h80;
  localparam logic [7:0] PTE_RWXAD = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D;

  localparam int KIND_HOST = 0;
  localparam int KIND_VS = 1;
  localparam int KIND_G = 2;

  typedef struct packed {
    zt_exc_e          exc;
    zt_reason_e       reason;
    logic [GPA_W-1:0] fault_gpa;
    zt_ppn_t          ppn;
    zt_size_e         size;
    zt_perm_t         perm_vs;
    zt_perm_t         perm_g;
    logic [1:0]       pbmt;
    logic             glob;
    logic             s1_bare;
    logic             g_bare;
    zt_size_e         vs_size;
    logic [GPA_W-1:0] gpa;
    logic             implicit;
    logic             final_gpa_fault;
  } expect_t;

  // Which tables a request walks
  typedef struct {
    bit supported;
    bit g_stage;
    logic [3:0] mode;
    zt_ppn_t root;
    logic pbmte;
  } regime_t;

  typedef struct {
    zt_walk_req_t req;
    bit active;
    bit killed;
    bit killed_prefetch;
    bit promoted;
    int reads;
    bit prefetch;
    int accept_cycle;
  } track_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0] addr;
    logic [63:0] data;
    logic [1:0] resp;
    int due;
  } read_t;

  // Atomic in the memory model: its R and B are returned on their own
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0] addr;
    logic [63:0] old;
    logic [1:0] r_resp;
    logic [1:0] b_resp;
    int r_due;
    int b_due;
    bit r_sent;
    bit b_sent;
  } atomic_t;

  logic clk;
  logic rst_n;
  logic slice_rst_n;
  logic slice_clamp;
  logic walker_rst_n;

  assign walker_rst_n = rst_n && slice_rst_n;

  zt_walk_req_t l2_ptw_req;
  logic ptw_l2_ready;
  logic ptw_l2_pref_ready;
  zt_walk_promote_t l2_ptw_promote;
  zt_walk_rsp_t ptw_l2_rsp;
  logic [L2_MSHRS-1:0] l2_ptw_kill;
  zt_fence_req_t fence_ptw_kill;
  zt_fence_req_t fence_ptw_probe;
  logic ptw_fence_hold;
  zt_pmp_req_t ptw_pmp_req;
  zt_pmp_rsp_t pmp_ptw_rsp;
  logic ptw_guard_arvalid;
  logic guard_ptw_arready;
  zt_axi_ar_t ptw_guard_ar;
  logic guard_ptw_rvalid;
  logic ptw_guard_rready;
  zt_axi_r_t guard_ptw_r;
  logic guard_mem_arvalid;
  logic mem_guard_arready;
  zt_axi_ar_t guard_mem_ar;
  logic mem_guard_rvalid;
  logic guard_mem_rready;
  zt_axi_r_t mem_guard_r;
  logic guard_discard;
  logic ptw_idle;
  logic event_demand_walk;
  logic event_prefetch_walk;
  logic event_demand_read;
  logic event_prefetch_read;
  logic event_killed;
  logic event_atomic;
  logic [MISMATCH_COUNT_W-1:0] event_mismatch;
  logic ptw_awvalid;
  logic mem_awready;
  zt_axi_aw_t ptw_aw;
  logic ptw_wvalid;
  logic mem_wready;
  zt_axi_w_t ptw_w;
  logic mem_bvalid;
  logic ptw_bready;
  zt_axi_b_t mem_b;
  logic atomic_rvalid;
  zt_axi_r_t atomic_beat;
  logic walker_rvalid;
  zt_axi_r_t walker_r;

  // Atomics bypass the AXI guard: their R beats join the guard's in cycles without one
  assign walker_rvalid = guard_ptw_rvalid || atomic_rvalid;
  assign walker_r = atomic_rvalid ? atomic_beat : guard_ptw_r;

  zt_ptw #(
      .WALK_CTX(WALK_CTX)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (walker_rst_n),
      .l2_ptw_req             (l2_ptw_req),
      .ptw_l2_ready           (ptw_l2_ready),
      .ptw_l2_pref_ready      (ptw_l2_pref_ready),
      .l2_ptw_promote         (l2_ptw_promote),
      .l2_ptw_kill            (l2_ptw_kill),
      .ptw_l2_rsp             (ptw_l2_rsp),
      .fence_ptw_kill         (fence_ptw_kill),
      .fence_ptw_probe        (fence_ptw_probe),
      .ptw_fence_hold         (ptw_fence_hold),
      .ptw_pmp_req            (ptw_pmp_req),
      .pmp_ptw_rsp            (pmp_ptw_rsp),
      .ptw_mem_arvalid        (ptw_guard_arvalid),
      .mem_ptw_arready        (guard_ptw_arready),
      .ptw_mem_ar             (ptw_guard_ar),
      .mem_ptw_rvalid         (walker_rvalid),
      .ptw_mem_rready         (ptw_guard_rready),
      .mem_ptw_r              (walker_r),
      .ptw_mem_awvalid        (ptw_awvalid),
      .mem_ptw_awready        (mem_awready),
      .ptw_mem_aw             (ptw_aw),
      .ptw_mem_wvalid         (ptw_wvalid),
      .mem_ptw_wready         (mem_wready),
      .ptw_mem_w              (ptw_w),
      .mem_ptw_bvalid         (mem_bvalid),
      .ptw_mem_bready         (ptw_bready),
      .mem_ptw_b              (mem_b),
      .ptw_idle               (ptw_idle),
      .ptw_event_demand_walk  (event_demand_walk),
      .ptw_event_prefetch_walk(event_prefetch_walk),
      .ptw_event_demand_read  (event_demand_read),
      .ptw_event_prefetch_read(event_prefetch_read),
      .ptw_event_killed       (event_killed),
      .ptw_event_atomic       (event_atomic),
      .ptw_event_atomic_mismatch(event_mismatch)
  );

  zt_axi_guard u_guard (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_clamp      (slice_clamp),
      .ptw_guard_arvalid(ptw_guard_arvalid),
      .guard_ptw_arready(guard_ptw_arready),
      .ptw_guard_ar     (ptw_guard_ar),
      .guard_ptw_rvalid (guard_ptw_rvalid),
      .ptw_guard_rready (ptw_guard_rready),
      .guard_ptw_r      (guard_ptw_r),
      .ptw_guard_awvalid(1'b0),
      .guard_ptw_awready(),
      .ptw_guard_aw     ('0),
      .ptw_guard_wvalid (1'b0),
      .guard_ptw_wready (),
      .ptw_guard_w      ('0),
      .guard_ptw_bvalid (),
      .ptw_guard_bready (1'b1),
      .guard_ptw_b      (),
      .guard_mem_arvalid(guard_mem_arvalid),
      .mem_guard_arready(mem_guard_arready),
      .guard_mem_ar     (guard_mem_ar),
      .mem_guard_rvalid (mem_guard_rvalid),
      .guard_mem_rready (guard_mem_rready),
      .mem_guard_r      (mem_guard_r),
      .guard_mem_awvalid(),
      .mem_guard_awready(1'b0),
      .guard_mem_aw     (),
      .guard_mem_wvalid (),
      .mem_guard_wready (1'b0),
      .guard_mem_w      (),
      .mem_guard_bvalid (1'b0),
      .guard_mem_bready (),
      .mem_guard_b      ('0),
      .guard_discard    (guard_discard),
      .discard_clear    (1'b0)
  );

  // Test state
  string test_name;
  int cycle;
  int max_cycles;
  int errors;
  int arready_percent;
  int jitter;
  int walks_done;
  int walks_sent;


  track_t track[MSHR_COUNT];
  zt_walk_req_t pending[$];
  read_t reads[$];
  int ar_order_prefetch[$];
  int ar_order_mshr[$];

  // Read-latency statistics
  int added_sum;
  int added_count;
  int added_max;
  int overhead_sum;
  int overhead_count;
  int overhead_max;
  int reads_max;
  int reason_seen[16];
  int size_seen[8];
  int fractured_seen;
  int dropped_seen;
  int abandoned;
  int event_walks;
  int event_reads;
  int event_kills;
  int ar_count;
  int busy_max;
  int next_asid;

  // Atomics in the memory model, and the access sets of new walks
  atomic_t atomics[$];
  zt_axi_aw_t aw_wait[$];
  logic [63:0] w_wait[$];
  int write_checks;
  int aw_count;
  int atomic_mismatches;
  int event_atomics;
  int event_mismatches;
  int event_double;
  bit atomic_hold;
  int b_extra;
  int b_before_r;
  int kills_in_update;
  bit id_read_open[8];
  bit id_atomic_open[8];
  bit id_atomic_r[8];
  bit id_atomic_b[8];
  zt_walk_rsp_t last_rsp[MSHR_COUNT];
  zt_walk_rsp_t latest_rsp;
  zt_access_set_t send_access;
  bit send_resent;
  zt_access_set_t promote_access;
  int next_vmid;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Page tables in memory, and the reference walk over them
  class page_tables;
    logic [63:0] memory[logic [PA_W-4:0]];
    bit pmp_deny[logic [PA_W-13:0]];
    logic [1:0] bus_error[logic [PA_W-4:0]];
    bit pmp_write_deny[logic [PA_W-13:0]];
    logic [1:0] atomic_r_error[logic [PA_W-4:0]];
    logic [1:0] atomic_b_error[logic [PA_W-4:0]];
    logic [63:0] change_before_atomic[logic [PA_W-4:0]];

    // One read of a word, or one read check of a page, answered otherwise, as when another
    // agent writes a PTE and puts it back. The after_atomic maps arm these once an atomic
    // reaches the word.
    logic [63:0] value_once[logic [PA_W-4:0]];
    logic [1:0] bus_error_once[logic [PA_W-4:0]];
    bit pmp_deny_once[logic [PA_W-13:0]];
    logic [63:0] value_after_atomic[logic [PA_W-4:0]];
    logic [1:0] bus_error_after_atomic[logic [PA_W-4:0]];
    bit pmp_deny_after_atomic[logic [PA_W-4:0]];

    zt_ppn_t next_free;
    int model_reads;

    // A translation leaf that a demand walk decided on and left with A clear stands as read,
    // and the walk then fills nothing
    bit s1_update_on;
    bit g_update_on;
    bit g_final;
    bit kept_a_clear;

    function logic [63:0] read_word(input logic [PA_W-1:0] addr);
      if (memory.exists(addr[PA_W-1:3])) return memory[addr[PA_W-1:3]];
      return '0;
    endfunction

    function void write_word(input logic [PA_W-1:0] addr, input logic [63:0] data);
      memory[addr[PA_W-1:3]] = data;
    endfunction

    function zt_ppn_t new_table();
      zt_ppn_t ppn;
      ppn = next_free;
      next_free = next_free + 1;
      return ppn;
    endfunction

    function logic [63:0] make_pte(input zt_ppn_t ppn, input logic [7:0] flags,
                                   input logic [1:0] pbmt);
      return {1'b0, pbmt, 7'd0, ppn, 2'b00, flags};
    endfunction

    function int levels_of(input logic [3:0] mode);
      return (mode == MODE_SV48) ? 4 : 3;
    endfunction

    // A G-stage root is 16 KiB and takes two more index bits
    function logic [PA_W-1:0] entry_address(input zt_ppn_t table_ppn, input zt_vpn_t vpn,
                                            input int level, input bit wide);
      longint unsigned index;
      longint unsigned base;
      index = (vpn >> (level * 9)) & (wide ? 64'h7ff : 64'h1ff);
      base  = wide ? (longint'(table_ppn) & ~64'd3) : longint'(table_ppn);
      return PA_W'(base * 4096 + index * 8);
    endfunction

    function regime_t regime_of(input zt_walk_req_t req);
      regime_t regime;
      regime.supported = 1;
      regime.g_stage = 0;
      regime.pbmte = req.ctx.menv_pbmte;
      if (!req.virt) begin
        regime.mode = req.ctx.satp.mode;
        regime.root = req.ctx.satp.ppn;
      end else if (req.ctx.vsatp.mode == MODE_BARE) begin
        regime.g_stage = 1;
        regime.mode = req.ctx.hgatp.mode;
        regime.root = req.ctx.hgatp.ppn;
      end else begin
        regime.mode  = req.ctx.vsatp.mode;
        regime.root  = req.ctx.vsatp.ppn;
        regime.pbmte = req.ctx.henv_pbmte;
        if (req.ctx.hgatp.mode != MODE_BARE) regime.supported = 0;
      end
      if (regime.mode != MODE_SV39 && regime.mode != MODE_SV48) regime.supported = 0;
      return regime;
    endfunction

    // Guest table pages: host pages that the G stage maps at new GPAs
    zt_ppn_t guest_host [zt_ppn_t];
    zt_ppn_t next_guest;

    function zt_ppn_t new_guest_table(input zt_ppn_t g_root, input logic [3:0] g_mode);
      zt_ppn_t host;
      zt_ppn_t guest;
      host = new_table();
      guest = next_guest;
      next_guest = next_guest + 1;
      void'(map_page(
          g_root,
          g_mode,
          zt_vpn_t'(guest),
          0,
          make_pte(
              host, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D, 2'd0
          ),
          1
      ));
      guest_host[guest] = host;
      return guest;
    endfunction

    // Map a VA in VS tables that live in guest memory
    function bit vs_map_page(input zt_ppn_t vs_root, input logic [3:0] vs_mode, input zt_vpn_t vpn,
                             input int level, input logic [63:0] leaf, input zt_ppn_t g_root,
                             input logic [3:0] g_mode);
      zt_ppn_t table_gpa;
      logic [PA_W-1:0] addr;
      logic [63:0] pte;
      table_gpa = vs_root;
      for (int i = levels_of(vs_mode) - 1; i > level; i--) begin
        addr = entry_address(guest_host[table_gpa], vpn, i, 0);
        pte  = read_word(addr);
        if (pte[0] == 1'b0) begin
          pte = make_pte(new_guest_table(g_root, g_mode), PTE_V, 2'd0);
          write_word(addr, pte);
        end else if (pte[3:1] != 3'b000) begin
          return 0;
        end
        table_gpa = pte[53:10];
      end
      addr = entry_address(guest_host[table_gpa], vpn, level, 0);
      if (read_word(addr) [0]) return 0;
      write_word(addr, leaf);
      return 1;
    endfunction

    // Map vpn at the given level; returns the address of the leaf PTE, or 0 on a clash
    function logic [PA_W-1:0] map_page(input zt_ppn_t root, input logic [3:0] mode,
                                       input zt_vpn_t vpn, input int level, input logic [63:0] leaf,
                                       input bit wide = 0);
      zt_ppn_t table_ppn;
      logic [PA_W-1:0] addr;
      logic [63:0] pte;
      table_ppn = root;
      for (int i = levels_of(mode) - 1; i > level; i--) begin
        addr = entry_address(table_ppn, vpn, i, wide && (i == levels_of(mode) - 1));
        pte  = read_word(addr);
        if (pte[0] == 1'b0) begin
          pte = make_pte(new_table(), 8'h01, 2'd0);
          write_word(addr, pte);
        end else if (pte[3:1] != 3'b000) begin
          return '0;
        end
        table_ppn = pte[53:10];
      end
      addr = entry_address(table_ppn, vpn, level, wide && (level == levels_of(mode) - 1));
      if (read_word(addr) [0]) return '0;
      write_word(addr, leaf);
      return addr;
    endfunction

    // Address of the PTE read at a level, or 0 when the walk stops above it
    function logic [PA_W-1:0] path_address(input zt_ppn_t root, input logic [3:0] mode,
                                           input zt_vpn_t vpn, input int level, input bit wide = 0);
      zt_ppn_t table_ppn;
      logic [63:0] pte;
      table_ppn = root;
      for (int i = levels_of(mode) - 1; i > level; i--) begin
        pte = read_word(entry_address(table_ppn, vpn, i, wide && (i == levels_of(mode) - 1)));
        if (pte[0] == 1'b0 || pte[3:1] != 3'b000) return '0;
        table_ppn = pte[53:10];
      end
      return entry_address(table_ppn, vpn, level, wide && (level == levels_of(mode) - 1));
    endfunction

    // Page size of a leaf: 64 KiB for N set at level 0 with PPN[3:0] = 1000
    function zt_size_e leaf_size(input logic [63:0] pte, input int level);
      if (pte[63] && level == 0 && pte[13:10] == 4'b1000) return SIZE_64K;
      return zt_level_size(2'(level));
    endfunction

    // N is reserved except on a leaf at level 0 with PPN[3:0] = 1000
    function bit napot_reserved(input logic [63:0] pte, input int level);
      bit leaf;
      leaf = pte[1] || pte[3];
      return pte[63] && !(leaf && level == 0 && pte[13:10] == 4'b1000);
    endfunction

    // Reference walk, written from the privileged architecture's walk steps
    function expect_t model_walk(input zt_walk_req_t req);
      expect_t result;
      bit demand;
      demand = (req.access != '0) && !req.prefetch;
      s1_update_on = demand && zt_update_on(req.ctx, req.virt, EXC_PAGE);
      g_update_on = demand && zt_update_on(req.ctx, req.virt, EXC_GUEST_PAGE);
      g_final = 1;
      kept_a_clear = 0;
      if (req.virt && req.ctx.vsatp.mode != MODE_BARE && req.ctx.hgatp.mode != MODE_BARE) begin
        return model_nested(req);
      end
      return model_single(req);
    endfunction

    // A GPA must fit the G-stage mode
    function bit gpa_fits(input logic [PA_W-1:0] gpa, input logic [3:0] mode);
      return (mode == MODE_SV39) ? (gpa >> 41) == 0 : (gpa >> 50) == 0;
    endfunction

    // A GPA too wide for the fault record is reported as 0
    function logic [GPA_W-1:0] reported_gpa(input logic [PA_W-1:0] gpa);
      return (gpa >> GPA_W) != 0 ? '0 : GPA_W'(gpa);
    endfunction

    // G-stage translation of one GPA, as a walk with vsatp Bare
    function expect_t g_translate(input zt_walk_req_t req, input logic [PA_W-1:0] gpa);
      zt_walk_req_t g_req;
      g_req = req;
      g_req.ctx.vsatp = '0;
      g_req.vpn = gpa[GPA_W-1:12];
      return model_single(g_req);
    endfunction

    // Nested walk: every VS PTE address and the final GPA go through the G stage
    function expect_t model_nested(input zt_walk_req_t req);
      expect_t result;
      expect_t g;
      zt_ppn_t table_ppn;
      logic [PA_W-1:0] pte_gpa;
      logic [PA_W-1:0] addr;
      logic [PA_W-1:0] final_gpa;
      logic [63:0] pte;
      logic glob;
      int levels;
      int total_reads;
      result = '0;
      total_reads = 0;
      if ((req.ctx.vsatp.mode != MODE_SV39 && req.ctx.vsatp.mode != MODE_SV48) ||
          (req.ctx.hgatp.mode != MODE_SV39 && req.ctx.hgatp.mode != MODE_SV48)) begin
        result.exc  = EXC_ACCESS;
        model_reads = 0;
        return result;
      end
      levels = levels_of(req.ctx.vsatp.mode);
      for (int bit_index = 9 * levels; bit_index < VPN_W; bit_index++) begin
        if (req.vpn[bit_index] != req.vpn[9*levels-1]) begin
          result.exc = EXC_PAGE;
          result.reason = RSN_NONCANONICAL;
          model_reads = 0;
          return result;
        end
      end
      table_ppn = req.ctx.vsatp.ppn;
      glob = 0;
      for (int level = levels - 1; level >= 0; level--) begin
        bit leaf;
        zt_reason_e reason;
        pte_gpa = entry_address(table_ppn, req.vpn, level, 0);
        result.exc = EXC_GUEST_PAGE;
        result.fault_gpa = reported_gpa(pte_gpa);
        result.implicit = 1;
        if (!gpa_fits(pte_gpa, req.ctx.hgatp.mode)) begin
          result.reason = RSN_GPA_RANGE;
          model_reads   = total_reads;
          return result;
        end
        g_final = 0;
        g = g_translate(req, pte_gpa);
        g_final = 1;
        total_reads += model_reads;
        if (g.exc == EXC_ACCESS) begin
          result = g;
          model_reads = total_reads;
          return result;
        end
        if (g.exc != EXC_NONE) begin
          result.reason = g.reason;
          model_reads   = total_reads;
          return result;
        end
        if (!g.perm_g.r || !g.perm_g.u) begin
          result.reason = RSN_PERMISSION;
          model_reads   = total_reads;
          return result;
        end
        result.fault_gpa = '0;
        result.implicit = 0;
        addr = {g.ppn, pte_gpa[11:0]};
        result.exc = EXC_ACCESS;
        if (pmp_deny.exists(addr[PA_W-1:12])) begin
          result.reason = RSN_PMP;
          model_reads   = total_reads;
          return result;
        end
        total_reads++;
        if (bus_error.exists(addr[PA_W-1:3])) begin
          result.reason = RSN_BUS_ERROR;
          model_reads   = total_reads;
          return result;
        end
        pte = read_word(addr);
        reason = pte_reason(pte, level, req.ctx.henv_pbmte, leaf);
        if (leaf && reason == RSN_A_CLEAR && s1_update_on) begin
          reason = RSN_NONE;
          kept_a_clear = 1;
        end
        if (reason != RSN_NONE) begin
          result.exc = EXC_PAGE;
          result.reason = reason;
          model_reads = total_reads;
          return result;
        end
        glob = glob | pte[5];
        if (!leaf) begin
          table_ppn = pte[53:10];
          continue;
        end

        // Final GPA, filled from the VA below a superpage or a 64 KiB page
        final_gpa = {pte[53:10], 12'd0};
        for (int low = 0; low < 9 * level; low++) final_gpa[12+low] = req.vpn[low];
        if (leaf_size(pte, level) == SIZE_64K) final_gpa[15:12] = req.vpn[3:0];
        result.exc = EXC_GUEST_PAGE;
        result.fault_gpa = reported_gpa(final_gpa);
        result.final_gpa_fault = 1;
        if (!gpa_fits(final_gpa, req.ctx.hgatp.mode)) begin
          result.reason = RSN_GPA_RANGE;
          result.perm_vs = zt_perm_t'(pte[7:1]);
          result.vs_size = leaf_size(pte, level);
          model_reads = total_reads;
          return result;
        end
        g = g_translate(req, final_gpa);
        total_reads += model_reads;
        model_reads = total_reads;
        result.perm_vs = zt_perm_t'(pte[7:1]);
        result.vs_size = leaf_size(pte, level);
        if (g.exc == EXC_ACCESS) begin
          result.exc = EXC_ACCESS;
          result.reason = g.reason;
          result.fault_gpa = '0;
          return result;
        end
        if (g.exc != EXC_NONE) begin
          result.reason = g.reason;
          return result;
        end
        result = g;
        result.final_gpa_fault = 0;
        result.size = (g.size < leaf_size(pte, level)) ? g.size : leaf_size(pte, level);
        result.perm_vs = zt_perm_t'(pte[7:1]);
        result.pbmt = (pte[62:61] != 0) ? pte[62:61] : g.pbmt;
        result.glob = glob;
        result.s1_bare = 0;
        result.g_bare = 0;
        result.gpa = GPA_W'(final_gpa);
        result.vs_size = leaf_size(pte, level);
        return result;
      end
      model_reads = total_reads;
      return result;
    endfunction

    // Encoding checks of one PTE in the walker's order
    function zt_reason_e pte_reason(input logic [63:0] pte, input int level, input logic pbmte,
                                    output bit leaf);
      bit v, r, w, x;
      {x, w, r, v} = pte[3:0];
      leaf = r || x;
      if (!v) return RSN_INVALID;
      if (w && !r) return RSN_RESERVED_ENC;
      if (pte[60:54] != 0 || napot_reserved(pte, level)) return RSN_RESERVED_BITS;
      if (!leaf) begin
        if (pte[7] || pte[6] || pte[4] || pte[62:61] != 0) return RSN_RESERVED_BITS;
        if (level == 0) return RSN_NONLEAF_LAST;
        return RSN_NONE;
      end
      if (pte[62:61] == 2'd3 || (pte[62:61] != 0 && !pbmte)) return RSN_PBMT;
      for (int low = 0; low < 9 * level; low++) if (pte[10+low]) return RSN_MISALIGNED;
      if (!pte[6]) return RSN_A_CLEAR;
      return RSN_NONE;
    endfunction

    function expect_t model_single(input zt_walk_req_t req);
      expect_t result;
      regime_t regime;
      zt_ppn_t table_ppn;
      logic [63:0] pte;
      logic [PA_W-1:0] addr;
      logic glob;
      int levels;
      int top_bit;
      bit v, r, w, x, u, g, a, d, n;
      logic [1:0] pbmt;
      zt_ppn_t ppn;
      zt_exc_e page_exc;
      result = '0;
      model_reads = 0;
      regime = regime_of(req);
      if (!regime.supported) begin
        result.exc = EXC_ACCESS;
        result.reason = RSN_NONE;
        return result;
      end
      levels   = levels_of(regime.mode);
      page_exc = regime.g_stage ? EXC_GUEST_PAGE : EXC_PAGE;
      if (regime.g_stage) result.fault_gpa = {req.vpn, 12'd0};

      // A G-stage walk checks the GPA range, a first-stage walk the sign extension
      top_bit = 9 * levels - 1;
      if (regime.g_stage) begin
        if (regime.mode == MODE_SV39 && (req.vpn >> 29) != 0) begin
          result.exc = EXC_GUEST_PAGE;
          result.reason = RSN_GPA_RANGE;
          return result;
        end
      end else begin
        for (int bit_index = top_bit + 1; bit_index < VPN_W; bit_index++) begin
          if (req.vpn[bit_index] != req.vpn[top_bit]) begin
            result.exc = EXC_PAGE;
            result.reason = RSN_NONCANONICAL;
            return result;
          end
        end
      end

      table_ppn = regime.root;
      glob = 1'b0;
      for (int level = levels - 1; level >= 0; level--) begin
        addr = entry_address(table_ppn, req.vpn, level, regime.g_stage && (level == levels - 1));
        result.exc = EXC_ACCESS;
        if (pmp_deny.exists(addr[PA_W-1:12])) begin
          result.reason = RSN_PMP;
          result.fault_gpa = '0;
          return result;
        end
        model_reads++;
        if (bus_error.exists(addr[PA_W-1:3])) begin
          result.reason = RSN_BUS_ERROR;
          result.fault_gpa = '0;
          return result;
        end
        pte = read_word(addr);
        {d, a, g, u, x, w, r, v} = pte[7:0];
        n = pte[63];
        pbmt = pte[62:61];
        ppn = pte[53:10];
        result.exc = page_exc;
        if (!v) begin
          result.reason = RSN_INVALID;
          return result;
        end
        if (w && !r) begin
          result.reason = RSN_RESERVED_ENC;
          return result;
        end
        if (pte[60:54] != 0 || napot_reserved(pte, level)) begin
          result.reason = RSN_RESERVED_BITS;
          return result;
        end
        if (!r && !x) begin
          if (d || a || u || pbmt != 0) begin
            result.reason = RSN_RESERVED_BITS;
            return result;
          end
          if (level == 0) begin
            result.reason = RSN_NONLEAF_LAST;
            return result;
          end
          glob = glob | g;
          table_ppn = ppn;
          continue;
        end
        if (pbmt == 2'd3 || (pbmt != 0 && !regime.pbmte)) begin
          result.reason = RSN_PBMT;
          return result;
        end
        for (int low = 0; low < 9 * level; low++) begin
          if (ppn[low]) begin
            result.reason = RSN_MISALIGNED;
            return result;
          end
        end
        if (!a && (regime.g_stage ? (g_update_on && g_final) : s1_update_on)) begin
          kept_a_clear = 1;
        end else if (!a) begin
          result.reason = RSN_A_CLEAR;
          return result;
        end

        // Translation: the walked stage's permissions, the other stage all ones
        result.exc = EXC_NONE;
        result.reason = RSN_NONE;
        result.fault_gpa = '0;
        for (int low = 0; low < 9 * level; low++) ppn[low] = req.vpn[low];
        if (n) ppn[3:0] = req.vpn[3:0];
        result.ppn = ppn;
        result.size = leaf_size(pte, level);
        result.vs_size = leaf_size(pte, level);
        result.perm_vs = regime.g_stage ? 7'h7f : zt_perm_t'(pte[7:1]);
        result.perm_g = regime.g_stage ? zt_perm_t'(pte[7:1]) : 7'h7f;
        result.pbmt = pbmt;
        result.glob = regime.g_stage ? 1'b0 : (glob | g);
        result.s1_bare = regime.g_stage;
        result.g_bare = !regime.g_stage;
        if (req.virt) result.gpa = regime.g_stage ? {req.vpn, 12'd0} : GPA_W'({ppn, 12'd0});
        return result;
      end
      result.exc = page_exc;
      result.reason = RSN_NONLEAF_LAST;
      return result;
    endfunction


    // Random canonical VPN for a mode
    function zt_vpn_t random_vpn(input logic [3:0] mode);
      zt_vpn_t vpn;
      int top_bit;
      vpn = {$urandom(), $urandom()};
      top_bit = (mode == MODE_SV48) ? 35 : 26;
      for (int i = top_bit + 1; i < VPN_W; i++) vpn[i] = vpn[top_bit];
      return vpn;
    endfunction

    // Random guest-physical page in range for an x4 mode
    function zt_vpn_t random_gpa_vpn(input logic [3:0] mode);
      zt_vpn_t vpn;
      vpn = {$urandom(), $urandom()};
      if (mode == MODE_SV39) vpn[VPN_W-1:29] = '0;
      return vpn;
    endfunction

    function zt_vpn_t space_vpn(input int kind, input logic [3:0] mode);
      return (kind == KIND_G) ? random_gpa_vpn(mode) : random_vpn(mode);
    endfunction

    function zt_ctx_t make_space_ctx(input int kind, input logic [3:0] mode, input zt_ppn_t root,
                                     input zt_asid_t asid, input zt_vmid_t vmid, input logic pbmte);
      zt_ctx_t ctx;
      ctx = '0;
      unique case (kind)
        KIND_HOST: ctx = make_ctx(mode, root, asid, pbmte);
        KIND_VS: begin
          ctx.vsatp.mode = mode;
          ctx.vsatp.asid = asid;
          ctx.vsatp.ppn  = root;
          ctx.hgatp.vmid = vmid;
          ctx.henv_pbmte = pbmte;
          ctx.menv_pbmte = 1'b1;
        end
        default: begin
          ctx.vsatp.asid = asid;
          ctx.hgatp.mode = mode;
          ctx.hgatp.vmid = vmid;
          ctx.hgatp.ppn  = root;
          ctx.menv_pbmte = pbmte;
        end
      endcase
      return ctx;
    endfunction

    function zt_ctx_t make_ctx(input logic [3:0] mode, input zt_ppn_t root, input zt_asid_t asid,
                               input logic pbmte);
      zt_ctx_t ctx;
      ctx = '0;
      ctx.satp.mode = mode;
      ctx.satp.asid = asid;
      ctx.satp.ppn = root;
      ctx.menv_pbmte = pbmte;
      return ctx;
    endfunction

    function zt_ppn_t random_ppn(input int level);
      zt_ppn_t ppn;
      ppn = {$urandom(), $urandom()};
      ppn[PPN_W-1] = 1'b0;
      for (int i = 0; i < 9 * level; i++) ppn[i] = 1'b0;
      return ppn;
    endfunction

    function logic [7:0] random_flags();
      logic [7:0] flags;
      flags = PTE_V | PTE_A | 8'($urandom() & (PTE_U | PTE_G | PTE_D));
      unique case ($urandom_range(
          4, 0
      ))
        0: flags |= PTE_R;
        1: flags |= PTE_R | PTE_W;
        2: flags |= PTE_X;
        3: flags |= PTE_R | PTE_X;
        default: flags |= PTE_R | PTE_W | PTE_X;
      endcase
      return flags;
    endfunction

  endclass

  page_tables tables;

  // Requests
  function automatic int free_mshr();
    bit used[MSHR_COUNT];
    foreach (pending[i]) used[pending[i].mshr] = 1'b1;
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (!track[m].active && !used[m]) return m;
    end
    return -1;
  endfunction


  function automatic void send(input zt_ctx_t ctx, input zt_vpn_t vpn, input bit prefetch,
                               input bit nofill, input bit virt);
    zt_walk_req_t req;
    int mshr;
    mshr = free_mshr();
    if (mshr < 0) begin
      fail("no free MSHR in the testbench");
      return;
    end
    req = '0;
    req.valid = 1'b1;
    req.mshr = zt_mshr_id_t'(mshr);
    req.vpn = vpn;
    req.virt = virt;
    req.ctx = ctx;
    req.prefetch = prefetch;
    req.nofill = nofill;
    req.access = send_access;
    req.resent = send_resent;
    pending.push_back(req);
    walks_sent++;
  endfunction

  function automatic int active_count();
    int count;
    count = 0;
    for (int m = 0; m < MSHR_COUNT; m++) count += track[m].active;
    return count;
  endfunction

  // Compare one response with the reference walk
  function automatic void check_response(input zt_walk_rsp_t rsp);
    track_t  t;
    expect_t e;
    t = track[rsp.mshr];
    if (!t.active) begin
      fail($sformatf("response for MSHR %0d with no walk", rsp.mshr));
      return;
    end
    track[rsp.mshr].active = 0;
    last_rsp[rsp.mshr] = rsp;
    latest_rsp = rsp;
    check_update(rsp);
    walks_done++;
    if (!t.req.ctx.menv_adue && (rsp.update_failures !== '0)) begin
      fail($sformatf("MSHR %0d reports a failed update with update off", rsp.mshr));
    end
    freed_at.push_back(cycle);
    e = tables.model_walk(t.req);
    if (rsp.nofill !== (t.req.nofill || t.killed || tables.kept_a_clear)) begin
      fail($sformatf("MSHR %0d nofill %0b, expected %0b", rsp.mshr, rsp.nofill,
                     t.req.nofill || t.killed || tables.kept_a_clear));
    end
    if (t.killed_prefetch) begin
      if (rsp.fault.exc !== EXC_ACCESS || rsp.fault.reason !== RSN_NONE) begin
        fail($sformatf("killed prefetch MSHR %0d not dropped", rsp.mshr));
      end
      dropped_seen++;
      return;
    end
    reason_seen[rsp.fault.reason]++;
    if (!t.killed && jitter == 0 && arready_percent == 100 && tables.regime_of(
            t.req
        ).supported) begin
      int overhead;
      overhead = cycle - t.accept_cycle - t.reads * MEM_LATENCY;
      overhead_sum += overhead;
      overhead_count++;
      if (overhead > overhead_max) overhead_max = overhead;
    end
    if (rsp.fault.exc !== e.exc || rsp.fault.reason !== e.reason ||
        rsp.fault.gpa !== e.fault_gpa) begin
      fail($sformatf(
           "MSHR %0d vpn %h fault %s/%s gpa %h, expected %s/%s gpa %h",
           rsp.mshr,
           t.req.vpn,
           rsp.fault.exc.name(),
           rsp.fault.reason.name(),
           rsp.fault.gpa,
           e.exc.name(),
           e.reason.name(),
           e.fault_gpa
           ));
      return;
    end
    if (rsp.final_gpa_fault !== e.final_gpa_fault) begin
      fail($sformatf("MSHR %0d vpn %h final GPA fault flag %0b, expected %0b", rsp.mshr, t.req.vpn,
                     rsp.final_gpa_fault, e.final_gpa_fault));
    end
    if (rsp.fault.implicit !== e.implicit || rsp.gpa !== e.gpa) begin
      fail($sformatf(
           "MSHR %0d gpa %h implicit %0b, expected gpa %h",
           rsp.mshr,
           rsp.gpa,
           rsp.fault.implicit,
           e.gpa
           ));
    end
    if (rsp.entry.tag.virt !== t.req.virt || rsp.entry.tag.vpn !== t.req.vpn ||
        rsp.entry.tag.asid !== zt_ctx_asid(
            t.req.ctx, t.req.virt
        ) || rsp.entry.tag.vmid !== zt_ctx_vmid(
            t.req.ctx, t.req.virt
        )) begin
      fail($sformatf("MSHR %0d tag identity wrong", rsp.mshr));
    end
    if (e.exc != EXC_NONE) begin
      if (rsp.entry.leaf.perm_vs !== e.perm_vs || rsp.entry.leaf.vs_size !== e.vs_size) begin
        fail($sformatf(
             "MSHR %0d fault keeps VS leaf %h size %0d, expected %h size %0d",
             rsp.mshr,
             rsp.entry.leaf.perm_vs,
             int'(rsp.entry.leaf.vs_size),
             e.perm_vs,
             int'(e.vs_size)
             ));
      end
      return;
    end
    size_seen[rsp.entry.tag.size]++;
    if (rsp.entry.tag.size < rsp.entry.leaf.vs_size) fractured_seen++;
    if (rsp.entry.leaf.ppn !== e.ppn || rsp.entry.tag.size !== e.size ||
        rsp.entry.leaf.vs_size !== e.vs_size || rsp.entry.leaf.perm_vs !== e.perm_vs ||
        rsp.entry.leaf.perm_g !== e.perm_g || rsp.entry.leaf.pbmt !== e.pbmt ||
        rsp.entry.tag.glob !== e.glob || rsp.entry.tag.s1_bare !== e.s1_bare ||
        rsp.entry.tag.g_bare !== e.g_bare) begin
      fail($sformatf(
           {
             "MSHR %0d vpn %h: ppn %h size %0d perm %h/%h pbmt %0d glob %0b bare %0b%0b,",
             " expected ppn %h size %0d perm %h/%h pbmt %0d glob %0b bare %0b%0b"
           },
           rsp.mshr,
           t.req.vpn,
           rsp.entry.leaf.ppn,
           int'(rsp.entry.tag.size),
           rsp.entry.leaf.perm_vs,
           rsp.entry.leaf.perm_g,
           rsp.entry.leaf.pbmt,
           rsp.entry.tag.glob,
           rsp.entry.tag.s1_bare,
           rsp.entry.tag.g_bare,
           e.ppn,
           int'(e.size),
           e.perm_vs,
           e.perm_g,
           e.pbmt,
           e.glob,
           e.s1_bare,
           e.g_bare
           ));
    end
  endfunction

  // Kill every active walk the fence covers. How far a walk has gone decides an address
  // kill, so the walker's own choice is taken when it lies between the 4 KiB page and the root
  // page, and a walk accepted in the kill cycle is compared at its root page size.
  function automatic void apply_kill(input zt_fence_t fence);
    bit ctx_hit;
    bit must;
    bit may;
    bit dut_kill;
    zt_vpn_t fence_vpn;
    zt_vpn_t mask_4k;
    zt_vpn_t mask_root;
    fence_vpn = zt_va_vpn(fence.addr);
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (!track[m].active) continue;
      ctx_hit = zt_fence_hits_ctx(fence, track[m].req.virt,
                                  zt_ctx_vmid(track[m].req.ctx, track[m].req.virt),
                                  zt_ctx_asid(track[m].req.ctx, track[m].req.virt));
      mask_4k = zt_size_mask(SIZE_4K);
      mask_root = zt_size_mask(zt_ctx_root_size(track[m].req.ctx, track[m].req.virt));
      must = ctx_hit && (!zt_fence_va_filter(fence) ||
                         ((track[m].req.vpn & mask_4k) == (fence_vpn & mask_4k)));
      may = ctx_hit && (!zt_fence_va_filter(fence) ||
                        ((track[m].req.vpn & mask_root) == (fence_vpn & mask_root)));
      if (track[m].accept_cycle == cycle) dut_kill = may;
      else dut_kill = dut_killed[m];
      if (must && !dut_kill && !dut_protected[m]) begin
        fail($sformatf("fence covering MSHR %0d did not kill its walk", m));
      end
      if (!may && dut_kill) fail($sformatf("fence killed the walk of MSHR %0d outside its page", m));
      if (dut_kill) begin
        if (!track[m].killed && track[m].prefetch) track[m].killed_prefetch = 1;
        track[m].killed = 1;
        kills_seen++;
      end
      if (dut_protected[m] && dut_killed[m]) fail($sformatf("protected walk of MSHR %0d killed", m));
    end
  endfunction

  // Record the walker's kills by MSHR before the edge that applies them
  always @(negedge clk) begin
    dut_killed = '{default: 0};
    dut_protected = '{default: 0};
    for (int i = 0; i < WALK_CTX; i++) begin
      if (!u_dut.ctx_idle[i]) begin
        dut_killed[u_dut.ctx_q[i].mshr] = u_dut.kill_hit[i];
        if (u_dut.kill_hit[i] && (u_dut.ctx_q[i].state >= zt_ptw_pkg::CTX_DECIDE)) kills_in_update++;
        dut_protected[u_dut.ctx_q[i].mshr] = u_dut.protect[i];
      end
    end
  end

  // Memory, PMP and L2 models, one edge at a time
  zt_fence_t kill_fence;
  bit kill_now;
  int unsigned kill_stage;
  int unsigned hold_cycles;
  int unsigned kills_seen;
  bit dut_killed[MSHR_COUNT];
  bit dut_protected[MSHR_COUNT];
  int promote_mshr;
  int race_mshr;
  int race_promote_mshr;
  bit race_met;
  int event_prefetch_reads;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // check and retire responses
      if (ptw_l2_rsp.valid && !slice_clamp) check_response(ptw_l2_rsp);

      // accept requests
      if (l2_ptw_req.valid && (l2_ptw_req.prefetch ? ptw_l2_pref_ready : ptw_l2_ready) &&
          walker_rst_n) begin
        track[l2_ptw_req.mshr].req = l2_ptw_req;
        track[l2_ptw_req.mshr].active = 1;
        track[l2_ptw_req.mshr].killed = 0;
        track[l2_ptw_req.mshr].killed_prefetch = 0;
        track[l2_ptw_req.mshr].promoted = 0;
        track[l2_ptw_req.mshr].reads = 0;
        track[l2_ptw_req.mshr].prefetch = l2_ptw_req.prefetch;
        track[l2_ptw_req.mshr].accept_cycle = cycle;
        void'(pending.pop_front());
      end

      if (fence_ptw_kill.valid) apply_kill(fence_ptw_kill.fence);

      // Drop a prefetch walk that the L2 has released, also one accepted in this cycle
      for (int m = 0; m < MSHR_COUNT; m++) begin
        if (l2_ptw_kill[m] && track[m].active && track[m].prefetch) begin
          track[m].killed = 1;
          track[m].killed_prefetch = 1;
        end
      end
      if (l2_ptw_promote.valid) begin
        track[l2_ptw_promote.mshr].prefetch = 0;
        track[l2_ptw_promote.mshr].promoted = 1;
      end

      if (active_count() > busy_max) busy_max = active_count();
      if (reads.size() > reads_max) reads_max = reads.size();
      for (int m = 0; m < MSHR_COUNT; m++) begin
        // A walk answered while the slice is clamped is abandoned, not retired
        if (ptw_idle && !slice_clamp && track[m].active && track[m].accept_cycle < cycle - 1) begin
          fail($sformatf("ptw_idle with MSHR %0d walking", m));
        end
      end
      event_walks += event_demand_walk + event_prefetch_walk;
      event_reads += event_demand_read + event_prefetch_read;
      event_prefetch_reads += event_prefetch_read;
      event_kills += event_killed;

      // present the next request, never while the slice is clamped
      if (pending.size() > 0 && !slice_clamp) l2_ptw_req <= pending[0];
      else l2_ptw_req <= '0;
      // show the fence to the walker for two cycles, as the fence unit does, and kill once
      // no protected walk holds it
      fence_ptw_kill <= '0;
      if (kill_stage == 2 && !ptw_fence_hold) begin
        fence_ptw_kill.valid <= 1'b1;
        fence_ptw_kill.fence <= fence_ptw_probe.fence;
        fence_ptw_probe <= '0;
        kill_stage = 0;
      end else if (kill_stage == 2) begin
        hold_cycles++;
      end else if (kill_stage == 1) begin
        kill_stage = 2;
      end else if (kill_now) begin
        fence_ptw_probe.valid <= 1'b1;
        fence_ptw_probe.fence <= kill_fence;
        kill_now = 0;
        kill_stage = 1;
      end
      // Mark the cycle in which a promotion notice meets the PMP answer of the racing walk
      if (race_mshr >= 0 && l2_ptw_promote.valid && l2_ptw_promote.promote &&
          (l2_ptw_promote.mshr != zt_mshr_id_t'(race_mshr)) && u_dut.answer_valid &&
          !u_dut.ctx_idle[u_dut.answer_index] &&
          (u_dut.ctx_q[u_dut.answer_index].mshr == zt_mshr_id_t'(race_mshr)) &&
          (u_dut.ctx_q[u_dut.answer_index].state == zt_ptw_pkg::CTX_PMP)) begin
        race_met = 1;
      end

      // Promote one MSHR so that its notice arrives with the PMP answer of the racing walk
      if (race_promote_mshr >= 0 && ptw_pmp_req.valid && !ptw_pmp_req.write &&
          (owner_of(ptw_pmp_req.addr) == race_mshr)) begin
        promote_mshr = race_promote_mshr;
        race_promote_mshr = -1;
      end

      l2_ptw_promote <= '0;
      if (promote_mshr >= 0) begin
        l2_ptw_promote.valid <= 1'b1;
        l2_ptw_promote.mshr  <= zt_mshr_id_t'(promote_mshr);
        l2_ptw_promote.promote <= 1'b1;
        l2_ptw_promote.access <= promote_access;
        promote_mshr = -1;
      end

      // PMP answers one cycle later; a denied read must never reach AR
      pmp_ptw_rsp.valid <= ptw_pmp_req.valid;
      pmp_ptw_rsp.allow <= !tables.pmp_deny.exists(ptw_pmp_req.addr[PA_W-1:12]) &&
          !(ptw_pmp_req.write && tables.pmp_write_deny.exists(ptw_pmp_req.addr[PA_W-1:12])) &&
          !(!ptw_pmp_req.write && tables.pmp_deny_once.exists(ptw_pmp_req.addr[PA_W-1:12]));
      if (ptw_pmp_req.valid && !ptw_pmp_req.write) begin
        tables.pmp_deny_once.delete(ptw_pmp_req.addr[PA_W-1:12]);
      end
      if (ptw_pmp_req.valid && ptw_pmp_req.write) write_checks++;
      if (ptw_guard_arvalid && guard_ptw_arready) begin
        int m;
        if (id_atomic_open[ptw_guard_ar.id]) begin
          fail($sformatf("read on ID %0d while its atomic is out", ptw_guard_ar.id));
        end
        id_read_open[ptw_guard_ar.id] = 1;
        if (tables.pmp_deny.exists(ptw_guard_ar.addr[PA_W-1:12])) begin
          fail($sformatf("read of denied address %h issued", ptw_guard_ar.addr));
        end
        if (ptw_guard_ar.len !== 8'd0 || ptw_guard_ar.size !== 3'd3 ||
            ptw_guard_ar.burst !== 2'b01) begin
          fail("AR is not a single 64-bit INCR beat");
        end
        ar_count++;
        m = owner_of(ptw_guard_ar.addr);
        if (m >= 0) track[m].reads++;
        ar_order_mshr.push_back(m);
        ar_order_prefetch.push_back((m >= 0) ? int'(track[m].prefetch) : -1);
      end

      // take AR with random back-pressure; data is read at acceptance
      if (guard_mem_arvalid && mem_guard_arready) begin
        read_t rd;
        rd.id = guard_mem_ar.id;
        rd.addr = guard_mem_ar.addr;
        rd.data = tables.read_word(guard_mem_ar.addr);
        rd.resp = tables.bus_error.exists(guard_mem_ar.addr[PA_W-1:3]) ?
            tables.bus_error[guard_mem_ar.addr[PA_W-1:3]] : AXI_RESP_OKAY;
        if (tables.value_once.exists(guard_mem_ar.addr[PA_W-1:3])) begin
          rd.data = tables.value_once[guard_mem_ar.addr[PA_W-1:3]];
          tables.value_once.delete(guard_mem_ar.addr[PA_W-1:3]);
        end
        if (tables.bus_error_once.exists(guard_mem_ar.addr[PA_W-1:3])) begin
          rd.resp = tables.bus_error_once[guard_mem_ar.addr[PA_W-1:3]];
          tables.bus_error_once.delete(guard_mem_ar.addr[PA_W-1:3]);
        end
        rd.due = cycle + MEM_LATENCY + ((jitter > 0) ? $urandom_range(jitter, 0) : 0);
        foreach (reads[i]) begin
          if (reads[i].id == rd.id) fail($sformatf("second read on ID %0d", rd.id));
        end
        reads.push_back(rd);
        note_ar(rd.id);
      end
      mem_guard_arready <= ($urandom_range(99, 0) < arready_percent);

      // return one due read, chosen at random among the due ones
      mem_guard_rvalid  <= 1'b0;
      begin
        int due[$];
        due.delete();
        foreach (reads[i]) if (reads[i].due <= cycle + 1) due.push_back(i);
        if (due.size() > 0) begin
          int pick;
          pick = due[$urandom_range(due.size()-1, 0)];
          mem_guard_rvalid <= 1'b1;
          mem_guard_r.id   <= reads[pick].id;
          mem_guard_r.data <= reads[pick].data;
          mem_guard_r.resp <= reads[pick].resp;
          mem_guard_r.last <= 1'b1;
          note_r(reads[pick], cycle + 1);
          reads.delete(pick);
        end
      end

      atomic_model();

      if (cycle > max_cycles) begin
        $error("cycle watchdog expired with %0d walks open", active_count());
        $finish;
      end
    end
  end

  // Atomics: take AW and W with random back-pressure, apply AtomicCompare to the image when
  // the AW and both W beats are in, and return R and B on their own delays. A change planted
  // for the PTE is written just before the compare, as another core would.

  // The write channels draw from their own seed, so that the tests without atomics see the
  // same random stream as before the channels existed
  int unsigned write_seed;

  function automatic int random_percent();
    int value;
    value = $random(write_seed);
    return int'(unsigned'(value) % 100);
  endfunction

  function automatic void atomic_model();
    event_atomics += event_atomic;
    event_mismatches += int'(event_mismatch);
    if (event_mismatch > 1) event_double++;

    // follow what the walker has seen
    if (walker_rvalid && !atomic_rvalid) id_read_open[walker_r.id] = 0;
    if (atomic_rvalid) id_atomic_r[atomic_beat.id] = 1;
    if (mem_bvalid && ptw_bready) id_atomic_b[mem_b.id] = 1;
    for (int id = 0; id < 8; id++) begin
      if (id_atomic_open[id] && id_atomic_r[id] && id_atomic_b[id]) id_atomic_open[id] = 0;
    end

    if (ptw_awvalid && mem_awready) begin
      if (id_read_open[ptw_aw.id] || id_atomic_open[ptw_aw.id]) begin
        fail($sformatf("atomic on ID %0d while a transaction is out", ptw_aw.id));
      end
      if (int'(ptw_aw.id) >= WALK_CTX) fail("AWID outside the walk contexts");
      if (ptw_aw.len !== 8'd1 || ptw_aw.size !== 3'd3 || ptw_aw.atop !== AXI_ATOP_COMPARE ||
          ptw_aw.burst !== (ptw_aw.addr[3] ? AXI_BURST_WRAP : AXI_BURST_INCR) ||
          ptw_aw.addr[2:0] !== 3'd0) begin
        fail($sformatf("AW of %h is not an AtomicCompare of one PTE", ptw_aw.addr));
      end
      if (tables.pmp_write_deny.exists(ptw_aw.addr[PA_W-1:12]) ||
          tables.pmp_deny.exists(ptw_aw.addr[PA_W-1:12])) begin
        fail($sformatf("atomic to write-denied address %h issued", ptw_aw.addr));
      end
      id_atomic_open[ptw_aw.id] = 1;
      id_atomic_r[ptw_aw.id] = 0;
      id_atomic_b[ptw_aw.id] = 0;
      aw_wait.push_back(ptw_aw);
      aw_count++;
    end
    if (ptw_wvalid && mem_wready) begin
      if (ptw_w.strb !== 8'hff) fail("W strobes not all set");
      if (ptw_w.last !== (w_wait.size() % 2 == 1)) fail("WLAST not on the second beat");
      w_wait.push_back(ptw_w.data);
    end
    mem_awready <= (random_percent() < arready_percent);
    mem_wready  <= (random_percent() < arready_percent);

    // apply one atomic
    if (aw_wait.size() > 0 && w_wait.size() >= 2) begin
      atomic_t at;
      zt_axi_aw_t aw;
      logic [63:0] compare;
      logic [63:0] swap;
      logic [PA_W-4:0] word;
      aw = aw_wait.pop_front();
      compare = w_wait.pop_front();
      swap = w_wait.pop_front();
      word = aw.addr[PA_W-1:3];
      at.id = aw.id;
      at.addr = aw.addr;
      at.r_resp = tables.atomic_r_error.exists(word) ? tables.atomic_r_error[word] : AXI_RESP_OKAY;
      at.b_resp = tables.atomic_b_error.exists(word) ? tables.atomic_b_error[word] : AXI_RESP_OKAY;
      if (tables.change_before_atomic.exists(word)) begin
        tables.write_word(aw.addr, tables.read_word(aw.addr) | tables.change_before_atomic[word]);
        tables.change_before_atomic.delete(word);
      end
      if (tables.value_after_atomic.exists(word)) begin
        tables.value_once[word] = tables.value_after_atomic[word];
        tables.value_after_atomic.delete(word);
      end
      if (tables.bus_error_after_atomic.exists(word)) begin
        tables.bus_error_once[word] = tables.bus_error_after_atomic[word];
        tables.bus_error_after_atomic.delete(word);
      end
      if (tables.pmp_deny_after_atomic.exists(word)) begin
        tables.pmp_deny_once[aw.addr[PA_W-1:12]] = 1'b1;
        tables.pmp_deny_after_atomic.delete(word);
      end
      at.old = tables.read_word(aw.addr);
      if (at.old != compare && at.r_resp == AXI_RESP_OKAY && at.b_resp == AXI_RESP_OKAY) begin
        atomic_mismatches++;
      end
      if (at.old == compare && at.r_resp == AXI_RESP_OKAY && at.b_resp == AXI_RESP_OKAY) begin
        tables.write_word(aw.addr, swap);
      end
      if (((swap & ~compare) & ~64'hc0) != 0) fail("swap value changes more than A and D");
      at.r_due = cycle + MEM_LATENCY + ((jitter > 0) ? $urandom_range(jitter, 0) : 0);
      at.b_due = cycle + $urandom_range(MEM_LATENCY + jitter, 2) + b_extra;
      if (atomic_hold) begin
        at.r_due = cycle + ATOMIC_HOLD_CYCLES;
        at.b_due = cycle + ATOMIC_HOLD_CYCLES;
      end
      at.r_sent = 0;
      at.b_sent = 0;
      atomics.push_back(at);
    end

    // return R in a cycle without a guard beat, and B at any time
    atomic_rvalid <= 1'b0;
    mem_bvalid <= 1'b0;
    foreach (atomics[i]) begin
      if (!atomics[i].r_sent && atomics[i].r_due <= cycle && !mem_guard_rvalid) begin
        atomic_rvalid <= 1'b1;
        atomic_beat.id <= atomics[i].id;
        atomic_beat.data <= atomics[i].old;
        atomic_beat.resp <= atomics[i].r_resp;
        atomic_beat.last <= 1'b1;
        atomics[i].r_sent = 1;
        if (atomics[i].b_sent) b_before_r++;
        break;
      end
    end
    foreach (atomics[i]) begin
      if (!atomics[i].b_sent && atomics[i].b_due <= cycle) begin
        mem_bvalid <= 1'b1;
        mem_b.id <= atomics[i].id;
        mem_b.resp <= atomics[i].b_resp;
        atomics[i].b_sent = 1;
        break;
      end
    end
    for (int i = atomics.size() - 1; i >= 0; i--) begin
      if (atomics[i].r_sent && atomics[i].b_sent) atomics.delete(i);
    end
  endfunction

  // Follow each ID: a beat holding a pointer is continued by the next AR on that ID
  int id_r_cycle  [8];
  bit id_continues[8];

  function automatic void note_ar(input logic [AXI_ID_W-1:0] id);
    int added;
    if (!id_continues[id]) return;
    id_continues[id] = 0;
    added = cycle - id_r_cycle[id];
    added_sum += added;
    added_count++;
    if (added > added_max) added_max = added;
  endfunction

  function automatic void note_r(input read_t rd, input int when);
    id_r_cycle[rd.id]   = when;
    id_continues[rd.id] = (rd.resp == AXI_RESP_OKAY) && rd.data[0] && (rd.data[3:1] == 3'b000);
  endfunction

  // Owner of an AR, found by its PTE address on the walk's path
  function automatic int owner_of(input logic [PA_W-1:0] addr);
    for (int m = 0; m < MSHR_COUNT; m++) begin
      regime_t regime;
      regime = tables.regime_of(track[m].req);
      if (track[m].active && regime.supported) begin
        for (int level = 0; level < tables.levels_of(regime.mode); level++) begin
          if (tables.path_address(
                  regime.root, regime.mode, track[m].req.vpn, level, regime.g_stage
              ) == addr) begin
            return m;
          end
        end
      end
    end
    return -1;
  endfunction

  // Tests

  zt_ppn_t space_root[4];
  logic [3:0] space_mode[4];
  int space_kind[4];
  zt_vpn_t space_base[4];
  zt_vpn_t mapped_vpn[4][$];
  int mapped_level[4][$];




  // Root of a G-stage table: 16 KiB, aligned
  function automatic zt_ppn_t new_root(input int kind);
    zt_ppn_t root;
    if (kind != KIND_G) return tables.new_table();
    tables.next_free = (tables.next_free + 3) & ~zt_ppn_t'(3);
    root = tables.next_free;
    tables.next_free = tables.next_free + 4;
    return root;
  endfunction




  task automatic step_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // A fresh ASID for each new root, as software must use or fence when it reuses one
  function automatic zt_asid_t new_asid();
    next_asid++;
    return zt_asid_t'(16'h1000 + next_asid);
  endfunction

  // Send one fence, as software does after it changes a table the walker may cache
  task automatic send_fence(input zt_fence_kind_e kind, input bit has_vmid, input zt_vmid_t vmid);
    kill_fence = '0;
    kill_fence.kind = kind;
    kill_fence.has_vmid = has_vmid;
    kill_fence.vmid = vmid;
    kill_now = 1;
    step_cycles(2);
  endtask

  // Wait for every walk to answer
  task automatic drain();
    int start;
    start = cycle;
    while (pending.size() > 0 || active_count() > 0) @(posedge clk);
    step_cycles(4);
    $display("[%0d] drained after %0d cycles", cycle, cycle - start);
  endtask

  // Keep at most limit walks queued or open
  task automatic throttle(input int limit);
    while (pending.size() + active_count() >= limit) @(posedge clk);
  endtask

  // Page sizes of Sv39 and Sv48
  task automatic test_sizes();
    for (int space = 0; space < 2; space++) begin
      logic [3:0] mode;
      zt_ppn_t root;
      mode = (space == 0) ? MODE_SV39 : MODE_SV48;
      root = tables.new_table();
      for (int level = 0; level < tables.levels_of(mode); level++) begin
        for (int count = 0; count < 4; count++) begin
          zt_vpn_t vpn;
          logic [PA_W-1:0] addr;
          logic [1:0] pbmt;
          vpn = tables.random_vpn(mode);
          pbmt = 2'($urandom_range(2, 0));
          addr = tables.map_page(
              root,
              mode,
              vpn,
              level,
              tables.make_pte(
                  tables.random_ppn(level), tables.random_flags(), pbmt)
          );
          if (addr == '0) continue;
          send(tables.make_ctx(mode, root, 16'(space + 1), 1'b1), vpn, 1'b0, 1'b0, 1'b0);
          vpn[8:0] = 9'($urandom());
          if (level > 1) vpn[17:9] = 9'($urandom());
          send(tables.make_ctx(mode, root, 16'(space + 1), 1'b1), vpn, 1'b0, 1'b0, 1'b0);
          throttle(8);
        end
      end
      $display("[%0d] %s walks sent", cycle, (mode == MODE_SV48) ? "Sv48" : "Sv39");
    end
    drain();
    if (reason_seen[RSN_NONE] == 0) fail("no translation returned");
  endtask

  // One walk whose leaf, or whose PTE at a level, is the given value
  task automatic fault_case(input string label, input logic [3:0] mode, input int level,
                            input int bad_level, input logic [63:0] bad_pte, input bit pbmte);
    zt_ppn_t root;
    zt_vpn_t vpn;
    logic [PA_W-1:0] addr;
    root = tables.new_table();
    vpn = tables.random_vpn(mode);
    addr = tables.map_page(root, mode, vpn, level,
                           tables.make_pte(tables.random_ppn(level), PTE_RWXAD, 2'd0));
    if (bad_level >= 0) tables.write_word(tables.path_address(root, mode, vpn, bad_level), bad_pte);
    send(tables.make_ctx(mode, root, new_asid(), pbmte), vpn, 1'b0, 1'b0, 1'b0);
    $display("[%0d] fault case %s", cycle, label);
    throttle(8);
  endtask

  task automatic test_faults();
    zt_ppn_t table_ppn;
    table_ppn = 44'h123400;
    for (int space = 0; space < 2; space++) begin
      logic [3:0] mode;
      int top;
      mode = (space == 0) ? MODE_SV39 : MODE_SV48;
      top  = tables.levels_of(mode) - 1;
      fault_case("invalid root", mode, 0, top, 64'h0, 1'b1);
      fault_case("invalid leaf", mode, 0, 0, tables.make_pte(table_ppn, PTE_RWXAD & ~PTE_V, 0),
                 1'b1);
      fault_case("W without R", mode, 0, 0, tables.make_pte(table_ppn, PTE_V | PTE_W | PTE_A, 0),
                 1'b1);
      fault_case("W without R, X", mode, 1, 1, tables.make_pte(
                 table_ppn << 9, PTE_V | PTE_W | PTE_X | PTE_A, 0), 1'b1);
      fault_case("reserved bit 54", mode, 0, 0, tables.make_pte(table_ppn, PTE_RWXAD, 0
                 ) | (64'd1 << 54), 1'b1);
      fault_case("reserved bit 60", mode, 0, 1, tables.make_pte(table_ppn, PTE_V, 0
                 ) | (64'd1 << 60), 1'b1);
      fault_case("N set", mode, 0, 0, tables.make_pte(table_ppn, PTE_RWXAD, 0) | (64'd1 << 63),
                 1'b1);
      fault_case("pointer with A", mode, 0, 1, tables.make_pte(table_ppn, PTE_V | PTE_A, 0), 1'b1);
      fault_case("pointer with D", mode, 0, top, tables.make_pte(table_ppn, PTE_V | PTE_D, 0),
                 1'b1);
      fault_case("pointer with U", mode, 0, 1, tables.make_pte(table_ppn, PTE_V | PTE_U, 0), 1'b1);
      fault_case("pointer with PBMT", mode, 0, 1, tables.make_pte(table_ppn, PTE_V, 2'd1), 1'b1);
      fault_case("PBMT 3", mode, 0, 0, tables.make_pte(table_ppn, PTE_RWXAD, 2'd3), 1'b1);
      fault_case("PBMT without PBMTE", mode, 0, 0, tables.make_pte(table_ppn, PTE_RWXAD, 2'd2),
                 1'b0);
      fault_case("PBMT with PBMTE", mode, 0, 0, tables.make_pte(table_ppn, PTE_RWXAD, 2'd2), 1'b1);
      fault_case("pointer at level 0", mode, 0, 0, tables.make_pte(table_ppn, PTE_V, 0), 1'b1);
      fault_case("misaligned 2 MiB", mode, 1, 1, tables.make_pte(table_ppn | 1, PTE_RWXAD, 0),
                 1'b1);
      fault_case("misaligned 1 GiB", mode, 2, 2, tables.make_pte(table_ppn | 44'h200, PTE_RWXAD, 0),
                 1'b1);
      fault_case("A clear", mode, 0, 0, tables.make_pte(table_ppn, PTE_RWXAD & ~PTE_A, 0), 1'b1);
      fault_case("D clear", mode, 0, 0, tables.make_pte(table_ppn, PTE_RWXAD & ~PTE_D, 0), 1'b1);
      fault_case("invalid with W", mode, 0, 0, tables.make_pte(table_ppn, PTE_W, 0), 1'b1);
      fault_case("W without R and reserved", mode, 0, 0, tables.make_pte(table_ppn, PTE_V | PTE_W, 0
                 ) | (64'd1 << 55), 1'b1);
      fault_case("reserved and PBMT 3", mode, 0, 0, tables.make_pte(table_ppn, PTE_RWXAD, 2'd3
                 ) | (64'd1 << 56), 1'b1);
      fault_case("PBMT 3 and misaligned", mode, 1, 1, tables.make_pte(table_ppn | 3, PTE_RWXAD, 2'd3
                 ), 1'b1);
      fault_case("misaligned and A clear", mode, 1, 1, tables.make_pte(
                 table_ppn | 5, PTE_RWXAD & ~PTE_A, 0), 1'b1);
      throttle(4);
    end

    // Non-canonical VPNs and unsupported modes
    begin
      zt_vpn_t vpn;
      vpn = tables.random_vpn(MODE_SV39);
      vpn[30] = !vpn[26];
      send(tables.make_ctx(MODE_SV39, tables.new_table(), 16'h3, 1'b1), vpn, 1'b0, 1'b0, 1'b0);
      vpn = tables.random_vpn(MODE_SV48);
      vpn[36] = !vpn[35];
      send(tables.make_ctx(MODE_SV48, tables.new_table(), 16'h3, 1'b1), vpn, 1'b1, 1'b0, 1'b0);
      send(tables.make_ctx(MODE_BARE, tables.new_table(), 16'h3, 1'b1), vpn, 1'b0, 1'b0, 1'b0);
      send(tables.make_ctx(MODE_SV39, tables.new_table(), 16'h3, 1'b1), tables.random_vpn(MODE_SV39
           ), 1'b0, 1'b0, 1'b1);
      $display("[%0d] non-canonical and unsupported walks sent", cycle);
    end
    drain();
    for (int reason = RSN_INVALID; reason <= RSN_NONCANONICAL; reason++) begin
      if (reason == RSN_PERMISSION || reason == RSN_D_CLEAR) continue;
      if (reason_seen[reason] == 0) begin
        fail($sformatf("reason %s never returned", zt_reason_e'(reason)));
      end
    end
  endtask

  // PMP denial at each level, and bus errors
  task automatic test_access();
    for (int space = 0; space < 2; space++) begin
      logic [3:0] mode;
      mode = (space == 0) ? MODE_SV39 : MODE_SV48;
      for (int level = 0; level < tables.levels_of(mode); level++) begin
        zt_ppn_t root;
        zt_vpn_t vpn;
        logic [PA_W-1:0] addr;
        root = tables.new_table();
        vpn  = tables.random_vpn(mode);
        void'(tables.map_page(
            root, mode, vpn, 0, tables.make_pte(tables.random_ppn(0), PTE_RWXAD, 2'd0)
        ));
        addr = tables.path_address(root, mode, vpn, level);
        tables.pmp_deny[addr[PA_W-1:12]] = 1'b1;
        send(tables.make_ctx(mode, root, new_asid(), 1'b1), vpn, 1'b0, 1'b0, 1'b0);
        root = tables.new_table();
        vpn  = tables.random_vpn(mode);
        void'(tables.map_page(
            root, mode, vpn, 0, tables.make_pte(tables.random_ppn(0), PTE_RWXAD, 2'd0)
        ));
        addr = tables.path_address(root, mode, vpn, level);
        tables.bus_error[addr[PA_W-1:3]] = (level % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        send(tables.make_ctx(mode, root, new_asid(), 1'b1), vpn, 1'b0, 1'b0, 1'b0);
        throttle(6);
      end
      $display("[%0d] %s denial and bus-error walks sent", cycle,
               (mode == MODE_SV48) ? "Sv48" : "Sv39");
    end
    drain();
    if (reason_seen[RSN_PMP] != 7 || reason_seen[RSN_BUS_ERROR] != 7) begin
      fail($sformatf(
           "saw %0d PMP and %0d bus-error faults, expected 7 each",
           reason_seen[RSN_PMP],
           reason_seen[RSN_BUS_ERROR]
           ));
    end
  endtask

  // Address spaces with random mappings, corrupted PTEs, denials and errors
  task automatic build_spaces(input int mappings);
    for (int space = 0; space < 4; space++) begin
      space_kind[space] = (space == 0) ? KIND_HOST : $urandom_range(2, 0);
      space_mode[space] = ($urandom_range(1, 0) == 0) ? MODE_SV39 : MODE_SV48;
      space_root[space] = new_root(space_kind[space]);
      space_base[space] = tables.space_vpn(space_kind[space], space_mode[space]);
      for (int count = 0; count < mappings; count++) begin
        zt_vpn_t vpn;
        int level;
        logic [7:0] flags;
        logic [1:0] pbmt;
        vpn = space_base[space];
        vpn[20:0] = 21'($urandom());
        level = $urandom_range(9, 0);
        level = (level < 6) ? 0 : (level < 8) ? 1 : (level < 9) ? 2 : 3;
        if (level >= tables.levels_of(space_mode[space])) level = 0;
        flags = tables.random_flags();
        pbmt  = ($urandom_range(9, 0) == 0) ? 2'($urandom()) : 2'd0;

        // make one level-0 mapping in four a 64 KiB page
        if (level == 0 && $urandom_range(3, 0) == 0) begin
          vpn[3:0] = '0;
          if (map_napot(space_root[space], space_mode[space], vpn, napot_pte(
                        tables.random_ppn(0), flags, pbmt), space_kind[space] == KIND_G)) begin
            vpn[3:0] = 4'($urandom());
            mapped_vpn[space].push_back(vpn);
            mapped_level[space].push_back(0);
          end
          continue;
        end
        if (tables.map_page(
                space_root[space],
                space_mode[space],
                vpn,
                level,
                tables.make_pte(
                    tables.random_ppn(level), flags, pbmt
                ),
                space_kind[space] == KIND_G
            ) != '0) begin
          for (int i = 0; i < 9 * level; i++) vpn[i] = 1'b0;
          mapped_vpn[space].push_back(vpn);
          mapped_level[space].push_back(level);
        end
      end
    end

    // Corrupt a few PTEs on the paths
    for (int count = 0; count < mappings / 4; count++) begin
      int space;
      zt_vpn_t vpn;
      logic [PA_W-1:0] addr;
      logic [63:0] pte;
      space = $urandom_range(3, 0);
      vpn = space_base[space];
      vpn[20:0] = 21'($urandom());
      addr = tables.path_address(
          space_root[space],
          space_mode[space],
          vpn,
          $urandom_range(
              2, 0
          ),
          space_kind[space] == KIND_G
      );
      if (addr == '0) continue;
      pte = tables.read_word(addr);
      unique case ($urandom_range(
          7, 0
      ))
        0: pte[0] = 1'b0;
        1: pte[7:1] = pte[7:1] ^ 7'($urandom());
        2: pte[60:54] = 7'($urandom());
        3: pte[63] = 1'b1;
        4: pte[62:61] = 2'($urandom());
        5: pte[10] = 1'b1;
        6: pte[6] = 1'b0;
        default: pte[5] = 1'b1;
      endcase
      tables.write_word(addr, pte);
    end

    // Deny two table pages and fail two PTE reads
    for (int count = 0; count < 2; count++) begin
      int space;
      zt_vpn_t vpn;
      logic [PA_W-1:0] addr;
      space = $urandom_range(3, 0);
      vpn = space_base[space];
      vpn[20:0] = 21'($urandom());
      addr = tables.path_address(
          space_root[space],
          space_mode[space],
          vpn,
          $urandom_range(
              1, 0
          ),
          space_kind[space] == KIND_G
      );
      if (addr != '0) tables.pmp_deny[addr[PA_W-1:12]] = 1'b1;
      vpn[20:0] = 21'($urandom());
      addr = tables.path_address(
          space_root[space],
          space_mode[space],
          vpn,
          $urandom_range(
              2, 0
          ),
          space_kind[space] == KIND_G
      );
      if (addr != '0) tables.bus_error[addr[PA_W-1:3]] = 2'($urandom_range(3, 2));
    end
    $display("[%0d] built 4 address spaces with %0d mappings each", cycle, mappings);
  endtask

  task automatic random_walk(input int space, input int prefetch_percent);
    zt_vpn_t vpn;
    zt_ctx_t ctx;
    vpn = path_vpn(space);
    ctx = tables.make_space_ctx(
        space_kind[space],
        space_mode[space],
        space_root[space],
        16'(space + 16'h10),
        14'(space),
        1'($urandom_range(
            3, 0) != 0)
    );
    // Now and then a nested walk, which is answered without a walk
    if ($urandom_range(99, 0) == 0) begin
      ctx.vsatp.mode = MODE_SV39;
      ctx.hgatp.mode = MODE_SV48;
    end
    send(ctx, vpn, ($urandom_range(99, 0) < prefetch_percent), ($urandom_range(9, 0) == 0),
         space_kind[space] != KIND_HOST);
  endtask

  // Mostly VPNs near the mapped ones, sometimes anywhere
  function automatic zt_vpn_t path_vpn(input int space);
    zt_vpn_t vpn;
    int choice;
    vpn = tables.space_vpn(space_kind[space], space_mode[space]);
    choice = $urandom_range(9, 0);
    if (choice < 7 && mapped_vpn[space].size() > 0) begin
      int pick;
      pick = $urandom_range(mapped_vpn[space].size() - 1, 0);
      vpn  = mapped_vpn[space][pick];
      for (int i = 0; i < 9 * mapped_level[space][pick]; i++) vpn[i] = 1'($urandom());
    end else if (choice < 9) begin
      vpn = space_base[space];
      vpn[20:0] = 21'($urandom());
    end
    if ($urandom_range(49, 0) == 0) vpn[VPN_W-1] = !vpn[VPN_W-1];
    if (space_kind[space] == KIND_G && space_mode[space] == MODE_SV48) vpn[VPN_W-1] = 1'b0;
    return vpn;
  endfunction

  task automatic test_random(input int walks, input bit with_kills);
    int prefetch_percent;
    prefetch_percent = (WALK_CTX > 2) ? 30 : 0;
    build_spaces(200);
    for (int count = 0; count < walks; count++) begin
      throttle(MSHR_COUNT - 2);
      random_walk($urandom_range(3, 0), prefetch_percent);
      if (with_kills && $urandom_range(19, 0) == 0) begin
        kill_fence = '0;
        kill_fence.kind = zt_fence_kind_e'($urandom_range(3, 0));
        kill_fence.has_asid = $urandom_range(1, 0);
        kill_fence.asid = 16'h10 + 16'($urandom_range(3, 0));
        kill_fence.has_vmid = $urandom_range(1, 0);
        kill_fence.vmid = 14'($urandom_range(3, 0));
        kill_now = 1;
      end
      if (with_kills && $urandom_range(9, 0) == 0) begin
        int m;
        m = $urandom_range(MSHR_COUNT - 1, 0);
        if (track[m].active && track[m].prefetch) promote_mshr = m;
      end
      step_cycles($urandom_range(3, 0));
      if (count % 500 == 499) $display("[%0d] %0d walks sent", cycle, count + 1);
    end
    drain();
  endtask

  // Demand reads leave before prefetch reads that wait with them
  task automatic test_priority();
    int order[$];
    int demand_seen;
    arready_percent = 0;
    for (int count = 0; count < 5; count++) begin
      zt_ppn_t root;
      zt_vpn_t vpn;
      root = tables.new_table();
      vpn  = tables.random_vpn(MODE_SV39);
      void'(tables.map_page(
          root, MODE_SV39, vpn, 0, tables.make_pte(tables.random_ppn(0), PTE_RWXAD, 2'd0)
      ));
      send(tables.make_ctx(MODE_SV39, root, new_asid(), 1'b1), vpn, (count < 3), 1'b0, 1'b0);
    end
    step_cycles(30);
    $display("[%0d] three prefetch and two demand walks wait on AR", cycle);
    arready_percent = 100;
    step_cycles(8);
    arready_percent = 0;
    step_cycles(30);
    arready_percent = 100;
    // AR order: two prefetches held in the registers, then both demands, then the last prefetch
    demand_seen = 0;
    for (int i = 0; i < ar_order_prefetch.size() && i < 5; i++) begin
      $display("[%0d] AR %0d from MSHR %0d, %s", cycle, i, ar_order_mshr[i],
               ar_order_prefetch[i] ? "prefetch" : "demand");
      if (ar_order_prefetch[i] == 0) demand_seen++;
      if (i >= 2 && i < 4 && ar_order_prefetch[i] != 0) fail("prefetch read before demand read");
    end
    drain();
  endtask

  // A promoted prefetch is served as demand and restarts when killed
  task automatic test_promote();
    zt_ppn_t root;
    arready_percent = 0;
    root = tables.new_table();
    for (int count = 0; count < 4; count++) begin
      zt_vpn_t vpn;
      vpn = tables.random_vpn(MODE_SV48);
      void'(tables.map_page(
          root, MODE_SV48, vpn, 0, tables.make_pte(tables.random_ppn(0), PTE_RWXAD, 2'd0)
      ));
      send(tables.make_ctx(MODE_SV48, root, 16'h21, 1'b1), vpn, 1'b1, 1'b0, 1'b0);
    end
    step_cycles(20);
    promote_mshr = 3;
    step_cycles(2);
    $display("[%0d] MSHR 3 promoted", cycle);
    kill_fence = '0;
    kill_fence.kind = FENCE_SFENCE_VMA;
    kill_now = 1;
    step_cycles(2);
    arready_percent = 100;
    drain();
    if (reason_seen[RSN_NONE] != 1 || dropped_seen != 3) begin
      fail("expected three dropped prefetches and one translation");
    end
  endtask

  // A fence while the victim waits on its last PTE
  task automatic test_kill_last();
    zt_ppn_t root;
    zt_vpn_t vpn;
    zt_vpn_t other_vpn;
    logic [PA_W-1:0] leaf_addr;
    logic [PA_W-1:0] other_leaf;
    int kills_before;
    root = tables.new_table();
    vpn = tables.random_vpn(MODE_SV39);
    leaf_addr =
        tables.map_page(root, MODE_SV39, vpn, 0, tables.make_pte(44'h11111, PTE_RWXAD, 2'd0));
    other_vpn = tables.random_vpn(MODE_SV39);
    other_leaf =
        tables.map_page(root, MODE_SV39, other_vpn, 0, tables.make_pte(44'h22222, PTE_RWXAD, 2'd0));
    send(tables.make_ctx(MODE_SV39, root, 16'h31, 1'b1), vpn, 1'b0, 1'b0, 1'b0);
    send(tables.make_ctx(MODE_SV39, root, 16'h32, 1'b1), other_vpn, 1'b0, 1'b0, 1'b0);
    while (!(guard_mem_arvalid && mem_guard_arready && guard_mem_ar.addr == leaf_addr)) begin
      @(posedge clk);
    end
    step_cycles(10);
    tables.write_word(leaf_addr, tables.make_pte(44'h33333, PTE_RWXAD, 2'd0));
    kill_fence = '0;
    kill_fence.kind = FENCE_SFENCE_VMA;
    kill_fence.has_asid = 1'b1;
    kill_fence.asid = 16'h31;
    kill_now = 1;
    kills_before = event_kills;
    $display("[%0d] leaf rewritten and fence sent while the last read is out", cycle);
    step_cycles(5);
    if (!track[0].killed || track[1].killed) fail("fence covered the wrong walks");
    drain();
    if (event_kills != kills_before + 1) fail("no kill event");
  endtask

  // A demand walk killed twice is protected: a third covering fence waits until the walk has
  // answered, a fence to a page the walk can no longer produce starts at once, and the walk
  // answers without a fill
  task automatic test_protect();
    zt_ppn_t root;
    zt_vpn_t vpn;
    zt_vpn_t other_vpn;
    logic [PA_W-1:0] leaf_addr;
    int kills_before;
    int unsigned answered_at;
    int unsigned started_at;
    root = tables.new_table();
    vpn = tables.random_vpn(MODE_SV39);
    other_vpn = vpn ^ zt_vpn_t'(5'h10);
    leaf_addr =
        tables.map_page(root, MODE_SV39, vpn, 0, tables.make_pte(44'h44444, PTE_RWXAD, 2'd0));
    void'(tables.map_page(root, MODE_SV39, other_vpn, 0,
                          tables.make_pte(44'h55555, PTE_RWXAD, 2'd0)));
    send(tables.make_ctx(MODE_SV39, root, 16'h41, 1'b1), vpn, 1'b0, 1'b0, 1'b0);
    kills_before = event_kills;

    // two ASID fences while the walk runs
    for (int k = 0; k < 2; k++) begin
      step_cycles(15);
      fence_filter(FENCE_SFENCE_VMA, 1'b1, 16'h41, 1'b0, '0, 1'b0, '0);
      step_cycles(4);
    end
    if (!track[0].active || event_kills != kills_before + 2) fail("walk not killed twice");

    // wait until the restarted walk reads its leaf
    while (!(guard_mem_arvalid && mem_guard_arready && guard_mem_ar.addr == leaf_addr)) begin
      @(posedge clk);
    end

    // a fence to the neighbouring 64 KiB page cannot hit the walk at level 0, so it starts at
    // once. A fence to the neighbouring 4 KiB page would wait, because a level-0 PTE can still
    // map a 64 KiB page.
    hold_cycles = 0;
    fence_filter(FENCE_SFENCE_VMA, 1'b1, 16'h41, 1'b0, '0, 1'b1, {14'd0, other_vpn, 12'd0});
    while (kill_stage != 0) @(posedge clk);
    if (hold_cycles != 0) fail("a fence to another page was held");
    if (event_kills != kills_before + 2) fail("a fence to another page killed the walk");

    // a fence to the walk's page waits for its answer
    hold_cycles = 0;
    started_at = cycle;
    fence_filter(FENCE_SFENCE_VMA, 1'b1, 16'h41, 1'b0, '0, 1'b1, {14'd0, vpn, 12'd0});
    while (track[0].active) begin
      if (kill_stage == 0) fail("the held fence started before the walk answered");
      @(posedge clk);
    end
    answered_at = cycle;
    while (kill_stage != 0) @(posedge clk);
    $display("[%0d] covering fence held %0d cycles, walk answered %0d cycles after the fence",
             cycle, hold_cycles, answered_at - started_at);
    if (hold_cycles == 0) fail("the fence to a protected walk was not held");
    drain();
    if (event_kills != kills_before + 2) fail("the protected walk was killed");
  endtask

  // Killed prefetches are dropped; uncovered ones finish
  task automatic test_kill_prefetch();
    zt_ppn_t root;
    root = tables.new_table();
    for (int count = 0; count < 4; count++) begin
      zt_vpn_t vpn;
      vpn = tables.random_vpn(MODE_SV39);
      void'(tables.map_page(
          root, MODE_SV39, vpn, 0, tables.make_pte(tables.random_ppn(0), PTE_RWXAD, 2'd0)
      ));
      send(tables.make_ctx(MODE_SV39, root, 16'h40 + 16'(count % 2), 1'b1), vpn, (count < 3), 1'b0,
           1'b0);
    end
    step_cycles(60);
    kill_fence = '0;
    kill_fence.kind = FENCE_SFENCE_VMA;
    kill_fence.has_asid = 1'b1;
    kill_fence.asid = 16'h40;
    kill_now = 1;
    $display("[%0d] fence for ASID 0x40 sent", cycle);
    drain();
  endtask

  task automatic test_nofill();
    zt_ppn_t root;
    root = tables.new_table();
    for (int count = 0; count < 6; count++) begin
      zt_vpn_t vpn;
      vpn = tables.random_vpn(MODE_SV48);
      void'(tables.map_page(
          root,
          MODE_SV48,
          vpn,
          count % 3,
          tables.make_pte(
              tables.random_ppn(count % 3), PTE_RWXAD, 2'd0)
      ));
      send(tables.make_ctx(MODE_SV48, root, 16'h50, 1'b1), vpn, 1'b0, (count % 2 == 0), 1'b0);
    end
    drain();
  endtask

  // First-stage-only and G-stage-only walks with V=1
  task automatic test_virt();
    for (int kind = KIND_VS; kind <= KIND_G; kind++) begin
      for (int space = 0; space < 2; space++) begin
        logic [3:0] mode;
        zt_ppn_t root;
        mode = (space == 0) ? MODE_SV39 : MODE_SV48;
        root = new_root(kind);
        for (int level = 0; level < tables.levels_of(mode); level++) begin
          for (int count = 0; count < 3; count++) begin
            zt_vpn_t vpn;
            logic [1:0] pbmt;
            logic [PA_W-1:0] addr;
            vpn = tables.space_vpn(kind, mode);
            pbmt = 2'($urandom_range(2, 0));
            addr = tables.map_page(
                root,
                mode,
                vpn,
                level,
                tables.make_pte(
                    tables.random_ppn(level), tables.random_flags() | PTE_U, pbmt
                ),
                kind == KIND_G
            );
            if (addr == '0) continue;
            send(tables.make_space_ctx(kind, mode, root, 16'h70, 14'h5, 1'(count != 0)), vpn, 1'b0,
                 1'b0, 1'b1);
            vpn[8:0] = ~vpn[8:0];
            send(tables.make_space_ctx(kind, mode, root, 16'h70, 14'h5, 1'b1), vpn, 1'b0, 1'b0,
                 1'b1);
            throttle(8);
          end
        end
        $display("[%0d] %s %s walks sent", cycle, (kind == KIND_G) ? "G-stage" : "VS-stage",
                 (mode == MODE_SV48) ? "Sv48" : "Sv39");
      end
    end

    // GPA out of range for Sv39x4, and a nested walk
    begin
      zt_vpn_t vpn;
      zt_ctx_t ctx;
      vpn = tables.random_gpa_vpn(MODE_SV39);
      vpn[30] = 1'b1;
      send(tables.make_space_ctx(KIND_G, MODE_SV39, new_root(KIND_G), 16'h70, 14'h5, 1'b1), vpn,
           1'b0, 1'b0, 1'b1);
      ctx = tables.make_space_ctx(KIND_VS, MODE_SV39, tables.new_table(), 16'h70, 14'h6, 1'b1);
      ctx.hgatp.mode = MODE_SV39;
      send(ctx, tables.random_vpn(MODE_SV39), 1'b0, 1'b0, 1'b1);
      $display("[%0d] out-of-range GPA and nested walk sent", cycle);
    end
    drain();
    if (reason_seen[RSN_GPA_RANGE] != 1) fail("no GPA range fault");
    if (reason_seen[RSN_PBMT] == 0) fail("no PBMT fault");
  endtask

  // Nested walks over every pair of modes, with G-stage faults on the way
  task automatic test_nested();
    for (int pair = 0; pair < 4; pair++) begin
      logic [3:0] vs_mode;
      logic [3:0] g_mode;
      zt_ppn_t g_root;
      zt_ppn_t vs_root;
      zt_ctx_t ctx;
      vs_mode = (pair % 2 == 0) ? MODE_SV39 : MODE_SV48;
      g_mode = (pair < 2) ? MODE_SV39 : MODE_SV48;
      g_root = new_root(KIND_G);
      vs_root = tables.new_guest_table(g_root, g_mode);
      ctx = '0;
      ctx.vsatp.mode = vs_mode;
      ctx.vsatp.asid = 16'ha0;
      ctx.vsatp.ppn = vs_root;
      ctx.hgatp.mode = g_mode;
      ctx.hgatp.vmid = 14'h9;
      ctx.hgatp.ppn = g_root;
      ctx.henv_pbmte = 1'b1;
      ctx.menv_pbmte = 1'b1;
      for (int count = 0; count < 12; count++) begin
        zt_vpn_t vpn;
        zt_vpn_t final_vpn;
        zt_ppn_t guest_ppn;
        int vs_level;
        int g_level;
        vpn = tables.random_vpn(vs_mode);
        vs_level = $urandom_range(tables.levels_of(vs_mode) - 1, 0);
        if (vs_level == 3) vs_level = 2;
        guest_ppn = zt_ppn_t'($urandom_range(32'h0fff_ffff, 32'h0010_0000));
        for (int i = 0; i < 9 * vs_level; i++) guest_ppn[i] = 1'b0;
        if (!tables.vs_map_page(
                vs_root,
                vs_mode,
                vpn,
                vs_level,
                tables.make_pte(
                    guest_ppn, tables.random_flags(), 2'($urandom_range(2, 0))
                ),
                g_root,
                g_mode
            )) begin
          continue;
        end
        final_vpn = zt_vpn_t'(guest_ppn);
        for (int i = 0; i < 9 * vs_level; i++) final_vpn[i] = vpn[i];
        g_level = $urandom_range(2, 0);
        if (count % 6 != 5) begin
          void'(tables.map_page(
              g_root,
              g_mode,
              final_vpn,
              g_level,
              tables.make_pte(
                  tables.random_ppn(
                      g_level
                  ),
                  tables.random_flags() | PTE_U,
                  2'($urandom_range(
                      2, 0))
              ),
              1
          ));
        end
        send(ctx, vpn, (count % 4 == 3) && (WALK_CTX > 2), 1'b0, 1'b1);
        if (count == 7) begin
          while (pending.size() > 0) @(posedge clk);
          step_cycles(30 * pair);
          kill_fence = '0;
          kill_fence.kind = FENCE_HFENCE_VVMA;
          kill_fence.vmid = 14'h9;
          kill_fence.has_asid = (pair % 2 == 0);
          kill_fence.asid = 16'ha0;
          kill_now = 1;
        end
        throttle(8);
      end
      $display("[%0d] nested %s over %s walks sent", cycle,
               (vs_mode == MODE_SV48) ? "Sv48" : "Sv39",
               (g_mode == MODE_SV48) ? "Sv48x4" : "Sv39x4");

      // Take U away from the G leaf of the VS root, so reading it is a guest-page fault
      drain();
      begin
        logic [PA_W-1:0] addr;
        addr = tables.path_address(g_root, g_mode, zt_vpn_t'(vs_root), 0, 1);
        tables.write_word(addr, tables.read_word(addr) & ~64'(PTE_U));
        send_fence(FENCE_HFENCE_GVMA, 1'b1, 14'h9);
        send(ctx, tables.random_vpn(vs_mode), 1'b0, 1'b0, 1'b1);
        send(ctx, tables.random_vpn(vs_mode), WALK_CTX > 2, 1'b0, 1'b1);
      end
      drain();

      // The next pair reuses the VMID and ASID with new roots
      send_fence(FENCE_HFENCE_GVMA, 1'b1, 14'h9);
      send_fence(FENCE_HFENCE_VVMA, 1'b1, 14'h9);
    end
    if (reason_seen[RSN_PERMISSION] == 0) fail("no implicit G-stage permission fault");
  endtask

  // A fence at every offset from the start of a demand and a prefetch walk
  task automatic test_kill_sweep();
    zt_ppn_t root;
    root = tables.new_table();
    arready_percent = 60;
    for (int offset = 0; offset < 120; offset += 2) begin
      zt_vpn_t vpn;
      vpn = tables.random_vpn(MODE_SV39);
      void'(tables.map_page(
          root,
          MODE_SV39,
          vpn,
          offset % 3,
          tables.make_pte(
              tables.random_ppn(offset % 3), PTE_RWXAD, 2'd0)
      ));
      send(tables.make_ctx(MODE_SV39, root, 16'h80, 1'b1), vpn, 1'b0, 1'b0, 1'b0);
      send(tables.make_ctx(MODE_SV39, root, 16'h80, 1'b1), vpn, 1'b1, 1'b0, 1'b0);
      while (pending.size() > 0) @(posedge clk);
      step_cycles(offset);
      kill_fence = '0;
      kill_fence.kind = (offset % 4 == 0) ? FENCE_FLUSH_ALL : FENCE_SFENCE_VMA;
      kill_fence.has_asid = (offset % 8 == 2);
      kill_fence.asid = 16'h80;
      kill_now = 1;
      drain();
    end
    $display("[%0d] fences swept over 120 cycles of walks, %0d prefetches dropped", cycle,
             dropped_seen);
  endtask

  // Slice reset with reads outstanding and an AR stalled, then walks in the first cycle after
  task automatic test_slice_reset();
    zt_ppn_t old_root;
    zt_ppn_t new_root;
    zt_vpn_t vpn[8];
    old_root = tables.new_table();
    new_root = tables.new_table();
    for (int i = 0; i < 8; i++) begin
      vpn[i] = tables.random_vpn(MODE_SV39);
      void'(tables.map_page(
          old_root, MODE_SV39, vpn[i], 0, tables.make_pte(44'h1000 + 44'(i), PTE_RWXAD, 2'd0)
      ));
      void'(tables.map_page(
          new_root, MODE_SV39, vpn[i], 0, tables.make_pte(44'h2000 + 44'(i), PTE_RWXAD, 2'd0)
      ));
    end
    for (int round = 0; round < 6; round++) begin
      arready_percent = 100;
      for (int i = 0; i < WALK_CTX; i++) begin
        send(tables.make_ctx(MODE_SV39, old_root, 16'h90, 1'b1), vpn[i], 1'b0, 1'b0, 1'b0);
      end
      step_cycles(20 + 25 * round);
      arready_percent = 0;
      step_cycles(3);
      $display("[%0d] round %0d: slice reset with %0d reads out and AR %s", cycle, round,
               reads.size(), guard_mem_arvalid ? "stalled" : "idle");
      slice_clamp <= 1'b1;
      step_cycles(2);
      slice_rst_n <= 1'b0;
      step_cycles(1);
      abandoned += active_count() + pending.size();
      event_walks += pending.size();
      for (int m = 0; m < MSHR_COUNT; m++) track[m].active = 0;
    for (int m = 0; m < MSHR_COUNT; m++) mshr_page[m] = -1;
      pending.delete();
      step_cycles(3);
      arready_percent = 100;
      step_cycles(5);
      slice_rst_n <= 1'b1;
      step_cycles(2);
      for (int i = 0; i < WALK_CTX; i++) begin
        send(tables.make_ctx(MODE_SV39, new_root, 16'h91, 1'b1), vpn[i], 1'b0, 1'b0, 1'b0);
      end

      // Open at a falling edge, so that the first open cycle already carries a walk
      @(negedge clk);
      slice_clamp = 1'b0;
      l2_ptw_req  = pending[0];
      if (!ptw_l2_ready) fail("walker not ready in the first cycle after the clamp");
      drain();
      if (!guard_discard) fail("guard discarded no beat");
    end
  endtask

  // Guest memory for the throughput test: 256 MiB at guest_base, backed by 2 MiB G pages at
  // host_base, with the VS tables in its first 2 MiB
  localparam int unsigned GUEST_PAGES = 65536;
  localparam int unsigned TABLE_PAGES = 512;
  localparam logic [7:0] PTE_GUEST = PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D;

  zt_ppn_t guest_base;
  zt_ppn_t host_base;
  zt_ppn_t guest_next_table;
  int freed_at[$];
  int path_cycles;

  function automatic logic [PA_W-1:0] guest_to_host(input logic [PA_W-1:0] gpa);
    return gpa - {guest_base, 12'd0} + {host_base, 12'd0};
  endfunction

  // Map one VA page to a guest page in VS tables that live in guest memory
  function automatic void guest_map(input zt_ppn_t vs_root, input zt_vpn_t vpn,
                                    input zt_ppn_t data_page);
    zt_ppn_t table_page;
    logic [PA_W-1:0] addr;
    logic [63:0] pte;
    table_page = vs_root;
    for (int level = 3; level > 0; level--) begin
      addr = guest_to_host(tables.entry_address(table_page, vpn, level, 0));
      pte  = tables.read_word(addr);
      if (pte[0] == 1'b0) begin
        pte = tables.make_pte(guest_next_table, PTE_V, 2'd0);
        guest_next_table++;
        tables.write_word(addr, pte);
      end
      table_page = pte[53:10];
    end
    addr = guest_to_host(tables.entry_address(table_page, vpn, 0, 0));
    tables.write_word(addr, tables.make_pte(data_page, PTE_GUEST, 2'd0));
  endfunction

  // Keep at most limit walks open, counting a slot as busy for path_cycles after its answer
  task automatic throttle_path(input int limit);
    forever begin
      while (freed_at.size() > 0 && freed_at[0] <= cycle - path_cycles) void'(freed_at.pop_front());
      if (pending.size() + active_count() + freed_at.size() < limit) break;
      @(posedge clk);
    end
  endtask

  // Demand walks per 100 cycles with warm walk caches, eight walks open as the DTLB miss
  // queue allows: nested Sv48 over Sv48x4, random 4 KiB guest pages over 256 MiB of guest
  // memory that the G stage maps with 2 MiB pages
  task automatic build_guest(output zt_ctx_t ctx);
    zt_ppn_t g_root;
    guest_base = 44'h40000;
    host_base = 44'h100000;
    guest_next_table = guest_base + 1;
    g_root = new_root(KIND_G);
    if ($test$plusargs("g64k")) begin
      for (int i = 0; i < GUEST_PAGES; i++) begin
        void'(tables.map_page(g_root, MODE_SV48, zt_vpn_t'(guest_base + 44'(i)), 0, napot_pte(
                              host_base + 44'(i), PTE_GUEST, 2'd0), 1));
      end
    end
    for (int i = 0; i < GUEST_PAGES / 512 && !$test$plusargs("g64k"); i++) begin
      void'(tables.map_page(
          g_root,
          MODE_SV48,
          zt_vpn_t'(guest_base + 44'(i * 512)),
          1,
          tables.make_pte(
              host_base + 44'(i * 512), PTE_GUEST, 2'd0
          ),
          1
      ));
    end
    ctx = '0;
    ctx.vsatp.mode = MODE_SV48;
    ctx.vsatp.asid = 16'h0077;
    ctx.vsatp.ppn = guest_base;
    ctx.hgatp.mode = MODE_SV48;
    ctx.hgatp.vmid = 14'h3;
    ctx.hgatp.ppn = g_root;
    ctx.henv_pbmte = 1'b1;
    ctx.menv_pbmte = 1'b1;
  endtask

  task automatic test_throughput();
    zt_ctx_t ctx;
    bit mapped[int];
    int warm_walks;
    int measured_walks;
    int start_cycle;
    int start_done;
    int start_reads;
    int walks;
    int reads;
    int cycles;
    int rate_x100;
    build_guest(ctx);
    if (!$value$plusargs("warm=%d", warm_walks)) warm_walks = 1500;
    if (!$value$plusargs("measure=%d", measured_walks)) measured_walks = 3000;
    $display("[%0d] G stage maps 256 MiB with %s pages, path latency %0d cycles", cycle,
             $test$plusargs("g64k") ? "64 KiB" : "2 MiB", path_cycles);
    for (int count = 0; count < warm_walks + measured_walks; count++) begin
      zt_vpn_t vpn;
      int page;
      page = $urandom_range(GUEST_PAGES - 1, 0);
      vpn  = zt_vpn_t'(38'h10_0000 + page);
      if (!mapped.exists(page)) begin
        guest_map(guest_base, vpn, guest_base + 44'($urandom_range(GUEST_PAGES - 1, TABLE_PAGES)));
        mapped[page] = 1;
      end
      throttle_path(DTLB_MQ_DEPTH);
      if (count == warm_walks) begin
        start_cycle = cycle;
        start_done  = walks_done;
        start_reads = ar_count;
        $display("[%0d] %0d warm-up walks sent, %0d reads", cycle, warm_walks, ar_count);
      end
      send(ctx, vpn, 1'b0, 1'b0, 1'b1);
    end
    throttle_path(1);
    walks = walks_done - start_done;
    reads = ar_count - start_reads;
    cycles = cycle - start_cycle;
    rate_x100 = walks * 10000 / cycles;
    $display("[%0d] throughput: %0d.%02d demand walks per 100 cycles, %0d walks in %0d cycles",
             cycle, rate_x100 / 100, rate_x100 % 100, walks, cycles);
    $display("[%0d] throughput: %0d.%02d reads per walk, %0d VS table pages", cycle, reads / walks,
             (reads * 100 / walks) % 100, guest_next_table - guest_base);
    drain();

    // The target is set for 2 MiB G pages. Over 64 KiB G pages the rate is a figure only,
    // because 256 MiB of random guest pages is far beyond the reach of the G-stage leaf cache.
    if ($test$plusargs("g64k")) begin
      $display("[%0d] throughput over 64 KiB G pages is reported beside the target, not held to it",
               cycle);
    end else if (rate_x100 < 800) begin
      fail("fewer than 8 demand walks per 100 cycles");
    end
  endtask

  // Guest address of the level-1 PTE that points at a page's level-0 table
  function automatic logic [PA_W-1:0] guest_pointer(input zt_vpn_t vpn);
    zt_ppn_t table_page;
    table_page = guest_base;
    for (int level = 3; level > 1; level--) begin
      table_page =
          tables.read_word(guest_to_host(tables.entry_address(table_page, vpn, level, 0))) [53:10];
    end
    return tables.entry_address(table_page, vpn, 1, 0);
  endfunction

  function automatic bit page_in_flight(input zt_vpn_t vpn);
    foreach (pending[i]) if (pending[i].vpn == vpn) return 1;
    for (int m = 0; m < MSHR_COUNT; m++) if (track[m].active && track[m].req.vpn == vpn) return 1;
    return 0;
  endfunction

  // Nested walks through warm caches with back-pressure, prefetches, kills of every kind, and
  // level-0 tables that software moves and remaps under an HFENCE.VVMA
  task automatic test_nested_random(input int walks);
    zt_ctx_t ctx;
    zt_vpn_t mapped_pages[$];
    int moves;
    build_guest(ctx);
    moves = 0;
    for (int count = 0; count < walks; count++) begin
      zt_vpn_t vpn;
      vpn = zt_vpn_t'(38'h10_0000 + $urandom_range(4095, 0) * 7);
      if (tables.read_word(
              guest_to_host(guest_pointer(vpn))
          ) [0] == 1'b0 || tables.read_word(
              guest_to_host(
                  tables.entry_address(
                      tables.read_word(guest_to_host(guest_pointer(vpn))) [53:10], vpn, 0, 0)
              )
          ) [0] == 1'b0) begin
        guest_map(guest_base, vpn, guest_base + 44'($urandom_range(GUEST_PAGES - 1, TABLE_PAGES)));
        mapped_pages.push_back(vpn);
      end
      throttle(DTLB_MQ_DEPTH);
      send(ctx, vpn, (WALK_CTX > 2) && ($urandom_range(4, 0) == 0), ($urandom_range(19, 0) == 0),
           1'b1);

      // Kill with a random fence now and then
      if ($urandom_range(39, 0) == 0) begin
        kill_fence = '0;
        kill_fence.kind = zt_fence_kind_e'($urandom_range(3, 0));
        kill_fence.has_asid = 1'($urandom());
        kill_fence.asid = $urandom_range(1, 0) ? 16'h0077 : 16'h0078;
        kill_fence.has_vmid = 1'($urandom());
        kill_fence.vmid = $urandom_range(1, 0) ? 14'h3 : 14'h4;
        kill_fence.has_addr = 1'($urandom());
        kill_fence.addr = {guest_base + 44'($urandom_range(GUEST_PAGES - 1, 0)), 12'd0};
        kill_now = 1;
      end

      // Move a level-0 table to a copy that maps one page elsewhere
      if ($urandom_range(49, 0) == 0 && mapped_pages.size() > 0) begin
        zt_vpn_t moved;
        logic [PA_W-1:0] pointer;
        zt_ppn_t old_table;
        zt_ppn_t new_table;
        moved   = mapped_pages[$urandom_range(mapped_pages.size()-1, 0)];
        pointer = guest_to_host(guest_pointer(moved));
        if (!page_in_flight(
                moved
            ) && !kill_now && guest_next_table < guest_base + TABLE_PAGES) begin
          old_table = tables.read_word(pointer) [53:10];
          new_table = guest_next_table;
          guest_next_table++;
          for (int i = 0; i < 512; i++) begin
            tables.write_word(guest_to_host({new_table, 12'd0} + PA_W'(i * 8)), tables.read_word(
                              guest_to_host({old_table, 12'd0} + PA_W'(i * 8))));
          end
          tables.write_word(
              guest_to_host(tables.entry_address(new_table, moved, 0, 0)), tables.make_pte(
              guest_base + 44'($urandom_range(GUEST_PAGES - 1, TABLE_PAGES)), PTE_GUEST, 2'd0));
          tables.write_word(pointer, tables.make_pte(new_table, PTE_V, 2'd0));
          kill_fence = '0;
          kill_fence.kind = FENCE_HFENCE_VVMA;
          kill_fence.has_vmid = 1'b1;
          kill_fence.vmid = 14'h3;
          kill_fence.has_asid = 1'b1;
          kill_fence.asid = 16'h0077;
          kill_now = 1;
          moves++;
        end
      end
      step_cycles($urandom_range(3, 0));
      if (count % 1000 == 999)
        $display("[%0d] %0d walks sent, %0d tables moved", cycle, count + 1, moves);
    end
    drain();
    if (moves == 0) fail("no table was moved");
  endtask

  // A cold nested Sv48 walk over Sv48x4 whose tables share no G-stage path takes 24 reads, and
  // a second walk through the same tables takes one
  task automatic test_cold_worst();
    zt_ppn_t g_root;
    zt_ctx_t ctx;
    zt_ppn_t guest_page[5];
    zt_ppn_t host_page[5];
    zt_vpn_t vpn;
    zt_vpn_t other_vpn;
    int reads_before;
    g_root = new_root(KIND_G);
    for (int i = 0; i < 5; i++) begin
      guest_page[i] = zt_ppn_t'(i + 1) << 27;
      host_page[i]  = tables.new_table();
      void'(tables.map_page(
          g_root,
          MODE_SV48,
          zt_vpn_t'(guest_page[i]),
          0,
          tables.make_pte(
              host_page[i], PTE_GUEST, 2'd0
          ),
          1
      ));
    end
    vpn = tables.random_vpn(MODE_SV48);
    other_vpn = vpn;
    other_vpn[8:0] = ~vpn[8:0];
    for (int level = 3; level >= 0; level--) begin
      tables.write_word(tables.entry_address(host_page[3-level], vpn, level, 0), tables.make_pte(
                        guest_page[4-level], (level == 0) ? PTE_GUEST : PTE_V, 2'd0));
    end
    tables.write_word(tables.entry_address(host_page[3], other_vpn, 0, 0), tables.make_pte(
                      guest_page[4], PTE_GUEST, 2'd0));
    ctx = '0;
    ctx.vsatp.mode = MODE_SV48;
    ctx.vsatp.asid = 16'h0055;
    ctx.vsatp.ppn = guest_page[0];
    ctx.hgatp.mode = MODE_SV48;
    ctx.hgatp.vmid = 14'hc;
    ctx.hgatp.ppn = g_root;
    ctx.henv_pbmte = 1'b1;
    ctx.menv_pbmte = 1'b1;
    reads_before = ar_count;
    send(ctx, vpn, 1'b0, 1'b0, 1'b1);
    drain();
    $display("[%0d] cold walk took %0d reads", cycle, ar_count - reads_before);
    if (ar_count - reads_before != 24) fail("the cold worst walk did not take 24 reads");
    reads_before = ar_count;
    send(ctx, other_vpn, 1'b0, 1'b0, 1'b1);
    drain();
    $display("[%0d] warm walk took %0d reads", cycle, ar_count - reads_before);
    if (ar_count - reads_before != 1) fail("the warm walk did not take 1 read");
    if (reason_seen[RSN_NONE] != 2) fail("expected two translations");
  endtask

  // Walk one page alone and check how many reads it took
  task automatic walk_reads(input string label, input zt_ctx_t ctx, input zt_vpn_t vpn,
                            input bit virt, input int expected);
    int reads_start;
    reads_start = ar_count;
    send(ctx, vpn, 1'b0, 1'b0, virt);
    drain();
    $display("[%0d] %s: %0d reads", cycle, label, ar_count - reads_start);
    if (ar_count - reads_start != expected) begin
      fail($sformatf("%s took %0d reads, expected %0d", label, ar_count - reads_start, expected));
    end
  endtask

  task automatic fence_filter(input zt_fence_kind_e kind, input bit has_asid, input zt_asid_t asid,
                              input bit has_vmid, input zt_vmid_t vmid, input bit has_addr,
                              input logic [VA_W-1:0] addr);
    kill_fence = '0;
    kill_fence.kind = kind;
    kill_fence.has_asid = has_asid;
    kill_fence.asid = asid;
    kill_fence.has_vmid = has_vmid;
    kill_fence.vmid = vmid;
    kill_fence.has_addr = has_addr;
    kill_fence.addr = addr;
    kill_now = 1;
    step_cycles(2);
  endtask

  // Each fence kind against warm walk caches, counted in reads
  task automatic test_fence_cache();
    zt_ppn_t root;
    zt_ppn_t g_root;
    zt_vpn_t vpn;
    zt_vpn_t near;
    zt_ctx_t ctx;
    logic [PA_W-1:0] pointer_addr;
    zt_ppn_t new_level0;

    // SFENCE.VMA with an address drops every non-leaf entry of its ASID
    root = tables.new_table();
    vpn = tables.random_vpn(MODE_SV39);
    near = vpn;
    near[8:0] = ~vpn[8:0];
    void'(tables.map_page(root, MODE_SV39, vpn, 0, tables.make_pte(44'h1234, PTE_RWXAD, 2'd0)));
    void'(tables.map_page(root, MODE_SV39, near, 0, tables.make_pte(44'h1235, PTE_RWXAD, 2'd0)));
    ctx = tables.make_ctx(MODE_SV39, root, 16'h0a1, 1'b1);
    walk_reads("Sv39 cold", ctx, vpn, 1'b0, 3);
    walk_reads("Sv39 warm", ctx, near, 1'b0, 1);
    pointer_addr = tables.path_address(root, MODE_SV39, near, 1);
    new_level0   = tables.new_table();
    tables.write_word(pointer_addr, tables.make_pte(new_level0, PTE_V, 2'd0));
    tables.write_word(tables.entry_address(new_level0, vpn, 0, 0), tables.make_pte(
                      44'h1234, PTE_RWXAD, 2'd0));
    tables.write_word(tables.entry_address(new_level0, near, 0, 0), tables.make_pte(
                      44'h5678, PTE_RWXAD, 2'd0));
    fence_filter(FENCE_SFENCE_VMA, 1'b1, 16'h0a2, 1'b0, '0, 1'b1, {near, 12'd0});
    walk_reads("Sv39 after a fence of another ASID", ctx, vpn, 1'b0, 1);
    fence_filter(FENCE_SFENCE_VMA, 1'b1, 16'h0a1, 1'b0, '0, 1'b1, {near, 12'd0});
    walk_reads("Sv39 after an address fence", ctx, near, 1'b0, 3);

    // Global pointers survive an ASID fence but not an unfiltered one
    root = tables.new_table();
    vpn = tables.random_vpn(MODE_SV39);
    near = vpn;
    near[8:0] = ~vpn[8:0];
    void'(tables.map_page(root, MODE_SV39, vpn, 0, tables.make_pte(44'h2234, PTE_RWXAD, 2'd0)));
    void'(tables.map_page(root, MODE_SV39, near, 0, tables.make_pte(44'h2235, PTE_RWXAD, 2'd0)));
    pointer_addr = tables.path_address(root, MODE_SV39, vpn, 2);
    tables.write_word(pointer_addr, tables.read_word(pointer_addr) | 64'(PTE_G));
    ctx = tables.make_ctx(MODE_SV39, root, 16'h0b1, 1'b1);
    walk_reads("global cold", ctx, vpn, 1'b0, 3);
    fence_filter(FENCE_SFENCE_VMA, 1'b1, 16'h0b1, 1'b0, '0, 1'b0, '0);
    walk_reads("global after an ASID fence", ctx, near, 1'b0, 1);
    fence_filter(FENCE_SFENCE_VMA, 1'b0, '0, 1'b0, '0, 1'b0, '0);
    walk_reads("global after an unfiltered fence", ctx, vpn, 1'b0, 3);

    // HFENCE.VVMA covers its VMID only
    root = tables.new_table();
    vpn = tables.random_vpn(MODE_SV48);
    near = vpn;
    near[8:0] = ~vpn[8:0];
    void'(tables.map_page(
        root, MODE_SV48, vpn, 0, tables.make_pte(44'h3234, PTE_RWXAD | PTE_U, 2'd0)
    ));
    void'(tables.map_page(
        root, MODE_SV48, near, 0, tables.make_pte(44'h3235, PTE_RWXAD | PTE_U, 2'd0)
    ));
    ctx = tables.make_space_ctx(KIND_VS, MODE_SV48, root, 16'h0c1, 14'h15, 1'b1);
    walk_reads("VS Sv48 cold", ctx, vpn, 1'b1, 4);
    fence_filter(FENCE_HFENCE_VVMA, 1'b0, '0, 1'b1, 14'h16, 1'b0, '0);
    walk_reads("VS after HFENCE.VVMA of another VMID", ctx, near, 1'b1, 1);
    fence_filter(FENCE_HFENCE_GVMA, 1'b0, '0, 1'b1, 14'h15, 1'b0, '0);
    walk_reads("VS after HFENCE.GVMA of its VMID", ctx, vpn, 1'b1, 1);
    fence_filter(FENCE_HFENCE_VVMA, 1'b1, 16'h0c1, 1'b1, 14'h15, 1'b0, '0);
    walk_reads("VS after HFENCE.VVMA of its VMID and ASID", ctx, near, 1'b1, 4);

    // HFENCE.GVMA with an address drops the G leaf of its page and every G non-leaf entry
    g_root = new_root(KIND_G);
    vpn = tables.random_gpa_vpn(MODE_SV39);
    near = vpn;
    near[8:0] = ~vpn[8:0];
    void'(tables.map_page(
        g_root, MODE_SV39, vpn, 0, tables.make_pte(44'h4234, PTE_RWXAD | PTE_U, 2'd0), 1
    ));
    void'(tables.map_page(
        g_root, MODE_SV39, near, 0, tables.make_pte(44'h4235, PTE_RWXAD | PTE_U, 2'd0), 1
    ));
    ctx = tables.make_space_ctx(KIND_G, MODE_SV39, g_root, 16'h0d1, 14'h17, 1'b1);
    walk_reads("G-stage cold", ctx, vpn, 1'b1, 3);
    walk_reads("G-stage leaf hit", ctx, vpn, 1'b1, 0);
    walk_reads("G-stage pointer hit", ctx, near, 1'b1, 1);
    fence_filter(FENCE_SFENCE_VMA, 1'b0, '0, 1'b0, '0, 1'b0, '0);
    fence_filter(FENCE_HFENCE_VVMA, 1'b0, '0, 1'b1, 14'h17, 1'b0, '0);
    walk_reads("G-stage after first-stage fences", ctx, vpn, 1'b1, 0);
    fence_filter(FENCE_HFENCE_GVMA, 1'b0, '0, 1'b1, 14'h17, 1'b1, {near, 12'd0});
    walk_reads("G-stage leaf of another page after an address fence", ctx, vpn, 1'b1, 0);
    walk_reads("G-stage after an address fence", ctx, near, 1'b1, 3);
    fence_filter(FENCE_HFENCE_GVMA, 1'b0, '0, 1'b1, 14'h18, 1'b0, '0);
    walk_reads("G-stage after HFENCE.GVMA of another VMID", ctx, near, 1'b1, 0);
    fence_filter(FENCE_HFENCE_GVMA, 1'b0, '0, 1'b0, '0, 1'b0, '0);
    walk_reads("G-stage after HFENCE.GVMA of every VMID", ctx, vpn, 1'b1, 3);

    // A flush empties every cache
    fence_filter(FENCE_FLUSH_ALL, 1'b0, '0, 1'b0, '0, 1'b0, '0);
    walk_reads("G-stage after a flush", ctx, near, 1'b1, 3);
  endtask

  // A fault reached through a cached pointer that software changed without a fence is walked
  // again from the root, so the walk reports the tables in memory
  task automatic test_stale_retry();
    zt_ppn_t root;
    zt_vpn_t vpn;
    zt_vpn_t near;
    zt_ctx_t ctx;
    zt_ppn_t new_level0;
    logic [PA_W-1:0] pointer_addr;
    root = tables.new_table();
    vpn = tables.random_vpn(MODE_SV39);
    near = vpn;
    near[8:0] = ~vpn[8:0];
    void'(tables.map_page(root, MODE_SV39, vpn, 0, tables.make_pte(44'h8234, PTE_RWXAD, 2'd0)));
    ctx = tables.make_ctx(MODE_SV39, root, 16'h0e1, 1'b1);
    walk_reads("cold", ctx, vpn, 1'b0, 3);

    // a new level-0 table that also maps the neighbour, not fenced
    pointer_addr = tables.path_address(root, MODE_SV39, near, 1);
    new_level0   = tables.new_table();
    tables.write_word(tables.entry_address(new_level0, vpn, 0, 0), tables.make_pte(
                      44'h8234, PTE_RWXAD, 2'd0));
    tables.write_word(tables.entry_address(new_level0, near, 0, 0), tables.make_pte(
                      44'h9234, PTE_RWXAD, 2'd0));
    tables.write_word(pointer_addr, tables.make_pte(new_level0, PTE_V, 2'd0));
    walk_reads("stale pointer, then the whole walk", ctx, near, 1'b0, 4);
    walk_reads("refilled pointer", ctx, vpn, 1'b0, 1);

    if (reason_seen[RSN_NONE] != 3) fail("expected three translations");
  endtask

  // Walk a page cold, warm and sent again, and check the reads and the cache-hit flag of each.
  // A cold nested walk already hits the G-stage caches for the later VS tables.
  task automatic cached_walks(input string label, input zt_ctx_t ctx, input zt_vpn_t vpn,
                              input bit virt, input int cold, input int warm, input int full);
    walk_reads({label, " cold"}, ctx, vpn, virt, cold);
    if (latest_rsp.cached != (cold != full)) fail({label, ": wrong cache-hit flag on the cold walk"});
    walk_reads({label, " warm"}, ctx, vpn, virt, warm);
    if (!latest_rsp.cached) fail({label, ": warm walk reports no cache hit"});
    send_resent = 1;
    walk_reads({label, " sent again"}, ctx, vpn, virt, full);
    send_resent = 0;
    if (latest_rsp.cached) fail({label, ": walk sent again reports a cache hit"});
  endtask

  // A walk sent again reads every level, and a fault that a cache hit led to is walked again
  // and reported without the flag
  task automatic test_resent_uncached();
    zt_ppn_t root;
    zt_ppn_t g_root;
    zt_ppn_t vs_root;
    zt_vpn_t vpn;
    zt_vpn_t near;
    zt_ctx_t ctx;
    root = tables.new_table();
    vpn = tables.random_vpn(MODE_SV39);
    near = vpn;
    near[8:0] = ~vpn[8:0];
    void'(tables.map_page(root, MODE_SV39, vpn, 0, tables.make_pte(44'h8434, PTE_RWXAD, 2'd0)));
    ctx = tables.make_ctx(MODE_SV39, root, 16'h0e3, 1'b1);
    cached_walks("Sv39", ctx, vpn, 1'b0, 3, 1, 3);
    walk_reads("unmapped neighbour", ctx, near, 1'b0, 4);
    if (latest_rsp.cached || latest_rsp.fault.reason != RSN_INVALID)
      fail("fault walked again reports a cache hit");

    g_root = new_root(KIND_G);
    vs_root = tables.new_guest_table(g_root, MODE_SV39);
    vpn = tables.random_vpn(MODE_SV39);
    if (!tables.vs_map_page(vs_root, MODE_SV39, vpn, 0,
                            tables.make_pte(zt_ppn_t'(32'h0034_5678), PTE_RWXAD, 2'd0), g_root,
                            MODE_SV39))
      fail("nested page not mapped");
    void'(tables.map_page(g_root, MODE_SV39, zt_vpn_t'(32'h0034_5678), 0,
                          tables.make_pte(44'h9876, PTE_RWXAD | PTE_U, 2'd0), 1));
    ctx = '0;
    ctx.vsatp.mode = MODE_SV39;
    ctx.vsatp.asid = 16'ha3;
    ctx.vsatp.ppn = vs_root;
    ctx.hgatp.mode = MODE_SV39;
    ctx.hgatp.vmid = 14'h13;
    ctx.hgatp.ppn = g_root;
    cached_walks("Sv39 over Sv39x4", ctx, vpn, 1'b1, 11, 1, 15);
  endtask

  // A fence at every cycle of a walk while software moves a pointer: a killed walk must not
  // leave the old pointer in the cache, even when its kill meets a PTE
  task automatic test_kill_fill();
    for (int offset = 0; offset < 150; offset++) begin
      zt_ppn_t root;
      zt_vpn_t vpn;
      zt_vpn_t near;
      zt_ctx_t ctx;
      zt_ppn_t new_level0;
      logic [PA_W-1:0] pointer_addr;
      root = tables.new_table();
      vpn = tables.random_vpn(MODE_SV39);
      near = vpn;
      near[8:0] = ~vpn[8:0];
      void'(tables.map_page(root, MODE_SV39, vpn, 0, tables.make_pte(44'h6000, PTE_RWXAD, 2'd0)));
      ctx = tables.make_ctx(MODE_SV39, root, new_asid(), 1'b1);
      send(ctx, vpn, 1'b0, 1'b0, 1'b0);
      while (pending.size() > 0) @(posedge clk);
      step_cycles(offset);

      // Move the level-1 pointer to a copy that also maps the neighbour
      pointer_addr = tables.path_address(root, MODE_SV39, vpn, 1);
      new_level0   = tables.new_table();
      tables.write_word(tables.entry_address(new_level0, vpn, 0, 0), tables.make_pte(
                        44'h6000, PTE_RWXAD, 2'd0));
      tables.write_word(tables.entry_address(new_level0, near, 0, 0), tables.make_pte(
                        44'h7000, PTE_RWXAD, 2'd0));
      tables.write_word(pointer_addr, tables.make_pte(new_level0, PTE_V, 2'd0));
      fence_filter(FENCE_SFENCE_VMA, 1'b1, ctx.satp.asid, 1'b0, '0, 1'b0, '0);
      drain();
      send(ctx, near, 1'b0, 1'b0, 1'b0);
      drain();
    end
    if (reason_seen[RSN_NONE] != 300) fail("a walk after a moved pointer did not translate");
  endtask

  // Kill a full set of walks at every cycle offset, then kill them again while the restarted
  // walks queue for the step port. A walk marked for restart while it waits there must restart
  // before it steps again, or it sends a second read on its ID while the first is still out.
  task automatic test_restart_sweep();
    for (int offset = 0; offset < 160; offset++) begin
      zt_ppn_t root;
      zt_ctx_t ctx;

      // Start one walk per context in a fresh table
      root = tables.new_table();
      ctx = tables.make_ctx(MODE_SV39, root, new_asid(), 1'b1);
      for (int count = 0; count < WALK_CTX; count++) begin
        zt_vpn_t vpn;
        vpn = tables.random_vpn(MODE_SV39);
        void'(tables.map_page(root, MODE_SV39, vpn, count % 3,
                              tables.make_pte(tables.random_ppn(count % 3), PTE_RWXAD, 2'd0)));
        send(ctx, vpn, 1'b0, 1'b0, 1'b0);
      end
      while (pending.size() > 0) @(posedge clk);
      step_cycles(offset);

      // Kill them all, then again among the restarts
      kill_fence = '0;
      kill_fence.kind = FENCE_SFENCE_VMA;
      kill_fence.has_asid = 1'b1;
      kill_fence.asid = ctx.satp.asid;
      kill_now = 1;
      step_cycles(2 + offset % 6);
      kill_now = 1;
      drain();
    end
    $display("[%0d] kills swept over 160 cycles of %0d walks each, %0d kill events", cycle,
             WALK_CTX, event_kills);
  endtask

  // PMP answers, kills, new AR loads and responses by cycle, for the answer sweep
  int answer_cycles[$];
  int kill_cycle = -100;
  int response_cycle;
  bit ar_held;
  bit watch_kills;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pmp_ptw_rsp.valid) answer_cycles.push_back(cycle);
      if (fence_ptw_kill.valid) kill_cycle = cycle;
      if (ptw_l2_rsp.valid) response_cycle = cycle;

      // A restarted walk presents its first AR at least five cycles after the kill, so a new AR
      // sooner than that was loaded for the killed walk
      if (watch_kills && ptw_guard_arvalid && !ar_held && (cycle - kill_cycle >= 1) &&
          (cycle - kill_cycle <= 4)) begin
        fail($sformatf("AR to %h loaded on a context killed at cycle %0d", ptw_guard_ar.addr,
                       kill_cycle));
      end
      ar_held = ptw_guard_arvalid && !guard_ptw_arready;
    end
  end

  // Walk whose second read is checked at the given answer, allowed or denied
  task automatic answer_walk(input bit deny, output zt_ctx_t ctx, output zt_vpn_t vpn);
    zt_ppn_t root;
    logic [PA_W-1:0] addr;
    root = tables.new_table();
    vpn  = tables.random_vpn(MODE_SV39);
    void'(tables.map_page(
        root, MODE_SV39, vpn, 0, tables.make_pte(tables.random_ppn(0), PTE_RWXAD, 2'd0)
    ));
    addr = tables.path_address(root, MODE_SV39, vpn, 1);
    if (deny) tables.pmp_deny[addr[PA_W-1:12]] = 1'b1;
    ctx = tables.make_ctx(MODE_SV39, root, new_asid(), 1'b1);
  endtask

  // Start a covering fence at each cycle around the PMP answer of a walk's second read, allowed
  // and denied. A kill in the answer cycle must win: no read, no fault, and a restart.
  task automatic test_pmp_kill();
    watch_kills = 1;
    for (int deny = 0; deny < 2; deny++) begin
      zt_ctx_t ctx;
      zt_vpn_t vpn;
      int first_delay;
      int answer_delay;
      int accept;

      // Time the answers of an undisturbed walk
      answer_walk(deny, ctx, vpn);
      answer_cycles.delete();
      send(ctx, vpn, 1'b0, 1'b0, 1'b0);
      drain();
      if (answer_cycles.size() < 2) begin
        fail("the timing walk had fewer than two PMP answers");
        return;
      end
      accept = track[0].accept_cycle;
      first_delay = answer_cycles[0] - accept;
      answer_delay = answer_cycles[1] - accept;
      $display("[%0d] %s answer %0d cycles after acceptance", cycle, deny ? "denied" : "allowed",
               answer_delay);

      for (int offset = -10; offset <= 4; offset++) begin
        int done_before;
        int target;
        answer_walk(deny, ctx, vpn);
        answer_cycles.delete();
        done_before = walks_done;
        send(ctx, vpn, 1'b0, 1'b0, 1'b0);
        while (pending.size() > 0) @(posedge clk);
        accept = track[0].accept_cycle;
        target = accept + answer_delay + offset;

        // Raise the kill so that the walker sees it at the target cycle, after the two cycles
        // of probe that come before every kill
        while (cycle < target - 3) @(negedge clk);
        kill_fence = '0;
        kill_fence.kind = FENCE_SFENCE_VMA;
        kill_fence.has_asid = 1'b1;
        kill_fence.asid = ctx.satp.asid;
        kill_now = 1;
        drain();

        if (answer_cycles.size() == 0 || answer_cycles[0] != accept + first_delay) begin
          fail($sformatf("offset %0d: first answer off the timing walk", offset));
        end
        if (kill_cycle != target) fail($sformatf("offset %0d: kill at %0d, not %0d", offset,
                                                 kill_cycle, target));
        if (walks_done != done_before + 1) begin
          fail($sformatf("offset %0d: %0d answers for one miss", offset, walks_done - done_before));
        end
        if (offset <= 0 && response_cycle - kill_cycle < 6) begin
          fail($sformatf("offset %0d: answered %0d cycles after the kill, before any restart",
                         offset, response_cycle - kill_cycle));
        end
      end
      $display("[%0d] %s answer swept from 10 cycles before to 4 after", cycle,
               deny ? "denied" : "allowed");
    end
    watch_kills = 0;
  endtask

  // Added cycles per read with eight Sv48 walks in flight
  task automatic test_latency();
    zt_ppn_t root;
    root = tables.new_table();
    for (int round = 0; round < 4; round++) begin
      for (int count = 0; count < WALK_CTX; count++) begin
        zt_vpn_t vpn;
        vpn = tables.random_vpn(MODE_SV48);
        void'(tables.map_page(
            root, MODE_SV48, vpn, 0, tables.make_pte(tables.random_ppn(0), PTE_RWXAD, 2'd0)
        ));
        send(tables.make_ctx(MODE_SV48, root, 16'h60, 1'b1), vpn, 1'b0, 1'b0, 1'b0);
      end
      drain();
    end
    $display("[%0d] added cycles per read: mean %0d.%02d, max %0d over %0d reads", cycle,
             added_sum / added_count, (added_sum * 100 / added_count) % 100, added_max,
             added_count);
    $display("[%0d] walk overhead beyond memory: mean %0d.%02d, max %0d cycles over %0d walks",
             cycle, overhead_sum / overhead_count, (overhead_sum * 100 / overhead_count) % 100,
             overhead_max, overhead_count);
    $display("[%0d] most walks open %0d, most reads outstanding %0d", cycle, busy_max, reads_max);
    if (added_max > 7) fail("a read added more than 7 cycles");
    if (reads_max < WALK_CTX) fail("the walker did not keep every context reading");
  endtask

  // 64 KiB pages

  // A 64 KiB leaf: N set and PPN[3:0] = 1000
  function automatic logic [63:0] napot_pte(input zt_ppn_t ppn, input logic [7:0] flags,
                                            input logic [1:0] pbmt);
    return tables.make_pte({ppn[PPN_W-1:4], 4'b1000}, flags, pbmt) | (64'd1 << 63);
  endfunction

  // Write one 64 KiB leaf into the 16 PTEs of its page, as software does
  function automatic bit map_napot(input zt_ppn_t root, input logic [3:0] mode, input zt_vpn_t vpn,
                                   input logic [63:0] leaf, input bit wide);
    zt_vpn_t page;
    for (int slot = 0; slot < 16; slot++) begin
      page = vpn;
      page[3:0] = 4'(slot);
      if (tables.map_page(root, mode, page, 0, leaf, wide) == '0) return 0;
    end
    return 1;
  endfunction

  function automatic bit vs_map_napot(input zt_ppn_t vs_root, input logic [3:0] vs_mode,
                                      input zt_vpn_t vpn, input logic [63:0] leaf,
                                      input zt_ppn_t g_root, input logic [3:0] g_mode);
    zt_vpn_t page;
    for (int slot = 0; slot < 16; slot++) begin
      page = vpn;
      page[3:0] = 4'(slot);
      if (!tables.vs_map_page(vs_root, vs_mode, page, 0, leaf, g_root, g_mode)) return 0;
    end
    return 1;
  endfunction

  function automatic int size_level(input zt_size_e size);
    unique case (size)
      SIZE_2M: return 1;
      SIZE_1G: return 2;
      default: return 0;
    endcase
  endfunction

  // Map the guest page of a final GPA in the G stage with a leaf of the given size
  function automatic void g_map_size(input zt_ppn_t g_root, input zt_vpn_t final_vpn,
                                     input zt_size_e size);
    zt_vpn_t base;
    base = final_vpn & zt_size_mask(size);
    if (size == SIZE_64K) begin
      void'(map_napot(g_root, MODE_SV39, base, napot_pte(tables.random_ppn(0), PTE_GUEST, 2'd0),
                      1'b1));
    end else begin
      void'(tables.map_page(g_root, MODE_SV39, base, size_level(size), tables.make_pte(
                            tables.random_ppn(size_level(size)), PTE_GUEST, 2'd0), 1'b1));
    end
  endfunction

  function automatic zt_ctx_t nested_ctx(input zt_ppn_t vs_root, input zt_ppn_t g_root,
                                         input zt_asid_t asid, input zt_vmid_t vmid);
    zt_ctx_t ctx;
    ctx = '0;
    ctx.vsatp.mode = MODE_SV39;
    ctx.vsatp.asid = asid;
    ctx.vsatp.ppn = vs_root;
    ctx.hgatp.mode = MODE_SV39;
    ctx.hgatp.vmid = vmid;
    ctx.hgatp.ppn = g_root;
    ctx.henv_pbmte = 1'b1;
    ctx.menv_pbmte = 1'b1;
    return ctx;
  endfunction

  zt_vpn_t prev_vpn;

  // Nested walks over one pairing of VS and G leaf sizes, two pages in one 64 KiB piece and
  // one in another where the VS leaf is larger
  task automatic napot_pair(input zt_size_e vs_size, input zt_size_e g_size);
    zt_ppn_t g_root;
    zt_ppn_t vs_root;
    zt_ppn_t guest_ppn;
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    zt_vpn_t low_mask;
    logic [63:0] leaf;
    bit mapped;
    g_root = new_root(KIND_G);
    vs_root = tables.new_guest_table(g_root, MODE_SV39);
    ctx = nested_ctx(vs_root, g_root, new_asid(), 14'h22);
    low_mask = ~zt_size_mask(vs_size);
    for (int count = 0; count < 3; count++) begin
      vpn = tables.random_vpn(MODE_SV39);
      vpn[3:0] = '0;
      guest_ppn = zt_ppn_t'($urandom_range(32'h0fff_ffff, 32'h0010_0000));
      guest_ppn = guest_ppn & {{(PPN_W - VPN_W) {1'b1}}, zt_size_mask(vs_size)};
      if (vs_size == SIZE_64K) begin
        mapped = vs_map_napot(vs_root, MODE_SV39, vpn, napot_pte(guest_ppn, PTE_RWXAD | PTE_U, 2'd0),
                              g_root, MODE_SV39);
      end else begin
        leaf = tables.make_pte(guest_ppn, PTE_RWXAD | PTE_U, 2'd0);
        mapped = tables.vs_map_page(vs_root, MODE_SV39, vpn, size_level(vs_size), leaf, g_root,
                                    MODE_SV39);
      end
      if (!mapped) continue;
      for (int page = 0; page < 3; page++) begin
        zt_vpn_t walk_vpn;
        zt_vpn_t final_vpn;
        walk_vpn = vpn;
        if (vs_size != SIZE_4K) begin
          walk_vpn = (vpn & ~low_mask) | (zt_vpn_t'({$urandom(), $urandom()}) & low_mask);
          if (page == 1) walk_vpn = prev_vpn ^ zt_vpn_t'(1);
          if (page == 2 && vs_size != SIZE_64K) walk_vpn = prev_vpn ^ zt_vpn_t'(5'h10);
        end
        prev_vpn = walk_vpn;
        final_vpn = zt_vpn_t'(guest_ppn) | (walk_vpn & low_mask);
        g_map_size(g_root, final_vpn, g_size);
        send(ctx, walk_vpn, 1'b0, 1'b0, 1'b1);
        if (vs_size == SIZE_4K) break;
      end
      throttle(8);
    end
    $display("[%0d] nested VS %s over G %s walks sent", cycle, vs_size.name(), g_size.name());
  endtask

  // 64 KiB leaves in each stage alone, then every pairing of sizes across the two stages
  task automatic test_napot();
    int seen_before;
    for (int kind = KIND_HOST; kind <= KIND_G; kind++) begin
      for (int space = 0; space < 2; space++) begin
        logic [3:0] mode;
        zt_ppn_t root;
        zt_ctx_t ctx;
        mode = (space == 0) ? MODE_SV39 : MODE_SV48;
        root = new_root(kind);
        ctx  = tables.make_space_ctx(kind, mode, root, new_asid(), 14'h21, 1'b1);
        for (int count = 0; count < 4; count++) begin
          zt_vpn_t vpn;
          vpn = tables.space_vpn(kind, mode);
          vpn[3:0] = '0;
          if (!map_napot(root, mode, vpn, napot_pte(tables.random_ppn(
                             0), tables.random_flags() | PTE_U, 2'(count % 2)), kind == KIND_G)) begin
            continue;
          end
          for (int page = count; page < 16; page += 5) begin
            vpn[3:0] = 4'(page);
            send(ctx, vpn, 1'b0, 1'b0, kind != KIND_HOST);
          end
          throttle(8);
        end
        $display("[%0d] %s %s 64 KiB walks sent", cycle,
                 (kind == KIND_HOST) ? "V=0" : (kind == KIND_VS) ? "VS-stage" : "G-stage",
                 (mode == MODE_SV48) ? "Sv48" : "Sv39");
      end
    end
    drain();
    if (size_seen[SIZE_64K] < 40) fail($sformatf("only %0d 64 KiB results", size_seen[SIZE_64K]));

    // every pairing of sizes across the stages, with fracturing where the G leaf is smaller
    seen_before = fractured_seen;
    napot_pair(SIZE_64K, SIZE_4K);
    napot_pair(SIZE_64K, SIZE_64K);
    napot_pair(SIZE_64K, SIZE_2M);
    napot_pair(SIZE_4K, SIZE_64K);
    napot_pair(SIZE_2M, SIZE_64K);
    napot_pair(SIZE_1G, SIZE_64K);
    drain();
    $display("[%0d] %0d results of 64 KiB, %0d fractured", cycle, size_seen[SIZE_64K],
             fractured_seen);
    if (fractured_seen - seen_before < 10) fail("too few fractured nested results");
    if (reason_seen[RSN_NONE] != walks_done) fail("a 64 KiB walk faulted");
  endtask

  // Reserved uses of N: 0 a pointer at level 1, 1 a pointer at the root, 2 a 2 MiB leaf,
  // 3 a 2 MiB leaf with PPN[3:0] = 1000, 4 a 1 GiB leaf, 5 to 9 a level-0 leaf with another
  // PPN[3:0]. Case 10 is the 64 KiB page itself, which translates.
  localparam int NAPOT_CASES = 11;
  localparam int NAPOT_GOOD = 10;

  function automatic int napot_leaf_level(input int which);
    if (which == 2 || which == 3) return 1;
    if (which == 4) return 2;
    return 0;
  endfunction

  function automatic int napot_bad_level(input int which);
    if (which == 0) return 1;
    if (which == 1) return 2;
    return napot_leaf_level(which);
  endfunction

  function automatic logic [63:0] napot_corrupt(input logic [63:0] pte, input int which);
    logic [3:0] low[5] = '{4'b0000, 4'b0001, 4'b0111, 4'b1001, 4'b1100};
    pte[63] = 1'b1;
    if (which == 3 || which == NAPOT_GOOD) pte[13:10] = 4'b1000;
    if (which >= 5 && which <= 9) pte[13:10] = low[which-5];
    return pte;
  endfunction

  // Host address of a VS PTE of an Sv39 guest, through the guest table pages
  function automatic logic [PA_W-1:0] vs_pte_address(input zt_ppn_t vs_root, input zt_vpn_t vpn,
                                                     input int level);
    zt_ppn_t table_gpa;
    logic [63:0] pte;
    table_gpa = vs_root;
    for (int i = 2; i > level; i--) begin
      pte = tables.read_word(tables.entry_address(tables.guest_host[table_gpa], vpn, i, 0));
      table_gpa = pte[53:10];
    end
    return tables.entry_address(tables.guest_host[table_gpa], vpn, level, 0);
  endfunction

  // One nested walk with a reserved N in the VS PTE (target 0), in a G-stage PTE of the final
  // GPA (target 1) or in a G-stage PTE of the VS root table (target 2)
  task automatic napot_nested_case(input int target, input int which);
    zt_ppn_t g_root;
    zt_ppn_t vs_root;
    zt_ppn_t guest_ppn;
    zt_vpn_t vpn;
    zt_vpn_t final_vpn;
    logic [PA_W-1:0] addr;
    int vs_level;
    int g_level;
    g_root = new_root(KIND_G);
    vs_root = tables.new_guest_table(g_root, MODE_SV39);
    vpn = tables.random_vpn(MODE_SV39);
    vs_level = (target == 0) ? napot_leaf_level(which) : 0;
    g_level = (target == 1) ? napot_leaf_level(which) : 0;
    guest_ppn = zt_ppn_t'($urandom_range(32'h0fff_ffff, 32'h0010_0000));
    for (int i = 0; i < 9 * vs_level; i++) guest_ppn[i] = 1'b0;
    if (vs_level == 0) guest_ppn[3:0] = vpn[3:0];
    void'(tables.vs_map_page(vs_root, MODE_SV39, vpn, vs_level, tables.make_pte(
                             guest_ppn, PTE_RWXAD | PTE_U, 2'd0), g_root, MODE_SV39));
    final_vpn = zt_vpn_t'(guest_ppn);
    for (int i = 0; i < 9 * vs_level; i++) final_vpn[i] = vpn[i];
    void'(tables.map_page(g_root, MODE_SV39, final_vpn, g_level, tables.make_pte(
                          tables.random_ppn(g_level), PTE_GUEST, 2'd0), 1'b1));
    unique case (target)
      0: addr = vs_pte_address(vs_root, vpn, napot_bad_level(which));
      1: addr = tables.path_address(g_root, MODE_SV39, final_vpn, napot_bad_level(which), 1'b1);
      default:
      addr = tables.path_address(g_root, MODE_SV39, zt_vpn_t'(vs_root), napot_bad_level(which), 1'b1);
    endcase
    tables.write_word(addr, napot_corrupt(tables.read_word(addr), which));
    send(nested_ctx(vs_root, g_root, new_asid(), 14'h24), vpn, 1'b0, 1'b0, 1'b1);
    throttle(8);
  endtask

  task automatic test_napot_reserved();
    int reserved;
    reserved = 0;

    // single-stage walks: V=0, VS stage alone, G stage alone
    for (int kind = KIND_HOST; kind <= KIND_G; kind++) begin
      for (int which = 0; which < NAPOT_CASES; which++) begin
        zt_ppn_t root;
        zt_vpn_t vpn;
        logic [PA_W-1:0] addr;
        root = new_root(kind);
        vpn  = tables.space_vpn(kind, MODE_SV39);
        void'(tables.map_page(root, MODE_SV39, vpn, napot_leaf_level(which), tables.make_pte(
                              tables.random_ppn(napot_leaf_level(which)), PTE_RWXAD | PTE_U, 2'd0),
                              kind == KIND_G));
        addr = tables.path_address(root, MODE_SV39, vpn, napot_bad_level(which), kind == KIND_G);
        tables.write_word(addr, napot_corrupt(tables.read_word(addr), which));
        send(tables.make_space_ctx(kind, MODE_SV39, root, new_asid(), 14'h23, 1'b1), vpn, 1'b0,
             1'b0, kind != KIND_HOST);
        if (which != NAPOT_GOOD) reserved++;
        throttle(8);
      end
    end
    $display("[%0d] reserved N in single-stage walks sent", cycle);

    // nested walks: the VS PTE, the G PTEs of the final GPA and of a VS table
    for (int target = 0; target < 3; target++) begin
      for (int which = 0; which < NAPOT_CASES; which++) begin
        if (target == 2 && (napot_leaf_level(which) != 0 || which == NAPOT_GOOD)) continue;
        napot_nested_case(target, which);
        if (which != NAPOT_GOOD) reserved++;
      end
    end
    $display("[%0d] reserved N in nested walks sent", cycle);
    drain();
    if (reason_seen[RSN_RESERVED_BITS] != reserved) begin
      fail($sformatf("%0d reserved-bits faults, expected %0d", reason_seen[RSN_RESERVED_BITS],
                     reserved));
    end
    if (size_seen[SIZE_64K] != 3) begin
      fail($sformatf("%0d 64 KiB results, expected 3", size_seen[SIZE_64K]));
    end
  endtask

  // 64 KiB G leaves in the G-stage leaf cache, HFENCE.GVMA by a GPA inside one, and a guest
  // whose tables lie in one 64 KiB G page
  task automatic test_napot_gleaf();
    zt_ppn_t g_root;
    zt_ppn_t guest;
    zt_ppn_t host;
    zt_ppn_t data;
    zt_ctx_t ctx;
    zt_vpn_t base;
    zt_vpn_t vpn;
    zt_vpn_t other;
    g_root = new_root(KIND_G);
    base = tables.random_gpa_vpn(MODE_SV39);
    base[3:0] = '0;
    void'(map_napot(g_root, MODE_SV39, base, napot_pte(44'h45670, PTE_GUEST, 2'd0), 1'b1));
    ctx = tables.make_space_ctx(KIND_G, MODE_SV39, g_root, new_asid(), 14'h25, 1'b1);
    walk_reads("64 KiB G leaf, cold", ctx, base | 38'h3, 1'b1, 3);
    walk_reads("64 KiB G leaf hit at page 0", ctx, base, 1'b1, 0);
    walk_reads("64 KiB G leaf hit at page 9", ctx, base | 38'h9, 1'b1, 0);
    walk_reads("64 KiB G leaf hit at page 15", ctx, base | 38'hf, 1'b1, 0);
    fence_filter(FENCE_HFENCE_GVMA, 1'b0, '0, 1'b1, 14'h25, 1'b1, VA_W'({base ^ 38'h10, 12'h0}));
    step_cycles(4);
    walk_reads("64 KiB G leaf after HFENCE.GVMA of the next 64 KiB page", ctx, base | 38'h5, 1'b1,
               0);
    fence_filter(FENCE_HFENCE_GVMA, 1'b0, '0, 1'b1, 14'h25, 1'b1, VA_W'({base | 38'hb, 12'h0}));
    step_cycles(4);
    walk_reads("64 KiB G leaf after HFENCE.GVMA of another of its pages", ctx, base | 38'h5, 1'b1,
               3);

    // VS tables in guest pages 0x3000 to 0x3003, one 64 KiB G leaf, and data in one 2 MiB G leaf
    g_root = new_root(KIND_G);
    guest = 44'h3000;
    tables.next_free = (tables.next_free + 15) & ~zt_ppn_t'(15);
    host = tables.next_free;
    tables.next_free = tables.next_free + 16;
    for (int page = 0; page < 16; page++) tables.guest_host[guest+44'(page)] = host + 44'(page);
    void'(map_napot(g_root, MODE_SV39, zt_vpn_t'(guest), napot_pte(host, PTE_GUEST, 2'd0), 1'b1));
    data = 44'h20000;
    void'(tables.map_page(g_root, MODE_SV39, zt_vpn_t'(data), 1, tables.make_pte(
                          44'h600000, PTE_GUEST, 2'd0), 1'b1));
    vpn = tables.random_vpn(MODE_SV39);
    other = vpn;
    other[17:9] = vpn[17:9] ^ 9'h1;
    tables.write_word(tables.entry_address(host, vpn, 2, 0), tables.make_pte(guest + 1, PTE_V, 2'd0));
    tables.write_word(tables.entry_address(host + 1, vpn, 1, 0), tables.make_pte(
                      guest + 2, PTE_V, 2'd0));
    tables.write_word(tables.entry_address(host + 2, vpn, 0, 0), tables.make_pte(
                      data + 44'h11, PTE_RWXAD | PTE_U, 2'd0));
    tables.write_word(tables.entry_address(host + 1, other, 1, 0), tables.make_pte(
                      guest + 3, PTE_V, 2'd0));
    tables.write_word(tables.entry_address(host + 3, other, 0, 0), tables.make_pte(
                      data + 44'h12, PTE_RWXAD | PTE_U, 2'd0));
    ctx = nested_ctx(guest, g_root, new_asid(), 14'h26);
    walk_reads("nested, tables in one 64 KiB G page, cold", ctx, vpn, 1'b1, 7);
    walk_reads("nested, a table page that only the 64 KiB G leaf has mapped", ctx, other, 1'b1, 2);
  endtask

  // Walker events by cycle, for the sweeps around one read
  int port_beat_cycles[$];
  int reg_beat_cycles[$];
  int ar_cycles[$];
  logic [PA_W-1:0] ar_addrs[$];
  int probe_start_cycle = -100;
  bit probe_prev;
  bit rsp_nofill_seen;
  int answer_on_beat[2];

  always @(posedge clk) begin
    if (rst_n) begin
      if (guard_ptw_rvalid) port_beat_cycles.push_back(cycle);
      if (u_dut.beat_valid_q) reg_beat_cycles.push_back(cycle);
      if (ptw_guard_arvalid && guard_ptw_arready) begin
        ar_cycles.push_back(cycle);
        ar_addrs.push_back(ptw_guard_ar.addr);
      end
      if (fence_ptw_probe.valid && !probe_prev) probe_start_cycle = cycle;
      probe_prev = fence_ptw_probe.valid;
      if (ptw_l2_rsp.valid) rsp_nofill_seen = ptw_l2_rsp.nofill;
      if (pmp_ptw_rsp.valid && u_dut.beat_valid_q && (u_dut.answer_index != u_dut.beat_index)) begin
        answer_on_beat[pmp_ptw_rsp.allow]++;
      end
    end
  end

  // Send one walk and wait until the walker has taken it
  task automatic send_accepted(input zt_ctx_t ctx, input zt_vpn_t vpn, input bit virt,
                               output int accept);
    int mshr;
    send(ctx, vpn, 1'b0, 1'b0, virt);
    mshr = pending[pending.size()-1].mshr;
    while (pending.size() > 0) @(posedge clk);
    accept = track[mshr].accept_cycle;
  endtask

  // Raise a fence so that its probe starts at the given cycle and its kill two cycles later,
  // unless a protected walk holds it
  task automatic fence_at(input int probe_cycle, input zt_fence_t fence);
    while (cycle < probe_cycle - 1) @(negedge clk);
    kill_fence = fence;
    kill_now = 1;
  endtask

  function automatic zt_fence_t make_fence(input zt_fence_kind_e kind, input zt_asid_t asid,
                                           input zt_vmid_t vmid, input bit has_addr,
                                           input logic [VA_W-1:0] addr);
    zt_fence_t fence;
    fence = '0;
    fence.kind = kind;
    fence.has_asid = 1'b1;
    fence.asid = asid;
    fence.has_vmid = (kind != FENCE_SFENCE_VMA);
    fence.vmid = vmid;
    fence.has_addr = has_addr;
    fence.addr = addr;
    return fence;
  endfunction

  // Empty the walk caches of one walk's context: its first-stage entries, and for a nested
  // walk the G-stage entries on the way to its final GPA
  task automatic clear_walk(input zt_fence_t fence, input bit nested, input zt_vpn_t final_vpn);
    fence_filter(fence.kind, 1'b1, fence.asid, fence.has_vmid, fence.vmid, 1'b0, '0);
    step_cycles(4);
    if (nested) begin
      fence_filter(FENCE_HFENCE_GVMA, 1'b0, '0, 1'b1, fence.vmid, 1'b1, VA_W'({final_vpn, 12'h0}));
      step_cycles(4);
    end
  endtask

  // Start a covering address fence at each cycle of a walk's last read. Every kill up to the
  // answer must mark the walk, except in the last spare cycles, where the walk may already
  // hold a leaf that the fence does not cover.
  task automatic reach_sweep(input string label, input zt_ctx_t ctx, input zt_vpn_t vpn,
                             input bit virt, input zt_fence_t fence, input bit nested,
                             input zt_vpn_t final_vpn, input int spare);
    int accept;
    int last_ar;
    int answer;
    int kills;
    for (int pass = 0; pass < 2; pass++) begin
      clear_walk(fence, nested, final_vpn);
      ar_cycles.delete();
      send_accepted(ctx, vpn, virt, accept);
      drain();
    end
    last_ar = ar_cycles[$] - accept;
    answer = response_cycle - accept;
    kills = 0;
    for (int offset = last_ar - 2; offset <= answer; offset++) begin
      clear_walk(fence, nested, final_vpn);
      send_accepted(ctx, vpn, virt, accept);
      fence_at(accept + offset - 2, fence);
      drain();
      if (kill_cycle != accept + offset) begin
        fail($sformatf("%s: kill at %0d, not %0d", label, kill_cycle, accept + offset));
      end
      if (kill_cycle < response_cycle - spare) begin
        kills++;
        if (!rsp_nofill_seen) begin
          fail($sformatf("%s: fence started %0d cycles before the answer left the walk alive",
                         label, response_cycle - kill_cycle));
        end
      end
    end
    $display("[%0d] %s: last read issued %0d cycles after acceptance, answer after %0d, %0d kills",
             cycle, label, last_ar, answer, kills);
    if (kills < 40) fail($sformatf("%s: only %0d kills in the last read", label, kills));
  endtask

  // A walk that has not read its VS leaf reaches at least 64 KiB, and one that has reaches
  // its VS leaf's size
  task automatic test_reach();
    zt_ppn_t root;
    zt_ppn_t g_root;
    zt_ppn_t vs_root;
    zt_ppn_t guest_ppn;
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    zt_vpn_t final_vpn;
    zt_asid_t asid;

    // V=0, a 4 KiB leaf, fenced at the next 4 KiB page
    root = tables.new_table();
    asid = new_asid();
    vpn = tables.random_vpn(MODE_SV39);
    vpn[3:0] = 4'h6;
    void'(tables.map_page(root, MODE_SV39, vpn, 0, tables.make_pte(44'h7100, PTE_RWXAD, 2'd0)));
    reach_sweep("4 KiB leaf, fence at the next 4 KiB page", tables.make_ctx(
                MODE_SV39, root, asid, 1'b1), vpn, 1'b0, make_fence(
                FENCE_SFENCE_VMA, asid, '0, 1'b1, VA_W'({vpn ^ 38'h1, 12'h0})), 1'b0, '0, 1);

    // V=0, a 64 KiB leaf, fenced at another of its pages
    root = tables.new_table();
    asid = new_asid();
    vpn = tables.random_vpn(MODE_SV39);
    vpn[3:0] = 4'h2;
    void'(map_napot(root, MODE_SV39, vpn, napot_pte(44'h7200, PTE_RWXAD, 2'd0), 1'b0));
    reach_sweep("64 KiB leaf, fence at another of its pages", tables.make_ctx(
                MODE_SV39, root, asid, 1'b1), vpn, 1'b0, make_fence(
                FENCE_SFENCE_VMA, asid, '0, 1'b1, VA_W'({vpn ^ 38'h5, 12'h0})), 1'b0, '0, 0);

    // nested, a 2 MiB VS leaf over a 64 KiB G leaf, fenced at the 2 MiB base while the walk
    // reads the G leaf
    g_root = new_root(KIND_G);
    vs_root = tables.new_guest_table(g_root, MODE_SV39);
    asid = new_asid();
    ctx = nested_ctx(vs_root, g_root, asid, 14'h27);
    vpn = tables.random_vpn(MODE_SV39);
    vpn[8:4] = 5'h13;
    guest_ppn = 44'h0123_4000 & ~44'h1ff;
    void'(tables.vs_map_page(vs_root, MODE_SV39, vpn, 1, tables.make_pte(
                             guest_ppn, PTE_RWXAD | PTE_U, 2'd0), g_root, MODE_SV39));
    final_vpn = zt_vpn_t'(guest_ppn) | zt_vpn_t'(vpn[8:0]);
    g_map_size(g_root, final_vpn, SIZE_64K);
    reach_sweep("2 MiB VS leaf over a 64 KiB G leaf, fence at the 2 MiB base", ctx, vpn, 1'b1,
                make_fence(FENCE_HFENCE_VVMA, asid, 14'h27, 1'b1, VA_W'({
                           vpn & ~38'h1ff, 12'h0})), 1'b1, final_vpn, 0);

    // nested, a 64 KiB VS leaf over a 4 KiB G leaf, fenced at another page of the VS leaf
    g_root = new_root(KIND_G);
    vs_root = tables.new_guest_table(g_root, MODE_SV39);
    asid = new_asid();
    ctx = nested_ctx(vs_root, g_root, asid, 14'h28);
    vpn = tables.random_vpn(MODE_SV39);
    vpn[3:0] = '0;
    guest_ppn = 44'h0234_5670;
    void'(vs_map_napot(vs_root, MODE_SV39, vpn, napot_pte(guest_ppn, PTE_RWXAD | PTE_U, 2'd0),
                       g_root, MODE_SV39));
    vpn[3:0] = 4'h9;
    final_vpn = zt_vpn_t'(guest_ppn) | 38'h9;
    g_map_size(g_root, final_vpn, SIZE_4K);
    reach_sweep("64 KiB VS leaf over a 4 KiB G leaf, fence at another VS page", ctx, vpn, 1'b1,
                make_fence(FENCE_HFENCE_VVMA, asid, 14'h28, 1'b1, VA_W'({vpn ^ 38'h3, 12'h0})),
                1'b1, final_vpn, 0);
  endtask

  // Kills around the R beat of each read of a cold Sv39 walk, from two cycles before the beat
  // reaches the walker to three after. A killed walk restarts from its root and never takes
  // the beat as a PTE of the restarted walk. A kill in the cycle that the leaf's registered
  // beat is decoded leaves the result to the waiting miss, without a fill.
  task automatic test_beat_kill();
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    int accept;
    int beat_delay[3];
    int on_register;
    answer_walk(1'b0, ctx, vpn);
    port_beat_cycles.delete();
    reg_beat_cycles.delete();
    send_accepted(ctx, vpn, 1'b0, accept);
    drain();
    if (port_beat_cycles.size() != 3 || reg_beat_cycles.size() != 3) begin
      fail("the timing walk did not take three beats");
      return;
    end
    $display("[%0d] leaf beat at the walker %0d cycles after acceptance, answer %0d cycles later",
             cycle, port_beat_cycles[2] - accept, response_cycle - port_beat_cycles[2]);
    for (int read = 0; read < 3; read++) begin
      beat_delay[read] = port_beat_cycles[read] - accept;
      if (reg_beat_cycles[read] != port_beat_cycles[read] + 1) begin
        fail($sformatf("beat of read %0d registered %0d cycles after it arrived", read,
                       reg_beat_cycles[read] - port_beat_cycles[read]));
      end
    end
    on_register = 0;
    for (int read = 0; read < 3; read++) begin
      for (int offset = -2; offset <= 3; offset++) begin
        int target;
        int first_ar;
        bit restarted;
        bit expect_restart;
        answer_walk(1'b0, ctx, vpn);
        send_accepted(ctx, vpn, 1'b0, accept);
        target = accept + beat_delay[read] + offset;
        fence_at(target - 2, make_fence(FENCE_SFENCE_VMA, ctx.satp.asid, '0, 1'b0, '0));
        while (cycle < target - 1) @(negedge clk);
        ar_cycles.delete();
        ar_addrs.delete();
        reg_beat_cycles.delete();
        drain();
        if (kill_cycle != target) fail($sformatf("kill at %0d, not %0d", kill_cycle, target));
        if (reg_beat_cycles.size() > 0 && reg_beat_cycles[0] == kill_cycle) on_register++;
        if ((kill_cycle < response_cycle) != rsp_nofill_seen) begin
          fail($sformatf("read %0d offset %0d: nofill %0b", read, offset, rsp_nofill_seen));
        end

        // find the first read after the kill
        restarted = 0;
        first_ar  = -1;
        foreach (ar_cycles[i]) begin
          if (ar_cycles[i] > kill_cycle && !restarted) begin
            restarted = 1;
            first_ar  = i;
          end
        end
        expect_restart = !(read == 2 && offset >= 1);
        if (restarted != expect_restart) begin
          fail($sformatf("read %0d offset %0d: restart %0b, expected %0b", read, offset, restarted,
                         expect_restart));
        end else if (restarted && ar_addrs[first_ar] !=
                     tables.path_address(ctx.satp.ppn, MODE_SV39, vpn, 2)) begin
          fail($sformatf("read %0d offset %0d: first read %h after the kill is not the root PTE",
                         read, offset, ar_addrs[first_ar]));
        end
      end
      $display("[%0d] kills swept around the beat of read %0d", cycle, read);
    end
    if (on_register != 3) fail($sformatf("%0d kills met a registered beat, expected 3", on_register));
  endtask

  // A covering fence whose probe comes in the cycle of a protected walk's registered beat, or
  // near it, waits until the walk has answered and never kills it
  task automatic protected_walk(input zt_ctx_t ctx, input zt_vpn_t vpn, output int accept);
    send_accepted(ctx, vpn, 1'b0, accept);
    for (int k = 0; k < 2; k++) begin
      step_cycles(15);
      fence_filter(FENCE_SFENCE_VMA, 1'b1, ctx.satp.asid, 1'b0, '0, 1'b0, '0);
      step_cycles(4);
    end
  endtask

  task automatic test_beat_probe();
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    int accept;
    int leaf_beat;
    int answer;
    int on_register;
    answer_walk(1'b0, ctx, vpn);
    port_beat_cycles.delete();
    protected_walk(ctx, vpn, accept);
    drain();
    leaf_beat = port_beat_cycles[$] - accept;
    answer = response_cycle - accept;
    on_register = 0;
    for (int offset = -3; offset <= 4; offset++) begin
      int kills_before;
      int probe;
      answer_walk(1'b0, ctx, vpn);
      kills_before = event_kills;
      protected_walk(ctx, vpn, accept);
      if (event_kills != kills_before + 2) fail("walk not killed twice");
      probe = accept + leaf_beat + 1 + offset;
      reg_beat_cycles.delete();
      hold_cycles = 0;
      fence_at(probe, make_fence(FENCE_SFENCE_VMA, ctx.satp.asid, '0, 1'b1, VA_W'({vpn, 12'h0})));
      drain();
      while (kill_stage != 0) @(posedge clk);
      step_cycles(2);
      if (probe_start_cycle != probe) fail($sformatf("probe at %0d, not %0d", probe_start_cycle,
                                                     probe));
      if (reg_beat_cycles.size() > 0 && reg_beat_cycles[$] == probe) on_register++;
      if (event_kills != kills_before + 2) fail($sformatf("offset %0d: protected walk killed",
                                                          offset));
      if (!rsp_nofill_seen) fail($sformatf("offset %0d: protected walk answered with a fill",
                                           offset));
      if (kill_cycle < response_cycle) begin
        fail($sformatf("offset %0d: fence started at %0d, before the answer at %0d", offset,
                       kill_cycle, response_cycle));
      end
      if (probe <= response_cycle - 2 && hold_cycles == 0) begin
        fail($sformatf("offset %0d: fence not held", offset));
      end
    end
    $display("[%0d] probes swept around the leaf beat of a protected walk, answer after %0d",
             cycle, answer);
    if (on_register != 1) fail($sformatf("%0d probes met a registered beat, expected 1",
                                         on_register));
  endtask

  // A PMP answer, allowing or denying, in the cycle of another walk's registered beat
  task automatic test_beat_pmp();
    for (int deny = 0; deny < 2; deny++) begin
      for (int gap = 0; gap < 12; gap++) begin
        zt_ctx_t ctx;
        zt_vpn_t vpn;
        answer_walk(deny, ctx, vpn);
        send(ctx, vpn, 1'b0, 1'b0, 1'b0);
        step_cycles(gap);
        answer_walk(1'b0, ctx, vpn);
        send(ctx, vpn, 1'b0, 1'b0, 1'b0);
        drain();
      end
    end
    $display("[%0d] answers in the cycle of a registered beat: %0d allowed, %0d denied", cycle,
             answer_on_beat[1], answer_on_beat[0]);
    if (answer_on_beat[0] == 0 || answer_on_beat[1] == 0) begin
      fail("no PMP answer met a registered beat of another walk");
    end
    if (reason_seen[RSN_PMP] != 12) fail($sformatf("%0d PMP faults, expected 12",
                                                   reason_seen[RSN_PMP]));
  endtask

  // Hardware A/D update

  localparam logic [7:0] PTE_RWX = PTE_V | PTE_R | PTE_W | PTE_X;
  localparam logic [63:0] PTE_SOFT_BIT = 64'h100;

  // Context of one regime with both update enables set, with a fresh ASID and VMID, as
  // software uses for new tables
  function automatic zt_ctx_t update_ctx(input int regime, input zt_ppn_t root, input zt_ppn_t g_root);
    zt_ctx_t ctx;
    zt_vmid_t vmid;
    next_vmid++;
    vmid = zt_vmid_t'(14'h200 + next_vmid);
    unique case (regime)
      0: ctx = tables.make_space_ctx(KIND_HOST, MODE_SV39, root, new_asid(), vmid, 1'b1);
      1: ctx = tables.make_space_ctx(KIND_VS, MODE_SV39, root, new_asid(), vmid, 1'b1);
      2: ctx = tables.make_space_ctx(KIND_G, MODE_SV39, g_root, new_asid(), vmid, 1'b1);
      default: begin
        ctx = tables.make_space_ctx(KIND_VS, MODE_SV39, root, new_asid(), vmid, 1'b1);
        ctx.hgatp.mode = MODE_SV39;
        ctx.hgatp.ppn = g_root;
      end
    endcase
    ctx.menv_adue = 1'b1;
    ctx.henv_adue = 1'b1;
    return ctx;
  endfunction

  function automatic string regime_name(input int regime);
    unique case (regime)
      0: return "host";
      1: return "VS stage";
      2: return "G stage";
      default: return "nested";
    endcase
  endfunction

  // GPA of a VS PTE
  function automatic logic [PA_W-1:0] vs_pte_gpa(input zt_ppn_t vs_root, input logic [3:0] mode,
                                                 input zt_vpn_t vpn, input int level);
    zt_ppn_t table_gpa;
    logic [63:0] pte;
    table_gpa = vs_root;
    for (int i = tables.levels_of(mode) - 1; i > level; i--) begin
      pte = tables.read_word(tables.entry_address(tables.guest_host[table_gpa], vpn, i, 0));
      table_gpa = pte[53:10];
    end
    return tables.entry_address(table_gpa, vpn, level, 0);
  endfunction

  // One page of a regime whose leaves carry the given flags: leaf is the PTE of the only
  // stage or of the VS stage, g_leaf that of the final G leaf of a nested walk
  task automatic update_page(input int regime, input logic [7:0] flags, input logic [7:0] g_flags,
                             output zt_ctx_t ctx, output zt_vpn_t vpn,
                             output logic [PA_W-1:0] leaf, output logic [PA_W-1:0] g_leaf);
    zt_ppn_t root;
    zt_ppn_t g_root;
    zt_vpn_t gpa_vpn;
    g_leaf = '0;
    root = tables.new_table();
    g_root = new_root(KIND_G);
    vpn = tables.random_vpn(MODE_SV39);
    unique case (regime)
      0, 1: leaf = tables.map_page(root, MODE_SV39, vpn, 0, tables.make_pte(
                                   tables.random_ppn(0), flags, 2'd0));
      2: begin
        vpn = tables.random_gpa_vpn(MODE_SV39);
        leaf = tables.map_page(g_root, MODE_SV39, vpn, 0, tables.make_pte(
                               tables.random_ppn(0), flags | PTE_U, 2'd0), 1);
      end
      default: begin
        root = tables.new_guest_table(g_root, MODE_SV39);
        gpa_vpn = tables.random_gpa_vpn(MODE_SV39);
        void'(tables.vs_map_page(root, MODE_SV39, vpn, 0, tables.make_pte(gpa_vpn, flags, 2'd0),
                                 g_root, MODE_SV39));
        leaf = vs_pte_address(root, vpn, 0);
        g_leaf = tables.map_page(g_root, MODE_SV39, gpa_vpn, 0, tables.make_pte(
                                 tables.random_ppn(0), g_flags, 2'd0), 1);
      end
    endcase
    ctx = update_ctx(regime, root, g_root);
  endtask

  // Bits that the update rules add to a leaf: A when an access takes part, D when a
  // non-speculative store takes part
  function automatic logic [7:0] added_bits(input logic [7:0] flags, input bit takes_part,
                                            input bit store_takes_part);
    logic [7:0] bits;
    bits = '0;
    if (takes_part && !flags[6]) bits |= PTE_A;
    if (store_takes_part && !flags[7]) bits |= PTE_D;
    return bits;
  endfunction

  // Walk one page alone with one access set and check the counts and the failed update
  task automatic update_walk(input string label, input zt_ctx_t ctx, input zt_vpn_t vpn,
                             input bit virt, input zt_access_set_t access, input int reads,
                             input int atomic_count, input int mismatches,
                             input zt_access_set_t failed, input zt_fault_t fault);
    zt_update_failures_t failures;
    failures = '0;
    failures[0].access = failed;
    failures[0].fault = fault;
    update_walk_failures(label, ctx, vpn, virt, access, reads, atomic_count, mismatches, failures);
  endtask

  // An A/D update walk with its reads, atomics and mismatches counted, against the list of
  // failed updates that it must answer with
  task automatic update_walk_failures(input string label, input zt_ctx_t ctx, input zt_vpn_t vpn,
                                      input bit virt, input zt_access_set_t access,
                                      input int reads, input int atomic_count,
                                      input int mismatches, input zt_update_failures_t failures);
    int reads_start;
    int atomics_start;
    int mismatches_start;
    int mshr;
    reads_start = ar_count;
    atomics_start = aw_count;
    mismatches_start = atomic_mismatches;
    mshr = free_mshr();
    send_access = access;
    send(ctx, vpn, 1'b0, 1'b0, virt);
    send_access = '0;
    drain();
    $display("[%0d] %s: %0d reads, %0d atomics, %0d mismatches", cycle, label,
             ar_count - reads_start, aw_count - atomics_start,
             atomic_mismatches - mismatches_start);
    if (reads >= 0 && ar_count - reads_start != reads) begin
      fail($sformatf("%s took %0d reads, expected %0d", label, ar_count - reads_start, reads));
    end
    if (aw_count - atomics_start != atomic_count) begin
      fail($sformatf("%s made %0d atomics, expected %0d", label, aw_count - atomics_start,
                     atomic_count));
    end
    if (atomic_mismatches - mismatches_start != mismatches) begin
      fail($sformatf("%s met %0d mismatches, expected %0d", label,
                     atomic_mismatches - mismatches_start, mismatches));
    end
    for (int k = 0; k < UPDATE_FAILURES; k++) begin
      if (last_rsp[mshr].update_failures[k] !== failures[k]) begin
        fail($sformatf("%s: failed update %0d %h fault %s/%s gpa %h implicit %0b, expected %h %s/%s gpa %h implicit %0b",
                       label, k, last_rsp[mshr].update_failures[k].access,
                       last_rsp[mshr].update_failures[k].fault.exc.name(),
                       last_rsp[mshr].update_failures[k].fault.reason.name(),
                       last_rsp[mshr].update_failures[k].fault.gpa,
                       last_rsp[mshr].update_failures[k].fault.implicit, failures[k].access,
                       failures[k].fault.exc.name(), failures[k].fault.reason.name(),
                       failures[k].fault.gpa, failures[k].fault.implicit));
      end
    end
  endtask

  function automatic zt_fault_t access_fault(input zt_reason_e reason);
    zt_fault_t fault;
    fault = '0;
    fault.exc = EXC_ACCESS;
    fault.reason = reason;
    return fault;
  endfunction

  task automatic check_pte(input string label, input logic [PA_W-1:0] addr,
                           input logic [63:0] expected);
    if (tables.read_word(addr) !== expected) begin
      fail($sformatf("%s: PTE at %h is %h, expected %h", label, addr, tables.read_word(addr),
                     expected));
    end
  endtask

  // First touch of a page with A and D clear, by each kind of access, in each regime
  task automatic test_ad_first_touch();
    zt_access_e kinds[4] = '{ACC_LOAD, ACC_STORE, ACC_STORE, ACC_FETCH};
    bit nonspec[4] = '{1'b0, 1'b1, 1'b0, 1'b0};
    for (int regime = 0; regime < 4; regime++) begin
      for (int k = 0; k < 4; k++) begin
        zt_ctx_t ctx;
        zt_vpn_t vpn;
        logic [PA_W-1:0] leaf;
        logic [PA_W-1:0] g_leaf;
        logic [63:0] leaf_pte;
        logic [63:0] g_pte;
        logic [7:0] vs_bits;
        logic [7:0] g_bits;
        bit store;
        int expected_atomics;
        string label;
        update_page(regime, PTE_RWX, PTE_RWX | PTE_U, ctx, vpn, leaf, g_leaf);
        leaf_pte = tables.read_word(leaf);
        g_pte = (g_leaf != '0) ? tables.read_word(g_leaf) : '0;
        store = (kinds[k] == ACC_STORE) && nonspec[k];
        label = $sformatf("%s first %s%s", regime_name(regime),
                          (kinds[k] == ACC_STORE && !nonspec[k]) ? "speculative " : "",
                          kinds[k].name());

        // every access takes part in the first stage; a speculative store leaves D clear there
        // and so takes no part in the final G leaf
        vs_bits = added_bits(leaf_pte[7:0], 1'b1, store);
        g_bits = added_bits(g_pte[7:0], (kinds[k] != ACC_STORE) || nonspec[k], store);
        expected_atomics = 1 + ((regime == 3 && g_bits != 0) ? 1 : 0);
        update_walk(label, ctx, vpn, regime != 0, zt_access_one(kinds[k], PRIV_S, nonspec[k]), -1,
                    expected_atomics, 0, '0, '0);
        check_pte(label, leaf, leaf_pte | 64'(vs_bits));
        if (g_leaf != '0) check_pte({label, ", final G leaf"}, g_leaf, g_pte | 64'(g_bits));
      end
    end
  endtask

  // D is set only for a non-speculative store, and a store that fails the first stage sets
  // nothing in the final G leaf
  task automatic test_ad_dirty();
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    logic [PA_W-1:0] leaf;
    logic [PA_W-1:0] g_leaf;
    logic [63:0] pte;
    zt_access_set_t both;
    update_page(0, PTE_RWX | PTE_A, 8'h0, ctx, vpn, leaf, g_leaf);
    pte = tables.read_word(leaf);
    update_walk("load on D clear", ctx, vpn, 1'b0, zt_access_one(ACC_LOAD, PRIV_S, 1'b0), 3, 0, 0,
                '0, '0);
    update_walk("speculative store on D clear", ctx, vpn, 1'b0, zt_access_one(ACC_STORE, PRIV_S,
                1'b0), 1, 0, 0, '0, '0);
    both = zt_access_one(ACC_LOAD, PRIV_S, 1'b0) | zt_access_one(ACC_STORE, PRIV_U, 1'b0);
    update_walk("load and speculative store", ctx, vpn, 1'b0, both, 1, 0, 0, '0, '0);
    check_pte("no D without a non-speculative store", leaf, pte);
    update_walk("U-mode store on an S page", ctx, vpn, 1'b0, zt_access_one(ACC_STORE, PRIV_U,
                1'b1), 1, 0, 0, '0, '0);
    check_pte("no D for a store the page refuses", leaf, pte);
    update_walk("store on D clear", ctx, vpn, 1'b0, zt_access_one(ACC_STORE, PRIV_S, 1'b1), 1, 1, 0,
                '0, '0);
    check_pte("D set by the store", leaf, pte | 64'(PTE_D));

    // a guest store to a page without W over a final G leaf with D clear
    update_page(3, PTE_V | PTE_R | PTE_A | PTE_D, PTE_RWX | PTE_U | PTE_A, ctx, vpn, leaf, g_leaf);
    pte = tables.read_word(g_leaf);
    update_walk("guest store to a page without W", ctx, vpn, 1'b1, zt_access_one(ACC_STORE, PRIV_S,
                1'b1), -1, 0, 0, '0, '0);
    check_pte("final G leaf keeps D clear", g_leaf, pte);

    // VS update off, G update on: a store over a VS leaf with D clear leaves the G leaf alone
    update_page(3, PTE_RWX | PTE_A, PTE_RWX | PTE_U | PTE_A, ctx, vpn, leaf, g_leaf);
    ctx.henv_adue = 1'b0;
    pte = tables.read_word(g_leaf);
    update_walk("store with the VS update off", ctx, vpn, 1'b1, zt_access_one(ACC_STORE, PRIV_S,
                1'b1), -1, 0, 0, '0, '0);
    check_pte("final G leaf keeps D clear under VS update off", g_leaf, pte);

    // a misaligned superpage gets no bit
    begin
      zt_ppn_t root;
      root = tables.new_table();
      vpn = tables.random_vpn(MODE_SV39);
      leaf = tables.map_page(root, MODE_SV39, vpn, 1, tables.make_pte(44'h12345, PTE_RWX, 2'd0));
      ctx = update_ctx(0, root, '0);
      pte = tables.read_word(leaf);
      update_walk("misaligned 2 MiB leaf", ctx, vpn, 1'b0, zt_access_one(ACC_STORE, PRIV_S, 1'b1),
                  2, 0, 0, '0, '0);
      check_pte("misaligned leaf unchanged", leaf, pte);
    end
    if (reason_seen[RSN_MISALIGNED] != 1) fail("no misaligned fault");
  endtask

  // The PTE changes between its read and the atomic: the walk reads it again and decides again
  task automatic test_ad_mismatch();
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    logic [PA_W-1:0] leaf;
    logic [PA_W-1:0] g_leaf;
    logic [63:0] pte;
    update_page(0, PTE_RWX, 8'h0, ctx, vpn, leaf, g_leaf);
    pte = tables.read_word(leaf);
    tables.change_before_atomic[leaf[PA_W-1:3]] = PTE_SOFT_BIT;
    update_walk("software bit written before the atomic", ctx, vpn, 1'b0, zt_access_one(ACC_LOAD,
                PRIV_S, 1'b0), 4, 2, 1, '0, '0);
    check_pte("software bit kept and A set", leaf, pte | PTE_SOFT_BIT | 64'(PTE_A));

    update_page(0, PTE_RWX, 8'h0, ctx, vpn, leaf, g_leaf);
    pte = tables.read_word(leaf);
    tables.change_before_atomic[leaf[PA_W-1:3]] = 64'(PTE_A);
    update_walk("A set by another core before the atomic", ctx, vpn, 1'b0, zt_access_one(ACC_LOAD,
                PRIV_S, 1'b0), 4, 1, 1, '0, '0);
    check_pte("A set once", leaf, pte | 64'(PTE_A));

    update_page(3, PTE_RWX, PTE_RWX | PTE_U, ctx, vpn, leaf, g_leaf);
    pte = tables.read_word(g_leaf);
    tables.change_before_atomic[g_leaf[PA_W-1:3]] = PTE_SOFT_BIT;
    update_walk("nested store, final G leaf changed", ctx, vpn, 1'b1, zt_access_one(ACC_STORE,
                PRIV_S, 1'b1), -1, 3, 1, '0, '0);
    check_pte("final G leaf updated after the mismatch", g_leaf, pte | PTE_SOFT_BIT |
              64'(PTE_A | PTE_D));
  endtask

  // Two atomics that end with a compare mismatch in one cycle. Their R and B are held, then the
  // first atomic takes its B and the second its R, and three cycles later the first takes its
  // R and the second its B.
  task automatic test_ad_mismatch_pair();
    zt_ctx_t ctx[2];
    zt_vpn_t vpn[2];
    logic [PA_W-1:0] leaf[2];
    logic [PA_W-1:0] g_leaf;
    int start;
    int mismatches_start;
    int doubles_start;
    for (int n = 0; n < 2; n++) begin
      update_page(0, PTE_RWX, 8'h0, ctx[n], vpn[n], leaf[n], g_leaf);
      tables.change_before_atomic[leaf[n][PA_W-1:3]] = PTE_SOFT_BIT;
    end
    mismatches_start = atomic_mismatches;
    doubles_start = event_double;

    // Hold both atomics
    atomic_hold = 1;
    send_access = zt_access_one(ACC_LOAD, PRIV_S, 1'b0);
    for (int n = 0; n < 2; n++) send(ctx[n], vpn[n], 1'b0, 1'b0, 1'b0);
    send_access = '0;
    start = cycle;
    while (atomics.size() < 2 && cycle - start < 2000) @(posedge clk);
    atomic_hold = 0;
    if (atomics.size() < 2) begin
      fail("two atomics not out within 2000 cycles");
    end else begin
      $display("[%0d] ad_mismatch_pair: atomics of IDs %0d and %0d held", cycle, atomics[0].id,
               atomics[1].id);

      // Release the responses crosswise
      atomics[0].b_due = cycle;
      atomics[1].r_due = cycle;
      step_cycles(3);
      atomics[0].r_due = cycle;
      atomics[1].b_due = cycle;
      $display("[%0d] ad_mismatch_pair: last R and B released", cycle);
    end
    drain();

    // Check the mismatches and the cycle that counted two
    $display("[%0d] ad_mismatch_pair: %0d mismatches, %0d mismatch events, %0d cycles with two",
             cycle, atomic_mismatches - mismatches_start, event_mismatches,
             event_double - doubles_start);
    if (atomic_mismatches - mismatches_start != 2) begin
      fail($sformatf("met %0d mismatches, expected 2", atomic_mismatches - mismatches_start));
    end
    if (event_double - doubles_start != 1) begin
      fail($sformatf("%0d cycles counted two mismatches, expected 1",
                     event_double - doubles_start));
    end
    for (int n = 0; n < 2; n++) begin
      check_pte($sformatf("walk %0d: software bit kept and A set", n), leaf[n],
                tables.read_word(leaf[n]) | PTE_SOFT_BIT | 64'(PTE_A));
    end
  endtask

  // A failed update faults only the accesses that needed it
  task automatic test_ad_fail();
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    logic [PA_W-1:0] leaf;
    logic [PA_W-1:0] g_leaf;
    logic [63:0] pte;
    zt_access_set_t both;
    zt_access_set_t store;
    both = zt_access_one(ACC_LOAD, PRIV_S, 1'b0) | zt_access_one(ACC_STORE, PRIV_S, 1'b1);
    store = zt_access_one(ACC_STORE, PRIV_S, 1'b1);
    for (int how = 0; how < 3; how++) begin
      string label;
      zt_fault_t fault;
      update_page(0, PTE_RWX | PTE_A, 8'h0, ctx, vpn, leaf, g_leaf);
      pte = tables.read_word(leaf);
      unique case (how)
        0: tables.pmp_write_deny[leaf[PA_W-1:12]] = 1;
        1: tables.atomic_r_error[leaf[PA_W-1:3]] = AXI_RESP_SLVERR;
        default: tables.atomic_b_error[leaf[PA_W-1:3]] = AXI_RESP_DECERR;
      endcase
      label = (how == 0) ? "D update denied by PMP" : (how == 1) ? "D update failed on R" :
          "D update failed on B";
      fault = access_fault((how == 0) ? RSN_PMP : RSN_BUS_ERROR);
      update_walk(label, ctx, vpn, 1'b0, both, 3, (how == 0) ? 0 : 1, 0, store, fault);
      check_pte(label, leaf, pte);
    end

    // an A update denied by PMP fails every access that takes part
    update_page(0, PTE_RWX, 8'h0, ctx, vpn, leaf, g_leaf);
    pte = tables.read_word(leaf);
    tables.pmp_write_deny[leaf[PA_W-1:12]] = 1;
    update_walk("A update denied by PMP", ctx, vpn, 1'b0, both, 3, 0, 0, both, access_fault(RSN_PMP));
    check_pte("A update denied by PMP", leaf, pte);

    // the G leaf of the VS leaf's table page refuses the implicit write
    begin
      logic [PA_W-1:0] table_g_leaf;
      zt_fault_t fault;
      update_page(3, PTE_RWX | PTE_A, PTE_RWX | PTE_U | PTE_A | PTE_D, ctx, vpn, leaf, g_leaf);
      table_g_leaf = tables.path_address(ctx.hgatp.ppn, MODE_SV39,
                                         zt_vpn_t'(vs_pte_gpa(ctx.vsatp.ppn, MODE_SV39, vpn, 0) >> 12),
                                         0, 1);
      tables.write_word(table_g_leaf, tables.read_word(table_g_leaf) & ~64'(PTE_W));
      pte = tables.read_word(leaf);
      fault = '0;
      fault.exc = EXC_GUEST_PAGE;
      fault.reason = RSN_PERMISSION;
      fault.gpa = GPA_W'(vs_pte_gpa(ctx.vsatp.ppn, MODE_SV39, vpn, 0));
      fault.implicit = 1'b1;
      update_walk("G stage refuses the implicit write", ctx, vpn, 1'b1, both, -1, 0, 0, store,
                  fault);
      check_pte("VS leaf unchanged", leaf, pte);
    end
  endtask

  // Answer that an L1 miss queue gives one access from a walk response
  function automatic zt_fault_t walk_answer(input zt_walk_rsp_t rsp, input zt_vpn_t vpn,
                                            input logic virt, input zt_access_e access,
                                            input zt_priv_e priv, input logic nonspec,
                                            input zt_ctx_t ctx);
    return walk_mq_answer(rsp, vpn, virt, access, priv, nonspec, ctx).fault;
  endfunction

  function automatic zt_mq_answer_t walk_mq_answer(input zt_walk_rsp_t rsp, input zt_vpn_t vpn,
                                                   input logic virt, input zt_access_e access,
                                                   input zt_priv_e priv, input logic nonspec,
                                                   input zt_ctx_t ctx);
    zt_l2_rsp_t answer;
    answer = '0;
    answer.entry = rsp.entry;
    answer.gpa = rsp.gpa;
    answer.fault = rsp.fault;
    answer.final_gpa_fault = rsp.final_gpa_fault;
    answer.nofill = rsp.nofill;
    answer.update_failures = rsp.update_failures;
    return zt_mq_answer(answer, vpn, virt, access, priv, nonspec, ctx);
  endfunction

  task automatic check_answer(input string label, input zt_fault_t seen, input zt_exc_e exc,
                              input zt_reason_e reason);
    if (seen.exc !== exc || seen.reason !== reason) begin
      fail($sformatf("%s: answered %s/%s, expected %s/%s", label, seen.exc.name(),
                     seen.reason.name(), exc.name(), reason.name()));
    end
  endtask

  // An A update that fails after a walk-cache hit sends one atomic. The leaf then stands as
  // read with A clear, so the walk is not taken again without the walk caches.
  task automatic test_ad_fail_cached();
    zt_access_set_t load;
    load = zt_access_one(ACC_LOAD, PRIV_S, 1'b0);
    for (int how = 0; how < 2; how++) begin
      zt_ctx_t ctx;
      zt_vpn_t vpn;
      zt_vpn_t neighbour;
      logic [PA_W-1:0] leaf;
      logic [PA_W-1:0] g_leaf;
      logic [63:0] pte;
      string label;
      int mshr;
      update_page(0, PTE_RWX, 8'h0, ctx, vpn, leaf, g_leaf);

      // fill the walk caches with the path through a page of the same leaf table
      neighbour = vpn ^ zt_vpn_t'(1);
      void'(tables.map_page(ctx.satp.ppn, MODE_SV39, neighbour, 0, tables.make_pte(
                            tables.random_ppn(0), PTE_RWX | PTE_A | PTE_D, 2'd0)));
      update_walk("load on the neighbour page", ctx, neighbour, 1'b0, load, 3, 0, 0, '0, '0);

      // fail the A update of the load on R or on B
      pte = tables.read_word(leaf);
      if (how == 0) tables.atomic_r_error[leaf[PA_W-1:3]] = AXI_RESP_SLVERR;
      else tables.atomic_b_error[leaf[PA_W-1:3]] = AXI_RESP_DECERR;
      label = (how == 0) ? "A update failed on R after a cache hit" :
          "A update failed on B after a cache hit";
      mshr = free_mshr();
      update_walk(label, ctx, vpn, 1'b0, load, 1, 1, 0, load, access_fault(RSN_BUS_ERROR));
      check_pte(label, leaf, pte);
      check_answer(label, walk_answer(last_rsp[mshr], vpn, 1'b0, ACC_LOAD, PRIV_S, 1'b0, ctx),
                   EXC_ACCESS, RSN_BUS_ERROR);
      if (!last_rsp[mshr].nofill) fail($sformatf("%s: a leaf with A clear may fill", label));
    end
  endtask

  // A store to a page without W takes no part in the update and gets its own permission fault,
  // with the first stage alone and in a nested walk whose final G leaf has A and D clear
  task automatic test_ad_no_part();
    zt_access_set_t store;
    store = zt_access_one(ACC_STORE, PRIV_S, 1'b1);
    for (int regime = 0; regime < 4; regime += 3) begin
      zt_ctx_t ctx;
      zt_vpn_t vpn;
      logic [PA_W-1:0] leaf;
      logic [PA_W-1:0] g_leaf;
      logic [63:0] pte;
      logic [63:0] g_pte;
      string label;
      int mshr;
      update_page(regime, PTE_V | PTE_R, PTE_RWX | PTE_U, ctx, vpn, leaf, g_leaf);
      pte = tables.read_word(leaf);
      g_pte = (g_leaf != '0) ? tables.read_word(g_leaf) : '0;
      label = $sformatf("%s store to a page without W and A", regime_name(regime));
      mshr = free_mshr();
      update_walk(label, ctx, vpn, regime != 0, store, -1, 0, 0, '0, '0);
      check_pte(label, leaf, pte);
      if (g_leaf != '0) check_pte({label, ", final G leaf"}, g_leaf, g_pte);
      check_answer(label, walk_answer(last_rsp[mshr], vpn, regime != 0, ACC_STORE, PRIV_S, 1'b1,
                                      ctx), EXC_PAGE, RSN_PERMISSION);
      if (!last_rsp[mshr].nofill) fail($sformatf("%s: a leaf with A clear may fill", label));
    end
  endtask

  // Nested Sv48 over Sv48x4 with every A and D clear and no shared G-stage path: 24 reads
  // and 7 atomics, 4 for the G leaves of the VS tables, 1 for D in the G leaf of the VS leaf's
  // table, 1 for the VS leaf and 1 for the final G leaf
  task automatic test_ad_worst();
    zt_ppn_t g_root;
    zt_ctx_t ctx;
    zt_ppn_t guest_page[5];
    zt_ppn_t host_page[5];
    logic [PA_W-1:0] g_leaf[5];
    logic [PA_W-1:0] vs_leaf;
    logic [7:0] g_flags;
    zt_vpn_t vpn;
    g_flags = PTE_RWX | PTE_U;
    g_root = new_root(KIND_G);
    for (int i = 0; i < 5; i++) begin
      guest_page[i] = zt_ppn_t'(i + 1) << 27;
      host_page[i]  = tables.new_table();
      g_leaf[i] = tables.map_page(g_root, MODE_SV48, zt_vpn_t'(guest_page[i]), 0,
                                  tables.make_pte(host_page[i], g_flags, 2'd0), 1);
    end
    vpn = tables.random_vpn(MODE_SV48);
    for (int level = 3; level >= 0; level--) begin
      tables.write_word(tables.entry_address(host_page[3-level], vpn, level, 0), tables.make_pte(
                        guest_page[4-level], (level == 0) ? PTE_RWX : PTE_V, 2'd0));
    end
    vs_leaf = tables.entry_address(host_page[3], vpn, 0, 0);
    ctx = '0;
    ctx.vsatp.mode = MODE_SV48;
    ctx.vsatp.asid = 16'h0056;
    ctx.vsatp.ppn = guest_page[0];
    ctx.hgatp.mode = MODE_SV48;
    ctx.hgatp.vmid = 14'hd;
    ctx.hgatp.ppn = g_root;
    ctx.menv_adue = 1'b1;
    ctx.henv_adue = 1'b1;
    update_walk("cold nested store with every bit clear", ctx, vpn, 1'b1, zt_access_one(ACC_STORE,
                PRIV_S, 1'b1), 24, 7, 0, '0, '0);
    for (int i = 0; i < 3; i++) begin
      check_pte($sformatf("G leaf of VS table %0d", i), g_leaf[i], tables.make_pte(
                host_page[i], g_flags | PTE_A, 2'd0));
    end
    check_pte("G leaf of the VS leaf's table", g_leaf[3], tables.make_pte(host_page[3],
              g_flags | PTE_A | PTE_D, 2'd0));
    check_pte("VS leaf", vs_leaf, tables.make_pte(guest_page[4], PTE_RWX | PTE_A | PTE_D, 2'd0));
    check_pte("final G leaf", g_leaf[4], tables.make_pte(host_page[4], g_flags | PTE_A | PTE_D,
              2'd0));
    if (reason_seen[RSN_NONE] != 1) fail("expected one translation");
  endtask

  // A fence kills a walk while its atomic is out: the atomic finishes, then the walk restarts,
  // reads the PTE again and finds A set
  task automatic test_ad_kill();
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    logic [PA_W-1:0] leaf;
    logic [PA_W-1:0] g_leaf;
    logic [63:0] pte;
    int reads_start;
    int atomics_start;
    int kills_before;
    int waited;
    update_page(0, PTE_RWX, 8'h0, ctx, vpn, leaf, g_leaf);
    pte = tables.read_word(leaf);
    b_extra = 150;
    reads_start = ar_count;
    atomics_start = aw_count;
    kills_before = event_kills;
    send_access = zt_access_one(ACC_LOAD, PRIV_S, 1'b0);
    send(ctx, vpn, 1'b0, 1'b0, 1'b0);
    send_access = '0;
    while (aw_count == atomics_start) @(posedge clk);
    step_cycles(5);
    fence_filter(FENCE_SFENCE_VMA, 1'b0, '0, 1'b0, '0, 1'b0, '0);
    step_cycles(4);
    if (event_kills != kills_before + 1) fail("walk not killed during its atomic");
    waited = 0;
    while (atomics.size() > 0) begin
      if (ar_count != reads_start + 3) fail("the killed walk read before its atomic finished");
      if (ptw_idle) fail("walker idle with an atomic out");
      waited++;
      @(posedge clk);
    end
    $display("[%0d] killed walk waited %0d cycles for its atomic", cycle, waited);
    drain();
    b_extra = 0;
    if (ar_count - reads_start != 6) fail($sformatf("killed walk took %0d reads, expected 6",
                                                    ar_count - reads_start));
    if (aw_count - atomics_start != 1) fail("the restarted walk wrote again");
    check_pte("A set by the killed walk", leaf, pte | 64'(PTE_A));
  endtask

  // Walks with an empty access set never write; a promotion before the leaf adds its access
  task automatic test_ad_prefetch();
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    logic [PA_W-1:0] leaf;
    logic [PA_W-1:0] g_leaf;
    logic [63:0] pte;
    int atomics_start;
    update_page(0, PTE_RWX, 8'h0, ctx, vpn, leaf, g_leaf);
    pte = tables.read_word(leaf);
    atomics_start = aw_count;
    send(ctx, vpn, 1'b1, 1'b0, 1'b0);
    drain();
    send(ctx, vpn, 1'b0, 1'b0, 1'b0);
    drain();
    if (aw_count != atomics_start) fail("a walk with an empty access set wrote");
    check_pte("prefetch and hint walks leave A clear", leaf, pte);
    if (reason_seen[RSN_A_CLEAR] != 2) fail("A clear did not end the walks as a fault");

    // promotion with a load before the leaf is read
    send(ctx, vpn, 1'b1, 1'b0, 1'b0);
    step_cycles(20);
    promote_access = zt_access_one(ACC_LOAD, PRIV_S, 1'b0);
    promote_mshr = 0;
    drain();
    promote_access = '0;
    if (aw_count != atomics_start + 1) fail("the promoted walk did not set A");
    check_pte("promoted walk sets A", leaf, pte | 64'(PTE_A));
  endtask

  // G leaves with D clear in the leaf cache serve reads but not writes: a store walks the
  // final G leaf again to set its D, and the implicit write of a VS leaf walks the G leaf of the
  // VS leaf's table page again
  task automatic test_ad_gleaf_cache();
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    logic [PA_W-1:0] leaf;
    logic [PA_W-1:0] g_leaf;
    logic [PA_W-1:0] table_g_leaf;
    logic [63:0] pte;
    logic [63:0] g_pte;
    logic [63:0] table_pte;
    update_page(3, PTE_RWX | PTE_A | PTE_D, PTE_RWX | PTE_U | PTE_A, ctx, vpn, leaf, g_leaf);
    g_pte = tables.read_word(g_leaf);
    update_walk("load fills a final G leaf with D clear", ctx, vpn, 1'b1, zt_access_one(ACC_LOAD,
                PRIV_S, 1'b0), -1, 0, 0, '0, '0);
    update_walk("store walks that G leaf for D", ctx, vpn, 1'b1, zt_access_one(ACC_STORE, PRIV_S,
                1'b1), 2, 1, 0, '0, '0);
    check_pte("final G leaf D set", g_leaf, g_pte | 64'(PTE_D));

    update_page(3, PTE_RWX | PTE_A, PTE_RWX | PTE_U | PTE_A | PTE_D, ctx, vpn, leaf, g_leaf);
    table_g_leaf = tables.path_address(ctx.hgatp.ppn, MODE_SV39,
                                       zt_vpn_t'(vs_pte_gpa(ctx.vsatp.ppn, MODE_SV39, vpn, 0) >> 12),
                                       0, 1);
    tables.write_word(table_g_leaf, tables.read_word(table_g_leaf) & ~64'(PTE_D));
    table_pte = tables.read_word(table_g_leaf);
    pte = tables.read_word(leaf);
    update_walk("load fills the table page's G leaf with D clear", ctx, vpn, 1'b1,
                zt_access_one(ACC_LOAD, PRIV_S, 1'b0), -1, 0, 0, '0, '0);
    update_walk("store walks that G leaf for the implicit write", ctx, vpn, 1'b1,
                zt_access_one(ACC_STORE, PRIV_S, 1'b1), -1, 2, 0, '0, '0);
    check_pte("G leaf of the table page D set", table_g_leaf, table_pte | 64'(PTE_D));
    check_pte("VS leaf D set", leaf, pte | 64'(PTE_D));
  endtask

  // Random update traffic: pages with random permissions and A and D, one access kind per
  // page, some pages whose updates are denied by PMP or fail on R or B, and PTEs that change
  // before their atomic. Each response is checked against the reference walk over the image
  // as it is then, and its failed update against the rules; at the end every leaf holds its
  // first value with exactly the bits that the rules add.
  typedef struct {
    bit g_stage;
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    logic [PA_W-1:0] addr;
    logic [63:0] first;
    zt_access_e kind;
    zt_priv_e priv;
    bit nonspec;
    int failure;
    bit walked;
  } update_page_t;

  update_page_t update_pages[$];
  int mshr_page[MSHR_COUNT];
  int denied_table[2];
  int failed_seen;

  // An access passes a leaf when it passes every check other than A and D
  function automatic bit page_grants(input update_page_t page, input logic [63:0] pte);
    zt_leaf_t leaf;
    zt_check_t check;
    leaf = '0;
    if (page.g_stage) begin
      leaf.perm_vs = '1;
      leaf.perm_g = zt_perm_t'(pte[7:1]) | 7'h60;
    end else begin
      leaf.perm_vs = zt_perm_t'(pte[7:1]) | 7'h60;
      leaf.perm_g = '1;
    end
    check = zt_perm_check(leaf, page.g_stage, page.g_stage, !page.g_stage, page.kind, page.priv,
                          page.ctx);
    return check.exc == EXC_NONE;
  endfunction

  // Bits an update of the page adds, and whether it needs one
  function automatic logic [63:0] page_bits(input update_page_t page);
    logic [63:0] bits;
    bits = '0;
    if (!page_grants(page, page.first)) return bits;
    if (!page.first[6]) bits |= 64'(PTE_A);
    if (page.kind == ACC_STORE && page.nonspec && !page.first[7]) bits |= 64'(PTE_D);
    return bits;
  endfunction

  function automatic void check_update(input zt_walk_rsp_t rsp);
    update_page_t page;
    zt_access_set_t expected;
    zt_fault_t fault;
    if (mshr_page[rsp.mshr] < 0) return;
    page = update_pages[mshr_page[rsp.mshr]];
    mshr_page[rsp.mshr] = -1;
    expected = '0;
    fault = '0;
    if (page.failure != 0 && page_bits(page) != 0) begin
      expected = zt_access_one(page.kind, page.priv, page.nonspec);
      fault = access_fault((page.failure == 1) ? RSN_PMP : RSN_BUS_ERROR);
      failed_seen++;
    end
    if (rsp.update_failures[0].access !== expected || rsp.update_failures[0].fault !== fault ||
        rsp.update_failures[UPDATE_FAILURES-1:1] !== '0) begin
      fail($sformatf("MSHR %0d vpn %h: failed update %h %s/%s, expected %h %s/%s", rsp.mshr,
                     page.vpn, rsp.update_failures[0].access,
                     rsp.update_failures[0].fault.exc.name(),
                     rsp.update_failures[0].fault.reason.name(), expected, fault.exc.name(),
                     fault.reason.name()));
    end
  endfunction

  task automatic test_ad_random(input int walks, input bit with_kills);
    zt_ppn_t root[2];
    zt_ctx_t ctx[2];
    int changes;
    for (int m = 0; m < MSHR_COUNT; m++) mshr_page[m] = -1;
    root[0] = tables.new_table();
    root[1] = new_root(KIND_G);
    ctx[0] = update_ctx(0, root[0], '0);
    ctx[1] = update_ctx(2, '0, root[1]);
    for (int space = 0; space < 2; space++) begin
      ctx[space].sum = 1'($urandom());
      ctx[space].mxr = 1'($urandom());
    end

    // pages in five leaf tables of each space, so that walks share tables and walk-cache
    // entries; PMP denies writes to one leaf table of some spaces
    for (int space = 0; space < 2; space++) denied_table[space] = $urandom_range(9, 0);
    for (int i = 0; i < 160; i++) begin
      update_page_t page;
      zt_vpn_t base;
      logic [7:0] flags;
      int table_index;
      page.g_stage = (i % 2 == 1);
      page.ctx = ctx[page.g_stage];
      table_index = (i / 2) % 5;
      base = page.g_stage ? zt_vpn_t'(38'h0_1234_5000) : zt_vpn_t'(38'h0_0123_4000);
      page.vpn = base + zt_vpn_t'(table_index * 512 + $urandom_range(127, 0));
      flags = tables.random_flags();
      flags[6] = 1'($urandom());
      flags[7] = 1'($urandom());
      page.addr = tables.map_page(root[page.g_stage], MODE_SV39, page.vpn, 0, tables.make_pte(
                                  tables.random_ppn(0), flags, 2'd0), page.g_stage);
      if (page.addr == '0) continue;
      page.first = tables.read_word(page.addr);
      page.kind = zt_access_e'($urandom_range(3, 0));
      page.priv = $urandom_range(1, 0) ? PRIV_S : PRIV_U;
      page.nonspec = 1'($urandom());
      page.failure = ($urandom_range(9, 0) == 0) ? $urandom_range(3, 2) : 0;
      if (table_index == denied_table[page.g_stage]) page.failure = 1;
      page.walked = 0;
      unique case (page.failure)
        1: tables.pmp_write_deny[page.addr[PA_W-1:12]] = 1;
        2: tables.atomic_r_error[page.addr[PA_W-1:3]] = AXI_RESP_SLVERR;
        3: tables.atomic_b_error[page.addr[PA_W-1:3]] = AXI_RESP_SLVERR;
        default: ;
      endcase
      update_pages.push_back(page);
    end

    $display("[%0d] %0d pages mapped", cycle, update_pages.size());

    changes = 0;
    for (int w = 0; w < walks; w++) begin
      int index;
      int mshr;
      update_page_t page;
      index = $urandom_range(update_pages.size() - 1, 0);
      page = update_pages[index];
      if ($urandom_range(19, 0) == 0 && page.failure == 0) begin
        tables.change_before_atomic[page.addr[PA_W-1:3]] = PTE_SOFT_BIT;
        update_pages[index].first = update_pages[index].first | PTE_SOFT_BIT;
        changes++;
      end
      throttle(8);
      mshr = free_mshr();
      mshr_page[mshr] = index;
      update_pages[index].walked = 1;
      send_access = zt_access_one(page.kind, page.priv, page.nonspec);
      send(page.ctx, page.vpn, 1'b0, 1'b0, page.g_stage);
      send_access = '0;

      // fences of every walk of one kind, which also catch walks in their updates
      if (with_kills && $urandom_range(24, 0) == 0) begin
        kill_fence = '0;
        kill_fence.kind = zt_fence_kind_e'($urandom_range(2, 0));
        kill_now = 1;
      end
      step_cycles($urandom_range(3, 0));
    end
    drain();

    // each leaf holds its first value, the planted bits and the bits of its update
    foreach (update_pages[i]) begin
      logic [63:0] expected;
      update_page_t page;
      page = update_pages[i];
      expected = page.first;
      if (page.walked && page.failure == 0) expected |= page_bits(page);
      if (!page.walked || tables.change_before_atomic.exists(page.addr[PA_W-1:3])) continue;
      check_pte($sformatf("page %0d", i), page.addr, expected);
    end
    $display("[%0d] %0d write checks, %0d atomics (%0d with B before R), %0d mismatches",
             cycle, write_checks, aw_count, b_before_r, atomic_mismatches);
    $display("[%0d] %0d planted changes, %0d failed updates, %0d kills, %0d during an update",
             cycle, changes, failed_seen, event_kills, kills_in_update);
    if (aw_count == 0 || failed_seen == 0) fail("no atomics or no failed updates");
    if (b_before_r == 0 || b_before_r == aw_count) fail("R and B came in one order only");
  endtask

  // A walk sent again starts with one kill counted, so one covering fence protects it
  task automatic test_ad_resent();
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    logic [PA_W-1:0] leaf;
    logic [PA_W-1:0] g_leaf;
    int kills_before;
    update_page(0, PTE_RWX | PTE_A | PTE_D, 8'h0, ctx, vpn, leaf, g_leaf);
    kills_before = event_kills;
    send_resent = 1;
    send(ctx, vpn, 1'b0, 1'b0, 1'b0);
    send_resent = 0;
    step_cycles(15);
    fence_filter(FENCE_SFENCE_VMA, 1'b0, '0, 1'b0, '0, 1'b0, '0);
    step_cycles(4);
    if (event_kills != kills_before + 1) fail("resent walk not killed by the first fence");
    hold_cycles = 0;
    fence_filter(FENCE_SFENCE_VMA, 1'b0, '0, 1'b0, '0, 1'b0, '0);
    while (track[0].active) @(posedge clk);
    while (kill_stage != 0) @(posedge clk);
    drain();
    $display("[%0d] second fence held %0d cycles", cycle, hold_cycles);
    if (hold_cycles == 0) fail("the fence to a resent walk killed once was not held");
    if (event_kills != kills_before + 1) fail("the protected resent walk was killed");
  endtask

  // Two failed updates of one nested walk with different faults. A load and a non-speculative
  // store share the walk, and the VS leaf has D clear. In the first case the G leaf of the VS
  // leaf's table lacks W, so the store's update fails with a guest-page fault, and the final G
  // leaf has A clear under a PMP write denial, so the load's update fails with an access fault.
  // In the second case the VS leaf's write is denied by the PMP and the final G leaf's atomic
  // fails on R.
  task automatic test_ad_two_failures();
    zt_access_set_t load;
    zt_access_set_t store;
    load = zt_access_one(ACC_LOAD, PRIV_S, 1'b0);
    store = zt_access_one(ACC_STORE, PRIV_S, 1'b1);
    for (int how = 0; how < 2; how++) begin
      zt_ctx_t ctx;
      zt_vpn_t vpn;
      logic [PA_W-1:0] leaf;
      logic [PA_W-1:0] g_leaf;
      logic [PA_W-1:0] table_g_leaf;
      logic [63:0] pte;
      logic [63:0] g_pte;
      zt_update_failures_t failures;
      zt_fault_t seen;
      string label;
      int mshr;
      update_page(3, PTE_RWX | PTE_A, PTE_RWX | PTE_U, ctx, vpn, leaf, g_leaf);
      failures = '0;
      failures[0].access = store;
      failures[1].access = load;

      // set up the two failures
      if (how == 0) begin
        label = "store refused by the G leaf of the VS table, load denied by PMP";
        table_g_leaf = tables.path_address(
            ctx.hgatp.ppn, MODE_SV39,
            zt_vpn_t'(vs_pte_gpa(ctx.vsatp.ppn, MODE_SV39, vpn, 0) >> 12), 0, 1);
        tables.write_word(table_g_leaf, tables.read_word(table_g_leaf) & ~64'(PTE_W));
        tables.pmp_write_deny[g_leaf[PA_W-1:12]] = 1;
        failures[0].fault.exc = EXC_GUEST_PAGE;
        failures[0].fault.reason = RSN_PERMISSION;
        failures[0].fault.gpa = GPA_W'(vs_pte_gpa(ctx.vsatp.ppn, MODE_SV39, vpn, 0));
        failures[0].fault.implicit = 1'b1;
        failures[1].fault = access_fault(RSN_PMP);
      end else begin
        label = "store denied by PMP, load failed on R";
        tables.pmp_write_deny[leaf[PA_W-1:12]] = 1;
        tables.atomic_r_error[g_leaf[PA_W-1:3]] = AXI_RESP_SLVERR;
        failures[0].fault = access_fault(RSN_PMP);
        failures[1].fault = access_fault(RSN_BUS_ERROR);
      end
      pte = tables.read_word(leaf);
      g_pte = tables.read_word(g_leaf);

      // walk, then check both PTEs and each access's answer
      mshr = free_mshr();
      update_walk_failures(label, ctx, vpn, 1'b1, load | store, -1, how, 0, failures);
      check_pte({label, ", VS leaf"}, leaf, pte);
      check_pte({label, ", final G leaf"}, g_leaf, g_pte);
      seen = walk_answer(last_rsp[mshr], vpn, 1'b1, ACC_STORE, PRIV_S, 1'b1, ctx);
      check_answer({label, ", store"}, seen, failures[0].fault.exc, failures[0].fault.reason);
      if (seen !== failures[0].fault) fail($sformatf("%s: store fault %h, expected %h", label,
                                                    seen, failures[0].fault));
      if (zt_cause(seen.exc, ACC_STORE) != ((how == 0) ? 5'd23 : 5'd7))
        fail($sformatf("%s: store cause %0d", label, zt_cause(seen.exc, ACC_STORE)));
      seen = walk_answer(last_rsp[mshr], vpn, 1'b1, ACC_LOAD, PRIV_S, 1'b0, ctx);
      check_answer({label, ", load"}, seen, failures[1].fault.exc, failures[1].fault.reason);
      if (seen !== failures[1].fault) fail($sformatf("%s: load fault %h, expected %h", label,
                                                    seen, failures[1].fault));
      if (zt_cause(seen.exc, ACC_LOAD) != 5'd5)
        fail($sformatf("%s: load cause %0d", label, zt_cause(seen.exc, ACC_LOAD)));
      $display("[%0d] %s: store cause %0d, load cause %0d", cycle, label,
               zt_cause(walk_answer(last_rsp[mshr], vpn, 1'b1, ACC_STORE, PRIV_S, 1'b1,
                                    ctx).exc, ACC_STORE), zt_cause(seen.exc, ACC_LOAD));
    end
  endtask

  // Nested Sv39 over Sv39x4 page whose VS table pages and data page each lie in a 1 GiB
  // G-stage region of their own, mapped by a 1 GiB G leaf, so that the G stage has no pointer
  // for the walk caches to hold. The VS leaf takes flags, the G leaf of the VS leaf's table
  // page table_flags.
  task automatic gig_page(input logic [7:0] flags, input logic [7:0] table_flags,
                          output zt_ctx_t ctx, output zt_vpn_t vpn, output logic [PA_W-1:0] leaf,
                          output logic [PA_W-1:0] table_g_leaf);
    zt_ppn_t g_root;
    zt_ppn_t host[3];
    zt_ppn_t guest[3];
    zt_ppn_t data_gpa;
    logic [PA_W-1:0] g_leaf;
    g_root = new_root(KIND_G);
    vpn = tables.random_vpn(MODE_SV39);

    // map each VS table page, root first, through a G leaf of its own region
    for (int level = 2; level >= 0; level--) begin
      logic [7:0] g_flags;
      host[level] = tables.new_table();
      guest[level] = (zt_ppn_t'(3 - level) << 18) | (host[level] & zt_ppn_t'(18'h3ffff));
      tables.guest_host[guest[level]] = host[level];
      g_flags = (level == 0) ? table_flags : (PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D);
      g_leaf = tables.map_page(g_root, MODE_SV39, zt_vpn_t'(guest[level]), 2, tables.make_pte(
                               host[level] & ~zt_ppn_t'(18'h3ffff), g_flags, 2'd0), 1);
      if (level == 0) table_g_leaf = g_leaf;
    end

    // link the VS tables and map the data page in region 4
    data_gpa = (zt_ppn_t'(4) << 18) | zt_ppn_t'($urandom_range(18'h3ffff, 0));
    tables.write_word(tables.entry_address(host[2], vpn, 2, 0), tables.make_pte(guest[1], PTE_V,
                                                                                2'd0));
    tables.write_word(tables.entry_address(host[1], vpn, 1, 0), tables.make_pte(guest[0], PTE_V,
                                                                                2'd0));
    leaf = tables.entry_address(host[0], vpn, 0, 0);
    tables.write_word(leaf, tables.make_pte(data_gpa, flags, 2'd0));
    void'(tables.map_page(g_root, MODE_SV39, zt_vpn_t'(data_gpa), 2, tables.make_pte(
                          tables.random_ppn(2), PTE_RWX | PTE_U | PTE_A | PTE_D, 2'd0), 1));
    ctx = update_ctx(3, guest[2], g_root);
  endtask

  // The G-stage walk that the write of a VS leaf's D needs meets a fault. A U-mode load and a
  // non-speculative U-mode store share the walk, and the VS leaf has A set and D clear. In
  // cases 0 to 2 the G leaf kept for the VS leaf's table page has D clear, a software bit is
  // written into it before its atomic, and the read of it again for the write is answered
  // SLVERR, denied by the PMP check, or finds V clear. In case 3 that G leaf comes from the
  // G-stage leaf cache, so the write walks the G stage from its root, whose entry then reads
  // as a pointer with A set. The store must take the fault of that G-stage walk as a failed
  // update, and the load its translation.
  task automatic ad_write_fault(input int which);
    zt_access_set_t load;
    zt_access_set_t store;
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    logic [PA_W-1:0] leaf;
    logic [PA_W-1:0] table_g_leaf;
    logic [PA_W-1:0] vs_gpa;
    logic [PA_W-4:0] word;
    logic [63:0] pte;
    logic [63:0] table_pte;
    zt_update_failures_t failures;
    zt_fault_t fault;
    zt_mq_answer_t answer;
    zt_walk_rsp_t rsp;
    string label;
    int mshr;
    int reads[4] = '{8, 7, 8, 2};
    load = zt_access_one(ACC_LOAD, PRIV_U, 1'b0);
    store = zt_access_one(ACC_STORE, PRIV_U, 1'b1);
    gig_page(PTE_RWX | PTE_U | PTE_A, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A, ctx, vpn, leaf,
             table_g_leaf);
    vs_gpa = vs_pte_gpa(ctx.vsatp.ppn, MODE_SV39, vpn, 0);
    word = table_g_leaf[PA_W-1:3];
    fault = '0;
    fault.exc = EXC_GUEST_PAGE;
    fault.gpa = GPA_W'(vs_gpa);
    fault.implicit = 1'b1;

    // plant the change and the fault of the G-stage walk
    unique case (which)
      0: begin
        label = "re-read of the kept G leaf answered SLVERR";
        tables.change_before_atomic[word] = PTE_SOFT_BIT;
        tables.bus_error_after_atomic[word] = AXI_RESP_SLVERR;
        fault = access_fault(RSN_BUS_ERROR);
      end
      1: begin
        label = "re-read of the kept G leaf denied by PMP";
        tables.change_before_atomic[word] = PTE_SOFT_BIT;
        tables.pmp_deny_after_atomic[word] = 1'b1;
        fault = access_fault(RSN_PMP);
      end
      2: begin
        label = "re-read of the kept G leaf finds V clear";
        tables.change_before_atomic[word] = PTE_SOFT_BIT;
        tables.value_after_atomic[word] = (tables.read_word(table_g_leaf) | PTE_SOFT_BIT) &
            ~64'(PTE_V);
        fault.reason = RSN_INVALID;
      end
      default: begin
        label = "G-stage walk from the root meets a pointer with A set";
        update_walk("load fills the walk caches", ctx, vpn, 1'b1, load, 7, 0, 0, '0, '0);
        tables.value_once[word] = tables.make_pte(tables.read_word(table_g_leaf) >> 10,
                                                  PTE_V | PTE_A, 2'd0);
        fault.reason = RSN_RESERVED_BITS;
      end
    endcase
    failures = '0;
    failures[0].access = store;
    failures[0].fault = fault;
    pte = tables.read_word(leaf);
    table_pte = tables.read_word(table_g_leaf);

    // walk, then check both PTEs and each access's answer
    mshr = free_mshr();
    update_walk_failures(label, ctx, vpn, 1'b1, load | store, reads[which],
                         (which < 3) ? 1 : 0, (which < 3) ? 1 : 0, failures);
    rsp = last_rsp[mshr];
    check_pte({label, ", VS leaf"}, leaf, pte);
    check_pte({label, ", G leaf of the VS leaf's table"}, table_g_leaf,
              table_pte | ((which < 3) ? PTE_SOFT_BIT : 64'd0));
    if (rsp.fault.exc !== EXC_NONE) begin
      fail($sformatf("%s: walk answered %s/%s", label, rsp.fault.exc.name(),
                     rsp.fault.reason.name()));
    end
    if (rsp.cached !== (which == 3)) fail($sformatf("%s: cached %0b", label, rsp.cached));
    answer = walk_mq_answer(rsp, vpn, 1'b1, ACC_LOAD, PRIV_U, 1'b0, ctx);
    if (answer.fault.exc !== EXC_NONE) begin
      fail($sformatf("%s: load answered %s/%s, expected its translation", label,
                     answer.fault.exc.name(), answer.fault.reason.name()));
    end
    answer = walk_mq_answer(rsp, vpn, 1'b1, ACC_STORE, PRIV_U, 1'b1, ctx);
    if (answer.fault !== fault) begin
      fail($sformatf("%s: store fault %s/%s gpa %h implicit %0b, expected %s/%s gpa %h implicit %0b",
                     label, answer.fault.exc.name(), answer.fault.reason.name(),
                     answer.fault.gpa, answer.fault.implicit, fault.exc.name(),
                     fault.reason.name(), fault.gpa, fault.implicit));
    end
    if (zt_cause(answer.fault.exc, ACC_STORE) != ((which < 2) ? 5'd7 : 5'd23)) begin
      fail($sformatf("%s: store cause %0d", label, zt_cause(answer.fault.exc, ACC_STORE)));
    end
    $display("[%0d] %s: load %s, store cause %0d", cycle, label,
             (walk_mq_answer(rsp, vpn, 1'b1, ACC_LOAD, PRIV_U, 1'b0, ctx).fault.exc == EXC_NONE) ?
             "translated" : "faulted", zt_cause(answer.fault.exc, ACC_STORE));
  endtask

  // The G-stage walk for the write of a VS leaf's D starts below a G-stage pointer from the
  // walk caches, and the G leaf it reads has V clear once. The fault may come from a stale
  // pointer, so the walk is walked again without the walk caches, and that walk sets D in the
  // G leaf and in the VS leaf.
  task automatic test_ad_write_cached();
    zt_access_set_t load;
    zt_access_set_t store;
    zt_ctx_t ctx;
    zt_vpn_t vpn;
    logic [PA_W-1:0] leaf;
    logic [PA_W-1:0] g_leaf;
    logic [PA_W-1:0] table_g_leaf;
    logic [63:0] pte;
    logic [63:0] table_pte;
    int mshr;
    load = zt_access_one(ACC_LOAD, PRIV_S, 1'b0);
    store = zt_access_one(ACC_STORE, PRIV_S, 1'b1);
    update_page(3, PTE_RWX | PTE_A, PTE_RWX | PTE_U | PTE_A | PTE_D, ctx, vpn, leaf, g_leaf);
    table_g_leaf = tables.path_address(ctx.hgatp.ppn, MODE_SV39,
                                       zt_vpn_t'(vs_pte_gpa(ctx.vsatp.ppn, MODE_SV39, vpn, 0) >> 12),
                                       0, 1);
    tables.write_word(table_g_leaf, tables.read_word(table_g_leaf) & ~64'(PTE_D));
    update_walk("load fills the walk caches", ctx, vpn, 1'b1, load, -1, 0, 0, '0, '0);

    // the write's G-stage walk reads the G leaf with V clear, then memory holds it as before
    table_pte = tables.read_word(table_g_leaf);
    pte = tables.read_word(leaf);
    tables.value_once[table_g_leaf[PA_W-1:3]] = table_pte & ~64'(PTE_V);
    mshr = free_mshr();
    update_walk("G leaf under a cached pointer reads V clear", ctx, vpn, 1'b1, load | store, -1,
                2, 0, '0, '0);
    if (last_rsp[mshr].cached !== 1'b0) fail("the walk taken again answered cached");
    if (tables.value_once.exists(table_g_leaf[PA_W-1:3])) fail("the G leaf was not read");
    check_pte("G leaf of the VS leaf's table D set", table_g_leaf, table_pte | 64'(PTE_D));
    check_pte("VS leaf D set", leaf, pte | 64'(PTE_D));
  endtask

  // An access fault on the read of the final G leaf goes only to the accesses that the VS leaf
  // allows. Each case walks one page whose final G leaf read is answered SLVERR or DECERR, or
  // denied by the PMP check, and checks the answers of a denied and an allowed access.
  typedef struct {
    string label;
    logic [7:0] flags;
    bit adue;
    zt_access_e denied;
    zt_priv_e denied_priv;
    bit denied_nonspec;
    zt_reason_e denied_reason;
    zt_access_e allowed;
    zt_priv_e allowed_priv;
  } final_case_t;

  task automatic test_final_gpa_fault();
    final_case_t cases[4];
    int checked;
    checked = 0;
    cases[0] = '{"S-mode load of a U page", PTE_RWX | PTE_U | PTE_A | PTE_D, 1'b0, ACC_LOAD,
                 PRIV_S, 1'b0, RSN_PERMISSION, ACC_LOAD, PRIV_U};
    cases[1] = '{"store to a page without W", PTE_V | PTE_R | PTE_X | PTE_A | PTE_D, 1'b0,
                 ACC_STORE, PRIV_S, 1'b1, RSN_PERMISSION, ACC_LOAD, PRIV_S};
    cases[2] = '{"store to a page with D clear", PTE_RWX | PTE_A, 1'b0, ACC_STORE, PRIV_S, 1'b1,
                 RSN_D_CLEAR, ACC_LOAD, PRIV_S};
    cases[3] = '{"speculative store with D clear and update on", PTE_RWX | PTE_A, 1'b1, ACC_STORE,
                 PRIV_S, 1'b0, RSN_NONE, ACC_FETCH, PRIV_S};
    for (int how = 0; how < 3; how++) begin
      foreach (cases[k]) begin
        zt_ctx_t ctx;
        zt_vpn_t vpn;
        logic [PA_W-1:0] leaf;
        logic [PA_W-1:0] g_leaf;
        zt_reason_e error;
        zt_access_set_t access;
        zt_mq_answer_t answer;
        zt_walk_rsp_t rsp;
        string label;
        int mshr;
        update_page(3, cases[k].flags, PTE_RWX | PTE_U | PTE_A | PTE_D, ctx, vpn, leaf, g_leaf);
        ctx.menv_adue = cases[k].adue;
        ctx.henv_adue = cases[k].adue;
        ctx.vsum = 1'b0;
        error = (how == 2) ? RSN_PMP : RSN_BUS_ERROR;
        if (how == 2) tables.pmp_deny[g_leaf[PA_W-1:12]] = 1'b1;
        else tables.bus_error[g_leaf[PA_W-1:3]] = (how == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        label = $sformatf("%s, final G leaf %s", cases[k].label,
                          (how == 0) ? "SLVERR" : (how == 1) ? "DECERR" : "denied");

        // walk for both accesses
        access = zt_access_one(cases[k].denied, cases[k].denied_priv, cases[k].denied_nonspec) |
            zt_access_one(cases[k].allowed, cases[k].allowed_priv, 1'b0);
        mshr = free_mshr();
        update_walk(label, ctx, vpn, 1'b1, access, -1, 0, 0, '0, '0);
        rsp = last_rsp[mshr];
        if (rsp.fault.exc !== EXC_ACCESS || rsp.fault.reason !== error || !rsp.final_gpa_fault) begin
          fail($sformatf("%s: walk answered %s/%s final %0b", label, rsp.fault.exc.name(),
                         rsp.fault.reason.name(), rsp.final_gpa_fault));
        end

        // the denied access takes its page fault or its retry answer
        answer = walk_mq_answer(rsp, vpn, 1'b1, cases[k].denied, cases[k].denied_priv,
                                cases[k].denied_nonspec, ctx);
        if (cases[k].denied_reason == RSN_NONE) begin
          if (answer.fault.exc != EXC_NONE || !answer.nonspec) begin
            fail($sformatf("%s: store answered %s/%s nonspec %0b, expected nonspec 1", label,
                           answer.fault.exc.name(), answer.fault.reason.name(), answer.nonspec));
          end
        end else begin
          check_answer({label, ", denied access"}, answer.fault, EXC_PAGE,
                       cases[k].denied_reason);
        end

        // the allowed access takes the access fault
        answer = walk_mq_answer(rsp, vpn, 1'b1, cases[k].allowed, cases[k].allowed_priv, 1'b0,
                                ctx);
        check_answer({label, ", allowed access"}, answer.fault, EXC_ACCESS, error);
        $display("[%0d] %s: denied access cause %0d, allowed access cause %0d", cycle, label,
                 zt_cause(walk_answer(rsp, vpn, 1'b1, cases[k].denied, cases[k].denied_priv,
                                      cases[k].denied_nonspec, ctx).exc, cases[k].denied),
                 zt_cause(answer.fault.exc, cases[k].allowed));
        checked++;
      end
    end
    if (checked != 12) fail($sformatf("only %0d cases walked", checked));
  endtask

  // A promotion notice for one MSHR arrives in the cycle that the PMP answer of a prefetch
  // walk on another is taken. The prefetch walk must stay a prefetch walk: its reads count as
  // prefetch reads, its leaf with A clear gets no atomic, and a kill drops it instead of
  // restarting it.
  task automatic test_promote_answer();
    for (int round = 0; round < 2; round++) begin
      zt_ppn_t root_promoted;
      zt_ppn_t root_racing;
      zt_vpn_t vpn_promoted;
      zt_vpn_t vpn_racing;
      zt_ctx_t ctx_promoted;
      zt_ctx_t ctx_racing;
      logic [PA_W-1:0] leaf;
      logic [63:0] pte;
      int mshr_promoted;
      int mshr_racing;
      int prefetch_start;
      int order_start;
      int expected_prefetch;
      int atomics_start;
      int dropped_start;
      int wait_cycles;
      bit kept;

      // the walk to promote, and a prefetch walk to a leaf with A clear
      root_promoted = tables.new_table();
      vpn_promoted = tables.random_vpn(MODE_SV39);
      void'(tables.map_page(root_promoted, MODE_SV39, vpn_promoted, 0, tables.make_pte(
                            tables.random_ppn(0), PTE_RWXAD, 2'd0)));
      ctx_promoted = tables.make_ctx(MODE_SV39, root_promoted, new_asid(), 1'b1);
      ctx_promoted.menv_adue = 1'b1;
      root_racing = tables.new_table();
      vpn_racing = tables.random_vpn(MODE_SV39);
      leaf = tables.map_page(root_racing, MODE_SV39, vpn_racing, 0, tables.make_pte(
                             tables.random_ppn(0), PTE_RWX, 2'd0));
      pte = tables.read_word(leaf);
      ctx_racing = tables.make_ctx(MODE_SV39, root_racing, new_asid(), 1'b1);
      ctx_racing.menv_adue = 1'b1;
      prefetch_start = event_prefetch_reads;
      order_start = ar_order_prefetch.size();
      atomics_start = aw_count;
      dropped_start = dropped_seen;

      // hold AR so that both walks wait behind their first check
      arready_percent = 0;
      step_cycles(2);
      mshr_promoted = free_mshr();
      send(ctx_promoted, vpn_promoted, 1'b1, 1'b0, 1'b0);
      step_cycles(8);
      mshr_racing = free_mshr();
      race_met = 0;
      race_mshr = mshr_racing;
      race_promote_mshr = mshr_promoted;
      promote_access = zt_access_one(ACC_LOAD, PRIV_S, 1'b0);
      send(ctx_racing, vpn_racing, 1'b1, 1'b0, 1'b0);
      wait_cycles = 0;
      while (!race_met && wait_cycles < 100) begin
        @(posedge clk);
        wait_cycles++;
      end
      step_cycles(2);
      promote_access = '0;
      race_promote_mshr = -1;
      race_mshr = -1;
      $display("[%0d] round %0d: notice for MSHR %0d met the PMP answer of MSHR %0d: %0b",
               cycle, round, mshr_promoted, mshr_racing, race_met);
      if (!race_met) fail("the promotion notice did not meet the PMP answer");

      // the racing walk is still a prefetch walk in its context
      kept = 0;
      for (int i = 0; i < WALK_CTX; i++) begin
        if (!u_dut.ctx_idle[i] && (u_dut.ctx_q[i].mshr == zt_mshr_id_t'(mshr_racing)))
          kept = u_dut.ctx_q[i].prefetch;
      end
      if (!kept) fail($sformatf("round %0d: MSHR %0d lost its prefetch flag", round, mshr_racing));

      // kill both in the second round: the promoted walk restarts and the prefetch is dropped
      if (round == 1) begin
        kill_fence = '0;
        kill_fence.kind = FENCE_SFENCE_VMA;
        kill_now = 1;
        step_cycles(4);
      end
      arready_percent = 100;
      drain();

      expected_prefetch = 0;
      for (int k = order_start; k < ar_order_prefetch.size(); k++) begin
        expected_prefetch += (ar_order_prefetch[k] == 1);
      end
      $display("[%0d] round %0d: %0d prefetch reads, %0d expected, %0d atomics, %0d dropped",
               cycle, round, event_prefetch_reads - prefetch_start, expected_prefetch,
               aw_count - atomics_start, dropped_seen - dropped_start);
      if (event_prefetch_reads - prefetch_start != expected_prefetch) begin
        fail($sformatf("round %0d: %0d prefetch reads, expected %0d", round,
                       event_prefetch_reads - prefetch_start, expected_prefetch));
      end
      if (aw_count != atomics_start) fail($sformatf("round %0d: the prefetch walk wrote", round));
      check_pte("prefetch walk leaves A clear", leaf, pte);
      if (round == 0) begin
        if (last_rsp[mshr_racing].fault.reason !== RSN_A_CLEAR)
          fail("the prefetch walk did not end on its leaf with A clear");
        if (last_rsp[mshr_promoted].fault.exc !== EXC_NONE)
          fail("the promoted walk did not translate");
      end else if (dropped_seen != dropped_start + 1) begin
        fail("the killed prefetch walk was not dropped");
      end
    end
  endtask

  // Kills that meet the finished walk of finish_mshr, split by whether its answer is granted
  int finish_mshr = -1;
  int finish_cycle;
  int finish_reads;
  int finish_kill_waiting;
  int finish_kill_granted;

  always @(negedge clk) begin
    if (rst_n && (finish_mshr >= 0)) begin
      for (int i = 0; i < WALK_CTX; i++) begin
        if ((u_dut.ctx_q[i].state == zt_ptw_pkg::CTX_DONE) &&
            (u_dut.ctx_q[i].mshr == zt_mshr_id_t'(finish_mshr))) begin
          if (finish_cycle < 0) begin
            finish_cycle = cycle;
            finish_reads = ar_count;
          end
          if (u_dut.kill_hit[i]) begin
            if (u_dut.rsp_grant_valid && (int'(u_dut.rsp_index) == i)) finish_kill_granted++;
            else finish_kill_waiting++;
          end
        end
      end
    end
  end

  // Walk one 4 KiB page in a fresh table and ASID. Four walks of another ASID that fault at
  // once are sent others_offset cycles after it is accepted, so that their answers can take
  // the port while it waits, and a fence of its ASID probes probe_offset cycles after it is
  // accepted. A negative offset leaves either out.
  task automatic finished_walk(input bit prefetch, input int others_offset, input int probe_offset,
                               output int mshr, output int finished);
    zt_ppn_t root;
    zt_ctx_t ctx;
    zt_ctx_t other_ctx;
    zt_vpn_t vpn;
    int accept;

    // Map the page and send the walk
    root = tables.new_table();
    ctx = tables.make_ctx(MODE_SV39, root, new_asid(), 1'b1);
    other_ctx = tables.make_ctx(MODE_SV39, root, new_asid(), 1'b1);
    vpn = tables.random_vpn(MODE_SV39);
    void'(tables.map_page(
        root, MODE_SV39, vpn, 0, tables.make_pte(tables.random_ppn(0), PTE_RWXAD, 2'd0)
    ));
    send(ctx, vpn, prefetch, 1'b0, 1'b0);
    mshr = pending[pending.size()-1].mshr;
    finish_cycle = -1;
    finish_kill_waiting = 0;
    finish_kill_granted = 0;
    finish_mshr = mshr;
    while (pending.size() > 0) @(posedge clk);
    accept = track[mshr].accept_cycle;

    // Send the faulting walks and the fence
    fork
      if (others_offset >= 0) begin
        while (cycle < accept + others_offset) @(negedge clk);
        for (int count = 0; count < 4; count++) begin
          zt_vpn_t other_vpn;
          other_vpn = tables.random_vpn(MODE_SV39);
          other_vpn[30] = !other_vpn[26];
          send(other_ctx, other_vpn, 1'b0, 1'b0, 1'b0);
        end
      end
      if (probe_offset >= 0) begin
        zt_fence_t fence;
        fence = make_fence(FENCE_SFENCE_VMA, ctx.satp.asid, '0, 1'b0, '0);
        fence_at(accept + probe_offset, fence);
      end
    join
    while (kill_stage != 0 || kill_now) @(posedge clk);
    drain();
    finish_mshr = -1;
    finished = finish_cycle - accept;
  endtask

  // A covering fence that reaches a finished walk while its answer waits for the port, or in
  // the cycle the answer is granted, leaves its result: one answer, no further read, no fill.
  // A finished prefetch walk is dropped.
  task automatic test_kill_finished();
    for (int prefetch = 0; prefetch < 2; prefetch++) begin
      int mshr;
      int finish_offset;
      int finished;
      int waiting;
      int granted;
      string kind;
      kind = prefetch ? "prefetch" : "demand";

      // Find when the walk finishes without a fence
      finished_walk(prefetch, -1, -1, mshr, finish_offset);
      $display("[%0d] %s walk finishes %0d cycles after it is accepted", cycle, kind,
               finish_offset);

      // Sweep the faulting walks and the kill over the cycles around the finish
      waiting = 0;
      granted = 0;
      for (int others = finish_offset - 5; others < finish_offset; others++) begin
        for (int probe = finish_offset - 4; probe <= finish_offset + 3; probe++) begin
          int dropped_before;
          dropped_before = dropped_seen;
          finished_walk(prefetch, others, probe, mshr, finished);
          if (finish_kill_waiting + finish_kill_granted == 0) continue;
          waiting += finish_kill_waiting;
          granted += finish_kill_granted;
          if (track[mshr].active) begin
            fail($sformatf("finished %s walk of MSHR %0d not answered", kind, mshr));
          end
          if (ar_count != finish_reads) begin
            fail($sformatf(
                 "%0d reads after the %s walk of MSHR %0d finished",
                 ar_count - finish_reads,
                 kind,
                 mshr
                 ));
          end
          if (prefetch && (dropped_seen != dropped_before + 1)) begin
            fail($sformatf("finished prefetch walk of MSHR %0d not dropped", mshr));
          end
          if (!prefetch && (!last_rsp[mshr].nofill || (last_rsp[mshr].fault.exc != EXC_NONE))) begin
            fail($sformatf(
                 "finished demand walk of MSHR %0d lost its result or its no-fill mark", mshr));
          end
        end
      end
      $display("[%0d] %s: %0d kills while the answer waited, %0d in the grant cycle", cycle, kind,
               waiting, granted);
      if (waiting == 0) fail($sformatf("no kill met a waiting %s answer", kind));
      if (granted == 0) fail($sformatf("no kill met a granted %s answer", kind));
    end
  endtask

  // Send one walk and return its MSHR
  function automatic int send_to(input zt_ctx_t ctx, input zt_vpn_t vpn, input bit prefetch);
    send(ctx, vpn, prefetch, 1'b0, 1'b0);
    return int'(pending[pending.size()-1].mshr);
  endfunction

  // Prefetch walks that the L2 releases in a drain are dropped, and no fence started, so the
  // kill event stays low. The release meets two walks with their reads out, one cycle apart, and
  // a request in its accept cycle. A covering fence afterwards raises the event once.
  task automatic test_release_kill();
    zt_ppn_t root;
    zt_ctx_t ctx;
    zt_vpn_t vpn[4];
    int first;
    int second;
    int demand;
    int late;
    int kills_before;
    int dropped_before;
    root = tables.new_table();
    ctx = tables.make_ctx(MODE_SV39, root, 16'h50, 1'b1);
    for (int index = 0; index < 4; index++) begin
      vpn[index] = tables.random_vpn(MODE_SV39);
      void'(tables.map_page(
          root, MODE_SV39, vpn[index], 0, tables.make_pte(tables.random_ppn(0), PTE_RWXAD, 2'd0)
      ));
    end
    kills_before = event_kills;
    dropped_before = dropped_seen;

    // Release two prefetch walks while their reads are out, one cycle apart
    first = send_to(ctx, vpn[0], 1'b1);
    second = send_to(ctx, vpn[1], 1'b1);
    demand = send_to(ctx, vpn[2], 1'b0);
    while (!(track[first].active && track[first].reads > 0 &&
             track[second].active && track[second].reads > 0)) begin
      @(negedge clk);
    end
    step_cycles(5);
    @(negedge clk);
    l2_ptw_kill[first] = 1'b1;
    @(negedge clk);
    l2_ptw_kill[second] = 1'b1;
    $display("[%0d] MSHRs %0d and %0d released with their reads out", cycle, first, second);

    // Release a prefetch before the walker accepts it
    late = send_to(ctx, vpn[3], 1'b1);
    l2_ptw_kill[late] = 1'b1;

    // Hold each release until the walk answers, as the L2 does
    while (track[first].active || track[second].active || track[late].active ||
           pending.size() > 0) begin
      @(negedge clk);
    end
    l2_ptw_kill = '0;
    drain();
    if (dropped_seen != dropped_before + 3) begin
      fail($sformatf("%0d of 3 released prefetch walks dropped", dropped_seen - dropped_before));
    end
    if (last_rsp[demand].nofill || (last_rsp[demand].fault.exc != EXC_NONE)) begin
      fail("demand walk beside the released prefetches lost its result");
    end
    if (event_kills != kills_before) begin
      fail($sformatf("%0d kill events from releases without a fence", event_kills - kills_before));
    end

    // Kill a demand walk by a fence
    demand = send_to(ctx, vpn[2], 1'b0);
    while (!(track[demand].active && track[demand].reads > 0)) @(negedge clk);
    kill_fence = '0;
    kill_fence.kind = FENCE_SFENCE_VMA;
    kill_fence.has_asid = 1'b1;
    kill_fence.asid = 16'h50;
    kill_now = 1;
    drain();
    if (!last_rsp[demand].nofill) fail("demand walk under the fence filled");
    if (event_kills != kills_before + 1) begin
      fail($sformatf("%0d kill events from one fence that killed a walk", event_kills - kills_before));
    end
    $display("[%0d] release_kill: %0d dropped, %0d kill event from the fence", cycle,
             dropped_seen - dropped_before, event_kills - kills_before);
  endtask

  initial begin
    int walks;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sizes";
    if (!$value$plusargs("walks=%d", walks)) walks = 2000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    arready_percent = 100;
    jitter = 0;
    promote_mshr = -1;
    race_mshr = -1;
    race_promote_mshr = -1;
    race_met = 0;
    event_prefetch_reads = 0;
    kill_now = 0;
    errors = 0;
    next_asid = 0;
    next_vmid = 0;
    if (!$value$plusargs("path=%d", path_cycles)) path_cycles = 0;
    cycle = 0;
    tables = new();
    tables.next_free = TABLE_BASE[PA_W-1:12];
    tables.next_guest = 44'h100;
    l2_ptw_req = '0;
    l2_ptw_kill = '0;
    fence_ptw_kill = '0;
    fence_ptw_probe = '0;
    kill_stage = 0;
    hold_cycles = 0;
    kills_seen = 0;
    l2_ptw_promote = '0;
    pmp_ptw_rsp = '0;
    mem_guard_arready = 1'b0;
    mem_guard_rvalid = 1'b0;
    mem_guard_r = '0;
    mem_awready = 1'b0;
    mem_wready = 1'b0;
    mem_bvalid = 1'b0;
    mem_b = '0;
    atomic_rvalid = 1'b0;
    atomic_beat = '0;
    send_access = '0;
    send_resent = 0;
    b_extra = 0;
    if (!$value$plusargs("seed=%d", write_seed)) write_seed = 1;
    promote_access = '0;
    for (int m = 0; m < MSHR_COUNT; m++) track[m].active = 0;
    for (int m = 0; m < MSHR_COUNT; m++) mshr_page[m] = -1;
    for (int i = 0; i < 8; i++) id_continues[i] = 0;
    slice_rst_n = 1'b1;
    slice_clamp = 1'b0;
    rst_n = 1'b0;
    step_cycles(5);
    rst_n <= 1'b1;
    step_cycles(2);
    $display("[%0d] test %s, WALK_CTX %0d", cycle, test_name, WALK_CTX);
    if (!ptw_l2_ready || !ptw_idle) fail("walker not ready and idle after reset");
    unique case (test_name)
      "sizes": test_sizes();
      "faults": test_faults();
      "access": test_access();
      "random": begin
        jitter = 24;
        arready_percent = 70;
        test_random(walks, 1'b0);
      end
      "random_kill": begin
        jitter = 24;
        arready_percent = 70;
        test_random(walks, 1'b1);
      end
      "priority": test_priority();
      "promote": test_promote();
      "kill_last": test_kill_last();
      "kill_prefetch": test_kill_prefetch();
      "protect": test_protect();
      "nofill": test_nofill();
      "kill_sweep": test_kill_sweep();
      "slice_reset": test_slice_reset();
      "virt": test_virt();
      "nested": test_nested();
      "latency": test_latency();
      "throughput": test_throughput();
      "cold_worst": test_cold_worst();
      "fence_cache": test_fence_cache();
      "kill_fill": test_kill_fill();
      "stale_retry": test_stale_retry();
      "resent_uncached": test_resent_uncached();
      "restart_sweep": test_restart_sweep();
      "pmp_kill": test_pmp_kill();
      "napot": test_napot();
      "napot_reserved": test_napot_reserved();
      "napot_gleaf": test_napot_gleaf();
      "reach": test_reach();
      "beat_kill": test_beat_kill();
      "beat_probe": test_beat_probe();
      "beat_pmp": test_beat_pmp();
      "ad_first_touch": begin
        jitter = 24;
        arready_percent = 70;
        test_ad_first_touch();
      end
      "ad_dirty": test_ad_dirty();
      "ad_mismatch": test_ad_mismatch();
      "ad_mismatch_pair": test_ad_mismatch_pair();
      "ad_fail": test_ad_fail();
      "ad_fail_cached": test_ad_fail_cached();
      "ad_no_part": test_ad_no_part();
      "ad_worst": test_ad_worst();
      "ad_kill": test_ad_kill();
      "ad_prefetch": test_ad_prefetch();
      "ad_resent": test_ad_resent();
      "ad_gleaf_cache": test_ad_gleaf_cache();
      "ad_two_failures": test_ad_two_failures();
      "ad_write_slverr": ad_write_fault(0);
      "ad_write_pmp": ad_write_fault(1);
      "ad_write_invalid": ad_write_fault(2);
      "ad_write_root": ad_write_fault(3);
      "ad_write_cached": test_ad_write_cached();
      "final_gpa_fault": test_final_gpa_fault();
      "promote_answer": test_promote_answer();
      "kill_finished": test_kill_finished();
      "release_kill": test_release_kill();
      "ad_random": begin
        jitter = 24;
        arready_percent = 70;
        test_ad_random(walks, $test$plusargs("kills"));
      end
      "nested_random": begin
        jitter = 24;
        arready_percent = 70;
        test_nested_random(walks);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    step_cycles(4);
    if (!ptw_idle) fail("walker not idle at the end");
    if (walks_done + abandoned != walks_sent)
      fail($sformatf("%0d of %0d walks answered", walks_done, walks_sent));
    if (event_walks != walks_sent)
      fail($sformatf("%0d walk events for %0d walks", event_walks, walks_sent));
    if (event_reads != ar_count)
      fail($sformatf("%0d read events for %0d reads", event_reads, ar_count));
    if (event_atomics != aw_count)
      fail($sformatf("%0d atomic events for %0d atomics", event_atomics, aw_count));
    if (event_mismatches != atomic_mismatches)
      fail($sformatf("%0d mismatch events for %0d mismatches", event_mismatches,
                     atomic_mismatches));
    if (atomics.size() != 0 || aw_wait.size() != 0 || w_wait.size() != 0)
      fail("atomics left in the memory model");
    $display("[%0d] %0d walks, %0d reads, %0d kill events, %0d prefetches dropped", cycle,
             walks_done, ar_count, event_kills, dropped_seen);
    if (abandoned > 0) $display("[%0d] %0d walks lost to slice resets", cycle, abandoned);
    $display("[%0d] results by size: %0d of 4 KiB, %0d of 64 KiB, %0d of 2 MiB, %0d of 1 GiB, %0d fractured",
             cycle, size_seen[SIZE_4K], size_seen[SIZE_64K], size_seen[SIZE_2M], size_seen[SIZE_1G],
             fractured_seen);
    for (int reason = 0; reason < 16; reason++) begin
      if (reason_seen[reason] > 0) begin
        $display("[%0d] %0d results with reason %s", cycle, reason_seen[reason],
                 zt_reason_e'(reason));
      end
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
