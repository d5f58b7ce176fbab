// Broadcast hold check, bound into the hub

module zt_hub_sync_formal
  import zt_pkg::*;
#(
    parameter int unsigned CORES = 2,
    localparam int unsigned CORE_W = (CORES > 1) ? $clog2(CORES) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input zt_fence_req_t [CORES-1:0] slice_hub_bcast,
    input logic          [CORES-1:0] hub_slice_sync,
    input logic          [CORES-1:0] core_request,
    input logic          [CORES-1:0] core_asleep,
    input logic                      busy_q,
    input logic                      orphan_q,
    input logic          [CORE_W-1:0] issuer_q
);

  logic [CORES-1:0] held_q;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  // Follow each broadcast as the hub checker does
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

  // Lose no broadcast: it waits for service, is in service, or has its sync done on the way
  for (genvar core = 0; core < CORES; core++) begin : g_core
    always_comb begin
      if (started_q && rst_n && held_q[core] && !core_asleep[core]) begin
        assert (core_request[core] || hub_slice_sync[core] ||
                (busy_q && !orphan_q && (issuer_q == CORE_W'(core))));
      end
    end
  end

endmodule

bind zt_hub zt_hub_sync_formal #(
    .CORES(CORES)
) u_sync_formal (
    .clk            (clk),
    .rst_n          (rst_n),
    .slice_hub_bcast(slice_hub_bcast),
    .hub_slice_sync (hub_slice_sync),
    .core_request   (core_request),
    .core_asleep    (core_asleep),
    .busy_q         (busy_q),
    .orphan_q       (orphan_q),
    .issuer_q       (issuer_q)
);
