// Walk-kill rule at the L2 fill decision

module zt_l2_fill_formal
  import zt_pkg::*;
(
    input zt_l2_op_t                                      op_l3,
    input zt_entry_t    [   L2_WAYS-1:0]                  entry_l3,
    input logic         [   L2_WAYS-1:0]                  pref_l3,
    input zt_entry_t    [L2_SP_WAYS-1:0]                  entry_sp_l3,
    input logic         [L2_SP_WAYS-1:0]                  pref_sp_l3,
    input logic         [   L2_WAYS-1:0]                  match_l3,
    input logic         [L2_SP_WAYS-1:0]                  match_sp_l3,
    input logic         [   L2_WAYS-1:0]                  fence_hit_l3,
    input logic         [L2_SP_WAYS-1:0]                  fence_hit_sp_l3,
    input logic         [  L2_MSHRS-1:0]                  mshr_match_l3,
    input logic         [  L2_MSHRS-1:0]                  mshr_late_keep_l3,
    input logic                                           fence_start,
    input zt_fence_t                                      fence,
    input logic                                           drain,
    input logic         [  L2_MSHRS-1:0]                  mshr_open,
    input logic         [  L2_MSHRS-1:0]                  mshr_answered,
    input logic         [  L2_MSHRS-1:0]                  mshr_pref,
    input logic         [  L2_MSHRS-1:0]                  mshr_nofill,
    input logic         [  L2_MSHRS-1:0][DTLB_MQ_DEPTH-1:0] mshr_wait_dtlb,
    input logic         [  L2_MSHRS-1:0][ITLB_MQ_DEPTH-1:0] mshr_wait_itlb,
    input zt_walk_rsp_t [  L2_MSHRS-1:0]                  mshr_result,
    input logic         [  L2_MSHRS-1:0]                  mshr_releasable,
    input logic         [DTLB_MQ_DEPTH-1:0]               keep_dtlb_l3,
    input logic         [ITLB_MQ_DEPTH-1:0]               keep_itlb_l3,
    input logic                                           array_useless
);

  logic nofill_l3;
  logic alloc_l3;
  logic alloc_pref_l3;
  logic merge_l3;
  zt_mshr_id_t merge_id_l3;
  logic [DTLB_MQ_DEPTH-1:0] wait_dtlb_l3;
  logic [ITLB_MQ_DEPTH-1:0] wait_itlb_l3;
  zt_access_set_t access_l3;
  logic close_l3;
  logic answer_l3;
  logic resend_l3;
  logic [DTLB_MQ_DEPTH-1:0] resend_dtlb_l3;
  logic [ITLB_MQ_DEPTH-1:0] resend_itlb_l3;
  logic retire_l3;
  logic fill_l3;
  zt_entry_t fill_entry_l3;
  logic fill_pref_l3;
  logic [L2_WAYS-1:0] clear_l3;
  logic [L2_SP_WAYS-1:0] clear_sp_l3;
  logic [L2_WAYS-1:0] used_l3;
  logic [L2_SP_WAYS-1:0] used_sp_l3;
  logic hit_touch_l3;
  logic hit_touch_sp_l3;
  logic [L2_MSHRS-1:0] release_l3;
  logic [L2_WAY_W-1:0] hit_way_l3;
  zt_l2_rsp_t dtlb_rsp_d;
  zt_l2_rsp_t itlb_rsp_d;
  zt_pref_train_t train_d;
  logic event_miss_d;
  logic killed;
  zt_walk_rsp_t result;

  zt_l2tlb_l3 u_l3 (
      .op_l3            (op_l3),
      .entry_l3         (entry_l3),
      .pref_l3          (pref_l3),
      .entry_sp_l3      (entry_sp_l3),
      .pref_sp_l3       (pref_sp_l3),
      .match_l3         (match_l3),
      .match_sp_l3      (match_sp_l3),
      .fence_hit_l3     (fence_hit_l3),
      .fence_hit_sp_l3  (fence_hit_sp_l3),
      .mshr_match_l3    (mshr_match_l3),
      .mshr_late_keep_l3(mshr_late_keep_l3),
      .fence_start      (fence_start),
      .fence            (fence),
      .drain            (drain),
      .mshr_open        (mshr_open),
      .mshr_answered    (mshr_answered),
      .mshr_pref        (mshr_pref),
      .mshr_nofill      (mshr_nofill),
      .mshr_wait_dtlb   (mshr_wait_dtlb),
      .mshr_wait_itlb   (mshr_wait_itlb),
      .mshr_result      (mshr_result),
      .mshr_releasable  (mshr_releasable),
      .keep_dtlb_l3     (keep_dtlb_l3),
      .keep_itlb_l3     (keep_itlb_l3),
      .nofill_l3        (nofill_l3),
      .alloc_l3         (alloc_l3),
      .alloc_pref_l3    (alloc_pref_l3),
      .merge_l3         (merge_l3),
      .merge_id_l3      (merge_id_l3),
      .wait_dtlb_l3     (wait_dtlb_l3),
      .wait_itlb_l3     (wait_itlb_l3),
      .access_l3        (access_l3),
      .close_l3         (close_l3),
      .answer_l3        (answer_l3),
      .resend_l3        (resend_l3),
      .resend_dtlb_l3   (resend_dtlb_l3),
      .resend_itlb_l3   (resend_itlb_l3),
      .retire_l3        (retire_l3),
      .release_l3       (release_l3),
      .fill_l3          (fill_l3),
      .fill_entry_l3    (fill_entry_l3),
      .fill_pref_l3     (fill_pref_l3),
      .clear_l3         (clear_l3),
      .clear_sp_l3      (clear_sp_l3),
      .used_l3          (used_l3),
      .used_sp_l3       (used_sp_l3),
      .hit_touch_l3     (hit_touch_l3),
      .hit_touch_sp_l3  (hit_touch_sp_l3),
      .hit_way_l3       (hit_way_l3),
      .array_useless    (array_useless),
      .dtlb_rsp_d       (dtlb_rsp_d),
      .itlb_rsp_d       (itlb_rsp_d),
      .train_d          (train_d),
      .event_miss_d     (event_miss_d)
  );

  // Drain and the releasable MSHRs are left free, so fills are checked inside and outside a
  // drain. A release only frees an MSHR, and its walk then answers nofill.

  // Kill a slot's walk by its own mark, its MSHR's, its result's or a fence starting now
  assign result = mshr_result[op_l3.mshr];
  assign killed = op_l3.nofill || mshr_nofill[op_l3.mshr] || result.nofill ||
      (fence_start && zt_fence_hits_ctx(fence, op_l3.virt, op_l3.vmid, op_l3.asid));

  // Write no killed result into the L2, and pass it to the L1s only marked nofill
  always_comb begin
    if (fill_l3) assert (op_l3.valid && (op_l3.kind == L2OP_FILL) && !killed);
    if (op_l3.valid && (op_l3.kind == L2OP_FILL) && killed) begin
      if (dtlb_rsp_d.valid) assert (dtlb_rsp_d.nofill);
      if (itlb_rsp_d.valid) assert (itlb_rsp_d.nofill);
    end
  end

endmodule
