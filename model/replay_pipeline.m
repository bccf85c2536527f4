-- Selective-replay engine pipeline model
--
-- One rule step per core choice, then "clock" applies the cycle: the engine
-- reads its state at the start of the cycle and the inputs chosen, and
-- writes the state of the next cycle. Thread 0 has 3 entries and 2 tokens,
-- thread 1 runs a predicted load and one consumer. Two dispatch, issue,
-- verdict and request ports, select groups of 2 entries, the first two
-- ranges of each thread picked a cycle ahead. One register per
-- entry (its destination); an instruction has at most one register source,
-- the entry just older.
-- Left out: ROB id wrap (the window drains and starts again), flushes of
-- thread 1 other than refetch, correct predictions of thread 1, stores,
-- engine reset and the APB modes (replay_protocol.m has C8), sources
-- older than the previous entry.

const
  ENTRIES: 3;
  TOKENS: 2;
  PORTS: 2;
  GROUP: 2;

type
  th_t: 0..1;
  ent_t: 0..ENTRIES-1;
  ptr_t: 0..ENTRIES;
  tok_t: 0..TOKENS-1;
  port_t: 0..PORTS-1;
  kind_t: enum { ALU, PLOAD, LOAD };
  stage_t: enum { EMPTY, WAITING, DONE, RETIRED };
  act_t: enum { NOP, DALU, DALUS, DPG, DPB, DPGS, DPBS, SEL, VC, VM };
  eset_t: array [ent_t] of boolean;
  tset_t: array [tok_t] of boolean;

  entry_t: record
    -- core
    stage: stage_t;
    kind: kind_t;
    has_src: boolean;
    pgood: boolean;
    in_good: boolean;
    in_dep: eset_t;
    rv_ready: boolean;
    rv_good: boolean;
    rv_dep: eset_t;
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
    -- engine register
    rvec: tset_t;
    rown: boolean;
    rissued: boolean;
    rstale: boolean;
  end;

  vstage_t: record
    valid: boolean;
    th: th_t;
    e: ent_t;
    m: boolean;
    tok: tok_t;
    pend: boolean;
  end;

  req_t: record
    valid: boolean;
    th: th_t;
    e: ent_t;
  end;

var
  win: array [th_t] of array [ent_t] of entry_t;
  next: array [th_t] of ptr_t;
  live: array [th_t] of tset_t;
  owner: array [th_t] of array [tok_t] of ent_t;
  bvalid: array [th_t] of boolean;
  bid: array [th_t] of ent_t;
  misprev: array [th_t] of eset_t;
  vst: array [port_t] of vstage_t;
  rfv: array [th_t] of boolean;
  rfe: array [th_t] of ent_t;
  rng: array [th_t] of eset_t;
  rngv: array [th_t] of boolean;
  rng2: array [th_t] of eset_t;
  rng2v: array [th_t] of boolean;
  prio: th_t;
  ready: boolean;
  -- inputs of the cycle being chosen
  phase: 0..9;
  act: array [th_t] of array [ent_t] of act_t;
  rdy: array [port_t] of boolean;
  fl: ptr_t;
  cm: array [th_t] of boolean;

-- clear an entry to idle
procedure Idle(t: th_t; e: ent_t);
begin
  undefine win[t][e];
  win[t][e].stage := EMPTY;
  win[t][e].valid := false;
end;

function IsDispatch(a: act_t): boolean;
begin
  return a = DALU | a = DALUS | a = DPG | a = DPB | a = DPGS | a = DPBS;
end;

function HasSrc(a: act_t): boolean;
begin
  return a = DALUS | a = DPGS | a = DPBS;
end;

-- number of chosen actions of one kind so far
function Count(d: boolean; s: boolean; v: boolean): 0..10;
var n: 0..10;
begin
  n := 0;
  for t: th_t do for e: ent_t do
    if !isundefined(act[t][e]) then
      if (d & IsDispatch(act[t][e])) | (s & act[t][e] = SEL)
         | (v & (act[t][e] = VC | act[t][e] = VM)) then n := n + 1; end;
    end;
  end; end;
  return n;
end;

-- every prediction read was confirmed by its load's committed execution
function Confirmed(t: th_t; s: eset_t): boolean;
begin
  for j: ent_t do
    if s[j] then
      if win[t][j].stage != RETIRED then return false; end;
      if win[t][j].lastm then return false; end;
    end;
  end;
  return true;
end;

-- some register ancestor is a mispredicted or replayed load
function Explained(t: th_t; e: ent_t): boolean;
var j: ent_t;
begin
  j := e;
  while win[t][j].has_src do
    j := j - 1;
    if win[t][j].kind != ALU & (win[t][j].mis_seen | win[t][j].replayed) then return true; end;
  end;
  return false;
end;

-- the oldest uncommitted entry of a thread can commit
function CanCommit(t: th_t; e: ent_t): boolean;
begin
  if win[t][e].stage != DONE then return false; end;
  if e > 0 then if win[t][e-1].stage != RETIRED then return false; end; end;
  if win[t][e].kind = PLOAD & !win[t][e].vdone then return false; end;
  if bvalid[t] & e > bid[t] then return false; end;
  if act[t][e] != NOP then return false; end;
  return true;
end;

function Head(t: th_t): ptr_t;
begin
  for e: ent_t do
    if win[t][e].stage != RETIRED then return e; end;
  end;
  return ENTRIES;
end;

function GroupStart(e: ent_t): ent_t;
begin
  return (e / GROUP) * GROUP;
end;

-- entries of the r-th select range of a thread, counted from the barrier
function InRange(t: th_t; r: 0..ENTRIES; j: ent_t): boolean;
var b: ent_t; g: ent_t; n: 0..ENTRIES; gs: ent_t;
begin
  if bvalid[t] then b := bid[t]; else b := 0; end;
  g := GroupStart(b);
  if r = 0 then return j >= b & j < g + GROUP; end;
  -- following groups with wrap, then the start of the barrier's group
  n := 0;
  gs := g;
  while n < r do
    if gs + GROUP >= ENTRIES then gs := 0; else gs := gs + GROUP; end;
    n := n + 1;
    if gs = g then
      return n = r & j >= g & j < b;
    end;
  end;
  return GroupStart(j) = gs;
end;

-- candidates of a thread in its chosen range
function Cand(t: th_t): 0..ENTRIES;
var n: 0..ENTRIES;
begin
  n := 0;
  if ready & rngv[t] then
    for e: ent_t do
      if (rng[t][e] | (rng2v[t] & rng2[t][e])) & win[t][e].valid & win[t][e].pending then n := n + 1; end;
    end;
  end;
  return n;
end;

-- request slots in use this cycle
function Used(): 0..PORTS;
var a: 0..ENTRIES; b: 0..ENTRIES;
begin
  a := Cand(prio); b := Cand(1 - prio);
  if a = 0 then return (b > PORTS ? PORTS : b); end;
  if b = 0 then return (a > PORTS ? PORTS : a); end;
  return PORTS;
end;

-- the core's rules for one action
function Allowed(t: th_t; e: ent_t; a: act_t): boolean;
var w: entry_t;
begin
  w := win[t][e];
  if a = NOP then return true; end;
  if IsDispatch(a) then
    if w.stage != EMPTY | Count(true, false, false) >= PORTS then return false; end;
    if !(e = next[t] | (e > 0 & e = next[t] + 1 & IsDispatch(act[t][e-1]))) then return false; end;
    if e = 0 & HasSrc(a) then return false; end;
    -- thread 1 runs a mispredicted load and one consumer
    if t = 1 then return (e = 0 & a = DPB) | (e = 1 & a = DALUS); end;
    if e = 0 then return a = DPG | a = DPB; end;
    if e = ENTRIES - 1 then return a = DALU | a = DALUS; end;
    if a = DPG | a = DPB then return false; end;
    return true;
  end;
  if a = SEL then
    if w.stage != WAITING | Count(false, true, false) >= PORTS then return false; end;
    if w.has_src then return win[t][e-1].rv_ready; end;
    return true;
  end;
  -- verdict
  if w.stage != DONE | w.kind != PLOAD | Count(false, false, true) >= PORTS then return false; end;
  if !w.vdue then return false; end;
  if w.in_good then return (a = VM) = !w.pgood; end;
  return true;
end;

-- a phase whose entry has no action but NOP
function OnlyNop(ph: 0..9): boolean;
begin
  for a: act_t do
    if a != NOP then
      if ph < ENTRIES then
        if Allowed(0, ph, a) then return false; end;
      else
        if Allowed(1, ph - ENTRIES, a) then return false; end;
      end;
    end;
  end;
  return true;
end;

startstate
begin
  for t: th_t do
    for e: ent_t do Idle(t, e); undefine act[t][e]; end;
    next[t] := 0;
    for k: tok_t do live[t][k] := false; undefine owner[t][k]; end;
    bvalid[t] := false; undefine bid[t];
    for e: ent_t do misprev[t][e] := false; end;
    rfv[t] := false; undefine rfe[t];
    rngv[t] := false; undefine rng[t];
    rng2v[t] := false; undefine rng2[t];
    cm[t] := false;
  end;
  for p: port_t do undefine vst[p]; vst[p].valid := false; undefine rdy[p]; end;
  prio := 0;
  ready := true;
  phase := 0;
  undefine fl;
end;

-- choose the action of one entry in this cycle
ruleset a: act_t do
rule "choose"
  phase < ENTRIES + 2
  & (phase < ENTRIES -> Allowed(0, phase, a))
  & (phase >= ENTRIES -> Allowed(1, phase - ENTRIES, a))
==>
begin
  if phase < ENTRIES then act[0][phase] := a; else act[1][phase - ENTRIES] := a; end;
  phase := phase + 1;
  while phase < ENTRIES + 2 & OnlyNop(phase) do
    if phase < ENTRIES then act[0][phase] := NOP; else act[1][phase - ENTRIES] := NOP; end;
    phase := phase + 1;
  end;
  if phase = ENTRIES + 2 then
    for e: ent_t do if e >= 2 then act[1][e] := NOP; end; end;
  end;
end;
end;

-- apply one cycle; the core commits as soon as it may
ruleset r0: boolean; r1: boolean; f: ptr_t do
rule "clock"
  phase = ENTRIES + 2
  & (f < ENTRIES -> ((win[0][f].stage = WAITING | win[0][f].stage = DONE)
                    & forall e: ent_t do !IsDispatch(act[0][e]) end))
  & (r0 -> Used() >= 1) & (r1 -> Used() >= 2)
==>
var
  c0: boolean;
  c1: boolean;
  o: array [th_t] of array [ent_t] of entry_t;
  ff: array [th_t] of ptr_t;
  sq: array [th_t] of eset_t;
  sel: array [th_t] of eset_t;
  acc: array [th_t] of eset_t;
  disp: array [th_t] of eset_t;
  shown: array [th_t] of eset_t;
  npend: array [th_t] of eset_t;
  nstale: array [th_t] of eset_t;
  fr: array [th_t] of tset_t;
  gr: array [th_t] of tset_t;
  misnow: array [th_t] of boolean;
  nbid: array [th_t] of ptr_t;
  nvst: array [port_t] of vstage_t;
  nrf: array [th_t] of ptr_t;
  slot: 0..PORTS;
  cand: array [th_t] of 0..ENTRIES;
  q: array [th_t] of 0..ENTRIES;
  p: 0..PORTS;
  k: tok_t;
  got: boolean;
  anyp: boolean;
  keep: boolean;
  found: boolean;
  n: 0..2;
  ex: boolean;
  j: ent_t;
begin
  c0 := Head(0) < f & CanCommit(0, Head(0));
  c1 := Head(1) < 2 & CanCommit(1, Head(1));
  o := win;

  -- find the flush of each thread
  for t: th_t do
    ff[t] := ENTRIES;
    if rfv[t] then if rfe[t] + 1 < ff[t] then ff[t] := rfe[t] + 1; end; end;
    if !ready then
      for e: ent_t do
        if act[t][e] = VM & e + 1 < ff[t] then ff[t] := e + 1; end;
      end;
    end;
  end;
  if f < ff[0] then ff[0] := f; end;
  for t: th_t do
    for e: ent_t do
      sq[t][e] := e >= ff[t] & o[t][e].stage != EMPTY;
      sel[t][e] := act[t][e] = SEL & !sq[t][e];
      disp[t][e] := IsDispatch(act[t][e]) & !(e >= ff[t]);
      acc[t][e] := false;
      shown[t][e] := false;
      npend[t][e] := false;
      nstale[t][e] := false;
    end;
    for kk: tok_t do fr[t][kk] := false; gr[t][kk] := false; end;
    misnow[t] := false;
    nbid[t] := ENTRIES;
    nrf[t] := ENTRIES;
  end;

  -- show the requests of the cycle and take acceptances
  if ready then
    for t: th_t do cand[t] := Cand(t); end;
    for t: th_t do
      if cand[t] = 0 then q[t] := 0;
      elsif cand[1-t] = 0 then q[t] := (cand[t] > PORTS ? PORTS : cand[t]);
      elsif t = prio then q[t] := (cand[t] > PORTS - 1 ? PORTS - 1 : cand[t]);
      else q[t] := PORTS - (cand[1-t] > PORTS - 1 ? PORTS - 1 : cand[1-t]);
      end;
    end;
    slot := 0;
    for t: th_t do
      for pass: 0..1 do
        for e: ent_t do
          if q[t] > 0 & rngv[t] & o[t][e].valid & o[t][e].pending
             & ((pass = 0 & rng[t][e]) | (pass = 1 & rng2v[t] & rng2[t][e])) then
            q[t] := q[t] - 1;
            shown[t][e] := true;
            assert o[t][e].stage != EMPTY & o[t][e].stage != RETIRED "request for a squashed or committed entry";
            if (slot = 0 & r0) | (slot = 1 & r1) then acc[t][e] := !sq[t][e]; end;
            slot := slot + 1;
          end;
        end;
      end;
    end;
  end;

  if ready then
    -- match stage of the verdicts presented last cycle
    for pp: port_t do
      if vst[pp].valid then
        ex := true;
        if sq[vst[pp].th][vst[pp].e] then ex := false; end;
        k := vst[pp].tok;
        if !live[vst[pp].th][k] then ex := false;
        elsif owner[vst[pp].th][k] != vst[pp].e then ex := false; end;
        if vst[pp].pend | o[vst[pp].th][vst[pp].e].pending then ex := false; end;
        if ex then
          fr[vst[pp].th][k] := true;
          if vst[pp].m then
            for e: ent_t do
              if o[vst[pp].th][e].valid & !sq[vst[pp].th][e] & !acc[vst[pp].th][e] then
                if o[vst[pp].th][e].vec[k] & (o[vst[pp].th][e].issued | sel[vst[pp].th][e]) then
                  npend[vst[pp].th][e] := true;
                end;
              end;
              if o[vst[pp].th][e].stage != EMPTY & !sq[vst[pp].th][e] & !acc[vst[pp].th][e]
                 & !disp[vst[pp].th][e] then
                if o[vst[pp].th][e].rvec[k] & (o[vst[pp].th][e].rissued | sel[vst[pp].th][e]) then
                  nstale[vst[pp].th][e] := true;
                end;
              end;
            end;
          end;
        end;
      end;
    end;

    -- free the tokens of squashed loads
    for t: th_t do
      for kk: tok_t do
        if live[t][kk] then if sq[t][owner[t][kk]] then fr[t][kk] := true; end; end;
      end;
    end;

    -- take the verdicts of this cycle
    p := 0;
    for t: th_t do
      for e: ent_t do
        if (act[t][e] = VC | act[t][e] = VM) & !sq[t][e] then
          if act[t][e] = VM then
            misnow[t] := true;
            if e < nbid[t] then nbid[t] := e; end;
          end;
          found := false;
          for kk: tok_t do
            if live[t][kk] then if owner[t][kk] = e then found := true; k := kk; end; end;
          end;
          if found then
            nvst[p].valid := true; nvst[p].th := t; nvst[p].e := e;
            nvst[p].m := act[t][e] = VM; nvst[p].tok := k; nvst[p].pend := o[t][e].pending;
            p := p + 1;
          elsif !(o[t][e].valid & o[t][e].hadtok) & act[t][e] = VM then
            if e < nrf[t] then nrf[t] := e; end;
          end;
        end;
      end;
    end;
  else
    p := 0;
  end;
  while p < PORTS do undefine nvst[p]; nvst[p].valid := false; p := p + 1; end;

  if ready then
    -- issue reports
    for t: th_t do
      for e: ent_t do
        if sel[t][e] & o[t][e].valid & !acc[t][e] then
          win[t][e].issued := true;
          win[t][e].rissued := true;
          if o[t][e].has_src then
            if o[t][e-1].rstale then npend[t][e] := true; nstale[t][e] := true; end;
          end;
        end;
      end;
    end;

    -- marks of the match and of stale reads
    for t: th_t do
      for e: ent_t do
        if npend[t][e] then win[t][e].pending := true; end;
        if nstale[t][e] then win[t][e].rstale := true; end;
      end;
    end;

    -- acceptances win over issue reports and marks
    for t: th_t do
      for e: ent_t do
        if acc[t][e] then
          win[t][e].pending := false; win[t][e].issued := false;
          win[t][e].rstale := false; win[t][e].rissued := false;
        end;
      end;
    end;
  end;

  -- dispatch with bypass from the older slot of the group
  for t: th_t do
    got := false;
    for e: ent_t do
      if disp[t][e] then
        win[t][e].stage := WAITING;
        win[t][e].has_src := HasSrc(act[t][e]);
        win[t][e].mis_seen := false;
        win[t][e].replayed := false;
        win[t][e].vdue := false;
        win[t][e].vdone := false;
        win[t][e].rv_ready := false;
        win[t][e].kind := (act[t][e] = DALU | act[t][e] = DALUS ? ALU : LOAD);
        found := false;
        if win[t][e].kind = LOAD & ready then
          for kk: tok_t do
            if !found & !live[t][kk] & !gr[t][kk] then found := true; k := kk; end;
          end;
        end;
        if found then
          gr[t][k] := true;
          win[t][e].kind := PLOAD;
          win[t][e].tok := k;
          win[t][e].pgood := act[t][e] = DPG | act[t][e] = DPGS;
          win[t][e].rv_ready := true;
          win[t][e].rv_good := win[t][e].pgood;
          for jj: ent_t do win[t][e].rv_dep[jj] := jj = e; end;
        end;
        win[t][e].hadtok := found;
        win[t][e].rown := found;
        win[t][e].rissued := false;
        win[t][e].rstale := false;
        win[t][e].valid := ready;
        for kk: tok_t do
          if win[t][e].has_src & ready then
            if disp[t][e-1] then
              win[t][e].rvec[kk] := win[t][e-1].rvec[kk] | (win[t][e-1].rown & win[t][e-1].tok = kk);
            else
              win[t][e].rvec[kk] := o[t][e-1].rvec[kk] | (o[t][e-1].rown & o[t][e-1].tok = kk);
            end;
            win[t][e].rvec[kk] := win[t][e].rvec[kk] & !fr[t][kk];
          else
            win[t][e].rvec[kk] := false;
          end;
        end;
        if ready then
          win[t][e].vec := win[t][e].rvec;
          win[t][e].issued := false;
          win[t][e].pending := false;
        end;
      end;
    end;
  end;

  -- free tokens and clear their columns, then grant
  for t: th_t do
    for kk: tok_t do
      if fr[t][kk] then
        live[t][kk] := false;
        undefine owner[t][kk];
        for e: ent_t do
          if win[t][e].stage != EMPTY then
            if win[t][e].valid then win[t][e].vec[kk] := false; end;
            win[t][e].rvec[kk] := false;
            if win[t][e].rown & win[t][e].tok = kk then win[t][e].rown := false; end;
          end;
        end;
      end;
      if gr[t][kk] then
        for e: ent_t do
          if disp[t][e] & win[t][e].hadtok then
            if win[t][e].tok = kk then live[t][kk] := true; owner[t][kk] := e; end;
          end;
        end;
      end;
    end;
  end;

  -- barrier, refetch report and select range
  for t: th_t do
    anyp := false;
    for e: ent_t do if o[t][e].valid & o[t][e].pending then anyp := true; end; end;
    keep := bvalid[t];
    if keep then if sq[t][bid[t]] then keep := false; end; end;
    if keep & !anyp then
      keep := false;
      for e: ent_t do if misprev[t][e] & !sq[t][e] then keep := true; end; end;
    end;
    if keep then if bid[t] < nbid[t] then nbid[t] := bid[t]; end; end;
    for e: ent_t do misprev[t][e] := ready & act[t][e] = VM & !sq[t][e]; end;
    if ready & (misnow[t] | keep) then
      bvalid[t] := true; bid[t] := nbid[t];
    else
      bvalid[t] := false; undefine bid[t];
    end;
    if nrf[t] < ENTRIES then rfv[t] := true; rfe[t] := nrf[t]; else rfv[t] := false; undefine rfe[t]; end;
  end;

  -- choose next cycle's ranges: the first two with a pending entry not shown
  for t: th_t do
    n := 0;
    rngv[t] := false; undefine rng[t];
    rng2v[t] := false; undefine rng2[t];
    if ready then
      for r: 0..ENTRIES do
        found := false;
        for e: ent_t do
          if InRange(t, r, e) & o[t][e].valid & o[t][e].pending & !shown[t][e] then found := true; end;
        end;
        if found & n = 1 then
          rng2v[t] := true; n := 2;
          for e: ent_t do rng2[t][e] := InRange(t, r, e); end;
        end;
        if found & n = 0 then
          rngv[t] := true; n := 1;
          for e: ent_t do rng[t][e] := InRange(t, r, e); end;
        end;
      end;
    end;
  end;
  vst := nvst;
  prio := 1 - prio;

  -- core: commits
  for t: th_t do
    if (t = 0 & c0) | (t = 1 & c1) then
      j := Head(t);
      assert !(o[t][j].valid & o[t][j].pending) "commit of a pending entry";
      assert win[t][j].in_good & Confirmed(t, win[t][j].in_dep) "commit of a value that is not actual";
      assert win[t][j].kind != PLOAD | (win[t][j].rv_good & Confirmed(t, win[t][j].rv_dep)) "commit of a load value that is not actual";
      win[t][j].stage := RETIRED;
      undefine win[t][j].in_good; undefine win[t][j].in_dep; undefine win[t][j].pgood;
      undefine win[t][j].vdue; undefine win[t][j].vdone;
    end;
  end;

  -- core: executions read their sources as at the start of the cycle
  for t: th_t do
    for e: ent_t do
      if sel[t][e] & !acc[t][e] then
        win[t][e].in_good := !o[t][e].has_src | o[t][e-1].rv_good;
        for jj: ent_t do win[t][e].in_dep[jj] := o[t][e].has_src & o[t][e-1].rv_dep[jj]; end;
        win[t][e].stage := DONE;
        if o[t][e].kind = PLOAD then
          win[t][e].vdue := true; win[t][e].vdone := false;
        else
          win[t][e].rv_ready := true;
          win[t][e].rv_good := win[t][e].in_good;
          win[t][e].rv_dep := win[t][e].in_dep;
        end;
      end;
      if (act[t][e] = VC | act[t][e] = VM) & !sq[t][e] & !acc[t][e] then
        win[t][e].vdue := false; win[t][e].vdone := true;
        win[t][e].lastm := act[t][e] = VM;
        if act[t][e] = VM then win[t][e].mis_seen := true; end;
        win[t][e].rv_ready := true;
        win[t][e].rv_good := (act[t][e] = VM & o[t][e].in_good) | (act[t][e] = VC & o[t][e].pgood);
        win[t][e].rv_dep := o[t][e].in_dep;
      end;
      -- replays: every execution selected up to now is void
      if acc[t][e] then
        assert Explained(t, e) "replay of an instruction that rests on no mispredicted or replayed load";
        win[t][e].stage := WAITING;
        win[t][e].replayed := true;
        win[t][e].vdue := false; win[t][e].vdone := false;
        win[t][e].rv_ready := false;
        undefine win[t][e].rv_good; undefine win[t][e].rv_dep;
        undefine win[t][e].in_good; undefine win[t][e].in_dep;
      end;
    end;
  end;

  -- core: flushes
  for t: th_t do
    for e: ent_t do
      if sq[t][e] then
        assert win[t][e].stage != RETIRED "flush of a committed instruction";
        Idle(t, e);
      end;
    end;
    if ff[t] < next[t] then next[t] := ff[t]; end;
    for e: ent_t do if disp[t][e] then next[t] := e + 1; end; end;
  end;

  for t: th_t do for e: ent_t do undefine act[t][e]; end; end;
  phase := 0;
end;
end;

-- a drained thread starts again
ruleset t: th_t do
rule "restart"
  phase = 0 & win[t][(t = 0 ? ENTRIES - 1 : 1)].stage = RETIRED & !bvalid[t] & !rfv[t]
  & forall p: port_t do !(vst[p].valid & vst[p].th = t) end
  & forall e: ent_t do !misprev[t][e] end
==>
begin
  for k: tok_t do assert !live[t][k] "token still live after its load committed"; end;
  for e: ent_t do
    if win[t][e].stage != EMPTY then
      assert !(win[t][e].valid & win[t][e].pending) "pending entry after commit";
      assert !win[t][e].rstale "stale register after commit";
    end;
    Idle(t, e);
  end;
  next[t] := 0;
end;
end;

-- tokens neither lost nor duplicated
invariant "token owner"
  forall t: th_t do forall k: tok_t do live[t][k] ->
    (win[t][owner[t][k]].stage != EMPTY & win[t][owner[t][k]].valid
     & win[t][owner[t][k]].hadtok & win[t][owner[t][k]].tok = k)
  end end;

invariant "one token per load"
  forall t: th_t do forall k: tok_t do forall l: tok_t do
    (k != l & live[t][k] & live[t][l]) -> owner[t][k] != owner[t][l]
  end end end;

invariant "barrier covers pending entries"
  phase = 0 -> forall t: th_t do forall e: ent_t do
    (win[t][e].stage != EMPTY & win[t][e].valid & win[t][e].pending) -> (bvalid[t] & bid[t] < e)
  end end;

invariant "committed entries are not pending"
  forall t: th_t do forall e: ent_t do
    win[t][e].stage = RETIRED -> !(win[t][e].valid & win[t][e].pending)
  end end;

-- no deadlock: both threads can always drain
liveness "threads drain" win[0][ENTRIES-1].stage = RETIRED & win[1][1].stage = RETIRED;
