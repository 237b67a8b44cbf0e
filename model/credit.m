-- CONFIGURATION

const
  NUM_TRACKERS: 4;
  CLASS_RESERVE: 1;     -- trackers per class the other class can't take
  MAINT_RESERVE: 1;     -- trackers neither class can take from maintenance
  MAINT_STEPS: 2;       -- maintenance steps in flight
  LAGGED_VIEW: true;    -- grants and admission read the counts of the cycle before
  NUM_IDS: 2;           -- requester IDs of the good port
  BAD_IDS: 1;
  OWED_MAX: 2;          -- owed count saturates here
  GOOD: 0;
  BAD: 1;
  NO_PORT: 2;
  OVERTAKE_LIMIT: 3;
  WAIT_LIMIT: 6;
  WATCH_OVERTAKE: true;  -- overtaking and waiting counters, observers only
  WATCH_WAIT: true;      -- the waiting counter
  CHECK_DRAIN: true;     -- liveness properties
  CHECK_RETURN: true;
  BAD_FIRST_CLASS: 0;    -- classes of the bad port's requests
  BAD_LAST_CLASS: 1;

type
  port_t: 0..1;
  source_t: 0..NO_PORT;
  class_t: 0..1;
  tracker_t: scalarset(NUM_TRACKERS);
  id_t: 0..NUM_IDS-1;
  bad_id_t: 0..BAD_IDS-1;
  owed_t: 0..OWED_MAX;
  count_t: 0..NUM_TRACKERS;
  maint_count_t: 0..MAINT_STEPS;
  depth_t: 0..NUM_IDS;
  slot_t: 0..NUM_IDS-1;
  overtake_t: 0..OVERTAKE_LIMIT;
  wait_t: 0..WAIT_LIMIT;

  request_t: record
    id: id_t;
    cls: class_t;
    credited: boolean;
    claimed: boolean;  -- a credited request that claimed a reservation at its handshake
  end;

  response_kind_t: enum {RSP_RETRY, RSP_ERROR, RSP_DONE};

  response_t: record
    kind: response_kind_t;
    id: id_t;
  end;

  -- A reservation is RESERVED from its grant and CLAIMED from the handshake of the
  -- credited request that takes it until that request reaches ingress.
  tracker_state_t: enum {TRK_FREE, TRK_RESERVED, TRK_CLAIMED, TRK_BUSY, TRK_MAINT};

  tracker_entry_t: record
    state: tracker_state_t;
    port: port_t;
    cls: class_t;
    id: id_t;
  end;

  -- The good port can't tell SENT, RETRY_FLIGHT and ADMITTED apart. They are split
  -- only so that the invariants can count what the slice owes it.
  good_state_t: enum {G_IDLE, G_SENT, G_RETRY_FLIGHT, G_WAIT_GRANT, G_RESENT,
                      G_ADMITTED, G_DONE_FLIGHT};

  good_entry_t: record
    state: good_state_t;
    cls: class_t;
  end;

var
  -- CHANNELS
  req_queue: array [port_t] of array [slot_t] of request_t;
  req_count: array [port_t] of depth_t;
  rsp_queue: array [port_t] of array [slot_t] of response_t;
  rsp_count: array [port_t] of depth_t;
  grant_flight: array [class_t] of count_t;  -- to the good port

  -- PORTS
  good: array [id_t] of good_entry_t;
  banked: array [class_t] of count_t;   -- grants the good port holds
  bad_busy: array [bad_id_t] of boolean;
  bad_silent: boolean;

  -- SLICE
  trackers: array [tracker_t] of tracker_entry_t;
  owed: array [port_t] of array [class_t] of owed_t;
  reserved: array [port_t] of array [class_t] of count_t;
  rr_class: class_t;
  rr_port: array [class_t] of port_t;

  -- Spare trackers per class and for maintenance that the grant and admission see. They
  -- come from the counts at the end of the cycle before, so they miss the trackers freed
  -- since then and nothing else. Each allocation and grant of that cycle is taken off its
  -- own reserve while that reserve is short, and off the free trackers otherwise.
  view_spare: array [class_t] of count_t;
  view_maint: count_t;

  -- STARVATION WATCH
  overtaken: array [class_t] of overtake_t;
  waited: array [class_t] of wait_t;

-- QUEUES

-- A credited request claims one unclaimed reservation of its port and class as it
-- enters the queue, which is its handshake at the port.
procedure push_request(p: port_t; i: id_t; c: class_t; credited: boolean);
var found: boolean;
begin
  assert req_count[p] < NUM_IDS "request queue overflow";
  found := false;
  if credited then
    for t: tracker_t do
      if !found & trackers[t].state = TRK_RESERVED & trackers[t].port = p
         & trackers[t].cls = c then
        trackers[t].state := TRK_CLAIMED;
        found := true;
      end;
    end;
  end;
  req_queue[p][req_count[p]].id := i;
  req_queue[p][req_count[p]].cls := c;
  req_queue[p][req_count[p]].credited := credited;
  req_queue[p][req_count[p]].claimed := found;
  req_count[p] := req_count[p] + 1;
end;

procedure pop_request(p: port_t);
begin
  for k: slot_t do
    if k < req_count[p] - 1 then
      req_queue[p][k] := req_queue[p][k + 1];
    end;
  end;
  req_count[p] := req_count[p] - 1;
  undefine req_queue[p][req_count[p]];
end;

procedure push_response(p: port_t; kind: response_kind_t; i: id_t);
begin
  assert rsp_count[p] < NUM_IDS "response queue overflow";
  rsp_queue[p][rsp_count[p]].kind := kind;
  rsp_queue[p][rsp_count[p]].id := i;
  rsp_count[p] := rsp_count[p] + 1;
end;

procedure pop_response(p: port_t);
begin
  for k: slot_t do
    if k < rsp_count[p] - 1 then
      rsp_queue[p][k] := rsp_queue[p][k + 1];
    end;
  end;
  rsp_count[p] := rsp_count[p] - 1;
  undefine rsp_queue[p][rsp_count[p]];
end;

-- COUNTS

function taken(c: class_t): count_t;
var n: count_t;
begin
  n := 0;
  for t: tracker_t do
    if (trackers[t].state = TRK_RESERVED | trackers[t].state = TRK_CLAIMED
        | trackers[t].state = TRK_BUSY)
       & trackers[t].cls = c then
      n := n + 1;
    end;
  end;
  return n;
end;

function in_state(s: tracker_state_t): count_t;
var n: count_t;
begin
  n := 0;
  for t: tracker_t do
    if trackers[t].state = s then
      n := n + 1;
    end;
  end;
  return n;
end;

function maint_count(): maint_count_t;
begin
  return in_state(TRK_MAINT);
end;

function free_count(): count_t;
begin
  return in_state(TRK_FREE);
end;

function shortfall(n: count_t; reserve: count_t): count_t;
begin
  if n >= reserve then
    return 0;
  else
    return reserve - n;
  end;
end;

-- ADMISSION

function left_over(free: count_t; need: count_t): count_t;
begin
  if free > need then
    return free - need;
  else
    return 0;
  end;
end;

-- Free trackers a class may take beyond what the other class and maintenance keep
function spare(free: count_t; other: count_t; maint: count_t): count_t;
begin
  return left_over(free, shortfall(other, CLASS_RESERVE) + shortfall(maint, MAINT_RESERVE));
end;

function class_spare(c: class_t): count_t;
begin
  return spare(free_count(), taken(1 - c), maint_count());
end;

function admissible(c: class_t): boolean;
begin
  return class_spare(c) > 0;
end;

function maint_spare(free: count_t; read: count_t; write: count_t): count_t;
begin
  return left_over(free, shortfall(read, CLASS_RESERVE) + shortfall(write, CLASS_RESERVE));
end;

function maint_admissible(): boolean;
begin
  return maint_count() < MAINT_STEPS & maint_spare(free_count(), taken(0), taken(1)) > 0;
end;

-- Exact counts are there for comparison only
function grant_admissible(c: class_t): boolean;
begin
  if LAGGED_VIEW then
    return view_spare[c] > 0;
  else
    return admissible(c);
  end;
end;

-- Admission sees the view less the trackers already taken in this cycle
function request_admissible(c: class_t; used: count_t): boolean;
begin
  if LAGGED_VIEW then
    return view_spare[c] > used;
  else
    return admissible(c);
  end;
end;

function step_admissible(used: count_t): boolean;
begin
  if LAGGED_VIEW then
    return maint_count() < MAINT_STEPS & view_maint > used;
  else
    return maint_admissible();
  end;
end;

function owed_in_class(c: class_t): boolean;
begin
  return exists p: port_t do owed[p][c] > 0 end;
end;

function eligible(p: port_t; c: class_t): boolean;
begin
  return owed[p][c] > 0 & grant_admissible(c);
end;

function class_eligible(c: class_t): boolean;
begin
  return exists p: port_t do eligible(p, c) end;
end;

function grant_pending(): boolean;
begin
  return exists p: port_t do exists c: class_t do eligible(p, c) end end;
end;

-- Trackers are a scalarset, so any free tracker may be taken. Free trackers hold no
-- other state, so the first one the loop meets stands for all of them.
procedure take_free(s: tracker_state_t; p: port_t; c: class_t; i: id_t);
var taken_one: boolean;
begin
  taken_one := false;
  for t: tracker_t do
    if !taken_one & trackers[t].state = TRK_FREE then
      trackers[t].state := s;
      if s != TRK_MAINT then
        trackers[t].port := p;
        trackers[t].cls := c;
      end;
      if s = TRK_BUSY then
        trackers[t].id := i;
      end;
      taken_one := true;
    end;
  end;
  assert taken_one "no free tracker";
end;

function good_holding(c: class_t): boolean;
begin
  return exists i: id_t do good[i].state = G_WAIT_GRANT & good[i].cls = c end;
end;

-- STARVATION WATCH

function good_due(c: class_t): boolean;
begin
  return owed[GOOD][c] > 0 & admissible(c);
end;

-- An allocation overtakes the good port when the good port is owed a credit of a class
-- and the allocation leaves fewer trackers that the class could take. One from the
-- other class's or maintenance's own reserve leaves as many.
procedure allocate(s: tracker_state_t; p: port_t; c: class_t; i: id_t);
var before: array [class_t] of count_t;
    due: array [class_t] of boolean;
begin
  if !WATCH_OVERTAKE then
    take_free(s, p, c, i);
    return;
  end;
  for gc: class_t do
    due[gc] := good_due(gc);
    before[gc] := class_spare(gc);
  end;
  take_free(s, p, c, i);
  for gc: class_t do
    if s = TRK_RESERVED & p = GOOD & c = gc then
      overtaken[gc] := 0;
      waited[gc] := 0;
    elsif due[gc] & class_spare(gc) < before[gc] then
      assert overtaken[gc] < OVERTAKE_LIMIT "starvation: good port overtaken too often";
      overtaken[gc] := overtaken[gc] + 1;
    end;
  end;
end;

-- START

startstate "reset"
begin
  for p: port_t do
    undefine req_queue[p];
    req_count[p] := 0;
    undefine rsp_queue[p];
    rsp_count[p] := 0;
    for c: class_t do
      owed[p][c] := 0;
      reserved[p][c] := 0;
    end;
  end;
  for i: id_t do
    good[i].state := G_IDLE;
    undefine good[i].cls;
  end;
  for i: bad_id_t do
    bad_busy[i] := false;
  end;
  bad_silent := false;
  for c: class_t do
    banked[c] := 0;
    grant_flight[c] := 0;
    overtaken[c] := 0;
    waited[c] := 0;
    view_spare[c] := 0;
  end;
  view_maint := 0;
  for t: tracker_t do
    trackers[t].state := TRK_FREE;
    undefine trackers[t].port;
    undefine trackers[t].cls;
    undefine trackers[t].id;
  end;
  rr_class := 0;
  for c: class_t do
    rr_port[c] := 0;
  end;
end;

-- GOOD PORT

ruleset i: id_t; c: class_t do
  rule "good port sends new request"
    good[i].state = G_IDLE & !good_holding(c)
  ==>
  begin
    push_request(GOOD, i, c, false);
    good[i].state := G_SENT;
    good[i].cls := c;
  end;
end;

ruleset i: id_t do
  rule "good port resends with a credit"
    good[i].state = G_WAIT_GRANT & banked[good[i].cls] > 0
  ==>
  begin
    banked[good[i].cls] := banked[good[i].cls] - 1;
    push_request(GOOD, i, good[i].cls, true);
    good[i].state := G_RESENT;
  end;
end;

-- A grant can overtake the RETRY it answers, because grants have no queue. The port
-- banks it per class and spends it on the next retried request of that class.
ruleset c: class_t do
  rule "good port takes grant"
    grant_flight[c] > 0
  ==>
  begin
    grant_flight[c] := grant_flight[c] - 1;
    banked[c] := banked[c] + 1;
  end;
end;

rule "good port takes response"
  rsp_count[GOOD] > 0
==>
var i: id_t;
begin
  i := rsp_queue[GOOD][0].id;
  switch rsp_queue[GOOD][0].kind
  case RSP_RETRY:
    assert good[i].state = G_RETRY_FLIGHT "unexpected RETRY at good port";
    good[i].state := G_WAIT_GRANT;
  case RSP_ERROR:
    error "ERROR at good port";
  case RSP_DONE:
    assert good[i].state = G_DONE_FLIGHT "unexpected response at good port";
    good[i].state := G_IDLE;
    undefine good[i].cls;
  end;
  pop_response(GOOD);
end;

-- BAD PORT

-- It sends credited or uncredited requests at will and ignores grants, so it resends
-- without a grant and leaves grants unused. Its grant pulses are not kept.
ruleset i: bad_id_t; c: BAD_FIRST_CLASS..BAD_LAST_CLASS; credited: boolean do
  rule "bad port sends"
    !bad_busy[i] & !bad_silent
  ==>
  begin
    push_request(BAD, i, c, credited);
    bad_busy[i] := true;
  end;
end;

-- After this the bad port sends nothing more, so the progress properties below must
-- hold without its help.
rule "bad port falls silent"
  !bad_silent
==>
begin
  bad_silent := true;
end;

rule "bad port takes response"
  rsp_count[BAD] > 0
==>
begin
  assert bad_busy[rsp_queue[BAD][0].id] "response for an idle ID";
  bad_busy[rsp_queue[BAD][0].id] := false;
  pop_response(BAD);
end;

-- SLICE CYCLE

procedure grant();
var p: port_t;
    c: class_t;
begin
  c := rr_class;
  if !class_eligible(c) then
    c := 1 - c;
  end;
  p := rr_port[c];
  if !eligible(p, c) then
    p := 1 - p;
  end;
  assert admissible(c) "grant takes a tracker that a reserve keeps";

  allocate(TRK_RESERVED, p, c, 0);
  owed[p][c] := owed[p][c] - 1;
  reserved[p][c] := reserved[p][c] + 1;
  if p = GOOD then
    grant_flight[c] := grant_flight[c] + 1;
  end;
  rr_class := 1 - c;
  rr_port[c] := 1 - p;
end;

-- Ingress reads the owed counts of the start of the cycle, so it misses the grant made
-- before it in the same cycle. A credited request carries its claim from the port.
procedure ingress(p: port_t; used: count_t; class_owed: boolean; saturated: boolean);
var head: request_t;
    found: boolean;
begin
  head := req_queue[p][0];
  pop_request(p);

  if head.credited then
    if head.claimed then
      found := false;
      for t: tracker_t do
        if !found & trackers[t].state = TRK_CLAIMED & trackers[t].port = p
           & trackers[t].cls = head.cls then
          trackers[t].state := TRK_BUSY;
          trackers[t].id := head.id;
          found := true;
        end;
      end;
      assert found "no claimed tracker";
      reserved[p][head.cls] := reserved[p][head.cls] - 1;
      if p = GOOD then
        assert good[head.id].state = G_RESENT "credited request not expected";
        good[head.id].state := G_ADMITTED;
      end;
    else
      if owed[p][head.cls] > 0 then
        owed[p][head.cls] := owed[p][head.cls] - 1;
      end;
      push_response(p, RSP_ERROR, head.id);
    end;

  elsif class_owed | !request_admissible(head.cls, used) then
    if !saturated then
      owed[p][head.cls] := owed[p][head.cls] + 1;
    else
      assert p != GOOD "owed count saturated for good port";
    end;
    push_response(p, RSP_RETRY, head.id);
    if p = GOOD then
      good[head.id].state := G_RETRY_FLIGHT;
    end;

  else
    assert admissible(head.cls) "admission takes a tracker that a reserve keeps";
    allocate(TRK_BUSY, p, head.cls, head.id);
    if p = GOOD then
      good[head.id].state := G_ADMITTED;
    end;
  end;
end;

-- One rule is one slice cycle: the grant, then either one request from ingress or one
-- maintenance step, because the two share one allocation port and a request that arrives
-- keeps the step out. Completions, time-outs and the ports act between cycles, and the
-- view of the next cycle misses them.
ruleset source: source_t; step: boolean do
  rule "slice cycle"
    (source = NO_PORT | req_count[source] > 0)
    & (!step | source = NO_PORT & step_admissible(0))
  ==>
  var start_free: count_t;
      start_flight: array [class_t] of count_t;
      due: array [class_t] of boolean;
      class_owed: boolean;
      saturated: boolean;
  begin
    for c: class_t do
      start_flight[c] := grant_flight[c];
      due[c] := good_due(c);
    end;
    start_free := free_count();
    if source != NO_PORT then
      class_owed := owed_in_class(req_queue[source][0].cls);
      saturated := owed[source][req_queue[source][0].cls] = OWED_MAX;
    end;

    if grant_pending() then
      grant();
    end;

    if source != NO_PORT then
      ingress(source, start_free - free_count(), class_owed, saturated);
    end;

    if step & step_admissible(start_free - free_count()) then
      assert maint_admissible() "maintenance takes a tracker that a reserve keeps";
      allocate(TRK_MAINT, GOOD, 0, 0);
    end;

    -- Waiting watch
    if WATCH_OVERTAKE & WATCH_WAIT then
      for c: class_t do
        if due[c] & grant_flight[c] = start_flight[c] then
          assert waited[c] < WAIT_LIMIT "starvation: good port waits too long for a due grant";
          waited[c] := waited[c] + 1;
        end;
      end;
    end;

    -- Views are cleared where nothing reads them, to keep the states apart only where
    -- they differ.
    for c: class_t do
      if LAGGED_VIEW then
        view_spare[c] := spare(free_count(), taken(1 - c), maint_count());
      else
        view_spare[c] := 0;
      end;
    end;
    if LAGGED_VIEW & MAINT_STEPS > 0 then
      view_maint := maint_spare(free_count(), taken(0), taken(1));
    else
      view_maint := 0;
    end;
  end;
end;

-- TRACKERS

ruleset t: tracker_t do
  rule "tracker completes"
    trackers[t].state = TRK_BUSY
  ==>
  begin
    push_response(trackers[t].port, RSP_DONE, trackers[t].id);
    if trackers[t].port = GOOD then
      assert good[trackers[t].id].state = G_ADMITTED "completion not expected";
      good[trackers[t].id].state := G_DONE_FLIGHT;
    end;
    trackers[t].state := TRK_FREE;
    undefine trackers[t].port;
    undefine trackers[t].cls;
    undefine trackers[t].id;
  end;

  rule "maintenance step ends"
    trackers[t].state = TRK_MAINT
  ==>
  begin
    trackers[t].state := TRK_FREE;
  end;

  -- The good port is assumed to spend a grant well within the time-out, so only the
  -- bad port's reservations expire, and only while no handshake has claimed them.
  rule "reservation times out"
    trackers[t].state = TRK_RESERVED & trackers[t].port = BAD
  ==>
  begin
    reserved[BAD][trackers[t].cls] := reserved[BAD][trackers[t].cls] - 1;
    trackers[t].state := TRK_FREE;
    undefine trackers[t].port;
    undefine trackers[t].cls;
  end;
end;

-- ACCOUNTING

function good_pending(c: class_t; s: good_state_t): depth_t;
var n: depth_t;
begin
  n := 0;
  for i: id_t do
    if good[i].state = s & good[i].cls = c then
      n := n + 1;
    end;
  end;
  return n;
end;

function in_class_state(s: tracker_state_t; p: port_t; c: class_t): count_t;
var n: count_t;
begin
  n := 0;
  for t: tracker_t do
    if trackers[t].state = s & trackers[t].port = p & trackers[t].cls = c then
      n := n + 1;
    end;
  end;
  return n;
end;

function reserved_trackers(p: port_t; c: class_t): count_t;
var n: count_t;
begin
  n := 0;
  for t: tracker_t do
    if (trackers[t].state = TRK_RESERVED | trackers[t].state = TRK_CLAIMED)
       & trackers[t].port = p & trackers[t].cls = c then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "reservations match reserved trackers"
  forall p: port_t do forall c: class_t do
    reserved[p][c] = reserved_trackers(p, c)
  end end;

invariant "good port owed plus reserved equals its retried requests"
  forall c: class_t do
    owed[GOOD][c] + reserved[GOOD][c]
      = good_pending(c, G_RETRY_FLIGHT) + good_pending(c, G_WAIT_GRANT)
        + good_pending(c, G_RESENT)
  end;

invariant "good port reservations are in flight, banked or being spent"
  forall c: class_t do
    reserved[GOOD][c] = grant_flight[c] + banked[c] + good_pending(c, G_RESENT)
  end;

function claimed_requests(p: port_t; c: class_t): count_t;
var n: count_t;
begin
  n := 0;
  for k: slot_t do
    if k < req_count[p] then
      if req_queue[p][k].credited & req_queue[p][k].claimed & req_queue[p][k].cls = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

invariant "claimed reservations match the claimed requests in flight"
  forall p: port_t do forall c: class_t do
    in_class_state(TRK_CLAIMED, p, c) = claimed_requests(p, c)
  end end;

invariant "reserves hold"
  free_count() >= shortfall(taken(0), CLASS_RESERVE) + shortfall(taken(1), CLASS_RESERVE)
                  + shortfall(maint_count(), MAINT_RESERVE);

-- PROGRESS

liveness "good port can drain"
  !CHECK_DRAIN | forall i: id_t do good[i].state = G_IDLE end;

liveness "credits and trackers come back"
  !CHECK_RETURN | forall t: tracker_t do trackers[t].state = TRK_FREE end
                  & forall p: port_t do forall c: class_t do owed[p][c] = 0 end end;
