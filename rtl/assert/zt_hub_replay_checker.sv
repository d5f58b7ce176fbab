// Replay order against a reference sleep queue

module zt_hub_replay_checker
  import zt_pkg::*;
#(
    parameter  int unsigned SQ_DEPTH   = SQ_DEPTH_DEFAULT,
    localparam int unsigned SQ_COUNT_W = $clog2(SQ_DEPTH + 1),
    localparam int unsigned PTR_W      = $clog2(SQ_DEPTH),
    localparam int unsigned HUB_OPEN_W = SQ_COUNT_W + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  service_start,
    input zt_fence_t             service_fence,
    input zt_core_state_e        pwr_hub_state,
    input logic                  pwr_hub_reset,
    input zt_fence_req_t         hub_slice_fence,
    input logic                  slice_hub_ack,
    // hub queue state
    input logic                  hub_request_q,
    input zt_fence_t             hub_request_fence_q,
    input logic                  hub_ack_open_q,
    input zt_fence_t             hub_deliver_fence_q,
    input zt_fence_t             hub_entry_q        [SQ_DEPTH],
    input logic [     PTR_W-1:0] hub_head_q,
    input logic [     PTR_W-1:0] hub_tail_q,
    input logic [SQ_COUNT_W-1:0] hub_count_q,
    input logic                  hub_marker_q,
    input logic [HUB_OPEN_W-1:0] hub_replay_open_q
);

  localparam int unsigned OPEN_W = 8;
  localparam int unsigned ENTRY_W = $bits(zt_fence_t);

  logic reset_seen;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Compare fences without the replay flag
  function automatic zt_fence_t plain(input zt_fence_t fence);
    zt_fence_t result;
    result = fence;
    result.replay = 1'b0;
    return result;
  endfunction

  logic replay;
  logic delivery;
  zt_fence_t service_plain;
  zt_fence_t delivery_plain;
  zt_fence_t head_q;
  logic [SQ_COUNT_W-1:0] count_q;
  logic marker_q;
  logic [SQ_DEPTH-1:0][ENTRY_W-1:0] queue_d;
  logic [SQ_COUNT_W-1:0] count_d;
  logic marker_d;
  logic [OPEN_W-1:0] open_d;
  logic delivery_open;
  zt_fence_t delivery_fence;
  logic leave_replay;
  logic overflow;

  assign replay = hub_slice_fence.valid && hub_slice_fence.fence.replay;
  assign delivery = hub_slice_fence.valid && !hub_slice_fence.fence.replay;
  assign service_plain = plain(service_fence);
  assign delivery_plain = plain(hub_slice_fence.fence);

  // Follow the queue with fences stripped of the replay flag
  zt_hub_replay_track #(
      .SQ_DEPTH(SQ_DEPTH),
      .ENTRY_W (ENTRY_W),
      .OPEN_W  (OPEN_W)
  ) u_replay_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .service_start      (service_start),
      .service_entry      (service_plain),
      .pwr_hub_state      (pwr_hub_state),
      .pwr_hub_reset      (pwr_hub_reset),
      .replay             (replay),
      .delivery           (delivery),
      .delivery_entry     (delivery_plain),
      .slice_hub_ack      (slice_hub_ack),
      .head_q             (head_q),
      .count_q            (count_q),
      .marker_q           (marker_q),
      .queue_d            (queue_d),
      .count_d            (count_d),
      .marker_d           (marker_d),
      .open_d             (open_d),
      .delivery_open      (delivery_open),
      .delivery_open_entry(delivery_fence),
      .leave_replay       (leave_replay),
      .overflow           (overflow)
  );

  // Replay only what was served while asleep, marker first, in service order
  a_replay_served :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      replay |-> marker_q || (count_q != '0))
  else $error("%m: replayed a fence that was not served while it slept");

  a_replay_marker_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      replay && marker_q |-> hub_slice_fence.fence.kind == FENCE_FLUSH_ALL)
  else $error("%m: queue replayed ahead of the marker");

  a_replay_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      replay && !marker_q |-> delivery_plain == head_q)
  else $error("%m: replayed fence out of service order");

  // Lose nothing: leave replay with every served fence replayed and acknowledged
  a_replay_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      leave_replay |-> count_d == '0 && !marker_d && open_d == '0)
  else $error("%m: left replay with served fences not replayed");

  // Hold the reference queue, one cycle behind, equal to the hub's queue
  a_queue_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(hub_tail_q) == (32'(hub_head_q) + 32'(hub_count_q)) % SQ_DEPTH)
  else $error("%m: queue tail %0d apart from head %0d and count %0d", hub_tail_q, hub_head_q,
              hub_count_q);

  a_queue_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      count_d == hub_count_q && marker_d == hub_marker_q && open_d == OPEN_W'(hub_replay_open_q))
  else $error("%m: hub queue holds %0d, marker %0b, %0d open; reference %0d, %b, %0d",
              hub_count_q, hub_marker_q, hub_replay_open_q, count_d, marker_d, open_d);

  for (genvar slot = 0; slot < SQ_DEPTH; slot++) begin : g_slot
    a_entry_follows :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        slot < 32'(hub_count_q) |->
            hub_entry_q[(32'(hub_head_q) + slot) % SQ_DEPTH] == zt_fence_t'(queue_d[slot]))
    else $error("%m: queue slot %0d differs from the reference", slot);
  end

  // Hold the open delivery and the fences in flight free of the replay flag
  a_delivery_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      delivery_open == hub_ack_open_q &&
      (!hub_ack_open_q || hub_deliver_fence_q == delivery_fence))
  else $error("%m: open delivery differs from the reference");

  a_request_plain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hub_request_q |-> !hub_request_fence_q.replay)
  else $error("%m: broadcast request carries the replay flag");

endmodule

bind zt_hub_core zt_hub_replay_checker #(
    .SQ_DEPTH(SQ_DEPTH)
) u_hub_replay_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .service_start      (hub_core_start),
    .service_fence      (hub_core_fence),
    .pwr_hub_state      (pwr_hub_state),
    .pwr_hub_reset      (pwr_hub_reset),
    .hub_slice_fence    (hub_slice_fence),
    .slice_hub_ack      (slice_hub_ack),
    .hub_request_q      (request_q),
    .hub_request_fence_q(request_fence_q),
    .hub_ack_open_q     (core_hub_ack_open_q),
    .hub_deliver_fence_q(deliver_fence_q),
    .hub_entry_q        (entry_q),
    .hub_head_q         (head_q),
    .hub_tail_q         (tail_q),
    .hub_count_q        (count_q),
    .hub_marker_q       (marker_q),
    .hub_replay_open_q  (replay_open_q)
);
