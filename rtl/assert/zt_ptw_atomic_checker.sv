// Walker atomic checker

module zt_ptw_atomic_checker
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter  int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    localparam int unsigned CTX_W    = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input walk_ctx_t    [      WALK_CTX-1:0] ctx_q,
    input logic         [      WALK_CTX-1:0] ctx_atomic,
    input logic         [      WALK_CTX-1:0] aw_request,
    input logic                              write_check_valid,
    input logic         [         CTX_W-1:0] write_check_index,
    input logic                              aw_load,
    input logic         [         CTX_W-1:0] aw_index,
    input logic                              ptw_mem_awvalid,
    input logic                              ptw_mem_wvalid,
    input logic                              beat_atomic_q,
    input logic         [         CTX_W-1:0] beat_index,
    input logic                              b_valid_q,
    input zt_axi_b_t                         b_q,
    input logic         [      WALK_CTX-1:0] r_seen_q,
    input logic         [      WALK_CTX-1:0] b_seen_q,
    input logic         [      WALK_CTX-1:0] atomic_done,
    input logic         [      WALK_CTX-1:0] mismatch,
    input logic         [MISMATCH_COUNT_W-1:0] mismatch_count
);

  // Random start values mean nothing until a reset has been seen
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Grant only a waiting atomic, and only once the last one has left on AW and W
  a_aw_load_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      aw_load |-> aw_request[aw_index] && !ptw_mem_awvalid && !ptw_mem_wvalid);

  a_write_check_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_check_valid |-> ctx_q[write_check_index].state == CTX_WRITE_PMP);

  // R and B land only on a context in ATOMIC that has not seen them yet
  a_r_to_atomic :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      beat_atomic_q |-> ctx_atomic[beat_index] && !r_seen_q[beat_index])
  else $error("atomic R beat for walk context %0d outside ATOMIC or seen twice", beat_index);

  a_b_to_atomic :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      b_valid_q |-> ctx_atomic[CTX_W'(b_q.id)] && !b_seen_q[CTX_W'(b_q.id)])
  else $error("B response for walk context %0d outside ATOMIC or seen twice", b_q.id);

  // R and B both before the context moves on, and out in the cycle after
  for (genvar i = 0; i < WALK_CTX; i++) begin : g_ctx
    a_atomic_waits_r_and_b :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        ctx_atomic[i] && !atomic_done[i] |=> ctx_atomic[i])
    else $error("walk context %0d left ATOMIC before R and B", i);

    a_atomic_done_leaves :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        atomic_done[i] |=> !ctx_atomic[i])
    else $error("walk context %0d stayed in ATOMIC after R and B", i);
  end

  // The count carries every mismatch of the cycle, of which there are at most two
  a_mismatch_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ($countones(mismatch) <= 2) && (int'(mismatch_count) == $countones(mismatch)))
  else $error("%0d mismatches in one cycle counted as %0d", $countones(mismatch), mismatch_count);

endmodule

bind zt_ptw_atomic zt_ptw_atomic_checker #(
    .WALK_CTX(WALK_CTX)
) u_atomic_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctx_q            (ctx_q),
    .ctx_atomic       (ctx_atomic),
    .aw_request       (aw_request),
    .write_check_valid(write_check_valid),
    .write_check_index(write_check_index),
    .aw_load          (aw_load),
    .aw_index         (aw_index),
    .ptw_mem_awvalid  (ptw_mem_awvalid),
    .ptw_mem_wvalid   (ptw_mem_wvalid),
    .beat_atomic_q    (beat_atomic_q),
    .beat_index       (beat_index),
    .b_valid_q        (b_valid_q),
    .b_q              (b_q),
    .r_seen_q         (r_seen_q),
    .b_seen_q         (b_seen_q),
    .atomic_done      (atomic_done),
    .mismatch         (mismatch),
    .mismatch_count   (mismatch_count)
);
