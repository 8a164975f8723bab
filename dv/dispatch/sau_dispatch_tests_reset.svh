// ============================================================================
// sau_dispatch_tests_reset.svh
// Dispatcher reset tests, random tests and test selection
// ============================================================================

// ============================================================================
// Source reset with jobs queued, offered, running and messages pending
// ============================================================================
class test_dsp_src_reset extends sau_dsp_test;

  localparam int unsigned Src = 5;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item queued;
    sau_dsp_item offered;
    sau_dsp_item running;
    sau_dsp_item ended     [2];
    sau_dsp_item other;
    sau_dsp_item pending;
    sau_dsp_item during;
    sau_dsp_item after;
    longint      d;
    longint      p;
    int unsigned delivered;

    env.accs[2].run_length = 400;
    env.accs[3].run_length = 1;
    set_ready(1, READY_LOW);
    wait_frame_room(800);
    queued   = submit(Src, 0, key_later(env.cycle + 2, 3000));
    offered  = submit(Src, 1, key_ahead(env.cycle + 2, 40));
    running  = submit(Src, 2, key_ahead(env.cycle + 2, 40));
    ended[0] = submit(Src, 3, key_ahead(env.cycle + 2, 60));
    ended[1] = submit(Src, 3, key_ahead(env.cycle + 2, 61));
    other    = submit(Src + 1, 3, key_ahead(env.cycle + 2, 62));
    send(queued);
    send(offered);
    send(running);
    send(ended[0]);
    send(ended[1]);
    send(other);
    wait_items('{queued, offered, running, ended[0], ended[1], other});
    expect_status(queued, ST_OK, "source reset: queued job");
    expect_status(offered, ST_OK, "source reset: offered job");
    expect_status(running, ST_OK, "source reset: running job");
    expect_status(ended[0], ST_OK, "source reset: ended job");
    expect_status(other, ST_OK, "source reset: other source's job");

    // Hold the channel before the ends, so their messages stay pending
    d = due_cycle(ended[0].job.key, ended[0].take_cycle + 2);
    env.wait_until(d - 4);
    env.rsp_ready.mode = READY_LOW;
    env.wait_until(d + 20);
    pending = bad_op(Src, 3);
    send(pending);
    env.wait_cycles(10);
    check(pending.taken, "source reset: request not taken while the channel is held");
    check(
        offered.job.offer_cycle != NoCycle && running.job.start_cycle != NoCycle &&
          ended[1].job.done_cycle != NoCycle && other.job.done_cycle != NoCycle,
        "source reset: setup not reached");

    // Reset of three cycles; a request in its last cycle is discarded and
    // one in the first cycle after it is handled
    p = env.cycle + 3;
    env.resets.add(RESET_SOURCE, Src, p, 3);
    during = bad_op(Src, 4);
    after  = submit(Src, 0, key_ahead(p + 6, 60));
    send_at(during, p + 3);
    send_at(after, p + 4);
    env.wait_until(p + 12);
    env.rsp_ready.mode = READY_HIGH;
    set_ready(1, READY_HIGH);
    wait_item(after);
    taken_at(during, p + 3, "source reset: request in the reset");
    taken_at(after, p + 4, "source reset: request after the reset");
    check(during.discarded && !during.answered,
          "source reset: request taken in the reset was answered");
    expect_status(after, ST_OK, "source reset: request in the first cycle after the reset");

    wait_end(offered.job);
    wait_end(running.job, 1000);
    wait_end(other.job);
    wait_end(after.job);
    expect_end(offered.job, ST_OK, "source reset: presented offer starts normally");
    expect_end(running.job, ST_OK, "source reset: running job goes on");
    expect_end(other.job, ST_OK, "source reset: other source's message");
    env.wait_cycles(100);
    check(queued.job.gone && !queued.job.ended, "source reset: queued job not killed silently");
    delivered = ended[0].job.ended + ended[1].job.ended;
    check(delivered <= 1, "source reset: pending messages of the source were delivered");
    $display("source reset: %0d of 2 pending messages presented before the reset, response %s",
             delivered, pending.answered ? "presented" : "discarded");
    drain();
  endtask

endclass

// ============================================================================
// Accelerator reset with an offer presented and jobs running
// ============================================================================
class test_dsp_acc_reset extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item run        [2];
    sau_dsp_item offered;
    sau_dsp_item after;
    longint      p;
    longint      d;
    longint      first = -1;

    write(RegLateLimit + 12'h4, 16'hffff);
    env.accs[1].run_length = 1000;
    wait_frame_room(600);
    run[0] = submit(1, 1, key_ahead(env.cycle + 2, 30));
    run[1] = submit(2, 1, key_ahead(env.cycle + 2, 31));
    send(run[0]);
    send(run[1]);
    wait_items('{run[0], run[1]});
    env.wait_until(due_cycle(run[1].job.key, run[1].take_cycle + 2) + 4);
    check(run[0].job.start_cycle != NoCycle && run[1].job.start_cycle != NoCycle,
          "accelerator reset: jobs not running");

    set_ready(1, READY_LOW);
    offered = submit(3, 1, key_ahead(env.cycle + 6, 30));
    send_at(offered, env.cycle + 4);
    wait_item(offered);
    d = due_cycle(offered.job.key, offered.take_cycle + 2);
    env.wait_until(d + 6);
    check(offered.job.offer_cycle == d + 2, "accelerator reset: offer not presented");

    // Reset input low for four cycles: in reset p + 1 to p + 4
    p = env.cycle + 3;
    env.resets.add(RESET_ACC, 1, p, 4);
    after = submit(4, 1, key_ahead(p + 7, 60));
    send_at(after, p + 5);
    env.wait_until(p + 2);
    set_ready(1, READY_HIGH);
    wait_end(offered.job);
    wait_item(after);
    taken_at(after, p + 5, "accelerator reset: submit in the first cycle after");
    expect_status(after, ST_OK, "accelerator reset: submit in the first cycle after");

    check(env.valid_log[p][1] == 1,
          "accelerator reset: offer not presented when the reset input fell");
    for (longint c = p + 1; c <= p + 5; c++) begin
      check(env.valid_log[c][1] == 0, $sformatf(
            "accelerator reset: offer valid in cycle p + %0d", c - p));
    end
    check(env.valid_log[p+6][1] == 1,
          "accelerator reset: offer not back in the second cycle after the reset");
    check(offered.job.start_cycle == p + 6, $sformatf(
          "accelerator reset: offered job started in %0d, expected %0d",
          offered.job.start_cycle,
          p + 6
          ));
    expect_end(offered.job, ST_OK, "accelerator reset: withdrawn offer");
    foreach (run[i]) begin
      expect_end(run[i].job, ST_ACCEL_RESET, "accelerator reset: running job");
      if (run[i].job.ended) begin
        check(run[i].job.code == 0, "accelerator reset: end message with a done code");
        if (first < 0 || run[i].job.end_cycle < first) first = run[i].job.end_cycle;
      end
    end
    check(first == p + 4, $sformatf(
          "accelerator reset: first reset message in %0d, expected %0d", first, p + 4));
    read_expect(RegReset + CounterStride, 2, "RESET1");
    read_expect(RegEventInfo, 32'h13, "accelerator reset EVENT_INFO");
    read_expect(RegEventData, 2, "accelerator reset EVENT_DATA");
    wait_end(after.job, 2000);
    drain();
  endtask

endclass

// ============================================================================
// A done meeting its accelerator's reset
// ============================================================================
class test_dsp_done_reset extends sau_dsp_test;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item        jobs [2];
    longint             p;
    logic        [31:0] info;

    write(RegLateLimit + 12'h8, 16'hffff);
    env.accs[2].run_length = 1000;
    env.accs[2].auto_done  = 0;
    wait_frame_room(400);
    jobs[0] = submit(1, 2, key_ahead(env.cycle + 2, 30));
    jobs[1] = submit(2, 2, key_ahead(env.cycle + 2, 31));
    send(jobs[0]);
    send(jobs[1]);
    wait_items('{jobs[0], jobs[1]});
    env.wait_until(due_cycle(jobs[1].job.key, jobs[1].take_cycle + 2) + 4);
    check(jobs[0].job.start_cycle != NoCycle && jobs[1].job.start_cycle != NoCycle,
          "done in reset: jobs not running");

    // Reset input low in p and p + 1: the done in p counts, the one in p + 1 is ignored
    p = env.cycle + 4;
    env.resets.add(RESET_ACC, 2, p, 2);
    env.accs[2].inject_done(p, jobs[0].rsp.handle, 8'h00);
    env.accs[2].inject_done(p + 1, jobs[1].rsp.handle, 8'h33);
    wait_end(jobs[0].job);
    wait_end(jobs[1].job);
    expect_end(jobs[0].job, ST_OK, "done before the reset");
    expect_end(jobs[1].job, ST_ACCEL_RESET, "done in the reset cycle");
    check(jobs[1].job.code == 0, "done in the reset cycle: its code reached the end message");
    read_expect(RegEventLevel, 1, "done in reset EVENT_LEVEL");
    read_expect(RegEventInfo, 32'h23, "done in reset EVENT_INFO");
    read_expect(RegEventData, 1, "done in reset EVENT_DATA");
    read_expect(RegReset + 12'(2 * CounterStride), 1, "RESET2");

    // A second done for an ended job is stray
    env.accs[2].inject_done(env.cycle + 3, jobs[0].rsp.handle, 8'h44);
    env.wait_cycles(8);
    read(RegEventInfo, info);
    check(info[2:0] == EVT_STRAY_DONE && info[5:4] == 2 && info[30:16] == 15'(jobs[0].rsp.handle),
          $sformatf("stray done: EVENT_INFO 0x%08h", info));
    read_expect(RegEventData, 32'h44, "stray done EVENT_DATA");
    drain();
  endtask

endclass

// ============================================================================
// One reset in mid-traffic, then an access in the first cycle after it
// ============================================================================
class test_dsp_reset_mid extends sau_dsp_test;

  sau_dsp_reset_e kind;

  function new(sau_dsp_env env, sau_dsp_reset_e kind);
    super.new(env);
    this.kind = kind;
  endfunction

  virtual function void configure();
    super.configure();
    sh.knobs.stray_permille    = 2;
    sh.knobs.apb_read_permille = 20;
    sh.knobs.lead_max          = 300;
    env.rsp_ready.mode         = READY_RANDOM;
    foreach (env.accs[a]) env.accs[a].ready_mode = READY_RANDOM;
  endfunction

  task body();
    int unsigned     length = $urandom_range(6, 2);
    int unsigned     index;
    longint          p;
    longint          r;
    longint          after_cycle;
    sau_dsp_item     item;
    sau_dsp_item     late_item;
    sau_dsp_apb_item apb_item;

    foreach (env.sources[s]) env.sources[s].random_on = s > 0;
    env.wait_cycles(2000);

    p = env.cycle + 30;
    env.wait_until(p - 22);
    foreach (env.sources[s]) env.sources[s].random_on = 0;
    env.rsp_ready.mode = READY_HIGH;

    case (kind)
      RESET_BLOCK: begin
        // Reset input low p to p + length - 1, so R is p + length
        env.resets.add(RESET_BLOCK, 0, p, length);
        r    = p + length;
        item = submit(0, 0, key_ahead(r + 3, 100));
        send_at(item, r);
        apb_item = new(0, RegAccEnable);
        apb_item.not_before = r;
        env.apb.requests.push_back(apb_item);
        wait_item(item);
        check(sh.r_cycle == r, $sformatf("block reset: R in %0d, expected %0d", sh.r_cycle, r));
        check(env.ready_log[r] == 0, "block reset: req_ready_o high in R");
        taken_at(item, r + 1, "block reset: request presented in R");
        expect_status(item, ST_DISABLED, "block reset: submit with the registers cleared");
        check(item.rsp_first == r + 6, $sformatf(
              "block reset: response in %0d, expected R + 6", item.rsp_first));
        while (!apb_item.done) @(env.cycle_done);
        check(apb_item.access_cycle == r + 1 && apb_item.rdata == 0 && !apb_item.slverr,
              "block reset: ACC_ENABLE read in R + 1");
        setup_registers();
      end
      RESET_SOURCE: begin
        // In reset p + 1 to p + length
        index = $urandom_range(NumSrc - 1, 1);
        env.resets.add(RESET_SOURCE, index, p, length);
        after_cycle = p + length + 1;
        late_item   = bad_op(index, 7);
        item        = submit(index, $urandom_range(NumAcc - 1), key_ahead(after_cycle + 2, 100));
        send_at(late_item, after_cycle - 1);
        send_at(item, after_cycle);
        wait_item(item);
        taken_at(late_item, after_cycle - 1, "source reset: request in the last reset cycle");
        taken_at(item, after_cycle, "source reset: request in the first cycle after");
        check(late_item.discarded && !late_item.answered,
              "source reset: request in the reset answered");
        expect_status(item, ST_OK, "source reset: request in the first cycle after");
      end
      default: begin
        index = $urandom_range(NumAcc - 1);
        env.resets.add(RESET_ACC, index, p, length);
        after_cycle = p + length + 1;
        item = submit(0, index, key_ahead(after_cycle + 2, 100));
        send_at(item, after_cycle);
        env.accs[index].inject_done(after_cycle, 15'h7fff, 8'h5c);
        wait_item(item);
        taken_at(item, after_cycle, "accelerator reset: submit in the first cycle after");
        expect_status(item, ST_OK, "accelerator reset: submit in the first cycle after");
        for (longint c = p + 1; c <= p + length; c++) begin
          check(env.valid_log[c][index] == 0, "accelerator reset: offer valid in reset");
        end
      end
    endcase

    foreach (env.sources[s]) env.sources[s].random_on = s > 0;
    env.rsp_ready.mode = READY_RANDOM;
    env.wait_cycles(2000);
    drain();
  endtask

endclass

// ============================================================================
// Constrained-random traffic
// ============================================================================
typedef enum int {
  MIX_PLAIN,
  MIX_BUSY,
  MIX_RESET,
  MIX_DROP,
  MIX_STEPS,
  MIX_CANCEL,
  MIX_WINDOW
} sau_dsp_mix_e;

class test_dsp_random extends sau_dsp_test;

  sau_dsp_mix_e mix;
  int unsigned  cycles       = 30000;
  bit           software_on;

  function new(sau_dsp_env env, sau_dsp_mix_e mix);
    super.new(env);
    this.mix = mix;
    if (mix == MIX_WINDOW) cycles = 8000;
    void'($value$plusargs("CYCLES=%d", cycles));
  endfunction

  virtual function void configure();
    sau_dsp_knobs knobs = sh.knobs;
    super.configure();
    knobs.stray_permille    = 2;
    knobs.apb_read_permille = 30;
    knobs.error_code_pct    = 10;
    env.rsp_ready.mode      = READY_RANDOM;
    foreach (env.accs[a]) env.accs[a].ready_mode = READY_RANDOM;
    case (mix)
      MIX_BUSY: begin
        knobs.gap_pct         = 30;
        knobs.max_outstanding = 6;
        knobs.rsp_ready_pct   = 55;
        knobs.ready_pct       = 35;
        knobs.run_max         = 90;
        knobs.lead_max        = 300;
      end
      MIX_RESET: begin
        knobs.src_reset_rate = 400;
        knobs.acc_reset_rate = 200;
        knobs.reset_max      = 8;
        knobs.lead_max       = 400;
      end
      MIX_DROP: begin
        knobs.drop_pct    = 80;
        knobs.ready_pct   = 25;
        knobs.max_running = 2;
        knobs.lead_max    = 200;
      end
      MIX_STEPS: begin
        sh.tm.frame_cycles = 1000;
        hsf_cycles         = 50;
        knobs.lead_max     = 1500;
      end
      MIX_CANCEL: begin
        knobs.submit_pct = 50;
        knobs.cancel_pct = 45;
        knobs.gap_pct    = 60;
        knobs.lead_min   = 40;
        knobs.lead_max   = 250;
      end
      MIX_WINDOW: begin
        knobs.acc_mask   = 4'b0010;
        knobs.window_pct = 5;
        knobs.gap_pct    = 70;
      end
      default: begin
      end
    endcase
    knobs.apply_plusargs();
  endfunction

  // Software: register changes, event pops, clears and time steps
  task software();
    logic [31:0] data;
    while (software_on) begin
      env.wait_cycles($urandom_range(700, 300));
      if (!software_on) break;
      case ($urandom_range(
          5
      ))
        0: write(RegGrace + 12'(4 * $urandom_range(NumAcc - 1)), $urandom_range(12));
        1: write(RegLateLimit + 12'(4 * $urandom_range(NumAcc - 1)), $urandom_range(6));
        2: write(RegLost, 0);
        3: write(RegIrqStatus, $urandom_range(31));
        4: write(RegIrqEnable, $urandom_range(31));
        default: begin
          for (int i = 0; i < 4; i++) read(RegEventData, data);
        end
      endcase
      if (mix == MIX_STEPS && $urandom_range(1) == 0) begin
        logic [TimeW-1:0] value = time_at(env.cycle + 3);
        case ($urandom_range(
            3
        ))
          0:       value += WindowSpan + (longint'($urandom_range(3)) << CycleW);
          1:       value += longint'($urandom_range(120, 1)) << CycleW;
          default: value = sh.tm.advance(value, $urandom_range(5000, 2));
        endcase
        sh.tm.step_at(env.cycle + 3, value);
      end
    end
  endtask

  task body();
    for (int a = 0; a < NumAcc; a++) begin
      write(RegGrace + 12'(4 * a), $urandom_range(10));
      write(RegLateLimit + 12'(4 * a), $urandom_range(4));
    end
    write(RegIrqEnable, $urandom_range(31));
    foreach (env.sources[s]) begin
      env.sources[s].random_on = 1;
      env.sources[s].far_off   = mix == MIX_RESET;
    end
    software_on = 1;
    fork
      software();
    join_none
    env.wait_cycles(cycles);
    software_on = 0;
    env.wait_cycles(20);
    drain();
  endtask

endclass

// ============================================================================
// Test selection
// ============================================================================
function automatic sau_dsp_test create_test(string name, sau_dsp_env env);
  case (name)
    "dsp_smoke": begin
      test_dsp_smoke t = new(env);
      return t;
    end
    "dsp_errors": begin
      test_dsp_errors t = new(env);
      return t;
    end
    "dsp_regs": begin
      test_dsp_regs t = new(env);
      return t;
    end
    "dsp_equal_keys": begin
      test_dsp_equal_keys t = new(env);
      return t;
    end
    "dsp_reload": begin
      test_dsp_reload t = new(env);
      return t;
    end
    "dsp_min_lead": begin
      test_dsp_min_lead t = new(env);
      return t;
    end
    "dsp_window": begin
      test_dsp_window t = new(env);
      return t;
    end
    "dsp_throughput": begin
      test_dsp_throughput t = new(env);
      return t;
    end
    "dsp_pool_full": begin
      test_dsp_pool_full t = new(env);
      return t;
    end
    "dsp_rsp_held": begin
      test_dsp_rsp_held t = new(env);
      return t;
    end
    "dsp_nr": begin
      test_dsp_nr t = new(env);
      return t;
    end
    "dsp_frame_end_key": begin
      test_dsp_frame_end_key t = new(env);
      return t;
    end
    "dsp_far_key_busy": begin
      test_dsp_far_key_busy t = new(env);
      return t;
    end
    "dsp_backward_step": begin
      test_dsp_backward_step t = new(env);
      return t;
    end
    "dsp_cancel_meets": begin
      test_dsp_cancel_meets t = new(env);
      return t;
    end
    "dsp_late_all": begin
      test_dsp_late_all t = new(env);
      return t;
    end
    "dsp_slot_reuse": begin
      test_dsp_slot_reuse t = new(env);
      return t;
    end
    "dsp_forward_step": begin
      test_dsp_forward_step t = new(env);
      return t;
    end
    "dsp_drop": begin
      test_dsp_drop t = new(env);
      return t;
    end
    "dsp_src_reset": begin
      test_dsp_src_reset t = new(env);
      return t;
    end
    "dsp_acc_reset": begin
      test_dsp_acc_reset t = new(env);
      return t;
    end
    "dsp_done_reset": begin
      test_dsp_done_reset t = new(env);
      return t;
    end
    "dsp_reset_block": begin
      test_dsp_reset_mid t = new(env, RESET_BLOCK);
      return t;
    end
    "dsp_reset_source": begin
      test_dsp_reset_mid t = new(env, RESET_SOURCE);
      return t;
    end
    "dsp_reset_acc": begin
      test_dsp_reset_mid t = new(env, RESET_ACC);
      return t;
    end
    "dsp_random": begin
      test_dsp_random t = new(env, MIX_PLAIN);
      return t;
    end
    "dsp_random_busy": begin
      test_dsp_random t = new(env, MIX_BUSY);
      return t;
    end
    "dsp_random_reset": begin
      test_dsp_random t = new(env, MIX_RESET);
      return t;
    end
    "dsp_random_drop": begin
      test_dsp_random t = new(env, MIX_DROP);
      return t;
    end
    "dsp_random_steps": begin
      test_dsp_random t = new(env, MIX_STEPS);
      return t;
    end
    "dsp_random_cancel": begin
      test_dsp_random t = new(env, MIX_CANCEL);
      return t;
    end
    "dsp_random_window": begin
      test_dsp_random t = new(env, MIX_WINDOW);
      return t;
    end
    default: return create_cover_test(name, env);
  endcase
endfunction
