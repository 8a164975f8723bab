// ============================================================================
// lock_bank_env_pkg.sv
// Lock bank driver, checker and tests
// ============================================================================
package lock_bank_env_pkg;

  import sau_pkg::*;
  import lock_bank_tb_pkg::*;

  typedef struct {
    int lock;
    int ticket;
    int ready;
  } rel_entry_t;

  class lock_bank_env;

    virtual lock_bank_if vif;
    lock_model           model;

    int unsigned         cycle_no;
    int                  errors;
    int                  shown;
    int                  model_errors_seen;
    int                  passed;
    int                  failed;

    tb_event_t           staged            [NumBanks];
    bit                  in_reset          [  NumReq];
    rel_entry_t          relq              [  NumReq] [$];
    int                  drain_delay;
    // Share of dropped releases left queued, so that their completions
    // still reach the bank's stale check
    int                  stale_keep;

    // Last outputs seen on each bank
    tb_rsp_t             seen_rsp          [NumBanks];
    int                  seen_rsp_cycle    [NumBanks];
    tb_cmd_rsp_t         seen_cmd          [NumBanks];
    int                  seen_cmd_cycle    [NumBanks];
    tb_note_t            seen_bcast        [NumBanks];
    int                  seen_bcast_cycle  [NumBanks];
    tb_note_t            seen_grant        [NumBanks];
    int                  seen_grant_cycle  [NumBanks];
    tb_note_t            seen_drop         [NumBanks];
    int                  seen_drop_cycle   [NumBanks];
    int                  accept_cycle      [NumBanks];

    string               prefix;

    function new(virtual lock_bank_if vif, int ticket_bits, string prefix);
      this.vif          = vif;
      this.prefix       = prefix;
      model             = new(ticket_bits);
      cycle_no          = 0;
      errors            = 0;
      shown             = 0;
      model_errors_seen = 0;
      passed            = 0;
      failed            = 0;
      drain_delay       = 4;
      stale_keep        = 0;
      clear_tb_state();
    endfunction

    function void clear_tb_state();
      for (int b = 0; b < NumBanks; b++) begin
        staged[b]           = '{default: 0, kind: EV_TAKE};
        seen_rsp[b]         = '{default: 0};
        seen_cmd[b]         = '{default: 0};
        seen_bcast[b]       = '{default: 0};
        seen_grant[b]       = '{default: 0};
        seen_drop[b]        = '{default: 0};
        seen_drop_cycle[b]  = -1;
        seen_rsp_cycle[b]   = -1;
        seen_cmd_cycle[b]   = -1;
        seen_bcast_cycle[b] = -1;
        seen_grant_cycle[b] = -1;
        accept_cycle[b]     = -1;
      end
      for (int r = 0; r < NumReq; r++) begin
        in_reset[r] = 0;
        relq[r].delete();
      end
    endfunction

    // ========================================================================
    // Checking
    // ========================================================================
    function void fail(string msg);
      errors++;
      if (shown < 30) begin
        $display("MISMATCH %scycle %0d: %s", prefix, cycle_no, msg);
        shown++;
      end
    endfunction

    function void expect_that(bit ok, string msg);
      if (!ok) fail(msg);
    endfunction

    function void compare();
      for (int b = 0; b < NumBanks; b++) begin
        sau_result_t   rsp;
        sau_cmd_rsp_t  cmd;
        sau_grant_t    grant;
        sau_bcast_t    bcast;
        sau_rel_push_t push;
        sau_rel_push_t drop;
        rsp   = vif.rsp[b];
        cmd   = vif.cmd_rsp[b];
        grant = vif.grant[b];
        bcast = vif.bcast[b];
        push  = vif.rel_push[b];
        drop  = vif.rel_drop[b];

        if (vif.busy[b] !== model.busy_now[b]) begin
          fail($sformatf("bank %0d busy %b, expected %b", b, vif.busy[b], model.busy_now[b]));
        end

        if (rsp.valid !== model.rsp_now[b].valid) begin
          fail($sformatf(
               "bank %0d response valid %b, expected %b", b, rsp.valid, model.rsp_now[b].valid));
        end else if (rsp.valid) begin
          if (rsp.req_id != model.rsp_now[b].req || rsp.rsp.status != model.rsp_now[b].status
              || rsp.rsp.data != model.rsp_now[b].data) begin
            fail($sformatf(
                 "bank %0d response req %0d status %0h data %0h, expected %0d %0h %0h",
                 b,
                 rsp.req_id,
                 rsp.rsp.status,
                 rsp.rsp.data,
                 model.rsp_now[b].req,
                 model.rsp_now[b].status,
                 model.rsp_now[b].data
                 ));
          end
          seen_rsp[b] = '{
              valid: 1,
              req: rsp.req_id,
              status: rsp.rsp.status,
              data: rsp.rsp.data
          };
          seen_rsp_cycle[b] = cycle_no;
        end

        if (cmd.valid !== model.cmd_now[b].valid) begin
          fail($sformatf(
               "bank %0d command result valid %b, expected %b", b, cmd.valid, model.cmd_now[b].valid
               ));
        end else if (cmd.valid) begin
          tb_cmd_rsp_t exp;
          exp = model.cmd_now[b];
          if (cmd.status != exp.status || cmd.entry.state != exp.state
              || cmd.entry.owner != exp.owner || cmd.entry.next != exp.next
              || cmd.entry.serving != exp.serving || cmd.entry.hold_start != exp.hold_start) begin
            fail($sformatf(
                 {
                   "bank %0d command status %0h state %0d owner %0d next %0d ",
                   "serving %0d hold %0d, expected %0h %0d %0d %0d %0d %0d"
                 },
                 b,
                 cmd.status,
                 cmd.entry.state,
                 cmd.entry.owner,
                 cmd.entry.next,
                 cmd.entry.serving,
                 cmd.entry.hold_start,
                 exp.status,
                 exp.state,
                 exp.owner,
                 exp.next,
                 exp.serving,
                 exp.hold_start
                 ));
          end
          seen_cmd[b]       = exp;
          seen_cmd_cycle[b] = cycle_no;
        end

        if (grant.valid !== model.grant_now[b].valid) begin
          fail($sformatf(
               "bank %0d grant valid %b, expected %b", b, grant.valid, model.grant_now[b].valid));
        end else if (grant.valid) begin
          if (grant.req_id != model.grant_now[b].req || grant.lock != model.grant_now[b].lock
              || grant.ticket != model.grant_now[b].ticket) begin
            fail($sformatf(
                 "bank %0d grant %0d lock %0d ticket %0d, expected %0d %0d %0d",
                 b,
                 grant.req_id,
                 grant.lock,
                 grant.ticket,
                 model.grant_now[b].req,
                 model.grant_now[b].lock,
                 model.grant_now[b].ticket
                 ));
          end
          seen_grant[b]       = model.grant_now[b];
          seen_grant_cycle[b] = cycle_no;
        end

        if (bcast.valid !== model.bcast_now[b].valid) begin
          fail($sformatf(
               "bank %0d broadcast valid %b, expected %b", b, bcast.valid, model.bcast_now[b].valid
               ));
        end else if (bcast.valid) begin
          if (bcast.lock != model.bcast_now[b].lock
              || bcast.serving != model.bcast_now[b].ticket) begin
            fail($sformatf(
                 "bank %0d broadcast lock %0d serving %0d, expected %0d %0d",
                 b,
                 bcast.lock,
                 bcast.serving,
                 model.bcast_now[b].lock,
                 model.bcast_now[b].ticket
                 ));
          end
          seen_bcast[b]       = model.bcast_now[b];
          seen_bcast_cycle[b] = cycle_no;
        end

        if (push.valid !== model.push_now[b].valid) begin
          fail($sformatf(
               "bank %0d release push valid %b, expected %b", b, push.valid, model.push_now[b].valid
               ));
        end else if (push.valid) begin
          if (push.req_id != model.push_now[b].req || push.lock != model.push_now[b].lock
              || push.ticket != model.push_now[b].ticket) begin
            fail($sformatf(
                 "bank %0d release push %0d lock %0d ticket %0d, expected %0d %0d %0d",
                 b,
                 push.req_id,
                 push.lock,
                 push.ticket,
                 model.push_now[b].req,
                 model.push_now[b].lock,
                 model.push_now[b].ticket
                 ));
          end
        end

        if (drop.valid !== model.drop_now[b].valid) begin
          fail($sformatf(
               "bank %0d release drop valid %b, expected %b", b, drop.valid, model.drop_now[b].valid
               ));
        end else if (drop.valid) begin
          if (drop.req_id != model.drop_now[b].req || drop.lock != model.drop_now[b].lock
              || drop.ticket != model.drop_now[b].ticket) begin
            fail($sformatf(
                 "bank %0d release drop %0d lock %0d ticket %0d, expected %0d %0d %0d",
                 b,
                 drop.req_id,
                 drop.lock,
                 drop.ticket,
                 model.drop_now[b].req,
                 model.drop_now[b].lock,
                 model.drop_now[b].ticket
                 ));
          end
          seen_drop[b]       = model.drop_now[b];
          seen_drop_cycle[b] = cycle_no;
        end
      end

      for (int r = 0; r < NumReq; r++) begin
        sau_wait_entry_t entry;
        sau_cancel_rec_t record;
        entry  = vif.wait_entry[r];
        record = vif.cancel_rec[r];
        if (int'(entry.state) != int'(model.s_state[r])
            || (entry.state != WAIT_FREE
                && (entry.lock != model.s_lock[r] || entry.ticket != model.s_ticket[r]))) begin
          fail($sformatf(
               "wait entry %0d state %0d lock %0d ticket %0d, expected %0d %0d %0d",
               r,
               entry.state,
               entry.lock,
               entry.ticket,
               model.s_state[r],
               model.s_lock[r],
               model.s_ticket[r]
               ));
        end
        if (record.canceled !== model.s_busy[r]
            || (record.canceled
                && (record.lock != model.s_clock[r] || record.ticket != model.s_cticket[r]))) begin
          fail($sformatf(
               "record %0d canceled %b lock %0d ticket %0d, expected %b %0d %0d",
               r,
               record.canceled,
               record.lock,
               record.ticket,
               model.s_busy[r],
               model.s_clock[r],
               model.s_cticket[r]
               ));
        end
      end

      if (model.errors != model_errors_seen) begin
        model_errors_seen = model.errors;
        fail({"reference model: ", model.last_error});
      end
    endfunction

    // ========================================================================
    // Cycle driver
    // ========================================================================
    // Called just after a rising edge: drives the cycle's inputs, runs the
    // model, checks at the falling edge and returns after the next edge.
    task cycle();
      for (int b = 0; b < NumBanks; b++) begin
        sau_lock_evt_t evt;
        evt = '0;
        if (staged[b].valid) begin
          if (model.busy_now[b]) fail($sformatf("test offered an event to busy bank %0d", b));
          evt.valid       = 1'b1;
          evt.kind        = staged[b].kind;
          evt.req_id      = ReqIdW'(staged[b].req);
          evt.lock        = LockIdW'(staged[b].lock);
          evt.ticket      = TicketW'(staged[b].ticket);
          accept_cycle[b] = cycle_no;
        end
        vif.evt[b] = evt;
      end
      for (int r = 0; r < NumReq; r++) vif.in_reset[r] = in_reset[r];
      vif.stamp = StampW'(cycle_no);

      model.eval(staged, in_reset, cycle_no);

      for (int b = 0; b < NumBanks; b++) begin
        if (model.push_now[b].valid) begin
          relq[model.push_now[b].req].push_back(
              '{lock: model.push_now[b].lock, ticket: model.push_now[b].ticket,
              ready: cycle_no + 1 + $urandom_range(drain_delay)});
        end
      end

      // A dropped release leaves the queue of its requester
      for (int b = 0; b < NumBanks; b++) begin
        if (model.drop_now[b].valid && $urandom_range(99) >= stale_keep) begin
          int r;
          r = model.drop_now[b].req;
          for (int j = relq[r].size() - 1; j >= 0; j--) begin
            if (relq[r][j].lock == model.drop_now[b].lock) relq[r].delete(j);
          end
        end
      end

      @(negedge vif.clk);
      compare();
      @(posedge vif.clk);
      #1;
      cycle_no++;
      model.begin_cycle();
      for (int b = 0; b < NumBanks; b++) staged[b].valid = 0;
    endtask

    task idle(int cycles);
      repeat (cycles) cycle();
    endtask

    task block_reset();
      vif.rst_n = 1'b0;
      vif.evt   = '0;
      repeat (2) @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
      cycle_no++;
      model.reset();
      clear_tb_state();
    endtask

    // ========================================================================
    // Directed helpers
    // ========================================================================
    task wait_free(int b);
      while (model.busy_now[b]) cycle();
    endtask

    // Offers one event as soon as its bank is free and returns after the
    // acceptance cycle.
    task issue(sau_event_e kind, int req, int lock, int ticket = 0);
      int b;
      b = bank_of(lock);
      wait_free(b);
      staged[b] = '{valid: 1, kind: kind, req: req, lock: lock, ticket: ticket};
      cycle();
    endtask

    // Port event and its response, two cycles after acceptance
    task port(sau_event_e kind, int req, int lock, output int status, output longint data);
      int b;
      b = bank_of(lock);
      issue(kind, req, lock);
      cycle();
      cycle();
      expect_that(seen_rsp_cycle[b] == accept_cycle[b] + 2, $sformatf(
                  "no response to event of requester %0d on lock %0d", req, lock));
      status = seen_rsp[b].status;
      data   = seen_rsp[b].data;
    endtask

    task port_expect(sau_event_e kind, int req, int lock, int status, longint data = 0);
      int     got_status;
      longint got_data;
      port(kind, req, lock, got_status, got_data);
      expect_that(got_status == status && got_data == data, $sformatf(
                  "%s by %0d on lock %0d: status %0h data %0h, expected %0h %0h",
                  kind.name(),
                  req,
                  lock,
                  got_status,
                  got_data,
                  status,
                  data
                  ));
    endtask

    task take_expect(int req, int lock, int ticket, bit granted);
      port_expect(EV_TAKE, req, lock, ST_OK, longint'(ticket) | (longint'(granted) << 8));
    endtask

    // Oldest queued release of a requester on the bank of a lock
    task complete(int req, int lock, output int accepted);
      int b;
      int found;
      b     = bank_of(lock);
      found = -1;
      for (int i = 0; i < relq[req].size(); i++) begin
        if (found < 0 && bank_of(relq[req][i].lock) == b) found = i;
      end
      if (found < 0) begin
        fail($sformatf("no queued release of requester %0d on bank %0d", req, b));
        accepted = -1;
      end else begin
        rel_entry_t entry;
        entry = relq[req][found];
        relq[req].delete(found);
        issue(EV_COMPLETE, req, entry.lock, entry.ticket);
        accepted = accept_cycle[b];
      end
    endtask

    task command(sau_event_e kind, int lock, int expected, output int status);
      int b;
      b = bank_of(lock);
      issue(kind, 0, lock, expected);
      cycle();
      cycle();
      expect_that(seen_cmd_cycle[b] == accept_cycle[b] + 2, $sformatf(
                  "no command result for lock %0d", lock));
      status = seen_cmd[b].status;
    endtask

    // Checks the cycles of an advance accepted in cycle a with k skips: the
    // final step and grant in a + 2 + k, the broadcast in a + 3 + k and the
    // next event accepted in a + 3 + k.
    task advance_expect(int a, int skips, int lock, int grantee, int serving);
      int b;
      int status;
      b = bank_of(lock);
      issue(EV_INSPECT, 0, lock);
      expect_that(
          accept_cycle[b] == a + 3 + skips, $sformatf(
          "bank %0d took its next event in %0d, expected %0d", b, accept_cycle[b], a + 3 + skips));
      expect_that(
          seen_bcast_cycle[b] == a + 3 + skips && seen_bcast[b].lock == lock
                  && seen_bcast[b].ticket == serving,
          $sformatf(
          "broadcast of lock %0d in %0d serving %0d, expected %0d %0d",
          lock,
          seen_bcast_cycle[b],
          seen_bcast[b].ticket,
          a + 3 + skips,
          serving
          ));
      if (grantee >= 0) begin
        expect_that(seen_grant_cycle[b] == a + 2 + skips && seen_grant[b].req == grantee, $sformatf(
                    "grant of lock %0d in %0d to %0d, expected %0d %0d",
                    lock,
                    seen_grant_cycle[b],
                    seen_grant[b].req,
                    a + 2 + skips,
                    grantee
                    ));
      end else begin
        expect_that(seen_grant_cycle[b] < a, $sformatf("lock %0d granted, expected free", lock));
      end
      cycle();
      cycle();
      status = seen_cmd[b].status;
      expect_that(
          status == ST_OK && seen_cmd[b].serving == serving
                  && seen_cmd[b].state == ((grantee >= 0) ? LOCK_HELD : LOCK_FREE)
                  && seen_cmd[b].owner == ((grantee >= 0) ? grantee : 0),
          $sformatf(
          "lock %0d after advance: state %0d owner %0d serving %0d",
          lock,
          seen_cmd[b].state,
          seen_cmd[b].owner,
          seen_cmd[b].serving
          ));
    endtask

    task lock_expect(int lock, m_lock_e state, int owner, int next, int serving);
      int status;
      command(EV_INSPECT, lock, 0, status);
      expect_that(seen_cmd[bank_of(lock)].state == int'(state) && seen_cmd[bank_of(lock
                  )].owner == owner && seen_cmd[bank_of(lock)].next == next && seen_cmd[bank_of(lock
                  )].serving == serving, $sformatf(
                  "lock %0d state %0d owner %0d next %0d serving %0d",
                  lock,
                  seen_cmd[bank_of(
                      lock
                  )].state,
                  seen_cmd[bank_of(
                      lock
                  )].owner,
                  seen_cmd[bank_of(
                      lock
                  )].next,
                  seen_cmd[bank_of(
                      lock
                  )].serving
                  ));
    endtask

    // Drop of a release by a force-advance accepted in cycle a, seen in its
    // execute cycle
    function void drop_expect(int a, int req, int lock, int ticket);
      int b;
      b = bank_of(lock);
      expect_that(seen_drop_cycle[b] == a + 1 && seen_drop[b].req == req
                  && seen_drop[b].lock == lock && seen_drop[b].ticket == ticket, $sformatf(
                  "drop in %0d of requester %0d lock %0d ticket %0d, expected %0d %0d %0d %0d",
                  seen_drop_cycle[b],
                  seen_drop[b].req,
                  seen_drop[b].lock,
                  seen_drop[b].ticket,
                  a + 1,
                  req,
                  lock,
                  ticket
                  ));
    endfunction

    function void wait_expect(int req, sau_wait_state_e state, bit record);
      expect_that(vif.wait_entry[req].state == state && vif.cancel_rec[req].canceled == record,
                  $sformatf(
                  "requester %0d wait entry %0d record %b, expected %0d %b",
                  req,
                  vif.wait_entry[req].state,
                  vif.cancel_rec[req].canceled,
                  state,
                  record
                  ));
    endfunction

    // ========================================================================
    // Test bookkeeping
    // ========================================================================
    task run_test(string name);
      int errors_at_start;
      errors_at_start = errors;
      block_reset();
      case (name)
        "take_grant_wait":      test_take_grant_wait();
        "release_refusals":     test_release_refusals();
        "skip_chains":          test_skip_chains();
        "cancel_record":        test_cancel_record();
        "cancel_meets_advance": test_cancel_meets_advance();
        "requester_reset":      test_requester_reset();
        "reset_meets_loop":     test_reset_meets_loop();
        "force_advance":        test_force_advance();
        "force_drop":           test_force_drop();
        "stale_completion":     test_stale_completion();
        "ticket_wrap":          test_ticket_wrap();
        "random_dense":         test_random(6000, 2, 85, 4, 3);
        "random_wide":          test_random(6000, 4, 60, 0, 8);
        "random_resets":        test_random(6000, 2, 75, 15, 2);
        "random_coverage":      test_coverage();
        default:                fail({"unknown test ", name});
      endcase
      idle(6);
      if (errors == errors_at_start) begin
        passed++;
        $display("PASS %s%s", prefix, name);
      end else begin
        failed++;
        $display("FAIL %s%s (%0d mismatches)", prefix, name, errors - errors_at_start);
      end
    endtask

    task run_all();
      vif.rst_n    = 1'b0;
      vif.evt      = '0;
      vif.in_reset = '0;
      vif.stamp    = '0;
      run_test("take_grant_wait");
      run_test("release_refusals");
      run_test("skip_chains");
      run_test("cancel_record");
      run_test("cancel_meets_advance");
      run_test("requester_reset");
      run_test("reset_meets_loop");
      run_test("force_advance");
      run_test("force_drop");
      run_test("stale_completion");
      run_test("ticket_wrap");
      run_test("random_dense");
      run_test("random_wide");
      run_test("random_resets");
      run_test("random_coverage");
    endtask

    // ========================================================================
    // Directed tests
    // ========================================================================
    task test_take_grant_wait();
      int a;
      take_expect(0, 0, 0, 1);
      take_expect(1, 0, 1, 0);
      take_expect(2, 0, 2, 0);
      take_expect(3, 2, 0, 1);
      wait_expect(1, WAIT_WAITING, 0);
      wait_expect(2, WAIT_WAITING, 0);

      // Takes on both banks in one cycle
      staged[0] = '{valid: 1, kind: EV_TAKE, req: 3, lock: 4, ticket: 0};
      staged[1] = '{valid: 1, kind: EV_TAKE, req: 0, lock: 1, ticket: 0};
      cycle();
      idle(2);
      expect_that(seen_rsp[0].data == 'h100 && seen_rsp[1].data == 'h100,
                  "parallel takes not granted");

      port_expect(EV_RELEASE, 0, 0, ST_OK);
      complete(0, 0, a);
      advance_expect(a, 0, 0, 1, 1);
      port_expect(EV_RELEASE, 1, 0, ST_OK);
      complete(1, 0, a);
      advance_expect(a, 0, 0, 2, 2);
      port_expect(EV_RELEASE, 2, 0, ST_OK);
      complete(2, 0, a);
      advance_expect(a, 0, 0, -1, 3);
      lock_expect(0, M_FREE, 0, 3, 3);

      // Advances on both banks at once
      port_expect(EV_RELEASE, 3, 4, ST_OK);
      port_expect(EV_RELEASE, 0, 1, ST_OK);
      staged[0] = '{valid: 1, kind: EV_COMPLETE, req: 3, lock: 4, ticket: 0};
      staged[1] = '{valid: 1, kind: EV_COMPLETE, req: 0, lock: 1, ticket: 0};
      relq[3].delete();
      relq[0].delete();
      cycle();
      idle(4);
      lock_expect(4, M_FREE, 0, 1, 1);
      lock_expect(1, M_FREE, 0, 1, 1);
    endtask

    task test_release_refusals();
      int a;
      take_expect(0, 2, 0, 1);
      port_expect(EV_RELEASE, 1, 2, ST_NOT_OWNER);
      port_expect(EV_RELEASE, 1, 4, ST_NOT_HELD);
      take_expect(1, 2, 1, 0);
      port_expect(EV_TAKE, 0, 2, ST_OWN_LOCK);
      port_expect(EV_RELEASE, 0, 2, ST_OK);
      port_expect(EV_RELEASE, 0, 2, ST_NOT_HELD);
      port_expect(EV_RELEASE, 1, 2, ST_NOT_HELD);
      port_expect(EV_TAKE, 0, 2, ST_OWN_LOCK);
      complete(0, 2, a);
      advance_expect(a, 0, 2, 1, 1);
      port_expect(EV_RELEASE, 0, 2, ST_NOT_OWNER);
      port_expect(EV_RELEASE, 1, 2, ST_OK);
      complete(1, 2, a);
      advance_expect(a, 0, 2, -1, 2);

      // A second release of a freed lock is refused and moves nothing
      port_expect(EV_RELEASE, 1, 2, ST_NOT_HELD);
      lock_expect(2, M_FREE, 0, 2, 2);
    endtask

    task test_skip_chains();
      int a;
      for (int skips = 1; skips < NumReq; skips++) begin
        // Cancels into the record
        block_reset();
        take_expect(0, 1, 0, 1);
        for (int r = 1; r < NumReq; r++) take_expect(r, 1, r, 0);
        for (int r = 1; r <= skips; r++) port_expect(EV_CANCEL, r, 1, ST_OK, r);
        port_expect(EV_RELEASE, 0, 1, ST_OK);
        complete(0, 1, a);
        advance_expect(a, skips, 1, (skips < NumReq - 1) ? skips + 1 : -1, skips + 1);

        // CANCELED entries behind full records, by cancel or by reset
        block_reset();
        take_expect(0, 3, 0, 1);
        take_expect(0, 5, 0, 1);
        for (int r = 1; r <= skips; r++) begin
          take_expect(r, 5, r, 0);
          port_expect(EV_CANCEL, r, 5, ST_OK, r);
        end
        for (int r = 1; r < NumReq; r++) take_expect(r, 3, r, 0);
        for (int r = 1; r <= skips; r++) begin
          if (r % 2 == 1) begin
            port_expect(EV_CANCEL, r, 3, ST_OK, r);
          end else begin
            in_reset[r] = 1;
            idle(2);
          end
          wait_expect(r, WAIT_CANCELED, 1);
        end
        port_expect(EV_RELEASE, 0, 3, ST_OK);
        complete(0, 3, a);
        advance_expect(a, skips, 3, (skips < NumReq - 1) ? skips + 1 : -1, skips + 1);
        foreach (in_reset[r]) in_reset[r] = 0;
      end
    endtask

    task test_cancel_record();
      int a;
      take_expect(0, 0, 0, 1);
      take_expect(0, 2, 0, 1);
      take_expect(1, 0, 1, 0);
      port_expect(EV_CANCEL, 1, 2, ST_NO_WAIT);
      port_expect(EV_CANCEL, 1, 0, ST_OK, 1);
      wait_expect(1, WAIT_FREE, 1);
      port_expect(EV_CANCEL, 1, 0, ST_NO_WAIT);
      port_expect(EV_TAKE, 1, 0, ST_CANCEL_PENDING);

      // Second cancel finds the record full
      take_expect(1, 2, 1, 0);
      port_expect(EV_CANCEL, 1, 2, ST_OK, 1);
      wait_expect(1, WAIT_CANCELED, 1);
      port_expect(EV_TAKE, 1, 4, ST_WAIT_BUSY);
      port_expect(EV_CANCEL, 1, 2, ST_NO_WAIT);

      // Skips free the record, then the CANCELED entry
      port_expect(EV_RELEASE, 0, 0, ST_OK);
      complete(0, 0, a);
      advance_expect(a, 1, 0, -1, 2);
      wait_expect(1, WAIT_CANCELED, 0);
      port_expect(EV_RELEASE, 0, 2, ST_OK);
      complete(0, 2, a);
      advance_expect(a, 1, 2, -1, 2);
      wait_expect(1, WAIT_FREE, 0);
      take_expect(1, 0, 2, 1);
    endtask

    task test_cancel_meets_advance();
      int a;
      // Cancel first: the ticket is skipped
      take_expect(0, 6, 0, 1);
      take_expect(1, 6, 1, 0);
      take_expect(2, 6, 2, 0);
      port_expect(EV_RELEASE, 0, 6, ST_OK);
      staged[0] = '{valid: 1, kind: EV_CANCEL, req: 1, lock: 6, ticket: 0};
      cycle();
      issue(EV_COMPLETE, 0, 6, 0);
      relq[0].delete();
      a = accept_cycle[0];
      advance_expect(a, 1, 6, 2, 2);
      expect_that(
          seen_rsp_cycle[0] == a + 1 && seen_rsp[0].status == ST_OK && seen_rsp[0].data == 1,
          "cancel ahead of the completion refused");

      // Completion first: the waiter is granted and the cancel refused
      take_expect(3, 6, 3, 0);
      port_expect(EV_RELEASE, 2, 6, ST_OK);
      complete(2, 6, a);
      issue(EV_CANCEL, 3, 6);
      expect_that(accept_cycle[0] == a + 3, "cancel not accepted right after the advance");
      cycle();
      cycle();
      expect_that(seen_rsp[0].status == ST_NO_WAIT, "cancel after grant not refused");
      lock_expect(6, M_HELD, 3, 4, 3);
    endtask

    task test_requester_reset();
      int a;
      int status;
      // Idle requester, then a take in the first cycle after the reset
      in_reset[3] = 1;
      idle(3);
      in_reset[3] = 0;
      take_expect(3, 6, 0, 1);

      // Waiting, record free: the ticket moves to the record
      take_expect(0, 0, 0, 1);
      take_expect(1, 0, 1, 0);
      in_reset[1] = 1;
      idle(2);
      wait_expect(1, WAIT_FREE, 1);
      in_reset[1] = 0;

      // Waiting, record full: the entry is left CANCELED
      take_expect(0, 2, 0, 1);
      take_expect(1, 2, 1, 0);
      in_reset[1] = 1;
      idle(2);
      wait_expect(1, WAIT_CANCELED, 1);
      in_reset[1] = 0;

      // Take killed in its execute cycle leaves no ticket
      issue(EV_TAKE, 2, 4);
      in_reset[2] = 1;
      idle(3);
      expect_that(seen_rsp_cycle[0] < accept_cycle[0], "killed take answered");
      in_reset[2] = 0;
      lock_expect(4, M_FREE, 0, 0, 0);
      wait_expect(2, WAIT_FREE, 0);

      // Cancel killed, the reset cancels the wait itself
      take_expect(2, 0, 2, 0);
      issue(EV_CANCEL, 2, 0);
      in_reset[2] = 1;
      idle(3);
      expect_that(seen_rsp_cycle[0] < accept_cycle[0], "killed cancel answered");
      wait_expect(2, WAIT_FREE, 1);
      in_reset[2] = 0;

      // Holder in reset: its release is killed and the lock stays held
      take_expect(2, 5, 0, 1);
      take_expect(0, 5, 1, 0);
      issue(EV_RELEASE, 2, 5);
      in_reset[2] = 1;
      idle(3);
      expect_that(seen_rsp_cycle[1] < accept_cycle[1], "killed release answered");
      lock_expect(5, M_HELD, 2, 2, 0);
      command(EV_FORCE, 5, 0, status);
      expect_that(status == ST_OK, "force-advance of reset holder refused");
      idle(2);
      lock_expect(5, M_HELD, 0, 2, 1);
      in_reset[2] = 0;

      // A queued release of a requester in reset still completes
      take_expect(2, 7, 0, 1);
      port_expect(EV_RELEASE, 2, 7, ST_OK);
      in_reset[2] = 1;
      idle(2);
      complete(2, 7, a);
      advance_expect(a, 0, 7, -1, 1);
      in_reset[2] = 0;

      // Skips of the record and the CANCELED entry left by the resets
      port_expect(EV_RELEASE, 0, 0, ST_OK);
      complete(0, 0, a);
      advance_expect(a, 2, 0, -1, 3);
      port_expect(EV_RELEASE, 0, 2, ST_OK);
      complete(0, 2, a);
      advance_expect(a, 1, 2, -1, 2);
      wait_expect(1, WAIT_FREE, 0);
      wait_expect(2, WAIT_FREE, 0);
    endtask

    task test_reset_meets_loop();
      int a;
      // Reset in the cycle the loop reaches the entry: skipped
      take_expect(0, 3, 0, 1);
      take_expect(1, 3, 1, 0);
      take_expect(2, 3, 2, 0);
      port_expect(EV_RELEASE, 0, 3, ST_OK);
      complete(0, 3, a);
      cycle();
      in_reset[1] = 1;
      cycle();
      in_reset[1] = 0;
      advance_expect(a, 1, 3, 2, 2);
      wait_expect(1, WAIT_FREE, 0);

      // Reset cancel on bank 0 while the loop of bank 1 frees the record:
      // the record counted as full, so the entry is left CANCELED
      take_expect(0, 5, 0, 1);
      take_expect(1, 5, 1, 0);
      port_expect(EV_CANCEL, 1, 5, ST_OK, 1);
      take_expect(0, 0, 0, 1);
      take_expect(1, 0, 1, 0);
      port_expect(EV_RELEASE, 0, 5, ST_OK);
      complete(0, 5, a);
      cycle();
      in_reset[1] = 1;
      cycle();
      in_reset[1] = 0;
      wait_expect(1, WAIT_CANCELED, 0);
      advance_expect(a, 1, 5, -1, 2);
      port_expect(EV_RELEASE, 0, 0, ST_OK);
      complete(0, 0, a);
      advance_expect(a, 1, 0, -1, 2);
      wait_expect(1, WAIT_FREE, 0);
    endtask

    task test_force_advance();
      int a;
      int status;
      command(EV_FORCE, 5, 0, status);
      expect_that(status == ST_STALE, "force-advance of a free lock accepted");
      take_expect(0, 5, 0, 1);
      take_expect(1, 5, 1, 0);
      take_expect(2, 5, 2, 0);
      command(EV_FORCE, 5, 1, status);
      expect_that(status == ST_STALE, "force-advance with wrong serving accepted");
      issue(EV_FORCE, 0, 5, 0);
      a = accept_cycle[1];
      advance_expect(a, 0, 5, 1, 1);
      expect_that(seen_drop_cycle[1] < 0, "force-advance of a held lock dropped a release");
      port_expect(EV_RELEASE, 0, 5, ST_NOT_OWNER);

      // Releasing lock: the release is dropped, and a stale completion
      // offered anyway retires in one cycle
      port_expect(EV_RELEASE, 1, 5, ST_OK);
      command(EV_FORCE, 5, 2, status);
      expect_that(status == ST_STALE, "force-advance with next serving accepted");
      expect_that(seen_drop_cycle[1] < 0, "refused force-advance dropped a release");
      issue(EV_FORCE, 0, 5, 1);
      a = accept_cycle[1];
      advance_expect(a, 0, 5, 2, 2);
      drop_expect(a, 1, 5, 1);
      expect_that(relq[1].size() == 0, "dropped release still queued");
      issue(EV_COMPLETE, 1, 5, 1);
      a = accept_cycle[1];
      issue(EV_INSPECT, 0, 5);
      expect_that(accept_cycle[1] == a + 2, "retired completion kept the bank busy");
      idle(2);
      expect_that(seen_cmd[1].state == LOCK_HELD && seen_cmd[1].owner == 2,
                  "retired completion changed the lock");

      // Held lock with no waiter becomes free
      issue(EV_FORCE, 0, 5, 2);
      a = accept_cycle[1];
      advance_expect(a, 0, 5, -1, 3);
      expect_that(seen_drop_cycle[1] < a, "force-advance of a held lock dropped a release");
      port_expect(EV_RELEASE, 2, 5, ST_NOT_HELD);
      command(EV_FORCE, 5, 3, status);
      expect_that(status == ST_STALE, "force-advance of a freed lock accepted");
    endtask

    task test_force_drop();
      int a;
      int status;
      // Requester 3 releases lock 5 and the lock is forced on to the waiter
      take_expect(3, 5, 0, 1);
      take_expect(1, 5, 1, 0);
      port_expect(EV_RELEASE, 3, 5, ST_OK);
      command(EV_FORCE, 5, 0, status);
      a = accept_cycle[1];
      expect_that(status == ST_OK, "force-advance of a releasing lock refused");
      drop_expect(a, 3, 5, 0);
      expect_that(relq[3].size() == 0, "dropped release still queued");
      advance_expect(a, 0, 5, 1, 1);
      port_expect(EV_RELEASE, 3, 5, ST_NOT_OWNER);

      // Requester 3 takes the lock again and releases it
      take_expect(3, 5, 2, 0);
      port_expect(EV_RELEASE, 1, 5, ST_OK);
      complete(1, 5, a);
      advance_expect(a, 0, 5, 3, 2);
      port_expect(EV_RELEASE, 3, 5, ST_OK);
      expect_that(relq[3].size() == 1 && relq[3][0].ticket == 2, "second release not queued");

      // A completion of the first release must not complete the second
      issue(EV_COMPLETE, 3, 5, 0);
      a = accept_cycle[1];
      expect_that(seen_drop_cycle[1] < a, "completion dropped a release");
      issue(EV_INSPECT, 0, 5);
      expect_that(accept_cycle[1] == a + 2, "stale completion kept the bank busy");
      idle(2);
      expect_that(seen_cmd[1].state == LOCK_RELEASING && seen_cmd[1].owner == 3
                  && seen_cmd[1].serving == 2, "stale completion advanced the lock");
      complete(3, 5, a);
      advance_expect(a, 0, 5, -1, 3);

      // Owner in reset: its release is dropped all the same
      take_expect(2, 3, 0, 1);
      port_expect(EV_RELEASE, 2, 3, ST_OK);
      in_reset[2] = 1;
      command(EV_FORCE, 3, 0, status);
      a = accept_cycle[1];
      expect_that(status == ST_OK, "force-advance of a reset owner's lock refused");
      drop_expect(a, 2, 3, 0);
      in_reset[2] = 0;
      lock_expect(3, M_FREE, 0, 1, 1);

      // Bank 0, with one more release of the owner left queued
      take_expect(0, 4, 0, 1);
      take_expect(0, 1, 0, 1);
      port_expect(EV_RELEASE, 0, 4, ST_OK);
      port_expect(EV_RELEASE, 0, 1, ST_OK);
      command(EV_FORCE, 4, 0, status);
      a = accept_cycle[0];
      drop_expect(a, 0, 4, 0);
      expect_that(relq[0].size() == 1 && relq[0][0].lock == 1, "wrong release dropped");
      lock_expect(4, M_FREE, 0, 1, 1);
      complete(0, 1, a);
      advance_expect(a, 0, 1, -1, 1);
    endtask

    task test_stale_completion();
      int a;
      int status;
      take_expect(0, 7, 0, 1);
      port_expect(EV_RELEASE, 0, 7, ST_OK);
      command(EV_FORCE, 7, 0, status);
      expect_that(status == ST_OK, "force-advance of a releasing lock refused");
      drop_expect(accept_cycle[1], 0, 7, 0);
      idle(2);
      take_expect(0, 7, 1, 1);
      port_expect(EV_RELEASE, 0, 7, ST_OK);

      // A completion of ticket 0 offered anyway finds the lock releasing by
      // the same owner, at ticket 1
      issue(EV_COMPLETE, 0, 7, 0);
      a = accept_cycle[1];
      issue(EV_INSPECT, 0, 7);
      expect_that(accept_cycle[1] == a + 2, "stale completion kept the bank busy");
      idle(2);
      expect_that(seen_cmd[1].state == LOCK_RELEASING && seen_cmd[1].serving == 1,
                  "stale completion advanced the lock");
      complete(0, 7, a);
      advance_expect(a, 0, 7, -1, 2);
    endtask

    task test_ticket_wrap();
      int a;
      int holder;
      int waiter;
      holder = 0;
      waiter = 1;
      take_expect(holder, 6, 0, 1);
      for (int i = 1; i < model.ticket_mod + 40; i++) begin
        take_expect(waiter, 6, model.wrap(i), 0);
        port_expect(EV_RELEASE, holder, 6, ST_OK);
        complete(holder, 6, a);
        advance_expect(a, 0, 6, waiter, model.wrap(i));
        holder = waiter;
        waiter = (waiter + 1) % NumReq;
      end
      lock_expect(6, M_HELD, holder, model.wrap(model.ticket_mod + 40), model.wrap(
                  model.ticket_mod + 39));
    endtask

    // ========================================================================
    // Random traffic
    // ========================================================================
    function int pick_lock(int b, int span);
      return b + NumBanks * $urandom_range(span - 1);
    endfunction

    function tb_event_t random_port_event(int b, int r, int span);
      tb_event_t ev;
      int        roll;
      ev   = '{valid: 1, kind: EV_TAKE, req: r, lock: pick_lock(b, span), ticket: 0};
      roll = $urandom_range(99);
      if (roll < 45) begin
        ev.kind = EV_TAKE;
      end else if (roll < 75) begin
        ev.kind = EV_RELEASE;
        for (int l = b; l < NumLocks; l += NumBanks) begin
          if (model.lk_state[l] == M_HELD && model.lk_owner[l] == r && $urandom_range(
                  99
              ) < 85) begin
            ev.lock = l;
          end
        end
      end else begin
        ev.kind = EV_CANCEL;
        if (model.w_state[r] == W_WAITING && bank_of(
                model.w_lock[r]
            ) == b && $urandom_range(
                99
            ) < 80) begin
          ev.lock = model.w_lock[r];
        end
      end
      return ev;
    endfunction

    task test_random(int cycles, int span_per_bank, int load, int reset_permille, int delay);
      bit used_req [NumReq];
      bit cmd_used;
      drain_delay = delay;
      stale_keep  = 30;
      for (int i = 0; i < cycles; i++) begin
        // Block reset in mid-traffic
        if (i == cycles / 2) block_reset();

        for (int r = 0; r < NumReq; r++) begin
          if (in_reset[r]) in_reset[r] = $urandom_range(99) >= 35;
          else in_reset[r] = $urandom_range(999) < reset_permille;
          used_req[r] = 0;
        end
        cmd_used = 0;

        for (int b = 0; b < NumBanks; b++) begin
          int roll;
          if (model.busy_now[b] || $urandom_range(99) >= load) continue;
          roll = $urandom_range(99);

          if (roll < 30) begin
            // Oldest ready completion of some requester
            int start;
            start = $urandom_range(NumReq - 1);
            for (int n = 0; n < NumReq && !staged[b].valid; n++) begin
              int r;
              r = (start + n) % NumReq;
              for (int j = 0; j < relq[r].size(); j++) begin
                if (bank_of(relq[r][j].lock) == b) begin
                  if (relq[r][j].ready <= int'(cycle_no)) begin
                    staged[b] = '{
                        valid: 1,
                        kind: EV_COMPLETE,
                        req: r,
                        lock: relq[r][j].lock,
                        ticket: relq[r][j].ticket
                    };
                    relq[r].delete(j);
                  end
                  break;
                end
              end
            end
          end else if (roll < 38) begin
            if (!cmd_used) begin
              int l;
              int expected;
              l = pick_lock(b, span_per_bank);
              expected = ($urandom_range(99) < 70) ? model.lk_serving[l] :
                  model.wrap(model.lk_serving[l] + 1 + $urandom_range(2));
              staged[b] = '{
                  valid: 1,
                  kind: ($urandom_range(1) == 0) ? EV_INSPECT : EV_FORCE,
                  req: 0,
                  lock: l,
                  ticket: expected
              };
              cmd_used = 1;
            end
          end else begin
            int r;
            r = $urandom_range(NumReq - 1);
            if (!used_req[r] && !in_reset[r]) begin
              staged[b]   = random_port_event(b, r, span_per_bank);
              used_req[r] = 1;
            end
          end
        end
        cycle();
      end

      // Drain what is left so the run ends quiet
      foreach (in_reset[r]) in_reset[r] = 0;
      for (int i = 0; i < 400; i++) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (model.busy_now[b]) continue;
          for (int r = 0; r < NumReq && !staged[b].valid; r++) begin
            for (int j = 0; j < relq[r].size(); j++) begin
              if (bank_of(relq[r][j].lock) == b) begin
                staged[b] = '{
                    valid: 1,
                    kind: EV_COMPLETE,
                    req: r,
                    lock: relq[r][j].lock,
                    ticket: relq[r][j].ticket
                };
                relq[r].delete(j);
                break;
              end
            end
          end
        end
        cycle();
      end
      stale_keep = 0;
    endtask

    // Cases the runs must have reached
    task test_coverage();
      for (int k = 0; k < NumReq; k++) begin
        expect_that(model.skip_hist[k] > 0, $sformatf("no advance with %0d skips", k));
      end
      expect_that(model.grants > 100, "few grants");
      expect_that(model.frees > 100, "few frees");
      expect_that(model.stale_retires > 10, "few retired completions");
      expect_that(model.drops > 10, "few dropped releases");
      expect_that(model.reset_cancels > 10, "few requester-reset cancels");
      expect_that(model.record_moves > 10, "few cancels into the record");
      expect_that(model.canceled_entries > 10, "few CANCELED entries");
      $display("coverage: skips %p grants %0d frees %0d retired %0d reset cancels %0d",
               model.skip_hist, model.grants, model.frees, model.stale_retires,
               model.reset_cancels);
      $display("coverage: record moves %0d canceled entries %0d drops %0d", model.record_moves,
               model.canceled_entries, model.drops);
    endtask

  endclass

endpackage
