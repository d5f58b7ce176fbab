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
  logic first_in;

`ifndef SYNTHESIS
  // Resolve every change one edge late at the instances whose path contains +sync_late=<text>,
  // as a first stage that settles after a change near the edge would. Synthesis never reads this.
  bit late;
  logic data_late_q;

  initial begin
    string path;
    string part;
    path = $sformatf("%m");
    late = 1'b0;
    if ($value$plusargs("sync_late=%s", part)) begin
      for (int start = 0; start + part.len() <= path.len(); start++) begin
        if (path.substr(start, start + part.len() - 1) == part) late = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_late_q <= RESET_VALUE;
    else data_late_q <= data_async;
  end

  assign first_in = late ? data_late_q : data_async;
`else
  assign first_in = data_async;
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain_q <= {STAGES{RESET_VALUE}};
    else chain_q <= {chain_q[STAGES-2:0], first_in};
  end

  assign data_sync = chain_q[STAGES-1];

endmodule
