// Hub state of one core

module zt_hub_core
  import zt_pkg::*;
#(
    parameter  int unsigned SQ_DEPTH   = SQ_DEPTH_DEFAULT,
    localparam int unsigned SQ_COUNT_W = $clog2(SQ_DEPTH + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  zt_fence_req_t                   slice_hub_bcast,
    input  zt_core_state_e                  pwr_hub_state,
    input  logic                            slice_hub_ack,
    input  logic                            hub_core_start,
    input  zt_fence_t                       hub_core_fence,
    input  logic                            hub_core_grant,
    input  logic                            hub_core_sync,
    output logic                            core_hub_request,
    output zt_fence_t                       core_hub_request_fence,
    output logic                            core_hub_asleep,
    output logic                            core_hub_ack_open_d,
    output logic                            core_hub_ack_open_q,
    output zt_fence_req_t                   hub_slice_fence,
    output logic                            hub_slice_sync,
    output logic           [SQ_COUNT_W-1:0] core_hub_sq_count,
    output logic                            core_hub_sq_marker
);

  logic request_q;
  logic request_d;
  zt_fence_t request_fence_q;
  logic bcast_accept;
  logic deliverable;
  logic deliver;
  logic deliver_q;
  zt_fence_t deliver_fence_q;

  // Classify the power state
  assign core_hub_asleep = (pwr_hub_state == CS_ASLEEP_RET) || (pwr_hub_state == CS_ASLEEP_OFF);
  assign deliverable = (pwr_hub_state == CS_AWAKE) || (pwr_hub_state == CS_DRAINING);

  // Hold one broadcast request, dropped when its core falls asleep
  assign bcast_accept = slice_hub_bcast.valid && !core_hub_asleep;
  assign request_d = bcast_accept || (request_q && !hub_core_grant && !core_hub_asleep);
  assign core_hub_request = request_q && !core_hub_asleep;
  assign core_hub_request_fence = request_fence_q;

  // Deliver or acknowledge at once, by the state sampled at the start of service
  assign deliver = hub_core_start && deliverable;

  // A delivered fence counts as acknowledged once the core stops taking fences
  assign core_hub_ack_open_d = deliver || (core_hub_ack_open_q && !slice_hub_ack && deliverable);

  // Drive the delivery port from flops
  assign hub_slice_fence = '{valid: deliver_q, fence: deliver_fence_q};

  // Report an empty sleep queue, because none is built
  assign core_hub_sq_count = '0;
  assign core_hub_sq_marker = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      core_hub_ack_open_q <= 1'b0;
      deliver_q <= 1'b0;
      hub_slice_sync <= 1'b0;
    end else begin
      request_q <= request_d;
      core_hub_ack_open_q <= core_hub_ack_open_d;
      deliver_q <= deliver;
      hub_slice_sync <= hub_core_sync;
    end
  end

  always_ff @(posedge clk) begin
    if (bcast_accept) request_fence_q <= slice_hub_bcast.fence;
    if (deliver) deliver_fence_q <= hub_core_fence;
  end

endmodule
