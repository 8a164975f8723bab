// ============================================================================
// sau_tests_bins.svh
// Directed tests for coverage bins
// ============================================================================

  // ==========================================================================
  // regs_reset
  // ==========================================================================
  // Register accesses whose setup phase lies in cycle R or R + 1
  class test_regs_reset extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      for (int round = 0; round < 8; round++) begin
        bit          write = round % 2 == 1;
        int unsigned late  = (round / 2) % 2;
        sau_apb_item item;
        longint      release_cycle;

        if (write) item = new(1, RegWaitLimit + 12'(4 * $urandom_range(3)), 32'd1_000_000);
        else item = new(0, round < 4 ? RegId : RegConfig);

        // Up to three atomics in flight when the reset hits
        for (int i = 0; i < round % 4; i++) begin
          sau_item atomic = mem(OP_FETCH_ADD, 1'b1, 12'($urandom()), 1'b0, 64'd1);
          env.send(i * 5 + $urandom_range(4), atomic);
        end
        env.wait_cycles(3);

        // Queued during the reset, the transfer starts in R. Queued in
        // R - 1, after the agent planned R, it starts in R + 1.
        env.resets.block_reset($urandom_range(4, 1));
        env.wait_cycles(1);
        if (late == 0) env.apb.requests.put(item);
        while (env.resets.rst_n !== 1'b1) env.wait_cycles(1);
        if (late == 1) env.apb.requests.put(item);
        while (!item.done) env.wait_cycles(1);

        release_cycle = env.resets.release_cycle;
        check(!item.aborted && item.setup_cycle == release_cycle + late,
              $sformatf("cycle %0d APB: setup expected in cycle %0d (R = %0d), seen %0d",
                        env.cycle, release_cycle + late, release_cycle, item.setup_cycle));
        check(item.end_cycle == item.setup_cycle + 1 && item.slverr === 1'b0,
              $sformatf("cycle %0d port pready_o: access at 0x%03h after reset expected to end in %0d without error, ended in %0d with pslverr %b",
                        env.cycle, item.addr, item.setup_cycle + 1, item.end_cycle, item.slverr));
        if (!write) begin
          logic [31:0] expected = round < 4 ? 32'h5341_0100 : {7'd0, 1'b0, 4'd0, 4'd4, 8'd16, 8'd20};
          check(item.rdata === expected,
                $sformatf("cycle %0d port prdata_o (0x%03h after reset): expected 0x%08h seen 0x%08h",
                          item.end_cycle, item.addr, expected, item.rdata));
        end

        // Limits back above any directed wait
        for (int c = 0; c < 4; c++) begin
          env.apb_write(RegWaitLimit + 12'(4 * c), 32'd1_000_000);
          env.apb_write(RegHoldLimit + 12'(4 * c), 32'd1_000_000);
        end
        env.wait_cycles($urandom_range(20, 5));
      end
    endtask

  endclass

  // ==========================================================================
  // regs_sweep
  // ==========================================================================
  // Every register read and written. The write-only CMD is never read.
  class test_regs_sweep extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task access(bit write, logic [11:0] addr, logic [31:0] data, bit error, string what);
      sau_apb_item item = new(write, addr, data);
      env.apb_transfer(item);
      check(item.slverr === error,
            $sformatf("cycle %0d port pslverr_o (%s of %s at 0x%03h): expected %b seen %b",
                      item.end_cycle, write ? "write" : "read", what, addr, error, item.slverr));
    endtask

    task body();
      logic [11:0] read_only [$] = '{RegId, RegConfig, RegCmdStatus, RegInspect0, RegInspect1,
                                     RegTimeLo, RegTimeHi, RegEventLevel, RegEventLock,
                                     RegEventWait, RegClassEvent + 12'h4, RegReflagged};
      logic [11:0] unmapped [$] = '{12'h00c, 12'h02c, 12'h090, 12'h140, 12'hffc};

      for (int round = 0; round < 2; round++) begin
        foreach (read_only[i]) begin
          access(0, read_only[i], '0, 0, "read-only register");
          access(1, read_only[i], $urandom(), 1, "read-only register");
        end
        foreach (unmapped[i]) begin
          access(0, unmapped[i], '0, 1, "unmapped address");
          access(1, unmapped[i], $urandom(), 1, "unmapped address");
        end

        access(0, RegCtrl, '0, 0, "CTRL");
        access(1, RegCtrl, 32'h0, 0, "CTRL");
        access(0, RegIrqStatus, '0, 0, "IRQ_STATUS");
        access(1, RegIrqStatus, 32'h3, 0, "IRQ_STATUS");
        for (int c = 0; c < 4; c++) begin
          access(0, RegWaitLimit + 12'(4 * c), '0, 0, "WAIT_LIMIT");
          access(1, RegWaitLimit + 12'(4 * c), 32'd1_000_000, 0, "WAIT_LIMIT");
          access(0, RegHoldLimit + 12'(4 * c), '0, 0, "HOLD_LIMIT");
          access(1, RegHoldLimit + 12'(4 * c), 32'd1_000_000, 0, "HOLD_LIMIT");
        end
        for (int i = 0; i < 16; i++) begin
          logic [31:0] value = $urandom();
          access(1, RegClassMap + 12'(4 * i), value, 0, "CLASS_MAP");
          access(0, RegClassMap + 12'(4 * i), '0, 0, "CLASS_MAP");
        end
        access(1, RegCmd, {16'd0, 8'd0, 8'($urandom())}, 0, "CMD inspect");
      end

      // The command write is taken at the edge that ends its pready cycle,
      // so the run must not end in that cycle.
      env.wait_cycles(20);
    endtask

  endclass

  // ==========================================================================
  // event_burst
  // ==========================================================================
  // Nineteen waits exceed their limit together. The event FIFO fills, the
  // last records wait for room, and every event is read back.
  class test_event_burst extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      env.supervisor_on = 0;
      for (int round = 0; round < 2; round++) begin
        int unsigned ports [$];
        sau_item     items [$];
        logic [7:0]  lock  = 8'($urandom());
        logic [7:0]  ticket;
        logic [31:0] level;
        logic [31:0] head;
        logic [31:0] length;
        bit          seen [NumReq];
        int unsigned events = 0;

        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();

        // Class 0 for the lock, short wait limit
        env.apb_write(RegClassMap + 12'(4 * (lock / 16)), 32'd0);
        env.apb_write(RegWaitLimit, 32'd30);

        take_granted(ports[0], lock, ticket);
        for (int i = 1; i < NumReq; i++) begin
          sau_item item = lock_op(OP_TAKE, lock);
          env.send(ports[i], item);
          items.push_back(item);
        end
        foreach (items[i]) env.wait_item(items[i]);
        env.wait_cycles(80);

        apb_read(RegEventLevel, level);
        check(level == 32'd16,
              $sformatf("cycle %0d port prdata_o (EVENT_LEVEL after 19 flagged waits): expected 16 seen %0d",
                        env.cycle, level));

        // Pop until empty, one event per waiter
        foreach (seen[r]) seen[r] = 0;
        for (int i = 0; i < 2 * NumReq && events < NumReq - 1; i++) begin
          apb_read(RegEventLevel, level);
          if (level == 0) begin
            env.wait_cycles(4);
            continue;
          end
          apb_read(RegEventLock, head);
          apb_read(RegEventWait, length);
          check(head[7:0] == lock && head[24] == 1'b0 && !seen[head[20:16]],
                $sformatf("cycle %0d port prdata_o (EVENT_LOCK): expected a new wait on lock %0d, seen 0x%08h",
                          env.cycle, lock, head));
          seen[head[20:16]] = 1;
          events++;
        end
        check(events == NumReq - 1,
              $sformatf("cycle %0d port prdata_o (event FIFO): expected %0d wait events, read %0d",
                        env.cycle, NumReq - 1, events));

        // Waiters leave, the lock goes free
        env.apb_write(RegWaitLimit, 32'd1_000_000);
        items.delete();
        for (int i = 1; i < NumReq; i++) begin
          sau_item item = lock_op(OP_CANCEL, lock);
          env.send(ports[i], item);
          items.push_back(item);
        end
        foreach (items[i]) env.wait_item(items[i]);
        release_handoff(ports[0], lock, ticket + 8'(NumReq), NumReq - 1);
        env.apb_write(RegIrqStatus, 32'h3);
        env.wait_cycles(20);
      end
    endtask

  endclass

  // ==========================================================================
  // doorbell_corners
  // ==========================================================================
  // Arm at the present time, arm for the reload value of the next frame,
  // and operations on a core held in reset.
  class test_doorbell_corners extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    function bit irq_rose_at(int unsigned core, longint at_cycle);
      foreach (env.shared.irq_rise[core][i]) if (env.shared.irq_rise[core][i] == at_cycle) return 1;
      return 0;
    endfunction

    task claim_expect(int unsigned core, logic [31:0] expected, string what);
      sau_item item = doorbell(OP_DB_CLAIM, core, 0);
      env.request(core, item);
      check(item.rsp.status == ST_OK && item.rsp.data[31:0] === expected,
            $sformatf("cycle %0d port rsp_o[%0d].data (claim %s): expected 0x%08h seen status 0x%0h data 0x%08h",
                      item.rsp_cycle, core, what, expected, item.rsp.status, item.rsp.data[31:0]));
    endtask

    task body();
      for (int round = 0; round < 4; round++) begin
        int unsigned core  = $urandom_range(NumCores - 1);
        int unsigned other = NumCores + $urandom_range(NumReq - NumCores - 1);
        int unsigned index = $urandom_range(DoorbellCount - 1);
        logic [63:0] now_value;
        longint      pulse;
        longint      previous_end;
        sau_item     item;
        sau_op_e     refused_ops [5] = '{OP_DB_RING, OP_DB_ARM, OP_DB_DISARM, OP_DB_CLAIM, OP_DB_ENABLE};
        logic [NumReq-1:0] mask = '0;

        item = doorbell(OP_DB_ENABLE, core, 0, 64'hffff_ffff);
        env.request(core, item);
        env.wait_cycles(2);

        // A request sent now executes four cycles later, so its time base is
        // three above the one planned for the next cycle.
        now_value = env.shared.time_guess + 64'd3;
        item = doorbell(OP_DB_ARM, core, index, now_value);
        env.send(other, item);
        env.wait_item(item);
        check_uncontended(item, "arm at the present time");
        env.wait_cycles(2);
        check(irq_rose_at(core, item.hs_cycle + 4),
              $sformatf("cycle %0d port db_irq_o[%0d]: arm at the present time expected a rise in cycle %0d",
                        env.cycle, core, item.hs_cycle + 4));
        claim_expect(core, 32'(1) << index, "after an arm at the present time");

        // Compare equal to the time base of the reload cycle
        now_value = env.shared.time_guess;
        item = doorbell(OP_DB_ARM, core, index, {now_value[63:23] + 41'd1, 23'd0});
        env.request(other, item);
        check_uncontended(item, "arm for the reload value");
        pulse = env.cycle + 10;
        env.frame.forced_pulse = pulse;
        wait_until(pulse + 5);
        check(irq_rose_at(core, pulse + 3),
              $sformatf("cycle %0d port db_irq_o[%0d]: compare equal to the reload value expected a rise in cycle %0d",
                        env.cycle, core, pulse + 3));
        claim_expect(core, 32'(1) << index, "after the reload");

        // Every doorbell operation on a core in reset is refused
        mask[core] = 1'b1;
        previous_end = env.resets.first_after[core];
        env.resets.requester_reset(mask, 80);
        env.wait_cycles(4);
        foreach (refused_ops[i]) begin
          item = doorbell(refused_ops[i], core, index, env.shared.time_guess + 64'd100);
          expect_status(other, item, ST_IN_RESET, "doorbell operation on a core in reset");
        end
        item = doorbell(OP_TIME_READ, core, index);
        expect_status(other, item, ST_OK, "time read while a core is in reset");
        while (env.resets.first_after[core] == previous_end || env.cycle < env.resets.first_after[core] + 2) begin
          env.wait_cycles(1);
        end
      end
    endtask

  endclass

  // ==========================================================================
  // lock_corners
  // ==========================================================================
  // Take refusals for a pending canceled ticket and a busy wait entry, and
  // a drain acknowledged in the cycle in which its request rises.
  class test_lock_corners extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    // Three releases wait behind a drain request that covers an earlier
    // one, and the next request covers all three.
    task three_behind(int unsigned holder, logic [7:0] used [$]);
      logic [7:0] locks [4];
      logic [7:0] tickets [4];
      sau_item    items [$];
      longint     bcast_cycle;

      foreach (locks[i]) begin
        locks[i] = bank_lock(i, used);
        used.push_back(locks[i]);
        take_granted(holder, locks[i], tickets[i]);
      end
      env.l2.manual[holder] = 1;
      item_release(holder, locks[0]);
      wait_drain(holder);
      for (int i = 1; i < 4; i++) begin
        sau_item item = lock_op(OP_RELEASE, locks[i]);
        env.send(holder, item);
        items.push_back(item);
      end
      foreach (items[i]) env.wait_item(items[i]);

      env.l2.ack_at(holder, env.cycle + 2);
      env.wait_cycles(4);
      wait_drain(holder);
      env.l2.ack_at(holder, env.cycle + 2);
      foreach (locks[i]) wait_bcast(locks[i], tickets[i] + 8'd1, env.cycle - 40, bcast_cycle);
      env.l2.release_manual();
    endtask

    task item_release(int unsigned port, logic [7:0] lock);
      sau_item item = lock_op(OP_RELEASE, lock);
      expect_status(port, item, ST_OK, "release");
    endtask

    task body();
      env.supervisor_on = 0;
      env.l2.min_delay  = 1;
      env.l2.max_delay  = 6;
      for (int round = 0; round < 4; round++) begin
        int unsigned ports [$];
        logic [7:0]  used [$];
        logic [7:0]  first_lock;
        logic [7:0]  second_lock;
        logic [7:0]  third_lock;
        logic [7:0]  first_ticket;
        logic [7:0]  second_ticket;
        logic [7:0]  ticket;
        int unsigned holder;
        int unsigned other;
        int unsigned waiter;
        sau_item     item;
        longint      ack_cycle;
        longint      rise;

        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();
        holder = ports[0];
        other  = ports[1];
        waiter = ports[2];
        first_lock  = bank_lock($urandom_range(NumBanks - 1), used);
        used.push_back(first_lock);
        second_lock = bank_lock($urandom_range(NumBanks - 1), used);
        used.push_back(second_lock);
        third_lock  = bank_lock($urandom_range(NumBanks - 1), used);

        take_granted(holder, first_lock, first_ticket);
        take_granted(other, second_lock, second_ticket);

        // Canceled ticket still pending: the same lock is refused
        take_waiting(waiter, first_lock, first_ticket + 8'd1, item);
        item = lock_op(OP_CANCEL, first_lock);
        expect_status(waiter, item, ST_OK, "cancel into the record");
        item = lock_op(OP_TAKE, first_lock);
        expect_status(waiter, item, ST_CANCEL_PENDING, "take with its canceled ticket pending");

        // Record occupied: a second cancel leaves the entry CANCELED
        take_waiting(waiter, second_lock, second_ticket + 8'd1, item);
        item = lock_op(OP_CANCEL, second_lock);
        expect_status(waiter, item, ST_OK, "cancel with the record occupied");
        item = lock_op(OP_TAKE, third_lock);
        expect_status(waiter, item, ST_WAIT_BUSY, "take with a canceled wait entry");
        item = lock_op(OP_TAKE, second_lock);
        expect_status(holder, item, ST_OK, "take behind the canceled entry");

        // Release acknowledged in the cycle its drain request rises. Sent
        // now, it is accepted in now + 3 and queued from now + 5.
        rise = env.cycle + 6;
        env.l2.ack_at(holder, rise);
        item = lock_op(OP_RELEASE, first_lock);
        env.send(holder, item);
        env.wait_item(item);
        wait_ack(holder, item.hs_cycle, ack_cycle);
        check(ack_cycle == rise && item.hs_cycle == rise - 4,
              $sformatf("cycle %0d port drain_ack_i[%0d]: acknowledgment planned for the rise in %0d taken in %0d (release taken in %0d)",
                        env.cycle, holder, rise, ack_cycle, item.hs_cycle));
        env.wait_cycles(8);
        expect_bcast(first_lock, first_ticket + 8'd2, ack_cycle + 5, "hand-off past the canceled ticket");
        env.l2.release_manual();

        // Second lock hands over past the canceled entry
        release_handoff(other, second_lock, second_ticket + 8'd2, 1);
        release_handoff(holder, second_lock, second_ticket + 8'd3);
        env.wait_cycles(10);

        used.push_back(third_lock);
        three_behind(waiter, used);
        env.wait_cycles(10);
      end
    endtask

  endclass
