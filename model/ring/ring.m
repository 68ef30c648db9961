-- ============================================================================
-- ring.m : command ring dispatch, retire and abort protocol
-- ============================================================================
--
-- Size: three PUs, three commands, two semaphores, two commands in flight
-- and one failure per run.
--
-- Cut down to finish within five minutes. Left out: engine reset, interrupts,
-- the error log contents, the cycle timing of semaphore updates, the
-- watchdog (it fails a dispatched command exactly as a failed work item does)
-- and NOP (it completes at dispatch like a barrier whose PUs are free). Work
-- queues hold two items instead of four, each PU has one event in transit,
-- the completion ring holds one record, semaphore counts saturate at SemMax,
-- and the host writes a semaphore only to release a held wait. A work
-- command runs on PU set {0}, {1} or {0,1,2} and waits on semaphore 0 or
-- signals semaphore 1. A barrier covers {0,1}. A semaphore add on {0}
-- adds to semaphore 0 and a semaphore wait waits on semaphore 1.

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NumPu       : 3;
  NumCmd      : 3;
  NumSem      : 2;
  MaxInflight : 2;
  QueueDepth  : 2;
  EventDepth  : 1;
  CplSlots    : 1;
  SemMax      : 3;
  MaxErrors   : 1;

type
  PuId     : 0..NumPu-1;
  Seq      : 0..NumCmd-1;
  SeqCount : 0..NumCmd;
  SemId    : 0..NumSem-1;
  SemValue : 0..SemMax;
  QueueIdx : 0..QueueDepth-1;
  QueueCnt : 0..QueueDepth;
  EventIdx : 0..EventDepth-1;
  EventCnt : 0..EventDepth;
  CplCnt   : 0..CplSlots;
  ErrCnt   : 0..MaxErrors;
  PuMask   : array [PuId] of boolean;

  Kind    : enum { KindWork, KindBarrier, KindSemAdd, KindSemWait, KindNop, KindIllegal };
  Status  : enum { StatusOk, StatusFailed, StatusAborted };
  Phase   : enum { PhaseHeld, PhaseDispatched };
  Outcome : enum { OutDone, OutFailed, OutCancelled };

  Command : record
    kind       : Kind;
    mask       : PuMask;
    wait_en    : boolean;
    wait_idx   : SemId;
    signal_en  : boolean;
    signal_idx : SemId;
    phase      : Phase;
    pending    : PuMask;
    status     : Status;
    bad        : boolean;
  end;

  QueueEntry : record
    seq       : Seq;
    cancelled : boolean;
  end;

  Event : record
    seq     : Seq;
    outcome : Outcome;
  end;

  Pu : record
    queue  : array [QueueIdx] of QueueEntry;
    count  : QueueCnt;
    events : array [EventIdx] of Event;
    ecount : EventCnt;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  cmds        : array [Seq] of Command;
  fetched     : SeqCount;
  retired     : SeqCount;
  err_halt    : boolean;
  errors      : ErrCnt;
  sem         : array [SemId] of SemValue;
  host_wrote  : array [SemId] of boolean;
  dist_valid  : boolean;
  dist_seq    : Seq;
  dist_left   : PuMask;
  pus         : array [PuId] of Pu;
  cpl_count   : CplCnt;
  any_failed  : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function mask_empty(m : PuMask) : boolean;
begin
  return forall p : PuId do !m[p] end;
end;

function is_live(c : Seq) : boolean;
begin
  return c >= retired & c < fetched;
end;

-- every earlier command whose PU set meets mask m is complete as a whole
function earlier_complete(c : Seq; m : PuMask) : boolean;
begin
  return forall j : Seq do
    (is_live(j) & j < c & cmds[j].kind = KindWork &
     exists p : PuId do m[p] & cmds[j].mask[p] end) ->
      mask_empty(cmds[j].pending)
  end;
end;

procedure inc_sem(i : SemId);
begin
  if sem[i] < SemMax then
    sem[i] := sem[i] + 1;
  end;
end;

-- first error of command c: fail it, abort later ones, cancel from c
procedure raise_error(c : Seq);
begin
  if cmds[c].status = StatusOk then
    cmds[c].status := StatusFailed;
    err_halt := true;
    any_failed := true;

    for j : Seq do
      if is_live(j) & j > c & cmds[j].status = StatusOk then
        cmds[j].status := StatusAborted;
      end;
      if is_live(j) & j > c & cmds[j].phase = PhaseHeld then
        cmds[j].phase := PhaseDispatched;
        for p : PuId do cmds[j].pending[p] := false; end;
      end;
    end;

    for p : PuId do
      for q : QueueIdx do
        if q < pus[p].count then
          if pus[p].queue[q].seq >= c then
            pus[p].queue[q].cancelled := true;
          end;
        end;
      end;
    end;

    if dist_valid & dist_seq >= c then
      for p : PuId do
        if dist_left[p] then
          cmds[dist_seq].pending[p] := false;
        end;
      end;
      dist_valid := false;
      undefine dist_seq;
      undefine dist_left;
    end;
  end;
end;

procedure pop_event(p : PuId);
begin
  for e : EventIdx do
    if e + 1 < pus[p].ecount then
      pus[p].events[e] := pus[p].events[e + 1];
    end;
  end;
  pus[p].ecount := pus[p].ecount - 1;
  undefine pus[p].events[pus[p].ecount];
end;

procedure pop_queue(p : PuId);
begin
  for q : QueueIdx do
    if q + 1 < pus[p].count then
      pus[p].queue[q] := pus[p].queue[q + 1];
    end;
  end;
  pus[p].count := pus[p].count - 1;
  undefine pus[p].queue[pus[p].count];
end;

procedure clear_all();
begin
  undefine cmds;
  fetched := 0;
  retired := 0;
  err_halt := false;
  errors := 0;
  for i : SemId do
    sem[i] := 0;
    host_wrote[i] := false;
  end;
  dist_valid := false;
  undefine dist_seq;
  undefine dist_left;
  for p : PuId do
    undefine pus[p].queue;
    pus[p].count := 0;
    undefine pus[p].events;
    pus[p].ecount := 0;
  end;
  cpl_count := 0;
  any_failed := false;
end;

startstate "reset"
  clear_all();
end;

-- ============================================================================
-- Fetch and decode
-- ============================================================================

-- kind 0 work, 1 barrier, 2 semaphore add, 3 semaphore wait, 4 nop, 5 illegal
ruleset kind_sel : 0..5; mask_sel : 1..7; wait_sel : 0..2; signal_sel : 0..2 do
  rule "fetch"
    !err_halt & fetched < NumCmd & fetched - retired < MaxInflight &
    !(exists j : Seq do is_live(j) & cmds[j].phase = PhaseHeld end) &
    (kind_sel = 0 | signal_sel = 0) &
    (kind_sel = 2 -> wait_sel = 0) &
    (kind_sel = 3 -> wait_sel = 1) &
    (kind_sel = 1 | kind_sel >= 4 -> wait_sel = 0) &
    (kind_sel = 3 | kind_sel = 4 | kind_sel = 5 -> mask_sel = 7) &
    kind_sel != 4 &
    (kind_sel = 0 -> (mask_sel = 1 | mask_sel = 2 | mask_sel = 7)) &
    (kind_sel = 1 -> mask_sel = 3) &
    (kind_sel = 2 -> mask_sel = 1) &
    !(wait_sel != 0 & signal_sel != 0) &
    (kind_sel = 0 -> (wait_sel != 2 & signal_sel != 1))
  ==>
  var c : Seq;
  begin
    c := fetched;
    switch kind_sel
      case 0: cmds[c].kind := KindWork;
      case 1: cmds[c].kind := KindBarrier;
      case 2: cmds[c].kind := KindSemAdd;
      case 3: cmds[c].kind := KindSemWait;
      case 4: cmds[c].kind := KindNop;
      else    cmds[c].kind := KindIllegal;
    end;
    for p : PuId do
      cmds[c].mask[p] := ((mask_sel / (1 << p)) % 2) = 1;
      cmds[c].pending[p] := false;
    end;
    cmds[c].wait_en := kind_sel = 0 & wait_sel != 0;
    cmds[c].signal_en := signal_sel != 0;
    if kind_sel = 0 & wait_sel != 0 then cmds[c].wait_idx := wait_sel - 1; end;
    if signal_sel != 0 then cmds[c].signal_idx := signal_sel - 1; end;
    if kind_sel = 2 | kind_sel = 3 then cmds[c].wait_idx := wait_sel; end;
    cmds[c].phase := PhaseHeld;
    cmds[c].status := StatusOk;
    cmds[c].bad := false;
    fetched := fetched + 1;
  end;
end;

-- ============================================================================
-- Dispatch
-- ============================================================================

ruleset c : Seq do
  rule "dispatch"
    is_live(c) & cmds[c].phase = PhaseHeld & !dist_valid &
    (!cmds[c].wait_en | sem[cmds[c].wait_idx] >= 1)
  ==>
  begin
    switch cmds[c].kind
      case KindWork:
        for p : PuId do cmds[c].pending[p] := cmds[c].mask[p]; end;
        dist_valid := true;
        dist_seq := c;
        dist_left := cmds[c].mask;
        cmds[c].phase := PhaseDispatched;
      case KindBarrier:
        if earlier_complete(c, cmds[c].mask) then
          cmds[c].phase := PhaseDispatched;
        end;
      case KindSemAdd:
        if earlier_complete(c, cmds[c].mask) then
          inc_sem(cmds[c].wait_idx);
          cmds[c].phase := PhaseDispatched;
        end;
      case KindSemWait:
        if sem[cmds[c].wait_idx] >= 1 then
          cmds[c].phase := PhaseDispatched;
        end;
      case KindNop:
        cmds[c].phase := PhaseDispatched;
      case KindIllegal:
        cmds[c].phase := PhaseDispatched;
        raise_error(c);
    end;
  end;
end;

-- ============================================================================
-- Distributor push into the PU work queues
-- ============================================================================

ruleset p : PuId do
  rule "push"
    dist_valid & dist_left[p] & pus[p].count < QueueDepth
  ==>
  begin
    assert cmds[dist_seq].status = StatusOk "push of an aborted command";
    if pus[p].count > 0 then
      assert pus[p].queue[pus[p].count - 1].seq < dist_seq "work queued out of order";
    end;
    pus[p].queue[pus[p].count].seq := dist_seq;
    pus[p].queue[pus[p].count].cancelled := false;
    pus[p].count := pus[p].count + 1;
    dist_left[p] := false;
    if mask_empty(dist_left) then
      dist_valid := false;
      undefine dist_seq;
      undefine dist_left;
    end;
  end;
end;

-- ============================================================================
-- PU execution, one event per work item
-- ============================================================================

ruleset p : PuId; outcome : Outcome do
  rule "execute"
    pus[p].count > 0 & pus[p].ecount < EventDepth &
    (outcome = OutCancelled -> pus[p].queue[0].cancelled) &
    (outcome = OutFailed -> errors < MaxErrors)
  ==>
  begin
    if outcome = OutFailed then errors := errors + 1; end;
    pus[p].events[pus[p].ecount].seq := pus[p].queue[0].seq;
    pus[p].events[pus[p].ecount].outcome := outcome;
    pus[p].ecount := pus[p].ecount + 1;
    pop_queue(p);
  end;
end;

-- ============================================================================
-- Event aggregation
-- ============================================================================

ruleset p : PuId do
  rule "event"
    pus[p].ecount > 0
  ==>
  var c : Seq;
  begin
    c := pus[p].events[0].seq;
    if !is_live(c) then
      error "event for a command that is not in flight";
    end;
    if !cmds[c].pending[p] then
      error "event not expected from this PU";
    end;
    cmds[c].pending[p] := false;
    switch pus[p].events[0].outcome
      case OutDone:
      case OutFailed:
        cmds[c].bad := true;
        raise_error(c);
      case OutCancelled:
        assert cmds[c].status != StatusOk "cancelled event for a live command";
        cmds[c].bad := true;
    end;
    pop_event(p);
  end;
end;


-- ============================================================================
-- In-order retire and completion ring
-- ============================================================================

rule "retire"
  retired < fetched & cmds[retired].phase = PhaseDispatched &
  mask_empty(cmds[retired].pending) & cpl_count < CplSlots
==>
var c : Seq;
begin
  c := retired;
  switch cmds[c].status
    case StatusOk:
      assert !cmds[c].bad "OK command with a failed or cancelled item";
      if cmds[c].signal_en then inc_sem(cmds[c].signal_idx); end;
    case StatusAborted:
      assert any_failed "aborted without a failed command";
    case StatusFailed:
      assert any_failed "failed status without an error";
  end;
  cpl_count := cpl_count + 1;
  retired := retired + 1;
  undefine cmds[c];
end;

-- ============================================================================
-- Host
-- ============================================================================

rule "host reads a completion"
  cpl_count > 0
==>
begin
  cpl_count := cpl_count - 1;
end;

-- The host writes a counter only to release a held wait, which keeps the
-- waits free of deadlock without interleaving idle writes everywhere.
ruleset i : SemId do
  rule "host writes a semaphore"
    !host_wrote[i] &
    exists c : Seq do
      is_live(c) & cmds[c].phase = PhaseHeld & sem[i] < 1 &
      ((cmds[c].wait_en & cmds[c].wait_idx = i) |
       (cmds[c].kind = KindSemWait & cmds[c].wait_idx = i))
    end
  ==>
  begin
    sem[i] := SemMax;
    host_wrote[i] := true;
  end;
end;

rule "host clears the error halt"
  err_halt
==>
begin
  err_halt := false;
end;

rule "all commands retired"
  retired = NumCmd & cpl_count = 0
==>
begin
  assert !dist_valid "distributor still holds work";
  assert forall p : PuId do pus[p].count = 0 & pus[p].ecount = 0 end
    "work or event left behind";
  clear_all();
end;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "retire never passes fetch"
  retired <= fetched;

invariant "in-flight limit"
  fetched - retired <= MaxInflight;

invariant "no pending work for a held command"
  forall c : Seq do
    (is_live(c) & cmds[c].phase = PhaseHeld) -> mask_empty(cmds[c].pending)
  end;

invariant "pending work is queued, in transit or running"
  forall c : Seq do
    is_live(c) -> forall p : PuId do
      cmds[c].pending[p] ->
        ((dist_valid & dist_seq = c & dist_left[p]) |
         (exists q : QueueIdx do q < pus[p].count & pus[p].queue[q].seq = c end) |
         (exists e : EventIdx do e < pus[p].ecount & pus[p].events[e].seq = c end))
    end
  end;

invariant "a dispatched barrier or add has no earlier incomplete command on its PUs"
  forall b : Seq do
    (is_live(b) & cmds[b].phase = PhaseDispatched &
     (cmds[b].kind = KindBarrier | cmds[b].kind = KindSemAdd) &
     cmds[b].status = StatusOk) ->
      forall j : Seq do
        (is_live(j) & j < b & cmds[j].kind = KindWork &
         exists p : PuId do cmds[b].mask[p] & cmds[j].mask[p] end) ->
          mask_empty(cmds[j].pending)
      end
  end;

invariant "queued work of a failed or aborted command is cancelled"
  forall p : PuId do
    forall q : QueueIdx do
      (q < pus[p].count) ->
        (is_live(pus[p].queue[q].seq) &
         (cmds[pus[p].queue[q].seq].status = StatusOk | pus[p].queue[q].cancelled))
    end
  end;
