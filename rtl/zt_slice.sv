// Zaragoza-TLB per-core translation slice

module zt_slice
  import zt_pkg::*;
#(
    parameter int unsigned DTLB_ENTRIES = DTLB_ENTRIES_DEFAULT,
    parameter int unsigned WALK_CTX = WALK_CTX_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic ret_rst_n,
    input logic ret_hold,

    // core side
    input  zt_lookup_req_t [DTLB_PORTS-1:0] lsu_dtlb_req,
    output logic           [DTLB_PORTS-1:0] dtlb_lsu_ready,
    output zt_lookup_rsp_t [DTLB_PORTS-1:0] dtlb_lsu_rsp,
    output zt_miss_rsp_t                    dtlb_lsu_miss_rsp,
    input  zt_lookup_req_t                  ifu_itlb_req,
    output logic                            itlb_ifu_ready,
    output zt_lookup_rsp_t                  itlb_ifu_rsp,
    output zt_miss_rsp_t                    itlb_ifu_miss_rsp,
    input  zt_ctx_t                         core_tlb_ctx,
    input  zt_fence_req_t                   core_fence_req,
    output logic                            fence_core_ready,
    output logic                            fence_core_done,

    // always-on region
    output zt_fence_req_t slice_hub_bcast,
    input  logic          hub_slice_sync,
    input  zt_fence_req_t hub_slice_fence,
    output logic          slice_hub_ack,
    input  zt_pwr_slice_t pwr_slice_ctl,
    output zt_slice_pwr_t slice_pwr_status,
    output zt_event_t     slice_perf_event,
    input  zt_pref_cfg_t  perf_slice_pref_cfg,

    // walker reads and atomics
    output logic        ptw_mem_arvalid,
    input  logic        mem_ptw_arready,
    output zt_axi_ar_t  ptw_mem_ar,
    input  logic        mem_ptw_rvalid,
    output logic        ptw_mem_rready,
    input  zt_axi_r_t   mem_ptw_r,
    output logic        ptw_mem_awvalid,
    input  logic        mem_ptw_awready,
    output zt_axi_aw_t  ptw_mem_aw,
    output logic        ptw_mem_wvalid,
    input  logic        mem_ptw_wready,
    output zt_axi_w_t   ptw_mem_w,
    input  logic        mem_ptw_bvalid,
    output logic        ptw_mem_bready,
    input  zt_axi_b_t   mem_ptw_b,
    output zt_pmp_req_t ptw_pmp_req,
    input  zt_pmp_rsp_t pmp_ptw_rsp
);

  // L1 to L2
  zt_l2_req_t dtlb_l2_req;
  logic l2_dtlb_ready;
  zt_l2_rsp_t l2_dtlb_rsp;
  zt_l2_req_t itlb_l2_req;
  logic l2_itlb_ready;
  zt_l2_rsp_t l2_itlb_rsp;
  logic [ITLB_MQ_DEPTH-1:0] itlb_l2_merge;

  // L2 to walker
  zt_walk_req_t l2_ptw_req;
  logic ptw_l2_ready;
  logic ptw_l2_pref_ready;
  zt_walk_promote_t l2_ptw_promote;
  logic [L2_MSHRS-1:0] l2_ptw_kill;
  zt_walk_rsp_t ptw_l2_rsp;

  // prefetcher
  zt_pref_req_t pref_l2_req;
  logic l2_pref_ready;
  zt_pref_train_t l2_pref_train;
  logic [1:0] pref_throttle;

  // power agent and counter bank, registered at the slice edge
  zt_pwr_slice_t pwr_ctl_q;
  logic pwr_pref_cancel;
  zt_pref_cfg_t pref_cfg;

  // fence unit
  zt_l1_fence_t fence_l1_req;
  logic fence_l1_open;
  zt_l2_fence_req_t fence_l2_req;
  logic l2_fence_ready;
  zt_fence_req_t fence_ptw_kill;
  zt_fence_req_t fence_ptw_probe;
  logic ptw_fence_hold;

  // idle and events
  logic dtlb_idle;
  logic itlb_idle;
  logic l2_idle;
  logic ptw_idle;
  logic fence_idle;
  logic fence_bcast_pending;
  logic fence_woken;
  zt_slice_pwr_t slice_pwr_status_d;
  logic dtlb_event_miss;
  logic itlb_event_miss;
  logic l2_event_miss;
  logic ptw_event_demand_walk;
  logic ptw_event_prefetch_walk;
  logic ptw_event_demand_read;
  logic ptw_event_prefetch_read;
  logic ptw_event_killed;
  logic ptw_event_atomic;
  logic [MISMATCH_COUNT_W-1:0] ptw_event_atomic_mismatch;
  logic fence_event_done;
  zt_event_t slice_event_d;

  // Register the power agent and counter bank inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_ctl_q <= '0;
      pref_cfg  <= '0;
    end else begin
      pwr_ctl_q <= pwr_slice_ctl;
      pref_cfg  <= perf_slice_pref_cfg;
    end
  end

  // Cancel queued prefetch work while the slice drains, and release prefetch MSHRs in the L2
  assign pwr_pref_cancel = pwr_ctl_q.drain;

  zt_dtlb #(
      .ENTRIES(DTLB_ENTRIES)
  ) u_dtlb (
      .clk              (clk),
      .rst_n            (rst_n),
      .ret_rst_n        (ret_rst_n),
      .ret_hold         (ret_hold),
      .ports_open       (fence_l1_open),
      .core_dtlb_ctx    (core_tlb_ctx),
      .lsu_dtlb_req     (lsu_dtlb_req),
      .dtlb_lsu_ready   (dtlb_lsu_ready),
      .dtlb_lsu_rsp     (dtlb_lsu_rsp),
      .dtlb_lsu_miss_rsp(dtlb_lsu_miss_rsp),
      .dtlb_l2_req      (dtlb_l2_req),
      .l2_dtlb_ready    (l2_dtlb_ready),
      .l2_dtlb_rsp      (l2_dtlb_rsp),
      .fence_dtlb_req   (fence_l1_req),
      .dtlb_idle        (dtlb_idle),
      .dtlb_event_miss  (dtlb_event_miss)
  );

  zt_itlb u_itlb (
      .clk              (clk),
      .rst_n            (rst_n),
      .ret_rst_n        (ret_rst_n),
      .ret_hold         (ret_hold),
      .ports_open       (fence_l1_open),
      .core_itlb_ctx    (core_tlb_ctx),
      .ifu_itlb_req     (ifu_itlb_req),
      .itlb_ifu_ready   (itlb_ifu_ready),
      .itlb_ifu_rsp     (itlb_ifu_rsp),
      .itlb_ifu_miss_rsp(itlb_ifu_miss_rsp),
      .itlb_l2_req      (itlb_l2_req),
      .l2_itlb_ready    (l2_itlb_ready),
      .l2_itlb_rsp      (l2_itlb_rsp),
      .itlb_l2_merge    (itlb_l2_merge),
      .fence_itlb_req   (fence_l1_req),
      .itlb_idle        (itlb_idle),
      .itlb_event_miss  (itlb_event_miss)
  );

  zt_l2tlb u_l2tlb (
      .clk              (clk),
      .rst_n            (rst_n),
      .dtlb_l2_req      (dtlb_l2_req),
      .l2_dtlb_ready    (l2_dtlb_ready),
      .l2_dtlb_rsp      (l2_dtlb_rsp),
      .itlb_l2_req      (itlb_l2_req),
      .l2_itlb_ready    (l2_itlb_ready),
      .l2_itlb_rsp      (l2_itlb_rsp),
      .itlb_l2_merge    (itlb_l2_merge),
      .pref_l2_req      (pref_l2_req),
      .l2_pref_ready    (l2_pref_ready),
      .l2_pref_train    (l2_pref_train),
      .l2_ptw_req       (l2_ptw_req),
      .ptw_l2_ready     (ptw_l2_ready),
      .ptw_l2_pref_ready(ptw_l2_pref_ready),
      .l2_ptw_promote   (l2_ptw_promote),
      .l2_ptw_kill      (l2_ptw_kill),
      .ptw_l2_rsp       (ptw_l2_rsp),
      .pwr_l2_drain     (pwr_ctl_q.drain),
      .fence_l2_req     (fence_l2_req),
      .l2_fence_ready   (l2_fence_ready),
      .l2_idle          (l2_idle),
      .l2_event_miss    (l2_event_miss)
  );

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
      .mem_ptw_awready        (mem_ptw_awready),
      .ptw_mem_aw             (ptw_mem_aw),
      .ptw_mem_wvalid         (ptw_mem_wvalid),
      .mem_ptw_wready         (mem_ptw_wready),
      .ptw_mem_w              (ptw_mem_w),
      .mem_ptw_bvalid         (mem_ptw_bvalid),
      .ptw_mem_bready         (ptw_mem_bready),
      .mem_ptw_b              (mem_ptw_b),
      .ptw_idle               (ptw_idle),
      .ptw_event_demand_walk  (ptw_event_demand_walk),
      .ptw_event_prefetch_walk(ptw_event_prefetch_walk),
      .ptw_event_demand_read  (ptw_event_demand_read),
      .ptw_event_prefetch_read(ptw_event_prefetch_read),
      .ptw_event_killed       (ptw_event_killed),
      .ptw_event_atomic       (ptw_event_atomic),
      .ptw_event_atomic_mismatch(ptw_event_atomic_mismatch)
  );

  zt_fence u_fence (
      .clk                (clk),
      .rst_n              (rst_n),
      .pwr_fence_wake_ret (pwr_ctl_q.wake_ret),
      .pwr_fence_wake_off (pwr_ctl_q.wake_off),
      .core_fence_req     (core_fence_req),
      .fence_core_ready   (fence_core_ready),
      .fence_core_done    (fence_core_done),
      .fence_hub_bcast    (slice_hub_bcast),
      .hub_fence_sync     (hub_slice_sync),
      .hub_fence_req      (hub_slice_fence),
      .fence_hub_ack      (slice_hub_ack),
      .fence_l1_req       (fence_l1_req),
      .fence_l1_open      (fence_l1_open),
      .fence_l2_req       (fence_l2_req),
      .l2_fence_ready     (l2_fence_ready),
      .fence_ptw_kill     (fence_ptw_kill),
      .fence_ptw_probe    (fence_ptw_probe),
      .ptw_fence_hold     (ptw_fence_hold),
      .fence_idle         (fence_idle),
      .fence_bcast_pending(fence_bcast_pending),
      .fence_woken        (fence_woken),
      .fence_event_done   (fence_event_done)
  );

  zt_pref #(
      .WALK_CTX(WALK_CTX)
  ) u_pref (
      .clk            (clk),
      .rst_n          (rst_n),
      .pref_cfg       (pref_cfg),
      .pwr_pref_cancel(pwr_pref_cancel),
      .core_pref_ctx  (core_tlb_ctx),
      .l2_pref_train  (l2_pref_train),
      .pref_l2_req    (pref_l2_req),
      .l2_pref_ready  (l2_pref_ready),
      .fence_ptw_kill (fence_ptw_kill),
      .ptw_mem_arvalid(ptw_mem_arvalid),
      .mem_ptw_arready(mem_ptw_arready),
      .ptw_mem_awvalid(ptw_mem_awvalid),
      .mem_ptw_awready(mem_ptw_awready),
      .mem_ptw_rvalid (mem_ptw_rvalid),
      .ptw_mem_rready (ptw_mem_rready),
      .pref_throttle  (pref_throttle)
  );

  // Report closed, woken, idle and broadcast pending through one register with the number of
  // the request, so that closed never reaches the power agent ahead of a broadcast taken before
  // the drain. The cluster closes the ports in the cycle drain reaches this port, so every
  // transfer taken before the close is in the flags one cycle later. A wake pulse clears woken
  // in its own cycle, because it renumbers the report.
  always_comb begin
    slice_pwr_status_d.closed = pwr_ctl_q.drain;
    slice_pwr_status_d.woken = fence_woken && !(pwr_ctl_q.wake_ret || pwr_ctl_q.wake_off);
    slice_pwr_status_d.seq = pwr_ctl_q.seq;
    slice_pwr_status_d.idle = dtlb_idle && itlb_idle && l2_idle && ptw_idle && fence_idle;
    slice_pwr_status_d.bcast_pending = fence_bcast_pending;
  end

  // Register status and events toward the always-on region
  always_comb begin
    slice_event_d = '0;
    slice_event_d.l1d_miss = dtlb_event_miss;
    slice_event_d.l1i_miss = itlb_event_miss;
    slice_event_d.l2_miss = l2_event_miss;
    slice_event_d.demand_walk = ptw_event_demand_walk;
    slice_event_d.prefetch_walk = ptw_event_prefetch_walk;
    slice_event_d.demand_read = ptw_event_demand_read;
    slice_event_d.prefetch_read = ptw_event_prefetch_read;
    slice_event_d.fence_done = fence_event_done;
    slice_event_d.walk_killed = ptw_event_killed;
    slice_event_d.throttle = pref_throttle;
    slice_event_d.atomic = ptw_event_atomic;
    slice_event_d.atomic_mismatch = ptw_event_atomic_mismatch;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_perf_event <= '0;
      slice_pwr_status <= '0;
    end else begin
      slice_perf_event <= slice_event_d;
      slice_pwr_status <= slice_pwr_status_d;
    end
  end

endmodule
