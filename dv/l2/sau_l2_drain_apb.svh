// ============================================================================
// sau_l2_drain_apb.svh
// Shared L2 drain and APB agents
// ============================================================================

// ============================================================================
// Drain agent
// ============================================================================
// Runs the synchronization unit's side of one port's drain handshake. The
// request is a level, lowered in the cycle after the acknowledgment, and
// stays low at least one cycle between drains. An abandoned drain lowers
// the request before its acknowledgment.
class l2_drain;

  int unsigned     id;
  l2_shared        sh;
  l2_port          port;

  bit              level;
  bit              waiting;
  bit              acked_now;
  longint          rise           = -1;
  int unsigned     low_cycles;
  bit              after_abandon;
  bit              this_after_abandon;
  bit              bound_done;
  l2_item          awaited        [$];

  // Stores that an acknowledgment covered and that were still in flight
  l2_item          promised       [$];
  longint          promised_base  [$];

  int unsigned     rate;
  int unsigned     abandon_permille;
  bit              raise_request;
  bit              quiet;

  longint unsigned acks;
  longint unsigned abandons;
  longint          last_latency   = -1;
  longint          latency_max;

  function new(int unsigned id, l2_shared sh, l2_port port);
    this.id   = id;
    this.sh   = sh;
    this.port = port;
  endfunction

  function void block_reset();
    level         = 0;
    waiting       = 0;
    after_abandon = 0;
    promised.delete();
    promised_base.delete();
    awaited.delete();
  endfunction

  function void observe(longint cycle, l2_port_sample_t s);
    bit ack = s.drain_ack[id] === 1'b1;
    acked_now = 0;
    if (s.drain_ack[id] !== 1'b0 && s.drain_ack[id] !== 1'b1)
      sh.fail($sformatf("drain_ack_o[%0d] unknown", id));
    if (ack) begin
      if (!level) sh.fail($sformatf("port %0d: drain acknowledged while its request is low", id));
      else if (!waiting) sh.fail($sformatf("port %0d: second drain acknowledgment for one rise", id));
      else if (cycle < rise + 1) sh.fail($sformatf("port %0d: drain acknowledged in its rise cycle", id));
      else acknowledged(cycle, s);
    end

    // With no abandoned drain before it, the acknowledgment is due by the
    // cycle in which the last awaited store was accepted
    if (waiting && !this_after_abandon && !bound_done && !ack) begin
      longint deadline = rise + 1;
      bit     known = 1;
      foreach (awaited[i]) begin
        if (awaited[i].discarded) known = 0;
        else if (!awaited[i].answered) known = 0;
        else if (awaited[i].done_cycle > deadline) deadline = awaited[i].done_cycle;
      end
      if (known && cycle >= deadline) begin
        sh.fail($sformatf("port %0d: drain raised in %0d not acknowledged by cycle %0d", id, rise,
                          deadline));
        bound_done = 1;
      end
    end

    // Stores still in flight at the acknowledgment had entered the output
    // queue, so they leave within its depth in beats
    for (int i = promised.size() - 1; i >= 0; i--) begin
      l2_item item = promised[i];
      bit     drop = 0;
      if (item.discarded) begin
        drop = 1;
      end else if (item.answered) begin
        sh.check(item.beat_index - promised_base[i] <= OutBeats,
                 $sformatf("port %0d: drain acknowledged before %s was performed", id, item.image()));
        drop = 1;
      end else if (port.accepted_beats - promised_base[i] > OutBeats) begin
        sh.fail($sformatf("port %0d: drain acknowledged before %s was performed", id, item.image()));
        drop = 1;
      end
      if (drop) begin
        promised.delete(i);
        promised_base.delete(i);
      end
    end
  endfunction

  function void acknowledged(longint cycle, l2_port_sample_t s);
    longint base = port.accepted_beats - port.beats_this_cycle;
    acks++;
    acked_now    = 1;
    waiting      = 0;
    last_latency = cycle - rise;
    if (last_latency > latency_max) latency_max = last_latency;
    after_abandon = 0;
    sh.sb.pass();
    foreach (port.stores[i]) begin
      l2_item item = port.stores[i];
      if (item.hs >= rise) break;
      if (!item.answered && !item.discarded) begin
        promised.push_back(item);
        promised_base.push_back(base);
      end
    end
  endfunction

  function void plan(longint next_cycle, bit block_in_reset);
    if (block_in_reset) begin
      level = 0;
      return;
    end
    if (waiting) begin
      if (!quiet && abandon_permille > 0 && $urandom_range(999) < abandon_permille) begin
        level         = 0;
        waiting       = 0;
        after_abandon = 1;
        low_cycles    = 0;
        abandons++;
      end
      return;
    end
    if (level) begin
      level      = 0;
      low_cycles = 0;
      return;
    end
    low_cycles++;
    if (raise_request || (!quiet && rate > 0 && $urandom_range(999) < rate)) begin
      raise_request      = 0;
      level              = 1;
      waiting            = 1;
      rise               = next_cycle;
      bound_done         = 0;
      this_after_abandon = after_abandon;
      awaited.delete();
      // A store lost to a port reset may still be in flight inside the
      // block, so it takes the bound away
      foreach (port.stores[i]) begin
        if (!port.stores[i].answered) awaited.push_back(port.stores[i]);
      end
    end
  endfunction

  // Stores answered long ago no longer matter. A discarded store is kept
  // for a while, since its request may still be parked inside the block.
  function void prune(longint cycle);
    while (port.stores.size() > 0 && (port.stores[0].answered ||
           (port.stores[0].discarded && cycle - port.stores[0].discard_cycle > 5000)))
      void'(port.stores.pop_front());
  endfunction

endclass

// ============================================================================
// APB agent
// ============================================================================
class l2_apb;

  l2_shared    sh;
  l2_apb_item  requests  [$];
  l2_apb_item  active;
  int unsigned phase;
  bit          psel;
  bit          penable;
  bit          pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  longint unsigned transfers;

  function new(l2_shared sh);
    this.sh = sh;
  endfunction

  function bit idle();
    return requests.size() == 0 && active == null;
  endfunction

  function void block_reset();
    if (active != null) begin
      active.done   = 1;
      active.slverr = 1;
    end
    active = null;
    phase  = 0;
    psel   = 0;
    penable = 0;
  endfunction

  function void observe(longint cycle, l2_port_sample_t s);
    if (phase != 2) return;
    sh.check(s.pready === 1'b1, $sformatf("APB access to 0x%03h with a wait state", active.addr));
    if (s.pready !== 1'b1) return;
    active.rdata      = s.prdata;
    active.slverr     = s.pslverr === 1'b1;
    active.done       = 1;
    active.done_cycle = cycle;
    if (active.write && active.addr == 12'h024 && !active.slverr) begin
      sh.irq_enable       = active.wdata;
      sh.irq_enable_cycle = cycle;
    end
    transfers++;
    active = null;
    phase  = 0;
  endfunction

  function void plan();
    if (phase == 0 && requests.size() > 0) begin
      active = requests.pop_front();
      phase  = 1;
    end else if (phase == 1) begin
      phase = 2;
    end
    psel    = phase != 0;
    penable = phase == 2;
    pwrite  = active != null ? active.write : 1'b0;
    paddr   = active != null ? active.addr : '0;
    pwdata  = active != null ? active.wdata : '0;
  endfunction

endclass
