// Bit synchronizer

module zt_sync #(
    parameter int unsigned STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic data_async,
    output logic data_sync
);

  logic [STAGES-1:0] chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain_q <= {STAGES{RESET_VALUE}};
    else chain_q <= {chain_q[STAGES-2:0], data_async};
  end

  assign data_sync = chain_q[STAGES-1];

endmodule
