// ============================================================================
// tb_mem_lane.sv
// Unit testbench of the memory lane and bank
// ============================================================================
module tb_mem_lane;

  import sau_pkg::*;
  import mem_lane_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // The cluster lane maps to register-file macros and the formal-size bank
  // to flops, so one run covers both RAM forms.
  localparam sau_cfg_t    MacroCfg     = SauClusterCfg;
  localparam sau_cfg_t    FlopCfg      = SauFormalCfg;
  localparam int unsigned BankLanes    = FlopCfg.lanes_per_bank;
  localparam int unsigned FlopRows     = FlopCfg.words_per_bank / FlopCfg.lanes_per_bank;
  localparam int unsigned BlockCycles  = 500;
  localparam int unsigned RandomBlocks = 48;
  localparam int unsigned SetupCycles  = 8;
  localparam int unsigned QuietCycles  = 8;
  localparam int unsigned ClockHalf    = 5;

  // Row setup, random blocks, quiet cycles, read-back, quiet cycles
  localparam int unsigned RandomStart  = SetupCycles;
  localparam int unsigned RandomEnd    = RandomStart + RandomBlocks * BlockCycles;
  localparam int unsigned ReadStart    = RandomEnd + QuietCycles;
  localparam int unsigned ReadEnd      = ReadStart + SetupCycles;
  localparam int unsigned TotalCycles  = ReadEnd + QuietCycles;

  // Issue rate and reset rate of each block, in turn
  localparam int unsigned IssueSteps   = 4;
  localparam int unsigned ResetSteps   = 3;
  localparam int unsigned IssuePercent[IssueSteps] = '{100, 80, 50, 25};
  localparam int unsigned ResetRate[ResetSteps]    = '{0, 8, 40};

  // ==========================================================================
  // Clock, reset and devices
  // ==========================================================================
  logic                                clk;
  logic                                rst_n;

  sau_lane_op_t                        macro_op;
  logic         [MacroCfg.num_req-1:0] macro_in_reset;
  sau_result_t                         macro_res;

  sau_lane_op_t [       BankLanes-1:0] bank_op;
  logic         [ FlopCfg.num_req-1:0] bank_in_reset;
  sau_result_t  [       BankLanes-1:0] bank_res;

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  sau_mem_lane #(
    .Cfg(MacroCfg)
  ) u_macro_lane (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .op_i      (macro_op),
    .in_reset_i(macro_in_reset),
    .res_o     (macro_res)
  );

  sau_mem_bank #(
    .Cfg(FlopCfg)
  ) u_flop_bank (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .lane_op_i (bank_op),
    .in_reset_i(bank_in_reset),
    .lane_res_o(bank_res)
  );

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  lane_agent     macro_agent;
  lane_agent     bank_agent   [BankLanes];
  reset_stimulus macro_resets;
  reset_stimulus bank_resets;

  // Rows on both sides of each macro boundary, with two hot rows at one
  int unsigned   macro_rows[$] = '{127, 128, 0, 1, 255, 256, 300, 511};

  // Operation of one lane in a step of the sequence
  function automatic sau_lane_op_t next_op(lane_agent agent, int unsigned step, int unsigned cycle,
                                           bit [31:0] blocked);
    if (step < RandomStart) begin
      return (step < agent.rows.size()) ? agent.init_op(cycle, step, blocked) : agent.idle();
    end
    if (step < RandomEnd) begin
      return agent.random_op(cycle, blocked);
    end
    if (step >= ReadStart && step < ReadEnd && step - ReadStart < agent.rows.size()) begin
      return agent.read_op(cycle, step - ReadStart, blocked);
    end
    return agent.idle();
  endfunction

  // Issue and reset rates of one random block
  function automatic void start_block(int unsigned block);
    int unsigned reset_rate;
    reset_rate                  = ResetRate[(block / IssueSteps) % ResetSteps];
    macro_agent.issue_percent   = IssuePercent[block % IssueSteps];
    macro_resets.rate_per_mille = reset_rate;
    bank_resets.rate_per_mille  = reset_rate;
    for (int unsigned lane = 0; lane < BankLanes; lane++) begin
      bank_agent[lane].issue_percent = IssuePercent[(block + lane) % IssueSteps];
    end
  endfunction

  initial begin
    int unsigned seed;
    int unsigned cycle;
    int unsigned passed;
    int unsigned failed;
    int unsigned flop_rows[$];
    bit [31:0]   macro_reset_now;
    bit [31:0]   bank_reset_now;
    bit [31:0]   bank_blocked;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    $display("tb_mem_lane: seed %0d", seed);

    for (int unsigned row = 0; row < FlopRows; row++) begin
      flop_rows.push_back(row);
    end
    macro_agent  = new("macro lane", MacroCfg.num_req, macro_rows, 2);
    macro_resets = new(MacroCfg.num_req);
    bank_resets  = new(FlopCfg.num_req);
    for (int unsigned lane = 0; lane < BankLanes; lane++) begin
      bank_agent[lane] = new($sformatf("flop bank lane %0d", lane), FlopCfg.num_req, flop_rows, 0);
    end

    rst_n          = 1'b0;
    macro_op       = macro_agent.idle();
    macro_in_reset = '0;
    bank_op        = '0;
    bank_in_reset  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    for (int unsigned step = 0; step < TotalCycles; step++) begin
      @(negedge clk);
      cycle++;

      // Block settings
      if (step >= RandomStart && step < RandomEnd && (step - RandomStart) % BlockCycles == 0) begin
        start_block((step - RandomStart) / BlockCycles);
      end else if (step == RandomEnd) begin
        macro_resets.rate_per_mille = 0;
        bank_resets.rate_per_mille  = 0;
      end

      // Inputs of this cycle
      macro_reset_now = macro_resets.step();
      bank_reset_now  = bank_resets.step();
      macro_op        = next_op(macro_agent, step, cycle, macro_reset_now);
      bank_blocked    = bank_reset_now;
      for (int unsigned lane = 0; lane < BankLanes; lane++) begin
        bank_op[lane] = next_op(bank_agent[lane], step, cycle, bank_blocked);
        if (bank_op[lane].valid) begin
          bank_blocked[bank_op[lane].req_id] = 1'b1;
        end
      end
      macro_in_reset = macro_reset_now[MacroCfg.num_req-1:0];
      bank_in_reset  = bank_reset_now[FlopCfg.num_req-1:0];

      // Outputs of this cycle
      #1;
      macro_agent.observe(cycle, macro_reset_now, macro_res);
      for (int unsigned lane = 0; lane < BankLanes; lane++) begin
        bank_agent[lane].observe(cycle, bank_reset_now, bank_res[lane]);
      end
    end

    // ========================================================================
    // Summary
    // ========================================================================
    macro_agent.report();
    passed = macro_agent.passed;
    failed = macro_agent.failed;
    for (int unsigned lane = 0; lane < BankLanes; lane++) begin
      bank_agent[lane].report();
      passed += bank_agent[lane].passed;
      failed += bank_agent[lane].failed;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_mem_lane failed");
    end
    $finish;
  end

endmodule
