// Walker round-robin arbiter with two classes

module zt_ptw_arb #(
    parameter  int unsigned COUNT   = 8,
    localparam int unsigned INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  COUNT-1:0] request,
    input  logic [  COUNT-1:0] urgent,
    // Late requests join only when late_select is set, which picks between two grants
    input  logic [  COUNT-1:0] late_request,
    input  logic               late_select,
    input  logic               advance,
    output logic               grant_valid,
    output logic [INDEX_W-1:0] grant_index
);

  logic [INDEX_W-1:0] last_q;
  logic [  COUNT-1:0] joined_request;
  logic               early_valid;
  logic [INDEX_W-1:0] early_index;
  logic               joined_valid;
  logic [INDEX_W-1:0] joined_index;

  function automatic logic [INDEX_W-1:0] lowest(input logic [COUNT-1:0] bits);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = COUNT - 1; i >= 0; i--) begin
      if (bits[i]) index = INDEX_W'(i);
    end
    return index;
  endfunction

  // Serve the urgent class first, then the rest, and within a class the first entry after the
  // last grant. The four candidate sets are searched in parallel and the first that is not
  // empty wins, which is shorter than rotating the requests.
  function automatic logic [INDEX_W-1:0] pick(input logic [COUNT-1:0] candidates,
                                              input logic [COUNT-1:0] urgent_class,
                                              input logic [INDEX_W-1:0] last);
    logic [COUNT-1:0] after_last;
    logic [COUNT-1:0] urgent_candidates;
    for (int i = 0; i < COUNT; i++) after_last[i] = (i > int'(last));
    urgent_candidates = candidates & urgent_class;
    if (|(urgent_candidates & after_last)) return lowest(urgent_candidates & after_last);
    if (|urgent_candidates) return lowest(urgent_candidates);
    if (|(candidates & after_last)) return lowest(candidates & after_last);
    return lowest(candidates);
  endfunction

  // Pick with and without the late requests, then let late_select choose
  assign joined_request = request | late_request;
  assign early_valid = |request;
  assign early_index = pick(request, urgent, last_q);
  assign joined_valid = |joined_request;
  assign joined_index = pick(joined_request, urgent, last_q);

  assign grant_valid = late_select ? joined_valid : early_valid;
  assign grant_index = late_select ? joined_index : early_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_q <= INDEX_W'(COUNT - 1);
    else if (advance && grant_valid) last_q <= grant_index;
  end

endmodule
