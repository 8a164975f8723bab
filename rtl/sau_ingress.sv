// ============================================================================
// sau_ingress.sv
// Port queues, error path and target arbitration
// ============================================================================
module sau_ingress
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg   = SauClusterCfg,
  parameter type      req_t = sau_req_t,

  localparam int unsigned NumReq   = Cfg.num_req,
  localparam int unsigned NumBanks = Cfg.num_lock_banks,
  localparam int unsigned NumLanes = Cfg.num_mem_banks * Cfg.lanes_per_bank
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic          [  NumReq-1:0]             req_valid_i,
  output logic          [  NumReq-1:0]             req_ready_o,
  input  req_t          [  NumReq-1:0]             req_i,
  input  logic          [  NumReq-1:0]             in_reset_i,
  output sau_lane_op_t  [NumLanes-1:0]             lane_op_o,
  output sau_db_op_t                               db_op_o,
  output sau_lock_evt_t [NumBanks-1:0]             lock_evt_o,
  input  logic          [NumBanks-1:0]             lock_busy_i,
  input  logic          [NumBanks-1:0]             advance_hold_i,
  output sau_result_t   [  NumReq-1:0]             err_o,
  input  logic          [  NumReq-1:0]             rel_room_i,
  output logic          [  NumReq-1:0]             rel_accept_o,
  input  sau_rel_cand_t [NumBanks-1:0][NumReq-1:0] rel_cand_i,
  output logic          [NumBanks-1:0][NumReq-1:0] rel_pop_o,
  input  sau_cmd_t                                 cmd_i,
  input  logic          [    AgeW-1:0]             cmd_age_i,
  output logic                                     cmd_accept_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int unsigned AgeBits = Cfg.age_bits;
  localparam int unsigned LaneShift = $clog2(NumLanes);
  localparam int unsigned WordShift = 3;
  localparam int unsigned UpperBit = 2;
  localparam int unsigned LaneOpW = $bits(sau_lane_op_t);
  localparam int unsigned DbOpW = $bits(sau_db_op_t);

  localparam logic [AgeBits-1:0] AgeMax = '1;

  // Ages from the drain unit and the registers are clamped to the arbitration
  // width, where every older timestamp counts as equal.
  function automatic logic [AgeBits-1:0] clamp_age(logic [AgeW-1:0] age);
    logic [AgeW:0] wide;

    wide = {1'b0, age};
    return ((wide >> AgeBits) != '0) ? AgeMax : age[AgeBits-1:0];
  endfunction

  function automatic sau_event_e event_of(sau_op_e op);
    if (op == OP_RELEASE) begin
      return EV_RELEASE;
    end else if (op == OP_CANCEL) begin
      return EV_CANCEL;
    end
    return EV_TAKE;
  endfunction

  // ==========================================================================
  // Port queues
  // ==========================================================================
  logic        [NumReq-1:0]               head_valid;
  req_t        [NumReq-1:0]               head_req;
  sau_target_e [NumReq-1:0]               head_target;
  logic        [NumReq-1:0][NumLanes-1:0] head_lane_hot;
  logic        [NumReq-1:0][NumBanks-1:0] head_bank_hot;
  logic        [NumReq-1:0]               is_release;
  sau_status_e [NumReq-1:0]               head_status;
  logic        [NumReq-1:0][ AgeBits-1:0] head_age;
  logic        [NumReq-1:0]               pop;

  for (genvar r = 0; r < NumReq; r++) begin : g_port
    sau_port_queue #(
      .Cfg  (Cfg),
      .req_t(req_t)
    ) u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_reset_i     (in_reset_i[r]),
      .valid_i        (req_valid_i[r]),
      .ready_o        (req_ready_o[r]),
      .req_i          (req_i[r]),
      .head_valid_o   (head_valid[r]),
      .head_req_o     (head_req[r]),
      .head_target_o  (head_target[r]),
      .head_lane_hot_o(head_lane_hot[r]),
      .head_bank_hot_o(head_bank_hot[r]),
      .head_release_o (is_release[r]),
      .head_status_o  (head_status[r]),
      .head_age_o     (head_age[r]),
      .pop_i          (pop[r])
    );
  end

  // ==========================================================================
  // Candidates
  // ==========================================================================
  logic [  NumReq-1:0]                          db_head;
  logic [  NumReq-1:0]                          err_accept;
  logic [NumLanes-1:0][NumReq-1:0]              lane_req;
  logic [NumBanks-1:0][NumReq-1:0]              bank_head;
  logic [NumBanks-1:0][NumReq-1:0]              bank_compl;
  logic [NumBanks-1:0][NumReq-1:0][AgeBits-1:0] compl_age;
  logic [NumBanks-1:0]                          bank_cmd;
  logic [ AgeBits-1:0]                          cmd_age;
  logic [ LockIdW-1:0]                          cmd_bank;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      db_head[r]    = head_valid[r] && (head_target[r] == TGT_DB);
      err_accept[r] = head_valid[r] && (head_target[r] == TGT_ERR);
    end

    for (int unsigned k = 0; k < NumLanes; k++) begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        lane_req[k][r] = head_valid[r] && head_lane_hot[r][k];
      end
    end

    // A release is offered only while its release queue has room
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        bank_head[b][r] = head_valid[r] && head_bank_hot[r][b] && (!is_release[r] || rel_room_i[r]);
        bank_compl[b][r] = rel_cand_i[b][r].valid && !advance_hold_i[b];
        compl_age[b][r] = clamp_age(rel_cand_i[b][r].age);
      end
    end

    cmd_bank = cmd_i.lock & LockIdW'(NumBanks - 1);
    cmd_age  = clamp_age(cmd_age_i);
    // Inspects are never held, because they start no serving advance
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_cmd[b] = cmd_i.valid && (cmd_bank == LockIdW'(b))
          && !(advance_hold_i[b] && (cmd_i.kind == EV_FORCE));
    end
  end

  // ==========================================================================
  // Memory lanes
  // ==========================================================================
  logic [NumLanes-1:0][ NumReq-1:0] lane_grant;
  logic [  NumReq-1:0][LaneOpW-1:0] head_lane_op;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      sau_lane_op_t             op;
      logic         [AddrW-1:0] word;

      word      = head_req[r].addr >> WordShift;
      op.valid  = 1'b1;
      op.req_id = ReqIdW'(r);
      op.op     = head_req[r].op;
      op.size64 = head_req[r].size64;
      op.upper  = !head_req[r].size64 && head_req[r].addr[UpperBit];
      op.row    = RowW'(word >> LaneShift);
      op.data   = head_req[r].data;
      op.cmp    = head_req[r].cmp;

      head_lane_op[r] = op;
    end
  end

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    logic [LaneOpW-1:0] lane_bits;

    sau_rr_arb #(
      .NumReq(NumReq)
    ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (lane_req[k]),
      .grant_o(lane_grant[k])
    );

    always_comb begin
      lane_bits = '0;
      for (int unsigned r = 0; r < NumReq; r++) begin
        lane_bits |= head_lane_op[r] & {LaneOpW{lane_grant[k][r]}};
      end
    end

    assign lane_op_o[k] = sau_lane_op_t'(lane_bits);
  end

  // ==========================================================================
  // Doorbell unit
  // ==========================================================================
  logic [NumReq-1:0] db_grant;
  logic [ DbOpW-1:0] db_bits;

  sau_rr_arb #(
    .NumReq(NumReq)
  ) u_db_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (db_head),
    .grant_o(db_grant)
  );

  always_comb begin
    db_bits = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      sau_db_op_t op;

      op.valid  = 1'b1;
      op.req_id = ReqIdW'(r);
      op.op     = head_req[r].op;
      op.core   = head_req[r].addr[DbIdW+:CoreIdW];
      op.index  = head_req[r].addr[DbIdW-1:0];
      op.data   = head_req[r].data;
      db_bits |= DbOpW'(op) & {DbOpW{db_grant[r]}};
    end
  end

  assign db_op_o = sau_db_op_t'(db_bits);

  // ==========================================================================
  // Lock banks
  // ==========================================================================
  typedef struct packed {
    sau_event_e         kind;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
    logic [SlotW-1:0]   slot;
  } evt_data_t;

  localparam int unsigned WinReqW = (NumReq > 1) ? $clog2(NumReq) : 1;

  logic      [NumBanks-1:0][NumReq-1:0] head_grant;
  logic      [NumBanks-1:0][NumReq-1:0] compl_grant;
  logic      [NumBanks-1:0]             cmd_grant;
  evt_data_t [  NumReq-1:0]             head_data;
  evt_data_t [NumBanks-1:0][NumReq-1:0] compl_data;
  evt_data_t                            cmd_data;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      head_data[r].kind   = event_of(head_req[r].op);
      head_data[r].lock   = head_req[r].addr[LockIdW-1:0];
      head_data[r].ticket = '0;
      head_data[r].slot   = '0;
    end

    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        compl_data[b][r].kind   = EV_COMPLETE;
        compl_data[b][r].lock   = rel_cand_i[b][r].lock;
        compl_data[b][r].ticket = rel_cand_i[b][r].ticket;
        compl_data[b][r].slot   = rel_cand_i[b][r].slot;
      end
    end

    // The command carries its expected serving value as the ticket
    cmd_data.kind   = cmd_i.kind;
    cmd_data.lock   = cmd_i.lock;
    cmd_data.ticket = cmd_i.expected;
    cmd_data.slot   = '0;
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic                    win_valid;
    logic      [WinReqW-1:0] win_req;
    evt_data_t               win_data;

    sau_age_arb #(
      .NumReq   (NumReq),
      .AgeBits  (AgeBits),
      .payload_t(evt_data_t)
    ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .busy_i       (lock_busy_i[b]),
      .head_valid_i (bank_head[b]),
      .head_age_i   (head_age),
      .head_data_i  (head_data),
      .compl_valid_i(bank_compl[b]),
      .compl_age_i  (compl_age[b]),
      .compl_data_i (compl_data[b]),
      .cmd_valid_i  (bank_cmd[b]),
      .cmd_age_i    (cmd_age),
      .cmd_data_i   (cmd_data),
      .head_grant_o (head_grant[b]),
      .compl_grant_o(compl_grant[b]),
      .cmd_grant_o  (cmd_grant[b]),
      .win_valid_o  (win_valid),
      .win_req_o    (win_req),
      .win_data_o   (win_data)
    );

    always_comb begin
      lock_evt_o[b].valid  = win_valid;
      lock_evt_o[b].kind   = win_data.kind;
      lock_evt_o[b].req_id = ReqIdW'(win_req);
      lock_evt_o[b].lock   = win_data.lock;
      lock_evt_o[b].ticket = win_data.ticket;
      lock_evt_o[b].slot   = win_data.slot;
    end

    // The drain takes the completion grant as it is, one-hot by requester,
    // so no encode and compare sits between the arbiter and the queues.
    assign rel_pop_o[b] = compl_grant[b];
  end

  assign cmd_accept_o = |cmd_grant;

  // ==========================================================================
  // Pops
  // ==========================================================================
  // Every acceptance of a port is gathered into one vector and reduced at
  // once, which keeps the pop a balanced tree.
  localparam int unsigned NumAccepts = NumLanes + NumBanks + 2;

  logic [NumReq-1:0][  NumBanks-1:0] bank_accepts;
  logic [NumReq-1:0][NumAccepts-1:0] port_accepts;
  logic [NumReq-1:0]                 lock_accept;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        bank_accepts[r][b]          = head_grant[b][r];
        port_accepts[r][NumLanes+b] = head_grant[b][r];
      end
      for (int unsigned k = 0; k < NumLanes; k++) begin
        port_accepts[r][k] = lane_grant[k][r];
      end
      port_accepts[r][NumLanes+NumBanks]   = db_grant[r];
      port_accepts[r][NumLanes+NumBanks+1] = err_accept[r];

      lock_accept[r] = |bank_accepts[r];
      pop[r]         = |port_accepts[r];
    end
  end

  assign rel_accept_o = lock_accept & is_release;

  // ==========================================================================
  // Error path
  // ==========================================================================
  sau_result_t [NumReq-1:0] err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        err_q[r].valid      <= err_accept[r];
        err_q[r].req_id     <= ReqIdW'(r);
        err_q[r].rsp.status <= err_accept[r] ? head_status[r] : ST_OK;
        err_q[r].rsp.data   <= '0;
      end
    end
  end

  assign err_o = err_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  for (genvar r = 0; r < NumReq; r++) begin : g_port_check
    logic [NumLanes+NumBanks+1:0] accepts;

    always_comb begin
      for (int unsigned k = 0; k < NumLanes; k++) begin
        accepts[k] = lane_grant[k][r];
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        accepts[NumLanes+b] = head_grant[b][r];
      end
      accepts[NumLanes+NumBanks]   = db_grant[r];
      accepts[NumLanes+NumBanks+1] = err_accept[r];
    end

    assert property ($onehot0(accepts))
    else $error("port head accepted by more than one target");

    assert property (pop[r] |-> head_valid[r])
    else $error("acceptance without a valid head");

    assert property (in_reset_i[r] |-> !pop[r])
    else $error("acceptance of a requester in reset");

    assert property (err_accept[r] |-> head_age[r] == '0)
    else $error("erroneous head not accepted in its first head cycle");

    assert property (rel_accept_o[r] |-> rel_room_i[r])
    else $error("release accepted without release queue room");

    assert property (err_o[r].valid |-> err_o[r].rsp.status != ST_OK && err_o[r].rsp.data == '0)
    else $error("error result without an error status");

    assert property (head_valid[r] && !pop[r] |=> head_valid[r] || in_reset_i[r])
    else $error("head lost without acceptance");
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    logic [2*NumReq:0] grants;

    assign grants = {cmd_grant[b], compl_grant[b], head_grant[b]};

    assert property (lock_busy_i[b] |-> !lock_evt_o[b].valid)
    else $error("event accepted by a busy lock bank");

    for (genvar r = 0; r < NumReq; r++) begin : g_pop_check
      assert property (rel_pop_o[b][r] |-> rel_cand_i[b][r].valid)
      else $error("completion popped without a candidate");
    end

    assert property (lock_evt_o[b].valid |-> $onehot(grants))
    else $error("lock event without exactly one grant");

    assert property ((rel_pop_o[b] != '0)
                     == (lock_evt_o[b].valid && (lock_evt_o[b].kind == EV_COMPLETE)))
    else $error("completion pop without its completion event");

    assert property (rel_pop_o[b] != '0 |-> rel_pop_o[b][lock_evt_o[b].req_id])
    else $error("completion pop names another requester than the event");

    // The drain withholds a requester's next offer to a bank for the cycle
    // after a pop, which costs nothing only while the bank is busy then.
    assert property (rel_pop_o[b] != '0 |=> lock_busy_i[b])
    else $error("lock bank idle in the cycle after a completion");
  end

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane_check
    for (genvar r = 0; r < NumReq; r++) begin : g_source_check
      assert property (lane_op_o[k].valid && int'(lane_op_o[k].req_id) == r |-> lane_req[k][r])
      else $error("lane operation from a head of another lane");
    end
  end

  assert property ($onehot0(cmd_grant))
  else $error("supervisor command accepted twice");

  assert property (cmd_accept_o |-> cmd_i.valid)
  else $error("supervisor command accepted without a command");
`endif

endmodule
