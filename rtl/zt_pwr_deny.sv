// Power handshake that denies every request

module zt_pwr_deny
  import zt_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  zt_pwr_req_t pctl_pwr_req,
    output zt_pwr_rsp_t pwr_pctl_rsp
);

  logic req_sync;

  zt_sync u_sync_req (
      .clk       (clk),
      .rst_n     (rst_n),
      .data_async(pctl_pwr_req.req),
      .data_sync (req_sync)
  );

  // Four-phase: deny follows the request up and down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pwr_pctl_rsp <= '0;
    else pwr_pctl_rsp <= '{accept: 1'b0, deny: req_sync};
  end

endmodule
