-- kl_ssn host head and tail cycle model

const
  NODES: 2;
  GROUP: NODES;
  CREDITS: 2;
  MAX_OWED: 2;
  SLOT_CYCLES: 6;
  FRAME_SLOTS: 16;
  FREE_POSITION: 15;
  -- Place the tail in the cycle of the second decision after a header
  -- leaves, so the credits and responses it carries meet that decision
  TAIL_AGE: 11;

type
  node_t: 0..NODES - 1;
  addr_t: 0..GROUP;
  phase_t: 0..SLOT_CYCLES - 1;
  age_t: 0..2 * SLOT_CYCLES - 1;
  credit_t: 0..CREDITS;
  owed_t: 0..MAX_OWED;
  header_kind_t: enum { FREE_EMPTY, RESERVED_EMPTY, SEED, COLLECT, RESPONSE,
                        HOST_RESPONSE };
  choice_t: enum { SEED_REQUEST, COLLECT_REQUEST };

  header_t: record
    kind: header_kind_t;
    addr: addr_t;
    credit: array [node_t] of boolean;
  end;

  request_t: record
    kind: header_kind_t;
    addr: addr_t;
  end;

var
  phase: phase_t;
  position: 0..FRAME_SLOTS - 1;
  young: header_t;
  old: header_t;
  credit: array [node_t] of credit_t;
  owed: array [node_t] of owed_t;
  pointer: node_t;
  head: request_t;
  held: array [node_t] of credit_t;
  returning: array [node_t] of credit_t;
  pending: array [node_t] of owed_t;
  passed: array [node_t] of 0..NODES;

-- Ring geometry

function node_age(n: node_t): age_t;
begin
  return n * 4;
end;

function young_age(): age_t;
begin
  return phase;
end;

function old_age(): age_t;
begin
  return phase + SLOT_CYCLES;
end;

function addressed(addr: addr_t; n: node_t): boolean;
begin
  return addr = n | addr = GROUP;
end;

function is_request(kind: header_kind_t): boolean;
begin
  return kind = SEED | kind = COLLECT;
end;

function owes(kind: header_kind_t): owed_t;
begin
  if kind = COLLECT then
    return 2;
  end;
  return 1;
end;

procedure set_kind(var h: header_t; kind: header_kind_t);
begin
  h.kind := kind;
  undefine h.addr;
end;

procedure new_header(var h: header_t; kind: header_kind_t);
begin
  undefine h;
  h.kind := kind;
  for n: node_t do
    h.credit[n] := false;
  end;
end;

-- Node at a header

procedure node_acts(n: node_t; var h: header_t; freed: credit_t; fill: boolean);
var done: credit_t;
begin
  if isundefined(h.kind) then
    return;
  end;

  -- Free a seed at its update, or at a timeout without one. The engine's
  -- updated seed holds no credit and is left out, because a free at any
  -- header covers every wait for its confirmation.
  done := freed;
  if done > held[n] then
    done := held[n];
  end;
  held[n] := held[n] - done;
  assert returning[n] + done <= CREDITS "node owes more credits than it held";
  returning[n] := returning[n] + done;

  -- Fill the slot with a ready response
  if fill & pending[n] > 0
     & (h.kind = FREE_EMPTY
        | (h.kind = RESERVED_EMPTY & h.addr = n)
        | (is_request(h.kind) & h.addr = n)) then
    if h.kind = SEED then
      assert held[n] < CREDITS "seed buffer overflow";
      held[n] := held[n] + 1;
    end;
    assert !is_request(h.kind) | h.kind = SEED "command while one is outstanding";
    set_kind(h, RESPONSE);
    h.addr := n;
    pending[n] := pending[n] - 1;
  elsif is_request(h.kind) & addressed(h.addr, n) then
    if h.kind = SEED then
      assert held[n] < CREDITS "seed buffer overflow";
      held[n] := held[n] + 1;
    else
      assert pending[n] = 0 "command while one is outstanding";
      pending[n] := owes(h.kind);
    end;
    if h.addr = n then
      set_kind(h, FREE_EMPTY);
    end;
  end;

  -- Return one credit
  if returning[n] > 0 then
    assert !h.credit[n] "credit bit already set";
    h.credit[n] := true;
    returning[n] := returning[n] - 1;
  end;
end;

-- Host decision

function can_go(r: request_t; start_credit: array [node_t] of credit_t;
                start_owed: array [node_t] of owed_t): boolean;
begin
  for n: node_t do
    if addressed(r.addr, n) then
      if r.kind = SEED & start_credit[n] = 0 then
        return false;
      end;
      if r.kind != SEED & start_owed[n] != 0 then
        return false;
      end;
    end;
  end;
  return true;
end;

function outstanding(n: node_t): boolean;
begin
  if pending[n] > 0 then
    return true;
  end;
  if !isundefined(young.kind) then
    if young.kind = RESPONSE & young.addr = n then
      return true;
    end;
    if young.kind = COLLECT & addressed(young.addr, n)
       & young_age() <= node_age(n) then
      return true;
    end;
  end;
  if !isundefined(old.kind) then
    if old.kind = RESPONSE & old.addr = n then
      return true;
    end;
  end;
  return false;
end;

-- Conservation counts

function seeds_for(n: node_t): 0..CREDITS + 2;
var count: 0..CREDITS + 2;
begin
  count := held[n];
  if !isundefined(young.kind) then
    if young.kind = SEED & addressed(young.addr, n) & young_age() <= node_age(n) then
      count := count + 1;
    end;
  end;
  if !isundefined(old.kind) then
    if old.kind = SEED & addressed(old.addr, n) & old_age() <= node_age(n) then
      count := count + 1;
    end;
  end;
  return count;
end;

function bits_for(n: node_t): 0..2;
var count: 0..2;
begin
  count := 0;
  if !isundefined(young.kind) then
    if young.credit[n] then
      count := count + 1;
    end;
  end;
  if !isundefined(old.kind) then
    if old.credit[n] then
      count := count + 1;
    end;
  end;
  return count;
end;

function responses_for(n: node_t): 0..MAX_OWED + 4;
var count: 0..MAX_OWED + 4;
begin
  count := pending[n];
  if !isundefined(young.kind) then
    if young.kind = RESPONSE & young.addr = n then
      count := count + 1;
    end;
    if young.kind = COLLECT & addressed(young.addr, n)
       & young_age() <= node_age(n) then
      count := count + owes(young.kind);
    end;
  end;
  if !isundefined(old.kind) then
    if old.kind = RESPONSE & old.addr = n then
      count := count + 1;
    end;
  end;
  return count;
end;

-- One rising edge of tck_i

procedure clock_edge(freed: credit_t; fill: boolean; refuse: boolean);
var start_credit: array [node_t] of credit_t;
var start_owed: array [node_t] of owed_t;
var credit_delta: array [node_t] of -2..2;
var owed_delta: array [node_t] of -2..2;
var decided: header_t;
var chosen: node_t;
var take_next: boolean;
begin
  -- Sample the counters at the start of the cycle
  start_credit := credit;
  start_owed := owed;
  for n: node_t do
    credit_delta[n] := 0;
    owed_delta[n] := 0;
  end;

  -- Nodes act on the headers at their inputs
  for n: node_t do
    if node_age(n) = young_age() then
      node_acts(n, young, freed, fill);
    end;
    if node_age(n) = old_age() then
      node_acts(n, old, freed, fill);
    end;
  end;

  -- Tail counts the header at its input
  if old_age() = TAIL_AGE & !isundefined(old.kind) then
    for n: node_t do
      if old.credit[n] then
        credit_delta[n] := credit_delta[n] + 1;
      end;
    end;
    if old.kind = RESPONSE then
      owed_delta[old.addr] := owed_delta[old.addr] - 1;
    end;
    assert !(is_request(old.kind) & old.addr != GROUP)
      "STRAY: a single-node request reached the tail";
    undefine old;
  end;

  -- Decide the next slot from the sampled counters
  if phase = SLOT_CYCLES - 1 then
    take_next := false;
    if position = FREE_POSITION then
      new_header(decided, FREE_EMPTY);
    elsif position % 4 = 3 & exists n: node_t do start_owed[n] > 0 end then
      chosen := pointer;
      while start_owed[chosen] = 0 do
        chosen := (chosen + 1) % NODES;
      end;
      new_header(decided, RESERVED_EMPTY);
      decided.addr := chosen;
      pointer := (chosen + 1) % NODES;
      for n: node_t do
        if n = chosen | start_owed[n] = 0 then
          passed[n] := 0;
        else
          assert passed[n] + 1 < NODES "owing node passed over for NODES reserved slots";
          passed[n] := passed[n] + 1;
        end;
      end;
    elsif isundefined(head.kind) then
      new_header(decided, FREE_EMPTY);
      take_next := true;
    elsif can_go(head, start_credit, start_owed) then
      for n: node_t do
        if addressed(head.addr, n) then
          if head.kind = SEED then
            assert start_credit[n] > 0 "SEED sent without credit";
            credit_delta[n] := credit_delta[n] - 1;
          else
            assert !outstanding(n) "command sent to a node that owes";
            owed_delta[n] := owed_delta[n] + owes(head.kind);
          end;
        end;
      end;
      new_header(decided, head.kind);
      decided.addr := head.addr;
      take_next := true;
    elsif refuse then
      new_header(decided, HOST_RESPONSE);
      take_next := true;
    else
      new_header(decided, FREE_EMPTY);
    end;

    if take_next then
      undefine head;
    end;

    position := (position + 1) % FRAME_SLOTS;
  end;

  -- Both changes of one counter apply on the edge
  for n: node_t do
    assert credit[n] + credit_delta[n] >= 0 "credit counter below zero";
    assert credit[n] + credit_delta[n] <= CREDITS "credit counter above two";
    assert owed[n] + owed_delta[n] >= 0 "owed count below zero";
    assert owed[n] + owed_delta[n] <= MAX_OWED "owed count overflow";
    credit[n] := credit[n] + credit_delta[n];
    owed[n] := owed[n] + owed_delta[n];
  end;

  -- Advance the ring by one cycle
  if phase = SLOT_CYCLES - 1 then
    assert isundefined(old.kind) "header past the tail";
    old := young;
    young := decided;
    phase := 0;
  else
    phase := phase + 1;
  end;
end;


-- Headers reach node 0 in phase 0 and node 1 in phase 4, so each rule runs
-- the edges from one of those phases to the next and stores only states at
-- the start of phases 0 and 4.
ruleset freed: 0..1; fill: boolean do
  rule "node 0 edge and three idle edges"
    phase = 0
  ==>
  begin
    clock_edge(freed, fill, false);
    for cycle := 1 to 3 do
      clock_edge(0, false, false);
    end;
  end;
end;

ruleset freed: 0..1; fill: boolean; refuse: boolean do
  rule "node 1 edge and decision edge"
    phase = 4
  ==>
  begin
    clock_edge(freed, fill, refuse);
    clock_edge(0, false, refuse);
  end;
end;

ruleset kind: choice_t; addr: addr_t do
  rule "source fills the head slot"
    phase = 0 & isundefined(head.kind)
  ==>
  begin
    if kind = SEED_REQUEST then
      head.kind := SEED;
    else
      head.kind := COLLECT;
    end;
    head.addr := addr;
  end;
end;

-- Reset

startstate "network reset"
begin
  phase := 4;
  position := 0;
  undefine young;
  undefine old;
  undefine head;
  pointer := 0;
  for n: node_t do
    credit[n] := CREDITS;
    owed[n] := 0;
    held[n] := 0;
    returning[n] := 0;
    pending[n] := 0;
    passed[n] := 0;
  end;
end;

-- Properties

invariant "credits conserved"
  forall n: node_t do
    credit[n] + bits_for(n) + returning[n] + seeds_for(n) = CREDITS
  end;

invariant "owed count matches outstanding responses"
  forall n: node_t do
    owed[n] = responses_for(n)
  end;
