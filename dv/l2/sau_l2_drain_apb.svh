// ============================================================================
// sau_l2_drain_apb.svh
// Shared L2 drain and APB agents
// ============================================================================

// ============================================================================
// Drain rounds
// ============================================================================
// One rise of a port's drain request, with the stores that can bear on its
// flip and acknowledgment: those still unanswered at the rise and those
// handed over while the L2 may still flip for it.
class l2_drain_round;

  longint rise;
  longint fall    = -1;
  bit     fall_late;
  longint finish  = -1;
  bit     open    = 1;
  bit     acked;
  bit     acked_low;
  bit     abandoned;
  bit     late_reported;
  longint flip_lo;
  longint flip_hi;
  l2_item members [$];

  // The L2 registers the request, so it sees the request high up to the
  // first low cycle and may acknowledge in the first two low cycles. A fall
  // between edges may be captured at the later edge, one cycle on.
  function longint registered_until();
    return fall + DrainFlipDelay - 1 + (fall_late ? 1 : 0);
  endfunction

  function longint last_low_ack();
    return fall + DrainLowAcks - 1 + (fall_late ? 1 : 0);
  endfunction

endclass

// Rounds since the last acknowledgment, the acknowledged one last
class l2_drain_chain;

  l2_drain_round rounds [$];

endclass

// ============================================================================
// Drain agent
// ============================================================================
// Runs the synchronization unit's side of one port's drain handshake. The
// request is a level, lowered in the cycle after the acknowledgment, and
// stays low at least one cycle between drains. An abandoned drain lowers
// the request before its acknowledgment, at the drive point or part way
// through a cycle.
//
// The counts and the flip are internal, so each is bounded from the ports.
// A store leaves its count no later than the cycle before its first beat is
// on rsp_o, and no earlier than its data-out cycle or the cycle in which a
// full queue of later beats had still to be taken.
class l2_drain;

  int unsigned     id;
  l2_shared        sh;
  l2_port          port;

  bit              level;
  bit              waiting;
  bit              acked_now;
  bit              fall_between;
  longint          rise           = -1;
  int unsigned     low_cycles;

  // Rounds
  l2_drain_chain   chain;
  l2_drain_chain   settling       [$];
  l2_drain_round   last_round;
  l2_drain_round   ended;

  // Stores that an acknowledgment covered and that were still in flight
  l2_item          promised       [$];
  longint          promised_base  [$];

  int unsigned     rate;
  int unsigned     abandon_permille;
  bit              raise_request;
  bit              drop_request;
  bit              drop_between;
  bit              quiet;

  longint unsigned acks;
  longint unsigned low_acks;
  longint unsigned abandons;
  longint unsigned bounds_checked;
  longint          last_latency   = -1;
  longint          latency_max;

  function new(int unsigned id, l2_shared sh, l2_port port);
    this.id   = id;
    this.sh   = sh;
    this.port = port;
  endfunction

  function void block_reset();
    level        = 0;
    waiting      = 0;
    fall_between = 0;
    chain        = null;
    ended        = null;
    last_round   = null;
    settling.delete();
    promised.delete();
    promised_base.delete();
  endfunction

  // Lowered request whose first two low cycles have not yet passed
  function bit falling();
    return ended != null && !ended.acked && !ended.abandoned;
  endfunction

  // ==========================================================================
  // Flip and acknowledgment bounds
  // ==========================================================================
  // Walks the rounds of a chain in order. The first round of a chain flips
  // in the cycle after its rise because the acknowledgment before it emptied
  // the other epoch. A round whose request fell flipped if its flip came
  // while the L2 still registered the request high; where that is open, only
  // the later bound moves, to the last such cycle.
  function void bound_flips(l2_drain_chain rounds);
    bit     quiet_other = 1;
    bit     floor_known = 0;
    longint other_lo    = -1;
    longint other_hi    = -1;
    foreach (rounds.rounds[k]) begin
      l2_drain_round round = rounds.rounds[k];
      if (quiet_other) begin
        round.flip_lo = round.rise + DrainFlipDelay;
        round.flip_hi = round.rise + DrainFlipDelay;
      end else begin
        longint last_lo = Past;
        longint last_hi = Past;
        foreach (round.members[i]) begin
          l2_item item = round.members[i];
          if (item.hs < other_hi && latest_leave(item, round) > last_hi) last_hi = latest_leave(item, round);
          if (floor_known && item.hs < other_lo && item.leave_earliest() > last_lo)
            last_lo = item.leave_earliest();
        end
        round.flip_lo = last_lo + 1 > round.rise + DrainFlipDelay ? last_lo + 1 : round.rise + DrainFlipDelay;
        if (last_hi >= Never) round.flip_hi = Never;
        else round.flip_hi = last_hi + 1 > round.rise + DrainFlipDelay ? last_hi + 1 : round.rise + DrainFlipDelay;
      end
      if (round.open || round.acked) continue;
      if (round.flip_hi <= round.fall) begin
        quiet_other = 0;
        floor_known = 1;
        other_lo    = round.flip_lo;
        other_hi    = round.flip_hi;
      end else if (round.flip_lo <= round.registered_until()) begin
        quiet_other = 0;
        other_hi    = round.registered_until();
      end
    end
  endfunction

  // A store without a visible response, such as one whose response was
  // discarded, is bounded by the first acknowledgment of a drain raised no
  // earlier than its handshake. The round that gave the bound does not use it.
  function longint latest_leave(l2_item item, l2_drain_round round);
    if (item.first_visible >= 0) return item.leave_latest();
    if (item.leave_by_rise < 0 || item.leave_by_rise == round.rise) return Never;
    return item.leave_by;
  endfunction

  // Latest cycle of the acknowledgment, once the flip bound is set
  function longint deadline(l2_drain_round round);
    longint last = round.flip_hi;
    if (round.flip_hi >= Never) return Never;
    foreach (round.members[i]) begin
      if (round.members[i].hs < round.flip_hi && latest_leave(round.members[i], round) > last)
        last = latest_leave(round.members[i], round);
    end
    return last >= Never ? Never : last + 1;
  endfunction

  // ==========================================================================
  // Observation
  // ==========================================================================
  function void observe(longint cycle, l2_port_sample_t s);
    bit ack = s.drain_ack[id] === 1'b1;
    acked_now = 0;
    if (s.drain_ack[id] !== 1'b0 && s.drain_ack[id] !== 1'b1)
      sh.fail($sformatf("drain_ack_o[%0d] unknown", id));

    // Stores handed over in this cycle join the newest round
    if (chain != null && (chain.rounds[$].open || (chain.rounds[$] == ended && falling()))) begin
      l2_drain_round round = chain.rounds[$];
      for (int i = port.stores.size() - 1; i >= 0; i--) begin
        if (port.stores[i].hs != cycle) break;
        round.members.push_back(port.stores[i]);
      end
    end

    // An acknowledgment in the first two low cycles belongs to the round
    // that fell, even where the next round has already risen
    if (ack) begin
      if (ended != null && cycle <= ended.last_low_ack()) begin
        if (ended.acked)
          sh.fail($sformatf("port %0d: second drain acknowledgment for the rise in %0d (the first in %0d)", id,
                            ended.rise, ended.finish));
        else if (cycle < ended.rise + DrainIdleAck)
          sh.fail($sformatf("port %0d: drain raised in %0d acknowledged in %0d, before the L2 registered it", id,
                            ended.rise, cycle));
        else acknowledged(ended, cycle);
      end else if (!waiting) begin
        sh.fail($sformatf("port %0d: drain acknowledged while its request is low, after its first two low cycles",
                          id));
      end else if (cycle < rise + DrainIdleAck) begin
        sh.fail($sformatf("port %0d: drain raised in %0d acknowledged in %0d, before the L2 registered it", id, rise,
                          cycle));
      end else begin
        acknowledged(chain.rounds[$], cycle);
      end
    end

    // A lowered request is still registered high up to its first low cycle,
    // so an acknowledgment due by the cycle after that must come
    if (falling()) begin
      if (cycle <= ended.fall + DrainLowAcks - 1) check_late(cycle, ended, ended.fall + DrainLowAcks - 1);
      if (cycle >= ended.last_low_ack()) begin
        ended.abandoned = 1;
        abandons++;
      end
    end
    if (waiting && chain != null) check_late(cycle, chain.rounds[$], Never);
    if (cycle % 16 == 0) settle(0);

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

  function void check_late(longint cycle, l2_drain_round round, longint limit);
    longint due;
    if (round.late_reported) return;
    bound_flips(chain);
    due = deadline(round);
    if (due <= cycle && due <= limit) begin
      if (round.open)
        sh.fail($sformatf("port %0d: drain raised in %0d not acknowledged by cycle %0d (flip by %0d)", id,
                          round.rise, due, round.flip_hi));
      else
        sh.fail($sformatf("port %0d: drain raised in %0d, lowered in %0d, not acknowledged by cycle %0d (flip by %0d)",
                          id, round.rise, round.fall, due, round.flip_hi));
      round.late_reported = 1;
    end
  endfunction

  // Stores handed over up to the rise must leave before the acknowledgment
  function void acknowledged(l2_drain_round round, longint cycle);
    longint        base = port.accepted_beats - port.beats_this_cycle;
    l2_drain_chain done = new();
    acks++;
    acked_now    = 1;
    last_latency = cycle - round.rise;
    if (last_latency > latency_max) latency_max = last_latency;
    sh.sb.pass();
    foreach (port.stores[i]) begin
      l2_item item = port.stores[i];
      if (item.hs > round.rise) break;
      if (item.leave_by_rise < 0) begin
        item.leave_by      = cycle - 1;
        item.leave_by_rise = round.rise;
      end
      if (!item.answered && !item.discarded) begin
        promised.push_back(item);
        promised_base.push_back(base);
      end
    end

    if (round.open) begin
      waiting = 0;
    end else begin
      round.acked_low = 1;
      low_acks++;
    end
    round.open   = 0;
    round.acked  = 1;
    round.finish = cycle;
    last_round   = round;

    // A round risen since starts a chain of its own, as the other epoch is
    // empty again
    while (chain.rounds.size() > 0) begin
      l2_drain_round head = chain.rounds.pop_front();
      done.rounds.push_back(head);
      if (head == round) break;
    end
    settling.push_back(done);
    if (chain.rounds.size() == 0) chain = null;
  endfunction

  // ==========================================================================
  // Settling
  // ==========================================================================
  // Once every store handed over before an acknowledgment is answered or
  // discarded, the earliest flip is known. Stores handed over from the rise
  // up to that flip must have left their count before the acknowledgment.
  function void settle(bit force_all);
    while (settling.size() > 0) begin
      l2_drain_chain rounds = settling[0];
      l2_drain_round round  = rounds.rounds[$];
      bit            ready  = 1;
      foreach (round.members[i]) begin
        if (round.members[i].hs < round.finish && !round.members[i].resolved()) ready = 0;
      end
      if (!ready && !force_all) return;
      bound_flips(rounds);
      sh.check(round.finish >= round.flip_lo + 1,
               $sformatf("port %0d: drain raised in %0d acknowledged in %0d, before its flip %0d", id, round.rise,
                         round.finish, round.flip_lo));
      if (ready) begin
        bounds_checked++;
        foreach (round.members[i]) begin
          l2_item item = round.members[i];
          if (item.hs < round.rise || item.hs >= round.flip_lo) continue;
          sh.check(item.leave_earliest() <= round.finish - 1,
                   $sformatf("port %0d: drain raised in %0d acknowledged in %0d before %s left its count, though handed over ahead of the flip (no earlier than %0d)",
                             id, round.rise, round.finish, item.image(), round.flip_lo));
        end
      end
      void'(settling.pop_front());
    end
  endfunction

  // ==========================================================================
  // Planning
  // ==========================================================================
  function void plan(longint next_cycle, bit block_in_reset);
    fall_between = 0;
    if (block_in_reset) begin
      level = 0;
      return;
    end
    if (waiting) begin
      if (drop_request || drop_between ||
          (!quiet && abandon_permille > 0 && $urandom_range(999) < abandon_permille))
        lower(next_cycle);
      return;
    end

    // The cycle after an acknowledgment, or after a fall between edges
    if (level) begin
      if (last_round != null && last_round.fall < 0) begin
        last_round.fall = next_cycle;
        ended           = last_round;
      end
      level        = 0;
      low_cycles   = 0;
      drop_request = 0;
      drop_between = 0;
      return;
    end

    low_cycles++;
    if (raise_request || (!quiet && rate > 0 && $urandom_range(999) < rate)) begin
      l2_drain_round round = new();
      raise_request = 0;
      level         = 1;
      waiting       = 1;
      rise          = next_cycle;
      round.rise    = next_cycle;
      foreach (port.stores[i]) begin
        if (!port.stores[i].answered) round.members.push_back(port.stores[i]);
      end
      if (chain == null) chain = new();
      chain.rounds.push_back(round);
      if (drop_between) lower(next_cycle);
    end
    drop_request = 0;
    drop_between = 0;
  endfunction

  // A fall between edges keeps the level at the drive point, and the
  // environment drops it part way through the cycle
  function void lower(longint next_cycle);
    l2_drain_round round = chain.rounds[$];
    round.open      = 0;
    round.fall      = next_cycle;
    round.fall_late = drop_between;
    ended           = round;
    waiting         = 0;
    low_cycles      = 0;
    level           = drop_between;
    fall_between    = drop_between;
    drop_request    = 0;
    drop_between    = 0;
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
