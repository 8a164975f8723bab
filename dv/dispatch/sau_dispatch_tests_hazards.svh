// ============================================================================
// sau_dispatch_tests_hazards.svh
// Dispatcher tests of hazards, time faults, drops and events
// ============================================================================

// ============================================================================
// Next-frame key submitted in a frame's last cycles
// ============================================================================
class test_dsp_frame_end_key extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item            items    [$];
    int unsigned            ahead    [$];
    int unsigned            accs     [$];
    longint                 r;
    longint                 expected;
    logic        [KeyW-1:0] key;

    wait_frame_cycle(sh.tm.frame_cycles - 10, 4);
    r = env.cycle + 14;
    check(frame_cycle_at(r) == 0, "frame end key: planned reload cycle");
    key   = key_of(time_at(r));

    // Transfers 6 to 1 cycles before the reload
    ahead = '{6, 5, 4, 3, 2, 1};
    accs  = '{3, 2, 1, 0, 0, 1};
    foreach (ahead[i]) begin
      items.push_back(submit(24 + i, accs[i], key));
      send_at(items[i], r - ahead[i]);
    end
    wait_items(items);
    foreach (items[i]) begin
      taken_at(items[i], r - ahead[i], "frame end key");
      expect_status(items[i], ahead[i] >= 3 ? ST_OK : ST_LATE, $sformatf(
                    "frame end key transfer %0d cycles before the reload", ahead[i]));
    end
    foreach (items[i]) wait_end(items[i].job);

    // Offer at d + 2, or t + 6 for a job due before its insertion
    foreach (items[i]) begin
      sau_dsp_job job = items[i].job;
      if (job == null) continue;
      expected = (r + 2 > items[i].take_cycle + 6) ? r + 2 : items[i].take_cycle + 6;
      check(items[i].rsp.data == sh.time_of(r), $sformatf(
            "frame end key: start time 0x%016h, expected 0x%016h", items[i].rsp.data, sh.time_of(r)
            ));
      check(job.offer_cycle == expected, $sformatf(
            "frame end key: transfer %0d cycles before the reload offered in %0d, expected %0d",
            ahead[i],
            job.offer_cycle,
            expected
            ));
      check(job.lateness == expected - (r + 2), $sformatf(
            "frame end key: lateness %0d, expected %0d", job.lateness, expected - (r + 2)));
    end
    drain();
  endtask

endclass

// ============================================================================
// Far key submitted while a due head waits on a busy accelerator
// ============================================================================
class test_dsp_far_key_busy extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item head;
    sau_dsp_item distant;
    sau_dsp_item nearer;
    sau_dsp_item item;
    longint      d;
    longint      q;

    set_ready(1, READY_LOW);
    wait_frame_room(800);
    head = submit(1, 1, key_ahead(env.cycle + 6, 30));
    send_at(head, env.cycle + 4);
    wait_item(head);
    expect_status(head, ST_OK, "far key head");
    d = due_cycle(head.job.key, head.take_cycle + 2);
    env.wait_until(d + 10);
    check(head.job.offer_cycle == d + 2, "far key: head not offered at d + 2");

    q    = env.cycle + 3;
    distant  = submit(2, 1, key_ahead(q + 2, WindowSpan - 5));
    nearer = submit(3, 1, key_ahead(q + 3, 80));
    send_at(distant, q);
    send_at(nearer, q + 1);
    wait_items('{distant, nearer});
    expect_status(distant, ST_OK, "far key distant key");
    expect_status(nearer, ST_OK, "far key nearer key");
    env.wait_until(due_cycle(nearer.job.key, q + 3) + 5);

    set_ready(1, READY_HIGH);
    wait_end(head.job);
    wait_end(nearer.job);
    check(
        env.accs[1].start_handles.size() >= 2 && env.accs[1].start_handles[0] == head.rsp.handle &&
          env.accs[1].start_handles[1] == nearer.rsp.handle,
        "far key: starts are not the due head, then the nearer key");
    env.wait_cycles(20);
    check(distant.job != null && distant.job.offer_cycle == NoCycle && !distant.job.ended,
          "far key: distant key offered or ended");
    item = cancel(2, distant.rsp.handle);
    request(item);
    expect_status(item, ST_OK, "far key cancel of the distant key");
    drain();
  endtask

endclass

// ============================================================================
// Backward step of the time base with due-looking heads
// ============================================================================
class test_dsp_backward_step extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.start_frame = 256 * $urandom_range(8, 1) + 200;
  endfunction

  task body();
    sau_dsp_item             queued       [$];
    sau_dsp_item             running;
    sau_dsp_item             after;
    longint                  b;
    longint                  f;
    longint                  first = -1;
    logic        [TimeW-1:0] back = 64'd7;

    env.accs[3].run_length = 400;
    running = submit(4, 3, key_ahead(env.cycle + 4, 30));
    request(running);
    queued.push_back(submit(1, 0, key_later(env.cycle + 4, 300)));
    queued.push_back(submit(2, 1, key_later(env.cycle + 5, 500), 1));
    queued.push_back(submit(3, 2, key_later(env.cycle + 6, 800)));
    foreach (queued[i]) send(queued[i]);
    wait_items(queued);
    foreach (queued[i]) begin
      expect_status(queued[i], ST_OK, "backward step submit");
      check(key_at_or_before(key_of(queued[i].rsp.data), key_of(back)),
            "backward step: key would not look due after the step");
    end
    write(RegIrqEnable, 5'h1f);
    env.wait_until(due_cycle(running.job.key, running.take_cycle + 2) + 4);
    check(running.job.start_cycle != NoCycle, "backward step: running job not started");

    b = env.cycle + 3;
    f = b + 1;
    sh.tm.step_at(b, back);
    env.wait_until(f + 40);

    foreach (queued[i]) begin
      sau_dsp_job job = queued[i].job;
      expect_end(job, ST_TIME_FAULT, "backward step queued job");
      if (job == null) continue;
      check(job.offer_cycle == NoCycle, $sformatf(
            "backward step: %s offered in %0d", job.image(), job.offer_cycle));
      check(job.lateness == 0 && job.code == 0, "backward step: fault end with lateness or code");
      if (first < 0 || job.end_cycle < first) first = job.end_cycle;
    end
    check(first == f + 3, $sformatf(
          "backward step: first fault message in %0d, fault in %0d", first, f));
    check(env.irq_log[f+1] == 0 && env.irq_log[f+2] == 1,
          "backward step: irq_o does not rise two cycles after the fault");
    read_expect(RegFaultStatus, 32'h3, "backward step FAULT_STATUS");
    read_expect(RegIrqStatus, 32'h10, "backward step IRQ_STATUS");
    read_expect(RegEventLevel, 1, "backward step EVENT_LEVEL");
    read_expect(RegEventInfo, 32'h0000_000d, "backward step EVENT_INFO");
    read_expect(RegEventData, back[31:0], "backward step EVENT_DATA");
    read_expect(RegEventLevel, 0, "backward step EVENT_LEVEL after the pop");
    write(RegFaultStatus, 32'h7);
    write(RegIrqStatus, 32'h1f);
    read_expect(RegFaultStatus, 0, "backward step FAULT_STATUS cleared");
    read_expect(RegIrqStatus, 0, "backward step IRQ_STATUS cleared");

    // Submits after the fault use the new time
    after = submit(5, 0, key_ahead(env.cycle + 6, 40));
    send_at(after, env.cycle + 4);
    wait_item(after);
    expect_status(after, ST_OK, "backward step submit after the fault");
    wait_end(after.job);
    if (after.job != null) begin
      check(after.job.offer_cycle == due_cycle(after.job.key, after.take_cycle + 2) + 2,
            "backward step: offer after the fault");
    end
    wait_end(running.job);
    expect_end(running.job, ST_OK, "backward step running job");
    drain();
  endtask

endclass

// ============================================================================
// Cancel meeting an offer load, a drop and a fault end
// ============================================================================
class test_dsp_cancel_meets extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item        job_a;
    sau_dsp_item        job_b;
    sau_dsp_item        cancel_a;
    sau_dsp_item        cancel_b;
    sau_dsp_item        job_c;
    sau_dsp_item        cancel_c;
    longint             p;
    longint             d;
    longint             d2;
    longint             drop;
    longint             drop2;
    longint             b;
    longint             f;
    logic        [31:0] value;

    // Offer load: the cancel executes in d + 1, the control one in d
    wait_frame_room(500);
    p     = env.cycle + 4;
    job_a = submit(1, 0, key_ahead(p + 2, 40));
    job_b = submit(1, 0, key_ahead(p + 3, 150));
    send_at(job_a, p);
    send_at(job_b, p + 1);
    wait_items('{job_a, job_b});
    expect_status(job_a, ST_OK, "cancel meet offer case submit");
    expect_status(job_b, ST_OK, "cancel meet offer control submit");
    d = due_cycle(job_a.job.key, p + 2);
    d2 = due_cycle(job_b.job.key, p + 3);
    cancel_a = cancel(1, job_a.rsp.handle);
    cancel_b = cancel(1, job_b.rsp.handle);
    send_at(cancel_a, d - 3);
    send_at(cancel_b, d2 - 4);
    wait_items('{cancel_a, cancel_b});
    taken_at(cancel_a, d - 3, "cancel meet offer case cancel");
    taken_at(cancel_b, d2 - 4, "cancel meet offer control cancel");
    expect_status(cancel_a, ST_NOT_QUEUED, "cancel meet cancel meeting the offer load");
    expect_status(cancel_b, ST_OK, "cancel meet cancel the cycle before the offer load");
    wait_end(job_a.job);
    expect_end(job_a.job, ST_OK, "cancel meet job whose cancel met its offer");
    check(job_a.job.offer_cycle == d + 2, "cancel meet: offer not at d + 2");
    check(job_b.job.canceled && job_b.job.offer_cycle == NoCycle,
          "cancel meet: control job offered");

    // Drop while the accelerator is in reset: GRACE 3, so the drop is in d + 5
    write(RegGrace + 12'h4, 3);
    p = env.cycle + 6;
    env.resets.add(RESET_ACC, 1, env.cycle + 3, 400);
    wait_frame_room(300);
    p     = env.cycle + 4;
    job_a = submit(2, 1, key_ahead(p + 2, 60), 1);
    job_b = submit(2, 1, key_ahead(p + 3, 120), 1);
    send_at(job_a, p);
    send_at(job_b, p + 1);
    wait_items('{job_a, job_b});
    expect_status(job_a, ST_OK, "cancel meet drop case submit");
    expect_status(job_b, ST_OK, "cancel meet drop control submit");
    drop = due_cycle(job_a.job.key, p + 2) + 3 + 2;
    drop2 = due_cycle(job_b.job.key, p + 3) + 3 + 2;
    cancel_a = cancel(2, job_a.rsp.handle);
    cancel_b = cancel(2, job_b.rsp.handle);
    send_at(cancel_a, drop - 4);
    send_at(cancel_b, drop2 - 5);
    wait_items('{cancel_a, cancel_b});
    taken_at(cancel_a, drop - 4, "cancel meet drop case cancel");
    taken_at(cancel_b, drop2 - 5, "cancel meet drop control cancel");
    expect_status(cancel_a, ST_NOT_QUEUED, "cancel meet cancel meeting the drop");
    expect_status(cancel_b, ST_OK, "cancel meet cancel the cycle before the drop");
    wait_end(job_a.job);
    expect_end(job_a.job, ST_DROPPED, "cancel meet job whose cancel met its drop");
    check(job_a.job.lateness == 0, $sformatf(
          "cancel meet: dropped job's message lateness %0d", job_a.job.lateness));
    read_expect(RegEventLevel, 1, "cancel meet EVENT_LEVEL after the drop");
    read_expect(RegEventInfo, {
                1'b0, 15'(job_a.rsp.handle), 3'd0, 5'd2, 2'd0, 2'd1, 1'b0, 3'(EVT_DROP)},
                "cancel meet drop EVENT_INFO");
    read_expect(RegEventData, 4, "cancel meet drop lateness GRACE + 1 in EVENT_DATA");
    read(RegDropped + CounterStride, value);
    check(value == 1, $sformatf("cancel meet: DROPPED1 reads %0d", value));
    env.wait_until(env.cycle + 400);

    // Time fault: the cancel executes in the detection cycle
    job_c = submit(3, 2, key_later(env.cycle + 4, 3000));
    request(job_c);
    expect_status(job_c, ST_OK, "cancel meet fault case submit");
    b = env.cycle + 8;
    f = b + 1;
    sh.tm.step_at(b, time_at(b) + WindowSpan);
    cancel_c = cancel(3, job_c.rsp.handle);
    send_at(cancel_c, f - 4);
    wait_item(cancel_c);
    taken_at(cancel_c, f - 4, "cancel meet fault case cancel");
    expect_status(cancel_c, ST_NOT_QUEUED, "cancel meet cancel meeting the fault");
    wait_end(job_c.job);
    expect_end(job_c.job, ST_TIME_FAULT, "cancel meet job whose cancel met the fault");
    read_expect(RegFaultStatus, 32'h5, "cancel meet FAULT_STATUS");
    drain();
  endtask

endclass

// ============================================================================
// Late starts on all four accelerators in one cycle
// ============================================================================
class test_dsp_late_all extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  // Four jobs of one key, released together three cycles after their offer
  // An optional register write meets the events: its access phase is x + 1,
  // the cycle in which the monitor logs them
  task round(output sau_dsp_item items[$], output longint x, input sau_dsp_apb_item meet = null);
    longint            p;
    longint            d;
    logic   [KeyW-1:0] key;

    foreach (env.accs[a]) set_ready(a, READY_LOW);
    wait_frame_room(300);
    p   = env.cycle + 4;
    key = key_ahead(p + 2, 50);
    for (int a = 0; a < NumAcc; a++) begin
      items.push_back(submit(1 + a, a, key));
      send_at(items[a], p + a);
    end
    wait_items(items);
    foreach (items[i]) expect_status(items[i], ST_OK, "late starts submit");
    d = due_cycle(key, p + 2);
    env.wait_until(d + 3);
    foreach (env.accs[a]) set_ready(a, READY_HIGH);
    x = d + 5;
    if (meet != null) begin
      meet.not_before = x;
      env.apb.requests.push_back(meet);
    end
    foreach (items[i]) wait_end(items[i].job);
    if (meet != null) begin
      check(meet.done && meet.access_cycle == x + 1, $sformatf(
            "late starts: register write in %0d, planned for %0d", meet.access_cycle, x + 1));
    end
    foreach (items[i]) begin
      if (items[i].job == null) continue;
      check(items[i].job.start_cycle == x, $sformatf(
            "late starts: accelerator %0d started in %0d, expected %0d",
            i,
            items[i].job.start_cycle,
            x
            ));
      check(items[i].job.lateness == 3, $sformatf(
            "late starts: lateness %0d, expected 3", items[i].job.lateness));
    end
  endtask

  task body();
    sau_dsp_item            items[$];
    sau_dsp_apb_item        meet;
    longint                 x;
    logic            [31:0] info;

    // IRQ_STATUS bit 0 cleared in the cycle that sets it stays set
    meet = new(1, RegIrqStatus, 32'h1);
    round(items, x, meet);
    env.wait_until(x + 4);
    check(env.irq_log[x+1] == 0 && env.irq_log[x+2] == 1,
          "late starts: irq_o does not rise with LOST two cycles after the starts");
    read_expect(RegEventLevel, 1, "late starts EVENT_LEVEL");
    read_expect(RegLost, 3, "late starts LOST");
    read_expect(RegIrqStatus, 1, "late starts IRQ_STATUS");
    info = {
      1'b0,
      15'(items[0].rsp.handle),
      3'd0,
      5'(items[0].req.source),
      2'd0,
      2'd0,
      1'b0,
      3'(EVT_LATE_START)
    };
    read_expect(RegEventInfo, info, "late starts EVENT_INFO");
    read_expect(RegEventData, 3, "late starts EVENT_DATA");
    read_expect(RegEventLevel, 0, "late starts EVENT_LEVEL after the pop");
    for (int a = 0; a < NumAcc; a++) begin
      read_expect(RegLate + 12'(CounterStride * a), 1, "late starts LATE");
      read_expect(RegStarted + 12'(CounterStride * a), 1, "late starts STARTED");
      read_expect(RegSubmitted + 12'(CounterStride * a), 1, "late starts SUBMITTED");
    end
    write(RegLost, 0);
    read_expect(RegLost, 0, "late starts LOST cleared");
    env.wait_cycles(2);
    check(env.irq_log[env.cycle] == 0,
          "late starts: irq_o high with LOST cleared and IRQ_ENABLE zero");
    write(RegIrqStatus, 1);
    read_expect(RegIrqStatus, 0, "late starts IRQ_STATUS cleared");

    // A lateness equal to LATE_LIMIT is not late
    for (int a = 0; a < NumAcc; a++) write(RegLateLimit + 12'(4 * a), 3);
    items.delete();
    round(items, x);
    env.wait_until(x + 4);
    read_expect(RegEventLevel, 0, "late starts EVENT_LEVEL at the late limit");
    read_expect(RegLost, 0, "late starts LOST at the late limit");
    for (int a = 0; a < NumAcc; a++)
      read_expect(RegLate + 12'(CounterStride * a), 1, "late starts LATE at the limit");

    // A write to LOST in the cycle that loses events leaves their number
    for (int a = 0; a < NumAcc; a++) write(RegLateLimit + 12'(4 * a), 0);
    for (int i = 0; i < 2; i++) read(RegEventData, info);
    items.delete();
    meet = new(1, RegLost, 32'h0);
    round(items, x, meet);
    env.wait_until(x + 4);
    read_expect(RegLost, 3, "late starts: LOST written in the cycle of the loss");
    drain();
  endtask

endclass

// ============================================================================
// Stale cancel after slot reuse, 256 reuses of one slot
// ============================================================================
class test_dsp_slot_reuse extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item          fill       [$];
    sau_dsp_item          item;
    sau_dsp_item          current;
    sau_dsp_item          stale;
    sau_dsp_item          again;
    sau_dispatch_handle_t first;
    sau_dispatch_handle_t previous;
    int unsigned          uses = 260;

    for (int i = 0; i < NumJobs - 1; i++) begin
      fill.push_back(submit(2, 3, key_later(env.cycle + 2, 60000 + i)));
      send(fill[i]);
    end
    wait_items(fill);
    foreach (fill[i]) expect_status(fill[i], ST_OK, "slot reuse fill");

    for (int i = 0; i < uses; i++) begin
      item = submit(3, 3, key_later(env.cycle + 4, 60000));
      request(item);
      expect_status(item, ST_OK, "slot reuse submit to the last free slot");
      if (i == 0) first = item.rsp.handle;
      check(item.rsp.handle.slot == first.slot && item.rsp.handle.gen == GenW'(first.gen + i),
            $sformatf(
            "slot reuse: allocation %0d returned %s, expected slot %0d generation %0d",
            i,
            handle_image(
                item.rsp.handle
            ),
            first.slot,
            GenW'(first.gen + i)
            ));
      if (i == 256)
        check(item.rsp.handle == first, "slot reuse: handle does not recur after 256 allocations");

      // The previous generation is stale, the current one is canceled
      current = cancel(3, item.rsp.handle);
      if (i > 0) begin
        stale = cancel(3, previous);
        send(stale);
      end
      send(current);
      wait_item(current);
      if (i > 0) begin
        wait_item(stale);
        expect_status(stale, ST_BAD_HANDLE, "slot reuse stale cancel");
      end
      expect_status(current, ST_OK, "slot reuse cancel");
      if (i < 4 || i == 255) begin
        again = cancel(3, item.rsp.handle);
        request(again);
        expect_status(again, ST_BAD_HANDLE, "slot reuse cancel of a freed slot");
      end
      previous = item.rsp.handle;
    end
    drain();
  endtask

endclass

// ============================================================================
// Forward steps: 100 frames legal, 128 frames a fault, 2^30 - 1 legal
// ============================================================================
class test_dsp_forward_step extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item             soon;
    sau_dsp_item             later;
    sau_dsp_item             queued;
    sau_dsp_item             running;
    sau_dsp_item             held;
    sau_dsp_item             behind;
    sau_dsp_item             item;
    logic        [TimeW-1:0] base;
    longint                  b;
    longint                  f;

    // A legal step makes the skipped keys due
    base  = time_at(env.cycle + 6);
    soon  = submit(1, 0, key_of(base) + KeyW'(64'd50 << CycleW));
    later = submit(2, 1, key_of(base) + KeyW'(64'd120 << CycleW));
    send_at(soon, env.cycle + 4);
    send_at(later, env.cycle + 5);
    wait_items('{soon, later});
    expect_status(soon, ST_OK, "forward step key 50 frames ahead");
    expect_status(later, ST_OK, "forward step key 120 frames ahead");
    b = env.cycle + 4;
    sh.tm.step_at(b, time_at(b) + (64'd100 << CycleW));
    wait_end(soon.job);
    if (soon.job != null) begin
      check(soon.job.offer_cycle == b + 2 && soon.job.lateness == 0, $sformatf(
            "forward step: job due by the step offered in %0d, step in %0d", soon.job.offer_cycle, b
            ));
    end
    check(later.job != null && later.job.offer_cycle == NoCycle,
          "forward step: key beyond the step offered");
    read_expect(RegFaultStatus, 0, "forward step FAULT_STATUS after a legal step");

    // A step of exactly 128 frames is a fault; running jobs go on, and a
    // held offer taken in the fault cycle starts with no offer behind it
    env.accs[3].run_length = 300;
    set_ready(0, READY_LOW);
    wait_frame_room(200);
    running = submit(4, 3, key_ahead(env.cycle + 4, 30));
    queued = submit(5, 2, key_later(env.cycle + 5, 2000), 1);
    held = submit(7, 0, key_ahead(env.cycle + 6, 30));
    behind = submit(8, 0, key_ahead(env.cycle + 7, 31));
    send(running);
    send(queued);
    send(held);
    send(behind);
    wait_items('{running, queued, held, behind});
    env.wait_until(due_cycle(behind.job.key, behind.take_cycle + 2) + 4);
    check(running.job.start_cycle != NoCycle, "forward step: running job not started");
    check(held.job.offer_cycle != NoCycle, "forward step: held job not offered");
    b = env.cycle + 4;
    f = b + 1;
    sh.tm.step_at(b, time_at(b - 1) + WindowSpan);
    env.wait_until(f - 2);
    set_ready(0, READY_HIGH);
    env.wait_until(f + 30);
    check(held.job.start_cycle == f, $sformatf(
          "forward step: held job started in %0d, fault in %0d", held.job.start_cycle, f));
    expect_end(behind.job, ST_TIME_FAULT, "forward step job behind a start in the fault cycle");
    check(behind.job.offer_cycle == NoCycle, "forward step: offer loaded in the fault cycle");
    read_expect(RegLost, 1, "forward step: late start in the fault cycle lost behind the fault");
    expect_end(later.job, ST_TIME_FAULT, "forward step queued job at the fault");
    expect_end(queued.job, ST_TIME_FAULT, "forward step drop-late job at the fault");
    read_expect(RegFaultStatus, 32'h5, "forward step FAULT_STATUS");
    read_expect(RegEventInfo, 32'h5, "forward step EVENT_INFO");
    read_expect(RegEventData, sh.time_of(f - 1) [31:0], "forward step EVENT_DATA");
    write(RegFaultStatus, 32'h7);
    wait_end(running.job);
    expect_end(running.job, ST_OK, "forward step running job across the fault");
    wait_end(held.job);
    expect_end(held.job, ST_OK, "forward step job started in the fault cycle");

    // One count less than 2^30 is legal
    b = env.cycle + 4;
    sh.tm.step_at(b, time_at(b - 1) + WindowSpan - 1);
    env.wait_until(b + 8);
    read_expect(RegFaultStatus, 0, "forward step FAULT_STATUS after a step of 2^30 - 1");
    item = submit(6, 0, key_ahead(env.cycle + 6, 40));
    send_at(item, env.cycle + 4);
    wait_item(item);
    expect_status(item, ST_OK, "forward step submit after the steps");
    wait_end(item.job);
    drain();
  endtask

endclass

// ============================================================================
// Drop at the grace edge, behind a busy head and in accelerator reset
// ============================================================================
class test_dsp_drop extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item            heads    [2];
    sau_dsp_item            drops    [2];
    sau_dsp_item            in_reset;
    sau_dsp_item            waiting;
    longint                 p;
    longint                 d;
    longint                 d2;
    logic        [KeyW-1:0] key;

    for (int a = 0; a < NumAcc; a++) write(RegLateLimit + 12'(4 * a), 16'hffff);
    write(RegGrace + 12'h0, 5);
    write(RegGrace + 12'h4, 5);
    write(RegGrace + 12'h8, 3);
    set_ready(0, READY_LOW);
    set_ready(1, READY_LOW);
    env.resets.add(RESET_ACC, 2, env.cycle + 3, 150);
    wait_frame_room(400);

    p   = env.cycle + 4;
    key = key_ahead(p + 2, 60);
    for (int a = 0; a < 2; a++) begin
      heads[a] = submit(1 + a, a, key_ahead(p + 2 * a + 2, 30));
      drops[a] = submit(3 + a, a, key, 1);
      send_at(heads[a], p + 2 * a);
      send_at(drops[a], p + 2 * a + 1);
    end
    in_reset = submit(5, 2, key_ahead(p + 6, 40), 1);
    waiting  = submit(6, 2, key_ahead(p + 7, 45));
    send_at(in_reset, p + 4);
    send_at(waiting, p + 5);
    wait_items('{heads[0], heads[1], drops[0], drops[1], in_reset, waiting});
    d = due_cycle(key, p + 2);

    // Released in d + 6 the job loads at the grace edge; in d + 7 it drops
    env.wait_until(d + 4);
    set_ready(0, READY_HIGH);
    env.wait_until(d + 5);
    set_ready(1, READY_HIGH);
    wait_end(drops[0].job);
    wait_end(drops[1].job);
    expect_end(drops[0].job, ST_OK, "drop released at the grace edge");
    if (drops[0].job != null) begin
      check(drops[0].job.start_cycle == d + 7 && drops[0].job.lateness == 5, $sformatf(
            "drop: job released at the edge started in %0d lateness %0d, expected %0d and 5",
            drops[0].job.start_cycle,
            drops[0].job.lateness,
            d + 7
            ));
    end
    expect_end(drops[1].job, ST_DROPPED, "drop released one cycle after the grace edge");
    if (drops[1].job != null)
      check(drops[1].job.lateness == 0, "drop: dropped job's message has a lateness");

    // In accelerator reset: dropped in d + GRACE + 2, the other job waits
    d2 = due_cycle(in_reset.job.key, p + 6);
    wait_end(in_reset.job);
    expect_end(in_reset.job, ST_DROPPED, "drop in accelerator reset");
    if (in_reset.job != null)
      check(in_reset.job.lateness == 0, "drop in reset: dropped job's message has a lateness");
    wait_end(waiting.job, 1000);
    expect_end(waiting.job, ST_OK, "job waiting through an accelerator reset");
    // Drop events in the order of their cycles, with the drop lateness
    read_expect(RegEventLevel, 2, "drop EVENT_LEVEL");
    read_expect(RegEventInfo, {
                1'b0,
                15'(in_reset.rsp.handle),
                3'd0,
                5'(in_reset.req.source),
                2'd0,
                2'd2,
                1'b0,
                3'(EVT_DROP)
                }, "drop in reset EVENT_INFO");
    read_expect(RegEventData, 4, "drop in reset EVENT_DATA, GRACE + 1");
    read_expect(RegEventInfo, {
                1'b0,
                15'(drops[1].rsp.handle),
                3'd0,
                5'(drops[1].req.source),
                2'd0,
                2'd1,
                1'b0,
                3'(EVT_DROP)
                }, "drop EVENT_INFO");
    read_expect(RegEventData, 7, "drop EVENT_DATA");
    read_expect(RegDropped + CounterStride * 0, 0, "DROPPED0");
    read_expect(RegDropped + CounterStride * 1, 1, "DROPPED1");
    read_expect(RegDropped + CounterStride * 2, 1, "DROPPED2");
    drain();
  endtask

endclass
