// Shootdown latency testbench: fence units and hub with the cluster's register stages

module tb_shootdown #(
    parameter int unsigned CORES = 4
);
  import zt_pkg::*;

  localparam int unsigned TARGET_CYCLES = 40;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  zt_fence_req_t [CORES-1:0] core_fence_req = '0;
  logic [CORES-1:0] fence_core_ready;
  logic [CORES-1:0] fence_core_done;
  zt_fence_req_t [CORES-1:0] slice_hub_bcast;
  zt_fence_req_t [CORES-1:0] slice_hub_bcast_q;
  logic [CORES-1:0] slice_hub_ack;
  logic [CORES-1:0] slice_hub_ack_q;
  logic [CORES-1:0] hub_slice_sync;
  zt_fence_req_t [CORES-1:0] hub_slice_fence;
  zt_l1_fence_t [CORES-1:0] fence_l1_req;
  logic [CORES-1:0] fence_l1_open;
  zt_l2_fence_req_t [CORES-1:0] fence_l2_req;
  logic [CORES-1:0] l2_fence_ready;
  zt_fence_req_t [CORES-1:0] fence_ptw_kill;
  logic [CORES-1:0] fence_idle;
  logic [CORES-1:0] fence_event_done;
  zt_core_state_e [CORES-1:0] pwr_hub_state;
  zt_apb_rsp_t hub_apb_rsp;
  logic [CORES-1:0] hub_guard_discard_clear;
  zt_bank_req_t [CORES-1:0] hub_perf_req;
  logic [CORES-1:0] hub_perf_overflow;
  int drain_count[CORES];
  int unsigned drain_wait;
  int inval_count[CORES];
  int cycle;
  int errors;

  always #5 clk = ~clk;

  for (genvar core = 0; core < CORES; core++) begin : g_core
    zt_fence u_fence (
        .clk             (clk),
        .rst_n           (rst_n),
        .pwr_fence_wake_ret(1'b0),
        .pwr_fence_wake_off(1'b0),
        .core_fence_req  (core_fence_req[core]),
        .fence_core_ready(fence_core_ready[core]),
        .fence_core_done (fence_core_done[core]),
        .fence_hub_bcast (slice_hub_bcast[core]),
        .hub_fence_sync  (hub_slice_sync[core]),
        .hub_fence_req   (hub_slice_fence[core]),
        .fence_hub_ack   (slice_hub_ack[core]),
        .fence_l1_req    (fence_l1_req[core]),
        .fence_l1_open   (fence_l1_open[core]),
        .fence_l2_req    (fence_l2_req[core]),
        .l2_fence_ready  (l2_fence_ready[core]),
        .fence_ptw_kill  (fence_ptw_kill[core]),
        .fence_ptw_probe (),
        .ptw_fence_hold  (1'b0),
        .fence_idle      (fence_idle[core]),
        .fence_bcast_pending(),
        .fence_woken        (),
        .fence_event_done(fence_event_done[core])
    );

    // Register slice outputs at the always-on edge, as the cluster does
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_hub_bcast_q[core] <= '0;
        slice_hub_ack_q[core]   <= 1'b0;
      end else begin
        slice_hub_bcast_q[core] <= slice_hub_bcast[core];
        slice_hub_ack_q[core]   <= slice_hub_ack[core];
      end
    end

    // L2 model: every step is taken at once, the drain after the pipeline empties
    always_comb begin
      l2_fence_ready[core] = fence_l2_req[core].valid &&
          (fence_l2_req[core].op != L2F_DRAIN || drain_count[core] >= drain_wait);
    end

    always @(posedge clk) begin
      if (fence_l2_req[core].valid && fence_l2_req[core].op == L2F_DRAIN &&
          !l2_fence_ready[core]) begin
        drain_count[core] <= drain_count[core] + 1;
      end else begin
        drain_count[core] <= 0;
      end
      if (rst_n && fence_l1_req[core].inval && fence_l1_open[core]) begin
        inval_count[core] <= inval_count[core] + 1;
      end
    end

    assign pwr_hub_state[core] = CS_AWAKE;
  end

  zt_hub #(
      .CORES(CORES)
  ) u_hub (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slice_hub_bcast        (slice_hub_bcast_q),
      .hub_slice_sync         (hub_slice_sync),
      .hub_slice_fence        (hub_slice_fence),
      .slice_hub_ack          (slice_hub_ack_q),
      .pwr_hub_state          (pwr_hub_state),
      .pwr_hub_reset          ('0),
      .pwr_hub_commit         ('0),
      .hub_pwr_replay_done    (),
      .hub_pwr_busy           (),
      .hub_pwr_hold           (),
      .slice_hub_idle         (fence_idle),
      .guard_hub_discard      ('0),
      .hub_guard_discard_clear(hub_guard_discard_clear),
      .apb_hub_req            ('0),
      .hub_apb_rsp            (hub_apb_rsp),
      .hub_perf_req           (hub_perf_req),
      .perf_hub_rsp           ('0),
      .hub_perf_overflow      (hub_perf_overflow)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Issue one broadcast from a core and return cycles from acceptance to done
  task automatic issue_broadcast(input int core, input zt_fence_t fence, output int latency);
    int accepted;
    @(negedge clk);
    core_fence_req[core] = '{valid: 1'b1, fence: fence};
    do @(posedge clk); while (!fence_core_ready[core]);
    accepted = cycle;
    @(negedge clk);
    core_fence_req[core] = '0;
    do @(posedge clk); while (!fence_core_done[core]);
    latency = cycle - accepted;
  endtask

  task automatic measure(input string name, input zt_fence_t fence);
    int latency;
    int invals_before[CORES];
    for (int core = 0; core < CORES; core++) invals_before[core] = inval_count[core];
    issue_broadcast(0, fence, latency);
    repeat (2) @(posedge clk);
    for (int core = 0; core < CORES; core++) begin
      if (inval_count[core] != invals_before[core] + 1) begin
        errors++;
        $error("%s: core %0d invalidated its L1s %0d times", name, core,
               inval_count[core] - invals_before[core]);
      end
    end
    $display("shootdown %-28s %0d cycles from acceptance to done (target %0d)", name, latency,
             TARGET_CYCLES);
    if (latency > TARGET_CYCLES) begin
      errors++;
      $error("%s: %0d cycles over the %0d-cycle target", name, latency, TARGET_CYCLES);
    end
  endtask

  initial begin
    zt_fence_t fence;
    int latency[CORES];
    cycle  = 0;
    errors = 0;
    for (int core = 0; core < CORES; core++) begin
      drain_count[core] = 0;
      inval_count[core] = 0;
    end
    if (!$value$plusargs("drain_wait=%d", drain_wait)) drain_wait = 4;
    $display("tb_shootdown: CORES=%0d, L2 drain after %0d cycles", CORES, drain_wait);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    while (fence_l1_open != '1) @(posedge clk);

    fence = '0;
    fence.kind = FENCE_SFENCE_VMA;
    fence.has_addr = 1'b1;
    fence.addr = 64'h0000_0040_1234_5000;
    fence.has_asid = 1'b1;
    fence.asid = 16'd5;
    fence.broadcast = 1'b1;
    measure("SFENCE.VMA address and ASID", fence);

    fence.kind = FENCE_HFENCE_VVMA;
    fence.has_vmid = 1'b1;
    fence.vmid = 14'd3;
    measure("HFENCE.VVMA address", fence);

    fence.kind = FENCE_HFENCE_GVMA;
    measure("HFENCE.GVMA address", fence);

    // Every core at once; the hub serves them one after another
    fence.kind = FENCE_SFENCE_VMA;
    fork
      begin
        for (int core = 0; core < CORES; core++) begin
          automatic int index = core;
          fork
            issue_broadcast(index, fence, latency[index]);
          join_none
        end
        wait fork;
      end
    join
    for (int core = 0; core < CORES; core++) begin
      $display("shootdown concurrent, core %0d: %0d cycles", core, latency[core]);
    end

    if (errors == 0) $display("PASS tb_shootdown");
    else $fatal(1, "FAIL tb_shootdown: %0d errors", errors);
    $finish;
  end

endmodule
