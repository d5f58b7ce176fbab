// Reference sleep queues for the replay-ordering proof

module zt_hub_replay_formal
  import zt_pkg::*;
#(
    parameter int unsigned CORES = 2,
    parameter int unsigned SQ_DEPTH = 4,
    parameter int unsigned TAG_W = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       service_start,
    input zt_fence_t                  service_fence,
    input zt_core_state_e [CORES-1:0] pwr_hub_state,
    input logic           [CORES-1:0] pwr_hub_reset,
    input zt_fence_req_t  [CORES-1:0] hub_slice_fence,
    input logic           [CORES-1:0] slice_hub_ack
);

  localparam int unsigned COUNT_W = $clog2(SQ_DEPTH + 1);
  localparam int unsigned OPEN_W = 6;

  typedef logic [TAG_W-1:0] tag_t;

  tag_t [CORES-1:0][SQ_DEPTH-1:0] queue_q;
  logic [CORES-1:0][COUNT_W-1:0] count_q;
  logic [CORES-1:0] marker_q;
  logic [CORES-1:0][OPEN_W-1:0] replay_open_q;
  logic [CORES-1:0] delivery_open_q;
  tag_t [CORES-1:0] delivery_tag_q;
  zt_core_state_e [CORES-1:0] state_prev_q;
  logic started_q = 1'b0;

  // events of the previous cycle, applied together with the replay they caused
  logic [CORES-1:0] event_append_q;
  tag_t [CORES-1:0] event_tag_q;
  logic [CORES-1:0] event_reset_q;
  logic [CORES-1:0] event_ack_q;
  logic [CORES-1:0] event_delivery_q;
  tag_t [CORES-1:0] event_delivery_tag_q;
  logic [CORES-1:0] event_off_q;
  logic [CORES-1:0] overflow_seen_q;

  always_ff @(posedge clk) started_q <= 1'b1;

  for (genvar core = 0; core < CORES; core++) begin : g_core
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
    logic [COUNT_W-1:0] count_d;
    logic marker_d;
    logic [OPEN_W-1:0] open_d;

    assign replay = hub_slice_fence[core].valid && hub_slice_fence[core].fence.replay;
    assign delivery = hub_slice_fence[core].valid && !hub_slice_fence[core].fence.replay;
    assign delivery_open = delivery || delivery_open_q[core];
    assign delivery_tag = delivery ? tag_t'(hub_slice_fence[core].fence.asid) : delivery_tag_q[core];

    // Classify the core at the start of service
    assign queueable = (pwr_hub_state[core] == CS_REPLAY) ||
        (pwr_hub_state[core] == CS_ASLEEP_RET) ||
        (((pwr_hub_state[core] == CS_AWAKE) || (pwr_hub_state[core] == CS_DRAINING)) &&
         pwr_hub_reset[core]);

    // Credit an acknowledgment to an open delivery first
    assign ack_replay = event_ack_q[core] && !event_delivery_q[core] && (replay_open_q[core] != '0);
    assign requeue = event_reset_q[core] && event_delivery_q[core] && !event_ack_q[core];

    always_comb begin
      queue_d = queue_q[core];
      count_d = count_q[core];
      marker_d = marker_q[core];
      open_d = replay_open_q[core] - OPEN_W'(ack_replay);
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
      collapse = event_reset_q[core] && (open_d != '0);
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
        append_tag = event_delivery_tag_q[core];
      end
      if (event_append_q[core]) begin
        append = 1'b1;
        append_tag = event_tag_q[core];
      end
      if (append && !marker_q[core] && !collapse) begin
        if (count_d == COUNT_W'(SQ_DEPTH)) begin
          overflow = 1'b1;
          count_d = '0;
          marker_d = 1'b1;
        end else begin
          queue_d[count_d] = append_tag;
          count_d = count_d + 1'b1;
        end
      end

      // Discard everything asleep without retention
      if (event_off_q[core]) begin
        count_d = '0;
        marker_d = 1'b0;
        open_d = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q[core] <= '0;
        marker_q[core] <= 1'b0;
        replay_open_q[core] <= '0;
        delivery_open_q[core] <= 1'b0;
        state_prev_q[core] <= CS_ASLEEP_OFF;
        event_append_q[core] <= 1'b0;
        event_reset_q[core] <= 1'b0;
        event_ack_q[core] <= 1'b0;
        event_delivery_q[core] <= 1'b0;
        event_off_q[core] <= 1'b0;
        overflow_seen_q[core] <= 1'b0;
      end else begin
        queue_q[core] <= queue_d;
        count_q[core] <= count_d;
        marker_q[core] <= marker_d;
        replay_open_q[core] <= open_d;
        delivery_open_q[core] <= delivery_open && !slice_hub_ack[core] && !pwr_hub_reset[core];
        delivery_tag_q[core] <= delivery_tag;
        state_prev_q[core] <= pwr_hub_state[core];
        event_append_q[core] <= service_start && queueable;
        event_tag_q[core] <= tag_t'(service_fence.asid);
        event_reset_q[core] <= pwr_hub_reset[core];
        event_ack_q[core] <= slice_hub_ack[core];
        event_delivery_q[core] <= delivery_open;
        event_delivery_tag_q[core] <= delivery_tag;
        event_off_q[core] <= (pwr_hub_state[core] == CS_ASLEEP_OFF);
        overflow_seen_q[core] <= overflow_seen_q[core] || overflow;
      end
    end

    // Replay only what was served while asleep, marker first, in service order
    always_comb begin
      if (started_q && rst_n && replay) begin
        assert (marker_q[core] || (count_q[core] != '0));
        if (marker_q[core]) begin
          assert (hub_slice_fence[core].fence.kind == FENCE_FLUSH_ALL);
        end else begin
          assert (hub_slice_fence[core].fence.kind == FENCE_SFENCE_VMA);
          assert (tag_t'(hub_slice_fence[core].fence.asid) == queue_q[core][0]);
        end
      end
    end

    // Lose nothing: leave replay with every served fence replayed and acknowledged
    always_comb begin
      if (started_q && rst_n && (state_prev_q[core] == CS_REPLAY) &&
          (pwr_hub_state[core] == CS_AWAKE)) begin
        assert (count_d == '0);
        assert (!marker_d);
        assert (open_d == '0);
      end
    end

    // Reach the marker, a full queue, an overflow and a replay and wake after it
    always_comb begin
      if (started_q && rst_n) begin
        cover (replay && marker_q[core]);
        cover (replay && (count_q[core] == COUNT_W'(SQ_DEPTH)));
        cover (overflow);
        cover (replay && marker_q[core] && overflow_seen_q[core]);
        cover (overflow_seen_q[core] && (state_prev_q[core] == CS_REPLAY) &&
               (pwr_hub_state[core] == CS_AWAKE));
      end
    end
  end

endmodule

bind zt_hub zt_hub_replay_formal #(
    .CORES   (CORES),
    .SQ_DEPTH(SQ_DEPTH)
) u_replay_formal (
    .clk            (clk),
    .rst_n          (rst_n),
    .service_start  (service_start),
    .service_fence  (service_fence),
    .pwr_hub_state  (pwr_hub_state),
    .pwr_hub_reset  (pwr_hub_reset),
    .hub_slice_fence(hub_slice_fence),
    .slice_hub_ack  (slice_hub_ack)
);
