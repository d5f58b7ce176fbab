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

  zt_fence_t [SQ_DEPTH-1:0] queue_q;
  zt_fence_t [SQ_DEPTH-1:0] queue_d;
  logic [SQ_COUNT_W-1:0] count_q;
  logic [SQ_COUNT_W-1:0] count_d;
  logic marker_q;
  logic marker_d;
  logic [OPEN_W-1:0] open_q;
  logic [OPEN_W-1:0] open_d;
  logic delivery_open_q;
  zt_fence_t delivery_fence_q;
  zt_core_state_e state_prev_q;
  logic replay;
  logic delivery;
  logic delivery_open;
  zt_fence_t delivery_fence;
  logic queueable;
  logic ack_replay;
  logic requeue;
  logic collapse;
  logic append;
  zt_fence_t append_fence;
  logic leave_replay;

  // events of the previous cycle, applied together with the replay they caused
  logic event_append_q;
  zt_fence_t event_fence_q;
  logic event_reset_q;
  logic event_ack_q;
  logic event_delivery_q;
  zt_fence_t event_delivery_fence_q;
  logic event_off_q;

  assign replay = hub_slice_fence.valid && hub_slice_fence.fence.replay;
  assign delivery = hub_slice_fence.valid && !hub_slice_fence.fence.replay;
  assign delivery_open = delivery || delivery_open_q;
  assign delivery_fence = delivery ? hub_slice_fence.fence : delivery_fence_q;

  // Classify the core at the start of service
  assign queueable = (pwr_hub_state == CS_REPLAY) ||
      (pwr_hub_state == CS_ASLEEP_RET) ||
      (((pwr_hub_state == CS_AWAKE) || (pwr_hub_state == CS_DRAINING)) &&
       pwr_hub_reset);

  // Credit an acknowledgment to an open delivery first
  assign ack_replay = event_ack_q && !event_delivery_q && (open_q != '0);
  assign requeue = event_reset_q && event_delivery_q && !event_ack_q;

  always_comb begin
    queue_d = queue_q;
    count_d = count_q;
    marker_d = marker_q;
    open_d = open_q - OPEN_W'(ack_replay);
    append = 1'b0;
    append_fence = '0;

    // Take the replayed fence off the head
    if (replay && marker_d) begin
      marker_d = 1'b0;
    end else if (replay && (count_d != '0)) begin
      for (int unsigned slot = 0; slot + 1 < SQ_DEPTH; slot++) queue_d[slot] = queue_d[slot+1];
      count_d = count_d - 1'b1;
    end

    // Lose the unacknowledged replays of a reset to the marker
    collapse = event_reset_q && (open_d != '0);
    if (collapse) begin
      count_d = '0;
      marker_d = 1'b1;
      open_d = '0;
    end
    if (replay) open_d = open_d + 1'b1;

    // Append a served broadcast or a delivery lost to a reset, unless the marker, as it was
    // before this replay, covers it
    if (requeue) begin
      append = 1'b1;
      append_fence = event_delivery_fence_q;
    end
    if (event_append_q) begin
      append = 1'b1;
      append_fence = event_fence_q;
    end
    if (append && !marker_q && !collapse) begin
      if (count_d == SQ_COUNT_W'(SQ_DEPTH)) begin
        count_d = '0;
        marker_d = 1'b1;
      end else begin
        queue_d[count_d] = append_fence;
        count_d = count_d + 1'b1;
      end
    end

    // Discard everything asleep without retention
    if (event_off_q) begin
      count_d = '0;
      marker_d = 1'b0;
      open_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      count_q <= '0;
      marker_q <= 1'b0;
      open_q <= '0;
      delivery_open_q <= 1'b0;
      delivery_fence_q <= '0;
      state_prev_q <= CS_ASLEEP_OFF;
      event_append_q <= 1'b0;
      event_fence_q <= '0;
      event_reset_q <= 1'b0;
      event_ack_q <= 1'b0;
      event_delivery_q <= 1'b0;
      event_delivery_fence_q <= '0;
      event_off_q <= 1'b0;
    end else begin
      queue_q <= queue_d;
      count_q <= count_d;
      marker_q <= marker_d;
      open_q <= open_d;
      delivery_open_q <= delivery_open && !slice_hub_ack && !pwr_hub_reset;
      delivery_fence_q <= delivery_fence;
      state_prev_q <= pwr_hub_state;
      event_append_q <= service_start && queueable;
      event_fence_q <= service_fence;
      event_reset_q <= pwr_hub_reset;
      event_ack_q <= slice_hub_ack;
      event_delivery_q <= delivery_open;
      event_delivery_fence_q <= delivery_fence;
      event_off_q <= (pwr_hub_state == CS_ASLEEP_OFF);
    end
  end

  assign leave_replay = (state_prev_q == CS_REPLAY) && (pwr_hub_state == CS_AWAKE);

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
      replay && !marker_q |-> plain(hub_slice_fence.fence) == plain(queue_q[0]))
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
            hub_entry_q[(32'(hub_head_q) + slot) % SQ_DEPTH] == plain(queue_d[slot]))
    else $error("%m: queue slot %0d differs from the reference", slot);
  end

  // Hold the open delivery and the fences in flight free of the replay flag
  a_delivery_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      delivery_open == hub_ack_open_q &&
      (!hub_ack_open_q || hub_deliver_fence_q == plain(delivery_fence)))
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
