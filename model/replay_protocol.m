-- Selective-replay protocol model
--
-- Engine and abstract core at transaction level: every port event is one
-- atomic step, and the verdict's match happens in the verdict's step.
-- Thread 0 has a window of 4 instructions and 2 tokens, thread 1 one slot
-- with one token. An instruction has at most one register source, the
-- instruction just older. A load forwards from the nearest older store.
-- Left out: the cycle timing (see replay_pipeline.m), disable and
-- refetch-only modes, ROB id wrap, sources older than the previous slot,
-- a store address that depends on a register, correct predictions and
-- consumers of thread 1 (its slot is one mispredicted load), a first
-- instruction that is not a predicted load.

const
  SLOTS: 4;
  TOKENS: 2;
  -- C8 as first planned (0) flushes only after the oldest uncommitted
  -- predicted load, so a pending dependent of a committed load commits its
  -- wrong value. 1 also flushes after the barrier shown before ready_o
  -- fell, 2 squashes every uncommitted instruction.
  C8_RULE: 2;

type
  slot_t: 0..SLOTS-1;
  ptr_t: 0..SLOTS;
  tok_t: 0..TOKENS-1;
  kind_t: enum { ALU, PLOAD, LOAD, STORE };
  stage_t: enum { EMPTY, WAITING, DONE, RETIRED };
  sset_t: array [slot_t] of boolean;
  tset_t: array [tok_t] of boolean;

  inst_t: record
    -- core view
    stage: stage_t;
    kind: kind_t;
    has_src: boolean;
    pgood: boolean;
    in_good: boolean;
    in_dep: sset_t;
    rv_ready: boolean;
    rv_good: boolean;
    rv_dep: sset_t;
    vdue: boolean;
    vdone: boolean;
    lastm: boolean;
    mis_seen: boolean;
    replayed: boolean;
    -- engine entry
    valid: boolean;
    vec: tset_t;
    issued: boolean;
    pending: boolean;
    hadtok: boolean;
    tok: tok_t;
    -- engine destination register
    rvec: tset_t;
    rown: boolean;
    rissued: boolean;
    rstale: boolean;
  end;

var
  win: array [slot_t] of inst_t;
  next: ptr_t;
  live: tset_t;
  owner: array [tok_t] of slot_t;
  bvalid: boolean;
  bid: slot_t;
  ready: boolean;
  -- thread 1 slot
  t1stage: stage_t;
  t1pgood: boolean;
  t1live: boolean;
  t1vdue: boolean;
  t1vdone: boolean;
  t1bvalid: boolean;

-- clear a slot to idle
procedure Idle(i: slot_t);
begin
  undefine win[i];
  win[i].stage := EMPTY;
  win[i].valid := false;
end;

function NoneSet(s: sset_t): boolean;
begin
  for j: slot_t do if s[j] then return false; end; end;
  return true;
end;

-- every prediction read was confirmed by its load's committed execution
function Confirmed(s: sset_t): boolean;
begin
  for j: slot_t do
    if s[j] then
      if win[j].stage != RETIRED then return false; end;
      if win[j].lastm then return false; end;
    end;
  end;
  return true;
end;

-- free a token and clear its column
procedure Free(k: tok_t);
begin
  assert live[k] "free of a token that is not live";
  live[k] := false;
  undefine owner[k];
  for j: slot_t do
    if win[j].stage != EMPTY then
      if win[j].valid then win[j].vec[k] := false; end;
      if !isundefined(win[j].rvec[k]) then win[j].rvec[k] := false; end;
      if win[j].rown & win[j].tok = k then win[j].rown := false; end;
    end;
  end;
end;

-- squash slots from f on (thread 0)
procedure Flush(f: slot_t);
begin
  for j: slot_t do
    if j >= f & win[j].stage != EMPTY then
      assert win[j].stage != RETIRED "flush of a committed instruction";
      if win[j].valid & win[j].hadtok then
        if live[win[j].tok] & owner[win[j].tok] = j then Free(win[j].tok); end;
      end;
      Idle(j);
    end;
  end;
  if bvalid & bid >= f then bvalid := false; undefine bid; end;
  if next > f then next := f; end;
end;

-- drop the barrier once nothing is pending
procedure Barrier();
var any: boolean;
begin
  any := false;
  for j: slot_t do
    if win[j].stage != EMPTY then if win[j].valid & win[j].pending then any := true; end; end;
  end;
  if bvalid & !any then bvalid := false; undefine bid; end;
end;

-- nearest older store of a load, or i itself
function StoreOf(i: slot_t): slot_t;
var s: slot_t;
begin
  s := i;
  for j: slot_t do
    if j < i & win[j].kind = STORE then s := j; end;
  end;
  return s;
end;

-- some register ancestor is a mispredicted or replayed load
function Explained(i: slot_t): boolean;
var j: slot_t;
begin
  j := i;
  while win[j].has_src do
    j := j - 1;
    if (win[j].kind = PLOAD | win[j].kind = LOAD) & (win[j].mis_seen | win[j].replayed) then
      return true;
    end;
  end;
  return false;
end;

startstate
begin
  for i: slot_t do Idle(i); end;
  next := 0;
  for k: tok_t do live[k] := false; undefine owner[k]; end;
  bvalid := false; undefine bid;
  ready := true;
  t1stage := EMPTY; undefine t1pgood; t1live := false;
  undefine t1vdue; undefine t1vdone; t1bvalid := false;
end;

-- dispatch the next instruction of thread 0
ruleset k: kind_t; s: boolean; p: boolean do
rule "dispatch"
  next < SLOTS & (s -> next > 0) & (k = PLOAD | !p)
  & (next = 0 -> k = PLOAD)
  & (next = SLOTS - 1 -> (k = ALU | k = LOAD))
==>
var i: slot_t; got: boolean; t: tok_t;
begin
  i := next;
  next := next + 1;
  undefine win[i];
  win[i].stage := WAITING;
  win[i].kind := k;
  win[i].has_src := s;
  win[i].mis_seen := false;
  win[i].replayed := false;
  win[i].vdue := false;
  win[i].vdone := false;
  win[i].rv_ready := false;
  got := false;
  if k = PLOAD & ready then
    for j: tok_t do if !got & !live[j] then got := true; t := j; end; end;
  end;
  if k = PLOAD & !got then win[i].kind := LOAD; end;
  if win[i].kind = PLOAD then
    win[i].pgood := p;
    win[i].rv_ready := true;
    win[i].rv_good := p;
    for j: slot_t do win[i].rv_dep[j] := (j = i); end;
  end;
  win[i].valid := ready;
  win[i].hadtok := got;
  win[i].rown := got;
  win[i].rissued := false;
  win[i].rstale := false;
  for j: tok_t do
    win[i].rvec[j] := s & (win[i-1].rvec[j] | (win[i-1].rown & win[i-1].tok = j));
  end;
  if got then
    live[t] := true; owner[t] := i; win[i].tok := t;
  end;
  if ready then
    win[i].issued := false;
    win[i].pending := false;
    win[i].vec := win[i].rvec;
  end;
end;
end;

-- the scheduler selects an instruction (issue report)
ruleset i: slot_t do
rule "select"
  win[i].stage = WAITING
  & (win[i].has_src -> win[i-1].rv_ready)
  & (win[i].kind = LOAD & StoreOf(i) != i -> win[StoreOf(i)].stage = DONE)
==>
var st: slot_t; fl: boolean; f: slot_t;
begin
  win[i].in_good := !win[i].has_src | win[i-1].rv_good;
  for j: slot_t do win[i].in_dep[j] := win[i].has_src & win[i-1].rv_dep[j]; end;
  if win[i].kind = LOAD & StoreOf(i) != i then
    st := StoreOf(i);
    win[i].in_good := win[i].in_good & win[st].in_good;
    for j: slot_t do win[i].in_dep[j] := win[i].in_dep[j] | win[st].in_dep[j]; end;
  end;
  win[i].stage := DONE;
  if win[i].kind = PLOAD then
    win[i].vdue := true;
    win[i].vdone := false;
  else
    win[i].rv_ready := true;
    win[i].rv_good := win[i].in_good;
    win[i].rv_dep := win[i].in_dep;
  end;
  if ready & win[i].valid then
    win[i].issued := true;
    if win[i].has_src then
      if win[i-1].rstale then win[i].pending := true; win[i].rstale := true; end;
    end;
    win[i].rissued := true;
  end;
  -- a store execution flushes younger loads that took its old data
  if win[i].kind = STORE then
    fl := false;
    for j: slot_t do
      if !fl & j > i & win[j].stage = DONE & win[j].kind = LOAD then
        if StoreOf(j) = i then fl := true; f := j; end;
      end;
    end;
    if fl then Flush(f); end;
  end;
end;
end;

-- a predicted load writes back and the core gives its verdict
ruleset i: slot_t; m: boolean do
rule "verdict"
  win[i].stage = DONE & win[i].kind = PLOAD & win[i].vdue
  & (win[i].in_good -> m = !win[i].pgood)
==>
var k: tok_t; valid: boolean;
begin
  win[i].vdue := false;
  win[i].vdone := true;
  win[i].rv_ready := true;
  win[i].rv_good := (m & win[i].in_good) | (!m & win[i].pgood);
  win[i].rv_dep := win[i].in_dep;
  win[i].lastm := m;
  if m then win[i].mis_seen := true; end;
  if !ready then
    if m then Flush(i + 1 > SLOTS - 1 ? SLOTS - 1 : i + 1); end;
  elsif win[i].valid & win[i].hadtok then
    k := win[i].tok;
    if live[k] & owner[k] = i then
      if !win[i].pending then
        if m then
          for j: slot_t do
            if win[j].stage != EMPTY then
              if win[j].valid & win[j].vec[k] & win[j].issued then win[j].pending := true; end;
              if win[j].rvec[k] & win[j].rissued then win[j].rstale := true; end;
            end;
          end;
          if !bvalid | bid > i then bvalid := true; bid := i; end;
        end;
        Free(k);
      end;
    end;
  else
    -- no token: refetch report when mispredicted
    if m & i < SLOTS - 1 then Flush(i + 1); end;
  end;
  Barrier();
end;
end;

-- the core accepts a replay request
ruleset i: slot_t do
rule "accept"
  ready & win[i].stage != EMPTY & win[i].valid & win[i].pending
==>
begin
  assert win[i].stage != RETIRED "replay of a committed instruction";
  assert Explained(i) "replay of an instruction that rests on no mispredicted or replayed load";
  win[i].stage := WAITING;
  win[i].replayed := true;
  win[i].vdue := false;
  win[i].vdone := false;
  win[i].rv_ready := false;
  undefine win[i].rv_good;
  undefine win[i].rv_dep;
  undefine win[i].in_good;
  undefine win[i].in_dep;
  win[i].pending := false;
  win[i].issued := false;
  win[i].rstale := false;
  win[i].rissued := false;
  Barrier();
end;
end;

-- the oldest instruction of thread 0 commits
ruleset i: slot_t do
rule "commit"
  win[i].stage = DONE
  & (i > 0 -> win[i-1].stage = RETIRED)
  & (win[i].kind = PLOAD -> win[i].vdone)
  & !(bvalid & i > bid)
==>
begin
  assert win[i].in_good & Confirmed(win[i].in_dep) "commit of a value that is not actual";
  assert win[i].kind != PLOAD | (win[i].rv_good & Confirmed(win[i].rv_dep)) "commit of a load value that is not actual";
  win[i].stage := RETIRED;
  undefine win[i].in_good;
  undefine win[i].in_dep;
  undefine win[i].pgood;
  undefine win[i].vdue;
  undefine win[i].vdone;
end;
end;

-- a branch or exception flushes from an instruction
ruleset f: slot_t do
rule "flush"
  win[f].stage = WAITING | win[f].stage = DONE
==>
begin
  Flush(f);
  Barrier();
end;
end;

-- the window drains and starts again
rule "restart"
  next = SLOTS & win[SLOTS-1].stage = RETIRED
==>
begin
  for k: tok_t do assert !live[k] "token still live after its load committed"; end;
  for j: slot_t do
    assert !win[j].valid | (!win[j].pending & win[j].vec[0] = false & win[j].vec[1] = false) "state left over after commit";
    assert !win[j].rstale "stale register after commit";
    Idle(j);
  end;
  next := 0;
end;

-- the engine is reset (C8)
rule "engine reset"
  ready
==>
var found: boolean; f: slot_t; bvalid0: boolean; b0: slot_t;
begin
  ready := false;
  bvalid0 := bvalid;
  if bvalid then b0 := bid; end;
  for k: tok_t do live[k] := false; undefine owner[k]; end;
  bvalid := false; undefine bid;
  t1live := false; t1bvalid := false;
  found := false;
  for j: slot_t do
    if win[j].stage != EMPTY then
      win[j].valid := false;
      undefine win[j].vec; undefine win[j].issued; undefine win[j].pending;
      undefine win[j].hadtok;
      for k: tok_t do win[j].rvec[k] := false; end;
      win[j].rown := false; win[j].rstale := false; win[j].rissued := false;
      if !found & win[j].stage != RETIRED & win[j].kind = PLOAD then found := true; f := j; end;
    end;
  end;
  if C8_RULE = 1 & bvalid0 & (!found | b0 < f) then found := true; f := b0; end;
  if C8_RULE != 2 & found & f < SLOTS - 1 then Flush(f + 1); end;
  -- squash every uncommitted instruction
  if C8_RULE = 2 then
    found := false;
    for j: slot_t do
      if !found & (win[j].stage = WAITING | win[j].stage = DONE) then found := true; f := j; end;
    end;
    if found then Flush(f); end;
    if t1stage = DONE then t1stage := EMPTY; undefine t1pgood; undefine t1vdue; undefine t1vdone; end;
  end;
end;

rule "engine ready"
  !ready
==>
begin
  ready := true;
end;

-- thread 1 slot: a mispredicted load
rule "t1 dispatch and select"
  t1stage = EMPTY
==>
begin
  t1stage := DONE;
  t1live := ready & !t1live;
  if t1live then t1pgood := false; else undefine t1pgood; end;
  t1vdue := t1live; t1vdone := false;
end;

rule "t1 verdict"
  t1stage = DONE & t1vdue
==>
begin
  t1vdue := false; t1vdone := true;
  if ready & !t1pgood & t1live then t1bvalid := true; end;
  t1live := false;
  undefine t1pgood;
  -- no pending entry in thread 1, so the barrier drops
  t1bvalid := false;
end;

rule "t1 commit"
  t1stage = DONE & !t1vdue & !t1bvalid
==>
begin
  assert !t1live "thread 1 load commits with a live token";
  t1stage := EMPTY; undefine t1vdue; undefine t1vdone;
end;

rule "t1 flush"
  t1stage = DONE
==>
begin
  t1stage := EMPTY; t1live := false; undefine t1pgood;
  undefine t1vdue; undefine t1vdone;
end;

-- tokens neither lost nor duplicated
invariant "token owner"
  forall k: tok_t do live[k] ->
    (win[owner[k]].stage != EMPTY & win[owner[k]].hadtok & win[owner[k]].tok = k
     & win[owner[k]].kind = PLOAD)
  end;

invariant "one token per load"
  forall k: tok_t do forall l: tok_t do
    (k != l & live[k] & live[l]) -> owner[k] != owner[l]
  end end;

invariant "committed entries are not pending"
  forall j: slot_t do win[j].stage = RETIRED -> !(win[j].valid & win[j].pending) end;

invariant "barrier covers pending entries"
  forall j: slot_t do (win[j].stage != EMPTY & win[j].valid & win[j].pending) -> (bvalid & bid < j) end;

-- no deadlock: both threads can always drain
liveness "threads drain" win[SLOTS-1].stage = RETIRED & t1stage = EMPTY;
