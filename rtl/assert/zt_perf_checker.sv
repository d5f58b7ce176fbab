// Counter bank assertions

module zt_perf_checker
  import zt_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input zt_event_t                             slice_perf_event,
    input logic                                  hub_perf_overflow,
    input zt_bank_req_t                          hub_perf_req,
    input zt_bank_rsp_t                          perf_hub_rsp,
    input zt_pref_cfg_t                          perf_slice_pref_cfg,
    input logic                                  clear,
    input logic         [      15:0]             load,
    input logic         [PERF_W-1:0]             load_value,
    input logic         [      15:0]             load_q,
    input logic         [      15:0][PERF_W-1:0] count_q
);

  logic reset_seen;
  logic request_q;

  // Stay off until a reset has been seen, because every flop starts random at power-up
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) request_q <= 1'b0;
    else request_q <= hub_perf_req.valid;
  end

  // One answer for each request, in the next cycle
  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      perf_hub_rsp.valid == request_q)
  else $error("zt_perf: answer without a request, or a request without its answer");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      perf_hub_rsp.valid && perf_hub_rsp.err |-> perf_hub_rsp.rdata == '0)
  else $error("zt_perf: error answer with data");

  a_idle_answer_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !perf_hub_rsp.valid |-> !perf_hub_rsp.err && perf_hub_rsp.rdata == '0)
  else $error("zt_perf: answer fields set without valid");

  // The settings to the slice change only through a write
  a_cfg_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(hub_perf_req.valid && hub_perf_req.write) |=> $stable(
      perf_slice_pref_cfg
  ))
  else $error("zt_perf: prefetcher settings changed without a write");

  // Only a lower-half write of a counter loads it
  a_load_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) load != '0 |-> $onehot(
      load
  ) && hub_perf_req.valid && hub_perf_req.write && hub_perf_req.offset[2] == 1'b0)
  else $error("zt_perf: counter load without a lower-half write");

  // Counters only move up by their step, to zero on a clear, or to the loaded value plus its
  // events. The mismatch counter's step is a whole count of the cycle's mismatches. A load
  // reaches its counter a cycle after the write, with the events of both cycles.
  for (genvar n = 0; n < 16; n++) begin : g_counter
    localparam logic [PERF_W-1:0] STEP_MAX = (n == 15) ? PERF_W'(2 ** MISMATCH_COUNT_W - 1) :
        PERF_W'(1);

    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !load_q[n] |=> ((count_q[n] - $past(
        count_q[n]
    )) <= STEP_MAX) || ($past(
        clear
    ) && count_q[n] == '0))
    else $error("zt_perf: counter %0d jumped", n);

    a_counter_load :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        load[n] ##1 !clear |=> (count_q[n] - $past(
        load_value, 2
    )) <= 2 * STEP_MAX)
    else $error("zt_perf: counter %0d load gave %h", n, count_q[n]);

    a_counter_clear :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) clear |=> count_q[n] == '0)
    else $error("zt_perf: counter %0d not cleared", n);
  end

endmodule

bind zt_perf zt_perf_checker u_perf_checker (.*);
