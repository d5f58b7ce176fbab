// Slice reset sequencer assertions

module zt_slice_rst_checker (
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,
    input logic slice_rst_n,
    input logic slice_ret_rst_n,
    input logic slice_clamp,
    input logic slice_ret_hold,
    input logic slice_ports_open
);

  logic reset_seen;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Freeze and clamp for two cycles before the slice reset asserts
  a_clamp_before_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $fell(slice_rst_n) |-> $past(slice_clamp, 1) && $past(slice_clamp, 2) &&
      $past(slice_ret_hold, 1) && $past(slice_ret_hold, 2))
  else $error("slice reset asserted without two cycles of clamp and retention freeze");

  // Keep the clamp and the freeze for two cycles after the slice reset releases
  a_clamp_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $fell(slice_clamp) || $fell(slice_ret_hold) |->
      $past(slice_rst_n, 1) && $past(slice_rst_n, 2))
  else $error("clamp or freeze released less than two cycles after the slice reset");

  // Keep the clamp down for five edges after the ports close, for the power agent's synchronizer
  a_close_before_clamp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $fell(slice_ports_open) |-> !slice_clamp [* 5])
  else $error("clamp raised less than six cycles after the ports closed");

  // Hold clamp, freeze and closed ports through the slice reset
  a_reset_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !slice_rst_n |-> slice_clamp && slice_ret_hold && !slice_ports_open)
  else $error("slice in reset with its ports open or its outputs unclamped");

  // Reset the retention flops only inside a slice reset
  a_ret_inside_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !slice_ret_rst_n |-> !slice_rst_n)
  else $error("retention reset outside a slice reset");

  // Close the ports in the cycle the core reset is seen and keep them closed while clamped
  a_ports_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!core_rst_n || slice_clamp) |-> !slice_ports_open)
  else $error("core ports open during a core reset or while the slice is clamped");

endmodule

bind zt_slice_rst zt_slice_rst_checker u_slice_rst_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .core_rst_n      (core_rst_n),
    .slice_rst_n     (slice_rst_n),
    .slice_ret_rst_n (slice_ret_rst_n),
    .slice_clamp     (slice_clamp),
    .slice_ret_hold  (slice_ret_hold),
    .slice_ports_open(slice_ports_open)
);
