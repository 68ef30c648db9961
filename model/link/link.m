-- ============================================================================
-- link.m : link credit flow for broadcast, reduce and shift
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NumRouters  : 3;
  NumFlits    : 2;
  CreditDepth : 2;

type
  RouterId     : 0 .. NumRouters - 1;
  LinkId       : 0 .. NumRouters - 1;
  FlitIndex    : 0 .. NumFlits - 1;
  FlitCount    : 0 .. NumFlits;
  CreditCount  : 0 .. CreditDepth;
  SlotIndex    : 0 .. CreditDepth - 1;
  Epoch        : 0 .. 1;
  Multiplicity : 0 .. 3;

  OpKind    : enum { OpBcast, OpReduce, OpShift };
  InMode    : enum { InNone, InSink, InThrough };
  OutMode   : enum { OutNone, OutLocal, OutThrough };
  PuState   : enum { PuQueued, PuRunning, PuFailed, PuCancelled };
  DistState : enum { DistIdle, DistPending, DistActive };

  -- contrib counts how often each router's own data was added into the flit
  Flit : record
    index   : FlitIndex;
    last    : boolean;
    poison  : boolean;
    epoch   : Epoch;
    contrib : array [RouterId] of Multiplicity;
  end;

  Queue : record
    count : CreditCount;
    slot  : array [SlotIndex] of Flit;
  end;

  -- link l runs from router l to router l + 1 (mod NumRouters)
  Link : record
    wire      : Queue;
    buffer    : Queue;
    credits   : CreditCount;
    returning : CreditCount;
  end;

  Router : record
    inMode     : InMode;
    outMode    : OutMode;
    addLocal   : boolean;
    sinkCopy   : boolean;
    received   : FlitCount;
    sent       : FlitCount;
    pu         : PuState;
    poisonSeen : boolean;
  end;

var
  op      : OpKind;
  dist    : DistState;
  epoch   : Epoch;
  aborted : boolean;
  link    : array [LinkId] of Link;
  router  : array [RouterId] of Router;

-- ============================================================================
-- Helpers
-- ============================================================================

function NextRouter(l : LinkId) : RouterId;
begin
  return (l + 1) % NumRouters;
end;

function InLink(r : RouterId) : LinkId;
begin
  return (r + NumRouters - 1) % NumRouters;
end;

procedure Push(var q : Queue; f : Flit);
begin
  if q.count = CreditDepth then
    error "queue overflow";
  endif;
  q.slot[q.count] := f;
  q.count := q.count + 1;
end;

-- shift down and undefine the freed slot to keep states canonical
procedure Pop(var q : Queue);
begin
  if q.count = 0 then
    error "queue underflow";
  endif;
  for i : SlotIndex do
    if i + 1 < q.count then
      q.slot[i] := q.slot[i + 1];
    endif;
  endfor;
  q.count := q.count - 1;
  undefine q.slot[q.count];
end;

function LocalReady(r : RouterId) : boolean;
begin
  return router[r].pu != PuQueued;
end;

-- a failed or cancelled PU still fills its slot in the stream, poisoned
function LocalFlit(r : RouterId; k : FlitIndex) : Flit;
var
  f : Flit;
begin
  f.index  := k;
  f.last   := (k = NumFlits - 1);
  f.epoch  := epoch;
  f.poison := router[r].pu != PuRunning;
  for s : RouterId do
    f.contrib[s] := 0;
  endfor;
  if !f.poison then
    f.contrib[r] := 1;
  endif;
  return f;
end;

function AddFlits(a : Flit; b : Flit) : Flit;
var
  f : Flit;
begin
  f := a;
  f.poison := a.poison | b.poison;
  for s : RouterId do
    if a.contrib[s] + b.contrib[s] > 3 then
      error "contribution count out of range";
    endif;
    f.contrib[s] := a.contrib[s] + b.contrib[s];
  endfor;
  return f;
end;

-- contributions a clean flit must carry when router r sinks it
function Expected(r : RouterId; s : RouterId) : Multiplicity;
begin
  switch op
    case OpBcast:
      return (s = 0) ? 1 : 0;
    case OpReduce:
      return 1;
    case OpShift:
      return (s = InLink(r)) ? 1 : 0;
  endswitch;
end;

procedure CheckOrder(r : RouterId; f : Flit);
begin
  if router[r].received = NumFlits then
    error "flit after the last flit";
  endif;
  if f.index != router[r].received then
    error "flit lost, duplicated or out of order";
  endif;
  if f.last != (f.index = NumFlits - 1) then
    error "last bit on the wrong flit";
  endif;
end;

procedure SinkFlit(r : RouterId; f : Flit);
begin
  if f.poison then
    router[r].poisonSeen := true;
  else
    for s : RouterId do
      if f.contrib[s] != Expected(r, s) then
        error "clean flit with wrong data at a sink";
      endif;
    endfor;
  endif;
end;

procedure ReturnCredit(l : LinkId);
begin
  if link[l].returning = CreditDepth then
    error "more credits returning than the depth";
  endif;
  link[l].returning := link[l].returning + 1;
end;

function RouterDone(r : RouterId) : boolean;
begin
  return (router[r].outMode = OutNone | router[r].sent = NumFlits)
       & (router[r].inMode = InNone | router[r].received = NumFlits)
       & router[r].pu != PuQueued;
end;

procedure ClearRouter(r : RouterId);
begin
  router[r].inMode     := InNone;
  router[r].outMode    := OutNone;
  router[r].addLocal   := false;
  router[r].sinkCopy   := false;
  router[r].received   := 0;
  router[r].sent       := 0;
  router[r].pu         := PuQueued;
  router[r].poisonSeen := false;
end;

-- ============================================================================
-- Role plan
-- ============================================================================

-- broadcast and reduce use links 0 and 1 as an open chain, shift closes it
-- with link 2. Credits are left alone because the previous collective can
-- still have credits on their way back.
procedure LoadRoles();
begin
  for r : RouterId do
    ClearRouter(r);
  endfor;

  switch op
    case OpBcast:
      router[0].outMode  := OutLocal;
      router[1].inMode   := InThrough;
      router[1].outMode  := OutThrough;
      router[1].sinkCopy := true;
      router[2].inMode   := InSink;
    case OpReduce:
      router[0].outMode  := OutLocal;
      router[1].inMode   := InThrough;
      router[1].outMode  := OutThrough;
      router[1].addLocal := true;
      router[2].inMode   := InSink;
      router[2].addLocal := true;
    case OpShift:
      for r : RouterId do
        router[r].inMode  := InSink;
        router[r].outMode := OutLocal;
      endfor;
  endswitch;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  op      := OpBcast;
  dist    := DistIdle;
  epoch   := 0;
  aborted := false;
  for l : LinkId do
    link[l].wire.count   := 0;
    link[l].buffer.count := 0;
    undefine link[l].wire.slot;
    undefine link[l].buffer.slot;
    link[l].credits   := CreditDepth;
    link[l].returning := 0;
  endfor;
  for r : RouterId do
    ClearRouter(r);
  endfor;
end;

-- ============================================================================
-- Distributor
-- ============================================================================

ruleset o : OpKind do
  rule "dispatch collective"
    dist = DistIdle
  ==>
  begin
    op      := o;
    dist    := DistPending;
    aborted := false;
    epoch   := 1 - epoch;
  end;
endruleset;

-- every participant gets its roles in one step, which is the commit point
rule "load roles"
  dist = DistPending
==>
begin
  LoadRoles();
  dist := DistActive;
end;

-- before the commit the collective is dropped whole, after it every PU that
-- has not finished is cancelled and its router keeps running
rule "abort"
  (dist = DistPending | dist = DistActive) & !aborted
==>
begin
  aborted := true;
  if dist = DistPending then
    dist := DistIdle;
  else
    for r : RouterId do
      if router[r].pu = PuQueued | router[r].pu = PuRunning then
        router[r].pu := PuCancelled;
      endif;
    endfor;
  endif;
end;

rule "retire collective"
  dist = DistActive & forall r : RouterId do RouterDone(r) endforall
==>
begin
  for l : LinkId do
    if link[l].wire.count != 0 | link[l].buffer.count != 0 then
      error "flit left in a link after the collective retired";
    endif;
  endfor;
  for r : RouterId do
    ClearRouter(r);
  endfor;
  dist := DistIdle;
end;

-- ============================================================================
-- Processing units
-- ============================================================================

ruleset r : RouterId do
  rule "PU reaches the work item"
    dist = DistActive & router[r].pu = PuQueued
  ==>
  begin
    router[r].pu := PuRunning;
  end;

  rule "PU fails"
    dist = DistActive & router[r].pu = PuRunning & !RouterDone(r)
  ==>
  begin
    router[r].pu := PuFailed;
  end;
endruleset;

-- ============================================================================
-- Routers
-- ============================================================================

ruleset r : RouterId do
  rule "send local flit"
    dist = DistActive
    & router[r].outMode = OutLocal
    & router[r].sent < NumFlits
    & LocalReady(r)
    & link[r].credits > 0
  ==>
  begin
    Push(link[r].wire, LocalFlit(r, router[r].sent));
    link[r].credits := link[r].credits - 1;
    router[r].sent  := router[r].sent + 1;
  end;

  -- sinks never wait on the network, so a sink always frees its buffer
  rule "sink flit"
    dist = DistActive
    & router[r].inMode = InSink
    & link[InLink(r)].buffer.count > 0
    & (!router[r].addLocal | LocalReady(r))
  ==>
  var
    f : Flit;
  begin
    f := link[InLink(r)].buffer.slot[0];
    CheckOrder(r, f);
    if router[r].addLocal then
      f := AddFlits(f, LocalFlit(r, router[r].received));
    endif;
    SinkFlit(r, f);
    Pop(link[InLink(r)].buffer);
    ReturnCredit(InLink(r));
    router[r].received := router[r].received + 1;
  end;

  rule "forward flit"
    dist = DistActive
    & router[r].inMode = InThrough
    & router[r].outMode = OutThrough
    & link[InLink(r)].buffer.count > 0
    & link[r].credits > 0
    & (!router[r].addLocal | LocalReady(r))
  ==>
  var
    f   : Flit;
    out : Flit;
  begin
    f := link[InLink(r)].buffer.slot[0];
    CheckOrder(r, f);
    out := f;
    if router[r].addLocal then
      out := AddFlits(f, LocalFlit(r, router[r].received));
    endif;
    if router[r].sinkCopy then
      SinkFlit(r, f);
    endif;
    Pop(link[InLink(r)].buffer);
    ReturnCredit(InLink(r));
    router[r].received := router[r].received + 1;
    Push(link[r].wire, out);
    link[r].credits := link[r].credits - 1;
    router[r].sent  := router[r].sent + 1;
  end;
endruleset;

-- ============================================================================
-- Links
-- ============================================================================

ruleset l : LinkId do
  rule "flit arrives"
    link[l].wire.count > 0
  ==>
  var
    f : Flit;
  begin
    f := link[l].wire.slot[0];
    if dist != DistActive then
      error "flit arrives with no collective active";
    endif;
    if router[NextRouter(l)].inMode = InNone then
      error "flit arrives on a port with no input role";
    endif;
    if f.epoch != epoch then
      error "stale flit from an earlier collective";
    endif;
    if link[l].buffer.count = CreditDepth then
      error "input buffer overflow";
    endif;
    Push(link[l].buffer, f);
    Pop(link[l].wire);
  end;

  rule "credit arrives"
    link[l].returning > 0
  ==>
  begin
    if link[l].credits = CreditDepth then
      error "credit arrives at a full counter";
    endif;
    link[l].credits   := link[l].credits + 1;
    link[l].returning := link[l].returning - 1;
  end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "credits conserved on every link"
  forall l : LinkId do
    link[l].credits + link[l].wire.count + link[l].buffer.count
      + link[l].returning = CreditDepth
  endforall;

invariant "poison only after a participant failed or was cancelled"
  forall r : RouterId do
    router[r].poisonSeen ->
      exists s : RouterId do
        router[s].pu = PuFailed | router[s].pu = PuCancelled
      endexists
  endforall;

invariant "no flit outside a collective"
  dist != DistActive ->
    forall l : LinkId do
      link[l].wire.count = 0 & link[l].buffer.count = 0
    endforall;

liveness "every collective retires"
  dist = DistIdle;

cover "poisoned flit reaches a sink"
  exists r : RouterId do router[r].poisonSeen endexists;

cover "abort after commit with flits on a link"
  dist = DistActive & aborted
  & exists l : LinkId do link[l].wire.count + link[l].buffer.count > 0 endexists;

cover "every shift buffer full"
  dist = DistActive & op = OpShift
  & forall l : LinkId do link[l].buffer.count = CreditDepth endforall;

cover "collective starts while credits are still returning"
  dist = DistActive
  & forall r : RouterId do router[r].sent = 0 & router[r].received = 0 endforall
  & exists l : LinkId do link[l].returning > 0 endexists;
