-- ============================================================================
-- l2_pipeline.m : shared L2 bank pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and rule options
-- ----------------------------------------------------------------------------

const
  PORT_COUNT   : 2;      -- cores
  ADDR_COUNT   : 3;      -- all in the one set
  WAY_COUNT    : 2;
  VALUE_COUNT  : 2;
  TRACKERS     : 2;
  PARK_ENTRIES : 2;
  WB_BUFFERS   : 1;
  IN_FLIGHT    : 2;      -- requests in flight over all ports
  CHECK_ANSWERS : true;  -- false leaves the deadlock check alone
  TAGS         : 2;      -- outstanding requests of port 0
  TAGS_LATER   : 1;      -- outstanding requests of the other ports
  ACCEPT_MASKS : 4;      -- 2^PORT_COUNT

  WITH_ATOMICS : true;
  ALWAYS_READY : true;   -- every port accepts a beat in every cycle
  WITH_SILENT_EVICTION : false;
  WITH_WRITES  : false;  -- the pipeline treats a write as an atomic without data

  -- Decision forwards its sharer and valid writes to the tag-read and
  -- compare stages (false: the stages keep what they read).
  FORWARD_DECISION : true;
  -- Data reads take rows from data-out, data-write and the last write
  -- (false: the macro is always read).
  FORWARD_ROWS     : true;
  -- A read is held in arbitration two cycles behind a write of its pair at
  -- another line (false: no hold).
  HAZARD_HOLD      : true;
  -- An entry that parks on a tracker whose work is done, or on the free
  -- trackers in a cycle in which one ends, is ready at the end of the next
  -- cycle (false: only entries already parked see the event).
  WAKE_ON_PARK     : true;

type
  Port      : 0..PORT_COUNT-1;
  Addr      : scalarset(ADDR_COUNT);
  WayId     : 0..WAY_COUNT-1;
  Value     : scalarset(VALUE_COUNT);
  Tag       : 0..TAGS-1;
  TagCount  : 0..TAGS;
  TrackerId : 0..TRACKERS-1;
  EntryId   : 0..PARK_ENTRIES-1;
  EntryFill : 0..PARK_ENTRIES;
  StageId   : 1..6;
  Slot      : 0..TAGS;
  SlotFill  : 0..TAGS+1;

  Opcode : enum { OP_READ_LINE, OP_WRITE, OP_ATOMIC };
  Request : record
    op    : Opcode;
    tag   : Tag;
    addr  : Addr;
    value : Value;
  end;
  RequestQueue : record
    count : TagCount;
    entry : array [Tag] of Request;
  end;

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

  LineState : enum { L1_INVALID, L1_VALID, L1_PENDING };
  L1Line : record
    state : LineState;
    value : Value;
  end;

  -- one set
  Way : record
    valid    : boolean;
    tag      : Addr;
    dirty    : boolean;
    sharers  : array [Port] of boolean;
    reserved : boolean;
    data     : Value;
  end;

  TrackerKind : enum { T_FREE, T_FILL, T_INV, T_EVICT };
  FillState   : enum { F_READ, F_ARRIVED, F_ADMITTED };
  -- I_GONE: accepted by the core, counted at the tracker in the next cycle
  InvState    : enum { I_NONE, I_HOLD, I_WAIT, I_SENT, I_GONE };
  WbState     : enum { WB_NONE, WB_DATA, WB_RESPONSE };
  Tracker : record
    kind : TrackerKind;
    addr : Addr;
    fill : FillState;
    way  : WayId;
    inv  : array [Port] of InvState;
    wb   : WbState;
    data : Value;
  end;

  WaitKind : enum { W_TRACKER, W_FREE_TRACKERS, W_CHAIN };
  ParkEntry : record
    busy    : boolean;
    port    : Port;
    req     : Request;
    wait    : WaitKind;
    tracker : TrackerId;
    ready   : boolean;
    wake    : boolean;                -- ready at the end of the next cycle
    in_pipe : boolean;
  end;

  -- pipeline stage contents
  Source : enum { S_NEW, S_PARKED, S_FILL };
  Action : enum { A_NONE, A_READ_LINE, A_WRITE, A_ATOMIC, A_FILL, A_VICTIM };
  Stage : record
    source  : Source;                -- undefined for a bubble
    port    : Port;
    req     : Request;
    entry   : EntryId;
    tracker : TrackerId;             -- fill, or tracker whose invalidations go out
    sharers : array [WayId] of array [Port] of boolean;
    valid   : array [WayId] of boolean;
    action  : Action;
    way     : WayId;
    expect  : Value;
    row     : Value;                 -- row read or forwarded, then the result
    victim  : TrackerId;             -- write-back of a dirty victim
  end;

  GhostState : enum { G_FREE, G_ISSUED, G_PERFORMED };
  GhostTag : record
    state  : GhostState;
    addr   : Addr;
    behind : array [Tag] of boolean;
  end;

var
  request_q  : array [Port] of RequestQueue;
  response_q : array [Port] of ResponseQueue;
  l1         : array [Port] of array [Addr] of L1Line;

  way        : array [WayId] of Way;
  lru        : WayId;
  tracker    : array [TrackerId] of Tracker;
  entry      : array [EntryId] of ParkEntry;
  order      : array [EntryId] of EntryId;     -- busy entries, oldest first
  count      : EntryFill;
  stage      : array [StageId] of Stage;
  last_way   : WayId;                           -- row written in the cycle before
  last_row   : Value;
  wb_free    : 0..WB_BUFFERS;
  memory     : array [Addr] of Value;

  performed  : array [Addr] of Value;
  ghost      : array [Port] of array [Tag] of GhostTag;

-- ============================================================================
-- Helpers
-- ============================================================================

function TagLimit(p : Port) : TagCount;
begin
  return p = 0 ? TAGS : TAGS_LATER;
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
  return InFlight() < IN_FLIGHT & exists t : Tag do ghost[p][t].state = G_FREE & t < TagLimit(p) end;
end;

function Empty(k : StageId) : boolean;
begin
  return isundefined(stage[k].source);
end;

function HeldBy(a : Addr; t : TrackerId) : boolean;
begin
  return tracker[t].kind != T_FREE & tracker[t].addr = a;
end;

function Held(a : Addr) : boolean;
begin
  return exists t : TrackerId do HeldBy(a, t) end;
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

function Position(e : EntryId) : EntryFill;
begin
  for i : EntryId do
    if i < count & order[i] = e then
      return i;
    end;
  end;
  return count;
end;

-- a chained entry is ready once no older entry of its line is left
function Ready(e : EntryId) : boolean;
begin
  if !entry[e].busy | entry[e].in_pipe then
    return false;
  end;
  if entry[e].wait = W_CHAIN then
    return !exists i : EntryId do
      i < Position(e) & entry[order[i]].req.addr = entry[e].req.addr
    end;
  end;
  return entry[e].ready;
end;


function MayWrite(k : StageId) : boolean;
begin
  return !Empty(k) & (stage[k].source = S_FILL | stage[k].req.op != OP_READ_LINE);
end;

-- One set, so every line shares the one macro pair. A request of the
-- writer's own line is forwarded and never held.
function HazardHolds(a : Addr) : boolean;
begin
  return HAZARD_HOLD & MayWrite(2) & stage[2].req.addr != a;
end;

function Writes(k : StageId) : boolean;
begin
  return !Empty(k) &
         (stage[k].action = A_WRITE | stage[k].action = A_ATOMIC |
          stage[k].action = A_FILL);
end;

function Reads(k : StageId) : boolean;
begin
  return !Empty(k) &
         (stage[k].action = A_READ_LINE | stage[k].action = A_WRITE |
          stage[k].action = A_ATOMIC | stage[k].action = A_VICTIM);
end;

function NewInFlight() : 0..3;
var n : 0..3;
begin
  n := 0;
  for k : StageId do
    if k <= 3 & !Empty(k) then
      if stage[k].source = S_NEW then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function Eligible(p : Port) : boolean;
begin
  return request_q[p].count > 0 & !HazardHolds(request_q[p].entry[0].addr) &
         PARK_ENTRIES - count > NewInFlight();
end;

function Bit(mask : 0..ACCEPT_MASKS-1; p : Port) : boolean;
var m : 0..ACCEPT_MASKS-1;
begin
  m := mask;
  for i : Port do
    if i < p then
      m := m / 2;
    end;
  end;
  return m % 2 = 1;
end;

procedure Append(p : Port; kind : MessageKind; tag : Tag; a : Addr; v : Value);
var n : SlotFill;
begin
  n := response_q[p].count;
  assert n < TAGS + 1 "response queue overflow";
  response_q[p].entry[n].kind := kind;
  if kind = M_INV then
    undefine response_q[p].entry[n].tag;
  else
    response_q[p].entry[n].tag := tag;
  end;
  response_q[p].entry[n].addr := a;
  if kind = M_DATA | kind = M_ATOMIC then
    response_q[p].entry[n].value := v;
  else
    undefine response_q[p].entry[n].value;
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

procedure Performed(p : Port; r : Request);
begin
  assert ghost[p][r.tag].state = G_ISSUED "request performed twice";
  assert !exists u : Tag do ghost[p][r.tag].behind[u] end
    "request performed ahead of an older one of its port on the line";
  assert !Held(r.addr) "request performed on a busy line";
  ghost[p][r.tag].state := G_PERFORMED;
  for u : Tag do
    ghost[p][u].behind[r.tag] := false;
  end;
end;

function TakeTracker(kind : TrackerKind; a : Addr) : TrackerId;
var t : TrackerId;
begin
  t := 0;
  while tracker[t].kind != T_FREE do
    t := t + 1;
  end;
  undefine tracker[t];
  tracker[t].kind := kind;
  tracker[t].addr := a;
  for p : Port do
    tracker[t].inv[p] := I_NONE;
  end;
  tracker[t].wb := WB_NONE;
  return t;
end;

-- ============================================================================
-- Cycle
-- ============================================================================

-- events of the cycle, applied at its end
var
  ended      : array [TrackerId] of boolean;
  work_done  : array [TrackerId] of boolean;
  parked_now : array [EntryId] of boolean;

procedure ForwardDecision(w : WayId);
begin
  if FORWARD_DECISION then
    for k : StageId do
      if k <= 2 & !Empty(k) then
        if stage[k].source != S_FILL then
          for p : Port do
            stage[k].sharers[w][p] := way[w].sharers[p];
          end;
          if k = 2 then
            stage[k].valid[w] := way[w].valid;
          end;
        end;
      end;
    end;
  end;
end;

procedure EndTracker(t : TrackerId);
begin
  undefine tracker[t];
  tracker[t].kind := T_FREE;
  ended[t] := true;
end;

procedure CheckDone(t : TrackerId);
begin
  if (tracker[t].kind = T_INV | tracker[t].kind = T_EVICT) &
     (forall p : Port do tracker[t].inv[p] = I_NONE end) &
     tracker[t].wb = WB_NONE then
    work_done[t] := true;
    EndTracker(t);
  end;
end;

procedure Park(e : EntryId; kind : WaitKind; t : TrackerId);
begin
  entry[e].wait := kind;
  if kind = W_TRACKER then
    entry[e].tracker := t;
  else
    undefine entry[e].tracker;
  end;
  entry[e].ready := false;
  entry[e].wake := false;
  entry[e].in_pipe := false;
  parked_now[e] := true;
end;

procedure RemoveEntry(e : EntryId);
var i : EntryFill;
begin
  i := Position(e);
  for j : EntryId do
    if j >= i & j + 1 < count then
      order[j] := order[j + 1];
    end;
  end;
  undefine order[count - 1];
  count := count - 1;
  undefine entry[e];
  entry[e].busy := false;
end;

-- park decision: a new request takes a free entry at the young end
procedure ParkStage(kind : WaitKind; t : TrackerId);
var e : EntryId;
begin
  if stage[3].source = S_PARKED then
    Park(stage[3].entry, kind, t);
  else
    assert count < PARK_ENTRIES "park buffer overflow";
    e := 0;
    while entry[e].busy do
      e := e + 1;
    end;
    entry[e].busy := true;
    entry[e].port := stage[3].port;
    entry[e].req := stage[3].req;
    order[count] := e;
    count := count + 1;
    Park(e, kind, t);
  end;
  stage[3].action := A_NONE;
end;

procedure Served(p : Port; r : Request);
begin
  Performed(p, r);
  if stage[3].source = S_PARKED then
    RemoveEntry(stage[3].entry);
    undefine stage[3].entry;
  end;
end;

-- The decision of the cycle before is in the data-read stage, and one set
-- holds every line, so a way it wrote is always in this set.
function Excluded(w : WayId) : boolean;
begin
  return way[w].reserved | (stage[3].valid[w] & Held(way[w].tag)) |
         (Writes(4) & stage[4].way = w);
end;

procedure Decide();
var p      : Port;
    r      : Request;
    a      : Addr;
    hit    : boolean;
    w      : WayId;
    t      : TrackerId;
    f      : TrackerId;
    others : boolean;
    found  : boolean;
    need   : 0..2;
    mine   : EntryFill;
begin
  -- fill
  if stage[3].source = S_FILL then
    t := stage[3].tracker;
    w := tracker[t].way;
    assert way[w].reserved & !way[w].valid "fill into a way it does not hold";
    assert way[w].tag = tracker[t].addr "fill tag not written";
    way[w].valid := true;
    way[w].dirty := false;
    for q : Port do
      way[w].sharers[q] := false;
    end;
    way[w].reserved := false;
    lru := (w + 1) % WAY_COUNT;
    stage[3].action := A_FILL;
    stage[3].way := w;
    undefine stage[3].tracker;
    EndTracker(t);
    ForwardDecision(w);
    return;
  end;

  p := stage[3].port;
  r := stage[3].req;
  a := r.addr;

  -- line held by an older park entry
  if stage[3].source = S_PARKED then
    mine := Position(stage[3].entry);
  else
    mine := count;
  end;
  for i : EntryId do
    if i < mine & entry[order[i]].req.addr = a then
      ParkStage(W_CHAIN, 0);
      return;
    end;
  end;

  -- line held by a working tracker
  for u : TrackerId do
    if HeldBy(a, u) then
      ParkStage(W_TRACKER, u);
      return;
    end;
  end;

  hit := false;
  for v : WayId do
    if stage[3].valid[v] & way[v].tag = a then
      hit := true;
      w := v;
    end;
  end;

  if hit then
    assert !way[w].reserved "hit on a reserved way";
    if r.op = OP_READ_LINE then
      Served(p, r);
      for q : Port do
        way[w].sharers[q] := stage[3].sharers[w][q] | q = p;
      end;
      lru := (w + 1) % WAY_COUNT;
      stage[3].action := A_READ_LINE;
      stage[3].way := w;
      stage[3].expect := performed[a];
      ForwardDecision(w);
      return;
    end;

    others := exists q : Port do stage[3].sharers[w][q] end;
    if others then
      if FreeTrackers() = 0 then
        ParkStage(W_FREE_TRACKERS, 0);
        return;
      end;
      t := TakeTracker(T_INV, a);
      for q : Port do
        if stage[3].sharers[w][q] then
          tracker[t].inv[q] := I_HOLD;
        end;
        way[w].sharers[q] := false;
      end;
      stage[3].tracker := t;
      ParkStage(W_TRACKER, t);
      ForwardDecision(w);
      return;
    end;

    Served(p, r);
    stage[3].expect := performed[a];
    performed[a] := r.value;
    for q : Port do
      way[w].sharers[q] := false;
    end;
    way[w].dirty := true;
    lru := (w + 1) % WAY_COUNT;
    stage[3].action := r.op = OP_WRITE ? A_WRITE : A_ATOMIC;
    stage[3].way := w;
    ForwardDecision(w);
    return;
  end;

  -- miss: lowest free way, else the LRU way, else the lowest one left
  found := false;
  for v : WayId do
    if !found & !stage[3].valid[v] & !Excluded(v) then
      found := true;
      w := v;
    end;
  end;
  if !found & !Excluded(lru) then
    found := true;
    w := lru;
  end;
  for v : WayId do
    if !found & !Excluded(v) then
      found := true;
      w := v;
    end;
  end;
  if !found then
    ParkStage(W_FREE_TRACKERS, 0);
    return;
  end;

  need := stage[3].valid[w] ? 2 : 1;
  if FreeTrackers() < need |
     (stage[3].valid[w] & way[w].dirty & wb_free = 0) then
    ParkStage(W_FREE_TRACKERS, 0);
    return;
  end;

  f := TakeTracker(T_FILL, a);
  tracker[f].fill := F_READ;
  tracker[f].way := w;
  if stage[3].valid[w] then
    -- a clean victim without sharers has nothing left to do
    others := exists q : Port do stage[3].sharers[w][q] end;
    if others | way[w].dirty then
      t := TakeTracker(T_EVICT, way[w].tag);
      for q : Port do
        if stage[3].sharers[w][q] then
          tracker[t].inv[q] := I_HOLD;
        end;
      end;
      if others then
        stage[3].tracker := t;
      end;
      if way[w].dirty then
        tracker[t].wb := WB_DATA;
        wb_free := wb_free - 1;
        stage[3].victim := t;
      end;
    end;
  end;
  ParkStage(W_TRACKER, f);
  if !isundefined(stage[3].victim) then
    stage[3].action := A_VICTIM;
    stage[3].way := w;
  end;
  way[w].valid := false;
  way[w].dirty := false;
  for q : Port do
    way[w].sharers[q] := false;
  end;
  way[w].reserved := true;
  ForwardDecision(w);
end;

-- forwarded row for a data read, the youngest writer first
function Forwarded(w : WayId; var v : Value) : boolean;
begin
  if !FORWARD_ROWS then
    return false;
  end;
  if Writes(5) then
    if stage[5].way = w then
      v := stage[5].row;
      return true;
    end;
  end;
  if Writes(6) then
    if stage[6].way = w then
      v := stage[6].row;
      return true;
    end;
  end;
  if !isundefined(last_way) then
    if last_way = w then
      v := last_row;
      return true;
    end;
  end;
  return false;
end;

procedure Accept(p : Port);
var m     : Message;
    found : boolean;
begin
  m := response_q[p].entry[0];
  PopResponse(p);
  if m.kind = M_INV then
    -- a pending line ignores it, its fill is newer
    if l1[p][m.addr].state = L1_VALID then
      undefine l1[p][m.addr];
      l1[p][m.addr].state := L1_INVALID;
    end;
    found := false;
    for t : TrackerId do
      if !found & HeldBy(m.addr, t) then
        if tracker[t].inv[p] = I_SENT then
          tracker[t].inv[p] := I_GONE;
          found := true;
        end;
      end;
    end;
    assert found "invalidation that no tracker waits for";
  else
    assert ghost[p][m.tag].state = G_PERFORMED "response to no performed request";
    assert ghost[p][m.tag].addr = m.addr "response for another line";
    if m.kind = M_DATA then
      assert l1[p][m.addr].state = L1_PENDING "fill for a line that is not pending";
      l1[p][m.addr].state := L1_VALID;
      l1[p][m.addr].value := m.value;
    end;
    undefine ghost[p][m.tag];
    ghost[p][m.tag].state := G_FREE;
  end;
end;

procedure Cycle(pick : Port; accept : 0..ACCEPT_MASKS-1; r_tracker : 0..TRACKERS;
                b_tracker : 0..TRACKERS);
var source : Source;
    chosen : EntryId;
    picked : boolean;
    v      : Value;
    old    : Value;
    next   : Stage;
    a      : Addr;
    found  : boolean;
    any_end : boolean;
    woken  : boolean;
begin
  for t : TrackerId do
    ended[t] := false;
    work_done[t] := false;
  end;
  for e : EntryId do
    parked_now[e] := false;
  end;

  -- arbitration, on the state at the start of the cycle
  undefine source;
  undefine next;
  undefine chosen;
  found := false;
  for t : TrackerId do
    if !found & tracker[t].kind = T_FILL then
      if tracker[t].fill = F_ARRIVED then
        found := true;
        source := S_FILL;
        next.source := S_FILL;
        next.tracker := t;
        next.req.addr := tracker[t].addr;
        next.row := tracker[t].data;
      end;
    end;
  end;
  if !found then
    for i : EntryId do
      if !found & i < count then
        if Ready(order[i]) then
          found := true;
          if !HazardHolds(entry[order[i]].req.addr) then
            source := S_PARKED;
            chosen := order[i];
          end;
        end;
      end;
    end;
  end;
  if isundefined(source) & Eligible(pick) then
    source := S_NEW;
  end;

  -- data-out result, forwarded to the data read below
  undefine old;
  if Reads(5) then
    old := stage[5].row;
  end;
  if Writes(5) & stage[5].action != A_FILL then
    stage[5].row := stage[5].req.value;
  end;

  -- data read
  if Reads(4) then
    if !Forwarded(stage[4].way, v) then
      assert !Writes(6) "read and write of one macro pair in one cycle";
      v := way[stage[4].way].data;
    end;
    stage[4].row := v;
  end;

  -- data write
  if Writes(6) then
    way[stage[6].way].data := stage[6].row;
    last_way := stage[6].way;
    last_row := stage[6].row;
  else
    undefine last_way;
    undefine last_row;
  end;

  -- data out
  if !Empty(5) then
    switch stage[5].action
    case A_READ_LINE:
      assert old = stage[5].expect "read returned a value that is not the performed one";
      Append(stage[5].port, M_DATA, stage[5].req.tag, stage[5].req.addr, old);
    case A_WRITE:
      Append(stage[5].port, M_ACK, stage[5].req.tag, stage[5].req.addr, old);
    case A_ATOMIC:
      assert old = stage[5].expect "atomic read a value that is not the performed one";
      Append(stage[5].port, M_ATOMIC, stage[5].req.tag, stage[5].req.addr, old);
    case A_VICTIM:
      tracker[stage[5].victim].data := old;
      tracker[stage[5].victim].wb := WB_RESPONSE;
    end;
    if !isundefined(stage[5].tracker) then
      for q : Port do
        if tracker[stage[5].tracker].inv[q] = I_HOLD then
          tracker[stage[5].tracker].inv[q] := I_WAIT;
        end;
      end;
    end;
  end;

  -- invalidation slots, behind the responses of the cycle
  for q : Port do
    found := exists s : Slot do
      s < response_q[q].count & response_q[q].entry[s].kind = M_INV
    end;
    for t : TrackerId do
      if !found & tracker[t].kind != T_FREE then
        if tracker[t].inv[q] = I_WAIT then
          Append(q, M_INV, 0, tracker[t].addr, performed[tracker[t].addr]);
          tracker[t].inv[q] := I_SENT;
          found := true;
        end;
      end;
    end;
  end;

  -- decision
  if !Empty(3) then
    Decide();
  end;

  -- compare and tag read
  if !Empty(2) & stage[2].source != S_FILL then
    for w : WayId do
      stage[2].valid[w] := way[w].valid;
    end;
  end;
  if !Empty(1) then
    if stage[1].source = S_FILL then
      way[tracker[stage[1].tracker].way].tag := tracker[stage[1].tracker].addr;
    else
      for w : WayId do
        for q : Port do
          stage[1].sharers[w][q] := way[w].sharers[q];
        end;
      end;
    end;
  end;

  -- invalidations accepted in the cycle before reach their trackers
  for t : TrackerId do
    if tracker[t].kind != T_FREE then
      for q : Port do
        if tracker[t].inv[q] = I_GONE then
          tracker[t].inv[q] := I_NONE;
        end;
      end;
      CheckDone(t);
    end;
  end;

  -- beats accepted, their effects seen from the next cycle
  for p : Port do
    if Bit(accept, p) then
      Accept(p);
    end;
  end;

  -- memory port
  if r_tracker < TRACKERS then
    a := tracker[r_tracker].addr;
    assert memory[a] = performed[a] "fill read a stale line from memory";
    tracker[r_tracker].fill := F_ARRIVED;
    tracker[r_tracker].data := memory[a];
  end;
  if b_tracker < TRACKERS then
    memory[tracker[b_tracker].addr] := tracker[b_tracker].data;
    undefine tracker[b_tracker].data;
    tracker[b_tracker].wb := WB_NONE;
    wb_free := wb_free + 1;
    CheckDone(b_tracker);
  end;

  -- admission
  if !isundefined(source) then
    switch source
    case S_FILL:
      tracker[next.tracker].fill := F_ADMITTED;
      undefine tracker[next.tracker].data;
      work_done[next.tracker] := true;
    case S_PARKED:
      next.source := S_PARKED;
      next.port := entry[chosen].port;
      next.req := entry[chosen].req;
      next.entry := chosen;
      entry[chosen].in_pipe := true;
      entry[chosen].ready := false;
    case S_NEW:
      next.source := S_NEW;
      next.port := pick;
      next.req := request_q[pick].entry[0];
      PopRequest(pick);
    end;
  end;

  -- wake-ups. An entry parked in this cycle whose event has already
  -- happened is woken at the end of the next cycle.
  any_end := exists t : TrackerId do ended[t] end;
  for e : EntryId do
    if entry[e].busy & !entry[e].in_pipe & entry[e].wake then
      entry[e].ready := true;
      entry[e].wake := false;
    end;
    if entry[e].busy & !entry[e].in_pipe &
       (!parked_now[e] | WAKE_ON_PARK) then
      woken := false;
      if entry[e].wait = W_FREE_TRACKERS & any_end then
        woken := true;
      end;
      if entry[e].wait = W_TRACKER then
        if work_done[entry[e].tracker] then
          woken := true;
        end;
        if parked_now[e] then
          if tracker[entry[e].tracker].kind = T_FILL then
            if tracker[entry[e].tracker].fill = F_ADMITTED then
              woken := true;
            end;
          end;
        end;
      end;
      if woken then
        if parked_now[e] then
          entry[e].wake := true;
        else
          entry[e].ready := true;
        end;
      end;
    end;
  end;

  -- advance
  for k : StageId do
    if k <= 5 then
      stage[7 - k] := stage[6 - k];
    end;
  end;
  if !Empty(4) then
    undefine stage[4].sharers;
    undefine stage[4].valid;
  end;
  if !Empty(6) then
    undefine stage[6].expect;
  end;
  stage[1] := next;
  for t : TrackerId do
    ended[t] := false;
    work_done[t] := false;
  end;
  for e : EntryId do
    parked_now[e] := false;
  end;
end;

-- a source above the new requests takes the cycle
function HigherSource() : boolean;
begin
  if exists t : TrackerId do
       tracker[t].kind = T_FILL & tracker[t].fill = F_ARRIVED
     end then
    return true;
  end;
  for i : EntryId do
    if i < count then
      if Ready(order[i]) then
        return !HazardHolds(entry[order[i]].req.addr);
      end;
    end;
  end;
  return false;
end;

procedure Issue(p : Port; op : Opcode; a : Addr; v : Value);
var t : Tag;
    n : TagCount;
begin
  t := 0;
  while ghost[p][t].state != G_FREE do
    t := t + 1;
  end;
  ghost[p][t].state := G_ISSUED;
  ghost[p][t].addr := a;
  for u : Tag do
    ghost[p][t].behind[u] := u != t & ghost[p][u].state = G_ISSUED &
                             ghost[p][u].addr = a;
  end;
  n := request_q[p].count;
  request_q[p].entry[n].op := op;
  request_q[p].entry[n].tag := t;
  request_q[p].entry[n].addr := a;
  if op = OP_READ_LINE then
    undefine request_q[p].entry[n].value;
  else
    request_q[p].entry[n].value := v;
  end;
  request_q[p].count := n + 1;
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
      for a : Addr do
        undefine l1[p][a];
        l1[p][a].state := L1_INVALID;
      end;
    end;
    for w : WayId do
      undefine way[w];
      way[w].valid := false;
      way[w].reserved := false;
      way[w].dirty := false;
      for q : Port do
        way[w].sharers[q] := false;
      end;
    end;
    lru := 0;
    for t : TrackerId do
      undefine tracker[t];
      tracker[t].kind := T_FREE;
    end;
    for e : EntryId do
      undefine entry[e];
      entry[e].busy := false;
    end;
    undefine order;
    count := 0;
    undefine stage;
    undefine last_way;
    undefine last_row;
    wb_free := WB_BUFFERS;
    for a : Addr do
      memory[a] := v;
      performed[a] := v;
    end;
    for t : TrackerId do
      ended[t] := false;
      work_done[t] := false;
    end;
    for e : EntryId do
      parked_now[e] := false;
    end;
  end;
end;

-- ============================================================================
-- Ports
-- ============================================================================

ruleset p : Port; a : Addr do

  rule "read miss handed over"
    FreeTag(p) & l1[p][a].state = L1_INVALID & request_q[p].count < TagLimit(p)
  ==>
  begin
    Issue(p, OP_READ_LINE, a, performed[a]);
    l1[p][a].state := L1_PENDING;
  end;

  rule "silent eviction"
    WITH_SILENT_EVICTION & l1[p][a].state = L1_VALID
  ==>
  begin
    undefine l1[p][a];
    l1[p][a].state := L1_INVALID;
  end;

end;

-- Writes leave the L1 copy alone and are sent without keep, so the writer's
-- copy is invalidated too. Writes to a pending line are left out.
ruleset p : Port; a : Addr; v : Value do

  rule "write handed over"
    WITH_WRITES & FreeTag(p) & l1[p][a].state != L1_PENDING & v != performed[a]
  ==>
  begin
    Issue(p, OP_WRITE, a, v);
  end;

  rule "atomic handed over"
    WITH_ATOMICS & FreeTag(p) & l1[p][a].state != L1_PENDING & v != performed[a]
  ==>
  begin
    Issue(p, OP_ATOMIC, a, v);
  end;

end;

-- ============================================================================
-- Clock
-- ============================================================================

-- One rule per combination of the cycle's inputs: the port picked among the
-- eligible ones, the ports that accept a beat, an R burst and a B response.
ruleset pick : Port; accept : 0..ACCEPT_MASKS-1; r_tracker : 0..TRACKERS;
        b_tracker : 0..TRACKERS do

  rule "cycle"
    (HigherSource() | !exists q : Port do Eligible(q) end
       -> pick = 0) &
    (!(HigherSource() | !exists q : Port do Eligible(q) end)
       -> Eligible(pick)) &
    (forall q : Port do
       Bit(accept, q) = (response_q[q].count > 0) |
       !ALWAYS_READY & !Bit(accept, q)
     end) &
    (r_tracker < TRACKERS ->
       (tracker[r_tracker].kind = T_FILL & tracker[r_tracker].fill = F_READ)) &
    (b_tracker < TRACKERS ->
       (tracker[b_tracker].kind = T_EVICT & tracker[b_tracker].wb = WB_RESPONSE))
  ==>
  begin
    Cycle(pick, accept, r_tracker, b_tracker);
  end;

end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "L1 copies hold the performed value"
  forall p : Port do forall a : Addr do
    l1[p][a].state = L1_VALID -> l1[p][a].value = performed[a]
  end end;

invariant "one tracker per line"
  forall t : TrackerId do forall u : TrackerId do
    (t != u & tracker[t].kind != T_FREE & tracker[u].kind != T_FREE) ->
      tracker[t].addr != tracker[u].addr
  end end;

invariant "a line is in at most one way"
  forall v : WayId do forall w : WayId do
    (v != w & way[v].valid & way[w].valid) -> way[v].tag != way[w].tag
  end end;

invariant "a reserved way is invalid and has its fill tracker"
  forall w : WayId do
    way[w].reserved ->
      (!way[w].valid &
       exists t : TrackerId do tracker[t].kind = T_FILL & tracker[t].way = w end)
  end;

invariant "a valid L1 copy is a sharer or being invalidated"
  forall p : Port do forall a : Addr do
    l1[p][a].state = L1_VALID ->
      ((exists w : WayId do way[w].valid & way[w].tag = a & way[w].sharers[p] end) |
       (exists t : TrackerId do HeldBy(a, t) & tracker[t].inv[p] != I_NONE end))
  end end;

liveness "every request is answered"
  !CHECK_ANSWERS | forall p : Port do forall t : Tag do ghost[p][t].state = G_FREE end end;

liveness "trackers and park buffer empty"
  !CHECK_ANSWERS | count = 0 & forall t : TrackerId do tracker[t].kind = T_FREE end;

cover "read forwarded from the data-out stage"
  Reads(4) & Writes(5) & stage[4].way = stage[5].way;

cover "same-line writes back to back"
  Writes(5) & Writes(6) & stage[5].way = stage[6].way &
  stage[5].action != A_FILL & stage[6].action != A_FILL;

cover "re-admitted request parks again"
  exists e : EntryId do entry[e].busy & entry[e].in_pipe end & count = 2;

-- needs more lines than ways
cover "miss with a dirty victim"
  ADDR_COUNT <= WAY_COUNT | !Empty(4) & stage[4].action = A_VICTIM;
