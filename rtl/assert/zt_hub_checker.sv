// Hub assertions

module zt_hub_checker
  import zt_pkg::*;
#(
    parameter int unsigned CORES = CORES_DEFAULT,
    localparam int unsigned CORE_W = (CORES > 1) ? $clog2(CORES) : 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input zt_fence_req_t  [CORES-1:0] slice_hub_bcast,
    input logic           [CORES-1:0] hub_slice_sync,
    input zt_fence_req_t  [CORES-1:0] hub_slice_fence,
    input logic           [CORES-1:0] slice_hub_ack,
    input zt_core_state_e [CORES-1:0] pwr_hub_state,
    input logic           [CORES-1:0] pwr_hub_reset,
    input logic           [CORES-1:0] pwr_hub_commit,
    input logic                       service_start,
    input logic           [CORES-1:0] core_request,
    input logic           [CORES-1:0] core_asleep,
    input logic                       busy_q,
    input logic           [CORES-1:0] core_ack_open_q,
    input logic                       orphan_q,
    input logic          [CORE_W-1:0] issuer_q,
    input zt_apb_req_t                apb_hub_req,
    input zt_apb_rsp_t                hub_apb_rsp
);

  logic [CORES-1:0] asleep;
  logic [CORES-1:0] deliverable;
  logic [CORES-1:0] delivery;
  logic [CORES-1:0] outstanding_q;
  logic [CORES-1:0] delivered_q;
  logic [CORES-1:0] replay;
  int replay_open[CORES];
  logic reset_seen;
  logic [CORES-1:0] held_q;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Follow each broadcast until its sync done
  zt_hub_held_track #(
      .CORES(CORES)
  ) u_held_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_hub_bcast(slice_hub_bcast),
      .hub_slice_sync (hub_slice_sync),
      .core_asleep    (core_asleep),
      .held_q         (held_q)
  );

  for (genvar core = 0; core < CORES; core++) begin : g_core
    assign asleep[core] = (pwr_hub_state[core] == CS_ASLEEP_RET) ||
        (pwr_hub_state[core] == CS_ASLEEP_OFF);
    assign deliverable[core] = ((pwr_hub_state[core] == CS_AWAKE) ||
        (pwr_hub_state[core] == CS_DRAINING)) && !pwr_hub_reset[core];
    assign delivery[core] = hub_slice_fence[core].valid && !hub_slice_fence[core].fence.replay;
    assign replay[core] = hub_slice_fence[core].valid && hub_slice_fence[core].fence.replay;

    // Count replayed fences not yet acknowledged; a reset loses them
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        replay_open[core] <= 0;
      end else if (pwr_hub_reset[core]) begin
        replay_open[core] <= 0;
      end else begin
        replay_open[core] <= replay_open[core] + int'(replay[core]) -
            int'(slice_hub_ack[core] && !delivered_q[core] && replay_open[core] > 0);
      end
    end

    // Track each core's broadcast and delivered fence
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q[core] <= 1'b0;
        delivered_q[core]   <= 1'b0;
      end else begin
        if (asleep[core]) outstanding_q[core] <= 1'b0;
        else if (slice_hub_bcast[core].valid) outstanding_q[core] <= 1'b1;
        else if (hub_slice_sync[core]) outstanding_q[core] <= 1'b0;
        if (!deliverable[core] || slice_hub_ack[core]) delivered_q[core] <= 1'b0;
        else if (delivery[core]) delivered_q[core] <= 1'b1;
      end
    end

    // Lose no broadcast: it waits for service, is in service, or has its sync done on the way
    a_broadcast_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        held_q[core] && !core_asleep[core] |-> core_request[core] || hub_slice_sync[core] ||
            (busy_q && !orphan_q && issuer_q == CORE_W'(core)))
    else $error("core %0d: broadcast dropped before its sync done", core);

    a_one_broadcast_per_core :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        slice_hub_bcast[core].valid && !asleep[core] |-> !outstanding_q[core]);
    a_ack_after_delivery :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        slice_hub_ack[core] |-> delivered_q[core] || replay_open[core] > 0);
    a_replay_in_replay :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        replay[core] |-> $past(pwr_hub_state[core]) == CS_REPLAY);
    a_delivery_awake :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        delivery[core] |-> $past(deliverable[core]));
    a_sync_to_issuer :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        hub_slice_sync[core] |-> outstanding_q[core]);
    a_delivery_unacknowledged :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) delivery[core] |-> !delivered_q[core]);
  end

  // Start no broadcast in a cycle with a commit of a power agent
  a_start_interlock :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      service_start |-> !(|pwr_hub_commit));

  // One broadcast in service at a time, and a delivery open only inside it
  a_delivery_in_service :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (|core_ack_open_q) |-> busy_q)
  else $error("delivery open with no broadcast in service");

  a_one_service :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (|delivery) |-> !(|delivered_q));
  a_one_sync :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(hub_slice_sync));

  // APB4 slave
  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) hub_apb_rsp.pslverr |-> hub_apb_rsp.pready);
  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hub_apb_rsp.pready |-> apb_hub_req.psel && apb_hub_req.penable);

  // APB4 requester
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apb_hub_req.psel && !apb_hub_req.penable |=> apb_hub_req.psel && apb_hub_req.penable &&
      $stable(
      apb_hub_req.paddr
  ) && $stable(
      apb_hub_req.pwrite
  ) && $stable(
      apb_hub_req.pwdata
  ));
  a_apb_hold_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apb_hub_req.psel && apb_hub_req.penable && !hub_apb_rsp.pready |=> apb_hub_req.psel &&
      apb_hub_req.penable && $stable(
      apb_hub_req.paddr
  ) && $stable(
      apb_hub_req.pwrite
  ));
  a_apb_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apb_hub_req.psel && apb_hub_req.penable && hub_apb_rsp.pready |=> !apb_hub_req.penable);

endmodule

bind zt_hub zt_hub_checker #(.CORES(CORES)) u_hub_checker (.*);
