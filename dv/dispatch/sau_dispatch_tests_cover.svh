// ============================================================================
// sau_dispatch_tests_cover.svh
// Dispatcher tests for coverage holes
// ============================================================================

// ============================================================================
// Cancel of a killed job that waits behind the head for its sweep
// ============================================================================
class test_dsp_cancel_killed extends sau_dsp_test;

  localparam int unsigned Keeper = 1;
  localparam int unsigned Victim = 2;
  localparam int unsigned Count = 12;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item            head;
    sau_dsp_item            killed      [Count];
    sau_dsp_item            late_cancel;
    sau_dsp_item            control;
    sau_dsp_item            items       [    $];
    logic        [KeyW-1:0] key;
    longint                 p;
    logic        [    31:0] level;

    // One head of another source, then the victim's jobs behind it
    wait_frame_room(1500);
    key  = key_ahead(env.cycle + 2, 900);
    head = submit(Keeper, 0, key);
    send(head);
    items.push_back(head);
    for (int i = 0; i < Count; i++) begin
      killed[i] = submit(Victim, 0, key + KeyW'(i + 1));
      send(killed[i]);
      items.push_back(killed[i]);
    end
    wait_items(items);
    foreach (items[i]) expect_status(items[i], ST_OK, "cancel killed: submit");
    read_expect(RegQueueLevel, {18'd0, 6'(Count + 1), 2'd0, 6'(Count + 1)},
                "cancel killed: QUEUE_LEVEL0 before the reset");

    // A one-cycle reset of the victim: in reset in p + 1, a request in p + 2
    // is handled. The sweep removes one killed job a cycle from p + 2, so
    // the last one is still queued when the cancel executes in p + 6.
    p = env.cycle + 4;
    env.resets.add(RESET_SOURCE, Victim, p, 1);
    late_cancel = cancel(Victim, killed[Count-1].rsp.handle);
    send_at(late_cancel, p + 2);
    wait_item(late_cancel);
    taken_at(late_cancel, p + 2, "cancel killed: cancel");
    expect_status(late_cancel, ST_NOT_QUEUED, "cancel killed: cancel of a killed job");

    // The kill ends every victim job silently; the head goes on
    env.wait_cycles(2 * Count);
    read(RegQueueLevel, level);
    check(level == {18'd0, 6'd1, 2'd0, 6'd1}, $sformatf(
          "cancel killed: QUEUE_LEVEL0 reads 0x%08h after the sweep", level));
    control = cancel(Victim, killed[0].rsp.handle);
    request(control);
    expect_status(control, ST_BAD_HANDLE, "cancel killed: cancel after the killed job left");
    wait_end(head.job);
    expect_end(head.job, ST_OK, "cancel killed: head of the other source");
    foreach (killed[i]) check(!killed[i].job.ended, "cancel killed: killed job sent a message");
    drain();
  endtask

endclass

// ============================================================================
// Lateness and drop lateness saturated at 65,535
// ============================================================================
// The started job waits past the 17-bit wait count's top as well.
class test_dsp_late_saturation extends sau_dsp_test;

  localparam longint LateMax = 65_535;
  localparam longint Waited = 131_100;

  function new(sau_dsp_env env);
    super.new(env);
  endfunction

  task body();
    sau_dsp_item        late;
    sau_dsp_item        dropped;
    longint             late_due;
    logic        [31:0] info;
    logic        [31:0] value;

    // Accelerator 1 stays in reset, so its job is never offered and drops
    // after the longest grace
    write(RegGrace + 12'h4, 32'(LateMax));
    set_ready(0, READY_LOW);
    env.resets.add(RESET_ACC, 1, env.cycle + 3, 66_000);
    wait_frame_room(200);
    late    = submit(1, 0, key_ahead(env.cycle + 2, 40));
    dropped = submit(2, 1, key_ahead(env.cycle + 2, 41), 1);
    send(late);
    send(dropped);
    wait_items('{late, dropped});
    expect_status(late, ST_OK, "late saturation: submit");
    expect_status(dropped, ST_OK, "late saturation: drop-late submit");
    late_due = due_cycle(late.job.key, late.take_cycle + 2);

    // Drop in d + GRACE + 2, drop lateness d + GRACE + 1 saturated
    wait_end(dropped.job, 70_000);
    expect_end(dropped.job, ST_DROPPED, "late saturation: drop after the longest grace");
    read_expect(RegEventLevel, 1, "late saturation: EVENT_LEVEL after the drop");
    read(RegEventInfo, info);
    check(info[2:0] == EVT_DROP && info[5:4] == 2'd1, $sformatf(
          "late saturation: EVENT_INFO 0x%08h after the drop", info));
    read_expect(RegEventData, 32'(LateMax), "late saturation: drop lateness");

    // Start after the wait count's top
    env.wait_until(late_due + Waited);
    set_ready(0, READY_HIGH);
    wait_end(late.job, 500);
    expect_end(late.job, ST_OK, "late saturation: late job");
    check(late.job.start_cycle - (late_due + 2) > LateMax, $sformatf(
          "late saturation: started %0d cycles after its due cycle", late.job.start_cycle - late_due
          ));
    check(late.job.lateness == LateW'(LateMax), $sformatf(
          "late saturation: end message lateness %0d", late.job.lateness));
    read(RegEventInfo, info);
    check(info[2:0] == EVT_LATE_START && info[5:4] == 2'd0, $sformatf(
          "late saturation: EVENT_INFO 0x%08h after the start", info));
    read_expect(RegEventData, 32'(LateMax), "late saturation: start lateness");
    read(RegLate, value);
    check(value == 1, $sformatf("late saturation: LATE0 reads %0d", value));
    read(RegDropped + CounterStride, value);
    check(value == 1, $sformatf("late saturation: DROPPED1 reads %0d", value));
    drain();
  endtask

endclass

// ============================================================================
// Test selection
// ============================================================================
function automatic sau_dsp_test create_cover_test(string name, sau_dsp_env env);
  case (name)
    "dsp_cancel_killed": begin
      test_dsp_cancel_killed t = new(env);
      return t;
    end
    "dsp_late_saturation": begin
      test_dsp_late_saturation t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
