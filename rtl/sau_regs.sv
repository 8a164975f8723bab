// ============================================================================
// sau_regs.sv
// APB register unit and supervisor commands
// ============================================================================
module sau_regs
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg = SauClusterCfg,

  localparam int unsigned NumBanks   = Cfg.num_lock_banks,
  localparam int unsigned NumClasses = Cfg.num_classes,
  localparam int unsigned NumLocks   = Cfg.num_locks,
  localparam int unsigned LevelW     = $clog2(Cfg.event_fifo_depth + 1),
  localparam int unsigned ApbAddrW   = 12,
  localparam int unsigned ApbDataW   = 32,
  localparam int unsigned LimitW     = 32,
  localparam int unsigned CountW     = 32,
  localparam int unsigned LengthW    = 32,
  localparam int unsigned ClassW     = 2
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      psel_i,
  input  logic                                      penable_i,
  input  logic                                      pwrite_i,
  input  logic         [  ApbAddrW-1:0]             paddr_i,
  input  logic         [  ApbDataW-1:0]             pwdata_i,
  input  logic         [ApbDataW/8-1:0]             pstrb_i,
  input  logic         [           2:0]             pprot_i,
  output logic         [  ApbDataW-1:0]             prdata_o,
  output logic                                      pready_o,
  output logic                                      pslverr_o,
  output sau_cmd_t                                  cmd_o,
  output logic         [      AgeW-1:0]             cmd_age_o,
  input  logic                                      cmd_accept_i,
  input  sau_cmd_rsp_t [  NumBanks-1:0]             cmd_rsp_i,
  input  logic         [     TimeW-1:0]             time_i,
  input  logic                                      event_valid_i,
  input  logic         [   LockIdW-1:0]             event_lock_i,
  input  logic         [   TicketW-1:0]             event_ticket_i,
  input  logic         [    ReqIdW-1:0]             event_req_i,
  input  logic                                      event_hold_i,
  input  logic         [   LengthW-1:0]             event_length_i,
  output logic                                      event_pop_o,
  input  logic         [    LevelW-1:0]             event_level_i,
  input  logic                                      event_logged_i,
  input  logic         [NumClasses-1:0][CountW-1:0] class_events_i,
  input  logic         [    CountW-1:0]             reflagged_i,
  output logic         [  NumLocks-1:0][ClassW-1:0] class_map_o,
  output logic         [NumClasses-1:0][LimitW-1:0] wait_limit_o,
  output logic         [NumClasses-1:0][LimitW-1:0] hold_limit_o,
  output logic                                      sup_irq_o
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrCmd = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrCmdStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrInspect0 = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrInspect1 = 12'h01c;
  localparam logic [ApbAddrW-1:0] AddrTimeLo = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrTimeHi = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrWaitLimit = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrHoldLimit = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrEventLevel = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrEventLock = 12'h064;
  localparam logic [ApbAddrW-1:0] AddrEventWait = 12'h068;
  localparam logic [ApbAddrW-1:0] AddrClassEvents = 12'h070;
  localparam logic [ApbAddrW-1:0] AddrReflagged = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrClassMap = 12'h100;

  localparam logic [ApbDataW-1:0] IdValue = 32'h5341_0100;

  localparam int unsigned WordShift = 2;
  localparam int unsigned BankSlots = 4;
  localparam int unsigned LocksPerMap = ApbDataW / ClassW;
  localparam int unsigned NumMapRegs = (NumLocks + LocksPerMap - 1) / LocksPerMap;
  localparam int unsigned MapSlots = 16;
  localparam int unsigned IrqBits = 2;

  // Field positions
  localparam int unsigned CmdLockLsb = 0;
  localparam int unsigned CmdExpectedLsb = 8;
  localparam int unsigned CmdForceBit = 16;
  localparam int unsigned IrqEventBit = 0;
  localparam int unsigned IrqRefusedBit = 1;

  localparam logic [AgeW-1:0] AgeMax = AgeW'((1 << Cfg.age_bits) - 1);

  // ==========================================================================
  // Address decode
  // ==========================================================================
  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG,
    REG_CTRL,
    REG_CMD,
    REG_CMD_STATUS,
    REG_INSPECT0,
    REG_INSPECT1,
    REG_TIME_LO,
    REG_TIME_HI,
    REG_IRQ_STATUS,
    REG_WAIT_LIMIT,
    REG_HOLD_LIMIT,
    REG_EVENT_LEVEL,
    REG_EVENT_LOCK,
    REG_EVENT_WAIT,
    REG_CLASS_EVENTS,
    REG_REFLAGGED,
    REG_CLASS_MAP
  } reg_e;

  reg_e                reg_sel;
  logic [ApbAddrW-1:0] word_addr;
  logic [         3:0] slot;
  logic                read_only;

  assign word_addr = {paddr_i[ApbAddrW-1:WordShift], WordShift'(0)};
  assign slot      = word_addr[5:2];

  // Register arrays are decoded by their group of four or sixteen words
  localparam int unsigned QuadLsb = 4;
  localparam int unsigned MapLsb = 6;

  always_comb begin
    case (word_addr)
      AddrId:         reg_sel = REG_ID;
      AddrConfig:     reg_sel = REG_CONFIG;
      AddrCtrl:       reg_sel = REG_CTRL;
      AddrCmd:        reg_sel = REG_CMD;
      AddrCmdStatus:  reg_sel = REG_CMD_STATUS;
      AddrInspect0:   reg_sel = REG_INSPECT0;
      AddrInspect1:   reg_sel = REG_INSPECT1;
      AddrTimeLo:     reg_sel = REG_TIME_LO;
      AddrTimeHi:     reg_sel = REG_TIME_HI;
      AddrIrqStatus:  reg_sel = REG_IRQ_STATUS;
      AddrEventLevel: reg_sel = REG_EVENT_LEVEL;
      AddrEventLock:  reg_sel = REG_EVENT_LOCK;
      AddrEventWait:  reg_sel = REG_EVENT_WAIT;
      AddrReflagged:  reg_sel = REG_REFLAGGED;
      default:        reg_sel = REG_NONE;
    endcase

    if (32'(slot[1:0]) < NumClasses) begin
      if (word_addr[ApbAddrW-1:QuadLsb] == AddrWaitLimit[ApbAddrW-1:QuadLsb]) begin
        reg_sel = REG_WAIT_LIMIT;
      end
      if (word_addr[ApbAddrW-1:QuadLsb] == AddrHoldLimit[ApbAddrW-1:QuadLsb]) begin
        reg_sel = REG_HOLD_LIMIT;
      end
      if (word_addr[ApbAddrW-1:QuadLsb] == AddrClassEvents[ApbAddrW-1:QuadLsb]) begin
        reg_sel = REG_CLASS_EVENTS;
      end
    end

    if (word_addr[ApbAddrW-1:MapLsb] == AddrClassMap[ApbAddrW-1:MapLsb] &&
        32'(slot) < NumMapRegs) begin
      reg_sel = REG_CLASS_MAP;
    end
  end

  always_comb begin
    case (reg_sel)
      REG_CTRL, REG_CMD, REG_IRQ_STATUS, REG_WAIT_LIMIT, REG_HOLD_LIMIT, REG_CLASS_MAP: begin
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
  logic cmd_lock_range;
  logic access_error;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign cmd_lock_range = 32'(pwdata_i[CmdLockLsb+:LockIdW]) >= NumLocks;
  assign access_error   = reg_sel == REG_NONE || (pwrite_i && read_only) ||
                          (pwrite_i && reg_sel == REG_CMD && cmd_lock_range);

  // ==========================================================================
  // Register storage
  // ==========================================================================
  logic            [   IrqBits-1:0]               ctrl_q;
  logic            [   IrqBits-1:0]               irq_status_q;
  sau_status_e                                    cmd_status_q;
  sau_lock_entry_t                                inspect_q;
  logic            [  ApbDataW-1:0]               time_hi_q;
  logic            [NumClasses-1:0][  LimitW-1:0] wait_limit_q;
  logic            [NumClasses-1:0][  LimitW-1:0] hold_limit_q;
  logic            [NumMapRegs-1:0][ApbDataW-1:0] class_map_q;

  // ==========================================================================
  // Read data
  // ==========================================================================
  // The address is decoded in the setup phase and the register is read in
  // the access phase, so the read returns its value of the access cycle.
  reg_e                                           sel_q;
  logic            [           3:0]               slot_q;
  logic            [  ApbDataW-1:0]               read_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q  <= REG_NONE;
      slot_q <= '0;
    end else if (setup) begin
      sel_q  <= reg_sel;
      slot_q <= slot;
    end
  end

  logic            [  ApbDataW-1:0]               inspect0;
  logic            [  ApbDataW-1:0]               event_lock_word;

  always_comb begin
    inspect0        = '0;
    inspect0[1:0]   = inspect_q.state;
    inspect0[12:8]  = inspect_q.owner;
    inspect0[23:16] = inspect_q.next;
    inspect0[31:24] = inspect_q.serving;

    event_lock_word = '0;
    if (event_valid_i) begin
      event_lock_word[7:0]   = event_lock_i;
      event_lock_word[15:8]  = event_ticket_i;
      event_lock_word[20:16] = event_req_i;
      event_lock_word[24]    = event_hold_i;
    end
  end

  always_comb begin
    read_data = '0;

    case (sel_q)
      REG_ID:           read_data = IdValue;
      REG_CONFIG: begin
        read_data[7:0]   = 8'(Cfg.num_req);
        read_data[15:8]  = 8'(Cfg.num_cores);
        read_data[19:16] = 4'(Cfg.num_lock_banks);
        read_data[24]    = Cfg.fabric;
      end
      REG_CTRL:         read_data = ApbDataW'(ctrl_q);
      REG_CMD_STATUS:   read_data = ApbDataW'(cmd_status_q);
      REG_INSPECT0:     read_data = inspect0;
      REG_INSPECT1:     read_data = inspect_q.hold_start;
      REG_TIME_LO:      read_data = time_i[ApbDataW-1:0];
      REG_TIME_HI:      read_data = time_hi_q;
      REG_IRQ_STATUS:   read_data = ApbDataW'(irq_status_q);
      REG_WAIT_LIMIT:   read_data = class_word(wait_limit_q, slot_q[1:0]);
      REG_HOLD_LIMIT:   read_data = class_word(hold_limit_q, slot_q[1:0]);
      REG_EVENT_LEVEL:  read_data = ApbDataW'(event_level_i);
      REG_EVENT_LOCK:   read_data = event_lock_word;
      REG_EVENT_WAIT:   read_data = event_valid_i ? event_length_i : '0;
      REG_CLASS_EVENTS: read_data = class_word(class_events_i, slot_q[1:0]);
      REG_REFLAGGED:    read_data = reflagged_i;
      REG_CLASS_MAP:    read_data = map_word(class_map_q, slot_q);
      default:          read_data = '0;
    endcase
  end

  // ==========================================================================
  // Transfer state
  // ==========================================================================
  // The error and the command are decided in the setup phase
  logic                error_q;
  logic                read_access;
  logic                cmd_write_q;
  logic                cmd_issued_q;
  logic                range_refused_q;
  logic                cmd_done;
  logic                done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q         <= 1'b0;
      cmd_write_q     <= 1'b0;
      range_refused_q <= 1'b0;
    end else if (setup) begin
      error_q         <= access_error;
      cmd_write_q     <= pwrite_i && reg_sel == REG_CMD && !cmd_lock_range;
      range_refused_q <= pwrite_i && reg_sel == REG_CMD && cmd_lock_range;
    end else if (done) begin
      error_q         <= 1'b0;
      cmd_write_q     <= 1'b0;
      range_refused_q <= 1'b0;
    end
  end

  assign read_access = access && !pwrite_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_hi_q <= '0;
    end else if (read_access && sel_q == REG_TIME_LO) begin
      time_hi_q <= time_i[TimeW-1:ApbDataW];
    end
  end

  // ==========================================================================
  // Supervisor command
  // ==========================================================================
  sau_cmd_t                    cmd_q;
  logic         [    AgeW-1:0] cmd_age_q;
  logic         [NumBanks-1:0] rsp_valids;
  logic                        rsp_valid;
  sau_cmd_rsp_t                rsp;
  logic                        issue;

  assign issue = access && cmd_write_q && !cmd_issued_q;

  always_comb begin
    rsp = '0;
    for (int b = 0; b < NumBanks; b++) begin
      rsp_valids[b] = cmd_rsp_i[b].valid;
      rsp           = rsp | (cmd_rsp_i[b].valid ? cmd_rsp_i[b] : '0);
    end
  end

  assign rsp_valid = |rsp_valids;

  assign cmd_done  = cmd_issued_q && rsp_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q        <= '0;
      cmd_age_q    <= '0;
      cmd_issued_q <= 1'b0;
    end else begin
      if (issue) begin
        cmd_q.valid    <= 1'b1;
        cmd_q.kind     <= pwdata_i[CmdForceBit] ? EV_FORCE : EV_INSPECT;
        cmd_q.lock     <= pwdata_i[CmdLockLsb+:LockIdW];
        cmd_q.expected <= pwdata_i[CmdExpectedLsb+:TicketW];
        cmd_age_q      <= '0;
      end else if (cmd_q.valid && cmd_accept_i) begin
        cmd_q.valid <= 1'b0;
      end else if (cmd_q.valid && cmd_age_q != AgeMax) begin
        cmd_age_q <= cmd_age_q + 1'b1;
      end

      if (issue) begin
        cmd_issued_q <= 1'b1;
      end else if (cmd_done) begin
        cmd_issued_q <= 1'b0;
      end
    end
  end

  assign cmd_o       = cmd_q;
  assign cmd_age_o   = cmd_age_q;

  // ==========================================================================
  // Completion
  // ==========================================================================
  assign done        = access && (!cmd_write_q || cmd_done);
  assign pready_o    = !cmd_write_q || cmd_done;
  assign prdata_o    = read_access ? read_data : '0;
  assign pslverr_o   = done && (error_q || (cmd_write_q && rsp.status != ST_OK));
  assign event_pop_o = read_access && sel_q == REG_EVENT_WAIT && event_valid_i;

  // ==========================================================================
  // Register writes
  // ==========================================================================
  logic write;
  logic refused;

  assign write   = access && pwrite_i && !error_q && !cmd_write_q;
  assign refused = (cmd_done && rsp.status != ST_OK) || (access && range_refused_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= '0;
      wait_limit_q <= '0;
      hold_limit_q <= '0;
      class_map_q  <= '0;
    end else if (write) begin
      case (reg_sel)
        REG_CTRL:       ctrl_q <= pwdata_i[IrqBits-1:0];
        REG_WAIT_LIMIT: wait_limit_q[slot[1:0]] <= pwdata_i;
        REG_HOLD_LIMIT: hold_limit_q[slot[1:0]] <= pwdata_i;
        REG_CLASS_MAP:  class_map_q[slot] <= pwdata_i;
        default:        ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_status_q <= ST_OK;
      inspect_q    <= '0;
    end else if (cmd_done) begin
      cmd_status_q <= rsp.status;
      if (cmd_q.kind == EV_INSPECT) begin
        inspect_q <= rsp.entry;
      end
    end else if (access && range_refused_q) begin
      cmd_status_q <= ST_RANGE;
    end
  end

  // ==========================================================================
  // Interrupt status
  // ==========================================================================
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;
  logic [IrqBits-1:0] irq_status_d;
  logic [IrqBits-1:0] ctrl_d;
  logic               sup_irq_q;

  always_comb begin
    irq_set                = '0;
    irq_set[IrqEventBit]   = event_logged_i;
    irq_set[IrqRefusedBit] = refused;

    irq_clear              = (write && reg_sel == REG_IRQ_STATUS) ? pwdata_i[IrqBits-1:0] : '0;

    // A new event wins over a clear in the same cycle so that none is lost
    irq_status_d           = (irq_status_q & ~irq_clear) | irq_set;
    ctrl_d                 = (write && reg_sel == REG_CTRL) ? pwdata_i[IrqBits-1:0] : ctrl_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      sup_irq_q    <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      sup_irq_q    <= |(irq_status_d & ctrl_d);
    end
  end

  assign sup_irq_o = sup_irq_q;

  // ==========================================================================
  // Monitor settings
  // ==========================================================================
  for (genvar l = 0; l < NumLocks; l++) begin : g_class_map
    assign class_map_o[l] = class_map_q[l/LocksPerMap][(l%LocksPerMap)*ClassW+:ClassW];
  end

  assign wait_limit_o = wait_limit_q;
  assign hold_limit_o = hold_limit_q;

  // ==========================================================================
  // Register array reads
  // ==========================================================================
  // The slot field addresses four class words and sixteen map words, more
  // than a configuration may hold. Each word is matched against the slot, so
  // a slot past the configured words reads zero instead of an element
  // outside the array.
  function automatic logic [ApbDataW-1:0] class_word(
      logic [NumClasses-1:0][ApbDataW-1:0] words, logic [1:0] index);
    class_word = '0;
    for (int unsigned i = 0; i < NumClasses; i++) begin
      if (32'(index) == i) begin
        class_word = words[i];
      end
    end
  endfunction

  function automatic logic [ApbDataW-1:0] map_word(
      logic [NumMapRegs-1:0][ApbDataW-1:0] words, logic [3:0] index);
    map_word = '0;
    for (int unsigned i = 0; i < NumMapRegs; i++) begin
      if (32'(index) == i) begin
        map_word = words[i];
      end
    end
  endfunction

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  localparam bit CfgFits = NumClasses <= BankSlots && NumMapRegs <= MapSlots &&
      NumClasses <= (1 << ClassW);

  if (!CfgFits) begin : g_cfg_check
    $error("configuration does not fit the register map");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("PENABLE without PSEL");

  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access)
  else $error("setup phase not followed by an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && !$past(access && !pready_o) |-> $past(setup))
  else $error("access phase without a setup phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      setup || (access && !pready_o) |=> $stable({paddr_i, pwrite_i, pwdata_i}))
  else $error("APB address or data changed during a transfer");

  // The linter expands s_eventually with a counter whose name clashes with
  // one of its own internals, and reports that clash as VARHIDDEN.
  /* verilator lint_off VARHIDDEN */
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && cmd_write_q |-> s_eventually pready_o)
  else $error("command write never completed");
  /* verilator lint_on VARHIDDEN */

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_o.valid && !cmd_accept_i |=> cmd_o.valid && $stable(cmd_o))
  else $error("supervisor command dropped or changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_accept_i |-> cmd_o.valid)
  else $error("supervisor command accepted while none is offered");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rsp_valids))
  else $error("more than one lock bank answered the command");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid |-> cmd_issued_q && !cmd_o.valid)
  else $error("command result without an accepted command");

  assert property (@(posedge clk_i) disable iff (!rst_ni) event_pop_o |-> event_valid_i)
  else $error("event FIFO popped while empty");
  // verilog_format: on
`endif

endmodule
