// Power agent assertions

module zt_pwr_checker
  import zt_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input zt_pwr_req_t    pctl_pwr_req,
    input zt_pwr_rsp_t    pwr_pctl_rsp,
    input logic           req_sync,
    input logic           rst_pwr_reset,
    input logic           closing_sync,
    input logic           wake_ret,
    input logic           wake_off,
    input zt_slice_pwr_t  slice_pwr_status,
    input zt_pwr_slice_t  pwr_slice_ctl,
    input logic           pwr_slice_clamp,
    input logic           pwr_ports_open,
    input zt_core_state_e state_q,
    input zt_core_state_e state_d,
    input logic           seq_q,
    input logic           pwr_hub_commit,
    input logic           pwr_hub_idle,
    input logic           hub_pwr_busy,
    input logic           hub_pwr_replay_done,
    input logic           hub_pwr_hold,
    input logic           guard_pwr_busy
);

  logic reset_seen;
  logic asleep;
  logic answer;
  logic answered_q;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign asleep = (state_q == CS_ASLEEP_RET) || (state_q == CS_ASLEEP_OFF);
  assign answer = pwr_pctl_rsp.accept || pwr_pctl_rsp.deny;

  // Four-phase handshake
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(pwr_pctl_rsp.accept && pwr_pctl_rsp.deny))
  else $error("accept and deny together");

  a_answer_with_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(answer) |-> $past(req_sync))
  else $error("answer without a request");

  a_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      answer && req_sync |=> $stable(pwr_pctl_rsp))
  else $error("answer changed while the request is raised");

  a_answer_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !req_sync |=> !answer)
  else $error("answer held after the request dropped");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $fell(pctl_pwr_req.req) |-> answer)
  else $error("power controller dropped its request before the answer");

  // Mark a raised request as answered from the cycle after its first answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answered_q <= 1'b0;
    else answered_q <= pctl_pwr_req.req && (answered_q || answer);
  end

  // The state may change in the cycle in which the answer is first seen, because the agent has
  // read it for the last time in the cycle before
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pctl_pwr_req.req && $past(pctl_pwr_req.req) && !answer && !answered_q |->
      $stable(pctl_pwr_req.state))
  else $error("power controller changed the requested state before the answer");

  // An accept matches the state reached. The requested state is taken from the cycle before the
  // accept, because the controller may change it as soon as it sees the answer.
  a_accept_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(pwr_pctl_rsp.accept) |->
      ($past(pctl_pwr_req.state) == PWR_RUN && state_q == CS_AWAKE) ||
      ($past(pctl_pwr_req.state) == PWR_RET && asleep) ||
      ($past(pctl_pwr_req.state) == PWR_OFF && state_q == CS_ASLEEP_OFF))
  else $error("accept does not match the core state");

  // Accept sleep only from a closed, idle slice with no broadcast pending or in service and no
  // atomic out
  a_sleep_rules :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state_q == CS_DRAINING && (state_d == CS_ASLEEP_RET || state_d == CS_ASLEEP_OFF) &&
      !rst_pwr_reset |->
      slice_pwr_status.closed && slice_pwr_status.seq == seq_q && slice_pwr_status.idle &&
      !slice_pwr_status.bcast_pending && !hub_pwr_busy && !guard_pwr_busy)
  else $error("sleep accepted with the slice busy, open, with a broadcast pending or an atomic out");

  // Report idle only when neither the slice nor the guard holds the drain
  a_idle_guard :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_hub_idle |-> slice_pwr_status.idle && !guard_pwr_busy)
  else $error("idle reported with the slice busy or an atomic held in the guard");

  // Accept a sleep that waits for nothing but idle once idle is reported
  a_idle_accepts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state_q == CS_DRAINING && req_sync && !rst_pwr_reset && slice_pwr_status.closed &&
      slice_pwr_status.seq == seq_q && !slice_pwr_status.bcast_pending && !hub_pwr_busy &&
      pwr_hub_idle |-> (state_d == CS_ASLEEP_RET || state_d == CS_ASLEEP_OFF))
  else $error("sleep refused while idle is reported");

  // Open the ports after a wake only on the slice's report of that wake
  a_wake_report :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state_q != CS_AWAKE && state_q != CS_DRAINING && state_d == CS_AWAKE |->
      slice_pwr_status.woken && slice_pwr_status.seq == seq_q)
  else $error("AWAKE entered without the wake report");

  // Send no wake once the ports have closed for a reset
  a_wake_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wake_ret || wake_off |-> !closing_sync)
  else $error("wake pulse sent after the ports closed for a reset");

  // Number every drain and wake, and send the number with the request
  a_seq_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_slice_ctl.seq == seq_q)
  else $error("request number on the slice port differs from the agent's");

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $rose(pwr_slice_ctl.wake_ret) || $rose(pwr_slice_ctl.wake_off) ||
      ($past(state_q) == CS_AWAKE && state_q == CS_DRAINING) |-> seq_q != $past(seq_q))
  else $error("drain or wake sent without a new request number");

  // Leave REPLAY only when the hub reports the queue drained
  a_replay_exit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state_q == CS_REPLAY && state_d == CS_AWAKE |-> hub_pwr_replay_done && !hub_pwr_hold)
  else $error("REPLAY left before the queue drained");

  // Every change of state is announced to the hub in its cycle
  a_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (state_d != state_q) |-> pwr_hub_commit)
  else $error("state change without a commit");

  // Lookups only while AWAKE, outputs clamped while asleep, ports closed otherwise
  a_open_awake :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_ports_open |-> state_q == CS_AWAKE)
  else $error("ports open outside AWAKE");

  a_drain_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state_q != CS_AWAKE |-> pwr_slice_ctl.drain)
  else $error("slice not told to drain outside AWAKE");

  a_wake_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(pwr_slice_ctl.wake_ret && pwr_slice_ctl.wake_off) &&
      (!pwr_slice_ctl.wake_ret || state_q == CS_REPLAY) &&
      (!pwr_slice_ctl.wake_off || state_q == CS_ASLEEP_OFF))
  else $error("wake pulse in the wrong state");

  a_clamp_asleep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_slice_clamp |-> asleep)
  else $error("clamp outside the sleep states");

endmodule

bind zt_pwr zt_pwr_checker u_pwr_checker (.*);
