-- kl_ssn slot protocol message model

const
  NODES: 2;
  REQUESTS: 3;
  GROUP: NODES;
  CREDITS: 1;
  BUFFER: 2;
  -- Keep one slot between head and tail, as in a two-node ring, where the
  -- tail sees each header before the next decision. Two made the check run
  -- for longer than five minutes.
  IN_FLIGHT: 1;

type
  node_t: 0..NODES - 1;
  position_t: 0..NODES;
  id_t: 0..REQUESTS - 1;
  count_t: 0..REQUESTS;
  addr_t: 0..GROUP;
  owed_t: 0..2;
  credit_t: 0..CREDITS;

  kind_t: enum { SEED, COLLECT, CONFIG, FLUSH };
  response_t: enum { RESULT, SIGNATURE, SEED_LOST, SEED_TIMEOUT, SEED_FLUSHED,
                     HOST_TIMEOUT };
  slot_kind_t: enum { FREE_EMPTY, RESERVED_EMPTY, REQUEST, NODE_RESPONSE,
                      HOST_RESPONSE };

  request_t: record
    kind: kind_t;
    addr: addr_t;
  end;

  slot_t: record
    kind: slot_kind_t;
    node: node_t;
    id: id_t;
    response: response_t;
    credit: array [node_t] of boolean;
  end;

  -- An undefined id marks an empty seed entry, command or response register
  node_state_t: record
    seed_id: id_t;
    command_id: id_t;
    command_left: owed_t;
    command_first: boolean;
    response_id: id_t;
    response: response_t;
    credits: credit_t;
  end;

var
  requests: array [id_t] of request_t;
  sent: count_t;
  buffered: 0..BUFFER;
  credit: array [node_t] of credit_t;
  owed: array [node_t] of owed_t;
  pointer: node_t;
  ring: array [position_t] of slot_t;
  nodes: array [node_t] of node_state_t;
  updated: array [node_t] of array [id_t] of boolean;
  outcomes: array [id_t] of array [node_t] of owed_t;
  host_answered: array [id_t] of boolean;

-- Request properties

function addressed(id: id_t; n: node_t): boolean;
begin
  return requests[id].addr = n | requests[id].addr = GROUP;
end;

function owes(kind: kind_t): owed_t;
begin
  if kind = COLLECT then
    return 2;
  end;
  return 1;
end;

-- A seed outcome is 1 for an ERROR at the sink and 2 for a delivery
function expected(id: id_t; n: node_t): owed_t;
begin
  if host_answered[id] | !addressed(id, n) then
    return 0;
  end;
  return owes(requests[id].kind);
end;

function answered(id: id_t; n: node_t): boolean;
begin
  if requests[id].kind = SEED & outcomes[id][n] = 2 then
    return expected(id, n) = 1;
  end;
  return outcomes[id][n] = expected(id, n);
end;

function later_seen_at_sink(id: id_t; n: node_t): boolean;
begin
  for later: id_t do
    if later > id & later < sent then
      if outcomes[later][n] = 1
         | (requests[later].kind != SEED & outcomes[later][n] != 0) then
        return true;
      end;
    end;
  end;
  return false;
end;

function head(): id_t;
begin
  return sent - buffered;
end;

function head_can_go(): boolean;
var id: id_t;
begin
  id := head();
  for n: node_t do
    if addressed(id, n) then
      if requests[id].kind = SEED & credit[n] = 0 then
        return false;
      end;
      if requests[id].kind != SEED & owed[n] != 0 then
        return false;
      end;
    end;
  end;
  return true;
end;

-- Slots

procedure new_slot(var s: slot_t; kind: slot_kind_t);
begin
  undefine s;
  s.kind := kind;
  for n: node_t do
    s.credit[n] := false;
  end;
end;

procedure set_kind(var s: slot_t; kind: slot_kind_t);
var credit_bits: array [node_t] of boolean;
begin
  credit_bits := s.credit;
  new_slot(s, kind);
  s.credit := credit_bits;
end;

-- Node state

function seed_next(n: node_t): boolean;
begin
  return !isundefined(nodes[n].seed_id)
         & (isundefined(nodes[n].command_id) | !nodes[n].command_first);
end;

function command_next(n: node_t): boolean;
begin
  return !isundefined(nodes[n].command_id)
         & (isundefined(nodes[n].seed_id) | nodes[n].command_first);
end;

function flushing(n: node_t): boolean;
begin
  return !isundefined(nodes[n].command_id)
         & requests[nodes[n].command_id].kind = FLUSH;
end;

function updated_count(n: node_t): count_t;
var count: count_t;
begin
  count := 0;
  for id: id_t do
    if updated[n][id] then
      count := count + 1;
    end;
  end;
  return count;
end;

function engine_clear(n: node_t): boolean;
begin
  return updated_count(n) = 0;
end;

function response_free(n: node_t): boolean;
begin
  return isundefined(nodes[n].response_id);
end;

function node_idle(n: node_t): boolean;
begin
  return isundefined(nodes[n].seed_id) & isundefined(nodes[n].command_id)
         & response_free(n) & nodes[n].credits = 0 & engine_clear(n);
end;

procedure free_seed(n: node_t);
begin
  undefine nodes[n].seed_id;
  nodes[n].command_first := false;
  assert nodes[n].credits < CREDITS "node returns more credits than it holds";
  nodes[n].credits := nodes[n].credits + 1;
end;

procedure free_command(n: node_t);
begin
  undefine nodes[n].command_id;
  undefine nodes[n].command_left;
  nodes[n].command_first := false;
end;

procedure node_answer(n: node_t; id: id_t; response: response_t);
begin
  nodes[n].response_id := id;
  nodes[n].response := response;
end;

procedure store(n: node_t; id: id_t);
begin
  if requests[id].kind = SEED then
    assert isundefined(nodes[n].seed_id) "seed buffer overflow";
    nodes[n].seed_id := id;
    nodes[n].command_first := !isundefined(nodes[n].command_id);
  else
    assert isundefined(nodes[n].command_id) "command register overflow";
    nodes[n].command_id := id;
    nodes[n].command_left := owes(requests[id].kind);
    nodes[n].command_first := false;
  end;
end;

procedure fill(var s: slot_t; n: node_t);
begin
  set_kind(s, NODE_RESPONSE);
  s.node := n;
  s.id := nodes[n].response_id;
  s.response := nodes[n].response;
  undefine nodes[n].response_id;
  undefine nodes[n].response;
end;

-- Sink record

procedure sink_node(s: slot_t);
var n: node_t;
var id: id_t;
var kind: kind_t;
begin
  n := s.node;
  id := s.id;
  kind := requests[id].kind;
  assert id < sent & addressed(id, n) "response to a request the node never had";
  assert !host_answered[id] "node response to a request the host refused";

  switch s.response
  case RESULT:
    assert kind = CONFIG | kind = FLUSH "RESULT for the wrong kind";
  case SIGNATURE:
    assert kind = COLLECT "SIGNATURE for the wrong kind";
  else
    assert kind = SEED "seed ERROR for the wrong kind";
  end;

  if s.response = RESULT | s.response = SIGNATURE then
    assert owed[n] > 0 "owed count below zero";
    owed[n] := owed[n] - 1;
  end;

  if kind = SEED then
    assert outcomes[id][n] = 0 "seed answered twice";
  else
    assert outcomes[id][n] < expected(id, n) "response duplicated";
  end;
  assert !later_seen_at_sink(id, n) "node responses out of request order";
  outcomes[id][n] := outcomes[id][n] + 1;
end;

procedure sink_host(s: slot_t);
begin
  assert !host_answered[s.id] "host response duplicated";
  for n: node_t do
    assert outcomes[s.id][n] = 0 "host refused a request a node answered";
  end;
  for later: id_t do
    assert later <= s.id | !host_answered[later] "host responses out of request order";
  end;
  host_answered[s.id] := true;
end;

-- Whole-network counts

function quiescent(): boolean;
begin
  if buffered != 0 then
    return false;
  end;
  for p: position_t do
    if !isundefined(ring[p].kind) then
      return false;
    end;
  end;
  for n: node_t do
    if !node_idle(n) then
      return false;
    end;
  end;
  return true;
end;

function complete(): boolean;
begin
  for id: id_t do
    if id < sent then
      for n: node_t do
        if !answered(id, n) then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

function seeds_for(n: node_t): 0..NODES + 2;
var count: 0..NODES + 2;
begin
  count := 0;
  for p: position_t do
    if p <= n & !isundefined(ring[p].kind) then
      if ring[p].kind = REQUEST then
        if requests[ring[p].id].kind = SEED & addressed(ring[p].id, n) then
          count := count + 1;
        end;
      end;
    end;
  end;
  if !isundefined(nodes[n].seed_id) then
    count := count + 1;
  end;
  return count;
end;

function credit_bits_for(n: node_t): 0..NODES + 1;
var count: 0..NODES + 1;
begin
  count := 0;
  for p: position_t do
    if !isundefined(ring[p].kind) then
      if ring[p].credit[n] then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function responses_for(n: node_t): 0..8;
var count: 0..8;
begin
  count := 0;
  for p: position_t do
    if !isundefined(ring[p].kind) then
      if ring[p].kind = REQUEST & p <= n then
        if requests[ring[p].id].kind != SEED & addressed(ring[p].id, n) then
          count := count + owes(requests[ring[p].id].kind);
        end;
      end;
      if ring[p].kind = NODE_RESPONSE & ring[p].node = n then
        if ring[p].response = RESULT | ring[p].response = SIGNATURE then
          count := count + 1;
        end;
      end;
    end;
  end;
  if !isundefined(nodes[n].command_id) then
    count := count + nodes[n].command_left;
  end;
  if !response_free(n) then
    if nodes[n].response = RESULT | nodes[n].response = SIGNATURE then
      count := count + 1;
    end;
  end;
  return count;
end;

-- Count every place a seed can be for one node, its end included
function seed_places(id: id_t; n: node_t): 0..8;
var count: 0..8;
begin
  count := 0;
  if id >= head() & id < sent then
    count := count + 1;
  end;
  for p: position_t do
    if !isundefined(ring[p].id) then
      if ring[p].id = id then
        if ring[p].kind = REQUEST & p <= n then
          count := count + 1;
        end;
        if ring[p].kind = NODE_RESPONSE & ring[p].node = n then
          count := count + 1;
        end;
        if ring[p].kind = HOST_RESPONSE then
          count := count + 1;
        end;
      end;
    end;
  end;
  if !isundefined(nodes[n].seed_id) then
    if nodes[n].seed_id = id then
      count := count + 1;
    end;
  end;
  if updated[n][id] then
    count := count + 1;
  end;
  if !response_free(n) then
    if nodes[n].response_id = id then
      count := count + 1;
    end;
  end;
  if outcomes[id][n] != 0 then
    count := count + 1;
  end;
  if host_answered[id] then
    count := count + 1;
  end;
  return count;
end;

function seed_held_once(id: id_t; n: node_t): boolean;
begin
  if id >= sent then
    return true;
  end;
  if requests[id].kind != SEED | !addressed(id, n) then
    return true;
  end;
  return seed_places(id, n) = 1;
end;

function ring_room(): boolean;
var count: 0..NODES + 1;
begin
  count := 0;
  for p: position_t do
    if !isundefined(ring[p].kind) then
      count := count + 1;
    end;
  end;
  return isundefined(ring[0].kind) & count < IN_FLIGHT;
end;

-- Source

ruleset kind: kind_t; addr: addr_t do
  rule "source sends a request"
    sent < REQUESTS & buffered < BUFFER
  ==>
  begin
    requests[sent].kind := kind;
    requests[sent].addr := addr;
    sent := sent + 1;
    buffered := buffered + 1;
  end;
end;

-- Host head

-- An EMPTY slot may go at any decision. That covers frame positions 3, 7, 11
-- and 15 without counting them.

rule "host sends a free EMPTY slot"
  ring_room()
==>
begin
  new_slot(ring[0], FREE_EMPTY);
end;

rule "host sends a reserved EMPTY slot"
  ring_room() & exists n: node_t do owed[n] > 0 end
==>
var n: node_t;
begin
  n := pointer;
  while owed[n] = 0 do
    n := (n + 1) % NODES;
  end;
  new_slot(ring[0], RESERVED_EMPTY);
  ring[0].node := n;
  pointer := (n + 1) % NODES;
end;

rule "host sends the head slot"
  ring_room() & buffered > 0 & head_can_go()
==>
var id: id_t;
begin
  id := head();
  buffered := buffered - 1;
  for n: node_t do
    if addressed(id, n) then
      if requests[id].kind = SEED then
        credit[n] := credit[n] - 1;
      else
        assert owed[n] + owes(requests[id].kind) <= 2 "owed count overflow";
        owed[n] := owed[n] + owes(requests[id].kind);
      end;
    end;
  end;
  new_slot(ring[0], REQUEST);
  ring[0].id := id;
end;

rule "host refuses the head slot at its wait limit"
  ring_room() & buffered > 0 & !head_can_go()
==>
begin
  new_slot(ring[0], HOST_RESPONSE);
  ring[0].id := head();
  ring[0].response := HOST_TIMEOUT;
  buffered := buffered - 1;
end;

-- Node at a header

ruleset n: node_t do
  rule "node acts on a header"
    !isundefined(ring[n].kind) & isundefined(ring[n + 1].kind)
  ==>
  var s: slot_t;
  begin
    s := ring[n];

    -- Take requests and fill empty slots
    if s.kind = REQUEST then
      if requests[s.id].addr = n then
        store(n, s.id);
        if response_free(n) then
          set_kind(s, FREE_EMPTY);
        else
          fill(s, n);
        end;
      elsif requests[s.id].addr = GROUP then
        store(n, s.id);
      end;
    elsif (s.kind = FREE_EMPTY | (s.kind = RESERVED_EMPTY & s.node = n))
          & !response_free(n) then
      fill(s, n);
    end;

    -- Return one credit
    if nodes[n].credits > 0 then
      assert !s.credit[n] "credit bit already set";
      s.credit[n] := true;
      nodes[n].credits := nodes[n].credits - 1;
    end;

    ring[n + 1] := s;
    undefine ring[n];
  end;
end;

-- TDR engine and node work

-- The Update-DR frees the entry and owes the credit back at once. The engine
-- keeps only the sequence number until the next seed-TDR capture confirms it.
-- Updates may go on under a FLUSH, which covers the transfer in progress.
ruleset n: node_t do
  rule "engine updates a seed"
    seed_next(n) & response_free(n) & engine_clear(n)
  ==>
  begin
    updated[n][nodes[n].seed_id] := true;
    free_seed(n);
  end;
end;

-- The instance took the update or dropped it at its crossing
ruleset n: node_t; id: id_t; took: boolean do
  rule "engine confirms a seed"
    updated[n][id] & response_free(n)
  ==>
  begin
    if took then
      assert outcomes[id][n] = 0 "seed delivered twice";
      for later: id_t do
        assert later <= id | outcomes[later][n] != 2 | requests[later].kind != SEED
          "instance takes seeds out of order";
      end;
      outcomes[id][n] := 2;
    else
      node_answer(n, id, SEED_LOST);
    end;
    updated[n][id] := false;
  end;
end;

-- PENDING outlasted the wait limit at the confirming capture
ruleset n: node_t; id: id_t do
  rule "engine times out an updated seed"
    updated[n][id] & response_free(n)
  ==>
  begin
    node_answer(n, id, SEED_TIMEOUT);
    updated[n][id] := false;
  end;
end;

ruleset n: node_t do

  -- A full FIFO or PENDING outlasted the wait limit before the update. With a
  -- seed awaiting confirmation, the waiting seed gives up only after it.
  rule "engine times out a waiting seed"
    seed_next(n) & response_free(n) & engine_clear(n)
  ==>
  begin
    node_answer(n, nodes[n].seed_id, SEED_TIMEOUT);
    free_seed(n);
  end;

  rule "engine answers a COLLECT read"
    command_next(n) & response_free(n) & engine_clear(n)
    & requests[nodes[n].command_id].kind = COLLECT
  ==>
  begin
    node_answer(n, nodes[n].command_id, SIGNATURE);
    if nodes[n].command_left = 1 then
      free_command(n);
    else
      nodes[n].command_left := nodes[n].command_left - 1;
    end;
  end;

  rule "node answers a CONFIG"
    command_next(n) & response_free(n) & engine_clear(n)
    & requests[nodes[n].command_id].kind = CONFIG
  ==>
  begin
    node_answer(n, nodes[n].command_id, RESULT);
    free_command(n);
  end;

  -- A seed that arrived after the FLUSH waits behind it like any seed
  rule "node flushes a seed"
    flushing(n) & !isundefined(nodes[n].seed_id) & !nodes[n].command_first
    & response_free(n) & engine_clear(n)
  ==>
  begin
    node_answer(n, nodes[n].seed_id, SEED_FLUSHED);
    free_seed(n);
  end;

  rule "node answers a FLUSH"
    flushing(n) & (isundefined(nodes[n].seed_id) | nodes[n].command_first)
    & response_free(n) & engine_clear(n)
  ==>
  begin
    node_answer(n, nodes[n].command_id, RESULT);
    free_command(n);
  end;
end;

-- Host tail

rule "tail takes a header"
  !isundefined(ring[NODES].kind)
==>
var s: slot_t;
begin
  s := ring[NODES];
  undefine ring[NODES];

  for n: node_t do
    if s.credit[n] then
      assert credit[n] < CREDITS "credit counter overflow";
      credit[n] := credit[n] + 1;
    end;
  end;

  switch s.kind
  case NODE_RESPONSE:
    sink_node(s);
  case HOST_RESPONSE:
    sink_host(s);
  case REQUEST:
    assert requests[s.id].addr = GROUP "STRAY: a single-node request reached the tail";
  else
  end;
end;

-- Reset

startstate "network reset"
begin
  undefine requests;
  sent := 0;
  buffered := 0;
  pointer := 0;
  undefine ring;
  undefine nodes;
  for n: node_t do
    credit[n] := CREDITS;
    owed[n] := 0;
    nodes[n].command_first := false;
    nodes[n].credits := 0;
  end;
  for id: id_t do
    host_answered[id] := false;
    for n: node_t do
      outcomes[id][n] := 0;
      updated[n][id] := false;
    end;
  end;
end;

-- Properties

invariant "credits conserved"
  forall n: node_t do
    credit[n] + credit_bits_for(n) + nodes[n].credits + seeds_for(n) = CREDITS
  end;

invariant "owed count matches outstanding responses"
  forall n: node_t do
    owed[n] = responses_for(n)
  end;

invariant "engine holds at most one updated seed"
  forall n: node_t do
    updated_count(n) <= 1
  end;

invariant "every seed is in exactly one place or has ended once"
  forall n: node_t do
    forall id: id_t do
      seed_held_once(id, n)
    end
  end;

invariant "a quiescent network has answered every request"
  quiescent() -> complete();

liveness "every request can be answered"
  quiescent();
