-- ============================================================================
-- lock_bank_pipe.m : lock-bank pipeline, cycle by cycle
-- ============================================================================
--
-- One lock per bank. The file as written is 3 requesters on 1 bank, so skip
-- chains and age order are full size, with the supervisor writing some cycles
-- after its inspect. make model runs it three ways: 3 requesters with the
-- write in the cycle of the inspect, 2 requesters with the later write, and 2
-- requesters on 2 banks without the supervisor. The last covers back-to-back
-- requests to two banks, completions leaving the release queue out of order,
-- and the shared wait entry and canceled record.
--
-- Left out, to keep each run under five minutes:
--   The file as written (907,556 states, 109 s on a loaded machine).
--   3 requesters on 2 banks (over 5.7 million states, not finished in 5 min),
--   and the supervisor on 2 banks (over 4 million states, stopped at 160 s).
--   At most one outside event per cycle (a new port request, a requester reset
--   edge, a drain acknowledgment or a supervisor write), so no two candidates
--   of a bank ever have the same age and the requester tie-break is not
--   exercised. Port queues are one deep.
--   Responses reach the core in the execute cycle. The fixed response latency
--   and the upgrade of a waiting response to granted are checked in
--   lock_protocol.m.
--   Block reset and data visibility are left to lock_protocol.m. The
--   supervisor reads the lock table directly for its inspect, between cycles
--   and never during an advance, and writes the force-advance in that cycle
--   (INSPECT_AT_WRITE) or a later one. An inspect not yet written when the
--   window of TICKET_MOD - 1 serving steps closes is dropped. A command
--   written in time that executes after the window closes is outside the
--   supervisor's rule, so its hold is not checked.

-- ----------------------------------------------------------------------------
-- Sizes and rule options
-- ----------------------------------------------------------------------------

const
  REQ_COUNT        : 3;
  BANK_COUNT       : 1;      -- one lock per bank
  TICKET_MOD       : 4;      -- 2-bit tickets
  QUEUE_DEPTH      : 1;      -- release queue per requester
  SKIP_BOUND       : REQ_COUNT;   -- loop steps per advance

  -- Parts of the protocol in this run
  WITH_RESET       : true;
  WITH_SUPERVISOR  : true;
  INSPECT_AT_WRITE : false;

  -- A request executing in the first cycle of its requester's reset is
  -- discarded (false: it executes, as first read).
  RESET_DISCARDS_EXECUTE : true;
  -- A lookup that hits a wait entry in the first cycle of its requester's
  -- reset wins over the reset's own cancel (false: both write, as first read).
  LOOKUP_BEFORE_RESET    : true;
  -- An accepted release holds its queue slot from acceptance (false: the full
  -- check counts only entries already in the queue, as first read).
  RESERVE_AT_ACCEPT : true;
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
  Req      : scalarset(REQ_COUNT);
  Bank     : scalarset(BANK_COUNT);
  Ticket   : 0..TICKET_MOD-1;
  Slot     : 0..QUEUE_DEPTH-1;
  Fill     : 0..QUEUE_DEPTH;
  Position : 0..REQ_COUNT-1;
  Length   : 0..REQ_COUNT;
  Steps    : 0..SKIP_BOUND;
  ListPos  : 0..2*REQ_COUNT;
  ListLen  : 0..2*REQ_COUNT+1;
  Window   : 0..TICKET_MOD;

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
    lock   : Bank;
    ticket : Ticket;
  end;
  CanceledRecord : record
    busy   : boolean;
    lock   : Bank;
    ticket : Ticket;
  end;

  -- release queue
  ReleaseState : enum { Q_NEW, Q_COVERED, Q_DONE };
  ReleaseEntry : record
    state  : ReleaseState;
    lock   : Bank;
    ticket : Ticket;
  end;
  ReleaseQueue : record
    fill     : Fill;
    reserved : Fill;
    entry    : array [Slot] of ReleaseEntry;
  end;

  -- port heads and bank events
  Opcode : enum { OP_TAKE, OP_RELEASE, OP_CANCEL, OP_COMPLETION, OP_FORCE };
  PortHead : record
    op   : Opcode;
    lock : Bank;
  end;
  Event : record
    op     : Opcode;
    req    : Req;
    ticket : Ticket;       -- completion ticket or force-advance value
  end;

  -- candidates in age order, oldest first
  SourceKind : enum { SRC_PORT, SRC_COMPLETION, SRC_APB };
  Source : record
    kind : SourceKind;
    req  : Req;
  end;
  AgeList : record
    count : ListLen;
    entry : array [ListPos] of Source;
  end;

  -- serving advance
  Advance : record
    active : boolean;
    steps  : Steps;
  end;
  Broadcast : record
    valid   : boolean;
    serving : Ticket;
  end;

  -- supervisor command
  ApbCommand : record
    lock    : Bank;
    value   : Ticket;
    since   : Window;        -- ghost count since the inspect, 0 while the hold lasts
    written : boolean;
  end;

  -- core view of one lock
  Belief : enum {
    B_NONE, B_TAKING, B_WAIT, B_CANCELING, B_CANCEL_GRANTED, B_HOLD,
    B_RELEASING, B_STRAY
  };
  CoreLock : record
    state   : Belief;
    ticket  : Ticket;
    revoked : boolean;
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

  WaitTable   : array [Req] of WaitEntry;
  RecordTable : array [Req] of CanceledRecord;

var
  lock_table : array [Bank] of LockEntry;
  wait_entry : WaitTable;
  canceled   : RecordTable;
  release_q  : array [Req] of ReleaseQueue;
  drain_req  : array [Req] of boolean;
  in_reset   : array [Req] of boolean;
  reset_first : array [Req] of boolean;   -- first reset cycle, within a cycle

  port       : array [Req] of PortHead;
  ages       : array [Bank] of AgeList;
  stage      : array [Bank] of Event;
  advance    : array [Bank] of Advance;
  broadcast  : array [Bank] of Broadcast;
  apb        : ApbCommand;
  ack_from   : Req;        -- drain acknowledgment input, set within a cycle

  core       : array [Req] of array [Bank] of CoreLock;
  ghost      : array [Bank] of GhostQueue;

-- ============================================================================
-- Helpers
-- ============================================================================

function Active(r : Req) : boolean;
begin
  return exists b : Bank do core[r][b].state != B_NONE end;
end;

function Waiting(r : Req) : boolean;
begin
  return exists b : Bank do
    core[r][b].state = B_TAKING | core[r][b].state = B_WAIT |
    core[r][b].state = B_CANCELING | core[r][b].state = B_CANCEL_GRANTED
  end;
end;

function Holding(r : Req; b : Bank) : boolean;
begin
  return (core[r][b].state = B_HOLD | core[r][b].state = B_CANCEL_GRANTED) &
         !core[r][b].revoked;
end;

procedure ClearCore(r : Req; b : Bank);
begin
  core[r][b].state := B_NONE;
  undefine core[r][b].ticket;
  undefine core[r][b].revoked;
end;

procedure Hold(r : Req; b : Bank);
begin
  core[r][b].state := B_HOLD;
  undefine core[r][b].ticket;
  core[r][b].revoked := false;
end;

-- age list
procedure ListAppend(b : Bank; k : SourceKind; r : Req);
begin
  assert ages[b].count <= 2 * REQ_COUNT "age list overflow";
  ages[b].entry[ages[b].count].kind := k;
  ages[b].entry[ages[b].count].req := r;
  ages[b].count := ages[b].count + 1;
end;

procedure ListRemove(b : Bank; p : ListPos);
begin
  for i : ListPos do
    if i >= p & i + 1 < ages[b].count then
      ages[b].entry[i] := ages[b].entry[i + 1];
    end;
  end;
  undefine ages[b].entry[ages[b].count - 1];
  ages[b].count := ages[b].count - 1;
end;

procedure ListDropPort(r : Req);
var found : boolean;
    p     : ListPos;
begin
  for b : Bank do
    found := false;
    for i : ListPos do
      if !found & i < ages[b].count then
        if ages[b].entry[i].kind = SRC_PORT & ages[b].entry[i].req = r then
          found := true;
          p := i;
        end;
      end;
    end;
    if found then
      ListRemove(b, p);
    end;
  end;
end;

procedure ListAppendApb(b : Bank);
begin
  assert ages[b].count <= 2 * REQ_COUNT "age list overflow";
  ages[b].entry[ages[b].count].kind := SRC_APB;
  ages[b].count := ages[b].count + 1;
end;

-- ghost queue
procedure GhostAppend(b : Bank; r : Req; t : Ticket);
begin
  assert ghost[b].count < REQ_COUNT "ghost queue overflow";
  ghost[b].entry[ghost[b].count].who := r;
  ghost[b].entry[ghost[b].count].canceled := false;
  ghost[b].entry[ghost[b].count].ticket := t;
  ghost[b].count := ghost[b].count + 1;
end;

procedure GhostPop(b : Bank);
begin
  for i : Position do
    if i + 1 < ghost[b].count then
      ghost[b].entry[i] := ghost[b].entry[i + 1];
    end;
  end;
  undefine ghost[b].entry[ghost[b].count - 1];
  ghost[b].count := ghost[b].count - 1;
end;

procedure GhostCancel(b : Bank; r : Req);
var found : boolean;
begin
  found := false;
  for i : Position do
    if i < ghost[b].count then
      if ghost[b].entry[i].who = r & !ghost[b].entry[i].canceled then
        assert !found "two live tickets of one requester";
        ghost[b].entry[i].canceled := true;
        found := true;
      end;
    end;
  end;
  assert found "canceled a ticket that was never issued";
end;

-- oldest completion of requester r for bank b
function CompletionSlot(r : Req; b : Bank) : Fill;
begin
  for s : Slot do
    if s < release_q[r].fill then
      if release_q[r].entry[s].state = Q_DONE & release_q[r].entry[s].lock = b then
        return s;
      end;
    end;
  end;
  return QUEUE_DEPTH;
end;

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

-- supervisor window, one count per serving step or per hand-off
procedure WindowCount(b : Bank);
begin
  if !isundefined(apb.lock) then
    if apb.lock = b then
      if SUPERVISOR_WINDOW & !apb.written & apb.since = TICKET_MOD - 1 then
        -- too late to act on this inspect
        undefine apb;
      elsif apb.since < TICKET_MOD then
        apb.since := apb.since + 1;
      end;
    end;
  end;
end;

function QueueFull(r : Req) : boolean;
begin
  if RESERVE_AT_ACCEPT then
    return release_q[r].fill + release_q[r].reserved >= QUEUE_DEPTH;
  else
    return release_q[r].fill >= QUEUE_DEPTH;
  end;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

-- The outside event of the cycle is applied by the caller after Clock, so a
-- new port head or supervisor write is a candidate from the next cycle on.
procedure Clock(ack : boolean);
var old_wait    : WaitTable;
    old_record  : RecordTable;
    wait_write  : array [Req] of boolean;
    rec_write   : array [Req] of boolean;
    hit         : array [Req] of boolean;
    held        : array [Bank] of boolean;
    final_step  : array [Bank] of boolean;
    enqueue     : array [Req] of array [Bank] of boolean;
    unreserve   : array [Req] of Fill;
    overtaken   : array [Bank] of Req;
    completed   : array [Bank] of boolean;
    e           : Event;
    t           : Ticket;
    done        : boolean;
    r2          : Req;
    o           : Req;
    found       : boolean;
    s           : Fill;
    p           : ListPos;
    k           : Source;
    accept      : boolean;
begin
  -- start-of-cycle copies of the waiter table
  old_wait := wait_entry;
  old_record := canceled;
  for r : Req do
    wait_write[r] := false;
    rec_write[r] := false;
    hit[r] := false;
    unreserve[r] := 0;
    for b : Bank do
      enqueue[r][b] := false;
    end;
  end;

  -- broadcasts of the previous cycle's final loop step
  for b : Bank do
    if broadcast[b].valid then
      for r : Req do
        if core[r][b].state = B_WAIT then
          if core[r][b].ticket = broadcast[b].serving then
            Hold(r, b);
          end;
        elsif core[r][b].state = B_CANCELING then
          if core[r][b].ticket = broadcast[b].serving then
            core[r][b].state := B_CANCEL_GRANTED;
            core[r][b].revoked := false;
          end;
        end;
      end;
      broadcast[b].valid := false;
      undefine broadcast[b].serving;
    end;
  end;

  for b : Bank do
    held[b] := false;
    final_step[b] := false;
    undefine overtaken[b];

    -- --------------------------------------------------------------------
    -- execute stage (accepted last cycle)
    -- --------------------------------------------------------------------
    if !isundefined(stage[b].op) then
      e := stage[b];
      undefine stage[b];
      if e.op = OP_COMPLETION | e.op = OP_FORCE then
        held[b] := true;
      end;

      -- the slot is held until the end of the execute cycle
      if e.op = OP_RELEASE & RESERVE_AT_ACCEPT then
        unreserve[e.req] := unreserve[e.req] + 1;
      end;

      if (e.op = OP_TAKE | e.op = OP_RELEASE | e.op = OP_CANCEL) &
         reset_first[e.req] & RESET_DISCARDS_EXECUTE then
        -- discarded by the requester reset
      else
        switch e.op

        case OP_TAKE:
          if old_wait[e.req].state != W_FREE |
             (old_record[e.req].busy & old_record[e.req].lock = b) |
             (lock_table[b].state != FREE & lock_table[b].owner = e.req) then
            if !in_reset[e.req] then
              ClearCore(e.req, b);
            end;
          else
            t := lock_table[b].next;
            lock_table[b].next := (t + 1) % TICKET_MOD;
            assert lock_table[b].next != lock_table[b].serving "ticket wrapped onto serving";
            if lock_table[b].state = FREE then
              assert ghost[b].count = 0 "free lock with tickets outstanding";
              lock_table[b].state := HELD;
              lock_table[b].owner := e.req;
              if !in_reset[e.req] then
                Hold(e.req, b);
              end;
            else
              assert !wait_write[e.req] "two writes of one wait entry in a cycle";
              wait_write[e.req] := true;
              wait_entry[e.req].state := W_WAITING;
              wait_entry[e.req].lock := b;
              wait_entry[e.req].ticket := t;
              GhostAppend(b, e.req, t);
              if !in_reset[e.req] then
                core[e.req][b].state := B_WAIT;
                core[e.req][b].ticket := t;
              end;
            end;
          end;

        case OP_RELEASE:
          if lock_table[b].state = HELD & lock_table[b].owner = e.req then
            lock_table[b].state := RELEASING;
            enqueue[e.req][b] := true;
            if !in_reset[e.req] then
              if core[e.req][b].state = B_RELEASING then
                assert !core[e.req][b].revoked "late holder's release accepted";
              end;
              ClearCore(e.req, b);
            end;
          else
            if !in_reset[e.req] then
              if core[e.req][b].state = B_RELEASING then
                assert core[e.req][b].revoked "holder's release refused";
              end;
              ClearCore(e.req, b);
            end;
          end;

        case OP_CANCEL:
          if old_wait[e.req].state = W_WAITING & old_wait[e.req].lock = b then
            assert !wait_write[e.req] "two writes of one wait entry in a cycle";
            wait_write[e.req] := true;
            GhostCancel(b, e.req);
            if !old_record[e.req].busy then
              assert !rec_write[e.req] "two writes of one canceled record in a cycle";
              rec_write[e.req] := true;
              canceled[e.req].busy := true;
              canceled[e.req].lock := b;
              canceled[e.req].ticket := old_wait[e.req].ticket;
              undefine wait_entry[e.req];
              wait_entry[e.req].state := W_FREE;
            else
              wait_entry[e.req].state := W_CANCELED;
            end;
            if !in_reset[e.req] then
              assert core[e.req][b].state = B_CANCELING "cancel accepted after its grant";
              ClearCore(e.req, b);
            end;
          else
            if !in_reset[e.req] then
              assert core[e.req][b].state = B_CANCEL_GRANTED "cancel refused without a grant";
              -- a force-advance may have revoked the grant meanwhile
              core[e.req][b].state := B_HOLD;
              undefine core[e.req][b].ticket;
            end;
          end;

        case OP_COMPLETION:
          if lock_table[b].state = RELEASING & lock_table[b].owner = e.req &
             lock_table[b].serving = e.ticket then
            WindowCount(b);
            lock_table[b].serving := (lock_table[b].serving + 1) % TICKET_MOD;
            advance[b].active := true;
            advance[b].steps := 0;
          else
            -- retires with no effect
            assert !FORCE_REMOVES_RELEASE "stale release completion";
          end;

        case OP_FORCE:
          if lock_table[b].state != FREE & lock_table[b].serving = e.ticket then
            assert apb.since = 0 | (SUPERVISOR_WINDOW & apb.since = TICKET_MOD)
              "force-advance took a later hold than inspected";
            o := lock_table[b].owner;
            if lock_table[b].state = HELD then
              if core[o][b].state = B_HOLD | core[o][b].state = B_CANCEL_GRANTED |
                 core[o][b].state = B_RELEASING then
                core[o][b].revoked := true;
              end;
            elsif FORCE_REMOVES_RELEASE then
              overtaken[b] := o;
            end;
            undefine lock_table[b].owner;
            lock_table[b].serving := (lock_table[b].serving + 1) % TICKET_MOD;
            advance[b].active := true;
            advance[b].steps := 0;
          end;
          undefine apb;

        end;
      end;

    -- --------------------------------------------------------------------
    -- skip loop, one step per cycle
    -- --------------------------------------------------------------------
    elsif advance[b].active then
      assert advance[b].steps < SKIP_BOUND "skip loop past its bound";
      advance[b].steps := advance[b].steps + 1;
      t := lock_table[b].serving;
      done := false;
      if t = lock_table[b].next then
        assert ghost[b].count = 0 "lock freed with tickets outstanding";
        lock_table[b].state := FREE;
        undefine lock_table[b].owner;
        done := true;
      else
        assert ghost[b].count > 0 "serving passed a ticket never issued";
        assert ghost[b].entry[0].ticket = t "serving out of ticket order";
        found := false;
        for r : Req do
          if !found & old_wait[r].state = W_WAITING & old_wait[r].lock = b &
             old_wait[r].ticket = t then
            found := true;
            hit[r] := true;
            assert !wait_write[r] "two writes of one wait entry in a cycle";
            wait_write[r] := true;
            undefine wait_entry[r];
            wait_entry[r].state := W_FREE;
            assert ghost[b].entry[0].who = r "grant out of ticket order";
            if in_reset[r] then
              -- a waiter in reset is skipped
              if !ghost[b].entry[0].canceled then
                GhostCancel(b, r);
              end;
              GhostPop(b);
            else
              assert !ghost[b].entry[0].canceled "granted a canceled ticket";
              GhostPop(b);
              lock_table[b].state := HELD;
              lock_table[b].owner := r;
              done := true;
            end;
          end;
        end;
        if !found then
          for r : Req do
            if !found & old_record[r].busy & old_record[r].lock = b &
               old_record[r].ticket = t then
              found := true;
              assert !rec_write[r] "two writes of one canceled record in a cycle";
              rec_write[r] := true;
              undefine canceled[r];
              canceled[r].busy := false;
            end;
            if !found & old_wait[r].state = W_CANCELED & old_wait[r].lock = b &
               old_wait[r].ticket = t then
              found := true;
              hit[r] := true;
              assert !wait_write[r] "two writes of one wait entry in a cycle";
              wait_write[r] := true;
              undefine wait_entry[r];
              wait_entry[r].state := W_FREE;
            end;
          end;
          assert found "ticket lost: serving reached a ticket nobody holds";
          assert ghost[b].entry[0].canceled "skipped a ticket that was not canceled";
          GhostPop(b);
        end;
        if !done then
          if WINDOW_IN_STEPS then
            WindowCount(b);
          end;
          lock_table[b].serving := (t + 1) % TICKET_MOD;
        end;
      end;
      if done then
        advance[b].active := false;
        undefine advance[b].steps;
        broadcast[b].valid := true;
        broadcast[b].serving := lock_table[b].serving;
        final_step[b] := true;
      else
        held[b] := true;
      end;
    end;
  end;

  -- ------------------------------------------------------------------------
  -- requester resets write the waiter table directly
  -- ------------------------------------------------------------------------
  for r : Req do
    if reset_first[r] & old_wait[r].state = W_WAITING &
       !(hit[r] & LOOKUP_BEFORE_RESET) then
        assert !wait_write[r] "two writes of one wait entry in a cycle";
        wait_write[r] := true;
        GhostCancel(old_wait[r].lock, r);
        if !old_record[r].busy then
          assert !rec_write[r] "two writes of one canceled record in a cycle";
          rec_write[r] := true;
          canceled[r].busy := true;
          canceled[r].lock := old_wait[r].lock;
          canceled[r].ticket := old_wait[r].ticket;
          undefine wait_entry[r];
          wait_entry[r].state := W_FREE;
        else
          wait_entry[r].state := W_CANCELED;
        end;
    end;
    reset_first[r] := false;
  end;

  -- ------------------------------------------------------------------------
  -- drain handshake
  -- ------------------------------------------------------------------------
  for b : Bank do
    completed[b] := false;
  end;
  for r : Req do
    if ack & ack_from = r then
      assert drain_req[r] "acknowledgment while the request is low";
      for i : Slot do
        if i < release_q[r].fill then
          if release_q[r].entry[i].state = Q_COVERED then
            release_q[r].entry[i].state := Q_DONE;
          end;
        end;
      end;
      drain_req[r] := false;
    elsif !drain_req[r] &
          exists i : Slot do
            i < release_q[r].fill & release_q[r].entry[i].state = Q_NEW
          end then
      -- the rise covers what is in the queue in this cycle
      drain_req[r] := true;
      for i : Slot do
        if i < release_q[r].fill then
          if release_q[r].entry[i].state = Q_NEW then
            release_q[r].entry[i].state := Q_COVERED;
          end;
        end;
      end;
    end;
  end;

  -- ------------------------------------------------------------------------
  -- acceptance, oldest eligible candidate per bank
  -- ------------------------------------------------------------------------
  for b : Bank do
    if !held[b] then
      accept := false;
      for i : ListPos do
        if !accept & i < ages[b].count then
          k := ages[b].entry[i];
          switch k.kind
          case SRC_PORT:
            if !in_reset[k.req] &
               !(port[k.req].op = OP_RELEASE & QueueFull(k.req)) then
              accept := true;
              p := i;
              stage[b].op := port[k.req].op;
              stage[b].req := k.req;
              if port[k.req].op = OP_RELEASE & RESERVE_AT_ACCEPT then
                release_q[k.req].reserved := release_q[k.req].reserved + 1;
              end;
              undefine port[k.req];
            end;
          case SRC_COMPLETION:
            s := CompletionSlot(k.req, b);
            assert s < QUEUE_DEPTH "completion candidate without an entry";
            accept := true;
            p := i;
            stage[b].op := OP_COMPLETION;
            stage[b].req := k.req;
            stage[b].ticket := release_q[k.req].entry[s].ticket;
            QueueRemove(k.req, s);
            -- the next completion of this requester for the bank is offered
            if CompletionSlot(k.req, b) < QUEUE_DEPTH then
              completed[b] := true;
            end;
          case SRC_APB:
            accept := true;
            p := i;
            stage[b].op := OP_FORCE;
            stage[b].ticket := apb.value;
          end;
        end;
      end;
      if accept then
        ListRemove(b, p);
      end;
    end;
  end;

  -- ------------------------------------------------------------------------
  -- end of cycle: queue writes and new completion candidates
  -- ------------------------------------------------------------------------
  for b : Bank do
    if !isundefined(overtaken[b]) then
      o := overtaken[b];
      s := QUEUE_DEPTH;
      for i : Slot do
        if i < release_q[o].fill then
          if release_q[o].entry[i].lock = b then
            assert s = QUEUE_DEPTH "two queued releases of one lock";
            s := i;
          end;
        end;
      end;
      assert s < QUEUE_DEPTH "releasing lock without a queued release";
      QueueRemove(o, s);
    end;
  end;
  for r : Req do
    release_q[r].reserved := release_q[r].reserved - unreserve[r];
    for b : Bank do
      if enqueue[r][b] then
        assert release_q[r].fill < QUEUE_DEPTH "release queue overflow";
        release_q[r].entry[release_q[r].fill].state := Q_NEW;
        release_q[r].entry[release_q[r].fill].lock := b;
        release_q[r].entry[release_q[r].fill].ticket := lock_table[b].serving;
        release_q[r].fill := release_q[r].fill + 1;
      end;
    end;
  end;
  if ack then
    for b : Bank do
      if CompletionSlot(ack_from, b) < QUEUE_DEPTH then
        found := false;
        for i : ListPos do
          if i < ages[b].count then
            if ages[b].entry[i].kind = SRC_COMPLETION & ages[b].entry[i].req = ack_from then
              found := true;
            end;
          end;
        end;
        if !found then
          ListAppend(b, SRC_COMPLETION, ack_from);
        end;
      end;
    end;
  end;
  for b : Bank do
    if !isundefined(overtaken[b]) then
      if CompletionSlot(overtaken[b], b) = QUEUE_DEPTH then
        found := false;
        for i : ListPos do
          if i < ages[b].count then
            if ages[b].entry[i].kind = SRC_COMPLETION &
               ages[b].entry[i].req = overtaken[b] then
              found := true;
              p := i;
            end;
          end;
        end;
        if found then
          ListRemove(b, p);
        end;
      end;
    end;
    assert !completed[b] "second completion of one requester for one bank";
  end;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  for b : Bank do
    lock_table[b].state := FREE;
    lock_table[b].next := 0;
    lock_table[b].serving := 0;
    undefine lock_table[b].owner;
    ages[b].count := 0;
    undefine ages[b].entry;
    undefine stage[b];
    advance[b].active := false;
    undefine advance[b].steps;
    broadcast[b].valid := false;
    undefine broadcast[b].serving;
    ghost[b].count := 0;
    undefine ghost[b].entry;
  end;
  for r : Req do
    undefine wait_entry[r];
    wait_entry[r].state := W_FREE;
    undefine canceled[r];
    canceled[r].busy := false;
    release_q[r].fill := 0;
    release_q[r].reserved := 0;
    undefine release_q[r].entry;
    drain_req[r] := false;
    in_reset[r] := false;
    reset_first[r] := false;
    undefine port[r];
    for b : Bank do
      ClearCore(r, b);
    end;
  end;
  undefine apb;
  undefine ack_from;
end;

-- ============================================================================
-- Cycles, each with at most one outside event
-- ============================================================================

rule "idle cycle"
  true
==>
begin
  Clock(false);
end;

ruleset r : Req; b : Bank do

  -- A request is issued at the end of its cycle, so it can follow a head
  -- that the bank accepts in the same cycle.
  rule "take request"
    !in_reset[r] & !Waiting(r) & core[r][b].state = B_NONE
  ==>
  begin
    Clock(false);
    if isundefined(port[r].op) & !Waiting(r) & core[r][b].state = B_NONE then
      port[r].op := OP_TAKE;
      port[r].lock := b;
      ListAppend(b, SRC_PORT, r);
      core[r][b].state := B_TAKING;
    end;
  end;

  rule "cancel request"
    !in_reset[r] & core[r][b].state = B_WAIT
  ==>
  begin
    Clock(false);
    -- a broadcast in this cycle may have granted it
    if isundefined(port[r].op) & core[r][b].state = B_WAIT then
      port[r].op := OP_CANCEL;
      port[r].lock := b;
      ListAppend(b, SRC_PORT, r);
      core[r][b].state := B_CANCELING;
    end;
  end;

  rule "release request"
    !in_reset[r] & core[r][b].state = B_HOLD
  ==>
  begin
    Clock(false);
    if isundefined(port[r].op) & core[r][b].state = B_HOLD then
      port[r].op := OP_RELEASE;
      port[r].lock := b;
      ListAppend(b, SRC_PORT, r);
      core[r][b].state := B_RELEASING;
    end;
  end;

  -- double or stray release, refused unless it finds an orphaned lock
  rule "stray release request"
    !in_reset[r] & !Active(r)
  ==>
  begin
    Clock(false);
    if isundefined(port[r].op) & !Active(r) then
      port[r].op := OP_RELEASE;
      port[r].lock := b;
      ListAppend(b, SRC_PORT, r);
      core[r][b].state := B_STRAY;
    end;
  end;

end;

ruleset r : Req do

  rule "requester reset asserted"
    WITH_RESET & !in_reset[r]
  ==>
  begin
    in_reset[r] := true;
    reset_first[r] := true;
    -- the port queue empties and the core forgets its locks
    if !isundefined(port[r].op) then
      ListDropPort(r);
      undefine port[r];
    end;
    for b : Bank do
      ClearCore(r, b);
    end;
    Clock(false);
  end;

  -- the cycle of the release is the first out of reset
  rule "requester reset released"
    in_reset[r]
  ==>
  begin
    in_reset[r] := false;
    Clock(false);
  end;

  rule "drain acknowledgment"
    drain_req[r]
  ==>
  begin
    ack_from := r;
    Clock(true);
    undefine ack_from;
  end;

end;

ruleset b : Bank do

  -- reads the table between cycles, so it takes no cycle of its own
  rule "supervisor inspects"
    WITH_SUPERVISOR & !INSPECT_AT_WRITE & isundefined(apb.lock) &
    lock_table[b].state != FREE & !advance[b].active
  ==>
  begin
    apb.lock := b;
    apb.value := lock_table[b].serving;
    apb.since := 0;
    apb.written := false;
  end;

  rule "supervisor writes force-advance"
    WITH_SUPERVISOR &
    (isundefined(apb.lock) ->
      (INSPECT_AT_WRITE & lock_table[b].state != FREE & !advance[b].active)) &
    (!isundefined(apb.lock) -> (apb.lock = b & !apb.written))
  ==>
  begin
    if isundefined(apb.lock) then
      apb.lock := b;
      apb.value := lock_table[b].serving;
      apb.since := 0;
      apb.written := false;
    end;
    Clock(false);
    if !isundefined(apb.lock) then
      apb.written := true;
      ListAppendApb(b);
    end;
  end;

end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "one holder per lock, and it owns the lock"
  forall b : Bank do
    forall r : Req do
      Holding(r, b) -> (lock_table[b].state = HELD & lock_table[b].owner = r)
    end
  end;

invariant "a waiting ticket is known to its core"
  forall r : Req do
    (!in_reset[r] & wait_entry[r].state = W_WAITING) ->
      ((core[r][wait_entry[r].lock].state = B_WAIT |
        core[r][wait_entry[r].lock].state = B_CANCELING) &
       core[r][wait_entry[r].lock].ticket = wait_entry[r].ticket)
  end;

-- in the loop, serving already names the ticket under lookup
function Base(b : Bank) : Ticket;
begin
  if advance[b].active then
    return lock_table[b].serving;
  else
    return (lock_table[b].serving + 1) % TICKET_MOD;
  end;
end;

invariant "free exactly when serving equals next"
  forall b : Bank do
    (!advance[b].active ->
      ((lock_table[b].state = FREE) = (lock_table[b].serving = lock_table[b].next) &
       (lock_table[b].state = FREE) = isundefined(lock_table[b].owner))) &
    (lock_table[b].state != FREE ->
      lock_table[b].next = (Base(b) + ghost[b].count) % TICKET_MOD)
  end;

invariant "every outstanding ticket is held once, in order"
  forall b : Bank do
    forall i : Position do
      i < ghost[b].count ->
        (ghost[b].entry[i].ticket = (Base(b) + i) % TICKET_MOD &
         (ghost[b].entry[i].canceled ->
          ((canceled[ghost[b].entry[i].who].busy &
            canceled[ghost[b].entry[i].who].lock = b &
            canceled[ghost[b].entry[i].who].ticket = ghost[b].entry[i].ticket) !=
           (wait_entry[ghost[b].entry[i].who].state != W_FREE &
            wait_entry[ghost[b].entry[i].who].lock = b &
            wait_entry[ghost[b].entry[i].who].ticket = ghost[b].entry[i].ticket))) &
         (!ghost[b].entry[i].canceled ->
          (wait_entry[ghost[b].entry[i].who].state = W_WAITING &
           wait_entry[ghost[b].entry[i].who].lock = b &
           wait_entry[ghost[b].entry[i].who].ticket = ghost[b].entry[i].ticket)))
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

liveness "every lock frees"
  forall b : Bank do lock_table[b].state = FREE end;

liveness "every release queue empties"
  forall r : Req do release_q[r].fill = 0 end;

cover "skip chain of two"
  REQ_COUNT < 3 | exists b : Bank do
    advance[b].active & ghost[b].count >= 2 &
    ghost[b].entry[0].canceled & ghost[b].entry[1].canceled
  end;

cover "release passed over at a full queue"
  exists r : Req do
    !isundefined(port[r].op) & port[r].op = OP_RELEASE & QueueFull(r) &
    exists b : Bank do ages[b].count >= 2 end
  end;

cover "cancel meets grant"
  exists r : Req do exists b : Bank do core[r][b].state = B_CANCEL_GRANTED end end;

cover "waiter in reset skipped"
  !WITH_RESET | exists b : Bank do
    advance[b].active & ghost[b].count > 0 & in_reset[ghost[b].entry[0].who]
  end;

cover "three candidates in one bank"
  exists b : Bank do ages[b].count >= 3 end;

-- force-advance about to execute on a RELEASING lock whose drain is under way
cover "force-advance meets a covered release"
  !WITH_SUPERVISOR | exists b : Bank do exists r : Req do exists i : Slot do
    !isundefined(stage[b].op) & stage[b].op = OP_FORCE &
    lock_table[b].state = RELEASING & lock_table[b].owner = r &
    lock_table[b].serving = stage[b].ticket &
    i < release_q[r].fill & release_q[r].entry[i].lock = b &
    release_q[r].entry[i].state != Q_NEW
  end end end;

cover "force-advance overtakes an offered completion"
  !WITH_SUPERVISOR | exists b : Bank do exists r : Req do exists i : Slot do
    !isundefined(stage[b].op) & stage[b].op = OP_FORCE &
    lock_table[b].state = RELEASING & lock_table[b].owner = r &
    lock_table[b].serving = stage[b].ticket &
    i < release_q[r].fill & release_q[r].entry[i].lock = b &
    release_q[r].entry[i].state = Q_DONE
  end end end;

cover "force-advance executes late in its window"
  !WITH_SUPERVISOR | INSPECT_AT_WRITE |
  exists b : Bank do
    !isundefined(stage[b].op) & stage[b].op = OP_FORCE & apb.since = TICKET_MOD - 1
  end;
