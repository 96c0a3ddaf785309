const
  NumAgents: 2;
  NumLines: 2;
  NumSets: 1;
  NumWays: 1;
  NumTrackers: 3;
  EvictReserve: 1;
  WriteBufDepth: 2;
  -- every line below CrowdedLines maps to set 0
  CrowdedLines: 2;

type
  Agent: 0..NumAgents - 1;
  LineId: 0..NumLines - 1;
  SetId: 0..NumSets - 1;
  Way: 0..NumWays - 1;
  Trk: 0..NumTrackers - 1;
  Stage: 0..4;
  BufIndex: 0..WriteBufDepth - 1;
  BufCount: 0..WriteBufDepth;

  Op: enum { OP_NONE, OP_READ, OP_EVICT };
  Kind: enum { K_NEW, K_WAKE, K_REPLAY };
  Act: enum { A_NONE, A_EXECUTE, A_CHAIN, A_REPLAY, A_COMPLETE, A_BOUNCE };
  TrkState: enum { T_IDLE, T_PIPE, T_ACTIVE, T_CHAINED, T_WOKEN, T_REPLAY_WAIT, T_REPLAY_READY };

  Entry: record
    valid: boolean;
    line: LineId;
    holders: array [Agent] of boolean;
  end;

  SetWords: array [Way] of Entry;

  Pass: record
    valid: boolean;
    kind: Kind;
    has_trk: boolean;
    trk: Trk;
    agent: Agent;
    line: LineId;
    op: Op;
    words: SetWords;
    has_pred: boolean;
    pred: Trk;
    pred_gone: boolean;
    replay_now: boolean;
    act: Act;
    write: boolean;
    way: Way;
    evict_valid: boolean;
    evict_trk: Trk;
  end;

  Tracker: record
    state: TrkState;
    evict: boolean;
    agent: Agent;
    line: LineId;
    op: Op;
    pinned: boolean;
    way: Way;
    has_succ: boolean;
    succ: Trk;
    snooped: array [Agent] of boolean;
  end;

  BufEntry: record
    set: SetId;
    way: Way;
    entry: Entry;
  end;

var
  macro: array [SetId] of SetWords;
  wbuf: array [BufIndex] of BufEntry;
  wbuf_count: BufCount;
  pipe: array [Stage] of Pass;
  trk: array [Trk] of Tracker;

  -- agents: lines held, requests outstanding, requests waiting in the ingress
  held: array [Agent] of array [LineId] of boolean;
  pending: array [Agent] of array [LineId] of Op;
  offered: array [Agent] of array [LineId] of boolean;

function SetOf(l: LineId): SetId;
begin
  if l < CrowdedLines then return 0; else return 1; endif;
end;

procedure ClearEntry(var e: Entry);
begin
  undefine e;
  e.valid := false;
end;

procedure ClearPass(s: Stage);
begin
  undefine pipe[s];
  pipe[s].valid := false;
end;

procedure ClearTrk(t: Trk);
begin
  undefine trk[t];
  trk[t].state := T_IDLE;
end;

function Busy(t: Trk): boolean;
begin
  return trk[t].state != T_IDLE;
end;

function FreeCount(): 0..NumTrackers;
var n: 0..NumTrackers;
begin
  n := 0;
  for t: Trk do if !Busy(t) then n := n + 1; endif; endfor;
  return n;
end;

function LiveEvictions(): 0..NumTrackers;
var n: 0..NumTrackers;
begin
  n := 0;
  for t: Trk do if Busy(t) & trk[t].evict then n := n + 1; endif; endfor;
  return n;
end;

-- the filter as the agents see it: the macro with the buffered writes applied
function Logical(s: SetId; w: Way): Entry;
var e: Entry;
begin
  e := macro[s][w];
  for i: BufIndex do
    if i < wbuf_count & wbuf[i].set = s & wbuf[i].way = w then e := wbuf[i].entry; endif;
  endfor;
  return e;
end;

function Lists(l: LineId; a: Agent): boolean;
var e: Entry;
begin
  for w: Way do
    e := Logical(SetOf(l), w);
    if e.valid & e.line = l & e.holders[a] then return true; endif;
  endfor;
  return false;
end;

function Duplicate(s: SetId; v: Way; w: Way): boolean;
var x: Entry;
    y: Entry;
begin
  x := Logical(s, v);
  y := Logical(s, w);
  return x.valid & y.valid & x.line = y.line;
end;

function SetInFlight(s: SetId): boolean;
begin
  for st: Stage do
    if pipe[st].valid & SetOf(pipe[st].line) = s then return true; endif;
  endfor;
  for i: BufIndex do
    if i < wbuf_count & wbuf[i].set = s then return true; endif;
  endfor;
  return false;
end;

function PassesInFlight(): 0..5;
var n: 0..5;
begin
  n := 0;
  for st: Stage do if pipe[st].valid then n := n + 1; endif; endfor;
  return n;
end;

-- a pass may enter P0: same-set interlock and room for its write
function CanEnter(l: LineId): boolean;
begin
  return !SetInFlight(SetOf(l)) & wbuf_count + PassesInFlight() < WriteBufDepth + 1;
end;

-- P3 may take the highest free tracker in the same cycle, so P0 leaves it alone then
function Admit(): boolean;
var reserve: 0..NumTrackers;
    held_back: 0..1;
begin
  if LiveEvictions() >= EvictReserve then reserve := 0; else reserve := EvictReserve - LiveEvictions(); endif;
  if pipe[3].valid then held_back := 1; else held_back := 0; endif;
  return FreeCount() >= reserve + held_back + 1;
end;

function LowestFree(): Trk;
var r: Trk;
begin
  r := NumTrackers - 1;
  for t: Trk do
    if !Busy(NumTrackers - 1 - t) then r := NumTrackers - 1 - t; endif;
  endfor;
  return r;
end;

function HighestFree(): Trk;
var r: Trk;
begin
  r := 0;
  for t: Trk do if !Busy(t) then r := t; endif; endfor;
  return r;
end;

function Pinned(s: SetId; w: Way): boolean;
begin
  return exists t: Trk do Busy(t) & trk[t].pinned & SetOf(trk[t].line) = s & trk[t].way = w endexists;
end;

-- a tracker frees: wake its successor, release replay waiters, clear hazards in flight

procedure FreeTrk(t: Trk);
var s: Trk;
begin
  if trk[t].has_succ then
    s := trk[t].succ;
    assert trk[s].state = T_CHAINED "successor not waiting";
    trk[s].state := T_WOKEN;
    -- the woken successor keeps the way until its own pass decides
    trk[s].pinned := trk[t].pinned;
    if trk[t].pinned then trk[s].way := trk[t].way; endif;
  endif;
  for r: Trk do
    if trk[r].state = T_REPLAY_WAIT & (trk[t].evict | SetOf(trk[r].line) = SetOf(trk[t].line)) then
      trk[r].state := T_REPLAY_READY;
    endif;
  endfor;
  -- a pass that decided to replay is released by a free it has not yet seen
  if pipe[4].valid & pipe[4].act = A_REPLAY & (trk[t].evict | SetOf(pipe[4].line) = SetOf(trk[t].line)) then
    pipe[4].replay_now := true;
  endif;
  for st: Stage do
    if pipe[st].valid & pipe[st].has_pred & pipe[st].pred = t then
      if st = 4 & pipe[st].act = A_CHAIN then
        -- the pass already decided to chain: it is woken at P4 and takes over the pin
        pipe[st].pred_gone := true;
        trk[pipe[st].trk].pinned := trk[t].pinned;
        if trk[t].pinned then trk[pipe[st].trk].way := trk[t].way; endif;
      else
        pipe[st].has_pred := false;
        undefine pipe[st].pred;
      endif;
    endif;
  endfor;
  ClearTrk(t);
end;

-- P1: hazard compare against live trackers on the same line

procedure HazardP1();
begin
  -- a re-entry is already the head of its line: the trackers after it are its own successors
  if pipe[1].valid & pipe[1].kind = K_NEW then
    pipe[1].has_pred := false;
    for t: Trk do
      if Busy(t) & trk[t].line = pipe[1].line & !trk[t].has_succ & trk[t].state != T_PIPE
         & !(pipe[1].has_trk & pipe[1].trk = t) then
        assert !pipe[1].has_pred "two chain tails for one line";
        pipe[1].has_pred := true;
        pipe[1].pred := t;
      endif;
    endfor;
  endif;
end;

-- P3: decide from the words read at P0; victim is the chosen way when a miss meets a full set

procedure DecideP3(victim: Way);
var hit: boolean;
    hit_way: Way;
    free_way: boolean;
    fw: Way;
    e: Entry;
    t: Trk;
begin
  if !pipe[3].valid then return; endif;
  alias p: pipe[3] do
  hit := false;
  free_way := false;
  for w: Way do
    if p.words[w].valid & p.words[w].line = p.line then hit := true; hit_way := w; endif;
    if !p.words[w].valid & !free_way then free_way := true; fw := w; endif;
  endfor;
  p.write := false;
  p.evict_valid := false;

  if p.has_pred then
    if p.has_trk then
      p.act := A_CHAIN;
    elsif FreeCount() > 0 then
      -- an Evict that must chain takes a tracker now
      t := HighestFree();
      trk[t].state := T_PIPE;
      trk[t].evict := false;
      trk[t].agent := p.agent;
      trk[t].line := p.line;
      trk[t].op := p.op;
      trk[t].pinned := false;
      trk[t].has_succ := false;
      p.has_trk := true;
      p.trk := t;
      p.act := A_CHAIN;
    else
      p.act := A_BOUNCE;
    endif;

  elsif p.op = OP_EVICT then
    p.act := A_COMPLETE;
    if hit then
      p.write := true;
      p.way := hit_way;
    endif;

  elsif hit then
    p.act := A_EXECUTE;
    p.write := true;
    p.way := hit_way;

  elsif free_way then
    p.act := A_EXECUTE;
    p.write := true;
    p.way := fw;

  elsif Pinned(SetOf(p.line), victim) | FreeCount() = 0 then
    p.act := A_REPLAY;

  else
    e := p.words[victim];
    assert !exists s: Trk do Busy(s) & trk[s].line = e.line endexists "victim line has a live tracker";
    t := HighestFree();
    trk[t].state := T_PIPE;
    trk[t].evict := true;
    undefine trk[t].agent;
    trk[t].line := e.line;
    trk[t].op := OP_NONE;
    trk[t].pinned := false;
    trk[t].has_succ := false;
    for a: Agent do trk[t].snooped[a] := e.holders[a]; endfor;
    p.evict_valid := true;
    p.evict_trk := t;
    p.act := A_EXECUTE;
    p.write := true;
    p.way := victim;
  endif;
  endalias;
end;

-- P4: the final SF entry is posted to the write buffer and the trackers act

procedure ActP4();
var e: Entry;
    s: SetId;
begin
  if !pipe[4].valid then return; endif;
  alias p: pipe[4] do
  s := SetOf(p.line);
  for w: Way do
    assert Logical(s, w) = p.words[w] "set changed between its read and its write";
  endfor;

  if p.write then
    e := p.words[p.way];
    if p.op = OP_READ then
      if !(e.valid & e.line = p.line) then
        ClearEntry(e);
        e.valid := true;
        e.line := p.line;
        for a: Agent do e.holders[a] := false; endfor;
      endif;
      e.holders[p.agent] := true;
    else
      e.holders[p.agent] := false;
      if forall a: Agent do !e.holders[a] endforall then ClearEntry(e); endif;
    endif;
    assert wbuf_count < WriteBufDepth "write buffer overflow";
    wbuf[wbuf_count].set := s;
    wbuf[wbuf_count].way := p.way;
    wbuf[wbuf_count].entry := e;
    wbuf_count := wbuf_count + 1;
  endif;

  if p.evict_valid then
    trk[p.evict_trk].state := T_ACTIVE;
  endif;

  switch p.act
  case A_EXECUTE:
    trk[p.trk].state := T_ACTIVE;
    trk[p.trk].pinned := true;
    trk[p.trk].way := p.way;
  case A_CHAIN:
    if p.pred_gone then
      trk[p.trk].state := T_WOKEN;
    else
      assert Busy(p.pred) & !trk[p.pred].has_succ "chain onto a freed or taken tracker";
      trk[p.pred].has_succ := true;
      trk[p.pred].succ := p.trk;
      trk[p.trk].state := T_CHAINED;
      trk[p.trk].pinned := false;
    endif;
  case A_REPLAY:
    if p.replay_now then
      trk[p.trk].state := T_REPLAY_READY;
    else
      trk[p.trk].state := T_REPLAY_WAIT;
    endif;
    trk[p.trk].pinned := false;
  case A_COMPLETE:
    -- Evict: Comp at once, and a tracker it held frees after this write
    pending[p.agent][p.line] := OP_NONE;
    if p.has_trk then FreeTrk(p.trk); endif;
  case A_BOUNCE:
    offered[p.agent][p.line] := true;
  endswitch;
  endalias;
end;

procedure Advance(enter: boolean; kind: Kind; t: Trk; a: Agent; l: LineId; op: Op; victim: Way);
var n: Trk;
begin
  ActP4();
  DecideP3(victim);
  HazardP1();

  -- write buffer drains when P0 does not read the bank
  if !enter & wbuf_count > 0 then
    macro[wbuf[0].set][wbuf[0].way] := wbuf[0].entry;
    for i: BufIndex do
      if i + 1 < wbuf_count then wbuf[i] := wbuf[i + 1]; endif;
    endfor;
    wbuf_count := wbuf_count - 1;
    undefine wbuf[wbuf_count];
  endif;

  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  pipe[2] := pipe[1];
  pipe[1] := pipe[0];
  ClearPass(0);

  if enter then
    pipe[0].valid := true;
    pipe[0].kind := kind;
    pipe[0].agent := a;
    pipe[0].line := l;
    pipe[0].op := op;
    pipe[0].words := macro[SetOf(l)];
    pipe[0].has_pred := false;
    pipe[0].pred_gone := false;
    pipe[0].replay_now := false;
    pipe[0].act := A_NONE;
    pipe[0].write := false;
    pipe[0].evict_valid := false;
    if kind = K_NEW then
      offered[a][l] := false;
      if op = OP_READ then
        n := LowestFree();
        assert !Busy(n) "P0 and P3 took one tracker";
        pipe[0].has_trk := true;
        pipe[0].trk := n;
        trk[n].state := T_PIPE;
        trk[n].evict := false;
        trk[n].agent := a;
        trk[n].line := l;
        trk[n].op := op;
        trk[n].pinned := false;
        trk[n].has_succ := false;
      else
        pipe[0].has_trk := false;
      endif;
    else
      pipe[0].has_trk := true;
      pipe[0].trk := t;
      trk[t].state := T_PIPE;
    endif;
  endif;
end;

function ReentryReady(): boolean;
begin
  return exists t: Trk do
    (trk[t].state = T_WOKEN | trk[t].state = T_REPLAY_READY) & CanEnter(trk[t].line)
  endexists;
end;

startstate
begin
  for s: SetId do for w: Way do ClearEntry(macro[s][w]); endfor; endfor;
  for i: BufIndex do undefine wbuf[i]; endfor;
  wbuf_count := 0;
  for st: Stage do ClearPass(st); endfor;
  for t: Trk do ClearTrk(t); endfor;
  for a: Agent do for l: LineId do
    held[a][l] := false;
    pending[a][l] := OP_NONE;
    offered[a][l] := false;
  endfor; endfor;
end;

-- one clock cycle, with P0 taking a re-entry, a new request or nothing

ruleset victim: Way do
  ruleset t: Trk do
    rule "cycle with a re-entry"
      (trk[t].state = T_WOKEN | trk[t].state = T_REPLAY_READY) & CanEnter(trk[t].line)
    ==>
    var kind: Kind;
    begin
      if trk[t].state = T_WOKEN then kind := K_WAKE; else kind := K_REPLAY; endif;
      Advance(true, kind, t, trk[t].agent, trk[t].line, trk[t].op, victim);
    end;
  endruleset;

  ruleset a: Agent; l: LineId do
    rule "cycle with a new request"
      offered[a][l] & !ReentryReady() & CanEnter(l) & (pending[a][l] = OP_EVICT | Admit())
    ==>
    begin
      Advance(true, K_NEW, 0, a, l, pending[a][l], victim);
    end;
  endruleset;

  rule "cycle without a pass entering"
    PassesInFlight() > 0 | wbuf_count > 0
  ==>
  begin
    Advance(false, K_NEW, 0, 0, 0, OP_NONE, victim);
  end;
endruleset;

-- agents and the rest of the home, between cycles

ruleset a: Agent; l: LineId do
  rule "agent reads a line"
    !held[a][l] & pending[a][l] = OP_NONE
  ==>
  begin
    pending[a][l] := OP_READ;
    offered[a][l] := true;
  end;

  rule "agent evicts a line"
    held[a][l] & pending[a][l] = OP_NONE
  ==>
  begin
    held[a][l] := false;
    pending[a][l] := OP_EVICT;
    offered[a][l] := true;
  end;

  rule "agent answers a back-invalidation"
    exists t: Trk do trk[t].state = T_ACTIVE & trk[t].evict & trk[t].line = l & trk[t].snooped[a] endexists
  ==>
  begin
    held[a][l] := false;
    for t: Trk do
      if trk[t].state = T_ACTIVE & trk[t].evict & trk[t].line = l then trk[t].snooped[a] := false; endif;
    endfor;
  end;
endruleset;

ruleset t: Trk do
  rule "tracker completes"
    trk[t].state = T_ACTIVE & (!trk[t].evict | forall a: Agent do !trk[t].snooped[a] endforall)
  ==>
  begin
    if !trk[t].evict then
      if trk[t].op = OP_READ then held[trk[t].agent][trk[t].line] := true; endif;
      pending[trk[t].agent][trk[t].line] := OP_NONE;
    endif;
    FreeTrk(t);
  end;
endruleset;

-- properties

invariant "inclusion"
  forall a: Agent do forall l: LineId do
    !held[a][l] | Lists(l, a)
    | exists t: Trk do trk[t].state = T_ACTIVE & trk[t].evict & trk[t].line = l & trk[t].snooped[a] endexists
  endforall endforall;

invariant "at most one active tracker per line"
  forall s: Trk do forall t: Trk do
    s = t | trk[s].state != T_ACTIVE | trk[t].state != T_ACTIVE | trk[s].line != trk[t].line
  endforall endforall;

invariant "a line has at most one entry"
  forall s: SetId do forall v: Way do forall w: Way do
    v = w | !Duplicate(s, v, w)
  endforall endforall endforall;

invariant "one pass per set in flight"
  forall x: Stage do forall y: Stage do
    x = y | !pipe[x].valid | !pipe[y].valid | SetOf(pipe[x].line) != SetOf(pipe[y].line)
  endforall endforall;

liveness "every request can complete"
  forall a: Agent do forall l: LineId do pending[a][l] = OP_NONE endforall endforall;
