// ============================================================================
// sau_fab_tests_bins.svh
// Directed fabric tests for coverage bins
// ============================================================================

  // ==========================================================================
  // fab_bins
  // ==========================================================================
  // Lock requests of one source queued on one lock, grant messages held on
  // the channel by short stalls, and doorbell rings of one source queued on
  // one core.
  class test_fab_bins extends sau_fab_test;

    function new(sau_fab_env env);
      super.new(env);
    endfunction

    task body();
      int unsigned stalls [3] = '{3, 5, 12};

      // Four lock requests of one source on one lock, sent back to back
      for (int round = 0; round < 4; round++) begin
        int unsigned  source = $urandom_range(NumSources - 1);
        logic [7:0]   lock   = 8'($urandom());
        sau_fab_item  items [$];
        sau_op_e      ops [4] = '{OP_TAKE, OP_RELEASE, OP_TAKE, OP_RELEASE};
        foreach (ops[i]) begin
          sau_fab_item item = lock_op(ops[i], lock);
          env.send(source, item);
          items.push_back(item);
        end
        wait_all(items);
        check(items[0].rsp.status == ST_OK && items[0].rsp.data[TakeGrantedBit] === 1'b1 &&
              items[1].rsp.status == ST_OK,
              $sformatf("cycle %0d source %0d: take and release of free lock %0d expected granted and ST_OK, seen 0x%0h and 0x%0h",
                        env.cycle, source, lock, items[0].rsp.status, items[1].rsp.status));
        env.wait_cycles(40);
      end

      // Grant message presented while ready is low for 1, 3 and 10 cycles
      for (int round = 0; round < 6; round++) begin
        int unsigned holder = $urandom_range(NumSources - 1);
        int unsigned waiter = (holder + $urandom_range(NumSources - 1, 1)) % NumSources;
        logic [7:0]  lock   = 8'($urandom());
        int unsigned stall  = stalls[round % 3];
        sau_fab_item take;
        sau_fab_item release_item;
        longint      ack_cycle;
        longint      message_cycle;

        take = lock_op(OP_TAKE, lock);
        env.request(holder, take);
        check_ok(take, "take of a free lock");
        take = lock_op(OP_TAKE, lock);
        env.request(waiter, take);
        check_ok(take, "take behind the holder");

        // Ready is low from ack + 2 on, and the message is pending from ack + 4
        release_item = lock_op(OP_RELEASE, lock);
        env.send(holder, release_item);
        wait_ack(holder, env.cycle, ack_cycle);
        env.ready.forced_low = 1;
        env.wait_cycles(stall);
        env.ready.forced_low = 0;
        wait_message(waiter, lock, take.rsp.data[7:0], ack_cycle, message_cycle);
        check(message_cycle == ack_cycle + 2 + longint'(stall),
              $sformatf("cycle %0d port fab_rsp_o: message to source %0d expected in cycle %0d after a stall from %0d, seen %0d",
                        env.cycle, waiter, ack_cycle + 2 + longint'(stall), ack_cycle + 2, message_cycle));
        env.wait_item(release_item);

        release_item = lock_op(OP_RELEASE, lock);
        env.request(waiter, release_item);
        env.wait_cycles(30);
      end

      // Four doorbell rings of one source on one core, sent back to back,
      // then a claim of the four
      for (int round = 0; round < 2; round++) begin
        int unsigned  source = $urandom_range(NumSources - 1);
        int unsigned  core   = $urandom_range(15);
        sau_fab_item  items [$];
        sau_fab_item  claim;
        for (int i = 0; i < 4; i++) begin
          sau_fab_item item = new(OP_DB_RING, 1'b0, {7'd0, 4'(core), 5'(8 * round + i)});
          env.send(source, item);
          items.push_back(item);
        end
        wait_all(items);
        foreach (items[i]) check_ok(items[i], "ring of a core out of reset");
        claim = new(OP_DB_CLAIM, 1'b0, {7'd0, 4'(core), 5'd0});
        env.request(source, claim);
        check_ok(claim, "claim after four rings");
        env.wait_cycles(20);
      end
    endtask

  endclass
