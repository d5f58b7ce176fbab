// Shootdown hub

module zt_hub
  import zt_pkg::*;
#(
    parameter int unsigned CORES = CORES_DEFAULT,
    parameter int unsigned SQ_DEPTH = SQ_DEPTH_DEFAULT,
    parameter int unsigned DTLB_ENTRIES = DTLB_ENTRIES_DEFAULT,
    parameter int unsigned WALK_CTX = WALK_CTX_DEFAULT
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  zt_fence_req_t  [CORES-1:0] slice_hub_bcast,
    output logic           [CORES-1:0] hub_slice_sync,
    output zt_fence_req_t  [CORES-1:0] hub_slice_fence,
    input  logic           [CORES-1:0] slice_hub_ack,
    input  zt_core_state_e [CORES-1:0] pwr_hub_state,
    input  logic           [CORES-1:0] pwr_hub_reset,
    input  logic           [CORES-1:0] pwr_hub_commit,
    output logic           [CORES-1:0] hub_pwr_replay_done,
    output logic                       hub_pwr_busy,
    output logic           [CORES-1:0] hub_pwr_hold,
    output logic           [CORES-1:0] hub_perf_overflow,
    input  logic           [CORES-1:0] slice_hub_idle,
    input  logic           [CORES-1:0] guard_hub_discard,
    output logic           [CORES-1:0] hub_guard_discard_clear,
    input  zt_apb_req_t                apb_hub_req,
    output zt_apb_rsp_t                hub_apb_rsp,
    output zt_bank_req_t   [CORES-1:0] hub_perf_req,
    input  zt_bank_rsp_t   [CORES-1:0] perf_hub_rsp
);

  localparam int unsigned CORE_W = (CORES > 1) ? $clog2(CORES) : 1;
  localparam int unsigned SQ_COUNT_W = $clog2(SQ_DEPTH + 1);
  localparam int unsigned OVERFLOW_W = 8;

  typedef logic [CORE_W-1:0] core_id_t;

  // per-core state
  logic [CORES-1:0] core_request;
  zt_fence_t [CORES-1:0] core_request_fence;
  logic [CORES-1:0] core_asleep;
  logic [CORES-1:0] core_ack_open_d;
  logic [CORES-1:0] core_ack_open_q;
  logic [CORES-1:0][SQ_COUNT_W-1:0] core_sq_count;
  logic [CORES-1:0] core_sq_marker;
  logic [CORES-1:0][OVERFLOW_W-1:0] core_overflow_count;
  logic [CORES-1:0] core_grant;
  logic [CORES-1:0] core_sync;

  // broadcast in service
  logic busy_q;
  logic busy_d;
  logic orphan_q;
  logic orphan_d;
  core_id_t issuer_q;
  core_id_t issuer_d;
  zt_fence_t service_fence;
  logic service_start;
  logic service_finish;
  logic [CORES-1:0] request_upper;
  logic [CORES-1:0] request_pick;
  logic [CORES-1:0] issuer_select_d;
  logic [CORES-1:0] issuer_select_q;

  // Pick the next issuer round-robin after the last one served
  always_comb begin
    for (int unsigned core = 0; core < CORES; core++) begin
      request_upper[core] = core_request[core] && (core > 32'(issuer_q));
    end
    request_pick = (|request_upper) ? request_upper : core_request;
    issuer_d = issuer_q;
    for (int core = CORES - 1; core >= 0; core--) begin
      if (request_pick[core]) issuer_d = core_id_t'(core);
    end
  end

  // Start nothing in a cycle in which a power agent commits a change of state
  assign service_start = !busy_q && (|core_request) && !(|pwr_hub_commit);

  // Decode the issuer over the cores that exist
  // The issuer number is wider than the core count needs at one core and at counts that are not
  // a power of two, so each per-core array is read and written through these selects.
  always_comb begin
    for (int unsigned core = 0; core < CORES; core++) begin
      issuer_select_d[core] = (32'(issuer_d) == core);
      issuer_select_q[core] = (32'(issuer_q) == core);
    end
  end

  always_comb begin
    core_grant = '0;
    service_fence = '0;
    for (int unsigned core = 0; core < CORES; core++) begin
      if (service_start && issuer_select_d[core]) core_grant[core] = 1'b1;
      if (issuer_select_d[core]) service_fence = core_request_fence[core];
    end
  end

  // Finish when every acknowledgment is in, without sync done to an issuer reset meanwhile
  assign service_finish = busy_q && !(|core_ack_open_d);
  assign orphan_d = service_start ? 1'b0 :
      (orphan_q || (busy_q && (|(core_asleep & issuer_select_q))));
  assign busy_d = service_start || (busy_q && !service_finish);

  always_comb begin
    core_sync = '0;
    if (service_finish && !orphan_d) core_sync = issuer_select_q;
  end

  // Hold a core out of AWAKE while a broadcast it issued before its reset is still in service
  always_comb begin
    hub_pwr_hold = '0;
    if (busy_q && orphan_q) hub_pwr_hold = issuer_select_q;
  end

  assign hub_pwr_busy = busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      orphan_q <= 1'b0;
      issuer_q <= '0;
    end else begin
      busy_q   <= busy_d;
      orphan_q <= orphan_d;
      if (service_start) issuer_q <= issuer_d;
    end
  end

  for (genvar core = 0; core < CORES; core++) begin : g_core
    zt_hub_core #(
        .SQ_DEPTH(SQ_DEPTH)
    ) u_core (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .slice_hub_bcast       (slice_hub_bcast[core]),
        .pwr_hub_state         (pwr_hub_state[core]),
        .pwr_hub_reset         (pwr_hub_reset[core]),
        .slice_hub_ack         (slice_hub_ack[core]),
        .hub_core_start        (service_start),
        .hub_core_fence        (service_fence),
        .hub_core_grant        (core_grant[core]),
        .hub_core_sync         (core_sync[core]),
        .core_hub_request      (core_request[core]),
        .core_hub_request_fence(core_request_fence[core]),
        .core_hub_asleep       (core_asleep[core]),
        .core_hub_ack_open_d   (core_ack_open_d[core]),
        .core_hub_ack_open_q   (core_ack_open_q[core]),
        .hub_slice_fence       (hub_slice_fence[core]),
        .hub_slice_sync        (hub_slice_sync[core]),
        .core_hub_replay_done  (hub_pwr_replay_done[core]),
        .hub_perf_overflow     (hub_perf_overflow[core]),
        .core_hub_sq_count     (core_sq_count[core]),
        .core_hub_sq_marker    (core_sq_marker[core]),
        .core_hub_overflow_count(core_overflow_count[core])
    );
  end

  zt_hub_apb #(
      .CORES       (CORES),
      .SQ_DEPTH    (SQ_DEPTH),
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .WALK_CTX    (WALK_CTX)
  ) u_apb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_hub_req            (apb_hub_req),
      .hub_apb_rsp            (hub_apb_rsp),
      .pwr_hub_state          (pwr_hub_state),
      .slice_hub_idle         (slice_hub_idle),
      .core_request           (core_request),
      .core_ack_open          (core_ack_open_q),
      .core_sq_count          (core_sq_count),
      .core_sq_marker         (core_sq_marker),
      .core_overflow_count    (core_overflow_count),
      .service_busy           (busy_q),
      .service_orphan         (orphan_q),
      .service_issuer         (issuer_q),
      .guard_hub_discard      (guard_hub_discard),
      .hub_guard_discard_clear(hub_guard_discard_clear),
      .hub_perf_req           (hub_perf_req),
      .perf_hub_rsp           (perf_hub_rsp)
  );

endmodule
