// ============================================================================
// sau_l2_tests_epochs.svh
// Shared L2 drain epoch, reset epoch and miss issue tests
// ============================================================================

// ============================================================================
// Miss issue: ARVALID after the handshake
// ============================================================================
class l2_test_miss_arvalid extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    logic [4:0] ops[$] = '{L2_READ, L2_READ_LINE, L2_WRITE, L2_FETCH_ADD};
    int unsigned tag = $urandom_range(20, 60);
    env.axi.r_delay_min = 6;
    env.axi.r_delay_max = 6;
    for (int b = 0; b < NumBanks; b++) begin
      longint worst = 0;
      foreach (ops[i]) begin
        // Fresh sets, so the miss takes an invalid way and has no victim
        line_t  line = line_at(b, 36 + i, tag);
        l2_item item = send(16 + (b + i) % 4, ops[i], line_address(line) + 32'(8 * $urandom_range(7)), 1, '1,
                            random_data());
        longint issue;
        wait_item(item);
        check(env.axi.ar_rise_of.exists(line), $sformatf("no read of line 0x%07h for %s", line, item.image()));
        if (!env.axi.ar_rise_of.exists(line)) continue;
        issue = env.axi.ar_rise_of[line] - item.hs;
        if (issue > worst) worst = issue;
        measure($sformatf("bank %0d %s miss, handshake to ARVALID", b, op_name(ops[i])), issue,
                DecisionDepth + ArAfterDecide);
        check(issue <= DecisionDepth + ArIssueLimit,
              $sformatf("bank %0d %s miss: ARVALID %0d cycles after the handshake, more than %0d after the decision",
                        b, op_name(ops[i]), issue, ArIssueLimit));
        env.wait_cycles(10);
      end
      $display("measure: bank %0d uncontended miss, ARVALID at handshake + %0d (decision at + %0d, limit + %0d)", b,
               worst, DecisionDepth, DecisionDepth + ArIssueLimit);
    end
  endtask

endclass

// ============================================================================
// Drains abandoned with stores in flight, then raised under a store stream
// ============================================================================
class l2_test_drain_abandoned_stream extends l2_test;

  int unsigned port;
  line_t       resident [$];
  int unsigned next_tag = 70;

  function new(l2_env env);
    super.new(env);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Store misses on fresh lines whose fills are held at the memory port
  task held_misses(int count, ref line_t lines[$], ref l2_item items[$]);
    for (int i = 0; i < count; i++) begin
      line_t line = line_at((port + i) % NumBanks, 40 + i, next_tag);
      lines.push_back(line);
      env.axi.hold_line[line] = 1;
      if (i % 2) items.push_back(send(port, L2_WRITE, line_address(line), 0, '1, random_data()));
      else items.push_back(send(port, L2_FETCH_ADD, line_address(line) + 32'h8, 1, '1, {64'd0, 64'(i + 1)}));
    end
    next_tag++;
    foreach (items[i]) begin
      int waited = 0;
      while (items[i].hs < 0 && waited < 200) begin
        @(env.cycle_done);
        waited++;
      end
      check(items[i].hs >= 0, $sformatf("%s not handed over", items[i].image()));
    end
    foreach (lines[i]) begin
      int waited = 0;
      while (!env.axi.read_open(lines[i]) && waited < 100) begin
        @(env.cycle_done);
        waited++;
      end
      check(env.axi.read_open(lines[i]), $sformatf("no fill read of line 0x%07h", lines[i]));
    end
  endtask

  task release_lines(line_t lines[$]);
    foreach (lines[i]) env.axi.hold_line.delete(lines[i]);
  endtask

  function bit any_open(l2_item items[$]);
    foreach (items[i]) if (!items[i].resolved()) return 1;
    return 0;
  endfunction

  task raise();
    env.drains[port].raise_request = 1;
    env.wait_cycles(2);
    check(env.drains[port].waiting || env.drains[port].acked_now,
          $sformatf("port %0d: drain request not raised", port));
  endtask

  // The stores ahead of the rise are held, so the drain must still wait
  task abandon(string what);
    check(env.drains[port].waiting,
          $sformatf("port %0d: %s drain acknowledged while stores of its epoch were held", port, what));
    env.drains[port].drop_request = 1;
    env.wait_cycles(2);
    check(!env.drains[port].level, $sformatf("port %0d: %s drain not lowered", port, what));
  endtask

  task wait_ack(string what, int limit = 600);
    int waited = 0;
    while (env.drains[port].waiting && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    check(!env.drains[port].waiting,
          $sformatf("port %0d: %s drain not acknowledged after %0d cycles of stores", port, what, limit));
  endtask

  task stream(bit on);
    l2_port agent = env.ports[port];
    agent.uncached       = 1;
    agent.w_read         = 0;
    agent.w_read_line    = 0;
    agent.w_store        = 3;
    agent.w_atomic       = 1;
    agent.error_permille = 0;
    agent.rate           = 1000;
    agent.random_on      = on;
  endtask

  // The acknowledgment against its bound, once every store has settled
  task report_round(string what);
    l2_drain_round round = env.drains[port].last_round;
    longint        due;
    quiesce();
    if (round == null) return;
    due = env.drains[port].deadline(round);
    $display("measure: port %0d %s drain acknowledged %0d cycles after its rise, bound %0d, flip %0d to %0d, %0d stores",
             port, what, round.finish - round.rise, due - round.rise, round.flip_lo - round.rise,
             round.flip_hi - round.rise, round.members.size());
    check(due < Never, $sformatf("port %0d: %s drain without a known bound", port, what));
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  // Abandoned once, then raised under the stream while the misses are held
  task once();
    line_t  lines[$];
    l2_item misses[$];
    held_misses(3, lines, misses);
    raise();
    env.wait_cycles($urandom_range(3, 20));
    abandon("first");
    stream(1);
    env.wait_cycles($urandom_range(5, 30));
    raise();
    env.wait_cycles($urandom_range(10, 40));
    check(env.drains[port].waiting, $sformatf("port %0d: drain acknowledged with an abandoned epoch held", port));
    release_lines(lines);
    wait_ack("second");
    env.wait_cycles($urandom_range(0, 20));
    stream(0);
    report_round("once abandoned");
  endtask

  // Abandoned twice before the misses leave, so the second flips nothing
  task twice();
    line_t  lines[$];
    l2_item misses[$];
    held_misses(3, lines, misses);
    raise();
    env.wait_cycles($urandom_range(3, 15));
    abandon("first");
    stream(1);
    env.wait_cycles($urandom_range(5, 20));
    raise();
    env.wait_cycles($urandom_range(5, 20));
    abandon("second");
    env.wait_cycles($urandom_range(2, 20));
    raise();
    env.wait_cycles($urandom_range(10, 30));
    check(env.drains[port].waiting, $sformatf("port %0d: drain acknowledged with an abandoned epoch held", port));
    release_lines(lines);
    wait_ack("third");
    stream(0);
    report_round("twice abandoned");
  endtask

  // The second drain flips once the first batch has left and is abandoned
  // while a later batch still holds its old epoch
  task after_flip();
    line_t         early_lines[$];
    line_t         late_lines[$];
    l2_item        early[$];
    l2_item        late[$];
    l2_drain_round round;
    int            waited = 0;
    held_misses(2, early_lines, early);
    raise();
    env.wait_cycles($urandom_range(3, 15));
    abandon("first");
    held_misses(2, late_lines, late);
    stream(1);
    env.wait_cycles($urandom_range(5, 20));
    raise();
    round = env.drains[port].chain.rounds[$];
    env.wait_cycles($urandom_range(5, 15));
    release_lines(early_lines);
    while (any_open(early) && waited < 300) begin
      @(env.cycle_done);
      waited++;
    end
    check(!any_open(early), $sformatf("port %0d: released misses not answered", port));
    env.wait_cycles($urandom_range(3, 12));
    abandon("second");
    env.drains[port].bound_flips(env.drains[port].chain);
    check(round.flip_hi <= round.fall,
          $sformatf("port %0d: second drain abandoned in %0d without a sure flip (bound %0d)", port, round.fall,
                    round.flip_hi));
    env.wait_cycles($urandom_range(2, 20));
    raise();
    env.wait_cycles($urandom_range(10, 30));
    check(env.drains[port].waiting,
          $sformatf("port %0d: drain acknowledged while stores ahead of the last flip were held", port));
    release_lines(late_lines);
    wait_ack("third");
    stream(0);
    report_round("abandoned after its flip");
  endtask

  task body();
    int unsigned ports[$] = '{16, 3, 18, 9, 19, 12};
    void'($value$plusargs("PORT=%d", port));
    if (port == 0) port = ports[$urandom_range(ports.size() - 1)];
    for (int i = 0; i < 8; i++) resident.push_back(line_at(i % 4, 58, 1 + i));
    warm(resident);
    sh.pool = resident;
    if ($urandom_range(1)) env.ports[port].ready_permille = 800;
    $display("port %0d, response ready %0d per mille", port, env.ports[port].ready_permille);
    once();
    twice();
    after_flip();
    once();
  endtask

endclass

// ============================================================================
// Drain request falling between clock edges
// ============================================================================
// The request falls part way through its rise cycle or the cycle after,
// while the port hands over a WRITE in one or both of them. The drains that
// follow must wait for every earlier store of the port and meet their bound.
class l2_test_drain_fall_between_edges extends l2_test;

  int unsigned ports    [$];
  line_t       resident [$];
  int unsigned next_tag = 90;
  int unsigned limit    = 1000;
  int unsigned placed   [2][3];
  int unsigned low_acks;
  int unsigned abandoned;

  function new(l2_env env);
    super.new(env);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Cycles named from the rise: t (0), t + 1 (1) or both (2)
  function string cycle_name(int unsigned which);
    if (which == 0) return "t";
    if (which == 1) return "t + 1";
    return "t and t + 1";
  endfunction

  function l2_item resident_write(int unsigned port, bit empty_mask = 0);
    line_t       line = resident[$urandom_range(resident.size() - 1)];
    logic [15:0] mask = empty_mask ? 16'h0000 : 16'($urandom_range(16'hffff, 1));
    return send(port, L2_WRITE, line_address(line) | 32'({$urandom_range(3), 4'd0}), 0, mask, random_data());
  endfunction

  // A store miss on a fresh line, its fill held at the memory port
  task held_store(int unsigned port, output l2_item item, output line_t line);
    int waited = 0;
    line = line_at(port % NumBanks, 44 + next_tag % 8, next_tag);
    next_tag++;
    env.axi.hold_line[line] = 1;
    if ($urandom_range(1)) item = send(port, L2_WRITE, line_address(line), 0, '1, random_data());
    else item = send(port, L2_FETCH_ADD, line_address(line) + 32'h8, 1, '1, {64'd0, 64'd1});
    while (!env.axi.read_open(line) && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    check(item.hs >= 0 && env.axi.read_open(line),
          $sformatf("port %0d: %s not handed over or its fill not read", port, item.image()));
  endtask

  task wait_ack(int unsigned port, string what);
    int waited = 0;
    while (env.drains[port].waiting && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    check(!env.drains[port].waiting,
          $sformatf("port %0d: %s: drain not acknowledged within %0d cycles", port, what, limit));
  endtask

  // ==========================================================================
  // One case
  // ==========================================================================
  task one_case(int unsigned port, bit fall_at_flip, int unsigned stores_at, bit earlier);
    l2_drain       drain      = env.drains[port];
    bit            reset_port = earlier && $urandom_range(2) == 0;
    l2_item        held;
    line_t         held_line;
    l2_item        at_rise;
    l2_item        at_flip;
    l2_item        probe[$];
    l2_drain_round round;
    l2_drain_round next[$];
    longint        rise;
    string         what;

    what = $sformatf("port %0d, fall in %s, WRITE in %s, ", port, cycle_name(fall_at_flip), cycle_name(stores_at));
    if (!earlier) what = {what, "nothing outstanding"};
    else if (reset_port) what = {what, "held store discarded by a port reset"};
    else what = {what, "held store"};
    if (earlier) held_store(port, held, held_line);

    // Rise in t with the WRITEs and the fall
    @(env.cycle_done);
    rise                = sh.cycle + 2;
    drain.raise_request = 1;
    drain.drop_between  = !fall_at_flip;
    if (stores_at != 1) at_rise = resident_write(port);
    @(env.cycle_done);
    drain.drop_between = fall_at_flip;
    if (stores_at != 0) at_flip = resident_write(port);
    env.wait_cycles(DrainLowAcks + 2);

    round = drain.ended;
    if (round == null || round.rise != rise || round.fall != rise + fall_at_flip || !round.fall_late) begin
      check(0, $sformatf("%s: drain request not raised in %0d and dropped between edges as planned", what, rise));
      return;
    end
    if ((at_rise == null || at_rise.hs == rise) && (at_flip == null || at_flip.hs == rise + 1))
      placed[fall_at_flip][stores_at]++;
    else
      $display("%s: WRITE handshakes in %0d and %0d, not in %0d and %0d", what, at_rise != null ? at_rise.hs : -1,
               at_flip != null ? at_flip.hs : -1, rise, rise + 1);
    if (round.acked) begin
      low_acks++;
      $display("case: %s: acknowledged in t + %0d, after the fall", what, round.finish - rise);
    end else begin
      abandoned++;
      $display("case: %s: abandoned", what);
    end

    // The next drains, each behind a store or an error answer or neither
    for (int n = 0; n < 2; n++) begin
      string step = $sformatf("%s, drain %0d after the fall", what, n + 1);
      if (n > 0 || $urandom_range(1)) env.wait_cycles($urandom_range(1, 6));
      case ($urandom_range(2))
        0: void'(resident_write(port));
        1: void'(resident_write(port, 1));
        default: ;
      endcase
      drain.raise_request = 1;
      env.wait_cycles(2);
      check(drain.waiting, $sformatf("%s: drain request not raised", step));
      if (held != null && env.axi.hold_line.exists(held_line)) begin
        env.wait_cycles($urandom_range(5, 20));
        check(drain.waiting, $sformatf("%s: acknowledged while %s, handed over before its rise, was held", step,
                                       held.image()));
        if (reset_port) begin
          env.port_reset_left[port] = 2;
          env.port_resets++;
        end
        env.axi.hold_line.delete(held_line);
      end
      wait_ack(port, step);
      if (drain.last_round != null && drain.last_round.acked && !drain.last_round.acked_low)
        next.push_back(drain.last_round);
    end

    // The port still takes and answers requests
    probe.push_back(send(port, L2_READ, line_address(resident[0]), 0, '1));
    probe.push_back(resident_write(port));
    foreach (probe[i]) wait_item(probe[i], limit);

    // Acknowledgments against their bounds, once every store has settled
    quiesce(limit);
    drain.settle(0);
    foreach (next[i]) begin
      longint due = drain.deadline(next[i]);
      if (due >= Never)
        $display("measure: %s, drain %0d acknowledged %0d cycles after its rise, no bound (a store discarded)", what,
                 i + 1, next[i].finish - next[i].rise);
      else
        $display("measure: %s, drain %0d acknowledged %0d cycles after its rise, bound %0d, flip %0d to %0d", what,
                 i + 1, next[i].finish - next[i].rise, due - next[i].rise, next[i].flip_lo - next[i].rise,
                 next[i].flip_hi - next[i].rise);
      check(next[i].finish <= due, $sformatf("%s: drain %0d acknowledged in %0d, after its bound %0d", what, i + 1,
                                             next[i].finish, due));
    end
  endtask

  task body();
    int unsigned pick[$] = '{0, 5, 11, 15, 16, 17, 18, 19};
    int unsigned count = 3;
    int unsigned port;
    void'($value$plusargs("WATCHDOG=%d", limit));
    void'($value$plusargs("PORTS=%d", count));
    if ($value$plusargs("PORT=%d", port)) begin
      ports.push_back(port);
    end else begin
      for (int i = pick.size() - 1; i > 0; i--) begin
        int unsigned j = $urandom_range(i);
        int unsigned swap = pick[i];
        pick[i] = pick[j];
        pick[j] = swap;
      end
      for (int i = 0; i < count && i < pick.size(); i++) ports.push_back(pick[i]);
    end
    for (int i = 0; i < 8; i++) resident.push_back(line_at(i % 4, 62, 1 + i));
    warm(resident);

    // Every fall, store and earlier-store case on each port, in random order
    foreach (ports[i]) begin
      int unsigned cases[$];
      for (int c = 0; c < 12; c++) cases.push_back(c);
      for (int c = cases.size() - 1; c > 0; c--) begin
        int unsigned j = $urandom_range(c);
        int unsigned swap = cases[c];
        cases[c] = cases[j];
        cases[j] = swap;
      end
      foreach (cases[k]) one_case(ports[i], cases[k] / 6, (cases[k] / 2) % 3, cases[k] % 2);
    end

    $display("measure: %0d drain requests dropped between edges, %0d acknowledged after the fall, %0d abandoned",
             low_acks + abandoned, low_acks, abandoned);
    for (int f = 0; f < 2; f++)
      for (int m = 0; m < 3; m++)
        check(placed[f][m] > 0, $sformatf("no case with the fall in %s and the WRITE in %s placed as planned",
                                          cycle_name(f), cycle_name(m)));
  endtask

endclass

// ============================================================================
// Port resets in a row around one request held at the memory port
// ============================================================================
class l2_test_reset_epochs extends l2_test;

  line_t       resident [$];
  l2_item      sent     [$];
  l2_item      held;
  line_t       held_line;
  int unsigned port;
  bit          watching;

  function new(l2_env env);
    super.new(env);
  endfunction

  // ==========================================================================
  // Epoch checks
  // ==========================================================================
  // The held request is surely in flight until its fill's data-out stage
  function bit held_in_flight(longint cycle);
    if (held == null || held.resolved() && !held.discarded) return 0;
    if (env.axi.read_open(held_line) || !env.axi.last_r_cycle.exists(held_line)) return 1;
    return cycle <= env.axi.last_r_cycle[held_line] + MissLatency - 2;
  endfunction

  // No request of the epoch that the next reset would enter can still be in
  // flight. The bounds hold only with the rest of the block idle.
  function bit next_epoch_free(longint cycle);
    int unsigned next = (env.ports[port].epoch + 1) % 4;
    foreach (sent[i]) begin
      l2_item item = sent[i];
      if (item.hs < 0 || item.epoch != next || item.answered) continue;
      if (!item.discarded) return 0;
      if (item == held) begin
        if (env.axi.read_open(held_line) || !env.axi.last_r_cycle.exists(held_line)) return 0;
        if (cycle <= env.axi.last_r_cycle[held_line] + MissLatency + 2) return 0;
      end else if (cycle <= item.hs + HitLatency + 2) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task watch();
    while (watching) begin
      longint cycle;
      @(env.cycle_done);
      cycle = sh.cycle;
      foreach (sent[i]) begin
        l2_item item = sent[i];
        if (item.hs != cycle || item == held) continue;
        if (held != null && held_in_flight(cycle) && (item.epoch + 1) % 4 == held.epoch)
          check(0, $sformatf("port %0d: %s taken in epoch %0d while %s of epoch %0d is in flight", port,
                             item.image(), item.epoch, held.image(), held.epoch));
      end
      if (env.ports[port].reset_end == cycle && !env.ports[port].in_reset) begin
        l2_item waiting = env.ports[port].current;
        if (waiting != null && waiting.presented <= cycle && waiting.hs < 0 && next_epoch_free(cycle))
          check(0, $sformatf("port %0d: %s not taken in the first cycle after its reset, epoch %0d free", port,
                             waiting.image(), (env.ports[port].epoch + 1) % 4));
      end
    end
  endtask

  function l2_item offer(logic [4:0] op, line_t line, string what);
    l2_item item = send(port, op, line_address(line) + 32'h10 * $urandom_range(3), 0, '1, random_data());
    item.label = what;
    sent.push_back(item);
    return item;
  endfunction

  // ==========================================================================
  // One run of resets
  // ==========================================================================
  task one(int unsigned gap, int unsigned low, int unsigned resets, int unsigned offer_permille,
           line_t cold);
    l2_item reused;
    l2_item again;
    longint start;
    longint released;
    longint first = -1;
    int     waited = 0;

    $display("port %0d: %0d resets of %0d cycles, %0d cycles apart, offers %0d per mille", port, resets, low,
             gap, offer_permille);
    sent.delete();
    held_line = cold;
    env.axi.hold_line[cold] = 1;
    held = offer(L2_READ_LINE, cold, "held");
    while ((held.hs < 0 || !env.axi.read_open(cold)) && waited < 200) begin
      @(env.cycle_done);
      waited++;
    end
    check(env.axi.read_open(cold), $sformatf("port %0d: no fill read for %s", port, held.image()));
    env.wait_cycles($urandom_range(2, 10));

    // Resets on a fixed schedule, each set two cycles ahead of its start.
    // A request queued the cycle before a reset is presented through it, so
    // it may be taken in the first cycle after.
    start = sh.cycle + 3;
    for (int r = 0; r < resets; r++) begin
      while (sh.cycle < start - 2) @(env.cycle_done);
      env.port_reset_left[port] = low;
      env.port_resets++;
      @(env.cycle_done);
      if (r == resets - 1) begin
        reused = offer($urandom_range(1) ? L2_WRITE : L2_READ, resident[$urandom_range(resident.size() - 1)],
                       "reused tag");
        reused.tag       = held.tag;
        reused.fixed_tag = 1;
      end else if (env.ports[port].current == null && env.ports[port].directed.size() == 0 &&
                   $urandom_range(999) < offer_permille) begin
        void'(offer(r % 2 ? L2_WRITE : L2_READ, resident[r % resident.size()], "between resets"));
      end
      @(env.cycle_done);
      check(env.ports[port].in_reset, $sformatf("port %0d: reset %0d not started in %0d", port, r, start));
      start += low + gap;
    end

    // The fill is let go well after the last reset
    while (sh.cycle < start - gap) @(env.cycle_done);
    env.wait_cycles($urandom_range(20, 40));
    check(held_in_flight(sh.cycle), $sformatf("port %0d: held request no longer in flight", port));
    env.axi.hold_line.delete(cold);
    waited = 0;
    while (!env.axi.last_r_cycle.exists(cold) && waited < 200) begin
      @(env.cycle_done);
      waited++;
    end
    released = env.axi.last_r_cycle.exists(cold) ? env.axi.last_r_cycle[cold] : sh.cycle;
    wait_item(reused, 400);
    check(reused.answered && reused.got_status == L2_ST_OK,
          $sformatf("port %0d: %s not answered after the resets", port, reused.image()));
    if (reused.answered)
      measure($sformatf("port %0d reused tag answered at the hit latency", port),
              reused.first_visible - reused.hs, HitLatency);

    // A request held back by the epoch rule is taken soon after the fill
    foreach (sent[i]) if (sent[i].hs > released && (first < 0 || sent[i].hs < first)) first = sent[i].hs;
    if (first >= 0) begin
      $display("measure: port %0d ready %0d cycles after the held fill's last R beat", port, first - released);
      check(first <= released + MissLatency + 2,
            $sformatf("port %0d: first request after the held fill taken %0d cycles after its last R beat, expected at most %0d",
                      port, first - released, MissLatency + 2));
    end

    // The filled line with the same tag once more
    env.wait_cycles(2 * MissLatency);
    again = offer(L2_READ, cold, "after the resets");
    again.tag       = held.tag;
    again.fixed_tag = 1;
    wait_item(again);
    quiesce();
  endtask

  task body();
    int unsigned gap;
    int unsigned low;
    int unsigned resets;
    int unsigned offers[3] = '{0, 1000, 500};
    int unsigned seed = 0;
    void'($value$plusargs("SEED=%d", seed));
    for (int i = 0; i < 8; i++) resident.push_back(line_at(i % 4, 52, 1 + i));
    warm(resident);
    watching = 1;
    fork
      watch();
    join_none
    for (int round = 0; round < 3; round++) begin
      int unsigned offer_permille = offers[(seed + round) % 3];
      gap    = round == 0 ? 1 : $urandom_range(2, 5);
      low    = 1 + (seed + round) % 3;
      resets = 5 + (seed + round) % 4;
      void'($value$plusargs("GAP=%d", gap));
      void'($value$plusargs("LOW=%d", low));
      void'($value$plusargs("RESETS=%d", resets));
      void'($value$plusargs("OFFER=%d", offer_permille));
      port = 2 + 5 * round + seed % 4;
      one(gap, low, resets, offer_permille, line_at((round + seed) % NumBanks, 53 + round, 30 + seed));
    end
    watching = 0;
  endtask

endclass
