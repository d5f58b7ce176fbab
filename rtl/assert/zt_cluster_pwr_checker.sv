// Cluster power report assertions

module zt_cluster_pwr_checker
  import zt_pkg::*;
#(
    parameter int unsigned CORES = CORES_DEFAULT
) (
    input logic                                       clk,
    input logic                                       aon_rst_n,
    input zt_lookup_req_t [CORES-1:0][DTLB_PORTS-1:0] lsu_dtlb_req,
    input logic           [CORES-1:0][DTLB_PORTS-1:0] dtlb_lsu_ready,
    input zt_lookup_req_t [CORES-1:0]                 ifu_itlb_req,
    input logic           [CORES-1:0]                 itlb_ifu_ready,
    input zt_fence_req_t  [CORES-1:0]                 core_fence_req,
    input logic           [CORES-1:0]                 fence_core_ready,
    input zt_pwr_req_t    [CORES-1:0]                 pctl_pwr_req,
    input zt_pwr_rsp_t    [CORES-1:0]                 pwr_pctl_rsp,
    input zt_pwr_slice_t  [CORES-1:0]                 pwr_slice_ctl,
    input zt_slice_pwr_t  [CORES-1:0]                 slice_pwr_status_q,
    input zt_core_state_e [CORES-1:0]                 pwr_hub_state,
    input logic           [CORES-1:0]                 slice_clamp
);

  // Cycles from the power agent's port to the slice and back to it
  localparam int unsigned REPORT_TRIP = 3;
  localparam int unsigned AGE_W = $clog2(REPORT_TRIP + 1);

  logic reset_seen;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge aon_rst_n) begin
    if (!aon_rst_n) reset_seen <= 1'b1;
  end

  for (genvar core = 0; core < CORES; core++) begin : g_core
    logic taken;
    logic wake_start;
    logic woken_report;
    logic closed_report;
    logic waking_q;
    logic closed_seen_q;
    logic [AGE_W-1:0] drain_age_q;

    always_comb begin
      taken = (ifu_itlb_req[core].valid && itlb_ifu_ready[core]) ||
          (core_fence_req[core].valid && fence_core_ready[core]);
      for (int p = 0; p < DTLB_PORTS; p++)
        taken |= lsu_dtlb_req[core][p].valid && dtlb_lsu_ready[core][p];
    end

    assign wake_start = pwr_slice_ctl[core].wake_ret || pwr_slice_ctl[core].wake_off;
    assign woken_report = slice_pwr_status_q[core].woken &&
        (slice_pwr_status_q[core].seq == pwr_slice_ctl[core].seq);
    assign closed_report = slice_pwr_status_q[core].closed && pwr_slice_ctl[core].drain &&
        (slice_pwr_status_q[core].seq == pwr_slice_ctl[core].seq);

    // Track each wake from its pulse, or from a slice reset, to its report
    always_ff @(posedge clk or negedge aon_rst_n) begin
      if (!aon_rst_n) waking_q <= 1'b1;
      else if (slice_clamp[core] || wake_start) waking_q <= 1'b1;
      else if (woken_report) waking_q <= 1'b0;
    end

    // Track each drain from its first cycle on the slice port
    always_ff @(posedge clk or negedge aon_rst_n) begin
      if (!aon_rst_n) begin
        closed_seen_q <= 1'b0;
        drain_age_q <= '0;
      end else if (!pwr_slice_ctl[core].drain) begin
        closed_seen_q <= 1'b0;
        drain_age_q <= '0;
      end else begin
        if (closed_report) closed_seen_q <= 1'b1;
        if (drain_age_q != AGE_W'(REPORT_TRIP)) drain_age_q <= drain_age_q + 1'b1;
      end
    end

    a_closed_until_woken :
    assert property (@(posedge clk) disable iff (!aon_rst_n || !reset_seen)
        waking_q |-> !taken)
    else $error("zt_cluster: core %0d took a lookup or fence before its wake report", core);

    // A closed report of the current drain cannot have made the round trip sooner
    a_closed_report_age :
    assert property (@(posedge clk) disable iff (!aon_rst_n || !reset_seen)
        closed_report |-> drain_age_q == AGE_W'(REPORT_TRIP))
    else $error("zt_cluster: core %0d closed report older than its drain", core);

    // Take the requested state from the cycle before the accept, because the controller may
    // change it once it sees the answer
    a_sleep_after_closed :
    assert property (@(posedge clk) disable iff (!aon_rst_n || !reset_seen)
        $rose(pwr_pctl_rsp[core].accept) && $past(pctl_pwr_req[core].state) != PWR_RUN &&
        $past(pwr_hub_state[core]) == CS_DRAINING && !$past(slice_clamp[core]) |->
        closed_seen_q)
    else $error("zt_cluster: core %0d sleep accepted without the closed report of its drain", core);
  end

endmodule

bind zt_cluster zt_cluster_pwr_checker #(.CORES(CORES)) u_cluster_pwr_checker (.*);
