// ============================================================================
// sau_doorbell.sv
// Doorbell unit with operation execute and responses
// ============================================================================
module sau_doorbell
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg = SauClusterCfg,

  localparam int unsigned NumReq   = Cfg.num_req,
  localparam int unsigned NumCores = Cfg.num_cores
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  sau_db_op_t                 db_op_i,
  input  logic        [   TimeW-1:0] time_i,
  input  logic                       reload_i,
  input  logic        [  FrameW-1:0] old_frame_i,
  input  logic        [  NumReq-1:0] in_reset_i,
  output sau_result_t                db_rsp_o,
  output logic        [NumCores-1:0] irq_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int unsigned NumDoorbells = Cfg.doorbells_per_core;
  localparam int unsigned CoreW = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned ReqW = (NumReq > 1) ? $clog2(NumReq) : 1;

  typedef struct packed {
    logic ring;
    logic arm;
    logic disarm;
    logic claim;
    logic enable;
    logic time_read;
  } kind_t;

  // ==========================================================================
  // Operation register
  // ==========================================================================
  // The operation is decoded before the register, so the core and doorbell
  // selects leave it one-hot and each bit drives only its own slice or one
  // doorbell per slice.
  kind_t                    kind_d;
  logic  [    NumCores-1:0] core_select_d;
  logic  [NumDoorbells-1:0] select_d;

  always_comb begin
    kind_d           = '0;
    kind_d.ring      = db_op_i.op == OP_DB_RING;
    kind_d.arm       = db_op_i.op == OP_DB_ARM;
    kind_d.disarm    = db_op_i.op == OP_DB_DISARM;
    kind_d.claim     = db_op_i.op == OP_DB_CLAIM;
    kind_d.enable    = db_op_i.op == OP_DB_ENABLE;
    kind_d.time_read = db_op_i.op == OP_TIME_READ;

    for (int k = 0; k < NumCores; k++) begin
      core_select_d[k] = db_op_i.core == CoreIdW'(k);
    end
    for (int i = 0; i < NumDoorbells; i++) begin
      select_d[i] = db_op_i.index == DbIdW'(i);
    end
  end

  logic                     op_valid_q;
  kind_t                    op_kind_q;
  logic  [        ReqW-1:0] op_req_q;
  logic  [       CoreW-1:0] op_core_q;
  logic  [    NumCores-1:0] op_core_select_q;
  logic  [NumDoorbells-1:0] op_select_q;
  logic  [       DataW-1:0] op_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= db_op_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    op_kind_q        <= kind_d;
    op_req_q         <= ReqW'(db_op_i.req_id);
    op_core_q        <= CoreW'(db_op_i.core);
    op_core_select_q <= core_select_d;
    op_select_q      <= select_d;
    op_data_q        <= db_op_i.data;
  end

  // ==========================================================================
  // Execute
  // ==========================================================================
  logic [NumCores-1:0] core_in_reset;
  logic                killed;
  logic                refused;
  logic                live;
  logic                arm_at_once;

  assign core_in_reset = in_reset_i[NumCores-1:0];
  always_comb begin
    killed = 1'b0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (op_req_q == ReqW'(r)) begin
        killed = in_reset_i[r];
      end
    end
  end

  assign refused       = !op_kind_q.time_read && core_in_reset[op_core_q];
  assign live          = op_valid_q && !killed;
  assign arm_at_once   = op_data_q <= time_i;

  // ==========================================================================
  // Arm record for the reload rule
  // ==========================================================================
  // A doorbell armed in the pulse cycle has no registered frame match for
  // its new compare value, so its frame is kept here and checked against
  // the old frame in the reload cycle.
  logic [    NumCores-1:0] last_arm_q;
  logic [NumDoorbells-1:0] last_arm_select_q;
  logic [      FrameW-1:0] last_arm_frame_q;
  logic                    last_arm_frame_match;
  logic [    NumCores-1:0] arm_here;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_arm_q <= '0;
    end else begin
      last_arm_q <= arm_here;
    end
  end

  always_ff @(posedge clk_i) begin
    last_arm_select_q <= op_select_q;
    last_arm_frame_q  <= op_data_q[TimeW-1:CycleW];
  end

  assign last_arm_frame_match = last_arm_frame_q == old_frame_i;

  // ==========================================================================
  // Core slices
  // ==========================================================================
  logic [NumDoorbells-1:0] pending     [NumCores];
  logic [NumDoorbells-1:0] enable      [NumCores];
  logic [    NumCores-1:0] still_armed;
  logic [    NumCores-1:0] here;

  for (genvar k = 0; k < NumCores; k++) begin : g_core
    assign here[k]     = live && op_core_select_q[k] && !op_kind_q.time_read && !in_reset_i[k];
    assign arm_here[k] = here[k] && op_kind_q.arm;

    sau_doorbell_core #(
      .Cfg(Cfg)
    ) u_core (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .in_reset_i            (in_reset_i[k]),
      .time_i                (time_i),
      .reload_i              (reload_i),
      .last_arm_i            (last_arm_q[k]),
      .last_arm_select_i     (last_arm_select_q),
      .last_arm_frame_match_i(last_arm_frame_match),
      .ring_i                (here[k] && op_kind_q.ring),
      .arm_i                 (arm_here[k]),
      .arm_at_once_i         (arm_at_once),
      .disarm_i              (here[k] && op_kind_q.disarm),
      .claim_i               (here[k] && op_kind_q.claim),
      .enable_i              (here[k] && op_kind_q.enable),
      .select_i              (op_select_q),
      .data_i                (op_data_q),
      .pending_o             (pending[k]),
      .enable_o              (enable[k]),
      .still_armed_o         (still_armed[k]),
      .irq_o                 (irq_o[k])
    );
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  sau_result_t rsp_d;
  sau_result_t rsp_q;

  always_comb begin
    rsp_d = '0;

    if (live) begin
      rsp_d.valid      = 1'b1;
      rsp_d.req_id     = ReqIdW'(op_req_q);
      rsp_d.rsp.status = refused ? ST_IN_RESET : ST_OK;

      if (op_kind_q.time_read) begin
        rsp_d.rsp.data = time_i;
      end else if (!refused) begin
        if (op_kind_q.disarm) rsp_d.rsp.data = DataW'(still_armed[op_core_q]);
        if (op_kind_q.claim) rsp_d.rsp.data = DataW'(pending[op_core_q]);
        if (op_kind_q.enable) rsp_d.rsp.data = DataW'(enable[op_core_q]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign db_rsp_o = rsp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  if (NumDoorbells > 32 || NumCores > NumReq) begin : g_cfg_check
    $error("doorbell unit needs at most 32 doorbells per core and a port per core");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) db_op_i.valid |-> is_db_op(db_op_i.op))
  else $error("non-doorbell operation sent to the doorbell unit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      db_op_i.valid && db_op_i.op != OP_TIME_READ |-> 32'(db_op_i.core) < NumCores)
  else $error("doorbell operation names a core that does not exist");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      db_op_i.valid |-> 32'(db_op_i.req_id) < NumReq)
  else $error("doorbell operation from an unknown requester");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(here))
  else $error("more than one doorbell operation in a cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_q |-> $onehot(op_kind_q))
  else $error("doorbell operation kind not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      db_rsp_o.valid |-> $past(db_op_i.valid, 2))
  else $error("doorbell response without an operation");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (irq_o & in_reset_i[NumCores-1:0]) == '0)
  else $error("interrupt raised for a core in reset");
  // verilog_format: on
`endif

endmodule
