// Formal harness of the hub and power agents

module zt_hub_formal
  import zt_pkg::*;
#(
    parameter int unsigned CORES = 2,
    parameter int unsigned SQ_DEPTH = 4,
    parameter int unsigned TAG_W = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input zt_pwr_req_t [CORES-1:0] pctl_pwr_req,
    input logic        [CORES-1:0] rst_pwr_reset,
    input logic        [CORES-1:0] rst_pwr_ret_reset,
    input logic        [CORES-1:0] rst_pwr_closing,
    input logic        [CORES-1:0] core_bcast_valid,
    input logic        [CORES-1:0][TAG_W-1:0] core_bcast_tag,
    input logic        [CORES-1:0] core_busy,
    input logic        [CORES-1:0] core_ack,
    input logic        [CORES-1:0] slice_wake_done,
    input zt_core_state_e [CORES-1:0] core_state_next
);

  localparam int unsigned OPEN_W = 6;

  // power agents and hub
  zt_pwr_rsp_t    [CORES-1:0] pwr_pctl_rsp;
  zt_slice_pwr_t  [CORES-1:0] slice_pwr_status;
  zt_pwr_slice_t  [CORES-1:0] pwr_slice_ctl;
  logic           [CORES-1:0] pwr_slice_clamp;
  logic           [CORES-1:0] pwr_ports_open;
  zt_core_state_e [CORES-1:0] pwr_hub_state;
  logic           [CORES-1:0] pwr_hub_reset;
  logic           [CORES-1:0] pwr_hub_commit;
  logic                       hub_pwr_busy;
  logic           [CORES-1:0] hub_pwr_replay_done;
  logic           [CORES-1:0] hub_pwr_hold;
  zt_fence_req_t  [CORES-1:0] slice_hub_bcast;
  logic           [CORES-1:0] hub_slice_sync;
  zt_fence_req_t  [CORES-1:0] hub_slice_fence;
  logic           [CORES-1:0] slice_hub_ack;
  logic           [CORES-1:0] slice_hub_idle;
  logic           [CORES-1:0] hub_perf_overflow;
  logic           [CORES-1:0] hub_guard_discard_clear;
  zt_apb_rsp_t                hub_apb_rsp;
  zt_bank_req_t   [CORES-1:0] hub_perf_req;

  // slice models
  zt_pwr_slice_t  [CORES-1:0] slice_ctl_q;
  logic           [CORES-1:0] slice_accept;
  logic           [CORES-1:0] slice_wait_q;
  logic           [CORES-1:0] slice_wait_d;
  logic           [CORES-1:0] slice_pending_q;
  logic           [CORES-1:0] slice_idle_q;
  logic           [CORES-1:0] slice_idle_d;
  logic           [CORES-1:0] slice_woken_q;
  logic           [CORES-1:0][OPEN_W-1:0] slice_open_q;
  zt_fence_req_t  [CORES-1:0] slice_bcast_q;

  // checker state
  zt_core_state_e [CORES-1:0] state_prev_q;
  logic           [CORES-1:0] reset_prev_q;
  logic           [CORES-1:0] wait_prev_q;
  zt_pwr_req_t    [CORES-1:0] req_prev_q;
  logic started_q = 1'b0;

  function automatic logic asleep_next(input zt_core_state_e state);
    return (state == CS_ASLEEP_RET) || (state == CS_ASLEEP_OFF);
  endfunction

  for (genvar core = 0; core < CORES; core++) begin : g_core
`ifdef ZT_PWR_CONTRACT
    // Step the core state as the power agent may, without its handshake and report timing
    zt_core_state_e state_q;
    zt_core_state_e state_d;
    logic asleep;
    logic wake_open_q;

    assign state_d = core_state_next[core];
    assign asleep = (state_q == CS_ASLEEP_RET) || (state_q == CS_ASLEEP_OFF);
    assign pwr_hub_state[core] = state_q;
    assign pwr_hub_reset[core] = rst_pwr_reset[core];
    assign pwr_hub_commit[core] = (state_d != state_q);
    assign pwr_ports_open[core] = (state_q == CS_AWAKE);
    assign pwr_slice_ctl[core] = '{drain: (state_q != CS_AWAKE), wake_ret: 1'b0, wake_off: 1'b0, seq: 1'b0};

    always_ff @(posedge clk) begin
      if (!rst_n) state_q <= CS_ASLEEP_OFF;
      else state_q <= state_d;
    end

    // Open a wake from OFF in any cycle without hold or reset. The agent checks the hold as the
    // wake starts and not again when the woken report ends it. The rules leave out the report
    // timing, so a wake may also start and end in one cycle.
    always_ff @(posedge clk) begin
      if (!rst_n) wake_open_q <= 1'b0;
      else wake_open_q <= (state_q == CS_ASLEEP_OFF) && (state_d == CS_ASLEEP_OFF) &&
          !rst_pwr_reset[core] && (wake_open_q || !hub_pwr_hold[core]);
    end

    always_comb begin
      if (rst_n && rst_pwr_reset[core] && !asleep) begin
        assume ((state_d == CS_ASLEEP_RET) || (state_d == CS_ASLEEP_OFF));
      end else if (rst_n && rst_pwr_reset[core]) begin
        assume ((state_d == state_q) || (state_d == CS_ASLEEP_OFF));
      end else if (rst_n) begin
        unique case (state_q)
          CS_AWAKE: assume ((state_d == CS_AWAKE) || (state_d == CS_DRAINING));
          CS_DRAINING: begin
            assume (state_d != CS_REPLAY);
            if (asleep_next(state_d)) begin
              assume (!slice_wait_q[core] && !hub_pwr_busy && (slice_open_q[core] == '0) &&
                      !hub_slice_fence[core].valid);
            end
          end
          CS_ASLEEP_RET: assume (state_d != CS_AWAKE && state_d != CS_DRAINING);
          CS_ASLEEP_OFF: begin
            assume ((state_d == CS_ASLEEP_OFF) || (state_d == CS_AWAKE));
            if (state_d == CS_AWAKE) assume (wake_open_q || !hub_pwr_hold[core]);
          end
          CS_REPLAY: begin
            assume ((state_d == CS_REPLAY) || (state_d == CS_AWAKE));
            if (state_d == CS_AWAKE) assume (hub_pwr_replay_done[core] && !hub_pwr_hold[core]);
          end
          default: assume (state_d == CS_ASLEEP_OFF);
        endcase
      end
    end
`else
    zt_pwr u_pwr (
        .clk                (clk),
        .rst_n              (rst_n),
        .pctl_pwr_req       (pctl_pwr_req[core]),
        .pwr_pctl_rsp       (pwr_pctl_rsp[core]),
        .rst_pwr_reset      (rst_pwr_reset[core]),
        .rst_pwr_ret_reset  (rst_pwr_ret_reset[core]),
        .rst_pwr_closing    (rst_pwr_closing[core]),
        .slice_pwr_status   (slice_pwr_status[core]),
        .pwr_slice_ctl      (pwr_slice_ctl[core]),
        .pwr_slice_clamp    (pwr_slice_clamp[core]),
        .pwr_ports_open     (pwr_ports_open[core]),
        .pwr_hub_state      (pwr_hub_state[core]),
        .pwr_hub_reset      (pwr_hub_reset[core]),
        .pwr_hub_commit     (pwr_hub_commit[core]),
        .pwr_hub_idle       (),
        .hub_pwr_busy       (hub_pwr_busy),
        .hub_pwr_replay_done(hub_pwr_replay_done[core]),
        .hub_pwr_hold       (hub_pwr_hold[core]),
        .guard_pwr_busy     (1'b0)
    );
`endif

    // Accept a broadcast from the core only through open ports, one at a time
    assign slice_accept[core] = core_bcast_valid[core] && pwr_ports_open[core] &&
        !rst_pwr_reset[core] && !slice_wait_q[core];
    assign slice_wait_d[core] = slice_accept[core] || (slice_wait_q[core] && !hub_slice_sync[core]);
    assign slice_idle_d[core] = !core_busy[core] && !slice_wait_d[core] &&
        (slice_open_q[core] == '0) && !hub_slice_fence[core].valid;
    assign slice_hub_bcast[core] = slice_bcast_q[core];
    assign slice_hub_ack[core] = core_ack[core] && (slice_open_q[core] != '0);
    assign slice_hub_idle[core] = slice_idle_q[core];

    // Report closed, idle and pending through one register, as the slice does
    always_ff @(posedge clk) begin
      if (!rst_n || rst_pwr_reset[core]) begin
        slice_ctl_q[core] <= '0;
        slice_wait_q[core] <= 1'b0;
        slice_pending_q[core] <= 1'b0;
        slice_idle_q[core] <= 1'b0;
        slice_open_q[core] <= '0;
        slice_bcast_q[core] <= '0;
        slice_pwr_status[core] <= '0;
        slice_woken_q[core] <= 1'b0;
      end else begin
        slice_ctl_q[core] <= pwr_slice_ctl[core];
        slice_wait_q[core] <= slice_wait_d[core];
        slice_pending_q[core] <= slice_wait_d[core];
        slice_idle_q[core] <= slice_idle_d[core];
        slice_open_q[core] <= slice_open_q[core] + OPEN_W'(hub_slice_fence[core].valid) -
            OPEN_W'(slice_hub_ack[core]);
        slice_bcast_q[core].valid <= slice_accept[core];
        slice_bcast_q[core].fence <= '0;
        slice_bcast_q[core].fence.kind <= FENCE_SFENCE_VMA;
        slice_bcast_q[core].fence.has_asid <= 1'b1;
        slice_bcast_q[core].fence.asid <= zt_asid_t'(core_bcast_tag[core]);
        slice_bcast_q[core].fence.broadcast <= 1'b1;
        slice_pwr_status[core].closed <= slice_ctl_q[core].drain;
        slice_pwr_status[core].idle <= slice_idle_q[core];
        slice_pwr_status[core].bcast_pending <= slice_pending_q[core];
        // Finish the wake invalidation at any time from the cycle after the wake pulse, and echo
        // the request bit. The fence unit may be busy with a fence when the pulse comes.
        slice_woken_q[core] <= !(slice_ctl_q[core].wake_ret || slice_ctl_q[core].wake_off) &&
            (slice_woken_q[core] || slice_wake_done[core]);
        slice_pwr_status[core].woken <= slice_woken_q[core] &&
            !(slice_ctl_q[core].wake_ret || slice_ctl_q[core].wake_off);
        slice_pwr_status[core].seq <= slice_ctl_q[core].seq;
      end
    end

    // Track the previous cycle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_prev_q[core] <= CS_ASLEEP_OFF;
        reset_prev_q[core] <= 1'b0;
        wait_prev_q[core] <= 1'b0;
        req_prev_q[core] <= '0;
      end else begin
        state_prev_q[core] <= pwr_hub_state[core];
        reset_prev_q[core] <= rst_pwr_reset[core];
        wait_prev_q[core] <= slice_wait_q[core];
        req_prev_q[core] <= pctl_pwr_req[core];
      end
    end

    // Hold the requested state from the rise of req until the answer, and let it change once the
    // answer is seen
    always_comb begin
      if (started_q && req_prev_q[core].req && !pwr_pctl_rsp[core].accept &&
          !pwr_pctl_rsp[core].deny) begin
        assume (!pctl_pwr_req[core].req || (pctl_pwr_req[core].state == req_prev_q[core].state));
      end
    end

    // Assert the retention reset only inside the slice reset
    always_comb begin
      assume (!rst_pwr_ret_reset[core] || rst_pwr_reset[core]);
    end

`ifdef ZT_PROVE_HUB
    // Give sync done only to a core that waits for one
    always_comb begin
      if (started_q && rst_n && hub_slice_sync[core]) assert (slice_wait_q[core]);
    end

    // Reach a sync done, an accepted sleep and both wakes on a woken report
    always_comb begin
      if (started_q && rst_n) begin
        cover (hub_slice_sync[core]);
        cover (!reset_prev_q[core] && (state_prev_q[core] == CS_DRAINING) &&
               (pwr_hub_state[core] == CS_ASLEEP_RET));
        cover ((state_prev_q[core] == CS_ASLEEP_OFF) && (pwr_hub_state[core] == CS_AWAKE));
        cover ((state_prev_q[core] == CS_REPLAY) && (pwr_hub_state[core] == CS_AWAKE));
      end
    end

    // Accept no sleep with a broadcast pending
    always_comb begin
      if (started_q && rst_n && !reset_prev_q[core] && (state_prev_q[core] == CS_DRAINING) &&
          ((pwr_hub_state[core] == CS_ASLEEP_RET) || (pwr_hub_state[core] == CS_ASLEEP_OFF))) begin
        assert (!wait_prev_q[core]);
      end
    end
`endif
  end

  zt_hub #(
      .CORES   (CORES),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_hub (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slice_hub_bcast        (slice_hub_bcast),
      .hub_slice_sync         (hub_slice_sync),
      .hub_slice_fence        (hub_slice_fence),
      .slice_hub_ack          (slice_hub_ack),
      .pwr_hub_state          (pwr_hub_state),
      .pwr_hub_reset          (pwr_hub_reset),
      .pwr_hub_commit         (pwr_hub_commit),
      .hub_pwr_replay_done    (hub_pwr_replay_done),
      .hub_pwr_busy           (hub_pwr_busy),
      .hub_pwr_hold           (hub_pwr_hold),
      .hub_perf_overflow      (hub_perf_overflow),
      .slice_hub_idle         (slice_hub_idle),
      .guard_hub_discard      ('0),
      .hub_guard_discard_clear(hub_guard_discard_clear),
      .apb_hub_req            ('0),
      .hub_apb_rsp            (hub_apb_rsp),
      .hub_perf_req           (hub_perf_req),
      .perf_hub_rsp           ('0)
  );

  // Reset everything in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    assume (rst_n == started_q);
  end

endmodule
