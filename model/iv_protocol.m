-- =============================================================================
-- iv_protocol.m : Ivrea-L2 directory coherence protocol model
-- =============================================================================

-- =============================================================================
-- Constants
-- =============================================================================

const
  NUM_L1         : 3;
  NUM_LINES      : 2;
  MAX_PENDING    : 1;
  REQ_DEPTH      : MAX_PENDING;
  RSP_DEPTH      : MAX_PENDING;
  SNP_DEPTH      : 2;
  WAIT_DEPTH     : 4;

  -- Feature switches for cut-down runs
  WITH_VICTIM    : true;
  WITH_HOST      : true;
  WITH_HASH      : true;

  -- Set to true to count a response at response-queue entry instead of at
  -- the directory update that grants it. This must fail.
  COUNT_AT_QUEUE : false;

-- =============================================================================
-- Types
-- =============================================================================

type
  L1Id      : scalarset(NUM_L1);
  LineId    : scalarset(NUM_LINES);

  -- A data field holds whether the copy carries the latest write of its
  -- line. A write marks every other copy stale, so no value can alias.
  Value     : boolean;
  RspCount  : 0..RSP_DEPTH;

  L1State   : enum { L1_I, L1_S, L1_E, L1_M };
  Pending   : enum { PEND_NONE, PEND_RS, PEND_RU, PEND_UP, PEND_WB, PEND_EV,
                     PEND_HASH };

  ReqKind   : enum { RQ_RS, RQ_RU, RQ_UP, RQ_WB, RQ_EV, RQ_HASH,
                     RQ_IO_READ, RQ_IO_WRITE_FULL, RQ_IO_WRITE_PART, RQ_VICTIM };
  Source    : enum { SRC_L1, SRC_IO, SRC_BANK };
  RspKind   : enum { RSP_DATA_S, RSP_DATA_E, RSP_GRANT_E, RSP_ACK, RSP_HASH_DONE };
  SnpKind   : enum { SNP_INV, SNP_DOWN };
  JobState  : enum { JOB_IDLE, JOB_WAIT, JOB_SENT };

  Request : record
    source : Source;
    port   : L1Id;
    kind   : ReqKind;
    line   : LineId;
    data   : Value;
  end;

  Response : record
    kind   : RspKind;
    line   : LineId;
    data   : Value;
    queued : boolean;
  end;

  Snoop : record
    kind : SnpKind;
    line : LineId;
  end;

  Answer : record
    line : LineId;
    held : L1State;
    data : Value;
  end;

  L1Line : record
    state   : L1State;
    pending : Pending;
    data    : Value;
  end;

  L1Port : record
    lines   : array[LineId] of L1Line;
    req     : array[0..REQ_DEPTH-1] of Request;
    numReq  : 0..REQ_DEPTH;
    rsp     : array[0..RSP_DEPTH-1] of Response;
    numRsp  : 0..RSP_DEPTH;
    snp     : array[0..SNP_DEPTH-1] of Snoop;
    numSnp  : 0..SNP_DEPTH;
    ans     : array[0..SNP_DEPTH-1] of Answer;
    numAns  : 0..SNP_DEPTH;
  end;

  IoPort : record
    busy    : boolean;
    req     : Request;
    hasReq  : boolean;
    rsp     : Response;
    hasRsp  : boolean;
  end;

  DirLine : record
    present : boolean;
    sharers : array[L1Id] of boolean;
    unique  : boolean;
    dirty   : boolean;
    data    : Value;
  end;

  LineLock : record
    busy       : boolean;
    owner      : Request;
    job        : array[L1Id] of JobState;
    jobKind    : SnpKind;
    ahead      : array[L1Id] of RspCount;
    waiters    : array[0..WAIT_DEPTH-1] of Request;
    numWaiters : 0..WAIT_DEPTH;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  l1     : array[L1Id] of L1Port;
  io     : IoPort;
  dir    : array[LineId] of DirLine;
  lock   : array[LineId] of LineLock;
  memory : array[LineId] of Value;
  frozen : boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure MarkStale(n : LineId);
begin
  for p : L1Id do
    if !isundefined(l1[p].lines[n].data) then l1[p].lines[n].data := false; endif;
    for i : 0..REQ_DEPTH-1 do
      if i < l1[p].numReq then
        if l1[p].req[i].line = n & l1[p].req[i].kind = RQ_WB then
          l1[p].req[i].data := false;
        endif;
      endif;
    endfor;
    for i : 0..RSP_DEPTH-1 do
      if i < l1[p].numRsp then
        if l1[p].rsp[i].line = n & !isundefined(l1[p].rsp[i].data) then
          l1[p].rsp[i].data := false;
        endif;
      endif;
    endfor;
    for i : 0..SNP_DEPTH-1 do
      if i < l1[p].numAns then
        if l1[p].ans[i].line = n & !isundefined(l1[p].ans[i].data) then
          l1[p].ans[i].data := false;
        endif;
      endif;
    endfor;
  endfor;
  for i : 0..WAIT_DEPTH-1 do
    if i < lock[n].numWaiters then
      if lock[n].waiters[i].kind = RQ_WB then lock[n].waiters[i].data := false; endif;
    endif;
  endfor;
  if io.hasRsp & io.rsp.line = n & !isundefined(io.rsp.data) then
    io.rsp.data := false;
  endif;
  if !isundefined(dir[n].data) then dir[n].data := false; endif;
  memory[n] := false;
end;

function NoSharers(n : LineId) : boolean;
begin
  return forall p : L1Id do !dir[n].sharers[p] endforall;
end;

function OtherSharers(n : LineId; p : L1Id) : boolean;
begin
  return exists q : L1Id do q != p & dir[n].sharers[q] endexists;
end;

function JobDone(n : LineId) : boolean;
begin
  return forall p : L1Id do lock[n].job[p] = JOB_IDLE endforall;
end;

function Valid(s : L1State) : boolean;
begin
  return s = L1_S | s = L1_E | s = L1_M;
end;

function CanRequest(p : L1Id) : boolean;
var count : 0..NUM_LINES;
begin
  count := 0;
  for n : LineId do
    if l1[p].lines[n].pending != PEND_NONE then count := count + 1; endif;
  endfor;
  return count < MAX_PENDING;
end;

function QueuedCount(p : L1Id) : RspCount;
var count : RspCount;
begin
  count := 0;
  for i : 0..RSP_DEPTH-1 do
    if i < l1[p].numRsp then
      if l1[p].rsp[i].queued then count := count + 1; endif;
    endif;
  endfor;
  return count;
end;

procedure PushRequest(p : L1Id; kind : ReqKind; n : LineId);
begin
  assert l1[p].numReq < REQ_DEPTH "request queue overflow";
  l1[p].req[l1[p].numReq].source := SRC_L1;
  l1[p].req[l1[p].numReq].port   := p;
  l1[p].req[l1[p].numReq].kind   := kind;
  l1[p].req[l1[p].numReq].line   := n;
  if kind = RQ_WB then
    l1[p].req[l1[p].numReq].data := l1[p].lines[n].data;
  endif;
  l1[p].numReq := l1[p].numReq + 1;
end;

procedure PopRequest(p : L1Id);
begin
  for i : 0..REQ_DEPTH-1 do
    if i + 1 < l1[p].numReq then l1[p].req[i] := l1[p].req[i + 1]; endif;
  endfor;
  l1[p].numReq := l1[p].numReq - 1;
  undefine l1[p].req[l1[p].numReq];
end;

procedure PopResponse(p : L1Id);
begin
  for i : 0..RSP_DEPTH-1 do
    if i + 1 < l1[p].numRsp then l1[p].rsp[i] := l1[p].rsp[i + 1]; endif;
  endfor;
  l1[p].numRsp := l1[p].numRsp - 1;
  undefine l1[p].rsp[l1[p].numRsp];
end;

procedure PopSnoop(p : L1Id);
begin
  for i : 0..SNP_DEPTH-1 do
    if i + 1 < l1[p].numSnp then l1[p].snp[i] := l1[p].snp[i + 1]; endif;
  endfor;
  l1[p].numSnp := l1[p].numSnp - 1;
  undefine l1[p].snp[l1[p].numSnp];
end;

procedure PopAnswer(p : L1Id);
begin
  for i : 0..SNP_DEPTH-1 do
    if i + 1 < l1[p].numAns then l1[p].ans[i] := l1[p].ans[i + 1]; endif;
  endfor;
  l1[p].numAns := l1[p].numAns - 1;
  undefine l1[p].ans[l1[p].numAns];
end;

procedure PushAnswer(p : L1Id; n : LineId; held : L1State; hasData : boolean; v : Value);
begin
  assert l1[p].numAns < SNP_DEPTH "snoop answer queue overflow";
  l1[p].ans[l1[p].numAns].line := n;
  l1[p].ans[l1[p].numAns].held := held;
  if hasData then l1[p].ans[l1[p].numAns].data := v; endif;
  l1[p].numAns := l1[p].numAns + 1;
end;

-- =============================================================================
-- Directory: commit, snoop jobs and completion
-- =============================================================================

-- The response counts as committed here, at the directory update.
procedure Commit(r : Request; kind : RspKind; hasData : boolean; v : Value);
var p : L1Id;
begin
  if r.source = SRC_IO then
    assert !io.hasRsp "host response slot overflow";
    io.rsp.kind := kind;
    io.rsp.line := r.line;
    if hasData then io.rsp.data := v; endif;
    io.hasRsp := true;
  elsif r.source = SRC_L1 then
    p := r.port;
    assert l1[p].numRsp < RSP_DEPTH "response queue overflow";
    l1[p].rsp[l1[p].numRsp].kind   := kind;
    l1[p].rsp[l1[p].numRsp].line   := r.line;
    l1[p].rsp[l1[p].numRsp].queued := !COUNT_AT_QUEUE;
    if hasData then l1[p].rsp[l1[p].numRsp].data := v; endif;
    l1[p].numRsp := l1[p].numRsp + 1;
  endif;
end;

procedure OpenJob(n : LineId; kind : SnpKind; p : L1Id);
begin
  lock[n].jobKind := kind;
  lock[n].job[p]  := JOB_WAIT;
  if COUNT_AT_QUEUE then
    lock[n].ahead[p] := QueuedCount(p);
  else
    lock[n].ahead[p] := l1[p].numRsp;
  endif;
end;

procedure Start(n : LineId);
var r : Request;
begin
  r := lock[n].owner;

  -- fill on miss
  if !dir[n].present then
    switch r.kind
    case RQ_RS, RQ_RU, RQ_UP, RQ_HASH, RQ_IO_READ, RQ_IO_WRITE_PART:
      dir[n].present := true;
      dir[n].data    := memory[n];
      dir[n].dirty   := false;
      dir[n].unique  := false;
    case RQ_IO_WRITE_FULL:
      dir[n].present := true;
      dir[n].dirty   := false;
      dir[n].unique  := false;
    else
    endswitch;
  endif;

  -- snoops
  switch r.kind
  case RQ_RS:
    if dir[n].unique & OtherSharers(n, r.port) then
      for q : L1Id do
        if dir[n].sharers[q] then OpenJob(n, SNP_DOWN, q); endif;
      endfor;
    endif;
  case RQ_IO_READ:
    if dir[n].unique then
      for q : L1Id do
        if dir[n].sharers[q] then OpenJob(n, SNP_DOWN, q); endif;
      endfor;
    endif;
  case RQ_RU, RQ_UP:
    for q : L1Id do
      if dir[n].sharers[q] & q != r.port then OpenJob(n, SNP_INV, q); endif;
    endfor;
  case RQ_HASH, RQ_IO_WRITE_FULL, RQ_IO_WRITE_PART, RQ_VICTIM:
    for q : L1Id do
      if dir[n].sharers[q] then OpenJob(n, SNP_INV, q); endif;
    endfor;
  else
  endswitch;
end;

procedure Finish(n : LineId);
var r : Request;
begin
  r := lock[n].owner;
  switch r.kind
  case RQ_RS:
    if !dir[n].present then error "read of absent line"; endif;
    assert dir[n].data "ReadShared returns stale data";
    if OtherSharers(n, r.port) then
      dir[n].unique := false;
      Commit(r, RSP_DATA_S, true, dir[n].data);
    else
      dir[n].unique := true;
      Commit(r, RSP_DATA_E, true, dir[n].data);
    endif;
    dir[n].sharers[r.port] := true;

  case RQ_RU, RQ_UP:
    assert !OtherSharers(n, r.port) "exclusive grant with other sharers";
    if r.kind = RQ_UP & dir[n].sharers[r.port] then
      Commit(r, RSP_GRANT_E, false, false);
    else
      assert dir[n].data "ReadUnique returns stale data";
      Commit(r, RSP_DATA_E, true, dir[n].data);
    endif;
    dir[n].sharers[r.port] := true;
    dir[n].unique := true;

  case RQ_WB:
    if dir[n].present & dir[n].unique & dir[n].sharers[r.port] then
      dir[n].data  := r.data;
      dir[n].dirty := true;
    endif;
    if dir[n].present then
      dir[n].sharers[r.port] := false;
      if NoSharers(n) then dir[n].unique := false; endif;
    endif;
    Commit(r, RSP_ACK, false, false);

  case RQ_EV:
    if dir[n].present then
      dir[n].sharers[r.port] := false;
      if NoSharers(n) then dir[n].unique := false; endif;
    endif;
    Commit(r, RSP_ACK, false, false);

  case RQ_HASH, RQ_IO_WRITE_PART:
    assert NoSharers(n) "update with L1 copies left";
    assert dir[n].data "read-modify-write of stale data";
    MarkStale(n);
    dir[n].data  := true;
    dir[n].dirty := true;
    if r.kind = RQ_HASH then
      Commit(r, RSP_HASH_DONE, false, false);
    else
      Commit(r, RSP_ACK, false, false);
    endif;

  case RQ_IO_WRITE_FULL:
    assert NoSharers(n) "host write with L1 copies left";
    MarkStale(n);
    dir[n].data  := true;
    dir[n].dirty := true;
    Commit(r, RSP_ACK, false, false);

  case RQ_IO_READ:
    assert dir[n].data "host read returns stale data";
    if NoSharers(n) then dir[n].unique := false; endif;
    Commit(r, RSP_DATA_S, true, dir[n].data);

  case RQ_VICTIM:
    assert NoSharers(n) "victim with L1 copies left";
    if dir[n].dirty then memory[n] := dir[n].data; endif;
    dir[n].present := false;
    dir[n].unique  := false;
    dir[n].dirty   := false;
    undefine dir[n].data;
  endswitch;
end;

-- Completes the lock owner once its snoops are answered, then replays
-- waiters in arrival order.
procedure Advance(n : LineId);
begin
  while lock[n].busy & JobDone(n) do
    Finish(n);
    undefine lock[n].jobKind;
    if lock[n].numWaiters = 0 then
      lock[n].busy := false;
      undefine lock[n].owner;
    else
      lock[n].owner := lock[n].waiters[0];
      for i : 0..WAIT_DEPTH-1 do
        if i + 1 < lock[n].numWaiters then
          lock[n].waiters[i] := lock[n].waiters[i + 1];
        endif;
      endfor;
      lock[n].numWaiters := lock[n].numWaiters - 1;
      undefine lock[n].waiters[lock[n].numWaiters];
      Start(n);
    endif;
  endwhile;
end;

procedure Arrive(r : Request);
var n : LineId;
begin
  n := r.line;
  if lock[n].busy then
    assert lock[n].numWaiters < WAIT_DEPTH "wait list overflow";
    lock[n].waiters[lock[n].numWaiters] := r;
    lock[n].numWaiters := lock[n].numWaiters + 1;
  else
    lock[n].busy  := true;
    lock[n].owner := r;
    Start(n);
    Advance(n);
  endif;
end;

-- =============================================================================
-- Deadlock check
-- =============================================================================

-- Once frozen, no agent starts anything new and every transaction must
-- drain. A frozen state with work left and no enabled rule is a deadlock.
function Quiescent() : boolean;
begin
  return forall n : LineId do !lock[n].busy endforall &
         forall p : L1Id do
           l1[p].numReq = 0 & l1[p].numRsp = 0 & l1[p].numSnp = 0 &
           l1[p].numAns = 0
         endforall &
         !io.hasReq & !io.hasRsp;
end;

rule "stop new work"
  !frozen
==>
begin
  frozen := true;
end;

rule "drained"
  frozen & Quiescent()
==>
begin
end;

-- =============================================================================
-- L1 rules
-- =============================================================================

ruleset p : L1Id; n : LineId do

  rule "l1 read shared"
    !frozen & l1[p].lines[n].state = L1_I & l1[p].lines[n].pending = PEND_NONE &
    CanRequest(p)
  ==>
  begin
    l1[p].lines[n].pending := PEND_RS;
    PushRequest(p, RQ_RS, n);
  end;

  rule "l1 read unique"
    !frozen & l1[p].lines[n].state = L1_I & l1[p].lines[n].pending = PEND_NONE &
    CanRequest(p)
  ==>
  begin
    l1[p].lines[n].pending := PEND_RU;
    PushRequest(p, RQ_RU, n);
  end;

  rule "l1 upgrade"
    !frozen & l1[p].lines[n].state = L1_S & l1[p].lines[n].pending = PEND_NONE &
    CanRequest(p)
  ==>
  begin
    l1[p].lines[n].pending := PEND_UP;
    PushRequest(p, RQ_UP, n);
  end;

  rule "l1 store"
    !frozen & (l1[p].lines[n].state = L1_E | l1[p].lines[n].state = L1_M) &
    l1[p].lines[n].pending = PEND_NONE
  ==>
  begin
    l1[p].lines[n].state := L1_M;
    MarkStale(n);
    l1[p].lines[n].data  := true;
  end;

  -- The line stays in the write-back buffer until the acknowledge.
  rule "l1 write back"
    !frozen & l1[p].lines[n].state = L1_M & l1[p].lines[n].pending = PEND_NONE &
    CanRequest(p)
  ==>
  begin
    l1[p].lines[n].pending := PEND_WB;
    PushRequest(p, RQ_WB, n);
    l1[p].lines[n].state := L1_I;
  end;

  rule "l1 evict"
    !frozen & (l1[p].lines[n].state = L1_S | l1[p].lines[n].state = L1_E) &
    l1[p].lines[n].pending = PEND_NONE & CanRequest(p)
  ==>
  begin
    l1[p].lines[n].pending := PEND_EV;
    PushRequest(p, RQ_EV, n);
    l1[p].lines[n].state := L1_I;
    undefine l1[p].lines[n].data;
  end;

  rule "l1 silent drop"
    !frozen & (l1[p].lines[n].state = L1_S | l1[p].lines[n].state = L1_E) &
    l1[p].lines[n].pending = PEND_NONE
  ==>
  begin
    l1[p].lines[n].state := L1_I;
    undefine l1[p].lines[n].data;
  end;

  rule "l1 hash update"
    !frozen & WITH_HASH & l1[p].lines[n].pending = PEND_NONE & CanRequest(p)
  ==>
  begin
    l1[p].lines[n].pending := PEND_HASH;
    PushRequest(p, RQ_HASH, n);
  end;

end;

ruleset p : L1Id do

  rule "l1 take response"
    l1[p].numRsp > 0 & l1[p].rsp[0].queued
  ==>
  var rsp : Response;
  var n : LineId;
  begin
    rsp := l1[p].rsp[0];
    n := rsp.line;
    PopResponse(p);

    -- delivery notice
    for m : LineId do
      if lock[m].job[p] = JOB_WAIT & lock[m].ahead[p] > 0 then
        lock[m].ahead[p] := lock[m].ahead[p] - 1;
      endif;
    endfor;

    switch l1[p].lines[n].pending
    case PEND_RS:
      if l1[p].lines[n].state != L1_I then error "read response to valid line"; endif;
      if rsp.kind = RSP_DATA_S then
        l1[p].lines[n].state := L1_S;
      elsif rsp.kind = RSP_DATA_E then
        l1[p].lines[n].state := L1_E;
      else
        error "unexpected response to ReadShared";
      endif;
      l1[p].lines[n].data := rsp.data;
    case PEND_RU:
      if l1[p].lines[n].state != L1_I then error "read response to valid line"; endif;
      if rsp.kind != RSP_DATA_E then error "unexpected response to ReadUnique"; endif;
      l1[p].lines[n].state := L1_E;
      l1[p].lines[n].data  := rsp.data;
    case PEND_UP:
      if rsp.kind = RSP_GRANT_E then
        if l1[p].lines[n].state != L1_S then error "grant without data to a lost line"; endif;
      elsif rsp.kind = RSP_DATA_E then
        if l1[p].lines[n].state != L1_I then error "upgrade data to a held line"; endif;
        l1[p].lines[n].data := rsp.data;
      else
        error "unexpected response to Upgrade";
      endif;
      l1[p].lines[n].state := L1_E;
    case PEND_WB, PEND_EV:
      if rsp.kind != RSP_ACK then error "unexpected response to WriteBack or Evict"; endif;
      undefine l1[p].lines[n].data;
    case PEND_HASH:
      if rsp.kind != RSP_HASH_DONE then error "unexpected response to hash update"; endif;
    else
      error "response with nothing pending";
    endswitch;
    l1[p].lines[n].pending := PEND_NONE;
  end;

  rule "l1 take snoop"
    l1[p].numSnp > 0 & l1[p].numAns < SNP_DEPTH
  ==>
  var s : Snoop;
  var n : LineId;
  begin
    s := l1[p].snp[0];
    n := s.line;
    PopSnoop(p);

    -- write-back buffer answers with its data
    if l1[p].lines[n].pending = PEND_WB then
      PushAnswer(p, n, L1_M, true, l1[p].lines[n].data);
    else
      switch l1[p].lines[n].state
      case L1_I:
        PushAnswer(p, n, L1_I, false, false);
      case L1_S:
        if s.kind = SNP_DOWN then error "Downgrade to a shared copy"; endif;
        PushAnswer(p, n, L1_S, false, false);
      case L1_E:
        PushAnswer(p, n, L1_E, false, false);
      case L1_M:
        PushAnswer(p, n, L1_M, true, l1[p].lines[n].data);
      endswitch;
      if s.kind = SNP_INV then
        l1[p].lines[n].state := L1_I;
        undefine l1[p].lines[n].data;
      elsif l1[p].lines[n].state != L1_I then
        l1[p].lines[n].state := L1_S;
      endif;
    endif;
  end;

end;

-- =============================================================================
-- Host port rules
-- =============================================================================

ruleset n : LineId do

  rule "host read"
    !frozen & WITH_HOST & !io.busy
  ==>
  begin
    io.busy := true;
    io.hasReq := true;
    io.req.source := SRC_IO;
    io.req.kind := RQ_IO_READ;
    io.req.line := n;
  end;

  rule "host full-line write"
    !frozen & WITH_HOST & !io.busy
  ==>
  begin
    io.busy := true;
    io.hasReq := true;
    io.req.source := SRC_IO;
    io.req.kind := RQ_IO_WRITE_FULL;
    io.req.line := n;
  end;

  rule "host partial write"
    !frozen & WITH_HOST & !io.busy
  ==>
  begin
    io.busy := true;
    io.hasReq := true;
    io.req.source := SRC_IO;
    io.req.kind := RQ_IO_WRITE_PART;
    io.req.line := n;
  end;

end;

rule "host take response"
  io.hasRsp
==>
begin
  if io.rsp.kind = RSP_DATA_S then
    if io.req.kind != RQ_IO_READ then error "host write answered with data"; endif;
  elsif io.rsp.kind = RSP_ACK then
    if io.req.kind = RQ_IO_READ then error "host read answered without data"; endif;
  else
    error "unexpected host response";
  endif;
  io.hasRsp := false;
  io.busy := false;
  undefine io.rsp;
  undefine io.req;
end;

-- =============================================================================
-- L2 rules
-- =============================================================================

ruleset p : L1Id do

  rule "l2 accept request"
    l1[p].numReq > 0
  ==>
  var r : Request;
  begin
    r := l1[p].req[0];
    PopRequest(p);
    Arrive(r);
  end;

  rule "l2 response enters queue"
    COUNT_AT_QUEUE &
    exists i : 0..RSP_DEPTH-1 do i < l1[p].numRsp & !l1[p].rsp[i].queued endexists
  ==>
  var done : boolean;
  begin
    done := false;
    for i : 0..RSP_DEPTH-1 do
      if !done & i < l1[p].numRsp then
        if !l1[p].rsp[i].queued then
          l1[p].rsp[i].queued := true;
          done := true;
        endif;
      endif;
    endfor;
  end;

  rule "l2 take snoop answer"
    l1[p].numAns > 0
  ==>
  var a : Answer;
  var n : LineId;
  begin
    a := l1[p].ans[0];
    n := a.line;
    PopAnswer(p);
    if !lock[n].busy | lock[n].job[p] != JOB_SENT then
      error "snoop answer with no snoop outstanding";
    endif;
    lock[n].job[p] := JOB_IDLE;
    undefine lock[n].ahead[p];

    if a.held = L1_M then
      dir[n].data  := a.data;
      dir[n].dirty := true;
    endif;
    if lock[n].jobKind = SNP_INV | a.held = L1_I then
      dir[n].sharers[p] := false;
    endif;
    if lock[n].jobKind = SNP_DOWN then
      dir[n].unique := false;
    endif;
    if NoSharers(n) then dir[n].unique := false; endif;
    Advance(n);
  end;

end;

ruleset n : LineId; p : L1Id do

  -- Counting rule: every response committed to p before the snoop was
  -- created must be delivered first.
  rule "l2 send snoop"
    lock[n].busy & lock[n].job[p] = JOB_WAIT & lock[n].ahead[p] = 0 &
    l1[p].numSnp < SNP_DEPTH
  ==>
  begin
    l1[p].snp[l1[p].numSnp].kind := lock[n].jobKind;
    l1[p].snp[l1[p].numSnp].line := n;
    l1[p].numSnp := l1[p].numSnp + 1;
    lock[n].job[p] := JOB_SENT;
  end;

end;

rule "l2 accept host request"
  io.hasReq
==>
begin
  io.hasReq := false;
  Arrive(io.req);
end;

ruleset n : LineId do

  rule "l2 evict line"
    !frozen & WITH_VICTIM & dir[n].present & !lock[n].busy
  ==>
  begin
    lock[n].busy         := true;
    lock[n].owner.source := SRC_BANK;
    lock[n].owner.kind   := RQ_VICTIM;
    lock[n].owner.line   := n;
    Start(n);
    Advance(n);
  end;

end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate
begin
  for p : L1Id do
    for n : LineId do
      l1[p].lines[n].state   := L1_I;
      l1[p].lines[n].pending := PEND_NONE;
      undefine l1[p].lines[n].data;
    endfor;
    undefine l1[p].req;
    undefine l1[p].rsp;
    undefine l1[p].snp;
    undefine l1[p].ans;
    l1[p].numReq := 0;
    l1[p].numRsp := 0;
    l1[p].numSnp := 0;
    l1[p].numAns := 0;
  endfor;

  frozen    := false;
  io.busy   := false;
  io.hasReq := false;
  io.hasRsp := false;
  undefine io.req;
  undefine io.rsp;

  for n : LineId do
    dir[n].present := false;
    dir[n].unique  := false;
    dir[n].dirty   := false;
    undefine dir[n].data;
    for p : L1Id do
      dir[n].sharers[p] := false;
      lock[n].job[p]    := JOB_IDLE;
      undefine lock[n].ahead[p];
    endfor;
    lock[n].busy       := false;
    lock[n].numWaiters := 0;
    undefine lock[n].owner;
    undefine lock[n].jobKind;
    undefine lock[n].waiters;
    memory[n] := true;
  endfor;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "one writer or many readers"
  forall n : LineId do
    forall p : L1Id do
      (l1[p].lines[n].state = L1_E | l1[p].lines[n].state = L1_M) ->
        forall q : L1Id do q = p | !Valid(l1[q].lines[n].state) endforall
    endforall
  endforall;

invariant "every copy holds the latest value"
  forall n : LineId do
    forall p : L1Id do
      Valid(l1[p].lines[n].state) -> l1[p].lines[n].data
    endforall
  endforall;

invariant "inclusion"
  forall n : LineId do
    forall p : L1Id do
      Valid(l1[p].lines[n].state) -> (dir[n].present & dir[n].sharers[p])
    endforall
  endforall;

invariant "absent line is current in memory"
  forall n : LineId do
    !dir[n].present -> memory[n]
  endforall;

