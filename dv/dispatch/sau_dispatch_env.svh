// ============================================================================
// sau_dispatch_env.svh
// Job dispatcher testbench environment and cycle loop
// ============================================================================
class sau_dsp_env;

  virtual sau_dispatch_if              vif;

  sau_dsp_shared                       sh;
  sau_dsp_knobs                        knobs;
  sau_dsp_scoreboard                   sb;
  sau_dsp_time                         tm;
  sau_dsp_source                       sources      [NumSrc];
  sau_dsp_master                       master;
  sau_dsp_acc                          accs         [NumAcc];
  sau_dsp_apb                          apb;
  sau_dsp_rsp_ready                    rsp_ready;
  sau_dsp_resets                       resets;
  sau_dsp_coverage                     cov;

  longint                              cycle                  = NoCycle;
  longint                              max_cycles             = 200000;
  longint unsigned                     start_frame;
  int unsigned                         initial_reset          = 3;
  bit                                  finished;
  bit                                  trace;
  event                                cycle_done;

  // Inputs and reset state of the last sampled cycle
  dispatch_in_t                        last_in;
  dispatch_out_t                       last_out;
  bit                                  last_rst_n;
  logic                   [NumSrc-1:0] src_reset;
  logic                   [NumAcc-1:0] acc_reset;

  // Channel transfers for the tests
  logic                   [NumAcc-1:0] valid_log    [     $];
  bit                                  irq_log      [     $];
  bit                                  ready_log    [     $];
  longint                              rsp_log      [     $];
  longint                              end_log      [     $];
  sau_dispatch_rsp_t                   end_msgs     [     $];
  longint unsigned                     rsp_stalls;

  function new(virtual sau_dispatch_if vif);
    this.vif  = vif;
    sh        = new();
    knobs     = sh.knobs;
    tm        = sh.tm;
    sb        = new();
    sh.sb     = sb;
    master    = new(sh);
    apb       = new(sh);
    rsp_ready = new(sh);
    resets    = new(sh);
    for (int s = 0; s < NumSrc; s++) begin
      sources[s]        = new(s, sh);
      master.sources[s] = sources[s];
    end
    for (int a = 0; a < NumAcc; a++) accs[a] = new(a, sh);
    cov = new(this);
    last_in.src_rst_n = '1;
    last_in.acc_rst_n = '1;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    trace = $test$plusargs("TRACE");
  endfunction

  // ==========================================================================
  // Start and cycle loop
  // ==========================================================================
  // The block reset falls one time unit after start, so that the
  // asynchronous reset sees an edge in two-state simulation too.
  task start();
    vif.rst_n = 1'b1;
    #1;
    resets.add(RESET_BLOCK, 0, 0, initial_reset);
    tm.now = {41'(start_frame != 0 ? start_frame : $urandom_range(4000, 1)), 23'd0};
    tm.now = tm.advance(tm.now, $urandom_range(100));
    plan(0);
    vif.rst_n       = resets.rst_n;
    vif.src_rst_n   = resets.src_rst_n;
    vif.acc_rst_n   = resets.acc_rst_n;
    vif.time_base   = tm.now;
    vif.req_valid   = master.drive_valid;
    vif.req         = master.drive_req;
    vif.rsp_ready   = rsp_ready.drive_ready;
    vif.start_ready = start_ready_drive();
    vif.done_valid  = done_valid_drive();
    vif.done        = done_drive();
    vif.psel        = apb.psel;
    vif.penable     = apb.penable;
    vif.pwrite      = apb.pwrite;
    vif.paddr       = apb.paddr;
    vif.pwdata      = apb.pwdata;
    vif.pstrb       = apb.pstrb;
    vif.pprot       = 3'($urandom());
    fork
      run();
    join_none
  endtask

  task run();
    forever begin
      @(vif.cb);
      tick();
    end
  endtask

  task tick();
    dispatch_in_t  in;
    dispatch_out_t out;
    bit            rst_n;
    bit            is_r;

    // Sample
    rst_n          = vif.cb.rst_n === 1'b1;
    in.src_rst_n   = vif.cb.src_rst_n;
    in.acc_rst_n   = vif.cb.acc_rst_n;
    in.time_base   = vif.cb.time_base;
    in.req_valid   = vif.cb.req_valid;
    in.req         = vif.cb.req;
    in.rsp_ready   = vif.cb.rsp_ready;
    in.start_ready = vif.cb.start_ready;
    in.done_valid  = vif.cb.done_valid;
    for (int a = 0; a < MaxAcc; a++) in.done[a] = vif.cb.done[a];
    in.psel         = vif.cb.psel;
    in.penable      = vif.cb.penable;
    in.pwrite       = vif.cb.pwrite;
    in.paddr        = vif.cb.paddr;
    in.pwdata       = vif.cb.pwdata;
    in.pstrb        = vif.cb.pstrb;
    out.req_ready   = vif.cb.req_ready;
    out.rsp_valid   = vif.cb.rsp_valid;
    out.rsp         = vif.cb.rsp;
    out.start_valid = vif.cb.start_valid;
    for (int a = 0; a < MaxAcc; a++) out.start[a] = vif.cb.start[a];
    out.irq     = vif.cb.irq;
    out.prdata  = vif.cb.prdata;
    out.pready  = vif.cb.pready;
    out.pslverr = vif.cb.pslverr;

    cycle++;
    sh.cycle = cycle;
    sh.times.push_back(in.time_base);
    valid_log.push_back(out.start_valid[NumAcc-1:0]);
    irq_log.push_back(out.irq === 1'b1);
    ready_log.push_back(out.req_ready === 1'b1);

    // Sources and accelerators count as in reset in R and in the cycle
    // after their reset input was low
    is_r = rst_n && !last_rst_n;
    if (is_r) sh.r_cycle = cycle;
    for (int s = 0; s < NumSrc; s++)
      src_reset[s] = rst_n && (is_r || last_in.src_rst_n[s] !== 1'b1);
    for (int a = 0; a < NumAcc; a++)
      acc_reset[a] = rst_n && (is_r || last_in.acc_rst_n[a] !== 1'b1);

    cov.sample(cycle, rst_n, in, out);
    sb.compare(cycle, sh.r_cycle, rst_n, in, out);
    if (trace) print_trace(cycle, rst_n, in, out);
    if (rst_n) observe(cycle, in, out);
    else clear();

    last_in    = in;
    last_out   = out;
    last_rst_n = rst_n;

    // Plan and drive the next cycle
    plan(cycle + 1);
    vif.cb.rst_n       <= resets.rst_n;
    vif.cb.src_rst_n   <= resets.src_rst_n;
    vif.cb.acc_rst_n   <= resets.acc_rst_n;
    vif.cb.time_base   <= tm.now;
    vif.cb.req_valid   <= master.drive_valid;
    vif.cb.req         <= master.drive_req;
    vif.cb.rsp_ready   <= rsp_ready.drive_ready;
    vif.cb.start_ready <= start_ready_drive();
    vif.cb.done_valid  <= done_valid_drive();
    vif.cb.done        <= done_drive();
    vif.cb.psel        <= apb.psel;
    vif.cb.penable     <= apb.penable;
    vif.cb.pwrite      <= apb.pwrite;
    vif.cb.paddr       <= apb.paddr;
    vif.cb.pwdata      <= apb.pwdata;
    vif.cb.pstrb       <= apb.pstrb;
    vif.cb.pprot       <= 3'($urandom());

    ->cycle_done;

    if (cycle >= max_cycles) begin
      sb.fail($sformatf("cycle %0d watchdog: test still running after %0d cycles", cycle, max_cycles
              ));
      finished = 1;
    end
    if (sb.stop_requested && !finished) begin
      $display("cycle %0d: stopping after %0d mismatches", cycle, sb.failed);
      finished = 1;
    end
    if (finished) begin
      finish();
      $finish;
    end
  endtask

  function logic [MaxAcc-1:0] start_ready_drive();
    logic [MaxAcc-1:0] value = '0;
    for (int a = 0; a < NumAcc; a++) value[a] = accs[a].drive_ready;
    return value;
  endfunction

  function logic [MaxAcc-1:0] done_valid_drive();
    logic [MaxAcc-1:0] value = '0;
    for (int a = 0; a < NumAcc; a++) value[a] = accs[a].drive_done_valid;
    return value;
  endfunction

  function sau_dispatch_done_t [MaxAcc-1:0] done_drive();
    sau_dispatch_done_t [MaxAcc-1:0] value = '0;
    for (int a = 0; a < NumAcc; a++) value[a] = accs[a].drive_done;
    return value;
  endfunction

  // ==========================================================================
  // Observation
  // ==========================================================================
  function void clear();
    master.clear();
    foreach (sources[s]) sources[s].clear();
    foreach (accs[a]) accs[a].clear();
    apb.clear();
    sh.clear_jobs();
    sh.clear_registers();
  endfunction

  function void observe(longint cycle, dispatch_in_t in, dispatch_out_t out);
    bit rsp_of_source[NumSrc];

    master.observe(cycle, in, out, src_reset);
    foreach (accs[a]) accs[a].observe(cycle, in, out, acc_reset[a]);
    apb.observe(cycle, in, out);

    // Response channel
    foreach (rsp_of_source[s]) rsp_of_source[s] = 0;
    if (out.rsp_valid === 1'b1) begin
      if (out.rsp.kind === RSP_REQ && out.rsp.source < NumSrc) begin
        sau_dsp_source source = sources[out.rsp.source];
        rsp_of_source[out.rsp.source] = 1;
        if (source.outstanding.size() > 0 && source.outstanding[0].rsp_first == NoCycle) begin
          source.outstanding[0].rsp_first = cycle;
        end
      end
      if (in.rsp_ready === 1'b1) begin
        rsp_log.push_back(cycle);
        if (out.rsp.kind === RSP_REQ) sources[out.rsp.source].response(out.rsp, cycle);
        else end_message(cycle, out.rsp);
      end else begin
        rsp_stalls++;
      end
    end

    // Source resets
    for (int s = 0; s < NumSrc; s++) begin
      if (src_reset[s])
        sources[s].source_reset(cycle, rsp_of_source[s], out.start_valid, out.start);
    end
  endfunction

  function void end_message(longint cycle, sau_dispatch_rsp_t rsp);
    int key = int'(rsp.handle);
    end_log.push_back(cycle);
    end_msgs.push_back(rsp);
    sh.end_status[rsp.status]++;
    if (sh.jobs.exists(key)) begin
      sau_dsp_job job = sh.jobs[key];
      if (job.source != rsp.source || job.tag != rsp.tag) begin
        sb.fail($sformatf(
                "cycle %0d: end message %s names %s",
                cycle,
                sau_dsp_scoreboard::rsp_image(
                    rsp
                ),
                job.image()
                ));
      end
      sources[job.source].end_seen(job, rsp, cycle);
      return;
    end
    if (sh.killed.exists(key)) begin
      // A drop or fault in the reset cycle itself is sent when the reset
      // lasts one cycle
      if (rsp.status inside {ST_DROPPED, ST_TIME_FAULT}) sh.killed.delete(key);
      else
        sb.fail($sformatf(
                "cycle %0d: end message %s of a job killed by its source's reset",
                cycle,
                sau_dsp_scoreboard::rsp_image(
                    rsp
                )
                ));
      return;
    end
    sh.early_end[key] = rsp;
  endfunction

  // ==========================================================================
  // Planning
  // ==========================================================================
  function void plan(longint next_cycle);
    bit next_rst_n;
    bit next_is_r;

    resets.plan(next_cycle);
    next_rst_n = resets.rst_n;
    next_is_r  = next_rst_n && !last_rst_n;
    tm.plan(next_cycle);
    master.plan(next_cycle, next_rst_n);
    rsp_ready.plan();
    apb.plan(next_cycle, next_rst_n);
    for (int a = 0; a < NumAcc; a++) begin
      accs[a].plan(next_cycle, next_is_r || last_in.acc_rst_n[a] !== 1'b1 || !next_rst_n);
    end
  endfunction

  function void print_trace(longint cycle, bit rst_n, dispatch_in_t in, dispatch_out_t out);
    if (!rst_n) begin
      $display("%0d: block reset", cycle);
      return;
    end
    $display("%0d: time 0x%016h", cycle, in.time_base);
    if (in.req_valid === 1'b1) begin
      $display(
          "%0d: %s req source %0d tag %0d op %0d acc %0d form %0d drop %0d start 0x%09h word 0x%016h",
          cycle, out.req_ready === 1'b1 ? "take" : "hold", in.req.source, in.req.tag, in.req.op,
          in.req.acc, in.req.form, in.req.drop_late, in.req.start, in.req.word);
    end
    if (out.rsp_valid === 1'b1) begin
      $display("%0d: %s %s", cycle, in.rsp_ready === 1'b1 ? "send" : "hold",
               sau_dsp_scoreboard::rsp_image(out.rsp));
    end
    for (int a = 0; a < NumAcc; a++) begin
      if (out.start_valid[a] === 1'b1) begin
        $display("%0d: acc %0d offer %s ready %b", cycle, a, handle_image(out.start[a].handle),
                 in.start_ready[a]);
      end
      if (in.done_valid[a] === 1'b1) begin
        $display("%0d: acc %0d done %s code %0d", cycle, a, handle_image(in.done[a].handle),
                 in.done[a].code);
      end
      if (acc_reset[a]) $display("%0d: acc %0d in reset", cycle, a);
    end
    for (int s = 0; s < NumSrc; s++)
    if (src_reset[s] && cycle != sh.r_cycle) $display("%0d: source %0d in reset", cycle, s);
    if (in.psel === 1'b1 && in.penable === 1'b1) begin
      $display("%0d: apb %s 0x%03h wdata 0x%08h rdata 0x%08h slverr %b", cycle,
               in.pwrite ? "write" : "read", in.paddr, in.pwdata, out.prdata, out.pslverr);
    end
  endfunction

  // ==========================================================================
  // Report
  // ==========================================================================
  function void finish();
    longint unsigned taken = 0;
    longint unsigned answered = 0;
    longint unsigned discarded = 0;
    string           statuses = "";
    foreach (sources[s]) begin
      taken += sources[s].taken_count;
      answered += sources[s].answered_count;
      discarded += sources[s].discarded_count;
    end
    for (int i = 0; i < 12; i++) begin
      if (sh.rsp_status[i] + sh.end_status[i] > 0) begin
        statuses = {
          statuses, $sformatf(" %s %0d/%0d", status_name(4'(i)), sh.rsp_status[i], sh.end_status[i])
        };
      end
    end
    $display(
        "cycle %0d: %0d requests taken, %0d answered, %0d discarded, %0d starts, %0d dones, %0d end messages, %0d channel stalls",
        cycle, taken, answered, discarded, sh.starts, sh.dones, end_log.size(), rsp_stalls);
    $display("statuses (responses/end messages):%s", statuses);
    $display(
        "stimulus: %0d reloads, %0d forward and %0d backward steps, %0d block, %0d source and %0d accelerator resets, %0d APB transfers",
        tm.reloads, tm.forward_steps, tm.backward_steps, resets.block_resets, resets.source_resets,
        resets.acc_resets, apb.transfers);
    sb.report();
  endfunction

  // ==========================================================================
  // Helpers for tests
  // ==========================================================================
  task wait_cycles(int unsigned count);
    repeat (count) @(cycle_done);
  endtask

  task wait_until(longint at);
    while (cycle < at) @(cycle_done);
  endtask

  function bit idle();
    return master.idle() && apb.idle();
  endfunction

endclass
