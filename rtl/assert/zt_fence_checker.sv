// Fence unit assertions

module zt_fence_checker
  import zt_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             wake_flush_l1,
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
    input logic             fence_idle,
    input logic             fence_event_done
);

  logic core_open_q;
  logic hub_open_q;
  logic bcast_open_q;
  logic active_q;
  logic flushed_q;
  logic reset_seen;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Track fences in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_open_q <= 1'b0;
      hub_open_q <= 1'b0;
      bcast_open_q <= 1'b0;
      active_q <= 1'b0;
      flushed_q <= 1'b0;
    end else begin
      if (core_fence_req.valid && fence_core_ready) core_open_q <= 1'b1;
      else if (fence_core_done) core_open_q <= 1'b0;
      if (fence_hub_bcast.valid) bcast_open_q <= 1'b1;
      else if (hub_fence_sync) bcast_open_q <= 1'b0;
      if (hub_fence_req.valid) hub_open_q <= 1'b1;
      else if (fence_hub_ack) hub_open_q <= 1'b0;
      if (fence_l1_req.start) active_q <= 1'b1;
      else if (fence_event_done) active_q <= 1'b0;
      if (fence_l1_req.inval && fence_l1_req.fence.kind == FENCE_FLUSH_ALL) flushed_q <= 1'b1;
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

  // Hub port
  a_hub_one_unacknowledged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) hub_fence_req.valid |-> !hub_open_q);
  a_ack_after_delivery :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_hub_ack |-> hub_open_q);

  // Start step
  a_start_together :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_l1_req.start == fence_ptw_kill.valid);
  a_start_l2 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_l1_req.start |-> fence_l2_req.valid && fence_l2_req.op == L2F_START);
  a_start_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_l1_req.start |-> !active_q);
  a_start_not_inval :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(fence_l1_req.start && fence_l1_req.inval));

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

  // Wake flush and open
  a_open_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_l1_open |=> fence_l1_open);
  a_open_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_l1_open && wake_flush_l1 |-> flushed_q);
  a_idle_nothing_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_idle |-> (!active_q || fence_event_done) && (!hub_open_q || fence_hub_ack) &&
      !bcast_open_q);

endmodule

bind zt_fence zt_fence_checker u_fence_checker (.*);
