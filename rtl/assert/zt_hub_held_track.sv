// Hub broadcast tracking for checkers

module zt_hub_held_track
  import zt_pkg::*;
#(
    parameter int unsigned CORES = CORES_DEFAULT
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  zt_fence_req_t [CORES-1:0] slice_hub_bcast,
    input  logic          [CORES-1:0] hub_slice_sync,
    input  logic          [CORES-1:0] core_asleep,
    output logic          [CORES-1:0] held_q
);

  // Follow each broadcast the hub takes until its sync done, or until its core falls asleep or
  // resets, which drops it by design
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int core = 0; core < CORES; core++) begin
        if (core_asleep[core] || hub_slice_sync[core]) held_q[core] <= 1'b0;
        else if (slice_hub_bcast[core].valid && !core_asleep[core]) held_q[core] <= 1'b1;
      end
    end
  end

endmodule
