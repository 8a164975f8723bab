// ============================================================================
// sau_scoreboard.svh
// Cycle-by-cycle comparison against the reference model
// ============================================================================

typedef enum int {
  GRP_READY,
  GRP_RSP,
  GRP_DATA,
  GRP_BCAST,
  GRP_DRAIN,
  GRP_TIME,
  GRP_DB_IRQ,
  GRP_SUP_IRQ,
  GRP_STARVE,
  GRP_APB,
  GRP_COUNT
} sau_group_e;

class sau_scoreboard;

  sau_ref_model    model;
  bit              enabled [GRP_COUNT];
  string           group_name [GRP_COUNT];
  longint unsigned passed;
  longint unsigned failed;
  longint unsigned compared_cycles;
  int unsigned     max_errors = 50;
  bit              stop_requested;
  bit              reported;

  function new();
    model = new();
    group_name[GRP_READY]   = "READY";
    group_name[GRP_RSP]     = "RSP";
    group_name[GRP_DATA]    = "DATA";
    group_name[GRP_BCAST]   = "BCAST";
    group_name[GRP_DRAIN]   = "DRAIN";
    group_name[GRP_TIME]    = "TIME";
    group_name[GRP_DB_IRQ]  = "DB_IRQ";
    group_name[GRP_SUP_IRQ] = "SUP_IRQ";
    group_name[GRP_STARVE]  = "STARVE";
    group_name[GRP_APB]     = "APB";
    for (int g = 0; g < GRP_COUNT; g++) begin
      enabled[g] = !$test$plusargs({"NOCHECK_", group_name[g]});
    end
    void'($value$plusargs("MAX_ERRORS=%d", max_errors));
  endfunction

  // ==========================================================================
  // Pass and fail accounting
  // ==========================================================================
  function void pass();
    passed++;
  endfunction

  function void fail(string text);
    failed++;
    $error("%s", text);
    if (failed >= longint'(max_errors)) stop_requested = 1;
  endfunction

  // Direct checks of the tests and agents
  function void check(bit condition, string text);
    if (condition) pass();
    else fail(text);
  endfunction

  // ==========================================================================
  // Per-cycle comparison
  // ==========================================================================
  function void compare(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    sau_cycle_out_t expected;
    logic [NumReq-1:0] data_known;

    expected   = model.predict(in);
    data_known = model.rsp_data_known();
    compared_cycles++;

    // Request ready
    if (enabled[GRP_READY]) begin
      for (int r = 0; r < NumReq; r++) begin
        compare_bit(cycle, $sformatf("req_ready_o[%0d]", r), expected.req_ready[r], out.req_ready[r]);
      end
    end

    // Responses
    for (int r = 0; r < NumReq; r++) begin
      if (enabled[GRP_RSP]) begin
        compare_bit(cycle, $sformatf("rsp_valid_o[%0d]", r), expected.rsp_valid[r], out.rsp_valid[r]);
      end
      if (expected.rsp_valid[r] === 1'b1 && out.rsp_valid[r] === 1'b1) begin
        if (enabled[GRP_RSP]) begin
          if (out.rsp[r].status === expected.rsp[r].status) pass();
          else fail($sformatf("cycle %0d port rsp_o[%0d].status: expected 0x%0h seen 0x%0h",
                              cycle, r, expected.rsp[r].status, out.rsp[r].status));
        end
        if (enabled[GRP_DATA] && data_known[r]) begin
          if (out.rsp[r].data === expected.rsp[r].data) pass();
          else fail($sformatf("cycle %0d port rsp_o[%0d].data: expected 0x%016h seen 0x%016h",
                              cycle, r, expected.rsp[r].data, out.rsp[r].data));
        end
      end
    end

    // Broadcast lanes
    if (enabled[GRP_BCAST]) begin
      for (int b = 0; b < NumBanks; b++) begin
        compare_bit(cycle, $sformatf("bcast_o[%0d].valid", b), expected.bcast[b].valid, out.bcast[b].valid);
        if (expected.bcast[b].valid === 1'b1 && out.bcast[b].valid === 1'b1) begin
          if (out.bcast[b].lock === expected.bcast[b].lock &&
              out.bcast[b].serving === expected.bcast[b].serving) pass();
          else fail($sformatf("cycle %0d port bcast_o[%0d]: expected lock %0d serving %0d seen lock %0d serving %0d",
                              cycle, b, expected.bcast[b].lock, expected.bcast[b].serving,
                              out.bcast[b].lock, out.bcast[b].serving));
        end
      end
    end

    // Drain requests
    if (enabled[GRP_DRAIN]) begin
      for (int r = 0; r < NumReq; r++) begin
        compare_bit(cycle, $sformatf("drain_req_o[%0d]", r), expected.drain_req[r], out.drain_req[r]);
      end
    end

    // Time base
    if (enabled[GRP_TIME] && model.time_base_known()) compare_time(cycle, expected.time_base, out.time_base);

    // Interrupts and starvation
    if (enabled[GRP_DB_IRQ]) begin
      for (int k = 0; k < NumCores; k++) begin
        compare_bit(cycle, $sformatf("db_irq_o[%0d]", k), expected.db_irq[k], out.db_irq[k]);
      end
    end
    if (enabled[GRP_SUP_IRQ]) compare_bit(cycle, "sup_irq_o", expected.sup_irq, out.sup_irq);
    if (enabled[GRP_STARVE])  compare_bit(cycle, "starve_o", expected.starve, out.starve);

    // APB access cycles
    if (enabled[GRP_APB] && in.psel === 1'b1 && in.penable === 1'b1) begin
      compare_bit(cycle, "pready_o", expected.pready, out.pready);
      if (expected.pready === 1'b1 && out.pready === 1'b1) begin
        compare_bit(cycle, "pslverr_o", expected.pslverr, out.pslverr);
        if (!in.pwrite) begin
          if (out.prdata === expected.prdata) pass();
          else fail($sformatf("cycle %0d port prdata_o (paddr 0x%03h): expected 0x%08h seen 0x%08h",
                              cycle, in.paddr, expected.prdata, out.prdata));
        end
      end
    end

    model.step(in);
  endfunction

  function void compare_bit(longint cycle, string port, logic expected, logic seen);
    if (seen === expected) pass();
    else fail($sformatf("cycle %0d port %s: expected %b seen %b", cycle, port, expected, seen));
  endfunction

  function void compare_time(longint cycle, logic [TimeW-1:0] expected, logic [TimeW-1:0] seen);
    if (seen === expected) pass();
    else fail($sformatf("cycle %0d port time_o: expected 0x%016h seen 0x%016h", cycle, expected, seen));
  endfunction

  // ==========================================================================
  // Final report
  // ==========================================================================
  function void report();
    string skipped = "";
    if (reported) return;
    reported = 1;
    for (int g = 0; g < GRP_COUNT; g++) begin
      if (!enabled[g]) skipped = {skipped, " ", group_name[g]};
    end
    $display("groups not compared:%s", (skipped == "") ? " none" : skipped);
    $display("model: %0d cycles, %0d atomics, %0d grants, %0d broadcasts, %0d refusals",
             model.cycle, model.atomics_done, model.grants, model.broadcasts, model.refusals);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0 || passed == 0) begin
      $fatal(1, "test failed: %0d mismatches, %0d checks passed", failed, passed);
    end
  endfunction

endclass
