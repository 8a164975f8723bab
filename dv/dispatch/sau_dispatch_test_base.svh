// ============================================================================
// sau_dispatch_test_base.svh
// Job dispatcher base test and test helpers
// ============================================================================

// Start of symbol s in a half-subframe of the given length, from the NR
// numerology at 30 kHz: 14 symbols of 65,536 + 4,608 Tc, and 1,024 Tc more
// for symbol 0, in a half-subframe of 983,040 Tc
function automatic int unsigned nr_symbol_start(int unsigned sym, int unsigned hsf_cycles);
  longint unsigned start_tc;
  start_tc = (sym == 0) ? 0 : 64'd1024 + longint'(sym) * 64'd70144;
  return int'((start_tc * hsf_cycles * 2 + 64'd983040) / (64'd2 * 64'd983040));
endfunction

class sau_dsp_test;

  sau_dsp_env    env;
  sau_dsp_shared sh;
  int unsigned   hsf_cycles = 200;
  int unsigned   hsf_count  = 20;
  int unsigned   sym_count  = 14;

  function new(sau_dsp_env env);
    this.env = env;
    this.sh  = env.sh;
  endfunction

  // Knobs and time source before the first cycle
  virtual function void configure();
    sh.knobs.stray_permille    = 0;
    sh.knobs.apb_read_permille = 0;
    sh.knobs.error_code_pct    = 0;
    env.rsp_ready.mode         = READY_HIGH;
    foreach (env.accs[a]) env.accs[a].ready_mode = READY_HIGH;
  endfunction

  virtual task body();
  endtask

  task run();
    while (sh.r_cycle == NoCycle) @(env.cycle_done);
    setup_registers();
    body();
    env.wait_cycles(4);
    env.finished = 1;
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  function void check(bit condition, string text);
    env.sb.check(condition, $sformatf("cycle %0d %s", env.cycle, text));
  endfunction

  function void measure(string name, longint value, longint expected, string detail = "");
    $display("measure: %s = %0d%s (specification %0d)", name, value, detail, expected);
    check(value == expected, $sformatf("measure %s: %0d, specification %0d", name, value, expected
          ));
  endfunction

  function void expect_status(sau_dsp_item item, sau_dispatch_status_e status, string what);
    if (!item.answered) begin
      check(0, $sformatf("%s: %s not answered", what, item.image()));
      return;
    end
    check(item.rsp.status == status, $sformatf(
          "%s: %s answered %s, expected %s",
          what,
          item.image(),
          status_name(
              item.rsp.status
          ),
          status.name()
          ));
  endfunction

  function void expect_end(sau_dsp_job job, sau_dispatch_status_e status, string what);
    if (job == null) begin
      check(0, $sformatf("%s: no job", what));
      return;
    end
    if (!job.ended) begin
      check(0, $sformatf("%s: %s has no end message", what, job.image()));
      return;
    end
    check(job.end_status == status, $sformatf(
          "%s: %s ended %s, expected %s",
          what,
          job.image(),
          status_name(
              job.end_status
          ),
          status.name()
          ));
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  task apb(sau_dsp_apb_item item, int unsigned limit = 2000);
    int unsigned waited = 0;
    env.apb.requests.push_back(item);
    while (!item.done && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    if (!item.done)
      check(0, $sformatf("APB transfer at 0x%03h not done after %0d cycles", item.addr, limit));
  endtask

  task write(logic [11:0] addr, logic [31:0] data);
    sau_dsp_apb_item item = new(1, addr, data);
    apb(item);
    check(!item.slverr && !item.aborted, $sformatf(
          "APB write 0x%08h to 0x%03h answered an error", data, addr));
  endtask

  task read(logic [11:0] addr, output logic [31:0] data);
    sau_dsp_apb_item item = new(0, addr);
    apb(item);
    data = item.rdata;
    check(!item.slverr && !item.aborted, $sformatf("APB read of 0x%03h answered an error", addr));
  endtask

  task read_expect(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    read(addr, data);
    check(data === expected, $sformatf(
          "%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  // Short frames of hsf_count half-subframes, symbols scaled from NR
  task setup_registers();
    write(RegAccEnable, '1);
    write(RegHsfCycles, hsf_cycles);
    write(RegHsfCount, hsf_count);
    write(RegSymCount, sym_count);
    for (int s = 0; s < sym_count && s < NumSym; s++) begin
      write(RegSymStart + 12'(4 * s), nr_symbol_start(s, hsf_cycles));
    end
  endtask

  // ==========================================================================
  // Requests
  // ==========================================================================
  function sau_dsp_item submit(int unsigned source, int unsigned acc, logic [KeyW-1:0] key,
                               bit drop_late = 0);
    sau_dsp_item item = new();
    item.req.source    = SrcW'(source);
    item.req.tag       = env.sources[source].new_tag();
    item.req.acc       = ReqAccW'(acc);
    item.req.form      = FORM_ABSOLUTE;
    item.req.drop_late = drop_late;
    item.req.start     = abs_start(key, 3'($urandom()));
    item.req.word      = {$urandom(), $urandom()};
    return item;
  endfunction

  function sau_dsp_item submit_symbol(int unsigned source, int unsigned acc,
                                      logic [FrameLoW-1:0] frame, int unsigned hsf,
                                      int unsigned sym, int unsigned offset, bit drop_late = 0);
    sau_dsp_item item = submit(source, acc, '0, drop_late);
    item.req.form  = FORM_SYMBOL;
    item.req.start = sym_start(frame, hsf, sym, offset);
    return item;
  endfunction

  function sau_dsp_item cancel(int unsigned source, sau_dispatch_handle_t handle);
    sau_dsp_item item = new(JOB_CANCEL);
    item.req.source = SrcW'(source);
    item.req.tag    = env.sources[source].new_tag();
    item.req.acc    = ReqAccW'($urandom());
    item.req.start  = {$urandom(), $urandom()};
    item.req.word   = {$urandom(), 17'($urandom()), handle};
    return item;
  endfunction

  function sau_dsp_item bad_op(int unsigned source, int unsigned op);
    sau_dsp_item item = submit(source, $urandom_range(NumAcc - 1), '0);
    item.req.op = sau_dispatch_op_e'(op);
    return item;
  endfunction

  // Queue a request on its source, to be presented from cycle at
  function void send(sau_dsp_item item, longint at = 0);
    item.not_before = at;
    env.sources[item.req.source].directed.push_back(item);
  endfunction

  // Present a request in exactly cycle at; the check follows its transfer
  function void send_at(sau_dsp_item item, longint at);
    if (at < env.cycle + 2)
      check(0, $sformatf("request planned for cycle %0d, too late to drive", at));
    send(item, at);
  endfunction

  task wait_item(sau_dsp_item item, int unsigned limit = 3000);
    int unsigned waited = 0;
    while (!item.finished() && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    if (!item.finished())
      check(0, $sformatf("no response after %0d cycles to %s", limit, item.image()));
  endtask

  task request(sau_dsp_item item, longint at = 0);
    send(item, at);
    wait_item(item);
  endtask

  task wait_items(sau_dsp_item items[$], int unsigned limit = 5000);
    foreach (items[i]) wait_item(items[i], limit);
  endtask

  function void taken_at(sau_dsp_item item, longint at, string what);
    check(item.take_cycle == at, $sformatf(
          "%s: %s taken in cycle %0d, planned for %0d", what, item.image(), item.take_cycle, at));
  endfunction

  task wait_end(sau_dsp_job job, int unsigned limit = 5000);
    int unsigned waited = 0;
    if (job == null) return;
    while (!job.ended && !job.canceled && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    if (!job.ended && !job.canceled)
      check(0, $sformatf("%s did not end within %0d cycles", job.image(), limit));
  endtask

  // ==========================================================================
  // Time
  // ==========================================================================
  function logic [TimeW-1:0] time_at(longint at);
    return sh.time_ahead(at);
  endfunction

  // Key a lead ahead of the time of a cycle, counted in key space
  function logic [KeyW-1:0] key_ahead(longint at, longint unsigned lead);
    return key_of(time_at(at)) + KeyW'(lead);
  endfunction

  // Key of the time a number of cycles after a cycle, across frame reloads
  function logic [KeyW-1:0] key_later(longint at, longint unsigned cycles);
    return key_of(sh.tm.advance(time_at(at), cycles));
  endfunction

  // First cycle after a given one in which the key is due, from the times
  // driven so far and, beyond them, the times planned
  function longint due_cycle(logic [KeyW-1:0] key, longint after, int unsigned limit = 200000);
    for (longint c = after + 1; c <= after + limit; c++) begin
      if (key_at_or_before(key, key_of(time_at(c)))) return c;
    end
    return NoCycle;
  endfunction

  function longint frame_cycle_at(longint at);
    return longint'(time_at(at) [CycleW-1:0]);
  endfunction

  // Wait until the next planned cycle lies at least room cycles before the
  // end of its frame
  task wait_frame_room(longint unsigned room);
    while (frame_cycle_at(env.cycle + 2) + room >= sh.tm.frame_cycles) @(env.cycle_done);
  endtask

  // Wait until the frame cycle of cycle env.cycle + ahead equals the target
  task wait_frame_cycle(longint unsigned target, int unsigned ahead);
    while (frame_cycle_at(env.cycle + ahead) != target) @(env.cycle_done);
  endtask

  // ==========================================================================
  // Accelerators, channel and ends
  // ==========================================================================
  function void set_ready(int unsigned acc, sau_dsp_ready_e mode);
    env.accs[acc].ready_mode = mode;
  endfunction

  function longint first_offer(int unsigned acc, sau_dispatch_handle_t handle);
    return (sh.jobs.exists(int'(handle))) ? sh.jobs[int'(handle)].offer_cycle : NoCycle;
  endfunction

  // Stop random traffic, let every request finish and every job end, and
  // check that every queue and job slot is empty
  task drain(int unsigned limit = 30000);
    int unsigned        waited = 0;
    bit                 empty;
    logic        [31:0] level;
    sau_dsp_job         distant       [$];
    int unsigned        discarded = 0;

    foreach (env.sources[s]) env.sources[s].random_on = 0;
    sh.knobs.src_reset_rate = 0;
    sh.knobs.acc_reset_rate = 0;
    sh.knobs.stray_permille = 0;
    env.rsp_ready.mode = READY_HIGH;
    foreach (env.accs[a]) begin
      env.accs[a].ready_mode = READY_HIGH;
      env.accs[a].auto_done  = 1;
      if (env.accs[a].run_length > 20) env.accs[a].run_length = 20;
    end
    while (!env.idle() && waited < limit) begin
      @(env.cycle_done);
      waited++;
    end
    check(env.idle(), "drain: requests still outstanding");

    // Jobs beyond the test's span are canceled
    foreach (sh.jobs[k]) begin
      sau_dsp_job job = sh.jobs[k];
      if (job.start_cycle == NoCycle && key_distance(
              key_of(time_at(env.cycle)), job.key
          ) > 5000 && key_distance(
              key_of(time_at(env.cycle)), job.key
          ) < WindowSpan) begin
        distant.push_back(job);
      end
    end
    foreach (distant[i]) send(cancel(distant[i].source, distant[i].handle));

    do begin
      @(env.cycle_done);
      waited++;
      empty = env.idle();
      for (int a = 0; a < NumAcc; a++) begin
        if (env.sb.model.live_slots(a) != 0 || env.sb.model.queue_level(a) != 0) empty = 0;
      end
    end while (!empty && waited < limit);

    env.wait_cycles(8);
    for (int a = 0; a < NumAcc; a++) begin
      read(RegQueueLevel + 12'(4 * a), level);
      check(level == 0, $sformatf(
            "drain: QUEUE_LEVEL%0d reads 0x%08h after %0d cycles", a, level, waited));
    end
    foreach (sh.jobs[k]) begin
      if (sh.jobs[k].reset_seen) discarded++;
      else check(0, $sformatf("drain: %s accepted but never ended", sh.jobs[k].image()));
    end
    if (discarded > 0) $display("drain: %0d end messages discarded by source resets", discarded);
    foreach (sh.early_end[k]) begin
      sau_dispatch_rsp_t rsp = sh.early_end[k];
      check(sh.unknown_ok[rsp.source] > 0, $sformatf(
            "drain: end message %s names no accepted job", sau_dsp_scoreboard::rsp_image(rsp)));
    end
  endtask

endclass
