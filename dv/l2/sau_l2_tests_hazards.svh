// ============================================================================
// sau_l2_tests_hazards.svh
// Shared L2 eviction, resource and review-case tests
// ============================================================================

// ============================================================================
// Eviction of dirty lines with sharers
// ============================================================================
class l2_test_evict_sharers extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    line_t           lines[$];
    l2_item          items[$];
    longint unsigned writes_before;
    for (int t = 0; t < NumWays; t++) lines.push_back(line_at(0, 5, t + 1));

    // Every way dirty, then shared by two cores
    foreach (lines[i]) items.push_back(send(16 + i % 4, L2_WRITE, line_address(lines[i]), 0, '1, random_data()));
    wait_items(items);
    items.delete();
    foreach (lines[i]) begin
      items.push_back(send(i % 4, L2_READ_LINE, line_address(lines[i])));
      items.push_back(send(4 + i % 4, L2_READ_LINE, line_address(lines[i])));
    end
    wait_items(items);

    // Each new line of the set evicts one of them
    for (int extra = 0; extra < 3; extra++) begin
      line_t  line = line_at(0, 5, 20 + extra);
      l2_item item;
      writes_before = env.axi.aw_count[0];
      item = send(17, L2_READ, line_address(line), 0, '1);
      wait_item(item);
      quiesce();
      measure($sformatf("write-backs for new line %0d of a full dirty set", extra),
              longint'(env.axi.aw_count[0] - writes_before), 1);
      foreach (lines[i]) begin
        if (!env.axi.b_cycle_of.exists(lines[i])) continue;
        for (int c = 0; c < 8; c++)
          check(!l1_valid(c, lines[i]), $sformatf("core %0d keeps evicted line 0x%07h", c, lines[i]));
      end
    end
  endtask

endclass

// ============================================================================
// Every way of a set reserved, every tracker busy, a full park buffer
// ============================================================================
class l2_test_ways_reserved extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    l2_item items[$];
    env.axi.hold_reads = 1;
    for (int t = 0; t < NumWays + 3; t++)
      items.push_back(send(t < 4 ? 16 + t : t - 4, L2_READ, line_address(line_at(1, 9, t + 1)), 0, '1));
    env.wait_cycles(60);
    check(env.axi.reads.size() == NumWays,
          $sformatf("%0d fills open for %0d misses on one set, expected %0d", env.axi.reads.size(), items.size(),
                    NumWays));
    env.axi.hold_reads = 0;
    wait_items(items);
  endtask

endclass

class l2_test_trackers_busy extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    l2_item items[$];
    l2_item misses[$];
    line_t  resident = line_at(2, 40, 1);
    l2_item hit;

    // Four full sets of clean lines, all shared by core 7
    for (int s = 0; s < 4; s++)
      for (int t = 0; t < NumWays; t++) items.push_back(send(7, L2_READ_LINE, line_address(line_at(2, s, t + 1))));
    wait_items(items);
    warm('{resident});

    // Core 7 holds its invalidations, so each of four misses keeps a fill
    // and an evict tracker, and two misses on empty sets wait for a tracker
    env.ports[7].hold_ready = 1;
    env.axi.hold_reads      = 1;
    for (int s = 0; s < 4; s++)
      misses.push_back(send(s + 8, L2_WRITE, line_address(line_at(2, s, 30)), 0, '1, random_data()));
    env.wait_cycles(10);
    for (int s = 4; s < 6; s++)
      misses.push_back(send(s + 8, L2_WRITE, line_address(line_at(2, s, 30)), 0, '1, random_data()));
    env.wait_cycles(50);
    check(env.axi.reads.size() == 4, $sformatf("%0d fills open in bank 2, expected 4", env.axi.reads.size()));

    // A hit still passes while every tracker waits
    hit = send(19, L2_READ, line_address(resident), 0, '1);
    wait_item(hit, 100);
    env.ports[7].hold_ready = 0;
    env.axi.hold_reads      = 0;
    wait_items(misses);
  endtask

endclass

class l2_test_park_full extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    l2_item items[$];
    l2_item late[$];
    line_t  resident = line_at(3, 50, 1);
    warm('{resident});
    env.axi.hold_reads = 1;

    // Eight misses take every tracker, and their lines collect parked requests
    for (int s = 0; s < 8; s++) items.push_back(send(16 + s % 4, L2_READ, line_address(line_at(3, s, 2)), 0, '1));
    env.wait_cycles(20);
    for (int round = 0; round < 3; round++)
      for (int p = 0; p < 16; p++)
        items.push_back(send(p, p % 2 ? L2_WRITE : L2_FETCH_ADD, line_address(line_at(3, (p + round) % 8, 2)), 1,
                             '1, random_data()));
    env.wait_cycles(80);

    // New requests to a resident line wait for room too
    for (int p = 16; p < 20; p++) late.push_back(send(p, L2_READ, line_address(resident), 0, '1));
    env.wait_cycles(40);
    foreach (late[i]) check(!late[i].answered, $sformatf("%s admitted while the park buffer was full", late[i].image()));
    env.axi.hold_reads = 0;
    wait_items(items);
    wait_items(late);
  endtask

endclass

// ============================================================================
// A port whose output queue is full of reservations
// ============================================================================
class l2_test_inv_slot extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    line_t  shared_line = line_at(0, 12, 1);
    line_t  other_line = line_at(1, 12, 1);
    line_t  resident[$];
    l2_item items[$];
    l2_item writes[$];
    l2_item other_write;
    for (int i = 0; i < 8; i++) resident.push_back(line_at(i % 4, 13, 2));
    warm(resident);
    items.push_back(send(2, L2_READ_LINE, line_address(shared_line)));
    items.push_back(send(3, L2_READ_LINE, line_address(other_line)));
    wait_items(items);
    items.delete();

    // Core 2 stops taking beats with eight reads reserved
    env.ports[2].hold_ready = 1;
    for (int i = 0; i < 8; i++) items.push_back(send(2, L2_READ, line_address(resident[i]), 0, '1));
    env.wait_cycles(20);
    writes.push_back(send(16, L2_WRITE, line_address(shared_line), 0, '1, random_data()));
    writes.push_back(send(17, L2_FETCH_ADD, line_address(shared_line) + 32'h8, 1, '1, {64'd0, 64'd3}));
    other_write = send(18, L2_WRITE, line_address(other_line), 0, '1, random_data());
    wait_item(other_write, 100);
    check(!l1_valid(3, other_line), "core 3 kept its copy while core 2 was stalled");
    env.wait_cycles(60);
    env.ports[2].hold_ready = 0;
    wait_items(items);
    wait_items(writes);
    check(!l1_valid(2, shared_line), "core 2 kept its copy of a written line");
  endtask

endclass

// ============================================================================
// A miss on a victim whose write-back is not answered
// ============================================================================
class l2_test_victim_wb_pending extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    line_t  lines[$];
    l2_item items[$];
    l2_item item;
    line_t  victim;
    bit     found;
    for (int t = 0; t < NumWays; t++) lines.push_back(line_at(3, 21, t + 1));
    foreach (lines[i]) items.push_back(send(16 + i % 4, L2_WRITE, line_address(lines[i]), 0, '1, random_data()));
    wait_items(items);
    items.delete();

    // Evict one dirty line with its B held back
    env.axi.hold_answers = 1;
    item = send(16, L2_READ, line_address(line_at(3, 21, 30)), 0, '1);
    wait_item(item);
    env.wait_cycles(20);
    foreach (env.axi.answers[i]) begin
      victim = env.axi.answers[i].line;
      found  = 1;
    end
    check(found, "no write-back waiting for its B");
    if (found) begin
      items.push_back(send(17, L2_READ, line_address(victim), 0, '1));
      items.push_back(send(1, L2_READ_LINE, line_address(victim)));
      items.push_back(send(18, L2_WRITE, line_address(victim) + 32'h10, 0, '1, random_data()));
      env.wait_cycles(80);
      foreach (items[i]) check(!items[i].answered, $sformatf("%s answered before the victim's B", items[i].image()));
    end
    env.axi.hold_answers = 0;
    wait_items(items);
  endtask

endclass

// ============================================================================
// Fill and write-back bus errors
// ============================================================================
class l2_test_bus_errors extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task fill_error(logic [1:0] code, line_t line, logic [31:0] info);
    l2_item items[$];
    env.axi.read_error_line[line] = code;
    env.axi.r_delay_min = 20;
    env.axi.r_delay_max = 20;
    items.push_back(send(16, L2_READ, line_address(line), 0, '1));
    env.wait_cycles(3);
    items.push_back(send(5, L2_READ_LINE, line_address(line)));
    items.push_back(send(17, L2_WRITE, line_address(line), 0, '1, random_data()));
    items.push_back(send(18, L2_FETCH_ADD, line_address(line) + 32'h20, 1, '1, {64'd0, 64'd1}));
    wait_items(items);
    foreach (items[i]) expect_status(items[i], L2_ST_BUS_ERR, "request parked on a failed fill");
    check(!l1_valid(5, line), "a failed fill made an L1 line valid");
    expect_reg(RegErrAddr, line_address(line), "error address");
    expect_reg(RegErrInfo, info, "error kind");
    expect_reg(RegErrCount, 32'(env.axi.error_count), "error count");
    expect_reg(RegIrqStatus, 32'h2, "fill error status");
    write_reg(RegErrInfo, 32'h1);
    write_reg(RegIrqStatus, 32'h2);
    expect_reg(RegErrInfo, 32'h0, "error log cleared");
    expect_reg(RegIrqStatus, 32'h0, "status cleared");

    // The line is fetched again on the next access
    items.delete();
    items.push_back(send(19, L2_READ, line_address(line), 0, '1));
    wait_items(items);
    expect_status(items[0], L2_ST_OK, "access after a failed fill");
  endtask

  task writeback_error(logic [1:0] code, int unsigned set, logic [31:0] info);
    line_t  lines[$];
    l2_item items[$];
    l2_item item;
    env.axi.r_delay_min = 1;
    env.axi.r_delay_max = 4;
    for (int t = 0; t < NumWays; t++) lines.push_back(line_at(2, set, t + 1));
    foreach (lines[i]) begin
      items.push_back(send(16 + i % 4, L2_WRITE, line_address(lines[i]), 0, '1, random_data()));
      env.axi.write_error_line[lines[i]] = code;
    end
    wait_items(items);
    item = send(16, L2_READ, line_address(line_at(2, set, 40)), 0, '1);
    wait_item(item);
    quiesce();
    foreach (lines[i]) begin
      if (!env.axi.write_error_line.exists(lines[i])) begin
        expect_reg(RegErrAddr, line_address(lines[i]), "error address");
      end
    end
    env.axi.write_error_line.delete();
    expect_reg(RegErrInfo, info, "error kind");
    expect_reg(RegErrCount, 32'(env.axi.error_count), "error count");
    expect_reg(RegIrqStatus, 32'h4, "write-back error status");
    write_reg(RegErrInfo, 32'h1);
    write_reg(RegIrqStatus, 32'h4);
  endtask

  task body();
    write_reg(RegIrqEnable, 32'h6);
    fill_error(AxiSlvErr, line_at(1, 2, 5), 32'h1);
    fill_error(AxiDecErr, line_at(3, 7, 5), 32'h5);
    writeback_error(AxiSlvErr, 33, 32'h3);
    writeback_error(AxiDecErr, 34, 32'h7);

    // Errors on random bursts under traffic
    make_pool(2, 10, 44);
    env.axi.read_error_permille  = 30;
    env.axi.write_error_permille = 30;
    axi_delays(1, 30);
    all_random(1, 300);
    env.wait_cycles(1500);
    quiesce();
    env.axi.read_error_permille  = 0;
    env.axi.write_error_permille = 0;
  endtask

endclass

// ============================================================================
// Clean-all and flush-all under traffic
// ============================================================================
class l2_test_clean_flush extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    logic [31:0] status;
    l2_item      item;
    make_pool(3, 10);
    axi_delays(1, 12);
    write_reg(RegIrqEnable, 32'h1);
    all_random(1, 250);
    env.wait_cycles(600);
    maintenance(1);
    expect_reg(RegIrqStatus, 32'h1, "maintenance done after clean-all");
    check(env.last_irq, "irq_o low with maintenance done enabled");
    write_reg(RegIrqStatus, 32'h1);
    env.wait_cycles(300);
    write_reg(RegMaintCmd, 32'h2);
    write_reg(RegMaintCmd, 32'h1, 1);
    read_reg(RegMaintCmd, status);
    check(status == 32'h2, $sformatf("MAINT_CMD reads %0d after a flush-all", status));
    wait_maintenance();
    write_reg(RegIrqStatus, 32'h1);
    quiesce();

    // With nothing in flight a flush leaves no copy anywhere
    maintenance(2);
    write_reg(RegIrqStatus, 32'h1);
    for (int c = 0; c < NumCores; c++)
      check(env.ports[c].l1.size() == 0, $sformatf("core %0d holds %0d lines after flush-all", c,
                                                    env.ports[c].l1.size()));
    foreach (sh.model.lines[line])
      sh.model.add_check(line, -1, sh.cycle, sh.cycle + 1, '1, sh.mem.read(line),
                         "memory contents after flush-all");
    write_reg(RegMaintCmd, 32'h3, 1);
    item = send(16, L2_READ, line_address(sh.pool[0]), 0, '1);
    wait_item(item);
  endtask

endclass

// ============================================================================
// JL-1: partial writes back to back, and a line read behind a write
// ============================================================================
class l2_test_jl1 extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    for (int i = 0; i < 8; i++) begin
      line_t  line = line_at(i % 4, 14, 1 + i);
      l2_item items[$];
      l2_item write;
      warm('{line});
      items.push_back(send(16, L2_WRITE, line_address(line), 0, 16'h00ff << (8 * (i % 2)), random_data()));
      items.push_back(send(16, L2_WRITE, line_address(line) + 32'h10, 0, '1, random_data()));
      items.push_back(send(17, L2_WRITE, line_address(line) + 32'h10 * (i % 4), 0, 16'h0f0f, random_data()));
      items.push_back(send(18, L2_READ_LINE, line_address(line)));
      wait_items(items);
      items.delete();

      // A core reads the line right behind a write, then another write must
      // take its copy away
      items.push_back(send(19, L2_WRITE, line_address(line) + 32'h20, 0, '1, random_data()));
      items.push_back(send(9, L2_READ_LINE, line_address(line)));
      wait_items(items);
      l1_probe(9, line, "L1 copy of a line read behind a write");
      write = send(17, L2_WRITE, line_address(line) + 32'h30, 0, '1, random_data());
      wait_item(write);
      check(!l1_valid(9, line), $sformatf("core 9 keeps line 0x%07h after a later write", line));
      l1_probe(9, line, "L1 copy after a later write");
    end
  endtask

endclass

// ============================================================================
// JL-2: two cores read one line in consecutive cycles
// ============================================================================
class l2_test_jl2 extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    for (int i = 0; i < 8; i++) begin
      line_t  line = line_at(i % 4, 15, 1 + i);
      l2_item items[$];
      l2_item write;
      if (i >= 4) warm('{line});
      items.push_back(send(2, L2_READ_LINE, line_address(line)));
      if (i % 2) env.wait_cycles(1);
      items.push_back(send(6, L2_READ_LINE, line_address(line)));
      wait_items(items);
      write = send(16 + i % 4, i % 3 ? L2_WRITE : L2_SWAP, line_address(line), 1, '1, random_data());
      wait_item(write);
      check(!l1_valid(2, line), $sformatf("core 2 keeps line 0x%07h after a write", line));
      check(!l1_valid(6, line), $sformatf("core 6 keeps line 0x%07h after a write", line));
    end
  endtask

endclass

// ============================================================================
// JL-3: an accelerator writes a clean victim right after the miss
// ============================================================================
class l2_test_jl3 extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    for (int round = 0; round < 6; round++) begin
      line_t  lines[$];
      l2_item items[$];
      l2_item miss;
      int     set = 24 + round;
      for (int t = 0; t < NumWays; t++) lines.push_back(line_at(round % 4, set, t + 1));
      warm(lines);
      env.axi.r_delay_min = 2 + 4 * round;
      env.axi.r_delay_max = 2 + 4 * round;
      miss = send(16, L2_READ, line_address(line_at(round % 4, set, 50)), 0, '1);
      env.wait_cycles(round % 3);
      foreach (lines[i]) begin
        int port = i < 3 ? 17 + i : 8 + i;
        items.push_back(send(port, L2_WRITE, line_address(lines[i]) + 32'h10 * (i % 4), 0, '1, random_data()));
      end
      wait_item(miss);
      wait_items(items);
      quiesce();
    end
  endtask

endclass

// ============================================================================
// JL-4: a younger write of the same port around a re-admission
// ============================================================================
class l2_test_jl4 extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    for (int offset = 0; offset < 14; offset++) begin
      line_t  line = line_at(offset % 4, 16, 1 + offset);
      l2_item fill;
      l2_item items[$];
      l2_item read;
      warm('{line});
      fill = send(3, L2_READ_LINE, line_address(line));
      wait_item(fill);

      // Core 3 sits on an invalidation, so the first write waits
      env.ports[3].hold_ready = 1;
      items.push_back(send(17, L2_WRITE, line_address(line), 0, '1, random_data()));
      env.wait_cycles(2);
      items.push_back(send(16, L2_WRITE, line_address(line), 0, '1, random_data()));
      env.wait_cycles(20);
      env.ports[3].hold_ready = 0;
      env.wait_cycles(offset);
      items.push_back(send(16, L2_WRITE, line_address(line), 0, '1, random_data()));
      wait_items(items);
      read = send(18, L2_READ, line_address(line), 0, '1);
      wait_item(read);
      check(read.rdata[127:0] == items[2].data, $sformatf("line 0x%07h ends with 0x%032h, not the younger write 0x%032h",
                                                         line, read.rdata[127:0], items[2].data));
    end
  endtask

endclass

// ============================================================================
// JL-5: drains under continuous stores, behind a miss, with discards
// ============================================================================
class l2_test_jl5 extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task wait_drain(int port, int limit = 2000);
    int waited = 0;
    while (env.drains[port].waiting && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    check(!env.drains[port].waiting, $sformatf("port %0d: drain not acknowledged after %0d cycles", port, limit));
  endtask

  task body();
    line_t  resident[$];
    l2_item miss;
    l2_item items[$];
    for (int i = 0; i < 8; i++) resident.push_back(line_at(i % 4, 60, 1 + i));
    warm(resident);
    sh.pool = resident;

    // Continuous stores across the rise
    env.ports[16].random_on   = 1;
    env.ports[16].rate        = 1000;
    env.ports[16].w_read      = 0;
    env.ports[16].w_read_line = 0;
    env.ports[16].w_store     = 3;
    env.ports[16].w_atomic    = 1;
    env.wait_cycles(50);
    for (int i = 0; i < 5; i++) begin
      env.drains[16].raise_request = 1;
      env.wait_cycles(2);
      wait_drain(16);
      env.wait_cycles(10);
    end
    env.ports[16].random_on = 0;

    // A miss in flight ahead of hits
    env.axi.r_delay_min = 150;
    env.axi.r_delay_max = 150;
    miss = send(17, L2_WRITE, line_address(line_at(1, 61, 3)), 0, '1, random_data());
    env.wait_cycles(5);
    for (int i = 0; i < 4; i++) items.push_back(send(17, L2_WRITE, line_address(resident[i]), 0, '1, random_data()));
    wait_items(items);
    env.drains[17].raise_request = 1;
    env.wait_cycles(2);
    wait_drain(17);
    check(miss.answered, "drain acknowledged before the earlier miss was answered");

    // A store lost to a port reset, and stores answered with errors
    miss = send(6, L2_WRITE, line_address(line_at(2, 61, 3)), 0, '1, random_data());
    env.wait_cycles(5);
    env.drains[6].raise_request = 1;
    env.wait_cycles(3);
    env.port_reset_left[6] = 2;
    env.wait_cycles(4);
    wait_drain(6, 400);
    env.axi.r_delay_min = 10;
    env.axi.r_delay_max = 10;
    env.axi.read_error_line[line_at(3, 61, 3)] = AxiSlvErr;
    items.delete();
    items.push_back(send(7, L2_WRITE, line_address(line_at(3, 61, 3)), 0, '1, random_data()));
    items.push_back(send(7, L2_WRITE, line_address(resident[0]), 0, '0, random_data()));
    items.push_back(send(7, L2_FETCH_ADD, line_address(resident[1]) + 32'h4, 1, '1, random_data()));
    env.wait_cycles(2);
    env.drains[7].raise_request = 1;
    env.wait_cycles(2);
    wait_drain(7);
    wait_items(items);
  endtask

endclass

// ============================================================================
// JL-9: an invalidation decided after a fill
// ============================================================================
class l2_test_jl9 extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    env.ports[5].ready_permille = 600;
    for (int offset = 0; offset < 12; offset++) begin
      line_t  line = line_at(offset % 4, 18, 1 + offset);
      l2_item fill;
      l2_item write;
      if (offset >= 6) warm('{line});
      fill = send(5, L2_READ_LINE, line_address(line));
      env.wait_cycles(offset % 6);
      write = send(16 + offset % 4, L2_WRITE, line_address(line), 0, '1, random_data());
      wait_item(fill);
      wait_item(write);
      if (write.hs > fill.hs)
        check(!l1_valid(5, line), $sformatf("core 5 keeps line 0x%07h after a write behind its fill", line));
      l1_probe(5, line, "L1 copy after a write behind its fill");
    end
  endtask

endclass

// ============================================================================
// Registers
// ============================================================================
class l2_test_regs extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    logic [31:0] data;
    logic [11:0] unmapped[$] = '{12'h00C, 12'h018, 12'h01C, 12'h028, 12'h03C, 12'h040, 12'h0FC, 12'h114,
                                 12'h180, 12'h200, 12'hFFC};
    logic [11:0] read_only[$] = '{RegId, RegConfig, RegGeometry, RegMaintStatus, RegErrAddr, RegErrCount};
    expect_reg(RegId, 32'h4C32_0100, "ID");
    expect_reg(RegConfig, {4'd8, 4'd8, 4'd8, 4'd4, 8'd16, 8'd20}, "CONFIG");
    expect_reg(RegGeometry, {8'd8, 8'd64, 16'd64}, "GEOMETRY");
    expect_reg(RegMaintStatus, 32'h0, "MAINT_STATUS at rest");
    expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS after reset");
    expect_reg(RegIrqEnable, 32'h0, "IRQ_ENABLE after reset");
    expect_reg(RegErrInfo, 32'h0, "ERR_INFO after reset");
    expect_reg(RegErrCount, 32'h0, "ERR_COUNT after reset");
    foreach (unmapped[i]) begin
      read_reg(unmapped[i], data, 1);
      write_reg(unmapped[i], 32'hffff_ffff, 1);
    end
    foreach (read_only[i]) write_reg(read_only[i], 32'h5a5a_5a5a, 1);
    for (int b = 0; b < NumBanks; b++) write_reg(RegBankBase + 12'(b) * RegBankStride, 32'h1, 1);
    expect_reg(RegId, 32'h4C32_0100, "ID after a refused write");
    write_reg(RegIrqEnable, 32'h7);
    expect_reg(RegIrqEnable, 32'h7, "IRQ_ENABLE read back");
    write_reg(RegIrqEnable, 32'h0);
    write_reg(RegMaintCmd, 32'h0, 1);
    write_reg(RegMaintCmd, 32'h4, 1);
    expect_reg(RegMaintStatus, 32'h0, "MAINT_STATUS after refused commands");

    // Counters after some traffic
    make_pool(1, 4, 50);
    all_random(1, 200);
    env.wait_cycles(400);
    quiesce();
    check_counters();
  endtask

endclass

// ============================================================================
// Interrupt
// ============================================================================
class l2_test_irq extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    line_t  line = line_at(0, 1, 1);
    l2_item item;

    // Disabled events raise nothing
    maintenance(1);
    env.wait_cycles(5);
    check(!env.last_irq, "irq_o high with the maintenance interrupt disabled");
    expect_reg(RegIrqStatus, 32'h1, "maintenance done status while disabled");

    // Enabling a pending status raises the line, clearing it lowers it
    write_reg(RegIrqEnable, 32'h1);
    env.wait_cycles(3);
    check(env.last_irq, "irq_o low with a pending, enabled status");
    write_reg(RegIrqStatus, 32'h1);
    env.wait_cycles(3);
    check(!env.last_irq, "irq_o high after its status was cleared");

    // A fill error with its interrupt enabled
    write_reg(RegIrqEnable, 32'h2);
    env.axi.read_error_line[line] = AxiDecErr;
    item = send(16, L2_READ, line_address(line), 0, '1);
    wait_item(item);
    env.wait_cycles(4);
    check(env.last_irq, "irq_o low after a fill error with its interrupt enabled");
    write_reg(RegIrqEnable, 32'h0);
    env.wait_cycles(3);
    check(!env.last_irq, "irq_o high after its enable was cleared");
    write_reg(RegIrqStatus, 32'h2);
  endtask

endclass
