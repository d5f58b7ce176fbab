// Sleep queue assertions

module zt_hub_core_checker
  import zt_pkg::*;
#(
    parameter int unsigned SQ_DEPTH = SQ_DEPTH_DEFAULT,
    parameter int unsigned SQ_COUNT_W = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input zt_core_state_e        pwr_hub_state,
    input logic                  pwr_hub_reset,
    input zt_fence_req_t         hub_slice_fence,
    input logic                  core_hub_replay_done,
    input logic                  core_hub_ack_open_q,
    input logic [SQ_COUNT_W-1:0] count_q,
    input logic                  marker_q,
    input logic                  replay_open_q_zero,
    input logic                  append,
    input zt_fence_t             append_fence,
    input logic                  store,
    input logic                  fold,
    input logic                  overflow,
    input logic                  collapse,
    input logic                  discard,
    input logic                  stream,
    input logic                  stream_marker,
    input zt_fence_t             replay_fence
);

  logic reset_seen;
  logic awake;
  zt_fence_t shadow[$];
  int shadow_size;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign awake = (pwr_hub_state == CS_AWAKE) || (pwr_hub_state == CS_DRAINING);

  // Keep a copy of the queue from its appends and pops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else if (reset_seen) begin
      if (stream && !stream_marker) begin
        if (shadow.size() == 0) begin
          $error("replayed a fence from an empty queue");
        end else begin
          zt_fence_t expected;
          zt_fence_t sent;
          expected = shadow.pop_front();
          sent = replay_fence;
          sent.replay = 1'b0;
          expected.replay = 1'b0;
          if (sent != expected) $error("replayed fence out of order");
        end
      end
      if (overflow || collapse || discard) shadow.delete();
      if (store) shadow.push_back(append_fence);
    end
  end

  assign shadow_size = shadow.size();

  // Count, order, nothing lost or stored twice
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(count_q) == shadow_size)
  else $error("queue count %0d, copy holds %0d", count_q, shadow_size);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(count_q) <= SQ_DEPTH)
  else $error("queue count over SQ_DEPTH");

  a_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) marker_q |-> count_q == '0)
  else $error("fences stored behind a set marker");

  a_append_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      append |-> store || fold || overflow || discard)
  else $error("append neither stored nor covered by the marker");

  a_overflow_marks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) overflow |=> marker_q)
  else $error("overflow without the marker");

  // Replay only in REPLAY, marker first, and an empty queue in AWAKE and DRAINING
  a_stream_replay :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stream |-> pwr_hub_state == CS_REPLAY && !pwr_hub_reset)
  else $error("replay outside REPLAY");

  a_marker_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stream && marker_q |-> stream_marker)
  else $error("queue replayed ahead of the marker");

  a_replayed_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hub_slice_fence.valid && hub_slice_fence.fence.replay |-> !core_hub_ack_open_q)
  else $error("replayed fence while a delivery is unacknowledged");

  a_awake_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      awake && !pwr_hub_reset |-> count_q == '0 && !marker_q && replay_open_q_zero)
  else $error("sleep queue not empty in AWAKE or DRAINING");

  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_hub_replay_done |-> count_q == '0 && !marker_q)
  else $error("replay done with fences queued");

  a_asleep_no_delivery :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !awake |-> !core_hub_ack_open_q)
  else $error("delivery unacknowledged at a core out of AWAKE and DRAINING");

endmodule

bind zt_hub_core zt_hub_core_checker #(
    .SQ_DEPTH  (SQ_DEPTH),
    .SQ_COUNT_W(SQ_COUNT_W)
) u_hub_core_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pwr_hub_state       (pwr_hub_state),
    .pwr_hub_reset       (pwr_hub_reset),
    .hub_slice_fence     (hub_slice_fence),
    .core_hub_replay_done(core_hub_replay_done),
    .core_hub_ack_open_q (core_hub_ack_open_q),
    .count_q             (count_q),
    .marker_q            (marker_q),
    .replay_open_q_zero  (replay_open_q == '0),
    .append              (append),
    .append_fence        (append_fence),
    .store               (store),
    .fold                (fold),
    .overflow            (overflow),
    .collapse            (collapse),
    .discard             (discard),
    .stream              (stream),
    .stream_marker       (stream_marker),
    .replay_fence        (replay_fence)
);
