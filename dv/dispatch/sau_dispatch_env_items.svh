// ============================================================================
// sau_dispatch_env_items.svh
// Job dispatcher testbench constants, items and knobs
// ============================================================================

// ============================================================================
// Constants
// ============================================================================
localparam sau_dispatch_cfg_t TbCfg = DispatchFullCfg;
localparam int unsigned NumSrc = TbCfg.num_src;
localparam int unsigned NumAcc = TbCfg.num_acc;
localparam int unsigned NumJobs = TbCfg.jobs_per_acc;
localparam int unsigned NumSlots = NumAcc * NumJobs;
localparam int unsigned NumSym = TbCfg.sym_entries;
localparam int unsigned MinLead = TbCfg.min_lead;
localparam int unsigned RspDepth = TbCfg.rsp_fifo_depth;
localparam int unsigned EventDepth = TbCfg.event_fifo_depth;
localparam longint unsigned KeySpan = 64'd1 << KeyW;
localparam longint unsigned WindowSpan = 64'd1 << WindowBit;
localparam longint unsigned FrameSpan = 64'd1 << CycleW;
localparam int unsigned NumTags = 1 << TagW;

// First cycle with rst_ni high after a block reset, before any has been seen
localparam longint NoCycle = -1;

// APB register offsets
localparam logic [11:0] RegId = 12'h000;
localparam logic [11:0] RegConfig = 12'h004;
localparam logic [11:0] RegAccEnable = 12'h008;
localparam logic [11:0] RegHsfCycles = 12'h00c;
localparam logic [11:0] RegHsfCount = 12'h010;
localparam logic [11:0] RegSymCount = 12'h014;
localparam logic [11:0] RegIrqEnable = 12'h020;
localparam logic [11:0] RegIrqStatus = 12'h024;
localparam logic [11:0] RegFaultStatus = 12'h028;
localparam logic [11:0] RegEventLevel = 12'h030;
localparam logic [11:0] RegEventInfo = 12'h034;
localparam logic [11:0] RegEventData = 12'h038;
localparam logic [11:0] RegLost = 12'h03c;
localparam logic [11:0] RegGrace = 12'h040;
localparam logic [11:0] RegLateLimit = 12'h050;
localparam logic [11:0] RegQueueLevel = 12'h060;
localparam logic [11:0] RegSubmitted = 12'h100;
localparam logic [11:0] RegStarted = 12'h104;
localparam logic [11:0] RegLate = 12'h108;
localparam logic [11:0] RegDropped = 12'h10c;
localparam logic [11:0] RegReset = 12'h110;
localparam logic [11:0] RegSymStart = 12'h200;
localparam logic [11:0] CounterStride = 12'h020;

localparam logic [31:0] IdValue = 32'h5344_0100;

// ============================================================================
// Key arithmetic
// ============================================================================
function automatic logic [KeyW-1:0] key_of(logic [TimeW-1:0] time_value);
  return time_value[KeyW-1:0];
endfunction

function automatic longint unsigned key_distance(logic [KeyW-1:0] from_key,
                                                 logic [KeyW-1:0] to_key);
  logic [KeyW-1:0] diff;
  diff = to_key - from_key;
  return longint'(diff);
endfunction

function automatic logic [StartW-1:0] abs_start(logic [KeyW-1:0] key, logic [2:0] ignored = 3'd0);
  sau_dispatch_abs_start_t start;
  start.frame  = key[KeyW-1:CycleW];
  start.unused = ignored;
  start.cycle  = key[CycleW-1:0];
  return start;
endfunction

function automatic logic [KeyW-1:0] abs_key(logic [StartW-1:0] start);
  sau_dispatch_abs_start_t fields;
  fields = start;
  return {fields.frame, fields.cycle};
endfunction

function automatic logic [StartW-1:0] sym_start(logic [FrameLoW-1:0] frame, int unsigned hsf,
                                                int unsigned sym, int unsigned offset);
  sau_dispatch_sym_start_t start;
  start.frame  = frame;
  start.hsf    = HsfW'(hsf);
  start.sym    = SymW'(sym);
  start.offset = OffsetW'(offset);
  return start;
endfunction

function automatic string status_name(logic [3:0] status);
  sau_dispatch_status_e code;
  code = sau_dispatch_status_e'(status);
  return code.name();
endfunction

function automatic string handle_image(sau_dispatch_handle_t handle);
  return $sformatf("%0d.%0d.%0d", handle.acc, handle.slot, handle.gen);
endfunction

// ============================================================================
// Job
// ============================================================================
// One accepted submit, from its response to its end
class sau_dsp_job;

  sau_dispatch_handle_t             handle;
  int unsigned                      source;
  logic                 [ TagW-1:0] tag;
  int unsigned                      acc;
  logic                 [ KeyW-1:0] key;
  logic                 [TimeW-1:0] start_time;
  logic                 [WordW-1:0] word;
  bit                               drop_late;
  longint                           take_cycle  = NoCycle;
  longint                           offer_cycle = NoCycle;
  longint                           start_cycle = NoCycle;
  longint                           done_cycle  = NoCycle;
  longint                           end_cycle   = NoCycle;
  bit                               ended;
  bit                               canceled;
  bit                               gone;
  bit                               reset_seen;
  sau_dispatch_status_e             end_status;
  logic                 [LateW-1:0] lateness;
  logic                 [CodeW-1:0] code;

  function string image();
    return
        $sformatf("job %s source %0d tag %0d key 0x%08h", handle_image(handle), source, tag, key);
  endfunction

endclass

// ============================================================================
// Request item
// ============================================================================
class sau_dsp_item;

  sau_dispatch_req_t req;
  longint            not_before = 0;
  longint            take_cycle = NoCycle;
  longint            rsp_cycle  = NoCycle;
  longint            rsp_first  = NoCycle;
  bit                taken;
  bit                answered;
  bit                discarded;
  sau_dispatch_rsp_t rsp;
  sau_dsp_job        job;

  function new(sau_dispatch_op_e op = JOB_SUBMIT);
    req    = '0;
    req.op = op;
  endfunction

  function bit finished();
    return answered || discarded;
  endfunction

  function sau_dispatch_status_e status();
    return rsp.status;
  endfunction

  function string image();
    if (req.op == JOB_CANCEL) begin
      return $sformatf(
          "cancel source %0d tag %0d handle %s",
          req.source,
          req.tag,
          handle_image(
              req.word[HandleW-1:0]
          )
      );
    end
    return $sformatf(
        "op %0d source %0d tag %0d acc %0d form %0d drop %0d start 0x%09h",
        req.op,
        req.source,
        req.tag,
        req.acc,
        req.form,
        req.drop_late,
        req.start
    );
  endfunction

endclass

// ============================================================================
// APB item
// ============================================================================
class sau_dsp_apb_item;

  bit            write;
  logic   [11:0] addr;
  logic   [31:0] wdata;
  logic   [31:0] rdata;
  bit            slverr;
  bit            done;
  bit            aborted;
  longint        not_before   = 0;
  longint        access_cycle = NoCycle;

  function new(bit write = 0, logic [11:0] addr = '0, logic [31:0] wdata = '0);
    this.write = write;
    this.addr  = addr;
    this.wdata = wdata;
  endfunction

endclass

// ============================================================================
// Knobs
// ============================================================================
class sau_dsp_knobs;

  // Request mix, in percent of the random requests
  int unsigned              submit_pct        = 78;
  int unsigned              cancel_pct        = 17;

  // Submit fields, in percent of the random submits
  int unsigned              symbol_pct        = 30;
  int unsigned              drop_pct          = 25;
  int unsigned              bad_acc_pct       = 2;
  int unsigned              bad_symbol_pct    = 2;
  int unsigned              late_pct          = 4;
  int unsigned              window_pct        = 1;
  int unsigned              lead_min          = 18;
  int unsigned              lead_max          = 600;

  // Cancel targets, in percent of the random cancels
  int unsigned              stale_pct         = 20;
  int unsigned              foreign_pct       = 10;
  int unsigned              junk_pct          = 10;

  // Idle cycles of a source, in percent; requests in flight per source
  int unsigned              gap_pct           = 85;
  int unsigned              max_outstanding   = 3;
  logic        [NumAcc-1:0] acc_mask          = '1;

  // Accelerators
  int unsigned              ready_pct         = 70;
  int unsigned              run_min           = 1;
  int unsigned              run_max           = 40;
  int unsigned              error_code_pct    = 10;
  int unsigned              stray_permille    = 2;
  int unsigned              max_running       = 4;

  // Response channel ready, in percent
  int unsigned              rsp_ready_pct     = 85;

  // Background register reads, per mille of the idle APB cycles
  int unsigned              apb_read_permille = 20;

  // Resets, per 100,000 cycles, and their lengths
  int unsigned              src_reset_rate    = 0;
  int unsigned              acc_reset_rate    = 0;
  int unsigned              reset_min         = 1;
  int unsigned              reset_max         = 6;

  // Overrides for reproducing a random run with a narrower mix
  function void apply_plusargs();
    void'($value$plusargs("WINDOW_PCT=%d", window_pct));
    void'($value$plusargs("ACC_MASK=%h", acc_mask));
    void'($value$plusargs("GAP_PCT=%d", gap_pct));
  endfunction

endclass
