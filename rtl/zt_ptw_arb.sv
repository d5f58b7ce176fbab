// Walker round-robin arbiter with two classes

module zt_ptw_arb #(
    parameter  int unsigned COUNT   = 8,
    localparam int unsigned INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  COUNT-1:0] request,
    input  logic [  COUNT-1:0] urgent,
    input  logic               advance,
    output logic               grant_valid,
    output logic [INDEX_W-1:0] grant_index
);

  logic [INDEX_W-1:0] last_q;
  logic [  COUNT-1:0] urgent_request;
  logic [  COUNT-1:0] pick_from;
  logic [2*COUNT-1:0] doubled;
  logic [  COUNT-1:0] rotated;

  // Serve the urgent class first, then the rest
  assign urgent_request = request & urgent;
  assign pick_from = (|urgent_request) ? urgent_request : request;
  assign grant_valid = |request;

  // Rotate so that the entry after the last grant comes first, then take the lowest
  assign doubled = {pick_from, pick_from};
  assign rotated = COUNT'(doubled >> (int'(last_q) + 1));

  always_comb begin
    grant_index = '0;
    for (int step = COUNT - 1; step >= 0; step--) begin
      int unsigned candidate;
      candidate = int'(last_q) + 1 + step;
      if (candidate >= COUNT) candidate = candidate - COUNT;
      if (rotated[step]) grant_index = INDEX_W'(candidate);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_q <= INDEX_W'(COUNT - 1);
    else if (advance && grant_valid) last_q <= grant_index;
  end

endmodule
