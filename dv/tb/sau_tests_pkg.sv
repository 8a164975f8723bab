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
      sau_item items [8];

      // One atomic at a time
      for (int i = 0; i < 40; i++) begin
        sau_item item = mem(sau_op_e'($urandom_range(9)), 1'($urandom_range(1)), 12'($urandom()),
                            1'($urandom_range(1)), {$urandom(), $urandom()}, {$urandom(), $urandom()});
        env.request($urandom_range(NumReq - 1), item);
        check_uncontended(item, "atomic");
        env.wait_cycles($urandom_range(3));
      end

      // Eight ports at once, one per memory lane
      for (int round = 0; round < 10; round++) begin
        int unsigned ports [$];
        for (int r = 0; r < NumReq; r++) ports.push_back(r);
        ports.shuffle();
        for (int lane = 0; lane < 8; lane++) begin
          logic [11:0] word = {9'($urandom()), 3'(lane)};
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
        lock = 8'($urandom());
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
          takes[b] = lock_op(OP_TAKE, {6'($urandom()), 2'(b)});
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
        logic [7:0]  lock   = 8'($urandom());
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
        probes = probes[0:$urandom_range(5, 1)];
        foreach (probes[i]) begin
          sau_item item = mem(OP_FETCH_ADD, 1'b1, 12'($urandom()), 1'b0, 64'd1);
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
            items[r] = mem(OP_FETCH_XOR, 1'b0, 12'($urandom()), 1'b0, 64'($urandom()));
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

      // A refused command sets IRQ_STATUS[1] with its result
      env.apb_write(RegCtrl, 32'h2);
      command = new(1, RegCmd, {15'd0, 1'b1, 8'd9, 8'($urandom())});
      env.apb_transfer(command);
      check(command.slverr === 1'b1 && env.last_out.sup_irq === 1'b1,
            $sformatf("cycle %0d port sup_irq_o: expected high with pready of a refused command, seen %b (pslverr %b)",
                      command.end_cycle, env.last_out.sup_irq, command.slverr));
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
  // Test selection
  // ==========================================================================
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
      default:          return null;
    endcase
  endfunction

endpackage
