// ============================================================================
// sau_env.svh
// Cluster environment: cycle loop, agents and helpers
// ============================================================================

class sau_env;

  virtual sau_cluster_if vif;
  sau_shared             shared;
  sau_scoreboard         sb;
  sau_requester_agent    agents [NumReq];
  sau_l2_responder       l2;
  sau_apb_agent          apb;
  sau_frame_source       frame;
  sau_reset_driver       resets;
  sau_coverage           cov;

  longint                cycle;
  longint                max_cycles = 200000;
  int unsigned           initial_reset = 4;
  bit                    supervisor_on = 1;
  event                  cycle_done;

  sau_cycle_in_t         last_in;
  sau_cycle_out_t        last_out;
  longint unsigned       recoveries;
  longint unsigned       backpressure;
  bit                    trace;
  logic [NumCores-1:0]   irq_prev = '0;

  function new(virtual sau_cluster_if vif);
    this.vif = vif;
    shared   = new();
    sb       = new();
    l2       = new(shared);
    apb      = new();
    frame    = new();
    resets   = new(shared);
    cov      = new();
    for (int r = 0; r < NumReq; r++) begin
      if (r < NumCores) begin
        sau_core_agent core = new(r, shared, sb);
        agents[r] = core;
      end else begin
        sau_accel_agent accel = new(r, shared, sb);
        agents[r] = accel;
      end
    end
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    trace = $test$plusargs("TRACE");
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  // Inputs change one time unit after the rising edge and every port is
  // sampled at the falling edge, so the comparison sees settled values.
  task run();
    // The block reset goes low one time unit after start, so that the
    // asynchronous reset sees a falling edge in two-state simulation too.
    resets.block_reset(initial_reset);
    resets.plan(0);
    drive_idle();
    vif.rst_n = 1'b1;
    #1;
    apply();
    fork
      supervisor();
    join_none

    forever begin
      @(negedge vif.clk);
      sample(last_in, last_out);
      sb.compare(cycle, last_in, last_out);
      observe(cycle, last_in, last_out);
      plan(cycle + 1);
      -> cycle_done;

      if (cycle >= max_cycles) begin
        sb.fail($sformatf("cycle %0d watchdog: test still running after %0d cycles", cycle, max_cycles));
        finish();
      end
      if (sb.stop_requested) begin
        $display("cycle %0d: stopping after %0d mismatches", cycle, sb.failed);
        finish();
      end

      @(posedge vif.clk);
      #1;
      apply();
      cycle++;
      shared.cycle = cycle;
    end
  endtask

  function void sample(output sau_cycle_in_t in, output sau_cycle_out_t out);
    in.rst_n       = vif.rst_n;
    in.req_rst_n   = vif.req_rst_n;
    in.req_valid   = vif.req_valid;
    in.req         = vif.req;
    in.drain_ack   = vif.drain_ack;
    in.frame_pulse = vif.frame_pulse;
    in.psel        = vif.psel;
    in.penable     = vif.penable;
    in.pwrite      = vif.pwrite;
    in.paddr       = vif.paddr;
    in.pwdata      = vif.pwdata;
    in.pstrb       = vif.pstrb;

    out.req_ready  = vif.req_ready;
    out.rsp_valid  = vif.rsp_valid;
    out.rsp        = vif.rsp;
    out.bcast      = vif.bcast;
    out.drain_req  = vif.drain_req;
    out.time_base  = vif.time_base;
    out.db_irq     = vif.db_irq;
    out.sup_irq    = vif.sup_irq;
    out.starve     = vif.starve;
    out.prdata     = vif.prdata;
    out.pready     = vif.pready;
    out.pslverr    = vif.pslverr;
  endfunction

  function void observe(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    sau_bcast_rec_t record;

    if (trace) print_trace(cycle, in, out);
    cov.sample(cycle, in, out);

    foreach (agents[r]) agents[r].observe(cycle, in, out);
    apb.observe(cycle, in, out);

    for (int b = 0; b < NumBanks; b++) begin
      if (out.bcast[b].valid === 1'b1) begin
        record.cycle   = cycle;
        record.lane    = b;
        record.lock    = out.bcast[b].lock;
        record.serving = out.bcast[b].serving;
        shared.bcasts.push_back(record);
      end
    end
    for (int k = 0; k < NumCores; k++) begin
      if (out.db_irq[k] === 1'b1 && irq_prev[k] !== 1'b1) shared.irq_rise[k].push_back(cycle);
    end
    irq_prev = out.db_irq;
    if (out.starve === 1'b1) shared.starve_high.push_back(cycle);

    for (int r = 0; r < NumReq; r++) begin
      if (in.rst_n && in.req_rst_n[r] && in.req_valid[r] === 1'b1 && out.req_ready[r] === 1'b0) begin
        backpressure++;
      end
    end

    // Stimulus time base
    if (!in.rst_n) shared.time_guess = '0;
    else if (in.frame_pulse) shared.time_guess = {shared.time_guess[63:23] + 41'd1, 23'd0};
    else shared.time_guess++;
  endfunction

  // Port activity of one cycle, for debugging with +TRACE
  function void print_trace(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    if (!in.rst_n) $display("%0d: block reset", cycle);
    for (int r = 0; r < NumReq; r++) begin
      if (!in.req_rst_n[r]) $display("%0d: requester %0d reset", cycle, r);
      if (in.req_valid[r] && out.req_ready[r] === 1'b1) begin
        $display("%0d: take %0d op 0x%02h size64 %0b addr 0x%04h data 0x%016h cmp 0x%016h", cycle, r,
                 in.req[r].op, in.req[r].size64, in.req[r].addr, in.req[r].data, in.req[r].cmp);
      end
      if (out.rsp_valid[r] === 1'b1) begin
        $display("%0d: rsp %0d status 0x%0h data 0x%016h", cycle, r, out.rsp[r].status, out.rsp[r].data);
      end
      if (out.drain_req[r] === 1'b1 || in.drain_ack[r]) begin
        $display("%0d: drain %0d req %b ack %b", cycle, r, out.drain_req[r], in.drain_ack[r]);
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (out.bcast[b].valid === 1'b1) begin
        $display("%0d: bcast %0d lock %0d serving %0d", cycle, b, out.bcast[b].lock, out.bcast[b].serving);
      end
    end
    if (in.psel && in.penable && out.pready === 1'b1) begin
      $display("%0d: apb %s 0x%03h wdata 0x%08h rdata 0x%08h slverr %b", cycle, in.pwrite ? "write" : "read",
               in.paddr, in.pwdata, out.prdata, out.pslverr);
    end
    if (in.frame_pulse) $display("%0d: frame pulse", cycle);
  endfunction

  function void plan(longint next_cycle);
    resets.plan(next_cycle);
    if (!resets.rst_n) begin
      foreach (shared.recovering[l]) shared.recovering[l] = 0;
    end
    foreach (agents[r]) begin
      agents[r].plan(next_cycle, resets.rst_n, resets.req_rst_n[r], last_in.req_rst_n[r]);
    end
    l2.observe_plan(next_cycle - 1, last_in, last_out);
    apb.plan(next_cycle, resets.rst_n);
    frame.plan(next_cycle, resets.rst_n);
  endfunction

  function void drive_idle();
    vif.req_rst_n   = '1;
    vif.req_valid   = '0;
    vif.req         = '0;
    vif.drain_ack   = '0;
    vif.frame_pulse = 1'b0;
    vif.psel        = 1'b0;
    vif.penable     = 1'b0;
    vif.pwrite      = 1'b0;
    vif.paddr       = '0;
    vif.pwdata      = '0;
    vif.pstrb       = '0;
    vif.pprot       = '0;
  endfunction

  function void apply();
    logic [NumReq-1:0] valid;
    sau_req_t [NumReq-1:0] req;
    for (int r = 0; r < NumReq; r++) begin
      valid[r] = agents[r].drive_valid;
      req[r]   = agents[r].drive_req;
      if (valid[r] && $isunknown(req[r])) begin
        sb.fail($sformatf("cycle %0d port req_i[%0d]: testbench drives an unknown request", cycle + 1, r));
      end
    end
    vif.rst_n       = resets.rst_n;
    vif.req_rst_n   = resets.req_rst_n;
    vif.req_valid   = valid;
    vif.req         = req;
    vif.drain_ack   = l2.drive_ack;
    vif.frame_pulse = frame.drive_pulse;
    vif.psel        = apb.psel;
    vif.penable     = apb.penable;
    vif.pwrite      = apb.pwrite;
    vif.paddr       = apb.paddr;
    vif.pwdata      = apb.pwdata;
    vif.pstrb       = apb.pstrb;
    vif.pprot       = apb.pprot;
  endfunction

  function void finish();
    $display("cycle %0d: %0d requests accepted, %0d answered, %0d APB transfers, %0d requester resets, %0d late drain acks, %0d recoveries",
             cycle, accepted_total(), answered_total(), apb.transfers, resets.req_resets,
             l2.late_acks, recoveries);
    cov.report();
    sb.report();
    $finish;
  endfunction

  function longint unsigned accepted_total();
    longint unsigned total = 0;
    foreach (agents[r]) total += agents[r].accepted;
    return total;
  endfunction

  function longint unsigned answered_total();
    longint unsigned total = 0;
    foreach (agents[r]) total += agents[r].answered;
    return total;
  endfunction

  // ==========================================================================
  // Supervisor
  // ==========================================================================
  // Locks that a reset requester may still own are inspected over APB and
  // force-advanced when the requester is still their owner.
  task supervisor();
    sau_abandon_t entry;
    sau_apb_item  item;
    logic [31:0]  inspect;
    forever begin
      shared.abandoned.get(entry);
      wait_cycles(8);
      if (!supervisor_on) shared.recovering[entry.lock] = 0;
      if (!shared.recovering[entry.lock]) continue;

      item = new(1, RegCmd, {16'd0, 8'd0, entry.lock});
      apb_transfer(item);
      if (item.aborted) continue;
      item = new(0, RegInspect0);
      apb_transfer(item);
      if (item.aborted) continue;
      inspect = item.rdata;

      if ((inspect[1:0] == LOCK_HELD || inspect[1:0] == LOCK_RELEASING) &&
          inspect[12:8] == 5'(entry.requester)) begin
        item = new(1, RegCmd, {15'd0, 1'b1, inspect[31:24], entry.lock});
        apb_transfer(item);
        recoveries++;
      end
      shared.recovering[entry.lock] = 0;
    end
  endtask

  // ==========================================================================
  // Helpers for tests
  // ==========================================================================
  task wait_cycles(int unsigned count);
    repeat (count) @(cycle_done);
  endtask

  task send(int unsigned port, sau_item item);
    agents[port].directed.put(item);
  endtask

  task wait_item(sau_item item, int unsigned limit = 5000);
    int unsigned waited = 0;
    while (!item.done && waited < limit) begin
      @(cycle_done);
      waited++;
    end
    if (!item.done) begin
      sb.fail($sformatf("cycle %0d port %0d: no response after %0d cycles to %s",
                        cycle, item.port, limit, item.image()));
    end
  endtask

  task request(int unsigned port, sau_item item, int unsigned limit = 5000);
    send(port, item);
    wait_item(item, limit);
  endtask

  task apb_transfer(sau_apb_item item, int unsigned limit = 5000);
    int unsigned waited = 0;
    apb.requests.put(item);
    while (!item.done && waited < limit) begin
      @(cycle_done);
      waited++;
    end
    if (!item.done) sb.fail($sformatf("cycle %0d APB: no pready after %0d cycles at 0x%03h",
                                      cycle, limit, item.addr));
  endtask

  task apb_write(logic [11:0] addr, logic [31:0] data);
    sau_apb_item item = new(1, addr, data);
    apb_transfer(item);
  endtask

  function void set_random(bit on);
    foreach (agents[r]) agents[r].random_on = on;
  endfunction

  function bit agents_idle();
    foreach (agents[r]) begin
      if (agents[r].pending != null || agents[r].inflight.size() != 0) return 0;
      if (agents[r].directed.num() != 0) return 0;
    end
    return 1;
  endfunction

  // Stop the random programs and let every outstanding request finish
  task quiesce(int unsigned limit = 3000);
    int unsigned waited = 0;
    set_random(0);
    apb.random_on = 0;
    while (!(agents_idle() && apb.idle()) && waited < limit) begin
      @(cycle_done);
      waited++;
    end
    sb.check(agents_idle() && apb.idle(),
             $sformatf("cycle %0d quiesce: requests still outstanding after %0d cycles", cycle, limit));
    wait_cycles(20);
  endtask

  function int find_bcast(logic [7:0] lock, logic [7:0] serving, longint from_cycle);
    foreach (shared.bcasts[i]) begin
      if (shared.bcasts[i].cycle >= from_cycle && shared.bcasts[i].lock == lock &&
          shared.bcasts[i].serving == serving) return i;
    end
    return -1;
  endfunction

  function int find_ack(int unsigned requester, longint from_cycle);
    foreach (shared.acks[i]) begin
      if (shared.acks[i].cycle >= from_cycle && shared.acks[i].requester == requester) return i;
    end
    return -1;
  endfunction

endclass
