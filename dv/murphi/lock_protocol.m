-- ============================================================================
-- lock_protocol.m : lock hand-off protocol, message level
-- ============================================================================
--
-- The file as written is 3 requesters and 1 lock with every event. The second
-- run of make model is 3 requesters and 2 locks without the supervisor and
-- block reset, which covers a busy canceled record, a requester holding one
-- lock while taking another, and two releases sharing one drain.
--
-- Left out, to keep each run under five minutes:
--   2 locks with the supervisor and block reset (over 7 million states, not
--   finished in 5 min).
--   Each core works on one lock at a time.
--   Requests execute atomically at the lock table, so the bank pipeline, the
--   arbitration and response timing are left to lock_bank_pipe.m.
--   Takes and releases execute when sent. Only a waiting take response and a
--   cancel stay in flight, because a release in flight that meets a
--   force-advance ends as if the force-advance came first.
--   A grant reaches a waiting core with its broadcast, which stands for the
--   rule that a grant is broadcast before the response of any request that
--   the bank accepts after it.
--   Every holder writes once, on entry. The L2 makes a write visible only when
--   it acknowledges the drain that covers it, since an earlier write-back can
--   only hide a fault.
--   Cycles are counted only in the window after a block reset.
--   Writes made before a block reset, and the writes of a holder whose lock is
--   force-advanced (held or releasing), are dropped from the data check
--   because the protocol gives them no order. Every other hand-off is checked.
--   The supervisor is an environment that acts within TICKET_MOD - 1 serving
--   steps of its inspect and otherwise drops the inspect.

-- ----------------------------------------------------------------------------
-- Sizes and rule options
-- ----------------------------------------------------------------------------

const
  REQ_COUNT        : 3;
  LOCK_COUNT       : 1;
  TICKET_MOD       : 4;      -- 2-bit tickets
  QUEUE_DEPTH      : 2;      -- release queue per requester
  -- 8 cycles each at full size
  L2_BOUND         : 2;      -- latest stale ack, cycles after the fall
  RESET_HOLD       : 2;      -- drain requests low after the last reset cycle

  -- Parts of the protocol in this run
  WITH_SUPERVISOR  : true;
  WITH_BLOCK_RESET : true;

  -- Force-advance of a RELEASING lock removes the owner's queued release
  -- (false: the release stays queued, as first written).
  FORCE_REMOVES_RELEASE : true;
  -- Supervisor acts within its ticket window (false: at any time, as first
  -- written).
  SUPERVISOR_WINDOW     : true;
  -- The window counts serving steps, skips included (false: it counts
  -- hand-offs, one per advance that acts).
  WINDOW_IN_STEPS       : true;

type
  Req       : scalarset(REQ_COUNT);
  Lock      : scalarset(LOCK_COUNT);
  Ticket    : 0..TICKET_MOD-1;
  -- data version relative to the latest write of the lock
  DataAge   : enum { LATEST, OLDER };
  Slot      : 0..QUEUE_DEPTH-1;
  Fill      : 0..QUEUE_DEPTH;
  Position  : 0..REQ_COUNT-1;
  Length    : 0..REQ_COUNT;
  StaleLeft : 0..L2_BOUND;
  HoldLeft  : 0..RESET_HOLD;
  Window    : 0..TICKET_MOD-1;

  -- lock table
  LockState : enum { FREE, HELD, RELEASING };
  LockEntry : record
    state   : LockState;
    next    : Ticket;
    serving : Ticket;
    owner   : Req;
  end;

  -- waiter table
  WaitState : enum { W_FREE, W_WAITING, W_CANCELED };
  WaitEntry : record
    state  : WaitState;
    lock   : Lock;
    ticket : Ticket;
  end;
  CanceledRecord : record
    busy   : boolean;
    lock   : Lock;
    ticket : Ticket;
  end;

  -- release queue
  ReleaseState : enum { Q_NEW, Q_COVERED, Q_DONE };
  ReleaseEntry : record
    state  : ReleaseState;
    lock   : Lock;
    ticket : Ticket;
  end;
  ReleaseQueue : record
    fill  : Fill;
    entry : array [Slot] of ReleaseEntry;
  end;

  -- take response in flight
  RespKind : enum { RSP_WAITING, RSP_GRANTED };
  Response : record
    kind   : RespKind;
    lock   : Lock;
    ticket : Ticket;
  end;

  -- core view of one lock
  CoreState : enum {
    C_IDLE, C_TAKING, C_WAITING, C_CANCELING, C_CANCEL_GRANTED, C_CS
  };
  CoreLock : record
    state   : CoreState;
    revoked : boolean;
  end;

  -- write not yet visible
  PendingWrite : record
    age     : DataAge;
    covered : boolean;
  end;

  -- supervisor inspect result
  Inspect : record
    lock  : Lock;
    value : Ticket;
    since : Window;         -- ghost count since the inspect, 0 while the hold lasts
  end;

  -- ghost ticket order per lock, oldest first
  GhostTicket : record
    who      : Req;
    canceled : boolean;
    ticket   : Ticket;
  end;
  GhostQueue : record
    count : Length;
    entry : array [Position] of GhostTicket;
  end;

var
  lock_table : array [Lock] of LockEntry;
  wait_entry : array [Req] of WaitEntry;
  canceled   : array [Req] of CanceledRecord;
  release_q  : array [Req] of ReleaseQueue;
  drain_req  : array [Req] of boolean;
  stale_ack  : array [Req] of StaleLeft;
  quiet      : HoldLeft;

  core       : array [Req] of array [Lock] of CoreLock;
  response   : array [Req] of Response;
  cancel_req : array [Req] of Lock;
  supervisor : Inspect;

  pending    : array [Req] of array [Lock] of PendingWrite;
  memory     : array [Lock] of DataAge;
  ghost      : array [Lock] of GhostQueue;

-- ============================================================================
-- Helpers
-- ============================================================================

function Busy(r : Req) : boolean;
begin
  return wait_entry[r].state != W_FREE;
end;

function RecordHolds(r : Req; l : Lock) : boolean;
begin
  return canceled[r].busy & canceled[r].lock = l;
end;

function Outstanding(r : Req) : boolean;
begin
  return !isundefined(response[r].kind) | !isundefined(cancel_req[r]);
end;

-- a core works on one lock at a time
function Active(r : Req) : boolean;
begin
  return exists l : Lock do core[r][l].state != C_IDLE end;
end;

function InCritical(r : Req; l : Lock) : boolean;
begin
  return (core[r][l].state = C_CS | core[r][l].state = C_CANCEL_GRANTED) &
         !core[r][l].revoked;
end;

procedure ClearCore(r : Req; l : Lock);
begin
  core[r][l].state := C_IDLE;
  undefine core[r][l].revoked;
end;

-- the holder checks the data and writes a new version
procedure EnterCritical(r : Req; l : Lock);
begin
  core[r][l].state := C_CS;
  if !core[r][l].revoked then
    assert memory[l] = LATEST "holder entered before previous writes drained";
    assert isundefined(pending[r][l].age) "earlier write of the lock still pending";
    -- every older copy ages
    memory[l] := OLDER;
    for o : Req do
      if !isundefined(pending[o][l].age) then
        pending[o][l].age := OLDER;
      end;
    end;
    pending[r][l].age := LATEST;
    pending[r][l].covered := false;
  end;
end;

-- ghost queue
procedure GhostAppend(l : Lock; r : Req; t : Ticket);
begin
  assert ghost[l].count < REQ_COUNT "ghost queue overflow";
  ghost[l].entry[ghost[l].count].who := r;
  ghost[l].entry[ghost[l].count].canceled := false;
  ghost[l].entry[ghost[l].count].ticket := t;
  ghost[l].count := ghost[l].count + 1;
end;

procedure GhostPop(l : Lock);
begin
  for i : Position do
    if i + 1 < ghost[l].count then
      ghost[l].entry[i] := ghost[l].entry[i + 1];
    end;
  end;
  undefine ghost[l].entry[ghost[l].count - 1];
  ghost[l].count := ghost[l].count - 1;
end;

procedure GhostCancel(l : Lock; r : Req);
var found : boolean;
begin
  found := false;
  for i : Position do
    if i < ghost[l].count then
      if ghost[l].entry[i].who = r & !ghost[l].entry[i].canceled then
        assert !found "two live tickets of one requester";
        ghost[l].entry[i].canceled := true;
        found := true;
      end;
    end;
  end;
  assert found "canceled a ticket that was never issued";
end;

-- release queue
procedure QueueRemove(r : Req; s : Slot);
begin
  for i : Slot do
    if i >= s & i + 1 < release_q[r].fill then
      release_q[r].entry[i] := release_q[r].entry[i + 1];
    end;
  end;
  undefine release_q[r].entry[release_q[r].fill - 1];
  release_q[r].fill := release_q[r].fill - 1;
end;

-- oldest completion of requester r for lock l
function OldestDone(r : Req; l : Lock; s : Slot) : boolean;
begin
  if s >= release_q[r].fill then
    return false;
  end;
  if release_q[r].entry[s].state != Q_DONE | release_q[r].entry[s].lock != l then
    return false;
  end;
  for i : Slot do
    if i < s then
      if release_q[r].entry[i].state = Q_DONE & release_q[r].entry[i].lock = l then
        return false;
      end;
    end;
  end;
  return true;
end;

-- cancellation in the waiter table, used by cancel and requester reset
procedure CancelWait(r : Req);
var l : Lock;
begin
  l := wait_entry[r].lock;
  GhostCancel(l, r);
  if !canceled[r].busy then
    canceled[r].busy := true;
    canceled[r].lock := l;
    canceled[r].ticket := wait_entry[r].ticket;
    undefine wait_entry[r];
    wait_entry[r].state := W_FREE;
  else
    wait_entry[r].state := W_CANCELED;
  end;
end;

-- grant delivered to the core with its broadcast
procedure Grant(r : Req; l : Lock; t : Ticket);
begin
  switch core[r][l].state
  case C_WAITING:
    EnterCritical(r, l);
  case C_CANCELING:
    core[r][l].state := C_CANCEL_GRANTED;
  case C_TAKING:
    -- waiting response still in flight is upgraded
    if response[r].kind = RSP_WAITING & response[r].lock = l &
       response[r].ticket = t then
      response[r].kind := RSP_GRANTED;
    else
      error "grant while the take response does not match";
    end;
  else
    error "grant to a core that does not wait";
  end;
end;

-- supervisor window, one count per serving step or per hand-off
procedure WindowCount(l : Lock);
begin
  if !isundefined(supervisor.lock) then
    if supervisor.lock = l then
      if supervisor.since < TICKET_MOD - 1 then
        supervisor.since := supervisor.since + 1;
      elsif SUPERVISOR_WINDOW then
        -- too late to act on this inspect
        undefine supervisor;
      end;
    end;
  end;
end;

-- serving advance with its skip loop
procedure Advance(l : Lock);
var done : boolean;
    t    : Ticket;
    g    : GhostTicket;
begin
  WindowCount(l);
  lock_table[l].serving := (lock_table[l].serving + 1) % TICKET_MOD;
  done := false;
  while !done do
    t := lock_table[l].serving;
    if t = lock_table[l].next then
      -- free
      assert ghost[l].count = 0 "lock freed with tickets outstanding";
      lock_table[l].state := FREE;
      undefine lock_table[l].owner;
      done := true;
    else
      assert ghost[l].count > 0 "serving passed a ticket never issued";
      g := ghost[l].entry[0];
      assert g.ticket = t "serving out of ticket order";
      for r : Req do
        if !done & wait_entry[r].state = W_WAITING & wait_entry[r].lock = l &
           wait_entry[r].ticket = t then
          -- grant
          assert g.who = r & !g.canceled "grant out of ticket order";
          GhostPop(l);
          lock_table[l].state := HELD;
          lock_table[l].owner := r;
          undefine wait_entry[r];
          wait_entry[r].state := W_FREE;
          Grant(r, l, t);
          done := true;
        end;
      end;
      if !done then
        -- skip a canceled ticket
        assert g.canceled "skipped a ticket that was not canceled";
        for r : Req do
          if !done & RecordHolds(r, l) & canceled[r].ticket = t then
            assert g.who = r "skipped the wrong canceled ticket";
            undefine canceled[r];
            canceled[r].busy := false;
            done := true;
          end;
          if !done & wait_entry[r].state = W_CANCELED & wait_entry[r].lock = l &
             wait_entry[r].ticket = t then
            assert g.who = r "skipped the wrong canceled ticket";
            undefine wait_entry[r];
            wait_entry[r].state := W_FREE;
            done := true;
          end;
        end;
        assert done "ticket lost: serving reached a ticket nobody holds";
        GhostPop(l);
        if WINDOW_IN_STEPS then
          WindowCount(l);
        end;
        lock_table[l].serving := (t + 1) % TICKET_MOD;
        done := false;
      end;
    end;
  end;
end;

-- The old holder's writes lose their order, so they leave the data check.
procedure Revoke(l : Lock);
var o     : Req;
    found : boolean;
    s     : Slot;
begin
  o := lock_table[l].owner;
  if lock_table[l].state = HELD then
    if core[o][l].state = C_CS | core[o][l].state = C_CANCEL_GRANTED then
      core[o][l].revoked := true;
    elsif core[o][l].state = C_TAKING then
      if response[o].kind = RSP_GRANTED & response[o].lock = l then
        core[o][l].revoked := true;
      end;
    end;
  elsif FORCE_REMOVES_RELEASE then
    -- the overtaken release, covered or not
    found := false;
    for i : Slot do
      if i < release_q[o].fill then
        if release_q[o].entry[i].lock = l then
          assert !found "two queued releases of one lock";
          assert release_q[o].entry[i].ticket = lock_table[l].serving
            "queued release does not match serving";
          found := true;
          s := i;
        end;
      end;
    end;
    assert found "releasing lock without a queued release";
    QueueRemove(o, s);
  end;
  undefine pending[o][l];
  memory[l] := LATEST;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "block reset"
begin
  for l : Lock do
    lock_table[l].state := FREE;
    lock_table[l].next := 0;
    lock_table[l].serving := 0;
    undefine lock_table[l].owner;
    memory[l] := LATEST;
    ghost[l].count := 0;
    undefine ghost[l].entry;
  end;
  for r : Req do
    undefine wait_entry[r];
    wait_entry[r].state := W_FREE;
    undefine canceled[r];
    canceled[r].busy := false;
    release_q[r].fill := 0;
    undefine release_q[r].entry;
    drain_req[r] := false;
    stale_ack[r] := 0;
    undefine response[r];
    undefine cancel_req[r];
    for l : Lock do
      ClearCore(r, l);
      undefine pending[r][l];
    end;
  end;
  quiet := 0;
  undefine supervisor;
end;

-- ============================================================================
-- Cores and lock table
-- ============================================================================

ruleset r : Req; l : Lock do

  -- a refused take changes nothing, so only accepted takes fire
  rule "take"
    !Outstanding(r) & !Active(r) &
    !(Busy(r) | RecordHolds(r, l) |
      (lock_table[l].state != FREE & lock_table[l].owner = r))
  ==>
  var t : Ticket;
  begin
    t := lock_table[l].next;
    lock_table[l].next := (t + 1) % TICKET_MOD;
    assert lock_table[l].next != lock_table[l].serving "ticket wrapped onto serving";
    core[r][l].revoked := false;
    if lock_table[l].state = FREE then
      assert ghost[l].count = 0 "free lock with tickets outstanding";
      lock_table[l].state := HELD;
      lock_table[l].owner := r;
      EnterCritical(r, l);
    else
      wait_entry[r].state := W_WAITING;
      wait_entry[r].lock := l;
      wait_entry[r].ticket := t;
      GhostAppend(l, r, t);
      core[r][l].state := C_TAKING;
      response[r].kind := RSP_WAITING;
      response[r].lock := l;
      response[r].ticket := t;
    end;
  end;

  rule "cancel sent"
    !Outstanding(r) & core[r][l].state = C_WAITING
  ==>
  begin
    cancel_req[r] := l;
    core[r][l].state := C_CANCELING;
  end;

  -- a release whose queue is full waits at the port
  rule "release"
    !Outstanding(r) & core[r][l].state = C_CS & release_q[r].fill < QUEUE_DEPTH
  ==>
  begin
    if lock_table[l].state = HELD & lock_table[l].owner = r then
      assert !core[r][l].revoked "late holder's release accepted";
      lock_table[l].state := RELEASING;
      release_q[r].entry[release_q[r].fill].state := Q_NEW;
      release_q[r].entry[release_q[r].fill].lock := l;
      release_q[r].entry[release_q[r].fill].ticket := lock_table[l].serving;
      release_q[r].fill := release_q[r].fill + 1;
    else
      assert core[r][l].revoked "holder's release refused";
    end;
    ClearCore(r, l);
  end;

  -- A release from a core that holds nothing (double or stray release) is
  -- refused and changes nothing, unless it finds a lock orphaned by a
  -- requester reset.
  rule "stray release of an orphaned lock"
    !Outstanding(r) & !Active(r) & release_q[r].fill < QUEUE_DEPTH &
    lock_table[l].state = HELD & lock_table[l].owner = r
  ==>
  begin
    lock_table[l].state := RELEASING;
    release_q[r].entry[release_q[r].fill].state := Q_NEW;
    release_q[r].entry[release_q[r].fill].lock := l;
    release_q[r].entry[release_q[r].fill].ticket := lock_table[l].serving;
    release_q[r].fill := release_q[r].fill + 1;
  end;

end;

ruleset r : Req do

  rule "take response"
    !isundefined(response[r].kind)
  ==>
  var l : Lock;
  begin
    l := response[r].lock;
    assert core[r][l].state = C_TAKING "take response to a core that did not take";
    if response[r].kind = RSP_GRANTED then
      EnterCritical(r, l);
    else
      core[r][l].state := C_WAITING;
    end;
    undefine response[r];
  end;

  rule "cancel executes"
    !isundefined(cancel_req[r])
  ==>
  var l : Lock;
  begin
    l := cancel_req[r];
    if wait_entry[r].state = W_WAITING & wait_entry[r].lock = l then
      assert core[r][l].state = C_CANCELING "cancel accepted after its grant";
      CancelWait(r);
      ClearCore(r, l);
    else
      -- refused because the ticket was granted first
      assert core[r][l].state = C_CANCEL_GRANTED "cancel refused without a grant";
      EnterCritical(r, l);
    end;
    undefine cancel_req[r];
  end;

  -- requester reset: the core restarts and the waiter table cancels at once
  rule "requester reset"
    Active(r) | Outstanding(r) | wait_entry[r].state = W_WAITING
  ==>
  begin
    if wait_entry[r].state = W_WAITING then
      CancelWait(r);
    end;
    undefine response[r];
    undefine cancel_req[r];
    for l : Lock do
      ClearCore(r, l);
    end;
  end;

end;

-- oldest completion of each requester per lock, locks in any order
ruleset r : Req; l : Lock; s : Slot do

  rule "release completion"
    OldestDone(r, l, s)
  ==>
  var t : Ticket;
  begin
    t := release_q[r].entry[s].ticket;
    QueueRemove(r, s);
    if lock_table[l].state = RELEASING & lock_table[l].owner = r &
       lock_table[l].serving = t then
      Advance(l);
    else
      -- retires with no effect
      assert !FORCE_REMOVES_RELEASE "stale release completion";
    end;
  end;

end;

-- ============================================================================
-- Supervisor
-- ============================================================================

ruleset l : Lock do

  rule "supervisor inspects"
    WITH_SUPERVISOR & isundefined(supervisor.lock) & lock_table[l].state != FREE
  ==>
  begin
    supervisor.lock := l;
    supervisor.value := lock_table[l].serving;
    supervisor.since := 0;
  end;

end;

rule "force-advance"
  !isundefined(supervisor.lock)
==>
var command : Inspect;
    l       : Lock;
begin
  command := supervisor;
  undefine supervisor;
  l := command.lock;
  if lock_table[l].state != FREE & lock_table[l].serving = command.value then
    assert command.since = 0 "force-advance took a later hold than inspected";
    Revoke(l);
    undefine lock_table[l].owner;
    Advance(l);
  end;
end;

-- ============================================================================
-- Drain handshake and L2
-- ============================================================================

ruleset r : Req do

  rule "drain request rises"
    !drain_req[r] & quiet = 0 &
    exists s : Slot do
      s < release_q[r].fill & release_q[r].entry[s].state = Q_NEW
    end
  ==>
  begin
    drain_req[r] := true;
    for s : Slot do
      if s < release_q[r].fill then
        if release_q[r].entry[s].state = Q_NEW then
          release_q[r].entry[s].state := Q_COVERED;
        end;
      end;
    end;
    -- the L2 owes every write issued before the rise
    for l : Lock do
      if !isundefined(pending[r][l].age) then
        pending[r][l].covered := true;
      end;
    end;
  end;

  rule "L2 acknowledges drain"
    drain_req[r]
  ==>
  begin
    for l : Lock do
      if !isundefined(pending[r][l].age) then
        if pending[r][l].covered then
          memory[l] := pending[r][l].age;
          undefine pending[r][l];
        end;
      end;
    end;
    for s : Slot do
      if s < release_q[r].fill then
        if release_q[r].entry[s].state = Q_COVERED then
          release_q[r].entry[s].state := Q_DONE;
        end;
      end;
    end;
    drain_req[r] := false;
  end;

  -- late acknowledgment of a drain abandoned by a block reset
  rule "L2 sends stale acknowledgment"
    stale_ack[r] > 0
  ==>
  begin
    if drain_req[r] then
      error "stale drain acknowledgment accepted";
    end;
    stale_ack[r] := 0;
  end;

end;

-- ============================================================================
-- Block reset
-- ============================================================================

-- only the window after a block reset counts cycles
rule "cycle after block reset"
  quiet > 0 | exists r : Req do stale_ack[r] > 0 end
==>
begin
  if quiet > 0 then
    quiet := quiet - 1;
  end;
  for r : Req do
    if stale_ack[r] > 0 then
      stale_ack[r] := stale_ack[r] - 1;
    end;
  end;
end;

rule "block reset"
  WITH_BLOCK_RESET
==>
begin
  for l : Lock do
    lock_table[l].state := FREE;
    lock_table[l].next := 0;
    lock_table[l].serving := 0;
    undefine lock_table[l].owner;
    memory[l] := LATEST;
    ghost[l].count := 0;
    undefine ghost[l].entry;
  end;
  for r : Req do
    undefine wait_entry[r];
    wait_entry[r].state := W_FREE;
    undefine canceled[r];
    canceled[r].busy := false;
    release_q[r].fill := 0;
    undefine release_q[r].entry;
    -- the L2 is not reset and may still acknowledge
    if drain_req[r] then
      stale_ack[r] := L2_BOUND;
    end;
    drain_req[r] := false;
    undefine response[r];
    undefine cancel_req[r];
    for l : Lock do
      ClearCore(r, l);
      undefine pending[r][l];
    end;
  end;
  quiet := RESET_HOLD;
  undefine supervisor;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "mutual exclusion and ownership"
  forall l : Lock do
    forall r : Req do
      InCritical(r, l) ->
        (lock_table[l].state = HELD & lock_table[l].owner = r)
    end
  end;

invariant "free exactly when serving equals next"
  forall l : Lock do
    (lock_table[l].state = FREE) = (lock_table[l].serving = lock_table[l].next) &
    (lock_table[l].state = FREE) = isundefined(lock_table[l].owner) &
    (lock_table[l].state = FREE ->  ghost[l].count = 0) &
    (lock_table[l].state != FREE ->
      lock_table[l].next = (lock_table[l].serving + 1 + ghost[l].count) % TICKET_MOD)
  end;

invariant "every outstanding ticket is held once, in order"
  forall l : Lock do
    forall i : Position do
      i < ghost[l].count ->
        (ghost[l].entry[i].ticket = (lock_table[l].serving + 1 + i) % TICKET_MOD &
         (ghost[l].entry[i].canceled ->
          ((RecordHolds(ghost[l].entry[i].who, l) &
            canceled[ghost[l].entry[i].who].ticket = ghost[l].entry[i].ticket) !=
           (wait_entry[ghost[l].entry[i].who].state = W_CANCELED &
            wait_entry[ghost[l].entry[i].who].lock = l &
            wait_entry[ghost[l].entry[i].who].ticket = ghost[l].entry[i].ticket))) &
         (!ghost[l].entry[i].canceled ->
          (wait_entry[ghost[l].entry[i].who].state = W_WAITING &
           wait_entry[ghost[l].entry[i].who].lock = l &
           wait_entry[ghost[l].entry[i].who].ticket = ghost[l].entry[i].ticket)))
    end
  end;

invariant "every table ticket is outstanding"
  forall r : Req do
    (wait_entry[r].state != W_FREE ->
      exists i : Position do
        i < ghost[wait_entry[r].lock].count &
        ghost[wait_entry[r].lock].entry[i].who = r &
        ghost[wait_entry[r].lock].entry[i].ticket = wait_entry[r].ticket
      end)
    &
    (canceled[r].busy ->
      exists i : Position do
        i < ghost[canceled[r].lock].count &
        ghost[canceled[r].lock].entry[i].who = r &
        ghost[canceled[r].lock].entry[i].ticket = canceled[r].ticket
      end)
  end;

liveness "every wait entry frees"
  forall r : Req do wait_entry[r].state = W_FREE end;

liveness "every canceled record frees"
  forall r : Req do !canceled[r].busy end;

liveness "every lock frees"
  forall l : Lock do lock_table[l].state = FREE end;

liveness "every release queue empties"
  forall r : Req do release_q[r].fill = 0 end;

cover "skip chain of two"
  exists l : Lock do
    ghost[l].count = 2 & ghost[l].entry[0].canceled & ghost[l].entry[1].canceled
  end;

cover "canceled wait entry behind a busy record"
  LOCK_COUNT = 1 | exists r : Req do wait_entry[r].state = W_CANCELED end;

cover "cancel meets grant"
  exists r : Req do exists l : Lock do core[r][l].state = C_CANCEL_GRANTED end end;

cover "waiting response upgraded"
  exists r : Req do
    !isundefined(response[r].kind) & response[r].kind = RSP_GRANTED
  end;

cover "stale acknowledgment pending while requests low"
  !WITH_BLOCK_RESET | exists r : Req do stale_ack[r] > 0 & quiet > 0 end;

cover "full release queue"
  LOCK_COUNT = 1 | exists r : Req do release_q[r].fill = QUEUE_DEPTH end;

cover "revoked holder still in its critical section"
  !WITH_SUPERVISOR | exists r : Req do exists l : Lock do
    core[r][l].state = C_CS & core[r][l].revoked
  end end;

-- force-advance about to act on a RELEASING lock whose drain is under way
cover "force-advance meets a covered release"
  !WITH_SUPERVISOR | exists r : Req do exists s : Slot do
    !isundefined(supervisor.lock) &
    lock_table[supervisor.lock].state = RELEASING &
    lock_table[supervisor.lock].owner = r &
    lock_table[supervisor.lock].serving = supervisor.value &
    s < release_q[r].fill &
    release_q[r].entry[s].lock = supervisor.lock &
    release_q[r].entry[s].state != Q_NEW
  end end;

cover "supervisor at the end of its window"
  !WITH_SUPERVISOR |
  (!isundefined(supervisor.lock) & supervisor.since = TICKET_MOD - 1);
