// ============================================================================
// sau_fab_tests_cover.svh
// Fabric tests for held completions
// ============================================================================

// ============================================================================
// fab_held_completion
// ============================================================================
// A grant message fills the message entry of a lock bank while the response
// channel is stalled. Release completions of two more locks of that bank are
// then not offered, wait past the age limit and go once the message leaves,
// the lower source first.
class test_fab_held_completion extends sau_fab_test;

  localparam int unsigned HoldCycles = 1200;

  function new(sau_fab_env env);
    super.new(env);
  endfunction

  task take_expect(int unsigned source, logic [7:0] lock, bit granted, logic [7:0] ticket);
    sau_fab_item item = lock_op(OP_TAKE, lock);
    env.request(source, item);
    check_ok(item, "take");
    check(item.rsp.data[TakeGrantedBit] === granted && item.rsp.data[7:0] == ticket,
          $sformatf("cycle %0d %s: expected granted %0b ticket %0d, seen data 0x%0h",
                    env.cycle, item.image(), granted, ticket, item.rsp.data));
  endtask

  task inspect_expect(logic [7:0] lock, sau_lock_state_e state, string what);
    sau_apb_item item = new(1, RegCmd, {16'd0, lock});
    env.apb_transfer(item);
    item = new(0, RegInspect0);
    env.apb_transfer(item);
    check(item.rdata[1:0] == state,
          $sformatf("cycle %0d port prdata_o (INSPECT0 of lock %0d, %s): expected state %0d, seen 0x%08h",
                    env.cycle, lock, what, state, item.rdata));
  endtask

  task body();
    int unsigned bank         = $urandom_range(3);
    logic [7:0]  granted      = 8'(64 + bank);
    logic [7:0]  first        = 8'(128 + bank);
    logic [7:0]  second       = 8'(192 + bank);
    int unsigned holder       = $urandom_range(NumSources - 1, 16);
    int unsigned waiter       = 4;
    int unsigned first_owner  = 9;
    int unsigned first_next   = 5;
    int unsigned second_owner = 2;
    int unsigned second_next  = 6;
    longint      ack_cycle;
    longint      stall_start;
    longint      message_cycle;
    longint      first_message;
    longint      second_message;

    take_expect(holder, granted, 1'b1, 8'd0);
    take_expect(waiter, granted, 1'b0, 8'd1);
    take_expect(first_owner, first, 1'b1, 8'd0);
    take_expect(first_next, first, 1'b0, 8'd1);
    take_expect(second_owner, second, 1'b1, 8'd0);
    take_expect(second_next, second, 1'b0, 8'd1);

    // Grant message held in the bank's message entry
    env.ready.forced_low = 1;
    env.wait_cycles(2);
    stall_start = env.cycle;
    env.send(holder, lock_op(OP_RELEASE, granted));
    wait_ack(holder, stall_start, ack_cycle);
    env.wait_cycles(10);

    // The higher source completes first, so only the age limit lets the
    // lower one go ahead of it
    env.send(first_owner, lock_op(OP_RELEASE, first));
    wait_ack(first_owner, stall_start, ack_cycle);
    env.wait_cycles(10);
    env.send(second_owner, lock_op(OP_RELEASE, second));
    wait_ack(second_owner, ack_cycle + 1, ack_cycle);

    while (env.cycle < stall_start + HoldCycles) env.wait_cycles(1);
    check(env.shared.messages.size() == 0,
          $sformatf("cycle %0d port fab_rsp_o: %0d transfers sent with ready low", env.cycle,
                    env.shared.messages.size()));
    inspect_expect(first, LOCK_RELEASING, "completion held behind the message");
    inspect_expect(second, LOCK_RELEASING, "completion held behind the message");

    env.ready.forced_low = 0;
    wait_message(waiter, granted, 8'd1, stall_start, message_cycle);
    wait_message(second_next, second, 8'd1, stall_start, second_message);
    wait_message(first_next, first, 8'd1, stall_start, first_message);
    check(message_cycle < second_message && second_message < first_message,
          $sformatf("cycle %0d port fab_rsp_o: expected messages of locks %0d, %0d, %0d in that order, seen in %0d, %0d, %0d",
                    env.cycle, granted, second, first, message_cycle, second_message, first_message));
    inspect_expect(first, LOCK_HELD, "after the messages left");
    inspect_expect(second, LOCK_HELD, "after the messages left");

    env.send(waiter, lock_op(OP_RELEASE, granted));
    env.send(first_next, lock_op(OP_RELEASE, first));
    env.send(second_next, lock_op(OP_RELEASE, second));
    env.wait_cycles(80);
    inspect_expect(granted, LOCK_FREE, "after the last release");
    inspect_expect(first, LOCK_FREE, "after the last release");
    inspect_expect(second, LOCK_FREE, "after the last release");
    env.quiesce();
    check_balanced();
  endtask

endclass
