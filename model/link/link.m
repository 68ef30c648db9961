-- ============================================================================
-- link.m : link credit flow for broadcast, reduce and shift
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

-- Three routers on a closed ring with a channel each way on every link. Every
-- stream carries two flits, as one block of two or two blocks of one. A PU
-- queue holds one forward-only item of an ended collective ahead of the
-- current item.
const
  NumRouters  : 3;
  NumStreams  : 2;
  NumChannels : 6;
  StreamFlits : 2;
  CreditDepth : 2;
  MaxBacklog  : 1;

type
  RouterId    : 0 .. NumRouters - 1;
  StreamId    : 0 .. NumStreams - 1;
  ChannelId   : 0 .. NumChannels - 1;
  ChannelOpt  : 0 .. NumChannels;
  FlitIndex   : 0 .. StreamFlits - 1;
  FlitCount   : 0 .. StreamFlits;
  CreditCount : 0 .. CreditDepth;
  SlotIndex   : 0 .. CreditDepth - 1;
  Epoch       : 0 .. 1;
  Backlog     : 0 .. MaxBacklog;

  -- reduce on every router and on routers 0 and 1, broadcast from an end
  -- through a copy and from the middle both ways, all-gather by two shifts
  OpKind    : enum { OpReduceAll, OpReduceSub, OpBcastEnd, OpBcastMid,
                     OpShiftAll };
  Role      : enum { RoleIdle, RoleSource, RoleForward, RoleAdd, RoleCopy,
                     RoleSink, RoleAddSink };
  PuState   : enum { PuIdle, PuQueued, PuRunning, PuFailed, PuCancelled };
  DistState : enum { DistIdle, DistPending, DistActive };

  -- contrib records whose own data was added into the flit
  Flit : record
    index   : FlitIndex;
    last    : boolean;
    poison  : boolean;
    epoch   : Epoch;
    contrib : array [RouterId] of boolean;
  end;

  Queue : record
    count : CreditCount;
    slot  : array [SlotIndex] of Flit;
  end;

  Channel : record
    wire      : Queue;
    buffer    : Queue;
    credits   : CreditCount;
    returning : CreditCount;
  end;

  Router : record
    received   : array [StreamId] of FlitCount;
    sent       : array [StreamId] of FlitCount;
    staged     : Flit;
    stageValid : boolean;
    pu         : PuState;
    poisonSeen : boolean;
  end;

var
  op       : OpKind;
  dist     : DistState;
  epoch    : Epoch;
  aborted  : boolean;
  failed   : boolean;
  engReset : boolean;
  channel  : array [ChannelId] of Channel;
  router   : array [RouterId] of Router;
  backlog  : array [RouterId] of Backlog;

-- ============================================================================
-- Topology
-- ============================================================================

-- channel c runs downstream from router c to c + 1, channel 3 + c upstream
-- from router c + 1 to router c
const
  NoChannel : NumChannels;

function Down(r : RouterId) : ChannelId;
begin
  return r;
end;

function Up(r : RouterId) : ChannelId;
begin
  return NumRouters + r;
end;

function Receiver(c : ChannelId) : RouterId;
begin
  if c < NumRouters then
    return (c + 1) % NumRouters;
  endif;
  return c - NumRouters;
end;

function Sender(c : ChannelId) : RouterId;
begin
  if c < NumRouters then
    return c;
  endif;
  return (c - NumRouters + 1) % NumRouters;
end;

-- ============================================================================
-- Role plan
-- ============================================================================

-- Roles are a function of the committed operation, as the distributor loads
-- them at the commit. Reduce and the shifts use the ring, broadcast the open
-- chain 0-1-2.
function RoleOf(r : RouterId; s : StreamId) : Role;
begin
  switch op
    case OpReduceAll:
      if r = 0 then return RoleAddSink; endif;
      if (s = 0 & r = 1) | (s = 1 & r = 2) then return RoleSource; endif;
      return RoleAdd;
    case OpReduceSub:
      if r = 0 then return RoleAddSink; endif;
      if r = 1 then return RoleSource; endif;
      if s = 0 then return RoleForward; endif;
      return RoleIdle;
    case OpBcastEnd:
      if s = 1 then return RoleIdle; endif;
      if r = 0 then return RoleSource; endif;
      if r = 1 then return RoleCopy; endif;
      return RoleSink;
    case OpBcastMid:
      if r = 1 then return RoleSource; endif;
      if (s = 0 & r = 2) | (s = 1 & r = 0) then return RoleSink; endif;
      return RoleIdle;
    case OpShiftAll:
      return (s = 0) ? RoleSource : RoleSink;
  endswitch;
end;

function InChannel(r : RouterId; s : StreamId) : ChannelOpt;
begin
  switch RoleOf(r, s)
    case RoleIdle, RoleSource:
      return NoChannel;
  endswitch;
  switch op
    case OpReduceAll, OpReduceSub:
      return (s = 0) ? Down((r + NumRouters - 1) % NumRouters) : Up(r);
    case OpBcastEnd:
      return Down(r - 1);
    case OpBcastMid:
      return (s = 0) ? Down(1) : Up(0);
    case OpShiftAll:
      return Down((r + NumRouters - 1) % NumRouters);
  endswitch;
end;

function OutChannel(r : RouterId; s : StreamId) : ChannelOpt;
begin
  switch RoleOf(r, s)
    case RoleIdle, RoleSink, RoleAddSink:
      return NoChannel;
  endswitch;
  switch op
    case OpReduceAll, OpReduceSub:
      return (s = 0) ? Down(r) : Up((r + NumRouters - 1) % NumRouters);
    case OpBcastEnd:
      return Down(r);
    case OpBcastMid:
      return (s = 0) ? Down(1) : Up(0);
    case OpShiftAll:
      return Down(r);
  endswitch;
end;

function BlockFlits() : FlitCount;
begin
  return (op = OpShiftAll) ? 1 : 2;
end;

function Member(r : RouterId) : boolean;
begin
  return op != OpReduceSub | r != 2;
end;

-- the broadcast source feeds both of its streams from one local flit
function TwinSource(r : RouterId) : boolean;
begin
  return op = OpBcastMid & r = 1;
end;

-- whose data a clean flit must hold when router r takes it from stream s
function Expected(r : RouterId; s : StreamId; k : FlitIndex; o : RouterId) : boolean;
begin
  switch op
    case OpReduceAll, OpReduceSub:
      return Member(o);
    case OpBcastEnd:
      return o = 0;
    case OpBcastMid:
      return o = 1;
    case OpShiftAll:
      return o = (r + 2 * NumRouters - 1 - k) % NumRouters;
  endswitch;
end;

-- ============================================================================
-- Helpers
-- ============================================================================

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

function Reached(r : RouterId) : boolean;
begin
  return router[r].pu != PuQueued;
end;

function HasLocalRole(r : RouterId) : boolean;
begin
  return exists s : StreamId do
    RoleOf(r, s) != RoleIdle & RoleOf(r, s) != RoleForward
  endexists;
end;

-- A PU with a local role is ready once it has worked through its queue to
-- the item. A forward-only item never holds its router.
function LocalReady(r : RouterId) : boolean;
begin
  return (Reached(r) & backlog[r] = 0) | !HasLocalRole(r);
end;

function IsLast(k : FlitIndex) : boolean;
begin
  return k % BlockFlits() = BlockFlits() - 1;
end;

-- A failed or cancelled PU still fills its slot in the stream, poisoned. The
-- second block of an all-gather is the first block received, passed on.
function LocalFlit(r : RouterId; k : FlitIndex) : Flit;
var
  f : Flit;
begin
  if op = OpShiftAll & k = 1 then
    f := router[r].staged;
  else
    for o : RouterId do
      f.contrib[o] := (o = r);
    endfor;
    f.poison := false;
  endif;
  f.index := k;
  f.last  := IsLast(k);
  f.epoch := epoch;
  if router[r].pu != PuRunning then
    f.poison := true;
    for o : RouterId do
      f.contrib[o] := false;
    endfor;
  endif;
  return f;
end;

function LocalFlitReady(r : RouterId; k : FlitIndex) : boolean;
begin
  return LocalReady(r) & (op != OpShiftAll | k = 0 | router[r].stageValid);
end;

function AddFlits(a : Flit; b : Flit) : Flit;
var
  f : Flit;
begin
  f := a;
  f.poison := a.poison | b.poison;
  for o : RouterId do
    if a.contrib[o] & b.contrib[o] then
      error "contribution added twice";
    endif;
    f.contrib[o] := a.contrib[o] | b.contrib[o];
  endfor;
  return f;
end;

procedure CheckOrder(r : RouterId; s : StreamId; f : Flit);
begin
  if router[r].received[s] = StreamFlits then
    error "flit after the last flit";
  endif;
  if f.index != router[r].received[s] then
    error "flit lost, duplicated or out of order";
  endif;
  if f.last != IsLast(f.index) then
    error "last bit on the wrong flit";
  endif;
end;

procedure SinkFlit(r : RouterId; s : StreamId; f : Flit);
begin
  if f.poison then
    router[r].poisonSeen := true;
  else
    for o : RouterId do
      if f.contrib[o] != Expected(r, s, f.index, o) then
        error "clean flit with wrong data at a sink";
      endif;
    endfor;
  endif;
  if op = OpShiftAll & f.index = 0 then
    router[r].staged     := f;
    router[r].stageValid := true;
  endif;
end;

procedure ReturnCredit(c : ChannelId);
begin
  if channel[c].returning = CreditDepth then
    error "more credits returning than the depth";
  endif;
  channel[c].returning := channel[c].returning + 1;
end;

procedure Send(c : ChannelId; f : Flit);
begin
  Push(channel[c].wire, f);
  channel[c].credits := channel[c].credits - 1;
end;

function StreamEnded(r : RouterId; s : StreamId) : boolean;
begin
  return (InChannel(r, s) = NoChannel | router[r].received[s] = StreamFlits)
       & (OutChannel(r, s) = NoChannel
          | (router[r].sent[s] = StreamFlits
             & channel[OutChannel(r, s)].credits = CreditDepth));
end;

-- every stream past its last flit and every output credit home
function RouterEnded(r : RouterId) : boolean;
begin
  return forall s : StreamId do StreamEnded(r, s) endforall;
end;

procedure ClearRouter(r : RouterId);
begin
  for s : StreamId do
    router[r].received[s] := 0;
    router[r].sent[s]     := 0;
  endfor;
  undefine router[r].staged;
  router[r].stageValid := false;
  router[r].pu         := PuQueued;
  router[r].poisonSeen := false;
end;

function LinksEmpty() : boolean;
begin
  return forall c : ChannelId do
    channel[c].wire.count = 0 & channel[c].buffer.count = 0
  endforall;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  op       := OpReduceAll;
  dist     := DistIdle;
  epoch    := 0;
  aborted  := false;
  failed   := false;
  engReset := false;
  for c : ChannelId do
    channel[c].wire.count   := 0;
    channel[c].buffer.count := 0;
    undefine channel[c].wire.slot;
    undefine channel[c].buffer.slot;
    channel[c].credits   := CreditDepth;
    channel[c].returning := 0;
  endfor;
  for r : RouterId do
    ClearRouter(r);
    router[r].pu := PuIdle;
    backlog[r]   := 0;
  endfor;
end;

-- ============================================================================
-- Distributor
-- ============================================================================

ruleset o : OpKind do
  rule "dispatch collective"
    dist = DistIdle & !engReset
  ==>
  begin
    op      := o;
    dist    := DistPending;
    aborted := false;
    failed  := false;
  end;
endruleset;

-- Every router gets its roles in one step, which is the commit point, and
-- the previous collective has ended on every router before it. A PU that has
-- not reached its forward-only item of that collective keeps the item queued
-- ahead of the new one, and the commit needs a free queue slot.
rule "commit"
  dist = DistPending
  & forall r : RouterId do
      router[r].pu != PuQueued | backlog[r] < MaxBacklog
    endforall
==>
begin
  for r : RouterId do
    if router[r].pu = PuQueued then
      backlog[r] := backlog[r] + 1;
    endif;
    ClearRouter(r);
  endfor;
  epoch := 1 - epoch;
  dist  := DistActive;
end;

-- before the commit the collective is dropped whole, after it every PU that
-- has not finished is cancelled and its router keeps running
procedure CancelCollective();
begin
  if dist = DistPending then
    dist := DistIdle;
  elsif dist = DistActive then
    for r : RouterId do
      if router[r].pu = PuQueued | router[r].pu = PuRunning then
        router[r].pu := PuCancelled;
      endif;
    endfor;
  endif;
end;

rule "abort"
  (dist = DistPending | dist = DistActive) & !aborted & !engReset
==>
begin
  aborted := true;
  CancelCollective();
end;

-- an engine reset and an abort of one collective cancel the same PUs, and an
-- engine reset on an idle block has nothing to wait for
rule "engine reset starts"
  !engReset & !aborted & dist != DistIdle
==>
begin
  engReset := true;
  CancelCollective();
end;

-- the routers are reset only once every committed collective has ended
rule "engine reset completes"
  engReset & dist = DistIdle
  & forall r : RouterId do backlog[r] = 0 endforall
==>
begin
  for c : ChannelId do
    if channel[c].wire.count != 0 | channel[c].buffer.count != 0
       | channel[c].returning != 0 | channel[c].credits != CreditDepth then
      error "engine reset with a flit or credit on a link";
    endif;
  endfor;
  for r : RouterId do
    ClearRouter(r);
    router[r].pu := PuIdle;
  endfor;
  epoch    := 0;
  engReset := false;
end;

-- the routers end it, so a PU that forwards only may still be behind
rule "collective ends"
  dist = DistActive
  & forall r : RouterId do RouterEnded(r) & LocalReady(r) endforall
==>
begin
  if !LinksEmpty() then
    error "flit left in a link after the collective ended";
  endif;
  dist := DistIdle;
end;

-- ============================================================================
-- Processing units
-- ============================================================================

ruleset r : RouterId do
  rule "PU reaches the work item"
    dist = DistActive & router[r].pu = PuQueued & backlog[r] = 0
  ==>
  begin
    router[r].pu := PuRunning;
  end;

  -- one failure per collective, because poison combines the same way
  -- whichever PUs fail
  rule "PU fails"
    dist = DistActive & router[r].pu = PuRunning & Member(r)
    & !RouterEnded(r) & !failed
  ==>
  begin
    router[r].pu := PuFailed;
    failed       := true;
  end;

  -- The later commit shows that the collective of a queued forward-only item
  -- has ended on its router, so the item finishes when the PU reaches it.
  rule "PU finishes a forward-only item"
    backlog[r] > 0
  ==>
  begin
    backlog[r] := backlog[r] - 1;
  end;
endruleset;

-- ============================================================================
-- Routers
-- ============================================================================

ruleset r : RouterId; s : StreamId do
  rule "send local flit"
    dist = DistActive
    & RoleOf(r, s) = RoleSource
    & router[r].sent[s] < StreamFlits
    & LocalFlitReady(r, router[r].sent[s])
    & channel[OutChannel(r, s)].credits > 0
    & (!TwinSource(r) | channel[OutChannel(r, 1 - s)].credits > 0)
  ==>
  var
    f : Flit;
  begin
    f := LocalFlit(r, router[r].sent[s]);
    Send(OutChannel(r, s), f);
    router[r].sent[s] := router[r].sent[s] + 1;
    if TwinSource(r) then
      Send(OutChannel(r, 1 - s), f);
      router[r].sent[1 - s] := router[r].sent[1 - s] + 1;
    endif;
  end;

  -- sinks never wait on the network, so a sink always frees its buffer
  rule "sink flit"
    dist = DistActive
    & (RoleOf(r, s) = RoleSink | RoleOf(r, s) = RoleAddSink)
    & channel[InChannel(r, s)].buffer.count > 0
    & LocalReady(r)
  ==>
  var
    f : Flit;
  begin
    f := channel[InChannel(r, s)].buffer.slot[0];
    CheckOrder(r, s, f);
    if RoleOf(r, s) = RoleAddSink then
      f := AddFlits(f, LocalFlit(r, router[r].received[s]));
    endif;
    SinkFlit(r, s, f);
    Pop(channel[InChannel(r, s)].buffer);
    ReturnCredit(InChannel(r, s));
    router[r].received[s] := router[r].received[s] + 1;
  end;

  rule "forward flit"
    dist = DistActive
    & (RoleOf(r, s) = RoleForward | RoleOf(r, s) = RoleAdd
       | RoleOf(r, s) = RoleCopy)
    & channel[InChannel(r, s)].buffer.count > 0
    & channel[OutChannel(r, s)].credits > 0
    & (RoleOf(r, s) = RoleForward | LocalReady(r))
  ==>
  var
    f   : Flit;
    out : Flit;
  begin
    f := channel[InChannel(r, s)].buffer.slot[0];
    CheckOrder(r, s, f);
    out := f;
    if RoleOf(r, s) = RoleAdd then
      out := AddFlits(f, LocalFlit(r, router[r].received[s]));
    endif;
    if RoleOf(r, s) = RoleCopy then
      SinkFlit(r, s, f);
    endif;
    Pop(channel[InChannel(r, s)].buffer);
    ReturnCredit(InChannel(r, s));
    router[r].received[s] := router[r].received[s] + 1;
    Send(OutChannel(r, s), out);
    router[r].sent[s] := router[r].sent[s] + 1;
  end;
endruleset;

-- ============================================================================
-- Links
-- ============================================================================

function HasInput(r : RouterId; c : ChannelId) : boolean;
begin
  return exists s : StreamId do InChannel(r, s) = c endexists;
end;

ruleset c : ChannelId do
  rule "flit arrives"
    channel[c].wire.count > 0
  ==>
  var
    f : Flit;
  begin
    f := channel[c].wire.slot[0];
    if dist != DistActive then
      error "flit arrives with no collective active";
    endif;
    if !HasInput(Receiver(c), c) then
      error "flit arrives on a port with no input role";
    endif;
    if f.epoch != epoch then
      error "stale flit from an earlier collective";
    endif;
    if channel[c].buffer.count = CreditDepth then
      error "input buffer overflow";
    endif;
    Push(channel[c].buffer, f);
    Pop(channel[c].wire);
  end;

  rule "credit arrives"
    channel[c].returning > 0
  ==>
  begin
    if channel[c].credits = CreditDepth then
      error "credit arrives at a full counter";
    endif;
    channel[c].credits   := channel[c].credits + 1;
    channel[c].returning := channel[c].returning - 1;
  end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "credits conserved on every channel"
  forall c : ChannelId do
    channel[c].credits + channel[c].wire.count + channel[c].buffer.count
      + channel[c].returning = CreditDepth
  endforall;

invariant "poison only after a participant failed or was cancelled"
  forall r : RouterId do
    router[r].poisonSeen ->
      exists o : RouterId do
        router[o].pu = PuFailed | router[o].pu = PuCancelled
      endexists
  endforall;

invariant "no flit outside a committed collective"
  dist != DistActive -> LinksEmpty();

invariant "every output credit home when no collective is active"
  dist != DistActive ->
    forall c : ChannelId do channel[c].credits = CreditDepth endforall;

liveness "every collective ends"
  dist = DistIdle;

liveness "every forward-only item finishes"
  forall r : RouterId do backlog[r] = 0 endforall;

cover "poisoned flit reaches a sink"
  exists r : RouterId do router[r].poisonSeen endexists;

cover "abort after commit with flits on a link"
  dist = DistActive & aborted & !LinksEmpty();

cover "engine reset waits for flits on a link"
  dist = DistActive & engReset & !LinksEmpty();

cover "reduce flits in flight both ways into the root"
  dist = DistActive & op = OpReduceAll
  & channel[Down(2)].buffer.count > 0 & channel[Up(0)].buffer.count > 0;

cover "subset reduce forwarded by a non-member"
  dist = DistActive & op = OpReduceSub & router[2].sent[0] = StreamFlits;

cover "every all-gather input buffer holds a flit"
  dist = DistActive & op = OpShiftAll
  & forall r : RouterId do channel[Down(r)].buffer.count > 0 endforall;

cover "all-gather passes on a received block"
  dist = DistActive & op = OpShiftAll
  & forall r : RouterId do router[r].sent[0] = StreamFlits endforall;

cover "forward-only item queued behind a later collective"
  dist = DistActive & op = OpReduceAll & backlog[2] > 0;
