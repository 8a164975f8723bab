-- ============================================================================
-- l2_messages.m : shared L2 coherence protocol, message level
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and rule options
-- ----------------------------------------------------------------------------

const
  CORE_COUNT   : 2;
  PORT_COUNT   : 3;      -- ports from CORE_COUNT up are accelerators
  ADDR_COUNT   : 2;      -- both map to the one set of one way
  VALUE_COUNT  : 2;
  TRACKERS     : 2;
  PARK_ENTRIES : 2;
  WB_BUFFERS   : 1;
  IN_FLIGHT    : 2;      -- requests in flight over all ports
  CHECK_ANSWERS : true;  -- false leaves the deadlock check alone
  TAGS         : 1;      -- outstanding requests of the accelerator
  CORE_TAGS    : 1;      -- outstanding requests of a core

  -- Parts of the protocol in this run
  WITH_CORE_ATOMICS  : true;
  WITH_ACCEL_ATOMICS : true;
  WITH_ACCEL_READ   : false;

  -- A fill that meets a line written while pending is not installed (false:
  -- the fill makes the line valid, as first written).
  PENDING_WRITE_DROPS_FILL : true;

type
  Port      : 0..PORT_COUNT-1;
  Core      : 0..CORE_COUNT-1;
  Addr      : scalarset(ADDR_COUNT);
  Value     : scalarset(VALUE_COUNT);
  Tag       : 0..TAGS-1;
  TagCount  : 0..TAGS;
  TrackerId : 0..TRACKERS-1;
  EntryId   : 0..PARK_ENTRIES-1;
  EntryFill : 0..PARK_ENTRIES;
  Slot      : 0..TAGS;               -- responses plus the invalidation slot
  SlotFill  : 0..TAGS+1;

  -- requests
  Opcode : enum { OP_READ_LINE, OP_READ, OP_WRITE, OP_ATOMIC };
  Request : record
    op    : Opcode;
    tag   : Tag;
    addr  : Addr;
    value : Value;                   -- written value, undefined for reads
    keep  : boolean;
  end;
  RequestQueue : record
    count : TagCount;
    entry : array [Tag] of Request;
  end;

  -- response channel, in order, invalidations included
  MessageKind : enum { M_DATA, M_ACK, M_ATOMIC, M_INV };
  Message : record
    kind  : MessageKind;
    tag   : Tag;
    addr  : Addr;
    value : Value;
  end;
  ResponseQueue : record
    count : SlotFill;
    entry : array [Slot] of Message;
  end;

  -- L1 line of a core
  LineState : enum { L1_INVALID, L1_VALID, L1_PENDING };
  L1Line : record
    state   : LineState;
    value   : Value;
    written : boolean;               -- written while pending
  end;

  -- directory and data of the one way
  Way : record
    valid    : boolean;
    reserved : boolean;              -- by a fill tracker
    addr     : Addr;
    dirty    : boolean;
    sharers  : array [Core] of boolean;
    data     : Value;
  end;

  -- line trackers
  TrackerKind : enum { T_FREE, T_FILL, T_INV, T_EVICT };
  InvState    : enum { I_NONE, I_WAIT, I_SENT };
  WbState     : enum { WB_NONE, WB_WRITE, WB_RESPONSE };
  Tracker : record
    kind : TrackerKind;
    addr : Addr;
    inv  : array [Core] of InvState;
    wb   : WbState;
    data : Value;                    -- write-back data
  end;

  -- park buffer, oldest first
  WaitKind : enum { W_TRACKER, W_FREE_TRACKERS, W_CHAIN };
  ParkEntry : record
    port    : Port;
    req     : Request;
    wait    : WaitKind;
    tracker : TrackerId;
    ready   : boolean;
  end;
  ParkBuffer : record
    count : EntryFill;
    entry : array [EntryId] of ParkEntry;
  end;

  -- ghost record of each tag
  GhostState : enum { G_FREE, G_ISSUED, G_PERFORMED };
  GhostTag : record
    state  : GhostState;
    op     : Opcode;
    addr   : Addr;
    behind : array [Tag] of boolean; -- older request of the port on the line
  end;

var
  request_q  : array [Port] of RequestQueue;
  response_q : array [Port] of ResponseQueue;
  l1         : array [Core] of array [Addr] of L1Line;

  way        : Way;
  tracker    : array [TrackerId] of Tracker;
  park       : ParkBuffer;
  memory     : array [Addr] of Value;

  performed  : array [Addr] of Value;
  ghost      : array [Port] of array [Tag] of GhostTag;
  own_count  : array [Core] of array [Addr] of TagCount;
  own_last   : array [Core] of array [Addr] of Value;

-- ============================================================================
-- Helpers
-- ============================================================================

function IsCore(p : Port) : boolean;
begin
  return p < CORE_COUNT;
end;

function InFlight() : 0..PORT_COUNT*TAGS;
var n : 0..PORT_COUNT*TAGS;
begin
  n := 0;
  for p : Port do
    for t : Tag do
      if ghost[p][t].state != G_FREE then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function FreeTag(p : Port) : boolean;
begin
  return InFlight() < IN_FLIGHT & exists t : Tag do
    ghost[p][t].state = G_FREE & (!IsCore(p) | t < CORE_TAGS)
  end;
end;

function FreeTrackers() : 0..TRACKERS;
var n : 0..TRACKERS;
begin
  n := 0;
  for t : TrackerId do
    if tracker[t].kind = T_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function WbInUse() : 0..TRACKERS;
var n : 0..TRACKERS;
begin
  n := 0;
  for t : TrackerId do
    if tracker[t].kind = T_EVICT & tracker[t].wb != WB_NONE then
      n := n + 1;
    end;
  end;
  return n;
end;

function HeldBy(a : Addr; t : TrackerId) : boolean;
begin
  return tracker[t].kind != T_FREE & tracker[t].addr = a;
end;

function Held(a : Addr) : boolean;
begin
  return exists t : TrackerId do HeldBy(a, t) end;
end;

function InvInQueue(p : Port) : boolean;
begin
  return exists s : Slot do
    s < response_q[p].count & response_q[p].entry[s].kind = M_INV
  end;
end;

-- a chained entry is ready once no older entry of its line is left
function Ready(i : EntryId) : boolean;
begin
  if i >= park.count then
    return false;
  end;
  if park.entry[i].wait = W_CHAIN then
    return !exists j : EntryId do
      j < i & park.entry[j].req.addr = park.entry[i].req.addr
    end;
  end;
  return park.entry[i].ready;
end;

function AnyReady() : boolean;
begin
  return exists i : EntryId do Ready(i) end;
end;

procedure Respond(p : Port; kind : MessageKind; r : Request; v : Value);
var n : SlotFill;
begin
  n := response_q[p].count;
  assert n < TAGS + 1 "response queue overflow";
  response_q[p].entry[n].kind := kind;
  response_q[p].entry[n].tag := r.tag;
  response_q[p].entry[n].addr := r.addr;
  if kind = M_ACK then
    undefine response_q[p].entry[n].value;
  else
    response_q[p].entry[n].value := v;
  end;
  response_q[p].count := n + 1;
end;

procedure PopResponse(p : Port);
begin
  for s : Slot do
    if s + 1 < response_q[p].count then
      response_q[p].entry[s] := response_q[p].entry[s + 1];
    end;
  end;
  undefine response_q[p].entry[response_q[p].count - 1];
  response_q[p].count := response_q[p].count - 1;
end;

procedure PopRequest(p : Port);
begin
  for t : Tag do
    if t + 1 < request_q[p].count then
      request_q[p].entry[t] := request_q[p].entry[t + 1];
    end;
  end;
  undefine request_q[p].entry[request_q[p].count - 1];
  request_q[p].count := request_q[p].count - 1;
end;

procedure Issue(p : Port; op : Opcode; a : Addr; v : Value; keep : boolean);
var t : Tag;
    n : TagCount;
begin
  -- lowest free tag
  t := 0;
  while ghost[p][t].state != G_FREE do
    t := t + 1;
  end;
  ghost[p][t].state := G_ISSUED;
  ghost[p][t].op := op;
  ghost[p][t].addr := a;
  for u : Tag do
    ghost[p][t].behind[u] := u != t & ghost[p][u].state = G_ISSUED &
                             ghost[p][u].addr = a;
  end;

  n := request_q[p].count;
  request_q[p].entry[n].op := op;
  request_q[p].entry[n].tag := t;
  request_q[p].entry[n].addr := a;
  if op = OP_WRITE | op = OP_ATOMIC then
    request_q[p].entry[n].value := v;
  else
    undefine request_q[p].entry[n].value;
  end;
  request_q[p].entry[n].keep := keep;
  request_q[p].count := n + 1;

  if IsCore(p) & op = OP_WRITE then
    own_count[p][a] := own_count[p][a] + 1;
    own_last[p][a] := v;
  end;
end;

-- per-port order on a line and performed once
procedure Performed(p : Port; r : Request);
begin
  assert ghost[p][r.tag].state = G_ISSUED "request performed twice";
  assert !exists u : Tag do ghost[p][r.tag].behind[u] end
    "request performed ahead of an older one of its port on the line";
  ghost[p][r.tag].state := G_PERFORMED;
  for u : Tag do
    ghost[p][u].behind[r.tag] := false;
  end;
  if IsCore(p) & r.op = OP_WRITE then
    own_count[p][r.addr] := own_count[p][r.addr] - 1;
    if own_count[p][r.addr] = 0 then
      undefine own_last[p][r.addr];
    end;
  end;
end;

procedure ClearWay();
begin
  way.valid := false;
  undefine way.addr;
  undefine way.dirty;
  undefine way.sharers;
  undefine way.data;
end;

procedure RemoveEntry(i : EntryId);
begin
  for j : EntryId do
    if j >= i & j + 1 < park.count then
      park.entry[j] := park.entry[j + 1];
    end;
  end;
  undefine park.entry[park.count - 1];
  park.count := park.count - 1;
end;

-- tracker end wakes its own entries and those waiting for any tracker
procedure EndTracker(t : TrackerId);
begin
  undefine tracker[t];
  tracker[t].kind := T_FREE;
  for i : EntryId do
    if i < park.count then
      if park.entry[i].wait = W_FREE_TRACKERS |
         (park.entry[i].wait = W_TRACKER & park.entry[i].tracker = t) then
        park.entry[i].ready := true;
      end;
    end;
  end;
end;

procedure CheckDone(t : TrackerId);
begin
  if (tracker[t].kind = T_INV | tracker[t].kind = T_EVICT) &
     (forall c : Core do tracker[t].inv[c] = I_NONE end) &
     (tracker[t].kind = T_INV | tracker[t].wb = WB_NONE) then
    EndTracker(t);
  end;
end;

function TakeTracker(kind : TrackerKind; a : Addr) : TrackerId;
var t : TrackerId;
begin
  t := 0;
  while tracker[t].kind != T_FREE do
    t := t + 1;
  end;
  tracker[t].kind := kind;
  tracker[t].addr := a;
  for c : Core do
    tracker[t].inv[c] := I_NONE;
  end;
  tracker[t].wb := WB_NONE;
  undefine tracker[t].data;
  return t;
end;

-- ============================================================================
-- Decision
-- ============================================================================

-- Outcome of one decision: served, or parked with the wait recorded in
-- park_wait and park_tracker.
var
  park_wait    : WaitKind;
  park_tracker : TrackerId;

-- returns true when the request was served
function Decide(p : Port; r : Request; older : EntryFill) : boolean;
var a      : Addr;
    t      : TrackerId;
    f      : TrackerId;
    others : boolean;
    need   : 0..2;
    old    : Value;
begin
  a := r.addr;
  undefine park_tracker;

  -- parked entries of the line
  for i : EntryId do
    if i < older & park.entry[i].req.addr = a then
      park_wait := W_CHAIN;
      return false;
    end;
  end;

  -- working tracker on the line
  for u : TrackerId do
    if HeldBy(a, u) then
      park_wait := W_TRACKER;
      park_tracker := u;
      return false;
    end;
  end;

  if way.valid & way.addr = a then
    -- hit
    assert way.data = performed[a] "L2 copy differs from the performed value";
    switch r.op
    case OP_READ_LINE:
      Performed(p, r);
      way.sharers[p] := true;
      Respond(p, M_DATA, r, way.data);
      return true;

    case OP_READ:
      Performed(p, r);
      Respond(p, M_DATA, r, way.data);
      return true;

    else
      others := exists c : Core do
        way.sharers[c] & !(r.op = OP_WRITE & r.keep & IsCore(p) & c = p)
      end;
      if others then
        if FreeTrackers() = 0 then
          park_wait := W_FREE_TRACKERS;
          return false;
        end;
        t := TakeTracker(T_INV, a);
        for c : Core do
          if way.sharers[c] &
             !(r.op = OP_WRITE & r.keep & IsCore(p) & c = p) then
            tracker[t].inv[c] := I_WAIT;
            way.sharers[c] := false;
          end;
        end;
        park_wait := W_TRACKER;
        park_tracker := t;
        return false;
      end;

      Performed(p, r);
      old := way.data;
      way.data := r.value;
      way.dirty := true;
      performed[a] := r.value;
      for c : Core do
        if !(r.op = OP_WRITE & r.keep & IsCore(p) & c = p) then
          way.sharers[c] := false;
        end;
      end;
      if r.op = OP_WRITE then
        Respond(p, M_ACK, r, old);
      else
        Respond(p, M_ATOMIC, r, old);
      end;
      return true;
    end;
  end;

  -- miss
  if way.reserved | (way.valid & Held(way.addr)) then
    park_wait := W_FREE_TRACKERS;
    return false;
  end;
  need := way.valid ? 2 : 1;
  if FreeTrackers() < need | (way.valid & way.dirty & WbInUse() >= WB_BUFFERS) then
    park_wait := W_FREE_TRACKERS;
    return false;
  end;

  f := TakeTracker(T_FILL, a);
  if way.valid then
    -- a clean victim with no sharers ends its tracker at once
    if way.dirty | exists c : Core do way.sharers[c] end then
      t := TakeTracker(T_EVICT, way.addr);
      for c : Core do
        if way.sharers[c] then
          tracker[t].inv[c] := I_WAIT;
        end;
      end;
      if way.dirty then
        tracker[t].wb := WB_WRITE;
        tracker[t].data := way.data;
      end;
    end;
  end;
  ClearWay();
  way.reserved := true;
  park_wait := W_TRACKER;
  park_tracker := f;
  return false;
end;

procedure Park(i : EntryId);
begin
  park.entry[i].wait := park_wait;
  if park_wait = W_TRACKER then
    park.entry[i].tracker := park_tracker;
  else
    undefine park.entry[i].tracker;
  end;
  park.entry[i].ready := false;
  undefine park_wait;
  undefine park_tracker;
end;

-- ============================================================================
-- Start state
-- ============================================================================

ruleset v : Value do
  startstate "block reset"
  begin
    for p : Port do
      request_q[p].count := 0;
      undefine request_q[p].entry;
      response_q[p].count := 0;
      undefine response_q[p].entry;
      for t : Tag do
        undefine ghost[p][t];
        ghost[p][t].state := G_FREE;
      end;
    end;
    for c : Core do
      for a : Addr do
        undefine l1[c][a];
        l1[c][a].state := L1_INVALID;
        own_count[c][a] := 0;
        undefine own_last[c][a];
      end;
    end;
    ClearWay();
    way.reserved := false;
    for t : TrackerId do
      undefine tracker[t];
      tracker[t].kind := T_FREE;
    end;
    park.count := 0;
    undefine park.entry;
    for a : Addr do
      memory[a] := v;
      performed[a] := v;
    end;
    undefine park_wait;
    undefine park_tracker;
  end;
end;

-- ============================================================================
-- Cores and accelerator
-- ============================================================================

ruleset c : Core; a : Addr do

  rule "core read miss"
    l1[c][a].state = L1_INVALID & FreeTag(c)
  ==>
  begin
    Issue(c, OP_READ_LINE, a, performed[a], false);
    l1[c][a].state := L1_PENDING;
    l1[c][a].written := false;
  end;

  rule "silent eviction"
    l1[c][a].state = L1_VALID
  ==>
  begin
    undefine l1[c][a];
    l1[c][a].state := L1_INVALID;
  end;

end;

ruleset c : Core; a : Addr; v : Value do

  -- writes only ever store a value new to the line
  rule "core write"
    FreeTag(c) & v != performed[a] & (own_count[c][a] = 0 | v != own_last[c][a])
  ==>
  begin
    if l1[c][a].state = L1_VALID then
      l1[c][a].value := v;
      Issue(c, OP_WRITE, a, v, true);
    else
      if l1[c][a].state = L1_PENDING then
        l1[c][a].written := true;
      end;
      Issue(c, OP_WRITE, a, v, false);
    end;
  end;

  rule "core atomic"
    WITH_CORE_ATOMICS & FreeTag(c) & v != performed[a]
  ==>
  begin
    Issue(c, OP_ATOMIC, a, v, false);
  end;

end;

ruleset p : Port; a : Addr do

  rule "accelerator read"
    WITH_ACCEL_READ & !IsCore(p) & FreeTag(p)
  ==>
  begin
    Issue(p, OP_READ, a, performed[a], false);
  end;

end;

ruleset p : Port; a : Addr; v : Value do

  rule "accelerator write"
    !IsCore(p) & FreeTag(p) & v != performed[a]
  ==>
  begin
    Issue(p, OP_WRITE, a, v, false);
  end;

  rule "accelerator atomic"
    WITH_ACCEL_ATOMICS & !IsCore(p) & FreeTag(p) & v != performed[a]
  ==>
  begin
    Issue(p, OP_ATOMIC, a, v, false);
  end;

end;

-- ============================================================================
-- Response channels
-- ============================================================================

ruleset p : Port do

  rule "response accepted"
    response_q[p].count > 0
  ==>
  var m     : Message;
      found : boolean;
  begin
    m := response_q[p].entry[0];
    PopResponse(p);

    if m.kind = M_INV then
      assert IsCore(p) "invalidation to an accelerator";
      -- a pending line ignores it, its fill is newer
      if l1[p][m.addr].state = L1_VALID then
        undefine l1[p][m.addr];
        l1[p][m.addr].state := L1_INVALID;
      end;
      found := false;
      for t : TrackerId do
        if !found & HeldBy(m.addr, t) & tracker[t].inv[p] = I_SENT then
          tracker[t].inv[p] := I_NONE;
          found := true;
          CheckDone(t);
        end;
      end;
      assert found "invalidation that no tracker waits for";
    else
      assert ghost[p][m.tag].state = G_PERFORMED "response to no performed request";
      assert ghost[p][m.tag].addr = m.addr "response for another line";
      switch m.kind
      case M_DATA:
        assert ghost[p][m.tag].op = OP_READ_LINE | ghost[p][m.tag].op = OP_READ
          "data for a write";
        if ghost[p][m.tag].op = OP_READ_LINE then
          assert l1[p][m.addr].state = L1_PENDING "fill for a line that is not pending";
          if l1[p][m.addr].written & PENDING_WRITE_DROPS_FILL then
            undefine l1[p][m.addr];
            l1[p][m.addr].state := L1_INVALID;
          else
            l1[p][m.addr].state := L1_VALID;
            l1[p][m.addr].value := m.value;
            undefine l1[p][m.addr].written;
          end;
        end;
      case M_ACK:
        assert ghost[p][m.tag].op = OP_WRITE "acknowledgment for another opcode";
      case M_ATOMIC:
        assert ghost[p][m.tag].op = OP_ATOMIC "old value for another opcode";
      end;
      undefine ghost[p][m.tag];
      ghost[p][m.tag].state := G_FREE;
    end;
  end;

end;

-- ============================================================================
-- Bank
-- ============================================================================

ruleset p : Port do

  -- re-admissions and park credit come first
  rule "new request admitted"
    request_q[p].count > 0 & !AnyReady() & park.count < PARK_ENTRIES
  ==>
  var r : Request;
  begin
    r := request_q[p].entry[0];
    PopRequest(p);
    if !Decide(p, r, park.count) then
      park.entry[park.count].port := p;
      park.entry[park.count].req := r;
      park.count := park.count + 1;
      Park(park.count - 1);
    end;
  end;

end;

ruleset i : EntryId do

  rule "parked request re-admitted"
    Ready(i) & !exists j : EntryId do j < i & Ready(j) end
  ==>
  begin
    if Decide(park.entry[i].port, park.entry[i].req, i) then
      undefine park_wait;
      RemoveEntry(i);
    else
      -- parks again in its old place
      Park(i);
    end;
  end;

end;

ruleset t : TrackerId; c : Core do

  -- one invalidation per port at a time, in its slot
  rule "invalidation sent"
    tracker[t].kind != T_FREE & tracker[t].inv[c] = I_WAIT & !InvInQueue(c)
  ==>
  var n : SlotFill;
  begin
    n := response_q[c].count;
    response_q[c].entry[n].kind := M_INV;
    undefine response_q[c].entry[n].tag;
    response_q[c].entry[n].addr := tracker[t].addr;
    undefine response_q[c].entry[n].value;
    response_q[c].count := n + 1;
    tracker[t].inv[c] := I_SENT;
  end;

end;

-- ============================================================================
-- Memory port
-- ============================================================================

ruleset t : TrackerId do

  rule "fill returned and written"
    tracker[t].kind = T_FILL
  ==>
  var a : Addr;
  begin
    a := tracker[t].addr;
    assert way.reserved & !way.valid "fill into a way it does not hold";
    assert memory[a] = performed[a] "fill read a stale line from memory";
    way.valid := true;
    way.reserved := false;
    way.addr := a;
    way.dirty := false;
    for c : Core do
      way.sharers[c] := false;
    end;
    way.data := memory[a];
    EndTracker(t);
  end;

  rule "write-back written"
    tracker[t].kind = T_EVICT & tracker[t].wb = WB_WRITE
  ==>
  begin
    memory[tracker[t].addr] := tracker[t].data;
    undefine tracker[t].data;
    tracker[t].wb := WB_RESPONSE;
  end;

  rule "write response"
    tracker[t].kind = T_EVICT & tracker[t].wb = WB_RESPONSE
  ==>
  begin
    tracker[t].wb := WB_NONE;
    CheckDone(t);
  end;

end;

-- ============================================================================
-- Properties
-- ============================================================================

-- Between performs, a valid L1 copy holds the performed value, or the core's
-- own newest write while that write is in flight.
invariant "L1 copies hold the performed value or their own later write"
  forall c : Core do forall a : Addr do
    l1[c][a].state = L1_VALID ->
      (own_count[c][a] = 0 -> l1[c][a].value = performed[a]) &
      (own_count[c][a] > 0 -> l1[c][a].value = own_last[c][a])
  end end;

invariant "the L2 copy holds the performed value"
  way.valid -> way.data = performed[way.addr];

invariant "memory holds the performed value of a line not in the L2"
  forall a : Addr do
    (!(way.valid & way.addr = a) & !Held(a)) -> memory[a] = performed[a]
  end;

invariant "a valid L1 copy is recorded as a sharer or being invalidated"
  forall c : Core do forall a : Addr do
    l1[c][a].state = L1_VALID ->
      ((way.valid & way.addr = a & way.sharers[c]) |
       exists t : TrackerId do HeldBy(a, t) & tracker[t].inv[c] != I_NONE end)
  end end;

invariant "one tracker per line"
  forall t : TrackerId do forall u : TrackerId do
    (t != u & tracker[t].kind != T_FREE & tracker[u].kind != T_FREE) ->
      tracker[t].addr != tracker[u].addr
  end end;

invariant "a reserved way is empty and has its fill tracker"
  way.reserved -> (!way.valid & exists t : TrackerId do tracker[t].kind = T_FILL end);

liveness "every request is answered"
  !CHECK_ANSWERS | forall p : Port do forall t : Tag do ghost[p][t].state = G_FREE end end;

liveness "trackers and park buffer empty"
  !CHECK_ANSWERS | park.count = 0 & forall t : TrackerId do tracker[t].kind = T_FREE end;

cover "invalidation meets a pending fill"
  exists c : Core do
    response_q[c].count > 0 & response_q[c].entry[0].kind = M_INV &
    l1[c][response_q[c].entry[0].addr].state = L1_PENDING
  end;

cover "dirty victim written back"
  exists t : TrackerId do tracker[t].kind = T_EVICT & tracker[t].wb = WB_RESPONSE end;

cover "chain of two on one line"
  park.count = 2 & park.entry[0].req.addr = park.entry[1].req.addr;

-- one core alone never invalidates for its own keep write
cover "keep write parked on its invalidations"
  CORE_COUNT = 1 |
  exists i : EntryId do
    i < park.count & park.entry[i].req.keep & park.entry[i].wait = W_TRACKER &
    tracker[park.entry[i].tracker].kind = T_INV
  end;
