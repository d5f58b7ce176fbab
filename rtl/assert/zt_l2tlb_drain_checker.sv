// L2 TLB drain assertions

module zt_l2tlb_drain_checker (
    input logic clk,
    input logic rst_n,
    input logic flash,
    input logic fence_l3,
    input logic fence_in_flight,
    input logic drain_req,
    input logic drain_done
);

  logic checks_off;
  logic [2:0] since_clear_q;
  logic waited_q;

  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checks_off = !rst_n || !reset_seen;

  // Count the cycles since the last clear, and note a drain request held before this cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_clear_q <= 3'd7;
      waited_q <= 1'b0;
    end else begin
      if (flash || fence_l3) since_clear_q <= '0;
      else if (since_clear_q != 3'd7) since_clear_q <= since_clear_q + 3'd1;
      waited_q <= drain_req && !drain_done;
    end
  end

  // Done only for a request, taken at least one cycle after it came
  a_done_req :
  assert property (@(posedge clk) disable iff (checks_off) drain_done |-> drain_req && waited_q)
  else $error("zt_l2tlb_drain: drain done without a held request");

  // Every lookup that read the valid bits at the last clear has left L3
  a_after_clear :
  assert property (@(posedge clk) disable iff (checks_off)
      drain_done |-> since_clear_q >= 3'd3 && !fence_in_flight)
  else $error("zt_l2tlb_drain: drain done %0d cycles after a clear", since_clear_q);

endmodule

bind zt_l2tlb_drain zt_l2tlb_drain_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flash          (flash),
    .fence_l3       (fence_l3),
    .fence_in_flight(fence_in_flight),
    .drain_req      (drain_req),
    .drain_done     (drain_done)
);
