// ============================================================================
// tb_model_selftest.sv
// Directed self-check of the reference model
// ============================================================================
module tb_model_selftest;

  import sau_pkg::*;
  import sau_tb_types_pkg::*;
  import sau_ref_model_pkg::*;

  sau_ref_model   model;
  sau_cycle_in_t  in;
  sau_cycle_out_t trace [$];
  logic [19:0]    known_trace [$];
  int             passed;
  int             failed;
  int             reset_cycle;
  int             access_cycle;

  localparam logic [31:0] QuietLimit = 32'd100_000;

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

  // Outputs of the current cycle, then the edge that ends it
  function automatic void tick();
    trace.push_back(model.predict(in));
    known_trace.push_back(model.rsp_data_known());
    model.step(in);
  endfunction

  function automatic int current();
    return trace.size();
  endfunction

  function automatic void run_to(int c);
    while (trace.size() < c) tick();
  endfunction

  function automatic void idle_inputs();
    in           = '0;
    in.rst_n     = 1'b1;
    in.req_rst_n = '1;
    in.pstrb     = 4'hf;
  endfunction

  function automatic void block_reset();
    idle_inputs();
    in.rst_n = 1'b0;
    tick();
    tick();
    in.rst_n    = 1'b1;
    reset_cycle = current();
  endfunction

  function automatic sau_req_t make_req(sau_op_e op, logic [15:0] addr,
                                        logic [63:0] data = '0, logic size64 = 1'b1,
                                        logic [63:0] cmp = '0);
    sau_req_t req;
    req.op     = op;
    req.size64 = size64;
    req.addr   = addr;
    req.data   = data;
    req.cmp    = cmp;
    return req;
  endfunction

  // Present a request until its handshake and return the handshake cycle
  function automatic int issue(int r, sau_req_t req);
    int c;
    in.req_valid[r] = 1'b1;
    in.req[r]       = req;
    forever begin
      c = current();
      tick();
      if (trace[c].req_ready[r]) break;
    end
    in.req_valid[r] = 1'b0;
    return c;
  endfunction

  // First response of a port in [from, to], or -1
  function automatic int find_rsp(int r, int from, int to);
    run_to(to + 1);
    for (int c = from; c <= to; c++) begin
      if (trace[c].rsp_valid[r]) return c;
    end
    return -1;
  endfunction

  function automatic int find_bcast(int b, int from, int to);
    run_to(to + 1);
    for (int c = from; c <= to; c++) begin
      if (trace[c].bcast[b].valid) return c;
    end
    return -1;
  endfunction

  // Issue, then expect the response exactly five cycles after the handshake
  function automatic sau_rsp_t call(int r, sau_req_t req, string text);
    int t;
    int c;
    t = issue(r, req);
    c = find_rsp(r, t + 1, t + 8);
    check(c == t + 5, $sformatf("%s: response in t+%0d, expected t+5", text, c - t));
    if (c < 0) return '0;
    return trace[c].rsp[r];
  endfunction

  function automatic logic [31:0] apb_read(logic [11:0] addr, output bit error);
    int c;
    in.psel    = 1'b1;
    in.penable = 1'b0;
    in.pwrite  = 1'b0;
    in.paddr   = addr;
    tick();
    in.penable = 1'b1;
    forever begin
      c = current();
      tick();
      if (trace[c].pready) break;
    end
    in.psel      = 1'b0;
    in.penable   = 1'b0;
    error        = trace[c].pslverr;
    access_cycle = c;
    return trace[c].prdata;
  endfunction

  // Returns the number of access cycles
  function automatic int apb_write(logic [11:0] addr, logic [31:0] data, output bit error);
    int first;
    int c;
    in.psel    = 1'b1;
    in.penable = 1'b0;
    in.pwrite  = 1'b1;
    in.paddr   = addr;
    in.pwdata  = data;
    tick();
    in.penable = 1'b1;
    first      = current();
    forever begin
      c = current();
      tick();
      if (trace[c].pready || c > first + 50) break;
    end
    in.psel    = 1'b0;
    in.penable = 1'b0;
    in.pwrite    = 1'b0;
    error        = trace[c].pslverr;
    access_cycle = c;
    return c - first + 1;
  endfunction

  // Wait for a drain request and acknowledge it; returns the ack cycle
  function automatic int drain(int r);
    int limit;
    limit = current() + 40;
    while (!model.predict(in).drain_req[r] && current() < limit) tick();
    in.drain_ack[r] = 1'b1;
    tick();
    in.drain_ack[r] = 1'b0;
    return current() - 1;
  endfunction

  // Acknowledge the pending drain request of a port in cycle d
  function automatic void drain_at(int r, int d);
    run_to(d);
    check(model.predict(in).drain_req[r], $sformatf("drain request of port %0d high in %0d", r, d));
    in.drain_ack[r] = 1'b1;
    tick();
    in.drain_ack[r] = 1'b0;
  endfunction

  function automatic void set_reg(int addr, logic [31:0] data);
    bit error;
    void'(apb_write(12'(addr), data, error));
    check(!error, $sformatf("write of register 0x%03h accepted", addr));
  endfunction

  function automatic logic [31:0] get_reg(int addr);
    bit          error;
    logic [31:0] data;
    data = apb_read(12'(addr), error);
    check(!error, $sformatf("read of register 0x%03h accepted", addr));
    return data;
  endfunction

  // Starvation flag high in exactly the listed cycles of [from, to]
  function automatic bit starve_in(int from, int to, int first_high, int last_high);
    run_to(to + 1);
    for (int c = from; c <= to; c++) begin
      if (trace[c].starve != (c >= first_high && c <= last_high)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Pop the head of the event FIFO and compare it
  function automatic void expect_event(int lock, int ticket, int requester, bit hold,
                                       int length, string text);
    logic [31:0] word;
    logic [31:0] cycles;
    word   = get_reg(RegEventLock);
    cycles = get_reg(RegEventWait);
    check(word == {7'd0, hold, 3'd0, 5'(requester), 8'(ticket), 8'(lock)} &&
          cycles == 32'(length),
          $sformatf("%s: event 0x%08h length %0d, expected lock %0d ticket %0d requester %0d length %0d",
                    text, word, cycles, lock, ticket, requester, length));
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  sau_rsp_t    rsp;
  int          t;
  int          c;
  int          d;
  int          x;
  int          w;
  bit          error;
  logic [31:0] value;
  logic [31:0] class1_base;

  initial begin
    passed = 0;
    failed = 0;
    model  = new();

    // Ready after block reset
    block_reset();
    in.req_valid[0] = 1'b1;
    in.req[0]       = make_req(OP_FETCH_OR, 16'h0040);
    tick();
    check(trace[reset_cycle].req_ready == '0, "no port is ready in the first cycle after reset");
    tick();
    check(trace[reset_cycle + 1].req_ready == '1, "every port is ready one cycle after reset");
    in.req_valid[0] = 1'b0;
    c = find_rsp(0, reset_cycle + 1, reset_cycle + 10);
    check(c == reset_cycle + 6, "request presented in R is answered in R+6");
    check(c > 0 && known_trace[c][0] == 1'b0, "never-written word answers unknown data");

    // Uncontended atomics
    rsp = call(3, make_req(OP_SWAP, 16'h0100, 64'h0123_4567_89ab_cdef), "swap");
    rsp = call(3, make_req(OP_FETCH_ADD, 16'h0100, 64'd1), "fetch-add");
    check(rsp.status == ST_OK && rsp.data == 64'h0123_4567_89ab_cdef, "fetch-add returns old value");
    rsp = call(3, make_req(OP_FETCH_OR, 16'h0100, 64'd0), "fetch-or");
    check(rsp.data == 64'h0123_4567_89ab_cdf0, "fetch-add stored old + 1");

    // Failing and succeeding compare-and-swap
    rsp = call(5, make_req(OP_SWAP, 16'h0200, 64'h1111), "swap");
    rsp = call(5, make_req(OP_CAS, 16'h0200, 64'h3333, 1'b1, 64'h2222), "cas fail");
    check(rsp.status == ST_OK && rsp.data == 64'h1111, "failed cas returns old value");
    rsp = call(5, make_req(OP_FETCH_OR, 16'h0200), "read after failed cas");
    check(rsp.data == 64'h1111, "failed cas leaves the word unchanged");
    rsp = call(5, make_req(OP_CAS, 16'h0200, 64'h4444, 1'b1, 64'h1111), "cas pass");
    check(rsp.data == 64'h1111, "successful cas returns old value");
    rsp = call(5, make_req(OP_FETCH_OR, 16'h0200), "read after cas");
    check(rsp.data == 64'h4444, "successful cas stores new value");

    // 32-bit operation on the upper half
    rsp = call(6, make_req(OP_SWAP, 16'h0300, 64'h1111_2222_3333_4444), "swap");
    rsp = call(6, make_req(OP_FETCH_ADD, 16'h0304, 64'hffff_ffff_0000_0001, 1'b0), "32-bit add");
    check(rsp.data == 64'h0000_0000_1111_2222, "32-bit add returns old upper half");
    rsp = call(6, make_req(OP_FETCH_OR, 16'h0300), "read after 32-bit add");
    check(rsp.data == 64'h1111_2223_3333_4444, "32-bit add changes the upper half only");
    rsp = call(6, make_req(OP_SMIN, 16'h0300, 64'h8000_0000, 1'b0), "32-bit smin");
    check(rsp.data == 64'h3333_4444, "32-bit smin returns old lower half");
    rsp = call(6, make_req(OP_FETCH_OR, 16'h0300), "read after smin");
    check(rsp.data == 64'h1111_2223_8000_0000, "32-bit smin takes the negative operand");

    // Error path
    rsp = call(7, make_req(OP_FETCH_ADD, 16'h0104), "misaligned");
    check(rsp.status == ST_MISALIGNED && rsp.data == '0, "misaligned 64-bit access");
    rsp = call(7, make_req(sau_op_e'(5'h0f), 16'h0000), "bad op");
    check(rsp.status == ST_BAD_OP, "unknown opcode");
    rsp = call(7, make_req(OP_TAKE, 16'h0100), "lock range");
    check(rsp.status == ST_RANGE, "lock number above 255");

    // Same word from two ports in one cycle: round robin, then forwarding
    rsp = call(8, make_req(OP_SWAP, 16'h0400, 64'd100), "swap");
    in.req_valid[8] = 1'b1;
    in.req[8]       = make_req(OP_FETCH_ADD, 16'h0400, 64'd1);
    in.req_valid[9] = 1'b1;
    in.req[9]       = make_req(OP_FETCH_ADD, 16'h0400, 64'd1);
    t = current();
    tick();
    in.req_valid[8] = 1'b0;
    in.req_valid[9] = 1'b0;
    c = find_rsp(9, t + 1, t + 8);
    check(c == t + 5 && trace[c].rsp[9].data == 64'd100, "lane 0 searches from port 9 after port 8");
    c = find_rsp(8, t + 1, t + 8);
    check(c == t + 6 && trace[c].rsp[8].data == 64'd101, "port 8 follows one cycle later");

    // Uncontended take
    rsp = call(2, make_req(OP_TAKE, 16'd5), "take");
    check(rsp.status == ST_OK && rsp.data == 64'h100, "free lock is granted with ticket 0");

    // Release, drain and broadcast
    t = issue(2, make_req(OP_RELEASE, 16'd5));
    run_to(t + 6);
    check(!trace[t + 3].drain_req[2] && trace[t + 4].drain_req[2],
          "drain request rises three cycles after the release is accepted");
    check(trace[t + 5].rsp_valid[2] && trace[t + 5].rsp[2].status == ST_OK, "release answered");
    d = drain(2);
    c = find_bcast(1, d + 1, d + 8);
    check(c == d + 4, $sformatf("broadcast d+%0d after the drain ack, expected d+4", c - d));
    check(c > 0 && trace[c].bcast[1].lock == 8'd5 && trace[c].bcast[1].serving == 8'd1,
          "broadcast carries lock 5 serving 1");
    check(!trace[d + 1].drain_req[2], "drain request falls after the ack");

    // One skip adds one cycle
    rsp = call(0, make_req(OP_TAKE, 16'd8), "take");
    check(rsp.data == 64'h100, "first take of lock 8 granted");
    t = issue(1, make_req(OP_TAKE, 16'd8));
    t = issue(4, make_req(OP_TAKE, 16'd8));
    c = find_rsp(4, t + 1, t + 8);
    check(c > 0 && trace[c].rsp[4].data == 64'd2, "third take waits with ticket 2");
    rsp = call(1, make_req(OP_CANCEL, 16'd8), "cancel");
    check(rsp.status == ST_OK && rsp.data == 64'd1, "cancel returns ticket 1");
    rsp = call(1, make_req(OP_TAKE, 16'd8), "take after cancel");
    check(rsp.status == ST_CANCEL_PENDING, "take refused while the canceled ticket is pending");
    rsp = call(0, make_req(OP_RELEASE, 16'd8), "release");
    d = drain(0);
    c = find_bcast(0, d + 1, d + 8);
    check(c == d + 5, $sformatf("broadcast after one skip in d+%0d, expected d+5", c - d));
    check(c > 0 && trace[c].bcast[0].serving == 8'd2, "skip lands on ticket 2");
    rsp = call(4, make_req(OP_RELEASE, 16'd8), "release by new owner");
    check(rsp.status == ST_OK, "ticket 2 owns lock 8 after the skip");
    rsp = call(0, make_req(OP_RELEASE, 16'd8), "release by old owner");
    check(rsp.status == ST_NOT_HELD, "releasing lock cannot be released again");

    // Waiting take answered as granted
    rsp = call(0, make_req(OP_TAKE, 16'd12), "take");
    rsp = call(0, make_req(OP_RELEASE, 16'd12), "release");
    while (!model.predict(in).drain_req[0]) tick();
    t = issue(3, make_req(OP_TAKE, 16'd12));
    run_to(t + 1);
    in.drain_ack[0] = 1'b1;
    tick();
    in.drain_ack[0] = 1'b0;
    c = find_rsp(3, t + 1, t + 8);
    check(c == t + 5 && trace[c].rsp[3].data == 64'h101, "waiting take upgraded to granted");
    check(trace[t + 5].bcast[0].valid && trace[t + 5].bcast[0].serving == 8'd1,
          "broadcast in the take response cycle");

    // Waiting take whose broadcast comes one cycle too late
    rsp = call(0, make_req(OP_TAKE, 16'd16), "take");
    rsp = call(0, make_req(OP_RELEASE, 16'd16), "release");
    while (!model.predict(in).drain_req[0]) tick();
    t = issue(3, make_req(OP_TAKE, 16'd16));
    run_to(t + 2);
    in.drain_ack[0] = 1'b1;
    tick();
    in.drain_ack[0] = 1'b0;
    c = find_rsp(3, t + 1, t + 8);
    check(c == t + 5 && trace[c].rsp[3].data == 64'h001, "late broadcast leaves the take waiting");
    c = find_bcast(0, t + 1, t + 8);
    check(c == t + 6, "broadcast one cycle after the take response");

    // Age before requester number on a busy bank
    rsp = call(0, make_req(OP_TAKE, 16'd32), "take");
    rsp = call(0, make_req(OP_RELEASE, 16'd32), "release");
    while (!model.predict(in).drain_req[0]) tick();
    d = current();
    in.drain_ack[0] = 1'b1;
    in.req_valid[7] = 1'b1;
    in.req[7]       = make_req(OP_TAKE, 16'd36);
    tick();
    in.drain_ack[0] = 1'b0;
    in.req_valid[7] = 1'b0;
    in.req_valid[1] = 1'b1;
    in.req[1]       = make_req(OP_TAKE, 16'd40);
    tick();
    in.req_valid[1] = 1'b0;
    check(find_bcast(0, d + 1, d + 8) == d + 4, "completion wins the tie with an equal head");
    check(find_rsp(7, d + 1, d + 12) == d + 8, "older head of port 7 goes first");
    check(find_rsp(1, d + 1, d + 12) == d + 9, "younger head of port 1 goes second");

    // Requester reset kills a take in flight
    t = issue(10, make_req(OP_TAKE, 16'd20));
    in.req_rst_n[10] = 1'b0;
    tick();
    in.req_rst_n[10] = 1'b1;
    c = find_rsp(10, t + 1, t + 8);
    check(c < 0, "killed take is never answered");
    check(!trace[t + 2].req_ready[10] && trace[t + 3].req_ready[10],
          "port ready low only while in reset");
    rsp = call(11, make_req(OP_TAKE, 16'd20), "take after kill");
    check(rsp.data == 64'h100, "killed take left no ticket behind");

    // Doorbell ring and interrupt
    rsp = call(0, make_req(OP_DB_ENABLE, 16'h0020, 64'h8), "enable");
    check(rsp.data == 64'd0, "enable returns the old mask");
    t = issue(0, make_req(OP_DB_RING, 16'h0023));
    run_to(t + 6);
    check(!trace[t + 3].db_irq[1] && trace[t + 4].db_irq[1], "interrupt two cycles after the ring");
    rsp = call(0, make_req(OP_DB_CLAIM, 16'h0020), "claim");
    check(rsp.data == 64'h8, "claim returns the pending doorbell");
    run_to(current() + 3);
    check(!trace[current() - 1].db_irq[1], "interrupt falls after the claim");

    // Time base read
    t = issue(0, make_req(OP_TIME_READ, 16'h0000));
    c = find_rsp(0, t + 1, t + 8);
    check(c > 0 && trace[c].rsp[0].data == 64'(t) + 64'd2 - 64'(reset_cycle), "time read returns T(a+1)");

    // Timed doorbell
    rsp = call(0, make_req(OP_DB_ENABLE, 16'h0040, 64'h1), "enable");
    t = current();
    c = issue(0, make_req(OP_DB_ARM, 16'h0040, 64'(t) + 64'd100 - 64'(reset_cycle)));
    check(c == t, "arm taken at once");
    run_to(t + 110);
    check(!trace[t + 101].db_irq[2] && trace[t + 102].db_irq[2],
          "timed doorbell interrupt two cycles after the compare");

    // Register port
    value = apb_read(12'h000, error);
    check(value == 32'h5341_0100 && !error, "ID register");
    value = apb_read(12'h00c, error);
    check(error, "unmapped read answers with an error");
    c = apb_write(12'h010, 32'h0000_000c, error);
    check(c == 4 && !error, "inspect completes three cycles after its first access cycle");
    value = apb_read(12'h018, error);
    check(value == 32'h0102_0301, $sformatf("INSPECT0 of lock 12 is 0x%08h", value));
    set_reg(RegCtrl, 32'd2);
    c = apb_write(12'h010, 32'h0001_050c, error);
    check(error, "stale force-advance answers with an error");
    t = access_cycle;
    run_to(t + 2);
    check(!trace[t].sup_irq && trace[t + 1].sup_irq,
          "refused command raises the supervisor interrupt one cycle after pready");
    value = apb_read(12'h014, error);
    check(value == 32'(ST_STALE), "CMD_STATUS holds ST_STALE");
    check((get_reg(RegIrqStatus) & 32'd2) == 32'd2, "IRQ_STATUS[1] set by the refused command");
    set_reg(RegIrqStatus, 32'd2);
    set_reg(RegCtrl, 32'd0);

    // Waiter reset: its ticket is skipped
    rsp = call(0, make_req(OP_TAKE, 16'd44), "take");
    rsp = call(12, make_req(OP_TAKE, 16'd44), "take");
    check(rsp.data == 64'd1, "port 12 waits with ticket 1");
    rsp = call(13, make_req(OP_TAKE, 16'd44), "take");
    in.req_rst_n[12] = 1'b0;
    tick();
    in.req_rst_n[12] = 1'b1;
    rsp = call(0, make_req(OP_RELEASE, 16'd44), "release");
    d = drain(0);
    c = find_bcast(0, d + 1, d + 8);
    check(c == d + 5 && trace[c].bcast[0].serving == 8'd2, "ticket of the reset waiter skipped");

    // Force-advance hands the lock to the next waiter
    rsp = call(14, make_req(OP_TAKE, 16'd48), "take");
    rsp = call(15, make_req(OP_TAKE, 16'd48), "take");
    t = current() + 1;
    c = apb_write(12'h010, 32'h0001_0030, error);
    check(c == 4 && !error, "force-advance completes three cycles after its first access cycle");
    c = find_bcast(0, t + 1, t + 8);
    check(c == t + 4 && trace[c].bcast[0].serving == 8'd1, "force-advance broadcast in w+4");
    rsp = call(14, make_req(OP_RELEASE, 16'd48), "release by old holder");
    check(rsp.status == ST_NOT_OWNER, "old holder refused after force-advance");
    rsp = call(15, make_req(OP_RELEASE, 16'd48), "release by new holder");
    check(rsp.status == ST_OK, "waiter owns the lock after force-advance");

    // Frame pulse fires a doorbell whose compare value it skipped
    rsp = call(0, make_req(OP_DB_ENABLE, 16'h0060, 64'h2), "enable");
    t = current();
    c = issue(0, make_req(OP_DB_ARM, 16'h0061, 64'(t) + 64'd50 - 64'(reset_cycle)));
    run_to(t + 10);
    d = current();
    in.frame_pulse = 1'b1;
    tick();
    in.frame_pulse = 1'b0;
    run_to(t + 20);
    check(!trace[t + 12].db_irq[3] && trace[t + 13].db_irq[3], "reload fires the doorbell in p+1");
    t = issue(0, make_req(OP_TIME_READ, 16'h0000));
    c = find_rsp(0, t + 1, t + 8);
    check(c > 0 && trace[c].rsp[0].data == {41'd1, 23'(t + 2 - (d + 1))},
          "time base restarts the cycle count after the pulse");

    // Hold limit of 10 on a take granted in x
    c = apb_write(12'h050, 32'd10, error);
    t = issue(16, make_req(OP_TAKE, 16'd52));
    check(starve_in(t + 2, t + 18, t + 14, t + 14), "starvation flag in x+12 for a hold limit of 10");
    value = apb_read(12'h030, error);
    check(value[0] == 1'b1, "fairness event logged in IRQ_STATUS");

    // ========================================================================
    // Force-advance of a releasing lock
    // ========================================================================
    // Port 17 releases lock 56 and then lock 57 while the drain request for
    // lock 56 is high. The force-advance of lock 57 drops its release before
    // any request covers it, so the request never rises again for it.
    rsp = call(17, make_req(OP_TAKE, 16'd56), "take");
    check(rsp.data == 64'h100, "port 17 holds lock 56 with ticket 0");
    rsp = call(17, make_req(OP_TAKE, 16'd57), "take");
    check(rsp.data == 64'h100, "port 17 holds lock 57 with ticket 0");
    rsp = call(18, make_req(OP_TAKE, 16'd57), "take");
    check(rsp.data == 64'd1, "port 18 waits on lock 57 with ticket 1");
    t = issue(17, make_req(OP_RELEASE, 16'd56));
    run_to(t + 5);
    check(trace[t + 4].drain_req[17], "drain request covers the release of lock 56");
    rsp = call(17, make_req(OP_RELEASE, 16'd57), "release");
    check(rsp.status == ST_OK, "release of lock 57 accepted while the request is high");
    c = apb_write(12'h010, 32'h0001_0039, error);
    w = access_cycle;
    check(c == 4 && !error, "force-advance of lock 57 acts");
    check(find_bcast(1, w - 2, w + 4) == w + 1 && trace[w + 1].bcast[1].lock == 8'd57 &&
          trace[w + 1].bcast[1].serving == 8'd1, "force-advance hands lock 57 to ticket 1");
    d = drain(17);
    c = find_bcast(0, d + 1, d + 8);
    check(c == d + 4 && trace[c].bcast[0].lock == 8'd56 && trace[c].bcast[0].serving == 8'd1,
          "acknowledgment completes the release of lock 56");
    check(find_bcast(1, d + 1, d + 30) < 0, "dropped release of lock 57 completes nothing");
    value = '0;
    for (int i = d + 1; i < d + 30; i++) value[0] |= trace[i].drain_req[17];
    check(value[0] == 1'b0, "release dropped before any request covers it raises none");
    rsp = call(17, make_req(OP_RELEASE, 16'd57), "release by old holder");
    check(rsp.status == ST_NOT_OWNER, "old holder refused after the drop");
    rsp = call(18, make_req(OP_RELEASE, 16'd57), "release by new holder");
    check(rsp.status == ST_OK, "port 18 owns lock 57");
    d = drain(18);
    check(find_bcast(1, d + 1, d + 8) == d + 4, "release of the new holder completes normally");

    // Release of lock 60 dropped while the request covering it is high. The
    // acknowledgment completes nothing, so a take on lock 24 of the same bank
    // presented with it is accepted at once. A completion of port 17 would
    // win the tie and delay the take by two cycles.
    rsp = call(17, make_req(OP_TAKE, 16'd60), "take");
    check(rsp.data == 64'h100, "port 17 holds lock 60 with ticket 0");
    rsp = call(18, make_req(OP_TAKE, 16'd60), "take");
    check(rsp.data == 64'd1, "port 18 waits on lock 60 with ticket 1");
    t = issue(17, make_req(OP_RELEASE, 16'd60));
    run_to(t + 6);
    check(!trace[t + 3].drain_req[17] && trace[t + 4].drain_req[17],
          "drain request covers the release from t+4");
    c = apb_write(12'h010, 32'h0001_003c, error);
    w = access_cycle;
    check(c == 4 && !error, "force-advance of lock 60 acts");
    c = find_bcast(0, w - 2, w + 4);
    check(c == w + 1 && trace[c].bcast[0].lock == 8'd60 && trace[c].bcast[0].serving == 8'd1,
          "force-advance hands lock 60 to ticket 1");
    run_to(w + 4);
    d = current();
    check(trace[d - 1].drain_req[17], "drain request stays high after the drop");
    in.drain_ack[17] = 1'b1;
    in.req_valid[19] = 1'b1;
    in.req[19]       = make_req(OP_TAKE, 16'd24);
    tick();
    in.drain_ack[17] = 1'b0;
    in.req_valid[19] = 1'b0;
    check(trace[d].req_ready[19], "take of lock 24 taken with the acknowledgment");
    c = find_rsp(19, d + 1, d + 12);
    check(c == d + 5 && trace[c].rsp[19].data == 64'h100,
          $sformatf("take of lock 24 answered in d+%0d, expected d+5", c - d));
    check(find_bcast(0, d + 1, d + 12) < 0, "acknowledgment of a dropped release broadcasts nothing");
    value = '0;
    for (int i = d + 1; i < d + 12; i++) value[0] |= trace[i].drain_req[17];
    check(value[0] == 1'b0, "drain request falls after the acknowledgment and stays low");
    rsp = call(18, make_req(OP_RELEASE, 16'd60), "release by new holder");
    check(rsp.status == ST_OK, "port 18 owns lock 60");

    // Release of lock 64 taken in t, executed in t+2 and dropped by a
    // force-advance checked in t+3. The entry is still queued in t+3, so the
    // request rises in t+4 and its acknowledgment completes nothing.
    rsp = call(17, make_req(OP_TAKE, 16'd64), "take");
    rsp = call(18, make_req(OP_TAKE, 16'd64), "take");
    check(rsp.data == 64'd1, "port 18 waits on lock 64 with ticket 1");
    t = current();
    in.req_valid[17] = 1'b1;
    in.req[17]       = make_req(OP_RELEASE, 16'd64);
    in.psel          = 1'b1;
    in.pwrite        = 1'b1;
    in.paddr         = 12'(RegCmd);
    in.pwdata        = 32'h0001_0040;
    tick();
    in.req_valid[17] = 1'b0;
    in.penable       = 1'b1;
    do tick(); while (!trace[current() - 1].pready && current() < t + 20);
    in.psel    = 1'b0;
    in.penable = 1'b0;
    in.pwrite  = 1'b0;
    check(trace[t].req_ready[17], "release taken in t");
    check(current() - 1 == t + 4 && !trace[t + 4].pslverr,
          "force-advance accepted in t+2 completes in t+4");
    run_to(t + 8);
    check(trace[t + 5].rsp_valid[17] && trace[t + 5].rsp[17].status == ST_OK,
          "dropped release still answered ST_OK");
    check(find_bcast(0, t + 1, t + 8) == t + 5 && trace[t + 5].bcast[0].lock == 8'd64 &&
          trace[t + 5].bcast[0].serving == 8'd1, "force-advance hands lock 64 to ticket 1 in t+5");
    check(!trace[t + 3].drain_req[17] && trace[t + 4].drain_req[17] && trace[t + 7].drain_req[17],
          "drain request rises in t+4 for the release dropped in t+3");
    d = current();
    in.drain_ack[17] = 1'b1;
    in.req_valid[19] = 1'b1;
    in.req[19]       = make_req(OP_TAKE, 16'd28);
    tick();
    in.drain_ack[17] = 1'b0;
    in.req_valid[19] = 1'b0;
    c = find_rsp(19, d + 1, d + 12);
    check(c == d + 5 && trace[c].rsp[19].data == 64'h100,
          $sformatf("take of lock 28 answered in d+%0d, expected d+5", c - d));
    check(find_bcast(0, d + 1, d + 12) < 0 && !trace[d + 1].drain_req[17],
          "acknowledgment after a drop in the first queued cycle completes nothing");
    rsp = call(18, make_req(OP_RELEASE, 16'd64), "release by new holder");
    check(rsp.status == ST_OK, "port 18 owns lock 64");

    // ========================================================================
    // Memory write and block reset
    // ========================================================================
    // Fetch-add taken in t executes in t+4 and answers in t+5. A block reset
    // from t+5 on discards the write, one from t+6 on keeps it.
    rsp = call(3, make_req(OP_SWAP, 16'h0500, 64'd700), "swap");
    t = issue(3, make_req(OP_FETCH_ADD, 16'h0500, 64'd1));
    run_to(t + 5);
    block_reset();
    check(!trace[t + 5].rsp_valid[3], "no response in the reset cycle");
    rsp = call(3, make_req(OP_FETCH_OR, 16'h0500), "read after the reset");
    check(rsp.data == 64'd700, "block reset in a+4 leaves the old word");
    t = issue(3, make_req(OP_FETCH_ADD, 16'h0500, 64'd1));
    run_to(t + 6);
    check(trace[t + 5].rsp_valid[3] && trace[t + 5].rsp[3].data == 64'd700,
          "fetch-add answered in a+4");
    block_reset();
    rsp = call(3, make_req(OP_FETCH_OR, 16'h0500), "read after the reset");
    check(rsp.data == 64'd701, "block reset in a+5 keeps the write");

    // ========================================================================
    // Fairness monitor
    // ========================================================================
    // Class 1 has a wait limit of 6 (locks 1, 5, 9, 13, 40, 44), class 2 a
    // hold limit of 8 (lock 2), class 3 a wait limit of 100 (lock 3).
    block_reset();
    for (int k = 0; k < 4; k++) begin
      set_reg(RegWaitLimit + 4 * k, QuietLimit);
      set_reg(RegHoldLimit + 4 * k, QuietLimit);
    end
    set_reg(RegWaitLimit + 4, 32'd6);
    set_reg(RegHoldLimit + 8, 32'd8);
    set_reg(RegWaitLimit + 12, 32'd100);
    set_reg(RegClassMap, (32'd1 << 2) | (32'd2 << 4) | (32'd3 << 6) | (32'd1 << 10) |
                         (32'd1 << 18) | (32'd1 << 26));
    set_reg(RegClassMap + 8, (32'd1 << 16) | (32'd1 << 24));
    set_reg(RegCtrl, 32'd1);
    check(get_reg(RegWaitLimit + 4) == 32'd6, "WAIT_LIMIT1 reads back");

    // Wait flagged at x+L+2
    rsp = call(0, make_req(OP_TAKE, 16'd1), "take");
    t = issue(1, make_req(OP_TAKE, 16'd1));
    x = t + 2;
    check(starve_in(x, x + 14, x + 8, x + 8), "wait of limit 6 flagged once in x+8");
    check(!trace[x + 8].sup_irq && trace[x + 9].sup_irq,
          "record enters the FIFO one cycle after the flag");
    check(get_reg(RegEventLevel) == 32'd1, "one event in the FIFO");
    expect_event(1, 1, 1, 1'b0, 7, "wait at limit");
    check(get_reg(RegEventLevel) == 32'd0, "EVENT_WAIT read pops the event");
    check(get_reg(RegClassEvents + 4) == 32'd1, "CLASS_EVENTS1 counts the event");
    set_reg(RegIrqStatus, 32'd1);
    run_to(current() + 1);
    check(!trace[current() - 1].sup_irq, "supervisor interrupt falls after the clear");
    rsp = call(0, make_req(OP_RELEASE, 16'd1), "release");
    d = drain(0);
    check(find_bcast(1, d + 1, d + 8) == d + 4, "flagged waiter of lock 1 granted");

    // Wait granted in the cycle in which it exceeds
    rsp = call(0, make_req(OP_TAKE, 16'd5), "take");
    rsp = call(0, make_req(OP_RELEASE, 16'd5), "release");
    t = issue(2, make_req(OP_TAKE, 16'd5));
    x = t + 2;
    drain_at(0, x + 4);
    check(starve_in(x, x + 14, x + 8, x + 8), "wait granted in x+7 is flagged");
    check(trace[x + 8].bcast[1].valid && trace[x + 8].bcast[1].lock == 8'd5 &&
          trace[x + 8].bcast[1].serving == 8'd1, "grant of the flagged wait broadcast in x+8");
    expect_event(5, 1, 2, 1'b0, 7, "wait granted at limit");

    // Wait granted one cycle earlier
    rsp = call(0, make_req(OP_TAKE, 16'd9), "take");
    rsp = call(0, make_req(OP_RELEASE, 16'd9), "release");
    t = issue(3, make_req(OP_TAKE, 16'd9));
    x = t + 2;
    drain_at(0, x + 3);
    check(starve_in(x, x + 14, -1, -1), "wait granted in x+6 is not flagged");
    check(trace[x + 7].bcast[1].valid && trace[x + 7].bcast[1].lock == 8'd9,
          "grant of the unflagged wait broadcast in x+7");
    check(get_reg(RegEventLevel) == 32'd0, "no event for the unflagged wait");
    check(get_reg(RegClassEvents + 4) == 32'd2, "CLASS_EVENTS1 counts two events");

    // Hold limit of 8
    t = issue(4, make_req(OP_TAKE, 16'd2));
    x = t + 2;
    check(starve_in(x, x + 14, x + 10, x + 10), "hold of limit 8 flagged once in h+10");
    check(trace[t + 5].rsp[4].data == 64'h100, "hold take granted at once");
    expect_event(2, 0, 4, 1'b1, 9, "hold at limit");
    check(get_reg(RegClassEvents + 8) == 32'd1, "CLASS_EVENTS2 counts the hold");

    // Wait limit lowered from 100 to 4 twenty cycles into the wait
    rsp = call(0, make_req(OP_TAKE, 16'd3), "take");
    t = issue(5, make_req(OP_TAKE, 16'd3));
    x = t + 2;
    run_to(x + 20);
    set_reg(RegWaitLimit + 12, 32'd4);
    w = access_cycle;
    check(w == x + 21, "limit written in x+21");
    check(starve_in(x, w + 8, w + 3, w + 3), "lowered limit applies from the cycle after next");
    expect_event(3, 1, 5, 1'b0, w + 2 - x, "wait under a lowered limit");
    rsp = call(0, make_req(OP_RELEASE, 16'd3), "release");
    d = drain(0);
    check(find_bcast(3, d + 1, d + 8) == d + 4, "flagged waiter of lock 3 granted");

    // Canceled waits, one at the limit and one past it
    rsp = call(6, make_req(OP_TAKE, 16'd13), "take");
    t = issue(7, make_req(OP_TAKE, 16'd13));
    x = t + 2;
    run_to(x + 4);
    c = issue(7, make_req(OP_CANCEL, 16'd13));
    check(starve_in(x, x + 14, -1, -1), "wait canceled in x+6 is never flagged");
    check(trace[c + 5].rsp_valid[7] && trace[c + 5].rsp[7].data == 64'd1, "cancel returns ticket 1");
    check(get_reg(RegEventLevel) == 32'd0, "no event for the canceled wait");
    t = issue(8, make_req(OP_TAKE, 16'd13));
    x = t + 2;
    run_to(x + 5);
    c = issue(8, make_req(OP_CANCEL, 16'd13));
    check(starve_in(x, x + 14, x + 8, x + 8), "wait canceled in x+7 is flagged");
    expect_event(13, 2, 8, 1'b0, 7, "wait canceled past its limit");
    rsp = call(6, make_req(OP_RELEASE, 16'd13), "release");
    d = drain(6);
    check(find_bcast(1, d + 1, d + 10) == d + 6, "both canceled tickets skipped");
    check(get_reg(RegReflagged) == 32'd0, "nothing reflagged so far");
    class1_base = get_reg(RegClassEvents + 4);

    // Burst of 18 waits into a 16-entry FIFO
    rsp = call(19, make_req(OP_TAKE, 16'd40), "take");
    rsp = call(19, make_req(OP_TAKE, 16'd44), "take");
    t = current();
    for (int r = 0; r < 18; r++) begin
      in.req_valid[r] = 1'b1;
      in.req[r]       = make_req(OP_TAKE, 16'd40);
    end
    tick();
    in.req_valid = '0;
    check(trace[t].req_ready[17:0] == '1, "burst taken in one cycle");
    check(starve_in(t, t + 32, t + 10, t + 27), "burst flagged one wait per cycle");
    check(get_reg(RegEventLevel) == 32'd16, "FIFO full after the burst");
    check(get_reg(RegClassEvents + 4) == class1_base + 32'd18, "every burst wait captured");

    // Reuse the wait entries on another lock while the FIFO stays full
    t = current();
    for (int r = 0; r < 18; r++) begin
      in.req_valid[r] = 1'b1;
      in.req[r]       = make_req(OP_CANCEL, 16'd40);
    end
    tick();
    in.req_valid = '0;
    c = find_rsp(17, t + 1, t + 30);
    check(c == t + 22 && trace[c].rsp[17].data == 64'd18, "last cancel returns ticket 18");
    t = current();
    for (int r = 0; r < 18; r++) begin
      in.req_valid[r] = 1'b1;
      in.req[r]       = make_req(OP_TAKE, 16'd44);
    end
    tick();
    in.req_valid = '0;
    check(starve_in(t, t + 32, t + 10, t + 27), "reused entries flagged one per cycle");
    check(get_reg(RegReflagged) == 32'd2, "two flags found their record queued");
    check(get_reg(RegClassEvents + 4) == class1_base + 32'd34, "reflagged waits not counted");
    check(get_reg(RegEventLevel) == 32'd16, "FIFO still full");

    // Read back: FIFO contents, then queued records by requester
    for (int r = 0; r < 16; r++)
      expect_event(40, r + 1, r, 1'b0, 7, $sformatf("burst event %0d", r));
    for (int r = 0; r < 16; r++)
      expect_event(44, r + 1, r, 1'b0, 7, $sformatf("reused entry event %0d", r));
    for (int r = 16; r < 18; r++)
      expect_event(40, r + 1, r, 1'b0, 7, $sformatf("held-back record %0d", r));
    check(get_reg(RegEventLevel) == 32'd0, "FIFO empty after the read-back");
    check(get_reg(RegIrqStatus) == 32'd1, "IRQ_STATUS[0] set by the entries");

    // Class counter of a flag in c, read in c + 2 and in c + 3
    class1_base = get_reg(RegClassEvents + 4);
    rsp = call(19, make_req(OP_TAKE, 16'd13), "take");
    t = issue(18, make_req(OP_TAKE, 16'd13));
    x = t + 2;
    run_to(x + 8);
    value = get_reg(RegClassEvents + 4);
    check(trace[x + 8].starve && access_cycle == x + 9 && value == class1_base,
          $sformatf("flag of x+7 not yet counted in x+9 (access in %0d, count %0d)",
                    access_cycle - x, value - class1_base));
    rsp = call(18, make_req(OP_CANCEL, 16'd13), "cancel");
    t = issue(18, make_req(OP_TAKE, 16'd1));
    x = t + 2;
    run_to(x + 9);
    value = get_reg(RegClassEvents + 4);
    check(trace[x + 8].starve && access_cycle == x + 10 && value == class1_base + 32'd2,
          $sformatf("flag of x+7 counted in x+10 (access in %0d, count %0d)",
                    access_cycle - x, value - class1_base));

    // Summary
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end

endmodule
