-- =============================================================================
-- iv_pipeline.m : Ivrea-L2 bank pipeline, B0 issue to B3 state write
-- =============================================================================

-- =============================================================================
-- Constants
-- =============================================================================

const
  NUM_REQUESTERS   : 3;
  NUM_LINES        : 3;     -- line 0 is pinned in way 0
  NUM_WAYS         : 2;
  NUM_ENTRIES      : 2;
  WB_SLOTS         : 1;
  REPLAY_SLOTS     : 2;
  NUM_STAGES       : 4;     -- B0 to B3

  -- Set to false to let a line be fetched while the write-back buffer
  -- holds it. This must fail.
  HOLD_REFETCH     : true;

  -- Set to true to park way-waiters on the wait list of a lock that holds
  -- a way of the set. This must deadlock.
  WAY_WAIT_ON_LOCK : false;

-- =============================================================================
-- Types
-- =============================================================================

type
  ReqId    : scalarset(NUM_REQUESTERS);
  LineId   : 0..NUM_LINES-1;
  WayId    : 0..NUM_WAYS-1;
  EntryId  : 0..NUM_ENTRIES-1;
  SlotId   : 0..WB_SLOTS-1;
  StageId  : 0..NUM_STAGES-1;

  ReqKind  : enum { READ, UPDATE };
  Phase    : enum { IDLE, OFFERED, IN_PIPE, PARKED, OWNER };
  Reason   : enum { ON_LOCK, ON_LINE, ON_ENTRY, ON_WAY, ON_WB_LINE, ON_WB_FULL };
  OpKind   : enum { OP_REQUEST, OP_DRAIN, OP_WRITE };
  EntryKind: enum { FILL, UPDATE_RMW, HANDOVER };

  Requester : record
    phase     : Phase;
    line      : LineId;
    kind      : ReqKind;
    reason    : Reason;
    waitEntry : EntryId;
  end;

  Op : record
    valid : boolean;
    kind  : OpKind;
    req   : ReqId;
    entry : EntryId;
  end;

  Way : record
    valid : boolean;
    line  : LineId;
    dirty : boolean;
    fresh : boolean;      -- ghost: holds the line's latest write
  end;

  Entry : record
    busy      : boolean;
    kind      : EntryKind;
    line      : LineId;
    way       : WayId;
    owner     : ReqId;
    readBack  : boolean;  -- fill data is in the fill buffer
    fillFresh : boolean;
    issued    : boolean;  -- drain or write op in the pipeline
    replaying : boolean;  -- a waiter is replaying in the pipeline
  end;

  WbSlot : record
    busy  : boolean;
    line  : LineId;
    fresh : boolean;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  requester : array[ReqId] of Requester;
  offers    : array[0..NUM_REQUESTERS-1] of ReqId;   -- crossbar order
  numOffers : 0..NUM_REQUESTERS;
  arrival   : array[0..NUM_REQUESTERS-1] of ReqId;   -- bank arrival order
  numArrival: 0..NUM_REQUESTERS;
  stage     : array[StageId] of Op;
  ways      : array[WayId] of Way;
  entry     : array[EntryId] of Entry;
  wb        : array[SlotId] of WbSlot;
  memory    : array[LineId] of boolean;   -- ghost freshness

-- =============================================================================
-- Helpers
-- =============================================================================

function Pinned(w : WayId) : boolean;
begin
  return w = 0;
end;

function LineLocked(l : LineId) : boolean;
begin
  return exists e : EntryId do entry[e].busy & entry[e].line = l endexists;
end;

function WayLocked(w : WayId) : boolean;
begin
  return exists e : EntryId do entry[e].busy & entry[e].way = w endexists;
end;

function FreeEntry() : boolean;
begin
  return exists e : EntryId do !entry[e].busy endexists;
end;

function VictimFree() : boolean;
begin
  return exists w : WayId do !Pinned(w) & !WayLocked(w) endexists;
end;

function WbHolds(l : LineId) : boolean;
begin
  return exists s : SlotId do wb[s].busy & wb[s].line = l endexists;
end;

function WbFree() : boolean;
begin
  return exists s : SlotId do !wb[s].busy endexists;
end;

function Resident(l : LineId) : boolean;
begin
  return exists w : WayId do ways[w].valid & ways[w].line = l endexists;
end;

function ArrivalIndex(r : ReqId) : 0..NUM_REQUESTERS;
begin
  for i : 0..NUM_REQUESTERS-1 do
    if i < numArrival then
      if arrival[i] = r then return i; endif;
    endif;
  endfor;
  return NUM_REQUESTERS;
end;

function Older(a : ReqId; b : ReqId) : boolean;
begin
  return ArrivalIndex(a) < ArrivalIndex(b);
end;

function OlderParkedOnLine(r : ReqId) : boolean;
begin
  return exists q : ReqId do
    q != r & requester[q].phase = PARKED &
    requester[q].line = requester[r].line & Older(q, r)
  endexists;
end;

function ParkedCount() : 0..NUM_REQUESTERS;
var count : 0..NUM_REQUESTERS;
begin
  count := 0;
  for q : ReqId do
    if requester[q].phase = PARKED then count := count + 1; endif;
  endfor;
  return count;
end;

function RequestsInPipe() : 0..NUM_STAGES;
var count : 0..NUM_STAGES;
begin
  count := 0;
  for s : StageId do
    if s > 0 & stage[s].valid then
      if stage[s].kind = OP_REQUEST then count := count + 1; endif;
    endif;
  endfor;
  return count;
end;

function WaitersOf(e : EntryId) : boolean;
begin
  return exists q : ReqId do
    requester[q].phase = PARKED & requester[q].reason = ON_LOCK &
    requester[q].waitEntry = e
  endexists;
end;

function ReplayReady(r : ReqId) : boolean;
var e : EntryId;
begin
  if requester[r].phase != PARKED then return false; endif;
  switch requester[r].reason
  case ON_LOCK:
    e := requester[r].waitEntry;
    return entry[e].kind = HANDOVER & !entry[e].replaying &
           !(exists q : ReqId do
               q != r & requester[q].phase = PARKED &
               requester[q].reason = ON_LOCK & requester[q].waitEntry = e &
               Older(q, r)
             endexists);
  case ON_LINE:
    return !OlderParkedOnLine(r);
  case ON_ENTRY:
    return FreeEntry();
  case ON_WAY:
    return VictimFree();
  case ON_WB_LINE:
    return !WbHolds(requester[r].line);
  case ON_WB_FULL:
    return WbFree();
  endswitch;
end;

-- =============================================================================
-- Table updates
-- =============================================================================

procedure MarkStale(l : LineId);
begin
  for w : WayId do
    if ways[w].valid & ways[w].line = l then ways[w].fresh := false; endif;
  endfor;
  for s : SlotId do
    if wb[s].busy & wb[s].line = l then wb[s].fresh := false; endif;
  endfor;
  for e : EntryId do
    if entry[e].busy & entry[e].line = l & entry[e].kind = FILL then
      if entry[e].readBack then entry[e].fillFresh := false; endif;
    endif;
  endfor;
  memory[l] := false;
end;

procedure Park(r : ReqId; reason : Reason);
begin
  requester[r].phase  := PARKED;
  requester[r].reason := reason;
  assert ParkedCount() <= REPLAY_SLOTS "replay buffer overflow";
end;

procedure ParkOnLock(r : ReqId; e : EntryId);
begin
  Park(r, ON_LOCK);
  requester[r].waitEntry := e;
end;

procedure Retire(r : ReqId);
var at : 0..NUM_REQUESTERS;
begin
  at := ArrivalIndex(r);
  assert at < numArrival "retired request never arrived";
  for i : 0..NUM_REQUESTERS-1 do
    if i >= at & i + 1 < numArrival then arrival[i] := arrival[i + 1]; endif;
  endfor;
  numArrival := numArrival - 1;
  undefine arrival[numArrival];
  requester[r].phase := IDLE;
  undefine requester[r].line;
  undefine requester[r].kind;
  undefine requester[r].reason;
  undefine requester[r].waitEntry;
end;

procedure ReleaseIfDone(e : EntryId);
begin
  if entry[e].busy & entry[e].kind = HANDOVER & !entry[e].replaying &
     !WaitersOf(e) then
    entry[e].busy := false;
    undefine entry[e].kind;
    undefine entry[e].line;
    undefine entry[e].way;
    undefine entry[e].owner;
    undefine entry[e].readBack;
    undefine entry[e].fillFresh;
    undefine entry[e].issued;
    undefine entry[e].replaying;
  endif;
end;

procedure Allocate(e : EntryId; kind : EntryKind; r : ReqId; w : WayId);
begin
  entry[e].busy      := true;
  entry[e].kind      := kind;
  entry[e].line      := requester[r].line;
  entry[e].way       := w;
  entry[e].owner     := r;
  entry[e].issued    := false;
  entry[e].replaying := false;
  if kind = FILL then
    entry[e].readBack := false;
  endif;
end;

-- Per-line order only matters between requests to one line.
function HeadForLine(r : ReqId) : boolean;
begin
  return !(exists q : ReqId do
             q != r & requester[q].phase != IDLE & requester[q].phase != OFFERED &
             requester[q].line = requester[r].line & Older(q, r)
           endexists);
end;

procedure Complete(r : ReqId);
begin
  assert HeadForLine(r) "request to one line served out of order";
  Retire(r);
end;

-- =============================================================================
-- B3 decide
-- =============================================================================

procedure DecideRequest(r : ReqId; replayOf : EntryId; isHandover : boolean);
var l : LineId;
var hitWay : WayId;
var hit : boolean;
var found : boolean;
var e : EntryId;
var v : WayId;
begin
  l := requester[r].line;
  hit := false;
  for w : WayId do
    if ways[w].valid & ways[w].line = l then hit := true; hitWay := w; endif;
  endfor;

  -- lock check, including same-cycle locks and parked older requests
  if !isHandover & LineLocked(l) then
    for x : EntryId do
      if entry[x].busy & entry[x].line = l then e := x; endif;
    endfor;
    ParkOnLock(r, e);
    return;
  endif;
  if OlderParkedOnLine(r) then
    Park(r, ON_LINE);
    return;
  endif;

  if hit then
    if requester[r].kind = READ then
      assert ways[hitWay].fresh "read returns stale data";
      Complete(r);
    elsif isHandover then
      entry[replayOf].kind  := UPDATE_RMW;
      entry[replayOf].owner := r;
      entry[replayOf].way   := hitWay;
      requester[r].phase    := OWNER;
    else
      found := false;
      for x : EntryId do
        if !found & !entry[x].busy then found := true; e := x; endif;
      endfor;
      if found then
        Allocate(e, UPDATE_RMW, r, hitWay);
        requester[r].phase := OWNER;
      else
        Park(r, ON_ENTRY);
      endif;
    endif;
    return;
  endif;

  -- miss
  assert !isHandover "handover of a line that is not resident";
  if HOLD_REFETCH & WbHolds(l) then
    Park(r, ON_WB_LINE);
    return;
  endif;
  found := false;
  for x : EntryId do
    if !found & !entry[x].busy then found := true; e := x; endif;
  endfor;
  if !found then
    Park(r, ON_ENTRY);
    return;
  endif;

  -- victim: unpinned, unlocked; invalid ways first
  found := false;
  for w : WayId do
    if !found & !Pinned(w) & !WayLocked(w) & !ways[w].valid then found := true; v := w; endif;
  endfor;
  for w : WayId do
    if !found & !Pinned(w) & !WayLocked(w) then found := true; v := w; endif;
  endfor;
  if !found then
    if WAY_WAIT_ON_LOCK then
      for x : EntryId do
        if entry[x].busy then e := x; endif;
      endfor;
      ParkOnLock(r, e);
    else
      Park(r, ON_WAY);
    endif;
    return;
  endif;

  -- A dirty victim reserves its write-back slot here, so the buffer holds
  -- the line from the cycle its tag is invalidated.
  if ways[v].valid & ways[v].dirty then
    if !WbFree() then
      Park(r, ON_WB_FULL);
      return;
    endif;
    found := false;
    for s : SlotId do
      if !found & !wb[s].busy then
        found := true;
        assert !WbHolds(ways[v].line) "second write-back of one line";
        wb[s].busy  := true;
        wb[s].line  := ways[v].line;
        wb[s].fresh := ways[v].fresh;
      endif;
    endfor;
  endif;
  ways[v].valid := false;
  undefine ways[v].line;
  undefine ways[v].dirty;
  undefine ways[v].fresh;

  -- fill: the read goes out now, the owner replays after the drain
  Allocate(e, FILL, r, v);
  ParkOnLock(r, e);
end;

procedure DecideAt(op : Op);
var e : EntryId;
var r : ReqId;
var isHandover : boolean;
begin
  switch op.kind
  case OP_DRAIN:
    e := op.entry;
    assert !ways[entry[e].way].valid "fill into a valid way";
    assert entry[e].fillFresh "fill returns stale data";
    ways[entry[e].way].valid := true;
    ways[entry[e].way].line  := entry[e].line;
    ways[entry[e].way].dirty := false;
    ways[entry[e].way].fresh := entry[e].fillFresh;
    entry[e].issued := false;
    entry[e].kind   := HANDOVER;
    undefine entry[e].readBack;
    undefine entry[e].fillFresh;
    undefine entry[e].owner;
    ReleaseIfDone(e);

  case OP_WRITE:
    e := op.entry;
    r := entry[e].owner;
    assert ways[entry[e].way].valid & ways[entry[e].way].line = entry[e].line
      "update of a line that left its way";
    assert ways[entry[e].way].fresh "update reads stale data";
    MarkStale(entry[e].line);
    ways[entry[e].way].fresh := true;
    ways[entry[e].way].dirty := true;
    Complete(r);
    entry[e].issued := false;
    entry[e].kind   := HANDOVER;
    undefine entry[e].owner;
    ReleaseIfDone(e);

  case OP_REQUEST:
    r := op.req;
    isHandover := false;
    if requester[r].phase = PARKED then
      error "replayed request still parked";
    endif;
    if !isundefined(requester[r].waitEntry) then
      e := requester[r].waitEntry;
      entry[e].replaying := false;
      isHandover := entry[e].busy & entry[e].line = requester[r].line;
      undefine requester[r].waitEntry;
      undefine requester[r].reason;
      DecideRequest(r, e, isHandover);
      ReleaseIfDone(e);
    else
      undefine requester[r].reason;
      DecideRequest(r, 0, false);
    endif;
  endswitch;
end;

-- =============================================================================
-- B0 issue
-- =============================================================================

-- Fixed priority: fill drains, completions, replays (oldest first), new
-- requests while the replay buffer can park everything in B0 to B3.
procedure Issue();
var found : boolean;
var op : Op;
var best : ReqId;
var e : EntryId;
begin
  found := false;

  for x : EntryId do
    if !found & entry[x].busy & entry[x].kind = FILL & entry[x].readBack &
       !entry[x].issued then
      found := true;
      op.kind := OP_DRAIN;
      op.entry := x;
      entry[x].issued := true;
    endif;
  endfor;

  for x : EntryId do
    if !found & entry[x].busy & entry[x].kind = UPDATE_RMW & !entry[x].issued then
      found := true;
      op.kind := OP_WRITE;
      op.entry := x;
      entry[x].issued := true;
    endif;
  endfor;

  if !found then
    for q : ReqId do
      if ReplayReady(q) then
        if !found then
          found := true;
          best := q;
        elsif Older(q, best) then
          best := q;
        endif;
      endif;
    endfor;
    if found then
      op.kind := OP_REQUEST;
      op.req  := best;
      if requester[best].reason = ON_LOCK then
        e := requester[best].waitEntry;
        entry[e].replaying := true;
      else
        undefine requester[best].waitEntry;
      endif;
      requester[best].phase := IN_PIPE;
    endif;
  endif;

  if !found & numOffers > 0 & ParkedCount() + RequestsInPipe() < REPLAY_SLOTS then
    found := true;
    op.kind := OP_REQUEST;
    op.req  := offers[0];
    requester[offers[0]].phase := IN_PIPE;
    arrival[numArrival] := offers[0];
    numArrival := numArrival + 1;
    for i : 0..NUM_REQUESTERS-1 do
      if i + 1 < numOffers then offers[i] := offers[i + 1]; endif;
    endfor;
    numOffers := numOffers - 1;
    undefine offers[numOffers];
  endif;

  if found then
    op.valid := true;
    stage[0] := op;
  else
    stage[0].valid := false;
  endif;
end;

-- =============================================================================
-- Rules
-- =============================================================================

ruleset r : ReqId; l : LineId; k : ReqKind do
  rule "requester offers"
    requester[r].phase = IDLE
  ==>
  begin
    requester[r].phase := OFFERED;
    requester[r].line  := l;
    requester[r].kind  := k;
    offers[numOffers]  := r;
    numOffers := numOffers + 1;
  end;
end;

ruleset e : EntryId do
  rule "memory read data"
    entry[e].busy & entry[e].kind = FILL & !entry[e].readBack
  ==>
  begin
    entry[e].readBack  := true;
    entry[e].fillFresh := memory[entry[e].line];
  end;
end;

ruleset s : SlotId do
  rule "memory write response"
    wb[s].busy
  ==>
  begin
    memory[wb[s].line] := wb[s].fresh;
    wb[s].busy := false;
    undefine wb[s].line;
    undefine wb[s].fresh;
  end;
end;

-- One clock: B3 decides and writes state, the others advance, B0 issues.
rule "clock"
  (exists s : StageId do stage[s].valid endexists) |
  numOffers > 0 |
  (exists q : ReqId do ReplayReady(q) endexists) |
  (exists x : EntryId do
     entry[x].busy & !entry[x].issued &
     ((entry[x].kind = FILL & entry[x].readBack) | entry[x].kind = UPDATE_RMW)
   endexists)
==>
var op : Op;
begin
  if stage[NUM_STAGES-1].valid then
    op := stage[NUM_STAGES-1];
    DecideAt(op);
  endif;
  for s := NUM_STAGES-1 to 1 by -1 do
    stage[s] := stage[s - 1];
    if !stage[s].valid then undefine stage[s]; stage[s].valid := false; endif;
  endfor;
  undefine stage[0];
  stage[0].valid := false;
  Issue();
  if !stage[0].valid then undefine stage[0]; stage[0].valid := false; endif;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate
begin
  for r : ReqId do
    requester[r].phase := IDLE;
    undefine requester[r].line;
    undefine requester[r].kind;
    undefine requester[r].reason;
    undefine requester[r].waitEntry;
  endfor;
  undefine offers;
  numOffers := 0;
  undefine arrival;
  numArrival := 0;
  for s : StageId do
    undefine stage[s];
    stage[s].valid := false;
  endfor;

  -- pinned line in way 0
  ways[0].valid := true;
  ways[0].line  := 0;
  ways[0].dirty := false;
  ways[0].fresh := true;
  for w : WayId do
    if w != 0 then
      ways[w].valid := false;
      undefine ways[w].line;
      undefine ways[w].dirty;
      undefine ways[w].fresh;
    endif;
  endfor;

  for e : EntryId do
    undefine entry[e];
    entry[e].busy := false;
  endfor;
  for s : SlotId do
    undefine wb[s];
    wb[s].busy := false;
  endfor;
  for l : LineId do
    memory[l] := true;
  endfor;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "one lock per line"
  forall a : EntryId do forall b : EntryId do
    (a != b & entry[a].busy & entry[b].busy) ->
      (entry[a].line != entry[b].line & entry[a].way != entry[b].way)
  endforall endforall;

invariant "one way per line"
  forall a : WayId do forall b : WayId do
    (a != b & ways[a].valid & ways[b].valid) -> ways[a].line != ways[b].line
  endforall endforall;

invariant "pinned line stays"
  ways[0].valid & ways[0].line = 0;

invariant "one write-back per line"
  forall a : SlotId do forall b : SlotId do
    (a != b & wb[a].busy & wb[b].busy) -> wb[a].line != wb[b].line
  endforall endforall;

invariant "line held by the buffer is not resident"
  forall l : LineId do !(WbHolds(l) & Resident(l)) endforall;

invariant "absent line is current in memory"
  forall l : LineId do
    (!Resident(l) & !WbHolds(l)) -> memory[l]
  endforall;

invariant "write-back holds the latest data"
  forall s : SlotId do wb[s].busy -> wb[s].fresh endforall;

liveness "every request completes"
  forall r : ReqId do requester[r].phase = IDLE endforall;
