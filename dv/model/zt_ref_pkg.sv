// Zaragoza-TLB reference model

package zt_ref_pkg;
  import zt_pkg::*;

  // PTE fields
  localparam int unsigned BIT_V = 0;
  localparam int unsigned BIT_R = 1;
  localparam int unsigned BIT_W = 2;
  localparam int unsigned BIT_X = 3;
  localparam int unsigned BIT_U = 4;
  localparam int unsigned BIT_G = 5;
  localparam int unsigned BIT_A = 6;
  localparam int unsigned BIT_D = 7;
  localparam int unsigned BIT_N = 63;

  // PPN[3:0] of a 64 KiB (NAPOT) leaf
  localparam logic [3:0] NAPOT_PPN = 4'b1000;

  // Page-table pool, kept below 2^41 so that it is also a valid Sv39x4 guest-physical range
  localparam logic [PPN_W-1:0] POOL_BASE = 44'h0_0F00_0000;
  localparam int unsigned POOL_PAGES = 4096;

  // Result of one access as the specification gives it; entry_valid says that the walk
  // itself succeeded (the access may still fault), reads counts PTE reads without walk caches,
  // fault_pte and fault_level name the PTE that a walk fault was found in, and nonspec says
  // that a speculative store is answered retry-once-non-speculative
  typedef struct packed {
    bit bare;
    zt_fault_t fault;
    logic [63:0] fault_pte;
    logic [1:0] fault_level;
    logic [PA_W-1:0] pa;
    logic [1:0] pbmt;
    zt_entry_t entry;
    logic [GPA_W-1:0] gpa;
    bit entry_valid;
    logic [7:0] reads;
    bit nonspec;
  } zt_ref_result_t;

  typedef struct {
    logic [PA_W-1:0] lo;
    logic [PA_W-1:0] hi;
    logic [1:0] resp;
  } zt_pa_range_t;

  function automatic int unsigned mode_levels(input logic [3:0] mode);
    return (mode == MODE_SV48) ? 4 : 3;
  endfunction

  function automatic logic [PPN_W-1:0] pte_ppn(input logic [63:0] pte);
    return pte[53:10];
  endfunction

  function automatic logic [63:0] pointer_pte(input logic [PPN_W-1:0] ppn);
    return {10'd0, ppn, 2'd0, 8'h01};
  endfunction

  // Index of an address at one level; the G-stage root takes two extra bits
  function automatic logic [10:0] table_index(input logic [63:0] addr, input int unsigned level,
                                              input int unsigned levels, input bit gstage);
    logic [63:0] shifted;
    shifted = addr >> (12 + 9 * level);
    if (gstage && level == levels - 1) return shifted[10:0];
    return {2'b00, shifted[8:0]};
  endfunction

  // Mask of the 4 KiB page bits inside a page of one level
  function automatic logic [PPN_W-1:0] level_low_mask(input int unsigned level);
    return (44'd1 << (9 * level)) - 44'd1;
  endfunction

  // Mask of the 4 KiB page bits inside a page of one size
  function automatic logic [PPN_W-1:0] size_low_mask(input zt_size_e size);
    return ~{{(PPN_W - VPN_W) {1'b1}}, zt_size_mask(size)};
  endfunction

  // Table level that holds a leaf of one size
  function automatic int unsigned size_level(input zt_size_e size);
    unique case (size)
      SIZE_4K, SIZE_64K: return 0;
      SIZE_2M: return 1;
      SIZE_1G: return 2;
      default: return 3;
    endcase
  endfunction

  // Size of a leaf that passed its checks, so N can only mean a 64 KiB page
  function automatic zt_size_e leaf_size(input logic [63:0] pte, input int unsigned level);
    if (pte[BIT_N]) return SIZE_64K;
    return zt_level_size(2'(level));
  endfunction

  function automatic string size_name(input zt_size_e size);
    unique case (size)
      SIZE_4K: return "4K";
      SIZE_64K: return "64K";
      SIZE_2M: return "2M";
      SIZE_1G: return "1G";
      default: return "512G";
    endcase
  endfunction

  // Value a word held before one write to it, and whether it had been written before
  typedef struct packed {
    longint unsigned write;
    bit existed;
    bit [63:0] data;
  } zt_word_change_t;

  // One PTE read of a walk
  typedef struct packed {
    bit gstage;
    logic [1:0] level;
    logic [PA_W-1:0] pa;
    logic [63:0] pte;
  } zt_pte_read_t;

  // One A or D update of a walk, an AtomicCompare of the PTE
  typedef struct packed {
    bit gstage;
    logic [1:0] level;
    logic [PA_W-1:0] pa;
    logic [63:0] old_pte;
    logic [63:0] new_pte;
  } zt_pte_update_t;

  // One access of the set that waits on a walk
  typedef struct packed {
    zt_priv_e priv;
    zt_access_e access;
    logic nonspec;
  } zt_ref_access_t;

  class zt_mem_image;
    bit [63:0] words[bit [PA_W-4:0]];
    zt_word_change_t changes[bit [PA_W-4:0]][$];
    longint unsigned writes;
    bit trace;
    bit table_page[bit [PPN_W-1:0]];
    bit gstage_root[bit [PPN_W-1:0]];
    logic [PPN_W-1:0] next_free;
    zt_pa_range_t bus_errors[$];
    zt_pa_range_t pmp_denies[$];
    zt_pa_range_t pmp_write_denies[$];

    // A and D bits that hardware updates set in each word since software last wrote it
    logic [63:0] hardware_set[bit [PA_W-4:0]];
    zt_pa_range_t atomic_r_errors[$];
    zt_pa_range_t atomic_b_errors[$];

    // Errors and PMP denials of the read again that follows a compare mismatch on a PTE
    zt_pa_range_t reread_errors[$];
    zt_pa_range_t reread_denies[$];

    function new();
      next_free = POOL_BASE;
    endfunction

    // Memory words
    function logic [63:0] page_tag(logic [PPN_W-1:0] ppn);
      return {8'h5A, 12'h7A6, ppn};
    endfunction

    function logic [63:0] unwritten64(logic [PA_W-1:0] pa);
      if (table_page.exists(pa[PA_W-1:12])) return 64'd0;
      return page_tag(pa[PA_W-1:12]);
    endfunction

    function logic [63:0] read64(logic [PA_W-1:0] pa);
      if (words.exists(pa[PA_W-1:3])) return words[pa[PA_W-1:3]];
      return unwritten64(pa);
    endfunction

    // Read a word as it was once the given number of writes had been made
    function logic [63:0] read64_at(logic [PA_W-1:0] pa, longint unsigned at);
      if (at < writes && changes.exists(pa[PA_W-1:3])) begin
        foreach (changes[pa[PA_W-1:3]][i]) begin
          if (changes[pa[PA_W-1:3]][i].write <= at) continue;
          if (changes[pa[PA_W-1:3]][i].existed) return changes[pa[PA_W-1:3]][i].data;
          return unwritten64(pa);
        end
      end
      return read64(pa);
    endfunction

    // Keep the old value of every write, so that earlier versions of the tables can be read
    function void write64(logic [PA_W-1:0] pa, logic [63:0] data);
      zt_word_change_t change;
      writes++;
      change.write = writes;
      change.existed = words.exists(pa[PA_W-1:3]);
      change.data = change.existed ? words[pa[PA_W-1:3]] : 64'd0;
      changes[pa[PA_W-1:3]].push_back(change);
      if (trace)
        $display("[%0t] write %0d pa=%h %h -> %h", $time, writes, {pa[PA_W-1:3], 3'd0},
                 read64(pa), data);
      words[pa[PA_W-1:3]] = data;
      hardware_set.delete(pa[PA_W-1:3]);
    endfunction

    // Perform an update, and remember the bits it set
    function void update64(logic [PA_W-1:0] pa, logic [63:0] data);
      logic [63:0] set;
      set = data & ~read64(pa);
      if (hardware_set.exists(pa[PA_W-1:3])) set |= hardware_set[pa[PA_W-1:3]];
      write64(pa, data);
      hardware_set[pa[PA_W-1:3]] = set;
    endfunction

    // Page-table pages come from the pool and read as zero until written
    function logic [PPN_W-1:0] alloc_page();
      logic [PPN_W-1:0] ppn;
      ppn = next_free;
      next_free++;
      table_page[ppn] = 1'b1;
      if (ppn == POOL_BASE + PPN_W'(POOL_PAGES))
        $display("zt_mem_image: table pool grew past its reserve");
      return ppn;
    endfunction

    function zt_satp_t new_root(logic [3:0] mode, zt_asid_t asid);
      zt_satp_t satp;
      satp.mode = mode;
      satp.asid = asid;
      satp.ppn = (mode == MODE_BARE) ? '0 : alloc_page();
      return satp;
    endfunction

    // Allocate the 16 KiB G-stage root on a 16 KiB boundary
    function zt_hgatp_t new_groot(logic [3:0] mode, zt_vmid_t vmid);
      zt_hgatp_t hgatp;
      hgatp.mode = mode;
      hgatp.zero = '0;
      hgatp.vmid = vmid;
      hgatp.ppn = '0;
      if (mode != MODE_BARE) begin
        while (next_free[1:0] != 2'd0) void'(alloc_page());
        hgatp.ppn = alloc_page();
        repeat (3) void'(alloc_page());
        gstage_root[hgatp.ppn] = 1'b1;
      end
      return hgatp;
    endfunction

    function bit is_groot(logic [PPN_W-1:0] root_ppn);
      return gstage_root.exists(root_ppn);
    endfunction

    // Follow or create pointers down to one level and return that level's PTE address.
    // A missing pointer, or a leaf above the level, is replaced by a fresh table.
    function logic [PA_W-1:0] pte_addr(logic [PPN_W-1:0] root_ppn, logic [3:0] mode,
                                       logic [63:0] va, int level);
      int unsigned levels;
      bit gstage;
      logic [PPN_W-1:0] table_ppn;
      logic [PA_W-1:0] addr;
      logic [63:0] pte;
      levels = mode_levels(mode);
      gstage = is_groot(root_ppn);
      table_ppn = root_ppn;
      for (int i = levels - 1; i > level; i--) begin
        addr = {table_ppn, 12'd0} + PA_W'({table_index(va, i, levels, gstage), 3'd0});
        pte = read64(addr);
        if (!pte[BIT_V] || pte[BIT_R] || pte[BIT_W] || pte[BIT_X]) begin
          pte = pointer_pte(alloc_page());
          write64(addr, pte);
        end
        table_ppn = pte_ppn(pte);
      end
      return {table_ppn, 12'd0} + PA_W'({table_index(va, level, levels, gstage), 3'd0});
    endfunction

    function void set_pte(logic [PPN_W-1:0] root_ppn, logic [3:0] mode, logic [63:0] va,
                          int level, logic [63:0] pte);
      write64(pte_addr(root_ppn, mode, va, level), pte);
    endfunction

    // Place a leaf; flags are D A G U X W R V in PTE order. A 64 KiB page takes the 16
    // aligned level-0 PTEs of its range.
    function void map(logic [PPN_W-1:0] root_ppn, logic [3:0] mode, logic [63:0] va,
                      logic [PPN_W-1:0] ppn, zt_size_e size, logic [7:0] flags,
                      logic [1:0] pbmt);
      if (size == SIZE_64K) begin
        map_napot(root_ppn, mode, va, ppn, NAPOT_PPN, flags, pbmt);
        return;
      end
      set_pte(root_ppn, mode, va, size_level(size), {1'b0, pbmt, 7'd0, ppn, 2'd0, flags});
    endfunction

    // Write the 16 PTEs of a 64 KiB range with N set and PPN[3:0] given, so that a value
    // other than NAPOT_PPN makes every one of them a reserved encoding
    function void map_napot(logic [PPN_W-1:0] root_ppn, logic [3:0] mode, logic [63:0] va,
                            logic [PPN_W-1:0] ppn, logic [3:0] low, logic [7:0] flags,
                            logic [1:0] pbmt);
      logic [63:0] base;
      base = {va[63:16], 16'd0};
      for (int i = 0; i < 16; i++)
        set_pte(root_ppn, mode, base + 64'(i) * 64'h1000, 0,
                {1'b1, pbmt, 7'd0, ppn[PPN_W-1:4], low, 2'd0, flags});
    endfunction

    // Set N in the PTE of one level on the path of an address, leaf or pointer
    function void set_n(logic [PPN_W-1:0] root_ppn, logic [3:0] mode, logic [63:0] va,
                        int level);
      logic [PA_W-1:0] addr;
      addr = pte_addr(root_ppn, mode, va, level);
      write64(addr, read64(addr) | (64'd1 << BIT_N));
    endfunction

    function void gmap(logic [PPN_W-1:0] groot_ppn, logic [3:0] mode, logic [63:0] gpa,
                       logic [PPN_W-1:0] ppn, zt_size_e size, logic [7:0] flags,
                       logic [1:0] pbmt);
      if (!is_groot(groot_ppn))
        $error("zt_mem_image: gmap on %h, which is no G-stage root", groot_ppn);
      map(groot_ppn, mode, gpa, ppn, size, flags, pbmt);
    endfunction

    // Map every pool page allocated so far at its own address in the G stage, so that
    // first-stage tables built here are reachable from a guest. Tables made by the loop
    // itself are included until the pool stops growing. With 64 KiB pages the last page
    // also maps pool pages not yet allocated.
    function void gmap_pool(logic [PPN_W-1:0] groot_ppn, logic [3:0] mode,
                            zt_size_e size = SIZE_4K);
      logic [PPN_W-1:0] ppn;
      ppn = POOL_BASE;
      while (ppn < next_free) begin
        gmap(groot_ppn, mode, {8'd0, ppn, 12'd0}, ppn, size, 8'hD7, 2'd0);
        ppn += (size == SIZE_64K) ? 16 : 1;
      end
    endfunction

    // Errors and PMP
    function void add_bus_error(logic [PA_W-1:0] lo, logic [PA_W-1:0] hi, logic [1:0] resp);
      bus_errors.push_back('{lo: lo, hi: hi, resp: resp});
    endfunction

    function logic [1:0] bus_resp(logic [PA_W-1:0] pa);
      foreach (bus_errors[i]) begin
        if (pa >= bus_errors[i].lo && pa <= bus_errors[i].hi) return bus_errors[i].resp;
      end
      return AXI_RESP_OKAY;
    endfunction

    function void add_pmp_deny(logic [PA_W-1:0] lo, logic [PA_W-1:0] hi);
      pmp_denies.push_back('{lo: lo, hi: hi, resp: 2'd0});
    endfunction

    // A read denial also denies writes
    function void add_pmp_write_deny(logic [PA_W-1:0] lo, logic [PA_W-1:0] hi);
      pmp_write_denies.push_back('{lo: lo, hi: hi, resp: 2'd0});
    endfunction

    function bit pmp_allow(logic [PA_W-1:0] pa, bit write = 1'b0);
      foreach (pmp_denies[i]) begin
        if (pa >= pmp_denies[i].lo && pa <= pmp_denies[i].hi) return 1'b0;
      end
      if (!write) return 1'b1;
      foreach (pmp_write_denies[i]) begin
        if (pa >= pmp_write_denies[i].lo && pa <= pmp_write_denies[i].hi) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Errors of atomics, on R or on B; an atomic with either error writes nothing
    function void add_atomic_error(logic [PA_W-1:0] lo, logic [PA_W-1:0] hi, bit on_b,
                                   logic [1:0] resp);
      if (on_b) atomic_b_errors.push_back('{lo: lo, hi: hi, resp: resp});
      else atomic_r_errors.push_back('{lo: lo, hi: hi, resp: resp});
    endfunction

    function logic [1:0] atomic_resp(logic [PA_W-1:0] pa, bit on_b);
      if (on_b) begin
        foreach (atomic_b_errors[i])
          if (pa >= atomic_b_errors[i].lo && pa <= atomic_b_errors[i].hi)
            return atomic_b_errors[i].resp;
      end else begin
        foreach (atomic_r_errors[i])
          if (pa >= atomic_r_errors[i].lo && pa <= atomic_r_errors[i].hi)
            return atomic_r_errors[i].resp;
      end
      return AXI_RESP_OKAY;
    endfunction

    function bit atomic_fails(logic [PA_W-1:0] pa);
      return atomic_resp(pa, 1'b0)[1] || atomic_resp(pa, 1'b1)[1];
    endfunction

    function void add_reread_error(logic [PA_W-1:0] lo, logic [PA_W-1:0] hi, logic [1:0] resp);
      reread_errors.push_back('{lo: lo, hi: hi, resp: resp});
    endfunction

    function void add_reread_deny(logic [PA_W-1:0] lo, logic [PA_W-1:0] hi);
      reread_denies.push_back('{lo: lo, hi: hi, resp: 2'd0});
    endfunction

    function logic [1:0] reread_resp(logic [PA_W-1:0] pa);
      foreach (reread_errors[i])
        if (pa >= reread_errors[i].lo && pa <= reread_errors[i].hi) return reread_errors[i].resp;
      return AXI_RESP_OKAY;
    endfunction

    function bit reread_allow(logic [PA_W-1:0] pa);
      foreach (reread_denies[i])
        if (pa >= reread_denies[i].lo && pa <= reread_denies[i].hi) return 1'b0;
      return 1'b1;
    endfunction

    // Set and clear bits of one word, as software edits a PTE
    function void modify64(logic [PA_W-1:0] pa, logic [63:0] set, logic [63:0] clear);
      write64(pa, (read64(pa) | set) & ~clear);
    endfunction
  endclass

  // Outcome of one walk of one stage
  typedef struct packed {
    zt_exc_e exc;
    zt_reason_e reason;
    logic [PA_W-1:0] pte_pa;
    logic [63:0] pte;
    logic [1:0] level;
    bit glob;
    logic [7:0] reads;
  } zt_stage_walk_t;

  class zt_ref_model;
    zt_mem_image mem;

    // Report a final G-stage walk fault ahead of a failed first-stage permission check.
    // Off by default: the privileged architecture checks the VS leaf before it
    // translates the final guest-physical address.
    bit final_g_first;

    // Versions of the tables the walk reads, as write counts of the image, or -1 for the
    // current tables: one for the first stage and one for the G stage
    longint signed first_stage_version;
    longint signed gstage_version;

    // PTE reads of the last translation
    zt_pte_read_t walk_reads[$];

    // Read a 64 KiB leaf with the A and D bits of every PTE of its range. Hardware update may
    // set them in one PTE of the range, and an entry made from that PTE serves every page.
    bit napot_ad_any;

    // Read the tables without the bits that hardware updates set, as a walk that started
    // before them found them
    bit without_updates;

    // Updates the last translation makes, in walk order, and the PTEs as it has swapped them
    zt_pte_update_t updates[$];
    logic [63:0] shadow[bit [PA_W-4:0]];

    // Check an access against the PTEs as a shared walk left them (the shadow), making no
    // update. An update the access still needs then is one the walk did not make, so only
    // its PMP and bus checks are applied.
    bit from_walk;

    // Compare the G leaf of the VS leaf's table as the walk read it with the word as it is
    // now, when the VS leaf's update needs its D. On a difference the atomic mismatches, and
    // the G stage is walked again for the write from that leaf's level, with the current
    // tables. vs_write_changed tells that a translation met such a difference, whether or not
    // compare_now was set.
    bit compare_now;
    bit vs_write_changed;

    function new(zt_mem_image mem);
      this.mem = mem;
      final_g_first = 1'b0;
      from_walk = 1'b0;
      compare_now = 1'b0;
      first_stage_version = -1;
      gstage_version = -1;
    endfunction

    // PTE checks common to both stages, in the order the faults are reported. N is valid
    // only in a level-0 leaf with PPN[3:0] = 1000.
    function zt_reason_e pte_reason(logic [63:0] pte, int unsigned level, bit pbmte);
      bit leaf;
      bit napot_ok;
      leaf = pte[BIT_R] || pte[BIT_X];
      napot_ok = leaf && level == 0 && pte[13:10] == NAPOT_PPN;
      if (!pte[BIT_V]) return RSN_INVALID;
      if (pte[BIT_W] && !pte[BIT_R]) return RSN_RESERVED_ENC;
      if ((pte[BIT_N] && !napot_ok) || (pte[60:54] != 7'd0)) return RSN_RESERVED_BITS;
      if (pte[62:61] == 2'd3 || (!pbmte && pte[62:61] != 2'd0)) return RSN_PBMT;
      if (!leaf) begin
        if (pte[BIT_D] || pte[BIT_A] || pte[BIT_U] || pte[62:61] != 2'd0) return RSN_RESERVED_BITS;
        if (level == 0) return RSN_NONLEAF_LAST;
        return RSN_NONE;
      end
      if ((pte_ppn(pte) & level_low_mask(level)) != '0) return RSN_MISALIGNED;
      if (!pte[BIT_A]) return RSN_A_CLEAR;
      return RSN_NONE;
    endfunction

    // Read one PTE at a host address from the version of its stage
    function zt_reason_e read_pte(logic [PA_W-1:0] pa, bit gstage, int unsigned level,
                                  output logic [63:0] pte, input bit reread = 1'b0);
      longint signed at;
      pte = '0;
      if (!mem.pmp_allow(pa) || (reread && !mem.reread_allow(pa))) return RSN_PMP;
      if (mem.bus_resp(pa) == AXI_RESP_SLVERR || mem.bus_resp(pa) == AXI_RESP_DECERR ||
          (reread && mem.reread_resp(pa)[1]))
        return RSN_BUS_ERROR;
      at = gstage ? gstage_version : first_stage_version;
      pte = (at < 0) ? mem.read64(pa) : mem.read64_at(pa, longint'(at));
      if (without_updates && mem.hardware_set.exists(pa[PA_W-1:3]))
        pte &= ~mem.hardware_set[pa[PA_W-1:3]];
      if (shadow.exists(pa[PA_W-1:3])) pte = shadow[pa[PA_W-1:3]];
      if (napot_ad_any && pte[BIT_N] && pte[BIT_V] && (pte[BIT_R] || pte[BIT_X])) begin
        for (int unsigned i = 0; i < 16; i++) begin
          logic [PA_W-1:0] sibling;
          sibling = {pa[PA_W-1:7], 4'(i), 3'd0};
          pte |= ((at < 0) ? mem.read64(sibling) : mem.read64_at(sibling, longint'(at))) &
              ((64'd1 << BIT_A) | (64'd1 << BIT_D));
        end
      end
      walk_reads.push_back('{gstage: gstage, level: level[1:0], pa: pa, pte: pte});
      return RSN_NONE;
    endfunction

    // Walk the G stage for one guest-physical address (range already checked); with update
    // on, a leaf with A clear is returned for the caller to update. A walk from a given level
    // starts with the read again of the PTE at from_pa, as after a compare mismatch.
    function zt_stage_walk_t gwalk(zt_hgatp_t hgatp, logic [63:0] gpa, bit pbmte,
                                   bit update_on = 1'b0, int from_level = -1,
                                   logic [PA_W-1:0] from_pa = '0);
      zt_stage_walk_t walk;
      int unsigned levels;
      int top;
      logic [PPN_W-1:0] table_ppn;
      zt_reason_e reason;
      walk = '0;
      walk.exc = EXC_NONE;
      walk.reason = RSN_NONE;
      levels = mode_levels(hgatp.mode);
      table_ppn = (from_level < 0) ? hgatp.ppn : from_pa[PA_W-1:12];
      top = (from_level < 0) ? int'(levels) - 1 : from_level;
      for (int i = top; i >= 0; i--) begin
        walk.pte_pa = {table_ppn, 12'd0} + PA_W'({table_index(gpa, i, levels, 1'b1), 3'd0});
        walk.level = i[1:0];
        walk.reads++;
        reason = read_pte(walk.pte_pa, 1'b1, i, walk.pte, from_level >= 0 && i == from_level);
        if (reason != RSN_NONE) begin
          walk.exc = EXC_ACCESS;
          walk.reason = reason;
          return walk;
        end
        reason = pte_reason(walk.pte, i, pbmte);
        if (reason == RSN_A_CLEAR && update_on) reason = RSN_NONE;
        if (reason != RSN_NONE) begin
          walk.exc = EXC_GUEST_PAGE;
          walk.reason = reason;
          return walk;
        end
        if (walk.pte[BIT_R] || walk.pte[BIT_X]) return walk;
        table_ppn = pte_ppn(walk.pte);
      end
      return walk;
    endfunction

    // Output page of an input page under a leaf of either stage; a 64 KiB leaf takes
    // PPN[3:0] from the input
    function logic [PPN_W-1:0] leaf_page(logic [63:0] pte, int unsigned level,
                                         logic [PPN_W-1:0] in_ppn);
      logic [PPN_W-1:0] mask;
      mask = size_low_mask(leaf_size(pte, level));
      return (pte_ppn(pte) & ~mask) | (in_ppn & mask);
    endfunction

    // Access permission of one stage; a G-stage access always counts as a user access
    function bit access_allowed(logic [63:0] pte, zt_access_e access, zt_priv_e priv, bit sum,
                                bit mxr, bit gstage);
      bit allowed;
      unique case (access)
        ACC_STORE: allowed = pte[BIT_W];
        ACC_FETCH: allowed = pte[BIT_X];
        ACC_HLVX: allowed = pte[BIT_X];
        default: allowed = pte[BIT_R] || (mxr && pte[BIT_X]);
      endcase
      if (gstage) return allowed && pte[BIT_U];
      if (priv == PRIV_U && !pte[BIT_U]) return 1'b0;
      if (priv == PRIV_S && pte[BIT_U] && (access == ACC_FETCH || !sum)) return 1'b0;
      return allowed;
    endfunction

    // Make one update: the PMP check for a write, then the atomic. A failure is an access
    // fault and writes nothing.
    function zt_reason_e update_pte(logic [PA_W-1:0] pa, bit gstage, int unsigned level,
                                    logic [63:0] old_pte, logic [63:0] new_pte);
      if (!mem.pmp_allow(pa, 1'b1)) return RSN_PMP;
      if (mem.atomic_fails(pa)) return RSN_BUS_ERROR;
      if (from_walk) return RSN_NONE;
      updates.push_back('{gstage: gstage, level: level[1:0], pa: pa, old_pte: old_pte,
                          new_pte: new_pte});
      shadow[pa[PA_W-1:3]] = new_pte;
      return RSN_NONE;
    endfunction

    function zt_fault_t access_fault(zt_reason_e reason);
      zt_fault_t fault;
      fault = '0;
      fault.exc = EXC_ACCESS;
      fault.reason = reason;
      return fault;
    endfunction

    // Faults are reported in walk order: range, then for each PTE the implicit G-stage
    // translation of its address, PMP, bus error and the PTE checks of pte_reason. The
    // first-stage permission and D checks come before the G-stage walk of the final
    // address, as in the privileged architecture, and the G-stage access check comes last.
    // With hardware update on, a leaf's A and D are set once the access has passed every
    // other check of its stage. The VS leaf is updated before its final GPA is translated,
    // through the G leaf of its own table page, which must grant W and gets D. nonspec is 0
    // for a speculative store, which sets A but never D.
    function zt_ref_result_t translate(zt_ctx_t ctx, logic virt, zt_priv_e priv,
                                       zt_access_e access, logic [63:0] va,
                                       logic nonspec = 1'b1);
      zt_ref_result_t result;
      logic [3:0] s1_mode;
      logic [3:0] g_mode;
      bit s1_bare;
      bit g_bare;
      bit vs_pbmte;
      bit g_pbmte;
      zt_satp_t root;
      zt_stage_walk_t s1;
      zt_stage_walk_t g;
      zt_stage_walk_t implicit_g;
      logic [PA_W-1:0] host_pa;
      logic [63:0] pte_gpa;
      logic [PPN_W-1:0] table_ppn;
      logic [PPN_W-1:0] gpa_ppn;
      logic [PPN_W-1:0] host_ppn;
      zt_reason_e reason;
      int unsigned levels;
      int unsigned s1_level;
      int unsigned g_level;
      zt_size_e s1_size;
      zt_size_e g_size;
      zt_size_e size;
      bit final_g_fault;
      zt_fault_t walk_fault;
      logic [PPN_W-1:0] size_mask;
      bit update_vs;
      bit update_g;
      bit store_d;
      zt_stage_walk_t last_g;
      logic [PA_W-1:0] s1_host_pa;
      logic [63:0] s1_gpa;
      logic [63:0] new_pte;

      result = '0;
      walk_reads.delete();
      vs_write_changed = 1'b0;
      if (!from_walk) begin
        updates.delete();
        shadow.delete();
      end
      last_g = '0;
      s1_host_pa = '0;
      s1_gpa = '0;
      result.fault.exc = EXC_NONE;
      result.fault.reason = RSN_NONE;
      walk_fault = '0;
      walk_fault.exc = EXC_NONE;
      walk_fault.reason = RSN_NONE;
      final_g_fault = 1'b0;
      s1 = '0;
      g = '0;

      // resolve the regime
      s1_mode = virt ? ctx.vsatp.mode : ctx.satp.mode;
      g_mode = virt ? ctx.hgatp.mode : MODE_BARE;
      s1_bare = (s1_mode == MODE_BARE) || (priv == PRIV_M);
      g_bare = (g_mode == MODE_BARE) || (priv == PRIV_M);
      vs_pbmte = virt ? (ctx.henv_pbmte && ctx.menv_pbmte) : ctx.menv_pbmte;
      g_pbmte = ctx.menv_pbmte;
      root = virt ? ctx.vsatp : ctx.satp;
      update_vs = virt ? (ctx.menv_adue && ctx.henv_adue) : ctx.menv_adue;
      update_g = ctx.menv_adue;
      store_d = (access == ACC_STORE) && nonspec;

      // pass Bare through
      if (s1_bare && g_bare) begin
        result.bare = 1'b1;
        result.pa = va[PA_W-1:0];
        return result;
      end

      // check the address range
      if (!s1_bare) begin
        levels = mode_levels(s1_mode);
        if ((levels == 3 && !(&va[63:38] || !(|va[63:38]))) ||
            (levels == 4 && !(&va[63:47] || !(|va[63:47])))) begin
          result.fault.exc = EXC_PAGE;
          result.fault.reason = RSN_NONCANONICAL;
          return result;
        end
      end else if (!gpa_ok(va, g_mode)) begin
        result.fault.exc = EXC_GUEST_PAGE;
        result.fault.reason = RSN_GPA_RANGE;
        result.fault.gpa = fault_gpa({va[63:12], 12'd0});
        return result;
      end

      // walk the first stage, translating each PTE address through the G stage
      if (!s1_bare) begin
        table_ppn = root.ppn;
        for (int i = levels - 1; i >= 0; i--) begin
          pte_gpa = {8'd0, table_ppn, 12'd0} + 64'({table_index(va, i, levels, 1'b0), 3'd0});
          s1.level = i[1:0];
          s1.pte_pa = pte_gpa[PA_W-1:0];
          host_pa = pte_gpa[PA_W-1:0];
          if (!g_bare) begin
            if (!gpa_ok(pte_gpa, g_mode)) begin
              walk_fault = implicit_fault(EXC_GUEST_PAGE, RSN_GPA_RANGE, pte_gpa);
              break;
            end
            implicit_g = gwalk(ctx.hgatp, pte_gpa, g_pbmte, update_g);
            result.reads += implicit_g.reads;
            if (implicit_g.exc == EXC_NONE &&
                !access_allowed(implicit_g.pte, ACC_LOAD, PRIV_U, 1'b0, 1'b0, 1'b1)) begin
              implicit_g.exc = EXC_GUEST_PAGE;
              implicit_g.reason = RSN_PERMISSION;
            end
            if (implicit_g.exc != EXC_NONE) begin
              walk_fault = implicit_fault(implicit_g.exc, implicit_g.reason, pte_gpa);
              result.fault_pte = implicit_g.pte;
              result.fault_level = implicit_g.level;
              break;
            end

            // set A in the G leaf of the table page, which the read uses
            if (!implicit_g.pte[BIT_A]) begin
              new_pte = implicit_g.pte | (64'd1 << BIT_A);
              reason = update_pte(implicit_g.pte_pa, 1'b1, 32'(implicit_g.level), implicit_g.pte,
                                  new_pte);
              if (reason != RSN_NONE) begin
                walk_fault = access_fault(reason);
                break;
              end
              implicit_g.pte = new_pte;
            end
            last_g = implicit_g;
            host_pa = {leaf_page(implicit_g.pte, 32'(implicit_g.level), pte_gpa[55:12]),
                       pte_gpa[11:0]};
          end
          result.reads++;
          s1_host_pa = host_pa;
          s1_gpa = pte_gpa;
          reason = read_pte(host_pa, 1'b0, i, s1.pte);
          if (reason != RSN_NONE) begin
            walk_fault.exc = EXC_ACCESS;
            walk_fault.reason = reason;
            break;
          end
          reason = pte_reason(s1.pte, i, vs_pbmte);
          if (reason == RSN_A_CLEAR && update_vs) reason = RSN_NONE;
          if (reason != RSN_NONE) begin
            walk_fault.exc = EXC_PAGE;
            result.fault_pte = s1.pte;
            result.fault_level = s1.level;
            walk_fault.reason = reason;
            break;
          end
          s1.glob |= s1.pte[BIT_G];
          if (s1.pte[BIT_R] || s1.pte[BIT_X]) break;
          table_ppn = pte_ppn(s1.pte);
        end
        if (walk_fault.exc != EXC_NONE) begin
          result.fault = walk_fault;
          return result;
        end
        s1_level = 32'(s1.level);
        s1_size = leaf_size(s1.pte, s1_level);
        gpa_ppn = leaf_page(s1.pte, s1_level, va[55:12]);
      end else begin
        s1_level = 0;
        s1_size = SIZE_512G;
        gpa_ppn = va[55:12];
      end
      result.gpa = virt ? {gpa_ppn[GPA_W-13:0], 12'd0} : '0;

      // translate the final guest-physical address
      g_level = 3;
      g_size = SIZE_512G;
      host_ppn = gpa_ppn;
      if (!g_bare) begin
        if (!gpa_ok({8'd0, gpa_ppn, 12'd0}, g_mode)) begin
          walk_fault.exc = EXC_GUEST_PAGE;
          walk_fault.reason = RSN_GPA_RANGE;
        end else begin
          g = gwalk(ctx.hgatp, {8'd0, gpa_ppn, 12'd0}, g_pbmte, update_g);
          result.reads += g.reads;
          walk_fault.exc = g.exc;
          result.fault_pte = g.pte;
          result.fault_level = g.level;
          walk_fault.reason = g.reason;
        end
        if (walk_fault.exc == EXC_GUEST_PAGE) walk_fault.gpa = fault_gpa({8'd0, gpa_ppn, 12'd0});
        final_g_fault = (walk_fault.exc != EXC_NONE);
        g_level = 32'(g.level);
        if (!final_g_fault) begin
          g_size = leaf_size(g.pte, g_level);
          host_ppn = leaf_page(g.pte, g_level, gpa_ppn);
        end
      end

      // build the entry an L1 would hold, at the smaller of the two leaf sizes, fractured when
      // the G leaf is the smaller
      if (!final_g_fault) begin
        size = (g_size < s1_size) ? g_size : s1_size;
        result.entry_valid = 1'b1;
        result.entry.tag.virt = virt;
        result.entry.tag.vmid = virt ? ctx.hgatp.vmid : '0;
        result.entry.tag.asid = root.asid;
        result.entry.tag.glob = s1_bare ? 1'b0 : s1.glob;
        result.entry.tag.s1_bare = s1_bare;
        result.entry.tag.g_bare = g_bare;
        result.entry.tag.size = size;
        size_mask = ~size_low_mask(size);
        result.entry.tag.vpn = (s1_bare ? gpa_ppn[VPN_W-1:0] : va[VPN_W+11:12]) &
            size_mask[VPN_W-1:0];
        result.entry.leaf.ppn = host_ppn & size_mask;
        result.entry.leaf.vs_size = s1_bare ? size : s1_size;
        if (!s1_bare) begin
          result.entry.leaf.perm_vs = {s1.pte[BIT_D], s1.pte[BIT_A], s1.glob, s1.pte[BIT_U],
                                       s1.pte[BIT_X], s1.pte[BIT_W], s1.pte[BIT_R]};
        end
        if (!g_bare) begin
          result.entry.leaf.perm_g = {g.pte[BIT_D], g.pte[BIT_A], 1'b0, g.pte[BIT_U],
                                      g.pte[BIT_X], g.pte[BIT_W], g.pte[BIT_R]};
        end
        result.entry.leaf.pbmt = zt_pbmt_combine(s1_bare ? 2'd0 : s1.pte[62:61],
                                                 g_bare ? 2'd0 : g.pte[62:61]);
        result.pbmt = result.entry.leaf.pbmt;
        result.pa = {host_ppn, va[11:0]};
      end
      if (final_g_fault && final_g_first) begin
        result.fault = walk_fault;
        return result;
      end

      // check the access against the first stage, then the G stage
      if (!s1_bare) begin
        if (!access_allowed(s1.pte, access, priv, virt ? ctx.vsum : ctx.sum,
                            virt ? (ctx.vmxr || ctx.mxr) : ctx.mxr, 1'b0)) begin
          result.fault.exc = EXC_PAGE;
          result.fault.reason = RSN_PERMISSION;
        end else if (access == ACC_STORE && !s1.pte[BIT_D] && !update_vs) begin
          result.fault.exc = EXC_PAGE;
          result.fault.reason = RSN_D_CLEAR;
        end
        if (result.fault.exc != EXC_NONE) return result;

        // update the first-stage leaf
        new_pte = s1.pte | (64'd1 << BIT_A) | (64'(store_d) << BIT_D);
        if (update_vs && new_pte != s1.pte) begin
          result.fault = update_vs_leaf(ctx, g_bare, last_g, s1, s1_host_pa, s1_gpa, new_pte);
          if (result.fault.exc != EXC_NONE) return result;
          s1.pte = new_pte;
          result.entry.leaf.perm_vs.a = 1'b1;
          result.entry.leaf.perm_vs.d = s1.pte[BIT_D];
          if (shadow.exists(g.pte_pa[PA_W-1:3])) g.pte = shadow[g.pte_pa[PA_W-1:3]];
        end

        // a speculative store that meets D clear sets nothing in the final G leaf
        if (update_vs && access == ACC_STORE && !s1.pte[BIT_D]) begin
          result.nonspec = 1'b1;
          return result;
        end
      end
      if (final_g_fault) begin
        result.fault = walk_fault;
        return result;
      end
      if (!g_bare) begin
        if (!access_allowed(g.pte, access, PRIV_U, 1'b0, ctx.mxr, 1'b1)) begin
          result.fault.exc = EXC_GUEST_PAGE;
          result.fault.reason = RSN_PERMISSION;
        end else if (access == ACC_STORE && !g.pte[BIT_D] && !update_g) begin
          result.fault.exc = EXC_GUEST_PAGE;
          result.fault.reason = RSN_D_CLEAR;
        end
        if (result.fault.exc != EXC_NONE) begin
          result.fault.gpa = result.gpa;
          return result;
        end

        // update the final G leaf
        new_pte = g.pte | (64'd1 << BIT_A) | (64'(store_d) << BIT_D);
        if (update_g && new_pte != g.pte) begin
          reason = update_pte(g.pte_pa, 1'b1, 32'(g.level), g.pte, new_pte);
          if (reason != RSN_NONE) begin
            result.fault = access_fault(reason);
            return result;
          end
          g.pte = new_pte;
          result.entry.leaf.perm_g.a = 1'b1;
          result.entry.leaf.perm_g.d = g.pte[BIT_D];
        end
        if (update_g && access == ACC_STORE && !g.pte[BIT_D]) result.nonspec = 1'b1;
      end
      return result;
    endfunction

    // Update a first-stage leaf. In a nested walk this is a write to a guest-physical address:
    // the G leaf of the leaf's table page must grant W, and gets D first.
    function zt_fault_t update_vs_leaf(zt_ctx_t ctx, bit g_bare, zt_stage_walk_t last_g,
                                       zt_stage_walk_t s1, logic [PA_W-1:0] host_pa,
                                       logic [63:0] pte_gpa, logic [63:0] new_pte);
      zt_reason_e reason;
      zt_stage_walk_t again;
      longint signed read_at;
      if (!g_bare) begin
        if (!access_allowed(last_g.pte, ACC_STORE, PRIV_U, 1'b0, 1'b0, 1'b1))
          return implicit_fault(EXC_GUEST_PAGE, RSN_PERMISSION, pte_gpa);

        // walk the G stage again for the write after a compare mismatch on its leaf; a fault
        // there is the fault of the failed update
        if (!last_g.pte[BIT_D] && last_g.pte != word_now(last_g.pte_pa)) begin
          vs_write_changed = 1'b1;
          if (compare_now) begin
            read_at = gstage_version;
            gstage_version = -1;
            again = gwalk(ctx.hgatp, pte_gpa, ctx.menv_pbmte, ctx.menv_adue,
                          32'(last_g.level), last_g.pte_pa);
            gstage_version = read_at;
            if (again.exc != EXC_NONE) return implicit_fault(again.exc, again.reason, pte_gpa);
            if (!access_allowed(again.pte, ACC_STORE, PRIV_U, 1'b0, 1'b0, 1'b1))
              return implicit_fault(EXC_GUEST_PAGE, RSN_PERMISSION, pte_gpa);
            last_g = again;
          end
        end
        if (!last_g.pte[BIT_D]) begin
          reason = update_pte(last_g.pte_pa, 1'b1, 32'(last_g.level), last_g.pte,
                              last_g.pte | (64'd1 << BIT_A) | (64'd1 << BIT_D));
          if (reason != RSN_NONE) return access_fault(reason);
        end
      end
      reason = update_pte(host_pa, 1'b0, 32'(s1.level), s1.pte, new_pte);
      if (reason != RSN_NONE) return access_fault(reason);
      return '0;
    endfunction

    // Word of a PTE as the memory holds it now, with the swaps of this translation
    function logic [63:0] word_now(logic [PA_W-1:0] pa);
      logic [63:0] word;
      if (shadow.exists(pa[PA_W-1:3])) return shadow[pa[PA_W-1:3]];
      word = mem.read64(pa);
      if (without_updates && mem.hardware_set.exists(pa[PA_W-1:3]))
        word &= ~mem.hardware_set[pa[PA_W-1:3]];
      return word;
    endfunction

    // Translate with each stage's tables as they were after the given number of writes to the
    // image (-1 for the current tables), as a walk may find them while edits are not yet fenced
    function zt_ref_result_t translate_at(zt_ctx_t ctx, logic virt, zt_priv_e priv,
                                          zt_access_e access, logic [63:0] va,
                                          longint signed first_stage_at, longint signed gstage_at,
                                          logic nonspec = 1'b1);
      zt_ref_result_t result;
      first_stage_version = first_stage_at;
      gstage_version = gstage_at;
      result = translate(ctx, virt, priv, access, va, nonspec);
      first_stage_version = -1;
      gstage_version = -1;
      return result;
    endfunction

    // Translate the accesses that share one walk. Each access is answered as its own
    // translation of the tables as the walk read them, which stops at the first failed update
    // that access needed, so accesses whose updates fail for different reasons get different
    // faults. A PTE gets one atomic with the bits of every access whose update of it succeeded,
    // and updates then holds these atomics in walk order. A speculative store sent back for D
    // is then checked again against the leaves as the walk left them, because a
    // non-speculative store of the same walk may have set D in both.
    function void translate_walk(zt_ctx_t ctx, logic virt, logic [63:0] va,
                                 zt_ref_access_t accesses[$], output zt_ref_result_t results[$]);
      zt_pte_update_t merged[$];
      zt_pte_read_t reads[$];
      int found[$];
      results.delete();
      foreach (accesses[i]) begin
        results.push_back(translate(ctx, virt, accesses[i].priv, accesses[i].access, va,
                                    accesses[i].nonspec));
        foreach (updates[u]) begin
          found = merged.find_first_index(item) with (item.pa[PA_W-1:3] == updates[u].pa[PA_W-1:3]);
          if (found.size() == 0) merged.push_back(updates[u]);
          else merged[found[0]].new_pte |= updates[u].new_pte;
        end
      end
      updates = merged;
      shadow.delete();
      foreach (merged[u]) shadow[merged[u].pa[PA_W-1:3]] = merged[u].new_pte;

      // answer speculative stores from the walk's result
      reads = walk_reads;
      from_walk = 1'b1;
      foreach (accesses[i])
        if (results[i].nonspec)
          results[i] = translate(ctx, virt, accesses[i].priv, accesses[i].access, va,
                                 accesses[i].nonspec);
      from_walk = 1'b0;
      walk_reads = reads;
    endfunction

    // Translate a shared walk with both stages read as they were after the given number of
    // writes to the image
    function void translate_walk_at(zt_ctx_t ctx, logic virt, logic [63:0] va,
                                    zt_ref_access_t accesses[$], longint signed at,
                                    output zt_ref_result_t results[$]);
      first_stage_version = at;
      gstage_version = at;
      translate_walk(ctx, virt, va, accesses, results);
      first_stage_version = -1;
      gstage_version = -1;
    endfunction

    // Value a PTE holds once the atomics of the last translation have been written
    function logic [63:0] word_after(logic [PA_W-1:0] pa);
      foreach (updates[u])
        if (updates[u].pa[PA_W-1:3] == pa[PA_W-1:3]) return updates[u].new_pte;
      return mem.read64(pa);
    endfunction

    function string walk_text();
      string text;
      text = "";
      foreach (walk_reads[i])
        text = {text, $sformatf(" %s%0d %h=%h", walk_reads[i].gstage ? "G" : "S",
                                walk_reads[i].level, walk_reads[i].pa, walk_reads[i].pte)};
      foreach (updates[i])
        text = {text, $sformatf(" set %s%0d %h=%h", updates[i].gstage ? "G" : "S",
                                updates[i].level, updates[i].pa, updates[i].new_pte)};
      return text;
    endfunction

    function bit gpa_ok(logic [63:0] gpa, logic [3:0] g_mode);
      if (g_mode == MODE_SV39) return !(|gpa[63:41]);
      if (g_mode == MODE_SV48) return !(|gpa[63:50]);
      return 1'b1;
    endfunction

    // A guest-physical address too wide for fault.gpa is reported as 0
    function logic [GPA_W-1:0] fault_gpa(logic [63:0] gpa);
      return (gpa >> GPA_W) != 0 ? '0 : gpa[GPA_W-1:0];
    endfunction

    // An access fault carries no guest-physical address
    function zt_fault_t implicit_fault(zt_exc_e exc, zt_reason_e reason, logic [63:0] pte_gpa);
      zt_fault_t fault;
      fault.exc = exc;
      fault.reason = reason;
      fault.gpa = (exc == EXC_GUEST_PAGE) ? fault_gpa(pte_gpa) : '0;
      fault.implicit = (exc == EXC_GUEST_PAGE);
      return fault;
    endfunction

    // Compare a design entry with the model's, ignoring the fields of a Bare stage
    function bit entry_equal(zt_entry_t expected, zt_entry_t actual);
      zt_entry_t a;
      zt_entry_t b;
      a = expected;
      b = actual;
      if (a.tag.s1_bare) begin
        a.leaf.perm_vs = '0;
        b.leaf.perm_vs = '0;
        a.tag.glob = 1'b0;
        b.tag.glob = 1'b0;
      end
      if (a.tag.g_bare) begin
        a.leaf.perm_g = '0;
        b.leaf.perm_g = '0;
      end
      a.leaf.perm_g.g = 1'b0;
      b.leaf.perm_g.g = 1'b0;
      a.leaf.perm_vs.g = 1'b0;
      b.leaf.perm_vs.g = 1'b0;
      if (!a.tag.virt) begin
        a.tag.vmid = '0;
        b.tag.vmid = '0;
      end
      b.tag.vpn &= zt_size_mask(b.tag.size);
      b.leaf.ppn &= {{(PPN_W - VPN_W) {1'b1}}, zt_size_mask(b.tag.size)};
      return a == b;
    endfunction

    function string describe(zt_ref_result_t result);
      if (result.bare) return $sformatf("bare pa=%h", result.pa);
      if (result.nonspec) return "retry non-speculative";
      if (result.fault.exc != EXC_NONE)
        return $sformatf("fault %s %s gpa=%h implicit=%0d", result.fault.exc.name(),
                         result.fault.reason.name(), result.fault.gpa, result.fault.implicit);
      return $sformatf("pa=%h pbmt=%0d size=%s vs_size=%s glob=%0d", result.pa, result.pbmt,
                       size_name(result.entry.tag.size), size_name(result.entry.leaf.vs_size),
                       result.entry.tag.glob);
    endfunction
  endclass

endpackage
