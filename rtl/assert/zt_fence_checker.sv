// Fence unit assertions

module zt_fence_checker
  import zt_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             pwr_fence_wake_ret,
    input logic             pwr_fence_wake_off,
    input zt_fence_req_t    core_fence_req,
    input logic             fence_core_ready,
    input logic             fence_core_done,
    input zt_fence_req_t    fence_hub_bcast,
    input logic             hub_fence_sync,
    input zt_fence_req_t    hub_fence_req,
    input logic             fence_hub_ack,
    input zt_l1_fence_t     fence_l1_req,
    input logic             fence_l1_open,
    input zt_l2_fence_req_t fence_l2_req,
    input logic             l2_fence_ready,
    input zt_fence_req_t    fence_ptw_kill,
    input zt_fence_req_t    fence_ptw_probe,
    input logic             ptw_fence_hold,
    input logic             fence_idle,
    input logic             fence_bcast_pending,
    input logic             fence_event_done
);

  localparam int unsigned REPLAY_INVAL_CYCLES = 2;

  logic core_open_q;
  logic local_open_q;
  logic hub_open_q;
  logic bcast_open_q;
  logic active_q;
  logic wake_owed_q;
  logic wake_off_owed_q;
  logic [2:0] replay_shift_q;
  logic replay_in;
  logic replay_done;
  logic engine_done;
  logic wake_flush;
  logic reset_seen;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Split completions into replayed fences, three cycles after arrival, and engine fences
  assign replay_in   = hub_fence_req.valid && hub_fence_req.fence.replay;
  assign replay_done = replay_shift_q[2];
  assign engine_done = fence_event_done && !replay_done;
  assign wake_flush  = fence_ptw_kill.valid && !fence_l1_req.start;

  // Track fences in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_open_q <= 1'b0;
      local_open_q <= 1'b0;
      hub_open_q <= 1'b0;
      bcast_open_q <= 1'b0;
      active_q <= 1'b0;
      wake_owed_q <= 1'b0;
      wake_off_owed_q <= 1'b0;
      replay_shift_q <= '0;
    end else begin
      if (core_fence_req.valid && fence_core_ready) core_open_q <= 1'b1;
      else if (fence_core_done) core_open_q <= 1'b0;
      if (core_fence_req.valid && fence_core_ready && !core_fence_req.fence.broadcast) begin
        local_open_q <= 1'b1;
      end else if (fence_core_done) begin
        local_open_q <= 1'b0;
      end
      if (fence_hub_bcast.valid) bcast_open_q <= 1'b1;
      else if (hub_fence_sync) bcast_open_q <= 1'b0;
      if (hub_fence_req.valid && !hub_fence_req.fence.replay) hub_open_q <= 1'b1;
      else if (fence_hub_ack && !replay_done) hub_open_q <= 1'b0;
      if (fence_l1_req.start) active_q <= 1'b1;
      else if (engine_done) active_q <= 1'b0;
      if (pwr_fence_wake_ret || pwr_fence_wake_off) wake_owed_q <= 1'b1;
      else if (wake_flush) wake_owed_q <= 1'b0;
      if (pwr_fence_wake_off) wake_off_owed_q <= 1'b1;
      else if (wake_flush) wake_off_owed_q <= 1'b0;
      replay_shift_q <= {replay_shift_q[1:0], replay_in};
    end
  end

  // Core port
  a_ready_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_core_ready |-> !core_open_q || fence_core_done);
  a_done_only_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_core_done |-> core_open_q);
  a_bcast_is_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_hub_bcast.valid |-> fence_hub_bcast.fence.broadcast && !bcast_open_q);
  a_bcast_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_fence_req.valid && fence_core_ready && core_fence_req.fence.broadcast |=>
      fence_bcast_pending);
  a_bcast_pending_until_sync :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_bcast_pending |-> bcast_open_q || fence_hub_bcast.valid);

  // Hub port: one normal fence unacknowledged, and no replay behind it
  a_hub_one_unacknowledged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) hub_fence_req.valid |-> !hub_open_q);
  a_ack_after_delivery :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_hub_ack |-> hub_open_q || replay_done);

  // Replay pipeline: one invalidate and one ack per replayed fence, at fixed offsets
  a_replay_inval :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      replay_in |-> ##REPLAY_INVAL_CYCLES fence_l1_req.inval && !fence_l1_req.start &&
      (fence_l1_req.fence == $past(
      hub_fence_req.fence, REPLAY_INVAL_CYCLES
  ) || fence_l1_req.fence.kind == FENCE_FLUSH_ALL));
  a_replay_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      replay_done |-> fence_hub_ack && fence_event_done);

  // Replays skip the start, L2 and drain steps
  a_start_needs_fence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_l1_req.start |-> local_open_q || hub_open_q);
  a_l2_needs_fence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_l2_req.valid |-> active_q || fence_l1_req.start || wake_flush);

  // Start step
  a_start_together :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_l1_req.start |-> fence_ptw_kill.valid);
  a_start_l2 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_l1_req.start |-> fence_l2_req.valid && fence_l2_req.op == L2F_START);
  a_start_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_l1_req.start |-> !active_q);
  a_start_not_inval :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(fence_l1_req.start && fence_l1_req.inval));

  // The walker sees the fence from its grant to its start and can hold it there
  a_start_after_check :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_l1_req.start |-> $past(fence_ptw_probe.valid && !ptw_fence_hold) &&
      $past(fence_ptw_probe.fence) == fence_ptw_kill.fence);

  a_hold_keeps_probe :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_ptw_probe.valid && ptw_fence_hold |=> fence_ptw_probe.valid && $stable(
      fence_ptw_probe.fence
  ) && !fence_l1_req.start);

  a_probe_not_replay :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_ptw_probe.valid |-> !fence_ptw_probe.fence.replay);

  // The L2 must take L2F_START in its first cycle, or the walker kill runs ahead of the
  // MSHR marking
  a_l2_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_l2_req.valid && fence_l2_req.op == L2F_START |-> l2_fence_ready);

  // L2 handshake
  a_l2_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_l2_req.valid && !l2_fence_ready |=> fence_l2_req.valid && $stable(
      fence_l2_req
  ));

  // Wake invalidation: walk caches and L2 together in one cycle, the L1s too after OFF
  a_wake_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wake_flush |-> wake_owed_q);
  a_wake_flush_all :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wake_flush |-> fence_ptw_kill.fence.kind == FENCE_FLUSH_ALL && fence_l2_req.valid &&
      fence_l2_req.op == L2F_FLASH_ALL && l2_fence_ready && !active_q);
  a_wake_l1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wake_flush && wake_off_owed_q |-> fence_l1_req.inval &&
      fence_l1_req.fence.kind == FENCE_FLUSH_ALL);

  // Open and idle
  a_open_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_l1_open |=> fence_l1_open);
  a_idle_nothing_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_idle |-> (!active_q || fence_event_done) && (!hub_open_q || fence_hub_ack) &&
      !bcast_open_q && replay_shift_q[1:0] == '0 && (!wake_owed_q || wake_flush));

endmodule

bind zt_fence zt_fence_checker u_fence_checker (.*);
