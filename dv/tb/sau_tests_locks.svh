// ============================================================================
// sau_tests_locks.svh
// Skip loop, reset, drain and take-order cycle tests
// ============================================================================

  // ==========================================================================
  // Common helpers
  // ==========================================================================
  typedef enum int {
    ACT_SEND,
    ACT_RESET,
    ACT_ACK,
    ACT_COMMAND
  } lock_action_e;

  // Stimulus placed in one cycle of the test thread
  class lock_action;
    lock_action_e kind;
    longint       at;
    int unsigned  port;
    sau_item      item;
    sau_apb_item  command;
    int unsigned  cycles;
  endclass

  class lock_cycle_test extends sau_test;

    int unsigned  seen [string];
    lock_action   actions [$];
    longint       rise_cycle [NumReq][$];
    bit           drain_prev [NumReq];

    function new(sau_env env);
      super.new(env);
    endfunction

    // Case counters
    function void count(string name);
      if (seen.exists(name)) seen[name]++;
      else seen[name] = 1;
    endfunction

    function void require(string names [$]);
      foreach (names[i]) begin
        int unsigned hits = seen.exists(names[i]) ? seen[names[i]] : 0;
        $display("case %s: %0d", names[i], hits);
        check(hits > 0, $sformatf("cycle %0d case %s: never reached", env.cycle, names[i]));
      end
    endfunction

    // The test thread acts at the end of a cycle, and its stimulus reaches
    // the ports two cycles later. A request sent in cycle c is therefore at
    // its port head from c + 3, a reset set in c puts the requester in reset
    // from c + 3, and an acknowledgment placed in c can be driven from c + 2.
    function void plan_send(int unsigned port, sau_item item, longint stamp);
      lock_action action = new();
      action.kind = ACT_SEND;
      action.at   = stamp - 3;
      action.port = port;
      action.item = item;
      actions.push_back(action);
    endfunction

    function void plan_reset(int unsigned port, longint first, int unsigned cycles);
      lock_action action = new();
      action.kind   = ACT_RESET;
      action.at     = first - 3;
      action.port   = port;
      action.cycles = cycles;
      actions.push_back(action);
    endfunction

    function void plan_ack(int unsigned port, longint ack_cycle);
      lock_action action = new();
      action.kind   = ACT_ACK;
      action.at     = ack_cycle - 2;
      action.port   = port;
      action.cycles = 2;
      actions.push_back(action);
    endfunction

    // A command put in cycle c has its setup phase in c + 2 and is offered
    // to its bank from c + 4
    function void plan_command(sau_apb_item item, longint stamp);
      lock_action action = new();
      action.kind    = ACT_COMMAND;
      action.at      = stamp - 4;
      action.command = item;
      actions.push_back(action);
    endfunction

    // Play the planned actions cycle by cycle, then forget them
    task play(longint until_cycle);
      longint last = until_cycle;
      foreach (actions[i]) begin
        check(actions[i].at >= env.cycle,
              $sformatf("cycle %0d test: action of port %0d planned for cycle %0d is already past",
                        env.cycle, actions[i].port, actions[i].at));
        if (actions[i].at > last) last = actions[i].at;
      end
      while (1) begin
        foreach (actions[i]) begin
          if (actions[i].at == env.cycle) begin
            case (actions[i].kind)
              ACT_SEND:  env.send(actions[i].port, actions[i].item);
              ACT_RESET: begin
                logic [NumReq-1:0] mask = '0;
                mask[actions[i].port] = 1'b1;
                env.resets.requester_reset(mask, actions[i].cycles);
              end
              ACT_COMMAND: env.apb.requests.put(actions[i].command);
              default:   env.l2.ack_at(actions[i].port, env.cycle + longint'(actions[i].cycles));
            endcase
          end
        end
        if (env.cycle >= last) break;
        step();
      end
      actions.delete();
    endtask

    // Rise cycles of every drain request, kept from the start of the body
    task start_monitor();
      fork
        forever begin
          @(env.cycle_done);
          for (int r = 0; r < NumReq; r++) begin
            bit level = env.last_out.drain_req[r] === 1'b1;
            if (level && !drain_prev[r]) rise_cycle[r].push_back(env.cycle);
            drain_prev[r] = level;
          end
        end
      join_none
    endtask

    task step();
      env.wait_cycles(1);
    endtask

    task steps(int unsigned count);
      repeat (count) step();
    endtask

    task step_until(longint at_cycle);
      while (env.cycle < at_cycle) step();
    endtask

    function longint first_rise(int unsigned r, longint from_cycle);
      for (int i = 0; i < rise_cycle[r].size(); i++) if (rise_cycle[r][i] >= from_cycle) return rise_cycle[r][i];
      return -1;
    endfunction

    task wait_done(sau_item item);
      while (!item.done) step();
    endtask

    task wait_rise(int unsigned r, longint from_cycle);
      for (int i = 0; i < 200 && first_rise(r, from_cycle) < 0; i++) step();
      check(first_rise(r, from_cycle) >= 0,
            $sformatf("cycle %0d port drain_req_o[%0d]: no rise after cycle %0d", env.cycle, r, from_cycle));
    endtask

    task run_request(int unsigned port, sau_item item);
      env.send(port, item);
      wait_done(item);
    endtask

    task grant(int unsigned port, logic [7:0] lock, output logic [7:0] ticket);
      sau_item item = lock_op(OP_TAKE, lock);
      run_request(port, item);
      ticket = item.rsp.data[7:0];
      check(item.rsp.status == ST_OK && item.rsp.data[TakeGrantedBit] === 1'b1,
            $sformatf("cycle %0d port rsp_o[%0d]: take of lock %0d expected granted, seen status 0x%0h data 0x%0h",
                      item.rsp_cycle, port, lock, item.rsp.status, item.rsp.data));
    endtask

    task wait_on(int unsigned port, logic [7:0] lock, logic [7:0] ticket);
      sau_item item = lock_op(OP_TAKE, lock);
      run_request(port, item);
      check(item.rsp.status == ST_OK && item.rsp.data[TakeGrantedBit] === 1'b0 && item.rsp.data[7:0] == ticket,
            $sformatf("cycle %0d port rsp_o[%0d]: take of lock %0d expected waiting ticket %0d, seen status 0x%0h data 0x%0h",
                      item.rsp_cycle, port, lock, ticket, item.rsp.status, item.rsp.data));
    endtask

    task expect_op(int unsigned port, sau_op_e op, logic [7:0] lock, sau_status_e status, string what);
      sau_item item = lock_op(op, lock);
      run_request(port, item);
      check(item.rsp.status == status,
            $sformatf("cycle %0d port rsp_o[%0d]: %s of lock %0d expected status 0x%0h, seen 0x%0h",
                      item.rsp_cycle, port, what, lock, status, item.rsp.status));
    endtask

    // Response in exactly the given cycle
    function void expect_rsp(sau_item item, longint at_cycle, string what);
      check(item.done && !item.killed && item.rsp_cycle == at_cycle,
            $sformatf("cycle %0d port rsp_o[%0d]: %s expected its response in cycle %0d, seen in %0d (taken in %0d)",
                      item.rsp_cycle, item.port, what, at_cycle, item.rsp_cycle, item.hs_cycle));
    endfunction

    function void expect_no_bcast(logic [7:0] lock, longint first, longint last, string what);
      check(bcast_count(lock, first, last) == 0,
            $sformatf("cycle %0d port bcast_o[%0d]: %s, lock %0d broadcast between cycles %0d and %0d",
                      last, int'(lock) % NumBanks, what, lock, first, last));
    endfunction

  endclass

  // ==========================================================================
  // lock_skip
  // ==========================================================================
  // Skip loops of 0, 1, several and num_req - 1 skips through every kind of
  // canceled ticket, started by a completion or a force-advance, with takes
  // on the same bank offered through the busy cycles. A random phase with
  // short waits and requester resets follows.
  typedef enum int {
    SKIP_RECORD,
    SKIP_ENTRY,
    SKIP_RESET_STEP,
    SKIP_RESET_EARLY
  } skip_kind_e;

  class test_lock_skip extends lock_cycle_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task round(int unsigned skips, int unsigned cause);
      int unsigned ports [$];
      int unsigned bank = $urandom_range(NumBanks - 1);
      logic [7:0]  used [$];
      logic [7:0]  lock;
      logic [7:0]  blocker;
      logic [7:0]  ticket;
      logic [7:0]  blocker_ticket;
      int unsigned probe_ports [$];
      longint      probe_stamps [$];
      sau_item     probes [$];
      skip_kind_e  kinds [$];
      int unsigned holder;
      int          live = -1;
      bit          live_reset;
      longint      ack_cycle;
      longint      accept;
      longint      done;
      longint      next_free;
      int unsigned candidates [$];
      int unsigned rotation = $urandom_range(3);
      sau_apb_item force_item;

      for (int r = 0; r < NumReq; r++) ports.push_back(r);
      ports.shuffle();
      holder = ports[0];
      lock = bank_lock(bank, used);
      used.push_back(lock);
      blocker = bank_lock($urandom_range(NumBanks - 1), used);
      used.push_back(blocker);
      env.l2.manual[holder] = 1;

      grant(holder, lock, ticket);
      grant(holder, blocker, blocker_ticket);

      // Skipped tickets, one per requester in ticket order
      for (int j = 1; j <= skips; j++) begin
        int unsigned r = ports[j];
        skip_kind_e  kind = skip_kind_e'((j + rotation) % 4);
        if (skips >= NumReq - 3 && j <= 5) kind = SKIP_RECORD;
        if (kind == SKIP_ENTRY) begin
          wait_on(r, blocker, blocker_ticket + 8'(count_kind(kinds, SKIP_ENTRY) + 1));
          expect_op(r, OP_CANCEL, blocker, ST_OK, "cancel into the record");
        end
        wait_on(r, lock, ticket + 8'(j));
        if (kind inside {SKIP_RECORD, SKIP_ENTRY}) expect_op(r, OP_CANCEL, lock, ST_OK, "cancel");
        kinds.push_back(kind);
      end
      if (skips < NumReq - 1 && $urandom_range(3) != 0) begin
        live = ports[skips + 1];
        live_reset = $urandom_range(2) == 0;
        wait_on(live, lock, ticket + 8'(skips + 1));
      end

      // Advance in a known cycle: a completion acknowledged in accept - 1,
      // or a force-advance of the held or releasing lock offered in accept
      if (cause != 1) begin
        expect_op(holder, OP_RELEASE, lock, ST_OK, "release");
        wait_rise(holder, env.cycle - 8);
      end
      ack_cycle = env.cycle + 6;
      accept    = ack_cycle + 1;
      done      = accept + 3 + skips;
      if (cause == 0) plan_ack(holder, ack_cycle);
      else begin
        force_item = new(1, RegCmd, {15'd0, 1'b1, ticket, lock});
        plan_command(force_item, accept);
      end

      // Resets placed on the loop steps: step j reaches ticket + j in accept + 1 + j
      foreach (kinds[i]) begin
        int unsigned j = i + 1;
        if (kinds[i] == SKIP_RESET_STEP) plan_reset(ports[j], accept + 1 + j, $urandom_range(3, 1));
        if (kinds[i] == SKIP_RESET_EARLY) plan_reset(ports[j], accept + j, $urandom_range(3, 1));
      end
      if (live >= 0 && live_reset) plan_reset(live, done, 1);

      // Takes of free locks of the bank offered through the busy cycles
      foreach (kinds[i]) if (kinds[i] == SKIP_RECORD) candidates.push_back(ports[i + 1]);
      for (int j = skips + 2; j < NumReq; j++) candidates.push_back(ports[j]);
      candidates.shuffle();
      for (int i = 0; i < candidates.size() && i < 4; i++) begin
        sau_item    item;
        logic [7:0] probe_lock = bank_lock(bank, used);
        longint     stamp = accept + 1 + longint'($urandom_range(skips + 2));
        used.push_back(probe_lock);
        item = lock_op(OP_TAKE, probe_lock);
        plan_send(candidates[i], item, stamp);
        probe_ports.push_back(candidates[i]);
        probe_stamps.push_back(stamp);
        probes.push_back(item);
      end
      play(done + 2);
      foreach (probes[i]) wait_done(probes[i]);
      steps(4);
      if (cause != 0) begin
        while (!force_item.done) step();
        check(force_item.slverr === 1'b0 && force_item.end_cycle == accept + 2,
              $sformatf("cycle %0d port pready_o: force-advance offered in %0d expected done in %0d without error, seen %0d error %b",
                        env.cycle, accept, accept + 2, force_item.end_cycle, force_item.slverr));
        count(cause == 1 ? "force-advance of a held lock over skips" : "force-advance of a releasing lock over skips");
      end

      // Broadcast at accept + 3 + k and a silent lane before it
      expect_bcast(lock, ticket + 8'(skips + 1), done, $sformatf("advance with %0d skips", skips));
      check(lane_count(bank, accept, done - 1) == 0,
            $sformatf("cycle %0d port bcast_o[%0d]: broadcast during the skip loop of lock %0d (cycles %0d to %0d)",
                      env.cycle, bank, lock, accept, done - 1));

      // The bank takes the waiting events by age, then requester, from accept + 3 + k
      next_free = done;
      for (int n = 0; n < probes.size(); n++) begin
        int best = -1;
        foreach (probes[i]) begin
          if (probe_stamps[i] >= 0 &&
              (best < 0 || probe_stamps[i] < probe_stamps[best] ||
               (probe_stamps[i] == probe_stamps[best] && probe_ports[i] < probe_ports[best]))) best = i;
        end
        if (probe_stamps[best] > next_free) next_free = probe_stamps[best];
        check(probes[best].hs_cycle == probe_stamps[best] - 1,
              $sformatf("cycle %0d port req_ready_o[%0d]: probe expected taken in %0d, seen %0d",
                        env.cycle, probe_ports[best], probe_stamps[best] - 1, probes[best].hs_cycle));
        expect_rsp(probes[best], next_free + 4,
                   $sformatf("take offered in %0d to a bank busy until %0d", probe_stamps[best], done - 1));
        if (probe_stamps[best] < done) count("event held through the loop");
        if (probe_stamps[best] < done && next_free == done) count("event accepted in the first free cycle");
        probe_stamps[best] = -1;
        next_free++;
      end

      // Counts of what the round reached
      case (skips)
        0:          count("skips 0");
        1:          count("skips 1");
        NumReq - 1: count("skips max");
        default:    count("skips several");
      endcase
      foreach (kinds[i]) begin
        case (kinds[i])
          SKIP_RECORD:     count("skip of a canceled record");
          SKIP_ENTRY:      count("skip of a canceled wait entry");
          SKIP_RESET_STEP: count("skip of a waiter whose reset starts in the step");
          default:         count("skip of a waiter reset one cycle before the step");
        endcase
      end
      if (live >= 0 && live_reset) count("grant to a waiter whose reset starts after the step");
      if (live >= 0) expect_lock(lock, LOCK_HELD, live, "after the hand-off");
      else expect_lock(lock, LOCK_FREE, -1, "after a loop that ends free");

      env.l2.release_manual();
      steps(10);
      foreach (used[i]) scrub_lock(used[i]);
      steps(10);
    endtask

    function int unsigned count_kind(skip_kind_e kinds [$], skip_kind_e kind);
      int unsigned total = 0;
      foreach (kinds[i]) if (kinds[i] == kind) total++;
      return total;
    endfunction

    task random_phase();
      longint      last_serving [int];
      int unsigned skipped = 0;
      int unsigned first = env.shared.bcasts.size();
      int unsigned base = 4 * $urandom_range(60);
      foreach (env.agents[r]) begin
        env.agents[r].knobs.weight_atomic = 0;
        env.agents[r].knobs.weight_lock   = 80;
        env.agents[r].knobs.weight_db     = 0;
        env.agents[r].knobs.weight_error  = 5;
        env.agents[r].knobs.lock_pool     = 6;
        env.agents[r].knobs.lock_base     = base;
        env.agents[r].knobs.hold_max      = 12;
        env.agents[r].knobs.patience_min  = 2;
        env.agents[r].knobs.patience_max  = 30;
        env.agents[r].knobs.cancel_pct    = 40;
      end
      env.supervisor_on   = 1;
      env.l2.min_delay    = 0;
      env.l2.max_delay    = 6;
      env.apb.random_force = 1;
      env.resets.random_rate = 20;
      env.set_random(1);
      env.apb.random_on = 1;
      steps(6000);
      env.resets.random_rate = 0;
      env.quiesce();
      env.apb.random_force = 0;

      // Skip counts seen at the ports, from consecutive broadcasts of a lock
      for (int i = first; i < env.shared.bcasts.size(); i++) begin
        int key = int'(env.shared.bcasts[i].lock);
        if (last_serving.exists(key) && 8'(env.shared.bcasts[i].serving - 8'(last_serving[key])) > 8'd1) skipped++;
        last_serving[key] = env.shared.bcasts[i].serving;
      end
      $display("lock_skip: %0d broadcasts in the random phase, %0d after skips",
               env.shared.bcasts.size() - first, skipped);
      if (skipped > 0) count("random advances with skips");
    endtask

    task body();
      int unsigned lengths [$] = '{0, 1, NumReq - 1, 2, 5, 0, 1, NumReq - 1, 3, NumReq - 1, 0, 1};
      start_monitor();
      env.supervisor_on = 0;
      lengths.push_back($urandom_range(NumReq - 1));
      lengths.push_back($urandom_range(NumReq - 1));
      foreach (lengths[i]) round(lengths[i], i % 3);
      random_phase();
      require('{"skips 0", "skips 1", "skips several", "skips max",
                "skip of a canceled record", "skip of a canceled wait entry",
                "skip of a waiter whose reset starts in the step",
                "skip of a waiter reset one cycle before the step",
                "grant to a waiter whose reset starts after the step",
                "event held through the loop", "event accepted in the first free cycle",
                "force-advance of a held lock over skips", "force-advance of a releasing lock over skips",
                "random advances with skips"});
    endtask

  endclass

  // ==========================================================================
  // lock_reset_meet
  // ==========================================================================
  // A requester whose canceled record holds a ticket of lock A waits on lock
  // B. The skip loop of A frees the record in step s, and the requester
  // enters reset, or its cancel of B on another bank executes, in s - 1, s
  // or s + 1. Only s + 1 finds the record free, moves the ticket of B there
  // and frees the wait entry.
  class test_lock_reset_meet extends lock_cycle_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      start_monitor();
      env.supervisor_on = 0;
      for (int round = 0; round < 18; round++) begin
        int unsigned ports [$];
        int          offset = (round % 3) - 1;
        bit          by_cancel = (round / 3) % 2 == 1;
        sau_item     cancel = null;
        int unsigned ahead = $urandom_range(2);
        int unsigned holder_a;
        int unsigned holder_b;
        int unsigned subject;
        logic [7:0]  used [$];
        logic [7:0]  lock_a;
        logic [7:0]  lock_b;
        logic [7:0]  spare;
        logic [7:0]  ticket_a;
        logic [7:0]  ticket_b;
        logic [7:0]  ticket;
        bit          moved;
        longint      ack_cycle;
        longint      accept;
        longint      step_cycle;
        longint      ack_b;
        sau_item     item;

        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();
        holder_a = ports[0];
        holder_b = ports[1];
        subject  = ports[2];
        lock_a = bank_lock($urandom_range(NumBanks - 1), used);
        used.push_back(lock_a);
        lock_b = bank_lock((int'(lock_a) + 1 + $urandom_range(NumBanks - 2)) % NumBanks, used);
        used.push_back(lock_b);
        spare = bank_lock($urandom_range(NumBanks - 1), used);
        used.push_back(spare);
        env.l2.manual[holder_a] = 1;
        env.l2.manual[holder_b] = 1;

        // Canceled tickets of others, then the subject's ticket in its record
        grant(holder_a, lock_a, ticket_a);
        grant(holder_b, lock_b, ticket_b);
        for (int i = 1; i <= ahead; i++) begin
          wait_on(ports[2 + i], lock_a, ticket_a + 8'(i));
          expect_op(ports[2 + i], OP_CANCEL, lock_a, ST_OK, "cancel");
        end
        wait_on(subject, lock_a, ticket_a + 8'(ahead + 1));
        expect_op(subject, OP_CANCEL, lock_a, ST_OK, "cancel into the record");
        wait_on(subject, lock_b, ticket_b + 8'd1);

        // The loop of A reaches the subject's ticket in step s
        expect_op(holder_a, OP_RELEASE, lock_a, ST_OK, "release of A");
        wait_rise(holder_a, env.cycle - 8);
        ack_cycle  = env.cycle + 6;
        accept     = ack_cycle + 1;
        step_cycle = accept + 2 + ahead;
        plan_ack(holder_a, ack_cycle);
        if (by_cancel) begin
          cancel = lock_op(OP_CANCEL, lock_b);
          plan_send(subject, cancel, step_cycle + offset - 1);
        end else begin
          plan_reset(subject, step_cycle + offset, $urandom_range(2, 1));
        end
        play(step_cycle + 6);
        steps(4);
        expect_bcast(lock_a, ticket_a + 8'(ahead + 2), step_cycle + 2, "loop over the record");
        if (by_cancel) begin
          wait_done(cancel);
          expect_rsp(cancel, step_cycle + offset + 3, "cancel executed against the record's step");
          check(cancel.rsp.status == ST_OK && cancel.rsp.data[7:0] == ticket_b + 8'd1,
                $sformatf("cycle %0d port rsp_o[%0d]: cancel of lock %0d expected ST_OK ticket %0d, seen status 0x%0h data 0x%0h",
                          cancel.rsp_cycle, subject, lock_b, ticket_b + 8'd1, cancel.rsp.status, cancel.rsp.data));
        end
        case (offset)
          -1:      count({by_cancel ? "cancel" : "reset", " one cycle before the step that frees the record"});
          0:       count({by_cancel ? "cancel" : "reset", " in the step that frees the record"});
          default: count({by_cancel ? "cancel" : "reset", " one cycle after the step that frees the record"});
        endcase

        // The wait entry is busy unless the ticket of B moved to the record
        moved = offset > 0;
        steps(4);
        item = lock_op(OP_TAKE, spare);
        run_request(subject, item);
        check(item.rsp.status == (moved ? ST_OK : ST_WAIT_BUSY),
              $sformatf("cycle %0d port rsp_o[%0d]: take after a %s %0d cycles from the record's step expected status 0x%0h, seen 0x%0h",
                        item.rsp_cycle, subject, by_cancel ? "cancel" : "reset", offset,
                        moved ? ST_OK : ST_WAIT_BUSY, item.rsp.status));
        expect_op(subject, OP_TAKE, lock_b, moved ? ST_CANCEL_PENDING : ST_WAIT_BUSY, "take of B");

        // B skips the subject's ticket either way
        expect_op(holder_b, OP_RELEASE, lock_b, ST_OK, "release of B");
        wait_rise(holder_b, env.cycle - 8);
        ack_b = env.cycle + 2 + $urandom_range(3);
        env.l2.ack_at(holder_b, ack_b);
        step_until(ack_b + 8);
        expect_bcast(lock_b, ticket_b + 8'd2, ack_b + 5, "skip of the reset requester's ticket");
        expect_lock(lock_b, LOCK_FREE, -1, "after the skip");
        if (moved) expect_op(subject, OP_RELEASE, spare, ST_OK, "release of the spare lock");
        else grant(subject, spare, ticket);

        env.l2.release_manual();
        steps(20);
        foreach (used[i]) scrub_lock(used[i]);
        steps(10);
      end
      require('{"reset one cycle before the step that frees the record",
                "reset in the step that frees the record",
                "reset one cycle after the step that frees the record",
                "cancel one cycle before the step that frees the record",
                "cancel in the step that frees the record",
                "cancel one cycle after the step that frees the record"});
    endtask

  endclass

  // ==========================================================================
  // lock_drain
  // ==========================================================================
  // Release-queue room, the entries that a drain request covers,
  // completions of one requester on every bank at once, force-advances that
  // remove a queued release, and the quiet period after the block reset.
  class test_lock_drain extends lock_cycle_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    // Locks of the given banks, taken by one requester
    task hold_locks(int unsigned port, int unsigned banks [$], ref logic [7:0] used [$],
                    output logic [7:0] locks [$], output logic [7:0] tickets [$]);
      locks.delete();
      tickets.delete();
      foreach (banks[i]) begin
        logic [7:0] lock = bank_lock(banks[i], used);
        logic [7:0] ticket;
        used.push_back(lock);
        grant(port, lock, ticket);
        locks.push_back(lock);
        tickets.push_back(ticket);
      end
    endtask

    // Room: entries plus releases accepted in the cycle before stay below
    // the depth. The queue holds entries of banks 0 to 2 only, so the first
    // release left waiting (bank 3) is accepted as soon as completions leave.
    task room_case(int unsigned port, int unsigned filled);
      int unsigned depth = TbCfg.release_queue_depth;
      int unsigned burst = depth - filled + 1 + $urandom_range(1);
      int unsigned banks [$];
      logic [7:0]  used [$];
      logic [7:0]  locks [$];
      logic [7:0]  tickets [$];
      sau_item     items [$];
      longint      ack_cycle;
      longint      last_accept = -1;

      env.l2.manual[port] = 1;
      for (int i = 0; i < depth; i++) banks.push_back($urandom_range(2));
      for (int i = depth; i < filled + burst; i++) banks.push_back(3);
      hold_locks(port, banks, used, locks, tickets);
      for (int i = 0; i < filled; i++) expect_op(port, OP_RELEASE, locks[i], ST_OK, "release into the queue");
      for (int i = filled; i < filled + burst; i++) begin
        sau_item item = lock_op(OP_RELEASE, locks[i]);
        env.send(port, item);
        items.push_back(item);
      end
      steps(30);

      // Releases up to the depth go back to back, the rest wait
      foreach (items[i]) begin
        if (filled + i < depth) begin
          check(items[i].done && (i == 0 || items[i].rsp_cycle == last_accept + 5),
                $sformatf("cycle %0d port rsp_o[%0d]: release %0d behind %0d queued expected right after the one before (%0d), seen done %0b in %0d",
                          env.cycle, port, i, filled, last_accept + 5, items[i].done, items[i].rsp_cycle));
          last_accept = items[i].rsp_cycle - 4;
        end else begin
          check(!items[i].done,
                $sformatf("cycle %0d port rsp_o[%0d]: release %0d answered with %0d entries queued",
                          env.cycle, port, i, depth));
        end
      end
      if (filled < depth) count("release refused room by the release accepted the cycle before");
      if (filled == depth) count("release waiting at a full queue");

      // Completions leave at the end of their acceptance cycle
      ack_cycle = env.cycle + 2;
      env.l2.ack_at(port, ack_cycle);
      wait_done(items[depth - filled]);
      expect_rsp(items[depth - filled], ack_cycle + 2 + 4, "first release waiting for room");
      count("room after completions leave");
      env.l2.release_manual();
      foreach (items[i]) wait_done(items[i]);
      steps(40);
      foreach (used[i]) scrub_lock(used[i]);
    endtask

    // The second request rises in ack + 2 and covers what the queue holds in
    // ack + 1: a release accepted in ack - 1 is covered, one accepted in the
    // acknowledgment cycle waits for a third request.
    task cover_case(int unsigned port, int unsigned lead);
      int unsigned banks [$] = '{$urandom_range(NumBanks - 1), $urandom_range(NumBanks - 1)};
      logic [7:0]  used [$];
      logic [7:0]  locks [$];
      logic [7:0]  tickets [$];
      sau_item     late;
      longint      ack_cycle;
      longint      rise;
      longint      second_ack;
      int unsigned delay = $urandom_range(2);

      env.l2.manual[port] = 1;
      hold_locks(port, banks, used, locks, tickets);
      late = lock_op(OP_RELEASE, locks[1]);
      expect_op(port, OP_RELEASE, locks[0], ST_OK, "first release");
      wait_rise(port, env.cycle - 8);
      ack_cycle  = env.cycle + 4;
      second_ack = ack_cycle + 3 - longint'(lead) + longint'(delay);
      plan_ack(port, ack_cycle);
      plan_send(port, late, ack_cycle - longint'(lead));
      plan_ack(port, second_ack);
      play(ack_cycle + 4);
      wait_done(late);
      expect_rsp(late, ack_cycle - longint'(lead) + 4, "release placed against the acknowledgment");
      rise = first_rise(port, ack_cycle + 1);
      check(rise == ack_cycle + 3 - longint'(lead),
            $sformatf("cycle %0d port drain_req_o[%0d]: acknowledgment in %0d, release accepted in %0d, expected the next rise in %0d, seen %0d",
                      env.cycle, port, ack_cycle, ack_cycle - lead, ack_cycle + 3 - lead, rise));
      if (lead == 1) count("release queued in the cycle before the rise is covered");
      else count("release queued in the rise cycle waits for the next request");

      // Acknowledged in the rise cycle or shortly after
      step_until(second_ack + 6);
      expect_bcast(locks[0], tickets[0] + 8'd1, ack_cycle + 4, "first release");
      expect_bcast(locks[1], tickets[1] + 8'd1, second_ack + 4, "release covered by the second request");
      expect_no_bcast(locks[1], ack_cycle, second_ack + 3, "release not yet acknowledged");
      if (second_ack == rise) count("acknowledgment in the rise cycle");
      env.l2.release_manual();
      steps(10);
      foreach (used[i]) scrub_lock(used[i]);
    endtask

    // One acknowledgment covers releases of several banks. Completions of
    // different banks go in the same cycle, two of one bank in age order.
    // A first release keeps the request high while the others queue, and
    // for four banks a force-advance removes it to make room.
    task banks_case(int unsigned port, int unsigned helpers [$], bit every_bank);
      int unsigned depth = TbCfg.release_queue_depth;
      int unsigned banks [$];
      int unsigned skips [$];
      logic [7:0]  used [$];
      logic [7:0]  locks [$];
      logic [7:0]  tickets [$];
      logic [7:0]  prime;
      logic [7:0]  prime_ticket;
      sau_item     items [$];
      sau_apb_item force_item;
      longint      rise;
      longint      ack_cycle;
      longint      prime_ack;
      longint      free_at [NumBanks];
      int unsigned helper = 0;

      env.l2.manual[port] = 1;
      prime = bank_lock($urandom_range(NumBanks - 1), used);
      used.push_back(prime);
      grant(port, prime, prime_ticket);
      if (every_bank) banks = '{0, 1, 2, 3};
      else begin
        int unsigned twice = $urandom_range(NumBanks - 1);
        banks = '{twice, twice, (twice + 1 + $urandom_range(2)) % NumBanks};
      end
      banks.shuffle();
      hold_locks(port, banks, used, locks, tickets);

      // Canceled tickets behind some of the locks
      foreach (locks[i]) begin
        int unsigned k = 0;
        int unsigned wanted = $urandom_range(2);
        while (k < wanted && helper < helpers.size()) begin
          k++;
          wait_on(helpers[helper], locks[i], tickets[i] + 8'(k));
          expect_op(helpers[helper], OP_CANCEL, locks[i], ST_OK, "cancel");
          helper++;
        end
        skips.push_back(k);
      end

      // The first request covers the prime release only
      expect_op(port, OP_RELEASE, prime, ST_OK, "prime release");
      wait_rise(port, env.cycle - 8);
      foreach (locks[i]) begin
        sau_item item = lock_op(OP_RELEASE, locks[i]);
        env.send(port, item);
        items.push_back(item);
      end
      steps(20);
      if (every_bank) begin
        command(1, prime, prime_ticket, force_item);
        check(force_item.slverr === 1'b0,
              $sformatf("cycle %0d port pslverr_o: force-advance of the prime lock %0d refused", env.cycle, prime));
      end
      foreach (items[i]) wait_done(items[i]);
      foreach (items[i]) begin
        check(items[i].rsp.status == ST_OK,
              $sformatf("cycle %0d port rsp_o[%0d]: release of lock %0d expected ST_OK, seen 0x%0h",
                        items[i].rsp_cycle, port, locks[i], items[i].rsp.status));
      end
      steps(2);
      prime_ack = env.cycle + 2;
      env.l2.ack_at(port, prime_ack);
      step_until(prime_ack + 3);
      rise = first_rise(port, prime_ack + 1);
      check(rise == prime_ack + 2,
            $sformatf("cycle %0d port drain_req_o[%0d]: expected the request for %0d releases in %0d, seen %0d",
                      env.cycle, port, locks.size(), prime_ack + 2, rise));
      ack_cycle = env.cycle + 2 + $urandom_range(2);
      env.l2.ack_at(port, ack_cycle);
      step_until(ack_cycle + 12);
      if (every_bank) expect_no_bcast(prime, force_item.end_cycle + 2, env.cycle, "prime release removed");
      else expect_bcast(prime, prime_ticket + 8'd1, prime_ack + 4, "prime release");

      // Each bank accepts its oldest completion in ack + 1, the next when
      // the loop of the first ends
      foreach (free_at[b]) free_at[b] = ack_cycle + 1;
      foreach (locks[i]) begin
        int unsigned b = int'(locks[i]) % NumBanks;
        longint      bcast_cycle = free_at[b] + 3 + longint'(skips[i]);
        if (free_at[b] > ack_cycle + 1) count("second completion of a bank in age order");
        expect_bcast(locks[i], tickets[i] + 8'(skips[i] + 1), bcast_cycle,
                     $sformatf("completion on bank %0d after %0d skips", b, skips[i]));
        free_at[b] = bcast_cycle;
      end
      if (every_bank) count("completions on every bank in one cycle");
      env.l2.release_manual();
      steps(20);
      foreach (used[i]) scrub_lock(used[i]);
    endtask

    // A force-advance of a releasing lock removes its queued release: an
    // uncovered one never raises the request again, and a full queue gets
    // room in the cycle of pready
    task force_case(int unsigned port, bit full);
      int unsigned depth = TbCfg.release_queue_depth;
      int unsigned banks [$];
      logic [7:0]  used [$];
      logic [7:0]  locks [$];
      logic [7:0]  tickets [$];
      int unsigned forced = 1 + $urandom_range(full ? depth - 2 : 0);
      int unsigned count_locks = full ? depth + 1 : 2;
      sau_item     waiting;
      sau_apb_item force_item;
      longint      ack_cycle;
      longint      pready;

      env.l2.manual[port] = 1;
      for (int i = 0; i < count_locks; i++) banks.push_back($urandom_range(NumBanks - 1));
      // The waiting release is on another bank than the forced lock, whose
      // bank is busy with the advance
      if (full) banks[depth] = (banks[forced] + 1 + $urandom_range(2)) % NumBanks;
      hold_locks(port, banks, used, locks, tickets);

      // The first release raises the request, the others stay uncovered
      expect_op(port, OP_RELEASE, locks[0], ST_OK, "covered release");
      wait_rise(port, env.cycle - 8);
      for (int i = 1; i < (full ? depth : 2); i++) expect_op(port, OP_RELEASE, locks[i], ST_OK, "uncovered release");
      if (full) begin
        waiting = lock_op(OP_RELEASE, locks[depth]);
        env.send(port, waiting);
        steps(12);
        check(!waiting.done, $sformatf("cycle %0d port rsp_o[%0d]: release answered with a full queue", env.cycle, port));
      end

      command(1, locks[forced], tickets[forced], force_item);
      pready = force_item.end_cycle;
      check(force_item.slverr === 1'b0,
            $sformatf("cycle %0d port pslverr_o: force-advance of releasing lock %0d refused", pready, locks[forced]));
      if (full) begin
        wait_done(waiting);
        expect_rsp(waiting, pready + 4, "release waiting for room freed by a force-advance");
        count("force-advance gives room in the queue");
      end
      steps(4);
      expect_bcast(locks[forced], tickets[forced] + 8'd1, pready + 1, "force-advance of a releasing lock");

      // Acknowledge what is covered; the removed release never completes
      ack_cycle = env.cycle + 2;
      env.l2.ack_at(port, ack_cycle);
      step_until(ack_cycle + 30);
      expect_bcast(locks[0], tickets[0] + 8'd1, ack_cycle + 4, "covered release");
      expect_no_bcast(locks[forced], pready + 2, env.cycle, "release removed by the force-advance");
      if (!full) begin
        check(first_rise(port, ack_cycle) < 0,
              $sformatf("cycle %0d port drain_req_o[%0d]: rose after cycle %0d with only a removed release left",
                        env.cycle, port, ack_cycle));
        count("removed uncovered release raises no request");
      end
      env.l2.release_manual();
      steps(40);
      foreach (used[i]) scrub_lock(used[i]);
    endtask

    // After the block reset the request rises no earlier than
    // R + drain_quiet_cycles, and otherwise one cycle after the entry
    task quiet_case(int unsigned port, bit late);
      logic [7:0] lock = 8'($urandom());
      sau_item    take = lock_op(OP_TAKE, lock);
      sau_item    item = lock_op(OP_RELEASE, lock);
      longint     release_cycle;
      longint     rise;
      longint     expected;
      longint     ack_cycle;

      env.l2.manual[port] = 1;
      env.resets.block_reset($urandom_range(3, 1));
      env.send(port, take);
      if (!late) env.send(port, item);
      wait_done(take);
      release_cycle = env.resets.release_cycle;
      if (late) run_request(port, item);
      wait_done(item);
      check(take.hs_cycle == release_cycle + 1 && take.rsp.data[TakeGrantedBit] === 1'b1 &&
            item.rsp.status == ST_OK,
            $sformatf("cycle %0d port rsp_o[%0d]: take presented in R = %0d expected taken in R + 1 and granted, then a release, seen %0d, data 0x%0h, status 0x%0h",
                      env.cycle, port, release_cycle, take.hs_cycle, take.rsp.data, item.rsp.status));
      wait_rise(port, release_cycle);
      rise     = first_rise(port, release_cycle);
      expected = item.rsp_cycle - 1;
      if (expected < release_cycle + longint'(QuietCycles)) expected = release_cycle + longint'(QuietCycles);
      check(rise == expected,
            $sformatf("cycle %0d port drain_req_o[%0d]: block reset ends in R = %0d, release answered in %0d, expected the rise in %0d, seen %0d",
                      env.cycle, port, release_cycle, item.rsp_cycle, expected, rise));
      if (expected == release_cycle + longint'(QuietCycles)) count("rise at the end of the quiet period");
      else count("rise after the quiet period");
      ack_cycle = env.cycle + 2;
      env.l2.ack_at(port, ack_cycle);
      step_until(ack_cycle + 6);
      expect_bcast(lock, 8'd1, ack_cycle + 4, "first release after the block reset");
      env.l2.release_manual();
      steps(10);
    endtask

    task body();
      start_monitor();
      env.supervisor_on = 0;
      for (int round = 0; round < 10; round++) begin
        int unsigned ports [$];
        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();
        room_case(ports[0], round % (TbCfg.release_queue_depth + 1));
        cover_case(ports[1], round % 2);
        banks_case(ports[2], '{ports[3], ports[4], ports[5], ports[6], ports[7], ports[8]}, round % 2 == 0);
        force_case(ports[9], round % 2 == 1);
        steps(10);
      end
      for (int round = 0; round < 4; round++) quiet_case($urandom_range(NumReq - 1), round % 2 == 1);
      require('{"release refused room by the release accepted the cycle before",
                "release waiting at a full queue", "room after completions leave",
                "release queued in the cycle before the rise is covered",
                "release queued in the rise cycle waits for the next request",
                "acknowledgment in the rise cycle", "second completion of a bank in age order",
                "completions on every bank in one cycle", "force-advance gives room in the queue",
                "removed uncovered release raises no request",
                "rise at the end of the quiet period", "rise after the quiet period"});
    endtask

  endclass

  // ==========================================================================
  // lock_take_order
  // ==========================================================================
  // Takes of one lock offered together get consecutive tickets in bank
  // order, and a take executed just before an advance of its lock is found
  // by the loop. Its response is marked granted only when the broadcast is
  // in or before the response cycle.
  class test_lock_take_order extends lock_cycle_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task together();
      int unsigned ports [$];
      int unsigned count_takes = $urandom_range(6, 2);
      logic [7:0]  used [$];
      logic [7:0]  lock = bank_lock($urandom_range(NumBanks - 1), used);
      logic [7:0]  next;
      int unsigned holder;
      bit          held = $urandom_range(1);
      sau_item     items [$];
      longint      stamps [$];
      longint      base;
      longint      at;
      logic [31:0] value;
      int unsigned order [$];
      bit          same_stamp = 0;

      for (int r = 0; r < NumReq; r++) ports.push_back(r);
      ports.shuffle();
      holder = ports[0];
      if (held) grant(holder, lock, next);
      inspect_lock(lock, value);
      next = value[23:16];

      base = env.cycle + 4;
      for (int i = 1; i <= count_takes; i++) begin
        sau_item item = lock_op(OP_TAKE, lock);
        longint  stamp = base + longint'($urandom_range(1));
        plan_send(ports[i], item, stamp);
        items.push_back(item);
        stamps.push_back(stamp);
      end
      play(base + 2);
      foreach (items[i]) wait_done(items[i]);

      // Bank order: age, then requester
      for (int n = 0; n < items.size(); n++) begin
        int best = -1;
        foreach (items[i]) begin
          bit taken = 0;
          foreach (order[m]) if (order[m] == i) taken = 1;
          if (!taken && (best < 0 || stamps[i] < stamps[best] ||
                         (stamps[i] == stamps[best] && ports[i + 1] < ports[best + 1]))) best = i;
        end
        order.push_back(best);
      end
      at = base;
      foreach (order[n]) begin
        int     i = order[n];
        bit     first_free = !held && n == 0;
        if (stamps[i] > at) at = stamps[i];
        if (n > 0 && stamps[i] == stamps[order[n - 1]]) same_stamp = 1;
        expect_rsp(items[i], at + 4, $sformatf("take %0d of %0d in bank order", n, order.size()));
        check(items[i].rsp.status == ST_OK && items[i].rsp.data[7:0] == next + 8'(n) &&
              items[i].rsp.data[TakeGrantedBit] === first_free,
              $sformatf("cycle %0d port rsp_o[%0d]: take %0d in bank order of lock %0d expected ticket %0d granted %0b, seen status 0x%0h data 0x%0h",
                        items[i].rsp_cycle, ports[i + 1], n, lock, next + 8'(n), first_free,
                        items[i].rsp.status, items[i].rsp.data));
        at++;
      end
      if (same_stamp) count("takes of one lock offered in one cycle");
      steps(4);
      scrub_lock(lock);
    endtask

    // Take accepted in cycle x, completion accepted in a; x = a - 1 is the
    // cycle just before the advance
    task before_advance(int unsigned lead);
      int unsigned ports [$];
      int unsigned skips = $urandom_range(3);
      logic [7:0]  used [$];
      logic [7:0]  lock = bank_lock($urandom_range(NumBanks - 1), used);
      logic [7:0]  ticket;
      int unsigned holder;
      int unsigned taker;
      sau_item     item = lock_op(OP_TAKE, lock);
      longint      ack_cycle;
      longint      accept;
      longint      taken;
      longint      bcast_cycle;
      bit          granted;

      if (lead == 1) skips = $urandom_range(1);
      for (int r = 0; r < NumReq; r++) ports.push_back(r);
      ports.shuffle();
      holder = ports[0];
      taker  = ports[1];
      env.l2.manual[holder] = 1;
      grant(holder, lock, ticket);
      for (int j = 1; j <= skips; j++) begin
        wait_on(ports[1 + j], lock, ticket + 8'(j));
        expect_op(ports[1 + j], OP_CANCEL, lock, ST_OK, "cancel");
      end
      expect_op(holder, OP_RELEASE, lock, ST_OK, "release");
      wait_rise(holder, env.cycle - 8);

      ack_cycle = env.cycle + 8;
      accept    = ack_cycle + 1;
      plan_ack(holder, ack_cycle);
      plan_send(taker, item, accept - lead);
      play(accept + 1);
      wait_done(item);
      step_until(accept + 8 + skips);

      taken       = item.rsp_cycle - 4;
      bcast_cycle = accept + 3 + skips;
      granted     = bcast_cycle <= item.rsp_cycle;
      check(taken == accept - lead,
            $sformatf("cycle %0d port rsp_o[%0d]: take offered in %0d expected accepted then, answered in %0d",
                      env.cycle, taker, accept - lead, item.rsp_cycle));
      check(item.rsp.status == ST_OK && item.rsp.data[7:0] == ticket + 8'(skips + 1) &&
            item.rsp.data[TakeGrantedBit] === granted,
            $sformatf("cycle %0d port rsp_o[%0d]: take of lock %0d %0d cycles before the advance with %0d skips expected ticket %0d granted %0b, seen status 0x%0h data 0x%0h",
                      item.rsp_cycle, taker, lock, lead, skips, ticket + 8'(skips + 1), granted,
                      item.rsp.status, item.rsp.data));
      expect_bcast(lock, ticket + 8'(skips + 1), bcast_cycle, "grant of a take executed before the advance");
      expect_lock(lock, LOCK_HELD, taker, "after the grant");
      if (lead == 1) count("take executed in the cycle before the advance");
      if (lead == 1 && granted) count("take marked granted by a broadcast in its response cycle");
      if (lead == 1 && !granted) count("take answered waiting before its broadcast");
      if (lead == 1 && skips > 0) count("take found by the loop after skips");
      env.l2.release_manual();
      steps(6);
      scrub_lock(lock);
    endtask

    task body();
      start_monitor();
      env.supervisor_on = 0;
      for (int round = 0; round < 12; round++) together();
      for (int round = 0; round < 12; round++) before_advance(1 + round % 3);
      require('{"takes of one lock offered in one cycle", "take executed in the cycle before the advance",
                "take marked granted by a broadcast in its response cycle",
                "take answered waiting before its broadcast", "take found by the loop after skips"});
    endtask

  endclass
