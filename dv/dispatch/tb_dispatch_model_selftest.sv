// ============================================================================
// tb_dispatch_model_selftest.sv
// Directed self-check of the dispatcher reference model
// ============================================================================
module tb_dispatch_model_selftest;

  import sau_dispatch_pkg::*;
  import sau_dispatch_tb_types_pkg::*;
  import sau_dispatch_model_pkg::*;

  localparam longint unsigned FrameCycles = 64'd4_500_000;
  localparam longint unsigned CycleMask = (64'd1 << CycleW) - 1;
  localparam int WaitLimit = 200;

  sau_dispatch_model model;
  dispatch_in_t      in;
  dispatch_out_t     trace        [$];
  int                passed;
  int                failed;

  // Time base driven into the model
  longint unsigned   frame_now;
  longint unsigned   cycle_now;
  longint unsigned   frame_length;

  // Last APB access
  int                apb_cycle;
  bit                apb_error;

  // ==========================================================================
  // Harness
  // ==========================================================================
  function automatic void check(bit condition, string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", text);
    end
  endfunction

  function automatic logic [TimeW-1:0] time_value();
    return (frame_now << CycleW) | cycle_now;
  endfunction

  // Outputs of the current cycle, then the edge that ends it
  function automatic void tick();
    dispatch_out_t out;
    in.time_base = time_value();
    model.step(in, out);
    trace.push_back(out);
    cycle_now++;
    if (cycle_now >= frame_length) begin
      cycle_now = 0;
      frame_now++;
    end
  endfunction

  // Cycle that the next tick models, R being 0
  function automatic int now();
    return trace.size();
  endfunction

  function automatic void run_to(int c);
    while (trace.size() < c) tick();
  endfunction

  // Time base and key of a coming cycle, with no reload or jump before it
  function automatic logic [TimeW-1:0] time_at(int c);
    return time_value() + TimeW'(c - now());
  endfunction

  function automatic logic [KeyW-1:0] key_at(int c);
    return KeyW'(time_at(c));
  endfunction

  // Time base of the next cycle is the one before plus a step
  function automatic void step_time(longint unsigned delta);
    logic [TimeW-1:0] value = time_value() - 1 + delta;
    frame_now = value >> CycleW;
    cycle_now = value & CycleMask;
  endfunction

  function automatic void idle_inputs();
    in.src_rst_n   = '1;
    in.acc_rst_n   = '1;
    in.time_base   = '0;
    in.req_valid   = 1'b0;
    in.req         = '0;
    in.rsp_ready   = 1'b1;
    in.start_ready = '1;
    in.done_valid  = '0;
    foreach (in.done[a]) in.done[a] = '0;
    in.psel    = 1'b0;
    in.penable = 1'b0;
    in.pwrite  = 1'b0;
    in.paddr   = '0;
    in.pwdata  = '0;
    in.pstrb   = 4'hf;
  endfunction

  // Two cycles of block reset; the next tick is R with T(R) = {frame, cycle}
  function automatic void begin_case(string name, longint unsigned frame, longint unsigned cycle,
                                     longint unsigned length = FrameCycles);
    $display("case: %s", name);
    idle_inputs();
    trace.delete();
    model.reset();
    model.reset();
    frame_now    = frame;
    cycle_now    = cycle;
    frame_length = length;
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================
  function automatic logic [WordW-1:0] word_of(int source, int tag, int acc);
    return 64'h5a5a_0000_0000_0000 | (64'(acc) << 16) | (64'(source) << 8) | 64'(tag);
  endfunction

  function automatic sau_dispatch_req_t submit_req(int source, int tag, int acc,
                                                   logic [KeyW-1:0] key, bit drop_late = 1'b0);
    sau_dispatch_req_t       req = '0;
    sau_dispatch_abs_start_t start = '0;
    start.frame   = key[KeyW-1:CycleW];
    start.cycle   = key[CycleW-1:0];
    req.source    = SrcW'(source);
    req.tag       = TagW'(tag);
    req.op        = JOB_SUBMIT;
    req.acc       = ReqAccW'(acc);
    req.form      = FORM_ABSOLUTE;
    req.drop_late = drop_late;
    req.start     = start;
    req.word      = word_of(source, tag, acc);
    return req;
  endfunction

  function automatic sau_dispatch_req_t symbol_req(int source, int tag, int acc, int frame, int hsf,
                                                   int sym, int offset);
    sau_dispatch_req_t       req = '0;
    sau_dispatch_sym_start_t start = '0;
    start.frame  = FrameLoW'(frame);
    start.hsf    = HsfW'(hsf);
    start.sym    = SymW'(sym);
    start.offset = OffsetW'(offset);
    req.source   = SrcW'(source);
    req.tag      = TagW'(tag);
    req.op       = JOB_SUBMIT;
    req.acc      = ReqAccW'(acc);
    req.form     = FORM_SYMBOL;
    req.start    = start;
    req.word     = word_of(source, tag, acc);
    return req;
  endfunction

  // The accelerator field of a cancel is ignored, so it carries a bad value
  function automatic sau_dispatch_req_t cancel_req(int source, int tag,
                                                   sau_dispatch_handle_t handle);
    sau_dispatch_req_t req = '0;
    req.source = SrcW'(source);
    req.tag    = TagW'(tag);
    req.op     = JOB_CANCEL;
    req.acc    = 3'd7;
    req.word   = 64'(handle);
    return req;
  endfunction

  function automatic sau_dispatch_handle_t make_handle(int acc, int slot, int gen);
    sau_dispatch_handle_t handle;
    handle.acc  = AccW'(acc);
    handle.slot = SlotW'(slot);
    handle.gen  = GenW'(gen);
    return handle;
  endfunction

  // Present a request from the next cycle on until it is taken; returns the
  // transfer cycle
  function automatic int issue(sau_dispatch_req_t req);
    in.req_valid = 1'b1;
    in.req       = req;
    for (int i = 0; i < WaitLimit; i++) begin
      tick();
      if (trace[now()-1].req_ready) begin
        in.req_valid = 1'b0;
        return now() - 1;
      end
    end
    in.req_valid = 1'b0;
    check(1'b0, "request never taken");
    return -1;
  endfunction

  // First cycle from `from` on in which a transfer of this kind, source and tag
  // is presented, or -1
  function automatic int find_rsp(sau_dispatch_kind_e kind, int source, int tag, int from = 0);
    for (int c = from; c < trace.size(); c++)
    if (trace[c].rsp_valid && trace[c].rsp.kind == kind && trace[c].rsp.source == source &&
          trace[c].rsp.tag == tag)
      return c;
    return -1;
  endfunction

  function automatic sau_dispatch_rsp_t rsp_at(int c);
    if (c < 0 || c >= trace.size()) return '0;
    return trace[c].rsp;
  endfunction

  function automatic bit offer_is(int c, int acc, sau_dispatch_handle_t handle);
    return trace[c].start_valid[acc] && trace[c].start[acc].handle == handle;
  endfunction

  function automatic bit never_offered(int acc, int from, int last);
    for (int c = from; c <= last && c < trace.size(); c++)
    if (trace[c].start_valid[acc]) return 1'b0;
    return 1'b1;
  endfunction

  // Done pulse in the next cycle
  function automatic void pulse_done(int acc, sau_dispatch_handle_t handle, logic [CodeW-1:0] code);
    in.done_valid[acc]  = 1'b1;
    in.done[acc].handle = handle;
    in.done[acc].code   = code;
    tick();
    in.done_valid[acc] = 1'b0;
  endfunction

  // ==========================================================================
  // APB
  // ==========================================================================
  // Setup phase in the next cycle, access in the one after
  function automatic logic [31:0] apb_read(int addr);
    in.psel    = 1'b1;
    in.penable = 1'b0;
    in.pwrite  = 1'b0;
    in.paddr   = ApbAddrW'(addr);
    tick();
    in.penable = 1'b1;
    tick();
    in.psel    = 1'b0;
    in.penable = 1'b0;
    apb_cycle  = now() - 1;
    apb_error  = trace[apb_cycle].pslverr;
    return trace[apb_cycle].prdata;
  endfunction

  function automatic void apb_write(int addr, logic [31:0] data, logic [3:0] strobe = 4'hf);
    in.psel    = 1'b1;
    in.penable = 1'b0;
    in.pwrite  = 1'b1;
    in.paddr   = ApbAddrW'(addr);
    in.pwdata  = data;
    in.pstrb   = strobe;
    tick();
    in.penable = 1'b1;
    tick();
    in.psel    = 1'b0;
    in.penable = 1'b0;
    in.pwrite  = 1'b0;
    in.pstrb   = 4'hf;
    apb_cycle  = now() - 1;
    apb_error  = trace[apb_cycle].pslverr;
  endfunction

  function automatic int counter_addr(int acc, int counter);
    return RegCounters + CounterStride * acc + 4 * counter;
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================
  // One submit: response, offer at d + 2, start and end message
  function automatic void case_single();
    int                              t;
    int                              d;
    int                              e;
    int                              c;
    logic                 [KeyW-1:0] key;
    sau_dispatch_handle_t            handle = make_handle(0, 0, 0);

    begin_case("one submit", 10, 1000);
    apb_write(RegAccEnable, 32'hf);
    key = key_at(now() + 2) + 20;
    t   = issue(submit_req(1, 1, 0, key));
    d   = t + 22;
    run_to(d + 4);

    // Response written at the end of t + 4, so the channel is idle in t + 4
    check(!trace[t+4].rsp_valid, "no response in t + 4");
    // Presented in t + 5: latency 5 on an idle channel
    check(find_rsp(RSP_REQ, 1, 1) == t + 5, $sformatf(
          "response in t + %0d", find_rsp(RSP_REQ, 1, 1) - t));
    // Accepted: status OK, first slot of accelerator 0 with generation 0
    check(rsp_at(t + 5).status == ST_OK && rsp_at(t + 5).handle == handle,
          "accepted, handle 0:0:0");
    // Start time T(t + 2) + L with L = 20
    check(rsp_at(t + 5).data == 64'(time_at(d)), "start time T(t + 2) + 20");
    // Due in d = t + 22, loaded at the end of d + 1, so not offered in d + 1
    check(!trace[d+1].start_valid[0], "no offer in d + 1");
    // Offered from d + 2 with its handle and job word
    check(offer_is(d + 2, 0, handle) && trace[d+2].start[0].word == word_of(1, 1, 0),
          "offer in d + 2");
    // Ready high, so the handshake is in d + 2 and nothing is behind it
    check(!trace[d+3].start_valid[0], "offer taken in d + 2");
    check(model.job_running(handle), "running from d + 3");

    e = now();
    pulse_done(0, handle, 8'd0);
    run_to(e + 6);
    // Pending from e + 2 and loaded at its end, so not yet presented in e + 2
    check(!trace[e+2].rsp_valid, "no end message in e + 2");
    c = find_rsp(RSP_END, 1, 1);
    // Presented in e + 3 on an idle channel: done code 0 gives ST_OK, lateness 0
    check(c == e + 3 && rsp_at(c).status == ST_OK && rsp_at(c).handle == handle && rsp_at(c
          ).data == 0, $sformatf("end message in e + %0d", c - e));
    // Message taken in e + 3 frees the slot at its end
    check(model.live_slots(0) == 0, "slot freed after the message");
    // One start, counted at the end of x + 1
    check(apb_read(counter_addr(0, CntStarted)) == 1 && !apb_error, "STARTED0 is 1");
    check(apb_read(counter_addr(0, CntSubmitted)) == 1, "SUBMITTED0 is 1");
  endfunction

  // Equal keys start back to back in acceptance order
  function automatic void case_equal_keys();
    int                              t1;
    int                              t2;
    int                              d;
    int                              e;
    int                              c;
    logic                 [KeyW-1:0] key;
    sau_dispatch_handle_t            first = make_handle(1, 0, 0);
    sau_dispatch_handle_t            second = make_handle(1, 1, 0);

    begin_case("equal keys", 10, 1000);
    apb_write(RegAccEnable, 32'hf);
    key = key_at(now() + 2) + 30;
    t1  = issue(submit_req(2, 1, 1, key));
    t2  = issue(submit_req(2, 2, 1, key));
    d   = t1 + 32;
    run_to(d + 6);

    // One request per cycle on an idle channel
    check(t2 == t1 + 1, "second submit taken in the next cycle");
    // Both due in d = t1 + 32; the first is offered from d + 2
    check(!trace[d+1].start_valid[1] && offer_is(d + 2, 1, first), "first offered in d + 2");
    // Its handshake in d + 2 loads the second at the end of d + 2
    check(offer_is(d + 3, 1, second) && trace[d+3].start[1].word == word_of(2, 2, 1),
          "second offered in d + 3");
    check(!trace[d+4].start_valid[1], "queue empty after two starts");

    // Done with a nonzero code: ST_JOB_ERROR, code in [23:16], lateness (d + 3) - (d + 2) = 1
    e = now();
    pulse_done(1, second, 8'h5a);
    run_to(e + 6);
    c = find_rsp(RSP_END, 2, 2);
    check(c == e + 3 && rsp_at(c).status == ST_JOB_ERROR && rsp_at(c).data == 64'h5a_0001,
          "job error message with code and lateness 1");
  endfunction

  // Lead of 16 accepted, 15 refused
  function automatic void case_min_lead();
    int              t;
    int              c;
    logic [KeyW-1:0] key;

    begin_case("minimum lead", 10, 1000);
    apb_write(RegAccEnable, 32'hf);
    key = key_at(now() + 2) + 16;
    t   = issue(submit_req(1, 1, 0, key));
    run_to(t + 22);
    c = find_rsp(RSP_REQ, 1, 1);
    // L = 16 = min_lead: accepted, start time T(t + 2) + 16
    check(c == t + 5 && rsp_at(c).status == ST_OK && rsp_at(c).data == 64'(time_at(t + 18)),
          "lead 16 accepted");
    // Due in t + 18, offered in t + 20
    check(!trace[t+19].start_valid[0] && trace[t+20].start_valid[0], "lead 16 offered in t + 20");

    key = key_at(now() + 2) + 15;
    t   = issue(submit_req(1, 2, 0, key));
    run_to(t + 6);
    c = find_rsp(RSP_REQ, 1, 2);
    // L = 15 < min_lead: ST_LATE with handle and data zero
    check(c == t + 5 && rsp_at(c).status == ST_LATE && rsp_at(c).handle == '0 && rsp_at(c
          ).data == 0, "lead 15 refused");
    // A refused submit takes no slot: only the first job's is live
    check(model.live_slots(0) == 1, "no slot for the refused submit");
  endfunction

  // Window edge
  function automatic void case_window();
    int               t;
    int               c;
    logic [ KeyW-1:0] key;
    logic [TimeW-1:0] base;

    begin_case("window edge", 10, 1000);
    apb_write(RegAccEnable, 32'hf);
    base = time_at(now() + 2);
    key  = KeyW'(base) + KeyW'(Window - 1);
    t    = issue(submit_req(1, 1, 0, key));
    run_to(t + 6);
    c = find_rsp(RSP_REQ, 1, 1);
    // L = 2^30 - 1: accepted, start time T(t + 2) + 2^30 - 1 across 128 frames
    check(c == t + 5 && rsp_at(c).status == ST_OK && rsp_at(c).data == base + Window - 1,
          "lead 2^30 - 1 accepted");

    base = time_at(now() + 2);
    key  = KeyW'(base) + KeyW'(Window);
    t    = issue(submit_req(1, 2, 0, key));
    run_to(t + 6);
    c = find_rsp(RSP_REQ, 1, 2);
    // L = 2^30 is outside the window: ST_LATE
    check(c == t + 5 && rsp_at(c).status == ST_LATE, "lead 2^30 refused");
    // The far job stays queued and not due
    check(model.queue_level(0) == 1 && model.due_cycle(make_handle(0, 0, 0)) == -1,
          "far job queued, not due");
  endfunction

  // Keys beyond the frame end meet a reload; frames of 2,000 cycles
  function automatic void case_frame_reload();
    int                              t;
    int                              c;
    int                              reload;
    logic                 [KeyW-1:0] key;
    sau_dispatch_handle_t            early = make_handle(0, 0, 0);
    sau_dispatch_handle_t            tight = make_handle(1, 0, 0);

    begin_case("frame reload", 10, 1000, 2000);
    apb_write(RegAccEnable, 32'hf);
    // T(c) = {10, 1000 + c} up to c = 999, then {11, c - 1000}
    reload = 1000;

    key = {8'd10, 23'd2005};
    t = issue(submit_req(1, 1, 0, key));
    run_to(t + 6);
    c = find_rsp(RSP_REQ, 1, 1);
    // Lead counted in key space: 2005 - (1000 + t + 2); start time {10, 2005}
    check(c == t + 5 && rsp_at(c).status == ST_OK && rsp_at(c
          ).data == ((64'd10 << CycleW) | 64'd2005), "key beyond the frame end accepted");

    // Last cycle before the reload is 999, so a submit in 997 sees T(t + 2) = {10, 1999}
    run_to(reload - 3);
    key = {8'd10, 23'd2015};
    t   = issue(submit_req(1, 2, 1, key));
    check(t == reload - 3, "tight submit taken in 997");
    run_to(t + 4);
    // Allocated at the end of t + 3 = 1000, due in that cycle through the reload
    check(model.due_cycle(tight) == reload, "tight job due in t + 3");
    run_to(reload + 8);

    // The reload in 1000 makes {10, 2005} due: d = 1000, offered from 1002
    check(!trace[reload+1].start_valid[0] && offer_is(reload + 2, 0, early),
          "early job offered in d + 2");
    // L = 16, but the reload in t + 3 makes it due before its insertion at the end
    // of t + 4; first a candidate in t + 5, so offered from t + 6
    check(!trace[t+5].start_valid[1] && offer_is(t + 6, 1, tight), "tight job offered in t + 6");
    c = find_rsp(RSP_REQ, 1, 2);
    check(rsp_at(c).status == ST_OK && rsp_at(c).data == ((64'd10 << CycleW) | 64'd2015),
          "tight job start time {10, 2015}");

    // Start in t + 6 = d + 3: lateness 1 exceeds LATE_LIMIT 0; logged at the end of x + 1
    check(model.event_level() == 1, "late start logged");
    check(apb_read(RegEventInfo) == ((32'(tight) << 16) | (32'd1 << 8) | (32'd1 << 4) | 32'd1),
          "EVENT_INFO: late start of accelerator 1");
    check(apb_read(RegEventData) == 1, "EVENT_DATA: lateness 1");
    check(apb_read(RegEventLevel) == 0, "read of EVENT_DATA popped the event");
    check(apb_read(counter_addr(1, CntLate)) == 1 && apb_read(counter_addr(0, CntLate)) == 0,
          "LATE1 is 1, LATE0 is 0");
  endfunction

  // Symbol form
  function automatic void case_symbol();
    int t;
    int t_old;
    int t_new;
    int c;

    begin_case("symbol conversion", 10, 225_900);
    apb_write(RegAccEnable, 32'hf);
    apb_write(RegSymStart + 4 * 3, 32'd1000);

    // cycle = 1 * 225,000 + SYM_START[3] + 7 = 226,007, key {10, 226007}
    t = issue(symbol_req(1, 1, 0, 10, 1, 3, 7));
    run_to(t + 6);
    c = find_rsp(RSP_REQ, 1, 1);
    check(c == t + 5 && rsp_at(c).status == ST_OK && rsp_at(c
          ).data == ((64'd10 << CycleW) | 64'd226_007), "symbol start converted to {10, 226007}");
    // T(c) = {10, 225,900 + c}, so d = 107 and the offer rises in 109
    run_to(111);
    check(!trace[108].start_valid[0] && offer_is(109, 0, make_handle(0, 0, 0)),
          "symbol job offered in d + 2");

    // h = 20 is not below HSF_COUNT = 20
    t = issue(symbol_req(1, 2, 0, 10, 20, 0, 0));
    run_to(t + 6);
    check(rsp_at(find_rsp(RSP_REQ, 1, 2)).status == ST_RANGE, "half-subframe 20 out of range");
    // s = 14 is not below SYM_COUNT = 14
    t = issue(symbol_req(1, 3, 0, 10, 1, 14, 0));
    run_to(t + 6);
    check(rsp_at(find_rsp(RSP_REQ, 1, 3)).status == ST_RANGE, "symbol 14 out of range");

    // SYM_START[3] written with access in u: a request taken in u - 1 reads the
    // table at the start of u (old), one taken in u at the start of u + 1 (new)
    in.psel      = 1'b1;
    in.pwrite    = 1'b1;
    in.paddr     = ApbAddrW'(RegSymStart + 4 * 3);
    in.pwdata    = 32'd2000;
    in.req_valid = 1'b1;
    in.req       = symbol_req(1, 4, 0, 10, 2, 3, 7);
    t_old        = now();
    tick();
    in.penable = 1'b1;
    in.req     = symbol_req(1, 5, 0, 10, 2, 3, 7);
    t_new      = now();
    tick();
    in.psel      = 1'b0;
    in.penable   = 1'b0;
    in.pwrite    = 1'b0;
    in.req_valid = 1'b0;
    check(trace[t_old].req_ready && trace[t_new].req_ready, "both requests taken");
    run_to(t_new + 6);
    // 2 * 225,000 + 1000 + 7 with the old entry, + 2000 + 7 with the new one
    check(rsp_at(find_rsp(RSP_REQ, 1, 4)).data == ((64'd10 << CycleW) | 64'd451_007),
          "request before the table write uses the old entry");
    check(rsp_at(find_rsp(RSP_REQ, 1, 5)).data == ((64'd10 << CycleW) | 64'd452_007),
          "request in the write cycle uses the new entry");
  endfunction

  // Pools full, ready back-pressure and the order of the checks
  function automatic void case_full_and_order();
    int t;
    int c;
    int u;
    int first;
    int statuses_ok;
    int slots_ok;

    begin_case("pools full and check order", 10, 1000);
    apb_write(RegAccEnable, 32'h3);
    in.rsp_ready = 1'b0;

    // Nothing is taken from the channel: the ready falls once the FIFO entries
    // plus the requests of the last four cycles reach 8
    first = now();
    for (int i = 0; i < 8; i++) begin
      t = issue(submit_req(1, i, 0, key_at(now() + 2) + 100_000));
      // Fewer than 8 requests taken so far: taken when presented
      check(t == first + i, $sformatf("submit %0d taken in its cycle", i));
    end
    in.req_valid = 1'b1;
    in.req       = submit_req(1, 8, 0, key_at(now() + 2) + 100_000);
    u            = now() + 5;
    run_to(u);
    // Four responses in the FIFO and four requests in flight in first + 8: not ready
    check(!trace[first+8].req_ready, "ready low after 8 requests");
    // The response of the first is presented from first + 5 and held
    check(trace[first+5].rsp_valid && trace[u-1].rsp_valid && rsp_at(u - 1).tag == 0,
          "first response held");
    in.rsp_ready = 1'b1;
    tick();
    // u: 8 entries, none in flight, so still not ready; the head is taken in u
    check(!trace[u].req_ready, "not ready in the cycle of the first take");
    tick();
    // u + 1: 7 entries, the ninth is taken
    check(trace[u+1].req_ready, "ready after the first response leaves");
    in.req_valid = 1'b0;

    // 23 more: one per cycle while the channel takes one response per cycle
    first = now();
    for (int i = 9; i < 32; i++) begin
      t = issue(submit_req(1, i, 0, key_at(now() + 2) + 100_000));
      check(t == first + i - 9, $sformatf("submit %0d taken in its cycle", i));
    end
    run_to(now() + 8);
    statuses_ok = 0;
    slots_ok    = 0;
    for (int i = 0; i < 32; i++) begin
      c = find_rsp(RSP_REQ, 1, i);
      if (rsp_at(c).status == ST_OK) statuses_ok++;
      if (rsp_at(c).handle == make_handle(0, i, 0)) slots_ok++;
    end
    // 32 slots: every submit accepted, slots allocated in order from 0
    check(statuses_ok == 32 && slots_ok == 32, $sformatf(
          "32 accepted (%0d, %0d)", statuses_ok, slots_ok));
    // Every job in the queue and every slot live
    check(apb_read(RegQueueLevel) == 32'h2020, "QUEUE_LEVEL0 is 32 queued, 32 live");

    // Check order: each request fails several checks and gets the first
    begin
      sau_dispatch_req_t req;
      req    = submit_req(2, 1, 7, key_at(now() + 2) + 3);
      req.op = sau_dispatch_op_e'(3'd5);
      t      = issue(req);
      // Unknown opcode before the range, enable and lead checks
      run_to(t + 6);
      c = find_rsp(RSP_REQ, 2, 1);
      check(rsp_at(c).status == ST_BAD_OP && rsp_at(c).handle == '0 && rsp_at(c).data == 0,
            "BAD_OP first");
    end
    t = issue(submit_req(2, 2, 4, key_at(now() + 2) + 3));
    run_to(t + 6);
    // Accelerator 4 is not below num_acc, before the enable and lead checks
    check(rsp_at(find_rsp(RSP_REQ, 2, 2)).status == ST_RANGE, "RANGE of the accelerator second");
    t = issue(symbol_req(2, 3, 2, 10, 25, 0, 0));
    run_to(t + 6);
    // Accelerator 2 disabled, before the symbol range check
    check(rsp_at(find_rsp(RSP_REQ, 2, 3)).status == ST_DISABLED, "DISABLED third");
    t = issue(symbol_req(2, 4, 0, 10, 25, 0, 0));
    run_to(t + 6);
    // h = 25 out of range, before the lead and slot checks
    check(rsp_at(find_rsp(RSP_REQ, 2, 4)).status == ST_RANGE, "symbol RANGE fourth");
    t = issue(submit_req(2, 5, 0, key_at(now() + 2) + 15));
    run_to(t + 6);
    // Late and no free slot: the lead check comes first
    check(rsp_at(find_rsp(RSP_REQ, 2, 5)).status == ST_LATE, "LATE before FULL");
    t = issue(submit_req(2, 6, 0, key_at(now() + 2) + 100));
    run_to(t + 6);
    // No free slot on accelerator 0
    check(rsp_at(find_rsp(RSP_REQ, 2, 6)).status == ST_FULL && rsp_at(find_rsp(RSP_REQ, 2, 6)
          ).handle == '0, "FULL last");
    t = issue(submit_req(2, 7, 1, key_at(now() + 2) + 100));
    run_to(t + 6);
    // Accelerator 1 has its own slots
    check(rsp_at(find_rsp(RSP_REQ, 2, 7)).status == ST_OK, "other accelerator still accepts");
    t = issue(cancel_req(2, 8, make_handle(0, 5, 0)));
    run_to(t + 6);
    // Job 0:5 came from source 1
    check(rsp_at(find_rsp(RSP_REQ, 2, 8)).status == ST_BAD_HANDLE && rsp_at(find_rsp(RSP_REQ, 2, 8)
          ).handle == make_handle(0, 5, 0), "cancel from another source");
    t = issue(cancel_req(1, 40, make_handle(0, 5, 1)));
    run_to(t + 6);
    // Generation 1 differs from the slot's generation 0
    check(rsp_at(find_rsp(RSP_REQ, 1, 40)).status == ST_BAD_HANDLE,
          "cancel with a stale generation");
    t = issue(cancel_req(1, 41, make_handle(2, 0, 0)));
    run_to(t + 6);
    // Slot 0 of accelerator 2 is not live
    check(rsp_at(find_rsp(RSP_REQ, 1, 41)).status == ST_BAD_HANDLE, "cancel of a slot not live");
    check(apb_read(counter_addr(0, CntSubmitted)) == 32, "SUBMITTED0 counts the 32 accepted");
  endfunction

  // Cancel OK, cancel meeting an offer load and a drop
  function automatic void case_cancel();
    int                   t;
    int                   tc;
    int                   d;
    int                   c;
    sau_dispatch_handle_t handle;

    begin_case("cancel", 10, 1000);
    apb_write(RegAccEnable, 32'hf);
    // Accelerator 2 stays in reset from here on
    in.acc_rst_n[2] = 1'b0;

    // Cancel of a queued job
    t = issue(submit_req(1, 1, 0, key_at(now() + 2) + 1000));
    run_to(t + 6);
    handle = rsp_at(find_rsp(RSP_REQ, 1, 1)).handle;
    check(model.queue_level(0) == 1 && model.live_slots(0) == 1, "job queued");
    tc = issue(cancel_req(1, 2, handle));
    run_to(tc + 5);
    // Removed and freed at the end of tc + 4
    check(model.queue_level(0) == 0 && model.live_slots(0) == 0, "canceled job removed and freed");
    run_to(tc + 6);
    c = find_rsp(RSP_REQ, 1, 2);
    // Answered in tc + 5 with ST_OK, the request's handle and data zero
    check(c == tc + 5 && rsp_at(c).status == ST_OK && rsp_at(c).handle == handle && rsp_at(c
          ).data == 0, "cancel OK");
    tc = issue(cancel_req(1, 3, handle));
    run_to(tc + 6);
    // Slot freed before the handle check in tc + 3
    check(rsp_at(find_rsp(RSP_REQ, 1, 3)).status == ST_BAD_HANDLE,
          "second cancel finds no live slot");
    run_to(t + 2 + 1000 + 10);
    // A canceled job is never offered and sends no end message
    check(never_offered(0, 0, now() - 1) && find_rsp(RSP_END, 1, 1) == -1, "canceled job silent");

    // Cancel executing in the load cycle d + 1
    t = issue(submit_req(1, 4, 1, key_at(now() + 2) + 30));
    d = t + 32;
    run_to(t + 6);
    handle = rsp_at(find_rsp(RSP_REQ, 1, 4)).handle;
    run_to(d - 3);
    tc = issue(cancel_req(1, 5, handle));
    check(tc == d - 3, "cancel taken in d - 3");
    run_to(d + 4);
    c = find_rsp(RSP_REQ, 1, 5);
    // Executes in d + 1 as the offer loads: ST_NOT_QUEUED, and the offer stands
    check(c == d + 2 && rsp_at(c).status == ST_NOT_QUEUED, "cancel meeting the load not queued");
    check(offer_is(d + 2, 1, handle), "offer loaded despite the cancel");

    // Cancel executing in the drop cycle; accelerator 2 in reset, GRACE2 = 0
    t = issue(submit_req(3, 6, 2, key_at(now() + 2) + 30, 1'b1));
    d = t + 32;
    run_to(t + 6);
    handle = rsp_at(find_rsp(RSP_REQ, 3, 6)).handle;
    run_to(d - 2);
    tc = issue(cancel_req(3, 7, handle));
    check(tc == d - 2, "cancel taken in d - 2");
    run_to(d + 7);
    c = find_rsp(RSP_REQ, 3, 7);
    // Drop in c = d + 2 (c - d >= GRACE + 2) meets the cancel's execute cycle
    check(c == d + 3 && rsp_at(c).status == ST_NOT_QUEUED, "cancel meeting the drop not queued");
    c = find_rsp(RSP_END, 3, 6);
    // Drop ends in d + 2: pending d + 4, presented d + 5, never started so lateness 0
    check(c == d + 5 && rsp_at(c).status == ST_DROPPED && rsp_at(c).handle == handle && rsp_at(c
          ).data == 0, "drop end message");
    // No offer to an accelerator in reset
    check(never_offered(2, 0, now() - 1), "nothing offered to accelerator 2");
    // Drop event: lateness c - d - 1 = 1, source 3, logged at the end of d + 3
    check(apb_read(RegEventInfo) == ((32'(handle) << 16) | (32'd3 << 8) | (32'd2 << 4) | 32'd2),
          "EVENT_INFO: drop on accelerator 2");
    check(apb_read(RegEventData) == 1, "drop lateness 1");
    check(apb_read(counter_addr(2, CntDropped)) == 1, "DROPPED2 is 1");
    check(apb_read(RegIrqStatus) == 32'h2, "IRQ_STATUS bit of kind 2");
  endfunction

  // Backward step with a due head
  function automatic void case_backward();
    int                              t;
    int                              d;
    int                              b;
    int                              f;
    int                              c;
    logic                 [KeyW-1:0] key;
    sau_dispatch_handle_t            offered = make_handle(0, 0, 0);
    sau_dispatch_handle_t            waiting = make_handle(0, 1, 0);
    sau_dispatch_handle_t            future = make_handle(0, 2, 0);
    sau_dispatch_handle_t            dropping = make_handle(2, 0, 0);

    // Frame 261: its low 8 bits are 5
    begin_case("backward step", 261, 1000);
    apb_write(RegAccEnable, 32'hf);
    apb_write(RegIrqEnable, 32'h10);
    in.start_ready[0] = 1'b0;
    // Accelerator 2 stays in reset, so its job waits at the head unoffered
    in.acc_rst_n[2] = 1'b0;

    key = key_at(now() + 2) + 20;
    t = issue(submit_req(1, 1, 0, key));
    d = t + 22;
    b = d + 14;
    void'(issue(submit_req(1, 2, 0, key)));
    void'(issue(submit_req(1, 3, 0, {8'd5, 23'd101_000})));
    // Drop-late job due in b - 1: with GRACE2 = 0 it would drop in b + 1 = f
    void'(issue(submit_req(1, 4, 2, key_at(b - 1), 1'b1)));
    // Far job of source 5, whose reset falls in f alone
    void'(issue(submit_req(5, 5, 1, key + 100_000)));

    // T(b) = {6, 0} is behind T(b - 1) = {261, ...} but its low 31 bits lie past
    // the third job's key {5, 101000}
    run_to(b);
    frame_now = 6;
    cycle_now = 0;
    f = b + 1;
    in.src_rst_n[5] = 1'b0;
    tick();
    in.src_rst_n[5] = 1'b1;
    run_to(f);
    // The key of the far job is at or before T(b)[30:0], so it is due in b
    check(model.due_cycle(future) == b, "far job due in b");
    run_to(f + 8);
    check(model.due_cycle(future) == -1, "far job no longer live after its message");
    // Offer held from d + 2; held through the fault because it holds the offer
    check(offer_is(d + 2, 0, offered) && offer_is(f, 0, offered) && offer_is(f + 1, 0, offered),
          "held offer survives the fault");
    c = find_rsp(RSP_END, 1, 2);
    // Due job behind the head ends with ST_TIME_FAULT in f: pending f + 2, presented f + 3
    check(c == f + 3 && rsp_at(c).status == ST_TIME_FAULT && rsp_at(c).handle == waiting,
          "due job faulted");
    c = find_rsp(RSP_END, 1, 3);
    // Far job also ends in f; its message follows in round-robin order
    check(c == f + 4 && rsp_at(c).status == ST_TIME_FAULT && rsp_at(c).handle == future,
          "far job faulted");
    c = find_rsp(RSP_END, 1, 4);
    // Drop condition and fault in f: the fault ends it, message after the others
    check(c == f + 5 && rsp_at(c).status == ST_TIME_FAULT && rsp_at(c).handle == dropping,
          "fault wins over the drop");
    // Removed in f and marked killed at the end of f: no message
    check(find_rsp(RSP_END, 5, 5) == -1 && model.live_slots(1) == 0 && model.queue_level(1) == 0,
          "job killed in the fault cycle removed silently");
    check(model.queue_level(0) == 1, "only the offered job queued");
    // Event of f sets IRQ_STATUS at the end of f + 1; irq_o from f + 2
    check(!trace[f+1].irq && trace[f+2].irq, "irq_o from f + 2");
    // Time fault logged with the backward bit and T(f - 1)[31:0] = {6, 0}
    check(apb_read(RegEventInfo) == 32'h0d, "EVENT_INFO: backward time fault");
    check(apb_read(RegEventData) == (32'd6 << CycleW), "EVENT_DATA: T(f - 1)[31:0]");
    check(apb_read(RegFaultStatus) == 32'h3, "FAULT_STATUS: fault and backward step");
    // Only the fault event: no drop was logged
    check(apb_read(RegEventLevel) == 0 && apb_read(counter_addr(2, CntDropped)) == 0,
          "no drop logged");
    apb_write(RegFaultStatus, 32'h7);
    check(apb_read(RegFaultStatus) == 32'h0, "FAULT_STATUS cleared by writing ones");

    // The held offer starts once ready: lateness x - (d + 2)
    in.start_ready[0] = 1'b1;
    c = now();
    tick();
    check(trace[c].start_valid[0] && model.job_running(offered),
          "held offer starts after the fault");
    run_to(c + 3);
    check(!trace[c+1].start_valid[0], "no job behind it");
  endfunction

  // Forward steps of 2^30 - 1 and 2^30, with a cancel meeting the fault
  function automatic void case_forward();
    int                               t;
    int                               b;
    int                               f;
    int                               tc;
    int                               c;
    logic                 [TimeW-1:0] time_before;
    sau_dispatch_handle_t             first = make_handle(0, 0, 0);
    sau_dispatch_handle_t             second;

    begin_case("forward steps", 10, 1000, 64'd1 << CycleW);
    apb_write(RegAccEnable, 32'hf);
    t = issue(submit_req(1, 1, 0, key_at(now() + 2) + 5000));

    // T(b) - T(b - 1) = 2^30 - 1: legal, and the skipped key is due in b
    b = 20;
    run_to(b);
    time_before = time_at(b - 1);
    step_time(Window - 1);
    run_to(b + 6);
    check(!trace[b+1].start_valid[0] && offer_is(b + 2, 0, first), "skipped key offered in b + 2");
    check(model.peek_register(RegFaultStatus) == 0 && model.event_level() == 0,
          "no fault for 2^30 - 1");

    t = issue(submit_req(1, 2, 3, key_at(now() + 2) + 5000));
    run_to(t + 6);
    second = rsp_at(find_rsp(RSP_REQ, 1, 2)).handle;

    // T(b) - T(b - 1) = 2^30: a fault in f = b + 1; the cancel executes in f
    b = t + 30;
    f = b + 1;
    run_to(f - 4);
    tc = issue(cancel_req(1, 3, second));
    check(tc == f - 4, "cancel taken in f - 4");
    run_to(b);
    time_before = time_at(b - 1);
    step_time(Window);
    run_to(f + 6);
    c = find_rsp(RSP_REQ, 1, 3);
    // The fault ends the job; the cancel answers ST_NOT_QUEUED in f + 1
    check(c == f + 1 && rsp_at(c).status == ST_NOT_QUEUED, "cancel meeting the fault not queued");
    c = find_rsp(RSP_END, 1, 2);
    // Due in b, but no offer loads in f; ST_TIME_FAULT pending f + 2, behind
    // the cancel's response, presented f + 3
    check(c == f + 3 && rsp_at(c).status == ST_TIME_FAULT && rsp_at(c).handle == second,
          "queued job faulted");
    check(never_offered(3, 0, now() - 1), "faulted job never offered");
    // Set at the end of f + 1: fault and forward step
    check(apb_read(RegFaultStatus) == 32'h5, "FAULT_STATUS: fault and forward step");
    check(apb_read(RegEventInfo) == 32'h05, "EVENT_INFO: forward time fault");
    check(apb_read(RegEventData) == 32'(time_before + Window), "EVENT_DATA: T(f - 1)[31:0]");

    // A submit after the fault is checked against the new time
    t = issue(submit_req(1, 4, 0, key_at(now() + 2) + 20));
    run_to(t + 26);
    check(rsp_at(find_rsp(RSP_REQ, 1, 4)).status == ST_OK && trace[t+24].start_valid[0],
          "job after the fault queued and offered in d + 2");
  endfunction

  // Accelerator reset with running jobs, a done in the reset cycle
  function automatic void case_acc_reset();
    int                              t;
    int                              d;
    int                              r;
    int                              c;
    logic                 [KeyW-1:0] key;
    sau_dispatch_handle_t            first = make_handle(1, 0, 0);
    sau_dispatch_handle_t            second = make_handle(1, 1, 0);
    sau_dispatch_handle_t            third = make_handle(1, 2, 0);

    begin_case("accelerator reset", 10, 1000);
    apb_write(RegAccEnable, 32'hf);
    apb_write(RegLateLimit + 4 * 1, 32'd16);
    key = key_at(now() + 2) + 30;
    t   = issue(submit_req(2, 1, 1, key));
    d   = t + 32;
    void'(issue(submit_req(2, 2, 1, key)));
    void'(issue(submit_req(2, 3, 1, key)));

    // Ready through d + 3: starts in d + 2 and d + 3, the third offered from d + 4
    run_to(d + 4);
    in.start_ready[1] = 1'b0;
    r = d + 10;
    run_to(r - 1);
    in.acc_rst_n[1] = 1'b0;
    tick();
    in.acc_rst_n[1] = 1'b1;
    // Done for the first job in r, the reset cycle
    pulse_done(1, first, 8'd9);
    // Done for it again in r + 1: it ended in r, so stray
    pulse_done(1, first, 8'd7);
    run_to(r + 8);

    check(offer_is(d + 4, 1, third) && offer_is(r - 1, 1, third),
          "third job offered before the reset");
    // Withdrawn in r; loaded at the end of r + 1, so offered from r + 2
    check(!trace[r].start_valid[1] && !trace[r+1].start_valid[1] && offer_is(r + 2, 1, third),
          "offer withdrawn in r and back from r + 2");
    c = find_rsp(RSP_END, 2, 1);
    // Done in r ignored: ST_ACCEL_RESET ends in r, presented in r + 3, lateness 0
    check(c == r + 3 && rsp_at(c).status == ST_ACCEL_RESET && rsp_at(c).data == 0,
          "first job reset");
    c = find_rsp(RSP_END, 2, 2);
    // Second message next in slot order, lateness (d + 3) - (d + 2) = 1
    check(c == r + 4 && rsp_at(c).status == ST_ACCEL_RESET && rsp_at(c).handle == second && rsp_at(c
          ).data == 1, "second job reset");
    check(find_rsp(RSP_END, 2, 1, r + 4) == -1, "one end message for the first job");
    // Lateness 1 is within LATE_LIMIT1 = 16. Reset event of r written at the end
    // of r + 1, stray of r + 1 at the end of r + 2
    check(apb_read(RegEventLevel) == 2, "two events");
    check(apb_read(RegEventInfo) == ((32'd1 << 4) | 32'd3), "EVENT_INFO: reset of accelerator 1");
    check(apb_read(RegEventData) == 2, "reset ended two jobs");
    check(apb_read(RegEventInfo) == ((32'(first) << 16) | (32'd1 << 4) | 32'd4),
          "EVENT_INFO: stray done with its handle");
    check(apb_read(RegEventData) == 7, "stray done code");
    check(apb_read(counter_addr(1, CntReset)) == 2 && apb_read(counter_addr(1, CntStarted)) == 2,
          "RESET1 is 2, STARTED1 is 2");
  endfunction

  // Source reset with running, offered and queued jobs
  function automatic void case_src_reset();
    int                              d_first;
    int                              d_offer;
    int                              q;
    int                              c;
    int                              x;
    logic                 [KeyW-1:0] key;
    sau_dispatch_handle_t            running = make_handle(0, 0, 0);
    sau_dispatch_handle_t            offered = make_handle(0, 1, 0);
    sau_dispatch_handle_t            other = make_handle(0, 3, 0);
    sau_dispatch_handle_t            last_killed = make_handle(0, 7, 0);
    int                              levels                             [8];

    begin_case("source reset", 10, 1000);
    apb_write(RegAccEnable, 32'hf);
    // Slots in order: 0 running, 1 offered, 2 due behind it, 3 of source 4,
    // 4 to 7 far; all but slot 3 from source 3
    key     = key_at(now() + 2) + 20;
    d_first = now() + 22;
    d_offer = d_first + 10;
    void'(issue(submit_req(3, 1, 0, key)));
    void'(issue(submit_req(3, 2, 0, key + 10)));
    void'(issue(submit_req(3, 3, 0, key + 10)));
    void'(issue(submit_req(4, 4, 0, key + 5000)));
    for (int i = 0; i < 4; i++) void'(issue(submit_req(3, 5 + i, 0, key + 6000 + i)));

    // First job starts in d + 2, then the accelerator stops taking offers
    run_to(d_first + 3);
    in.start_ready[0] = 1'b0;
    q = d_offer + 6;

    // Submit with t + 4 = q: queued and killed, no response
    run_to(q - 4);
    void'(issue(submit_req(3, 9, 0, key + 7000)));
    // Submit with t + 3 = q: no effect
    void'(issue(submit_req(3, 11, 0, key + 7000)));
    // Cancel by source 4 executing in q + 2
    void'(issue(cancel_req(4, 12, other)));
    // Done of the running job in q - 1, source reset low in q - 1
    in.src_rst_n[3] = 1'b0;
    pulse_done(0, running, 8'd0);
    in.src_rst_n[3] = 1'b1;
    check(now() == q, "source 3 in reset in q");
    levels[0] = model.queue_level(0);
    // Request of source 3 taken in q: discarded
    void'(issue(submit_req(3, 10, 0, key + 7000)));
    levels[1] = model.queue_level(0);
    // Cancel of a killed job taken in q + 1, executing in q + 5
    void'(issue(cancel_req(3, 13, last_killed)));
    for (int i = 2; i < 8; i++) begin
      run_to(q + i);
      levels[i] = model.queue_level(0);
    end
    run_to(q + 10);

    // Queue at the start of q: the offered job, its due neighbour, slot 3, slots 4 to 7
    check(levels[0] == 7, $sformatf("7 queued in q (%0d)", levels[0]));
    // The killed submit of q - 4 joins at the end of q
    check(levels[1] == 8, $sformatf("8 queued in q + 1 (%0d)", levels[1]));
    // Sweep of slot 2 at the end of q + 1, cancel of slot 3 at the end of q + 2
    // in place of the sweep, then slots 4 and 5, none in q + 5 (cancel of slot 7)
    check(
        levels[2] == 7 && levels[3] == 6 && levels[4] == 5 && levels[5] == 4 && levels[6] == 4 &&
          levels[7] == 3,
        $sformatf(
        "sweep order (%0d %0d %0d %0d %0d %0d)",
        levels[2],
        levels[3],
        levels[4],
        levels[5],
        levels[6],
        levels[7]
        ));
    run_to(q + 12);
    // Slots 6, 7 and 8 swept in q + 6 to q + 8: only the offered job is left
    check(model.queue_level(0) == 1 && model.live_slots(0) == 1, "only the offered job is left");
    c = find_rsp(RSP_REQ, 4, 12);
    check(c == q + 3 && rsp_at(c).status == ST_OK, "cancel by source 4 OK");
    c = find_rsp(RSP_REQ, 3, 13);
    // Killed in q, so the cancel of q + 5 answers ST_NOT_QUEUED
    check(c == q + 6 && rsp_at(c).status == ST_NOT_QUEUED, "cancel of a killed job not queued");
    // No response for the discarded and voided requests, nor for the killed submit
    check(find_rsp(RSP_REQ, 3, 9) == -1 && find_rsp(RSP_REQ, 3, 10) == -1 && find_rsp(RSP_REQ, 3, 11
          ) == -1, "no response in or around the reset");
    // The done of q - 1 is discarded at the end of q; killed jobs end silently
    check(find_rsp(RSP_END, 3, 1) == -1 && find_rsp(RSP_END, 3, 3) == -1 && find_rsp(RSP_END, 3, 8
          ) == -1, "no end messages for the source");
    // The offered job stays offered through the reset
    check(offer_is(q, 0, offered) && offer_is(q + 10, 0, offered), "offer stays");
    // Eight accepted before q and the killed submit of q - 4
    check(apb_read(counter_addr(0, CntSubmitted)) == 9, "SUBMITTED0 counts the killed submit");

    // It starts normally: lateness x - (d + 2)
    in.start_ready[0] = 1'b1;
    x = now();
    tick();
    in.start_ready[0] = 1'b0;
    check(trace[x].start_valid[0] && model.job_running(offered), "offered job starts");
    c = now();
    pulse_done(0, offered, 8'd0);
    run_to(c + 5);
    check(rsp_at(find_rsp(RSP_END, 3, 2)).data == 64'(x - (d_offer + 2)),
          "end message after the reset");
  endfunction

  // Late starts on three accelerators in one cycle: one logged, two lost
  function automatic void case_lost();
    int              d;
    int              x;
    int              c;
    logic [KeyW-1:0] key;

    begin_case("lost events", 10, 1000);
    apb_write(RegAccEnable, 32'hf);
    in.start_ready = '0;
    key = key_at(now() + 2) + 30;
    d = now() + 32;
    for (int a = 0; a < 3; a++) void'(issue(submit_req(1, a, a, key)));
    x = d + 3;
    run_to(x);
    in.start_ready = 4'b0111;
    in.psel        = 1'b1;
    in.paddr       = ApbAddrW'(counter_addr(1, CntLate));
    tick();
    in.start_ready = '0;
    in.penable     = 1'b1;
    tick();
    in.psel    = 1'b0;
    in.penable = 1'b0;
    // Start in d + 3: lateness 1 > LATE_LIMIT 0 on accelerators 0, 1 and 2
    check(trace[x].start_valid[2:0] == 3'b111, "three starts in x");
    // LATE1 counted at the end of x + 1, so the access in x + 1 reads 0
    check(trace[x+1].prdata == 0 && !trace[x+1].pslverr, "LATE1 still 0 in x + 1");
    // Read from x + 2
    check(apb_read(counter_addr(1, CntLate)) == 1, "LATE1 is 1");
    // The FIFO takes accelerator 0's event, the other two are lost
    check(apb_read(RegLost) == 2, "LOST is 2");
    check(apb_read(RegEventLevel) == 1, "one event logged");
    check(apb_read(RegEventInfo) == ((32'(make_handle(0, 0, 0)) << 16) | (32'd1 << 8) | 32'd1),
          "accelerator 0's late start logged");
    // LOST nonzero from x + 2 raises irq_o with IRQ_ENABLE zero
    check(!trace[x+1].irq && trace[x+2].irq, "irq_o from x + 2");

    // Second burst; a LOST write in x2 + 1, the cycle of the loss, leaves 2
    key = key_at(now() + 2) + 30;
    d   = now() + 32;
    for (int a = 0; a < 3; a++) void'(issue(submit_req(1, 10 + a, a, key)));
    x = d + 3;
    run_to(x - 1);
    in.psel   = 1'b1;
    in.pwrite = 1'b1;
    in.paddr  = ApbAddrW'(RegLost);
    tick();
    in.start_ready = 4'b0111;
    tick();
    in.start_ready = '0;
    in.penable     = 1'b1;
    tick();
    in.psel    = 1'b0;
    in.penable = 1'b0;
    in.pwrite  = 1'b0;
    check(trace[x].start_valid[2:0] == 3'b111, "second burst starts in x");
    check(apb_read(RegLost) == 2, "LOST holds the loss of the write cycle");
    check(apb_read(RegEventLevel) == 2, "second burst logged one more");

    // A write outside a loss cycle clears LOST; IRQ_ENABLE is zero, so irq_o falls
    apb_write(RegLost, 32'd0);
    c = apb_cycle;
    run_to(c + 3);
    check(trace[c].irq && !trace[c+1].irq, "irq_o falls after LOST is cleared");
    check(apb_read(RegIrqStatus) == 32'h1, "IRQ_STATUS keeps kind 1");
  endfunction

  // A far key never overtakes due jobs
  function automatic void case_far_key();
    int                              t;
    int                              d;
    int                              x;
    logic                 [KeyW-1:0] key;
    sau_dispatch_handle_t            head = make_handle(0, 0, 0);
    sau_dispatch_handle_t            behind = make_handle(0, 1, 0);
    sau_dispatch_handle_t            far = make_handle(0, 2, 0);

    begin_case("far key behind due jobs", 10, 1000);
    apb_write(RegAccEnable, 32'hf);
    in.start_ready[0] = 1'b0;
    key = key_at(now() + 2) + 20;
    t = issue(submit_req(1, 1, 0, key));
    d = t + 22;
    void'(issue(submit_req(1, 2, 0, key)));
    run_to(d + 10);

    // Key 2^30 - 5 ahead of T(t + 2): inside the window, but before the due keys
    // in a plain modular compare
    key = key_at(now() + 2) + KeyW'(Window - 5);
    t   = issue(submit_req(1, 3, 0, key));
    run_to(t + 6);
    check(rsp_at(find_rsp(RSP_REQ, 1, 3)).status == ST_OK && rsp_at(find_rsp(RSP_REQ, 1, 3)
          ).handle == far, "far submit accepted");
    in.start_ready[0] = 1'b1;
    x = now();
    run_to(x + 4);
    // Both due jobs were due by T(t + 2), so the far job stands behind them:
    // the head starts in x and the second due job in x + 1
    check(offer_is(x, 0, head) && offer_is(x + 1, 0, behind) && !trace[x+2].start_valid[0],
          "due jobs start ahead of the far job");
    check(model.queue_level(0) == 1 && model.due_cycle(far) == -1, "far job left waiting");
  endfunction

  // Round robin between responses and messages, and over the message slots
  function automatic void case_round_robin();
    int                              t;
    int                              d;
    int                              e;
    int                              r;
    int                              u;
    logic                 [KeyW-1:0] key;
    sau_dispatch_handle_t            slot0 = make_handle(0, 0, 0);
    sau_dispatch_handle_t            slot1 = make_handle(0, 1, 0);
    sau_dispatch_handle_t            slot2 = make_handle(0, 2, 0);
    sau_dispatch_handle_t            other = make_handle(1, 0, 0);
    sau_dispatch_req_t               bad;

    begin_case("channel round robin", 10, 1000);
    apb_write(RegAccEnable, 32'hf);
    key = key_at(now() + 2) + 30;
    t   = issue(submit_req(1, 1, 0, key));
    d   = t + 32;
    void'(issue(submit_req(1, 2, 0, key)));
    void'(issue(submit_req(1, 3, 0, key)));
    void'(issue(submit_req(1, 4, 1, key)));
    // Starts in d + 2, d + 3 and d + 4 on accelerator 0, d + 2 on accelerator 1
    run_to(d + 8);

    // Slot 1 ends alone and its message leaves: the next pick starts at slot 2
    e = now();
    pulse_done(0, slot1, 8'd0);
    run_to(e + 5);
    check(find_rsp(RSP_END, 1, 2) == e + 3, "slot 1 message");

    // The reset ends slots 0 and 2 in r: slot 2 first, then slot 0
    r = now();
    in.acc_rst_n[0] = 1'b0;
    tick();
    in.acc_rst_n[0] = 1'b1;
    r = r + 1;
    run_to(r + 6);
    check(find_rsp(RSP_END, 1, 3) == r + 3 && rsp_at(r + 3).handle == slot2 && find_rsp(
          RSP_END, 1, 1) == r + 4 && rsp_at(r + 4).handle == slot0,
          "round robin from the slot after the last loaded");

    // Held channel: three refused requests in the FIFO, one message loaded
    in.rsp_ready = 1'b0;
    bad          = submit_req(2, 10, 0, '0);
    bad.op       = sau_dispatch_op_e'(3'd7);
    for (int i = 0; i < 3; i++) begin
      bad.tag = TagW'(10 + i);
      void'(issue(bad));
    end
    e = now();
    pulse_done(1, other, 8'd0);
    run_to(e + 6);
    u = now();
    in.rsp_ready = 1'b1;
    run_to(u + 7);
    // Last taken a response, so the message follows it; then alternate while
    // both hold an entry
    check(trace[u].rsp.kind == RSP_REQ && trace[u].rsp.tag == 10, "held response taken first");
    check(trace[u+1].rsp_valid && trace[u+1].rsp.kind == RSP_END && trace[u+1].rsp.handle == other,
          "message next");
    check(
        trace[u+2].rsp.kind == RSP_REQ && trace[u+2].rsp.tag == 11 &&
          trace[u+3].rsp.kind == RSP_REQ && trace[u+3].rsp.tag == 12 && !trace[u+4].rsp_valid,
        "responses drain after the only message");
  endfunction

  // Register map
  function automatic void case_registers();
    begin_case("registers", 10, 1000);
    check(apb_read(RegId) == 32'h5344_0100 && !apb_error, "ID");
    // 32 sources, 4 accelerators, 32 slots, 32 symbol entries
    check(apb_read(RegConfig) == 32'h2020_0420, "CONFIG");
    check(apb_read(RegHsfCycles) == 225_000 && apb_read(RegHsfCount) == 20 && apb_read(RegSymCount
          ) == 14, "half-subframe reset values");
    void'(apb_read('h018));
    check(apb_error && trace[apb_cycle].prdata == 0, "unmapped read errors");
    void'(apb_read('h114));
    check(apb_error, "gap after the counters of accelerator 0 unmapped");
    void'(apb_read(RegSymStart + 4 * 32));
    check(apb_error, "symbol entry 32 unmapped");
    apb_write(RegId, 32'h0);
    check(apb_error, "write to ID errors");
    check(apb_read(RegId) == 32'h5344_0100, "ID unchanged");
    apb_write(RegQueueLevel, 32'hffff);
    check(apb_error, "write to QUEUE_LEVEL0 errors");
    apb_write(RegEventData, 32'h1);
    check(apb_error, "write to EVENT_DATA errors");
    apb_write(RegHsfCount, 32'hffff_ffff);
    check(!apb_error && apb_read(RegHsfCount) == 32'h1f, "bits beyond a field read zero");
    apb_write(RegGrace + 4 * 3, 32'h1234_5678, 4'h1);
    check(apb_read(RegGrace + 4 * 3) == 32'h5678, "partial strobes write all bytes");
    apb_write(RegAccEnable, 32'hff);
    check(apb_read(RegAccEnable) == 32'hf, "ACC_ENABLE has num_acc bits");
    apb_write(RegSymStart + 4 * 31, 32'hfff_ffff);
    check(apb_read(RegSymStart + 4 * 31) == 32'h3_ffff, "SYM_START31 has 18 bits");
    begin
      bit ready_always = 1'b1;
      foreach (trace[c]) ready_always &= trace[c].pready;
      check(ready_always, "pready high in every cycle");
    end
  endfunction

  // Formal size: 2 accelerators, 4 slots, response FIFO of 2
  function automatic void case_formal_size();
    int t;
    int taken[$];

    model = new(DispatchFormalCfg);
    begin_case("formal size", 10, 1000);
    check(apb_read(RegConfig) == 32'h0404_0202, "CONFIG at the formal size");
    void'(apb_read(RegGrace + 4 * 2));
    check(apb_error, "GRACE2 unmapped with two accelerators");
    apb_write(RegAccEnable, 32'h3);

    // Ready while FIFO entries plus requests of the last four cycles number
    // below 2: taken in t, t + 1, then t + 6, t + 7
    in.req_valid = 1'b1;
    for (int i = 0; i < 14; i++) begin
      in.req = submit_req(1, taken.size(), 0, key_at(now() + 2) + 1000);
      tick();
      if (trace[now()-1].req_ready) taken.push_back(now() - 1);
      if (taken.size() == 6) break;
    end
    in.req_valid = 1'b0;
    check(
        taken.size() == 6 && taken[1] == taken[0] + 1 && taken[2] == taken[0] + 6 &&
          taken[3] == taken[0] + 7 && taken[4] == taken[0] + 12,
        "two requests every six cycles");
    run_to(now() + 8);
    // Four slots: the fifth is refused
    check(rsp_at(find_rsp(RSP_REQ, 1, 3)).status == ST_OK && rsp_at(find_rsp(RSP_REQ, 1, 4)
          ).status == ST_FULL, "fifth submit FULL");
    t = issue(submit_req(1, 20, 2, key_at(now() + 2) + 1000));
    run_to(t + 6);
    check(rsp_at(find_rsp(RSP_REQ, 1, 20)).status == ST_RANGE, "accelerator 2 out of range");
    model = new(DispatchFullCfg);
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    passed = 0;
    failed = 0;
    model  = new(DispatchFullCfg);

    case_single();
    case_equal_keys();
    case_min_lead();
    case_window();
    case_frame_reload();
    case_symbol();
    case_full_and_order();
    case_cancel();
    case_backward();
    case_forward();
    case_acc_reset();
    case_src_reset();
    case_lost();
    case_far_key();
    case_round_robin();
    case_registers();
    case_formal_size();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dispatch model self-test failed");
    $finish;
  end

endmodule
