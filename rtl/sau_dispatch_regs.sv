// ============================================================================
// sau_dispatch_regs.sv
// Job dispatcher APB registers and interrupt
// ============================================================================
module sau_dispatch_regs
  import sau_dispatch_pkg::*;
#(
  parameter sau_dispatch_cfg_t Cfg = DispatchFullCfg,

  localparam int unsigned NumAcc      = Cfg.num_acc,
  localparam int unsigned NumSym      = Cfg.sym_entries,
  localparam int unsigned LevelW      = SlotW + 1,
  localparam int unsigned EventLevelW = $clog2(Cfg.event_fifo_depth + 1),
  localparam int unsigned NumCounters = 5,
  localparam int unsigned FaultW      = 3,
  localparam int unsigned ApbAddrW    = 12,
  localparam int unsigned ApbDataW    = 32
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

  // Settings
  output logic [    NumAcc-1:0] acc_enable_o,
  output logic [HsfCyclesW-1:0] hsf_cycles_o,
  output logic [      HsfW-1:0] hsf_count_o,
  output logic [ SymCountW-1:0] sym_count_o,
  output logic [ SymStartW-1:0] sym_start_o [NumSym],
  output logic [    LimitW-1:0] grace_o     [NumAcc],
  output logic [    LimitW-1:0] late_limit_o[NumAcc],

  // Monitor
  input  sau_dispatch_event_t                     event_head_i,
  input  logic                [  EventLevelW-1:0] event_level_i,
  input  logic                [       CountW-1:0] counter_i     [NumAcc][NumCounters],
  input  logic                [       CountW-1:0] lost_i,
  input  logic                [NumEventKinds-1:0] irq_status_i,
  input  logic                [       FaultW-1:0] fault_status_i,
  output logic                                    event_pop_o,
  output logic                                    lost_clear_o,
  output logic                [NumEventKinds-1:0] irq_clear_o,
  output logic                [       FaultW-1:0] fault_clear_o,

  // Queue levels
  input logic [LevelW-1:0] level_i[NumAcc],
  input logic [LevelW-1:0] live_i [NumAcc],

  output logic irq_o
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrAccEnable = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrHsfCycles = 12'h00c;
  localparam logic [ApbAddrW-1:0] AddrHsfCount = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrSymCount = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrFaultStatus = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrEventLevel = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrEventInfo = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrEventData = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrLost = 12'h03c;
  localparam logic [ApbAddrW-1:0] AddrGrace = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrLateLimit = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrQueueLevel = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrCounters = 12'h100;
  localparam logic [ApbAddrW-1:0] AddrSymStart = 12'h200;

  localparam logic [ApbDataW-1:0] IdValue = 32'h5344_0100;

  // Reset values
  localparam logic [HsfCyclesW-1:0] HsfCyclesReset = HsfCyclesW'(225_000);
  localparam logic [HsfW-1:0] HsfCountReset = HsfW'(20);
  localparam logic [SymCountW-1:0] SymCountReset = SymCountW'(14);

  // Array groups: four words per accelerator, eight words of counters per
  // accelerator, one word per symbol
  localparam int unsigned WordShift = 2;
  localparam int unsigned AccGroupLsb = 4;
  localparam int unsigned CounterLsb = 5;
  localparam int unsigned CounterBlockLsb = 7;
  localparam int unsigned SymGroupLsb = 7;
  localparam int unsigned CounterSelW = 3;
  localparam int unsigned IndexW = SymW;

  // Field positions
  localparam int unsigned ConfigSrcLsb = 0;
  localparam int unsigned ConfigAccLsb = 8;
  localparam int unsigned ConfigJobsLsb = 16;
  localparam int unsigned ConfigSymLsb = 24;
  localparam int unsigned InfoKindLsb = 0;
  localparam int unsigned InfoBackBit = 3;
  localparam int unsigned InfoAccLsb = 4;
  localparam int unsigned InfoSourceLsb = 8;
  localparam int unsigned InfoHandleLsb = 16;
  localparam int unsigned LevelLiveLsb = 8;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG,
    REG_ACC_ENABLE,
    REG_HSF_CYCLES,
    REG_HSF_COUNT,
    REG_SYM_COUNT,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_FAULT_STATUS,
    REG_EVENT_LEVEL,
    REG_EVENT_INFO,
    REG_EVENT_DATA,
    REG_LOST,
    REG_GRACE,
    REG_LATE_LIMIT,
    REG_QUEUE_LEVEL,
    REG_COUNTER,
    REG_SYM_START
  } reg_e;

  reg_e                   reg_sel;
  logic [     IndexW-1:0] index;
  logic [CounterSelW-1:0] counter_sel;
  logic                   acc_in_range;
  logic                   sym_in_range;
  logic                   counter_in_range;
  logic                   read_only;

  assign acc_in_range = 32'(paddr_i[WordShift+:AccW]) < NumAcc;
  assign sym_in_range = 32'(paddr_i[WordShift+:SymW]) < NumSym;
  assign counter_in_range = 32'(paddr_i[WordShift+:CounterSelW]) < NumCounters &&
                            32'(paddr_i[CounterLsb+:AccW]) < NumAcc;

  always_comb begin
    case (paddr_i)
      AddrId:          reg_sel = REG_ID;
      AddrConfig:      reg_sel = REG_CONFIG;
      AddrAccEnable:   reg_sel = REG_ACC_ENABLE;
      AddrHsfCycles:   reg_sel = REG_HSF_CYCLES;
      AddrHsfCount:    reg_sel = REG_HSF_COUNT;
      AddrSymCount:    reg_sel = REG_SYM_COUNT;
      AddrIrqEnable:   reg_sel = REG_IRQ_ENABLE;
      AddrIrqStatus:   reg_sel = REG_IRQ_STATUS;
      AddrFaultStatus: reg_sel = REG_FAULT_STATUS;
      AddrEventLevel:  reg_sel = REG_EVENT_LEVEL;
      AddrEventInfo:   reg_sel = REG_EVENT_INFO;
      AddrEventData:   reg_sel = REG_EVENT_DATA;
      AddrLost:        reg_sel = REG_LOST;
      default:         reg_sel = REG_NONE;
    endcase

    if (acc_in_range) begin
      if (paddr_i[ApbAddrW-1:AccGroupLsb] == AddrGrace[ApbAddrW-1:AccGroupLsb]) begin
        reg_sel = REG_GRACE;
      end
      if (paddr_i[ApbAddrW-1:AccGroupLsb] == AddrLateLimit[ApbAddrW-1:AccGroupLsb]) begin
        reg_sel = REG_LATE_LIMIT;
      end
      if (paddr_i[ApbAddrW-1:AccGroupLsb] == AddrQueueLevel[ApbAddrW-1:AccGroupLsb]) begin
        reg_sel = REG_QUEUE_LEVEL;
      end
    end

    if (counter_in_range &&
        paddr_i[ApbAddrW-1:CounterBlockLsb] == AddrCounters[ApbAddrW-1:CounterBlockLsb]) begin
      reg_sel = REG_COUNTER;
    end

    if (sym_in_range &&
        paddr_i[ApbAddrW-1:SymGroupLsb] == AddrSymStart[ApbAddrW-1:SymGroupLsb]) begin
      reg_sel = REG_SYM_START;
    end

    // Unaligned addresses are unmapped
    if (paddr_i[WordShift-1:0] != '0) begin
      reg_sel = REG_NONE;
    end
  end

  // Index of the accelerator or symbol that an array word belongs to
  always_comb begin
    counter_sel = paddr_i[WordShift+:CounterSelW];
    case (reg_sel)
      REG_COUNTER:   index = IndexW'(paddr_i[CounterLsb+:AccW]);
      REG_SYM_START: index = paddr_i[WordShift+:SymW];
      default:       index = IndexW'(paddr_i[WordShift+:AccW]);
    endcase
  end

  always_comb begin
    case (reg_sel)
      REG_ACC_ENABLE, REG_HSF_CYCLES, REG_HSF_COUNT, REG_SYM_COUNT, REG_IRQ_ENABLE,
          REG_IRQ_STATUS, REG_FAULT_STATUS, REG_LOST, REG_GRACE, REG_LATE_LIMIT,
          REG_SYM_START: begin
        read_only = 1'b0;
      end
      default: begin
        read_only = 1'b1;
      end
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

  // The address is decoded in the setup phase. The access phase then reads
  // or writes the registers as they stand in that cycle.
  reg_e                   sel_q;
  logic [     IndexW-1:0] index_q;
  logic [CounterSelW-1:0] counter_sel_q;
  logic                   error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q         <= REG_NONE;
      index_q       <= '0;
      counter_sel_q <= '0;
      error_q       <= 1'b0;
    end else if (setup) begin
      sel_q         <= reg_sel;
      index_q       <= index;
      counter_sel_q <= counter_sel;
      error_q       <= reg_sel == REG_NONE || (pwrite_i && read_only);
    end
  end

  logic read;
  logic write;

  assign read  = access && !pwrite_i;
  assign write = access && pwrite_i && !error_q;

  // ==========================================================================
  // Register storage
  // ==========================================================================
  logic [       NumAcc-1:0] acc_enable_q;
  logic [   HsfCyclesW-1:0] hsf_cycles_q;
  logic [         HsfW-1:0] hsf_count_q;
  logic [    SymCountW-1:0] sym_count_q;
  logic [NumEventKinds-1:0] irq_enable_q;
  logic [       LimitW-1:0] grace_q      [NumAcc];
  logic [       LimitW-1:0] late_limit_q [NumAcc];
  logic [    SymStartW-1:0] sym_start_q  [NumSym];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_enable_q <= '0;
      hsf_cycles_q <= HsfCyclesReset;
      hsf_count_q  <= HsfCountReset;
      sym_count_q  <= SymCountReset;
      irq_enable_q <= '0;
    end else if (write) begin
      case (sel_q)
        REG_ACC_ENABLE: acc_enable_q <= pwdata_i[NumAcc-1:0];
        REG_HSF_CYCLES: hsf_cycles_q <= pwdata_i[HsfCyclesW-1:0];
        REG_HSF_COUNT:  hsf_count_q <= pwdata_i[HsfW-1:0];
        REG_SYM_COUNT:  sym_count_q <= pwdata_i[SymCountW-1:0];
        REG_IRQ_ENABLE: irq_enable_q <= pwdata_i[NumEventKinds-1:0];
        default:        ;
      endcase
    end
  end

  for (genvar a = 0; a < NumAcc; a++) begin : g_acc
    logic selected;

    assign selected = write && 32'(index_q) == a;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grace_q[a]      <= '0;
        late_limit_q[a] <= '0;
      end else if (selected) begin
        if (sel_q == REG_GRACE) begin
          grace_q[a] <= pwdata_i[LimitW-1:0];
        end
        if (sel_q == REG_LATE_LIMIT) begin
          late_limit_q[a] <= pwdata_i[LimitW-1:0];
        end
      end
    end
  end

  for (genvar s = 0; s < NumSym; s++) begin : g_sym
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sym_start_q[s] <= '0;
      end else if (write && sel_q == REG_SYM_START && 32'(index_q) == s) begin
        sym_start_q[s] <= pwdata_i[SymStartW-1:0];
      end
    end
  end

  assign acc_enable_o = acc_enable_q;
  assign hsf_cycles_o = hsf_cycles_q;
  assign hsf_count_o  = hsf_count_q;
  assign sym_count_o  = sym_count_q;
  assign sym_start_o  = sym_start_q;
  assign grace_o      = grace_q;
  assign late_limit_o = late_limit_q;

  // ==========================================================================
  // Monitor controls
  // ==========================================================================
  logic event_present;

  assign event_present = event_level_i != '0;

  assign event_pop_o   = read && sel_q == REG_EVENT_DATA && event_present;
  assign lost_clear_o  = write && sel_q == REG_LOST;
  assign irq_clear_o   = (write && sel_q == REG_IRQ_STATUS) ? pwdata_i[NumEventKinds-1:0] : '0;
  assign fault_clear_o = (write && sel_q == REG_FAULT_STATUS) ? pwdata_i[FaultW-1:0] : '0;

  // ==========================================================================
  // Read data
  // ==========================================================================
  // Array words are picked by comparing each entry number with the index,
  // so no index can reach past the end of an array in a smaller build.
  logic [ApbDataW-1:0] config_word;
  logic [ApbDataW-1:0] event_info;
  logic [ApbDataW-1:0] event_data;
  logic [ApbDataW-1:0] acc_word;
  logic [ApbDataW-1:0] sym_word;
  logic [ApbDataW-1:0] read_data;

  always_comb begin
    config_word                   = '0;
    config_word[ConfigSrcLsb+:8]  = 8'(Cfg.num_src);
    config_word[ConfigAccLsb+:4]  = 4'(Cfg.num_acc);
    config_word[ConfigJobsLsb+:8] = 8'(Cfg.jobs_per_acc);
    config_word[ConfigSymLsb+:8]  = 8'(Cfg.sym_entries);

    event_info                    = '0;
    event_data                    = '0;
    if (event_present) begin
      event_info[InfoKindLsb+:3]         = event_head_i.kind;
      event_info[InfoBackBit]            = event_head_i.backward;
      event_info[InfoAccLsb+:AccW]       = event_head_i.acc;
      event_info[InfoSourceLsb+:SrcW]    = event_head_i.source;
      event_info[InfoHandleLsb+:HandleW] = event_head_i.handle;
      event_data                         = event_head_i.data;
    end
  end

  always_comb begin
    acc_word = '0;
    for (int unsigned a = 0; a < NumAcc; a++) begin
      if (32'(index_q) == a) begin
        case (sel_q)
          REG_GRACE:      acc_word = ApbDataW'(grace_q[a]);
          REG_LATE_LIMIT: acc_word = ApbDataW'(late_limit_q[a]);
          REG_QUEUE_LEVEL: begin
            acc_word[LevelW-1:0]           = level_i[a];
            acc_word[LevelLiveLsb+:LevelW] = live_i[a];
          end
          REG_COUNTER: begin
            for (int unsigned k = 0; k < NumCounters; k++) begin
              if (32'(counter_sel_q) == k) begin
                acc_word = counter_i[a][k];
              end
            end
          end
          default:        ;
        endcase
      end
    end
  end

  always_comb begin
    sym_word = '0;
    for (int unsigned s = 0; s < NumSym; s++) begin
      if (32'(index_q) == s) begin
        sym_word = ApbDataW'(sym_start_q[s]);
      end
    end
  end

  always_comb begin
    case (sel_q)
      REG_ID:           read_data = IdValue;
      REG_CONFIG:       read_data = config_word;
      REG_ACC_ENABLE:   read_data = ApbDataW'(acc_enable_q);
      REG_HSF_CYCLES:   read_data = ApbDataW'(hsf_cycles_q);
      REG_HSF_COUNT:    read_data = ApbDataW'(hsf_count_q);
      REG_SYM_COUNT:    read_data = ApbDataW'(sym_count_q);
      REG_IRQ_ENABLE:   read_data = ApbDataW'(irq_enable_q);
      REG_IRQ_STATUS:   read_data = ApbDataW'(irq_status_i);
      REG_FAULT_STATUS: read_data = ApbDataW'(fault_status_i);
      REG_EVENT_LEVEL:  read_data = ApbDataW'(event_level_i);
      REG_EVENT_INFO:   read_data = event_info;
      REG_EVENT_DATA:   read_data = event_data;
      REG_LOST:         read_data = lost_i;
      REG_GRACE:        read_data = acc_word;
      REG_LATE_LIMIT:   read_data = acc_word;
      REG_QUEUE_LEVEL:  read_data = acc_word;
      REG_COUNTER:      read_data = acc_word;
      REG_SYM_START:    read_data = sym_word;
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
  assign pslverr_o = access && error_q;

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  assign irq_o     = |(irq_status_i & irq_enable_q) || lost_i != '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  if (NumAcc > (1 << AccW) || NumSym > (1 << SymW) || Cfg.event_fifo_depth >= (1 << 5))
  begin : g_cfg_check
    $error("configuration does not fit the register map");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("PENABLE without PSEL");

  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access)
  else $error("setup phase not followed by an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      setup |=> $stable({paddr_i, pwrite_i, pwdata_i}))
  else $error("APB address, direction or data changed between setup and access");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_level_i <= EventLevelW'(Cfg.event_fifo_depth))
  else $error("event level %0d beyond the event FIFO depth", event_level_i);
  // verilog_format: on
`endif

endmodule
