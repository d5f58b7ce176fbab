// Slice power-port testbench

module tb_slice_pwr;
  import zt_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  zt_lookup_req_t [DTLB_PORTS-1:0] lsu_dtlb_req = '0;
  logic [DTLB_PORTS-1:0] dtlb_lsu_ready;
  zt_lookup_rsp_t [DTLB_PORTS-1:0] dtlb_lsu_rsp;
  zt_miss_rsp_t dtlb_lsu_miss_rsp;
  zt_lookup_req_t ifu_itlb_req = '0;
  logic itlb_ifu_ready;
  zt_lookup_rsp_t itlb_ifu_rsp;
  zt_miss_rsp_t itlb_ifu_miss_rsp;
  zt_fence_req_t core_fence_req = '0;
  logic fence_core_ready;
  logic fence_core_done;
  zt_fence_req_t slice_hub_bcast;
  logic hub_slice_sync = 1'b0;
  zt_fence_req_t hub_slice_fence = '0;
  logic slice_hub_ack;
  zt_pwr_slice_t pwr_slice_ctl = '0;
  zt_slice_pwr_t slice_pwr_status;
  zt_event_t slice_perf_event;
  zt_pref_cfg_t perf_slice_pref_cfg = '0;
  logic ptw_mem_arvalid;
  zt_axi_ar_t ptw_mem_ar;
  logic ptw_mem_rready;
  zt_pmp_req_t ptw_pmp_req;

  // Power agent and reset sequencer ahead of the slice, as in the cluster, for sync_late only
  bit joined = 1'b0;
  zt_pwr_req_t pctl_pwr_req = '0;
  zt_pwr_rsp_t pwr_pctl_rsp;
  zt_pwr_slice_t agent_slice_ctl;
  zt_slice_pwr_t slice_pwr_status_q;
  logic agent_slice_clamp;
  logic agent_ports_open;
  zt_core_state_e agent_state;
  logic agent_reset;
  logic agent_commit;
  logic agent_idle;
  logic seq_core_rst_n = 1'b1;
  logic seq_core_ret_rst_n = 1'b1;
  logic seq_slice_rst_n;
  logic seq_slice_ret_rst_n;
  logic seq_slice_clamp;
  logic seq_slice_ret_hold;
  logic seq_slice_ports_open;

  zt_slice u_slice (
      .clk                (clk),
      .rst_n              (joined ? seq_slice_rst_n : rst_n),
      .ret_rst_n          (joined ? seq_slice_ret_rst_n : rst_n),
      .ret_hold           (joined ? seq_slice_ret_hold : !rst_n),
      .lsu_dtlb_req       (lsu_dtlb_req),
      .dtlb_lsu_ready     (dtlb_lsu_ready),
      .dtlb_lsu_rsp       (dtlb_lsu_rsp),
      .dtlb_lsu_miss_rsp  (dtlb_lsu_miss_rsp),
      .ifu_itlb_req       (ifu_itlb_req),
      .itlb_ifu_ready     (itlb_ifu_ready),
      .itlb_ifu_rsp       (itlb_ifu_rsp),
      .itlb_ifu_miss_rsp  (itlb_ifu_miss_rsp),
      .core_tlb_ctx       ('0),
      .core_fence_req     (core_fence_req),
      .fence_core_ready   (fence_core_ready),
      .fence_core_done    (fence_core_done),
      .slice_hub_bcast    (slice_hub_bcast),
      .hub_slice_sync     (hub_slice_sync),
      .hub_slice_fence    (hub_slice_fence),
      .slice_hub_ack      (slice_hub_ack),
      .pwr_slice_ctl      (joined ? agent_slice_ctl : pwr_slice_ctl),
      .slice_pwr_status   (slice_pwr_status),
      .slice_perf_event   (slice_perf_event),
      .perf_slice_pref_cfg(perf_slice_pref_cfg),
      .ptw_mem_arvalid    (ptw_mem_arvalid),
      .mem_ptw_arready    (1'b1),
      .ptw_mem_ar         (ptw_mem_ar),
      .mem_ptw_rvalid     (1'b0),
      .ptw_mem_rready     (ptw_mem_rready),
      .mem_ptw_r          ('0),
      .ptw_mem_awvalid    (),
      .mem_ptw_awready    (1'b1),
      .ptw_mem_aw         (),
      .ptw_mem_wvalid     (),
      .mem_ptw_wready     (1'b1),
      .ptw_mem_w          (),
      .mem_ptw_bvalid     (1'b0),
      .ptw_mem_bready     (),
      .mem_ptw_b          ('0),
      .ptw_pmp_req        (ptw_pmp_req),
      .pmp_ptw_rsp        ('0)
  );

  // AXI guard at the slice's memory port for drain_atomic, whose slice side the testbench drives
  // with atomics, because the slice's walker sends none in these tests
  logic guard_awvalid = 1'b0;
  zt_axi_aw_t guard_aw = '0;
  logic guard_wvalid = 1'b0;
  zt_axi_w_t guard_w = '0;
  logic guard_awready;
  logic guard_wready;
  logic guard_arready;
  logic guard_rvalid;
  zt_axi_r_t guard_r;
  logic guard_bvalid;
  zt_axi_b_t guard_b;
  logic mem_arvalid;
  zt_axi_ar_t mem_ar;
  logic mem_rready;
  logic mem_rvalid = 1'b0;
  zt_axi_r_t mem_r = '0;
  logic mem_awvalid;
  zt_axi_aw_t mem_aw;
  logic mem_wvalid;
  zt_axi_w_t mem_w;
  logic mem_bvalid = 1'b0;
  zt_axi_b_t mem_b = '0;
  logic mem_bready;
  logic guard_discard;
  logic guard_busy;

  zt_axi_guard u_guard (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_clamp      (seq_slice_clamp || agent_slice_clamp),
      .ptw_guard_arvalid(1'b0),
      .guard_ptw_arready(guard_arready),
      .ptw_guard_ar     ('0),
      .guard_ptw_rvalid (guard_rvalid),
      .ptw_guard_rready (1'b1),
      .guard_ptw_r      (guard_r),
      .ptw_guard_awvalid(guard_awvalid),
      .guard_ptw_awready(guard_awready),
      .ptw_guard_aw     (guard_aw),
      .ptw_guard_wvalid (guard_wvalid),
      .guard_ptw_wready (guard_wready),
      .ptw_guard_w      (guard_w),
      .guard_ptw_bvalid (guard_bvalid),
      .ptw_guard_bready (1'b1),
      .guard_ptw_b      (guard_b),
      .guard_mem_arvalid(mem_arvalid),
      .mem_guard_arready(1'b1),
      .guard_mem_ar     (mem_ar),
      .mem_guard_rvalid (mem_rvalid),
      .guard_mem_rready (mem_rready),
      .mem_guard_r      (mem_r),
      .guard_mem_awvalid(mem_awvalid),
      .mem_guard_awready(1'b1),
      .guard_mem_aw     (mem_aw),
      .guard_mem_wvalid (mem_wvalid),
      .mem_guard_wready (1'b1),
      .guard_mem_w      (mem_w),
      .mem_guard_bvalid (mem_bvalid),
      .guard_mem_bready (mem_bready),
      .mem_guard_b      (mem_b),
      .guard_discard    (guard_discard),
      .discard_clear    (1'b0),
      .guard_pwr_busy   (guard_busy)
  );

  // Reset sequencer, driven on its own
  zt_slice_rst u_slice_rst (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_rst_n      (seq_core_rst_n),
      .core_ret_rst_n  (seq_core_ret_rst_n),
      .slice_rst_n     (seq_slice_rst_n),
      .slice_ret_rst_n (seq_slice_ret_rst_n),
      .slice_clamp     (seq_slice_clamp),
      .slice_ret_hold  (seq_slice_ret_hold),
      .slice_ports_open(seq_slice_ports_open)
  );

  // Hold the agent in reset in the other tests, which drive the slice's power port themselves
  zt_pwr u_pwr (
      .clk                (clk),
      .rst_n              (rst_n && joined),
      .pctl_pwr_req       (pctl_pwr_req),
      .pwr_pctl_rsp       (pwr_pctl_rsp),
      .rst_pwr_reset      (seq_slice_clamp),
      .rst_pwr_ret_reset  (!seq_slice_ret_rst_n),
      .rst_pwr_closing    (!seq_slice_ports_open),
      .slice_pwr_status   (slice_pwr_status_q),
      .pwr_slice_ctl      (agent_slice_ctl),
      .pwr_slice_clamp    (agent_slice_clamp),
      .pwr_ports_open     (agent_ports_open),
      .pwr_hub_state      (agent_state),
      .pwr_hub_reset      (agent_reset),
      .pwr_hub_commit     (agent_commit),
      .pwr_hub_idle       (agent_idle),
      .hub_pwr_busy       (1'b0),
      .hub_pwr_replay_done(1'b1),
      .hub_pwr_hold       (1'b0),
      .guard_pwr_busy     (guard_busy)
  );

  // Clamp and register the status at the always-on edge, as the cluster does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slice_pwr_status_q <= '0;
    else if (seq_slice_clamp || agent_slice_clamp) slice_pwr_status_q <= '0;
    else slice_pwr_status_q <= slice_pwr_status;
  end

  always #5 clk = ~clk;

  int cycle;
  int errors;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Every check below drives at a falling edge and reads one or more falling edges later
  task automatic step(input int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic zt_fence_t address_fence(input logic broadcast);
    zt_fence_t fence;
    fence = '0;
    fence.kind = FENCE_SFENCE_VMA;
    fence.has_addr = 1'b1;
    fence.addr = 64'h0000_0012_3456_7000;
    fence.broadcast = broadcast;
    return fence;
  endfunction

  // Take one fence on the core port and return the cycle of acceptance
  task automatic core_fence(input logic broadcast, output int accepted);
    while (!fence_core_ready) step(1);
    core_fence_req = '{valid: 1'b1, fence: address_fence(broadcast)};
    accepted = cycle;
    step(1);
    core_fence_req = '0;
  endtask

  // Register the prefetcher settings at the slice edge
  task automatic check_pref_cfg();
    zt_pref_cfg_t value;
    value = '{
        enable: 1'b1,
        interval: 16'h1234,
        accuracy_high: 8'd200,
        accuracy_low: 8'd40,
        reads_high: 8'd6
    };
    perf_slice_pref_cfg = value;
    if (u_slice.pref_cfg == value) fail("prefetcher settings pass the slice edge unregistered");
    step(1);
    if (u_slice.pref_cfg != value) fail("prefetcher settings not registered after one cycle");
    perf_slice_pref_cfg = '0;
    step(1);
    $display("pref_cfg: registered once at the slice edge");
  endtask

  // Report closed two cycles after drain, and cancel prefetches one cycle after it
  task automatic check_drain();
    int start;
    int closed_at;
    int cancel_at;
    int open_at;
    start = cycle;
    closed_at = -1;
    cancel_at = -1;
    pwr_slice_ctl.drain = 1'b1;
    pwr_slice_ctl.seq = !pwr_slice_ctl.seq;
    for (int count = 0; count < 6; count++) begin
      step(1);
      if (slice_pwr_status.closed != (slice_pwr_status.seq == pwr_slice_ctl.seq))
        fail("closed report does not carry the request bit of its drain");
      if (slice_pwr_status.closed && closed_at < 0) closed_at = cycle - start;
      if (u_slice.pwr_pref_cancel && cancel_at < 0) cancel_at = cycle - start;
    end
    if (closed_at != 2) fail($sformatf("closed after %0d cycles, expected 2", closed_at));
    if (cancel_at != 1) fail($sformatf("prefetch cancel after %0d cycles, expected 1", cancel_at));
    start = cycle;
    open_at = -1;
    pwr_slice_ctl.drain = 1'b0;
    for (int count = 0; count < 6; count++) begin
      step(1);
      if (!slice_pwr_status.closed && open_at < 0) open_at = cycle - start;
    end
    if (open_at != 2) fail($sformatf("closed dropped after %0d cycles, expected 2", open_at));
    $display("drain: closed after %0d cycles, prefetch cancel after %0d, reopened after %0d",
             closed_at, cancel_at, open_at);
  endtask

  // Follow idle across a local fence
  task automatic check_idle();
    int accepted;
    int done_at;
    int low_at;
    int high_at;
    if (!slice_pwr_status.idle) fail("slice not idle before the fence");
    core_fence(1'b0, accepted);
    low_at  = -1;
    high_at = -1;
    done_at = -1;
    for (int count = 0; count < 40 && high_at < 0; count++) begin
      if (!slice_pwr_status.idle && low_at < 0) low_at = cycle - accepted;
      if (fence_core_done) done_at = cycle - accepted;
      if (slice_pwr_status.idle && low_at >= 0 && high_at < 0) high_at = cycle - accepted;
      step(1);
    end
    if (low_at != 2) fail($sformatf("idle dropped %0d cycles after the fence, expected 2", low_at));
    if (done_at < 0 || high_at != done_at + 1) begin
      fail($sformatf("idle back at %0d, done at %0d", high_at, done_at));
    end
    $display("idle: low from %0d cycles after a local fence, back %0d cycle after its done",
             low_at, high_at - done_at);
  endtask

  // Raise the broadcast flag two cycles after acceptance and drop it two cycles after sync
  // done; a drain in the cycle of the acceptance is reported in the same status word
  task automatic check_bcast(input int drain_offset);
    int accepted;
    int pending_at;
    int closed_at;
    int sync_at;
    int clear_at;
    while (!fence_core_ready) step(1);
    core_fence_req = '{valid: 1'b1, fence: address_fence(1'b1)};
    accepted = cycle;
    if (drain_offset == 0) pwr_slice_ctl.drain = 1'b1;
    step(1);
    core_fence_req = '0;
    pending_at = -1;
    closed_at = -1;
    for (int count = 1; count < 8; count++) begin
      if (count == drain_offset) pwr_slice_ctl.drain = 1'b1;
      if (slice_pwr_status.bcast_pending && pending_at < 0) pending_at = cycle - accepted;
      if (slice_pwr_status.closed && closed_at < 0) begin
        closed_at = cycle - accepted;
        if (!slice_pwr_status.bcast_pending) fail("closed reported ahead of the broadcast flag");
      end
      step(1);
    end
    if (pending_at != 2) fail($sformatf("broadcast flag after %0d cycles, expected 2", pending_at));
    hub_slice_sync = 1'b1;
    sync_at = cycle;
    step(1);
    hub_slice_sync = 1'b0;
    clear_at = -1;
    for (int count = 1; count < 6; count++) begin
      if (!slice_pwr_status.bcast_pending && clear_at < 0) clear_at = cycle - sync_at;
      step(1);
    end
    if (clear_at != 2) fail($sformatf("broadcast flag cleared after %0d cycles", clear_at));
    pwr_slice_ctl.drain = 1'b0;
    step(4);
    $display("bcast: flag after %0d, closed after %0d (drain %0d after), cleared %0d after sync",
             pending_at, closed_at, drain_offset, clear_at);
  endtask

  // Check the fence ports inside the slice two cycles after a wake pulse on the slice port
  task automatic check_wake(input logic off);
    int start;
    int seen;
    int woken_at;
    start = cycle;
    seen  = -1;
    woken_at = -1;
    pwr_slice_ctl.seq = !pwr_slice_ctl.seq;
    if (off) pwr_slice_ctl.wake_off = 1'b1;
    else pwr_slice_ctl.wake_ret = 1'b1;
    step(1);
    pwr_slice_ctl.wake_off = 1'b0;
    pwr_slice_ctl.wake_ret = 1'b0;
    for (int count = 1; count < 6; count++) begin
      if (u_slice.fence_ptw_kill.valid) begin
        if (seen >= 0) fail("second walk-cache flush for one wake");
        seen = cycle - start;
        if (u_slice.fence_ptw_kill.fence.kind != FENCE_FLUSH_ALL) fail("walker kill not FLUSH_ALL");
        if (!u_slice.fence_l2_req.valid || u_slice.fence_l2_req.op != L2F_FLASH_ALL ||
            !u_slice.l2_fence_ready) begin
          fail("L2 not flashed in the cycle of the walk-cache flush");
        end
        if (u_slice.fence_l1_req.inval != off) fail("L1 flush does not follow the wake kind");
        if (off && u_slice.fence_l1_req.fence.kind != FENCE_FLUSH_ALL) fail("L1 flush filtered");
      end else if (u_slice.fence_l1_req.inval || u_slice.fence_l2_req.valid) begin
        fail("fence port activity outside the wake cycle");
      end
      step(1);
      if (slice_pwr_status.woken && slice_pwr_status.seq == pwr_slice_ctl.seq && woken_at < 0) begin
        woken_at = cycle - start;
        if (seen < 0) fail("wake reported before its flush");
      end
    end
    if (seen != 2) fail($sformatf("wake flush after %0d cycles, expected 2", seen));
    if (woken_at != 3) fail($sformatf("wake reported after %0d cycles, expected 3", woken_at));
    if (off) $display("wake OFF: L2, walk caches and L1s flushed %0d cycles after the pulse", seen);
    else
      $display("wake RET: L2 and walk caches flushed %0d cycles after the pulse, L1s kept", seen);
    $display("wake: reported %0d cycles after the pulse", woken_at);
  endtask

  // Replay fences through the slice ports and measure to the last ack
  task automatic check_replay(input int count);
    int first;
    int last_ack;
    int acks;
    first = cycle;
    acks = 0;
    last_ack = -1;
    for (int index = 0; index < count; index++) begin
      zt_fence_t fence;
      fence = address_fence(1'b0);
      fence.addr[19:12] = 8'(index);
      fence.replay = 1'b1;
      hub_slice_fence = '{valid: 1'b1, fence: fence};
      if (slice_hub_ack) begin
        acks++;
        last_ack = cycle;
      end
      step(1);
    end
    hub_slice_fence = '0;
    for (int wait_cycles = 0; wait_cycles < 10; wait_cycles++) begin
      if (slice_hub_ack) begin
        acks++;
        last_ack = cycle;
      end
      step(1);
    end
    if (acks != count) fail($sformatf("%0d acks for %0d replayed fences", acks, count));
    $display("replay at the slice ports: %0d fences, last ack %0d cycles after the first fence",
             count, last_ack - first);
  endtask

  // Note slice resets and retention resets seen at clock edges since a given cycle
  int pulse_cycle;
  bit reset_after;
  bit ret_reset_after;

  always @(posedge clk) begin
    if (cycle > pulse_cycle && !seq_slice_rst_n) reset_after <= 1'b1;
    if (cycle > pulse_cycle && !seq_slice_ret_rst_n) ret_reset_after <= 1'b1;
  end

  // Pulse the sequencer's resets for a fraction of a cycle, away from the clock edge
  task automatic short_pulse(input logic with_ret);
    #1;
    seq_core_rst_n = 1'b0;
    if (with_ret) seq_core_ret_rst_n = 1'b0;
    #2;
    seq_core_rst_n = 1'b1;
    seq_core_ret_rst_n = 1'b1;
  endtask

  // Wait until the sequencer has opened the ports, and return the cycles waited
  task automatic wait_open(output int waited);
    waited = 0;
    while (!seq_slice_ports_open || seq_slice_clamp) begin
      step(1);
      waited++;
      if (waited > 100) begin
        fail("sequencer did not return to run");
        return;
      end
    end
  endtask

  // Start a reset of FIRST_WIDTH cycles, then a short pulse of both resets OFFSET cycles after
  // its start, and require a slice reset and a retention reset after the short pulse
  localparam int unsigned FIRST_WIDTH = 2;

  task automatic pulse_pair(input int offset, output bit missed);
    int waited;
    seq_core_rst_n = 1'b0;
    step(FIRST_WIDTH);
    seq_core_rst_n = 1'b1;
    step(offset - FIRST_WIDTH);
    pulse_cycle = cycle;
    reset_after = 1'b0;
    ret_reset_after = 1'b0;
    short_pulse(1'b1);
    step(2);
    wait_open(waited);
    step(2);
    missed = !reset_after || !ret_reset_after;
    $display("offset %0d: slice reset %0s, retention reset %0s", offset,
             reset_after ? "seen" : "missed",
             ret_reset_after ? "seen" : "missed");
  endtask

  // Count the edges until the sequencer's outputs follow core_rst_n, against the Resets section
  localparam int unsigned CLAMP_CYCLES = 6;
  localparam int unsigned RESET_CYCLES = 9;
  localparam int unsigned RELEASE_CYCLES = 5;
  localparam int unsigned OPEN_CYCLES = 8;

  task automatic check_rst_timing();
    int clamp_at;
    int reset_at;
    int release_at;
    int open_at;
    clamp_at = -1;
    reset_at = -1;
    seq_core_rst_n = 1'b0;
    for (int count = 1; count <= 20 && reset_at < 0; count++) begin
      step(1);
      if (seq_slice_ports_open) fail("ports open during a core reset");
      if (seq_slice_clamp && clamp_at < 0) clamp_at = count;
      if (!seq_slice_rst_n) reset_at = count;
    end
    step(2);
    release_at = -1;
    open_at = -1;
    seq_core_rst_n = 1'b1;
    for (int count = 1; count <= 20 && open_at < 0; count++) begin
      step(1);
      if (seq_slice_rst_n && release_at < 0) release_at = count;
      if (!seq_slice_clamp && seq_slice_ports_open) open_at = count;
    end
    if (clamp_at != CLAMP_CYCLES || reset_at != RESET_CYCLES) begin
      fail($sformatf("clamp %0d and slice reset %0d cycles after the fall, expected %0d and %0d",
                     clamp_at, reset_at, CLAMP_CYCLES, RESET_CYCLES));
    end
    if (release_at != RELEASE_CYCLES || open_at != OPEN_CYCLES) begin
      fail($sformatf("release %0d and open %0d cycles after the rise, expected %0d and %0d",
                     release_at, open_at, RELEASE_CYCLES, OPEN_CYCLES));
    end
    $display("rst_timing: clamp %0d and slice reset %0d cycles after the fall", clamp_at, reset_at);
    $display("rst_timing: release %0d and open %0d cycles after the rise", release_at, open_at);
    step(4);
  endtask

  // Sweep a short second pulse over every cycle of a first reset's sequence
  task automatic check_rst_pulse();
    int length;
    int misses;
    bit missed;
    wait_open(length);
    check_rst_timing();

    // Time one sequence from the fall of core_rst_n to the open ports
    seq_core_rst_n = 1'b0;
    step(FIRST_WIDTH);
    seq_core_rst_n = 1'b1;
    wait_open(length);
    length += FIRST_WIDTH;
    $display("rst_pulse: a reset of %0d cycles keeps the ports closed for %0d cycles", FIRST_WIDTH,
             length);
    step(4);

    // Catch one short pulse of both resets on its own
    pulse_cycle = cycle;
    reset_after = 1'b0;
    ret_reset_after = 1'b0;
    short_pulse(1'b1);
    wait_open(length);
    misses = int'(!reset_after || !ret_reset_after);
    $display("single short pulse: slice reset %0s, retention reset %0s",
             reset_after ? "seen" : "missed",
             ret_reset_after ? "seen" : "missed");
    step(4);

    for (int offset = FIRST_WIDTH; offset <= length + 1; offset++) begin
      pulse_pair(offset, missed);
      misses += int'(missed);
      step(4);
    end
    if (misses != 0) fail($sformatf("%0d short pulses missed", misses));
    else $display("rst_pulse: every short pulse caught at %0d offsets", length + 2 - FIRST_WIDTH);
  endtask

  // Phases of the two synchronizers that take the port close
  typedef enum int {
    ON_TIME,
    AGENT_LATE,
    SEQ_LATE,
    BOTH_LATE
  } sync_phase_e;

  // Activity of the agent when core_rst_n falls
  typedef enum int {
    WAKE_RET,
    WAKE_OFF,
    SLEEP,
    REOPEN
  } close_kind_e;

  // Cycles that core_rst_n stays low in each case
  localparam int unsigned CLOSE_LOW_CYCLES = 12;
  // Cycles from the last W beat of a stale atomic to its B, enough for a reset and a wake
  localparam int unsigned STALE_B_CYCLES = 400;
  // Cycles that the slice checker wants between a wake pulse in the slice's register and the freeze
  localparam int unsigned FREEZE_GAP_CYCLES = 2;

  bit watch;
  int hold_at;
  int pulse_at;
  int frozen_pulses;

  // Note the first freeze, the last wake pulse in the slice's register up to it, and any pulse
  // under the freeze
  always @(negedge clk) begin
    if (watch) begin
      if (seq_slice_ret_hold && hold_at < 0) hold_at = cycle;
      if ((u_slice.pwr_ctl_q.wake_ret || u_slice.pwr_ctl_q.wake_off) &&
          (hold_at < 0 || hold_at == cycle)) begin
        pulse_at = cycle;
      end
      if ((u_slice.pwr_ctl_q.wake_ret || u_slice.pwr_ctl_q.wake_off) && seq_slice_ret_hold) begin
        frozen_pulses++;
      end
    end
  end

  // Drop the power request once it is answered, as the power controller does
  always @(negedge clk) begin
    if (joined && pctl_pwr_req.req && (pwr_pctl_rsp.accept || pwr_pctl_rsp.deny)) begin
      pctl_pwr_req.req = 1'b0;
    end
  end

  // Wait until the core is awake with its ports open and no request outstanding, and ask for a
  // wake when it stays asleep
  task automatic settle();
    for (int count = 0; count < 200; count++) begin
      if (agent_state == CS_AWAKE && seq_slice_ports_open && !seq_slice_clamp &&
          !pctl_pwr_req.req && pwr_pctl_rsp == '0) begin
        return;
      end
      if ((agent_state == CS_ASLEEP_RET || agent_state == CS_ASLEEP_OFF) && !pctl_pwr_req.req &&
          pwr_pctl_rsp == '0 && seq_slice_ports_open && !seq_slice_clamp) begin
        pctl_pwr_req = '{req: 1'b1, state: PWR_RUN};
      end
      step(1);
    end
    fail("core not awake with open ports after a close case");
  endtask

  // Put the core to sleep through the agent
  task automatic sleep(input zt_pwr_state_e target);
    pctl_pwr_req = '{req: 1'b1, state: target};
    for (int count = 0; count < 40 && (pctl_pwr_req.req || pwr_pctl_rsp != '0); count++) step(1);
    step(1);
    if (agent_state != (target == PWR_OFF ? CS_ASLEEP_OFF : CS_ASLEEP_RET)) begin
      fail($sformatf("core not asleep after a %s request", target.name()));
    end
  endtask

  // Set the two synchronizers that take the port close for one phase
  task automatic set_phase(input sync_phase_e phase);
    u_pwr.u_sync_closing.late = (phase == AGENT_LATE || phase == BOTH_LATE);
    u_slice_rst.u_sync_core.late = (phase == SEQ_LATE || phase == BOTH_LATE);
  endtask

  // Drop core_rst_n OFFSET cycles after a request, or after the ports reopen, and return the
  // spare cycles between the last wake pulse before the freeze and the freeze
  task automatic close_case(input sync_phase_e phase, input close_kind_e kind, input int offset,
                            output int spare);
    int fall_cycle;
    string pulse_text;
    settle();
    set_phase(phase);
    if (kind == WAKE_RET) sleep(PWR_RET);
    if (kind == WAKE_OFF) sleep(PWR_OFF);
    hold_at = -1;
    pulse_at = -1;
    frozen_pulses = 0;

    // Start the activity, then close the ports
    if (kind == REOPEN) begin
      seq_core_rst_n = 1'b0;
      step(FIRST_WIDTH);
      seq_core_rst_n = 1'b1;
      for (int count = 0; count < 40 && !seq_slice_ports_open; count++) step(1);
      watch = 1'b1;
    end else begin
      watch = 1'b1;
      if (offset >= 0) pctl_pwr_req = '{req: 1'b1, state: kind == SLEEP ? PWR_RET : PWR_RUN};
    end
    if (offset < 0) begin
      fall_cycle = cycle;
      seq_core_rst_n = 1'b0;
      step(-offset);
      pctl_pwr_req = '{req: 1'b1, state: kind == SLEEP ? PWR_RET : PWR_RUN};
      step(CLOSE_LOW_CYCLES + offset);
    end else begin
      step(offset);
      fall_cycle = cycle;
      seq_core_rst_n = 1'b0;
      step(CLOSE_LOW_CYCLES);
    end
    seq_core_rst_n = 1'b1;
    settle();
    watch = 1'b0;

    // Check and print the margin
    spare = 0;
    if (hold_at < 0) fail("no freeze after the port close");
    if (frozen_pulses != 0) fail($sformatf("%0d wake pulses in the slice under the freeze",
                                           frozen_pulses));
    if (pulse_at < 0) begin
      pulse_text = "no pulse before the freeze";
      spare = 99;
    end else begin
      spare = hold_at - pulse_at - FREEZE_GAP_CYCLES;
      pulse_text = $sformatf("pulse in the slice at edge %0d, margin %0d cycles, %0d spare",
                             pulse_at - fall_cycle, hold_at - pulse_at, spare);
      if (spare < 0) fail($sformatf("wake pulse %0d cycles before the freeze, %0d needed",
                                    hold_at - pulse_at, FREEZE_GAP_CYCLES));
    end
    $display("sync_late: %-10s %-8s offset %2d: freeze at edge %0d, %s", phase.name(), kind.name(),
             offset, hold_at - fall_cycle, pulse_text);
  endtask

  // Sweep the port close over the phases of both synchronizers and over the agent's activity
  task automatic check_sync_late();
    int spare;
    int least;
    sync_phase_e phase;

    // Check the instances that the plusarg chose
    if (!u_pwr.u_sync_closing.late || u_slice_rst.u_sync_core.late || u_pwr.u_sync_req.late) begin
      fail("+sync_late=u_pwr.u_sync_closing did not choose only the agent's close synchronizer");
    end
    for (int index = 0; index < 4; index++) begin
      phase = sync_phase_e'(index);
      least = 99;
      for (int offset = -1; offset <= 5; offset++) begin
        close_case(phase, WAKE_RET, offset, spare);
        least = (spare < least) ? spare : least;
        close_case(phase, WAKE_OFF, offset, spare);
        least = (spare < least) ? spare : least;
        close_case(phase, SLEEP, offset, spare);
        least = (spare < least) ? spare : least;
      end
      for (int offset = 0; offset <= 4; offset++) begin
        close_case(phase, REOPEN, offset, spare);
        least = (spare < least) ? spare : least;
      end
      $display("sync_late: %s, fewest spare cycles %0d", phase.name(), least);
    end
  endtask

  // Memory behind the guard: answer an atomic with R and B, each a set number of cycles after
  // its last W beat, and note the cycle each is presented
  int r_latency;
  int b_latency;
  int r_due = -1;
  int b_due = -1;
  int mem_r_at = -1;
  int mem_b_at = -1;
  int slice_r_at = -1;
  int slice_b_at = -1;
  logic [AXI_ID_W-1:0] mem_id;

  always @(posedge clk) begin
    mem_rvalid <= 1'b0;
    mem_bvalid <= 1'b0;
    if (mem_awvalid) mem_id = mem_aw.id;
    if (mem_wvalid && mem_w.last) begin
      r_due = cycle + r_latency;
      b_due = cycle + b_latency;
    end
    if (cycle == r_due) begin
      mem_rvalid <= 1'b1;
      mem_r <= '{id: mem_id, data: 64'h0000_0000_2000_00C1, resp: AXI_RESP_OKAY, last: 1'b1};
      mem_r_at = cycle + 1;
    end
    if (cycle == b_due) begin
      mem_bvalid <= 1'b1;
      mem_b <= '{id: mem_id, resp: AXI_RESP_OKAY};
      mem_b_at = cycle + 1;
    end
    if (guard_rvalid) slice_r_at = cycle;
    if (guard_bvalid) slice_b_at = cycle;
  end

  // Hand one atomic to the guard: AW with the compare beat, then the swap beat
  task automatic send_atomic(input logic [AXI_ID_W-1:0] id, input int r_cycles, input int b_cycles);
    r_latency = r_cycles;
    b_latency = b_cycles;
    mem_r_at = -1;
    mem_b_at = -1;
    slice_r_at = -1;
    slice_b_at = -1;
    guard_aw = '0;
    guard_aw.id = id;
    guard_aw.addr = 56'h0000_8000_0008;
    guard_aw.len = 8'd1;
    guard_aw.size = 3'd3;
    guard_aw.burst = AXI_BURST_WRAP;
    guard_aw.prot = 3'b001;
    guard_aw.atop = AXI_ATOP_COMPARE;
    guard_awvalid = 1'b1;
    guard_w = '{data: 64'h0000_0000_2000_0001, strb: '1, last: 1'b0};
    guard_wvalid = 1'b1;
    while (!(guard_awready && guard_wready)) step(1);
    step(1);
    guard_awvalid = 1'b0;
    guard_w = '{data: 64'h0000_0000_2000_00C1, strb: '1, last: 1'b1};
    while (!guard_wready) step(1);
    step(1);
    guard_wvalid = 1'b0;
  endtask

  // Ask the agent for sleep and return the cycle of its answer, or -1
  task automatic sleep_answer(input zt_pwr_state_e target, output int answered_at,
                              output bit accepted);
    answered_at = -1;
    accepted = 1'b0;
    pctl_pwr_req = '{req: 1'b1, state: target};
    for (int count = 0; count < 400 && answered_at < 0; count++) begin
      step(1);
      if (pwr_pctl_rsp.accept || pwr_pctl_rsp.deny) begin
        answered_at = cycle;
        accepted = pwr_pctl_rsp.accept;
      end
    end
    while (pctl_pwr_req.req || pwr_pctl_rsp != '0) step(1);
  endtask

  // A drain waits for an atomic until its R and B are in, also for an atomic left by a reset
  task automatic check_drain_atomic();
    int start;
    int answered_at;
    int last_in;
    int baseline;
    bit accepted;

    settle();
    start = cycle;
    sleep_answer(PWR_RET, answered_at, accepted);
    baseline = answered_at - start;
    $display("drain_atomic: sleep accepted %0d cycles after the request with no atomic", baseline);
    if (!accepted) fail("sleep denied with no atomic out");
    settle();

    // Atomic in flight: R after 20 cycles, B after 60
    send_atomic(3'd2, 20, 60);
    if (!guard_busy) fail("guard not busy with an atomic out");
    start = cycle;
    sleep_answer(PWR_RET, answered_at, accepted);
    last_in = (mem_r_at > mem_b_at) ? mem_r_at : mem_b_at;
    $display("drain_atomic: R at %0d, B at %0d, sleep accepted at %0d, %0d cycles after the request",
             mem_r_at - start, mem_b_at - start, answered_at - start, answered_at - start);
    if (!accepted) fail("sleep denied with an atomic out");
    if (mem_r_at < 0 || mem_b_at < 0 || answered_at <= last_in)
      fail("sleep accepted before the atomic's R and B were in");
    if (answered_at - start <= baseline) fail("atomic did not hold the drain");
    if (slice_r_at != mem_r_at + 1 || slice_b_at != mem_b_at + 1)
      fail("R or B of the atomic not passed to the slice side");
    settle();

    // Atomic left by a core reset: its B comes after the core is awake again
    send_atomic(3'd3, 10, 150);
    seq_core_rst_n = 1'b0;
    step(CLOSE_LOW_CYCLES);
    seq_core_rst_n = 1'b1;
    settle();
    if (mem_b_at >= 0) fail("setup: B of the stale atomic came before the core was awake");
    start = cycle;
    sleep_answer(PWR_OFF, answered_at, accepted);
    $display("drain_atomic: stale atomic's B at %0d, sleep accepted at %0d after the request",
             mem_b_at - start, answered_at - start);
    if (!accepted) fail("sleep denied with a stale atomic out");
    if (mem_b_at < 0 || answered_at <= mem_b_at) fail("sleep accepted before the stale atomic's B");
    if (slice_r_at >= 0 || slice_b_at >= 0) fail("R or B of the stale atomic reached the slice side");
    if (!guard_discard) fail("stale R and B not recorded as discarded");
    if (guard_busy) fail("guard busy after every atomic is in");
  endtask

  // Leave an atomic behind a core reset, with its B due a set number of cycles after its last W
  // beat, and wait until the core is awake again
  task automatic stale_atomic(input logic [AXI_ID_W-1:0] id, input int b_cycles);
    settle();
    send_atomic(id, 10, b_cycles);
    seq_core_rst_n = 1'b0;
    step(CLOSE_LOW_CYCLES);
    seq_core_rst_n = 1'b1;
    settle();
    if (mem_b_at >= 0) fail("setup: B of the stale atomic came before the core was awake");
    if (!guard_busy) fail("setup: guard not holding the stale atomic");
  endtask

  // IDLE follows the guard's hold of a stale atomic, awake and during a drain that waits for it
  task automatic check_idle_atomic();
    int held;
    int slice_idle;
    int idle_high;
    int released_at;
    int rise_at;
    int drain_at;
    int answered_at;
    bit accepted;

    // Stale atomic with the core awake: IDLE stays 0 while the slice reports idle
    stale_atomic(3'd4, STALE_B_CYCLES);
    held = 0;
    slice_idle = 0;
    idle_high = 0;
    while (guard_busy && held < STALE_B_CYCLES) begin
      held++;
      slice_idle += int'(slice_pwr_status_q.idle);
      idle_high += int'(agent_idle);
      step(1);
    end
    if (guard_busy) fail("guard still holding after the stale atomic's B was due");
    if (slice_idle == 0) fail("setup: the slice never reported idle during the hold");
    if (idle_high != 0) fail($sformatf("IDLE read 1 in %0d of %0d held cycles", idle_high, held));
    if (!agent_idle) fail("IDLE not 1 in the cycle the guard's hold ended");
    $display("idle_atomic: awake, guard held %0d cycles with the slice idle in %0d, IDLE 1 in %0d",
             held, slice_idle, idle_high);
    $display("idle_atomic: awake, IDLE %0d in the cycle the hold ended", agent_idle);

    // Stale atomic with a sleep request during the hold: no answer and IDLE 0 until the B is in
    stale_atomic(3'd5, STALE_B_CYCLES);
    pctl_pwr_req = '{req: 1'b1, state: PWR_RET};
    held = 0;
    slice_idle = 0;
    idle_high = 0;
    drain_at = -1;
    answered_at = -1;
    accepted = 1'b0;
    while (guard_busy && held < STALE_B_CYCLES) begin
      held++;
      if (agent_state == CS_DRAINING && slice_pwr_status_q.closed && drain_at < 0) drain_at = cycle;
      if (agent_state == CS_DRAINING && slice_pwr_status_q.closed) begin
        slice_idle += int'(slice_pwr_status_q.idle);
      end
      idle_high += int'(agent_idle);
      if ((pwr_pctl_rsp.accept || pwr_pctl_rsp.deny) && answered_at < 0) answered_at = cycle;
      step(1);
    end
    released_at = cycle;
    if (drain_at < 0) fail("setup: the drain never reported closed during the hold");
    if (slice_idle == 0) fail("setup: the closed slice never reported idle during the hold");
    if (idle_high != 0) fail($sformatf("IDLE read 1 in %0d of %0d held cycles", idle_high, held));
    if (answered_at >= 0) fail("sleep request answered while the guard held the stale atomic");

    // Hold ended: IDLE 1 in that cycle and the sleep accepted
    rise_at = agent_idle ? cycle : -1;
    for (int count = 0; count < 10 && answered_at < 0; count++) begin
      if (agent_idle && rise_at < 0) rise_at = cycle;
      if (pwr_pctl_rsp.accept || pwr_pctl_rsp.deny) begin
        answered_at = cycle;
        accepted = pwr_pctl_rsp.accept;
      end
      step(1);
    end
    if (rise_at != released_at) fail($sformatf("IDLE rose %0d cycles after the hold ended",
                                               rise_at - released_at));
    if (!accepted) fail("sleep not accepted once the guard's hold ended");
    while (pctl_pwr_req.req || pwr_pctl_rsp != '0) step(1);
    if (agent_state != CS_ASLEEP_RET) fail("core not asleep after the accepted request");
    $display("idle_atomic: drain closed %0d cycles into the hold, slice idle in %0d closed cycles",
             drain_at - (released_at - held), slice_idle);
    $display("idle_atomic: IDLE 1 in %0d of %0d held cycles, 1 at the release, accept %0d after it",
             idle_high, held, answered_at - released_at);
    settle();
    if (guard_busy) fail("guard busy after every atomic is in");
  endtask

  initial begin
    string test_name;
    cycle  = 0;
    errors = 0;
    pulse_cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ports";
    $display("tb_slice_pwr: start, test %s", test_name);
    joined = (test_name == "sync_late") || (test_name == "drain_atomic") ||
        (test_name == "idle_atomic");
    step(4);
    rst_n = 1'b1;
    step(8);
    if (test_name == "sync_late") begin
      settle();
      check_sync_late();
      if (errors == 0) $display("PASS tb_slice_pwr");
      else $fatal(1, "FAIL tb_slice_pwr: %0d errors", errors);
      $finish;
    end
    if (test_name == "drain_atomic") begin
      check_drain_atomic();
      if (errors == 0) $display("PASS tb_slice_pwr");
      else $fatal(1, "FAIL tb_slice_pwr: %0d errors", errors);
      $finish;
    end
    if (test_name == "idle_atomic") begin
      check_idle_atomic();
      if (errors == 0) $display("PASS tb_slice_pwr");
      else $fatal(1, "FAIL tb_slice_pwr: %0d errors", errors);
      $finish;
    end
    if (test_name == "rst_pulse") begin
      check_rst_pulse();
      if (errors == 0) $display("PASS tb_slice_pwr");
      else $fatal(1, "FAIL tb_slice_pwr: %0d errors", errors);
      $finish;
    end
    check_pref_cfg();
    check_drain();
    check_idle();
    for (int offset = 0; offset < 3; offset++) check_bcast(offset);
    check_wake(1'b0);
    check_wake(1'b1);
    check_replay(16);
    step(10);
    if (!slice_pwr_status.idle) fail("slice not idle at the end");
    if (errors == 0) $display("PASS tb_slice_pwr");
    else $fatal(1, "FAIL tb_slice_pwr: %0d errors", errors);
    $finish;
  end

endmodule
