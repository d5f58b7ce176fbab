// Zaragoza-TLB cluster top level

module zt_cluster
  import zt_pkg::*;
#(
    parameter int unsigned CORES = CORES_DEFAULT,
    parameter int unsigned DTLB_ENTRIES = DTLB_ENTRIES_DEFAULT,
    parameter int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    parameter int unsigned SQ_DEPTH = SQ_DEPTH_DEFAULT
) (
    input logic             clk,
    input logic             rst_n,
    input logic [CORES-1:0] core_rst_n,
    input logic [CORES-1:0] core_ret_rst_n,

    // data lookups
    input  zt_lookup_req_t [CORES-1:0][DTLB_PORTS-1:0] lsu_dtlb_req,
    output logic           [CORES-1:0][DTLB_PORTS-1:0] dtlb_lsu_ready,
    output zt_lookup_rsp_t [CORES-1:0][DTLB_PORTS-1:0] dtlb_lsu_rsp,
    output zt_miss_rsp_t   [CORES-1:0]                 dtlb_lsu_miss_rsp,

    // instruction lookups
    input  zt_lookup_req_t [CORES-1:0] ifu_itlb_req,
    output logic           [CORES-1:0] itlb_ifu_ready,
    output zt_lookup_rsp_t [CORES-1:0] itlb_ifu_rsp,
    output zt_miss_rsp_t   [CORES-1:0] itlb_ifu_miss_rsp,

    // translation context and fences
    input  zt_ctx_t       [CORES-1:0] core_tlb_ctx,
    input  zt_fence_req_t [CORES-1:0] core_fence_req,
    output logic          [CORES-1:0] fence_core_ready,
    output logic          [CORES-1:0] fence_core_done,

    // walker reads and atomics, AXI and PMP/PMA
    output logic        [CORES-1:0] ptw_mem_arvalid,
    input  logic        [CORES-1:0] mem_ptw_arready,
    output zt_axi_ar_t  [CORES-1:0] ptw_mem_ar,
    input  logic        [CORES-1:0] mem_ptw_rvalid,
    output logic        [CORES-1:0] ptw_mem_rready,
    input  zt_axi_r_t   [CORES-1:0] mem_ptw_r,
    output logic        [CORES-1:0] ptw_mem_awvalid,
    input  logic        [CORES-1:0] mem_ptw_awready,
    output zt_axi_aw_t  [CORES-1:0] ptw_mem_aw,
    output logic        [CORES-1:0] ptw_mem_wvalid,
    input  logic        [CORES-1:0] mem_ptw_wready,
    output zt_axi_w_t   [CORES-1:0] ptw_mem_w,
    input  logic        [CORES-1:0] mem_ptw_bvalid,
    output logic        [CORES-1:0] ptw_mem_bready,
    input  zt_axi_b_t   [CORES-1:0] mem_ptw_b,
    output zt_pmp_req_t [CORES-1:0] ptw_pmp_req,
    input  zt_pmp_rsp_t [CORES-1:0] pmp_ptw_rsp,

    // power controller
    input  zt_pwr_req_t [CORES-1:0] pctl_pwr_req,
    output zt_pwr_rsp_t [CORES-1:0] pwr_pctl_rsp,

    // registers
    input  zt_apb_req_t apb_hub_req,
    output zt_apb_rsp_t hub_apb_rsp
);

  // Parameter ranges
  if (CORES < CORES_MIN || CORES > CORES_MAX) begin : g_bad_cores
    $error("zt_cluster: CORES must be 1 to 8");
  end
  if (DTLB_ENTRIES < DTLB_ENTRIES_MIN || DTLB_ENTRIES > DTLB_ENTRIES_MAX) begin : g_bad_dtlb
    $error("zt_cluster: DTLB_ENTRIES must be 16 to 64");
  end
  if (WALK_CTX < WALK_CTX_MIN || WALK_CTX > WALK_CTX_MAX) begin : g_bad_walk_ctx
    $error("zt_cluster: WALK_CTX must be 2 to 8");
  end
  if (SQ_DEPTH < SQ_DEPTH_MIN || SQ_DEPTH > SQ_DEPTH_MAX) begin : g_bad_sq_depth
    $error("zt_cluster: SQ_DEPTH must be 4 to 32");
  end

  logic aon_rst_n;

  // slice to always-on, as driven by the slice and as registered here
  zt_fence_req_t [CORES-1:0] slice_hub_bcast;
  logic [CORES-1:0] slice_hub_ack;
  zt_slice_pwr_t [CORES-1:0] slice_pwr_status;
  zt_event_t [CORES-1:0] slice_perf_event;
  zt_fence_req_t [CORES-1:0] slice_hub_bcast_q;
  logic [CORES-1:0] slice_hub_ack_q;
  zt_slice_pwr_t [CORES-1:0] slice_pwr_status_q;
  zt_event_t [CORES-1:0] slice_perf_event_q;

  // always-on to slice
  logic [CORES-1:0] hub_slice_sync;
  zt_fence_req_t [CORES-1:0] hub_slice_fence;
  zt_pwr_slice_t [CORES-1:0] pwr_slice_ctl;

  // per-core reset and power
  logic [CORES-1:0] slice_rst_n;
  logic [CORES-1:0] slice_ret_rst_n;
  logic [CORES-1:0] slice_clamp;
  logic [CORES-1:0] slice_ret_hold;
  logic [CORES-1:0] slice_ports_open;
  logic [CORES-1:0] pwr_slice_clamp;
  logic [CORES-1:0] pwr_ports_open;
  logic [CORES-1:0] edge_clamp;
  logic [CORES-1:0] core_ports_open;
  zt_lookup_req_t [CORES-1:0][DTLB_PORTS-1:0] lsu_dtlb_req_open;
  logic [CORES-1:0][DTLB_PORTS-1:0] dtlb_lsu_ready_slice;
  zt_lookup_req_t [CORES-1:0] ifu_itlb_req_open;
  logic [CORES-1:0] itlb_ifu_ready_slice;
  zt_fence_req_t [CORES-1:0] core_fence_req_open;
  logic [CORES-1:0] fence_core_ready_slice;
  zt_core_state_e [CORES-1:0] pwr_hub_state;
  logic [CORES-1:0] pwr_hub_reset;
  logic [CORES-1:0] pwr_hub_commit;
  logic [CORES-1:0] pwr_hub_idle;
  logic [CORES-1:0] hub_pwr_replay_done;
  logic hub_pwr_busy;
  logic [CORES-1:0] hub_pwr_hold;
  logic [CORES-1:0] guard_hub_discard;
  logic [CORES-1:0] hub_guard_discard_clear;
  logic [CORES-1:0] guard_pwr_busy;

  // counter banks
  zt_bank_req_t [CORES-1:0] hub_perf_req;
  zt_bank_rsp_t [CORES-1:0] perf_hub_rsp;
  logic [CORES-1:0] hub_perf_overflow;
  zt_pref_cfg_t [CORES-1:0] perf_slice_pref_cfg;

  // walker port between slice and guard
  logic [CORES-1:0] ptw_guard_arvalid;
  logic [CORES-1:0] guard_ptw_arready;
  zt_axi_ar_t [CORES-1:0] ptw_guard_ar;
  logic [CORES-1:0] guard_ptw_rvalid;
  logic [CORES-1:0] ptw_guard_rready;
  zt_axi_r_t [CORES-1:0] guard_ptw_r;
  logic [CORES-1:0] ptw_guard_awvalid;
  logic [CORES-1:0] guard_ptw_awready;
  zt_axi_aw_t [CORES-1:0] ptw_guard_aw;
  logic [CORES-1:0] ptw_guard_wvalid;
  logic [CORES-1:0] guard_ptw_wready;
  zt_axi_w_t [CORES-1:0] ptw_guard_w;
  logic [CORES-1:0] guard_ptw_bvalid;
  logic [CORES-1:0] ptw_guard_bready;
  zt_axi_b_t [CORES-1:0] guard_ptw_b;
  zt_pmp_req_t [CORES-1:0] slice_pmp_req;

  zt_rst_sync u_aon_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (aon_rst_n)
  );

  for (genvar core = 0; core < CORES; core++) begin : g_core

    zt_slice_rst u_slice_rst (
        .clk            (clk),
        .rst_n          (aon_rst_n),
        .core_rst_n     (core_rst_n[core]),
        .core_ret_rst_n (core_ret_rst_n[core]),
        .slice_rst_n    (slice_rst_n[core]),
        .slice_ret_rst_n(slice_ret_rst_n[core]),
        .slice_clamp    (slice_clamp[core]),
        .slice_ret_hold (slice_ret_hold[core]),
        .slice_ports_open(slice_ports_open[core])
    );

    // Open the core's ports only out of reset and while the core is AWAKE
    assign core_ports_open[core] = slice_ports_open[core] && pwr_ports_open[core];

    // Gate the core's requests and readies
    always_comb begin
      lsu_dtlb_req_open[core] = lsu_dtlb_req[core];
      for (int port = 0; port < DTLB_PORTS; port++) begin
        lsu_dtlb_req_open[core][port].valid = lsu_dtlb_req[core][port].valid && core_ports_open[core];
      end
      ifu_itlb_req_open[core] = ifu_itlb_req[core];
      ifu_itlb_req_open[core].valid = ifu_itlb_req[core].valid && core_ports_open[core];
      core_fence_req_open[core] = core_fence_req[core];
      core_fence_req_open[core].valid = core_fence_req[core].valid && core_ports_open[core];
    end

    assign dtlb_lsu_ready[core] = core_ports_open[core] ? dtlb_lsu_ready_slice[core] : '0;
    assign itlb_ifu_ready[core] = itlb_ifu_ready_slice[core] && core_ports_open[core];
    assign fence_core_ready[core] = fence_core_ready_slice[core] && core_ports_open[core];

    zt_slice #(
        .DTLB_ENTRIES(DTLB_ENTRIES),
        .WALK_CTX    (WALK_CTX)
    ) u_slice (
        .clk              (clk),
        .rst_n            (slice_rst_n[core]),
        .ret_rst_n        (slice_ret_rst_n[core]),
        .ret_hold         (slice_ret_hold[core]),
        .lsu_dtlb_req     (lsu_dtlb_req_open[core]),
        .dtlb_lsu_ready   (dtlb_lsu_ready_slice[core]),
        .dtlb_lsu_rsp     (dtlb_lsu_rsp[core]),
        .dtlb_lsu_miss_rsp(dtlb_lsu_miss_rsp[core]),
        .ifu_itlb_req     (ifu_itlb_req_open[core]),
        .itlb_ifu_ready   (itlb_ifu_ready_slice[core]),
        .itlb_ifu_rsp     (itlb_ifu_rsp[core]),
        .itlb_ifu_miss_rsp(itlb_ifu_miss_rsp[core]),
        .core_tlb_ctx     (core_tlb_ctx[core]),
        .core_fence_req   (core_fence_req_open[core]),
        .fence_core_ready (fence_core_ready_slice[core]),
        .fence_core_done  (fence_core_done[core]),
        .slice_hub_bcast  (slice_hub_bcast[core]),
        .hub_slice_sync   (hub_slice_sync[core]),
        .hub_slice_fence  (hub_slice_fence[core]),
        .slice_hub_ack    (slice_hub_ack[core]),
        .pwr_slice_ctl    (pwr_slice_ctl[core]),
        .slice_pwr_status (slice_pwr_status[core]),
        .perf_slice_pref_cfg(perf_slice_pref_cfg[core]),
        .slice_perf_event (slice_perf_event[core]),
        .ptw_mem_arvalid  (ptw_guard_arvalid[core]),
        .mem_ptw_arready  (guard_ptw_arready[core]),
        .ptw_mem_ar       (ptw_guard_ar[core]),
        .mem_ptw_rvalid   (guard_ptw_rvalid[core]),
        .ptw_mem_rready   (ptw_guard_rready[core]),
        .mem_ptw_r        (guard_ptw_r[core]),
        .ptw_mem_awvalid  (ptw_guard_awvalid[core]),
        .mem_ptw_awready  (guard_ptw_awready[core]),
        .ptw_mem_aw       (ptw_guard_aw[core]),
        .ptw_mem_wvalid   (ptw_guard_wvalid[core]),
        .mem_ptw_wready   (guard_ptw_wready[core]),
        .ptw_mem_w        (ptw_guard_w[core]),
        .mem_ptw_bvalid   (guard_ptw_bvalid[core]),
        .ptw_mem_bready   (ptw_guard_bready[core]),
        .mem_ptw_b        (guard_ptw_b[core]),
        .ptw_pmp_req      (slice_pmp_req[core]),
        .pmp_ptw_rsp      (pmp_ptw_rsp[core])
    );

    // Clamp in reset and while the power agent holds the core asleep
    assign edge_clamp[core] = slice_clamp[core] || pwr_slice_clamp[core];

    // Clamp and register slice outputs at the always-on edge
    always_ff @(posedge clk or negedge aon_rst_n) begin
      if (!aon_rst_n) begin
        slice_hub_bcast_q[core] <= '0;
        slice_hub_ack_q[core] <= 1'b0;
        slice_pwr_status_q[core] <= '0;
        slice_perf_event_q[core] <= '0;
      end else begin
        slice_hub_bcast_q[core] <= edge_clamp[core] ? '0 : slice_hub_bcast[core];
        slice_hub_ack_q[core] <= slice_hub_ack[core] && !edge_clamp[core];
        slice_pwr_status_q[core] <= edge_clamp[core] ? '0 : slice_pwr_status[core];
        slice_perf_event_q[core] <= edge_clamp[core] ? '0 : slice_perf_event[core];
      end
    end

    assign ptw_pmp_req[core] = edge_clamp[core] ? '0 : slice_pmp_req[core];

    zt_axi_guard u_axi_guard (
        .clk              (clk),
        .rst_n            (aon_rst_n),
        .slice_clamp      (edge_clamp[core]),
        .ptw_guard_arvalid(ptw_guard_arvalid[core]),
        .guard_ptw_arready(guard_ptw_arready[core]),
        .ptw_guard_ar     (ptw_guard_ar[core]),
        .guard_ptw_rvalid (guard_ptw_rvalid[core]),
        .ptw_guard_rready (ptw_guard_rready[core]),
        .guard_ptw_r      (guard_ptw_r[core]),
        .ptw_guard_awvalid(ptw_guard_awvalid[core]),
        .guard_ptw_awready(guard_ptw_awready[core]),
        .ptw_guard_aw     (ptw_guard_aw[core]),
        .ptw_guard_wvalid (ptw_guard_wvalid[core]),
        .guard_ptw_wready (guard_ptw_wready[core]),
        .ptw_guard_w      (ptw_guard_w[core]),
        .guard_ptw_bvalid (guard_ptw_bvalid[core]),
        .ptw_guard_bready (ptw_guard_bready[core]),
        .guard_ptw_b      (guard_ptw_b[core]),
        .guard_mem_arvalid(ptw_mem_arvalid[core]),
        .mem_guard_arready(mem_ptw_arready[core]),
        .guard_mem_ar     (ptw_mem_ar[core]),
        .mem_guard_rvalid (mem_ptw_rvalid[core]),
        .guard_mem_rready (ptw_mem_rready[core]),
        .mem_guard_r      (mem_ptw_r[core]),
        .guard_mem_awvalid(ptw_mem_awvalid[core]),
        .mem_guard_awready(mem_ptw_awready[core]),
        .guard_mem_aw     (ptw_mem_aw[core]),
        .guard_mem_wvalid (ptw_mem_wvalid[core]),
        .mem_guard_wready (mem_ptw_wready[core]),
        .guard_mem_w      (ptw_mem_w[core]),
        .mem_guard_bvalid (mem_ptw_bvalid[core]),
        .guard_mem_bready (ptw_mem_bready[core]),
        .mem_guard_b      (mem_ptw_b[core]),
        .guard_discard    (guard_hub_discard[core]),
        .discard_clear    (hub_guard_discard_clear[core]),
        .guard_pwr_busy   (guard_pwr_busy[core])
    );

    zt_perf u_perf (
        .clk                (clk),
        .rst_n              (aon_rst_n),
        .slice_perf_event   (slice_perf_event_q[core]),
        .hub_perf_overflow  (hub_perf_overflow[core]),
        .hub_perf_req       (hub_perf_req[core]),
        .perf_hub_rsp       (perf_hub_rsp[core]),
        .perf_slice_pref_cfg(perf_slice_pref_cfg[core])
    );

    zt_pwr u_pwr (
        .clk                (clk),
        .rst_n              (aon_rst_n),
        .pctl_pwr_req       (pctl_pwr_req[core]),
        .pwr_pctl_rsp       (pwr_pctl_rsp[core]),
        .rst_pwr_reset      (slice_clamp[core]),
        .rst_pwr_ret_reset  (!slice_ret_rst_n[core]),
        .rst_pwr_closing    (!slice_ports_open[core]),
        .slice_pwr_status   (slice_pwr_status_q[core]),
        .pwr_slice_ctl      (pwr_slice_ctl[core]),
        .pwr_slice_clamp    (pwr_slice_clamp[core]),
        .pwr_ports_open     (pwr_ports_open[core]),
        .pwr_hub_state      (pwr_hub_state[core]),
        .pwr_hub_reset      (pwr_hub_reset[core]),
        .pwr_hub_commit     (pwr_hub_commit[core]),
        .pwr_hub_idle       (pwr_hub_idle[core]),
        .hub_pwr_busy       (hub_pwr_busy),
        .hub_pwr_replay_done(hub_pwr_replay_done[core]),
        .hub_pwr_hold       (hub_pwr_hold[core]),
        .guard_pwr_busy     (guard_pwr_busy[core])
    );

  end

  zt_hub #(
      .CORES       (CORES),
      .SQ_DEPTH    (SQ_DEPTH),
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .WALK_CTX    (WALK_CTX)
  ) u_hub (
      .clk                    (clk),
      .rst_n                  (aon_rst_n),
      .slice_hub_bcast        (slice_hub_bcast_q),
      .hub_slice_sync         (hub_slice_sync),
      .hub_slice_fence        (hub_slice_fence),
      .slice_hub_ack          (slice_hub_ack_q),
      .pwr_hub_state          (pwr_hub_state),
      .pwr_hub_reset          (pwr_hub_reset),
      .pwr_hub_commit         (pwr_hub_commit),
      .hub_pwr_replay_done    (hub_pwr_replay_done),
      .hub_pwr_busy           (hub_pwr_busy),
      .hub_pwr_hold           (hub_pwr_hold),
      .hub_perf_overflow      (hub_perf_overflow),
      .slice_hub_idle         (pwr_hub_idle),
      .guard_hub_discard      (guard_hub_discard),
      .hub_guard_discard_clear(hub_guard_discard_clear),
      .apb_hub_req            (apb_hub_req),
      .hub_apb_rsp            (hub_apb_rsp),
      .hub_perf_req           (hub_perf_req),
      .perf_hub_rsp           (perf_hub_rsp)
  );

endmodule
