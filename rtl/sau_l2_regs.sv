// ============================================================================
// sau_l2_regs.sv
// Shared L2 APB registers, counters and interrupt
// ============================================================================
module sau_l2_regs
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg = L2FullCfg,

  localparam int unsigned NumBanks = Cfg.num_banks,
  localparam int unsigned ApbDataW = 32
) (
  input logic clk_i,
  // The reset also drives pready_o, and assertions sample it.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB
  input  logic                  psel_i,
  input  logic                  penable_i,
  input  logic                  pwrite_i,
  input  logic [  ApbAddrW-1:0] paddr_i,
  input  logic [  ApbDataW-1:0] pwdata_i,
  input  logic [ApbDataW/8-1:0] pstrb_i,
  input  logic [           2:0] pprot_i,
  output logic [  ApbDataW-1:0] prdata_o,
  output logic                  pready_o,
  output logic                  pslverr_o,
  output logic                  irq_o,

  // Maintenance walker
  output logic          maint_cmd_valid_o,
  output sau_l2_maint_e maint_cmd_o,
  input  logic          maint_busy_i,
  input  logic          maint_done_i,

  // Bus errors and bank events
  input sau_l2_bus_err_t [         1:0] bus_err_i,
  input sau_l2_events_t  [NumBanks-1:0] events_i
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrGeometry = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrMaintCmd = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrMaintStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrErrAddr = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrErrInfo = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrErrCount = 12'h038;

  localparam logic [ApbDataW-1:0] IdValue = 32'h4C32_0100;

  // Counters: one block of 32 bytes per bank from 0x100, five words used
  localparam int unsigned WordShift = 2;
  localparam int unsigned CounterBase = 1;
  localparam int unsigned BlockLsb = 5;
  localparam int unsigned BlockW = 3;
  localparam int unsigned CounterSelW = 3;
  localparam int unsigned NumCounters = 5;
  localparam int unsigned CounterHits = 0;
  localparam int unsigned CounterMiss = 1;
  localparam int unsigned CounterWb = 2;
  localparam int unsigned CounterInv = 3;
  localparam int unsigned CounterAtom = 4;

  // Interrupt status bits
  localparam int unsigned IrqW = 3;
  localparam int unsigned IrqMaintDone = 0;
  localparam int unsigned IrqFillErr = 1;
  localparam int unsigned IrqWbErr = 2;

  // Error log fields
  localparam int unsigned InfoValid = 0;
  localparam int unsigned InfoWb = 1;
  localparam int unsigned InfoDecode = 2;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  typedef enum logic [3:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG,
    REG_GEOMETRY,
    REG_MAINT_CMD,
    REG_MAINT_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_ERR_ADDR,
    REG_ERR_INFO,
    REG_ERR_COUNT,
    REG_COUNTER
  } reg_e;

  reg_e                   reg_sel;
  logic                   read_only;
  logic [     BlockW-1:0] bank_sel;
  logic [CounterSelW-1:0] counter_sel;

  assign bank_sel    = paddr_i[BlockLsb+:BlockW];
  assign counter_sel = paddr_i[WordShift+:CounterSelW];

  always_comb begin
    case (paddr_i)
      AddrId:          reg_sel = REG_ID;
      AddrConfig:      reg_sel = REG_CONFIG;
      AddrGeometry:    reg_sel = REG_GEOMETRY;
      AddrMaintCmd:    reg_sel = REG_MAINT_CMD;
      AddrMaintStatus: reg_sel = REG_MAINT_STATUS;
      AddrIrqStatus:   reg_sel = REG_IRQ_STATUS;
      AddrIrqEnable:   reg_sel = REG_IRQ_ENABLE;
      AddrErrAddr:     reg_sel = REG_ERR_ADDR;
      AddrErrInfo:     reg_sel = REG_ERR_INFO;
      AddrErrCount:    reg_sel = REG_ERR_COUNT;
      default:         reg_sel = REG_NONE;
    endcase

    if (32'(paddr_i[ApbAddrW-1:BlockLsb+BlockW]) == CounterBase &&
        32'(bank_sel) < NumBanks && 32'(counter_sel) < NumCounters &&
        paddr_i[WordShift-1:0] == '0) begin
      reg_sel = REG_COUNTER;
    end
  end

  always_comb begin
    case (reg_sel)
      REG_MAINT_CMD, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_INFO: read_only = 1'b0;
      default:                                                     read_only = 1'b1;
    endcase
  end

  // ==========================================================================
  // Transfer phases
  // ==========================================================================
  // Byte strobes are treated as all ones and the protection type is ignored
  logic unused_apb;

  assign unused_apb = ^{pstrb_i, pprot_i};

  logic setup;
  logic access;

  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  // The address is decoded in the setup phase, and the access phase reads
  // or writes the registers as they stand in that cycle.
  reg_e                   sel_q;
  logic [     BlockW-1:0] bank_q;
  logic [CounterSelW-1:0] counter_sel_q;
  logic                   error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q         <= REG_NONE;
      bank_q        <= '0;
      counter_sel_q <= '0;
      error_q       <= 1'b0;
    end else if (setup) begin
      sel_q         <= reg_sel;
      bank_q        <= bank_sel;
      counter_sel_q <= counter_sel;
      error_q       <= reg_sel == REG_NONE || (pwrite_i && read_only);
    end
  end

  // A command that is not clean-all or flush-all, or that comes while a
  // walk is running or starting, is refused.
  logic cmd_valid_q;
  logic cmd_known;
  logic cmd_refused;
  logic read;
  logic write;

  assign cmd_known = pwdata_i == ApbDataW'(L2_MAINT_CLEAN) || pwdata_i == ApbDataW'(L2_MAINT_FLUSH);
  assign cmd_refused = sel_q == REG_MAINT_CMD && pwrite_i &&
                       (!cmd_known || maint_busy_i || cmd_valid_q);

  assign read = access && !pwrite_i;
  assign write = access && pwrite_i && !error_q && !cmd_refused;

  // ==========================================================================
  // Maintenance command
  // ==========================================================================
  sau_l2_maint_e cmd_q;
  sau_l2_maint_e last_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= L2_MAINT_NONE;
      last_cmd_q  <= L2_MAINT_NONE;
    end else begin
      cmd_valid_q <= write && sel_q == REG_MAINT_CMD;
      if (write && sel_q == REG_MAINT_CMD) begin
        cmd_q      <= sau_l2_maint_e'(pwdata_i[1:0]);
        last_cmd_q <= sau_l2_maint_e'(pwdata_i[1:0]);
      end
    end
  end

  assign maint_cmd_valid_o = cmd_valid_q;
  assign maint_cmd_o       = cmd_q;

  // ==========================================================================
  // Error log
  // ==========================================================================
  // With a fill and a write-back error in one cycle the fill is logged
  // first. An error in the cycle of a clearing write starts the new log.
  logic                            err_valid_q;
  logic                            err_wb_q;
  logic                            err_decode_q;
  logic            [LineAddrW-1:0] err_line_q;
  logic            [   CountW-1:0] err_count_q;
  logic                            err_clear;
  sau_l2_bus_err_t                 err_first;
  logic            [          1:0] err_seen;

  assign err_clear = write && sel_q == REG_ERR_INFO && pwdata_i[InfoValid];
  assign err_first = bus_err_i[0].valid ? bus_err_i[0] : bus_err_i[1];
  assign err_seen  = {bus_err_i[1].valid, bus_err_i[0].valid};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q  <= 1'b0;
      err_wb_q     <= 1'b0;
      err_decode_q <= 1'b0;
      err_line_q   <= '0;
      err_count_q  <= '0;
    end else begin
      if (err_first.valid && (!err_valid_q || err_clear)) begin
        err_valid_q  <= 1'b1;
        err_wb_q     <= err_first.writeback;
        err_decode_q <= err_first.decode;
        err_line_q   <= err_first.line;
      end else if (err_clear) begin
        err_valid_q  <= 1'b0;
        err_wb_q     <= 1'b0;
        err_decode_q <= 1'b0;
        err_line_q   <= '0;
      end
      err_count_q <= err_count_q + CountW'(err_seen[0]) + CountW'(err_seen[1]);
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  // A status bit set and cleared in one cycle stays set. The interrupt is
  // loaded from the next status, so it follows the status without delay.
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [IrqW-1:0] irq_status_d;
  logic [IrqW-1:0] irq_enable_d;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic            irq_q;

  always_comb begin
    irq_set               = '0;
    irq_set[IrqMaintDone] = maint_done_i;
    for (int unsigned e = 0; e < 2; e++) begin
      if (bus_err_i[e].valid) begin
        irq_set[IrqFillErr] |= !bus_err_i[e].writeback;
        irq_set[IrqWbErr] |= bus_err_i[e].writeback;
      end
    end
  end

  assign irq_clear    = (write && sel_q == REG_IRQ_STATUS) ? pwdata_i[IrqW-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_d = (write && sel_q == REG_IRQ_ENABLE) ? pwdata_i[IrqW-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= (irq_status_d & irq_enable_d) != '0;
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Bank counters
  // ==========================================================================
  // Events are registered before they are counted, to keep the adders off
  // the banks' decision paths. A counter therefore moves one cycle after
  // its event.
  sau_l2_events_t [NumBanks-1:0] events_q;
  logic [CountW-1:0] counter_q[NumBanks][NumCounters];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_counters
    logic [CountW-1:0] step[NumCounters];

    assign step[CounterHits] = CountW'(events_q[b].hit);
    assign step[CounterMiss] = CountW'(events_q[b].miss);
    assign step[CounterWb]   = CountW'(events_q[b].writeback);
    assign step[CounterInv]  = CountW'(events_q[b].invalidations);
    assign step[CounterAtom] = CountW'(events_q[b].atomic);

    for (genvar k = 0; k < NumCounters; k++) begin : g_counter
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          counter_q[b][k] <= '0;
        end else begin
          counter_q[b][k] <= counter_q[b][k] + step[k];
        end
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [ApbDataW-1:0] config_word;
  logic [ApbDataW-1:0] geometry_word;
  logic [ApbDataW-1:0] info_word;
  logic [ApbDataW-1:0] counter_word;
  logic [ApbDataW-1:0] read_data;

  always_comb begin
    config_word           = '0;
    config_word[7:0]      = 8'(Cfg.num_ports);
    config_word[15:8]     = 8'(Cfg.num_cores);
    config_word[19:16]    = 4'(Cfg.num_banks);
    config_word[23:20]    = 4'(Cfg.ways);
    config_word[27:24]    = 4'(Cfg.trackers);
    config_word[31:28]    = 4'(Cfg.park_entries);

    geometry_word         = '0;
    geometry_word[15:0]   = 16'(Cfg.sets_per_bank);
    geometry_word[23:16]  = 8'(LineBytes);
    geometry_word[31:24]  = 8'(Cfg.out_queue_beats);

    info_word             = '0;
    info_word[InfoValid]  = err_valid_q;
    info_word[InfoWb]     = err_wb_q;
    info_word[InfoDecode] = err_decode_q;
  end

  // Counter words are picked by comparing each bank and counter number with
  // the index, so no index reaches past the end in a smaller build.
  always_comb begin
    counter_word = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned k = 0; k < NumCounters; k++) begin
        if (32'(bank_q) == b && 32'(counter_sel_q) == k) begin
          counter_word = counter_q[b][k];
        end
      end
    end
  end

  always_comb begin
    case (sel_q)
      REG_ID:           read_data = IdValue;
      REG_CONFIG:       read_data = config_word;
      REG_GEOMETRY:     read_data = geometry_word;
      REG_MAINT_CMD:    read_data = ApbDataW'(last_cmd_q);
      REG_MAINT_STATUS: read_data = ApbDataW'(maint_busy_i || cmd_valid_q);
      REG_IRQ_STATUS:   read_data = ApbDataW'(irq_status_q);
      REG_IRQ_ENABLE:   read_data = ApbDataW'(irq_enable_q);
      REG_ERR_ADDR:     read_data = ApbDataW'({err_line_q, LineOffW'(0)});
      REG_ERR_INFO:     read_data = info_word;
      REG_ERR_COUNT:    read_data = err_count_q;
      REG_COUNTER:      read_data = counter_word;
      default:          read_data = '0;
    endcase
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  // Every access completes in its first cycle. The ready follows the block
  // reset directly because it must be high in the first cycle out of reset,
  // before any register can have loaded.
  assign pready_o  = rst_ni;
  assign prdata_o  = read ? read_data : '0;
  assign pslverr_o = access && (error_q || cmd_refused);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  if (NumBanks > (1 << BlockW) || Cfg.ways > 15 || Cfg.trackers > 15 || Cfg.park_entries > 15 ||
      Cfg.num_banks > 15)
  begin : g_cfg_check
    $error("configuration does not fit the register map");
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (penable_i |-> psel_i)
  else $error("PENABLE without PSEL");

  assert property (setup |=> access)
  else $error("setup phase not followed by an access phase");

  assert property (setup |=> $stable({paddr_i, pwrite_i, pwdata_i}))
  else $error("APB address, direction or data changed between setup and access");

  assert property (access |=> !access)
  else $error("access phase longer than one cycle with no wait states");

  assert property (maint_cmd_valid_o |-> !maint_busy_i)
  else $error("maintenance command issued while the walker is busy");

  assert property (maint_cmd_valid_o |-> maint_cmd_o inside {L2_MAINT_CLEAN, L2_MAINT_FLUSH})
  else $error("maintenance command of no kind issued");

  assert property ((irq_status_q & irq_enable_q) != '0 |-> irq_o)
  else $error("interrupt low with an enabled status bit set");

  assert property ((irq_status_q & irq_enable_q) == '0 |-> !irq_o)
  else $error("interrupt high with no enabled status bit set");
  // verilog_format: on
`endif

endmodule
