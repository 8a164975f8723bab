// ============================================================================
// sau_dispatch_scoreboard.svh
// Cycle-by-cycle comparison against the reference model
// ============================================================================
class sau_dsp_scoreboard;

  sau_dispatch_model model;
  longint unsigned   passed;
  longint unsigned   failed;
  longint unsigned   compared_cycles;
  int unsigned       max_errors       = 1;
  bit                stop_requested;
  bit                reported;
  string             first_failure;

  function new();
    model = new(TbCfg);
    void'($value$plusargs("MAX_ERRORS=%d", max_errors));
  endfunction

  // ==========================================================================
  // Results
  // ==========================================================================
  function void pass();
    passed++;
  endfunction

  function void fail(string text);
    failed++;
    if (first_failure == "") first_failure = text;
    $error("%s", text);
    if (failed >= longint'(max_errors)) stop_requested = 1;
  endfunction

  function void check(bit condition, string text);
    if (condition) pass();
    else fail(text);
  endfunction

  function void compare_bit(string where, string port, logic expected, logic seen);
    if (seen === expected) pass();
    else fail($sformatf("%s %s: expected %b seen %b", where, port, expected, seen));
  endfunction

  // ==========================================================================
  // Per-cycle comparison
  // ==========================================================================
  // Outputs of a block-reset cycle are checked against the reset values, and
  // every other cycle against the model's prediction for that cycle.
  function void compare(longint cycle, longint r_cycle, bit rst_n, dispatch_in_t in,
                        dispatch_out_t out);
    dispatch_out_t expected;
    string         where;

    if (!rst_n) begin
      model.reset();
      where = $sformatf("cycle %0d (block reset)", cycle);
      compare_bit(where, "req_ready_o", 1'b0, out.req_ready);
      compare_bit(where, "rsp_valid_o", 1'b0, out.rsp_valid);
      compare_bit(where, "irq_o", 1'b0, out.irq);
      for (int a = 0; a < NumAcc; a++) begin
        compare_bit(where, $sformatf("acc_start_valid_o[%0d]", a), 1'b0, out.start_valid[a]);
      end
      return;
    end

    compared_cycles++;
    model.step(in, expected);
    where = $sformatf("cycle %0d (R + %0d)", cycle, cycle - r_cycle);

    compare_bit(where, "req_ready_o", expected.req_ready, out.req_ready);

    compare_bit(where, "rsp_valid_o", expected.rsp_valid, out.rsp_valid);
    if (expected.rsp_valid === 1'b1 && out.rsp_valid === 1'b1)
      compare_rsp(where, expected.rsp, out.rsp);

    for (int a = 0; a < NumAcc; a++) begin
      compare_bit(where, $sformatf("acc_start_valid_o[%0d]", a), expected.start_valid[a],
                  out.start_valid[a]);
      if (expected.start_valid[a] === 1'b1 && out.start_valid[a] === 1'b1) begin
        if (out.start[a] === expected.start[a]) pass();
        else
          fail($sformatf(
               "%s acc_start_o[%0d]: expected handle %s word 0x%016h seen handle %s word 0x%016h",
               where,
               a,
               handle_image(
                   expected.start[a].handle
               ),
               expected.start[a].word,
               handle_image(
                   out.start[a].handle
               ),
               out.start[a].word
               ));
      end
    end

    compare_bit(where, "irq_o", expected.irq, out.irq);

    if (in.psel === 1'b1 && in.penable === 1'b1) begin
      compare_bit(where, "pready_o", expected.pready, out.pready);
      compare_bit(where, $sformatf(
                  "pslverr_o (paddr 0x%03h %s)", in.paddr, in.pwrite ? "write" : "read"),
                  expected.pslverr, out.pslverr);
      if (in.pwrite !== 1'b1) begin
        if (out.prdata === expected.prdata) pass();
        else
          fail($sformatf(
               "%s prdata_o (paddr 0x%03h): expected 0x%08h seen 0x%08h",
               where,
               in.paddr,
               expected.prdata,
               out.prdata
               ));
      end
    end
  endfunction

  function void compare_rsp(string where, sau_dispatch_rsp_t expected, sau_dispatch_rsp_t seen);
    if (seen === expected) begin
      pass();
      return;
    end
    fail($sformatf("%s rsp_o: expected %s seen %s", where, rsp_image(expected), rsp_image(seen)));
  endfunction

  static function string rsp_image(sau_dispatch_rsp_t rsp);
    return $sformatf(
        "{%s source %0d tag %0d %s handle %s data 0x%016h}",
        rsp.kind === RSP_END ? "end" : "rsp",
        rsp.source,
        rsp.tag,
        status_name(
            rsp.status
        ),
        handle_image(
            rsp.handle
        ),
        rsp.data
    );
  endfunction

  // ==========================================================================
  // Final report
  // ==========================================================================
  function void report();
    if (reported) return;
    reported = 1;
    $display("model: %0d cycles compared", compared_cycles);
    if (failed > 0) $display("first failure: %s", first_failure);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0 || passed == 0) begin
      $fatal(1, "test failed: %0d mismatches, %0d checks passed", failed, passed);
    end
  endfunction

endclass
