// Slice power-port assertions

module zt_slice_checker
  import zt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          ret_hold,
    input zt_pwr_slice_t pwr_slice_ctl,
    input zt_pwr_slice_t pwr_ctl_q,
    input zt_fence_req_t hub_slice_fence,
    input zt_lookup_req_t [DTLB_PORTS-1:0] lsu_dtlb_req,
    input logic [DTLB_PORTS-1:0] dtlb_lsu_ready,
    input zt_lookup_req_t ifu_itlb_req,
    input logic itlb_ifu_ready,
    input zt_fence_req_t core_fence_req,
    input logic fence_core_ready,
    input zt_l2_fence_req_t fence_l2_req,
    input zt_fence_req_t fence_ptw_kill,
    input zt_slice_pwr_t slice_pwr_status_d
);

  logic woken_q;
  logic flash_q;
  logic flash_now;
  logic taken;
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

  // Remember the wake invalidation on the L2 and walker ports since the last wake pulse
  assign flash_now = fence_l2_req.valid && fence_l2_req.op == L2F_FLASH_ALL &&
      fence_ptw_kill.valid && fence_ptw_kill.fence.kind == FENCE_FLUSH_ALL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flash_q <= 1'b0;
    else if (pwr_ctl_q.wake_ret || pwr_ctl_q.wake_off) flash_q <= 1'b0;
    else if (flash_now) flash_q <= 1'b1;
  end

  always_comb begin
    taken = (ifu_itlb_req.valid && itlb_ifu_ready) || (core_fence_req.valid && fence_core_ready);
    for (int p = 0; p < DTLB_PORTS; p++) taken |= lsu_dtlb_req[p].valid && dtlb_lsu_ready[p];
  end

  // The closed report is built one cycle after drain reaches the slice, so the ports must be
  // closed from that cycle on while drain is still asked for
  a_closed_ports :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_ctl_q.drain && pwr_slice_ctl.drain |-> !taken)
  else $error("zt_slice: lookup or fence taken while the slice reports closed");

  // Report a wake done only once its invalidation is on the ports
  a_woken_after_flash :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slice_pwr_status_d.woken |-> flash_q || flash_now)
  else $error("zt_slice: wake reported before its invalidation");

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
    .hub_slice_fence(hub_slice_fence),
    .lsu_dtlb_req   (lsu_dtlb_req),
    .dtlb_lsu_ready (dtlb_lsu_ready),
    .ifu_itlb_req   (ifu_itlb_req),
    .itlb_ifu_ready (itlb_ifu_ready),
    .core_fence_req (core_fence_req),
    .fence_core_ready(fence_core_ready),
    .fence_l2_req   (fence_l2_req),
    .fence_ptw_kill (fence_ptw_kill),
    .slice_pwr_status_d(slice_pwr_status_d)
);
