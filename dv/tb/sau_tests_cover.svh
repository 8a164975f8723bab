// ============================================================================
// sau_tests_cover.svh
// Cluster tests for full queues and resets
// ============================================================================

// ============================================================================
// queue_full
// ============================================================================
// Two requesters fill their release queues while the L2 stays silent, so a
// further release waits at the head of each port queue and the queue behind
// it fills. The heads wait past the age limit, where their timestamps count
// as equal and the lower requester goes first.
class test_queue_full extends sau_test;

  localparam int unsigned StuckBank  = 1;
  localparam int unsigned HoldCycles = 1100;
  localparam int unsigned AgeLimit   = 1023;
  localparam int unsigned Behind     = 4;

  function new(sau_env env);
    super.new(env);
  endfunction

  // Fill the release queue of a silent requester, then send a release that
  // must wait and the requests behind it
  task fill(int unsigned port, int unsigned banks [4], ref logic [7:0] used [$],
            output sau_item stuck, ref sau_item behind [$]);
    logic [7:0] ticket;
    logic [7:0] lock;

    env.l2.manual[port] = 1;
    foreach (banks[i]) begin
      sau_item item;
      lock = bank_lock(banks[i], used);
      used.push_back(lock);
      take_granted(port, lock, ticket);
      item = lock_op(OP_RELEASE, lock);
      expect_status(port, item, ST_OK, "release into the queue");
    end
    wait_drain(port);

    lock = bank_lock(StuckBank, used);
    used.push_back(lock);
    take_granted(port, lock, ticket);
    stuck = lock_op(OP_RELEASE, lock);
    env.send(port, stuck);
    for (int i = 0; i < Behind; i++) begin
      sau_item item = mem(OP_FETCH_ADD, 1'b1, 12'(64 * port + i), 1'b0, 64'd1);
      env.send(port, item);
      behind.push_back(item);
    end
  endtask

  task body();
    int unsigned low       = $urandom_range(9, 0);
    int unsigned high      = $urandom_range(NumReq - 2, 10);
    int unsigned other     = NumReq - 1;
    int unsigned low_banks [4]  = '{0, 2, 0, 2};
    int unsigned high_banks [4] = '{3, 3, 3, 3};
    logic [7:0]  used [$];
    sau_item     stuck_low;
    sau_item     stuck_high;
    sau_item     behind [$];
    sau_item     item;
    logic [7:0]  lock;
    logic [7:0]  ticket;
    longint      ack_cycle;

    fill_memory();

    // The higher requester waits first, so only the age limit lets the
    // lower one win
    fill(high, high_banks, used, stuck_high, behind);
    env.wait_cycles(20);
    fill(low, low_banks, used, stuck_low, behind);

    // Another requester works the same bank meanwhile
    env.wait_cycles(50);
    lock = bank_lock(StuckBank, used);
    used.push_back(lock);
    item = lock_op(OP_TAKE, lock);
    env.request(other, item);
    check_uncontended(item, "take beside the waiting releases");
    release_handoff(other, lock, item.rsp.data[7:0] + 8'd1);

    wait_until(stuck_low.hs_cycle + HoldCycles);
    check(!stuck_low.done && !stuck_high.done,
          $sformatf("cycle %0d port rsp_o: releases with full release queues answered (%0b %0b)",
                    env.cycle, stuck_low.done, stuck_high.done));
    check(env.last_out.req_ready[low] === 1'b0 && env.last_out.req_ready[high] === 1'b0,
          $sformatf("cycle %0d port req_ready_o: expected low for full port queues %0d and %0d, seen %b %b",
                    env.cycle, low, high, env.last_out.req_ready[low], env.last_out.req_ready[high]));

    // One acknowledgment for both in the same cycle frees room in both
    // queues in the same cycle
    ack_cycle = env.cycle + 3;
    env.l2.ack_at(low, ack_cycle);
    env.l2.ack_at(high, ack_cycle);
    env.wait_item(stuck_low);
    env.wait_item(stuck_high);
    check(stuck_low.rsp.status == ST_OK && stuck_high.rsp.status == ST_OK,
          $sformatf("cycle %0d port rsp_o: waiting releases expected ST_OK, seen 0x%0h and 0x%0h",
                    env.cycle, stuck_low.rsp.status, stuck_high.rsp.status));
    check(stuck_low.rsp_cycle > ack_cycle && stuck_low.rsp_cycle - stuck_low.hs_cycle > AgeLimit,
          $sformatf("cycle %0d port rsp_o[%0d]: release taken in %0d answered in %0d, acknowledgment in %0d",
                    env.cycle, low, stuck_low.hs_cycle, stuck_low.rsp_cycle, ack_cycle));
    check(stuck_low.rsp_cycle < stuck_high.rsp_cycle,
          $sformatf("cycle %0d port rsp_o: saturated ages expected to go to requester %0d (answered %0d) before %0d (answered %0d)",
                    env.cycle, low, stuck_low.rsp_cycle, high, stuck_high.rsp_cycle));

    env.l2.release_manual();
    foreach (behind[i]) env.wait_item(behind[i]);
    env.quiesce();
    foreach (used[i]) scrub_lock(used[i]);
  endtask

endclass

// ============================================================================
// apb_reset
// ============================================================================
// Register transfers that start in cycle R of a block reset, and commands cut
// by a block reset while their write waits for the lock bank
class test_apb_reset extends sau_test;

  localparam int unsigned Rounds = 8;

  function new(sau_env env);
    super.new(env);
  endfunction

  function sau_apb_item first_transfer(int unsigned round);
    sau_apb_item item;
    case (round % 8)
      0: item = new(0, RegTimeLo);
      1: item = new(1, RegCmd, {16'd0, 8'($urandom())});
      2: item = new(1, RegCtrl, 32'h3);
      3: item = new(0, RegEventWait);
      4: item = new(1, RegIrqStatus, 32'h3);
      5: item = new(1, RegCmd, {15'd0, 1'b1, 8'd0, 8'($urandom())});
      6: item = new(1, RegWaitLimit + 12'(4 * $urandom_range(3)), $urandom());
      default: item = new(0, RegInspect0);
    endcase
    return item;
  endfunction

  function sau_apb_item read_item(logic [11:0] addr);
    sau_apb_item item = new(0, addr);
    return item;
  endfunction

  // Start a command write and reset the block while it is offered or executes
  task cut_command();
    sau_apb_item item = new(1, RegCmd, {15'd0, 1'($urandom()), 8'($urandom()), 8'($urandom())});
    env.apb.requests.put(item);
    while (env.apb.phase != APB_ACCESS || env.apb.current != item) env.wait_cycles(1);
    env.wait_cycles($urandom_range(2));
    env.resets.block_reset($urandom_range(3, 1));
    while (!item.done) env.wait_cycles(1);
  endtask

  task body();
    fill_memory();
    program_registers();
    env.l2.max_delay = 10;
    env.frame.period = 900;

    for (int round = 0; round < Rounds; round++) begin
      sau_apb_item items [$];
      longint      previous = env.resets.release_cycle;
      longint      release_cycle;

      enable_doorbells();
      env.set_random(1);
      env.apb.random_on    = 1;
      env.apb.random_force = 1;
      env.wait_cycles($urandom_range(600, 200));

      // Reset in mid-traffic with the first transfers queued for cycle R
      env.apb.random_on = 0;
      env.set_random(0);
      if (round % 2 == 1) begin
        cut_command();
      end else begin
        env.resets.block_reset($urandom_range(4, 1));
      end
      items.push_back(first_transfer(round));
      items.push_back(read_item(RegIrqStatus));
      items.push_back(read_item(RegTimeLo));
      items.push_back(read_item(RegTimeHi));
      items.push_back(read_item(RegCmdStatus));
      foreach (items[i]) env.apb.requests.put(items[i]);
      while (env.resets.release_cycle == previous) env.wait_cycles(1);
      release_cycle = env.resets.release_cycle;

      foreach (items[i]) begin
        while (!items[i].done) env.wait_cycles(1);
        check(!items[i].aborted, $sformatf("cycle %0d APB: transfer at 0x%03h after the reset aborted",
                                          env.cycle, items[i].addr));
      end
      check(items[0].setup_cycle == release_cycle,
            $sformatf("cycle %0d APB: first transfer expected to start in R = %0d, started in %0d",
                      env.cycle, release_cycle, items[0].setup_cycle));
      check(items[0].end_cycle == release_cycle + 1 || items[0].addr == RegCmd,
            $sformatf("cycle %0d port pready_o: register access at 0x%03h expected to end in %0d, ended in %0d",
                      env.cycle, items[0].addr, release_cycle + 1, items[0].end_cycle));
      env.quiesce();
      program_registers();
    end
  endtask

endclass
