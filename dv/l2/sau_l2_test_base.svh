// ============================================================================
// sau_l2_test_base.svh
// Shared L2 base test and test helpers
// ============================================================================
class l2_test;

  l2_env    env;
  l2_shared sh;
  bit       sweep          = 1;
  int       wait_limit     = 20000;

  function new(l2_env env);
    this.env = env;
    this.sh  = env.sh;
  endfunction

  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  task run();
    while (env.block_reset_end < 0) @(env.cycle_done);
    env.wait_cycles(2);
    body();
    finish_test();
    env.finished = 1;
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  function void check(bit condition, string text);
    sh.check(condition, text);
  endfunction

  function void measure(string name, longint value, longint expected);
    $display("measure: %s = %0d (specification %0d)", name, value, expected);
    check(value == expected, $sformatf("measure %s: %0d, specification %0d", name, value, expected));
  endfunction

  function void measure_at_least(string name, real value, real target);
    $display("measure: %s = %0.3f (target at least %0.3f)", name, value, target);
    check(value >= target, $sformatf("measure %s: %0.3f, target at least %0.3f", name, value, target));
  endfunction

  function void expect_status(l2_item item, sau_l2_status_e status, string what);
    if (!item.answered) begin
      check(0, $sformatf("%s: %s not answered", what, item.image()));
      return;
    end
    check(item.got_status == status, $sformatf("%s: %s answered status %0d, expected %s", what,
                                               item.image(), item.got_status, status.name()));
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================
  function l2_item send(int port, logic [4:0] op, logic [31:0] addr, logic size64 = 0,
                        logic [15:0] mask = '1, logic [127:0] data = '0, logic keep = 0);
    return env.ports[port].send(op, addr, size64, mask, data, keep,
                                $sformatf("%s from port %0d", op_name(op), port));
  endfunction

  function logic [127:0] random_data();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  task wait_item(l2_item item, int limit = 0);
    int waited = 0;
    if (limit == 0) limit = wait_limit;
    while (!item.answered && !item.discarded && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    if (!item.answered && !item.discarded)
      check(0, $sformatf("%s not answered after %0d cycles", item.image(), limit));
  endtask

  task wait_items(l2_item items[$], int limit = 0);
    foreach (items[i]) wait_item(items[i], limit);
  endtask

  // Every port idle, the memory port quiet and every check run
  task quiesce(int limit = 0);
    int waited = 0;
    if (limit == 0) limit = wait_limit;
    foreach (env.ports[p]) env.ports[p].random_on = 0;
    foreach (env.drains[p]) env.drains[p].quiet = 1;
    while (!(env.idle() && sh.model.idle()) && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    if (!env.idle() || !sh.model.idle()) begin
      foreach (env.ports[p]) begin
        foreach (env.ports[p].outstanding[t])
          check(0, $sformatf("%s not answered after %0d cycles of quiet", env.ports[p].outstanding[t].image(),
                             limit));
        if (env.drains[p].waiting)
          check(0, $sformatf("port %0d: drain raised in %0d never acknowledged", p, env.drains[p].rise));
      end
      sh.model.report_open();
      check(env.axi.idle(), "memory port transfers still open");
    end
    env.wait_cycles(4);
  endtask

  // Accelerator line reads spread over the four accelerators
  task warm(line_t lines[$]);
    l2_item items[$];
    foreach (lines[i]) items.push_back(send(NumCores + i % 4, L2_READ_LINE, line_address(lines[i])));
    wait_items(items);
  endtask

  // A valid L1 copy must hold a value the line may hold now
  function void l1_probe(int core, line_t line, string what);
    if (env.ports[core].l1.exists(line) && env.ports[core].l1[line].state == L1_VALID)
      sh.model.add_check(line, -1, sh.cycle, sh.cycle + 1, '1, env.ports[core].l1[line].data, what, core);
  endfunction

  function bit l1_valid(int core, line_t line);
    return env.ports[core].l1.exists(line) && env.ports[core].l1[line].state == L1_VALID;
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  task apb(l2_apb_item item, int limit = 200);
    int waited = 0;
    env.apb.requests.push_back(item);
    while (!item.done && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    if (!item.done) check(0, $sformatf("APB transfer at 0x%03h not done after %0d cycles", item.addr, limit));
  endtask

  task write_reg(logic [11:0] addr, logic [31:0] data, bit error = 0);
    l2_apb_item item = new(1, addr, data);
    apb(item);
    check(item.slverr == error, $sformatf("APB write 0x%08h to 0x%03h: PSLVERR %b, expected %b", data, addr,
                                          item.slverr, error));
  endtask

  task read_reg(logic [11:0] addr, output logic [31:0] data, input bit error = 0);
    l2_apb_item item = new(0, addr);
    apb(item);
    data = item.rdata;
    check(item.slverr == error, $sformatf("APB read of 0x%03h: PSLVERR %b, expected %b", addr, item.slverr,
                                          error));
  endtask

  task expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    read_reg(addr, data);
    check(data === expected, $sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data,
                                       expected));
  endtask

  task maintenance(logic [31:0] command, int limit = 20000);
    if (command == 1) sh.clean_issued = 1;
    write_reg(RegMaintCmd, command);
    wait_maintenance(limit);
  endtask

  task wait_maintenance(int limit = 20000);
    logic [31:0] status;
    int          waited = 0;
    do begin
      read_reg(RegMaintStatus, status);
      waited++;
    end while (status[0] && waited < limit);
    check(!status[0], "maintenance walk still busy");
  endtask

  // Bank counters that the memory port and the response channels fix
  task check_counters();
    for (int b = 0; b < NumBanks; b++) begin
      logic [11:0] base = RegBankBase + 12'(b) * RegBankStride;
      expect_reg(base + RegMisses, 32'(env.axi.ar_count[b]), $sformatf("bank %0d misses", b));
      expect_reg(base + RegWritebacks, 32'(env.axi.aw_count[b]), $sformatf("bank %0d write-backs", b));
      expect_reg(base + RegAtomics, 32'(sh.atomics_ok[b]), $sformatf("bank %0d atomics", b));
      expect_reg(base + RegInvalidates, 32'(sh.invalidations[b]), $sformatf("bank %0d invalidations", b));
    end
  endtask

  // ==========================================================================
  // End of test
  // ==========================================================================
  // Every line touched is read back once more with nothing in flight, so
  // only its latest value may be returned.
  task finish_test();
    line_t lines[$];
    env.axi.read_error_permille  = 0;
    env.axi.write_error_permille = 0;
    quiesce();
    if (sweep) begin
      foreach (sh.model.lines[line]) lines.push_back(line);
      warm(lines);
      quiesce();
    end
    if (sh.counters_exact) check_counters();
    env.wait_cycles(4);
  endtask

  // ==========================================================================
  // Address helpers
  // ==========================================================================
  function line_t line_at(int unsigned bank, int unsigned set, int unsigned tag);
    return make_line(bank, set, tag);
  endfunction

  // Lines over a few sets of every bank, more than the ways of each set
  function void make_pool(int unsigned sets, int unsigned tags, int unsigned first_set = 0);
    sh.pool.delete();
    for (int b = 0; b < NumBanks; b++)
      for (int s = 0; s < sets; s++)
        for (int t = 0; t < tags; t++) sh.pool.push_back(make_line(b, first_set + s, t + 1));
  endfunction

  function void all_random(bit on, int unsigned rate = 500);
    foreach (env.ports[p]) begin
      env.ports[p].random_on = on;
      env.ports[p].rate      = rate;
    end
  endfunction

  function void random_backpressure(int unsigned permille = 700);
    foreach (env.ports[p]) env.ports[p].ready_permille = permille;
  endfunction

  function void axi_delays(int unsigned r_min, int unsigned r_max, bit interleave = 1);
    env.axi.r_delay_min       = r_min;
    env.axi.r_delay_max       = r_max;
    env.axi.b_delay_min       = 1;
    env.axi.b_delay_max       = r_max;
    env.axi.interleave        = interleave;
    env.axi.ar_ready_permille = 700;
    env.axi.aw_ready_permille = 700;
    env.axi.w_ready_permille  = 700;
    env.axi.r_gap_permille    = 100;
  endfunction

endclass
