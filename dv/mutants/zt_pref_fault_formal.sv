// Formal miter of the prefetcher and a faulty copy

module zt_pref_fault_formal
  import zt_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input zt_pref_cfg_t   pref_cfg,
    input logic           pwr_pref_cancel,
    input zt_ctx_t        core_pref_ctx,
    input zt_pref_train_t l2_pref_train,
    input logic           l2_pref_ready,
    input zt_fence_req_t  fence_ptw_kill,
    input logic           ptw_mem_arvalid,
    input logic           mem_ptw_arready,
    input logic           ptw_mem_awvalid,
    input logic           mem_ptw_awready,
    input logic           mem_ptw_rvalid,
    input logic           ptw_mem_rready
);

  zt_pref_req_t ref_l2_req;
  logic [1:0]   ref_throttle;
  zt_pref_req_t fault_l2_req;
  logic [1:0]   fault_throttle;
  logic         same_state;
  logic         started_q = 1'b0;

  zt_pref u_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .pref_cfg       (pref_cfg),
      .pwr_pref_cancel(pwr_pref_cancel),
      .core_pref_ctx  (core_pref_ctx),
      .l2_pref_train  (l2_pref_train),
      .pref_l2_req    (ref_l2_req),
      .l2_pref_ready  (l2_pref_ready),
      .fence_ptw_kill (fence_ptw_kill),
      .ptw_mem_arvalid(ptw_mem_arvalid),
      .mem_ptw_arready(mem_ptw_arready),
      .ptw_mem_awvalid(ptw_mem_awvalid),
      .mem_ptw_awready(mem_ptw_awready),
      .mem_ptw_rvalid (mem_ptw_rvalid),
      .ptw_mem_rready (ptw_mem_rready),
      .pref_throttle  (ref_throttle)
  );

  zt_pref_fault u_fault (
      .clk            (clk),
      .rst_n          (rst_n),
      .pref_cfg       (pref_cfg),
      .pwr_pref_cancel(pwr_pref_cancel),
      .core_pref_ctx  (core_pref_ctx),
      .l2_pref_train  (l2_pref_train),
      .pref_l2_req    (fault_l2_req),
      .l2_pref_ready  (l2_pref_ready),
      .fence_ptw_kill (fence_ptw_kill),
      .ptw_mem_arvalid(ptw_mem_arvalid),
      .mem_ptw_arready(mem_ptw_arready),
      .ptw_mem_awvalid(ptw_mem_awvalid),
      .mem_ptw_awready(mem_ptw_awready),
      .mem_ptw_rvalid (mem_ptw_rvalid),
      .ptw_mem_rready (ptw_mem_rready),
      .pref_throttle  (fault_throttle)
  );

  always_ff @(posedge clk) started_q <= 1'b1;

  // Compare every register but the feedback flag
  assign same_state =
      (u_fault.stream_valid_q == u_ref.stream_valid_q) &&
      (u_fault.streams_q == u_ref.streams_q) &&
      (u_fault.request_valid_q == u_ref.request_valid_q) &&
      (u_fault.request_q == u_ref.request_q) &&
      (u_fault.issue_turn_q == u_ref.issue_turn_q) &&
      (u_fault.alloc_turn_q == u_ref.alloc_turn_q) &&
      (u_fault.level_q == u_ref.level_q) &&
      (u_fault.interval_count_q == u_ref.interval_count_q) &&
      (u_fault.busy_count_q == u_ref.busy_count_q) &&
      (u_fault.score_high_q == u_ref.score_high_q) &&
      (u_fault.score_low_q == u_ref.score_low_q) &&
      (u_fault.reads_q == u_ref.reads_q) &&
      (u_fault.report_valid_q == u_ref.report_valid_q) &&
      (u_fault.report_q == u_ref.report_q) &&
      (u_fault.report_up_q == u_ref.report_up_q) &&
      (u_fault.report_down_q == u_ref.report_down_q) &&
      (u_fault.delta_q == u_ref.delta_q) &&
      (u_fault.previous_delta_q == u_ref.previous_delta_q) &&
      (u_fault.previous_vpn_q == u_ref.previous_vpn_q) &&
      (u_fault.context_q == u_ref.context_q) &&
      (u_fault.context_match_q == u_ref.context_match_q) &&
      (u_fault.kill_hit_q == u_ref.kill_hit_q) &&
      (u_fault.step_low_q == u_ref.step_low_q) &&
      (u_fault.step_up_q == u_ref.step_up_q) &&
      (u_fault.step_down_q == u_ref.step_down_q) &&
      (u_fault.step_half_q == u_ref.step_half_q) &&
      (u_fault.step_q == u_ref.step_q) &&
      (u_fault.step_ready_q == u_ref.step_ready_q) &&
      (u_fault.stride_triple_q == u_ref.stride_triple_q) &&
      (u_fault.stride_quintuple_q == u_ref.stride_quintuple_q);

  // Reset in the first cycle only, and power both copies up alike. Registers without a reset
  // start from the same free values.
  always_comb begin
    assume (rst_n == started_q);
    if (!started_q) assume (same_state);
  end

  // Give the same outputs from both copies. Every input is free.
  always_comb begin
    if (started_q && rst_n) begin
      assert (fault_l2_req == ref_l2_req);
      assert (fault_throttle == ref_throttle);
    end
  end

  // Hold equal state apart from the flag, which the faulty copy may hold set where the unchanged
  // one holds it clear, and only with both scores 0. These make the proof inductive.
  always_comb begin
    if (started_q && rst_n) begin
      assert (same_state);
      assert (!u_ref.feedback_q -> (u_ref.score_high_q == '0) && (u_ref.score_low_q == '0));
      assert (u_ref.feedback_q -> u_fault.feedback_q);
    end
  end

  // Reach an interval end that the flag differs at, so the miter is not vacuous
  always_comb begin
    if (started_q && rst_n) begin
      cover (u_fault.feedback_q && !u_ref.feedback_q && u_ref.interval_end && pref_cfg.enable);
    end
  end

endmodule
