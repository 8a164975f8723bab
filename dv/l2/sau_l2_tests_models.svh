// ============================================================================
// sau_l2_tests_models.svh
// Shared L2 protocol model counterexample tests
// ============================================================================

// ============================================================================
// Write to a pending line
// ============================================================================
class l2_test_model_pending_write extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    for (int round = 0; round < 8; round++) begin
      line_t        line = line_at(round % 4, 10 + round, 1);
      logic [31:0]  addr = line_address(line) + 32'h10 * (round % 4);
      logic [127:0] data = random_data();
      l2_port       core = env.ports[0];
      l2_item       fill;
      l2_item       write;
      l2_item       again;
      int           waited = 0;
      longint       dropped;
      if (round >= 4) warm('{line});

      // Core 0 holds its beats, so the fill arrives after the write is sent
      core.hold_ready = 1;
      fill = send(0, L2_READ_LINE, line_address(line));
      env.wait_cycles(round % 3);
      write = send(0, L2_WRITE, addr, 0, '1, data, 0);
      while (write.hs < 0 && waited < 200) begin
        @(env.cycle_done);
        waited++;
      end
      check(write.hs >= 0, $sformatf("round %0d: write of line 0x%07h not accepted", round, line));
      check(core.l1.exists(line) && core.l1[line].state == L1_PENDING && core.l1[line].written,
            $sformatf("round %0d: line 0x%07h not pending and marked after the write", round, line));
      env.wait_cycles(20);
      dropped = core.dropped_fills;
      core.hold_ready = 0;

      // The fill answers the load and leaves the line invalid
      wait_item(fill);
      check(fill.got_status == L2_ST_OK, $sformatf("round %0d: fill status %0d", round, fill.got_status));
      check(!core.l1.exists(line), $sformatf("round %0d: line 0x%07h kept after a marked fill", round, line));
      check(core.dropped_fills == dropped + 1, $sformatf("round %0d: marked fill not dropped", round));
      wait_item(write);

      // The next load misses and sees the write
      again = send(0, L2_READ_LINE, line_address(line));
      wait_item(again);
      check(again.l1_fill, $sformatf("round %0d: second read of line 0x%07h did not miss", round, line));
      check(again.rdata[128*addr[5:4]+:128] == data,
            $sformatf("round %0d: second read returns 0x%032h, written 0x%032h", round,
                      again.rdata[128*addr[5:4]+:128], data));
      check(l1_valid(0, line), $sformatf("round %0d: line 0x%07h not valid after an unmarked fill", round, line));
      l1_probe(0, line, "L1 copy after the read behind a marked fill");
    end
  endtask

endclass

// ============================================================================
// Park as an evict tracker ends
// ============================================================================
class l2_test_model_late_parker extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    for (int offset = 0; offset < 10; offset++) begin
      int unsigned bank = offset % 4;
      int unsigned set  = 32 + offset;
      line_t       lines[$];
      l2_item      items[$];
      l2_item      miss;
      l2_item      atomic;
      l2_item      after;
      line_t       victim;
      bit          found;
      int          waited = 0;

      // Core 0 makes the whole set dirty
      for (int t = 0; t < NumWays; t++) lines.push_back(line_at(bank, set, t + 1));
      foreach (lines[i]) items.push_back(send(0, L2_WRITE, line_address(lines[i]), 0, '1, random_data()));
      wait_items(items);

      // The miss evicts one of them and its B is held
      env.axi.hold_answers = 1;
      miss = send(16, L2_READ, line_address(line_at(bank, set, 40)), 0, '1);
      while (!found && waited < 400) begin
        @(env.cycle_done);
        waited++;
        foreach (env.axi.answers[i]) begin
          logic [31:0] held = line_address(env.axi.answers[i].line);
          if (bank_of(held) == bank && set_of(held) == set) begin
            victim = env.axi.answers[i].line;
            found  = 1;
          end
        end
      end
      check(found, $sformatf("offset %0d: no write-back of set %0d waiting for its B", offset, set));
      if (!found) begin
        env.axi.hold_answers = 0;
        continue;
      end

      // The B is let go a few cycles after the atomic, so one offset meets
      // the atomic's decision
      atomic = send(0, L2_FETCH_ADD, line_address(victim) + 32'h8, 1, '1, {64'd0, 64'd5});
      after  = send(0, L2_READ, line_address(victim), 0, '1);
      env.wait_cycles(offset);
      env.axi.hold_answers = 0;
      wait_item(atomic, 2000);
      wait_item(after, 2000);
      wait_item(miss, 2000);
      expect_status(atomic, L2_ST_OK, $sformatf("offset %0d: atomic of the victim", offset));
      expect_status(after, L2_ST_OK, $sformatf("offset %0d: read behind the atomic", offset));
      if (atomic.answered && env.axi.b_cycle_of.exists(victim)) begin
        check(atomic.done_cycle > env.axi.b_cycle_of[victim],
              $sformatf("offset %0d: atomic answered in %0d, before the B in %0d", offset, atomic.done_cycle,
                        env.axi.b_cycle_of[victim]));
        $display("offset %0d: atomic accepted in %0d, B in %0d, answered in %0d", offset, atomic.hs,
                 env.axi.b_cycle_of[victim], atomic.done_cycle);
      end
      quiesce();
    end
  endtask

endclass

// ============================================================================
// Park on the free trackers in the cycle of an end
// ============================================================================
class l2_test_model_park_at_end extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    for (int offset = 0; offset < 10; offset++) begin
      int unsigned bank  = offset % 4;
      int unsigned first = 5 * offset;
      l2_item      items[$];
      l2_item      misses[$];
      l2_item      late;
      longint      release_cycle;

      // Four full sets of clean lines, all shared by core 7
      for (int s = 0; s < 4; s++)
        for (int t = 0; t < NumWays; t++)
          items.push_back(send(7, L2_READ_LINE, line_address(line_at(bank, first + s, t + 1))));
      wait_items(items);

      // Each miss keeps a fill tracker and an evict tracker, which waits for
      // core 7 to take its invalidation
      env.ports[7].hold_ready = 1;
      env.axi.hold_reads      = 1;
      for (int s = 0; s < 4; s++)
        misses.push_back(send(16 + s, L2_READ, line_address(line_at(bank, first + s, 30)), 0, '1));
      env.wait_cycles(40);
      check(env.axi.reads.size() == 4,
            $sformatf("offset %0d: %0d fills open, expected 4", offset, env.axi.reads.size()));

      // A miss on an empty set parks while the invalidations are let go
      late = send(17, L2_READ, line_address(line_at(bank, first + 4, 30)), 0, '1);
      env.wait_cycles(offset);
      release_cycle = sh.cycle;
      env.ports[7].hold_ready = 0;
      env.wait_cycles(30);
      env.axi.hold_reads = 0;
      wait_item(late, 2000);
      wait_items(misses, 2000);
      expect_status(late, L2_ST_OK, $sformatf("offset %0d: miss parked on the free trackers", offset));
      check(env.axi.ar_cycle_of.exists(late.line()) && env.axi.ar_cycle_of[late.line()] > release_cycle,
            $sformatf("offset %0d: miss on an empty set fetched before any tracker ended", offset));
      $display("offset %0d: miss accepted in %0d, invalidations let go in %0d, answered in %0d", offset, late.hs,
               release_cycle + 1, late.done_cycle);
      for (int s = 0; s < 4; s++)
        for (int t = 0; t < NumWays; t++)
          if (env.axi.b_cycle_of.exists(line_at(bank, first + s, t + 1)))
            check(0, $sformatf("offset %0d: clean line 0x%07h written back", offset, line_at(bank, first + s, t + 1)));
      quiesce();
    end
  endtask

endclass

// ============================================================================
// Back-to-back line reads of two cores
// ============================================================================
class l2_test_model_back_to_back extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    for (int round = 0; round < 8; round++) begin
      line_t           line = line_at(round % 4, 20 + round, 1);
      l2_item          reads[$];
      l2_item          write;
      longint unsigned seen[2];
      warm('{line});

      reads.push_back(send(0, L2_READ_LINE, line_address(line)));
      env.wait_cycles(round % 4);
      reads.push_back(send(1, L2_READ_LINE, line_address(line)));
      wait_items(reads);
      check(l1_valid(0, line) && l1_valid(1, line),
            $sformatf("round %0d: cores 0 and 1 not both holding line 0x%07h", round, line));
      for (int c = 0; c < 2; c++) seen[c] = env.ports[c].invalidations;

      write = send(16 + round % 4, L2_WRITE, line_address(line), 0, '1, random_data());
      wait_item(write);
      for (int c = 0; c < 2; c++) begin
        check(!l1_valid(c, line), $sformatf("round %0d: core %0d keeps line 0x%07h after the write", round, c,
                                            line));
        check(env.ports[c].invalidations == seen[c] + 1,
              $sformatf("round %0d: core %0d took %0d invalidations, expected 1", round, c,
                        env.ports[c].invalidations - seen[c]));
      end
    end
  endtask

endclass

// ============================================================================
// A request right behind a fill
// ============================================================================
class l2_test_model_read_behind_fill extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    for (int offset = 0; offset < 12; offset++) begin
      line_t      line = line_at(offset % 4, 40 + offset, 3);
      line_data_t expected = sh.mem.read(line);
      l2_item     miss;
      l2_item     behind;
      int         waited = 0;

      // The fill is held until the burst is open, then a second request
      // follows it by a chosen number of cycles
      env.axi.hold_reads = 1;
      miss = send(16, L2_READ, line_address(line), 0, '1);
      while (env.axi.reads.size() == 0 && waited < 200) begin
        @(env.cycle_done);
        waited++;
      end
      check(env.axi.reads.size() == 1, $sformatf("offset %0d: no fill open for line 0x%07h", offset, line));
      env.axi.hold_reads = 0;
      env.wait_cycles(offset);
      if (offset % 2) behind = send(1, L2_READ_LINE, line_address(line));
      else behind = send(17, L2_READ, line_address(line) + 32'h30, 0, '1);
      wait_item(miss);
      wait_item(behind);

      check(miss.rdata[127:0] == expected[127:0],
            $sformatf("offset %0d: miss returns 0x%032h, memory holds 0x%032h", offset, miss.rdata[127:0],
                      expected[127:0]));
      if (offset % 2)
        check(behind.rdata == expected, $sformatf("offset %0d: line read behind the fill returns other data", offset));
      else
        check(behind.rdata[127:0] == expected[511:384],
              $sformatf("offset %0d: read behind the fill returns 0x%032h, memory holds 0x%032h", offset,
                        behind.rdata[127:0], expected[511:384]));
    end
  endtask

endclass

// ============================================================================
// A line read two cycles behind a write in the same set
// ============================================================================
class l2_test_model_read_behind_write extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    for (int round = 0; round < 12; round++) begin
      line_t      target = line_at(round % 4, 48 + round, 1);
      line_t      other  = line_at(round % 4, 48 + round, 2);
      line_data_t data;
      l2_item     items[$];
      l2_item     write;
      l2_item     read;

      // Both lines resident, the read line with known contents
      for (int q = 0; q < 4; q++) begin
        data[128*q+:128] = random_data();
        items.push_back(send(16 + q, L2_WRITE, line_address(target) + 32'h10 * q, 0, '1, data[128*q+:128]));
      end
      items.push_back(send(16, L2_WRITE, line_address(other), 0, '1, random_data()));
      wait_items(items);
      env.wait_cycles(4);

      write = send(17, L2_WRITE, line_address(other) + 32'h10 * (round % 4), 0, '1, random_data());
      env.wait_cycles(round % 5);
      read = send(3, L2_READ_LINE, line_address(target));
      wait_item(write);
      wait_item(read);
      check(read.rdata == data, $sformatf("round %0d: line 0x%07h read behind a write of 0x%07h returns other data",
                                          round, target, other));
    end
  endtask

endclass
