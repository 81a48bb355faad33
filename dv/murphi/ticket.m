-- Ticket protocol model

const
  FLOWS: 1;
  TICKET_BITS: 3;
  TICKETS: 8;
  HALF: 4;
  ROB_ENTRIES: 2;
  ENGINES: 1;
  CHANNEL: 1;
  MODE_WRITES: 1;
  TIMEOUTS: 1;

type
  flow_t: scalarset(FLOWS);
  engine_t: scalarset(ENGINES);
  slot_t: scalarset(CHANNEL);
  ticket_t: 0..TICKETS-1;
  seq_t: 0..2*TICKETS-1;
  count_t: 0..ROB_ENTRIES;
  mode_t: enum {ORDERED, UNORDERED};
  status_t: enum {IDLE, ISSUED, DONE};
  verdict_t: enum {ACCEPT, DUPLICATE, LATE, OUT_OF_WINDOW, PASS};

  -- per flow state that the hardware keeps
  flow_rec: record
    next: ticket_t;
    serving: ticket_t;
    mode: mode_t;
    old_mode: mode_t;
    boundary: ticket_t;
    active: boolean;
    hold_valid: boolean;
    hold: ticket_t;
    hold_last: ticket_t;
  end;

  -- ordered ticket held in the reorder buffer
  rob_rec: record
    status: status_t;
    skip: boolean;
    data: seq_t;
  end;

  -- ghost record of a ticket's latest issue
  issue_rec: record
    seq: seq_t;
    timed_out: boolean;
  end;

  engine_rec: record
    busy: boolean;
    flow: flow_t;
    ticket: ticket_t;
    seq: seq_t;
    ordered: boolean;
    sent: boolean;
  end;

  -- a completion in flight, data is the issue sequence number
  message_rec: record
    used: boolean;
    flow: flow_t;
    ticket: ticket_t;
    skip: boolean;
    seq: seq_t;
    ordered: boolean;
  end;

var
  flows: array [flow_t] of flow_rec;
  rob: array [flow_t] of array [ticket_t] of rob_rec;
  rob_used: count_t;
  engines: array [engine_t] of engine_rec;
  channel: array [slot_t] of message_rec;

  -- ghost state for the checks
  epoch: array [flow_t] of boolean;
  issued: array [flow_t] of array [ticket_t] of issue_rec;
  expect: array [flow_t] of seq_t;

function distance(origin: ticket_t; target: ticket_t): ticket_t;
begin
  return (target + TICKETS - origin) % TICKETS;
end;

function sequence(f: flow_t; t: ticket_t): seq_t;
begin
  if epoch[f] then
    return t + TICKETS;
  else
    return t;
  end;
end;

-- end of the flow's ordered tickets, exclusive
function ordered_end(f: flow_t): ticket_t;
begin
  if flows[f].mode = ORDERED then
    return flows[f].next;
  elsif flows[f].active then
    return flows[f].boundary;
  else
    return flows[f].serving;
  end;
end;

function ticket_mode(f: flow_t; t: ticket_t): mode_t;
begin
  if flows[f].active & distance(flows[f].boundary, t) >= HALF then
    return flows[f].old_mode;
  else
    return flows[f].mode;
  end;
end;

function outstanding(f: flow_t; t: ticket_t): boolean;
begin
  return distance(flows[f].serving, t) < distance(flows[f].serving, ordered_end(f));
end;

function has_outstanding(f: flow_t): boolean;
begin
  return flows[f].serving != ordered_end(f);
end;

function entries_in_use(): count_t;
var n: 0..FLOWS*TICKETS;
begin
  n := 0;
  for f: flow_t do
    for t: ticket_t do
      if rob[f][t].status != IDLE then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function channel_free(): boolean;
begin
  return exists s: slot_t do !channel[s].used end;
end;

procedure send(e: engine_t; skip: boolean);
var placed: boolean;
begin
  placed := false;
  for s: slot_t do
    if !placed & !channel[s].used then
      channel[s].used := true;
      channel[s].flow := engines[e].flow;
      channel[s].ticket := engines[e].ticket;
      channel[s].skip := skip;
      channel[s].seq := engines[e].seq;
      channel[s].ordered := engines[e].ordered;
      placed := true;
    end;
  end;
  engines[e].sent := true;
end;

procedure free_engine(e: engine_t);
begin
  engines[e].busy := false;
  undefine engines[e].flow;
  undefine engines[e].ticket;
  undefine engines[e].seq;
  undefine engines[e].ordered;
  undefine engines[e].sent;
end;

procedure drop_message(s: slot_t);
begin
  channel[s].used := false;
  undefine channel[s].flow;
  undefine channel[s].ticket;
  undefine channel[s].skip;
  undefine channel[s].seq;
  undefine channel[s].ordered;
end;

procedure clear_rob(f: flow_t; t: ticket_t);
begin
  rob[f][t].status := IDLE;
  undefine rob[f][t].skip;
  undefine rob[f][t].data;
end;

-- a completion that the flow still waits for
function live(s: slot_t): boolean;
var f: flow_t;
    t: ticket_t;
begin
  f := channel[s].flow;
  t := channel[s].ticket;
  return channel[s].ordered
         & !isundefined(issued[f][t].seq)
         & issued[f][t].seq = channel[s].seq
         & outstanding(f, t)
         & rob[f][t].status = ISSUED;
end;

-- Engines return every completion of a ticket, duplicates included, before
-- their flow issues half the ticket space past it. A request waits for that
-- instead of the model dropping what is still in flight.
function returned(f: flow_t; t: ticket_t): boolean;
begin
  return !(exists s: slot_t do channel[s].used & channel[s].flow = f & channel[s].ticket = t end)
         & !(exists e: engine_t do engines[e].busy & engines[e].flow = f & engines[e].ticket = t end);
end;

-- Expire late completions of the flow once the engine lifetime has passed
procedure expire_late(f: flow_t);
begin
  for s: slot_t do
    if channel[s].used & channel[s].flow = f & !live(s) then
      drop_message(s);
    end;
  end;
  for e: engine_t do
    if engines[e].busy & engines[e].flow = f & engines[e].ordered then
      if !outstanding(f, engines[e].ticket) | rob[f][engines[e].ticket].status != ISSUED then
        free_engine(e);
      end;
    end;
  end;
  for t: ticket_t do
    if !outstanding(f, t) then
      undefine issued[f][t];
    end;
  end;
end;

-- Hardware verdict on a completion
function classify(f: flow_t; t: ticket_t): verdict_t;
begin
  if flows[f].hold_valid & distance(flows[f].hold, t) <= distance(flows[f].hold, flows[f].hold_last) then
    return LATE;
  elsif ticket_mode(f, t) = UNORDERED then
    return PASS;
  elsif outstanding(f, t) then
    if rob[f][t].status = DONE then
      return DUPLICATE;
    else
      return ACCEPT;
    end;
  elsif distance(t, flows[f].serving) >= 1 & distance(t, flows[f].serving) <= HALF then
    return LATE;
  else
    return OUT_OF_WINDOW;
  end;
end;

startstate
begin
  for f: flow_t do
    flows[f].next := 0;
    flows[f].serving := 0;
    flows[f].mode := ORDERED;
    flows[f].old_mode := ORDERED;
    undefine flows[f].boundary;
    flows[f].active := false;
    flows[f].hold_valid := false;
    undefine flows[f].hold;
    undefine flows[f].hold_last;
    epoch[f] := false;
    expect[f] := 0;
    for t: ticket_t do
      clear_rob(f, t);
      undefine issued[f][t];
    end;
  end;
  rob_used := 0;
  for e: engine_t do
    free_engine(e);
  end;
  for s: slot_t do
    drop_message(s);
  end;
end;

-- Ticket issue
ruleset f: flow_t; e: engine_t do
  rule "issue"
    !engines[e].busy
    & !(flows[f].hold_valid & flows[f].hold = flows[f].next)
    & !(flows[f].mode = ORDERED & rob_used = ROB_ENTRIES)
    & returned(f, (flows[f].next + HALF) % TICKETS)
    & !(flows[f].active & distance(flows[f].boundary, flows[f].next) = HALF
        & flows[f].old_mode = ORDERED & has_outstanding(f))
  ==>
  var t: ticket_t;
  begin
    t := flows[f].next;

    -- retire the boundary half the ticket space past it
    if flows[f].active & distance(flows[f].boundary, t) = HALF then
      flows[f].active := false;
      flows[f].old_mode := flows[f].mode;
      undefine flows[f].boundary;
    end;

    -- reserve the ordered entry
    if flows[f].mode = ORDERED then
      assert rob[f][t].status = IDLE "issue reuses a busy ticket";
      rob[f][t].status := ISSUED;
      rob_used := rob_used + 1;
    end;

    -- hand the packet to an engine
    if flows[f].mode = ORDERED then
      issued[f][t].seq := sequence(f, t);
      issued[f][t].timed_out := false;
    else
      undefine issued[f][t];
    end;
    engines[e].busy := true;
    engines[e].flow := f;
    engines[e].ticket := t;
    engines[e].seq := sequence(f, t);
    engines[e].ordered := flows[f].mode = ORDERED;
    engines[e].sent := false;

    -- advance the counter
    flows[f].next := (t + 1) % TICKETS;
    if t = TICKETS - 1 then
      epoch[f] := !epoch[f];
    end;
  end;
end;

-- Engine actions
ruleset e: engine_t do
  rule "complete"
    engines[e].busy & channel_free()
  ==>
  begin
    send(e, false);
    free_engine(e);
  end;

  rule "engine skip"
    engines[e].busy & channel_free()
  ==>
  begin
    send(e, true);
    free_engine(e);
  end;

  rule "duplicate"
    engines[e].busy & !engines[e].sent & channel_free()
  ==>
  begin
    send(e, false);
  end;

  rule "engine dies"
    TIMEOUTS = 1 & engines[e].busy
  ==>
  begin
    free_engine(e);
  end;
end;

-- Completion arrives
ruleset s: slot_t do
  rule "deliver"
    channel[s].used
  ==>
  var f: flow_t;
      t: ticket_t;
      verdict: verdict_t;
      current: boolean;
  begin
    f := channel[s].flow;
    t := channel[s].ticket;
    verdict := classify(f, t);
    current := !isundefined(issued[f][t].seq) & issued[f][t].seq = channel[s].seq;

    -- check the route against the ticket's own mode
    if channel[s].ordered then
      assert verdict != PASS "ordered completion passed unordered";
    else
      assert verdict = PASS "unordered completion dropped or held";
    end;
    if channel[s].ordered & current & rob[f][t].status = ISSUED then
      assert verdict = ACCEPT "completion of an outstanding ticket rejected";
    end;
    if verdict = ACCEPT then
      assert current "stale completion accepted for a reissued ticket";
    end;

    -- act on the verdict
    if verdict = ACCEPT then
      rob[f][t].status := DONE;
      rob[f][t].skip := channel[s].skip;
      if !channel[s].skip then
        rob[f][t].data := channel[s].seq;
      end;
    end;
    drop_message(s);
  end;
end;

-- In-order release
ruleset f: flow_t do
  rule "release"
    has_outstanding(f) & rob[f][flows[f].serving].status = DONE
  ==>
  var t: ticket_t;
  begin
    t := flows[f].serving;

    -- check order and data
    assert issued[f][t].seq = expect[f] "release out of ticket order";
    if !rob[f][t].skip then
      assert rob[f][t].data = issued[f][t].seq "released descriptor is not the ticket's own";
    end;

    -- free the entry and serve the next ticket
    clear_rob(f, t);
    if !issued[f][t].timed_out then
      undefine issued[f][t];
    end;
    rob_used := rob_used - 1;
    flows[f].serving := (t + 1) % TICKETS;
    expect[f] := (expect[f] + 1) % (2 * TICKETS);
  end;
end;

-- Timeout of a stuck head
ruleset f: flow_t do
  rule "timeout"
    TIMEOUTS = 1 & has_outstanding(f) & rob[f][flows[f].serving].status = ISSUED
  ==>
  var t: ticket_t;
  begin
    t := flows[f].serving;
    rob[f][t].status := DONE;
    rob[f][t].skip := true;
    issued[f][t].timed_out := true;
    if !flows[f].hold_valid then
      flows[f].hold_valid := true;
      flows[f].hold := t;
    end;
    flows[f].hold_last := t;
  end;

  -- engine lifetime passes for the held ticket
  rule "lifetime"
    flows[f].hold_valid
  ==>
  begin
    expire_late(f);
    flows[f].hold_valid := false;
    undefine flows[f].hold;
    undefine flows[f].hold_last;
  end;
end;

-- Mode write
ruleset f: flow_t; m: mode_t do
  rule "mode write"
    MODE_WRITES = 1 & m != flows[f].mode
  ==>
  begin
    -- refuse while the previous boundary or a hold is active
    if !flows[f].active & !flows[f].hold_valid then
      flows[f].old_mode := flows[f].mode;
      flows[f].mode := m;
      flows[f].boundary := flows[f].next;
      flows[f].active := true;
      if m = ORDERED then
        flows[f].serving := flows[f].next;
        expect[f] := sequence(f, flows[f].next);
      end;
    end;
  end;
end;

-- Checks
invariant "reorder buffer count"
  rob_used = entries_in_use();

invariant "entries only for outstanding tickets"
  forall f: flow_t do forall t: ticket_t do
    rob[f][t].status != IDLE -> outstanding(f, t)
  end end;

invariant "outstanding tickets hold entries"
  forall f: flow_t do forall t: ticket_t do
    outstanding(f, t) -> rob[f][t].status != IDLE
  end end;

liveness "every ordered ticket drains"
  rob_used = 0;
