// ============================================================================
// sau_l2_tests_basic.svh
// Shared L2 opcode, timing and throughput tests
// ============================================================================

// ============================================================================
// Every opcode once, uncontended
// ============================================================================
class l2_test_smoke extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task one(int port, logic [4:0] op, logic [31:0] addr, logic size64, logic [15:0] mask,
           logic keep, string what);
    l2_item item = send(port, op, addr, size64, mask, random_data(), keep);
    wait_item(item);
    measure($sformatf("%s hit latency", what), item.first_visible - item.hs, HitLatency);
    env.wait_cycles(3);
  endtask

  task body();
    line_t       lines[$];
    logic [31:0] hits_before;
    logic [31:0] hits_after;
    for (int b = 0; b < NumBanks; b++) lines.push_back(line_at(b, 3, 7));
    warm(lines);
    env.wait_cycles(4);

    // Each opcode from an accelerator, on a line without sharers
    for (int op = 0; op <= 9; op++) begin
      one(16 + op % 4, 5'(op), line_address(lines[op % 4]) + 32'(8 * (op % 8)), 1, '1, 0,
          {op_name(5'(op)), " 64-bit"});
      one(16 + op % 4, 5'(op), line_address(lines[op % 4]) + 32'(4 * (op % 16)), 0, '1, 0,
          {op_name(5'(op)), " 32-bit"});
    end
    one(17, L2_READ, line_address(lines[1]) + 32'h20, 0, 16'h0ff0, 0, "READ");
    one(18, L2_READ_LINE, line_address(lines[2]), 0, '1, 0, "READ_LINE");
    one(19, L2_WRITE, line_address(lines[3]) + 32'h10, 0, 16'h8421, 0, "WRITE");

    // Error answers pass their bank at the same latency
    one(16, 5'h0c, line_address(lines[0]), 0, '1, 0, "unknown opcode");
    one(17, L2_FETCH_ADD, line_address(lines[1]) + 32'h4, 1, '1, 0, "misaligned atomic");
    one(18, L2_SWAP, line_address(lines[2]) + 32'h2, 0, '1, 0, "misaligned 32-bit atomic");
    one(19, L2_READ, line_address(lines[3]), 0, '0, 0, "empty-mask READ");
    one(16, L2_WRITE, line_address(lines[0]), 0, '0, 0, "empty-mask WRITE");

    // Cores: a read, a line read, then a kept write as the only sharer
    one(3, L2_READ, line_address(lines[0]), 0, 16'h00ff, 0, "core READ");
    one(5, L2_READ_LINE, line_address(lines[1]), 0, '1, 0, "core READ_LINE");
    one(5, L2_WRITE, line_address(lines[1]) + 32'h30, 0, 16'hff00, 1, "core WRITE kept by its only sharer");
    l1_probe(5, lines[1], "L1 copy after a kept write");
    check(l1_valid(5, lines[1]), "core 5 lost its copy on its own kept write");

    // Hit counter over hits alone
    read_reg(RegBankBase + RegHits, hits_before);
    for (int i = 0; i < 5; i++) one(16, L2_READ, line_address(lines[0]), 0, '1, 0, "READ");
    read_reg(RegBankBase + RegHits, hits_after);
    measure("bank 0 hits over five reads", longint'(hits_after - hits_before), 5);
  endtask

endclass

// ============================================================================
// Atomics against an independent computation
// ============================================================================
class l2_test_atomics extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task one(int port, line_t line, logic [4:0] op, logic size64, int unsigned word,
           logic [63:0] start_value, logic [63:0] operand, logic [63:0] compare);
    logic [31:0]  addr = line_address(line) + 32'(size64 ? 8 * word : 4 * word);
    logic [127:0] chunk = random_data();
    logic [15:0]  mask;
    l2_item       write;
    l2_item       atomic;
    l2_item       read;
    logic [63:0]  expected_new;
    logic [63:0]  seen_new;
    int unsigned  lane = size64 ? 8 * (word % 2) : 4 * (word % 4);

    // Known start value, the atomic, then a read of the word
    if (size64) chunk[8*lane+:64] = start_value;
    else chunk[8*lane+:32] = start_value[31:0];
    mask  = size64 ? 16'h00ff << lane : 16'h000f << lane;
    write = send(port, L2_WRITE, addr, 0, mask, chunk);
    atomic = send(port, op, addr, size64, '1, {compare, operand});
    read  = send(port, L2_READ, addr, 0, mask);
    wait_items('{write, atomic, read});

    expected_new = atomic_new(op, size64, start_value, operand, compare);
    seen_new     = size64 ? read.rdata[8*lane+:64] : {32'd0, read.rdata[8*lane+:32]};
    check(atomic.rdata[63:0] == (size64 ? start_value : {32'd0, start_value[31:0]}),
          $sformatf("%s %s: old value 0x%016h, expected 0x%016h", op_name(op), size64 ? "64-bit" : "32-bit",
                    atomic.rdata[63:0], start_value));
    check(seen_new == expected_new, $sformatf("%s %s on 0x%016h with 0x%016h (compare 0x%016h): 0x%016h, expected 0x%016h",
                                              op_name(op), size64 ? "64-bit" : "32-bit", start_value, operand,
                                              compare, seen_new, expected_new));
  endtask

  task body();
    line_t       lines[$];
    logic [63:0] values[$];
    for (int b = 0; b < NumBanks; b++) lines.push_back(line_at(b, 11, 2));
    warm(lines);
    values = '{64'h0, 64'h1, 64'h7fff_ffff, 64'h8000_0000, 64'hffff_ffff, 64'h7fff_ffff_ffff_ffff,
               64'h8000_0000_0000_0000, 64'hffff_ffff_ffff_ffff, 64'h1234_5678_9abc_def0};
    for (int op = 0; op <= 9; op++) begin
      for (int size = 0; size < 2; size++) begin
        for (int v = 0; v < 4; v++) begin
          logic [63:0] start_value = values[$urandom_range(values.size() - 1)];
          logic [63:0] operand = values[$urandom_range(values.size() - 1)];
          logic [63:0] compare = {$urandom(), $urandom()};
          if (v == 0) operand = {$urandom(), $urandom()};
          if (op == 5 && v < 2) compare = start_value;
          if (op == 5 && v < 2 && size == 0) compare[63:32] = $urandom();
          one(16 + v, lines[(op + v) % 4], 5'(op), 1'(size), $urandom_range(size ? 7 : 15), start_value,
              operand, compare);
        end
      end
    end

    // The same words from cores that hold the line, which lose their copies
    for (int c = 0; c < 4; c++) begin
      l2_item fill = send(c, L2_READ_LINE, line_address(lines[c]));
      l2_item atomic;
      wait_item(fill);
      atomic = send(16, L2_FETCH_ADD, line_address(lines[c]), 1, '1, {64'd0, 64'd1});
      wait_item(atomic);
      check(!l1_valid(c, lines[c]), $sformatf("core %0d still holds line 0x%07h after an atomic on it", c,
                                             lines[c]));
      atomic = send(c, L2_CAS, line_address(lines[c]) + 32'h8, 1, '1, {64'd5, 64'd6});
      wait_item(atomic);
    end
  endtask

endclass

// ============================================================================
// Line beats on consecutive cycles
// ============================================================================
class l2_test_line_beats extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    line_t  lines[$];
    l2_item items[$];
    for (int b = 0; b < NumBanks; b++) lines.push_back(line_at(b, 20, 3));
    warm(lines);
    foreach (lines[i]) begin
      l2_item item = send(16 + i, L2_READ_LINE, line_address(lines[i]));
      wait_item(item);
      measure("READ_LINE hit latency", item.first_visible - item.hs, HitLatency);
      measure("cycles from the first to the last line beat", item.done_cycle - item.first_accept, 3);
    end

    // Several lines queued at one port, then under backpressure
    for (int i = 0; i < 8; i++) items.push_back(send(17, L2_READ_LINE, line_address(lines[i % 4])));
    wait_items(items);
    random_backpressure(500);
    items.delete();
    for (int i = 0; i < 16; i++) items.push_back(send(i % 2 ? 2 : 18, L2_READ_LINE, line_address(lines[i % 4])));
    wait_items(items);
  endtask

endclass

// ============================================================================
// Same-word atomics, one per cycle in one bank
// ============================================================================
class l2_test_same_word extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    line_t  line = line_at(1, 17, 4);
    l2_item items[$];
    longint first = Never;
    longint last = 0;
    int     count;
    warm('{line});
    env.wait_cycles(4);

    // Twelve ports, eight fetch-adds each, on one word
    for (int round = 0; round < 8; round++) begin
      for (int p = 0; p < 12; p++) begin
        int port = p < 8 ? p : 8 + p;
        items.push_back(send(port, L2_FETCH_ADD, line_address(line) + 32'h18, 1, '1, {64'd0, 64'(p + 1)}));
      end
    end
    wait_items(items);
    count = items.size();
    foreach (items[i]) begin
      if (items[i].first_visible < first) first = items[i].first_visible;
      if (items[i].first_visible > last) last = items[i].first_visible;
    end
    measure("cycles for 96 same-word atomics in one bank", last - first + 1, count);
    measure_at_least("same-word atomics per cycle", real'(count) / real'(last - first + 1), 1.0);
  endtask

endclass

// ============================================================================
// Throughput over resident lines
// ============================================================================
class l2_test_throughput extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    longint unsigned start_count = 0;
    longint unsigned end_count = 0;
    longint          start_cycle;
    int unsigned     window = 2000;

    // Two ways of 64 sets per bank
    make_pool(64, 2);
    warm(sh.pool);
    quiesce();
    foreach (env.ports[p]) begin
      env.ports[p].uncached    = 1;
      env.ports[p].w_read      = 6;
      env.ports[p].w_read_line = 0;
      env.ports[p].w_store     = 1;
      env.ports[p].w_atomic    = 1;
      env.ports[p].random_on   = 1;
      env.ports[p].rate        = 1000;
    end
    env.wait_cycles(200);
    foreach (env.ports[p]) start_count += env.ports[p].issued;
    start_cycle = sh.cycle;
    env.wait_cycles(window);
    foreach (env.ports[p]) end_count += env.ports[p].issued;
    measure_at_least("requests per cycle, 20 saturated ports, 3 reads to 1 write or atomic",
                     real'(end_count - start_count) / real'(sh.cycle - start_cycle), 2.5);
  endtask

endclass

// ============================================================================
// Drain acknowledgment with nothing outstanding
// ============================================================================
class l2_test_drain_idle extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task drain(int port);
    env.drains[port].raise_request = 1;
    env.wait_cycles(2);
    while (env.drains[port].waiting) @(env.cycle_done);
    measure($sformatf("port %0d drain acknowledgment cycles after the rise, nothing outstanding", port),
            env.drains[port].last_latency, DrainIdleAck);
    env.wait_cycles(2);
  endtask

  // The request is registered, so one that is high in its rise cycle alone
  // is still acknowledged, in its second low cycle
  task pulse(int port);
    l2_drain       drain = env.drains[port];
    l2_drain_round round;
    drain.raise_request = 1;
    @(env.cycle_done);
    drain.drop_request = 1;
    env.wait_cycles(1 + DrainIdleAck + DrainLowAcks);
    round = drain.ended;
    check(round != null && round.fall == round.rise + 1,
          $sformatf("port %0d: drain request not held for its rise cycle alone", port));
    if (round == null) return;
    check(round.acked_low, $sformatf("port %0d: drain request high in %0d alone not acknowledged", port, round.rise));
    if (round.acked_low)
      measure($sformatf("port %0d drain acknowledgment cycles after the rise, request high one cycle", port),
              round.finish - round.rise, DrainIdleAck);
    env.wait_cycles(2);
  endtask

  task body();
    line_t  line = line_at(2, 5, 1);
    l2_item item;
    for (int p = 0; p < NumPorts; p++) drain(p);
    for (int p = 0; p < NumPorts; p += 3) pulse(p);

    // After stores that have been answered
    item = send(16, L2_WRITE, line_address(line), 0, '1, random_data());
    wait_item(item);
    env.wait_cycles(1);
    drain(16);
    item = send(4, L2_FETCH_OR, line_address(line) + 32'h8, 1, '1, {64'd0, 64'h10});
    wait_item(item);
    env.wait_cycles(1);
    drain(4);

    // Every port at once
    foreach (env.drains[p]) env.drains[p].raise_request = 1;
    env.wait_cycles(2);
    foreach (env.drains[p]) begin
      while (env.drains[p].waiting) @(env.cycle_done);
      measure($sformatf("port %0d drain acknowledgment cycles after the rise, all ports together", p),
              env.drains[p].last_latency, DrainIdleAck);
    end
  endtask

endclass

// ============================================================================
// Uncontended miss
// ============================================================================
class l2_test_miss_timing extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    logic [4:0] ops[$] = '{L2_READ, L2_READ_LINE, L2_WRITE, L2_FETCH_ADD};
    env.axi.r_delay_min = 6;
    env.axi.r_delay_max = 6;
    for (int b = 0; b < NumBanks; b++) begin
      foreach (ops[i]) begin
        line_t  line = line_at(b, 30 + i, 9);
        l2_item item = send(16 + b, ops[i], line_address(line), 1, '1, random_data());
        wait_item(item);
        check(env.axi.last_r_cycle.exists(line), $sformatf("no fill read of line 0x%07h", line));
        if (env.axi.last_r_cycle.exists(line))
          measure($sformatf("bank %0d %s miss, last R beat to first response beat", b, op_name(ops[i])),
                  item.first_visible - env.axi.last_r_cycle[line], MissLatency);
        env.wait_cycles(10);
      end
    end
  endtask

endclass
