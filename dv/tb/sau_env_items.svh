// ============================================================================
// sau_env_items.svh
// Transactions, knobs and shared testbench state
// ============================================================================

// ============================================================================
// Constants
// ============================================================================
localparam int unsigned NumLocks      = TbCfg.num_locks;
localparam int unsigned NumWords      = TbCfg.num_mem_banks * TbCfg.words_per_bank;
localparam int unsigned NumLanes      = TbCfg.num_mem_banks * TbCfg.lanes_per_bank;
localparam int unsigned DoorbellCount = TbCfg.doorbells_per_core;
localparam int unsigned QuietCycles   = TbCfg.drain_quiet_cycles;

// APB register offsets
localparam logic [11:0] RegId         = 12'h000;
localparam logic [11:0] RegConfig     = 12'h004;
localparam logic [11:0] RegCtrl       = 12'h008;
localparam logic [11:0] RegCmd        = 12'h010;
localparam logic [11:0] RegCmdStatus  = 12'h014;
localparam logic [11:0] RegInspect0   = 12'h018;
localparam logic [11:0] RegInspect1   = 12'h01c;
localparam logic [11:0] RegTimeLo     = 12'h020;
localparam logic [11:0] RegTimeHi     = 12'h024;
localparam logic [11:0] RegIrqStatus  = 12'h030;
localparam logic [11:0] RegWaitLimit  = 12'h040;
localparam logic [11:0] RegHoldLimit  = 12'h050;
localparam logic [11:0] RegEventLevel = 12'h060;
localparam logic [11:0] RegEventLock  = 12'h064;
localparam logic [11:0] RegEventWait  = 12'h068;
localparam logic [11:0] RegClassEvent = 12'h070;
localparam logic [11:0] RegReflagged  = 12'h080;
localparam logic [11:0] RegClassMap   = 12'h100;

// ============================================================================
// Request item
// ============================================================================
class sau_item;

  sau_req_t    req;
  int          port;
  longint      issue_cycle = -1;
  longint      hs_cycle    = -1;
  longint      rsp_cycle   = -1;
  sau_rsp_t    rsp;
  bit          done;
  bit          killed;

  function new(sau_op_e op = OP_FETCH_ADD, logic size64 = 1'b1,
               logic [15:0] addr = '0, logic [63:0] data = '0,
               logic [63:0] cmp = '0);
    req.op     = op;
    req.size64 = size64;
    req.addr   = addr;
    req.data   = data;
    req.cmp    = cmp;
  endfunction

  function bit is_lock();
    return req.op inside {OP_TAKE, OP_RELEASE, OP_CANCEL};
  endfunction

  function logic [7:0] lock();
    return req.addr[7:0];
  endfunction

  function string image();
    return $sformatf("op=0x%02h size64=%0b addr=0x%04h data=0x%016h cmp=0x%016h",
                     req.op, req.size64, req.addr, req.data, req.cmp);
  endfunction

endclass

// ============================================================================
// APB item
// ============================================================================
class sau_apb_item;

  bit          write;
  logic [11:0] addr;
  logic [31:0] wdata;
  logic [31:0] rdata;
  bit          slverr;
  bit          done;
  bit          aborted;
  longint      setup_cycle = -1;
  longint      end_cycle   = -1;

  function new(bit write = 0, logic [11:0] addr = '0, logic [31:0] wdata = '0);
    this.write = write;
    this.addr  = addr;
    this.wdata = wdata;
  endfunction

endclass

// ============================================================================
// Requester program knobs
// ============================================================================
class sau_knobs;

  // Mix of the random program, in relative weights
  int unsigned weight_atomic = 50;
  int unsigned weight_lock   = 25;
  int unsigned weight_db     = 10;
  int unsigned weight_error  = 5;
  int unsigned weight_time   = 2;

  // Idle cycles between requests, in percent of cycles
  int unsigned gap_pct       = 30;

  // Memory addresses
  int unsigned hot_words     = 8;
  int unsigned hot_pct       = 40;
  int unsigned word_base     = 0;

  // Locks
  int unsigned lock_pool     = 12;
  int unsigned lock_base     = 0;
  int unsigned hold_min      = 2;
  int unsigned hold_max      = 40;
  int unsigned patience_min  = 20;
  int unsigned patience_max  = 400;
  int unsigned cancel_pct    = 15;

  // Outstanding requests per requester
  int unsigned max_inflight  = 8;

endclass

// ============================================================================
// Shared state
// ============================================================================
typedef struct {
  longint      cycle;
  int unsigned lane;
  logic [7:0]  lock;
  logic [7:0]  serving;
} sau_bcast_rec_t;

typedef struct {
  longint      cycle;
  int unsigned requester;
} sau_ack_rec_t;

typedef struct {
  logic [7:0]  lock;
  int unsigned requester;
} sau_abandon_t;

class sau_shared;

  longint            cycle;
  longint            last_reset_release = -1;

  // Stimulus time base, kept only to pick arm times near the present
  logic [63:0]       time_guess;

  // Locks under supervisor recovery, never taken by the agents meanwhile
  bit                recovering [NumLocks];

  // Event logs for directed checks
  sau_bcast_rec_t    bcasts [$];
  sau_ack_rec_t      acks [$];
  longint            irq_rise [NumCores][$];
  longint            starve_high [$];

  mailbox #(sau_abandon_t) abandoned = new();

  function void clear_logs();
    bcasts.delete();
    acks.delete();
    foreach (irq_rise[k]) irq_rise[k].delete();
    starve_high.delete();
  endfunction

endclass
