-- Release pipeline model

const
  FLOWS: 2;
  TICKETS: 4;
  ROB_ENTRIES: 2;
  ENGINES: 2;
  CHANNEL: 1;

type
  flow_t: 0..FLOWS-1;
  entry_t: 0..ROB_ENTRIES-1;
  engine_t: scalarset(ENGINES);
  slot_t: scalarset(CHANNEL);
  ticket_t: 0..TICKETS-1;
  seq_t: 0..TICKETS-1;
  count_t: 0..ROB_ENTRIES;

  entry_rec: record
    valid: boolean;
    flow: flow_t;
    ticket: ticket_t;
    complete: boolean;
    head: boolean;
    skip: boolean;
    link_valid: boolean;
    link: entry_t;
    data: seq_t;
    -- ghost
    seq: seq_t;
    engine_data: boolean;
  end;

  flow_rec: record
    next: ticket_t;
    serving: ticket_t;
    last: entry_t;
  end;

  -- issue stage 2, allocation and link
  issue_rec: record
    valid: boolean;
    flow: flow_t;
    ticket: ticket_t;
    entry: entry_t;
    pred: entry_t;
    seq: seq_t;
  end;

  completion_rec: record
    valid: boolean;
    flow: flow_t;
    ticket: ticket_t;
    skip: boolean;
    seq: seq_t;
    hit: boolean;
    entry: entry_t;
  end;

  engine_rec: record
    busy: boolean;
    flow: flow_t;
    ticket: ticket_t;
    seq: seq_t;
    sent: boolean;
  end;

  message_rec: record
    used: boolean;
    flow: flow_t;
    ticket: ticket_t;
    skip: boolean;
    seq: seq_t;
  end;

var
  rob: array [entry_t] of entry_rec;
  flows: array [flow_t] of flow_rec;
  stage2: issue_rec;
  tag_stage: completion_rec;
  order_stage: completion_rec;
  ready: array [entry_t] of entry_t;
  ready_count: count_t;
  engines: array [engine_t] of engine_rec;
  channel: array [slot_t] of message_rec;

  -- ghost state for the checks
  expect: array [flow_t] of seq_t;

function distance(origin: ticket_t; target: ticket_t): ticket_t;
begin
  return (target + TICKETS - origin) % TICKETS;
end;

function releasable(e: entry_t): boolean;
begin
  return rob[e].valid & rob[e].head & rob[e].complete;
end;

function listed(e: entry_t): boolean;
begin
  return exists k: entry_t do k < ready_count & ready[k] = e end;
end;

procedure append_ready(e: entry_t);
begin
  assert ready_count < ROB_ENTRIES "ready list overflow";
  ready[ready_count] := e;
  ready_count := ready_count + 1;
end;

procedure pop_ready();
begin
  for k: entry_t do
    if k + 1 < ready_count then
      ready[k] := ready[k + 1];
    end;
  end;
  ready_count := ready_count - 1;
  undefine ready[ready_count];
end;

-- entry that the next allocation takes
function free_entry_exists(): boolean;
begin
  return exists e: entry_t do !rob[e].valid & !(stage2.valid & stage2.entry = e) end;
end;

function lowest_free(): entry_t;
var found: entry_t;
begin
  for e: entry_t do
    if isundefined(found) & !rob[e].valid & !(stage2.valid & stage2.entry = e) then
      found := e;
    end;
  end;
  return found;
end;

function outstanding_count(f: flow_t): 0..TICKETS;
begin
  return distance(flows[f].serving, flows[f].next);
end;

function engines_busy(): 0..ENGINES;
var n: 0..ENGINES;
begin
  n := 0;
  for g: engine_t do
    if engines[g].busy then
      n := n + 1;
    end;
  end;
  return n;
end;

function channel_free(): boolean;
begin
  return exists s: slot_t do !channel[s].used end;
end;

procedure clear_entry(e: entry_t);
begin
  rob[e].valid := false;
  undefine rob[e].flow;
  undefine rob[e].ticket;
  undefine rob[e].complete;
  undefine rob[e].head;
  undefine rob[e].skip;
  undefine rob[e].link_valid;
  undefine rob[e].link;
  undefine rob[e].data;
  undefine rob[e].seq;
  undefine rob[e].engine_data;
end;

procedure free_engine(e: engine_t);
begin
  engines[e].busy := false;
  undefine engines[e].flow;
  undefine engines[e].ticket;
  undefine engines[e].seq;
  undefine engines[e].sent;
end;

procedure drop_message(s: slot_t);
begin
  channel[s].used := false;
  undefine channel[s].flow;
  undefine channel[s].ticket;
  undefine channel[s].skip;
  undefine channel[s].seq;
end;

procedure clear_completion(var c: completion_rec);
begin
  c.valid := false;
  undefine c.flow;
  undefine c.ticket;
  undefine c.skip;
  undefine c.seq;
  undefine c.hit;
  undefine c.entry;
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
      placed := true;
    end;
  end;
  engines[e].sent := true;
end;

-- Engines answer within their lifetime, which ends before the flow comes
-- round to the same ticket number, so whatever is left of the earlier issue of
-- a ticket is gone when it is issued again.
procedure expire_earlier(f: flow_t; t: ticket_t);
begin
  for s: slot_t do
    if channel[s].used & channel[s].flow = f & channel[s].ticket = t then
      drop_message(s);
    end;
  end;
  for e: engine_t do
    if engines[e].busy & engines[e].flow = f & engines[e].ticket = t then
      free_engine(e);
    end;
  end;
end;

startstate
begin
  for e: entry_t do
    clear_entry(e);
  end;
  for f: flow_t do
    flows[f].next := 0;
    flows[f].serving := 0;
    undefine flows[f].last;
    expect[f] := 0;
  end;
  stage2.valid := false;
  undefine stage2.flow;
  undefine stage2.ticket;
  undefine stage2.entry;
  undefine stage2.pred;
  undefine stage2.seq;
  clear_completion(tag_stage);
  clear_completion(order_stage);
  for k: entry_t do
    undefine ready[k];
  end;
  ready_count := 0;
  for e: engine_t do
    free_engine(e);
  end;
  for s: slot_t do
    drop_message(s);
  end;
end;

-- One clock cycle. The request and the free entry it takes, the completion
-- taken from the engines, the entry that the timeout encoder offers and
-- whether a new head has expired are the free inputs.
ruleset ask: boolean; request: flow_t;
        take: boolean; input: slot_t;
        arm: boolean; offer: entry_t;
        expired: boolean do
  rule "cycle"
    (ask | request = 0) & (arm | offer = 0)
    & (!ask | (free_entry_exists() & engines_busy() + (stage2.valid ? 1 : 0) < ENGINES))
    & (!take | channel[input].used)
    & (!arm | (rob[offer].valid & rob[offer].head & !rob[offer].complete))
  ==>
  var alloc: entry_t;
      any_release: boolean;
      head_done: boolean;
      released: entry_t;
      successor_valid: boolean;
      successor: entry_t;
      accept: boolean;
      timeout_fire: boolean;
      pred_live: boolean;
      handed: boolean;
      f: flow_t;
      t: ticket_t;
      e: entry_t;
      next_tag: completion_rec;
      next_stage2: issue_rec;
  begin
    -- Pick the free entry from the valid bits at the clock edge. An entry that
    -- is released in this cycle is handed out from the next cycle on, which
    -- keeps a completion that matched it in the tag stage from reaching the
    -- entry's next ticket.
    if ask then
      alloc := lowest_free();
    end;

    -- Match the tag against the entries as they stand at the clock edge
    clear_completion(next_tag);
    if take then
      next_tag.valid := true;
      next_tag.flow := channel[input].flow;
      next_tag.ticket := channel[input].ticket;
      next_tag.skip := channel[input].skip;
      next_tag.seq := channel[input].seq;
      next_tag.hit := false;
      for k: entry_t do
        if rob[k].valid & rob[k].flow = channel[input].flow & rob[k].ticket = channel[input].ticket then
          next_tag.hit := true;
          next_tag.entry := k;
        end;
      end;
      drop_message(input);
    end;

    -- Take the release from the front of the ready list
    any_release := ready_count > 0;
    if any_release then
      released := ready[0];
      assert releasable(released) "ready list holds an entry that cannot leave";
      successor_valid := rob[released].link_valid;
      if successor_valid then
        successor := rob[released].link;
      end;
    else
      successor_valid := false;
    end;

    -- Classify the completion at the ordering stage
    accept := false;
    if order_stage.valid then
      if order_stage.hit & rob[order_stage.entry].valid then
        if !rob[order_stage.entry].complete then
          accept := true;
        end;
      end;
    end;

    -- Fire the offered timeout unless a completion in the same cycle wins
    timeout_fire := arm & !(accept & order_stage.entry = offer);

    -- Link behind the newest entry unless it is gone or leaving now
    pred_live := false;
    if stage2.valid & !isundefined(stage2.pred) then
      pred_live := rob[stage2.pred].valid & rob[stage2.pred].flow = stage2.flow
                   & !(any_release & released = stage2.pred);
    end;

    -- Apply the completion
    head_done := false;
    if accept then
      e := order_stage.entry;
      head_done := rob[e].head;
      assert rob[e].flow = order_stage.flow & rob[e].ticket = order_stage.ticket
        "completion accepted on another ticket's entry";
      assert rob[e].seq = order_stage.seq "stale completion accepted";
      rob[e].complete := true;
      rob[e].skip := order_stage.skip;
      if !order_stage.skip then
        rob[e].data := order_stage.seq;
        rob[e].engine_data := true;
      end;
    end;

    -- Apply the timeout
    if timeout_fire then
      rob[offer].complete := true;
      rob[offer].skip := true;
    end;

    -- Append heads completed in this cycle behind the waiting ones
    if any_release then
      pop_ready();
    end;
    if head_done then
      append_ready(order_stage.entry);
    end;
    if timeout_fire then
      append_ready(offer);
    end;

    -- Release one entry
    if any_release then
      f := rob[released].flow;
      t := rob[released].ticket;
      assert rob[released].seq = expect[f] "release out of ticket order";
      assert t = flows[f].serving "release of a ticket that is not served";
      if rob[released].skip then
        assert !rob[released].engine_data "completed descriptor released as a skip";
      else
        assert rob[released].data = rob[released].seq "released descriptor is not the ticket's own";
      end;
      expect[f] := (expect[f] + 1) % TICKETS;
      flows[f].serving := (t + 1) % TICKETS;
      if successor_valid then
        assert rob[successor].valid & rob[successor].flow = f "link to a foreign entry";
        rob[successor].head := true;
        if expired & !rob[successor].complete & !(accept & order_stage.entry = successor) then
          rob[successor].complete := true;
          rob[successor].skip := true;
        end;
        if rob[successor].complete then
          append_ready(successor);
        end;
      end;
      if flows[f].last = released then
        undefine flows[f].last;
      end;
      clear_entry(released);
    end;

    -- Allocate the entry of the issue in stage 2
    if stage2.valid then
      e := stage2.entry;
      assert !rob[e].valid "allocation of a busy entry";
      rob[e].valid := true;
      rob[e].flow := stage2.flow;
      rob[e].ticket := stage2.ticket;
      rob[e].complete := false;
      rob[e].head := !pred_live;
      rob[e].skip := false;
      rob[e].link_valid := false;
      rob[e].seq := stage2.seq;
      rob[e].engine_data := false;
      if pred_live then
        rob[stage2.pred].link_valid := true;
        rob[stage2.pred].link := e;
      end;

      -- hand the ticket to an engine
      expire_earlier(stage2.flow, stage2.ticket);
      handed := false;
      for g: engine_t do
        if !engines[g].busy & !handed then
          engines[g].busy := true;
          engines[g].flow := stage2.flow;
          engines[g].ticket := stage2.ticket;
          engines[g].seq := stage2.seq;
          engines[g].sent := false;
          handed := true;
        end;
      end;
    end;

    -- Issue stage 1 reads the flow record and picks the free entry
    next_stage2.valid := false;
    if ask then
      f := request;
      t := flows[f].next;
      next_stage2.valid := true;
      next_stage2.flow := f;
      next_stage2.ticket := t;
      next_stage2.entry := alloc;
      if isundefined(flows[f].last) then
        undefine next_stage2.pred;
      else
        next_stage2.pred := flows[f].last;
      end;
      next_stage2.seq := t;
      flows[f].last := next_stage2.entry;
      flows[f].next := (t + 1) % TICKETS;
    end;

    -- Advance the pipeline registers
    order_stage := tag_stage;
    tag_stage := next_tag;
    if next_stage2.valid then
      stage2 := next_stage2;
    else
      stage2.valid := false;
      undefine stage2.flow;
      undefine stage2.ticket;
      undefine stage2.entry;
      undefine stage2.pred;
      undefine stage2.seq;
    end;
  end;
end;

-- Engine actions
ruleset g: engine_t do
  rule "complete"
    engines[g].busy & channel_free()
  ==>
  begin
    send(g, false);
    free_engine(g);
  end;

  rule "engine dies"
    engines[g].busy
  ==>
  begin
    free_engine(g);
  end;
end;

-- Ownership
invariant "one entry per ticket"
  forall a: entry_t do forall b: entry_t do
    (a != b & rob[a].valid & rob[b].valid) -> !(rob[a].flow = rob[b].flow & rob[a].ticket = rob[b].ticket)
  end end;

invariant "entries hold outstanding tickets"
  forall e: entry_t do
    rob[e].valid -> distance(flows[rob[e].flow].serving, rob[e].ticket) < outstanding_count(rob[e].flow)
  end;

invariant "head is the served ticket"
  forall e: entry_t do
    (rob[e].valid & rob[e].head) -> rob[e].ticket = flows[rob[e].flow].serving
  end;

invariant "links follow ticket order"
  forall e: entry_t do
    (rob[e].valid & rob[e].link_valid)
      -> (rob[rob[e].link].valid & rob[rob[e].link].flow = rob[e].flow
          & rob[rob[e].link].ticket = (rob[e].ticket + 1) % TICKETS & !rob[rob[e].link].head)
  end;

invariant "served ticket has a head"
  forall e: entry_t do
    (rob[e].valid & rob[e].ticket = flows[rob[e].flow].serving) -> rob[e].head
  end;

-- Progress. An incomplete head can always be skipped by the timeout and a
-- complete one waits in the ready list, which loses one entry every cycle, so
-- these keep every entry reachable.
invariant "waiting entries are linked"
  forall e: entry_t do
    (rob[e].valid & !rob[e].head)
      -> exists p: entry_t do rob[p].valid & rob[p].link_valid & rob[p].link = e end
  end;

invariant "ready list holds the releasable entries"
  forall e: entry_t do releasable(e) = listed(e) end;

invariant "ready list has no repeats"
  forall a: entry_t do forall b: entry_t do
    (a < b & b < ready_count) -> ready[a] != ready[b]
  end end;
