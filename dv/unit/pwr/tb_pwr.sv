// Power agent and sleep queue testbench

module tb_pwr #(
    parameter int unsigned CORES = 4,
    parameter int unsigned SQ_DEPTH = 16
);
  import zt_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned MAX_FENCES = 8192;
  localparam int unsigned REPLAY_TARGET = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CORES-1:0] core_rst_n;
  logic [CORES-1:0] core_ret_rst_n;

  // reset sequencers
  logic [CORES-1:0] slice_rst_n;
  logic [CORES-1:0] slice_ret_rst_n;
  logic [CORES-1:0] slice_clamp;
  logic [CORES-1:0] slice_ret_hold;
  logic [CORES-1:0] slice_ports_open;

  // power agents
  zt_pwr_req_t [CORES-1:0] pctl_pwr_req;
  zt_pwr_rsp_t [CORES-1:0] pwr_pctl_rsp;
  zt_pwr_slice_t [CORES-1:0] pwr_slice_ctl;
  logic [CORES-1:0] pwr_slice_clamp;
  logic [CORES-1:0] pwr_ports_open;
  zt_core_state_e [CORES-1:0] pwr_hub_state;
  logic [CORES-1:0] pwr_hub_reset;
  logic [CORES-1:0] pwr_hub_commit;
  logic [CORES-1:0] pwr_hub_idle;

  // hub
  logic [CORES-1:0] hub_pwr_replay_done;
  logic hub_pwr_busy;
  logic [CORES-1:0] hub_pwr_hold;
  logic [CORES-1:0] hub_perf_overflow;
  logic [CORES-1:0] hub_slice_sync;
  zt_fence_req_t [CORES-1:0] hub_slice_fence;
  logic [CORES-1:0] guard_hub_discard = '0;
  logic [CORES-1:0] hub_guard_discard_clear;
  zt_apb_req_t apb_hub_req = '0;
  zt_apb_rsp_t hub_apb_rsp;

  // slice outputs, as driven by the slice model and as registered at the always-on edge
  zt_fence_req_t [CORES-1:0] slice_hub_bcast;
  logic [CORES-1:0] slice_hub_ack;
  zt_slice_pwr_t [CORES-1:0] slice_pwr_status;
  zt_fence_req_t [CORES-1:0] slice_hub_bcast_q;
  logic [CORES-1:0] slice_hub_ack_q;
  zt_slice_pwr_t [CORES-1:0] slice_pwr_status_q;
  logic [CORES-1:0] edge_clamp;
  logic [CORES-1:0] ports_open;
  int sq_count[CORES];
  logic [CORES-1:0] sq_marker;
  logic [CORES-1:0] sq_replay_open;

  always #5 clk = ~clk;

  for (genvar core = 0; core < CORES; core++) begin : g_core
    zt_slice_rst u_slice_rst (
        .clk             (clk),
        .rst_n           (rst_n),
        .core_rst_n      (core_rst_n[core]),
        .core_ret_rst_n  (core_ret_rst_n[core]),
        .slice_rst_n     (slice_rst_n[core]),
        .slice_ret_rst_n (slice_ret_rst_n[core]),
        .slice_clamp     (slice_clamp[core]),
        .slice_ret_hold  (slice_ret_hold[core]),
        .slice_ports_open(slice_ports_open[core])
    );

    zt_pwr u_pwr (
        .clk                (clk),
        .rst_n              (rst_n),
        .pctl_pwr_req       (pctl_pwr_req[core]),
        .pwr_pctl_rsp       (pwr_pctl_rsp[core]),
        .rst_pwr_reset      (slice_clamp[core]),
        .rst_pwr_ret_reset  (!slice_ret_rst_n[core]),
        .rst_pwr_closing    (!slice_ports_open[core]),
        .slice_pwr_status   (slice_pwr_status_q[core]),
        .pwr_slice_ctl      (pwr_slice_ctl[core]),
        .pwr_slice_clamp    (pwr_slice_clamp[core]),
        .pwr_ports_open     (pwr_ports_open[core]),
        .pwr_hub_state      (pwr_hub_state[core]),
        .pwr_hub_reset      (pwr_hub_reset[core]),
        .pwr_hub_commit     (pwr_hub_commit[core]),
        .pwr_hub_idle       (pwr_hub_idle[core]),
        .hub_pwr_busy       (hub_pwr_busy),
        .hub_pwr_replay_done(hub_pwr_replay_done[core]),
        .hub_pwr_hold       (hub_pwr_hold[core]),
        .guard_pwr_busy     (1'b0)
    );

    // Register slice outputs at the always-on edge, clamped as the cluster does
    assign edge_clamp[core] = slice_clamp[core] || pwr_slice_clamp[core];
    assign ports_open[core] = slice_ports_open[core] && pwr_ports_open[core];

    // Sleep queue state for the checks
    assign sq_count[core] = 32'(u_hub.g_core[core].u_core.count_q);
    assign sq_marker[core] = u_hub.g_core[core].u_core.marker_q;
    assign sq_replay_open[core] = u_hub.g_core[core].u_core.replay_open_q != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_hub_bcast_q[core] <= '0;
        slice_hub_ack_q[core] <= 1'b0;
        slice_pwr_status_q[core] <= '0;
      end else begin
        slice_hub_bcast_q[core] <= edge_clamp[core] ? '0 : slice_hub_bcast[core];
        slice_hub_ack_q[core] <= slice_hub_ack[core] && !edge_clamp[core];
        slice_pwr_status_q[core] <= edge_clamp[core] ? '0 : slice_pwr_status[core];
      end
    end
  end

  zt_hub #(
      .CORES   (CORES),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_hub (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slice_hub_bcast        (slice_hub_bcast_q),
      .hub_slice_sync         (hub_slice_sync),
      .hub_slice_fence        (hub_slice_fence),
      .slice_hub_ack          (slice_hub_ack_q),
      .pwr_hub_state          (pwr_hub_state),
      .pwr_hub_reset          (pwr_hub_reset),
      .pwr_hub_commit         (pwr_hub_commit),
      .hub_pwr_replay_done    (hub_pwr_replay_done),
      .hub_pwr_busy           (hub_pwr_busy),
      .hub_pwr_hold           (hub_pwr_hold),
      .hub_perf_overflow      (hub_perf_overflow),
      .slice_hub_idle         (pwr_hub_idle),
      .guard_hub_discard      (guard_hub_discard),
      .hub_guard_discard_clear(hub_guard_discard_clear),
      .apb_hub_req            (apb_hub_req),
      .hub_apb_rsp            (hub_apb_rsp),
      .hub_perf_req           (),
      .perf_hub_rsp           ('0)
  );

  // knobs
  string test_name;
  int bcast_rate;
  int work_rate;
  int lookup_rate;
  int exec_min;
  int exec_max;
  int wake_max;

  // testbench state
  int cycle;
  int errors;
  int issued;
  int completed;
  int lookups;
  int replayed_total;
  int markers_total;
  int overflows_seen;
  int next_id;
  int served_count;

  // fence bookkeeping, indexed by fence number
  bit stale[CORES][MAX_FENCES];
  bit complete[MAX_FENCES];
  int order[MAX_FENCES];
  int stale_complete[CORES];
  int last_order[CORES];
  int redo_id[CORES];
  int exec_count[CORES][MAX_FENCES];

  // slice model registers
  zt_fence_req_t fence_in[CORES];
  logic sync_in[CORES];
  zt_pwr_slice_t ctl_in[CORES];
  logic exec_valid[CORES];
  int exec_id[CORES];
  zt_fence_t exec_fence[CORES];
  int delivered_id[CORES];
  int stale_count[CORES];
  logic may_hold[CORES];
  int exec_left[CORES];
  logic [7:0] replay_ack_pipe[CORES];
  int unsigned replay_ack_delay;
  logic pending[CORES];
  int pending_id[CORES];
  int work_left[CORES];
  logic [CORES-1:0] bcast_inject;
  logic woken[CORES];
  logic wake_busy[CORES];
  logic wake_flush[CORES];
  int wake_left[CORES];

  // power controller model
  logic [CORES-1:0] run_requested;
  int lookup_accept_cycle[CORES];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic int fence_id(input zt_fence_t fence);
    return int'(fence.addr[43:20]);
  endfunction

  // A core can hold an old translation only if it has looked up since its last full flush
  function automatic void set_stale(input int core, input int id);
    if (may_hold[core] && !stale[core][id]) begin
      stale[core][id] = 1'b1;
      stale_count[core]++;
      if (complete[id]) stale_complete[core]++;
    end
  endfunction

  function automatic void clear_stale(input int core, input int id);
    if (stale[core][id]) begin
      stale[core][id] = 1'b0;
      stale_count[core]--;
      if (complete[id]) stale_complete[core]--;
    end
  endfunction

  function automatic void flush_all(input int core);
    may_hold[core] = 1'b0;
    if (stale_count[core] == 0) return;
    for (int id = 0; id < next_id; id++) clear_stale(core, id);
  endfunction

  function automatic void mark_complete(input int id);
    complete[id] = 1'b1;
    completed++;
    for (int core = 0; core < CORES; core++) begin
      if (stale[core][id]) stale_complete[core]++;
    end
  endfunction

  // Execute one fence in a slice, checking the global order and duplicates
  function automatic void execute(input int core, input zt_fence_t fence);
    int id;
    if ($test$plusargs("trace")) begin
      $display("trace %0d core %0d: executes %s fence %0d replay %0d", cycle, core, fence.kind.name(),
               fence_id(fence), fence.replay);
    end
    if (fence.kind == FENCE_FLUSH_ALL) begin
      flush_all(core);
      markers_total++;
      return;
    end
    id = fence_id(fence);
    exec_count[core][id]++;
    if (exec_count[core][id] > 1 && redo_id[core] != id) begin
      fail($sformatf("core %0d executed fence %0d %0d times", core, id, exec_count[core][id]));
    end
    if (order[id] < last_order[core] && redo_id[core] != id) begin
      fail($sformatf("core %0d executed fence %0d (order %0d) after order %0d", core, id, order[id],
                     last_order[core]));
    end
    if (order[id] > last_order[core]) last_order[core] = order[id];
    if (redo_id[core] == id && exec_count[core][id] > 1) redo_id[core] = -1;
    clear_stale(core, id);
  endfunction

  // Number the broadcasts in the order the hub starts them
  always @(posedge clk) begin
    if (rst_n && u_hub.service_start) begin
      order[fence_id(u_hub.service_fence)] = ++served_count;
    end
  end

  // Slice models: registered inputs, fence execution, pending flag and status
  always @(posedge clk) begin
    for (int core = 0; core < CORES; core++) begin
      zt_fence_req_t fence_now;
      logic ack_now;

      // Lose the L1s on a retention reset, and everything else on a slice reset
      if (!slice_ret_rst_n[core]) flush_all(core);
      if (!slice_rst_n[core] || !rst_n) begin
        redo_id[core] = delivered_id[core];
        fence_in[core] = '0;
        sync_in[core] = 1'b0;
        ctl_in[core] = '0;
        woken[core] = 1'b0;
        wake_busy[core] = 1'b0;
        exec_valid[core] = 1'b0;
        replay_ack_pipe[core] = '0;
        pending[core] = 1'b0;
        work_left[core] = 0;
        slice_hub_ack[core] <= 1'b0;
        slice_hub_bcast[core] <= '0;
        slice_pwr_status[core] <= '0;
        continue;
      end

      // Act on the inputs registered last cycle
      fence_now = fence_in[core];
      ack_now = replay_ack_pipe[core][0];
      replay_ack_pipe[core] = replay_ack_pipe[core] >> 1;

      // Finish a wake invalidation after a random delay, which the power agent must wait for
      if (ctl_in[core].wake_ret || ctl_in[core].wake_off) begin
        woken[core] = 1'b0;
        wake_busy[core] = 1'b1;
        wake_flush[core] = ctl_in[core].wake_off;
        wake_left[core] = $urandom_range(wake_max);
      end else if (wake_busy[core]) begin
        if (wake_left[core] == 0) begin
          if (wake_flush[core]) flush_all(core);
          woken[core] = 1'b1;
          wake_busy[core] = 1'b0;
        end else begin
          wake_left[core]--;
        end
      end
      if (fence_now.valid) begin
        if (fence_now.fence.replay) begin
          execute(core, fence_now.fence);
          replayed_total++;
          replay_ack_pipe[core][replay_ack_delay-1] = 1'b1;
        end else begin
          if (exec_valid[core]) fail($sformatf("core %0d: delivery while a fence executes", core));
          exec_valid[core] = 1'b1;
          exec_id[core] = fence_id(fence_now.fence);
          exec_fence[core] = fence_now.fence;
          delivered_id[core] = exec_id[core];
          exec_left[core] = $urandom_range(exec_max, exec_min);
        end
      end
      if (exec_valid[core]) begin
        if (exec_left[core] == 0) begin
          execute(core, exec_fence[core]);
          exec_valid[core] = 1'b0;
          if (ack_now) fail($sformatf("core %0d: delivery and replay acknowledged together", core));
          ack_now = 1'b1;
        end else begin
          exec_left[core]--;
        end
      end
      if (sync_in[core]) begin
        if (!pending[core]) fail($sformatf("core %0d: sync done without a pending broadcast", core));
        else mark_complete(pending_id[core]);
        if ($test$plusargs("trace")) begin
          $display("trace %0d core %0d: sync done of fence %0d", cycle, core, pending_id[core]);
        end
        pending[core] = 1'b0;
      end

      // Take a broadcast from the core while the fence port is open
      slice_hub_bcast[core] <= '0;
      if (ports_open[core] && !pending[core] && next_id < MAX_FENCES &&
          (bcast_inject[core] || $urandom_range(999) < bcast_rate)) begin
        zt_fence_t fence;
        fence = '0;
        fence.kind = FENCE_SFENCE_VMA;
        fence.has_addr = 1'b1;
        fence.addr = {20'd0, 24'(next_id), 20'd0};
        fence.broadcast = 1'b1;
        for (int other = 0; other < CORES; other++) set_stale(other, next_id);
        pending[core] = 1'b1;
        pending_id[core] = next_id;
        order[next_id] = 0;
        next_id++;
        issued++;
        bcast_inject[core] = 1'b0;
        slice_hub_bcast[core] <= '{valid: 1'b1, fence: fence};
        if ($test$plusargs("trace")) begin
          $display("trace %0d core %0d: issues fence %0d", cycle, core, next_id - 1);
        end
      end

      // Keep misses and walks going while the ports are open
      if (work_left[core] > 0) work_left[core]--;
      else if (ports_open[core] && $urandom_range(999) < work_rate) work_left[core] = $urandom_range(30);

      slice_hub_ack[core] <= ack_now;
      slice_pwr_status[core] <= '{
          closed: ctl_in[core].drain,
          woken: woken[core],
          seq: ctl_in[core].seq,
          idle: !exec_valid[core] && !fence_in[core].valid && replay_ack_pipe[core] == '0 &&
                !ack_now && work_left[core] == 0,
          bcast_pending: pending[core]
      };

      // Register the inputs from the always-on region
      fence_in[core] = hub_slice_fence[core];
      sync_in[core] = hub_slice_sync[core];
      ctl_in[core] = pwr_slice_ctl[core];
    end
  end

  // Look up every cycle and check that no completed fence is still visible
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        if (ports_open[core] && $urandom_range(99) < lookup_rate) begin
          lookups++;
          may_hold[core] = 1'b1;
          lookup_accept_cycle[core] = cycle;
          if (pwr_hub_state[core] != CS_AWAKE) begin
            fail($sformatf("core %0d: lookup accepted in %s", core, pwr_hub_state[core].name()));
          end
          if (sq_count[core] != 0 || sq_marker[core] || sq_replay_open[core]) begin
            fail($sformatf("core %0d: lookup accepted before its replay drained", core));
          end
          if (stale_complete[core] != 0) begin
            fail($sformatf("core %0d: lookup with %0d completed fences not executed", core,
                           stale_complete[core]));
            flush_all(core);
          end
        end
        if (hub_perf_overflow[core]) overflows_seen++;
      end
    end
  end

  // Print power events with +trace
  zt_core_state_e trace_state[CORES];
  zt_pwr_rsp_t trace_rsp[CORES];
  always @(posedge clk) begin
    if (rst_n && $test$plusargs("trace")) begin
      for (int core = 0; core < CORES; core++) begin
        if (pwr_hub_state[core] != trace_state[core] || pwr_pctl_rsp[core] != trace_rsp[core]) begin
          $display("trace %0d core %0d: %s req %0d/%s accept %0d deny %0d reset %0d queue %0d marker %0d",
                   cycle, core, pwr_hub_state[core].name(), pctl_pwr_req[core].req,
                   pctl_pwr_req[core].state.name(), pwr_pctl_rsp[core].accept,
                   pwr_pctl_rsp[core].deny, slice_clamp[core], sq_count[core], sq_marker[core]);
        end
        trace_state[core] = pwr_hub_state[core];
        trace_rsp[core] = pwr_pctl_rsp[core];
      end
    end
  end

  // Wait for the answer to a raised request, then finish the four phases
  task automatic await_answer(input int core, output logic accepted);
    int waited;
    waited = 0;
    while (!pwr_pctl_rsp[core].accept && !pwr_pctl_rsp[core].deny && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 20000) fail($sformatf("core %0d: no answer to %s", core,
                                        pctl_pwr_req[core].state.name()));
    accepted = pwr_pctl_rsp[core].accept;
    pctl_pwr_req[core].req = 1'b0;
    do @(negedge clk); while (pwr_pctl_rsp[core] != '0);
  endtask

  // Four-phase request; returns 1 on accept
  task automatic power_request(input int core, input zt_pwr_state_e state, output logic accepted);
    @(negedge clk);
    pctl_pwr_req[core] = '{req: 1'b1, state: state};
    @(negedge clk);
    await_answer(core, accepted);
  endtask

  task automatic set_resets(input int core, input logic core_reset, input logic ret_reset);
    @(negedge clk);
    core_rst_n[core] = !core_reset;
    core_ret_rst_n[core] = !ret_reset;
  endtask

  task automatic wait_state(input int core, input zt_core_state_e state, input int limit);
    int waited;
    waited = 0;
    while (pwr_hub_state[core] != state && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (pwr_hub_state[core] != state) begin
      fail($sformatf("core %0d: not %s after %0d cycles", core, state.name(), limit));
    end
  endtask

  // Sleep with the given kind; retry denied requests. Resets as a power controller does.
  task automatic sleep_core(input int core, input zt_pwr_state_e state, input logic assert_reset,
                            input logic assert_ret);
    logic accepted;
    int tries;
    tries = 0;
    do begin
      power_request(core, state, accepted);
      tries++;
      if (!accepted) repeat ($urandom_range(20)) @(negedge clk);
    end while (!accepted && tries < 200);
    if (!accepted) fail($sformatf("core %0d: sleep never accepted", core));
    if (assert_reset) begin
      set_resets(core, 1'b1, assert_ret);
      while (!slice_clamp[core]) @(negedge clk);
    end
  endtask

  task automatic wake_core(input int core, input logic early_run);
    logic accepted;
    if (early_run) begin
      @(negedge clk);
      pctl_pwr_req[core] = '{req: 1'b1, state: PWR_RUN};
      repeat ($urandom_range(6)) @(negedge clk);
      core_rst_n[core] = 1'b1;
      core_ret_rst_n[core] = 1'b1;
      await_answer(core, accepted);
    end else begin
      set_resets(core, 1'b0, 1'b0);
      while (slice_clamp[core]) @(negedge clk);
      power_request(core, PWR_RUN, accepted);
    end
    if (!accepted) fail($sformatf("core %0d: RUN from sleep denied", core));
    if (pwr_hub_state[core] != CS_AWAKE) fail($sformatf("core %0d: RUN accepted outside AWAKE", core));
  endtask

  // Random power controller of one core: sleeps, wakes, senseless requests and resets
  task automatic controller(input int core, input int rounds);
    for (int round = 0; round < rounds; round++) begin
      int choice;
      logic accepted;
      repeat ($urandom_range(200, 10)) @(negedge clk);
      choice = $urandom_range(99);
      if (pwr_hub_state[core] != CS_AWAKE) begin
        continue;
      end
      if (choice < 40) begin
        sleep_core(core, PWR_RET, $urandom_range(3) != 0, 1'b0);
        repeat ($urandom_range(150, 5)) @(negedge clk);
        wake_core(core, $urandom_range(3) == 0);
      end else if (choice < 70) begin
        sleep_core(core, PWR_OFF, 1'b1, $urandom_range(3) != 0);
        repeat ($urandom_range(150, 5)) @(negedge clk);
        wake_core(core, $urandom_range(3) == 0);
      end else if (choice < 75) begin
        power_request(core, PWR_RUN, accepted);
        if (accepted) fail($sformatf("core %0d: RUN accepted while AWAKE", core));
      end else if (choice < 85) begin
        // Reset without a handshake while a sleep request is raised
        @(negedge clk);
        pctl_pwr_req[core] = '{req: 1'b1, state: PWR_RET};
        repeat ($urandom_range(8)) @(negedge clk);
        set_resets(core, 1'b1, $urandom_range(1));
        while (!pwr_pctl_rsp[core].accept && !pwr_pctl_rsp[core].deny) @(negedge clk);
        accepted = pwr_pctl_rsp[core].accept;
        pctl_pwr_req[core].req = 1'b0;
        repeat ($urandom_range(40, 1)) @(negedge clk);
        set_resets(core, 1'b0, 1'b0);

        // A sleep accepted ahead of the reset keeps the core asleep, and a denied one lets the
        // core wake by itself
        if (accepted) wake_core(core, 1'b0);
        wait_state(core, CS_AWAKE, 5000);
      end else begin
        // Reset without a handshake
        set_resets(core, 1'b1, $urandom_range(1));
        repeat ($urandom_range(40, 1)) @(negedge clk);
        set_resets(core, 1'b0, 1'b0);
        wait_state(core, CS_AWAKE, 5000);
      end
    end
  endtask

  // Fill one core's queue while it sleeps in RET, then time its wake
  task automatic replay_latency(input int sleeper, input int fences, input zt_pwr_state_e kind,
                                output int latency);
    int issuer;
    int start;
    int target_done;
    logic accepted;
    issuer = (sleeper + 1) % CORES;
    sleep_core(sleeper, kind, 1'b1, kind == PWR_OFF);
    wait_state(sleeper, (kind == PWR_OFF) ? CS_ASLEEP_OFF : CS_ASLEEP_RET, 100);
    target_done = completed + fences;
    for (int index = 0; index < fences; index++) begin
      bcast_inject[issuer] = 1'b1;
      while (bcast_inject[issuer] || pending[issuer]) @(negedge clk);
    end
    $display("replay_latency: core %0d holds %0d fences, marker %0d", sleeper, sq_count[sleeper],
             sq_marker[sleeper]);
    set_resets(sleeper, 1'b0, 1'b0);
    while (slice_clamp[sleeper]) @(negedge clk);
    repeat (4) @(negedge clk);
    lookup_accept_cycle[sleeper] = -1;
    @(negedge clk);
    start = cycle;
    pctl_pwr_req[sleeper] = '{req: 1'b1, state: PWR_RUN};
    while (lookup_accept_cycle[sleeper] < 0) @(negedge clk);
    latency = lookup_accept_cycle[sleeper] - start;
    while (!pwr_pctl_rsp[sleeper].accept && !pwr_pctl_rsp[sleeper].deny) @(negedge clk);
    accepted = pwr_pctl_rsp[sleeper].accept;
    pctl_pwr_req[sleeper].req = 1'b0;
    while (pwr_pctl_rsp[sleeper] != '0) @(negedge clk);
    if (!accepted) fail("RUN denied after RET");
  endtask

  task automatic latency_test();
    int latency;
    lookup_rate = 100;
    replay_latency(1 % CORES, SQ_DEPTH, PWR_RET, latency);
    $display("replay_latency: full queue of %0d, RUN at the power agent to first lookup %0d cycles (target %0d)",
             SQ_DEPTH, latency, REPLAY_TARGET);
    if (SQ_DEPTH == 16 && latency > REPLAY_TARGET) begin
      fail($sformatf("replay of a full queue took %0d cycles", latency));
    end
    replay_latency(1 % CORES, SQ_DEPTH + 1, PWR_RET, latency);
    $display("replay_latency: overflowed queue (marker), RUN to first lookup %0d cycles", latency);
    replay_latency(1 % CORES, 0, PWR_RET, latency);
    $display("replay_latency: empty queue, RUN to first lookup %0d cycles", latency);
    replay_latency(1 % CORES, 4, PWR_OFF, latency);
    $display("replay_latency: wake from OFF, RUN to first lookup %0d cycles", latency);
    if (overflows_seen != 1) fail($sformatf("%0d overflow pulses, expected 1", overflows_seen));
  endtask

  // A broadcast from core 0 at every offset around the end of core 1's replay
  task automatic replay_end_test();
    for (int offset = 0; offset < 48; offset++) begin
      logic accepted;
      sleep_core(1, PWR_RET, 1'b1, 1'b0);
      for (int index = 0; index < 3; index++) begin
        bcast_inject[0] = 1'b1;
        while (bcast_inject[0] || pending[0]) @(negedge clk);
      end
      set_resets(1, 1'b0, 1'b0);
      while (slice_clamp[1]) @(negedge clk);
      fork
        power_request(1, PWR_RUN, accepted);
        begin
          repeat (offset) @(negedge clk);
          bcast_inject[0] = 1'b1;
        end
      join
      if (!accepted) fail("RUN denied");
      while (bcast_inject[0] || pending[0]) @(negedge clk);
      repeat (20) @(negedge clk);
    end
    $display("replay_end: 48 offsets done");
  endtask

  // A reset of the slice in each of the cycles after the first replayed fence
  task automatic reset_replay_test();
    for (int offset = 0; offset < 6; offset++) begin
      int markers_before;
      sleep_core(1, PWR_RET, 1'b1, 1'b0);
      markers_before = markers_total;
      for (int index = 0; index < 12; index++) begin
        bcast_inject[0] = 1'b1;
        while (bcast_inject[0] || pending[0]) @(negedge clk);
      end
      set_resets(1, 1'b0, 1'b0);
      while (slice_clamp[1]) @(negedge clk);
      fork
        begin
          logic accepted;
          power_request(1, PWR_RUN, accepted);
          if (!accepted) fail("RUN denied after a reset during replay");
        end
        begin
          while (!hub_slice_fence[1].valid) @(negedge clk);
          repeat (offset) @(negedge clk);
          core_rst_n[1] = 1'b0;
          repeat (8) @(negedge clk);
          core_rst_n[1] = 1'b1;
        end
      join
      repeat (20) @(negedge clk);
      $display("reset_replay: reset %0d cycles after the first replayed fence, %0d markers replayed",
               offset, markers_total - markers_before);
      if (markers_total == markers_before) fail("no flush-all replayed after a reset during replay");
      repeat (20) @(negedge clk);
    end
  endtask

  // Sleep requests 0 to 4 cycles after a broadcast is accepted must be denied
  task automatic deny_pending_test();
    for (int offset = 0; offset <= 4; offset++) begin
      logic accepted;
      exec_min = 40;
      exec_max = 40;
      bcast_inject[2 % CORES] = 1'b1;
      while (bcast_inject[2 % CORES]) @(negedge clk);
      repeat (offset) @(negedge clk);
      power_request(2 % CORES, PWR_RET, accepted);
      $display("deny_pending: RET %0d cycles after a broadcast: %s", offset,
               accepted ? "accepted" : "denied");
      if (accepted) fail("sleep accepted with a broadcast pending");
      while (pending[2 % CORES]) @(negedge clk);
      repeat (20) @(negedge clk);
    end
    exec_min = 2;
    exec_max = 12;
    if (!$value$plusargs("wake_max=%d", wake_max)) wake_max = 0;
  endtask

  // OFF without the retention reset: the wake must still empty the L1s
  task automatic off_noret_test();
    sleep_core(1, PWR_OFF, 1'b1, 1'b0);
    for (int index = 0; index < 5; index++) begin
      bcast_inject[0] = 1'b1;
      while (bcast_inject[0] || pending[0]) @(negedge clk);
    end
    if (stale_complete[1] != 5) fail($sformatf("%0d stale fences at core 1", stale_complete[1]));
    wake_core(1, 1'b0);
    repeat (20) @(negedge clk);
    $display("off_noret: OFF held with core_ret_rst_n high, wake left %0d stale fences",
             stale_complete[1]);
  endtask

  // A reset of a core around the start of its own broadcast
  task automatic reset_start_test();
    for (int offset = 0; offset < 8; offset++) begin
      bcast_inject[0] = 1'b1;
      while (bcast_inject[0]) @(negedge clk);
      repeat (offset) @(negedge clk);
      core_rst_n[0] = 1'b0;
      repeat (6) @(negedge clk);
      core_rst_n[0] = 1'b1;
      wait_state(0, CS_AWAKE, 2000);
      repeat (30) @(negedge clk);
    end
    $display("reset_start: 8 offsets done");
  endtask

  // A reset of core 1 at every offset around its acknowledgment of a delivered fence
  task automatic reset_ack_test();
    exec_min = 10;
    exec_max = 10;
    for (int offset = 6; offset < 22; offset++) begin
      int synced_before;
      synced_before = completed;
      bcast_inject[0] = 1'b1;
      while (bcast_inject[0]) @(negedge clk);
      repeat (offset) @(negedge clk);
      core_rst_n[1] = 1'b0;
      repeat (4) @(negedge clk);
      core_rst_n[1] = 1'b1;
      while (pending[0]) @(negedge clk);
      wait_state(1, CS_AWAKE, 500);
      repeat (10) @(negedge clk);
      if (completed != synced_before + 1) begin
        fail($sformatf("%0d sync done for one broadcast", completed - synced_before));
      end
    end
    exec_min = 2;
    exec_max = 12;
    $display("reset_ack: 16 offsets, one sync done each");
  endtask

  // After a deny, a new sleep request 1 to 4 cycles later while the core presents a broadcast
  task automatic deny_retry_test();
    for (int offset = 1; offset <= 4; offset++) begin
      logic accepted;
      exec_min = 40;
      exec_max = 40;
      bcast_inject[2 % CORES] = 1'b1;
      while (bcast_inject[2 % CORES]) @(negedge clk);
      power_request(2 % CORES, PWR_RET, accepted);
      if (accepted) fail("sleep accepted with a broadcast pending");
      while (pending[2 % CORES]) @(negedge clk);
      exec_min = 2;
      exec_max = 12;
      repeat (offset) @(negedge clk);
      bcast_inject[2 % CORES] = 1'b1;
      power_request(2 % CORES, PWR_RET, accepted);
      $display("deny_retry: second RET %0d cycles after the deny: %s", offset,
               accepted ? "accepted" : "denied");
      if (accepted) begin
        if (pending[2 % CORES]) fail("sleep accepted with a broadcast pending");
        bcast_inject[2 % CORES] = 1'b0;
        wake_core(2 % CORES, 1'b0);
      end
      while (pending[2 % CORES] || bcast_inject[2 % CORES]) @(negedge clk);
      repeat (10) @(negedge clk);
    end
  endtask

  // Requests that make no sense in the current state are denied
  task automatic senseless_test();
    logic accepted;
    power_request(0, PWR_RUN, accepted);
    if (accepted) fail("RUN accepted while AWAKE");
    sleep_core(1, PWR_RET, 1'b1, 1'b0);
    power_request(1, PWR_OFF, accepted);
    if (accepted) fail("OFF accepted while ASLEEP_RET");
    wake_core(1, 1'b0);

    // Reset core 1 without a handshake while its queue fills, then ask for RET during replay
    core_rst_n[1] = 1'b0;
    wait_state(1, CS_ASLEEP_RET, 20);
    for (int index = 0; index < SQ_DEPTH; index++) begin
      bcast_inject[0] = 1'b1;
      while (bcast_inject[0] || pending[0]) @(negedge clk);
    end
    core_rst_n[1] = 1'b1;
    wait_state(1, CS_REPLAY, 50);
    pctl_pwr_req[1] = '{req: 1'b1, state: PWR_RET};
    while (!pwr_pctl_rsp[1].accept && !pwr_pctl_rsp[1].deny) @(negedge clk);
    if (pwr_pctl_rsp[1].accept) fail("RET accepted during replay");
    $display("senseless: RET in %s answered deny", pwr_hub_state[1].name());
    pctl_pwr_req[1].req = 1'b0;
    while (pwr_pctl_rsp[1] != '0) @(negedge clk);
    wait_state(1, CS_AWAKE, 200);
  endtask

  // A sleep request cut by a reset without a handshake is denied
  task automatic reset_drain_test();
    for (int offset = 0; offset < 12; offset++) begin
      work_rate = 1000;
      @(negedge clk);

      // Keep the slice busy past the reset, so that only the reset can end the drain
      work_left[1] = 100;
      pctl_pwr_req[1] = '{req: 1'b1, state: ((offset % 2) == 1) ? PWR_OFF : PWR_RET};
      repeat (offset) @(negedge clk);
      core_rst_n[1] = 1'b0;
      core_ret_rst_n[1] = (offset % 3) != 0;
      while (!pwr_pctl_rsp[1].accept && !pwr_pctl_rsp[1].deny) @(negedge clk);
      if (pwr_pctl_rsp[1].accept) fail("sleep accepted although the slice was busy and reset");
      pctl_pwr_req[1].req = 1'b0;
      work_rate = 20;
      repeat (10) @(negedge clk);
      core_rst_n[1] = 1'b1;
      core_ret_rst_n[1] = 1'b1;
      wait_state(1, CS_AWAKE, 500);
    end
    $display("reset_drain: 12 offsets denied");
  endtask

  // Change the requested state in the cycle in which a deny is first seen, with req still raised,
  // and drop req one to three cycles later. The agent must keep the deny and act on nothing.
  task automatic state_after_deny_test();
    for (int value = 1; value <= 3; value++) begin
      for (int hold = 1; hold <= 3; hold++) begin
        @(negedge clk);
        pctl_pwr_req[0] = '{req: 1'b1, state: PWR_RUN};
        while (!pwr_pctl_rsp[0].accept && !pwr_pctl_rsp[0].deny) @(negedge clk);
        if (pwr_pctl_rsp[0].accept) fail("RUN accepted while AWAKE");
        pctl_pwr_req[0].state = zt_pwr_state_e'(value);
        repeat (hold) begin
          @(negedge clk);
          if (!pwr_pctl_rsp[0].deny) fail("deny dropped while req is raised");
        end
        pctl_pwr_req[0].req = 1'b0;
        while (pwr_pctl_rsp[0] != '0) @(negedge clk);
        if (pwr_hub_state[0] != CS_AWAKE) begin
          fail($sformatf("core 0 left AWAKE for %s after a changed state %0d",
                         pwr_hub_state[0].name(), value));
        end
        repeat (5) @(negedge clk);
        $display("state_after_deny: state %0d in the deny cycle, req held %0d more cycles", value,
                 hold);
      end
    end
  endtask

  // Raise a request until it is accepted, change the requested state in the cycle in which the
  // accept is first seen, and drop req some cycles later
  task automatic change_after_accept(input int core, input zt_pwr_state_e state,
                                     input zt_pwr_state_e changed, input int hold,
                                     input zt_core_state_e reached);
    logic accepted;
    int tries;

    // Retry a deny as a power controller does
    tries = 0;
    do begin
      @(negedge clk);
      pctl_pwr_req[core] = '{req: 1'b1, state: state};
      while (!pwr_pctl_rsp[core].accept && !pwr_pctl_rsp[core].deny) @(negedge clk);
      accepted = pwr_pctl_rsp[core].accept;
      tries++;
      if (!accepted) begin
        pctl_pwr_req[core].req = 1'b0;
        while (pwr_pctl_rsp[core] != '0) @(negedge clk);
        repeat ($urandom_range(20)) @(negedge clk);
      end
    end while (!accepted && tries < 200);
    if (!accepted) begin
      fail($sformatf("core %0d: %s never accepted", core, state.name()));
      return;
    end

    // Change the state with req still raised
    pctl_pwr_req[core].state = changed;
    repeat (hold) begin
      @(negedge clk);
      if (!pwr_pctl_rsp[core].accept) fail("accept dropped while req is raised");
    end
    pctl_pwr_req[core].req = 1'b0;
    while (pwr_pctl_rsp[core] != '0) @(negedge clk);

    // Check that the agent acted on the accepted request only
    repeat (10) @(negedge clk);
    if (pwr_hub_state[core] != reached) begin
      fail($sformatf("core %0d: %s after %s accepted and changed to state %0d", core,
                     pwr_hub_state[core].name(), state.name(), changed));
    end
    $display("state_after_accept: %s accepted, core %s, state %0d in the accept cycle, req held %0d more cycles",
             state.name(), reached.name(), changed, hold);
  endtask

  // Sleep and wake through RET and OFF, changing the state in each accept cycle
  task automatic state_after_accept_test();
    zt_pwr_state_e reserved;
    reserved = zt_pwr_state_e'(2'd3);
    for (int hold = 1; hold <= 3; hold++) begin
      change_after_accept(0, PWR_RET, (hold == 2) ? PWR_OFF : PWR_RUN, hold, CS_ASLEEP_RET);
      change_after_accept(0, PWR_RUN, (hold == 2) ? reserved : PWR_RET, hold, CS_AWAKE);
      change_after_accept(0, PWR_OFF, PWR_RUN, hold, CS_ASLEEP_OFF);
      change_after_accept(0, PWR_RUN, (hold == 3) ? reserved : PWR_OFF, hold, CS_AWAKE);
      repeat (5) @(negedge clk);
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    issued = 0;
    completed = 0;
    lookups = 0;
    replayed_total = 0;
    markers_total = 0;
    overflows_seen = 0;
    next_id = 0;
    served_count = 0;
    bcast_inject = '0;
    core_rst_n = '1;
    core_ret_rst_n = '1;
    pctl_pwr_req = '0;
    for (int core = 0; core < CORES; core++) begin
      stale_complete[core] = 0;
      last_order[core] = 0;
      redo_id[core] = -1;
      delivered_id[core] = -1;
      stale_count[core] = 0;
      may_hold[core] = 1'b0;
      lookup_accept_cycle[core] = -1;
      slice_hub_ack[core] = 1'b0;
      slice_hub_bcast[core] = '0;
      slice_pwr_status[core] = '0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";

    // Take the replay acknowledgment delay from the run, so that every delay shares one build
    if (!$value$plusargs("replay_ack_delay=%d", replay_ack_delay)) replay_ack_delay = 1;
    if (replay_ack_delay < 1 || replay_ack_delay > $bits(replay_ack_pipe[0])) begin
      $fatal(1, "tb_pwr: +replay_ack_delay=%0d is outside 1 to %0d", replay_ack_delay,
             $bits(replay_ack_pipe[0]));
    end
    bcast_rate = 0;
    work_rate = 20;
    lookup_rate = 50;
    exec_min = 2;
    exec_max = 12;
    $display("tb_pwr: test %s, CORES=%0d, SQ_DEPTH=%0d, replay acknowledged %0d cycles after arrival",
             test_name, CORES, SQ_DEPTH, replay_ack_delay);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int core = 0; core < CORES; core++) wait_state(core, CS_AWAKE, 100);
    $display("tb_pwr: every core AWAKE at cycle %0d", cycle);

    unique case (test_name)
      "random": begin
        bcast_rate = 30;
        for (int core = 0; core < CORES; core++) begin
          automatic int index = core;
          fork
            controller(index, 150);
          join_none
        end
        wait fork;
      end
      "latency": latency_test();
      "replay_end": replay_end_test();
      "reset_replay": reset_replay_test();
      "deny_pending": deny_pending_test();
      "off_noret": off_noret_test();
      "reset_start": reset_start_test();
      "senseless": senseless_test();
      "reset_drain": reset_drain_test();
      "reset_ack": reset_ack_test();
      "deny_retry": deny_retry_test();
      "state_after_deny": state_after_deny_test();
      "state_after_accept": state_after_accept_test();
      default: fail("unknown test");
    endcase

    // Drain every broadcast and wake every core
    bcast_rate = 0;
    repeat (200) @(negedge clk);
    for (int core = 0; core < CORES; core++) begin
      if (pending[core]) fail($sformatf("core %0d: broadcast left pending", core));
      if (pwr_hub_state[core] != CS_AWAKE) fail($sformatf("core %0d: left in %s", core,
                                                          pwr_hub_state[core].name()));
    end
    $display("tb_pwr: %0d broadcasts, %0d completed, %0d replayed, %0d markers, %0d overflows, %0d lookups, %0d cycles",
             issued, completed, replayed_total, markers_total, overflows_seen, lookups, cycle);
    if (errors == 0) $display("PASS tb_pwr %s CORES=%0d SQ_DEPTH=%0d", test_name, CORES, SQ_DEPTH);
    else $fatal(1, "FAIL tb_pwr %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
