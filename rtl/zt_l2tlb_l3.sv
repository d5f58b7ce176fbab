// L2 TLB L3 decision

module zt_l2tlb_l3
  import zt_pkg::*;
(
    // slot and what it read
    // the fence and set fields of the slot are used elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input zt_l2_op_t                  op_l3,
    /* verilator lint_on UNUSEDSIGNAL */
    input zt_entry_t [   L2_WAYS-1:0] entry_l3,
    input logic      [   L2_WAYS-1:0] pref_l3,
    input zt_entry_t [L2_SP_WAYS-1:0] entry_sp_l3,
    input logic      [L2_SP_WAYS-1:0] pref_sp_l3,
    input logic      [   L2_WAYS-1:0] match_l3,
    input logic      [L2_SP_WAYS-1:0] match_sp_l3,
    input logic      [   L2_WAYS-1:0] fence_hit_l3,
    input logic      [L2_SP_WAYS-1:0] fence_hit_sp_l3,
    input logic      [  L2_MSHRS-1:0] mshr_match_l3,
    input logic      [  L2_MSHRS-1:0] mshr_late_keep_l3,

    // fence start in this cycle
    input logic      fence_start,
    input zt_fence_t fence,

    // drain for sleep
    input logic drain,

    // MSHR state
    input logic         [L2_MSHRS-1:0]                    mshr_open,
    input logic         [L2_MSHRS-1:0]                    mshr_answered,
    input logic         [L2_MSHRS-1:0]                    mshr_pref,
    input logic         [L2_MSHRS-1:0]                    mshr_nofill,
    input logic         [L2_MSHRS-1:0][DTLB_MQ_DEPTH-1:0] mshr_wait_dtlb,
    input logic         [L2_MSHRS-1:0][ITLB_MQ_DEPTH-1:0] mshr_wait_itlb,
    input zt_walk_rsp_t [L2_MSHRS-1:0]                    mshr_result,
    input logic         [L2_MSHRS-1:0]                    mshr_releasable,
    input logic         [DTLB_MQ_DEPTH-1:0]               keep_dtlb_l3,
    input logic         [ITLB_MQ_DEPTH-1:0]               keep_itlb_l3,

    // MSHR actions
    output logic                            nofill_l3,
    output logic                            alloc_l3,
    output logic                            alloc_pref_l3,
    output logic                            merge_l3,
    output zt_mshr_id_t                     merge_id_l3,
    output logic        [DTLB_MQ_DEPTH-1:0] wait_dtlb_l3,
    output logic        [ITLB_MQ_DEPTH-1:0] wait_itlb_l3,
    output zt_access_set_t                  access_l3,
    output logic                            close_l3,
    output logic                            answer_l3,
    output logic                            resend_l3,
    output logic        [DTLB_MQ_DEPTH-1:0] resend_dtlb_l3,
    output logic        [ITLB_MQ_DEPTH-1:0] resend_itlb_l3,
    output logic                            retire_l3,
    output logic        [     L2_MSHRS-1:0] release_l3,

    // array actions
    output logic                       fill_l3,
    output zt_entry_t                  fill_entry_l3,
    output logic                       fill_pref_l3,
    output logic      [   L2_WAYS-1:0] clear_l3,
    output logic      [L2_SP_WAYS-1:0] clear_sp_l3,
    output logic      [   L2_WAYS-1:0] used_l3,
    output logic      [L2_SP_WAYS-1:0] used_sp_l3,
    output logic                       hit_touch_l3,
    output logic                       hit_touch_sp_l3,
    output logic      [  L2_WAY_W-1:0] hit_way_l3,

    // answers, training and events
    input  logic           array_useless,
    output zt_l2_rsp_t     dtlb_rsp_d,
    output zt_l2_rsp_t     itlb_rsp_d,
    output zt_pref_train_t train_d,
    output logic           event_miss_d
);

  logic hit_l3;
  logic hit_sp_l3;
  zt_entry_t hit_entry_l3;
  logic hit_pref_l3;
  logic [L2_WAYS-1:0] first_l3;
  logic [L2_SP_WAYS-1:0] first_sp_l3;
  zt_check_t check_l3;
  logic spec_d_hit_l3;
  logic good_hit_l3;
  logic late_keep_l3;
  logic [ITLB_MQ_DEPTH-1:0] answer_itlb_l3;
  logic [L2_MSHRS-1:0] open_l3;
  zt_walk_rsp_t fill_result_l3;

  // Decide whether a walk result is held
  /* verilator lint_off UNUSEDSIGNAL */
  // A result with A clear and no fault comes only from a walk that set no bit for its waiters
  function automatic logic result_writable(input zt_walk_rsp_t result);
    logic fractured;
    logic a_clear;
    fractured = result.entry.tag.virt && !result.entry.tag.s1_bare && !result.entry.tag.g_bare &&
        (result.entry.leaf.vs_size > result.entry.tag.size);
    a_clear = (!result.entry.tag.s1_bare && !result.entry.leaf.perm_vs.a) ||
        (result.entry.tag.virt && !result.entry.tag.g_bare && !result.entry.leaf.perm_g.a);
    return !result.nofill && (result.fault.exc == EXC_NONE) &&
        (result.entry.tag.size != SIZE_512G) && !fractured && !a_clear;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Select the hit, 4 KiB ways first
  // Among the superpage ways the smaller page wins (way 2, then ways 0 and 1, then way 3), so a
  // stale larger page left by a remap without a fence never shadows a newer smaller one.
  always_comb begin
    first_l3 = '0;
    first_sp_l3 = '0;
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (match_l3[way]) first_l3 = L2_WAYS'(1) << way;
    end
    if (match_sp_l3[L2_SP_WAY_64K]) first_sp_l3[L2_SP_WAY_64K] = 1'b1;
    else if (match_sp_l3[0]) first_sp_l3[0] = 1'b1;
    else if (match_sp_l3[1]) first_sp_l3[1] = 1'b1;
    else first_sp_l3[L2_SP_WAY_1G] = match_sp_l3[L2_SP_WAY_1G];
    hit_sp_l3 = !(|match_l3) && (|match_sp_l3);
    hit_l3 = (|match_l3) || (|match_sp_l3);
    hit_entry_l3 = '0;
    hit_pref_l3 = 1'b0;
    hit_way_l3 = '0;
    for (int way = 0; way < L2_WAYS; way++) begin
      if (first_l3[way]) begin
        hit_entry_l3 |= entry_l3[way];
        hit_pref_l3 |= pref_l3[way];
        hit_way_l3 = L2_WAY_W'(way);
      end
    end
    for (int way = 0; way < L2_SP_WAYS; way++) begin
      if (hit_sp_l3 && first_sp_l3[way]) begin
        hit_entry_l3 |= entry_sp_l3[way];
        hit_pref_l3 |= pref_sp_l3[way];
        hit_way_l3 = L2_WAY_W'(way);
      end
    end
    check_l3 = zt_perm_check(
      hit_entry_l3.leaf,
      op_l3.virt,
      op_l3.s1_bare,
      op_l3.g_bare,
      op_l3.access,
      op_l3.priv,
      op_l3.ctx
    );
    // A speculative store that finds D clear with update on takes the entry, and its L1 asks
    // for the store again once it is non-speculative
    spec_d_hit_l3 = (op_l3.access == ACC_STORE) && !op_l3.nonspec &&
        (check_l3.reason == RSN_D_CLEAR) && zt_update_on(op_l3.ctx, op_l3.virt, check_l3.exc);
    good_hit_l3 = hit_l3 && (!zt_check_rewalk(check_l3) || spec_d_hit_l3);
  end

  // Act on the slot
  always_comb begin
    nofill_l3 = op_l3.nofill ||
        (fence_start && zt_fence_hits_ctx(fence, op_l3.virt, op_l3.vmid, op_l3.asid));
    open_l3 = mshr_match_l3 & mshr_open;
    merge_id_l3 = '0;
    for (int i = L2_MSHRS - 1; i >= 0; i--) begin
      if (open_l3[i]) merge_id_l3 = zt_mshr_id_t'(i);
    end
    fill_result_l3 = mshr_result[op_l3.mshr];

    // A lookup whose access may set a bit that an answered result lacks, or may fail on a
    // result that a walk-cache hit took part in, walks again in an MSHR of its own, and the
    // answered MSHR takes no more merges. The match against every MSHR is formed at L2.
    late_keep_l3 = mshr_late_keep_l3[merge_id_l3];
    access_l3 = '0;
    if (op_l3.kind == L2OP_LOOKUP && !op_l3.hint) begin
      access_l3 = zt_access_one(op_l3.access, op_l3.priv, op_l3.nonspec);
    end
    close_l3 = 1'b0;
    answer_itlb_l3 = '0;
    resend_l3 = 1'b0;
    resend_dtlb_l3 = '0;
    resend_itlb_l3 = '0;
    alloc_l3 = 1'b0;
    alloc_pref_l3 = 1'b0;
    merge_l3 = 1'b0;
    wait_dtlb_l3 = '0;
    wait_itlb_l3 = '0;
    answer_l3 = 1'b0;
    retire_l3 = 1'b0;
    fill_l3 = 1'b0;
    fill_entry_l3 = fill_result_l3.entry;
    fill_pref_l3 = mshr_pref[op_l3.mshr];
    clear_l3 = '0;
    clear_sp_l3 = '0;
    used_l3 = '0;
    used_sp_l3 = '0;
    hit_touch_l3 = 1'b0;
    hit_touch_sp_l3 = 1'b0;
    dtlb_rsp_d = '0;
    itlb_rsp_d = '0;
    train_d = '0;
    event_miss_d = 1'b0;

    if (op_l3.valid) begin
      unique case (op_l3.kind)
        L2OP_LOOKUP: begin
          zt_l2_rsp_t rsp;
          rsp = '0;
          rsp.valid = 1'b1;
          rsp.waiters = DTLB_MQ_DEPTH'(1) << op_l3.tag;
          if (good_hit_l3) begin
            // answer from the array
            rsp.entry = hit_entry_l3;
            rsp.nofill = nofill_l3;
            hit_touch_l3 = !hit_sp_l3 || (32'(hit_way_l3) < L2_SP_WAY_64K);
            hit_touch_sp_l3 = hit_sp_l3;
            // A next-page hint takes the entry without a useful report
            if (hit_pref_l3) begin
              used_l3 = hit_sp_l3 ? '0 : first_l3;
              used_sp_l3 = hit_sp_l3 ? first_sp_l3 : '0;
              train_d.valid = !op_l3.hint;
              train_d.pref_hit = !op_l3.hint;
              train_d.useful = !op_l3.hint;
            end
          end else if (!nofill_l3 && (|open_l3) && mshr_answered[merge_id_l3] &&
                       !late_keep_l3) begin
            // answer from a walk result whose fill has not landed yet
            rsp.entry = mshr_result[merge_id_l3].entry;
            rsp.gpa = mshr_result[merge_id_l3].gpa;
            rsp.fault = mshr_result[merge_id_l3].fault;
            rsp.final_gpa_fault = mshr_result[merge_id_l3].final_gpa_fault;
            rsp.nofill = mshr_result[merge_id_l3].nofill;
            rsp.update_failures = mshr_result[merge_id_l3].update_failures;
          end else begin
            rsp.valid = 1'b0;
            if (op_l3.itlb) wait_itlb_l3 = ITLB_MQ_DEPTH'(1) << op_l3.tag;
            else wait_dtlb_l3 = DTLB_MQ_DEPTH'(1) << op_l3.tag;
            if (!nofill_l3 && (|open_l3) && !late_keep_l3) begin
              merge_l3 = 1'b1;
            end else begin
              close_l3 = !nofill_l3 && (|open_l3);
              alloc_l3 = 1'b1;
              event_miss_d = !op_l3.hint;
              train_d.valid = !op_l3.hint;
              train_d.demand_miss = !op_l3.hint;
            end
          end
          if (op_l3.itlb) itlb_rsp_d = rsp;
          else dtlb_rsp_d = rsp;
        end

        L2OP_PREF: begin
          if (!drain && !nofill_l3 && !hit_l3 && !(|open_l3)) begin
            alloc_l3 = 1'b1;
            alloc_pref_l3 = 1'b1;
          end
        end

        L2OP_FILL: begin
          // answer every waiter but those kept for a walk sent again, which the MSHR holds
          resend_dtlb_l3 = mshr_wait_dtlb[op_l3.mshr] & keep_dtlb_l3;
          resend_itlb_l3 = mshr_wait_itlb[op_l3.mshr] & keep_itlb_l3;
          resend_l3 = (|resend_dtlb_l3) || (|resend_itlb_l3);
          answer_l3 = !resend_l3;
          fill_l3 = result_writable(fill_result_l3) && !mshr_nofill[op_l3.mshr] && !nofill_l3 &&
              !resend_l3;
          retire_l3 = !fill_l3 && !resend_l3;
          dtlb_rsp_d.waiters = mshr_wait_dtlb[op_l3.mshr] & ~resend_dtlb_l3;
          dtlb_rsp_d.valid = |dtlb_rsp_d.waiters;
          answer_itlb_l3 = mshr_wait_itlb[op_l3.mshr] & ~resend_itlb_l3;
          itlb_rsp_d.waiters = DTLB_MQ_DEPTH'(answer_itlb_l3);
          itlb_rsp_d.valid = |itlb_rsp_d.waiters;
          for (int port = 0; port < 2; port++) begin
            zt_l2_rsp_t rsp;
            rsp = (port == 0) ? dtlb_rsp_d : itlb_rsp_d;
            rsp.entry = fill_result_l3.entry;
            rsp.gpa = fill_result_l3.gpa;
            rsp.fault = fill_result_l3.fault;
            rsp.final_gpa_fault = fill_result_l3.final_gpa_fault;
            rsp.update_failures = fill_result_l3.update_failures;
            rsp.nofill = fill_result_l3.nofill || mshr_nofill[op_l3.mshr] || nofill_l3;
            if (port == 0) dtlb_rsp_d = rsp;
            else itlb_rsp_d = rsp;
          end
        end

        default: begin
          // clear what the probe or sweep step matched
          clear_l3 = fence_hit_l3;
          clear_sp_l3 = op_l3.sp_read ? fence_hit_sp_l3 : '0;
        end
      endcase
    end

    // report useless prefetches
    if (array_useless) begin
      train_d.valid   = 1'b1;
      train_d.useless = 1'b1;
    end
    train_d.vpn  = op_l3.vpn;
    train_d.virt = op_l3.virt;
    train_d.vmid = op_l3.vmid;
    train_d.asid = op_l3.asid;
  end

  // Release every prefetch MSHR while the slice drains, except one that a demand miss merges
  // into in this cycle, which the merge makes a demand MSHR
  always_comb begin
    release_l3 = drain ? mshr_releasable : '0;
    if (merge_l3) release_l3[merge_id_l3] = 1'b0;
  end

endmodule
