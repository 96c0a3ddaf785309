const
  NumAgents: 3;
  NumLines: 2;
  SfCapacity: 1;
  QueueDepth: 4;
  -- the quick run: one line carries requests and a miss on the other is the eviction rule below
  BothLines: false;
  -- requests outstanding at once, over every agent and line
  MaxOutstanding: 2;
  -- CleanShared from S and E, MakeUnique from S and O, and full-line I/O writes
  EveryRequest: false;
  PairVector: true;
  -- false limits the caching agents to ReadShared, ReadUnique, CleanUnique, WriteBackFull and Evict
  AllOps: true;

type
  Agent: scalarset(NumAgents);
  Line: scalarset(NumLines);
  Value: 0..1;
  QueueIndex: 0..QueueDepth - 1;
  QueueCount: 0..QueueDepth;

  CState: enum { C_I, C_S, C_E, C_O, C_M };
  SfState: enum { SF_I, SF_S, SF_U, SF_O };

  ReqOp: enum {
    R_NONE,
    R_READ_SHARED, R_READ_UNIQUE, R_CLEAN_UNIQUE, R_MAKE_UNIQUE,
    R_WRITE_BACK, R_WRITE_CLEAN, R_EVICT,
    R_CLEAN_SHARED, R_CLEAN_INVALID, R_MAKE_INVALID,
    R_ATOMIC,
    R_IO_READ, R_IO_WRITE_FULL, R_IO_WRITE_PARTIAL
  };

  SnpOp: enum { S_NONE, S_SHARED, S_UNIQUE, S_ONCE, S_CLEAN_SHARED, S_CLEAN_INVALID, S_MAKE_INVALID };

  RspOp: enum { O_NONE, O_COMP, O_COMP_DBID };

  -- channel slots: at most one message of each kind per agent and line
  SnpMsg: record
    op: SnpOp;
    fwd: boolean;
    requester: Agent;
  end;

  SnpRspMsg: record
    valid: boolean;
    kept: CState;
    fwded: boolean;
    has_data: boolean;
    dirty: boolean;
    data: Value;
  end;

  RspMsg: record
    op: RspOp;
    grant: CState;
  end;

  DataMsg: record
    valid: boolean;
    grant: CState;
    data: Value;
  end;

  CopyMsg: record
    valid: boolean;
    cancel: boolean;
    dirty: boolean;
    data: Value;
  end;

  AgentLine: record
    state: CState;
    data: Value;
    pending: ReqOp;
  end;

  SfEntry: record
    state: SfState;
    vector: boolean;
    holders: array [Agent] of boolean;
    owner: Agent;
  end;

  Requester: record
    op: ReqOp;
    io: boolean;
    agent: Agent;
  end;

  Phase: enum { P_IDLE, P_SNOOP, P_ACK };

  Tracker: record
    phase: Phase;
    evict: boolean;
    req: Requester;
    waiting: array [Agent] of boolean;
    fwded: boolean;
    data_sent: boolean;
    exact: boolean;
    any_dirty: boolean;
    buf_valid: boolean;
    buf_dirty: boolean;
    buf_data: Value;
    copy_wait: boolean;
    copy_valid: boolean;
    copy_dirty: boolean;
    copy_data: Value;
    acked: boolean;
  end;

var
  cache: array [Agent] of array [Line] of AgentLine;
  io_pending: array [Line] of ReqOp;
  io_done: array [Line] of boolean;

  req_ch: array [Agent] of array [Line] of ReqOp;
  io_req_ch: array [Line] of ReqOp;
  snp_ch: array [Agent] of array [Line] of SnpMsg;
  snp_rsp_ch: array [Agent] of array [Line] of SnpRspMsg;
  ack_ch: array [Agent] of array [Line] of boolean;
  rsp_ch: array [Agent] of array [Line] of RspMsg;
  dat_ch: array [Agent] of array [Line] of DataMsg;
  copy_ch: array [Agent] of array [Line] of CopyMsg;

  sf: array [Line] of SfEntry;
  queue: array [Line] of array [QueueIndex] of Requester;
  queue_count: array [Line] of QueueCount;
  trk: array [Line] of Tracker;

  -- the one line that carries requests in the quick run
  request_line: Line;

  memory: array [Line] of Value;
  latest: array [Line] of Value;
  dead: array [Line] of boolean;

-- helpers

function Other(value: Value): Value;
begin
  if value = 0 then return 1; else return 0; endif;
end;

procedure Flip(var value: Value);
begin
  if !isundefined(value) then value := Other(value); endif;
end;

-- values are only ever compared, so a line whose latest value is 1 is stored with every value
-- of the line inverted, which halves the states per line
procedure Canonical(l: Line);
begin
  if latest[l] = 0 then return; endif;
  Flip(memory[l]);
  Flip(latest[l]);
  for a: Agent do
    Flip(cache[a][l].data);
    Flip(snp_rsp_ch[a][l].data);
    Flip(dat_ch[a][l].data);
    Flip(copy_ch[a][l].data);
  endfor;
  Flip(trk[l].buf_data);
  Flip(trk[l].copy_data);
end;

function Valid(state: CState): boolean;
begin
  return state != C_I;
end;

function Dirty(state: CState): boolean;
begin
  return state = C_M | state = C_O;
end;

function Doomed(a: Agent; l: Line): boolean;
begin
  return snp_ch[a][l].op = S_UNIQUE | snp_ch[a][l].op = S_CLEAN_INVALID | snp_ch[a][l].op = S_MAKE_INVALID;
end;

function Listed(l: Line; a: Agent): boolean;
begin
  return sf[l].state != SF_I & sf[l].holders[a];
end;

function ExactlyListed(l: Line; a: Agent): boolean;
begin
  return Listed(l, a) & !sf[l].vector;
end;

function HolderCount(l: Line): 0..NumAgents;
var count: 0..NumAgents;
begin
  count := 0;
  for a: Agent do
    if sf[l].holders[a] then count := count + 1; endif;
  endfor;
  return count;
end;

function OwnerKnown(l: Line): boolean;
begin
  -- pointer mode knows its owner; an exact or pair vector knows it only in U
  if PairVector then
    return !sf[l].vector;
  else
    return sf[l].state = SF_U;
  endif;
end;

function MaySend(state: CState; op: ReqOp): boolean;
begin
  if !AllOps & !(op = R_READ_SHARED | op = R_READ_UNIQUE | op = R_CLEAN_UNIQUE | op = R_WRITE_BACK | op = R_EVICT) then
    return false;
  endif;
  switch state
  case C_I:
    return op = R_READ_SHARED | op = R_READ_UNIQUE | op = R_MAKE_UNIQUE | op = R_CLEAN_SHARED
         | op = R_CLEAN_INVALID | op = R_MAKE_INVALID | op = R_ATOMIC;
  case C_S:
    return op = R_CLEAN_UNIQUE | op = R_EVICT | (EveryRequest & (op = R_CLEAN_SHARED | op = R_MAKE_UNIQUE));
  case C_E:
    return op = R_EVICT | (EveryRequest & op = R_CLEAN_SHARED);
  case C_O:
    return op = R_CLEAN_UNIQUE | op = R_WRITE_BACK | op = R_WRITE_CLEAN | (EveryRequest & op = R_MAKE_UNIQUE);
  case C_M:
    return op = R_WRITE_BACK | op = R_WRITE_CLEAN;
  endswitch;
  return false;
end;

function Outstanding(): 0..NumAgents * NumLines + NumLines;
var count: 0..NumAgents * NumLines + NumLines;
begin
  count := 0;
  for l: Line do
    if io_pending[l] != R_NONE then count := count + 1; endif;
    for a: Agent do
      if cache[a][l].pending != R_NONE then count := count + 1; endif;
    endfor;
  endfor;
  return count;
end;

function EntriesUsed(): 0..NumLines;
var count: 0..NumLines;
begin
  count := 0;
  for l: Line do
    if sf[l].state != SF_I then count := count + 1; endif;
  endfor;
  return count;
end;

function TrkBusy(l: Line): boolean;
begin
  return trk[l].phase != P_IDLE;
end;

function LineQuiet(l: Line): boolean;
begin
  return !TrkBusy(l) & queue_count[l] = 0 & io_pending[l] = R_NONE & io_req_ch[l] = R_NONE & !io_done[l]
    & forall a: Agent do
        cache[a][l].pending = R_NONE & req_ch[a][l] = R_NONE & snp_ch[a][l].op = S_NONE
        & !snp_rsp_ch[a][l].valid & !ack_ch[a][l] & rsp_ch[a][l].op = O_NONE
        & !dat_ch[a][l].valid & !copy_ch[a][l].valid
      endforall;
end;

procedure ClearSf(l: Line);
begin
  undefine sf[l];
  sf[l].state := SF_I;
  sf[l].vector := false;
  for a: Agent do sf[l].holders[a] := false; endfor;
end;

procedure ClearTrk(l: Line);
begin
  undefine trk[l];
  trk[l].phase := P_IDLE;
  for a: Agent do trk[l].waiting[a] := false; endfor;
end;

procedure ClearSnp(a: Agent; l: Line);
begin
  undefine snp_ch[a][l];
  snp_ch[a][l].op := S_NONE;
end;

procedure ClearSnpRsp(a: Agent; l: Line);
begin
  undefine snp_rsp_ch[a][l];
  snp_rsp_ch[a][l].valid := false;
end;

procedure ClearRsp(a: Agent; l: Line);
begin
  undefine rsp_ch[a][l];
  rsp_ch[a][l].op := O_NONE;
end;

procedure ClearDat(a: Agent; l: Line);
begin
  undefine dat_ch[a][l];
  dat_ch[a][l].valid := false;
end;

procedure ClearCopy(a: Agent; l: Line);
begin
  undefine copy_ch[a][l];
  copy_ch[a][l].valid := false;
end;

procedure Normalize(l: Line);
begin
  -- the owner pointer means something only in U and O of pointer mode, and in U of an exact vector
  if sf[l].state = SF_I then
    ClearSf(l);
  elsif sf[l].state = SF_S | sf[l].vector | (!PairVector & sf[l].state = SF_O) then
    undefine sf[l].owner;
  endif;
end;

procedure SetState(a: Agent; l: Line; state: CState);
begin
  cache[a][l].state := state;
  if state = C_I then undefine cache[a][l].data; endif;
end;

procedure SendSnoop(l: Line; a: Agent; op: SnpOp; fwd: boolean; requester: Agent);
begin
  assert snp_ch[a][l].op = S_NONE "second snoop to one agent and line";
  snp_ch[a][l].op := op;
  snp_ch[a][l].fwd := fwd;
  if fwd then snp_ch[a][l].requester := requester; endif;
  trk[l].waiting[a] := true;
end;

procedure SendComp(a: Agent; l: Line; op: RspOp; grant: CState);
begin
  assert rsp_ch[a][l].op = O_NONE "response slot busy";
  rsp_ch[a][l].op := op;
  if op = O_COMP then rsp_ch[a][l].grant := grant; endif;
end;

procedure SendData(a: Agent; l: Line; grant: CState; data: Value);
begin
  assert !dat_ch[a][l].valid "second CompData for one request";
  dat_ch[a][l].valid := true;
  dat_ch[a][l].grant := grant;
  dat_ch[a][l].data := data;
end;

-- snoop filter updates

-- three agents cannot reach a third holder with a partner listed, so a second holder may also switch
procedure AddHolder(l: Line; a: Agent; wide: boolean);
begin
  sf[l].holders[a] := true;
  if PairVector & !sf[l].vector & (HolderCount(l) > 2 | (wide & HolderCount(l) > 1)) then
    sf[l].vector := true;
  endif;
  -- a pair vector lists the partner of every holder; model it as listing every agent
  if PairVector & sf[l].vector then
    for b: Agent do sf[l].holders[b] := true; endfor;
  endif;
end;

procedure SetUnique(l: Line; a: Agent);
begin
  for b: Agent do sf[l].holders[b] := false; endfor;
  sf[l].state := SF_U;
  sf[l].vector := false;
  sf[l].holders[a] := true;
  sf[l].owner := a;
end;

procedure RemoveHolder(l: Line; a: Agent);
begin
  if sf[l].state = SF_I | (PairVector & sf[l].vector) | !sf[l].holders[a] then
    return;
  endif;
  sf[l].holders[a] := false;
  if HolderCount(l) = 0 then
    ClearSf(l);
  elsif PairVector & (sf[l].state = SF_U | sf[l].state = SF_O) & sf[l].owner = a then
    -- the owner pointer left: memory is current once its copy-back lands
    sf[l].state := SF_S;
  endif;
  Normalize(l);
end;

-- every holder except the requester, as the home never snoops it
function Targets(l: Line; r: Requester; a: Agent): boolean;
begin
  return Listed(l, a) & (r.io | r.agent != a);
end;

-- eviction of another line's entry for a miss on a full filter

function VictimExists(l: Line): boolean;
begin
  return exists v: Line do v != l & sf[v].state != SF_I & !TrkBusy(v) endexists;
end;

procedure StartEviction(v: Line);
begin
  ClearTrk(v);
  trk[v].phase := P_SNOOP;
  trk[v].evict := true;
  trk[v].buf_valid := false;
  trk[v].buf_dirty := false;
  trk[v].copy_wait := false;
  for a: Agent do
    if sf[v].holders[a] then
      SendSnoop(v, a, S_CLEAN_INVALID, false, a);
    endif;
  endfor;
  ClearSf(v);
end;

function NeedsEntry(l: Line; r: Requester): boolean;
begin
  return sf[l].state = SF_I & (r.op = R_READ_SHARED | r.op = R_READ_UNIQUE | r.op = R_CLEAN_UNIQUE | r.op = R_MAKE_UNIQUE);
end;

-- the choice to switch to the vector exists only for a ReadShared that adds a second holder
function WideChoice(l: Line): boolean;
begin
  return PairVector & queue[l][0].op = R_READ_SHARED & sf[l].state != SF_I & !sf[l].vector
    & HolderCount(l) = 1 & !sf[l].holders[queue[l][0].agent];
end;

function CanStart(l: Line): boolean;
begin
  if TrkBusy(l) | queue_count[l] = 0 then return false; endif;
  if !NeedsEntry(l, queue[l][0]) then return true; endif;
  return EntriesUsed() < SfCapacity | VictimExists(l);
end;

procedure Allocate(l: Line);
var done: boolean;
begin
  if EntriesUsed() >= SfCapacity then
    done := false;
    for v: Line do
      if !done & v != l & sf[v].state != SF_I & !TrkBusy(v) then
        StartEviction(v);
        done := true;
      endif;
    endfor;
  endif;
end;

procedure PopQueue(l: Line);
begin
  for i: QueueIndex do
    if i < QueueDepth - 1 then
      queue[l][i] := queue[l][i + 1];
    endif;
  endfor;
  undefine queue[l][QueueDepth - 1];
  queue[l][QueueDepth - 1].op := R_NONE;
  queue_count[l] := queue_count[l] - 1;
end;

-- home: start the head of a line's chain (the pass through P0 to P4)

procedure StartUniqueRead(l: Line; r: Requester);
var owner_known: boolean;
begin
  -- ReadUnique, and CleanUnique without an exact listing
  owner_known := false;
  if sf[l].state = SF_U | sf[l].state = SF_O then
    owner_known := OwnerKnown(l) & sf[l].owner != r.agent;
  endif;
  switch sf[l].state
  case SF_I:
    Allocate(l);
    SendData(r.agent, l, C_E, memory[l]);
    trk[l].data_sent := true;
  case SF_S:
    for a: Agent do
      if Targets(l, r, a) then SendSnoop(l, a, S_UNIQUE, false, r.agent); endif;
    endfor;
    SendData(r.agent, l, C_E, memory[l]);
    trk[l].data_sent := true;
  case SF_U, SF_O:
    for a: Agent do
      if Targets(l, r, a) then
        if owner_known & sf[l].owner != a then
          SendSnoop(l, a, S_UNIQUE, false, r.agent);
        else
          SendSnoop(l, a, S_UNIQUE, true, r.agent);
        endif;
      endif;
    endfor;
  endswitch;
  SetUnique(l, r.agent);
end;

procedure StartHead(l: Line; wide: boolean);
var r: Requester;
begin
  r := queue[l][0];
  PopQueue(l);
  ClearTrk(l);
  trk[l].phase := P_SNOOP;
  trk[l].evict := false;
  trk[l].req := r;
  trk[l].fwded := false;
  trk[l].data_sent := false;
  trk[l].exact := false;
  trk[l].any_dirty := false;
  trk[l].buf_valid := false;
  trk[l].buf_dirty := false;
  trk[l].copy_wait := false;
  trk[l].copy_valid := false;
  trk[l].acked := false;

  switch r.op
  case R_READ_SHARED:
    switch sf[l].state
    case SF_I:
      Allocate(l);
      SendData(r.agent, l, C_E, memory[l]);
      trk[l].data_sent := true;
      SetUnique(l, r.agent);
    case SF_S:
      SendData(r.agent, l, C_S, memory[l]);
      trk[l].data_sent := true;
      AddHolder(l, r.agent, wide);
    case SF_U, SF_O:
      if OwnerKnown(l) then
        if sf[l].owner != r.agent then
          SendSnoop(l, sf[l].owner, S_SHARED, true, r.agent);
        endif;
      else
        for a: Agent do
          if Targets(l, r, a) then SendSnoop(l, a, S_SHARED, true, r.agent); endif;
        endfor;
      endif;
      sf[l].state := SF_O;
      AddHolder(l, r.agent, wide);
    endswitch;

  case R_READ_UNIQUE:
    StartUniqueRead(l, r);

  case R_CLEAN_UNIQUE:
    if ExactlyListed(l, r.agent) then
      trk[l].exact := true;
      for a: Agent do
        if Targets(l, r, a) then SendSnoop(l, a, S_MAKE_INVALID, false, r.agent); endif;
      endfor;
      SetUnique(l, r.agent);
    else
      StartUniqueRead(l, r);
    endif;

  case R_MAKE_UNIQUE:
    if sf[l].state = SF_I then Allocate(l); endif;
    for a: Agent do
      if Targets(l, r, a) then SendSnoop(l, a, S_MAKE_INVALID, false, r.agent); endif;
    endfor;
    SetUnique(l, r.agent);
    dead[l] := true;

  case R_WRITE_BACK:
    RemoveHolder(l, r.agent);
    SendComp(r.agent, l, O_COMP_DBID, C_I);
    trk[l].copy_wait := true;

  case R_WRITE_CLEAN:
    if sf[l].state = SF_O & OwnerKnown(l) & sf[l].owner = r.agent then
      sf[l].state := SF_S;
    endif;
    SendComp(r.agent, l, O_COMP_DBID, C_I);
    trk[l].copy_wait := true;

  case R_EVICT:
    -- chained behind a busy line: takes a tracker and completes at once
    RemoveHolder(l, r.agent);
    SendComp(r.agent, l, O_COMP, C_I);
    ClearTrk(l);

  case R_CLEAN_SHARED:
    for a: Agent do
      if Targets(l, r, a) then SendSnoop(l, a, S_CLEAN_SHARED, false, r.agent); endif;
    endfor;
    if sf[l].state = SF_O | (sf[l].state = SF_U & sf[l].owner != r.agent) then
      sf[l].state := SF_S;
    endif;

  case R_CLEAN_INVALID:
    for a: Agent do
      if Targets(l, r, a) then SendSnoop(l, a, S_CLEAN_INVALID, false, r.agent); endif;
    endfor;
    ClearSf(l);

  case R_MAKE_INVALID:
    for a: Agent do
      if Targets(l, r, a) then SendSnoop(l, a, S_MAKE_INVALID, false, r.agent); endif;
    endfor;
    ClearSf(l);
    dead[l] := true;

  case R_ATOMIC:
    for a: Agent do
      if Targets(l, r, a) then SendSnoop(l, a, S_UNIQUE, false, r.agent); endif;
    endfor;
    ClearSf(l);
    SendComp(r.agent, l, O_COMP_DBID, C_I);
    trk[l].copy_wait := true;

  case R_IO_READ:
    if sf[l].state = SF_U | sf[l].state = SF_O then
      if OwnerKnown(l) then
        SendSnoop(l, sf[l].owner, S_ONCE, false, sf[l].owner);
      else
        for a: Agent do
          if Listed(l, a) then SendSnoop(l, a, S_ONCE, false, a); endif;
        endfor;
      endif;
    endif;

  case R_IO_WRITE_FULL:
    for a: Agent do
      if Listed(l, a) then SendSnoop(l, a, S_MAKE_INVALID, false, a); endif;
    endfor;
    ClearSf(l);
    dead[l] := true;

  case R_IO_WRITE_PARTIAL:
    for a: Agent do
      if Listed(l, a) then SendSnoop(l, a, S_UNIQUE, false, a); endif;
    endfor;
    ClearSf(l);
  endswitch;
  Normalize(l);
end;

-- home: every snoop response and any copy-back or operand data are in

procedure WriteMemory(l: Line; data: Value);
begin
  assert dead[l] | data = latest[l] "stale data written to memory";
  memory[l] := data;
end;

procedure FinishSnoop(l: Line);
var r: Requester;
    base: Value;
    grant: CState;
begin
  r := trk[l].req;
  if trk[l].evict then
    if trk[l].buf_dirty then WriteMemory(l, trk[l].buf_data); endif;
    ClearTrk(l);
    return;
  endif;

  switch r.op
  case R_READ_SHARED:
    if !trk[l].data_sent & !trk[l].fwded then
      assert dead[l] | memory[l] = latest[l] "ReadShared reads stale memory";
      SendData(r.agent, l, C_S, memory[l]);
    endif;
    trk[l].phase := P_ACK;

  case R_READ_UNIQUE, R_CLEAN_UNIQUE:
    if trk[l].exact then
      if trk[l].any_dirty then grant := C_M; else grant := C_E; endif;
      SendComp(r.agent, l, O_COMP, grant);
    elsif !trk[l].data_sent & !trk[l].fwded then
      SendData(r.agent, l, C_E, memory[l]);
    endif;
    trk[l].phase := P_ACK;

  case R_MAKE_UNIQUE:
    SendComp(r.agent, l, O_COMP, C_M);
    trk[l].phase := P_ACK;

  case R_WRITE_BACK:
    if trk[l].copy_dirty then WriteMemory(l, trk[l].copy_data); endif;
    ClearTrk(l);

  case R_WRITE_CLEAN:
    -- the agent kept the line in E and may have written it again since
    if trk[l].copy_dirty then memory[l] := trk[l].copy_data; endif;
    ClearTrk(l);

  case R_CLEAN_SHARED, R_CLEAN_INVALID:
    if trk[l].buf_dirty then WriteMemory(l, trk[l].buf_data); endif;
    SendComp(r.agent, l, O_COMP, C_I);
    ClearTrk(l);

  case R_MAKE_INVALID:
    latest[l] := memory[l];
    dead[l] := false;
    SendComp(r.agent, l, O_COMP, C_I);
    ClearTrk(l);

  case R_ATOMIC:
    if trk[l].buf_dirty then base := trk[l].buf_data; else base := memory[l]; endif;
    assert base = latest[l] "atomic operates on a stale value";
    memory[l] := Other(base);
    latest[l] := Other(base);
    SendData(r.agent, l, C_I, base);
    ClearTrk(l);

  case R_IO_READ:
    if !trk[l].buf_valid then
      assert memory[l] = latest[l] "I/O read returns stale memory";
    endif;
    io_done[l] := true;
    ClearTrk(l);

  case R_IO_WRITE_FULL:
    memory[l] := Other(latest[l]);
    latest[l] := memory[l];
    dead[l] := false;
    io_done[l] := true;
    ClearTrk(l);

  case R_IO_WRITE_PARTIAL:
    if trk[l].buf_dirty then base := trk[l].buf_data; else base := memory[l]; endif;
    assert base = latest[l] "partial write merges into a stale line";
    memory[l] := Other(base);
    latest[l] := memory[l];
    io_done[l] := true;
    ClearTrk(l);
  endswitch;
end;

ruleset first: Line do
startstate
begin
  if BothLines then
    undefine request_line;
  else
    request_line := first;
  endif;
  for l: Line do
    for a: Agent do
      undefine cache[a][l];
      cache[a][l].state := C_I;
      cache[a][l].pending := R_NONE;
      req_ch[a][l] := R_NONE;
      ClearSnp(a, l);
      ClearSnpRsp(a, l);
      ack_ch[a][l] := false;
      ClearRsp(a, l);
      ClearDat(a, l);
      ClearCopy(a, l);
    endfor;
    io_pending[l] := R_NONE;
    io_req_ch[l] := R_NONE;
    io_done[l] := false;
    ClearSf(l);
    for i: QueueIndex do
      undefine queue[l][i];
      queue[l][i].op := R_NONE;
    endfor;
    queue_count[l] := 0;
    ClearTrk(l);
    memory[l] := 0;
    latest[l] := 0;
    dead[l] := false;
  endfor;
end;
endruleset;

-- caching agents

ruleset a: Agent; l: Line do

  alias c: cache[a][l] do

  ruleset op: ReqOp do
    rule "agent sends a request"
      c.pending = R_NONE & MaySend(c.state, op) & (BothLines | l = request_line)
      & (forall m: Line do cache[a][m].pending = R_NONE endforall) & Outstanding() < MaxOutstanding
    ==>
    begin
      req_ch[a][l] := op;
      c.pending := op;
      if op = R_EVICT then SetState(a, l, C_I); endif;
    end;
  endruleset;

  rule "agent stores"
    (BothLines | l = request_line) & c.pending = R_NONE & (c.state = C_E | c.state = C_M)
  ==>
  begin
    c.state := C_M;
    c.data := Other(c.data);
    latest[l] := c.data;
    Canonical(l);
  end;

  rule "agent drops a clean line silently"
    (BothLines | l = request_line) & c.pending = R_NONE & (c.state = C_E | c.state = C_S)
  ==>
  begin
    SetState(a, l, C_I);
  end;

  rule "agent answers a snoop"
    snp_ch[a][l].op != S_NONE
  ==>
  var s: SnpMsg;
      kept: CState;
      fwd_grant: CState;
      to_home: boolean;
      was_dirty: boolean;
  begin
    s := snp_ch[a][l];
    kept := c.state;
    fwd_grant := C_I;
    to_home := false;
    was_dirty := Dirty(c.state);
    assert !s.fwd | s.op = S_SHARED | s.op = S_UNIQUE "forward flag on a snoop that cannot forward";
    switch s.op
    case S_SHARED:
      assert s.fwd "SnpShared without forward";
      switch c.state
      case C_M, C_O: fwd_grant := C_S; kept := C_O;
      case C_E: fwd_grant := C_S; kept := C_S;
      else
      endswitch;
    case S_UNIQUE:
      if s.fwd then
        switch c.state
        case C_M, C_O: fwd_grant := C_M;
        case C_E: fwd_grant := C_E;
        else
        endswitch;
      else
        to_home := was_dirty;
      endif;
      kept := C_I;
    case S_ONCE:
      to_home := c.state = C_M | c.state = C_O | c.state = C_E;
    case S_CLEAN_SHARED:
      to_home := was_dirty;
      if Valid(c.state) then kept := C_S; endif;
    case S_CLEAN_INVALID:
      to_home := was_dirty;
      kept := C_I;
    case S_MAKE_INVALID:
      kept := C_I;
    endswitch;

    if fwd_grant != C_I then
      SendData(s.requester, l, fwd_grant, c.data);
    endif;
    assert !snp_rsp_ch[a][l].valid "response slot busy";
    snp_rsp_ch[a][l].valid := true;
    snp_rsp_ch[a][l].kept := kept;
    snp_rsp_ch[a][l].fwded := fwd_grant != C_I;
    snp_rsp_ch[a][l].has_data := to_home;
    snp_rsp_ch[a][l].dirty := was_dirty & (to_home | s.op = S_MAKE_INVALID);
    if to_home then snp_rsp_ch[a][l].data := c.data; endif;
    if Valid(kept) then
      cache[a][l].state := kept;
    else
      SetState(a, l, C_I);
    endif;
    ClearSnp(a, l);
  end;

  rule "agent takes CompData"
    dat_ch[a][l].valid
  ==>
  var d: DataMsg;
  begin
    d := dat_ch[a][l];
    ClearDat(a, l);
    switch c.pending
    case R_READ_SHARED, R_READ_UNIQUE:
      assert c.state = C_I "CompData to a valid line";
      assert d.grant != C_I "CompData without a state";
      c.state := d.grant;
      c.data := d.data;
      ack_ch[a][l] := true;
    case R_CLEAN_UNIQUE:
      -- an agent that still holds the line keeps its own data
      if Valid(c.state) then
        if c.state = C_O | d.grant = C_M then c.state := C_M; else c.state := C_E; endif;
      else
        c.state := d.grant;
        c.data := d.data;
      endif;
      ack_ch[a][l] := true;
    case R_ATOMIC:
      assert c.state = C_I "atomic to a held line";
    else
      error "unexpected CompData";
    endswitch;
    c.pending := R_NONE;
  end;

  rule "agent takes a response"
    rsp_ch[a][l].op != O_NONE
  ==>
  var m: RspMsg;
  begin
    m := rsp_ch[a][l];
    ClearRsp(a, l);
    if m.op = O_COMP_DBID then
      switch c.pending
      case R_WRITE_BACK, R_WRITE_CLEAN:
        assert !copy_ch[a][l].valid "copy slot busy";
        copy_ch[a][l].valid := true;
        copy_ch[a][l].cancel := c.state = C_I;
        copy_ch[a][l].dirty := Dirty(c.state);
        if Valid(c.state) then copy_ch[a][l].data := c.data; endif;
        if c.pending = R_WRITE_BACK then
          SetState(a, l, C_I);
        elsif c.state = C_M then
          c.state := C_E;
        elsif c.state = C_O then
          c.state := C_S;
        endif;
        c.pending := R_NONE;
      case R_ATOMIC:
        copy_ch[a][l].valid := true;
        copy_ch[a][l].cancel := false;
        copy_ch[a][l].dirty := false;
      else
        error "unexpected CompDBIDResp";
      endswitch;
    else
      switch c.pending
      case R_CLEAN_UNIQUE:
        assert Valid(c.state) "Comp without data for CleanUnique to an invalid line";
        if c.state = C_O | m.grant = C_M then c.state := C_M; else c.state := C_E; endif;
        ack_ch[a][l] := true;
      case R_MAKE_UNIQUE:
        -- the whole line is written at once
        c.state := C_M;
        c.data := Other(latest[l]);
        latest[l] := c.data;
        dead[l] := false;
        ack_ch[a][l] := true;
        Canonical(l);
      case R_EVICT, R_CLEAN_SHARED, R_CLEAN_INVALID, R_MAKE_INVALID:
      else
        error "unexpected Comp";
      endswitch;
      c.pending := R_NONE;
    endif;
  end;

  endalias;

  -- home side, per agent and line

  rule "home takes a request"
    req_ch[a][l] != R_NONE
  ==>
  var r: Requester;
  begin
    r.op := req_ch[a][l];
    r.io := false;
    r.agent := a;
    req_ch[a][l] := R_NONE;
    if r.op = R_EVICT & !TrkBusy(l) & queue_count[l] = 0 then
      -- idle line: the pipeline completes the Evict without a tracker
      RemoveHolder(l, a);
      SendComp(a, l, O_COMP, C_I);
    else
      assert queue_count[l] < QueueDepth "chain overflow";
      queue[l][queue_count[l]] := r;
      queue_count[l] := queue_count[l] + 1;
    endif;
  end;

  rule "home takes a snoop response"
    snp_rsp_ch[a][l].valid
  ==>
  var m: SnpRspMsg;
  begin
    m := snp_rsp_ch[a][l];
    ClearSnpRsp(a, l);
    assert TrkBusy(l) & trk[l].waiting[a] "snoop response from an agent not snooped";
    trk[l].waiting[a] := false;
    if m.fwded then trk[l].fwded := true; endif;
    if m.dirty then trk[l].any_dirty := true; endif;
    if m.has_data then
      assert trk[l].evict | trk[l].req.op = R_CLEAN_SHARED | trk[l].req.op = R_CLEAN_INVALID
           | trk[l].req.op = R_ATOMIC | trk[l].req.op = R_IO_READ | trk[l].req.op = R_IO_WRITE_PARTIAL
           "snoop data for a transaction without a data buffer";
      assert !trk[l].buf_valid "second snoop data";
      trk[l].buf_valid := true;
      trk[l].buf_dirty := m.dirty;
      trk[l].buf_data := m.data;
    endif;
  end;

  rule "home takes copy-back or operand data"
    copy_ch[a][l].valid
  ==>
  var m: CopyMsg;
  begin
    m := copy_ch[a][l];
    ClearCopy(a, l);
    assert TrkBusy(l) & !trk[l].evict & trk[l].copy_wait & !trk[l].req.io & trk[l].req.agent = a "unexpected data";
    trk[l].copy_wait := false;
    trk[l].copy_valid := !m.cancel;
    trk[l].copy_dirty := !m.cancel & m.dirty;
    if !m.cancel & m.dirty then trk[l].copy_data := m.data; endif;
  end;

  rule "home takes CompAck"
    ack_ch[a][l]
  ==>
  begin
    ack_ch[a][l] := false;
    assert TrkBusy(l) & !trk[l].evict & !trk[l].req.io & trk[l].req.agent = a & !trk[l].acked
      & (trk[l].req.op = R_READ_SHARED | trk[l].req.op = R_READ_UNIQUE | trk[l].req.op = R_CLEAN_UNIQUE
         | trk[l].req.op = R_MAKE_UNIQUE) "unexpected CompAck";
    trk[l].acked := true;
  end;

endruleset;

-- I/O agent

ruleset l: Line; op: ReqOp do
  rule "I/O agent sends a line operation"
    (op = R_IO_READ | op = R_IO_WRITE_PARTIAL | (EveryRequest & op = R_IO_WRITE_FULL))
    & (BothLines | l = request_line) & (forall m: Line do io_pending[m] = R_NONE endforall)
    & Outstanding() < MaxOutstanding
  ==>
  begin
    io_pending[l] := op;
    io_req_ch[l] := op;
  end;
endruleset;

ruleset l: Line do
  rule "home takes an I/O line operation"
    io_req_ch[l] != R_NONE
  ==>
  var r: Requester;
  begin
    undefine r;
    r.op := io_req_ch[l];
    r.io := true;
    io_req_ch[l] := R_NONE;
    assert queue_count[l] < QueueDepth "chain overflow";
    queue[l][queue_count[l]] := r;
    queue_count[l] := queue_count[l] + 1;
  end;

  rule "I/O agent takes its response"
    io_done[l]
  ==>
  begin
    io_done[l] := false;
    io_pending[l] := R_NONE;
  end;

  rule "a miss on the other line takes this entry"
    !BothLines & l = request_line & sf[l].state != SF_I & !TrkBusy(l) & queue_count[l] = 0
  ==>
  begin
    StartEviction(l);
  end;

  ruleset wide: boolean do
    rule "home starts the head of the chain"
      CanStart(l) & (!wide | WideChoice(l))
    ==>
    begin
      StartHead(l, wide);
    end;
  endruleset;

  rule "home frees the tracker after CompAck"
    trk[l].phase = P_ACK & trk[l].acked
  ==>
  begin
    ClearTrk(l);
  end;

  rule "home finishes the snoop phase"
    trk[l].phase = P_SNOOP & !trk[l].copy_wait & forall a: Agent do !trk[l].waiting[a] endforall
  ==>
  begin
    FinishSnoop(l);
    Canonical(l);
  end;
endruleset;

function HomeCanMove(): boolean;
begin
  for l: Line do
    if io_req_ch[l] != R_NONE | io_done[l] | CanStart(l)
       | (trk[l].phase = P_ACK & trk[l].acked)
       | (trk[l].phase = P_SNOOP & !trk[l].copy_wait & forall a: Agent do !trk[l].waiting[a] endforall) then
      return true;
    endif;
    for a: Agent do
      if req_ch[a][l] != R_NONE | snp_ch[a][l].op != S_NONE | snp_rsp_ch[a][l].valid | ack_ch[a][l]
         | rsp_ch[a][l].op != O_NONE | dat_ch[a][l].valid | copy_ch[a][l].valid then
        return true;
      endif;
    endfor;
  endfor;
  return false;
end;

-- properties

invariant "single writer or multiple readers"
  forall l: Line do forall a: Agent do forall b: Agent do
    a = b | Doomed(a, l) | Doomed(b, l) |
    ((cache[a][l].state = C_M | cache[a][l].state = C_E) -> cache[b][l].state = C_I) &
    (Dirty(cache[a][l].state) -> !Dirty(cache[b][l].state))
  endforall endforall endforall;

invariant "every valid copy holds the latest value"
  forall l: Line do forall a: Agent do
    dead[l] | Doomed(a, l) | !Valid(cache[a][l].state) | cache[a][l].data = latest[l]
  endforall endforall;

invariant "inclusion"
  forall l: Line do forall a: Agent do
    !Valid(cache[a][l].state) | Listed(l, a) | Doomed(a, l)
    | (TrkBusy(l) & !trk[l].evict & !trk[l].req.io & trk[l].req.agent = a & trk[l].req.op = R_WRITE_BACK)
    | (TrkBusy(l) & trk[l].evict & trk[l].waiting[a])
  endforall endforall;

invariant "latest value survives at rest"
  forall l: Line do
    dead[l] | memory[l] = latest[l]
    | (exists a: Agent do Dirty(cache[a][l].state) & cache[a][l].data = latest[l] endexists)
    | !LineQuiet(l)
  endforall;

invariant "memory current when no owner is possible"
  forall l: Line do
    !(sf[l].state = SF_I | sf[l].state = SF_S) | memory[l] = latest[l] | !LineQuiet(l)
  endforall;

invariant "pointer mode lists the dirty copy as owner"
  forall l: Line do forall a: Agent do
    !PairVector | sf[l].vector | !Dirty(cache[a][l].state)
    | ((sf[l].state = SF_U | sf[l].state = SF_O) & sf[l].owner = a) | !LineQuiet(l)
  endforall endforall;

-- deadlock: work is outstanding but no message is in flight and the home can do nothing
invariant "no deadlock"
  HomeCanMove() | forall l: Line do LineQuiet(l) endforall;
