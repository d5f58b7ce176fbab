// Fence unit testbench

module tb_fence;
  import zt_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ENTRIES = 96;

  typedef enum int {
    SRC_CORE,
    SRC_HUB
  } source_e;

  // One fence as the testbench follows it
  typedef struct {
    zt_fence_t fence;
    source_e source;
    int arrival;
  } pending_t;

  typedef struct {
    logic valid;
    zt_etag_t tag;
  } l2_entry_t;

  // One replayed fence, due at the L1 two cycles and acknowledged three cycles after arrival
  typedef struct {
    zt_fence_t fence;
    int arrival;
  } replay_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic wake_ret = 1'b0;
  logic wake_off = 1'b0;
  zt_fence_req_t core_fence_req = '0;
  logic fence_core_ready;
  logic fence_core_done;
  zt_fence_req_t fence_hub_bcast;
  logic hub_fence_sync = 1'b0;
  zt_fence_req_t hub_fence_req = '0;
  logic fence_hub_ack;
  zt_l1_fence_t fence_l1_req;
  logic fence_l1_open;
  zt_l2_fence_req_t fence_l2_req;
  logic l2_fence_ready = 1'b0;
  zt_fence_req_t fence_ptw_kill;
  zt_fence_req_t fence_ptw_probe;
  logic ptw_fence_hold = 1'b0;
  logic fence_idle;
  logic fence_bcast_pending;
  logic fence_event_done;

  zt_fence u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .pwr_fence_wake_ret (wake_ret),
      .pwr_fence_wake_off (wake_off),
      .core_fence_req     (core_fence_req),
      .fence_core_ready   (fence_core_ready),
      .fence_core_done    (fence_core_done),
      .fence_hub_bcast    (fence_hub_bcast),
      .hub_fence_sync     (hub_fence_sync),
      .hub_fence_req      (hub_fence_req),
      .fence_hub_ack      (fence_hub_ack),
      .fence_l1_req       (fence_l1_req),
      .fence_l1_open      (fence_l1_open),
      .fence_l2_req       (fence_l2_req),
      .l2_fence_ready     (l2_fence_ready),
      .fence_ptw_kill     (fence_ptw_kill),
      .fence_ptw_probe    (fence_ptw_probe),
      .ptw_fence_hold     (ptw_fence_hold),
      .fence_idle         (fence_idle),
      .fence_bcast_pending(fence_bcast_pending),
      .fence_woken        (),
      .fence_event_done   (fence_event_done)
  );

  always #5 clk = ~clk;

  // test knobs
  string test_name;
  int fence_target;
  int core_rate;
  int hub_rate;
  int bcast_rate;
  int l2_ready_rate;
  int drain_max;
  int replay_rate;
  int wake_rate;
  int hold_rate;
  int holds_seen;
  int grant_cycle;
  logic probe_seen;

  // state followed by the monitor
  int cycle;
  int errors;
  int sequence_number;
  int completed;
  int executed;
  pending_t core_pending[$];
  pending_t hub_pending[$];
  zt_fence_t bcast_waiting[$];
  int sync_cycle[$];
  source_e last_source;
  logic active;
  pending_t current;
  int start_cycle;
  int drain_cycle;
  int inval_cycle;
  int op_count;
  int sweep_next;
  zt_l2_fence_op_e op_seen;
  logic drain_seen;
  logic hub_open;
  int drain_wait;
  int sync_owed;
  logic core_inject;
  logic hub_inject;
  int drain_delay;
  int replay_count;
  int kind_seen[4][8];
  l2_entry_t l2_entries[ENTRIES];

  // replays and wakes followed by the monitor
  replay_t replay_queue[$];
  zt_fence_req_t hub_send[$];
  int replays_sent;
  int replay_acks;
  int replay_first;
  int replay_last_ack;
  logic wake_owed;
  logic wake_off_owed;
  logic wake_idle;
  int wake_cycle;
  int wake_flushes;
  int wake_merges;
  logic bcast_model;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Expected L2 step of a fence
  function automatic zt_l2_fence_op_e expected_op(input zt_fence_t fence);
    if (fence.kind == FENCE_FLUSH_ALL) return L2F_FLASH_ALL;
    if (fence.kind == FENCE_HFENCE_GVMA) return L2F_FLASH_VIRT;
    if (fence.has_addr) return L2F_PROBE;
    if (fence.kind == FENCE_HFENCE_VVMA || fence.has_asid) return L2F_SWEEP;
    return L2F_FLASH_ALL;
  endfunction

  function automatic zt_fence_t random_fence(input logic broadcast);
    zt_fence_t fence;
    fence = '0;
    fence.kind = zt_fence_kind_e'($urandom_range(3));
    fence.has_addr = 1'($urandom_range(1));
    fence.addr = {16'(sequence_number), 48'($urandom) << 12};
    fence.addr[21:12] = 10'($urandom_range(1023));
    fence.has_asid = 1'($urandom_range(1));
    fence.asid = ASID_W'($urandom_range(3));
    fence.has_vmid = 1'($urandom_range(1));
    fence.vmid = VMID_W'($urandom_range(3));
    fence.broadcast = broadcast;
    sequence_number++;
    return fence;
  endfunction

  // Fill the L2 model with entries near the fence's operands
  function automatic void fill_l2(input zt_fence_t fence);
    for (int index = 0; index < ENTRIES; index++) begin
      zt_etag_t tag;
      tag = '0;
      tag.virt = 1'($urandom_range(1));
      tag.vmid = VMID_W'($urandom_range(3));
      tag.asid = ASID_W'($urandom_range(3));
      tag.glob = ($urandom_range(3) == 0);
      tag.size = zt_size_e'($urandom_range(3));
      tag.vpn = ($urandom_range(1) != 0) ? zt_va_vpn(fence.addr) : zt_vpn_t'({$urandom, $urandom});
      l2_entries[index] = '{valid: 1'b1, tag: tag};
    end
  endfunction

  // Index of an entry in the sweep: the 4 KiB set, or the index of its superpage way (VA[21:16]
  // for 64 KiB pages, VA[26:21] for 2 MiB and VA[35:30] for 1 GiB)
  function automatic int sweep_index(input zt_etag_t tag);
    if (tag.size == SIZE_4K) return int'(tag.vpn[7:0]);
    if (tag.size == SIZE_64K) return int'(tag.vpn[9:4]);
    if (tag.size == SIZE_2M) return int'(tag.vpn[14:9]);
    return int'(tag.vpn[23:18]);
  endfunction

  // Apply one accepted L2 step to the model
  function automatic void apply_l2(input zt_l2_fence_req_t request);
    for (int index = 0; index < ENTRIES; index++) begin
      zt_etag_t tag;
      logic covered;
      tag = l2_entries[index].tag;
      covered = zt_fence_hits_entry(request.fence, tag, tag.size);
      unique case (request.op)
        L2F_FLASH_ALL: l2_entries[index].valid = 1'b0;
        L2F_FLASH_VIRT: if (tag.virt) l2_entries[index].valid = 1'b0;
        L2F_PROBE: if (covered) l2_entries[index].valid = 1'b0;
        L2F_SWEEP: begin
          if (covered && sweep_index(
                  tag
              ) == int'(request.index) &&
                  (tag.size == SIZE_4K || request.index < 8'(L2_SP_SETS))) begin
            l2_entries[index].valid = 1'b0;
          end
        end
        default: ;
      endcase
    end
  endfunction

  function automatic void check_l2(input zt_fence_t fence);
    for (int index = 0; index < ENTRIES; index++) begin
      if (l2_entries[index].valid && zt_fence_hits_entry(
              fence, l2_entries[index].tag, l2_entries[index].tag.size
          )) begin
        fail($sformatf("L2 entry %0d still covered after the fence", index));
      end
    end
  endfunction

  // Decide which buffered fence starts next, round-robin between the sources
  function automatic int pick_source(input int start);
    logic core_ready;
    logic hub_ready;
    core_ready = core_pending.size() > 0 && core_pending[0].arrival <= start - 2;
    hub_ready  = hub_pending.size() > 0 && hub_pending[0].arrival <= start - 2;
    if (core_ready && hub_ready) return (last_source == SRC_HUB) ? SRC_CORE : SRC_HUB;
    if (core_ready) return SRC_CORE;
    if (hub_ready) return SRC_HUB;
    return -1;
  endfunction

  // Check a walk-cache and L2 flush without a fence start against the owed wake
  function automatic void check_wake_flush();
    if (!wake_owed) begin
      fail("walker kill without a fence start or a wake");
      return;
    end
    if (fence_ptw_kill.fence.kind != FENCE_FLUSH_ALL) fail("wake kill is not FLUSH_ALL");
    if (!fence_l2_req.valid || fence_l2_req.op != L2F_FLASH_ALL ||
        fence_l2_req.fence.kind != FENCE_FLUSH_ALL) begin
      fail("wake without an L2 flash of every entry in the same cycle");
    end
    if (wake_idle && cycle != wake_cycle + 1) begin
      fail($sformatf("wake flush %0d cycles after the pulse of an idle unit", cycle - wake_cycle));
    end
    if (wake_off_owed) begin
      $display(
          "wake OFF: walk caches, L2 and L1s flushed at cycle %0d, %0d cycle(s) after the pulse",
          cycle, cycle - wake_cycle);
    end else begin
      $display("wake RET: walk caches and L2 flushed at cycle %0d, %0d cycle(s) after the pulse",
               cycle, cycle - wake_cycle);
    end
    wake_owed = 1'b0;
    wake_off_owed = 1'b0;
    wake_flushes++;
  endfunction

  // Follow every port at each edge
  always @(posedge clk) begin
    if (rst_n) begin
      logic local_done;
      logic wake_off_owed_before;
      logic wake_l1;
      logic replay_ack_due;
      int   replay_due;
      wake_off_owed_before = wake_off_owed;
      if (fence_l1_req.start) begin
        int source;
        if (active) fail("fence started while another is active");
        if (!fence_ptw_kill.valid || fence_ptw_kill.fence != fence_l1_req.fence) begin
          fail("walker kill missing at start");
        end
        if (!fence_l2_req.valid || fence_l2_req.op != L2F_START ||
            fence_l2_req.fence != fence_l1_req.fence) begin
          fail("L2F_START missing at start");
        end
        source = pick_source(grant_cycle + 1);
        if (source < 0) begin
          fail("fence started with nothing buffered");
        end else begin
          current = (source == SRC_CORE) ? core_pending.pop_front() : hub_pending.pop_front();
          if (current.fence != fence_l1_req.fence) begin
            fail($sformatf(
                 "started the wrong fence (expected %s)", source == SRC_CORE ? "core" : "hub"));
          end
          last_source = source_e'(source);
        end
        active = 1'b1;
        start_cycle = cycle;
        op_count = 0;
        sweep_next = 0;
        drain_seen = 1'b0;
        inval_cycle = -1;
        fill_l2(current.fence);
      end else if (fence_ptw_kill.valid) begin
        check_wake_flush();
      end

      // The source is chosen at the grant, the first cycle the walker sees the fence
      if (fence_ptw_probe.valid && !probe_seen) grant_cycle = cycle;
      probe_seen = fence_ptw_probe.valid;

      if (fence_l2_req.valid && !active && !(fence_ptw_kill.valid && !fence_l1_req.start)) begin
        fail("L2 request outside a fence and a wake");
      end
      if (fence_l2_req.valid && l2_fence_ready && active) begin
        if (fence_l2_req.fence != current.fence) fail("L2 request carries another fence");
        if (fence_l2_req.op == L2F_DRAIN) begin
          if (op_count == 0) fail("drain before the L2 step");
          if (expected_op(current.fence) == L2F_SWEEP && sweep_next != L2_SETS) begin
            fail($sformatf("drain after %0d sweep steps", sweep_next));
          end
          drain_seen  = 1'b1;
          drain_cycle = cycle;
        end else if (fence_l2_req.op != L2F_START) begin
          if (fence_l2_req.op != expected_op(current.fence)) begin
            fail($sformatf(
                 "L2 op %s, expected %s", fence_l2_req.op.name(), expected_op(current.fence).name()
                 ));
          end
          if (fence_l2_req.op == L2F_SWEEP) begin
            if (int'(fence_l2_req.index) != sweep_next) begin
              fail($sformatf("sweep index %0d, expected %0d", fence_l2_req.index, sweep_next));
            end
            sweep_next++;
          end else if (op_count != 0) begin
            fail("second L2 step");
          end
          op_count++;
          apply_l2(fence_l2_req);
        end
      end

      replay_due = -1;
      foreach (replay_queue[index]) begin
        if (replay_queue[index].arrival + 2 == cycle) replay_due = index;
      end
      wake_l1 = fence_ptw_kill.valid && !fence_l1_req.start && wake_off_owed_before;
      if (replay_due >= 0) begin
        if (!fence_l1_req.inval) fail("replayed fence not invalidated two cycles after arrival");
        else if (wake_l1 && fence_l1_req.fence.kind == FENCE_FLUSH_ALL) begin
          wake_merges++;
        end else if (fence_l1_req.fence != replay_queue[replay_due].fence) begin
          fail("replayed fence invalidated out of order or with another fence");
        end
      end else if (wake_l1) begin
        if (!fence_l1_req.inval || fence_l1_req.fence.kind != FENCE_FLUSH_ALL) begin
          fail("wake from OFF without an L1 flush");
        end
      end else if (fence_l1_req.inval) begin
        if (!fence_l1_open) begin
          fail("L1 invalidate before the L1 opened");
        end else begin
          if (!active) fail("L1 invalidate outside a fence");
          if (!drain_seen) fail("L1 invalidate before the drain");
          else if (cycle < drain_cycle + 2) fail("L1 invalidate less than 2 cycles after drain");
          if (fence_l1_req.fence != current.fence) fail("L1 invalidate carries another fence");
          inval_cycle = cycle;
        end
      end

      local_done = 1'b0;
      replay_ack_due = replay_queue.size() > 0 && replay_queue[0].arrival + 3 == cycle;
      if (replay_ack_due) begin
        if (!fence_hub_ack) fail("hub ack missing three cycles after a replayed fence");
        if (!fence_event_done) fail("fence_event_done missing for a replayed fence");
        if (active && inval_cycle >= 0 && cycle == inval_cycle + 1) begin
          fail("replayed fence and engine fence complete in one cycle");
        end
        void'(replay_queue.pop_front());
        replay_acks++;
        replay_last_ack = cycle;
        executed++;
      end else if (active && inval_cycle >= 0 && cycle == inval_cycle + 1) begin
        if (current.source == SRC_HUB && !fence_hub_ack) fail("hub ack missing after invalidate");
        if (current.source == SRC_HUB && replay_queue.size() > 0 &&
            replay_queue[0].arrival < current.arrival) begin
          fail("delivered fence acknowledged ahead of an earlier replayed fence");
        end
        if (current.source == SRC_CORE && !fence_core_done) fail("done missing after invalidate");
        if (!fence_event_done) fail("fence_event_done missing");
        check_l2(current.fence);
        kind_seen[int'(current.fence.kind)][int'(expected_op(current.fence))]++;
        if (current.source == SRC_HUB) hub_open = 1'b0;
        local_done = (current.source == SRC_CORE);
        active = 1'b0;
        executed++;
        completed++;
      end else begin
        if (fence_hub_ack) fail("hub ack without a delivered fence finishing");
        if (fence_event_done) fail("fence_event_done without a fence finishing");
      end

      if (fence_core_done && !local_done) begin
        if (bcast_waiting.size() == 0 || sync_cycle.size() == 0) begin
          fail("core done without a fence");
        end else begin
          if (cycle != sync_cycle[0] + 1) begin
            fail($sformatf("broadcast done not one cycle after sync at %0d", sync_cycle[0]));
          end
          void'(bcast_waiting.pop_front());
          void'(sync_cycle.pop_front());
          completed++;
        end
      end

      if (fence_core_ready && !fence_l1_open) fail("core ready before the L1 opened");

      // Follow the broadcast-pending flag, high from the cycle after acceptance to the cycle
      // after sync done
      if (fence_bcast_pending !== bcast_model) begin
        fail($sformatf("fence_bcast_pending %0b, expected %0b", fence_bcast_pending, bcast_model));
      end
      bcast_model = (core_fence_req.valid && fence_core_ready && core_fence_req.fence.broadcast) ||
          (bcast_model && !hub_fence_sync);

      if (wake_ret || wake_off) begin
        wake_owed = 1'b1;
        wake_off_owed = wake_off_owed || wake_off;
        wake_cycle = cycle;
        wake_idle = !active && core_pending.size() == 0 && hub_pending.size() == 0;
      end

      if (core_fence_req.valid && fence_core_ready) begin
        if (core_fence_req.fence.broadcast) bcast_waiting.push_back(core_fence_req.fence);
        else core_pending.push_back('{core_fence_req.fence, SRC_CORE, cycle});
      end
      if (hub_fence_req.valid && hub_fence_req.fence.replay) begin
        if (hub_open) fail("testbench sent a replayed fence behind an unacknowledged fence");
        replay_queue.push_back('{hub_fence_req.fence, cycle});
        if (replay_first < 0) replay_first = cycle;
        replays_sent++;
      end else if (hub_fence_req.valid) begin
        hub_pending.push_back('{hub_fence_req.fence, SRC_HUB, cycle});
        hub_open = 1'b1;
      end
      if (fence_hub_bcast.valid) begin
        sync_owed++;
        if (bcast_waiting.size() == 0 || fence_hub_bcast.fence != bcast_waiting[$]) begin
          fail("broadcast forwarded with the wrong fence");
        end
      end
      if (hub_fence_sync) sync_cycle.push_back(cycle);
    end
  end

  // Answer the L2 steps; the drain waits a random time
  always @(negedge clk) begin
    logic ready;
    ready = 1'b0;
    if (fence_l2_req.valid) begin
      unique case (fence_l2_req.op)
        L2F_START: ready = 1'b1;
        L2F_DRAIN: begin
          if (drain_wait == 0) drain_delay = $urandom_range(drain_max);
          ready = (drain_wait >= drain_delay);
          drain_wait = ready ? 0 : drain_wait + 1;
        end
        L2F_FLASH_ALL: ready = !active || ($urandom_range(99) < l2_ready_rate);
        default: ready = ($urandom_range(99) < l2_ready_rate);
      endcase
    end
    l2_fence_ready <= ready;
  end

  // Drive the core port
  task automatic core_driver();
    forever begin
      @(negedge clk);
      if (!rst_n || core_fence_req.valid) continue;
      if (core_inject || (sequence_number < fence_target && $urandom_range(99) < core_rate)) begin
        core_inject = 1'b0;
        core_fence_req <= '{valid: 1'b1, fence: random_fence($urandom_range(99) < bcast_rate)};
        do @(posedge clk); while (!fence_core_ready);
        @(negedge clk);
        core_fence_req <= '0;
      end
    end
  endtask

  // Drive the hub port: deliveries and sync done for broadcasts
  task automatic hub_driver();
    int   sync_due;
    logic was_reset;
    sync_due  = -1;
    was_reset = 1'b0;
    forever begin
      @(negedge clk);
      hub_fence_req  <= '0;
      hub_fence_sync <= 1'b0;
      if (!rst_n) begin
        was_reset = 1'b1;
        sync_due  = -1;
        continue;
      end

      // Deliver in the first cycle after a reset
      if (was_reset) begin
        was_reset = 1'b0;
        hub_fence_req <= '{valid: 1'b1, fence: random_fence(1'b0)};
        hub_open = 1'b1;
        continue;
      end

      if (sync_owed > 0 && sync_due < 0) sync_due = cycle + $urandom_range(2, 30);
      if (sync_due >= 0 && cycle >= sync_due) begin
        hub_fence_sync <= 1'b1;
        sync_owed--;
        sync_due = -1;
      end
      // Queue a burst of replayed fences now and then, never behind a delivered fence
      if (!hub_open && hub_send.size() == 0 && sequence_number < fence_target && $urandom_range(
              999
          ) < replay_rate) begin
        queue_replays($urandom_range(1, 33), $urandom_range(3) == 0);
      end

      if (hub_send.size() > 0) begin
        zt_fence_req_t item;
        item = hub_send.pop_front();
        hub_fence_req <= item;
        if (item.valid && !item.fence.replay) hub_open = 1'b1;
      end else if (hub_inject || (!hub_open && sequence_number < fence_target && $urandom_range(
              99
          ) < hub_rate)) begin
        hub_inject = 1'b0;
        hub_fence_req <= '{valid: 1'b1, fence: random_fence(1'($urandom_range(1)))};
        hub_open = 1'b1;
      end
    end
  endtask

  // Queue replayed fences for the hub port, one a cycle, led by the flush-all marker if asked
  function automatic void queue_replays(input int count, input logic marker);
    for (int index = 0; index < count; index++) begin
      zt_fence_t fence;
      fence = random_fence(1'b0);
      if (marker && index == 0) begin
        fence = '0;
        fence.kind = FENCE_FLUSH_ALL;
      end
      fence.replay = 1'b1;
      hub_send.push_back('{valid: 1'b1, fence: fence});
    end
  endfunction

  // Pulse a wake from RET or OFF now and then, while no other wake is owed; the directed
  // tests drive the pulses themselves
  task automatic wake_driver();
    if (wake_rate == 0) return;
    forever begin
      @(negedge clk);
      wake_ret <= 1'b0;
      wake_off <= 1'b0;
      if (rst_n && !wake_owed && sequence_number < fence_target && $urandom_range(
              999
          ) < wake_rate) begin
        if ($urandom_range(1) != 0) wake_off <= 1'b1;
        else wake_ret <= 1'b1;
      end
    end
  endtask

  // Hold fences at their start now and then, as the walker does while a fence covers a
  // protected walk; a hold lasts a few cycles and falls for at least one
  task automatic hold_driver();
    if (hold_rate == 0) return;
    forever begin
      @(negedge clk);
      if (ptw_fence_hold) begin
        ptw_fence_hold <= ($urandom_range(99) < 80);
      end else if (fence_ptw_probe.valid && $urandom_range(99) < hold_rate) begin
        ptw_fence_hold <= 1'b1;
        holds_seen++;
      end
    end
  endtask

  // Pulse one wake at the next falling edge
  task automatic pulse_wake(input logic off);
    @(negedge clk);
    if (off) wake_off = 1'b1;
    else wake_ret = 1'b1;
    @(negedge clk);
    wake_off = 1'b0;
    wake_ret = 1'b0;
  endtask

  // Wait until every queued and replayed fence is acknowledged and the unit is idle
  task automatic wait_replays();
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((hub_send.size() > 0 || hub_fence_req.valid || replay_queue.size() > 0 || active ||
                hub_open || core_pending.size() > 0 || wake_owed || !fence_idle) && waited < 2000);
    if (waited >= 2000) fail("replayed fences not finished within 2000 cycles");
  endtask

  task automatic reset_model();
    core_pending.delete();
    hub_pending.delete();
    bcast_waiting.delete();
    sync_cycle.delete();
    last_source = SRC_HUB;
    active = 1'b0;
    hub_open = 1'b0;
    replay_queue.delete();
    hub_send.delete();
    wake_owed = 1'b0;
    wake_off_owed = 1'b0;
    bcast_model = 1'b0;
    drain_wait = 0;
    sync_owed = 0;
  endtask

  task automatic wait_quiet(input int limit);
    int waited;
    waited = 0;
    while ((sequence_number < fence_target || !fence_idle || core_fence_req.valid ||
            bcast_waiting.size() > 0 || active || hub_open || hub_send.size() > 0 ||
            replay_queue.size() > 0 || wake_owed) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Check the first cycles after reset: the L1 opens at once, and nothing is flushed
  // before a wake pulse asks for it
  task automatic check_reset_exit();
    int opened;
    int released;
    released = cycle;
    opened   = -1;
    for (int step = 0; step < 6; step++) begin
      @(posedge clk);
      if (fence_l1_open && opened < 0) opened = cycle;
      if ((fence_l1_req.inval || fence_ptw_kill.valid || fence_l2_req.valid) &&
          !fence_l1_req.start && !wake_owed && replay_queue.size() == 0 && !active) begin
        fail("flush after reset without a wake pulse");
      end
    end
    if (opened < 0) fail("L1 did not open within 6 cycles of reset");
    $display("reset exit: released at cycle %0d, L1 open at cycle %0d", released, opened);
  endtask

  // Replay a burst back to back and measure from the first fence to the last ack
  task automatic run_replay(input int count);
    int acks_before;
    int span;
    wait_replays();
    acks_before  = replay_acks;
    replay_first = -1;
    queue_replays(count, 1'b0);
    wait_replays();
    span = replay_last_ack - replay_first;
    $display("replay of %0d fences: first fence at cycle %0d, last ack at cycle %0d, %0d cycles",
             count, replay_first, replay_last_ack, span);
    if (replay_acks - acks_before != count) begin
      fail($sformatf("%0d acks for %0d replayed fences", replay_acks - acks_before, count));
    end
    if (span != count + 2) fail($sformatf("replay of %0d fences took %0d cycles", count, span));
  endtask

  // Replay an overflowed queue: the flush-all marker, then a full queue and one appended fence
  task automatic run_marker();
    run_replay(1);
    wait_replays();
    replay_first = -1;
    queue_replays(18, 1'b1);
    wait_replays();
    $display("marker: flush-all and 17 fences acknowledged by cycle %0d", replay_last_ack);
  endtask

  // Wake from RET and OFF alone, then with replayed fences at every offset around the pulse
  task automatic run_wake();
    int flushes_before;
    for (int off = 0; off < 2; off++) begin
      wait_replays();
      flushes_before = wake_flushes;
      pulse_wake(off[0]);
      wait_replays();
      if (wake_flushes != flushes_before + 1) fail("no flush after a wake pulse");
    end
    for (int off = 0; off < 2; off++) begin
      for (int delta = -3; delta <= 5; delta++) begin
        wait_replays();
        flushes_before = wake_flushes;
        @(posedge clk);
        fork
          begin
            repeat ((delta < 0) ? -delta : 0) @(posedge clk);
            queue_replays(4, 1'b0);
          end
          begin
            repeat ((delta > 0) ? delta : 0) @(posedge clk);
            pulse_wake(off[0]);
          end
        join
        wait_replays();
        if (wake_flushes != flushes_before + 1) fail("no flush after a wake pulse");
      end
    end
  endtask

  // Deliver a normal fence right behind replayed fences, and run local fences across replays
  task automatic run_meet();
    for (int gap = 0; gap <= 4; gap++) begin
      zt_fence_t fence;
      wait_replays();
      queue_replays(4, 1'b0);
      repeat (gap) hub_send.push_back('0);
      fence = random_fence(1'b0);
      hub_send.push_back('{valid: 1'b1, fence: fence});
      wait_replays();
      $display("meet: delivered fence %0d cycle(s) behind 4 replayed fences, acknowledged last",
               gap);
    end
    for (int delay = 0; delay <= 24; delay++) begin
      wait_replays();
      core_inject = 1'b1;
      repeat (delay) @(posedge clk);
      queue_replays(8, 1'b0);
      wait_replays();
    end
    for (int delay = 0; delay <= 12; delay++) begin
      wait_replays();
      queue_replays(16, 1'b0);
      repeat (delay) @(posedge clk);
      core_inject = 1'b1;
      wait_replays();
    end
    $display("meet: local fences run across replayed fences at 38 offsets");
  endtask

  initial begin
    cycle = 0;
    replay_first = -1;
    errors = 0;
    core_inject = 1'b0;
    hub_inject = 1'b0;
    sequence_number = 0;
    completed = 0;
    executed = 0;
    reset_model();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("replays=%d", replay_count)) replay_count = 16;
    fence_target = 200;
    core_rate = 30;
    hub_rate = 20;
    bcast_rate = 30;
    l2_ready_rate = 70;
    drain_max = 8;
    replay_rate = 0;
    wake_rate = 0;
    hold_rate = 0;
    holds_seen = 0;
    grant_cycle = 0;
    probe_seen = 1'b0;
    replays_sent = 0;
    replay_acks = 0;
    wake_flushes = 0;
    wake_merges = 0;
    unique case (test_name)
      "kinds": begin
        fence_target = 400;
        hub_rate = 0;
        bcast_rate = 0;
      end
      "rr": begin
        fence_target = 0;
        core_rate = 0;
        hub_rate = 0;
        bcast_rate = 0;
      end
      "bcast": bcast_rate = 100;
      "reset": fence_target = 60;
      "replay", "marker", "wake", "meet": begin
        fence_target = 0;
        core_rate = 0;
        hub_rate = 0;
        bcast_rate = 0;
      end
      "replay_random": begin
        fence_target = 400;
        replay_rate = 20;
        wake_rate = 5;
      end
      "hold": hold_rate = 60;
      default: ;
    endcase
    $display("tb_fence: test %s, %0d fences", test_name, fence_target);

    // Drive the first port values during reset to check nothing is taken
    core_fence_req = '{valid: 1'b1, fence: random_fence(1'b0)};
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    check_reset_exit();
    while (!fence_core_ready) @(posedge clk);
    @(negedge clk);
    core_fence_req = '0;

    fork
      core_driver();
      hub_driver();
      wake_driver();
      hold_driver();
    join_none

    if (test_name == "replay") run_replay(replay_count);
    if (test_name == "marker") run_marker();
    if (test_name == "wake") run_wake();
    if (test_name == "meet") run_meet();

    // Offer a core fence, a hub fence or both in one cycle while the unit is idle
    if (test_name == "rr") begin
      int ties;
      ties = 0;
      for (int round = 0; round < 300; round++) begin
        int mode;
        mode = $urandom_range(2);
        do @(posedge clk); while (!(fence_idle && fence_core_ready && !hub_open));
        if (mode != 1) core_inject = 1'b1;
        if (mode != 0) hub_inject = 1'b1;
        if (mode == 2) ties++;
        repeat (4) @(posedge clk);
      end
      $display("rr: %0d rounds with both ports offered together", ties);
    end

    if (test_name == "reset") begin
      // Reset in mid-traffic, then deliver in the first cycle after reset
      for (int round = 0; round < 5; round++) begin
        repeat ($urandom_range(20, 300)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        $display("reset %0d at cycle %0d", round, cycle);
        reset_model();
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
        check_reset_exit();
      end
    end

    wait_quiet(WATCHDOG_CYCLES - 1000);
    repeat (20) @(posedge clk);
    if (!fence_idle) begin
      fail($sformatf(
           "fence_idle low at the end (core %0d hub %0d bcast %0d active %0d hub_open %0d)",
           core_pending.size(),
           hub_pending.size(),
           bcast_waiting.size(),
           active,
           hub_open
           ));
    end
    if (core_pending.size() != 0 || hub_pending.size() != 0) fail("fences left buffered");
    if (replay_queue.size() != 0 || replay_acks != replays_sent) begin
      fail($sformatf("%0d replayed fences sent, %0d acknowledged", replays_sent, replay_acks));
    end
    if (wake_owed) fail("wake pulse without a flush");

    for (int kind = 0; kind < 4; kind++) begin
      for (int op = 0; op < 8; op++) begin
        zt_fence_kind_e  kind_name;
        zt_l2_fence_op_e op_name;
        kind_name = zt_fence_kind_e'(kind);
        op_name   = zt_l2_fence_op_e'(op);
        if (kind_seen[kind][op] != 0) begin
          $display("  %-18s -> %-15s %0d", kind_name.name(), op_name.name(), kind_seen[kind][op]);
        end
      end
    end
    $display("tb_fence: %0d fences executed, %0d completed at the core, %0d cycles", executed,
             completed, cycle);
    $display("tb_fence: %0d replayed fences acknowledged, %0d wake flushes, %0d merged",
             replay_acks, wake_flushes, wake_merges);
    if (hold_rate != 0) begin
      $display("tb_fence: %0d fences held at their start by the walker", holds_seen);
      if (holds_seen == 0) fail("no fence was held at its start");
    end
    if (test_name == "wake" && wake_merges != 4) begin
      fail($sformatf("%0d wake flushes met a replayed fence, expected 4", wake_merges));
    end
    if (errors == 0) $display("PASS tb_fence %s", test_name);
    else $fatal(1, "FAIL tb_fence %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
