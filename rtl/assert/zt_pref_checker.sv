// Prefetcher assertions

module zt_pref_checker
  import zt_pkg::*;
#(
    parameter int unsigned WALK_CTX = WALK_CTX_DEFAULT
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input zt_pref_cfg_t                                  pref_cfg,
    input logic                                          pwr_pref_cancel,
    input zt_pref_train_t                                l2_pref_train,
    input zt_pref_req_t                                  pref_l2_req,
    input logic                                          l2_pref_ready,
    input zt_fence_req_t                                 fence_ptw_kill,
    input logic                                          ptw_mem_arvalid,
    input logic                                          mem_ptw_arready,
    input logic                                          mem_ptw_rvalid,
    input logic                                          ptw_mem_rready,
    input logic           [                   1:0]       pref_throttle,
    input logic           [$clog2(WALK_CTX+1)-1:0]       reads_q,
    input logic                                          interval_end,
    input zt_vpn_t        [                   7:0]       stream_next,
    input logic           [                   7:0][15:0] stream_stride,
    input logic           [                   7:0][18:0] stride_triple_q,
    input logic           [                   7:0][18:0] stride_quintuple_q,
    input zt_vpn_t        [                   7:0]       step_q,
    input logic           [                   7:0]       step_ready_q,
    input logic           [                   7:0]       stream_valid_q,
    input logic           [                   7:0]       kill_hit,
    input logic           [                   7:0]       kill_hit_q,
    input logic                                          allocate,
    input logic           [                   2:0]       train_victim,
    input logic                                          issue_valid,
    input logic                                          issue_load,
    input logic           [                   2:0]       issue_index
);

  logic reset_seen;
  logic request_covered;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign request_covered = fence_ptw_kill.valid && zt_fence_hits_ctx(
      fence_ptw_kill.fence,
      pref_l2_req.virt,
      zt_ctx_vmid(
          pref_l2_req.ctx, pref_l2_req.virt
      ),
      zt_ctx_asid(
          pref_l2_req.ctx, pref_l2_req.virt)
  );

  // No prefetch for a context that a fence covers, in the fence's start cycle
  a_no_covered_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(pref_l2_req.valid && request_covered))
  else $error("zt_pref: prefetch request for a fenced context in the fence's start cycle");

  a_quiet_when_halted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pref_l2_req.valid |-> pref_cfg.enable && !pwr_pref_cancel)
  else $error("zt_pref: prefetch request while disabled or draining");

  a_ready_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      l2_pref_ready |-> pref_l2_req.valid)
  else $error("zt_pref: L2 took a prefetch that was not offered");

  // Pick no stream in a fence's start cycle, and no covered stream in the next one, after which
  // the covered stream is gone unless a new stream took its slot
  a_no_pick_at_fence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_ptw_kill.valid |-> !issue_valid)
  else $error("zt_pref: prefetch picked in a fence's start cycle");

  for (genvar stream = 0; stream < 8; stream++) begin : g_kill
    logic reopened;
    assign reopened = allocate && (train_victim == 3'(stream));

    a_kill_registered :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        kill_hit[stream] && !reopened |=> kill_hit_q[stream])
    else $error("zt_pref: fence match of stream %0d not registered", stream);

    a_killed_not_picked :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        kill_hit_q[stream] |-> !(issue_valid && issue_load && (issue_index == 3'(stream))))
    else $error("zt_pref: stream %0d picked after a fence covered it", stream);

    a_killed_dropped :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        kill_hit_q[stream] && !reopened |=> !stream_valid_q[stream])
    else $error("zt_pref: stream %0d kept after a fence covered it", stream);
  end

  // A request waits unchanged until the L2 takes it, unless it is cancelled
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pref_l2_req.valid && !l2_pref_ready ##1 !fence_ptw_kill.valid && pref_cfg.enable &&
      !pwr_pref_cancel |-> pref_l2_req.valid && $stable(
      pref_l2_req.vpn
  ) && $stable(
      pref_l2_req.virt
  ))
  else $error("zt_pref: prefetch request changed before it was taken");

  // The level moves by one step, and only at the end of an interval
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pref_cfg.enable && !$past(
      interval_end
  ) && $past(
      pref_cfg.enable
  ) |-> $stable(
      pref_throttle
  ))
  else $error("zt_pref: throttle level changed inside an interval");

  a_level_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !pref_cfg.enable |=> pref_throttle == 2'd0)
  else $error("zt_pref: throttle level not 0 while disabled");

  // The read count never wraps
  a_reads_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_ptw_rvalid && ptw_mem_rready && !(ptw_mem_arvalid && mem_ptw_arready) |-> reads_q != '0)
  else $error("zt_pref: walker read returned with none outstanding");

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(reads_q) <= WALK_CTX)
  else $error("zt_pref: more walker reads outstanding than contexts");

  // A stream that may issue holds its next VPN stepped by its stride
  // An invalid stream holds no defined VPN, so it is left out.
  for (genvar stream = 0; stream < 8; stream++) begin : g_step
    zt_vpn_t step_sum;
    assign step_sum = stream_next[stream] + {{(VPN_W - 16) {stream_stride[stream][15]}},
                                             stream_stride[stream]};

    a_step_current :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        stream_valid_q[stream] && step_ready_q[stream] |-> step_q[stream] == step_sum)
    else $error("zt_pref: stream %0d issues from a stale stepped VPN", stream);
  end

  // A valid stream holds three and five times its stride
  for (genvar stream = 0; stream < 8; stream++) begin : g_multiple
    logic [18:0] stride_wide;
    assign stride_wide = {{3{stream_stride[stream][15]}}, stream_stride[stream]};

    a_multiples_current :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        stream_valid_q[stream] |-> stride_triple_q[stream] == 19'(stride_wide * 19'd3) &&
        stride_quintuple_q[stream] == 19'(stride_wide * 19'd5))
    else $error("zt_pref: stream %0d holds multiples of another stride", stream);
  end

endmodule

bind zt_pref zt_pref_checker #(.WALK_CTX(WALK_CTX)) u_pref_checker (.*);
