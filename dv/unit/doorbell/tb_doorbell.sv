// ============================================================================
// tb_doorbell.sv
// Unit testbench for the time base and doorbells
// ============================================================================
module tb_doorbell #(
  parameter int unsigned Cores     = 16,
  parameter int unsigned Doorbells = 32
);
  import sau_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  function automatic sau_cfg_t make_cfg();
    sau_cfg_t cfg;
    cfg                    = SauClusterCfg;
    cfg.num_cores          = Cores;
    cfg.doorbells_per_core = Doorbells;
    return cfg;
  endfunction

  localparam sau_cfg_t Cfg = make_cfg();

  localparam int unsigned NumReq = Cfg.num_req;
  localparam int unsigned NumCores = Cfg.num_cores;
  localparam int unsigned NumDoorbells = Cfg.doorbells_per_core;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned MaxReports = 20;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [FrameW-1:0] frame_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                       clk;
  logic                       rst_n;
  logic                       frame_pulse;
  sau_db_op_t                 db_op;
  logic        [  NumReq-1:0] in_reset;
  time_t                      time_now;
  logic                       reload;
  frame_t                     old_frame;
  sau_result_t                db_rsp;
  logic        [NumCores-1:0] irq;

  sau_timebase #(
    .Cfg(Cfg)
  ) u_timebase (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .frame_pulse_i(frame_pulse),
    .time_o       (time_now),
    .reload_o     (reload),
    .old_frame_o  (old_frame)
  );

  sau_doorbell #(
    .Cfg(Cfg)
  ) u_doorbell (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .db_op_i    (db_op),
    .time_i     (time_now),
    .reload_i   (reload),
    .old_frame_i(old_frame),
    .in_reset_i (in_reset),
    .db_rsp_o   (db_rsp),
    .irq_o      (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // The model applies the firing rules directly: a doorbell fires when it is armed
  // and the time base equals its compare value, when the reload cycle finds
  // its compare frame equal to the old frame, when it is rung, or when an
  // arm names a time at or before the time base.
  time_t       m_time;
  bit          m_reload;
  frame_t      m_old_frame;
  bit          m_pending   [    NumCores] [NumDoorbells];
  bit          m_armed     [    NumCores] [NumDoorbells];
  time_t       m_compare   [    NumCores] [NumDoorbells];
  bit          m_enable    [    NumCores] [NumDoorbells];
  bit          m_irq_next  [    NumCores];
  sau_db_op_t  m_exec;
  sau_result_t m_rsp;
  bit          m_fired     [    NumCores] [NumDoorbells];

  // Delivery ledger: causes fired and not yet claimed, and arms still live
  int unsigned owed        [    NumCores] [NumDoorbells];
  bit          live_arm    [    NumCores] [NumDoorbells];
  bit          claim_due;
  int unsigned claim_core;
  bit          claim_owed  [NumDoorbells];
  int unsigned deliveries;
  int unsigned causes;

  function automatic frame_t frame_of(time_t t);
    return t[TimeW-1:CycleW];
  endfunction

  function automatic void model_reset();
    m_time      = '0;
    m_reload    = 1'b0;
    m_old_frame = '0;
    m_exec      = '0;
    m_rsp       = '0;
    claim_due   = 1'b0;
    for (int k = 0; k < NumCores; k++) begin
      m_irq_next[k] = 1'b0;
      for (int d = 0; d < NumDoorbells; d++) begin
        m_pending[k][d] = 1'b0;
        m_armed[k][d]   = 1'b0;
        m_enable[k][d]  = 1'b0;
        owed[k][d]      = 0;
        live_arm[k][d]  = 1'b0;
      end
    end
  endfunction

  // One cycle of the model, from the inputs of the cycle to the state at
  // its end.
  function automatic void model_step(bit pulse, sau_db_op_t accepted, logic [NumReq-1:0] resets);
    bit          killed;
    bit          refused;
    bit          run;
    bit          at_once;
    int unsigned k;
    int unsigned d;
    sau_result_t rsp;
    bit          pending_start[NumCores][NumDoorbells];

    // Firings by time
    for (int c = 0; c < NumCores; c++) begin
      for (int i = 0; i < NumDoorbells; i++) begin
        m_fired[c][i] = m_armed[c][i] &&
            (m_compare[c][i] == m_time || (m_reload && frame_of(m_compare[c][i]) == m_old_frame));
        pending_start[c][i] = m_pending[c][i];
      end
    end

    // Operation in its execute cycle
    killed  = m_exec.valid && resets[m_exec.req_id];
    refused = m_exec.valid && !killed && m_exec.op != OP_TIME_READ && resets[int'(m_exec.core)];
    run     = m_exec.valid && !killed && !refused;
    k       = int'(m_exec.core);
    d       = int'(m_exec.index);
    at_once = m_exec.data <= m_time;

    if (run && m_exec.op == OP_DB_RING) begin
      m_fired[k][d] = 1'b1;
    end
    if (run && m_exec.op == OP_DB_ARM && at_once) begin
      m_fired[k][d] = 1'b1;
    end

    rsp            = '0;
    rsp.valid      = m_exec.valid && !killed;
    rsp.req_id     = m_exec.req_id;
    rsp.rsp.status = refused ? ST_IN_RESET : ST_OK;
    if (run) begin
      case (m_exec.op)
        OP_DB_DISARM: rsp.rsp.data[0] = m_armed[k][d] && !m_fired[k][d];
        OP_DB_CLAIM: begin
          for (int i = 0; i < NumDoorbells; i++) rsp.rsp.data[i] = m_pending[k][i];
        end
        OP_DB_ENABLE: begin
          for (int i = 0; i < NumDoorbells; i++) rsp.rsp.data[i] = m_enable[k][i];
        end
        OP_TIME_READ: rsp.rsp.data = m_time;
        default:      ;
      endcase
    end

    // Ledger
    if (run && m_exec.op == OP_DB_CLAIM) begin
      claim_due  = 1'b1;
      claim_core = k;
      for (int i = 0; i < NumDoorbells; i++) begin
        claim_owed[i] = owed[k][i] != 0;
        owed[k][i]    = 0;
      end
    end
    for (int c = 0; c < NumCores; c++) begin
      for (int i = 0; i < NumDoorbells; i++) begin
        if (m_fired[c][i]) begin
          owed[c][i]++;
          causes++;
          if (m_armed[c][i]) begin
            live_arm[c][i] = 1'b0;
          end
        end
      end
    end
    if (run && m_exec.op == OP_DB_DISARM) begin
      live_arm[k][d] = 1'b0;
    end
    if (run && m_exec.op == OP_DB_ARM) begin
      live_arm[k][d] = !at_once;
    end

    // Interrupt register loads from the state at the start of the cycle
    for (int c = 0; c < NumCores; c++) begin
      m_irq_next[c] = 1'b0;
      for (int i = 0; i < NumDoorbells; i++) begin
        m_irq_next[c] |= pending_start[c][i] && m_enable[c][i];
      end
      m_irq_next[c] &= !resets[c];
    end

    // State at the end of the cycle
    for (int c = 0; c < NumCores; c++) begin
      for (int i = 0; i < NumDoorbells; i++) begin
        if (m_fired[c][i]) begin
          m_armed[c][i] = 1'b0;
        end
      end
    end
    if (run) begin
      case (m_exec.op)
        OP_DB_ARM: begin
          m_compare[k][d] = m_exec.data;
          m_armed[k][d]   = !at_once;
        end
        OP_DB_DISARM: m_armed[k][d] = 1'b0;
        OP_DB_CLAIM: begin
          for (int i = 0; i < NumDoorbells; i++) m_pending[k][i] = 1'b0;
        end
        OP_DB_ENABLE: begin
          for (int i = 0; i < NumDoorbells; i++) m_enable[k][i] = m_exec.data[i];
        end
        default:      ;
      endcase
    end
    for (int c = 0; c < NumCores; c++) begin
      for (int i = 0; i < NumDoorbells; i++) begin
        if (m_fired[c][i]) begin
          m_pending[c][i] = 1'b1;
        end
        if (resets[c]) begin
          m_pending[c][i] = 1'b0;
          m_armed[c][i]   = 1'b0;
          m_enable[c][i]  = 1'b0;
          owed[c][i]      = 0;
          live_arm[c][i]  = 1'b0;
        end
      end
    end

    // Time base
    m_reload    = pulse;
    m_old_frame = frame_of(m_time);
    if (pulse) begin
      m_time = {frame_of(m_time) + 1'b1, CycleW'(0)};
    end else begin
      m_time = m_time + 1'b1;
    end

    m_rsp  = rsp;
    m_exec = accepted;
  endfunction

  // ==========================================================================
  // Cycle engine
  // ==========================================================================
  bit                      drive_pulse;
  sau_db_op_t              drive_op;
  logic       [NumReq-1:0] drive_resets;

  function automatic void compare_outputs();
    bit ok;

    check(time_now == m_time, $sformatf("time base %0h, expected %0h", time_now, m_time));
    check(reload == m_reload, "reload marker");
    if (m_reload) begin
      check(old_frame == m_old_frame, "old frame");
    end

    ok = 1'b1;
    for (int c = 0; c < NumCores; c++) begin
      if (irq[c] !== (m_irq_next[c] && !in_reset[c])) begin
        ok = 1'b0;
        if (failed < MaxReports) begin
          $display("  core %0d irq %b, expected %b", c, irq[c], m_irq_next[c] && !in_reset[c]);
        end
      end
    end
    check(ok, "interrupt lines");

    check(db_rsp.valid === m_rsp.valid, "response valid");
    if (m_rsp.valid) begin
      check(
          db_rsp.req_id == m_rsp.req_id && db_rsp.rsp.status == m_rsp.rsp.status &&
            db_rsp.rsp.data == m_rsp.rsp.data,
          $sformatf(
          "response %0h/%0h, expected %0h/%0h",
          db_rsp.rsp.status,
          db_rsp.rsp.data,
          m_rsp.rsp.status,
          m_rsp.rsp.data
          ));
    end

    // Delivery ledger against the claim data of the design
    if (claim_due) begin
      claim_due = 1'b0;
      for (int i = 0; i < NumDoorbells; i++) begin
        if (db_rsp.rsp.data[i] && !claim_owed[i]) begin
          check(1'b0, $sformatf("core %0d doorbell %0d delivered with nothing fired", claim_core, i
                ));
        end else if (!db_rsp.rsp.data[i] && claim_owed[i]) begin
          check(1'b0, $sformatf("core %0d doorbell %0d fired and not delivered", claim_core, i));
        end else if (db_rsp.rsp.data[i]) begin
          deliveries++;
        end
      end
    end
  endfunction

  // The model runs in one process, so it is elaborated once and not at
  // every call of tick().
  event cycle_done;
  bit   running;

  always @(negedge clk) begin
    if (running) begin
      frame_pulse = drive_pulse;
      db_op       = drive_op;
      in_reset    = drive_resets;
      #1;
      compare_outputs();
      model_step(drive_pulse, drive_op, drive_resets);
      drive_pulse = 1'b0;
      drive_op    = '0;
      @(posedge clk);
      #1;
      cycle++;
      ->cycle_done;
    end
  end

  // Runs the current cycle with the drive values and returns in the next
  task automatic tick();
    @(cycle_done);
  endtask

  task automatic idle(int unsigned n);
    repeat (n) tick();
  endtask

  function automatic sau_db_op_t make_op(sau_op_e op, int unsigned core, int unsigned index,
                                         time_t data, int unsigned requester = 0);
    sau_db_op_t result;
    result        = '0;
    result.valid  = 1'b1;
    result.req_id = ReqIdW'(requester);
    result.op     = op;
    result.core   = CoreIdW'(core);
    result.index  = DbIdW'(index);
    result.data   = data;
    return result;
  endfunction

  // Accepts the operation in this cycle and returns after its response cycle
  task automatic run_op(sau_op_e op, int unsigned core, int unsigned index, time_t data,
                        output sau_result_t rsp, input int unsigned requester = 0);
    drive_op = make_op(op, core, index, data, requester);
    tick();
    tick();
    #0;
    rsp = db_rsp;
    tick();
  endtask

  // Accepts an operation so that it executes in the next cycle
  task automatic issue(sau_op_e op, int unsigned core, int unsigned index, time_t data,
                       int unsigned requester = 0);
    drive_op = make_op(op, core, index, data, requester);
  endtask

  task automatic block_reset();
    rst_n        = 1'b0;
    frame_pulse  = 1'b0;
    db_op        = '0;
    in_reset     = '1;
    drive_pulse  = 1'b0;
    drive_op     = '0;
    drive_resets = '1;
    model_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n   = 1'b1;
    running = 1'b1;
    // Every requester is in reset in the first cycle after the block reset
    tick();
    drive_resets = '0;
  endtask

  // Waits until the time base will read the given value in the next cycle
  task automatic run_until(time_t target);
    while (m_time + 1'b1 < target) tick();
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================
  sau_result_t rsp;

  // The interrupt must be low in c+1 and high in c+2 for a firing in c
  task automatic check_irq_window(int unsigned core, int unsigned fire_cycle, string what);
    while (cycle < fire_cycle + 1) tick();
    check(irq[core] == 1'b0, {what, ": interrupt in c+1"});
    tick();
    check(irq[core] == 1'b1, {what, ": interrupt missing in c+2"});
  endtask

  task automatic clear_core(int unsigned core);
    run_op(OP_DB_CLAIM, core, 0, '0, rsp);
    run_op(OP_DB_ENABLE, core, 0, '0, rsp);
    for (int i = 0; i < NumDoorbells; i++) begin
      issue(OP_DB_DISARM, core, i, '0);
      tick();
    end
    idle(3);
    run_op(OP_DB_CLAIM, core, 0, '0, rsp);
  endtask

  task automatic test_ring();
    int unsigned x;

    run_op(OP_DB_ENABLE, 2, 0, 64'h20, rsp);
    check(rsp.rsp.data == '0, "ring: previous enable mask");
    issue(OP_DB_RING, 2, 5, '0, 7);
    tick();
    x = cycle;
    check_irq_window(2, x, "ring");
    idle(2);
    check(irq[2] == 1'b1, "ring: interrupt stays high while pending");
    issue(OP_DB_CLAIM, 2, 0, '0);
    tick();
    x = cycle;
    tick();
    check(db_rsp.valid && db_rsp.rsp.data == 64'h20, "ring: claim returns the rung doorbell");
    tick();
    check(irq[2] == 1'b0, "ring: interrupt low two cycles after the claim");
    run_op(OP_DB_CLAIM, 2, 0, '0, rsp);
    check(rsp.rsp.data == '0, "ring: second claim finds nothing");
    clear_core(2);
  endtask

  task automatic test_arm_future();
    time_t target;

    run_op(OP_DB_ENABLE, 1, 0, '1, rsp);
    target = m_time + 40;
    run_op(OP_DB_ARM, 1, 3, target, rsp);
    check(rsp.rsp.status == ST_OK, "arm future: status");
    run_until(target);
    tick();
    check(time_now == target, "arm future: fire cycle reached");
    check_irq_window(1, cycle, "arm future");
    run_op(OP_DB_CLAIM, 1, 0, '0, rsp);
    check(rsp.rsp.data == 64'h8, "arm future: claim");
    clear_core(1);
  endtask

  task automatic test_arm_reload_value();
    frame_t      frame;
    int unsigned reload_cycle;

    run_op(OP_DB_ENABLE, 3, 0, '1, rsp);
    frame = frame_of(m_time);
    run_op(OP_DB_ARM, 3, 9, {frame + 1'b1, CycleW'(0)}, rsp);
    idle(10);
    drive_pulse = 1'b1;
    tick();
    reload_cycle = cycle;
    check(time_now == {frame + 1'b1, CycleW'(0)}, "reload value: time base reloaded");
    check_irq_window(3, reload_cycle, "reload value");
    run_op(OP_DB_CLAIM, 3, 0, '0, rsp);
    check(rsp.rsp.data == 64'h200, "reload value: claim");
    clear_core(3);
  endtask

  task automatic test_arm_past();
    int unsigned x;

    run_op(OP_DB_ENABLE, 0, 0, 64'h3, rsp);
    idle(5);
    issue(OP_DB_ARM, 0, 0, m_time - 3);
    tick();
    x = cycle;
    check_irq_window(0, x, "arm past");
    run_op(OP_DB_CLAIM, 0, 0, '0, rsp);
    check(rsp.rsp.data == 64'h1, "arm past: claim");

    // An arm equal to the time base of its execute cycle also fires at once,
    // so a claim executing one cycle later finds it pending.
    issue(OP_DB_ARM, 0, 1, m_time + 1);
    tick();
    issue(OP_DB_CLAIM, 0, 0, '0);
    tick();
    check(db_rsp.valid && db_rsp.rsp.status == ST_OK, "arm now: status");
    tick();
    check(db_rsp.valid && db_rsp.rsp.data == 64'h2, "arm now: fired in its execute cycle");
    clear_core(0);
  endtask

  task automatic test_skipped();
    frame_t frame;

    run_op(OP_DB_ENABLE, 4, 0, '1, rsp);
    frame = frame_of(m_time);
    run_op(OP_DB_ARM, 4, 2, {frame, CycleW'(3_000_000)}, rsp);
    run_op(OP_DB_ARM, 4, 4, {frame + 1'b1, CycleW'(2)}, rsp);
    idle(7);

    // Pulse in p, claim executing in p + 2 sees only the reload firing
    drive_pulse = 1'b1;
    tick();
    check(irq[4] == 1'b0, "skipped by pulse: no interrupt in the reload cycle");
    issue(OP_DB_CLAIM, 4, 0, '0);
    tick();
    check(irq[4] == 1'b0, "skipped by pulse: no interrupt in c+1");
    tick();
    check(irq[4] == 1'b1, "skipped by pulse: interrupt in c+2");
    check(db_rsp.valid && db_rsp.rsp.data == 64'h4,
          "skipped by pulse: old frame fired at the reload");
    idle(3);
    run_op(OP_DB_CLAIM, 4, 0, '0, rsp);
    check(rsp.rsp.data == 64'h10, "skipped by pulse: next frame fired by equality");

    // Arm executing in the pulse cycle, old frame
    frame = frame_of(m_time);
    issue(OP_DB_ARM, 4, 6, {frame, m_time[CycleW-1:0] + CycleW'(500)});
    tick();
    drive_pulse = 1'b1;
    tick();
    issue(OP_DB_CLAIM, 4, 0, '0);
    tick();
    tick();
    check(db_rsp.valid && db_rsp.rsp.data == 64'h40,
          "arm in the pulse cycle: fired by the reload rule");

    // Arm executing in the pulse cycle, first cycle of the next frame
    idle(5);
    frame = frame_of(m_time);
    issue(OP_DB_ARM, 4, 7, {frame + 1'b1, CycleW'(0)});
    tick();
    drive_pulse = 1'b1;
    tick();
    issue(OP_DB_CLAIM, 4, 0, '0);
    tick();
    tick();
    check(db_rsp.valid && db_rsp.rsp.data == 64'h80, "arm in the pulse cycle: fired by equality");

    // Arm executing in the reload cycle for a later cycle of the old frame
    idle(5);
    frame       = frame_of(m_time);
    drive_pulse = 1'b1;
    issue(OP_DB_ARM, 4, 8, {frame, m_time[CycleW-1:0] + CycleW'(100)});
    tick();
    issue(OP_DB_CLAIM, 4, 0, '0);
    tick();
    tick();
    check(db_rsp.valid && db_rsp.rsp.data == 64'h100, "arm in the reload cycle: fired at once");
    clear_core(4);
  endtask

  task automatic test_disarm_race();
    time_t       target;
    int unsigned x;

    run_op(OP_DB_ENABLE, 5, 0, '1, rsp);
    target = m_time + 30;
    run_op(OP_DB_ARM, 5, 1, target, rsp);
    run_op(OP_DB_ARM, 5, 2, target, rsp);

    // Disarm of doorbell 2 one cycle before, of doorbell 1 in the firing cycle
    run_until(target - 1);
    issue(OP_DB_DISARM, 5, 2, '0);
    tick();
    issue(OP_DB_DISARM, 5, 1, '0);
    tick();
    x = cycle;
    check(time_now == target, "disarm race: execute cycle is the firing cycle");
    check(db_rsp.valid && db_rsp.rsp.data == 64'h1, "disarm race: early disarm finds the arm");
    tick();
    check(db_rsp.valid && db_rsp.rsp.data == 64'h0,
          "disarm race: disarm in the firing cycle finds it fired");
    check(irq[5] == 1'b0, "disarm race: no interrupt in c+1");
    tick();
    check(irq[5] == 1'b1, "disarm race: firing delivered in c+2");
    run_op(OP_DB_CLAIM, 5, 0, '0, rsp);
    check(rsp.rsp.data == 64'h2, "disarm race: claim holds the fired doorbell only");
    clear_core(5);
  endtask

  task automatic test_claim_race();
    time_t target;

    run_op(OP_DB_ENABLE, 6, 0, '1, rsp);
    run_op(OP_DB_RING, 6, 0, '0, rsp);
    target = m_time + 20;
    run_op(OP_DB_ARM, 6, 1, target, rsp);
    run_op(OP_DB_ARM, 6, 0, target, rsp);
    run_until(target);
    issue(OP_DB_CLAIM, 6, 0, '0);
    tick();
    check(time_now == target, "claim race: claim executes in the firing cycle");
    tick();
    check(db_rsp.valid && db_rsp.rsp.data == 64'h1,
          "claim race: claim returns the earlier pending state");
    tick();
    check(irq[6] == 1'b1, "claim race: new firings keep the interrupt");
    run_op(OP_DB_CLAIM, 6, 0, '0, rsp);
    check(rsp.rsp.data == 64'h3, "claim race: new firings left pending");
    clear_core(6);
  endtask

  task automatic test_enable();
    int unsigned x;

    run_op(OP_DB_RING, 7, 3, '0, rsp);
    idle(3);
    check(irq[7] == 1'b0, "enable: no interrupt while masked");
    issue(OP_DB_ENABLE, 7, 0, 64'h8);
    tick();
    x = cycle;
    check_irq_window(7, x, "enable");
    run_op(OP_DB_ENABLE, 7, 0, 64'h0, rsp);
    check(rsp.rsp.data == 64'h8, "enable: previous mask returned");
    tick();
    check(irq[7] == 1'b0, "enable: interrupt drops with the mask");
    clear_core(7);
  endtask

  task automatic test_time_read();
    time_t seen;

    issue(OP_TIME_READ, 0, 0, '0, 19);
    tick();
    seen = time_now;
    tick();
    check(db_rsp.valid && db_rsp.req_id == 19 && db_rsp.rsp.data == seen,
          "time read: time base of the execute cycle");
  endtask

  task automatic test_core_reset();
    time_t target;

    run_op(OP_DB_ENABLE, 1, 0, '1, rsp);
    target = m_time + 30;
    run_op(OP_DB_ARM, 1, 0, target, rsp);
    run_op(OP_DB_ARM, 1, 1, target + 200, rsp);
    run_op(OP_DB_RING, 1, 2, '0, rsp);
    tick();
    check(irq[1] == 1'b1, "core reset: interrupt before the reset");

    drive_resets[1] = 1'b1;
    tick();
    check(irq[1] == 1'b0, "core reset: interrupt low in reset");
    issue(OP_DB_RING, 1, 5, '0, 3);
    tick();
    tick();
    check(db_rsp.valid && db_rsp.rsp.status == ST_IN_RESET, "core reset: operation refused");
    drive_resets[1] = 1'b0;
    idle(2);
    check(irq[1] == 1'b0, "core reset: interrupt stays low after the reset");
    run_until(target + 1);
    idle(3);
    check(irq[1] == 1'b0, "core reset: armed doorbell no longer fires");
    run_op(OP_DB_ENABLE, 1, 0, '1, rsp);
    check(rsp.rsp.data == '0, "core reset: enable mask cleared");
    run_op(OP_DB_CLAIM, 1, 0, '0, rsp);
    check(rsp.rsp.data == '0, "core reset: pending bits cleared");

    // A request of a requester in reset in its execute cycle is killed
    issue(OP_DB_RING, 1, 4, '0, 12);
    drive_resets[12] = 1'b0;
    tick();
    drive_resets[12] = 1'b1;
    tick();
    drive_resets[12] = 1'b0;
    check(db_rsp.valid == 1'b0, "requester reset: killed request has no response");
    tick();
    run_op(OP_DB_CLAIM, 1, 0, '0, rsp);
    check(rsp.rsp.data == '0, "requester reset: killed ring had no effect");
    clear_core(1);
  endtask

  // ==========================================================================
  // Random test
  // ==========================================================================
  function automatic time_t random_time();
    time_t       now;
    frame_t      frame;
    int unsigned pick;

    now   = m_time;
    frame = frame_of(now);
    pick  = $urandom_range(9);
    case (pick)
      0, 1, 2: return now + time_t'($urandom_range(1, 300));
      3:       return now + time_t'($urandom_range(1, 4));
      4:       return now - time_t'($urandom_range(0, 50));
      5:       return {frame, CycleW'($urandom_range(0, 2000))};
      6:       return {frame + 1'b1, CycleW'($urandom_range(0, 3))};
      7:       return {frame + 1'b1, CycleW'($urandom_range(0, 400))};
      8:       return (frame == '0) ? now - 1 : {frame - 1'b1, CycleW'($urandom())};
      default: return now + 1;
    endcase
  endfunction

  task automatic test_random();
    int unsigned next_pulse;
    int unsigned pick;
    int unsigned core;
    int unsigned reset_left [NumReq];

    for (int r = 0; r < NumReq; r++) reset_left[r] = 0;
    for (int c = 0; c < NumCores; c++) begin
      issue(OP_DB_ENABLE, c, 0, time_t'($urandom()));
      tick();
    end

    next_pulse = cycle + $urandom_range(20, 400);
    repeat (RandomCycles) begin
      if (cycle >= next_pulse) begin
        drive_pulse = 1'b1;
        next_pulse  = cycle + $urandom_range(1, 400);
      end

      for (int r = 0; r < NumReq; r++) begin
        if (reset_left[r] != 0) begin
          reset_left[r]--;
        end else if ($urandom_range(3999) == 0) begin
          reset_left[r] = $urandom_range(1, 4);
        end
        drive_resets[r] = reset_left[r] != 0;
      end

      if ($urandom_range(9) < 7) begin
        pick = $urandom_range(99);
        core = $urandom_range(NumCores - 1);
        if (pick < 35) begin
          issue(OP_DB_ARM, core, $urandom_range(NumDoorbells - 1), random_time(), $urandom_range(
                NumReq - 1));
        end else if (pick < 45) begin
          issue(OP_DB_RING, core, $urandom_range(NumDoorbells - 1), '0, $urandom_range(NumReq - 1));
        end else if (pick < 55) begin
          issue(OP_DB_DISARM, core, $urandom_range(NumDoorbells - 1), '0, $urandom_range(NumReq - 1
                ));
        end else if (pick < 85) begin
          issue(OP_DB_CLAIM, core, $urandom_range(NumDoorbells - 1), '0, $urandom_range(NumReq - 1
                ));
        end else if (pick < 93) begin
          issue(OP_DB_ENABLE, core, 0, time_t'({$urandom(), $urandom()}), $urandom_range(NumReq - 1
                ));
        end else begin
          issue(OP_TIME_READ, $urandom_range(15), $urandom_range(31), time_t'($urandom()),
                $urandom_range(NumReq - 1));
        end
      end
      tick();
    end
    drive_resets = '0;

    // Drain: two reloads fire every arm of the present and past frames, and
    // the following cycles reach the early cycles of the next frame.
    idle(4);
    drive_pulse = 1'b1;
    tick();
    idle(10);
    drive_pulse = 1'b1;
    tick();
    idle(500);
    for (int c = 0; c < NumCores; c++) begin
      issue(OP_DB_CLAIM, c, 0, '0);
      tick();
    end
    idle(4);

    for (int c = 0; c < NumCores; c++) begin
      for (int i = 0; i < NumDoorbells; i++) begin
        if (owed[c][i] != 0 || live_arm[c][i]) begin
          check(1'b0, $sformatf("core %0d doorbell %0d never delivered", c, i));
        end
      end
    end
    check(deliveries > 1000, $sformatf("random: only %0d deliveries", deliveries));
    $display("random: %0d firings, %0d deliveries", causes, deliveries);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    passed     = 0;
    failed     = 0;
    cycle      = 0;
    deliveries = 0;
    causes     = 0;
    rst_n      = 1'b0;
    running    = 1'b0;
    @(negedge clk);

    block_reset();
    idle(5);
    test_ring();
    test_arm_future();
    test_arm_reload_value();
    test_arm_past();
    test_skipped();
    test_disarm_race();
    test_claim_race();
    test_enable();
    test_time_read();
    test_core_reset();
    test_random();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "doorbell unit test failed");
    end
    $finish;
  end

endmodule
