// ============================================================================
// sau_l2_tests_race.svh
// Shared L2 round-robin and port reset race
// ============================================================================

// ============================================================================
// Round-robin winner reset in its grant cycle
// ============================================================================
// The port reset reaches the arbiter late in the cycle. When the port above
// the pointer is reset as its request becomes eligible, the port below the
// pointer must take the grant as runner-up, never the idle port 0.
class l2_test_rr_reset_race extends l2_test;

  // Lower, pointer and upper ports of each trial
  localparam int unsigned Trials = 5;
  localparam int unsigned Lower[Trials] = '{1, 1, 2, 3, 4};
  localparam int unsigned Pointer[Trials] = '{5, 5, 6, 8, 10};
  localparam int unsigned Upper[Trials] = '{7, 12, 9, 15, 18};

  int unsigned line_count = 1;

  function new(l2_env env);
    super.new(env);
  endfunction

  function line_t next_line(int unsigned bank);
    return line_at(bank, 40 + line_count % 8, line_count++);
  endfunction

  task trial(int unsigned bank, int unsigned lower, int unsigned pointer, int unsigned upper, int offset,
             inout int unsigned lost);
    line_t  resident[3];
    l2_item setter;
    l2_item below;
    l2_item above;
    longint send_cycle;
    longint reset_plan;
    longint reset_cycle;
    foreach (resident[i]) resident[i] = next_line(bank);
    warm('{resident[0], resident[1], resident[2]});
    quiesce();

    // Pointer past the middle port
    setter = send(pointer, L2_READ, line_address(resident[0]), 0, '1);
    wait_item(setter);
    expect_status(setter, L2_ST_OK, "pointer setter");
    env.wait_cycles(2);

    // Both handed over in one cycle, the upper port reset around it
    send_cycle  = sh.cycle + 1;
    reset_plan  = send_cycle + 1 + offset;
    reset_cycle = reset_plan + 2;
    while (sh.cycle < send_cycle || sh.cycle < reset_plan) begin
      @(env.cycle_done);
      if (sh.cycle == reset_plan) begin
        env.port_reset_left[upper] = 1 + (offset + 2) % 2;
        env.port_resets++;
      end
      if (sh.cycle == send_cycle) begin
        below = (offset + 2) % 2 ? send(lower, L2_WRITE, line_address(resident[1]), 0, '1, random_data()) :
                                   send(lower, L2_READ, line_address(resident[1]), 0, '1);
        above = send(upper, L2_READ, line_address(resident[2]), 0, '1);
      end
    end

    // The lower port waits at most one grant behind the upper one
    wait_item(below, 400);
    expect_status(below, L2_ST_OK, $sformatf("port %0d beside port %0d reset in cycle %0d", lower, upper,
                                             reset_cycle));
    if (below.answered)
      check(below.first_visible - below.hs <= HitLatency + 1,
            $sformatf("%s from port %0d answered %0d cycles after its handshake, port %0d reset in cycle %0d",
                      op_name(below.op), lower, below.first_visible - below.hs, upper, reset_cycle));
    if (!above.discarded) wait_item(above, 400);
    if (above.hs >= 0 && above.discarded && !above.answered) lost++;
    quiesce();
  endtask

  // Some offset of every pair must catch the upper request in the queue
  task body();
    for (int unsigned t = 0; t < Trials; t++) begin
      int unsigned lost = 0;
      for (int offset = -2; offset <= 2; offset++)
        trial((t + offset + 2) % NumBanks, Lower[t], Pointer[t], Upper[t], offset, lost);
      $display("ports %0d, %0d and %0d: %0d upper requests lost to the reset", Lower[t], Pointer[t], Upper[t],
               lost);
      check(lost > 0, $sformatf("port %0d never reset with its request queued beside port %0d", Upper[t],
                                Lower[t]));
    end
  endtask

endclass
