// Fence unit

module zt_fence
  import zt_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             pwr_fence_wake_ret,
    input  logic             pwr_fence_wake_off,
    input  zt_fence_req_t    core_fence_req,
    output logic             fence_core_ready,
    output logic             fence_core_done,
    output zt_fence_req_t    fence_hub_bcast,
    input  logic             hub_fence_sync,
    input  zt_fence_req_t    hub_fence_req,
    output logic             fence_hub_ack,
    output zt_l1_fence_t     fence_l1_req,
    output logic             fence_l1_open,
    output zt_l2_fence_req_t fence_l2_req,
    input  logic             l2_fence_ready,
    output zt_fence_req_t    fence_ptw_kill,
    output zt_fence_req_t    fence_ptw_probe,
    input  logic             ptw_fence_hold,
    output logic             fence_idle,
    output logic             fence_bcast_pending,
    output logic             fence_woken,
    output logic             fence_event_done
);

  localparam logic [7:0] SWEEP_LAST = 8'(L2_SETS - 1);

  typedef enum logic [2:0] {
    ENG_IDLE = 3'd0,
    ENG_START = 3'd1,
    ENG_L2 = 3'd2,
    ENG_DRAIN = 3'd3,
    ENG_SETTLE = 3'd4,
    ENG_INVAL = 3'd5,
    ENG_CHECK = 3'd6
  } eng_state_e;

  // Pick the L2 operation of a fence
  function automatic zt_l2_fence_op_e l2_op(input zt_fence_kind_e kind, input logic has_addr,
                                            input logic has_asid);
    unique case (kind)
      FENCE_SFENCE_VMA: l2_op = has_addr ? L2F_PROBE : has_asid ? L2F_SWEEP : L2F_FLASH_ALL;
      FENCE_HFENCE_VVMA: l2_op = has_addr ? L2F_PROBE : L2F_SWEEP;
      FENCE_HFENCE_GVMA: l2_op = L2F_FLASH_VIRT;
      default: l2_op = L2F_FLASH_ALL;
    endcase
  endfunction

  zt_fence_t flush_all_fence;

  // core port
  logic core_accept;
  logic core_busy_q;
  logic core_busy_d;
  logic core_ready_d;
  logic core_done_d;
  logic bcast_wait_q;
  logic bcast_wait_d;
  logic core_pend_q;
  logic core_pend_d;
  zt_fence_t core_pend_fence_q;

  // fences delivered by the hub
  logic hub_normal;
  logic hub_pend_q;
  logic hub_pend_d;
  zt_fence_t hub_pend_fence_q;

  // replay pipeline
  logic replay_valid_q;
  zt_fence_t replay_fence_q;
  logic replay_inval_q;

  // wake invalidation
  logic wake_ret_pend_q;
  logic wake_off_pend_q;
  logic wake_any;
  logic wake_now;
  logic wake_l1_now;
  logic wake_pulse;
  logic woken_d;

  // engine
  eng_state_e eng_state_q;
  eng_state_e eng_state_d;
  zt_fence_t eng_fence_q;
  zt_fence_t eng_fence_d;
  logic eng_from_hub_q;
  logic eng_from_hub_d;
  logic hub_first_q;
  logic hub_first_d;
  logic l1_free;
  logic grant_hub;
  logic grant_core;
  logic eng_done;
  logic eng_probe;

  // registered outputs
  zt_l1_fence_t l1_req_d;
  zt_l2_fence_req_t l2_req_d;
  zt_fence_req_t ptw_kill_d;
  logic hub_ack_d;
  logic event_done_d;
  logic idle_d;
  logic bcast_valid_q;
  zt_fence_t bcast_fence_q;
  logic l1_start_q;
  logic l1_inval_q;
  zt_fence_t l1_fence_q;
  logic l2_valid_q;
  zt_l2_fence_op_e l2_op_q;
  logic [7:0] l2_index_q;
  zt_fence_t l2_fence_q;
  logic kill_valid_q;
  zt_fence_t kill_fence_q;

  // Drive the ports from flops
  assign fence_hub_bcast = '{valid: bcast_valid_q, fence: bcast_fence_q};
  assign fence_l1_req = '{start: l1_start_q, inval: l1_inval_q, fence: l1_fence_q};
  assign fence_l2_req = '{valid: l2_valid_q, op: l2_op_q, index: l2_index_q, fence: l2_fence_q};
  assign fence_ptw_kill = '{valid: kill_valid_q, fence: kill_fence_q};

  // Build the flush-all fence of a wake
  always_comb begin
    flush_all_fence = '0;
    flush_all_fence.kind = FENCE_FLUSH_ALL;
  end

  assign core_accept = core_fence_req.valid && fence_core_ready;
  assign hub_normal = hub_fence_req.valid && !hub_fence_req.fence.replay;

  // Run a wake invalidation once the engine is idle, which after a reset is at once
  assign wake_any = pwr_fence_wake_ret || pwr_fence_wake_off || wake_ret_pend_q || wake_off_pend_q;
  assign wake_now = wake_any && (eng_state_q == ENG_IDLE);
  assign wake_l1_now = wake_now && (pwr_fence_wake_off || wake_off_pend_q);

  // Report the wake done in the cycle its invalidation is on the L1, L2 and walker ports, and
  // clear the report with the next wake pulse
  assign wake_pulse = pwr_fence_wake_ret || pwr_fence_wake_off;
  assign woken_d = wake_now || (fence_woken && !wake_pulse);

  // Give the L1 port to a replayed fence first, because replays are never held back
  assign l1_free = !replay_valid_q;

  // Arbitrate local and delivered fences round-robin
  assign grant_hub   = (eng_state_q == ENG_IDLE) && !wake_now && l1_free && hub_pend_q &&
      (!core_pend_q || hub_first_q);
  assign grant_core  = (eng_state_q == ENG_IDLE) && !wake_now && l1_free && core_pend_q &&
      !grant_hub;

  assign hub_first_d = grant_hub ? 1'b0 : grant_core ? 1'b1 : hub_first_q;

  // Show the walker the fence from its grant until its start, so that the walker can hold it
  // while it covers a protected walk
  assign eng_probe = grant_hub || grant_core || (eng_state_q == ENG_CHECK);
  assign fence_ptw_probe = '{valid: eng_probe, fence: eng_fence_d};

  // Step the engine
  always_comb begin
    eng_state_d = eng_state_q;
    eng_fence_d = eng_fence_q;
    eng_from_hub_d = eng_from_hub_q;
    l1_req_d = '{start: 1'b0, inval: 1'b0, fence: fence_l1_req.fence};
    l2_req_d = fence_l2_req;
    ptw_kill_d = '{valid: 1'b0, fence: fence_ptw_kill.fence};
    eng_done = 1'b0;

    unique case (eng_state_q)
      ENG_IDLE: begin
        if (wake_now) begin
          l2_req_d   = '{valid: 1'b1, op: L2F_FLASH_ALL, index: '0, fence: flush_all_fence};
          ptw_kill_d = '{valid: 1'b1, fence: flush_all_fence};
        end else if (grant_hub || grant_core) begin
          eng_fence_d = grant_hub ? hub_pend_fence_q : core_pend_fence_q;
          eng_from_hub_d = grant_hub;
          l2_req_d.valid = 1'b0;
          eng_state_d = ENG_CHECK;
        end else begin
          l2_req_d.valid = 1'b0;
        end
      end

      // Start once no protected walk is covered and no replayed fence takes the L1 port
      ENG_CHECK: begin
        if (!ptw_fence_hold && l1_free) begin
          l1_req_d = '{start: 1'b1, inval: 1'b0, fence: eng_fence_q};
          ptw_kill_d = '{valid: 1'b1, fence: eng_fence_q};
          l2_req_d = '{valid: 1'b1, op: L2F_START, index: '0, fence: eng_fence_q};
          eng_state_d = ENG_START;
        end
      end

      ENG_START: begin
        if (l2_fence_ready) begin
          l2_req_d = '{
              valid: 1'b1,
              op: l2_op(eng_fence_q.kind, eng_fence_q.has_addr, eng_fence_q.has_asid),
              index: '0,
              fence: eng_fence_q
          };
          eng_state_d = ENG_L2;
        end
      end

      ENG_L2: begin
        if (l2_fence_ready) begin
          if (fence_l2_req.op == L2F_SWEEP && fence_l2_req.index != SWEEP_LAST) begin
            l2_req_d.index = fence_l2_req.index + 8'd1;
          end else begin
            l2_req_d = '{valid: 1'b1, op: L2F_DRAIN, index: '0, fence: eng_fence_q};
            eng_state_d = ENG_DRAIN;
          end
        end
      end

      // The last response is written by the L1 one cycle after the drain completes
      ENG_DRAIN: begin
        if (l2_fence_ready) begin
          l2_req_d.valid = 1'b0;
          eng_state_d = ENG_SETTLE;
        end
      end

      ENG_SETTLE: begin
        if (l1_free) begin
          l1_req_d = '{start: 1'b0, inval: 1'b1, fence: eng_fence_q};
          eng_state_d = ENG_INVAL;
        end
      end

      ENG_INVAL: begin
        eng_done = 1'b1;
        eng_state_d = ENG_IDLE;
      end

      default: eng_state_d = ENG_IDLE;
    endcase

    // Invalidate the L1s for a replayed fence, or flush them for a wake from OFF.
    // A flush in the same cycle as a replayed fence covers that fence too.
    if (replay_valid_q || wake_l1_now) begin
      l1_req_d = '{
          start: 1'b0,
          inval: 1'b1,
          fence: wake_l1_now ? flush_all_fence : replay_fence_q
      };
    end
  end

  // Track buffered fences
  assign hub_pend_d = hub_normal || (hub_pend_q && !grant_hub);
  assign core_pend_d = (core_accept && !core_fence_req.fence.broadcast) ||
      (core_pend_q && !grant_core);

  // Complete engine fences and replays in turn, and broadcasts on sync done
  assign hub_ack_d = (eng_done && eng_from_hub_q) || replay_inval_q;
  assign event_done_d = eng_done || replay_inval_q;
  assign core_done_d = (eng_done && !eng_from_hub_q) || (bcast_wait_q && hub_fence_sync);
  assign bcast_wait_d = (core_accept && core_fence_req.fence.broadcast) ||
      (bcast_wait_q && !hub_fence_sync);
  assign core_busy_d = (core_busy_q || core_accept) && !core_done_d;
  assign core_ready_d = !core_busy_d;

  // Report idle only with nothing buffered, executing, replaying or waiting for sync
  assign idle_d = (eng_state_d == ENG_IDLE) && !hub_pend_d && !core_busy_d &&
      !(hub_fence_req.valid && hub_fence_req.fence.replay) && !replay_valid_q &&
      !(wake_any && !wake_now);

  // Control and output flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q <= ENG_IDLE;
      eng_from_hub_q <= 1'b0;
      hub_first_q <= 1'b0;
      hub_pend_q <= 1'b0;
      core_pend_q <= 1'b0;
      core_busy_q <= 1'b0;
      bcast_wait_q <= 1'b0;
      replay_valid_q <= 1'b0;
      replay_inval_q <= 1'b0;
      wake_ret_pend_q <= 1'b0;
      wake_off_pend_q <= 1'b0;
      fence_core_ready <= 1'b0;
      fence_core_done <= 1'b0;
      fence_hub_ack <= 1'b0;
      bcast_valid_q <= 1'b0;
      l1_start_q <= 1'b0;
      l1_inval_q <= 1'b0;
      fence_l1_open <= 1'b0;
      l2_valid_q <= 1'b0;
      l2_op_q <= L2F_START;
      l2_index_q <= '0;
      kill_valid_q <= 1'b0;
      fence_idle <= 1'b0;
      fence_bcast_pending <= 1'b0;
      fence_woken <= 1'b0;
      fence_event_done <= 1'b0;
    end else begin
      eng_state_q <= eng_state_d;
      eng_from_hub_q <= eng_from_hub_d;
      hub_first_q <= hub_first_d;
      hub_pend_q <= hub_pend_d;
      core_pend_q <= core_pend_d;
      core_busy_q <= core_busy_d;
      bcast_wait_q <= bcast_wait_d;
      replay_valid_q <= hub_fence_req.valid && hub_fence_req.fence.replay;
      replay_inval_q <= replay_valid_q;
      wake_ret_pend_q <= (wake_ret_pend_q || pwr_fence_wake_ret) && !wake_now;
      wake_off_pend_q <= (wake_off_pend_q || pwr_fence_wake_off) && !wake_now;
      fence_core_ready <= core_ready_d;
      fence_core_done <= core_done_d;
      fence_hub_ack <= hub_ack_d;
      bcast_valid_q <= core_accept && core_fence_req.fence.broadcast;
      l1_start_q <= l1_req_d.start;
      l1_inval_q <= l1_req_d.inval;
      fence_l1_open <= 1'b1;
      l2_valid_q <= l2_req_d.valid;
      l2_op_q <= l2_req_d.op;
      l2_index_q <= l2_req_d.index;
      kill_valid_q <= ptw_kill_d.valid;
      fence_idle <= idle_d;
      fence_bcast_pending <= bcast_wait_d;
      fence_woken <= woken_d;
      fence_event_done <= event_done_d;
    end
  end

  // Fence payload flops, loaded only with their valid
  always_ff @(posedge clk) begin
    if (hub_normal) hub_pend_fence_q <= hub_fence_req.fence;
    if (hub_fence_req.valid && hub_fence_req.fence.replay) replay_fence_q <= hub_fence_req.fence;
    if (core_accept) core_pend_fence_q <= core_fence_req.fence;
    if (core_accept) bcast_fence_q <= core_fence_req.fence;
    if (grant_hub || grant_core) eng_fence_q <= eng_fence_d;
    if (l1_req_d.start || l1_req_d.inval) l1_fence_q <= l1_req_d.fence;
    if (l2_req_d.valid) l2_fence_q <= l2_req_d.fence;
    if (ptw_kill_d.valid) kill_fence_q <= ptw_kill_d.fence;
  end

endmodule
