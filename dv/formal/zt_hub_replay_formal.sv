// Reference sleep queue for the replay-ordering proof

module zt_hub_replay_formal
  import zt_pkg::*;
#(
    parameter  int unsigned SQ_DEPTH   = 4,
    parameter  int unsigned TAG_W      = 3,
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
    input logic                  service_busy,
    // hub queue state
    input logic                  request_q,
    input zt_fence_t             request_fence_q,
    input logic                  ack_open_q,
    input zt_fence_t             deliver_fence_q,
    input zt_fence_t             entry_q         [SQ_DEPTH],
    input logic [     PTR_W-1:0] head_q,
    input logic [     PTR_W-1:0] tail_q,
    input logic [SQ_COUNT_W-1:0] count_q,
    input logic                  marker_q,
    input logic [HUB_OPEN_W-1:0] replay_open_q
);

  localparam int unsigned OPEN_W = 6;

  typedef logic [TAG_W-1:0] tag_t;

  tag_t [SQ_DEPTH-1:0] queue_q;
  logic [SQ_COUNT_W-1:0] ref_count_q;
  logic ref_marker_q;
  logic [OPEN_W-1:0] replay_open_ref_q;
  logic delivery_open_q;
  tag_t delivery_tag_q;
  zt_core_state_e state_prev_q;

  // events of the previous cycle, applied together with the replay they caused
  logic event_append_q;
  tag_t event_tag_q;
  logic event_reset_q;
  logic event_ack_q;
  logic event_delivery_q;
  tag_t event_delivery_tag_q;
  logic event_off_q;
  logic overflow_seen_q;

  logic replay;
  logic delivery;
  logic delivery_open;
  tag_t delivery_tag;
  logic queueable;
  logic ack_replay;
  logic requeue;
  logic collapse;
  logic append;
  logic overflow;
  tag_t append_tag;
  tag_t [SQ_DEPTH-1:0] queue_d;
  logic [SQ_COUNT_W-1:0] count_d;
  logic marker_d;
  logic [OPEN_W-1:0] open_d;

  // The harness sends broadcast SFENCE.VMA fences only
  function automatic logic broadcast_fence(input zt_fence_t fence);
    return (fence.kind == FENCE_SFENCE_VMA) && !fence.replay;
  endfunction

  assign replay = hub_slice_fence.valid && hub_slice_fence.fence.replay;
  assign delivery = hub_slice_fence.valid && !hub_slice_fence.fence.replay;
  assign delivery_open = delivery || delivery_open_q;
  assign delivery_tag = delivery ? tag_t'(hub_slice_fence.fence.asid) : delivery_tag_q;

  // Classify the core at the start of service
  assign queueable = (pwr_hub_state == CS_REPLAY) || (pwr_hub_state == CS_ASLEEP_RET) ||
      (((pwr_hub_state == CS_AWAKE) || (pwr_hub_state == CS_DRAINING)) && pwr_hub_reset);

  // Credit an acknowledgment to an open delivery first
  assign ack_replay = event_ack_q && !event_delivery_q && (replay_open_ref_q != '0);
  assign requeue = event_reset_q && event_delivery_q && !event_ack_q;

  always_comb begin
    queue_d = queue_q;
    count_d = ref_count_q;
    marker_d = ref_marker_q;
    open_d = replay_open_ref_q - OPEN_W'(ack_replay);
    append = 1'b0;
    overflow = 1'b0;
    append_tag = '0;

    // Take the replayed fence off the head
    if (replay && marker_d) begin
      marker_d = 1'b0;
    end else if (replay) begin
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
      append_tag = event_delivery_tag_q;
    end
    if (event_append_q) begin
      append = 1'b1;
      append_tag = event_tag_q;
    end
    if (append && !ref_marker_q && !collapse) begin
      if (count_d == SQ_COUNT_W'(SQ_DEPTH)) begin
        overflow = 1'b1;
        count_d = '0;
        marker_d = 1'b1;
      end else begin
        queue_d[count_d] = append_tag;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count_q <= '0;
      ref_marker_q <= 1'b0;
      replay_open_ref_q <= '0;
      delivery_open_q <= 1'b0;
      state_prev_q <= CS_ASLEEP_OFF;
      event_append_q <= 1'b0;
      event_reset_q <= 1'b0;
      event_ack_q <= 1'b0;
      event_delivery_q <= 1'b0;
      event_off_q <= 1'b0;
      overflow_seen_q <= 1'b0;
    end else begin
      queue_q <= queue_d;
      ref_count_q <= count_d;
      ref_marker_q <= marker_d;
      replay_open_ref_q <= open_d;
      delivery_open_q <= delivery_open && !slice_hub_ack && !pwr_hub_reset;
      delivery_tag_q <= delivery_tag;
      state_prev_q <= pwr_hub_state;
      event_append_q <= service_start && queueable;
      event_tag_q <= tag_t'(service_fence.asid);
      event_reset_q <= pwr_hub_reset;
      event_ack_q <= slice_hub_ack;
      event_delivery_q <= delivery_open;
      event_delivery_tag_q <= delivery_tag;
      event_off_q <= (pwr_hub_state == CS_ASLEEP_OFF);
      overflow_seen_q <= overflow_seen_q || overflow;
    end
  end

  // Replay only what was served while asleep, marker first, in service order
  always_comb begin
    if (rst_n && replay) begin
      assert (ref_marker_q || (ref_count_q != '0));
      if (ref_marker_q) begin
        assert (hub_slice_fence.fence.kind == FENCE_FLUSH_ALL);
      end else begin
        assert (hub_slice_fence.fence.kind == FENCE_SFENCE_VMA);
        assert (tag_t'(hub_slice_fence.fence.asid) == queue_q[0]);
      end
    end
  end

  // Lose nothing: leave replay with every served fence replayed and acknowledged
  always_comb begin
    if (rst_n && (state_prev_q == CS_REPLAY) && (pwr_hub_state == CS_AWAKE)) begin
      assert (count_d == '0);
      assert (!marker_d);
      assert (open_d == '0);
    end
  end

  // Hold the reference queue, one cycle behind, equal to the hub's queue
  always_comb begin
    if (rst_n) begin
      assert (32'(count_q) <= SQ_DEPTH);
      assert (!marker_q || (count_q == '0));
      assert (32'(tail_q) == (32'(head_q) + 32'(count_q)) % SQ_DEPTH);
      assert (count_d == count_q);
      assert (marker_d == marker_q);
      assert (open_d == OPEN_W'(replay_open_q));
      for (int unsigned slot = 0; slot < SQ_DEPTH; slot++) begin
        if (slot < 32'(count_q)) begin
          assert (broadcast_fence(entry_q[(32'(head_q) + slot) % SQ_DEPTH]));
          assert (tag_t'(entry_q[(32'(head_q) + slot) % SQ_DEPTH].asid) == queue_d[slot]);
        end
      end
    end
  end

  // Hold the open delivery inside its service, and the fences in flight to broadcasts
  always_comb begin
    if (rst_n) begin
      assert (delivery_open == ack_open_q);
      if (ack_open_q) assert (service_busy);
      if (ack_open_q) begin
        assert (broadcast_fence(deliver_fence_q));
        assert (tag_t'(deliver_fence_q.asid) == delivery_tag);
      end
      if (request_q) assert (broadcast_fence(request_fence_q));
    end
  end

  // Reach the marker, a full queue, an overflow and a replay and wake after it
  always_comb begin
    if (rst_n) begin
      cover (replay && ref_marker_q);
      cover (replay && (ref_count_q == SQ_COUNT_W'(SQ_DEPTH)));
      cover (overflow);
      cover (replay && ref_marker_q && overflow_seen_q);
      cover (overflow_seen_q && (state_prev_q == CS_REPLAY) && (pwr_hub_state == CS_AWAKE));
    end
  end

endmodule

bind zt_hub_core zt_hub_replay_formal #(
    .SQ_DEPTH(SQ_DEPTH)
) u_replay_formal (
    .clk            (clk),
    .rst_n          (rst_n),
    .service_start  (hub_core_start),
    .service_fence  (hub_core_fence),
    .pwr_hub_state  (pwr_hub_state),
    .pwr_hub_reset  (pwr_hub_reset),
    .hub_slice_fence(hub_slice_fence),
    .slice_hub_ack  (slice_hub_ack),
    .service_busy   (zt_hub.busy_q),
    .request_q      (request_q),
    .request_fence_q(request_fence_q),
    .ack_open_q     (core_hub_ack_open_q),
    .deliver_fence_q(deliver_fence_q),
    .entry_q        (entry_q),
    .head_q         (head_q),
    .tail_q         (tail_q),
    .count_q        (count_q),
    .marker_q       (marker_q),
    .replay_open_q  (replay_open_q)
);
