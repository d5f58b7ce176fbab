// Power agent of one core

module zt_pwr
  import zt_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  zt_pwr_req_t    pctl_pwr_req,
    output zt_pwr_rsp_t    pwr_pctl_rsp,
    input  logic           rst_pwr_reset,
    input  logic           rst_pwr_ret_reset,
    input  logic           rst_pwr_closing,
    input  zt_slice_pwr_t  slice_pwr_status,
    output zt_pwr_slice_t  pwr_slice_ctl,
    output logic           pwr_slice_clamp,
    output logic           pwr_ports_open,
    output zt_core_state_e pwr_hub_state,
    output logic           pwr_hub_reset,
    output logic           pwr_hub_commit,
    output logic           pwr_hub_idle,
    input  logic           hub_pwr_busy,
    input  logic           hub_pwr_replay_done,
    input  logic           hub_pwr_hold,
    input  logic           guard_pwr_busy
);

  zt_core_state_e state_q;
  zt_core_state_e state_d;
  logic target_off_q;
  logic target_off_d;
  logic auto_wake_q;
  logic auto_wake_d;
  logic waking_q;
  logic waking_d;
  logic seq_q;
  logic seq_d;
  logic req_sync;
  logic closing_sync;
  logic answered;
  logic request;
  logic want_run;
  logic want_sleep;
  logic want_other;
  logic report_current;
  logic closed_report;
  logic woken_report;
  logic drain_start;
  logic accept;
  logic deny;
  logic wake_ret;
  logic wake_off;
  logic asleep_d;
  zt_core_state_e reset_state;

  zt_sync u_sync_req (
      .clk       (clk),
      .rst_n     (rst_n),
      .data_async(pctl_pwr_req.req),
      .data_sync (req_sync)
  );

  // Take the port close through one synchronizer, because it falls with core_rst_n at any time
  zt_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_closing (
      .clk       (clk),
      .rst_n     (rst_n),
      .data_async(rst_pwr_closing),
      .data_sync (closing_sync)
  );

  // Decode a request not yet answered. The state field is held stable from the rise of req until
  // the answer, so it is sampled without a synchronizer.
  assign answered = pwr_pctl_rsp.accept || pwr_pctl_rsp.deny;
  assign request = req_sync && !answered;
  assign want_run = request && (pctl_pwr_req.state == PWR_RUN);
  assign want_sleep = request && (pctl_pwr_req.state == PWR_RET || pctl_pwr_req.state == PWR_OFF);
  assign want_other = request && !want_run && !want_sleep;

  // Read the slice's reports only when they echo the current request
  assign report_current = (slice_pwr_status.seq == seq_q);
  assign closed_report = slice_pwr_status.closed && report_current;
  assign woken_report = slice_pwr_status.woken && report_current;
  assign reset_state = rst_pwr_ret_reset ? CS_ASLEEP_OFF : CS_ASLEEP_RET;

  // Report idle only while the guard holds nothing of the slice. An atomic sent before a slice
  // reset holds the guard after the slice itself reports idle, and sleep waits for it.
  assign pwr_hub_idle = slice_pwr_status.idle && !guard_pwr_busy;

  // Step the core state
  always_comb begin
    state_d = state_q;
    target_off_d = target_off_q;
    auto_wake_d = auto_wake_q;
    waking_d = waking_q;
    accept = 1'b0;
    deny = 1'b0;
    wake_ret = 1'b0;
    wake_off = 1'b0;

    unique case (state_q)
      CS_AWAKE: begin
        if (rst_pwr_reset) begin
          state_d = reset_state;
          auto_wake_d = 1'b1;
          deny = request;
        end else if (want_run || want_other) begin
          deny = 1'b1;
        end else if (want_sleep && report_current) begin
          state_d = CS_DRAINING;
          target_off_d = (pctl_pwr_req.state == PWR_OFF);
        end
      end

      CS_DRAINING: begin
        if (rst_pwr_reset) begin
          state_d = reset_state;
          auto_wake_d = 1'b1;
          deny = request;
        end else if (!req_sync) begin
          state_d = CS_AWAKE;
        end else if (closed_report) begin
          if (slice_pwr_status.bcast_pending) begin
            state_d = CS_AWAKE;
            deny = 1'b1;
          end else if (pwr_hub_idle && !hub_pwr_busy) begin
            state_d = target_off_q ? CS_ASLEEP_OFF : CS_ASLEEP_RET;
            accept = 1'b1;
          end
        end
      end

      CS_ASLEEP_RET, CS_ASLEEP_OFF: begin
        deny = want_sleep || want_other;
        if (rst_pwr_reset) begin
          waking_d = 1'b0;
          auto_wake_d = auto_wake_q || waking_q;
          if (rst_pwr_ret_reset) state_d = CS_ASLEEP_OFF;
        end else if (waking_q) begin
          if (woken_report) begin
            state_d = CS_AWAKE;
            waking_d = 1'b0;
            accept = want_run;
          end
        end else if ((want_run || auto_wake_q) && !closing_sync) begin
          // The freeze follows the port close by six cycles, so a pulse sent before the close
          // has passed the synchronizer is flushed by the slice before the freeze
          if (state_q == CS_ASLEEP_RET) begin
            state_d = CS_REPLAY;
            wake_ret = 1'b1;
            auto_wake_d = 1'b0;
          end else if (!hub_pwr_hold) begin
            wake_off = 1'b1;
            waking_d = 1'b1;
            auto_wake_d = 1'b0;
          end
        end
      end

      CS_REPLAY: begin
        if (rst_pwr_reset) begin
          state_d = reset_state;
          auto_wake_d = 1'b1;
          deny = want_sleep || want_other;
        end else if (want_sleep || want_other) begin
          deny = 1'b1;
        end else if (hub_pwr_replay_done && woken_report && !hub_pwr_hold) begin
          state_d = CS_AWAKE;
          accept = want_run;
        end
      end

      default: begin
        state_d = CS_ASLEEP_OFF;
        auto_wake_d = 1'b1;
      end
    endcase
  end

  // Every change of state is a commit, and the hub starts no broadcast in its cycle
  assign pwr_hub_commit = (state_d != state_q);

  // Number each drain and each wake. A new drain waits above for the echo of the previous
  // request, so one bit tells the current report from any report still in the registers.
  assign drain_start = (state_q == CS_AWAKE) && (state_d == CS_DRAINING);
  assign seq_d = seq_q ^ (drain_start || wake_ret || wake_off);

  // Release the clamp as a wake starts, because the wake report and the acknowledgments of the
  // replay come through it
  assign asleep_d = (state_d == CS_ASLEEP_RET || state_d == CS_ASLEEP_OFF) && !waking_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CS_ASLEEP_OFF;
      target_off_q <= 1'b0;
      auto_wake_q <= 1'b1;
      waking_q <= 1'b0;
      seq_q <= 1'b0;
      pwr_pctl_rsp <= '0;
      pwr_slice_ctl <= '{drain: 1'b1, wake_ret: 1'b0, wake_off: 1'b0, seq: 1'b0};
      pwr_slice_clamp <= 1'b1;
    end else begin
      state_q <= state_d;
      target_off_q <= target_off_d;
      auto_wake_q <= auto_wake_d;
      waking_q <= waking_d;
      seq_q <= seq_d;
      if (!req_sync) pwr_pctl_rsp <= '0;
      else if (accept) pwr_pctl_rsp.accept <= 1'b1;
      else if (deny) pwr_pctl_rsp.deny <= 1'b1;
      pwr_slice_ctl <= '{
          drain: (state_d != CS_AWAKE),
          wake_ret: wake_ret,
          wake_off: wake_off,
          seq: seq_d
      };
      pwr_slice_clamp <= asleep_d;
    end
  end

  assign pwr_hub_state  = state_q;
  assign pwr_hub_reset  = rst_pwr_reset;
  assign pwr_ports_open = (state_q == CS_AWAKE);

endmodule
