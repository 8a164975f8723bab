// ============================================================================
// sau_tests_pkg.sv
// Cluster tests selected by name
// ============================================================================
package sau_tests_pkg;

  import sau_pkg::*;
  import sau_tb_types_pkg::*;
  import sau_env_pkg::*;

  // ==========================================================================
  // Base test
  // ==========================================================================
  class sau_test;

    sau_env env;

    function new(sau_env env);
      this.env = env;
    endfunction

    virtual task body();
    endtask

    // Limits start high enough that no directed test starves. The reset
    // value of zero flags every wait and hold, and +KEEP_RESET_LIMITS keeps it.
    task run();
      env.wait_cycles(env.initial_reset + 2);
      if (!$test$plusargs("KEEP_RESET_LIMITS")) begin
        for (int c = 0; c < 4; c++) begin
          env.apb_write(RegWaitLimit + 12'(4 * c), 32'd1_000_000);
          env.apb_write(RegHoldLimit + 12'(4 * c), 32'd1_000_000);
        end
      end
      body();
    endtask

    function void check(bit condition, string text);
      env.sb.check(condition, text);
    endfunction

    // Request builders
    function sau_item mem(sau_op_e op, bit size64, logic [11:0] word, bit upper,
                          logic [63:0] data, logic [63:0] cmp = '0);
      sau_item item = new(op, size64, size64 ? {1'b0, word, 3'b000} : {1'b0, word, upper, 2'b00},
                          data, cmp);
      return item;
    endfunction

    function sau_item lock_op(sau_op_e op, logic [7:0] lock);
      sau_item item = new(op, 1'b0, {8'd0, lock});
      return item;
    endfunction

    function sau_item doorbell(sau_op_e op, int unsigned core, int unsigned index,
                               logic [63:0] data = '0);
      sau_item item = new(op, 1'b0, {7'd0, 4'(core), 5'(index)}, data);
      return item;
    endfunction

    // Response must be OK and arrive exactly five cycles after the handshake
    function void check_uncontended(sau_item item, string what);
      check(item.done && !item.killed && item.rsp.status == ST_OK,
            $sformatf("cycle %0d port %0d %s: expected status ST_OK seen 0x%0h",
                      item.rsp_cycle, item.port, what, item.rsp.status));
      check(item.rsp_cycle - item.hs_cycle == 5,
            $sformatf("cycle %0d port %0d %s: expected response 5 cycles after handshake %0d, seen %0d",
                      item.rsp_cycle, item.port, what, item.hs_cycle, item.rsp_cycle - item.hs_cycle));
    endfunction

    // Wait for a drain acknowledgment taken from a requester
    task wait_ack(int unsigned requester, longint from_cycle, output longint ack_cycle,
                  input int unsigned limit = 500);
      int index = -1;
      for (int unsigned waited = 0; waited < limit && index < 0; waited++) begin
        env.wait_cycles(1);
        index = env.find_ack(requester, from_cycle);
      end
      ack_cycle = (index >= 0) ? env.shared.acks[index].cycle : -1;
      check(index >= 0, $sformatf("cycle %0d port drain_req_o[%0d]: no acknowledgment taken after cycle %0d",
                                  env.cycle, requester, from_cycle));
    endtask

    // Wait for a broadcast of a lock with a serving value
    task wait_bcast(logic [7:0] lock, logic [7:0] serving, longint from_cycle,
                    output longint bcast_cycle, input int unsigned limit = 200);
      int index = -1;
      for (int unsigned waited = 0; waited < limit && index < 0; waited++) begin
        env.wait_cycles(1);
        index = env.find_bcast(lock, serving, from_cycle);
      end
      bcast_cycle = (index >= 0) ? env.shared.bcasts[index].cycle : -1;
      check(index >= 0, $sformatf("cycle %0d port bcast_o[%0d]: no broadcast of lock %0d serving %0d after cycle %0d",
                                  env.cycle, int'(lock) % NumBanks, lock, serving, from_cycle));
    endtask

    // First broadcast of a lock from a cycle on, any serving value
    function longint first_bcast(logic [7:0] lock, longint from_cycle);
      foreach (env.shared.bcasts[i]) begin
        if (env.shared.bcasts[i].cycle >= from_cycle && env.shared.bcasts[i].lock == lock) begin
          return env.shared.bcasts[i].cycle;
        end
      end
      return -1;
    endfunction

    function int unsigned starve_cycles(longint first, longint last);
      int unsigned count = 0;
      foreach (env.shared.starve_high[i]) begin
        if (env.shared.starve_high[i] >= first && env.shared.starve_high[i] <= last) count++;
      end
      return count;
    endfunction

    task apb_read(logic [11:0] addr, output logic [31:0] data);
      sau_apb_item item = new(0, addr);
      env.apb_transfer(item);
      data = item.rdata;
    endtask

    // Take that must wait behind the current holder
    task take_waiting(int unsigned port, logic [7:0] lock, logic [7:0] ticket, output sau_item item);
      item = lock_op(OP_TAKE, lock);
      env.request(port, item);
      check(item.rsp.status == ST_OK && item.rsp.data[TakeGrantedBit] === 1'b0 && item.rsp.data[7:0] == ticket,
            $sformatf("cycle %0d port rsp_o[%0d]: take of lock %0d expected waiting ticket %0d, seen status 0x%0h data 0x%0h",
                      item.rsp_cycle, port, lock, ticket, item.rsp.status, item.rsp.data));
    endtask

    // Release and check the broadcast 4 cycles after the acknowledgment
    task release_handoff(int unsigned port, logic [7:0] lock, logic [7:0] serving, int unsigned skips = 0);
      sau_item item = lock_op(OP_RELEASE, lock);
      longint  ack_cycle;
      longint  bcast_cycle;
      env.request(port, item);
      check_uncontended(item, "release");
      wait_ack(port, item.hs_cycle, ack_cycle);
      wait_bcast(lock, serving, ack_cycle, bcast_cycle);
      check(bcast_cycle == ack_cycle + 4 + skips && first_bcast(lock, ack_cycle) == bcast_cycle,
            $sformatf("cycle %0d port bcast_o[%0d]: lock %0d serving %0d after %0d skips expected in cycle %0d, first broadcast in %0d",
                      env.cycle, int'(lock) % NumBanks, lock, serving, skips, ack_cycle + 4 + skips,
                      first_bcast(lock, ack_cycle)));
    endtask

    // Register set-up for the random tests
    task program_registers();
      env.apb_write(RegCtrl, 32'h3);
      for (int c = 0; c < 4; c++) begin
        env.apb_write(RegWaitLimit + 12'(4 * c), $urandom_range(900, 150));
        env.apb_write(RegHoldLimit + 12'(4 * c), $urandom_range(900, 150));
      end
      for (int i = 0; i < 16; i++) env.apb_write(RegClassMap + 12'(4 * i), $urandom());
    endtask

    // Write every memory word once. The memory has no reset, and a word with
    // an unknown half turns whole 64-bit results unknown in simulation.
    task fill_memory();
      sau_item items [$];
      for (int w = 0; w < NumWords; w++) begin
        sau_item item = mem(OP_SWAP, 1'b1, 12'(w), 1'b0, {$urandom(), $urandom()});
        env.send(w % NumReq, item);
        items.push_back(item);
      end
      foreach (items[i]) env.wait_item(items[i]);
    endtask

    // Cores enable their own doorbells before the random programs start
    task enable_doorbells();
      sau_item items [NumCores];
      for (int k = 0; k < NumCores; k++) begin
        items[k] = doorbell(OP_DB_ENABLE, k, 0, 64'hffff_ffff);
        env.send(k, items[k]);
      end
      for (int k = 0; k < NumCores; k++) env.wait_item(items[k]);
    endtask

    task check_balanced();
      foreach (env.agents[r]) begin
        check(env.agents[r].accepted == env.agents[r].answered + killed_count(r),
              $sformatf("cycle %0d port %0d: %0d requests accepted, %0d answered",
                        env.cycle, r, env.agents[r].accepted, env.agents[r].answered));
      end
    endtask

    function longint unsigned killed_count(int unsigned r);
      return env.agents[r].killed_after_accept;
    endfunction

    // ========================================================================
    // Lock helpers
    // ========================================================================
    task wait_until(longint at_cycle);
      while (env.cycle < at_cycle) env.wait_cycles(1);
    endtask

    // Random lock of one bank that is not in the list
    function logic [7:0] bank_lock(int unsigned bank, logic [7:0] used [$]);
      logic [7:0] lock;
      bit         clash;
      do begin
        lock  = {6'($urandom()), 2'(bank)};
        clash = 0;
        foreach (used[i]) if (used[i] == lock) clash = 1;
      end while (clash);
      return lock;
    endfunction

    function int bcast_in(logic [7:0] lock, longint at_cycle);
      foreach (env.shared.bcasts[i]) begin
        if (env.shared.bcasts[i].cycle == at_cycle && env.shared.bcasts[i].lock == lock) return i;
      end
      return -1;
    endfunction

    function int unsigned bcast_count(logic [7:0] lock, longint first, longint last);
      int unsigned count = 0;
      foreach (env.shared.bcasts[i]) begin
        if (env.shared.bcasts[i].cycle >= first && env.shared.bcasts[i].cycle <= last &&
            env.shared.bcasts[i].lock == lock) count++;
      end
      return count;
    endfunction

    function int unsigned lane_count(int unsigned lane, longint first, longint last);
      int unsigned count = 0;
      foreach (env.shared.bcasts[i]) begin
        if (env.shared.bcasts[i].cycle >= first && env.shared.bcasts[i].cycle <= last &&
            env.shared.bcasts[i].lane == lane) count++;
      end
      return count;
    endfunction

    // Broadcast of a lock with its serving value in exactly one cycle
    function void expect_bcast(logic [7:0] lock, logic [7:0] serving, longint at_cycle, string what);
      int index = bcast_in(lock, at_cycle);
      check(index >= 0 && env.shared.bcasts[index].serving == serving,
            $sformatf("cycle %0d port bcast_o[%0d]: %s, expected lock %0d serving %0d in cycle %0d, first broadcast of the lock from then in %0d",
                      at_cycle, int'(lock) % NumBanks, what, lock, serving, at_cycle,
                      first_bcast(lock, at_cycle - 8)));
    endfunction

    task wait_drain(int unsigned requester, int unsigned limit = 200);
      for (int unsigned waited = 0; waited < limit && env.last_out.drain_req[requester] !== 1'b1; waited++) begin
        env.wait_cycles(1);
      end
      check(env.last_out.drain_req[requester] === 1'b1,
            $sformatf("cycle %0d port drain_req_o[%0d]: expected a drain request", env.cycle, requester));
    endtask

    task take_granted(int unsigned port, logic [7:0] lock, output logic [7:0] ticket);
      sau_item item = lock_op(OP_TAKE, lock);
      env.request(port, item);
      ticket = item.rsp.data[7:0];
      check(item.rsp.status == ST_OK && item.rsp.data[TakeGrantedBit] === 1'b1,
            $sformatf("cycle %0d port rsp_o[%0d]: take of lock %0d expected granted, seen status 0x%0h data 0x%0h",
                      item.rsp_cycle, port, lock, item.rsp.status, item.rsp.data));
    endtask

    task expect_status(int unsigned port, sau_item item, sau_status_e status, string what);
      env.request(port, item);
      check(item.rsp.status == status,
            $sformatf("cycle %0d port rsp_o[%0d]: %s of lock %0d expected status 0x%0h, seen 0x%0h",
                      item.rsp_cycle, port, what, item.lock(), status, item.rsp.status));
    endtask

    task command(bit force_advance, logic [7:0] lock, logic [7:0] expected, output sau_apb_item item);
      item = new(1, RegCmd, {15'd0, force_advance, expected, lock});
      env.apb_transfer(item);
    endtask

    task inspect_lock(logic [7:0] lock, output logic [31:0] value);
      sau_apb_item item;
      command(0, lock, 8'd0, item);
      apb_read(RegInspect0, value);
    endtask

    task expect_lock(logic [7:0] lock, sau_lock_state_e state, int owner, string what);
      logic [31:0] value;
      inspect_lock(lock, value);
      check(value[1:0] == state && (owner < 0 || value[12:8] == 5'(owner)),
            $sformatf("cycle %0d port prdata_o (INSPECT0 of lock %0d, %s): expected state %0d owner %0d, seen 0x%08h",
                      env.cycle, lock, what, state, owner, value));
    endtask

    // Force-advance until the lock is free. Every waiter and canceled ticket
    // left on the lock is granted or skipped on the way.
    task scrub_lock(logic [7:0] lock);
      logic [31:0] value;
      sau_apb_item item;
      for (int i = 0; i < 2 * NumReq + 2; i++) begin
        inspect_lock(lock, value);
        if (value[1:0] == LOCK_FREE) return;
        command(1, lock, value[31:24], item);
      end
      check(0, $sformatf("cycle %0d lock %0d: still not free after clean-up", env.cycle, lock));
    endtask

    // Reset of a set of requesters from two cycles on, for the given number of cycles
    task reset_requesters(logic [NumReq-1:0] mask, int unsigned cycles);
      env.resets.requester_reset(mask, cycles);
      env.wait_cycles(2);
    endtask

    // Request presented while in reset must be taken in the first cycle after it
    task probe_after_reset(int unsigned port);
      sau_item item = new(OP_TIME_READ);
      env.send(port, item);
      env.wait_item(item);
      check(!item.killed && item.hs_cycle == env.resets.first_after[port],
            $sformatf("cycle %0d port req_ready_o[%0d]: request in the first cycle after reset (%0d) taken in %0d",
                      env.cycle, port, env.resets.first_after[port], item.hs_cycle));
    endtask

  endclass

  // ==========================================================================
  // Memory operation semantics, independent of the model
  // ==========================================================================
  function automatic void mem_apply(sau_op_e op, bit size64, bit upper, logic [63:0] old_word,
                                    logic [63:0] data, logic [63:0] cmp,
                                    output logic [63:0] new_word, output logic [63:0] result);
    logic [63:0] old_value;
    logic [63:0] new_value;
    logic [63:0] operand;
    logic [63:0] compare;

    if (size64) begin
      old_value = old_word;
      operand   = data;
      compare   = cmp;
    end else begin
      old_value = {32'd0, upper ? old_word[63:32] : old_word[31:0]};
      operand   = {32'd0, data[31:0]};
      compare   = {32'd0, cmp[31:0]};
    end

    case (op)
      OP_FETCH_ADD: new_value = old_value + operand;
      OP_FETCH_AND: new_value = old_value & operand;
      OP_FETCH_OR:  new_value = old_value | operand;
      OP_FETCH_XOR: new_value = old_value ^ operand;
      OP_SWAP:      new_value = operand;
      OP_CAS:       new_value = (old_value == compare) ? operand : old_value;
      OP_SMIN, OP_SMAX: begin
        logic less;
        less = size64 ? ($signed(old_value) < $signed(operand))
                      : ($signed(old_value[31:0]) < $signed(operand[31:0]));
        new_value = ((op == OP_SMIN) == less) ? old_value : operand;
      end
      OP_UMIN:      new_value = (old_value < operand) ? old_value : operand;
      OP_UMAX:      new_value = (old_value > operand) ? old_value : operand;
      default:      new_value = old_value;
    endcase

    result = old_value;
    if (size64) new_word = new_value;
    else if (upper) new_word = {new_value[31:0], old_word[31:0]};
    else new_word = {old_word[63:32], new_value[31:0]};
  endfunction

  // ==========================================================================
  // smoke_atomic
  // ==========================================================================
  class test_smoke_atomic extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      sau_item items [NumLanes];

      // One atomic at a time
      for (int i = 0; i < 40; i++) begin
        sau_item item = mem(sau_op_e'($urandom_range(9)), 1'($urandom_range(1)), 12'($urandom() % NumWords),
                            1'($urandom_range(1)), {$urandom(), $urandom()}, {$urandom(), $urandom()});
        env.request($urandom_range(NumReq - 1), item);
        check_uncontended(item, "atomic");
        env.wait_cycles($urandom_range(3));
      end

      // One port per memory lane at once
      for (int round = 0; round < 10; round++) begin
        int unsigned ports [$];
        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();
        for (int lane = 0; lane < NumLanes; lane++) begin
          logic [11:0] word = 12'(($urandom() % (NumWords / NumLanes)) * NumLanes + lane);
          items[lane] = mem(OP_FETCH_ADD, 1'b1, word, 1'b0, 64'(lane + 1));
          env.send(ports[lane], items[lane]);
        end
        foreach (items[lane]) begin
          env.wait_item(items[lane]);
          check_uncontended(items[lane], "atomic on its own lane");
        end
        env.wait_cycles(2);
      end
    endtask

  endclass

  // ==========================================================================
  // smoke_take
  // ==========================================================================
  class test_smoke_take extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      sau_item take;
      sau_item release_item;
      sau_item takes [NumBanks];
      sau_item releases [NumBanks];
      int unsigned port;
      logic [7:0] lock;

      // Single takes of free locks
      for (int i = 0; i < 24; i++) begin
        port = $urandom_range(NumReq - 1);
        lock = 8'($urandom() % NumLocks);
        take = lock_op(OP_TAKE, lock);
        env.request(port, take);
        check_uncontended(take, "take");
        check(take.rsp.data[TakeGrantedBit] === 1'b1,
              $sformatf("cycle %0d port %0d take of free lock %0d: expected granted, seen data 0x%0h",
                        take.rsp_cycle, port, lock, take.rsp.data));
        release_item = lock_op(OP_RELEASE, lock);
        env.request(port, release_item);
        check_uncontended(release_item, "release");
        env.wait_cycles(30);
      end

      // One take per lock bank in the same cycle
      for (int round = 0; round < 6; round++) begin
        int unsigned ports [$];
        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();
        for (int b = 0; b < NumBanks; b++) begin
          takes[b] = lock_op(OP_TAKE, 8'(($urandom() % (NumLocks / NumBanks)) * NumBanks + b));
          env.send(ports[b], takes[b]);
        end
        foreach (takes[b]) begin
          env.wait_item(takes[b]);
          check_uncontended(takes[b], "take on its own lock bank");
        end
        for (int b = 0; b < NumBanks; b++) begin
          releases[b] = lock_op(OP_RELEASE, takes[b].lock());
          env.send(ports[b], releases[b]);
        end
        foreach (releases[b]) env.wait_item(releases[b]);
        env.wait_cycles(30);
      end
    endtask

  endclass

  // ==========================================================================
  // handoff
  // ==========================================================================
  class test_handoff extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      for (int i = 0; i < 24; i++) begin
        int unsigned holder = $urandom_range(NumReq - 1);
        int unsigned waiter = (holder + $urandom_range(NumReq - 1, 1)) % NumReq;
        logic [7:0]  lock   = 8'($urandom() % NumLocks);
        sau_item     take_holder = lock_op(OP_TAKE, lock);
        sau_item     take_waiter = lock_op(OP_TAKE, lock);
        sau_item     release_holder;
        sau_item     release_waiter;
        longint      ack_cycle;
        longint      bcast_cycle;
        logic [7:0]  ticket;

        env.l2.min_delay = $urandom_range(4);
        env.l2.max_delay = env.l2.min_delay + $urandom_range(12);

        env.request(holder, take_holder);
        check_uncontended(take_holder, "take of free lock");
        ticket = take_holder.rsp.data[7:0];
        env.request(waiter, take_waiter);
        check(take_waiter.rsp.status == ST_OK && take_waiter.rsp.data[TakeGrantedBit] === 1'b0 &&
              take_waiter.rsp.data[7:0] == ticket + 8'd1,
              $sformatf("cycle %0d port %0d second take of lock %0d: expected waiting ticket %0d, seen status 0x%0h data 0x%0h",
                        take_waiter.rsp_cycle, waiter, lock, ticket + 8'd1,
                        take_waiter.rsp.status, take_waiter.rsp.data));
        env.wait_cycles($urandom_range(20));

        // Holder releases, waiter sees its ticket 4 cycles after the acknowledgment
        release_holder = lock_op(OP_RELEASE, lock);
        env.request(holder, release_holder);
        check_uncontended(release_holder, "release");
        wait_ack(holder, release_holder.hs_cycle, ack_cycle);
        wait_bcast(lock, ticket + 8'd1, ack_cycle, bcast_cycle);
        check(bcast_cycle == ack_cycle + 4,
              $sformatf("cycle %0d port bcast_o[%0d]: lock %0d serving %0d expected in cycle %0d (acknowledgment in %0d)",
                        bcast_cycle, int'(lock) % NumBanks, lock, ticket + 8'd1, ack_cycle + 4, ack_cycle));

        // Waiter releases, the lock becomes free with the same timing
        release_waiter = lock_op(OP_RELEASE, lock);
        env.request(waiter, release_waiter);
        check_uncontended(release_waiter, "release by new owner");
        wait_ack(waiter, release_waiter.hs_cycle, ack_cycle);
        wait_bcast(lock, ticket + 8'd2, ack_cycle, bcast_cycle);
        check(bcast_cycle == ack_cycle + 4,
              $sformatf("cycle %0d port bcast_o[%0d]: lock %0d serving %0d expected in cycle %0d (acknowledgment in %0d)",
                        bcast_cycle, int'(lock) % NumBanks, lock, ticket + 8'd2, ack_cycle + 4, ack_cycle));
        env.wait_cycles(4);
      end
    endtask

  endclass

  // ==========================================================================
  // ops_all
  // ==========================================================================
  class test_ops_all extends sau_test;

    // Failing compare-and-swap in every width and half, as {upper, size64}
    bit [1:0] failing_cas [3] = '{2'b01, 2'b00, 2'b10};

    function new(sau_env env);
      super.new(env);
    endfunction

    function logic [63:0] corner_value();
      case ($urandom_range(5))
        0:       return '0;
        1:       return '1;
        2:       return 64'h8000_0000_8000_0000;
        3:       return 64'h7fff_ffff_7fff_ffff;
        4:       return {$urandom(), 32'h8000_0001};
        default: return {$urandom(), $urandom()};
      endcase
    endfunction

    // Known value, one operation, then a read back, all on one port
    task run_case(sau_op_e op, bit size64, bit upper, bit cas_match);
      int unsigned port  = $urandom_range(NumReq - 1);
      logic [11:0] word  = 12'($urandom());
      logic [63:0] init  = corner_value();
      logic [63:0] data  = corner_value();
      logic [63:0] cmp;
      logic [63:0] expected_word;
      logic [63:0] expected_result;
      sau_item     setup;
      sau_item     operation;
      sau_item     readback;
      string       what;

      if (op == OP_CAS) begin
        cmp = size64 ? init : {32'd0, upper ? init[63:32] : init[31:0]};
        if (!cas_match) cmp = cmp ^ 64'h1;
      end else begin
        cmp = corner_value();
      end
      what = $sformatf("op 0x%02h size64 %0b upper %0b", op, size64, upper);

      setup = mem(OP_SWAP, 1'b1, word, 1'b0, init);
      env.request(port, setup);
      check_uncontended(setup, "initial swap");

      operation = mem(op, size64, word, upper, data, cmp);
      env.request(port, operation);
      check_uncontended(operation, what);
      mem_apply(op, size64, upper, init, data, cmp, expected_word, expected_result);
      check(operation.rsp.data === expected_result,
            $sformatf("cycle %0d port rsp_o[%0d].data (%s on 0x%016h with 0x%016h): expected old value 0x%016h seen 0x%016h",
                      operation.rsp_cycle, port, what, init, data, expected_result, operation.rsp.data));

      readback = mem(OP_FETCH_OR, 1'b1, word, 1'b0, 64'd0);
      env.request(port, readback);
      check_uncontended(readback, "read back");
      check(readback.rsp.data === expected_word,
            $sformatf("cycle %0d port rsp_o[%0d].data (word after %s on 0x%016h with 0x%016h): expected 0x%016h seen 0x%016h",
                      readback.rsp_cycle, port, what, init, data, expected_word, readback.rsp.data));
    endtask

    task body();
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        for (int op = 0; op < 10; op++) begin
          run_case(sau_op_e'(op), 1'b1, 1'b0, 1'b1);
          run_case(sau_op_e'(op), 1'b0, 1'b0, 1'b1);
          run_case(sau_op_e'(op), 1'b0, 1'b1, 1'b1);
        end
        foreach (failing_cas[i]) begin
          run_case(OP_CAS, failing_cas[i][0], failing_cas[i][1], 1'b0);
        end
      end
    endtask

  endclass

  // ==========================================================================
  // same_word
  // ==========================================================================
  class test_same_word extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    // Every port adds to one half or the whole word; the sums are checked
    // independently and every returned value must be distinct.
    task burst(int unsigned spacing, int unsigned port_count, int unsigned per_port);
      logic [11:0]  word = 12'($urandom());
      int unsigned  ports [$];
      sau_item      items [$];
      sau_item      setup;
      sau_item      readback;
      logic [63:0]  sum_whole = '0;
      logic [31:0]  sum_low = '0;
      logic [31:0]  sum_high = '0;
      logic [63:0]  expected;
      int unsigned  mode [NumReq];

      for (int r = 0; r < NumReq; r++) ports.push_back(r);
      ports.shuffle();
      ports = ports[0:port_count - 1];

      setup = mem(OP_SWAP, 1'b1, word, 1'b0, 64'd0);
      env.request(ports[0], setup);

      // Mode per port: 64-bit add, 32-bit add on the low or the high half
      foreach (ports[i]) mode[ports[i]] = $urandom_range(2);

      for (int n = 0; n < per_port; n++) begin
        foreach (ports[i]) begin
          int unsigned port = ports[i];
          logic [63:0] increment = 64'($urandom_range(1000, 1));
          sau_item item;
          case (mode[port])
            0: begin item = mem(OP_FETCH_ADD, 1'b1, word, 1'b0, increment); sum_whole += increment; end
            1: begin item = mem(OP_FETCH_ADD, 1'b0, word, 1'b0, increment); sum_low   += increment[31:0]; end
            default: begin item = mem(OP_FETCH_ADD, 1'b0, word, 1'b1, increment); sum_high += increment[31:0]; end
          endcase
          env.send(port, item);
          items.push_back(item);
        end
        if (spacing > 0) env.wait_cycles(spacing);
      end
      foreach (items[i]) env.wait_item(items[i]);

      readback = mem(OP_FETCH_OR, 1'b1, word, 1'b0, 64'd0);
      env.request(ports[0], readback);
      expected = sum_whole + {sum_high, sum_low};
      check(readback.rsp.data === expected,
            $sformatf("cycle %0d port rsp_o[%0d].data (word %0d after %0d adds, spacing %0d): expected 0x%016h seen 0x%016h",
                      readback.rsp_cycle, ports[0], word, items.size(), spacing, expected, readback.rsp.data));

      // Linearizable adds never return the same old value twice for one mode
      for (int i = 0; i < items.size(); i++) begin
        for (int j = i + 1; j < items.size(); j++) begin
          if (items[i].req.size64 == items[j].req.size64 &&
              items[i].req.addr == items[j].req.addr &&
              items[i].rsp.data === items[j].rsp.data) begin
            check(0, $sformatf("cycle %0d port rsp_o[%0d].data: adds in cycles %0d and %0d both returned 0x%016h",
                               items[j].rsp_cycle, items[j].port, items[i].hs_cycle,
                               items[j].hs_cycle, items[j].rsp.data));
          end
        end
      end
    endtask

    task body();
      for (int i = 0; i < 6; i++) begin
        burst(0, $urandom_range(8, 2), $urandom_range(8, 3));
        burst(2, $urandom_range(8, 2), $urandom_range(6, 3));
        burst(1, $urandom_range(6, 2), $urandom_range(6, 3));
      end

      // Mixed operations on one word, checked by the model alone
      for (int i = 0; i < 4; i++) begin
        logic [11:0] word = 12'($urandom());
        sau_item items [$];
        sau_item setup = mem(OP_SWAP, 1'b1, word, 1'b0, {$urandom(), $urandom()});
        env.request($urandom_range(NumReq - 1), setup);
        for (int n = 0; n < 40; n++) begin
          sau_item item = mem(sau_op_e'($urandom_range(9)), 1'($urandom_range(1)), word,
                              1'($urandom_range(1)), {$urandom(), $urandom()},
                              $urandom_range(1) == 1 ? 64'd0 : {$urandom(), $urandom()});
          env.send($urandom_range(NumReq - 1), item);
          items.push_back(item);
          if ($urandom_range(3) == 0) env.wait_cycles($urandom_range(2, 1));
        end
        foreach (items[n]) env.wait_item(items[n]);
      end
    endtask

  endclass

  // ==========================================================================
  // random_mixed
  // ==========================================================================
  class test_random_mixed extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      int unsigned cycles = 12000;
      void'($value$plusargs("CYCLES=%d", cycles));

      fill_memory();
      program_registers();
      enable_doorbells();
      env.frame.period = $urandom_range(5000, 1500);
      env.frame.jitter = 3;
      env.l2.min_delay = 0;
      env.l2.max_delay = $urandom_range(20, 4);
      env.apb.random_on = 1;
      env.apb.random_force = 1;
      foreach (env.agents[r]) begin
        env.agents[r].knobs.gap_pct   = $urandom_range(60, 5);
        env.agents[r].knobs.hot_words = 4;
        env.agents[r].knobs.hot_pct   = 50;
        env.agents[r].knobs.lock_pool = 12;
      end
      env.set_random(1);
      env.wait_cycles(cycles);
      env.quiesce();
      check_balanced();
      check(env.backpressure > 0,
            $sformatf("cycle %0d: no cycle with a request held against low ready", env.cycle));
      $display("random_mixed: %0d requests, %0d backpressure cycles, %0d frame pulses",
               env.accepted_total(), env.backpressure, env.frame.pulses.size());
    endtask

  endclass

  // ==========================================================================
  // block_reset
  // ==========================================================================
  class test_block_reset extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      fill_memory();
      program_registers();
      env.l2.max_delay = 16;
      env.l2.late_pct  = 50;
      env.frame.period = 2500;
      foreach (env.agents[r]) env.agents[r].knobs.gap_pct = $urandom_range(50, 10);

      for (int round = 0; round < 6; round++) begin
        int unsigned length = $urandom_range(5, 1);
        int unsigned probes [$];
        sau_item     items [$];
        longint      release_cycle;
        longint      previous_release = env.resets.release_cycle;

        enable_doorbells();
        env.set_random(1);
        env.apb.random_on = 1;
        env.wait_cycles($urandom_range(900, 300));

        // Reset in mid-traffic, probe requests waiting for cycle R. The
        // random programs pause until the registers are written again.
        env.resets.block_reset(length);
        env.set_random(0);
        env.apb.random_on = 0;
        env.wait_cycles(2);
        for (int r = 0; r < NumReq; r++) probes.push_back(r);
        probes.shuffle();
        probes = probes[0:$urandom_range(5, 1) % NumReq];
        foreach (probes[i]) begin
          sau_item item = mem(OP_FETCH_ADD, 1'b1, 12'($urandom() % NumWords), 1'b0, 64'd1);
          env.send(probes[i], item);
          items.push_back(item);
        end
        while (env.resets.release_cycle == previous_release) env.wait_cycles(1);
        release_cycle = env.resets.release_cycle;

        // Drain requests stay low in R to R + 7
        while (env.cycle < release_cycle + longint'(QuietCycles) - 1) begin
          env.wait_cycles(1);
          check(env.last_out.drain_req === '0,
                $sformatf("cycle %0d port drain_req_o: expected low %0d cycles after reset, seen 0x%05h",
                          env.cycle, env.cycle - release_cycle, env.last_out.drain_req));
        end

        foreach (items[i]) begin
          env.wait_item(items[i]);
          check(items[i].hs_cycle == release_cycle + 1,
                $sformatf("cycle %0d port req_ready_o[%0d]: request presented in cycle R = %0d expected taken in %0d, seen %0d",
                          env.cycle, items[i].port, release_cycle, release_cycle + 1, items[i].hs_cycle));
        end
        program_registers();
      end
      env.quiesce();
    endtask

  endclass

  // ==========================================================================
  // req_reset
  // ==========================================================================
  class test_req_reset extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      fill_memory();
      program_registers();
      enable_doorbells();
      env.l2.max_delay = 10;
      foreach (env.agents[r]) begin
        env.agents[r].knobs.gap_pct      = $urandom_range(40, 5);
        env.agents[r].knobs.lock_pool    = 8;
        env.agents[r].knobs.weight_lock  = 40;
        env.agents[r].knobs.patience_max = 300;
      end
      env.set_random(1);
      env.apb.random_on = 1;
      env.wait_cycles(300);

      for (int round = 0; round < 16; round++) begin
        logic [NumReq-1:0] mask = '0;
        int unsigned       length = $urandom_range(6, 1);
        int unsigned       count  = $urandom_range(4, 1);
        sau_item           items [NumReq];

        for (int i = 0; i < count; i++) mask[$urandom_range(NumReq - 1)] = 1'b1;
        env.resets.requester_reset(mask, length);
        env.wait_cycles(2);
        for (int r = 0; r < NumReq; r++) begin
          if (mask[r]) begin
            items[r] = mem(OP_FETCH_XOR, 1'b0, 12'($urandom() % NumWords), 1'b0, 64'($urandom()));
            env.send(r, items[r]);
          end
        end
        for (int r = 0; r < NumReq; r++) begin
          if (mask[r]) begin
            env.wait_item(items[r]);
            check(items[r].hs_cycle == env.resets.first_after[r],
                  $sformatf("cycle %0d port req_ready_o[%0d]: request in the first cycle after reset (%0d) taken in %0d",
                            env.cycle, r, env.resets.first_after[r], items[r].hs_cycle));
          end
        end

        // Background resets in the second half
        if (round == 8) env.resets.random_rate = 20;
        env.wait_cycles($urandom_range(400, 100));
      end
      env.resets.random_rate = 0;
      env.wait_cycles(100);
      env.quiesce();
      $display("req_reset: %0d requester resets, %0d locks recovered", env.resets.req_resets,
               env.recoveries);
    endtask

  endclass

  // ==========================================================================
  // throughput
  // ==========================================================================
  class test_throughput extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      int unsigned     warmup = 300;
      int unsigned     window = 3000;
      logic [11:0]     hot_word = 12'($urandom());
      longint unsigned done_in_window;
      longint unsigned per_port [NumReq];
      real             rate;

      fill_memory();
      void'($value$plusargs("WINDOW=%d", window));
      foreach (env.agents[r]) begin
        sau_knobs knobs = env.agents[r].knobs;
        knobs.weight_atomic = 1;
        knobs.weight_lock   = 0;
        knobs.weight_db     = 0;
        knobs.weight_error  = 0;
        knobs.weight_time   = 0;
        knobs.gap_pct       = 0;
        knobs.max_inflight  = 64;
        if (r % 4 == 0) begin
          knobs.hot_words = 1;
          knobs.hot_pct   = 100;
          knobs.word_base = int'(hot_word);
        end else begin
          knobs.hot_pct = 0;
        end
      end
      env.set_random(1);
      env.wait_cycles(warmup);

      for (int c = 0; c < window; c++) begin
        env.wait_cycles(1);
        for (int r = 0; r < NumReq; r++) begin
          if (env.last_out.rsp_valid[r] === 1'b1) begin
            done_in_window++;
            per_port[r]++;
          end
        end
      end
      env.quiesce();

      rate = real'(done_in_window) / real'(window);
      $display("throughput: %0.3f atomics per cycle over %0d cycles (%0d atomics)",
               rate, window, done_in_window);
      check(rate >= 3.6, $sformatf("cycle %0d throughput: %0.3f atomics per cycle, expected at least 3.6",
                                   env.cycle, rate));
      for (int r = 0; r < NumReq; r++) begin
        check(per_port[r] > 0, $sformatf("cycle %0d port rsp_valid_o[%0d]: no atomic answered in the window",
                                         env.cycle, r));
      end
    endtask

  endclass

  // ==========================================================================
  // doorbell_basic
  // ==========================================================================
  class test_doorbell_basic extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    // Time base at the execute cycle of an uncontended time read
    task read_time(int unsigned port, output logic [63:0] value, output longint at_cycle);
      sau_item item = doorbell(OP_TIME_READ, 0, 0);
      env.request(port, item);
      check_uncontended(item, "time read");
      value    = item.rsp.data;
      at_cycle = item.rsp_cycle - 3;
    endtask

    function bit irq_rose_at(int unsigned core, longint at_cycle);
      for (int i = 0; i < env.shared.irq_rise[core].size(); i++) begin
        if (env.shared.irq_rise[core][i] == at_cycle) return 1;
      end
      return 0;
    endfunction

    function bit irq_rose_between(int unsigned core, longint first, longint last);
      for (int i = 0; i < env.shared.irq_rise[core].size(); i++) begin
        if (env.shared.irq_rise[core][i] >= first && env.shared.irq_rise[core][i] <= last) return 1;
      end
      return 0;
    endfunction

    task claim_expect(int unsigned port, int unsigned core, logic [31:0] expected, string what);
      sau_item item = doorbell(OP_DB_CLAIM, core, 0);
      env.request(port, item);
      check_uncontended(item, "claim");
      check(item.rsp.data[31:0] === expected,
            $sformatf("cycle %0d port rsp_o[%0d].data (claim of core %0d %s): expected 0x%08h seen 0x%08h",
                      item.rsp_cycle, port, core, what, expected, item.rsp.data[31:0]));
    endtask

    task body();
      for (int round = 0; round < 8; round++) begin
        int unsigned core   = $urandom_range(NumCores - 1);
        int unsigned other  = (core + $urandom_range(NumReq - 1, 1)) % NumReq;
        int unsigned index  = $urandom_range(DoorbellCount - 1);
        int unsigned second = (index + $urandom_range(DoorbellCount - 1, 1)) % DoorbellCount;
        logic [63:0] now_value;
        longint      now_cycle;
        longint      target;
        sau_item     item;

        item = doorbell(OP_DB_ENABLE, core, 0, 64'hffff_ffff);
        env.request(core, item);
        check_uncontended(item, "enable");

        // Timed doorbell: interrupt 2 cycles after the time base equals the compare value
        read_time(core, now_value, now_cycle);
        target = env.cycle + $urandom_range(60, 20);
        item = doorbell(OP_DB_ARM, core, index, now_value + 64'(target - now_cycle));
        env.request(other, item);
        check_uncontended(item, "arm");
        while (env.cycle < target + 4) env.wait_cycles(1);
        check(irq_rose_at(core, target + 2),
              $sformatf("cycle %0d port db_irq_o[%0d]: expected rise in cycle %0d, 2 after the compare cycle %0d",
                        env.cycle, core, target + 2, target));
        check(!irq_rose_between(core, now_cycle, target + 1),
              $sformatf("cycle %0d port db_irq_o[%0d]: rose before the compare cycle %0d",
                        env.cycle, core, target));
        claim_expect(core, core, 32'(1) << index, "after the timed doorbell");
        claim_expect(core, core, 32'd0, "a second time");

        // Rung doorbell: interrupt 2 cycles after the execute cycle
        item = doorbell(OP_DB_RING, core, second);
        env.request(other, item);
        check_uncontended(item, "ring");
        env.wait_cycles(2);
        check(irq_rose_at(core, item.hs_cycle + 4),
              $sformatf("cycle %0d port db_irq_o[%0d]: expected rise in cycle %0d after ring in cycle %0d",
                        env.cycle, core, item.hs_cycle + 4, item.hs_cycle + 2));
        claim_expect(other < NumCores ? other : core, core, 32'(1) << second, "after the ring");
        env.wait_cycles(4);
        check(env.last_out.db_irq[core] === 1'b0,
              $sformatf("cycle %0d port db_irq_o[%0d]: expected low after the claim", env.cycle, core));

        // Compare skipped by a frame reload fires in the cycle after the pulse
        read_time(core, now_value, now_cycle);
        item = doorbell(OP_DB_ARM, core, index, {now_value[63:23], 23'h7f_fff0});
        env.request(core, item);
        check_uncontended(item, "arm behind a frame reload");
        env.frame.forced_pulse = env.cycle + 10;
        target = env.frame.forced_pulse + 1;
        while (env.cycle < target + 4) env.wait_cycles(1);
        check(irq_rose_at(core, target + 2),
              $sformatf("cycle %0d port db_irq_o[%0d]: expected rise in cycle %0d after the frame pulse in %0d",
                        env.cycle, core, target + 2, target - 1));
        claim_expect(core, core, 32'(1) << index, "after the frame reload");

        // Compare in the past fires at once, a disarmed doorbell never fires
        read_time(core, now_value, now_cycle);
        item = doorbell(OP_DB_ARM, core, second, now_value - 64'd5);
        env.request(other, item);
        check_uncontended(item, "arm in the past");
        env.wait_cycles(1);
        check(irq_rose_at(core, item.hs_cycle + 4),
              $sformatf("cycle %0d port db_irq_o[%0d]: expected rise in cycle %0d after arming a past time",
                        env.cycle, core, item.hs_cycle + 4));
        claim_expect(core, core, 32'(1) << second, "after arming a past time");

        read_time(core, now_value, now_cycle);
        item = doorbell(OP_DB_ARM, core, index, now_value + 64'd40);
        env.request(other, item);
        item = doorbell(OP_DB_DISARM, core, index);
        env.request(other, item);
        check(item.rsp.data[0] === 1'b1,
              $sformatf("cycle %0d port rsp_o[%0d].data (disarm of an armed doorbell): expected 1 seen %b",
                        item.rsp_cycle, other, item.rsp.data[0]));
        env.wait_cycles(50);
        check(!irq_rose_between(core, now_cycle, env.cycle),
              $sformatf("cycle %0d port db_irq_o[%0d]: a disarmed doorbell fired", env.cycle, core));
        claim_expect(core, core, 32'd0, "after the disarm");
      end
    endtask

  endclass

  // ==========================================================================
  // stale_ack
  // ==========================================================================
  class test_stale_ack extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      for (int round = 0; round < 6; round++) begin
        int unsigned port = $urandom_range(NumReq - 1);
        logic [7:0]  lock = 8'($urandom());
        sau_item     take;
        sau_item     release_item;
        longint      release_cycle;
        longint      ack_cycle;
        longint      bcast_cycle;
        longint      rise_cycle = -1;
        longint      late_before;
        sau_apb_item hold_limit;

        // Drain left pending when the block reset hits
        env.l2.min_delay     = 40;
        env.l2.max_delay     = 40;
        env.l2.late_pct      = 100;
        env.l2.late_at_limit = 1;
        take = lock_op(OP_TAKE, lock);
        env.request(port, take);
        check_uncontended(take, "take before reset");
        release_item = lock_op(OP_RELEASE, lock);
        env.request(port, release_item);
        while (env.last_out.drain_req[port] !== 1'b1 && env.cycle < release_item.rsp_cycle + 20) begin
          env.wait_cycles(1);
        end
        check(env.last_out.drain_req[port] === 1'b1,
              $sformatf("cycle %0d port drain_req_o[%0d]: expected a drain request for the release",
                        env.cycle, port));
        env.wait_cycles($urandom_range(6, 1));
        late_before = env.l2.late_acks;
        env.resets.block_reset($urandom_range(2, 1));

        // Hold limit of class 0 written in R and R + 1, before the new hold starts
        hold_limit = new(1, RegHoldLimit, 32'd1_000_000);
        env.apb.requests.put(hold_limit);

        // Take and release at once after the reset, quick acknowledgment
        take         = lock_op(OP_TAKE, lock);
        release_item = lock_op(OP_RELEASE, lock);
        env.send(port, take);
        env.send(port, release_item);
        env.l2.min_delay = 0;
        env.l2.max_delay = 2;
        env.wait_item(release_item);
        release_cycle = env.resets.release_cycle;
        check(take.hs_cycle == release_cycle + 1,
              $sformatf("cycle %0d port req_ready_o[%0d]: take presented in R = %0d taken in %0d",
                        env.cycle, port, release_cycle, take.hs_cycle));
        check(take.rsp.status == ST_OK && take.rsp.data[7:0] == 8'd0 && take.rsp.data[TakeGrantedBit],
              $sformatf("cycle %0d port rsp_o[%0d]: take after reset expected granted ticket 0, seen status 0x%0h data 0x%0h",
                        take.rsp_cycle, port, take.rsp.status, take.rsp.data));
        check(release_item.rsp.status == ST_OK,
              $sformatf("cycle %0d port rsp_o[%0d]: release after reset expected ST_OK, seen 0x%0h",
                        release_item.rsp_cycle, port, release_item.rsp.status));

        for (int c = 0; c < 200 && rise_cycle < 0; c++) begin
          if (env.last_out.drain_req[port] === 1'b1) rise_cycle = env.cycle;
          else env.wait_cycles(1);
        end
        check(rise_cycle >= release_cycle + longint'(QuietCycles),
              $sformatf("cycle %0d port drain_req_o[%0d]: rose in cycle %0d, expected no earlier than R + %0d = %0d",
                        env.cycle, port, rise_cycle, QuietCycles, release_cycle + longint'(QuietCycles)));
        check(env.l2.late_acks > late_before,
              $sformatf("cycle %0d port drain_ack_i[%0d]: the late acknowledgment was not sent",
                        env.cycle, port));

        // Only the new acknowledgment completes the release
        wait_ack(port, rise_cycle, ack_cycle);
        wait_bcast(lock, 8'd1, release_cycle, bcast_cycle);
        check(bcast_cycle == ack_cycle + 4,
              $sformatf("cycle %0d port bcast_o[%0d]: lock %0d serving 1 expected in cycle %0d, seen %0d",
                        env.cycle, int'(lock) % NumBanks, lock, ack_cycle + 4, bcast_cycle));
        env.l2.late_pct = 0;
        env.wait_cycles(20);
      end
    endtask

  endclass

  // ==========================================================================
  // take_grant_race
  // ==========================================================================
  // A waiter's take meets the release completion of the holder at offsets
  // around the drain acknowledgment. Its response must be marked granted
  // exactly when the broadcast of its ticket is in or before the response.
  class test_take_grant_race extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      int unsigned delay = 6;
      env.l2.min_delay = delay;
      env.l2.max_delay = delay;

      for (int round = 0; round < 4; round++) begin
        for (int offset = -2; offset <= 6; offset++) begin
          int unsigned waiter = $urandom_range(NumReq - 2);
          int unsigned holder = $urandom_range(NumReq - 1, waiter + 1);
          logic [7:0]  lock   = 8'($urandom());
          sau_item     take_holder = lock_op(OP_TAKE, lock);
          sau_item     release_holder = lock_op(OP_RELEASE, lock);
          sau_item     take_waiter = lock_op(OP_TAKE, lock);
          sau_item     release_waiter = lock_op(OP_RELEASE, lock);
          longint      ack_cycle;
          longint      bcast_cycle;
          logic [7:0]  ticket;
          bit          granted;

          if (round % 2 == 1) begin
            int unsigned swap = waiter;
            waiter = holder;
            holder = swap;
          end

          env.request(holder, take_holder);
          ticket = take_holder.rsp.data[7:0];
          env.request(holder, release_holder);
          while (env.last_out.drain_req[holder] !== 1'b1) env.wait_cycles(1);

          // The responder acknowledges delay + 1 cycles after it sees the request
          ack_cycle = env.cycle + delay + 1;
          while (env.cycle < ack_cycle + offset - 2) env.wait_cycles(1);
          env.send(waiter, take_waiter);
          env.wait_item(take_waiter);
          check(take_waiter.hs_cycle == ack_cycle + offset,
                $sformatf("cycle %0d port req_ready_o[%0d]: take expected in cycle %0d, taken in %0d",
                          env.cycle, waiter, ack_cycle + offset, take_waiter.hs_cycle));
          wait_bcast(lock, ticket + 8'd1, ack_cycle, bcast_cycle);

          granted = take_waiter.rsp.data[TakeGrantedBit];
          check(take_waiter.rsp.status == ST_OK && granted == (bcast_cycle <= take_waiter.rsp_cycle),
                $sformatf("cycle %0d port rsp_o[%0d]: take of lock %0d with broadcast in cycle %0d expected granted %0b, seen data 0x%0h",
                          take_waiter.rsp_cycle, waiter, lock, bcast_cycle,
                          bcast_cycle <= take_waiter.rsp_cycle, take_waiter.rsp.data));

          env.request(waiter, release_waiter);
          env.wait_cycles(30);
        end
      end
    endtask

  endclass

  // ==========================================================================
  // regs_basic
  // ==========================================================================
  class test_regs_basic extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task read_expect(logic [11:0] addr, logic [31:0] expected, bit error, string what);
      sau_apb_item item = new(0, addr);
      env.apb_transfer(item);
      check(item.slverr === error && (error || item.rdata === expected),
            $sformatf("cycle %0d port prdata_o (%s at 0x%03h): expected 0x%08h error %0b, seen 0x%08h error %b",
                      item.end_cycle, what, addr, expected, error, item.rdata, item.slverr));
    endtask

    task write_expect(logic [11:0] addr, logic [31:0] data, bit error, string what);
      sau_apb_item item = new(1, addr, data);
      env.apb_transfer(item);
      check(item.slverr === error,
            $sformatf("cycle %0d port pslverr_o (%s at 0x%03h): expected %0b seen %b",
                      item.end_cycle, what, addr, error, item.slverr));
    endtask

    task body();
      sau_item     time_read;
      sau_apb_item command;
      sau_apb_item low;
      sau_apb_item high;
      logic [63:0] expected;
      longint      execute;

      // Identification and reset values
      read_expect(RegId, 32'h5341_0100, 0, "ID");
      read_expect(RegConfig, {7'd0, 1'b0, 4'd0, 4'd4, 8'd16, 8'd20}, 0, "CONFIG");
      read_expect(RegIrqStatus, 32'd0, 0, "IRQ_STATUS after reset");
      read_expect(RegEventLevel, 32'd0, 0, "EVENT_LEVEL after reset");
      read_expect(RegReflagged, 32'd0, 0, "REFLAGGED after reset");
      for (int c = 0; c < 4; c++) read_expect(RegClassEvent + 12'(4 * c), 32'd0, 0, "CLASS_EVENTS after reset");

      // Read and write access
      write_expect(RegCtrl, 32'h3, 0, "CTRL");
      read_expect(RegCtrl, 32'h3, 0, "CTRL");
      check(env.last_out.sup_irq === 1'b0,
            $sformatf("cycle %0d port sup_irq_o: expected low with IRQ_STATUS clear, seen %b",
                      env.cycle, env.last_out.sup_irq));
      write_expect(RegCtrl, 32'h0, 0, "CTRL");
      write_expect(RegId, 32'h1234, 1, "write to ID");
      write_expect(RegTimeLo, 32'h1234, 1, "write to TIME_LO");
      read_expect(12'h3fc, 32'd0, 1, "unmapped");
      write_expect(RegWaitLimit + 12'h8, 32'd777, 0, "WAIT_LIMIT2");
      read_expect(RegWaitLimit + 12'h8, 32'd777, 0, "WAIT_LIMIT2");
      write_expect(RegClassMap + 12'h3c, 32'ha5a5_0f0f, 0, "CLASS_MAP15");
      read_expect(RegClassMap + 12'h3c, 32'ha5a5_0f0f, 0, "CLASS_MAP15");

      // A refused command sets IRQ_STATUS[1] at the end of its pready cycle
      env.apb_write(RegCtrl, 32'h2);
      command = new(1, RegCmd, {15'd0, 1'b1, 8'd9, 8'($urandom())});
      env.apb_transfer(command);
      check(command.slverr === 1'b1 && env.last_out.sup_irq === 1'b0,
            $sformatf("cycle %0d port sup_irq_o: expected low with pready of a refused command, seen %b (pslverr %b)",
                      command.end_cycle, env.last_out.sup_irq, command.slverr));
      env.wait_cycles(1);
      check(env.cycle == command.end_cycle + 1 && env.last_out.sup_irq === 1'b1,
            $sformatf("cycle %0d port sup_irq_o: expected high in cycle %0d, one after pready of a refused command, seen %b",
                      env.cycle, command.end_cycle + 1, env.last_out.sup_irq));
      read_expect(RegCmdStatus, 32'(ST_STALE), 0, "CMD_STATUS after a refused command");
      read_expect(RegIrqStatus, 32'h2, 0, "IRQ_STATUS after a refused command");
      env.apb_write(RegIrqStatus, 32'h2);
      env.wait_cycles(1);
      check(env.last_out.sup_irq === 1'b0,
            $sformatf("cycle %0d port sup_irq_o: expected low after clearing IRQ_STATUS", env.cycle));
      env.apb_write(RegCtrl, 32'h0);

      // TIME_LO holds the time base of its access cycle, taken from a time read
      for (int i = 0; i < 8; i++) begin
        time_read = new(OP_TIME_READ);
        env.request($urandom_range(NumReq - 1), time_read);
        check_uncontended(time_read, "time read");
        execute = time_read.rsp_cycle - 3;
        env.wait_cycles($urandom_range(20));
        low = new(0, RegTimeLo);
        env.apb_transfer(low);
        high = new(0, RegTimeHi);
        env.apb_transfer(high);
        expected = time_read.rsp.data + 64'(low.end_cycle - execute);
        check(low.rdata === expected[31:0] && high.rdata === expected[63:32],
              $sformatf("cycle %0d port prdata_o (TIME_LO in access cycle %0d): expected 0x%08h_%08h seen 0x%08h_%08h",
                        low.end_cycle, low.end_cycle, expected[63:32], expected[31:0], high.rdata, low.rdata));
      end
    endtask

  endclass

  // ==========================================================================
  // skip_chain
  // ==========================================================================
  class test_skip_chain extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      env.supervisor_on = 0;
      env.l2.min_delay  = 1;
      env.l2.max_delay  = 8;

      for (int round = 0; round < 10; round++) begin
        int unsigned ports [$];
        int unsigned count = $urandom_range(7, 2);
        int unsigned skips = $urandom_range(count - 1);
        logic [7:0]  lock  = 8'($urandom());
        sau_item     take;
        sau_item     waits [$];
        logic [7:0]  ticket;

        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();

        take = lock_op(OP_TAKE, lock);
        env.request(ports[0], take);
        check_uncontended(take, "take of free lock");
        ticket = take.rsp.data[7:0];
        for (int i = 1; i <= count; i++) begin
          sau_item item;
          take_waiting(ports[i], lock, ticket + 8'(i), item);
          waits.push_back(item);
        end

        // The first waiters leave by cancel or by requester reset
        for (int i = 1; i <= skips; i++) begin
          if (round % 2 == 1 && i % 2 == 0) begin
            logic [NumReq-1:0] mask = '0;
            mask[ports[i]] = 1'b1;
            env.resets.requester_reset(mask, 2);
            env.wait_cycles(6);
          end else begin
            sau_item cancel = lock_op(OP_CANCEL, lock);
            env.request(ports[i], cancel);
            check(cancel.rsp.status == ST_OK && cancel.rsp.data[7:0] == ticket + 8'(i),
                  $sformatf("cycle %0d port rsp_o[%0d]: cancel of lock %0d expected ST_OK ticket %0d, seen status 0x%0h data 0x%0h",
                            cancel.rsp_cycle, ports[i], lock, ticket + 8'(i), cancel.rsp.status, cancel.rsp.data));
          end
        end

        // One cycle per skipped ticket, then the hand-off chain to the end
        release_handoff(ports[0], lock, ticket + 8'(skips + 1), skips);
        for (int i = skips + 1; i <= count; i++) begin
          release_handoff(ports[i], lock, ticket + 8'(i + 1));
        end
        env.wait_cycles(20);
      end
    endtask

  endclass

  // ==========================================================================
  // force_advance
  // ==========================================================================
  class test_force_advance extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      env.supervisor_on = 0;

      for (int round = 0; round < 9; round++) begin
        int unsigned holder = $urandom_range(NumReq - 1);
        int unsigned waiter = (holder + $urandom_range(NumReq - 1, 1)) % NumReq;
        logic [7:0]  lock   = 8'($urandom());
        int unsigned variant = round % 3;
        sau_item     take;
        sau_item     wait_take;
        sau_item     late;
        sau_apb_item command;
        logic [7:0]  ticket;
        logic [31:0] status;
        longint      bcast_cycle;
        longint      ack_cycle;

        env.l2.min_delay = (variant == 2) ? 60 : 1;
        env.l2.max_delay = (variant == 2) ? 60 : 6;
        take = lock_op(OP_TAKE, lock);
        env.request(holder, take);
        check_uncontended(take, "take of free lock");
        ticket = take.rsp.data[7:0];
        take_waiting(waiter, lock, ticket + 8'd1, wait_take);

        // Holder lost to a reset, alive, or releasing with its drain outstanding
        if (variant == 0) begin
          logic [NumReq-1:0] mask = '0;
          mask[holder] = 1'b1;
          env.resets.requester_reset(mask, $urandom_range(3, 1));
          env.wait_cycles(8);
        end else if (variant == 2) begin
          late = lock_op(OP_RELEASE, lock);
          env.request(holder, late);
          check_uncontended(late, "release before the force-advance");
        end

        // A stale expected value is refused
        command = new(1, RegCmd, {15'd0, 1'b1, ticket + 8'd7, lock});
        env.apb_transfer(command);
        apb_read(RegCmdStatus, status);
        check(command.slverr === 1'b1 && status[3:0] == ST_STALE,
              $sformatf("cycle %0d port pslverr_o (stale force-advance of lock %0d): expected error and ST_STALE, seen %b and 0x%0h",
                        command.end_cycle, lock, command.slverr, status[3:0]));

        // The force-advance hands the lock to the waiter one cycle after pready
        command = new(1, RegCmd, {15'd0, 1'b1, ticket, lock});
        env.apb_transfer(command);
        apb_read(RegCmdStatus, status);
        check(command.slverr === 1'b0 && status[3:0] == ST_OK,
              $sformatf("cycle %0d port pslverr_o (force-advance of lock %0d serving %0d): expected no error and ST_OK, seen %b and 0x%0h",
                        command.end_cycle, lock, ticket, command.slverr, status[3:0]));
        wait_bcast(lock, ticket + 8'd1, command.end_cycle - 4, bcast_cycle);
        check(bcast_cycle == command.end_cycle + 1,
              $sformatf("cycle %0d port bcast_o[%0d]: lock %0d serving %0d expected in cycle %0d, one after pready, seen %0d",
                        env.cycle, int'(lock) % NumBanks, lock, ticket + 8'd1, command.end_cycle + 1, bcast_cycle));

        if (variant == 2) begin
          // The old release retires with no effect once acknowledged
          wait_ack(holder, late.hs_cycle, ack_cycle);
          env.wait_cycles(10);
          check(first_bcast(lock, bcast_cycle + 1) < 0,
                $sformatf("cycle %0d port bcast_o[%0d]: stale release of lock %0d acknowledged in cycle %0d made a broadcast",
                          env.cycle, int'(lock) % NumBanks, lock, ack_cycle));
        end else begin
          // The late holder gets an error
          late = lock_op(OP_RELEASE, lock);
          env.request(holder, late);
          check(late.rsp.status == ST_NOT_OWNER,
                $sformatf("cycle %0d port rsp_o[%0d]: release by the old holder of lock %0d expected ST_NOT_OWNER, seen 0x%0h",
                          late.rsp_cycle, holder, lock, late.rsp.status));
        end

        env.l2.min_delay = 1;
        env.l2.max_delay = 6;
        release_handoff(waiter, lock, ticket + 8'd2);
        env.wait_cycles(20);
      end
    endtask

  endclass

  // ==========================================================================
  // fairness_basic
  // ==========================================================================
  class test_fairness_basic extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task expect_event(logic [7:0] lock, logic [7:0] ticket, int unsigned requester, bit hold);
      logic [31:0] level;
      logic [31:0] head;
      logic [31:0] length;
      apb_read(RegEventLevel, level);
      apb_read(RegEventLock, head);
      apb_read(RegEventWait, length);
      check(level == 32'd1 && head[7:0] == lock && head[15:8] == ticket &&
            head[20:16] == 5'(requester) && head[24] == hold,
            $sformatf("cycle %0d port prdata_o (event FIFO): expected 1 event lock %0d ticket %0d requester %0d hold %0b, seen level %0d head 0x%08h",
                      env.cycle, lock, ticket, requester, hold, level, head));
      apb_read(RegEventLevel, level);
      check(level == 32'd0, $sformatf("cycle %0d port prdata_o (EVENT_LEVEL after pop): expected 0 seen %0d",
                                      env.cycle, level));
    endtask

    task body();
      for (int round = 0; round < 4; round++) begin
        int unsigned holder = $urandom_range(NumReq - 1);
        int unsigned waiter = (holder + $urandom_range(NumReq - 1, 1)) % NumReq;
        logic [7:0]  lock   = 8'($urandom());
        int unsigned limit  = $urandom_range(40, 10);
        int unsigned lock_class = round;
        sau_item     take;
        sau_item     wait_take;
        logic [7:0]  ticket;
        logic [31:0] events;
        longint      start;

        // Class of the lock, its wait limit, interrupt enabled
        env.apb_write(RegClassMap + 12'(4 * (lock / 16)), 32'(lock_class) << (2 * (lock % 16)));
        env.apb_write(RegWaitLimit + 12'(4 * lock_class), 32'(limit));
        env.apb_write(RegHoldLimit + 12'(4 * lock_class), 32'd1_000_000);
        env.apb_write(RegCtrl, 32'h1);

        // One wait longer than the limit flags once
        take = lock_op(OP_TAKE, lock);
        env.request(holder, take);
        check_uncontended(take, "take of free lock");
        ticket = take.rsp.data[7:0];
        start = env.cycle;
        take_waiting(waiter, lock, ticket + 8'd1, wait_take);
        env.wait_cycles(limit + 20);
        check(starve_cycles(start, env.cycle) == 1,
              $sformatf("cycle %0d port starve_o: expected one cycle high for a wait over %0d cycles, seen %0d",
                        env.cycle, limit, starve_cycles(start, env.cycle)));
        check(env.last_out.sup_irq === 1'b1,
              $sformatf("cycle %0d port sup_irq_o: expected high after a logged event", env.cycle));
        expect_event(lock, ticket + 8'd1, waiter, 1'b0);
        apb_read(RegClassEvent + 12'(4 * lock_class), events);
        check(events == 32'd1, $sformatf("cycle %0d port prdata_o (CLASS_EVENTS%0d): expected 1 seen %0d",
                                         env.cycle, lock_class, events));
        env.apb_write(RegIrqStatus, 32'h1);
        env.wait_cycles(2);
        check(env.last_out.sup_irq === 1'b0,
              $sformatf("cycle %0d port sup_irq_o: expected low after clearing IRQ_STATUS", env.cycle));

        // One hold longer than the limit flags once. The limit is lowered
        // after the first holder has released, so only the waiter's hold counts.
        start = env.cycle;
        release_handoff(holder, lock, ticket + 8'd1);
        env.apb_write(RegHoldLimit + 12'(4 * lock_class), 32'(limit));
        env.wait_cycles(limit + 20);
        check(starve_cycles(start, env.cycle) == 1,
              $sformatf("cycle %0d port starve_o: expected one cycle high for a hold over %0d cycles, seen %0d",
                        env.cycle, limit, starve_cycles(start, env.cycle)));
        expect_event(lock, ticket + 8'd1, waiter, 1'b1);
        env.apb_write(RegHoldLimit + 12'(4 * lock_class), 32'd1_000_000);
        release_handoff(waiter, lock, ticket + 8'd2);
        env.apb_write(RegIrqStatus, 32'h1);
        env.wait_cycles(10);
      end
    endtask

  endclass

  // ==========================================================================
  // bad_release
  // ==========================================================================
  class test_bad_release extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      env.supervisor_on = 0;
      for (int round = 0; round < 8; round++) begin
        int unsigned owner = $urandom_range(NumReq - 1);
        int unsigned other = (owner + $urandom_range(NumReq - 1, 1)) % NumReq;
        int unsigned waiter = (other + $urandom_range(NumReq - 2, 1)) % NumReq;
        logic [7:0]  lock  = 8'($urandom());
        bit          queued = round % 2 == 1 && waiter != owner;
        longint      start = env.cycle;
        longint      ack_cycle;
        sau_item     first;
        sau_item     second;
        sau_item     item;
        logic [7:0]  ticket;

        env.l2.min_delay = 12;
        env.l2.max_delay = 20;

        // Release of a free lock
        item = lock_op(OP_RELEASE, lock);
        expect_status(other, item, ST_NOT_HELD, "release of a free lock");

        take_granted(owner, lock, ticket);
        if (queued) take_waiting(waiter, lock, ticket + 8'd1, item);

        // Release by a requester that does not own the lock
        item = lock_op(OP_RELEASE, lock);
        expect_status(other, item, ST_NOT_OWNER, "release by a non-owner");

        // Double release, back to back, then a non-owner while it drains
        first  = lock_op(OP_RELEASE, lock);
        second = lock_op(OP_RELEASE, lock);
        env.send(owner, first);
        env.send(owner, second);
        env.wait_item(first);
        env.wait_item(second);
        check(first.rsp.status == ST_OK && second.rsp.status == ST_NOT_HELD,
              $sformatf("cycle %0d port rsp_o[%0d]: double release of lock %0d expected ST_OK then ST_NOT_HELD, seen 0x%0h then 0x%0h",
                        second.rsp_cycle, owner, lock, first.rsp.status, second.rsp.status));
        item = lock_op(OP_RELEASE, lock);
        expect_status(other, item, ST_NOT_HELD, "release by a non-owner while releasing");
        wait_ack(owner, first.hs_cycle, ack_cycle);
        env.wait_cycles(6);
        expect_bcast(lock, ticket + 8'd1, ack_cycle + 4, "hand-off after the accepted release");

        // Release by the old owner after the hand-off
        item = lock_op(OP_RELEASE, lock);
        expect_status(owner, item, queued ? ST_NOT_OWNER : ST_NOT_HELD, "late release by the old owner");
        env.wait_cycles(12);

        // One broadcast and one drain for the whole round
        check(bcast_count(lock, start, env.cycle) == 1,
              $sformatf("cycle %0d port bcast_o[%0d]: expected one broadcast of lock %0d since cycle %0d, seen %0d",
                        env.cycle, int'(lock) % NumBanks, lock, start, bcast_count(lock, start, env.cycle)));
        check(env.find_ack(other, start) < 0 && env.find_ack(owner, ack_cycle + 1) < 0,
              $sformatf("cycle %0d port drain_req_o: a refused release raised a drain request", env.cycle));

        if (queued) begin
          env.l2.min_delay = 1;
          env.l2.max_delay = 6;
          release_handoff(waiter, lock, ticket + 8'd2);
        end
        env.wait_cycles(10);
      end
    endtask

  endclass

  // ==========================================================================
  // holder_reset
  // ==========================================================================
  class test_holder_reset extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      env.supervisor_on = 0;
      for (int round = 0; round < 8; round++) begin
        int unsigned       holder = $urandom_range(NumReq - 1);
        int unsigned       waiter = (holder + $urandom_range(NumReq - 1, 1)) % NumReq;
        logic [7:0]        lock   = 8'($urandom());
        bit                queued = round % 2 == 0;
        logic [NumReq-1:0] mask   = '0;
        logic [7:0]        ticket;
        longint            start;
        sau_item           item;
        sau_apb_item       force_item;

        take_granted(holder, lock, ticket);
        if (queued) take_waiting(waiter, lock, ticket + 8'd1, item);

        // Holder reset, the lock stays held
        start = env.cycle;
        mask[holder] = 1'b1;
        reset_requesters(mask, $urandom_range(4, 1));
        probe_after_reset(holder);
        env.wait_cycles($urandom_range(30, 10));
        expect_lock(lock, LOCK_HELD, holder, "after the holder reset");
        check(bcast_count(lock, start, env.cycle) == 0,
              $sformatf("cycle %0d port bcast_o[%0d]: lock %0d broadcast while its holder was reset",
                        env.cycle, int'(lock) % NumBanks, lock));

        // Force-advance hands over one cycle after pready
        command(1, lock, ticket, force_item);
        check(force_item.slverr === 1'b0,
              $sformatf("cycle %0d port pslverr_o: force-advance of lock %0d serving %0d refused",
                        force_item.end_cycle, lock, ticket));
        env.wait_cycles(2);
        expect_bcast(lock, ticket + 8'd1, force_item.end_cycle + 1, "force-advance after the holder reset");

        // Late holder after its restart
        item = lock_op(OP_RELEASE, lock);
        expect_status(holder, item, queued ? ST_NOT_OWNER : ST_NOT_HELD, "release by the reset holder");
        env.wait_cycles(8);
        check(bcast_count(lock, force_item.end_cycle + 2, env.cycle) == 0,
              $sformatf("cycle %0d port bcast_o[%0d]: refused release of lock %0d made a broadcast",
                        env.cycle, int'(lock) % NumBanks, lock));
        if (queued) release_handoff(waiter, lock, ticket + 8'd2);
        env.wait_cycles(10);
      end
    endtask

  endclass

  // ==========================================================================
  // force_cases
  // ==========================================================================
  class test_force_cases extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    // Refused command and its interrupt
    task expect_refused(sau_apb_item item, logic [7:0] lock, string what);
      logic [31:0] value;
      check(item.slverr === 1'b1 && env.last_out.sup_irq === 1'b0,
            $sformatf("cycle %0d port pslverr_o (%s, lock %0d): expected error with sup_irq_o low, seen %b and %b",
                      item.end_cycle, what, lock, item.slverr, env.last_out.sup_irq));
      env.wait_cycles(1);
      check(env.last_out.sup_irq === 1'b1,
            $sformatf("cycle %0d port sup_irq_o (%s): expected high one cycle after pready", env.cycle, what));
      apb_read(RegCmdStatus, value);
      check(value[3:0] == ST_STALE,
            $sformatf("cycle %0d port prdata_o (CMD_STATUS after %s): expected 0x%0h seen 0x%0h",
                      env.cycle, what, ST_STALE, value[3:0]));
      env.apb_write(RegIrqStatus, 32'h2);
      env.wait_cycles(1);
      check(env.last_out.sup_irq === 1'b0,
            $sformatf("cycle %0d port sup_irq_o: expected low after clearing IRQ_STATUS", env.cycle));
    endtask

    task expect_accepted(sau_apb_item item, logic [7:0] lock, string what);
      logic [31:0] value;
      check(item.slverr === 1'b0,
            $sformatf("cycle %0d port pslverr_o (%s, lock %0d): expected no error", item.end_cycle, what, lock));
      apb_read(RegCmdStatus, value);
      check(value[3:0] == ST_OK,
            $sformatf("cycle %0d port prdata_o (CMD_STATUS after %s): expected 0x0 seen 0x%0h",
                      env.cycle, what, value[3:0]));
    endtask

    task body();
      env.supervisor_on = 0;
      env.apb_write(RegCtrl, 32'h2);
      for (int round = 0; round < 15; round++) begin
        int unsigned ports [$];
        logic [7:0]  lock = 8'($urandom());
        int unsigned variant = round % 5;
        int unsigned skips = $urandom_range(3);
        logic [7:0]  ticket;
        logic [31:0] value;
        longint      ack_cycle;
        sau_item     item;
        sau_item     late;
        sau_apb_item force_item;

        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();
        env.l2.min_delay = 1;
        env.l2.max_delay = 6;

        case (variant)
          // Held lock, canceled tickets then a live waiter
          0: begin
            take_granted(ports[0], lock, ticket);
            for (int i = 1; i <= skips; i++) begin
              take_waiting(ports[i], lock, ticket + 8'(i), item);
              item = lock_op(OP_CANCEL, lock);
              expect_status(ports[i], item, ST_OK, "cancel");
            end
            take_waiting(ports[skips + 1], lock, ticket + 8'(skips + 1), item);
            command(1, lock, ticket, force_item);
            expect_accepted(force_item, lock, "force-advance of a held lock");
            env.wait_cycles(skips + 2);
            expect_bcast(lock, ticket + 8'(skips + 1), force_item.end_cycle + 1 + skips,
                         "force-advance over skipped tickets");
            late = lock_op(OP_RELEASE, lock);
            expect_status(ports[0], late, ST_NOT_OWNER, "release by the old holder");
            release_handoff(ports[skips + 1], lock, ticket + 8'(skips + 2));
          end

          // Held lock, nobody waiting: the lock becomes free
          1: begin
            take_granted(ports[0], lock, ticket);
            command(1, lock, ticket, force_item);
            expect_accepted(force_item, lock, "force-advance of a held lock");
            env.wait_cycles(2);
            expect_bcast(lock, ticket + 8'd1, force_item.end_cycle + 1, "force-advance to free");
            inspect_lock(lock, value);
            check(value[1:0] == LOCK_FREE && value[23:16] == ticket + 8'd1 && value[31:24] == ticket + 8'd1,
                  $sformatf("cycle %0d port prdata_o (INSPECT0 of lock %0d): expected free at %0d, seen 0x%08h",
                            env.cycle, lock, ticket + 8'd1, value));
            late = lock_op(OP_RELEASE, lock);
            expect_status(ports[0], late, ST_NOT_HELD, "release by the old holder");
          end

          // Releasing lock whose drain is still outstanding
          2: begin
            env.l2.manual[ports[0]] = 1;
            take_granted(ports[0], lock, ticket);
            take_waiting(ports[1], lock, ticket + 8'd1, item);
            late = lock_op(OP_RELEASE, lock);
            expect_status(ports[0], late, ST_OK, "release");
            wait_drain(ports[0]);
            command(1, lock, ticket, force_item);
            expect_accepted(force_item, lock, "force-advance of a releasing lock");
            env.wait_cycles(2);
            expect_bcast(lock, ticket + 8'd1, force_item.end_cycle + 1, "force-advance of a releasing lock");

            // The drained release retires with no effect
            ack_cycle = env.cycle + 2 + $urandom_range(4);
            env.l2.ack_at(ports[0], ack_cycle);
            wait_until(ack_cycle + 10);
            check(bcast_count(lock, force_item.end_cycle + 2, env.cycle) == 0 &&
                  env.find_ack(ports[0], ack_cycle) >= 0,
                  $sformatf("cycle %0d port bcast_o[%0d]: stale release of lock %0d acknowledged in %0d made a broadcast",
                            env.cycle, int'(lock) % NumBanks, lock, ack_cycle));
            env.l2.release_manual();
            expect_lock(lock, LOCK_HELD, ports[1], "after the stale release retired");
            release_handoff(ports[1], lock, ticket + 8'd2);
          end

          // Free lock, with its own serving value
          3: begin
            inspect_lock(lock, value);
            if (value[1:0] == LOCK_FREE) begin
              command(1, lock, value[31:24], force_item);
              expect_refused(force_item, lock, "force-advance of a free lock");
            end
          end

          // Wrong expected value on a held lock
          default: begin
            take_granted(ports[0], lock, ticket);
            command(1, lock, ticket + 8'($urandom_range(255, 1)), force_item);
            expect_refused(force_item, lock, "force-advance with a wrong expected value");
            expect_lock(lock, LOCK_HELD, ports[0], "after a refused force-advance");
            release_handoff(ports[0], lock, ticket + 8'd1);
          end
        endcase
        env.wait_cycles(10);
      end
      env.apb_write(RegCtrl, 32'h0);
    endtask

  endclass

  // ==========================================================================
  // stale_release
  // ==========================================================================
  // Release A is still draining when the supervisor force-advances its lock.
  // The owner takes the lock again and releases it (release B) behind a
  // waiter. The acknowledgment that covers only A must change nothing.
  class test_stale_release extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      env.supervisor_on = 0;
      for (int round = 0; round < 8; round++) begin
        int unsigned owner  = 3;
        int unsigned waiter = 4;
        logic [7:0]  lock   = 8'd5;
        bit          early  = round % 2 == 1;
        logic [7:0]  ticket;
        logic [7:0]  again;
        longint      ack_a;
        longint      ack_b;
        sau_item     release_a;
        sau_item     release_b;
        sau_item     item;
        sau_apb_item force_item;

        if (round >= 2) begin
          owner  = $urandom_range(NumReq - 1);
          waiter = (owner + $urandom_range(NumReq - 1, 1)) % NumReq;
          lock   = 8'($urandom());
        end
        env.l2.manual[owner] = 1;

        // Release A, drain held
        take_granted(owner, lock, ticket);
        release_a = lock_op(OP_RELEASE, lock);
        expect_status(owner, release_a, ST_OK, "release A");
        wait_drain(owner);

        // Supervisor frees the lock, the owner takes it again
        command(1, lock, ticket, force_item);
        check(force_item.slverr === 1'b0,
              $sformatf("cycle %0d port pslverr_o: force-advance of lock %0d refused", force_item.end_cycle, lock));
        env.wait_cycles(2);
        expect_bcast(lock, ticket + 8'd1, force_item.end_cycle + 1, "force-advance over release A");
        take_granted(owner, lock, again);
        check(again == ticket + 8'd1,
              $sformatf("cycle %0d port rsp_o[%0d]: retake of lock %0d expected ticket %0d seen %0d",
                        env.cycle, owner, lock, ticket + 8'd1, again));
        take_waiting(waiter, lock, ticket + 8'd2, item);

        // Acknowledgment of A before or after release B
        if (early) begin
          ack_a = env.cycle + 2;
          env.l2.ack_at(owner, ack_a);
          wait_until(ack_a + 1);
        end
        release_b = lock_op(OP_RELEASE, lock);
        expect_status(owner, release_b, ST_OK, "release B");
        if (!early) begin
          ack_a = env.cycle + 2 + $urandom_range(3);
          env.l2.ack_at(owner, ack_a);
        end
        wait_until(ack_a + 12);
        check(env.find_ack(owner, ack_a) >= 0 && bcast_count(lock, ack_a, env.cycle) == 0,
              $sformatf("cycle %0d port bcast_o[%0d]: acknowledgment of release A in cycle %0d changed lock %0d",
                        env.cycle, int'(lock) % NumBanks, ack_a, lock));
        expect_lock(lock, LOCK_RELEASING, owner, "after release A retired");

        // B completes on its own acknowledgment only
        wait_drain(owner);
        ack_b = env.cycle + 2 + $urandom_range(5);
        env.l2.ack_at(owner, ack_b);
        wait_until(ack_b + 6);
        check(bcast_count(lock, ack_a, ack_b + 3) == 0,
              $sformatf("cycle %0d port bcast_o[%0d]: lock %0d broadcast before the acknowledgment of release B",
                        env.cycle, int'(lock) % NumBanks, lock));
        expect_bcast(lock, ticket + 8'd2, ack_b + 4, "release B hands over");
        env.l2.release_manual();
        release_handoff(waiter, lock, ticket + 8'd3);
        env.wait_cycles(10);
      end
    endtask

  endclass

  // ==========================================================================
  // parallel_release
  // ==========================================================================
  // One drain covers releases of two locks on two banks. A release of a lock
  // on a third bank is kept draining meanwhile, so that both new releases
  // wait for the next request.
  class test_parallel_release extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      env.supervisor_on = 0;
      for (int round = 0; round < 8; round++) begin
        int unsigned ports [$];
        int unsigned owner;
        int unsigned chain_owner;
        bit          busy = round % 2 == 1;
        logic [7:0]  first_lock = 8'd1;
        logic [7:0]  second_lock = 8'd2;
        logic [7:0]  prime_lock = 8'd3;
        logic [7:0]  chain_lock;
        logic [7:0]  used [$];
        logic [7:0]  first_ticket;
        logic [7:0]  second_ticket;
        logic [7:0]  prime_ticket;
        logic [7:0]  chain_ticket;
        int unsigned skips = 0;
        longint      ack_prime;
        longint      ack_chain;
        longint      ack_both;
        longint      chain_end;
        sau_item     item;

        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();
        owner = (round < 2) ? 3 : ports[0];
        ports = ports.find(p) with (p != owner);
        chain_owner = ports.pop_front();
        if (round >= 2) begin
          first_lock  = {6'($urandom()), 2'd1};
          second_lock = {6'($urandom()), 2'd2};
          prime_lock  = {6'($urandom()), 2'($urandom_range(1) ? 0 : 3)};
        end
        used = '{first_lock, second_lock, prime_lock};
        chain_lock = bank_lock(1, used);
        env.l2.manual[owner] = 1;
        env.l2.manual[chain_owner] = 1;

        take_granted(owner, prime_lock, prime_ticket);
        take_granted(owner, first_lock, first_ticket);
        take_granted(owner, second_lock, second_ticket);

        // Long skip chain prepared on bank 1
        if (busy) begin
          skips = $urandom_range(15, 8);
          take_granted(chain_owner, chain_lock, chain_ticket);
          for (int i = 1; i <= skips; i++) begin
            take_waiting(ports[i], chain_lock, chain_ticket + 8'(i), item);
            item = lock_op(OP_CANCEL, chain_lock);
            expect_status(ports[i], item, ST_OK, "cancel");
          end
          item = lock_op(OP_RELEASE, chain_lock);
          expect_status(chain_owner, item, ST_OK, "release of the chain lock");
          wait_drain(chain_owner);
        end

        // Priming release, then both releases behind its drain
        item = lock_op(OP_RELEASE, prime_lock);
        expect_status(owner, item, ST_OK, "priming release");
        wait_drain(owner);
        item = lock_op(OP_RELEASE, first_lock);
        expect_status(owner, item, ST_OK, "release of the first lock");
        item = lock_op(OP_RELEASE, second_lock);
        expect_status(owner, item, ST_OK, "release of the second lock");
        ack_prime = env.cycle + 2;
        env.l2.ack_at(owner, ack_prime);
        wait_until(ack_prime + 1);
        wait_drain(owner);

        // One acknowledgment for both, bank 1 possibly inside the chain
        if (busy) begin
          ack_chain = env.cycle + 2;
          ack_both  = ack_chain + 2;
          env.l2.ack_at(chain_owner, ack_chain);
        end else begin
          ack_both = env.cycle + 2 + $urandom_range(3);
        end
        env.l2.ack_at(owner, ack_both);
        wait_until(ack_both + 8 + skips);
        expect_bcast(prime_lock, prime_ticket + 8'd1, ack_prime + 4, "priming release");
        expect_bcast(second_lock, second_ticket + 8'd1, ack_both + 4, "second lock, bank 2");
        if (busy) begin
          chain_end = ack_chain + 4 + skips;
          expect_bcast(chain_lock, chain_ticket + 8'(skips + 1), chain_end, "skip chain on bank 1");
          expect_bcast(first_lock, first_ticket + 8'd1, chain_end + 3, "first lock behind the chain");
        end else begin
          expect_bcast(first_lock, first_ticket + 8'd1, ack_both + 4, "first lock, bank 1");
        end
        env.l2.release_manual();
        env.wait_cycles(20);
      end
    endtask

  endclass

  // ==========================================================================
  // cancel_race
  // ==========================================================================
  // The next waiter cancels in the cycle in which the holder's release
  // completion is offered. Ties go by requester. While another lock keeps
  // the bank busy, the older event goes first whatever the requesters.
  class test_cancel_race extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    task body();
      env.supervisor_on = 0;
      for (int round = 0; round < 16; round++) begin
        int unsigned ports [$];
        int unsigned holder;
        int unsigned canceler;
        int unsigned follower;
        int unsigned busy_holder;
        int unsigned variant = round % 4;
        int unsigned bank = $urandom_range(NumBanks - 1);
        logic [7:0]  lock;
        logic [7:0]  busy_lock;
        logic [7:0]  used [$];
        logic [7:0]  ticket;
        logic [7:0]  busy_ticket;
        int unsigned busy_skips = 4;
        int unsigned delay;
        bit          cancel_first;
        longint      start;
        longint      ack_busy;
        longint      ack_cycle;
        longint      cancel_ts;
        longint      complete_ts;
        longint      first_accept;
        sau_item     item;
        sau_item     cancel;

        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();
        lock = bank_lock(bank, used);
        used.push_back(lock);
        busy_lock = bank_lock(bank, used);

        // Variants: tie with the canceler lower, tie with the holder lower,
        // cancel older against a lower holder, completion older against a
        // lower canceler
        holder   = ports[0];
        canceler = ports[1];
        if ((variant == 0 || variant == 3) != (canceler < holder)) begin
          holder   = ports[1];
          canceler = ports[0];
        end
        follower    = ports[2];
        busy_holder = ports[3];
        env.l2.manual[holder] = 1;
        env.l2.manual[busy_holder] = 1;

        take_granted(holder, lock, ticket);
        take_waiting(canceler, lock, ticket + 8'd1, item);
        take_waiting(follower, lock, ticket + 8'd2, item);
        item = lock_op(OP_RELEASE, lock);
        expect_status(holder, item, ST_OK, "release");
        wait_drain(holder);

        // Bank kept busy by a chain on another lock of the bank
        if (variant >= 2) begin
          take_granted(busy_holder, busy_lock, busy_ticket);
          for (int i = 1; i <= busy_skips; i++) begin
            take_waiting(ports[3 + i], busy_lock, busy_ticket + 8'(i), item);
            item = lock_op(OP_CANCEL, busy_lock);
            expect_status(ports[3 + i], item, ST_OK, "cancel");
          end
          item = lock_op(OP_RELEASE, busy_lock);
          expect_status(busy_holder, item, ST_OK, "release of the busy lock");
          wait_drain(busy_holder);
        end

        // A cancel sent in cycle c is at its port head from c + 3, and a
        // completion is offered from the cycle after its acknowledgment. The
        // busy chain is offered in start + 3, before both.
        start = env.cycle;
        cancel = lock_op(OP_CANCEL, lock);
        case (variant)
          0, 1: begin ack_cycle = start + 2; delay = 0; end
          2:    begin ack_cycle = start + 4; delay = 1; end
          default: begin ack_cycle = start + 3; delay = 2; end
        endcase
        if (variant >= 2) begin
          ack_busy = start + 2;
          env.l2.ack_at(busy_holder, ack_busy);
        end
        env.l2.ack_at(holder, ack_cycle);
        env.wait_cycles(delay);
        env.send(canceler, cancel);
        env.wait_item(cancel);
        wait_until(ack_cycle + 16);

        cancel_ts   = cancel.hs_cycle + 1;
        complete_ts = ack_cycle + 1;
        cancel_first = (cancel_ts < complete_ts) || (cancel_ts == complete_ts && canceler < holder);
        first_accept = (variant >= 2) ? ack_busy + 4 + busy_skips : (cancel_ts > complete_ts ? cancel_ts : complete_ts);
        check(variant >= 2 ? (cancel_ts <= first_accept && complete_ts <= first_accept) : cancel_ts == complete_ts,
              $sformatf("cycle %0d port req_ready_o[%0d]: cancel head in %0d and completion in %0d are not offered together",
                        env.cycle, canceler, cancel_ts, complete_ts));
        if (cancel_first) begin
          check(cancel.rsp.status == ST_OK && cancel.rsp_cycle == first_accept + 4,
                $sformatf("cycle %0d port rsp_o[%0d]: cancel ahead of the completion expected ST_OK in cycle %0d, seen 0x%0h in %0d",
                          cancel.rsp_cycle, canceler, first_accept + 4, cancel.rsp.status, cancel.rsp_cycle));
          expect_bcast(lock, ticket + 8'd2, first_accept + 5, "ticket skipped after the cancel");
        end else begin
          check(cancel.rsp.status == ST_NO_WAIT && cancel.rsp_cycle == first_accept + 7,
                $sformatf("cycle %0d port rsp_o[%0d]: cancel behind the completion expected ST_NO_WAIT in cycle %0d, seen 0x%0h in %0d",
                          cancel.rsp_cycle, canceler, first_accept + 7, cancel.rsp.status, cancel.rsp_cycle));
          expect_bcast(lock, ticket + 8'd1, first_accept + 3, "waiter granted ahead of its cancel");
        end
        if (variant >= 2) begin
          expect_bcast(busy_lock, busy_ticket + 8'(busy_skips + 1), ack_busy + 4 + busy_skips, "busy chain");
        end
        check(bcast_count(lock, start, env.cycle) == 1,
              $sformatf("cycle %0d port bcast_o[%0d]: expected one broadcast of lock %0d, seen %0d",
                        env.cycle, bank, lock, bcast_count(lock, start, env.cycle)));

        env.l2.release_manual();
        scrub_lock(lock);
        env.wait_cycles(10);
      end
    endtask

  endclass

  // ==========================================================================
  // ticket_wrap
  // ==========================================================================
  class test_ticket_wrap extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    // Takes of several ports at once, tickets returned in port order
    task take_all(int unsigned ports [$], logic [7:0] lock, output logic [7:0] tickets [$]);
      sau_item items [$];
      foreach (ports[i]) begin
        sau_item item = lock_op(OP_TAKE, lock);
        env.send(ports[i], item);
        items.push_back(item);
      end
      tickets.delete();
      foreach (items[i]) begin
        env.wait_item(items[i]);
        check(items[i].rsp.status == ST_OK && items[i].rsp.data[TakeGrantedBit] === 1'b0,
              $sformatf("cycle %0d port rsp_o[%0d]: take of lock %0d expected waiting, seen status 0x%0h data 0x%0h",
                        items[i].rsp_cycle, ports[i], lock, items[i].rsp.status, items[i].rsp.data));
        tickets.push_back(items[i].rsp.data[7:0]);
      end
    endtask

    task cancel_all(int unsigned ports [$], logic [7:0] lock);
      sau_item items [$];
      foreach (ports[i]) begin
        sau_item item = lock_op(OP_CANCEL, lock);
        env.send(ports[i], item);
        items.push_back(item);
      end
      foreach (items[i]) begin
        env.wait_item(items[i]);
        check(items[i].rsp.status == ST_OK,
              $sformatf("cycle %0d port rsp_o[%0d]: cancel of lock %0d expected ST_OK, seen 0x%0h",
                        items[i].rsp_cycle, ports[i], lock, items[i].rsp.status));
      end
    endtask

    task body();
      env.supervisor_on = 0;
      env.l2.min_delay = 0;
      env.l2.max_delay = 6;
      for (int round = 0; round < 2; round++) begin
        int unsigned ports [$];
        int unsigned waiters [$];
        int unsigned owner [256];
        bit          skipped [256];
        logic [7:0]  lock = 8'($urandom());
        logic [7:0]  tickets [$];
        logic [7:0]  serving;
        logic [7:0]  start;
        logic [7:0]  ticket;
        logic [31:0] value;
        int unsigned holder;
        int unsigned skips;

        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();
        scrub_lock(lock);
        inspect_lock(lock, value);
        serving = value[31:24];

        // Fast forward with skip chains until the holder's ticket lies 2 to
        // 19 below the wrap
        start = 8'(256 - $urandom_range(19, 2));
        while (serving != start) begin
          int unsigned distance = int'(8'(start - serving));
          int unsigned count = (distance - 1 > 19) ? 19 : distance - 1;
          take_granted(ports[0], lock, ticket);
          if (count > 0) begin
            waiters = ports[1:count];
            take_all(waiters, lock, tickets);
            cancel_all(waiters, lock);
          end
          release_handoff(ports[0], lock, serving + 8'(count + 1), count);
          serving = serving + 8'(count + 1);
        end

        // Twenty requesters on one lock across the wrap
        take_granted(ports[0], lock, ticket);
        check(ticket == start, $sformatf("cycle %0d port rsp_o[%0d]: expected ticket %0d seen %0d",
                                         env.cycle, ports[0], start, ticket));
        waiters = ports[1:19];
        take_all(waiters, lock, tickets);
        foreach (skipped[t]) skipped[t] = 0;
        for (int i = 1; i <= 19; i++) begin
          logic [7:0] wanted = start + 8'(i);
          int         index = -1;
          foreach (tickets[j]) if (tickets[j] == wanted) index = j;
          check(index >= 0, $sformatf("cycle %0d lock %0d: no waiter got ticket %0d", env.cycle, lock, wanted));
          if (index >= 0) owner[int'(wanted)] = waiters[index];
        end

        // Tickets 255 and 0 leave by cancel in odd rounds
        if (round % 2 == 1) begin
          int unsigned leaving [$];
          leaving.push_back(owner[255]);
          leaving.push_back(owner[0]);
          cancel_all(leaving, lock);
          skipped[255] = 1;
          skipped[0]   = 1;
        end

        // Hand-off chain in ticket order
        holder = ports[0];
        skips  = 0;
        for (int i = 1; i <= 20; i++) begin
          logic [7:0] next_ticket = start + 8'(i);
          if (i < 20 && skipped[int'(next_ticket)]) begin
            skips++;
            continue;
          end
          release_handoff(holder, lock, next_ticket, skips);
          if (i < 20) holder = owner[int'(next_ticket)];
          skips = 0;
        end
        inspect_lock(lock, value);
        check(value[1:0] == LOCK_FREE && value[23:16] == start + 8'd20 && value[31:24] == start + 8'd20,
              $sformatf("cycle %0d port prdata_o (INSPECT0 of lock %0d): expected free at %0d, seen 0x%08h",
                        env.cycle, lock, start + 8'd20, value));
        env.wait_cycles(10);
      end
    endtask

  endclass

  // ==========================================================================
  // skip_long
  // ==========================================================================
  class test_skip_long extends sau_test;

    bit record_busy [NumReq];
    bit entry_busy  [NumReq];
    bit holding     [NumReq];

    function new(sau_env env);
      super.new(env);
    endfunction

    function void leave(int unsigned r);
      if (record_busy[r]) entry_busy[r] = 1;
      else record_busy[r] = 1;
    endfunction

    task body();
      int unsigned lengths [$] = '{19, 1, 18, 2, 3, 5, 8, 13, 16, 17};
      env.supervisor_on = 0;
      env.l2.min_delay = 0;
      env.l2.max_delay = 6;
      lengths.push_back($urandom_range(19, 1));
      lengths.push_back($urandom_range(19, 1));

      foreach (lengths[round]) begin
        int unsigned banks [$] = '{0, 1, 2, 3};
        int unsigned bank_count = $urandom_range(3, 1);
        logic [7:0]  locks [$];
        logic [7:0]  firsts [$];
        int unsigned holders [$];
        int unsigned chains [$];
        longint      ack_cycle;
        int unsigned longest = 0;

        foreach (record_busy[r]) begin
          record_busy[r] = 0;
          entry_busy[r]  = 0;
          holding[r]     = 0;
        end
        banks.shuffle();

        for (int i = 0; i < bank_count; i++) begin
          int unsigned       wanted = (i == 0) ? lengths[round] : $urandom_range(12, 1);
          int unsigned       pool [$];
          int unsigned       takers [$];
          int unsigned       order [$];
          int unsigned       cancels [$];
          int unsigned       holder = NumReq;
          int unsigned       live = NumReq;
          logic [NumReq-1:0] mask = '0;
          logic [7:0]        lock = bank_lock(banks[i], locks);
          logic [7:0]        ticket;
          sau_item           items [$];
          sau_item           item;

          // Holder with a free wait entry, distinct per bank
          for (int r = 0; r < NumReq; r++) pool.push_back(r);
          pool.shuffle();
          foreach (pool[j]) begin
            if (holder == NumReq && !entry_busy[pool[j]] && !holding[pool[j]]) holder = pool[j];
          end
          if (holder == NumReq) break;
          take_granted(holder, lock, ticket);
          holding[holder] = 1;

          // Waiters that will be skipped take together
          foreach (pool[j]) begin
            if (pool[j] != holder && !entry_busy[pool[j]] && takers.size() < wanted) takers.push_back(pool[j]);
          end
          foreach (takers[j]) begin
            item = lock_op(OP_TAKE, lock);
            env.send(takers[j], item);
            items.push_back(item);
          end
          order = takers;
          foreach (items[j]) begin
            env.wait_item(items[j]);
            check(items[j].rsp.status == ST_OK && items[j].rsp.data[TakeGrantedBit] === 1'b0 &&
                  8'(items[j].rsp.data[7:0] - ticket) >= 8'd1 && 8'(items[j].rsp.data[7:0] - ticket) <= 8'(takers.size()),
                  $sformatf("cycle %0d port rsp_o[%0d]: take of lock %0d expected a waiting ticket after %0d, seen status 0x%0h data 0x%0h",
                            items[j].rsp_cycle, takers[j], lock, ticket, items[j].rsp.status, items[j].rsp.data));
          end

          // They leave by cancel or, while holding nothing, by a reset in one cycle
          items.delete();
          foreach (takers[j]) begin
            int unsigned r = takers[j];
            if (!holding[r] && $urandom_range(2) == 0) mask[r] = 1'b1;
            else cancels.push_back(r);
            leave(r);
          end
          if (mask != '0) begin
            reset_requesters(mask, $urandom_range(3, 1));
            env.wait_cycles(6);
          end
          foreach (cancels[j]) begin
            item = lock_op(OP_CANCEL, lock);
            env.send(cancels[j], item);
            items.push_back(item);
          end
          foreach (items[j]) begin
            env.wait_item(items[j]);
            check(items[j].rsp.status == ST_OK,
                  $sformatf("cycle %0d port rsp_o[%0d]: cancel of lock %0d expected ST_OK, seen 0x%0h",
                            items[j].rsp_cycle, cancels[j], lock, items[j].rsp.status));
          end

          // Live waiter behind the chain
          foreach (pool[j]) begin
            bit taken = 0;
            foreach (takers[m]) if (takers[m] == pool[j]) taken = 1;
            if (live == NumReq && pool[j] != holder && !entry_busy[pool[j]] && !taken) live = pool[j];
          end
          if (live != NumReq && $urandom_range(3) != 0) begin
            take_waiting(live, lock, ticket + 8'(takers.size() + 1), item);
            entry_busy[live] = 1;
          end

          locks.push_back(lock);
          firsts.push_back(ticket);
          holders.push_back(holder);
          chains.push_back(takers.size());
          if (takers.size() > longest) longest = takers.size();
        end

        // Holders release together, one acknowledgment cycle for all
        begin
          sau_item items [$];
          foreach (holders[i]) begin
            sau_item item = lock_op(OP_RELEASE, locks[i]);
            env.l2.manual[holders[i]] = 1;
            env.send(holders[i], item);
            items.push_back(item);
          end
          foreach (items[i]) env.wait_item(items[i]);
          foreach (holders[i]) wait_drain(holders[i]);
        end
        ack_cycle = env.cycle + 2;
        foreach (holders[i]) env.l2.ack_at(holders[i], ack_cycle);
        wait_until(ack_cycle + 6 + longest);
        foreach (locks[i]) begin
          expect_bcast(locks[i], firsts[i] + 8'(chains[i] + 1), ack_cycle + 4 + chains[i],
                       $sformatf("chain of %0d skips", chains[i]));
        end
        env.l2.release_manual();
        foreach (locks[i]) scrub_lock(locks[i]);
        env.wait_cycles(10);
      end
    endtask

  endclass

  // ==========================================================================
  // reset_states
  // ==========================================================================
  class test_reset_states extends sau_test;

    function new(sau_env env);
      super.new(env);
    endfunction

    // Requests presented while in reset, taken in the first cycle after it
    task probe_all(int unsigned ports [$]);
      sau_item items [$];
      foreach (ports[i]) begin
        sau_item item = new(OP_TIME_READ);
        env.send(ports[i], item);
        items.push_back(item);
      end
      foreach (items[i]) begin
        env.wait_item(items[i]);
        check(!items[i].killed && items[i].hs_cycle == env.resets.first_after[ports[i]],
              $sformatf("cycle %0d port req_ready_o[%0d]: request in the first cycle after reset (%0d) taken in %0d",
                        env.cycle, ports[i], env.resets.first_after[ports[i]], items[i].hs_cycle));
      end
    endtask

    // Request sent now is accepted in cycle a = now + 3. The requester is
    // in reset from a + offset on.
    task send_killed(int unsigned port, sau_item item, int unsigned offset, int unsigned length);
      logic [NumReq-1:0] mask = '0;
      mask[port] = 1'b1;
      env.send(port, item);
      env.wait_cycles(offset);
      reset_requesters(mask, length);
      probe_after_reset(port);
      check(item.killed && item.hs_cycle >= 0,
            $sformatf("cycle %0d port %0d: request taken in %0d expected killed by the reset",
                      env.cycle, port, item.hs_cycle));
    endtask

    function logic [NumReq-1:0] one_hot(int unsigned port);
      logic [NumReq-1:0] mask = '0;
      mask[port] = 1'b1;
      return mask;
    endfunction

    task body();
      env.supervisor_on = 0;
      env.l2.min_delay = 1;
      env.l2.max_delay = 6;

      for (int round = 0; round < 24; round++) begin
        int unsigned ports [$];
        int unsigned r;
        int unsigned h;
        int unsigned w;
        int unsigned length = $urandom_range(4, 1);
        logic [7:0]  lock = 8'($urandom());
        logic [7:0]  ticket;
        logic [31:0] value;
        longint      ack_cycle;
        sau_item     item;
        sau_apb_item force_item;

        for (int p = 0; p < NumReq; p++) ports.push_back(p);
        ports.shuffle();
        r = ports[0];
        h = ports[1];
        w = ports[2];

        case (round % 8)
          // Holding
          0: begin
            take_granted(r, lock, ticket);
            take_waiting(w, lock, ticket + 8'd1, item);
            reset_requesters(one_hot(r), length);
            probe_after_reset(r);
            expect_lock(lock, LOCK_HELD, r, "holder after its reset");
            command(1, lock, ticket, force_item);
            env.wait_cycles(2);
            expect_bcast(lock, ticket + 8'd1, force_item.end_cycle + 1, "force-advance after the reset");
            item = lock_op(OP_RELEASE, lock);
            expect_status(r, item, ST_NOT_OWNER, "release by the reset holder");
          end

          // Waiting
          1: begin
            take_granted(h, lock, ticket);
            take_waiting(r, lock, ticket + 8'd1, item);
            take_waiting(w, lock, ticket + 8'd2, item);
            reset_requesters(one_hot(r), length);
            probe_after_reset(r);
            release_handoff(h, lock, ticket + 8'd2, 1);
          end

          // Take in flight: killed in its execute cycle, or after it
          2: begin
            bit          held = $urandom_range(1);
            int unsigned offset = (round / 8) % 2 + 1;
            logic [7:0]  next_before;
            if (held) take_granted(h, lock, ticket);
            inspect_lock(lock, value);
            next_before = value[23:16];
            item = lock_op(OP_TAKE, lock);
            send_killed(r, item, offset, length);
            inspect_lock(lock, value);
            check(value[23:16] == next_before + 8'(offset - 1),
                  $sformatf("cycle %0d port prdata_o (INSPECT0 of lock %0d): take killed %0d cycles after acceptance expected next %0d, seen 0x%08h",
                            env.cycle, lock, offset, next_before + 8'(offset - 1), value));
            if (!held && offset == 2) begin
              check(value[1:0] == LOCK_HELD && value[12:8] == 5'(r),
                    $sformatf("cycle %0d port prdata_o (INSPECT0 of lock %0d): executed take expected held by %0d, seen 0x%08h",
                              env.cycle, lock, r, value));
            end
            if (held) begin
              item = lock_op(OP_TAKE, lock);
              expect_status(r, item, offset == 2 ? ST_CANCEL_PENDING : ST_OK, "take after the reset");
              release_handoff(h, lock, ticket + (offset == 2 ? 8'd2 : 8'd1), offset == 2 ? 1 : 0);
            end
          end

          // Release in flight
          3: begin
            int unsigned offset = (round / 8) % 2 + 1;
            take_granted(r, lock, ticket);
            take_waiting(w, lock, ticket + 8'd1, item);
            item = lock_op(OP_RELEASE, lock);
            send_killed(r, item, offset, length);
            if (offset == 1) begin
              expect_lock(lock, LOCK_HELD, r, "release killed in its execute cycle");
            end else begin
              wait_ack(r, item.hs_cycle, ack_cycle);
              env.wait_cycles(6);
              expect_bcast(lock, ticket + 8'd1, ack_cycle + 4, "release executed before the reset");
            end
          end

          // Atomic in flight, killed in its execute cycle or after it
          4: begin
            int unsigned offset = (round / 8) % 2 + 3;
            logic [11:0] word = 12'($urandom());
            logic [63:0] initial_value = {$urandom(), $urandom()};
            logic [63:0] increment = {$urandom(), $urandom()};
            sau_item     readback;
            item = mem(OP_SWAP, 1'b1, word, 1'b0, initial_value);
            env.request(h, item);
            item = mem(OP_FETCH_ADD, 1'b1, word, 1'b0, increment);
            send_killed(r, item, offset, length);
            readback = mem(OP_FETCH_OR, 1'b1, word, 1'b0, 64'd0);
            env.request(h, readback);
            check(readback.rsp.data === (offset == 4 ? initial_value + increment : initial_value),
                  $sformatf("cycle %0d port rsp_o[%0d].data: add killed %0d cycles after acceptance expected word 0x%016h, seen 0x%016h",
                            readback.rsp_cycle, h, offset, offset == 4 ? initial_value + increment : initial_value,
                            readback.rsp.data));
          end

          // Drain outstanding, acknowledged in or after the reset
          5: begin
            bit early = (round / 8) % 2 == 0;
            env.l2.manual[r] = 1;
            take_granted(r, lock, ticket);
            take_waiting(w, lock, ticket + 8'd1, item);
            item = lock_op(OP_RELEASE, lock);
            expect_status(r, item, ST_OK, "release");
            wait_drain(r);
            env.resets.requester_reset(one_hot(r), length + 2);
            ack_cycle = env.cycle + (early ? 3 : length + 6);
            env.l2.ack_at(r, ack_cycle);
            env.wait_cycles(2);
            probe_after_reset(r);
            wait_until(ack_cycle + 6);
            expect_bcast(lock, ticket + 8'd1, ack_cycle + 4, "release drained across the reset");
            env.l2.release_manual();
          end

          // Canceled record pending
          6: begin
            take_granted(h, lock, ticket);
            take_waiting(r, lock, ticket + 8'd1, item);
            item = lock_op(OP_CANCEL, lock);
            expect_status(r, item, ST_OK, "cancel");
            take_waiting(w, lock, ticket + 8'd2, item);
            reset_requesters(one_hot(r), length);
            probe_after_reset(r);
            item = lock_op(OP_TAKE, lock);
            expect_status(r, item, ST_CANCEL_PENDING, "take with its canceled ticket pending");
            release_handoff(h, lock, ticket + 8'd2, 1);
          end

          // Holding, waiting and canceled, reset in one cycle
          default: begin
            int unsigned       victims [$];
            logic [NumReq-1:0] mask = '0;
            logic [7:0]        locks [$];
            logic [7:0]        tickets [3];
            for (int i = 0; i < 3; i++) begin
              locks.push_back(bank_lock($urandom_range(NumBanks - 1), locks));
              victims.push_back(ports[i]);
              mask[ports[i]] = 1'b1;
            end
            take_granted(ports[0], locks[0], tickets[0]);
            take_granted(ports[3], locks[1], tickets[1]);
            take_waiting(ports[1], locks[1], tickets[1] + 8'd1, item);
            take_granted(ports[4], locks[2], tickets[2]);
            take_waiting(ports[2], locks[2], tickets[2] + 8'd1, item);
            item = lock_op(OP_CANCEL, locks[2]);
            expect_status(ports[2], item, ST_OK, "cancel");
            take_waiting(ports[5], locks[2], tickets[2] + 8'd2, item);
            reset_requesters(mask, length);
            probe_all(victims);
            expect_lock(locks[0], LOCK_HELD, ports[0], "holder reset with others");
            release_handoff(ports[3], locks[1], tickets[1] + 8'd2, 1);
            release_handoff(ports[4], locks[2], tickets[2] + 8'd2, 1);
            scrub_lock(locks[0]);
            scrub_lock(locks[2]);
          end
        endcase
        scrub_lock(lock);
        env.wait_cycles(10);
      end

      // One requester reset again and again under random traffic
      begin
        int unsigned victim = $urandom_range(NumReq - 1);
        fill_memory();
        program_registers();
        enable_doorbells();
        env.supervisor_on = 1;
        env.l2.max_delay = 10;
        foreach (env.agents[p]) begin
          env.agents[p].knobs.gap_pct     = $urandom_range(40, 5);
          env.agents[p].knobs.lock_pool   = 8;
          env.agents[p].knobs.weight_lock = 40;
        end
        env.set_random(1);
        env.apb.random_on = 1;
        for (int i = 0; i < 16; i++) begin
          env.wait_cycles($urandom_range(150, 20));
          reset_requesters(one_hot(victim), $urandom_range(6, 1));
          probe_after_reset(victim);
        end
        env.wait_cycles(100);
        env.quiesce();
        check_balanced();
      end
    endtask

  endclass

  // ==========================================================================
  // contention
  // ==========================================================================
  typedef enum int {
    BANK_HEAD,
    BANK_COMPLETE,
    BANK_COMMAND
  } bank_source_e;

  // One event offered to the lock bank under test
  class bank_event;
    bank_source_e source;
    int           requester;
    sau_op_e      op;
    logic [7:0]   lock;
    logic [7:0]   ticket;
    bit           force_advance;
    int           offset;
    sau_item      item;
    sau_apb_item  apb;
    longint       stamp;
    longint       accepted = -1;
    longint       due = -1;
    longint       bcast = -1;
    logic [7:0]   serving;
    bit           acts;
    bit           dropped;
  endclass

  // Lock as the test sees it: counters, owner and the tickets behind serving
  class lock_view;
    sau_lock_state_e state;
    int              owner;
    logic [7:0]      serving;
    logic [7:0]      next;
    int              waiter [int];
    bit              canceled [int];
  endclass

  // Age-then-requester order of one bank, with the outcome of each event.
  // Skipped tickets cost one busy cycle each.
  class bank_order;

    lock_view  locks [logic [7:0]];
    bit        waiting [NumReq];
    bank_event offered [$];

    function void advance(bank_event e, longint at_cycle, ref longint busy_until);
      lock_view view = locks[e.lock];
      int       skips = 0;
      view.serving++;
      forever begin
        int t = int'(view.serving);
        if (view.serving == view.next) begin
          view.state = LOCK_FREE;
          view.owner = -1;
          break;
        end
        if (view.waiter.exists(t) && !view.canceled[t]) begin
          view.state = LOCK_HELD;
          view.owner = view.waiter[t];
          waiting[view.waiter[t]] = 0;
          view.waiter.delete(t);
          view.canceled.delete(t);
          break;
        end
        view.waiter.delete(t);
        view.canceled.delete(t);
        skips++;
        view.serving++;
      end
      busy_until = at_cycle + 2 + skips;
      e.bcast    = at_cycle + 3 + skips;
      e.serving  = view.serving;
    endfunction

    function void execute(bank_event e, longint at_cycle, ref longint busy_until);
      lock_view view = locks[e.lock];
      int       r = e.requester;
      e.accepted = at_cycle;
      case (e.source)
        BANK_HEAD: begin
          e.due = at_cycle + 4;
          case (e.op)
            OP_TAKE: begin
              if (!waiting[r] && !(view.state != LOCK_FREE && view.owner == r)) begin
                if (view.state == LOCK_FREE) begin
                  view.state = LOCK_HELD;
                  view.owner = r;
                end else begin
                  view.waiter[int'(view.next)]   = r;
                  view.canceled[int'(view.next)] = 0;
                  waiting[r] = 1;
                end
                view.next++;
              end
            end
            OP_RELEASE: begin
              if (view.state == LOCK_HELD && view.owner == r) view.state = LOCK_RELEASING;
            end
            default: begin
              foreach (view.waiter[t]) begin
                if (view.waiter[t] == r && !view.canceled[t]) begin
                  view.canceled[t] = 1;
                  waiting[r] = 0;
                end
              end
            end
          endcase
        end
        BANK_COMPLETE: begin
          e.acts = view.state == LOCK_RELEASING && view.owner == r && view.serving == e.ticket;
          if (e.acts) advance(e, at_cycle, busy_until);
          else busy_until = at_cycle + 1;
        end
        default: begin
          e.due = at_cycle + 2;
          if (e.force_advance) begin
            e.acts = view.state != LOCK_FREE && view.serving == e.ticket;
            if (e.acts) begin
              // The old holder's release leaves its queue, so its completion
              // is never accepted, whether or not it was acknowledged.
              if (view.state == LOCK_RELEASING) begin
                foreach (offered[i]) begin
                  if (offered[i].source == BANK_COMPLETE && offered[i].accepted < 0 &&
                      offered[i].requester == view.owner && offered[i].lock == e.lock)
                    offered[i].dropped = 1;
                end
              end
              view.owner = -1;
              advance(e, at_cycle, busy_until);
            end else begin
              busy_until = at_cycle + 1;
            end
          end
        end
      endcase
    endfunction

    // Ties go to the lower requester, a completion ahead of its own head,
    // the supervisor last
    function int rank(bank_event e);
      if (e.source == BANK_COMMAND) return 2 * NumReq;
      return 2 * e.requester + (e.source == BANK_HEAD ? 1 : 0);
    endfunction

    function void schedule(bank_event events [$]);
      longint at_cycle = events[0].stamp;
      longint busy_until;
      int     left = events.size();
      offered = events;
      foreach (events[i]) if (events[i].stamp < at_cycle) at_cycle = events[i].stamp;
      busy_until = at_cycle - 1;
      while (left > 0) begin
        if (at_cycle > busy_until) begin
          int best = -1;
          foreach (events[i]) begin
            if (events[i].accepted < 0 && !events[i].dropped && events[i].stamp <= at_cycle &&
                (best < 0 || events[i].stamp < events[best].stamp ||
                 (events[i].stamp == events[best].stamp && rank(events[i]) < rank(events[best]))))
              best = i;
          end
          if (best >= 0) begin
            execute(events[best], at_cycle, busy_until);
            left = 0;
            foreach (events[i]) if (events[i].accepted < 0 && !events[i].dropped) left++;
          end
        end
        at_cycle++;
      end
    endfunction

  endclass

  class test_contention extends sau_test;

    int unsigned pool [$];
    bank_order   order;

    function new(sau_env env);
      super.new(env);
    endfunction

    function int unsigned fresh();
      return pool.pop_front();
    endfunction

    function lock_view view_of(logic [7:0] lock);
      if (!order.locks.exists(lock)) begin
        lock_view view = new();
        view.state   = LOCK_FREE;
        view.owner   = -1;
        view.serving = '0;
        view.next    = '0;
        order.locks[lock] = view;
      end
      return order.locks[lock];
    endfunction

    // Holder, canceled tickets and live waiters of one lock
    task prepare(logic [7:0] lock, int unsigned skips, int unsigned live, output int unsigned holder,
                 output int unsigned waiters [$]);
      lock_view   view = view_of(lock);
      logic [7:0] ticket;
      sau_item    item;
      holder = fresh();
      take_granted(holder, lock, ticket);
      view.state   = LOCK_HELD;
      view.owner   = holder;
      view.serving = ticket;
      view.next    = ticket + 8'd1;
      waiters.delete();
      for (int i = 0; i < skips + live; i++) begin
        int unsigned r = fresh();
        take_waiting(r, lock, view.next, item);
        view.waiter[int'(view.next)]   = r;
        view.canceled[int'(view.next)] = i < skips;
        view.next++;
        if (i < skips) begin
          item = lock_op(OP_CANCEL, lock);
          expect_status(r, item, ST_OK, "cancel");
        end else begin
          order.waiting[r] = 1;
          waiters.push_back(r);
        end
      end
    endtask

    function bank_event head(int unsigned r, sau_op_e op, logic [7:0] lock);
      bank_event e = new();
      e.source    = BANK_HEAD;
      e.requester = r;
      e.op        = op;
      e.lock      = lock;
      e.item      = lock_op(op, lock);
      return e;
    endfunction

    task body();
      int unsigned offered = 0;
      int unsigned delayed = 0;
      env.supervisor_on = 0;
      for (int round = 0; round < 40; round++) begin
        int unsigned bank = $urandom_range(NumBanks - 1);
        int unsigned count = 2 + round % 7;
        logic [7:0]  used [$];
        logic [7:0]  main_lock;
        logic [7:0]  second_lock;
        logic [7:0]  third_lock;
        logic [7:0]  free_lock;
        int unsigned main_holder;
        int unsigned second_holder;
        int unsigned third_holder;
        int unsigned main_waiters [$];
        int unsigned second_waiters [$];
        int unsigned third_waiters [$];
        int unsigned menu [$];
        int unsigned chosen [$];
        bit          command_used;
        bank_event   events [$];
        longint      base;
        longint      last;
        int unsigned expected_bcasts;

        order = new();
        pool.delete();
        for (int r = 0; r < NumReq; r++) pool.push_back(r);
        pool.shuffle();
        main_lock   = bank_lock(bank, used);
        used.push_back(main_lock);
        second_lock = bank_lock(bank, used);
        used.push_back(second_lock);
        third_lock  = bank_lock(bank, used);
        used.push_back(third_lock);
        free_lock   = bank_lock(bank, used);
        used.push_back(free_lock);
        void'(view_of(free_lock));

        prepare(main_lock, $urandom_range(2), 2, main_holder, main_waiters);
        prepare(second_lock, $urandom_range(1), 1, second_holder, second_waiters);
        prepare(third_lock, 0, 0, third_holder, third_waiters);

        // A release in the burst drains only after the checks
        env.l2.manual[third_holder] = 1;

        // Pick the events of the round, one supervisor command at most
        for (int i = 0; i < 15; i++) menu.push_back(i);
        menu.shuffle();
        foreach (menu[i]) begin
          if (chosen.size() >= count) break;
          if (menu[i] inside {[2:5]}) begin
            if (command_used) continue;
            command_used = 1;
          end
          chosen.push_back(menu[i]);
        end

        foreach (chosen[i]) begin
          bank_event e;
          case (chosen[i])
            0, 1: begin
              logic [7:0] lock = (chosen[i] == 0) ? main_lock : second_lock;
              int unsigned owner = (chosen[i] == 0) ? main_holder : second_holder;
              sau_item item = lock_op(OP_RELEASE, lock);
              env.l2.manual[owner] = 1;
              expect_status(owner, item, ST_OK, "release ahead of the burst");
              wait_drain(owner);
              order.locks[lock].state = LOCK_RELEASING;
              e = new();
              e.source    = BANK_COMPLETE;
              e.requester = owner;
              e.lock      = lock;
              e.ticket    = order.locks[lock].serving;
            end
            2, 3, 4, 5: begin
              logic [7:0] lock = (chosen[i] == 3) ? main_lock : (chosen[i] == 4) ? second_lock : third_lock;
              if (chosen[i] == 5) lock = used[$urandom_range(3)];
              e = new();
              e.source    = BANK_COMMAND;
              e.requester = NumReq;
              e.lock      = lock;
              e.force_advance     = chosen[i] != 5;
              e.ticket    = (chosen[i] == 4) ? order.locks[lock].serving + 8'd3 : order.locks[lock].serving;
            end
            6, 7:  e = head(fresh(), OP_TAKE, free_lock);
            8:     e = head(fresh(), OP_TAKE, main_lock);
            9:     e = head(third_holder, OP_RELEASE, third_lock);
            10:    e = head(fresh(), OP_RELEASE, main_lock);
            11:    e = head(main_waiters[1], OP_CANCEL, main_lock);
            12:    e = head(fresh(), OP_CANCEL, second_lock);
            13:    e = head(second_holder, OP_TAKE, free_lock);
            default: e = head(second_waiters[0], OP_TAKE, third_lock);
          endcase
          e.offset = $urandom_range(3);
          events.push_back(e);
        end

        // Burst: each event is offered in base + offset
        base = env.cycle + 6;
        foreach (events[i]) begin
          if (events[i].source == BANK_COMPLETE) env.l2.ack_at(events[i].requester, base + events[i].offset - 1);
        end
        while (env.cycle < base + 3) begin
          foreach (events[i]) begin
            if (events[i].source == BANK_HEAD && env.cycle == base + events[i].offset - 3) begin
              env.send(events[i].requester, events[i].item);
            end
            if (events[i].source == BANK_COMMAND && env.cycle == base + events[i].offset - 4) begin
              events[i].apb = new(1, RegCmd, {15'd0, events[i].force_advance, events[i].ticket, events[i].lock});
              env.apb.requests.put(events[i].apb);
            end
          end
          env.wait_cycles(1);
        end
        foreach (events[i]) begin
          if (events[i].item != null) env.wait_item(events[i].item);
          if (events[i].apb != null) begin
            while (!events[i].apb.done) env.wait_cycles(1);
          end
        end
        env.wait_cycles(30);

        // Stamps as seen at the ports, then the order they imply
        foreach (events[i]) begin
          case (events[i].source)
            BANK_HEAD:     events[i].stamp = events[i].item.hs_cycle + 1;
            BANK_COMPLETE: events[i].stamp = env.shared.acks[env.find_ack(events[i].requester, base - 4)].cycle + 1;
            default:       events[i].stamp = events[i].apb.setup_cycle + 2;
          endcase
        end
        order.schedule(events);

        last = base;
        expected_bcasts = 0;
        foreach (events[i]) begin
          bank_event e = events[i];
          string what = $sformatf("round %0d event %0d (%0d) stamped %0d accepted %0d", round, i,
                                  chosen[i], e.stamp, e.accepted);
          if (e.source == BANK_HEAD) begin
            check(e.item.rsp_cycle == e.due,
                  $sformatf("cycle %0d port rsp_o[%0d]: %s, op 0x%02h lock %0d expected response in cycle %0d",
                            e.item.rsp_cycle, e.requester, what, e.op, e.lock, e.due));
          end
          if (e.source == BANK_COMMAND) begin
            check(e.apb.end_cycle == e.due && (!e.force_advance || e.apb.slverr == !e.acts),
                  $sformatf("cycle %0d port pready_o: %s, command on lock %0d expected pready in cycle %0d error %0b, seen error %b",
                            e.apb.end_cycle, what, e.lock, e.due, e.force_advance && !e.acts, e.apb.slverr));
          end
          if (e.bcast >= 0) begin
            expected_bcasts++;
            expect_bcast(e.lock, e.serving, e.bcast, what);
          end
        end
        check(lane_count(bank, base - 4, env.cycle) == expected_bcasts,
              $sformatf("cycle %0d port bcast_o[%0d]: expected %0d broadcasts in round %0d, seen %0d",
                        env.cycle, bank, expected_bcasts, round, lane_count(bank, base - 4, env.cycle)));

        foreach (events[i]) begin
          offered++;
          if (events[i].accepted > events[i].stamp) delayed++;
        end

        env.l2.release_manual();
        env.wait_cycles(20);
        foreach (used[i]) scrub_lock(used[i]);
        env.wait_cycles(10);
      end
      $display("contention: %0d events, %0d accepted after their first offered cycle", offered, delayed);
      check(delayed > offered / 4,
            $sformatf("cycle %0d contention: only %0d of %0d events waited for the bank", env.cycle, delayed, offered));
    endtask

  endclass

  `include "sau_tests_cover.svh"
  `include "sau_tests_mem.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================
  `include "sau_tests_bins.svh"
  `include "sau_tests_locks.svh"

  function automatic sau_test create_test(string name, sau_env env);
    test_smoke_atomic   smoke_atomic;
    test_smoke_take     smoke_take;
    test_handoff        handoff;
    test_ops_all        ops_all;
    test_same_word      same_word;
    test_random_mixed   random_mixed;
    test_block_reset    block_reset;
    test_req_reset      req_reset;
    test_throughput     throughput;
    test_doorbell_basic doorbell_basic;
    test_stale_ack      stale_ack;
    test_take_grant_race take_grant_race;
    test_regs_basic     regs_basic;
    test_skip_chain     skip_chain;
    test_force_advance  force_advance;
    test_fairness_basic fairness_basic;
    test_contention     contention;
    test_skip_long      skip_long;
    test_ticket_wrap    ticket_wrap;
    test_bad_release    bad_release;
    test_cancel_race    cancel_race;
    test_holder_reset   holder_reset;
    test_force_cases    force_cases;
    test_stale_release  stale_release;
    test_parallel_release parallel_release;
    test_reset_states   reset_states;
    test_regs_reset     regs_reset;
    test_regs_sweep     regs_sweep;
    test_event_burst    event_burst;
    test_doorbell_corners doorbell_corners;
    test_lock_corners   lock_corners;
    test_queue_full     queue_full;
    test_apb_reset      apb_reset;
    test_mem_forward    mem_forward;
    test_mem_kill       mem_kill;
    test_lock_skip      lock_skip;
    test_lock_reset_meet lock_reset_meet;
    test_lock_drain     lock_drain;
    test_lock_take_order lock_take_order;
    case (name)
      "smoke_atomic":   begin smoke_atomic   = new(env); return smoke_atomic;   end
      "smoke_take":     begin smoke_take     = new(env); return smoke_take;     end
      "handoff":        begin handoff        = new(env); return handoff;        end
      "ops_all":        begin ops_all        = new(env); return ops_all;        end
      "same_word":      begin same_word      = new(env); return same_word;      end
      "random_mixed":   begin random_mixed   = new(env); return random_mixed;   end
      "block_reset":    begin block_reset    = new(env); return block_reset;    end
      "req_reset":      begin req_reset      = new(env); return req_reset;      end
      "throughput":     begin throughput     = new(env); return throughput;     end
      "doorbell_basic": begin doorbell_basic = new(env); return doorbell_basic; end
      "stale_ack":      begin stale_ack      = new(env); return stale_ack;      end
      "take_grant_race": begin take_grant_race = new(env); return take_grant_race; end
      "regs_basic":     begin regs_basic     = new(env); return regs_basic;     end
      "skip_chain":     begin skip_chain     = new(env); return skip_chain;     end
      "force_advance":  begin force_advance  = new(env); return force_advance;  end
      "fairness_basic": begin fairness_basic = new(env); return fairness_basic; end
      "contention":     begin contention     = new(env); return contention;     end
      "skip_long":      begin skip_long      = new(env); return skip_long;      end
      "ticket_wrap":    begin ticket_wrap    = new(env); return ticket_wrap;    end
      "bad_release":    begin bad_release    = new(env); return bad_release;    end
      "cancel_race":    begin cancel_race    = new(env); return cancel_race;    end
      "holder_reset":   begin holder_reset   = new(env); return holder_reset;   end
      "force_cases":    begin force_cases    = new(env); return force_cases;    end
      "stale_release":  begin stale_release  = new(env); return stale_release;  end
      "parallel_release": begin parallel_release = new(env); return parallel_release; end
      "reset_states":   begin reset_states   = new(env); return reset_states;   end
      "regs_reset":     begin regs_reset     = new(env); return regs_reset;     end
      "regs_sweep":     begin regs_sweep     = new(env); return regs_sweep;     end
      "event_burst":    begin event_burst    = new(env); return event_burst;    end
      "doorbell_corners": begin doorbell_corners = new(env); return doorbell_corners; end
      "lock_corners":   begin lock_corners   = new(env); return lock_corners;   end
      "queue_full":     begin queue_full     = new(env); return queue_full;     end
      "apb_reset":      begin apb_reset      = new(env); return apb_reset;      end
      "mem_forward":    begin mem_forward    = new(env); return mem_forward;    end
      "mem_kill":       begin mem_kill       = new(env); return mem_kill;       end
      "lock_skip":      begin lock_skip      = new(env); return lock_skip;      end
      "lock_reset_meet": begin lock_reset_meet = new(env); return lock_reset_meet; end
      "lock_drain":     begin lock_drain     = new(env); return lock_drain;     end
      "lock_take_order": begin lock_take_order = new(env); return lock_take_order; end
      default:          return null;
    endcase
  endfunction

endpackage
