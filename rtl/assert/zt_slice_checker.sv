// Slice power-port assertions

module zt_slice_checker
  import zt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          ret_hold,
    input zt_pwr_slice_t pwr_slice_ctl,
    input zt_pwr_slice_t pwr_ctl_q,
    input zt_fence_req_t hub_slice_fence
);

  logic woken_q;
  logic reset_seen;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Remember a wake pulse on the slice port since the last reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) woken_q <= 1'b0;
    else if (pwr_slice_ctl.wake_ret || pwr_slice_ctl.wake_off) woken_q <= 1'b1;
  end

  // A frozen L1 would drop the wake flush, so the pulse must come after the freeze
  a_wake_after_freeze :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_ctl_q.wake_ret || pwr_ctl_q.wake_off |-> !ret_hold ##1 !ret_hold)
  else $error("zt_slice: wake pulse during the retention freeze");

  a_wake_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(pwr_ctl_q.wake_ret && pwr_ctl_q.wake_off))
  else $error("zt_slice: wake from RET and OFF in one cycle");

  // Replayed fences skip the L2 and walk-cache steps, so the slice must have been sent a wake
  // pulse, at the latest in the cycle of the fence
  a_replay_after_wake :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hub_slice_fence.valid && hub_slice_fence.fence.replay |->
      woken_q || pwr_slice_ctl.wake_ret || pwr_slice_ctl.wake_off)
  else $error("zt_slice: replayed fence before a wake pulse");

endmodule

bind zt_slice zt_slice_checker u_slice_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ret_hold       (ret_hold),
    .pwr_slice_ctl  (pwr_slice_ctl),
    .pwr_ctl_q      (pwr_ctl_q),
    .hub_slice_fence(hub_slice_fence)
);
