-- Shootdown hub, fence and sleep-queue protocol, message level

const
  CORES: 2;
  FENCES: 3;
  SQ_DEPTH: 2;
  SLEEPS: 2;
  RESETS: 1;

type
  core_t: scalarset(CORES);
  fence_t: 0..FENCES-1;
  entry_t: 0..FENCES;
  count_t: 0..SQ_DEPTH+1;
  order_t: 0..FENCES;

  core_state_t: enum { AWAKE, DRAINING, ASLEEP_RET, ASLEEP_OFF, REPLAY };
  target_t: enum { T_RET, T_OFF };
  dispatch_t: enum { D_NONE, D_DELIVER, D_APPEND };

  queue_t: record
    count: 0..SQ_DEPTH;
    entry: array [0..SQ_DEPTH-1] of fence_t;
    marker: boolean;
  end;

  stream_t: record
    count: count_t;
    entry: array [0..SQ_DEPTH] of entry_t;
  end;

  service_t: record
    valid: boolean;
    fence: fence_t;
    issuer: core_t;
    orphan: boolean;
  end;

var
  -- power agent
  state: array [core_t] of core_state_t;
  target: array [core_t] of target_t;
  in_reset: array [core_t] of boolean;

  -- slice
  pending: array [core_t] of boolean;
  executing: array [core_t] of fence_t;
  stale: array [core_t] of array [fence_t] of boolean;

  -- channels
  bcast_msg: array [core_t] of fence_t;
  ack_msg: array [core_t] of count_t;
  deliver_msg: array [core_t] of fence_t;
  replay_msg: array [core_t] of stream_t;
  sync_msg: array [core_t] of boolean;

  -- hub
  request: array [core_t] of fence_t;
  service: service_t;
  dispatch: array [core_t] of dispatch_t;
  delivered: array [core_t] of fence_t;
  queue: array [core_t] of queue_t;
  replayed: array [core_t] of count_t;

  -- environment budget
  issued: array [fence_t] of boolean;
  dropped: array [fence_t] of boolean;
  complete: array [fence_t] of boolean;
  sleeps_left: 0..SLEEPS;
  resets_left: 0..RESETS;

  -- ghost state for the order and duplicate checks
  served: order_t;
  order: array [fence_t] of order_t;
  seen: array [core_t] of order_t;
  marker_order: array [core_t] of order_t;
  done: array [core_t] of array [fence_t] of boolean;
  redo: array [core_t] of array [fence_t] of boolean;

const
  MARK: FENCES;

function can_hit(c: core_t): boolean;
begin
  return state[c] = AWAKE | state[c] = DRAINING;
end;

function dispatching(): boolean;
begin
  return exists d: core_t do dispatch[d] != D_NONE end;
end;

function broadcast_in_flight(c: core_t): boolean;
begin
  return pending[c] | !isundefined(bcast_msg[c]) | !isundefined(request[c]) |
         sync_msg[c] | (service.valid & service.issuer = c & !service.orphan);
end;

-- A broadcast the core issued before its reset is still in service
function held(c: core_t): boolean;
begin
  return service.valid & service.issuer = c & service.orphan;
end;

function slice_idle(c: core_t): boolean;
begin
  return isundefined(executing[c]) & isundefined(deliver_msg[c]) & ack_msg[c] = 0 &
         isundefined(delivered[c]);
end;

function max_order(a: order_t; b: order_t): order_t;
begin
  if a > b then return a; else return b; end;
end;

-- Append one fence to a sleep queue, collapsing to the marker on overflow
procedure append(c: core_t; f: fence_t);
begin
  if queue[c].marker then
    cover "fence folded into a set marker" true;
    marker_order[c] := max_order(marker_order[c], order[f]);
  elsif queue[c].count = SQ_DEPTH then
    cover "overflow collapses a queue to the marker" true;
    for i: 0..SQ_DEPTH-1 do
      marker_order[c] := max_order(marker_order[c], order[queue[c].entry[i]]);
      undefine queue[c].entry[i];
    end;
    marker_order[c] := max_order(marker_order[c], order[f]);
    queue[c].count := 0;
    queue[c].marker := true;
  else
    queue[c].entry[queue[c].count] := f;
    queue[c].count := queue[c].count + 1;
  end;
end;

-- Check the global order and duplicates as a slice executes fence f
procedure execute(c: core_t; f: fence_t);
begin
  assert !done[c][f] | redo[c][f] "fence executed twice";
  cover "requeued fence executed again" done[c][f];
  assert order[f] > seen[c] | (redo[c][f] & order[f] = seen[c]) "fence out of global order";
  done[c][f] := true;
  seen[c] := max_order(seen[c], order[f]);
  stale[c][f] := false;
end;

procedure flush_all(c: core_t);
begin
  for f: fence_t do
    stale[c][f] := false;
  end;
end;

procedure clear_queue(c: core_t);
begin
  for i: 0..SQ_DEPTH-1 do
    undefine queue[c].entry[i];
  end;
  queue[c].count := 0;
  queue[c].marker := false;
end;

startstate
begin
  for c: core_t do
    state[c] := AWAKE;
    undefine target[c];
    in_reset[c] := false;
    pending[c] := false;
    undefine executing[c];
    undefine bcast_msg[c];
    ack_msg[c] := 0;
    undefine deliver_msg[c];
    replay_msg[c].count := 0;
    undefine replay_msg[c].entry;
    sync_msg[c] := false;
    undefine request[c];
    dispatch[c] := D_NONE;
    undefine delivered[c];
    queue[c].count := 0;
    undefine queue[c].entry;
    queue[c].marker := false;
    replayed[c] := 0;
    seen[c] := 0;
    marker_order[c] := 0;
    for f: fence_t do
      stale[c][f] := false;
      done[c][f] := false;
      redo[c][f] := false;
    end;
  end;
  service.valid := false;
  undefine service.fence;
  undefine service.issuer;
  service.orphan := false;
  for f: fence_t do
    issued[f] := false;
    dropped[f] := false;
    complete[f] := false;
    order[f] := 0;
  end;
  served := 0;
  sleeps_left := SLEEPS;
  resets_left := RESETS;
end;

ruleset c: core_t do

  -- Core changes a page and issues its broadcast
  ruleset f: fence_t do
    rule "core issues broadcast"
      state[c] = AWAKE & !pending[c] & !issued[f]
    ==>
    begin
      issued[f] := true;
      pending[c] := true;
      bcast_msg[c] := f;
      for d: core_t do
        stale[d][f] := true;
      end;
    end;
  end;

  rule "hub takes broadcast request"
    !isundefined(bcast_msg[c])
  ==>
  begin
    if !can_hit(c) then error "broadcast request from a core not awake"; end;
    if !isundefined(request[c]) then error "second broadcast from one core"; end;
    request[c] := bcast_msg[c];
    undefine bcast_msg[c];
  end;

  -- Serve one broadcast at a time and sample every core's state once
  rule "hub starts service"
    !isundefined(request[c]) & !service.valid
  ==>
  begin
    service.valid := true;
    service.fence := request[c];
    service.issuer := c;
    service.orphan := false;
    served := served + 1;
    order[request[c]] := served;
    undefine request[c];
    for d: core_t do
      switch state[d]
        case AWAKE, DRAINING: dispatch[d] := D_DELIVER;
        case REPLAY, ASLEEP_RET: dispatch[d] := D_APPEND;
        case ASLEEP_OFF: dispatch[d] := D_NONE;
      end;
    end;
  end;

  rule "hub dispatches to core"
    dispatch[c] != D_NONE
  ==>
  begin
    if dispatch[c] = D_DELIVER then
      if !can_hit(c) then error "delivery sampled for a core that left AWAKE"; end;
      delivered[c] := service.fence;
      deliver_msg[c] := service.fence;
    else
      cover "broadcast appended to a replaying core" state[c] = REPLAY & replayed[c] > 0;
      append(c, service.fence);
    end;
    dispatch[c] := D_NONE;
  end;

  rule "slice takes delivery"
    !isundefined(deliver_msg[c]) & isundefined(executing[c])
  ==>
  begin
    if !can_hit(c) then error "delivery to a core not awake"; end;
    executing[c] := deliver_msg[c];
    undefine deliver_msg[c];
  end;

  rule "slice completes delivered fence"
    !isundefined(executing[c])
  ==>
  begin
    execute(c, executing[c]);
    undefine executing[c];
    ack_msg[c] := ack_msg[c] + 1;
  end;

  rule "hub takes acknowledgment"
    ack_msg[c] > 0
  ==>
  begin
    ack_msg[c] := ack_msg[c] - 1;
    if !isundefined(delivered[c]) then
      if !can_hit(c) then error "delivery acknowledged by a core not awake"; end;
      undefine delivered[c];
    elsif replayed[c] > 0 then
      if state[c] != REPLAY then error "replay acknowledged outside REPLAY"; end;
      replayed[c] := replayed[c] - 1;
    else
      error "acknowledgment with nothing outstanding";
    end;
  end;

  rule "slice takes sync done"
    sync_msg[c]
  ==>
  begin
    if !pending[c] then error "sync done without a pending broadcast"; end;
    sync_msg[c] := false;
    pending[c] := false;
  end;

  -- Power controller asks for RET or OFF
  ruleset t: target_t do
    rule "sleep request"
      state[c] = AWAKE & sleeps_left > 0
    ==>
    begin
      sleeps_left := sleeps_left - 1;
      state[c] := DRAINING;
      target[c] := t;
    end;
  end;

  rule "deny sleep with broadcast pending"
    state[c] = DRAINING & pending[c]
  ==>
  begin
    cover "deny while the hub has not seen the broadcast" !isundefined(bcast_msg[c]);
    state[c] := AWAKE;
    undefine target[c];
  end;

  rule "accept sleep"
    state[c] = DRAINING & !pending[c] & slice_idle(c) & !service.valid & !dispatching()
  ==>
  begin
    assert !broadcast_in_flight(c) "sleep accepted with a broadcast pending";
    if target[c] = T_RET then state[c] := ASLEEP_RET; else state[c] := ASLEEP_OFF; end;
    undefine target[c];
  end;

  rule "wake from RET"
    state[c] = ASLEEP_RET & !in_reset[c] & !dispatching()
  ==>
  begin
    state[c] := REPLAY;
  end;

  rule "wake from OFF"
    state[c] = ASLEEP_OFF & !in_reset[c] & !dispatching() & !held(c)
  ==>
  begin
    clear_queue(c);
    flush_all(c);
    seen[c] := served;
    marker_order[c] := 0;
    state[c] := AWAKE;
  end;

  -- Stream the marker first, then the queue, one entry a step
  rule "hub streams replay"
    state[c] = REPLAY & (queue[c].marker | queue[c].count > 0)
  ==>
  begin
    if queue[c].marker then
      replay_msg[c].entry[replay_msg[c].count] := MARK;
      queue[c].marker := false;
    else
      replay_msg[c].entry[replay_msg[c].count] := queue[c].entry[0];
      for i: 0..SQ_DEPTH-2 do
        if i + 1 < queue[c].count then
          queue[c].entry[i] := queue[c].entry[i+1];
        else
          undefine queue[c].entry[i];
        end;
      end;
      undefine queue[c].entry[SQ_DEPTH-1];
      queue[c].count := queue[c].count - 1;
    end;
    replay_msg[c].count := replay_msg[c].count + 1;
    replayed[c] := replayed[c] + 1;
  end;

  rule "slice executes replayed fence"
    replay_msg[c].count > 0
  ==>
  var e: entry_t;
  begin
    if state[c] != REPLAY then error "replayed fence outside REPLAY"; end;
    e := replay_msg[c].entry[0];
    for i: 0..SQ_DEPTH-1 do
      if i + 1 < replay_msg[c].count then
        replay_msg[c].entry[i] := replay_msg[c].entry[i+1];
      else
        undefine replay_msg[c].entry[i];
      end;
    end;
    undefine replay_msg[c].entry[SQ_DEPTH];
    replay_msg[c].count := replay_msg[c].count - 1;
    if e = MARK then
      cover "marker replayed" true;
      flush_all(c);
      seen[c] := max_order(seen[c], marker_order[c]);
      marker_order[c] := 0;
    else
      execute(c, e);
    end;
    ack_msg[c] := ack_msg[c] + 1;
  end;

  -- Leave REPLAY on the queue's next state, never beside a dispatch
  rule "replay ends"
    state[c] = REPLAY & queue[c].count = 0 & !queue[c].marker & replayed[c] = 0 &
    !dispatching() & !held(c)
  ==>
  begin
    state[c] := AWAKE;
  end;

  -- Reset a slice without a handshake
  ruleset t: target_t do
    rule "slice reset"
      resets_left > 0 & !in_reset[c] & (state[c] = AWAKE | state[c] = DRAINING | state[c] = REPLAY)
    ==>
    var f: fence_t;
        lost_order: order_t;
    begin
      lost_order := 0;
      resets_left := resets_left - 1;
      in_reset[c] := true;

      -- Track the replayed fences lost with the slice for the marker
      for i: 0..SQ_DEPTH do
        if i < replay_msg[c].count then
          if replay_msg[c].entry[i] != MARK then
            lost_order := max_order(lost_order, order[replay_msg[c].entry[i]]);
          end;
        end;
      end;

      -- Clear every slice flop and channel register
      if !isundefined(bcast_msg[c]) then
        dropped[bcast_msg[c]] := true;
      end;
      pending[c] := false;
      undefine executing[c];
      undefine bcast_msg[c];
      ack_msg[c] := 0;
      undefine deliver_msg[c];
      replay_msg[c].count := 0;
      undefine replay_msg[c].entry;
      sync_msg[c] := false;
      undefine target[c];

      -- Drop a queued request and orphan one in service
      if !isundefined(request[c]) then
        dropped[request[c]] := true;
        undefine request[c];
      end;
      if service.valid & service.issuer = c then
        service.orphan := true;
      end;

      -- Move an unacknowledged delivery to the sleep queue
      if !isundefined(delivered[c]) then
        cover "reset with a delivery unacknowledged" true;
        f := delivered[c];
        redo[c][f] := true;
        append(c, f);
        undefine delivered[c];
      end;
      if dispatch[c] = D_DELIVER then
        dispatch[c] := D_APPEND;
      end;

      -- Collapse a cut-short replay to the marker, as on overflow, so that
      -- nothing stored ahead of the marker is replayed after it
      cover "reset cuts a replay short" replayed[c] > 0;
      cover "reset with own broadcast in service" service.valid & service.issuer = c;
      if replayed[c] > 0 then
        for i: 0..SQ_DEPTH-1 do
          if i < queue[c].count then
            lost_order := max_order(lost_order, order[queue[c].entry[i]]);
          end;
          undefine queue[c].entry[i];
        end;
        queue[c].count := 0;
        queue[c].marker := true;
        marker_order[c] := max_order(marker_order[c], lost_order);
        replayed[c] := 0;
      end;

      if t = T_RET then state[c] := ASLEEP_RET; else state[c] := ASLEEP_OFF; end;
    end;
  end;

  -- The retention reset may follow the slice reset, and the core then counts as OFF
  rule "retention lost in a slice reset"
    in_reset[c] & state[c] = ASLEEP_RET & !dispatching()
  ==>
  begin
    cover "retention lost after the slice reset" true;
    state[c] := ASLEEP_OFF;
  end;

  rule "slice reset ends"
    in_reset[c]
  ==>
  begin
    in_reset[c] := false;
  end;

end;

-- Collect acknowledgments and answer the issuer
rule "hub completes service"
  service.valid & !dispatching() & forall d: core_t do isundefined(delivered[d]) end
==>
begin
  complete[service.fence] := true;
  for d: core_t do
    assert !can_hit(d) | !stale[d][service.fence] "stale entry after the last acknowledgment";
  end;
  cover "orphan completes without sync done" service.orphan;
  if !service.orphan then
    if !can_hit(service.issuer) then error "issuer left AWAKE without an orphan mark"; end;
    sync_msg[service.issuer] := true;
  end;
  service.valid := false;
  undefine service.fence;
  undefine service.issuer;
  service.orphan := false;
end;

function quiescent(): boolean;
begin
  return !service.valid &
         forall c: core_t do
           !broadcast_in_flight(c) & slice_idle(c) & replay_msg[c].count = 0 &
           replayed[c] = 0 & !in_reset[c] &
           (state[c] = AWAKE | state[c] = ASLEEP_RET | state[c] = ASLEEP_OFF)
         end;
end;

rule "idle"
  quiescent()
==>
begin
end;

invariant "no hit on a translation a completed fence covers"
  forall c: core_t do forall f: fence_t do
    complete[f] & can_hit(c) -> !stale[c][f]
  end end;

invariant "one delivery outstanding per core"
  forall c: core_t do
    isundefined(delivered[c]) | (service.valid & delivered[c] = service.fence)
  end;

invariant "a queue never holds a fence twice"
  forall c: core_t do forall i: 0..SQ_DEPTH-1 do forall j: 0..SQ_DEPTH-1 do
    (i < j & j < queue[c].count) -> queue[c].entry[i] != queue[c].entry[j]
  end end end;

invariant "lookups stay closed until replay drains"
  forall c: core_t do
    can_hit(c) -> (queue[c].count = 0 & !queue[c].marker & replayed[c] = 0)
  end;

liveness "every broadcast completes or is dropped by its issuer's reset"
  quiescent() & forall f: fence_t do issued[f] -> (complete[f] | dropped[f]) end;
