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

  logic replay;
  logic delivery;
  tag_t ref_head_q;
  logic [SQ_COUNT_W-1:0] ref_count_q;
  logic ref_marker_q;
  tag_t [SQ_DEPTH-1:0] queue_d;
  logic [SQ_COUNT_W-1:0] count_d;
  logic marker_d;
  logic [OPEN_W-1:0] open_d;
  logic delivery_open;
  tag_t delivery_tag;
  logic leave_replay;
  logic overflow;
  logic overflow_seen_q;

  // The harness sends broadcast SFENCE.VMA fences only
  function automatic logic broadcast_fence(input zt_fence_t fence);
    return (fence.kind == FENCE_SFENCE_VMA) && !fence.replay;
  endfunction

  assign replay = hub_slice_fence.valid && hub_slice_fence.fence.replay;
  assign delivery = hub_slice_fence.valid && !hub_slice_fence.fence.replay;

  // Follow the queue by a tag in the ASID of each fence
  zt_hub_replay_track #(
      .SQ_DEPTH(SQ_DEPTH),
      .ENTRY_W (TAG_W),
      .OPEN_W  (OPEN_W)
  ) u_replay_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .service_start      (service_start),
      .service_entry      (tag_t'(service_fence.asid)),
      .pwr_hub_state      (pwr_hub_state),
      .pwr_hub_reset      (pwr_hub_reset),
      .replay             (replay),
      .delivery           (delivery),
      .delivery_entry     (tag_t'(hub_slice_fence.fence.asid)),
      .slice_hub_ack      (slice_hub_ack),
      .head_q             (ref_head_q),
      .count_q            (ref_count_q),
      .marker_q           (ref_marker_q),
      .queue_d            (queue_d),
      .count_d            (count_d),
      .marker_d           (marker_d),
      .open_d             (open_d),
      .delivery_open      (delivery_open),
      .delivery_open_entry(delivery_tag),
      .leave_replay       (leave_replay),
      .overflow           (overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) overflow_seen_q <= 1'b0;
    else overflow_seen_q <= overflow_seen_q || overflow;
  end

  // Replay only what was served while asleep, marker first, in service order
  always_comb begin
    if (rst_n && replay) begin
      assert (ref_marker_q || (ref_count_q != '0));
      if (ref_marker_q) begin
        assert (hub_slice_fence.fence.kind == FENCE_FLUSH_ALL);
      end else begin
        assert (hub_slice_fence.fence.kind == FENCE_SFENCE_VMA);
        assert (tag_t'(hub_slice_fence.fence.asid) == ref_head_q);
      end
    end
  end

  // Lose nothing: leave replay with every served fence replayed and acknowledged
  always_comb begin
    if (rst_n && leave_replay) begin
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
      cover (overflow_seen_q && leave_replay);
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
