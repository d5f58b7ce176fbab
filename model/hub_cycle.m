-- Shootdown hub, power interlock and sleep queues, cycle level

const
  CORES: 2;
  FENCES: 2;
  SQ_DEPTH: 2;
  POWER_EVENTS: 2;
  RESETS: 1;

type
  core_t: 0..CORES-1;
  phase_t: 0..CORES;
  fence_t: 0..FENCES-1;
  entry_t: 0..FENCES;
  count_t: 0..SQ_DEPTH+1;

  core_state_t: enum { AWAKE, DRAINING, ASLEEP_RET, ASLEEP_OFF, REPLAY };
  env_t: enum { E_NONE, E_RET, E_OFF, E_RUN, E_RESET, E_RELEASE };
  action_t: enum { A_NONE, A_DELIVER, A_APPEND };

  queue_t: record
    count: 0..SQ_DEPTH;
    entry: array [0..SQ_DEPTH-1] of fence_t;
    marker: boolean;
  end;

  report_t: record
    pending: boolean;
    closed: boolean;
    idle: boolean;
    seq: boolean;
  end;

  -- Registers of one core in the slice, the cluster edge, zt_pwr and the hub
  core_regs_t: record
    state: core_state_t;
    target: core_state_t;
    in_reset: boolean;
    wake_pending: boolean;
    sleep_request: boolean;
    seq: boolean;

    pending: boolean;
    closed: boolean;
    seq_slice: boolean;
    bcast_slice: fence_t;
    bcast_edge: fence_t;
    fence_in: fence_t;
    executing: fence_t;
    replay_in: entry_t;
    ack_slice: boolean;
    ack_edge: boolean;
    sync_in: boolean;
    report_slice: report_t;
    report_edge: report_t;

    request: fence_t;
    action: action_t;
    waiting: fence_t;
    fence_out: fence_t;
    replay_out: entry_t;
    sync_out: boolean;
    queue: queue_t;
    replayed: count_t;

    stale: array [fence_t] of boolean;
  end;

  input_t: record
    issue: entry_t;
    env: env_t;
    finish: boolean;
  end;

  regs_t: record
    core: array [core_t] of core_regs_t;
    serving: boolean;
    starting: boolean;
    fence: fence_t;
    issuer: core_t;
    orphan: boolean;
    issued: array [fence_t] of boolean;
    dropped: array [fence_t] of boolean;
    complete: array [fence_t] of boolean;
    power_left: 0..POWER_EVENTS;
    resets_left: 0..RESETS;
  end;

const
  NO_FENCE: FENCES;
  MARK: FENCES;

var
  now: regs_t;
  phase: phase_t;
  input: array [core_t] of input_t;

function can_hit(r: core_regs_t): boolean;
begin
  return !r.in_reset & (r.state = AWAKE | r.state = DRAINING);
end;

function broadcast_in_flight(c: core_t): boolean;
begin
  return now.core[c].pending | !isundefined(now.core[c].bcast_slice) |
         !isundefined(now.core[c].bcast_edge) | !isundefined(now.core[c].request) |
         now.core[c].sync_out | now.core[c].sync_in |
         ((now.serving | now.starting) & now.issuer = c & !now.orphan);
end;

-- Append to a sleep queue unless the marker already covers the fence
procedure append(var q: queue_t; f: fence_t);
begin
  if !q.marker then
    if q.count = SQ_DEPTH then
      for i: 0..SQ_DEPTH-1 do
        undefine q.entry[i];
      end;
      q.count := 0;
      q.marker := true;
    else
      q.entry[q.count] := f;
      q.count := q.count + 1;
    end;
  end;
end;

procedure pop(var q: queue_t);
begin
  for i: 0..SQ_DEPTH-2 do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i+1];
    else
      undefine q.entry[i];
    end;
  end;
  undefine q.entry[SQ_DEPTH-1];
  q.count := q.count - 1;
end;

procedure flush_all(var r: core_regs_t);
begin
  for f: fence_t do
    r.stale[f] := false;
  end;
end;

startstate
begin
  for c: core_t do
    now.core[c].state := AWAKE;
    undefine now.core[c].target;
    now.core[c].in_reset := false;
    now.core[c].wake_pending := false;
    now.core[c].sleep_request := false;
    now.core[c].seq := false;
    now.core[c].pending := false;
    now.core[c].closed := false;
    now.core[c].seq_slice := false;
    undefine now.core[c].bcast_slice;
    undefine now.core[c].bcast_edge;
    undefine now.core[c].fence_in;
    undefine now.core[c].executing;
    undefine now.core[c].replay_in;
    now.core[c].ack_slice := false;
    now.core[c].ack_edge := false;
    now.core[c].sync_in := false;
    now.core[c].report_slice.pending := false;
    now.core[c].report_slice.closed := false;
    now.core[c].report_slice.idle := true;
    now.core[c].report_slice.seq := false;
    now.core[c].report_edge := now.core[c].report_slice;
    undefine now.core[c].request;
    now.core[c].action := A_NONE;
    undefine now.core[c].waiting;
    undefine now.core[c].fence_out;
    undefine now.core[c].replay_out;
    now.core[c].sync_out := false;
    now.core[c].queue.count := 0;
    undefine now.core[c].queue.entry;
    now.core[c].queue.marker := false;
    now.core[c].replayed := 0;
    for f: fence_t do
      now.core[c].stale[f] := false;
    end;
    undefine input[c];
  end;
  now.serving := false;
  now.starting := false;
  undefine now.fence;
  undefine now.issuer;
  now.orphan := false;
  for f: fence_t do
    now.issued[f] := false;
    now.dropped[f] := false;
    now.complete[f] := false;
  end;
  now.power_left := POWER_EVENTS;
  now.resets_left := RESETS;
  phase := 0;
end;

-- Choose one core's inputs for the coming cycle. Fence f is issued by core f
-- and only core 0 is reset without a handshake, which keeps the run within
-- five minutes. The message model covers the other issuers and resets.
ruleset c: core_t; issue: entry_t; env: env_t; finish: boolean do
  rule "inputs"
    phase = c &
    (issue = NO_FENCE |
     (issue = c & !now.issued[issue] & !now.core[c].in_reset & !now.core[c].closed &
      !now.core[c].pending)) &
    (env = E_NONE |
     ((env = E_RET | env = E_OFF) & now.power_left > 0 & now.core[c].state = AWAKE &
      !now.core[c].in_reset & !now.core[c].sleep_request) |
     (env = E_RUN & now.power_left > 0 & !now.core[c].in_reset & !now.core[c].wake_pending &
      (now.core[c].state = ASLEEP_RET | now.core[c].state = ASLEEP_OFF)) |
     (env = E_RESET & c = 0 & now.resets_left > 0 & !now.core[c].in_reset &
      (now.core[c].state = AWAKE | now.core[c].state = DRAINING | now.core[c].state = REPLAY)) |
     (env = E_RELEASE & now.core[c].in_reset)) &
    (!finish | !isundefined(now.core[c].executing))
  ==>
  begin
    input[c].issue := issue;
    input[c].env := env;
    input[c].finish := finish;
    if env = E_RET | env = E_OFF | env = E_RUN then now.power_left := now.power_left - 1; end;
    if env = E_RESET then now.resets_left := now.resets_left - 1; end;
    if issue != NO_FENCE then now.issued[issue] := true; end;
    phase := phase + 1;
  end;
end;

rule "clock"
  phase = CORES
==>
var next: regs_t;
    any_commit: boolean;
    leave: boolean;
    ready: boolean;
    start_core: entry_t;
begin
  next := now;
  any_commit := false;

  for c: core_t do
    alias r: now.core[c]; n: next.core[c]; i: input[c] do

      -- Accept a broadcast while the fence port is open
      undefine n.bcast_slice;
      if i.issue != NO_FENCE then
        n.pending := true;
        n.bcast_slice := i.issue;
        for d: core_t do
          next.core[d].stale[i.issue] := true;
        end;
      end;

      -- Execute the delivered fence, and replayed fences at one a cycle
      n.ack_slice := false;
      if isundefined(r.fence_out) then undefine n.fence_in; else n.fence_in := r.fence_out; end;
      if !isundefined(r.fence_in) then
        if !isundefined(r.executing) then error "delivery while a fence executes"; end;
        if !can_hit(r) then error "delivery to a core not awake"; end;
        n.executing := r.fence_in;
      end;
      if i.finish then
        n.stale[r.executing] := false;
        undefine n.executing;
        n.ack_slice := true;
      end;
      if isundefined(r.replay_out) then undefine n.replay_in; else n.replay_in := r.replay_out; end;
      if !isundefined(r.replay_in) then
        if r.state != REPLAY then error "replayed fence outside REPLAY"; end;
        if r.replay_in = MARK then
          cover "marker replayed" true;
          flush_all(n);
        else
          n.stale[r.replay_in] := false;
        end;
        if n.ack_slice then error "two acknowledgments in one cycle"; end;
        n.ack_slice := true;
      end;

      -- Clear the pending flag on sync done
      n.sync_in := r.sync_out;
      if r.sync_in then
        if !r.pending then error "sync done without a pending broadcast"; end;
        n.pending := false;
      end;

      -- Close the ports a cycle after the core leaves AWAKE, and report to
      -- the power agent through two registers
      n.closed := r.state != AWAKE;
      n.seq_slice := r.seq;
      n.report_slice.pending := r.pending;
      n.report_slice.closed := r.closed;
      n.report_slice.seq := r.seq_slice;
      n.report_slice.idle := isundefined(r.executing) & isundefined(r.fence_in) & !r.ack_slice;

      -- Hold the slice flops in reset and keep the L1 entries
      if r.in_reset | i.env = E_RESET then
        n.pending := false;
        n.closed := false;
        n.seq_slice := false;
        undefine n.bcast_slice;
        undefine n.fence_in;
        undefine n.executing;
        undefine n.replay_in;
        n.ack_slice := false;
        n.sync_in := false;
        n.report_slice.pending := false;
        n.report_slice.closed := false;
        n.report_slice.idle := false;
        n.report_slice.seq := false;
      end;

      -- Register at the cluster edge, clamped in reset
      if r.in_reset then
        undefine n.bcast_edge;
        n.ack_edge := false;
        n.report_edge.pending := false;
        n.report_edge.closed := false;
        n.report_edge.idle := false;
        n.report_edge.seq := false;
      else
        if isundefined(r.bcast_slice) then
          undefine n.bcast_edge;
        else
          n.bcast_edge := r.bcast_slice;
        end;
        n.ack_edge := r.ack_slice;
        n.report_edge := r.report_slice;
      end;
    end;
  end;

  -- Act on the states sampled by last cycle's start
  for c: core_t do
    alias r: now.core[c]; n: next.core[c] do
      undefine n.fence_out;
      undefine n.replay_out;
      n.sync_out := false;
      if now.starting then
        if r.action = A_DELIVER & can_hit(r) then
          n.waiting := now.fence;
          n.fence_out := now.fence;
        elsif r.action != A_NONE then
          cover "broadcast appended to a replaying core" r.state = REPLAY;
          append(n.queue, now.fence);
        end;
        n.action := A_NONE;
      end;
    end;
  end;
  if now.starting then
    next.starting := false;
    next.serving := true;
  end;

  -- Take requests, acknowledgments and resets
  for c: core_t do
    alias r: now.core[c]; n: next.core[c] do
      if !isundefined(r.bcast_edge) then
        if !isundefined(r.request) then error "second broadcast from one core"; end;
        n.request := r.bcast_edge;
      end;
      if r.ack_edge then
        if !isundefined(r.waiting) then
          undefine n.waiting;
        elsif r.replayed > 0 then
          n.replayed := n.replayed - 1;
        else
          error "acknowledgment with nothing outstanding";
        end;
      end;
      if r.in_reset then
        if !isundefined(n.request) then
          next.dropped[n.request] := true;
          undefine n.request;
        end;
        if (now.serving | now.starting) & now.issuer = c then
          next.orphan := true;
        end;
        if !isundefined(n.waiting) then
          cover "reset with a delivery unacknowledged" true;
          append(n.queue, n.waiting);
          undefine n.waiting;
        end;
        if n.replayed > 0 then
          cover "reset cuts a replay short" true;
          for e: 0..SQ_DEPTH-1 do
            undefine n.queue.entry[e];
          end;
          n.queue.count := 0;
          n.queue.marker := true;
          n.replayed := 0;
        end;
      end;
    end;
  end;

  -- Stream the marker, then the queue, at one a cycle
  for c: core_t do
    alias r: now.core[c]; n: next.core[c] do
      if r.state = REPLAY & !r.in_reset then
        if n.queue.marker then
          n.replay_out := MARK;
          n.queue.marker := false;
          n.replayed := n.replayed + 1;
        elsif n.queue.count > 0 then
          n.replay_out := n.queue.entry[0];
          pop(n.queue);
          n.replayed := n.replayed + 1;
        end;
      end;
    end;
  end;

  -- Collect acknowledgments and answer the issuer
  if now.serving & forall d: core_t do isundefined(next.core[d].waiting) end then
    next.complete[now.fence] := true;
    for d: core_t do
      assert !can_hit(now.core[d]) | !next.core[d].stale[now.fence]
        "stale entry after the last acknowledgment";
    end;
    if next.orphan then
      cover "orphan completes without sync done" true;
    else
      if now.core[now.issuer].in_reset then error "issuer in reset without an orphan mark"; end;
      next.core[now.issuer].sync_out := true;
    end;
    next.serving := false;
    next.orphan := false;
    undefine next.fence;
    undefine next.issuer;
  end;

  -- Power agent, where every state change is a commit
  for c: core_t do
    alias r: now.core[c]; n: next.core[c]; i: input[c] do
      switch i.env
        case E_RET, E_OFF:
          n.sleep_request := true;
          if i.env = E_RET then n.target := ASLEEP_RET; else n.target := ASLEEP_OFF; end;
        case E_RUN:
          n.wake_pending := true;
        case E_RESET:
          n.in_reset := true;
          if !isundefined(r.bcast_slice) then next.dropped[r.bcast_slice] := true; end;
          if i.issue != NO_FENCE then next.dropped[i.issue] := true; end;
          undefine n.target;
          n.sleep_request := false;
          n.state := ASLEEP_RET;
        case E_RELEASE:
          n.in_reset := false;
          n.wake_pending := true;
      else
      end;

      -- Number every drain and wake, and start a drain only once the report
      -- echoes the number of the last request
      if r.state = AWAKE & r.sleep_request & !r.in_reset & i.env != E_RESET then
        if r.report_edge.seq != r.seq then
          cover "sleep request waits for the echo of the last request" true;
        else
          n.state := DRAINING;
          n.seq := !r.seq;
          n.sleep_request := false;
        end;
      end;

      if r.state = DRAINING & !r.in_reset & i.env != E_RESET & r.report_edge.closed &
         r.report_edge.seq = r.seq then
        if r.report_edge.pending then
          cover "sleep denied with a broadcast pending" true;
          n.state := AWAKE;
          undefine n.target;
        elsif r.report_edge.idle & !now.serving & !now.starting then
          assert !broadcast_in_flight(c) "sleep accepted with a broadcast pending";
          n.state := r.target;
          undefine n.target;
        end;
      end;

      if r.wake_pending & !r.in_reset & i.env != E_RESET then
        n.wake_pending := false;
        if r.state = ASLEEP_RET then
          n.state := REPLAY;
          n.seq := !r.seq;
        elsif (now.serving | now.starting) & now.issuer = c & now.orphan then
          n.wake_pending := true;
        else
          n.state := AWAKE;
          n.seq := !r.seq;
          flush_all(n);
          for e: 0..SQ_DEPTH-1 do
            undefine n.queue.entry[e];
          end;
          n.queue.count := 0;
          n.queue.marker := false;
        end;
      end;

      -- Leave REPLAY on the queue's next state
      leave := r.state = REPLAY & !r.in_reset & i.env != E_RESET &
               n.queue.count = 0 & !n.queue.marker & n.replayed = 0 & r.action = A_NONE &
               !((now.serving | now.starting) & now.issuer = c & now.orphan);
      if leave then
        n.state := AWAKE;
      end;

      if n.state != r.state & i.env != E_RESET then
        any_commit := true;
      end;
    end;
  end;

  -- Start a broadcast, never in a cycle with a commit. A request from a core
  -- seen in reset is being dropped this cycle, so it must not start.
  start_core := NO_FENCE;
  for c: core_t do
    if start_core = NO_FENCE & !isundefined(now.core[c].request) & !now.core[c].in_reset then
      start_core := c;
    end;
  end;
  if start_core != NO_FENCE & !now.serving & !now.starting & !any_commit then
    next.starting := true;
    next.fence := now.core[start_core].request;
    next.issuer := start_core;
    next.orphan := false;
    undefine next.core[start_core].request;
    for d: core_t do
      switch now.core[d].state
        case AWAKE, DRAINING: next.core[d].action := A_DELIVER;
        case REPLAY, ASLEEP_RET: next.core[d].action := A_APPEND;
        case ASLEEP_OFF: next.core[d].action := A_NONE;
      end;
    end;
  end;

  now := next;
  phase := 0;
  for c: core_t do
    undefine input[c];
  end;
end;

function quiescent(): boolean;
begin
  return phase = 0 & !now.serving & !now.starting &
         forall c: core_t do
           !broadcast_in_flight(c) & !now.core[c].in_reset & !now.core[c].wake_pending &
           !now.core[c].sleep_request &
           isundefined(now.core[c].executing) & isundefined(now.core[c].fence_in) &
           isundefined(now.core[c].waiting) & isundefined(now.core[c].fence_out) &
           isundefined(now.core[c].replay_out) & isundefined(now.core[c].replay_in) &
           !now.core[c].ack_slice & !now.core[c].ack_edge & now.core[c].replayed = 0 &
           (now.core[c].state = AWAKE | now.core[c].state = ASLEEP_RET |
            now.core[c].state = ASLEEP_OFF)
         end;
end;

invariant "no hit on a translation a completed fence covers"
  forall c: core_t do forall f: fence_t do
    now.complete[f] & can_hit(now.core[c]) -> !now.core[c].stale[f]
  end end;

invariant "lookups stay closed until replay drains"
  forall c: core_t do
    can_hit(now.core[c]) ->
      (now.core[c].queue.count = 0 & !now.core[c].queue.marker & now.core[c].replayed = 0)
  end;

liveness "every broadcast completes or is dropped by its issuer's reset"
  quiescent() & forall f: fence_t do now.issued[f] -> (now.complete[f] | now.dropped[f]) end;
