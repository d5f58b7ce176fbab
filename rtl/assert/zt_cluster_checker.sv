// Broadcast and sleep assertions across the slices, hub and power agents

module zt_cluster_checker
  import zt_pkg::*;
#(
    parameter int unsigned CORES = CORES_DEFAULT,
    parameter int unsigned SYNC_LIMIT = 8192
) (
    input logic                       clk,
    input logic                       aon_rst_n,
    input zt_fence_req_t  [CORES-1:0] core_fence_req_open,
    input logic           [CORES-1:0] fence_core_ready_slice,
    input logic           [CORES-1:0] hub_slice_sync,
    input zt_core_state_e [CORES-1:0] pwr_hub_state,
    input logic           [CORES-1:0] pwr_hub_reset,
    input logic           [CORES-1:0] slice_rst_n
);

  logic reset_seen;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge aon_rst_n) begin
    if (!aon_rst_n) reset_seen <= 1'b1;
  end

  for (genvar core = 0; core < CORES; core++) begin : g_core
    logic accept;
    logic wait_q;
    logic asleep;
    int unsigned age_q;

    // Follow each broadcast from the slice's acceptance to its sync done
    assign accept = core_fence_req_open[core].valid && fence_core_ready_slice[core] &&
        core_fence_req_open[core].fence.broadcast;
    assign asleep = (pwr_hub_state[core] == CS_ASLEEP_RET) ||
        (pwr_hub_state[core] == CS_ASLEEP_OFF);

    always_ff @(posedge clk or negedge aon_rst_n) begin
      if (!aon_rst_n) begin
        wait_q <= 1'b0;
        age_q <= 0;
      end else if (!slice_rst_n[core]) begin
        wait_q <= 1'b0;
        age_q <= 0;
      end else begin
        wait_q <= accept || (wait_q && !hub_slice_sync[core]);
        age_q <= (wait_q && !hub_slice_sync[core]) ? age_q + 1 : 0;
      end
    end

    // Exactly one sync done for each broadcast
    a_sync_waited :
    assert property (@(posedge clk) disable iff (!aon_rst_n || !reset_seen)
        hub_slice_sync[core] |-> wait_q)
    else $error("core %0d: sync done without a broadcast waiting", core);

    a_sync_in_time :
    assert property (@(posedge clk) disable iff (!aon_rst_n || !reset_seen)
        wait_q |-> age_q < SYNC_LIMIT)
    else $error("core %0d: no sync done %0d cycles after its broadcast", core, SYNC_LIMIT);

    // Accept no sleep with a broadcast pending
    a_no_sleep_with_broadcast :
    assert property (@(posedge clk) disable iff (!aon_rst_n || !reset_seen)
        pwr_hub_state[core] == CS_DRAINING && !pwr_hub_reset[core] && wait_q |=> !asleep)
    else $error("core %0d: sleep accepted with a broadcast pending", core);
  end

endmodule

bind zt_cluster zt_cluster_checker #(
    .CORES(CORES)
) u_cluster_checker (
    .clk                   (clk),
    .aon_rst_n             (aon_rst_n),
    .core_fence_req_open   (core_fence_req_open),
    .fence_core_ready_slice(fence_core_ready_slice),
    .hub_slice_sync        (hub_slice_sync),
    .pwr_hub_state         (pwr_hub_state),
    .pwr_hub_reset         (pwr_hub_reset),
    .slice_rst_n           (slice_rst_n)
);
