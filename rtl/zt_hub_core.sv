// Hub state and sleep queue of one core

module zt_hub_core
  import zt_pkg::*;
#(
    parameter  int unsigned SQ_DEPTH   = SQ_DEPTH_DEFAULT,
    localparam int unsigned SQ_COUNT_W = $clog2(SQ_DEPTH + 1),
    localparam int unsigned OVERFLOW_W = 8
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  zt_fence_req_t                   slice_hub_bcast,
    input  zt_core_state_e                  pwr_hub_state,
    input  logic                            pwr_hub_reset,
    input  logic                            slice_hub_ack,
    input  logic                            hub_core_start,
    input  zt_fence_t                       hub_core_fence,
    input  logic                            hub_core_grant,
    input  logic                            hub_core_sync,
    output logic                            core_hub_request,
    output zt_fence_t                       core_hub_request_fence,
    output logic                            core_hub_asleep,
    output logic                            core_hub_ack_open_d,
    output logic                            core_hub_ack_open_q,
    output zt_fence_req_t                   hub_slice_fence,
    output logic                            hub_slice_sync,
    output logic                            core_hub_replay_done,
    output logic                            hub_perf_overflow,
    output logic           [SQ_COUNT_W-1:0] core_hub_sq_count,
    output logic                            core_hub_sq_marker,
    output logic           [OVERFLOW_W-1:0] core_hub_overflow_count
);

  localparam int unsigned PTR_W = $clog2(SQ_DEPTH);
  localparam int unsigned OPEN_W = SQ_COUNT_W + 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(SQ_DEPTH - 1);
  localparam logic [OPEN_W-1:0] OPEN_MAX = '1;

  logic request_q;
  logic request_d;
  zt_fence_t request_fence_q;
  logic bcast_accept;
  logic deliverable;
  logic queueable;
  logic deliver;
  logic deliver_q;
  zt_fence_t deliver_fence_q;

  // sleep queue
  zt_fence_t entry_q[SQ_DEPTH];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] head_d;
  logic [PTR_W-1:0] tail_q;
  logic [PTR_W-1:0] tail_d;
  logic [SQ_COUNT_W-1:0] count_q;
  logic [SQ_COUNT_W-1:0] count_d;
  logic [SQ_COUNT_W-1:0] count_kept;
  logic marker_q;
  logic marker_d;
  logic [OPEN_W-1:0] replay_open_q;
  logic [OPEN_W-1:0] replay_open_d;
  logic [OPEN_W-1:0] replay_open_acked;
  logic [OVERFLOW_W-1:0] overflow_count_q;
  logic ack_delivery;
  logic ack_replay;
  logic requeue;
  logic collapse;
  logic discard;
  logic stream;
  logic stream_marker;
  logic pop;
  logic append;
  zt_fence_t append_fence;
  logic fold;
  logic overflow;
  logic store;
  zt_fence_t replay_fence;
  logic replay_q;
  zt_fence_t replay_fence_q;

  // Classify the power state; a core whose slice is in reset takes no delivery
  assign core_hub_asleep = (pwr_hub_state == CS_ASLEEP_RET) || (pwr_hub_state == CS_ASLEEP_OFF) ||
      pwr_hub_reset;
  assign deliverable = ((pwr_hub_state == CS_AWAKE) || (pwr_hub_state == CS_DRAINING)) &&
      !pwr_hub_reset;
  assign queueable = (pwr_hub_state == CS_REPLAY) || (pwr_hub_state == CS_ASLEEP_RET) ||
      (((pwr_hub_state == CS_AWAKE) || (pwr_hub_state == CS_DRAINING)) && pwr_hub_reset);
  assign discard = (pwr_hub_state == CS_ASLEEP_OFF);

  // Hold one broadcast request, dropped when its core falls asleep or resets
  assign bcast_accept = slice_hub_bcast.valid && !core_hub_asleep;
  assign request_d = bcast_accept || (request_q && !hub_core_grant && !core_hub_asleep);
  assign core_hub_request = request_q && !core_hub_asleep;
  assign core_hub_request_fence = request_fence_q;

  // Deliver or queue by the state sampled at the start of service
  assign deliver = hub_core_start && deliverable;

  // Credit an acknowledgment to the delivery, else to the oldest replayed fence
  assign ack_delivery = slice_hub_ack && core_hub_ack_open_q;
  assign ack_replay = slice_hub_ack && !core_hub_ack_open_q && (replay_open_q != '0);
  assign replay_open_acked = replay_open_q - OPEN_W'(ack_replay);

  // Requeue a delivery lost to a reset, and collapse a replay cut short to the marker
  assign requeue = pwr_hub_reset && core_hub_ack_open_q && !ack_delivery;
  assign collapse = pwr_hub_reset && (replay_open_acked != '0);
  assign core_hub_ack_open_d = deliver || (core_hub_ack_open_q && !slice_hub_ack && !pwr_hub_reset);

  // Stream the marker, then the queue, one a cycle
  assign stream = (pwr_hub_state == CS_REPLAY) && !pwr_hub_reset && (marker_q || (count_q != '0)) &&
      (replay_open_q != OPEN_MAX);
  assign stream_marker = stream && marker_q;
  assign pop = stream && !marker_q;

  always_comb begin
    replay_fence = '0;
    replay_fence.kind = FENCE_FLUSH_ALL;
    if (!marker_q) replay_fence = entry_q[head_q];
    replay_fence.replay = 1'b1;
  end

  // Leave replay on the queue's next state without this cycle's start, which the commit blocks
  assign core_hub_replay_done = (pwr_hub_state == CS_REPLAY) && !pwr_hub_reset && !marker_q &&
      (count_q == '0) && (replay_open_acked == '0);

  // Append a served broadcast or a requeued delivery; a set marker covers the fence
  assign append = (hub_core_start && queueable) || requeue;
  assign append_fence = requeue ? deliver_fence_q : hub_core_fence;
  assign count_kept = count_q - SQ_COUNT_W'(pop);
  assign fold = marker_q || collapse;
  assign overflow = append && !fold && !discard && (count_kept == SQ_COUNT_W'(SQ_DEPTH));
  assign store = append && !fold && !discard && !overflow;

  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    count_d = count_kept + SQ_COUNT_W'(store);
    marker_d = collapse || overflow || (marker_q && !stream_marker);
    replay_open_d = replay_open_acked + OPEN_W'(stream);
    if (pop) head_d = (head_q == PTR_LAST) ? '0 : head_q + 1'b1;
    if (store) tail_d = (tail_q == PTR_LAST) ? '0 : tail_q + 1'b1;
    if (collapse || overflow || discard) begin
      head_d = '0;
      tail_d = '0;
      count_d = '0;
    end
    if (collapse || discard) replay_open_d = '0;
    if (discard) marker_d = 1'b0;
  end

  // Drive the delivery port from flops
  assign hub_slice_fence = deliver_q ? '{valid: 1'b1, fence: deliver_fence_q} :
      '{valid: replay_q, fence: replay_fence_q};

  assign core_hub_sq_count = count_q;
  assign core_hub_sq_marker = marker_q;
  assign core_hub_overflow_count = overflow_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      core_hub_ack_open_q <= 1'b0;
      deliver_q <= 1'b0;
      hub_slice_sync <= 1'b0;
      replay_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      marker_q <= 1'b0;
      replay_open_q <= '0;
      overflow_count_q <= '0;
      hub_perf_overflow <= 1'b0;
    end else begin
      request_q <= request_d;
      core_hub_ack_open_q <= core_hub_ack_open_d;
      deliver_q <= deliver;
      hub_slice_sync <= hub_core_sync;
      replay_q <= stream;
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
      marker_q <= marker_d;
      replay_open_q <= replay_open_d;
      if (overflow && overflow_count_q != '1) overflow_count_q <= overflow_count_q + 1'b1;
      hub_perf_overflow <= overflow;
    end
  end

  always_ff @(posedge clk) begin
    if (bcast_accept) request_fence_q <= slice_hub_bcast.fence;
    if (deliver) deliver_fence_q <= hub_core_fence;
    if (stream) replay_fence_q <= replay_fence;
    if (store) entry_q[tail_q] <= append_fence;
  end

endmodule
