// ============================================================================
// tb_resp.sv
// Response unit testbench with its own reference
// ============================================================================
module tb_resp;
  import sau_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam sau_cfg_t Cfg = SauClusterCfg;
  localparam int NumReq = Cfg.num_req;
  localparam int NumBanks = Cfg.num_lock_banks;
  localparam int NumLanes = Cfg.num_mem_banks * Cfg.lanes_per_bank;
  localparam int NumCycles = 20000;
  localparam int HalfPeriod = 5;
  localparam int MaxShown = 20;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                         clk;
  logic                         rst_n;
  logic          [  NumReq-1:0] in_reset;
  sau_result_t   [  NumReq-1:0] err;
  sau_result_t   [NumBanks-1:0] lock_rsp;
  sau_result_t                  db_rsp;
  sau_result_t   [NumLanes-1:0] lane_res;
  sau_wait_set_t [NumBanks-1:0] wait_set;
  sau_grant_t    [NumBanks-1:0] grant;
  sau_bcast_t    [NumBanks-1:0] bcast_in;
  logic          [  NumReq-1:0] rsp_valid;
  sau_rsp_t      [  NumReq-1:0] rsp;
  sau_bcast_t    [NumBanks-1:0] bcast_out;

  sau_resp #(
    .Cfg  (Cfg),
    .rsp_t(sau_rsp_t)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_reset_i (in_reset),
    .err_i      (err),
    .lock_rsp_i (lock_rsp),
    .db_rsp_i   (db_rsp),
    .lane_res_i (lane_res),
    .wait_set_i (wait_set),
    .grant_i    (grant),
    .bcast_i    (bcast_in),
    .rsp_valid_o(rsp_valid),
    .rsp_o      (rsp),
    .bcast_o    (bcast_out)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // ==========================================================================
  // Requests in flight
  // ==========================================================================
  typedef enum int {
    KIND_ERR,
    KIND_LOCK,
    KIND_DB,
    KIND_LANE
  } kind_e;

  // A decoy grant names the requester but must not mark its response.
  typedef struct {
    int       port;
    longint   accepted;
    kind_e    kind;
    int       unit;
    sau_rsp_t rsp;
    bit       wait_take;
    int       lock;
    int       ticket;
    longint   grant_cycle;
    int       grant_lock;
    int       grant_ticket;
    bit       killed;
    bit       granted;
  } txn_t;

  txn_t   inflight  [     $];
  longint cycle;
  int     reset_left[NumReq];
  int     errors;
  int     shown;
  int     checked;
  int     upgraded;
  int     decoys;
  int     dropped;
  int     compared;

  function automatic void report(string what);
    errors++;
    if (shown < MaxShown) begin
      $display("cycle %0d: %s", cycle, what);
      shown++;
    end
  endfunction

  function automatic int lock_on_bank(int bank);
    return ($urandom % (Cfg.num_locks / NumBanks)) * NumBanks + bank;
  endfunction

  // ==========================================================================
  // New acceptances
  // ==========================================================================
  task automatic accept_new();
    bit bank_used[NumBanks];
    bit lane_used[NumLanes];
    bit db_used;

    db_used = 1'b0;
    for (int b = 0; b < NumBanks; b++) bank_used[b] = 1'b0;
    for (int l = 0; l < NumLanes; l++) lane_used[l] = 1'b0;

    for (int p = 0; p < NumReq; p++) begin
      txn_t t;
      int   pick;
      if (in_reset[p] || ($urandom % 100) < 35) continue;
      t.kind         = KIND_ERR;
      t.unit         = 0;
      t.wait_take    = 1'b0;
      t.lock         = 0;
      t.ticket       = 0;
      t.grant_lock   = 0;
      t.grant_ticket = 0;
      t.killed       = 1'b0;
      t.granted      = 1'b0;
      t.port         = p;
      t.accepted     = cycle;
      t.grant_cycle  = -1;
      pick           = $urandom % 4;
      t.rsp.data     = {$urandom, $urandom};
      t.rsp.status   = sau_status_e'($urandom % 12);
      if (pick == 0) begin
        t.kind       = KIND_ERR;
        t.rsp.data   = '0;
        t.rsp.status = sau_status_e'(1 + $urandom % 3);
      end else if (pick == 1) begin
        int b;
        int what;
        b = $urandom % NumBanks;
        if (bank_used[b]) continue;
        bank_used[b] = 1'b1;
        t.kind       = KIND_LOCK;
        t.unit       = b;
        t.lock       = lock_on_bank(b);
        t.ticket     = $urandom % 256;
        t.rsp.data   = '0;
        what         = $urandom % 5;
        // Waiting take, granted take, release, cancel, refusal
        if (what == 0 || what == 1) begin
          t.wait_take                = (what == 0);
          t.rsp.status               = ST_OK;
          t.rsp.data[TicketW-1:0]    = TicketW'(t.ticket);
          t.rsp.data[TakeGrantedBit] = (what == 1);
        end else if (what == 2) begin
          t.rsp.status = ST_OK;
          t.ticket     = 0;
        end else if (what == 3) begin
          t.rsp.status            = ST_OK;
          t.rsp.data[TicketW-1:0] = TicketW'(t.ticket);
        end else begin
          t.rsp.status = sau_status_e'(4 + $urandom % 6);
        end

        // Grants: of the take itself in a + 1 to a + 4, or a decoy with the
        // right requester and ticket on another lock
        if (($urandom % 100) < 60) begin
          t.grant_cycle  = cycle + 1 + $urandom % 4;
          t.grant_lock   = t.lock;
          t.grant_ticket = t.ticket;
          if (!t.wait_take || ($urandom % 4) == 0) begin
            t.grant_lock = (t.lock + NumBanks * (1 + $urandom % 3)) % Cfg.num_locks;
            if (!t.wait_take) t.grant_lock = lock_on_bank($urandom % NumBanks);
          end
        end
      end else if (pick == 2) begin
        if (db_used) continue;
        db_used = 1'b1;
        t.kind  = KIND_DB;
      end else begin
        int l;
        l = $urandom % NumLanes;
        if (lane_used[l]) continue;
        lane_used[l] = 1'b1;
        t.kind       = KIND_LANE;
        t.unit       = l;
      end
      inflight.push_back(t);
    end
  endtask

  // ==========================================================================
  // Inputs of one cycle
  // ==========================================================================
  task automatic drive_inputs();
    bit granted_req[NumReq];

    err      = '0;
    lock_rsp = '0;
    db_rsp   = '0;
    lane_res = '0;
    wait_set = '0;
    grant    = '0;
    for (int p = 0; p < NumReq; p++) granted_req[p] = 1'b0;

    // Requester resets
    for (int p = 0; p < NumReq; p++) begin
      if (reset_left[p] > 0) begin
        reset_left[p]--;
      end else if (($urandom % 1000) < 15) begin
        reset_left[p] = 1 + $urandom % 4;
      end
      in_reset[p] = reset_left[p] > 0;
    end

    // Results due in this cycle
    foreach (inflight[k]) begin
      txn_t t;
      t = inflight[k];
      if (t.kind == KIND_ERR && cycle == t.accepted + 1) begin
        err[t.port] = '{valid: 1'b1, req_id: ReqIdW'(t.port), rsp: t.rsp};
      end
      if (t.kind == KIND_LOCK && cycle == t.accepted + 1 && t.wait_take) begin
        wait_set[t.unit] = '{
            valid: 1'b1,
            req_id: ReqIdW'(t.port),
            lock: LockIdW'(t.lock),
            ticket: TicketW'(t.ticket)
        };
      end
      if (t.kind == KIND_LOCK && cycle == t.accepted + 2) begin
        lock_rsp[t.unit] = '{valid: 1'b1, req_id: ReqIdW'(t.port), rsp: t.rsp};
      end
      if (t.kind == KIND_DB && cycle == t.accepted + 2) begin
        db_rsp = '{valid: 1'b1, req_id: ReqIdW'(t.port), rsp: t.rsp};
      end
      if (t.kind == KIND_LANE && cycle == t.accepted + 3) begin
        lane_res[t.unit] = '{valid: 1'b1, req_id: ReqIdW'(t.port), rsp: t.rsp};
      end
    end

    // Planned grants, one per bank and requester
    foreach (inflight[k]) begin
      txn_t t;
      int   b;
      t = inflight[k];
      if (t.grant_cycle == cycle) begin
        b = t.grant_lock % NumBanks;
        if (!grant[b].valid && !granted_req[t.port]) begin
          grant[b] = '{
              valid: 1'b1,
              req_id: ReqIdW'(t.port),
              lock: LockIdW'(t.grant_lock),
              ticket: TicketW'(t.grant_ticket)
          };
          granted_req[t.port] = 1'b1;
        end
      end
    end

    // Unrelated grants on idle banks
    for (int b = 0; b < NumBanks; b++) begin
      int p;
      p = $urandom % NumReq;
      if (!grant[b].valid && !granted_req[p] && ($urandom % 100) < 30) begin
        grant[b] = '{
            valid: 1'b1,
            req_id: ReqIdW'(p),
            lock: LockIdW'(lock_on_bank(b)),
            ticket: TicketW'($urandom % 256)
        };
        granted_req[p] = 1'b1;
      end
      bcast_in[b] = '{
          valid: 1'($urandom),
          lock: LockIdW'($urandom),
          serving: TicketW'($urandom)
      };
    end
  endtask

  // ==========================================================================
  // Reference: kills and take-response upgrade in this cycle
  // ==========================================================================
  function automatic void model_cycle();
    foreach (inflight[k]) begin
      if (cycle > inflight[k].accepted && cycle <= inflight[k].accepted + 4) begin
        if (in_reset[inflight[k].port]) inflight[k].killed = 1'b1;
      end
      if (inflight[k].wait_take
          && (cycle == inflight[k].accepted + 2 || cycle == inflight[k].accepted + 3)) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (grant[b].valid
              && int'(grant[b].req_id) == inflight[k].port
              && int'(grant[b].lock) == inflight[k].lock
              && int'(grant[b].ticket) == inflight[k].ticket) begin
            inflight[k].granted = 1'b1;
          end
        end
      end
      if (inflight[k].kind == KIND_LOCK && inflight[k].grant_cycle == cycle
          && !inflight[k].wait_take) begin
        decoys++;
      end
    end
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================
  task automatic check_outputs();
    bit       expect_valid[NumReq];
    sau_rsp_t expect_rsp  [NumReq];

    for (int p = 0; p < NumReq; p++) expect_valid[p] = 1'b0;
    foreach (inflight[k]) begin
      if (inflight[k].accepted + 4 == cycle) begin
        if (inflight[k].killed) begin
          dropped++;
        end else begin
          expect_valid[inflight[k].port] = 1'b1;
          expect_rsp[inflight[k].port]   = inflight[k].rsp;
          if (inflight[k].granted) begin
            expect_rsp[inflight[k].port].data[TakeGrantedBit] = 1'b1;
            upgraded++;
          end
        end
      end
    end

    for (int p = 0; p < NumReq; p++) begin
      compared++;
      if (rsp_valid[p] !== expect_valid[p]) begin
        report($sformatf("port %0d valid %b, expected %b", p, rsp_valid[p], expect_valid[p]));
      end else if (expect_valid[p]) begin
        checked++;
        if (rsp[p] !== expect_rsp[p]) begin
          report($sformatf("port %0d response %h, expected %h", p, rsp[p], expect_rsp[p]));
        end
      end
    end
    compared++;
    if (bcast_out !== bcast_in) report("broadcast lanes differ from the bank broadcasts");

    while (inflight.size() > 0 && inflight[0].accepted + 4 <= cycle) begin
      void'(inflight.pop_front());
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    cycle    = 0;
    errors   = 0;
    shown    = 0;
    checked  = 0;
    upgraded = 0;
    decoys   = 0;
    dropped  = 0;
    compared = 0;
    rst_n    = 1'b0;
    in_reset = '1;
    err      = '0;
    lock_rsp = '0;
    db_rsp   = '0;
    lane_res = '0;
    wait_set = '0;
    grant    = '0;
    bcast_in = '0;
    for (int p = 0; p < NumReq; p++) reset_left[p] = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    repeat (NumCycles) begin
      @(negedge clk);
      drive_inputs();
      model_cycle();
      #1;
      check_outputs();
      accept_new();
      @(posedge clk);
      cycle++;
    end

    // A run that never reached the upgrade or the decoys proves nothing.
    compared += 3;
    if (upgraded == 0) report("no take response was marked granted");
    if (decoys == 0) report("no decoy grant was issued");
    if (dropped == 0) report("no response was dropped by a requester reset");

    $display("%0d responses checked, %0d marked granted, %0d decoy grants, %0d dropped", checked,
             upgraded, decoys, dropped);
    // Each port compare in each cycle counts as one check.
    $display("%0d passed, %0d failed", compared - errors, errors);
    if (errors != 0) begin
      $fatal(1, "response unit testbench failed with %0d mismatches", errors);
    end
    $finish;
  end

endmodule
