// Walker issue checker

module zt_ptw_issue_checker
  import zt_pkg::*;
#(
    parameter  int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    localparam int unsigned CTX_W    = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      check_valid,
    input logic       [    PA_W-1:0] check_addr,
    input logic                      answer_valid,
    input logic       [   CTX_W-1:0] answer_index,
    input logic                      answer_allow,
    input logic                      ar_load,
    input logic       [   CTX_W-1:0] ar_index,
    input logic       [WALK_CTX-1:0] ctx_waiting,
    input logic       [WALK_CTX-1:0] ctx_cancel,
    input logic       [WALK_CTX-1:0] ctx_kill,
    input logic                      ptw_mem_arvalid,
    input logic                      mem_ptw_arready,
    input zt_axi_ar_t                ptw_mem_ar
);

  // Random start values mean nothing until a reset has been seen
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  logic [WALK_CTX-1:0] allowed_q;

  // Remember which contexts the PMP check allowed until their read is issued or cancelled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q <= '0;
    end else begin
      allowed_q <= allowed_q & ~(ctx_waiting & ctx_cancel);
      if (answer_valid) begin
        allowed_q[answer_index] <= answer_allow && !ctx_cancel[answer_index] &&
            !ctx_kill[answer_index];
      end
      if (ar_load) allowed_q[ar_index] <= 1'b0;
    end
  end

  a_check_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      check_valid |-> check_addr[2:0] == 3'd0);

  // A read is issued only after its PMP check allowed it
  a_read_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ar_load |-> allowed_q[ar_index] ||
          (answer_valid && answer_allow && (answer_index == ar_index)));

  a_waiting_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ctx_waiting & ~ctx_cancel & ~allowed_q) == '0);

  // No read goes out on a context that is killed, even in the cycle of its PMP answer
  a_read_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ar_load |-> !ctx_kill[ar_index] && !ctx_cancel[ar_index]);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ptw_mem_arvalid && !mem_ptw_arready |=> ptw_mem_arvalid && $stable(
      ptw_mem_ar
  ));

endmodule

bind zt_ptw_issue zt_ptw_issue_checker #(
    .WALK_CTX(WALK_CTX)
) u_issue_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .check_valid    (check_valid),
    .check_addr     (check_addr),
    .answer_valid   (answer_valid),
    .answer_index   (answer_index),
    .answer_allow   (answer_allow),
    .ar_load        (ar_load),
    .ar_index       (ar_index),
    .ctx_waiting    (ctx_waiting),
    .ctx_cancel     (ctx_cancel),
    .ctx_kill       (ctx_kill),
    .ptw_mem_arvalid(ptw_mem_arvalid),
    .mem_ptw_arready(mem_ptw_arready),
    .ptw_mem_ar     (ptw_mem_ar)
);
