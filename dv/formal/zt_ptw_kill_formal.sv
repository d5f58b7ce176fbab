// Walk-kill rule, bound into the walker

module zt_ptw_kill_formal
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter int unsigned WALK_CTX = 2,
    localparam int unsigned CTX_W = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input zt_walk_req_t     l2_ptw_req,
    input logic             ptw_l2_ready,
    input logic             ptw_l2_pref_ready,
    input zt_fence_req_t    fence_ptw_kill,
    input logic             ptw_fence_hold,
    input zt_walk_rsp_t     ptw_l2_rsp,
    input logic             ptw_mem_arvalid,
    input zt_axi_ar_t       ptw_mem_ar,
    input walk_ctx_t [WALK_CTX-1:0] ctx_q,
    input logic [WALK_CTX-1:0][1:0] kills_q,
    input logic             answer_valid,
    input logic [CTX_W-1:0] answer_index,
    input logic             step_valid,
    input logic [CTX_W-1:0] alloc_index,
    input logic [CTX_W-1:0] step_index,
    input logic [CTX_W-1:0] beat_index,
    input logic             beat_valid,
    input logic [AXI_ID_W-1:0] beat_id,
    input walk_ctx_t        beat_walk,
    input logic             vs_fill_valid,
    input logic             gnode_fill_valid,
    input logic             gleaf_fill_valid,
    input logic             fill_cancel,
    input logic             step_grant_valid,
    input logic [CTX_W-1:0] step_grant_index,
    input logic             vs_lookup_valid,
    input wc_vs_key_t       vs_compare_key,
    input logic             g_lookup_valid,
    input wc_g_key_t        g_compare_key
);

  localparam int unsigned MSHRS = 2 ** MSHR_W;
  localparam int unsigned IDS = 2 ** AXI_ID_W;
  localparam logic [IDS-1:0] CTX_IDS = IDS'((64'd1 << WALK_CTX) - 1);

  logic req_accept;
  logic [WALK_CTX-1:0] slot_covered;
  logic [WALK_CTX-1:0] slot_killed_d;
  logic [WALK_CTX-1:0] slot_killed_q;
  logic [MSHRS-1:0] walk_killed_q;
  logic fill_q;
  logic [CTX_W-1:0] fill_index_q;

  assign req_accept = l2_ptw_req.valid && (l2_ptw_req.prefetch ? ptw_l2_pref_ready : ptw_l2_ready);

  // Track the walks the kill covers, as the walker checker does
  zt_ptw_kill_track #(
      .WALK_CTX(WALK_CTX)
  ) u_kill_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .l2_ptw_req    (l2_ptw_req),
      .req_accept    (req_accept),
      .fence_ptw_kill(fence_ptw_kill),
      .ctx_q         (ctx_q),
      .alloc_index   (alloc_index),
      .beat_index    (beat_index),
      .wcache_fill   (vs_fill_valid || gnode_fill_valid || gleaf_fill_valid),
      .slot_covered  (slot_covered),
      .slot_killed_d (slot_killed_d),
      .slot_killed_q (slot_killed_q),
      .walk_killed_q (walk_killed_q),
      .fill_q        (fill_q),
      .fill_index_q  (fill_index_q)
  );

  // Keep the kill marks of every live walk in its context
  for (genvar i = 0; i < WALK_CTX; i++) begin : g_ctx
    logic live;

    assign live = (ctx_q[i].state != CTX_IDLE);

    always_comb begin
      if (rst_n) begin
        if (live && slot_killed_q[i]) assert (ctx_q[i].killed);
        if (live && walk_killed_q[ctx_q[i].mshr]) assert (ctx_q[i].killed);
        if (live && (kills_q[i] != '0)) assert (ctx_q[i].killed);
        if (live) assert (zt_ptw_formal.walk_open_q[ctx_q[i].mshr]);

        // A live walk is nested exactly when its context pages both stages. The key compare
        // below needs this to rule out a nested walk whose retry starts in the G stage.
        if (live) begin
          assert (ctx_q[i].nested == (ctx_q[i].virt && (ctx_q[i].ctx.vsatp.mode != MODE_BARE) &&
                                      (ctx_q[i].ctx.hgatp.mode != MODE_BARE)));
        end

        for (int j = i + 1; j < WALK_CTX; j++) begin
          if (live && (ctx_q[j].state != CTX_IDLE)) assert (ctx_q[i].mshr != ctx_q[j].mshr);
        end
      end
    end
  end

  // Open reads and the registered R beat belong to contexts in READ. The context registered
  // with the beat, with its live marks, is the context itself.
  always_comb begin
    if (rst_n) begin
      assert ((zt_ptw_formal.read_open_q & ~CTX_IDS) == '0);
      for (int i = 0; i < WALK_CTX; i++) begin
        if (zt_ptw_formal.read_open_q[i]) assert (ctx_q[i].state == CTX_READ);
      end
      if (ptw_mem_arvalid) begin
        assert ((ptw_mem_ar.id >> CTX_W) == '0);
        assert (ctx_q[ptw_mem_ar.id[CTX_W-1:0]].state == CTX_READ);
        assert (!zt_ptw_formal.read_open_q[ptw_mem_ar.id]);
      end
      if (beat_valid) begin
        assert ((beat_id >> CTX_W) == '0);
        assert (ctx_q[beat_index].state == CTX_READ);
        assert (!zt_ptw_formal.read_open_q[beat_id]);
        assert (!(ptw_mem_arvalid && (ptw_mem_ar.id == beat_id)));
        assert (beat_walk == ctx_q[beat_index]);
      end
    end
  end

  // Hold every step and PMP answer in flight against a context waiting for it
  always_comb begin
    if (rst_n) begin
      if (step_valid) assert (ctx_q[step_index].state == CTX_LOOK);
      if (answer_valid) assert (ctx_q[answer_index].state == CTX_PMP);
    end
  end

  // Compare the keys of a granted step's walk as it is now, though they were registered in the
  // cycle before, so that no kill or restart in between leaves a stale key
  always_comb begin
    if (rst_n && step_grant_valid) begin
      assert (ctx_q[step_grant_index].state == CTX_STEP);
      if (vs_lookup_valid) assert (vs_compare_key == vs_key(ctx_q[step_grant_index]));
      if (g_lookup_valid) assert (g_compare_key == g_key(ctx_q[step_grant_index]));
    end
  end

  // Write no walk cache from a killed walk, up to the cycle of the write
  always_comb begin
    if (rst_n && fill_q) assert (fill_cancel || !slot_killed_d[fill_index_q]);
  end

  // Send no fillable result of a killed walk to the L2
  always_comb begin
    if (rst_n && ptw_l2_rsp.valid && walk_killed_q[ptw_l2_rsp.mshr]) begin
      assert (ptw_l2_rsp.nofill);
    end
  end

  // Reach a cancelled fill, a response of a killed walk, an address kill and a held fence
  always_comb begin
    if (rst_n) begin
      cover (fill_q && slot_killed_d[fill_index_q]);
      cover (ptw_l2_rsp.valid && walk_killed_q[ptw_l2_rsp.mshr]);
      cover (ptw_l2_rsp.valid && !ptw_l2_rsp.nofill);
      cover (fence_ptw_kill.valid && zt_fence_va_filter(fence_ptw_kill.fence) &&
             (slot_covered != '0));
      cover (ptw_fence_hold);
    end
  end

endmodule

bind zt_ptw zt_ptw_kill_formal #(
    .WALK_CTX(WALK_CTX)
) u_kill_formal (
    .clk              (clk),
    .rst_n            (rst_n),
    .l2_ptw_req       (l2_ptw_req),
    .ptw_l2_ready     (ptw_l2_ready),
    .ptw_l2_pref_ready(ptw_l2_pref_ready),
    .fence_ptw_kill   (fence_ptw_kill),
    .ptw_fence_hold   (ptw_fence_hold),
    .ptw_l2_rsp       (ptw_l2_rsp),
    .ptw_mem_arvalid  (ptw_mem_arvalid),
    .ptw_mem_ar       (ptw_mem_ar),
    .ctx_q            (ctx_q),
    .kills_q          (kills_q),
    .answer_valid     (answer_valid),
    .answer_index     (answer_index),
    .step_valid       (step_valid),
    .alloc_index      (alloc_index),
    .step_index       (step_index),
    .beat_index       (beat_index),
    .beat_valid       (beat_valid),
    .beat_id          (beat_r_q.id),
    .beat_walk        (beat_walk),
    .vs_fill_valid    (vs_fill_valid),
    .gnode_fill_valid (gnode_fill_valid),
    .gleaf_fill_valid (gleaf_fill_valid),
    .fill_cancel      (fill_cancel),
    .step_grant_valid (step_grant_valid),
    .step_grant_index (step_grant_index),
    .vs_lookup_valid  (vs_lookup_valid),
    .vs_compare_key   (vs_compare_key),
    .g_lookup_valid   (g_lookup_valid),
    .g_compare_key    (g_compare_key)
);
