// Formal harness of the walker for the walk-kill rule

module zt_ptw_formal
  import zt_pkg::*;
#(
    parameter int unsigned WALK_CTX = 2,
    parameter int unsigned MSHR_USED_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input zt_walk_req_t     l2_ptw_req,
    input zt_walk_promote_t l2_ptw_promote,
    input logic [L2_MSHRS-1:0] l2_ptw_kill,
    input zt_fence_req_t    fence_ptw_kill,
    input zt_fence_req_t    fence_ptw_probe,
    input zt_pmp_rsp_t      pmp_ptw_rsp,
    input logic             mem_ptw_arready,
    input logic             mem_ptw_rvalid,
    input zt_axi_r_t        mem_ptw_r
);

  localparam int unsigned IDS = 2 ** AXI_ID_W;
  localparam int unsigned MSHRS = 2 ** MSHR_W;
  localparam int unsigned NARROW_VPN_W = 27;
  localparam int unsigned NARROW_PPN_W = 6;
  localparam int unsigned NARROW_ID_W = 2;
  localparam int unsigned PTE_PPN_LSB = 10;
  localparam int unsigned PTE_N = 63;

  logic             ptw_l2_ready;
  logic             ptw_l2_pref_ready;
  zt_walk_rsp_t     ptw_l2_rsp;
  zt_pmp_req_t      ptw_pmp_req;
  logic             ptw_mem_arvalid;
  zt_axi_ar_t       ptw_mem_ar;
  logic             ptw_mem_rready;
  logic             ptw_mem_awvalid;
  zt_axi_aw_t       ptw_mem_aw;
  logic             ptw_mem_wvalid;
  zt_axi_w_t        ptw_mem_w;
  logic             ptw_mem_bready;
  logic             ptw_event_atomic;
  logic [MISMATCH_COUNT_W-1:0] ptw_event_atomic_mismatch;
  logic             ptw_idle;
  logic             ptw_event_demand_walk;
  logic             ptw_event_prefetch_walk;
  logic             ptw_event_demand_read;
  logic             ptw_event_prefetch_read;
  logic             ptw_event_killed;
  logic             ptw_fence_hold;

  logic [IDS-1:0] read_open_q;
  logic [MSHRS-1:0] walk_open_q;
  logic pmp_pending_q;
  logic req_accept;
  logic probe_q;
  logic probe_before_q;
  logic hold_q;
  zt_fence_t probe_fence_q;
  logic started_q = 1'b0;

  zt_ptw #(
      .WALK_CTX(WALK_CTX)
  ) u_ptw (
      .clk                    (clk),
      .rst_n                  (rst_n),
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
      .ptw_mem_arvalid        (ptw_mem_arvalid),
      .mem_ptw_arready        (mem_ptw_arready),
      .ptw_mem_ar             (ptw_mem_ar),
      .mem_ptw_rvalid         (mem_ptw_rvalid),
      .ptw_mem_rready         (ptw_mem_rready),
      .mem_ptw_r              (mem_ptw_r),
      .ptw_mem_awvalid        (ptw_mem_awvalid),
      .mem_ptw_awready        (1'b1),
      .ptw_mem_aw             (ptw_mem_aw),
      .ptw_mem_wvalid         (ptw_mem_wvalid),
      .mem_ptw_wready         (1'b1),
      .ptw_mem_w              (ptw_mem_w),
      .mem_ptw_bvalid         (1'b0),
      .ptw_mem_bready         (ptw_mem_bready),
      .mem_ptw_b              ('0),
      .ptw_idle               (ptw_idle),
      .ptw_event_demand_walk  (ptw_event_demand_walk),
      .ptw_event_prefetch_walk(ptw_event_prefetch_walk),
      .ptw_event_demand_read  (ptw_event_demand_read),
      .ptw_event_prefetch_read(ptw_event_prefetch_read),
      .ptw_event_killed       (ptw_event_killed),
      .ptw_event_atomic       (ptw_event_atomic),
      .ptw_event_atomic_mismatch(ptw_event_atomic_mismatch)
  );

  assign req_accept = l2_ptw_req.valid &&
      (l2_ptw_req.prefetch ? ptw_l2_pref_ready : ptw_l2_ready);

  // Track open reads by ID, open walks by MSHR and the PMP check
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      read_open_q <= '0;
      walk_open_q <= '0;
      pmp_pending_q <= 1'b0;
    end else begin
      if (ptw_mem_arvalid && mem_ptw_arready) read_open_q[ptw_mem_ar.id] <= 1'b1;
      if (mem_ptw_rvalid) read_open_q[mem_ptw_r.id] <= 1'b0;
      if (req_accept) walk_open_q[l2_ptw_req.mshr] <= 1'b1;
      if (ptw_l2_rsp.valid) walk_open_q[ptw_l2_rsp.mshr] <= 1'b0;
      pmp_pending_q <= ptw_pmp_req.valid;
    end
  end

  // Keep the last two probes and the hold they saw
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_q <= 1'b0;
      probe_before_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      probe_q <= fence_ptw_probe.valid;
      probe_before_q <= probe_q;
      hold_q <= ptw_fence_hold;
    end
    probe_fence_q <= fence_ptw_probe.fence;
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == started_q);
  end

  // Drain releases (l2_ptw_kill) stay free. The walker acts on them for prefetch walks only, so
  // every release pattern of the L2 is among the inputs.

  // Give each walk its own MSHR, from a few of them
  always_comb begin
    if (l2_ptw_req.valid) begin
      assume (!walk_open_q[l2_ptw_req.mshr]);
      assume ((l2_ptw_req.mshr >> MSHR_USED_W) == '0);
    end
    if (l2_ptw_promote.valid) assume (walk_open_q[l2_ptw_promote.mshr]);
  end

  // Sequence probe and kill as the fence unit does. The probe shows one fence from its grant
  // through its check, and the kill follows in the cycle after the last check, which saw no
  // hold. The flush of a wake comes from an idle engine, without a probe.
  always_comb begin
    if (fence_ptw_probe.valid) assume (fence_ptw_probe.fence.kind != FENCE_FLUSH_ALL);
    if (probe_q && fence_ptw_probe.valid) assume (fence_ptw_probe.fence == probe_fence_q);
    if (probe_q && !fence_ptw_probe.valid) assume (fence_ptw_kill.valid);
    if (fence_ptw_kill.valid && (fence_ptw_kill.fence.kind == FENCE_FLUSH_ALL)) assume (!probe_q);
    if (fence_ptw_kill.valid && (fence_ptw_kill.fence.kind != FENCE_FLUSH_ALL)) begin
      assume (probe_q && probe_before_q && !hold_q);
      assume (fence_ptw_kill.fence == probe_fence_q);
      assume (!fence_ptw_probe.valid);
    end
  end

  // Narrow the data that the rule does not depend on, to keep the solver fast: table roots,
  // PTE PPNs and VPNs keep their low bits only, and ASIDs and VMIDs take four values. N stays
  // free, so that walks can end in 64 KiB leaves.
  always_comb begin
    if (l2_ptw_req.valid) begin
      assume ((l2_ptw_req.vpn >> NARROW_VPN_W) == '0);
      assume ((l2_ptw_req.ctx.satp.ppn >> NARROW_PPN_W) == '0);
      assume ((l2_ptw_req.ctx.vsatp.ppn >> NARROW_PPN_W) == '0);
      assume ((l2_ptw_req.ctx.hgatp.ppn >> NARROW_PPN_W) == '0);
      assume ((l2_ptw_req.ctx.satp.asid >> NARROW_ID_W) == '0);
      assume ((l2_ptw_req.ctx.vsatp.asid >> NARROW_ID_W) == '0);
      assume ((l2_ptw_req.ctx.hgatp.vmid >> NARROW_ID_W) == '0);
    end

    // The rules proved here are those of walks without hardware A/D update
    if (l2_ptw_req.valid) begin
      assume (!l2_ptw_req.ctx.menv_adue && !l2_ptw_req.ctx.henv_adue);
      assume ((l2_ptw_req.access == '0) && !l2_ptw_req.resent);
    end
    if (l2_ptw_promote.valid) assume (l2_ptw_promote.promote && (l2_ptw_promote.access == '0));
    if (mem_ptw_rvalid) assume ((mem_ptw_r.data[PTE_N-1:0] >> (PTE_PPN_LSB + NARROW_PPN_W)) == '0);
  end

  // Without hardware update no walk leaves the states of a read, and nothing of an update is
  // ever set. The induction needs this, because it starts from any state that the assertions
  // allow.
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < WALK_CTX; i++) begin
        assert (u_ptw.ctx_q[i].state <= zt_ptw_pkg::CTX_DONE);
        assert (!u_ptw.ctx_q[i].ctx.menv_adue && !u_ptw.ctx_q[i].ctx.henv_adue);
        assert ((u_ptw.ctx_q[i].access == '0) && !u_ptw.ctx_q[i].decided &&
                !u_ptw.ctx_q[i].g_write);
        assert ((u_ptw.ctx_q[i].update_failed == '0) && (u_ptw.ctx_q[i].update_fault == '0));
      end
      assert (!u_ptw.u_atomic.beat_atomic_q && !u_ptw.u_atomic.b_valid_q);
      assert (!u_ptw.u_issue.write_check_valid_q && !u_ptw.u_issue.write_answer_valid_q);
      assert (!u_ptw.u_atomic.awvalid_q && !u_ptw.u_atomic.wvalid_q);
    end
  end

  // Answer the PMP check in the next cycle, and only then
  always_comb begin
    assume (pmp_ptw_rsp.valid == pmp_pending_q);
  end

  // Return single beats of open reads, while ready
  always_comb begin
    if (mem_ptw_rvalid) begin
      assume (read_open_q[mem_ptw_r.id]);
      assume (ptw_mem_rready);
      assume (mem_ptw_r.last);
    end
  end

endmodule
