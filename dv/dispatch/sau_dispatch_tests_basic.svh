// ============================================================================
// sau_dispatch_tests_basic.svh
// Job dispatcher tests of requests, offers, registers and targets
// ============================================================================

// ============================================================================
// Smoke: one job per accelerator, both forms, cancel and refusals
// ============================================================================
class test_dsp_smoke extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item                 items   [NumAcc];
    sau_dsp_item                 batch   [     $];
    sau_dsp_item                 sym;
    sau_dsp_item                 distant;
    sau_dsp_item                 item;
    sau_dsp_job                  job;
    longint                      p;
    longint                      t;
    longint                      d;
    logic            [TimeW-1:0] base;
    longint unsigned             lead;
    logic            [ KeyW-1:0] key;

    // One job per accelerator in consecutive cycles, keys four cycles apart
    wait_frame_room(300);
    p = env.cycle + 4;
    for (int a = 0; a < NumAcc; a++) begin
      items[a] = submit(a + 1, a, key_ahead(p + a + 2, 40 + 3 * a));
      env.accs[a].run_length = 5 + a;
      env.accs[a].done_code = (a == 3) ? 8'h5a : 0;
      send_at(items[a], p + a);
      batch.push_back(items[a]);
    end
    wait_items(batch);

    for (int a = 0; a < NumAcc; a++) begin
      item = items[a];
      taken_at(item, p + a, "smoke");
      expect_status(item, ST_OK, "smoke submit");
      t    = item.take_cycle;
      base = sh.time_of(t + 2);
      lead = key_distance(key_of(base), abs_key(item.req.start));
      check(item.rsp.data == base + lead, $sformatf(
            "smoke: start time 0x%016h, expected T(t + 2) + L = 0x%016h", item.rsp.data, base + lead
            ));
      check(item.rsp.handle.acc == a, $sformatf(
            "smoke: handle %s names another accelerator", handle_image(item.rsp.handle)));
      measure("response_latency", item.rsp_first - t, 5, $sformatf(" cycles, accelerator %0d", a));
    end

    foreach (items[a]) wait_end(items[a].job);
    for (int a = 0; a < NumAcc; a++) begin
      job = items[a].job;
      if (job == null) continue;
      d = due_cycle(job.key, job.take_cycle + 2);
      measure("offer_after_due", job.offer_cycle - d, 2, $sformatf(" cycles, accelerator %0d", a));
      check(job.start_cycle == d + 2, $sformatf(
            "smoke: %s started in %0d, due %0d", job.image(), job.start_cycle, d));
      expect_end(job, a == 3 ? ST_JOB_ERROR : ST_OK, "smoke end");
      check(job.lateness == 0 && job.code == (a == 3 ? 8'h5a : 8'h00), $sformatf(
            "smoke: %s ended with lateness %0d code 0x%02h", job.image(), job.lateness, job.code));
      measure("end_message_latency", job.end_cycle - job.done_cycle, 3, $sformatf(
              " cycles after done, accelerator %0d", a));
    end

    // Symbol form in the next frame
    base = time_at(env.cycle + 4);
    sym  = submit_symbol(7, 1, FrameLoW'(base[TimeW-1:CycleW] + 1), 2, 5, 3);
    request(sym);
    expect_status(sym, ST_OK, "symbol submit");
    key = {FrameLoW'(base[TimeW-1:CycleW] + 1), CycleW'(sh.symbol_cycle(2, 5, 3))};
    check(key_of(sym.rsp.data) == key, $sformatf(
          "symbol submit: key 0x%08h, expected 0x%08h", key_of(sym.rsp.data), key));
    wait_end(sym.job, 3 * sh.tm.frame_cycles);
    if (sym.job != null) begin
      d = due_cycle(sym.job.key, sym.take_cycle + 2);
      check(sym.job.offer_cycle == d + 2, $sformatf(
            "symbol job offered in %0d, due %0d", sym.job.offer_cycle, d));
    end

    // Cancel of a queued job, then of its stale handle and from another source
    distant = submit(8, 2, key_later(env.cycle + 4, 3000));
    request(distant);
    expect_status(distant, ST_OK, "distant submit");
    item = cancel(9, distant.rsp.handle);
    request(item);
    expect_status(item, ST_BAD_HANDLE, "cancel from another source");
    item = cancel(8, distant.rsp.handle);
    request(item);
    expect_status(item, ST_OK, "cancel of a queued job");
    check(item.rsp.handle == distant.rsp.handle && item.rsp.data == 0, $sformatf(
          "cancel response handle %s data 0x%016h", handle_image(item.rsp.handle), item.rsp.data));
    item = cancel(8, distant.rsp.handle);
    request(item);
    expect_status(item, ST_BAD_HANDLE, "cancel of a stale handle");

    // Unknown opcode
    item = bad_op(10, 5);
    request(item);
    expect_status(item, ST_BAD_OP, "unknown opcode");
    check(item.rsp.handle == '0 && item.rsp.data == '0 && item.rsp.kind == RSP_REQ,
          "unknown opcode: response handle and data are not zero");

    env.wait_cycles(50);
    check(distant.job != null && !distant.job.ended, "canceled job sent an end message");
    drain();
  endtask

endclass

// ============================================================================
// Submit checks in their order, and cancel outcomes
// ============================================================================
class test_dsp_errors extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item                item;
    sau_dsp_item                held;
    sau_dsp_item                running;
    logic        [   TimeW-1:0] base;
    logic        [FrameLoW-1:0] frame;

    base  = time_at(env.cycle + 4);
    frame = FrameLoW'(base[TimeW-1:CycleW] + 1);

    // Opcode first, whatever the other fields
    for (int op = 2; op < 8; op++) begin
      item = bad_op(op, op);
      item.req.acc = ReqAccW'(op);
      request(item);
      expect_status(item, ST_BAD_OP, $sformatf("opcode %0d", op));
    end

    // Accelerator range ahead of enable, symbol range and lead
    for (int acc = NumAcc; acc < 8; acc++) begin
      item = submit_symbol(1, acc, frame, 31, 31, 0);
      request(item);
      expect_status(item, ST_RANGE, $sformatf("accelerator %0d", acc));
    end
    write(RegAccEnable, 4'b1110);
    item = submit_symbol(2, 0, frame, 31, 31, 0);
    request(item);
    expect_status(item, ST_DISABLED, "disabled accelerator with a bad symbol");
    item = submit(2, 0, key_ahead(env.cycle + 4, 5));
    request(item);
    expect_status(item, ST_DISABLED, "disabled accelerator with a late key");
    write(RegAccEnable, 4'b1111);

    item = submit_symbol(3, 1, frame, hsf_count, 0, 0);
    request(item);
    expect_status(item, ST_RANGE, "half-subframe at HSF_COUNT");
    item = submit_symbol(3, 1, frame, 0, sym_count, 0);
    request(item);
    expect_status(item, ST_RANGE, "symbol at SYM_COUNT");
    item = submit_symbol(3, 1, FrameLoW'(base[TimeW-1:CycleW] - 1), 0, sym_count, 0);
    request(item);
    expect_status(item, ST_RANGE, "symbol range ahead of the lead check");
    item =
        submit_symbol(3, 1, FrameLoW'(base[TimeW-1:CycleW] - 1), hsf_count - 1, sym_count - 1, 0);
    request(item);
    expect_status(item, ST_LATE, "symbol key in the past frame");

    // Range refusals leave the table alone
    write(RegSymCount, 32);
    item = submit_symbol(3, 1, frame, 0, 31, 0);
    request(item);
    expect_status(item, ST_OK, "symbol 31 with SYM_COUNT 32");
    write(RegSymCount, sym_count);

    // Cancel outcomes: offered and running jobs are no longer queued
    set_ready(2, READY_LOW);
    wait_frame_room(200);
    held = submit(4, 2, key_ahead(env.cycle + 4, 20));
    request(held);
    expect_status(held, ST_OK, "submit to a busy accelerator");
    env.wait_cycles(30);
    check(held.job != null && held.job.offer_cycle != NoCycle,
          "job not offered to a busy accelerator");
    item = cancel(4, held.rsp.handle);
    request(item);
    expect_status(item, ST_NOT_QUEUED, "cancel of an offered job");

    env.accs[3].run_length = 200;
    running = submit(5, 3, key_ahead(env.cycle + 4, 20));
    request(running);
    env.wait_cycles(30);
    check(running.job != null && running.job.start_cycle != NoCycle, "job not started");
    item = cancel(5, running.rsp.handle);
    request(item);
    expect_status(item, ST_NOT_QUEUED, "cancel of a running job");

    // Handles that name no live job
    item = cancel(
        5, {running.rsp.handle.acc, running.rsp.handle.slot, running.rsp.handle.gen + GenW'(1)});
    request(item);
    expect_status(item, ST_BAD_HANDLE, "cancel with another generation");
    item = cancel(5, {2'd1, 5'd31, 8'd77});
    request(item);
    expect_status(item, ST_BAD_HANDLE, "cancel of a slot never allocated");

    set_ready(2, READY_HIGH);
    drain();
  endtask

endclass

// ============================================================================
// Registers: identity, reset values, access errors, widths and strobes
// ============================================================================
class test_dsp_regs extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task access (bit write, logic [11:0] addr, logic [31:0] data, bit slverr, string what);
    sau_dsp_apb_item item = new(write, addr, data);
    apb(item);
    check(item.slverr == slverr, $sformatf(
          "%s: %s of 0x%03h answered pslverr %0d", what, write ? "write" : "read", addr, item.slverr
          ));
    if (!write && slverr)
      check(item.rdata == 0, $sformatf("%s: read of 0x%03h returned 0x%08h", what, addr, item.rdata
            ));
  endtask

  task body();
    logic [31:0] config_value;
    logic [11:0] unmapped[$];
    logic [11:0] read_only[$];

    config_value = {8'(NumSym), 8'(NumJobs), 4'd0, 4'(NumAcc), 8'(NumSrc)};
    read_expect(RegId, IdValue, "ID");
    read_expect(RegConfig, config_value, "CONFIG");
    read_expect(RegIrqEnable, 0, "IRQ_ENABLE reset");
    read_expect(RegIrqStatus, 0, "IRQ_STATUS reset");
    read_expect(RegFaultStatus, 0, "FAULT_STATUS reset");
    read_expect(RegEventLevel, 0, "EVENT_LEVEL reset");
    read_expect(RegEventInfo, 0, "EVENT_INFO empty");
    read_expect(RegEventData, 0, "EVENT_DATA empty");
    read_expect(RegLost, 0, "LOST reset");
    for (int a = 0; a < NumAcc; a++) begin
      read_expect(RegGrace + 12'(4 * a), 0, "GRACE reset");
      read_expect(RegLateLimit + 12'(4 * a), 0, "LATE_LIMIT reset");
      read_expect(RegQueueLevel + 12'(4 * a), 0, "QUEUE_LEVEL reset");
      for (int c = 0; c < 5; c++)
      read_expect(RegSubmitted + 12'(CounterStride * a) + 12'(4 * c), 0, "counter reset");
    end

    // Field widths: bits beyond a field read zero
    write(RegHsfCycles, 32'hffff_ffff);
    read_expect(RegHsfCycles, 32'h0003_ffff, "HSF_CYCLES width");
    write(RegHsfCount, 32'hffff_ffff);
    read_expect(RegHsfCount, 32'h0000_001f, "HSF_COUNT width");
    write(RegSymCount, 32'hffff_ffff);
    read_expect(RegSymCount, 32'h0000_003f, "SYM_COUNT width");
    write(RegAccEnable, 32'hffff_fff0);
    read_expect(RegAccEnable, 32'h0000_0000, "ACC_ENABLE width");
    write(RegIrqEnable, 32'hffff_ffff);
    read_expect(RegIrqEnable, 32'h0000_001f, "IRQ_ENABLE width");
    for (int a = 0; a < NumAcc; a++) begin
      write(RegGrace + 12'(4 * a), 32'hdead_0000 | 32'(a * 4097 + 1));
      read_expect(RegGrace + 12'(4 * a), 32'(a * 4097 + 1), "GRACE width");
      write(RegLateLimit + 12'(4 * a), 32'hbeef_0000 | 32'(a * 3 + 7));
      read_expect(RegLateLimit + 12'(4 * a), 32'(a * 3 + 7), "LATE_LIMIT width");
    end
    for (int s = 0; s < NumSym; s++) begin
      write(RegSymStart + 12'(4 * s), 32'hfff0_0000 | 32'(s * 8191 + 3));
      read_expect(RegSymStart + 12'(4 * s), 32'(s * 8191 + 3) & 32'h3ffff, "SYM_START width");
    end

    // Unmapped offsets and read-only registers
    unmapped = '{
        12'h018,
        12'h01c,
        12'h02c,
        12'h070,
        12'h0fc,
        RegSubmitted + 12'(CounterStride * NumAcc),
        12'h114,
        12'h1fc,
        RegSymStart + 12'(4 * NumSym),
        12'hffc,
        12'h001,
        12'h00e,
        12'h203,
        12'h10b
    };
    foreach (unmapped[i]) begin
      access (0, unmapped[i], 0, 1, "unmapped");
      access (1, unmapped[i], 32'h1234_5678, 1, "unmapped");
    end
    read_only = '{
        RegId,
        RegConfig,
        RegEventLevel,
        RegEventInfo,
        RegEventData,
        RegQueueLevel,
        RegSubmitted,
        RegStarted,
        RegLate,
        RegDropped,
        RegReset
    };
    foreach (read_only[i]) access (1, read_only[i], 32'hffff_ffff, 1, "read-only");
    read_expect(RegId, IdValue, "ID after a write");
    access (1, RegIrqStatus, 32'hffff_ffff, 0, "W1C");
    access (1, RegFaultStatus, 32'hffff_ffff, 0, "W1C");
    access (1, RegLost, 32'hffff_ffff, 0, "LOST clear");
    read_expect(RegLost, 0, "LOST after a write");

    write(RegAccEnable, '1);
    write(RegHsfCycles, hsf_cycles);
    write(RegHsfCount, hsf_count);
    write(RegSymCount, sym_count);
    write(RegIrqEnable, 0);
    for (int a = 0; a < NumAcc; a++) begin
      write(RegGrace + 12'(4 * a), 0);
      write(RegLateLimit + 12'(4 * a), 0);
    end
    for (int s = 0; s < sym_count; s++)
      write(RegSymStart + 12'(4 * s), nr_symbol_start(s, hsf_cycles));

    // Counters and levels follow a short random phase
    sh.knobs.apb_read_permille = 100;
    foreach (env.sources[s]) env.sources[s].random_on = s < 8;
    foreach (env.accs[a]) env.accs[a].ready_mode = READY_RANDOM;
    env.wait_cycles(3000);
    drain();
  endtask

endclass

// ============================================================================
// Equal keys on one accelerator start back to back in acceptance order
// ============================================================================
class test_dsp_equal_keys extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item            items   [$];
    longint                 p;
    longint                 d;
    longint                 gap = 0;
    logic        [KeyW-1:0] key;

    wait_frame_room(400);
    p = env.cycle + 4;
    key = key_ahead(p + 2, 60);
    env.accs[2].run_length = 30;
    for (int i = 0; i < 6; i++) begin
      items.push_back(submit(10 + i, 2, key));
      send_at(items[i], p + i);
    end
    wait_items(items);
    foreach (items[i]) begin
      taken_at(items[i], p + i, "equal keys");
      expect_status(items[i], ST_OK, "equal keys");
    end
    foreach (items[i]) wait_end(items[i].job);

    d = due_cycle(key, p + 2);
    foreach (items[i]) begin
      sau_dsp_job job = items[i].job;
      if (job == null) continue;
      check(job.start_cycle == d + 2 + i, $sformatf(
            "equal keys: %s accepted %0d started in %0d, expected %0d",
            job.image(),
            i,
            job.start_cycle,
            d + 2 + i
            ));
      check(job.lateness == i, $sformatf(
            "equal keys: %s lateness %0d, expected %0d", job.image(), job.lateness, i));
      if (i > 0 && items[i-1].job != null) begin
        if (job.start_cycle - items[i-1].job.start_cycle > gap)
          gap = job.start_cycle - items[i-1].job.start_cycle;
      end
    end
    measure("back_to_back_gap", gap, 1, " cycles between starts of equal keys");
    drain();
  endtask

endclass

// ============================================================================
// Keys beyond the frame's end meet the reload
// ============================================================================
class test_dsp_reload extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item                    items   [$];
    logic            [    KeyW-1:0] keys    [$];
    int unsigned                    accs    [$];
    longint                         expected[$];
    longint                         p;
    longint                         r;
    logic            [   TimeW-1:0] base;
    logic            [FrameLoW-1:0] frame;
    longint unsigned                fc;

    fc = sh.tm.frame_cycles;
    wait_frame_cycle(fc - 300, 4);
    p     = env.cycle + 4;
    base  = time_at(p);
    frame = base[KeyW-1:CycleW];
    r     = p + 300;
    check(frame_cycle_at(r) == 0, "reload: planned reload cycle");

    // Beyond the end, the next frame's first key, the last cycle, one past it
    keys = '{
        {frame, CycleW'(fc + 100)},
        {frame + FrameLoW'(1), CycleW'(0)},
        {frame, CycleW'(fc - 1)},
        {frame, CycleW'(fc)},
        {frame, CycleW'(8000000)}
    };
    accs = '{0, 0, 1, 2, 3};
    expected = '{r + 2, r + 3, r + 1, r + 2, r + 2};
    foreach (keys[i]) begin
      items.push_back(submit(20 + i, accs[i], keys[i]));
      send_at(items[i], p + i);
    end
    wait_items(items);
    foreach (items[i]) begin
      taken_at(items[i], p + i, "reload");
      expect_status(items[i], ST_OK, "reload");
    end
    foreach (items[i]) wait_end(items[i].job);
    foreach (items[i]) begin
      sau_dsp_job job = items[i].job;
      if (job == null) continue;
      check(job.offer_cycle == expected[i], $sformatf(
            "reload: %s offered in %0d, expected %0d (reload %0d)",
            job.image(),
            job.offer_cycle,
            expected[i],
            r
            ));
      check(job.lateness == ((i == 1) ? 1 : 0), $sformatf(
            "reload: %s lateness %0d", job.image(), job.lateness));
    end
    check(due_cycle(keys[0], p + 2) == r,
          "reload: key beyond the frame is due in the reload cycle");
    drain();
  endtask

endclass

// ============================================================================
// Minimum lead: 16 cycles accepted, 15 refused, in both forms
// ============================================================================
class test_dsp_min_lead extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item                      items [$];
    sau_dispatch_status_e             status[$];
    longint                           p;
    logic                 [TimeW-1:0] base;

    wait_frame_room(400);
    p = env.cycle + 4;
    items.push_back(submit(1, 0, key_ahead(p + 2, MinLead)));
    items.push_back(submit(2, 1, key_ahead(p + 3, MinLead - 1)));
    items.push_back(submit(3, 1, key_ahead(p + 4, 0)));
    items.push_back(submit(4, 1, key_ahead(p + 5, KeySpan - 1)));
    items.push_back(submit(5, 2, key_ahead(p + 6, MinLead + 1)));
    base = time_at(p + 7);
    items.push_back(submit_symbol(6, 3, base[KeyW-1:CycleW], 0, 0, int'(base[CycleW-1:0]) + MinLead
                    ));
    base = time_at(p + 8);
    items.push_back(submit_symbol(
                    7, 3, base[KeyW-1:CycleW], 0, 0, int'(base[CycleW-1:0]) + MinLead - 1));
    status = '{ST_OK, ST_LATE, ST_LATE, ST_LATE, ST_OK, ST_OK, ST_LATE};
    foreach (items[i]) send_at(items[i], p + i);
    wait_items(items);
    foreach (items[i]) begin
      taken_at(items[i], p + i, "minimum lead");
      expect_status(items[i], status[i], $sformatf("minimum lead case %0d", i));
    end
    check(items[0].rsp.data == sh.time_of(p + 2) + MinLead,
          "minimum lead: start time is not T(t + 2) + 16");
    wait_end(items[0].job);
    wait_end(items[5].job);
    if (items[0].job != null) begin
      check(items[0].job.offer_cycle == p + 2 + MinLead + 2, $sformatf(
            "minimum lead: offered in %0d, expected t + 20 = %0d", items[0].job.offer_cycle, p + 20
            ));
    end
    if (items[5].job != null) begin
      check(items[5].job.offer_cycle == p + 5 + 2 + MinLead + 2, $sformatf(
            "minimum lead, symbol form: offered in %0d, expected %0d",
            items[5].job.offer_cycle,
            p + 25
            ));
    end
    drain();
  endtask

endclass

// ============================================================================
// Window edge: a lead of 2^30 - 1 accepted, 2^30 refused
// ============================================================================
class test_dsp_window extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item          items [$];
    sau_dispatch_status_e status[$];
    longint               p;
    sau_dsp_item          item;

    p = env.cycle + 4;
    items.push_back(submit(1, 0, key_ahead(p + 2, WindowSpan - 1)));
    items.push_back(submit(2, 0, key_ahead(p + 3, WindowSpan)));
    items.push_back(submit(3, 0, key_ahead(p + 4, WindowSpan + 1)));
    items.push_back(submit(4, 1, key_ahead(p + 5, WindowSpan - 2)));
    items.push_back(submit(5, 1, key_ahead(p + 6, WindowSpan + 1000)));
    status = '{ST_OK, ST_LATE, ST_LATE, ST_OK, ST_LATE};
    foreach (items[i]) send_at(items[i], p + i);
    wait_items(items);
    foreach (items[i]) begin
      taken_at(items[i], p + i, "window");
      expect_status(items[i], status[i], $sformatf("window case %0d", i));
    end
    check(items[0].rsp.data == sh.time_of(p + 2) + WindowSpan - 1, $sformatf(
          "window: start time 0x%016h, expected T(t + 2) + 2^30 - 1 = 0x%016h",
          items[0].rsp.data,
          sh.time_of(
              p + 2
          ) + WindowSpan - 1
          ));
    check(items[3].rsp.data == sh.time_of(p + 5) + WindowSpan - 2,
          "window: start time of lead 2^30 - 2");

    // Far jobs stay queued behind nearer ones
    item = submit(6, 1, key_ahead(env.cycle + 4, 100));
    request(item);
    expect_status(item, ST_OK, "nearer job behind a distant one");
    wait_end(item.job);
    check(items[3].job != null && items[3].job.offer_cycle == NoCycle,
          "window: distant job offered");
    drain();
  endtask

endclass

// ============================================================================
// Requests one per cycle, responses five cycles after their transfer
// ============================================================================
class test_dsp_throughput extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item items        [$];
    longint      p;
    int unsigned window = 256;
    int unsigned count = 0;
    longint      worst = 0;
    longint      best = 1000;

    // Submits with distant keys on every accelerator between refused requests,
    // so handles stay free and no job ends inside the window
    p = env.cycle + 6;
    for (int i = 0; i < window; i++) begin
      sau_dsp_item item;
      case (i % 4)
        0, 2:    item = submit(i % NumSrc, (i / 4) % NumAcc, key_later(p + i + 2, 20000 + i));
        1:       item = bad_op(i % NumSrc, 2 + i % 6);
        default: item = cancel(i % NumSrc, 15'($urandom()) | 15'h00ff);
      endcase
      items.push_back(item);
      send(item, p);
    end
    wait_items(items);
    foreach (env.master.transfer_log[i]) begin
      if (env.master.transfer_log[i] >= p && env.master.transfer_log[i] < p + window) count++;
    end
    $display("measure: requests_per_cycle = %0.2f (%0d transfers in %0d cycles, specification 1)",
             real'(count) / real'(window), count, window);
    check(count == window, $sformatf("throughput: %0d transfers in %0d cycles", count, window));
    foreach (items[i]) begin
      if (!items[i].answered) continue;
      if (items[i].rsp_first - items[i].take_cycle > worst)
        worst = items[i].rsp_first - items[i].take_cycle;
      if (items[i].rsp_first - items[i].take_cycle < best)
        best = items[i].rsp_first - items[i].take_cycle;
    end
    measure("response_latency_min", best, 5, " cycles over the window");
    measure("response_latency_max", worst, 5, " cycles over the window");
    drain();
  endtask

endclass

// ============================================================================
// Every pool full
// ============================================================================
class test_dsp_pool_full extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item items  [$];
    sau_dsp_item extra  [$];
    sau_dsp_item cancels[$];
    sau_dsp_item item;

    for (int a = 0; a < NumAcc; a++) begin
      for (int i = 0; i < NumJobs; i++) begin
        items.push_back(submit(
                        (a * 7 + i) % NumSrc, a, key_later(env.cycle + 2, 30000 + 100 * a + i)));
        send(items[$]);
      end
    end
    wait_items(items);
    foreach (items[i]) expect_status(items[i], ST_OK, "pool fill");
    for (int a = 0; a < NumAcc; a++) begin
      read_expect(RegQueueLevel + 12'(4 * a), (NumJobs << 8) | NumJobs, "full pool level");
    end

    for (int a = 0; a < NumAcc; a++) begin
      extra.push_back(submit(a, a, key_later(env.cycle + 4, 50000)));
      extra.push_back(submit(a + 4, a, key_ahead(env.cycle + 4, 3)));
    end
    foreach (extra[i]) send(extra[i]);
    wait_items(extra);
    foreach (extra[i])
      expect_status(extra[i], (i % 2 == 0) ? ST_FULL : ST_LATE, "submit to a full pool");

    foreach (items[i]) begin
      item = cancel(items[i].req.source, items[i].rsp.handle);
      cancels.push_back(item);
      send(item);
    end
    wait_items(cancels);
    foreach (cancels[i]) expect_status(cancels[i], ST_OK, "cancel of a full pool");
    for (int a = 0; a < NumAcc; a++)
      read_expect(RegQueueLevel + 12'(4 * a), 0, "emptied pool level");
    drain();
  endtask

endclass

// ============================================================================
// Response channel held not ready with every slot's message pending
// ============================================================================
class test_dsp_rsp_held extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item            items          [$];
    sau_dsp_item            more           [$];
    logic        [KeyW-1:0] key;
    longint                 d;
    longint                 release_cycle;
    int unsigned            first;
    int unsigned            slots          [$];
    int unsigned            taken_held = 0;

    foreach (env.accs[a]) env.accs[a].run_length = 1;
    key = key_ahead(env.cycle + 2, 700);
    for (int i = 0; i < NumSlots; i++) begin
      items.push_back(submit(i % NumSrc, i / NumJobs, key));
      send(items[i]);
    end
    wait_items(items);
    foreach (items[i]) expect_status(items[i], ST_OK, "fill every slot");
    d = due_cycle(key, env.cycle);
    check(d > env.cycle + 4, "held channel: key already due before the channel was held");

    env.rsp_ready.mode = READY_LOW;
    env.wait_until(d + NumJobs + 60);

    // Requests while held: the response FIFO fills and ready falls
    for (int i = 0; i < 12; i++) begin
      more.push_back(bad_op(i, 6));
      send(more[i]);
    end
    env.wait_cycles(80);
    foreach (more[i]) if (more[i].taken) taken_held++;
    check(taken_held == RspDepth, $sformatf(
          "held channel: %0d requests taken, FIFO holds %0d", taken_held, RspDepth));
    check(env.end_log.size() == 0, "held channel: transfer taken with rsp_ready low");
    foreach (items[i]) begin
      check(items[i].job != null && items[i].job.done_cycle != NoCycle,
            "held channel: job not done before the release");
    end

    release_cycle = env.cycle + 2;
    env.rsp_ready.mode = READY_HIGH;
    wait_items(more);
    foreach (items[i]) wait_end(items[i].job);
    foreach (env.end_msgs[i]) begin
      slots.push_back(env.end_msgs[i].handle.acc * NumJobs + env.end_msgs[i].handle.slot);
      check(env.end_msgs[i].status == ST_OK, "held channel: end message status");
    end
    check(slots.size() == NumSlots, $sformatf("held channel: %0d end messages", slots.size()));
    for (int i = 1; i < slots.size(); i++) begin
      check(slots[i] == (slots[i-1] + 1) % NumSlots, $sformatf(
            "held channel: message %0d from slot %0d follows slot %0d", i, slots[i], slots[i-1]));
    end
    foreach (more[i]) if (more[i].answered) expect_status(more[i], ST_BAD_OP, "request while held");
    check(env.end_log.size() > 0 && env.end_log[0] == release_cycle, $sformatf(
          "held channel: first message taken in %0d, released in %0d",
          env.end_log.size() > 0 ? env.end_log[0] : -1,
          release_cycle
          ));
    drain();
  endtask

endclass

// ============================================================================
// NR numerology: 225,000-cycle half-subframes of 14 symbols
// ============================================================================
class test_dsp_nr extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
    hsf_cycles = 225000;
    hsf_count  = 20;
    sym_count  = 14;
  endfunction

  virtual function void configure();
    super.configure();
    sh.tm.frame_cycles = 4500000;
  endfunction

  task body();
    int unsigned                 hsf    [$];
    int unsigned                 sym    [$];
    int unsigned                 offset [$];
    sau_dsp_item                 item;
    logic            [TimeW-1:0] base;
    logic            [TimeW-1:0] target;
    longint                      step;
    longint                      d;
    longint unsigned             cycle;

    // Symbol table from the NR formulas
    check(nr_symbol_start(1, hsf_cycles) == 16289, "NR: symbol 1 starts at cycle 16,289");
    check(nr_symbol_start(13, hsf_cycles) == 208945, "NR: symbol 13 starts at cycle 208,930");
    for (int s = 0; s < sym_count; s++)
      read_expect(RegSymStart + 12'(4 * s), nr_symbol_start(s, hsf_cycles), "NR table");
    $display("NR symbol table: %0d %0d %0d ... %0d", nr_symbol_start(0, hsf_cycles),
             nr_symbol_start(1, hsf_cycles), nr_symbol_start(2, hsf_cycles), nr_symbol_start(
             13, hsf_cycles));

    hsf    = '{0, 3, 10, 19, 19};
    sym    = '{1, 0, 7, 13, 13};
    offset = '{0, 10, 0, 500, 16000};
    foreach (hsf[i]) begin
      // Submit in the frame ahead of the target, then step to 300 cycles before it
      base = time_at(env.cycle + 4);
      item = submit_symbol(11 + i, i % NumAcc, FrameLoW'(base[TimeW-1:CycleW] + 1), hsf[i], sym[i],
                           offset[i]);
      request(item);
      expect_status(item, ST_OK, $sformatf("NR submit h %0d s %0d o %0d", hsf[i], sym[i], offset[i]
                    ));
      if (item.job == null) continue;
      cycle  = longint'(hsf[i]) * hsf_cycles + nr_symbol_start(sym[i], hsf_cycles) + offset[i];
      target = {base[TimeW-1:CycleW] + 41'd1, CycleW'(cycle)};
      check(item.rsp.data == target, $sformatf(
            "NR: start time 0x%016h, expected 0x%016h", item.rsp.data, target));

      step = env.cycle + 3;
      sh.tm.step_at(step, target - 300);
      env.wait_until(step + 1);
      check(sh.time_of(step) - sh.time_of(step - 1) < WindowSpan, "NR: step is legal");
      wait_end(item.job, 1000);
      d = due_cycle(item.job.key, step);
      check(d == step + 300, $sformatf("NR: due in %0d, expected %0d", d, step + 300));
      check(item.job.offer_cycle == d + 2, $sformatf(
            "NR: offered in %0d, due %0d", item.job.offer_cycle, d));
      expect_end(item.job, ST_OK, "NR end");
    end

    // Across the frame's end: the last cycle of the frame reloads to cycle 0
    base = time_at(env.cycle + 4);
    sh.tm.step_at(env.cycle + 3, {base[TimeW-1:CycleW] + 41'd1, CycleW'(4500000 - 100)});
    env.wait_cycles(4);
    item = submit_symbol(30, 0, FrameLoW'(base[TimeW-1:CycleW] + 2), 0, 0, 40);
    request(item);
    expect_status(item, ST_OK, "NR submit across the frame end");
    wait_end(item.job, 1000);
    if (item.job != null) begin
      d = due_cycle(item.job.key, item.take_cycle + 2);
      check(time_at(d) [CycleW-1:0] == 40, "NR: job due at cycle 40 of the next frame");
      check(item.job.offer_cycle == d + 2, "NR: offer across the frame end");
    end
    drain();
  endtask

endclass
