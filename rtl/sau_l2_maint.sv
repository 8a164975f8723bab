// ============================================================================
// sau_l2_maint.sv
// Shared L2 clean-all and flush-all walker
// ============================================================================
module sau_l2_maint
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg = L2FullCfg,

  localparam int unsigned NumBanks = Cfg.num_banks,
  localparam int unsigned WayW     = (Cfg.ways > 1) ? $clog2(Cfg.ways) : 0,
  localparam int unsigned NumSteps = Cfg.sets_per_bank * Cfg.ways,
  localparam int unsigned StepW    = $clog2(NumSteps + 1)
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Command
  input  logic          cmd_valid_i,
  input  sau_l2_maint_e cmd_i,
  output logic          busy_o,
  output logic          done_o,

  // Banks
  output sau_l2_walk_t        [NumBanks-1:0] walk_o,
  input  logic                [NumBanks-1:0] walk_ready_i,
  input  sau_l2_walk_result_t [NumBanks-1:0] walk_result_i,
  input  logic                [NumBanks-1:0] walk_busy_i
);

  // ==========================================================================
  // Walk state
  // ==========================================================================
  // Steps in flight between admission and decision. The pipeline never
  // stalls, so three are in flight at most.
  localparam int unsigned InFlight = 4;
  localparam int unsigned InFlightW = $clog2(InFlight + 1);
  localparam logic [StepW-1:0] WayMask = StepW'((1 << WayW) - 1);

  logic                         busy_q;
  sau_l2_maint_e                kind_q;
  logic                         start;
  logic                         finish;

  logic          [NumBanks-1:0] passed;
  logic          [NumBanks-1:0] idle;

  assign start = cmd_valid_i && !busy_q && cmd_i != L2_MAINT_NONE;

  // ==========================================================================
  // Per-bank step pointers
  // ==========================================================================
  // Steps are offered in set and way order and may be admitted back to
  // back. A step answered with retry rewinds the bank to it, and the steps
  // admitted after it have their results ignored, so no step is passed
  // before every step ahead of it.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [    StepW-1:0] next_q;
    logic [    StepW-1:0] expect_q;
    logic [InFlightW-1:0] fresh_q;
    logic [InFlightW-1:0] stale_q;
    logic                 offer;
    logic                 admit;
    logic                 result;
    logic                 counted;
    logic                 rewind;
    logic [    StepW-1:0] step;

    assign step = next_q;
    assign offer = busy_q && 32'(next_q) < NumSteps;
    assign admit = offer && walk_ready_i[b];
    assign result = walk_result_i[b].valid;

    // Results of steps admitted before the last rewind are not counted
    assign counted = result && stale_q == '0;
    assign rewind = counted && walk_result_i[b].retry;

    always_comb begin
      walk_o[b]       = '0;
      walk_o[b].valid = offer;
      walk_o[b].kind  = kind_q;
      walk_o[b].set   = 6'(step >> WayW);
      walk_o[b].way   = 3'(step & WayMask);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_q   <= '0;
        expect_q <= '0;
        fresh_q  <= '0;
        stale_q  <= '0;
      end else if (start) begin
        next_q   <= '0;
        expect_q <= '0;
        fresh_q  <= '0;
        stale_q  <= '0;
      end else if (rewind) begin
        next_q  <= expect_q;
        fresh_q <= '0;
        stale_q <= fresh_q - 1'b1 + InFlightW'(admit);
      end else begin
        if (admit) begin
          next_q <= next_q + 1'b1;
        end
        if (counted) begin
          expect_q <= expect_q + 1'b1;
        end
        if (result && !counted) begin
          stale_q <= stale_q - 1'b1;
        end
        fresh_q <= fresh_q + InFlightW'(admit) - InFlightW'(counted);
      end
    end

    assign passed[b] = 32'(expect_q) == NumSteps;
    assign idle[b]   = fresh_q == '0 && stale_q == '0 && !walk_busy_i[b];
  end

  // ==========================================================================
  // Command and completion
  // ==========================================================================
  // The walk ends when every bank has passed its last step and the trackers
  // its steps took have ended. Busy falls at the end of the done cycle, so
  // the status bit and busy change together.
  assign finish = busy_q && passed == '1 && idle == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      kind_q <= L2_MAINT_NONE;
    end else if (start) begin
      busy_q <= 1'b1;
      kind_q <= cmd_i;
    end else if (finish) begin
      busy_q <= 1'b0;
    end
  end

  assign busy_o = busy_q;
  assign done_o = finish;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  if (NumSteps > 512) begin : g_cfg_check
    $error("walker step fields hold 64 sets of 8 ways at most");
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    assert property (g_bank[b].fresh_q + g_bank[b].stale_q < InFlightW'(InFlight))
    else $error("bank %0d has more walker steps in flight than its pipeline holds", b);

    assert property (walk_result_i[b].valid |->
                     g_bank[b].fresh_q != '0 || g_bank[b].stale_q != '0)
    else $error("bank %0d answered a walker step that was never admitted", b);

    assert property (!busy_q |-> !walk_o[b].valid)
    else $error("walker step offered to bank %0d while idle", b);

    assert property (walk_o[b].valid |-> walk_o[b].kind != L2_MAINT_NONE)
    else $error("walker step of no kind offered to bank %0d", b);

    assert property (g_bank[b].expect_q <= g_bank[b].next_q)
    else $error("bank %0d passed a step that it never offered", b);
  end

  assert property (cmd_valid_i |-> !busy_q)
  else $error("maintenance command while the walker is busy");

  assert property (done_o |=> !busy_o)
  else $error("walker still busy after done");

  assert property (done_o |-> busy_o)
  else $error("walker done while not busy");
  // verilog_format: on
`endif

endmodule
