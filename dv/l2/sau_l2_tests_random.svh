// ============================================================================
// sau_l2_tests_random.svh
// Shared L2 reset and random-traffic tests
// ============================================================================

// ============================================================================
// Block reset in mid-traffic
// ============================================================================
class l2_test_block_reset extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    l2_item item;
    make_pool(2, 10);
    axi_delays(1, 20);
    random_backpressure(800);
    for (int round = 0; round < 3; round++) begin
      all_random(1, 300);
      foreach (env.drains[p]) env.drains[p].rate = 5;
      env.wait_cycles(400 + 100 * round);
      env.block_reset_left = 2 + round;
      env.block_resets++;
      while (env.last_rst_n) @(env.cycle_done);

      // A request waits at port 16 for the first cycle out of reset
      env.ports[16].random_on = 0;
      item = send(16, L2_READ_LINE, line_address(sh.pool[round]));
      wait_item(item);
      $display("measure: first handshake %0d cycles after the block reset ended", item.hs - env.block_reset_end);
      check(item.hs >= env.block_reset_end, "request taken in the block reset");
      env.ports[16].random_on = 1;
      env.wait_cycles(300);
    end
  endtask

endclass

// ============================================================================
// Each port reset alone in mid-traffic
// ============================================================================
class l2_test_port_reset extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    make_pool(2, 10);
    axi_delays(1, 20);
    random_backpressure(800);
    all_random(1, 400);
    foreach (env.drains[p]) env.drains[p].rate = 5;
    env.wait_cycles(300);
    for (int p = 0; p < NumPorts; p++) begin
      l2_item item;
      env.port_reset_left[p] = 2 + p % 2;
      env.port_resets++;
      while (!env.ports[p].in_reset) @(env.cycle_done);

      // The next request is presented through the reset
      env.ports[p].random_on = 0;
      item = env.ports[p].current;
      if (item == null) item = send(p, p % 2 ? L2_WRITE : L2_READ, line_address(sh.random_line()), 0, '1, random_data());
      while (env.ports[p].in_reset) @(env.cycle_done);
      wait_item(item);
      measure($sformatf("port %0d first handshake after its reset", p), item.hs - env.ports[p].reset_end, 0);
      env.ports[p].random_on = 1;
      env.wait_cycles(60);
    end
  endtask

endclass

// ============================================================================
// JL-10: a port reset with a parked miss, its tag reused
// ============================================================================
class l2_test_reset_parked extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    line_t resident = line_at(2, 45, 1);
    warm('{resident});
    for (int round = 0; round < 4; round++) begin
      int     core = 4 + round;
      line_t  cold = line_at(round % 2, 46 + round, 2);
      l2_item miss;
      l2_item reused;
      l2_item check_read;

      env.axi.hold_reads = 1;
      miss = send(core, L2_READ_LINE, line_address(cold));
      wait_until_taken(miss);
      env.wait_cycles(10);
      env.port_reset_left[core] = 1 + round % 2;
      env.wait_cycles(3);

      // The same tag again, on another bank, at once
      reused = send(core, round % 2 ? L2_WRITE : L2_READ, line_address(resident), 0, '1, random_data());
      reused.tag       = miss.tag;
      reused.fixed_tag = 1;
      wait_item(reused);
      measure("reused tag answered at the hit latency", reused.first_visible - reused.hs, HitLatency);
      env.axi.hold_reads = 0;
      env.wait_cycles(100);

      // A later request with the tag still gets its own answer
      check_read = send(core, L2_READ, line_address(cold), 0, '1);
      check_read.tag       = miss.tag;
      check_read.fixed_tag = 1;
      wait_item(check_read);
      env.wait_cycles(50);
    end
  endtask

  task wait_until_taken(l2_item item);
    while (item.hs < 0) @(env.cycle_done);
  endtask

endclass

// ============================================================================
// Random traffic
// ============================================================================
// Few lines: requests collide on lines, words and sets.
class l2_test_random_collide extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned cycles = 2500;
    int unsigned ready = 700;
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("READY=%d", ready));
    sh.pool.delete();
    for (int i = 0; i < 6; i++) sh.pool.push_back(line_at(i % 2, 7, 1 + i / 2));
    random_backpressure(ready);
    axi_delays(1, 25);
    foreach (env.ports[p]) begin
      env.ports[p].error_permille = 20;
      env.ports[p].max_out        = 4;
    end
    foreach (env.drains[p]) begin
      env.drains[p].rate             = 8;
      env.drains[p].abandon_permille = 10;
    end
    all_random(1, 250);
    env.wait_cycles(cycles);
  endtask

endclass

// Wider pool with evictions, memory errors and backpressure
class l2_test_random extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned cycles = 3000;
    int unsigned ready = 750;
    int unsigned delay = 40;
    int unsigned sets = 3;
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("READY=%d", ready));
    void'($value$plusargs("DELAY=%d", delay));
    void'($value$plusargs("SETS=%d", sets));
    make_pool(sets, 12);
    random_backpressure(ready);
    axi_delays(1, delay);
    env.axi.read_error_permille  = 5;
    env.axi.write_error_permille = 5;
    foreach (env.ports[p]) env.ports[p].error_permille = 10;
    foreach (env.drains[p]) begin
      env.drains[p].rate             = 4;
      env.drains[p].abandon_permille = 5;
    end
    all_random(1, 350);
    env.wait_cycles(cycles);
  endtask

endclass

// Random traffic with port resets now and then
class l2_test_random_reset extends l2_test;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    make_pool(2, 10);
    random_backpressure(750);
    axi_delays(1, 30);
    foreach (env.drains[p]) env.drains[p].rate = 5;
    all_random(1, 350);
    for (int i = 0; i < 30; i++) begin
      env.wait_cycles($urandom_range(120, 20));
      env.port_reset_left[$urandom_range(NumPorts - 1)] = $urandom_range(3, 1);
      env.port_resets++;
    end
  endtask

endclass

// ============================================================================
// Test by name
// ============================================================================
function automatic l2_test create_test(string name, l2_env env);
  l2_test_smoke                    smoke;
  l2_test_atomics                  atomics;
  l2_test_line_beats               line_beats;
  l2_test_same_word                same_word;
  l2_test_throughput               throughput;
  l2_test_drain_idle               drain_idle;
  l2_test_miss_timing              miss_timing;
  l2_test_evict_sharers            evict_sharers;
  l2_test_ways_reserved            ways_reserved;
  l2_test_trackers_busy            trackers_busy;
  l2_test_park_full                park_full;
  l2_test_inv_slot                 inv_slot;
  l2_test_victim_wb_pending        victim_wb_pending;
  l2_test_bus_errors               bus_errors;
  l2_test_clean_flush              clean_flush;
  l2_test_block_reset              block_reset;
  l2_test_port_reset               port_reset;
  l2_test_reset_parked             reset_parked;
  l2_test_random_collide           random_collide;
  l2_test_random                   random;
  l2_test_random_reset             random_reset;
  l2_test_jl1                      jl1;
  l2_test_jl2                      jl2;
  l2_test_jl3                      jl3;
  l2_test_jl4                      jl4;
  l2_test_jl5                      jl5;
  l2_test_jl9                      jl9;
  l2_test_regs                     regs;
  l2_test_irq                      irq;
  l2_test_model_pending_write      pending_write;
  l2_test_model_late_parker        late_parker;
  l2_test_model_park_at_end        park_at_end;
  l2_test_model_back_to_back       back_to_back;
  l2_test_model_read_behind_fill   read_behind_fill;
  l2_test_model_read_behind_write  read_behind_write;
  l2_test_miss_arvalid             miss_arvalid;
  l2_test_drain_abandoned_stream   drain_abandoned_stream;
  l2_test_drain_fall_between_edges drain_fall_between_edges;
  l2_test_reset_epochs             reset_epochs;
  l2_test_rr_reset_race            rr_reset_race;
  case (name)
    "l2_smoke":                    begin smoke = new(env); return smoke; end
    "l2_atomics":                  begin atomics = new(env); return atomics; end
    "l2_line_beats":               begin line_beats = new(env); return line_beats; end
    "l2_same_word":                begin same_word = new(env); return same_word; end
    "l2_throughput":               begin throughput = new(env); return throughput; end
    "l2_drain_idle":               begin drain_idle = new(env); return drain_idle; end
    "l2_miss_timing":              begin miss_timing = new(env); return miss_timing; end
    "l2_evict_sharers":            begin evict_sharers = new(env); return evict_sharers; end
    "l2_ways_reserved":            begin ways_reserved = new(env); return ways_reserved; end
    "l2_trackers_busy":            begin trackers_busy = new(env); return trackers_busy; end
    "l2_park_full":                begin park_full = new(env); return park_full; end
    "l2_inv_slot":                 begin inv_slot = new(env); return inv_slot; end
    "l2_victim_wb_pending":        begin victim_wb_pending = new(env); return victim_wb_pending; end
    "l2_bus_errors":               begin bus_errors = new(env); return bus_errors; end
    "l2_clean_flush":              begin clean_flush = new(env); return clean_flush; end
    "l2_block_reset":              begin block_reset = new(env); return block_reset; end
    "l2_port_reset":               begin port_reset = new(env); return port_reset; end
    "l2_reset_parked":             begin reset_parked = new(env); return reset_parked; end
    "l2_random_collide":           begin random_collide = new(env); return random_collide; end
    "l2_random":                   begin random = new(env); return random; end
    "l2_random_reset":             begin random_reset = new(env); return random_reset; end
    "l2_jl1":                      begin jl1 = new(env); return jl1; end
    "l2_jl2":                      begin jl2 = new(env); return jl2; end
    "l2_jl3":                      begin jl3 = new(env); return jl3; end
    "l2_jl4":                      begin jl4 = new(env); return jl4; end
    "l2_jl5":                      begin jl5 = new(env); return jl5; end
    "l2_jl9":                      begin jl9 = new(env); return jl9; end
    "l2_regs":                     begin regs = new(env); return regs; end
    "l2_irq":                      begin irq = new(env); return irq; end
    "l2_model_pending_write":      begin pending_write = new(env); return pending_write; end
    "l2_model_late_parker":        begin late_parker = new(env); return late_parker; end
    "l2_model_park_at_end":        begin park_at_end = new(env); return park_at_end; end
    "l2_model_back_to_back":       begin back_to_back = new(env); return back_to_back; end
    "l2_model_read_behind_fill":   begin read_behind_fill = new(env); return read_behind_fill; end
    "l2_model_read_behind_write":  begin read_behind_write = new(env); return read_behind_write; end
    "l2_miss_arvalid":             begin miss_arvalid = new(env); return miss_arvalid; end
    "l2_drain_abandoned_stream":   begin drain_abandoned_stream = new(env); return drain_abandoned_stream; end
    "l2_drain_fall_between_edges": begin drain_fall_between_edges = new(env); return drain_fall_between_edges; end
    "l2_reset_epochs":             begin reset_epochs = new(env); return reset_epochs; end
    "l2_rr_reset_race":            begin rr_reset_race = new(env); return rr_reset_race; end
    default:                       return create_cover_test(name, env);
  endcase
endfunction
