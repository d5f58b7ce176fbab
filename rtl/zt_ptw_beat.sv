// Walker R beat decode and next step

module zt_ptw_beat
  import zt_pkg::*;
  import zt_ptw_pkg::*;
(
    input logic      beat_valid,
    input walk_ctx_t beat_walk,
    input logic      beat_kill,
    // Reads are single beats, so RLAST and the ID are used elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input zt_axi_r_t mem_ptw_r,
    /* verilator lint_on UNUSEDSIGNAL */

    output walk_ctx_t beat_walk_d,
    output logic      beat_step,

    // walk-cache fills
    output logic            vs_fill_valid,
    output wc_vs_entry_t    vs_fill,
    output logic            gnode_fill_valid,
    output wc_gnode_entry_t gnode_fill,
    output logic            gleaf_fill_valid,
    output wc_gleaf_entry_t gleaf_fill
);

  logic beat_error;
  logic beat_ok;
  logic beat_update;
  logic beat_g_write;
  logic keep_gleaf;
  logic leaf_a_clear;
  logic fill_allowed;
  zt_exc_e beat_exc;
  zt_vpn_t beat_vpn;
  logic [PA_W-1:0] beat_vs_gpa;
  logic [PA_W-1:0] beat_final_gpa;
  logic pte_leaf;
  zt_size_e pte_size;
  zt_reason_e pte_reason;
  zt_reason_e leaf_reason;
  zt_ppn_t pte_next_ppn;
  zt_ppn_t pte_leaf_ppn;
  zt_perm_t pte_perm;
  logic [1:0] pte_pbmt;
  walk_ctx_t next;

  assign beat_error = mem_ptw_r.resp[1];
  assign beat_vpn = (beat_walk.stage == STAGE_G) ? beat_walk.gpa[GPA_W-1:OFFSET_W] : beat_walk.vpn;

  zt_ptw_pte_decode u_pte_decode (
      .pte         (mem_ptw_r.data),
      .level       (beat_walk.level),
      .pbmte       (walk_pbmte(beat_walk)),
      .vpn         (beat_vpn),
      .pte_leaf    (pte_leaf),
      .pte_size    (pte_size),
      .pte_reason  (pte_reason),
      .pte_next_ppn(pte_next_ppn),
      .pte_leaf_ppn(pte_leaf_ppn),
      .pte_perm    (pte_perm),
      .pte_pbmt    (pte_pbmt)
  );

  // Fault order per PTE: PMP, bus error, then the decoder's order
  assign beat_exc = (beat_walk.stage == STAGE_G) ? EXC_GUEST_PAGE : EXC_PAGE;
  assign beat_vs_gpa = pte_address(pte_next_ppn, beat_walk.vpn, beat_walk.level - 2'd1, 1'b0);
  assign beat_final_gpa = {pte_leaf_ppn, {OFFSET_W{1'b0}}};
  assign beat_ok = !beat_walk.restart && !beat_walk.drop && !beat_error && (pte_reason == RSN_NONE);

  // Hold a leaf that may need A or D for the update decision, and bring the G leaf found for
  // the implicit write of the VS leaf back to that decision
  assign beat_update = pte_leaf && leaf_wants_update(beat_walk, pte_perm, pte_reason);
  assign beat_g_write = pte_leaf && beat_walk.g_write && (beat_walk.stage == STAGE_G) &&
      ((pte_reason == RSN_NONE) || (pte_reason == RSN_A_CLEAR));
  // Let a decided leaf that still has A clear stand as read, because with update on A clear is
  // no fault of its own. Each access is then checked against it alone, and nothing fills from it.
  assign leaf_a_clear = pte_leaf && beat_walk.decided && (pte_reason == RSN_A_CLEAR) &&
      ((beat_walk.stage == STAGE_S1) || beat_walk.g_final);
  assign leaf_reason = leaf_a_clear ? RSN_NONE : pte_reason;
  assign keep_gleaf = pte_leaf && (beat_walk.stage == STAGE_G) && !beat_walk.g_final &&
      !beat_walk.restart && !beat_walk.drop && !beat_error && beat_walk.ctx.menv_adue &&
      beat_walk.ctx.henv_adue;

  always_comb begin
    next = beat_walk;
    if (beat_walk.restart) begin
      next = restart_walk(beat_walk);
    end else if (beat_walk.drop) begin
      next = finish_fault(beat_walk, EXC_ACCESS, RSN_NONE);
    end else if (beat_error) begin
      next = fault_walk(beat_walk, EXC_ACCESS, RSN_BUS_ERROR);
    end else if (beat_g_write) begin
      next.state = CTX_DECIDE;
      next.stage = STAGE_S1;
      next.g_write = 1'b0;
      next.level = beat_walk.vs_level;
      next.addr = {pte_leaf_ppn, beat_walk.gpa[OFFSET_W-1:0]};
    end else if (beat_update) begin
      next.state = CTX_DECIDE;
      next.pte = mem_ptw_r.data;
    end else if (leaf_reason != RSN_NONE) begin
      next = fault_walk(beat_walk, beat_exc, pte_reason);
    end else if (pte_leaf && beat_walk.nested && (beat_walk.stage == STAGE_G) &&
                 !beat_walk.g_final) begin
      // The G leaf of a VS table must allow a user read, then the VS PTE is read
      if (!implicit_ok(pte_perm)) begin
        next = finish_fault(beat_walk, EXC_GUEST_PAGE, RSN_PERMISSION);
      end else begin
        next.state = CTX_STEP;
        next.stage = STAGE_S1;
        next.level = beat_walk.vs_level;
        next.addr  = {pte_leaf_ppn, beat_walk.gpa[OFFSET_W-1:0]};
      end
    end else if (pte_leaf && beat_walk.nested && (beat_walk.stage == STAGE_S1)) begin
      // Keep the VS leaf and translate the final GPA
      next.vs_perm = pte_perm;
      next.vs_size = pte_size;
      next.vs_pbmt = pte_pbmt;
      next.glob = beat_walk.glob || pte_perm.g;
      next = start_g(next, beat_final_gpa, 1'b1);
    end else if (pte_leaf) begin
      next = finish_leaf(beat_walk, pte_leaf_ppn, pte_perm, pte_pbmt, pte_size);
    end else if (beat_walk.nested && (beat_walk.stage == STAGE_S1)) begin
      // Translate the GPA of the next VS table entry
      next.glob = beat_walk.glob || pte_perm.g;
      next.vs_level = beat_walk.level - 2'd1;
      next = start_g(next, beat_vs_gpa, 1'b0);
    end else begin
      next.state = CTX_STEP;
      next.glob  = beat_walk.glob || ((beat_walk.stage == STAGE_S1) && pte_perm.g);
      next.level = beat_walk.level - 2'd1;
      next.addr  = pte_address(pte_next_ppn, beat_vpn, beat_walk.level - 2'd1, 1'b0);
    end

    // Keep the G leaf of a VS table page for the implicit write of the VS leaf
    if (keep_gleaf) begin
      next.gleaf_valid = 1'b1;
      next.gleaf_level = beat_walk.level;
      next.gleaf_addr = beat_walk.addr;
      next.gleaf_pte = mem_ptw_r.data;
      next.gleaf_perm = pte_perm;
    end
    if (leaf_a_clear && !beat_walk.restart && !beat_walk.drop && !beat_error) next.nofill = 1'b1;
    next.decided = 1'b0;

    // A continuing walk takes the step pipeline at once
    beat_step = beat_valid && (next.state == CTX_STEP);
    if (next.state == CTX_STEP) next.state = CTX_LOOK;
    beat_walk_d = next;
  end

  // Fill the walk caches from a good PTE of a walk that may fill
  assign fill_allowed = beat_valid && beat_ok && !beat_update && !beat_kill &&
      !beat_walk.killed && !beat_walk.nofill;

  assign vs_fill_valid = fill_allowed && !pte_leaf && (beat_walk.stage == STAGE_S1);
  assign vs_fill.virt = beat_walk.virt;
  assign vs_fill.vmid = zt_ctx_vmid(beat_walk.ctx, beat_walk.virt);
  assign vs_fill.asid = zt_ctx_asid(beat_walk.ctx, beat_walk.virt);
  assign vs_fill.glob = beat_walk.glob || pte_perm.g;
  assign vs_fill.g_bare = !beat_walk.nested;
  assign vs_fill.sv48 = (walk_mode(beat_walk) == MODE_SV48);
  assign vs_fill.level = beat_walk.level;
  assign vs_fill.prefix = beat_walk.vpn[VS_PREFIX_W+LEVEL_BITS-1:LEVEL_BITS];
  assign vs_fill.ppn = pte_next_ppn;

  assign gnode_fill_valid = fill_allowed && !pte_leaf && (beat_walk.stage == STAGE_G);
  assign gnode_fill.vmid = beat_walk.ctx.hgatp.vmid;
  assign gnode_fill.sv48 = (beat_walk.ctx.hgatp.mode == MODE_SV48);
  assign gnode_fill.level = beat_walk.level;
  assign gnode_fill.prefix = beat_vpn[G_PREFIX_W+LEVEL_BITS-1:LEVEL_BITS];
  assign gnode_fill.ppn = pte_next_ppn;

  assign gleaf_fill_valid = fill_allowed && pte_leaf && (beat_walk.stage == STAGE_G);
  assign gleaf_fill.vmid = beat_walk.ctx.hgatp.vmid;
  assign gleaf_fill.sv48 = (beat_walk.ctx.hgatp.mode == MODE_SV48);
  assign gleaf_fill.size = pte_size;
  assign gleaf_fill.vpn = beat_vpn;
  assign gleaf_fill.ppn = leaf_page(pte_next_ppn, '0, pte_size);
  assign gleaf_fill.perm = pte_perm;
  assign gleaf_fill.pbmt = pte_pbmt;

endmodule
