// Translation world for the L1 TLB testbenches

  // Walk result of one 4 KiB page
  typedef struct {
    bit fault;
    bit final_gpa;
    zt_fault_t fault_info;
    zt_entry_t entry;
    logic [GPA_W-1:0] gpa;
    zt_ppn_t host_ppn;
  } world_walk_t;

  // Mapping overrides used by directed tests, keyed by the table (0 for V=0, 1 for the VS stage
  // of V=1, 2 for the G stage) above the 4 KiB VPN of the page base
  typedef struct {
    zt_size_e size;
    zt_ppn_t ppn;
    bit dirty;
  } world_override_t;

  typedef logic [VPN_W+1:0] world_key_t;

  localparam int unsigned WORLD_HOST = 0;
  localparam int unsigned WORLD_VS = 1;
  localparam int unsigned WORLD_G = 2;

  // Expected outcome of one lookup
  typedef struct {
    bit valid;
    bit bare_like;
    bit may_hit;
    bit may_fault;
    bit must_fault;
    bit may_nonspec;
    logic [PA_W-1:0] pa;
    logic [1:0] pbmt;
    zt_fault_t fault;
    zt_miss_rsp_t miss;
  } world_expect_t;

  // Page tables of every context, as class methods so that the simulator builds them once
  class tb_world;

    static int unsigned world_generation = 0;

    // Fail the read of about one G leaf of a final GPA in eleven with an access fault
    static bit world_g_errors = 0;
    static int unsigned world_g_error_denied = 0;
    static world_override_t world_override[world_key_t];

    static function automatic longint unsigned world_mix(input longint unsigned x);
      x ^= x >> 33;
      x *= 64'hff51afd7ed558ccd;
      x ^= x >> 33;
      x *= 64'hc4ceb9fe1a85ec53;
      x ^= x >> 33;
      return x;
    endfunction

    static function automatic zt_vpn_t world_mask(input zt_size_e size);
      case (size)
        SIZE_4K: return '1;
        SIZE_64K: return ~zt_vpn_t'(38'hf);
        SIZE_2M: return ~zt_vpn_t'(38'h1ff);
        SIZE_1G: return ~zt_vpn_t'(38'h3ffff);
        default: return ~zt_vpn_t'(38'h7ffffff);
      endcase
    endfunction

    static function automatic zt_size_e world_min_size(input zt_size_e a, input zt_size_e b);
      return (a < b) ? a : b;
    endfunction

    // Map one page of a table in place of the hashed tables
    static function automatic void world_map(input int unsigned table_id, input zt_vpn_t base,
                                             input zt_size_e size, input zt_ppn_t ppn,
                                             input bit dirty);
      world_override[{2'(table_id), base & world_mask(size)}] = '{size: size, ppn: ppn, dirty: dirty};
    endfunction

    // Override page of a table that holds a VPN, the smallest first
    static function automatic bit world_find(input int unsigned table_id, input zt_vpn_t vpn,
                                             output world_override_t found);
      zt_size_e sizes[4] = '{SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G};
      foreach (sizes[i]) begin
        world_key_t key;
        key = {2'(table_id), vpn & world_mask(sizes[i])};
        if (world_override.exists(key) && world_override[key].size == sizes[i]) begin
          found = world_override[key];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Guest or host first-stage leaf
    static function automatic void world_vs_leaf(input bit virt, input zt_vmid_t vmid, input zt_asid_t asid,
                                          input zt_vpn_t vpn, output bit valid,
                                          output zt_size_e size, output zt_vpn_t target,
                                          output zt_perm_t perm, output logic [1:0] pbmt);
      longint unsigned space;
      longint unsigned h;
      bit glob;
      world_override_t found;
      if (world_find(virt ? WORLD_VS : WORLD_HOST, vpn, found)) begin
        size = found.size;
        valid = 1'b1;
        perm = '{d: found.dirty, a: 1'b1, g: 1'b0, u: 1'b0, x: 1'b1, w: 1'b1, r: 1'b1};
        pbmt = 2'd0;
        target = zt_vpn_t'(found.ppn) & world_mask(size);
        return;
      end
      glob = !virt && (world_mix(64'h5151 ^ 64'(vpn >> 18)) % 4 == 0);
      space = {virt, 1'b0, (virt ? vmid : 14'd0), (glob ? 16'd0 : asid), 16'd0};
      size = SIZE_4K;
      h = world_mix(space ^ 64'(vpn >> 18) ^ (64'(world_generation) << 56));
      if (!virt && vpn[37:27] == 11'd7) size = SIZE_512G;
      else if (h % 16 == 0) size = SIZE_1G;
      else if (h % 16 < 5) size = SIZE_2M;
      else if (h % 16 < 8) size = SIZE_64K;
      h = world_mix(space ^ 64'(vpn & world_mask(size)) ^ 64'h77 ^ (64'(world_generation) << 48));
      valid = (h % 29) != 0;
      perm = '0;
      perm.a = 1'b1;
      perm.g = glob;
      perm.r = (h >> 8) % 7 != 0;
      perm.w = perm.r && ((h >> 12) & 1);
      perm.x = !perm.r || ((h >> 13) & 1);
      perm.u = (h >> 14) & 1;
      perm.d = (h >> 15) % 4 != 0;
      pbmt = 2'((h >> 17) % 3);
      target = zt_vpn_t'((h >> 20) & (virt ? 64'hfff_ffff : 64'hff_ffff_ffff)) & world_mask(size);
    endfunction

    // G-stage leaf of a guest-physical page
    static function automatic void world_g_leaf(input zt_vmid_t vmid, input zt_vpn_t gpn, output bit valid,
                                         output zt_size_e size, output zt_ppn_t host,
                                         output zt_perm_t perm, output logic [1:0] pbmt);
      longint unsigned h;
      world_override_t found;
      if (world_find(WORLD_G, gpn, found)) begin
        size = found.size;
        valid = 1'b1;
        perm = '{d: found.dirty, a: 1'b1, g: 1'b0, u: 1'b1, x: 1'b1, w: 1'b1, r: 1'b1};
        pbmt = 2'd0;
        host = found.ppn & {6'h3f, world_mask(size)};
        return;
      end
      h = world_mix(64'h9999 ^ (64'(vmid) << 40) ^ 64'(gpn >> 18) ^ (64'(world_generation) << 52));
      size = SIZE_4K;
      if (h % 8 == 0) size = SIZE_1G;
      else if (h % 8 < 4) size = SIZE_2M;
      else if (h % 8 < 6) size = SIZE_64K;
      h = world_mix(64'h3131 ^ (64'(vmid) << 40) ^ 64'(gpn & world_mask(size)));
      valid = (h % 31) != 0;
      perm = '0;
      perm.a = 1'b1;
      perm.u = 1'b1;
      perm.r = (h >> 8) % 9 != 0;
      perm.w = perm.r && ((h >> 12) % 4 != 0);
      perm.x = !perm.r || ((h >> 13) & 1);
      perm.d = (h >> 15) % 4 != 0;
      pbmt = 2'((h >> 17) % 3);
      host = zt_ppn_t'((h >> 20) & 64'hff_ffff_ffff) & {6'h3f, world_mask(size)};
    endfunction

    // Access fault of the read of a G leaf, by the leaf's own page, when turned on
    static function automatic bit world_g_error(input zt_vmid_t vmid, input zt_vpn_t gpn,
                                                output zt_reason_e reason);
      longint unsigned h;
      h = world_mix(64'h4e4e ^ (64'(vmid) << 40) ^ 64'(gpn));
      reason = (h[20]) ? RSN_PMP : RSN_BUS_ERROR;
      return world_g_errors && (h % 11 == 0);
    endfunction

    // Walk one 4 KiB page the way the L2 and walker would answer it
    static function automatic world_walk_t world_walk(input bit virt, input zt_vmid_t vmid,
                                               input zt_asid_t asid, input bit s1_bare,
                                               input bit g_bare, input zt_vpn_t vpn);
      world_walk_t w;
      bit vs_valid;
      bit g_valid;
      zt_size_e vs_size;
      zt_size_e g_size;
      zt_size_e size;
      zt_vpn_t vs_target;
      zt_perm_t perm_vs;
      zt_perm_t perm_g;
      logic [1:0] pbmt_vs;
      logic [1:0] pbmt_g;
      zt_vpn_t gpn;
      zt_ppn_t g_host;
      zt_ppn_t host;
      w = '{default: '0};
      perm_vs = '0;
      perm_g = '0;
      pbmt_vs = '0;
      pbmt_g = '0;
      vs_size = SIZE_512G;
      g_size = SIZE_512G;
      gpn = vpn;
      if (!s1_bare) begin
        world_vs_leaf(virt, vmid, asid, vpn, vs_valid, vs_size, vs_target, perm_vs, pbmt_vs);
        if (!vs_valid) begin
          w.fault = 1'b1;
          w.fault_info.exc = EXC_PAGE;
          w.fault_info.reason = RSN_INVALID;
          return w;
        end
        gpn = vs_target | (vpn & ~world_mask(vs_size));
      end
      host = {6'd0, gpn};
      if (virt && !g_bare) begin
        world_g_leaf(vmid, gpn, g_valid, g_size, g_host, perm_g, pbmt_g);
        if (!g_valid || world_g_error(vmid, gpn & world_mask(g_size), w.fault_info.reason)) begin
          w.fault = 1'b1;
          w.final_gpa = !s1_bare;
          w.fault_info.exc = EXC_ACCESS;
          if (!g_valid) begin
            w.fault_info.exc = EXC_GUEST_PAGE;
            w.fault_info.reason = RSN_INVALID;
            w.fault_info.gpa = {gpn, 12'd0};
          end
          w.entry.tag.virt = virt;
          w.entry.tag.s1_bare = s1_bare;
          w.entry.tag.g_bare = g_bare;
          w.entry.leaf.perm_vs = perm_vs;
          w.entry.leaf.vs_size = vs_size;
          return w;
        end
        host = g_host | ({6'd0, gpn} & ~{6'h3f, world_mask(g_size)});
      end
      size = world_min_size(vs_size, g_size);
      w.entry.tag.virt = virt;
      w.entry.tag.vmid = virt ? vmid : '0;
      w.entry.tag.asid = asid;
      w.entry.tag.glob = perm_vs.g;
      w.entry.tag.s1_bare = s1_bare;
      w.entry.tag.g_bare = g_bare || !virt;
      w.entry.tag.vpn = vpn & world_mask(size);
      w.entry.tag.size = size;
      w.entry.leaf.ppn = host & {6'h3f, world_mask(size)};

      // Answer a 64 KiB page as the walk does, with the VPN's low bits in the tag and the PPN
      if (size == SIZE_64K) begin
        w.entry.tag.vpn  = vpn;
        w.entry.leaf.ppn = host;
      end
      w.entry.leaf.vs_size = s1_bare ? size : vs_size;
      w.entry.leaf.perm_vs = perm_vs;
      w.entry.leaf.perm_g = perm_g;
      w.entry.leaf.pbmt = (pbmt_vs != 0) ? pbmt_vs : pbmt_g;
      w.gpa = virt ? {gpn, 12'd0} : '0;
      w.host_ppn = host;
      return w;
    endfunction

    // Permission rules of one access, kept apart from the design's function
    static function automatic zt_check_t world_check(input zt_entry_t entry, input bit virt,
                                              input zt_access_e access, input zt_priv_e priv,
                                              input zt_ctx_t ctx);
      zt_check_t c;
      bit ok;
      bit sum_on;
      bit mxr_on;
      c = '{exc: EXC_NONE, reason: RSN_NONE};
      sum_on = virt ? ctx.vsum : ctx.sum;
      mxr_on = virt ? (ctx.vmxr | ctx.mxr) : ctx.mxr;
      if (!entry.tag.s1_bare) begin
        if (access == ACC_STORE) ok = entry.leaf.perm_vs.w;
        else if (access == ACC_LOAD) ok = entry.leaf.perm_vs.r || (mxr_on && entry.leaf.perm_vs.x);
        else ok = entry.leaf.perm_vs.x;
        if (entry.leaf.perm_vs.u && priv == PRIV_S && (!sum_on || access == ACC_FETCH)) ok = 0;
        if (!entry.leaf.perm_vs.u && priv == PRIV_U) ok = 0;
        if (!ok) return '{exc: EXC_PAGE, reason: RSN_PERMISSION};
        if (access == ACC_STORE && !entry.leaf.perm_vs.d) return '{exc: EXC_PAGE, reason: RSN_D_CLEAR};
      end
      if (virt && !entry.tag.g_bare) begin
        if (access == ACC_STORE) ok = entry.leaf.perm_g.w;
        else if (access == ACC_LOAD) ok = entry.leaf.perm_g.r || (ctx.mxr && entry.leaf.perm_g.x);
        else ok = entry.leaf.perm_g.x;
        if (!ok) return '{exc: EXC_GUEST_PAGE, reason: RSN_PERMISSION};
        if (access == ACC_STORE && !entry.leaf.perm_g.d) begin
          return '{exc: EXC_GUEST_PAGE, reason: RSN_D_CLEAR};
        end
      end
      return c;
    endfunction

    // Hardware A/D update of the stage that reports a check: menvcfg.ADUE for V=0 and the G
    // stage, both ADUE bits for the VS stage
    static function automatic bit world_update_on(input zt_ctx_t ctx, input bit virt,
                                                  input zt_exc_e exc);
      if (exc == EXC_GUEST_PAGE || !virt) return ctx.menv_adue;
      return ctx.menv_adue && ctx.henv_adue;
    endfunction

    // Turn a D-clear fault of a speculative store into a retry where the update is on
    static function automatic void world_retry_nonspec(inout world_expect_t x, input bit virt,
                                                       input zt_access_e access,
                                                       input zt_ctx_t ctx, input bit nonspec);
      if (access != ACC_STORE || nonspec || x.miss.fault.reason != RSN_D_CLEAR) return;
      if (!world_update_on(ctx, virt, x.miss.fault.exc)) return;
      x.may_nonspec = 1;
      x.miss.nonspec = 1;
      x.miss.fault = '0;
      x.miss.ppn = '0;
      x.miss.pbmt = '0;
    endfunction

    // A store that is not yet committed (nonspec clear) and meets D clear where the update is
    // on is answered retry once non-speculative, on a hit or from its walk
    static function automatic world_expect_t world_expect(input logic [VA_W-1:0] va, input bit virt,
                                                   input zt_access_e access, input zt_priv_e priv,
                                                   input zt_ctx_t ctx, input bit nonspec = 1'b1);
      world_expect_t x;
      world_walk_t w;
      zt_check_t c;
      logic [3:0] s1_mode;
      logic [3:0] g_mode;
      bit s1_bare;
      bit g_bare;
      zt_vpn_t vpn;
      x = '{default: '0};
      x.valid = 1;
      s1_mode = virt ? ctx.vsatp.mode : ctx.satp.mode;
      g_mode = virt ? ctx.hgatp.mode : MODE_BARE;
      s1_bare = s1_mode == MODE_BARE || priv == PRIV_M;
      g_bare = g_mode == MODE_BARE || priv == PRIV_M;
      vpn = va[49:12];
      if (s1_bare && g_bare) begin
        x.bare_like = 1;
        x.may_hit = 1;
        x.pa = va[PA_W-1:0];
        return x;
      end
      if (!s1_bare) begin
        bit canon;
        canon = (s1_mode == MODE_SV39) ? (va[63:38] == '0 || va[63:38] == '1) :
            (va[63:47] == '0 || va[63:47] == '1);
        if (!canon) begin
          x.bare_like = 1;
          x.must_fault = 1;
          x.fault.exc = EXC_PAGE;
          x.fault.reason = RSN_NONCANONICAL;
          return x;
        end
      end else if (virt && !g_bare) begin
        bit in_range;
        in_range = (g_mode == MODE_SV39) ? (va[63:41] == '0) : (va[63:50] == '0);
        if (!in_range) begin
          x.bare_like = 1;
          x.must_fault = 1;
          x.fault.exc = EXC_GUEST_PAGE;
          x.fault.reason = RSN_GPA_RANGE;
          x.fault.gpa = (va[63:GPA_W] != '0) ? '0 : {va[GPA_W-1:12], 12'd0};
          return x;
        end
      end
      w = world_walk(virt, virt ? ctx.hgatp.vmid : '0, virt ? ctx.vsatp.asid : ctx.satp.asid,
                     s1_bare, g_bare, vpn);
      x.miss.valid = 1;
      if (w.fault) begin
        x.miss.fault = w.fault_info;

        // A first-stage fault on the leaf comes before a fault of the final GPA's walk
        if (w.final_gpa) begin
          zt_entry_t first_stage;
          first_stage = w.entry;
          first_stage.tag.g_bare = 1'b1;
          c = world_check(first_stage, virt, access, priv, ctx);
          if (c.exc != EXC_NONE) begin
            if (w.fault_info.exc == EXC_ACCESS) world_g_error_denied++;
            x.miss.fault = '0;
            x.miss.fault.exc = c.exc;
            x.miss.fault.reason = c.reason;
          end
        end
        world_retry_nonspec(x, virt, access, ctx, nonspec);
        return x;
      end
      c = world_check(w.entry, virt, access, priv, ctx);
      if (c.exc == EXC_NONE) begin
        x.may_hit = 1;
        x.pa = {w.host_ppn, va[11:0]};
        x.pbmt = w.entry.leaf.pbmt;
        x.miss.ppn = w.host_ppn;
        x.miss.pbmt = w.entry.leaf.pbmt;
      end else begin
        x.miss.fault.exc = c.exc;
        x.miss.fault.reason = c.reason;
        if (c.exc == EXC_GUEST_PAGE) x.miss.fault.gpa = w.gpa;
        if (c.exc != EXC_GUEST_PAGE && c.reason != RSN_D_CLEAR) begin
          x.may_fault = 1;
          x.fault.exc = c.exc;
          x.fault.reason = c.reason;
        end
      end
      world_retry_nonspec(x, virt, access, ctx, nonspec);
      return x;
    endfunction

  endclass
