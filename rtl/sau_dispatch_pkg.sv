// ============================================================================
// sau_dispatch_pkg.sv
// Job dispatcher configuration, codes and transfer types
// ============================================================================
package sau_dispatch_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  typedef struct packed {
    int unsigned num_src;
    int unsigned num_acc;
    int unsigned jobs_per_acc;
    int unsigned sym_entries;
    int unsigned rsp_fifo_depth;
    int unsigned event_fifo_depth;
    int unsigned min_lead;
  } sau_dispatch_cfg_t;

  localparam sau_dispatch_cfg_t DispatchFullCfg = '{
    num_src:          32,
    num_acc:          4,
    jobs_per_acc:     32,
    sym_entries:      32,
    rsp_fifo_depth:   8,
    event_fifo_depth: 16,
    min_lead:         16
  };

  localparam sau_dispatch_cfg_t DispatchFormalCfg = '{
    num_src:          2,
    num_acc:          2,
    jobs_per_acc:     4,
    sym_entries:      4,
    rsp_fifo_depth:   2,
    event_fifo_depth: 2,
    min_lead:         16
  };

  // ==========================================================================
  // Field widths
  // ==========================================================================
  // Transfer types are sized for the full build; the configuration bounds
  // the values that a build accepts.
  localparam int unsigned TimeW      = 64;
  localparam int unsigned FrameW     = 41;
  localparam int unsigned CycleW     = 23;
  localparam int unsigned FrameLoW   = 8;
  localparam int unsigned KeyW       = FrameLoW + CycleW;
  localparam int unsigned SrcW       = 5;
  localparam int unsigned TagW       = 6;
  localparam int unsigned ReqAccW    = 3;
  localparam int unsigned AccW       = 2;
  localparam int unsigned SlotW      = 5;
  localparam int unsigned GenW       = 8;
  localparam int unsigned HsfW       = 5;
  localparam int unsigned SymW       = 5;
  localparam int unsigned OffsetW    = 16;
  localparam int unsigned SymStartW  = 18;
  localparam int unsigned HsfCyclesW = 18;
  localparam int unsigned SymCountW  = 6;
  localparam int unsigned StartW     = 34;
  localparam int unsigned WordW      = 64;
  localparam int unsigned CodeW      = 8;
  localparam int unsigned LateW      = 16;
  localparam int unsigned WaitW      = 17;
  localparam int unsigned DataW      = 64;
  localparam int unsigned CountW     = 32;
  localparam int unsigned LimitW     = 16;

  // Keys are compared modulo 2^31 over a window of 2^30
  localparam int unsigned WindowBit  = KeyW - 1;

  // ==========================================================================
  // Opcodes and status codes
  // ==========================================================================
  typedef enum logic [2:0] {
    JOB_SUBMIT = 3'd0,
    JOB_CANCEL = 3'd1
  } sau_dispatch_op_e;

  typedef enum logic [3:0] {
    ST_OK          = 4'd0,
    ST_BAD_OP      = 4'd1,
    ST_RANGE       = 4'd2,
    ST_DISABLED    = 4'd3,
    ST_LATE        = 4'd4,
    ST_FULL        = 4'd5,
    ST_NOT_QUEUED  = 4'd6,
    ST_BAD_HANDLE  = 4'd7,
    ST_DROPPED     = 4'd8,
    ST_ACCEL_RESET = 4'd9,
    ST_TIME_FAULT  = 4'd10,
    ST_JOB_ERROR   = 4'd11
  } sau_dispatch_status_e;

  typedef enum logic [0:0] {
    RSP_REQ = 1'b0,
    RSP_END = 1'b1
  } sau_dispatch_kind_e;

  typedef enum logic [0:0] {
    FORM_ABSOLUTE = 1'b0,
    FORM_SYMBOL   = 1'b1
  } sau_dispatch_form_e;

  // Event kinds, numbered as the bits of IRQ_STATUS plus one
  typedef enum logic [2:0] {
    EVT_NONE       = 3'd0,
    EVT_LATE_START = 3'd1,
    EVT_DROP       = 3'd2,
    EVT_ACC_RESET  = 3'd3,
    EVT_STRAY_DONE = 3'd4,
    EVT_TIME_FAULT = 3'd5
  } sau_dispatch_event_e;

  localparam int unsigned NumEventKinds = 5;

  // ==========================================================================
  // Channel transfers
  // ==========================================================================
  typedef struct packed {
    logic [AccW-1:0]  acc;
    logic [SlotW-1:0] slot;
    logic [GenW-1:0]  gen;
  } sau_dispatch_handle_t;

  localparam int unsigned HandleW = $bits(sau_dispatch_handle_t);

  typedef struct packed {
    logic [FrameLoW-1:0] frame;
    logic [2:0]          unused;
    logic [CycleW-1:0]   cycle;
  } sau_dispatch_abs_start_t;

  typedef struct packed {
    logic [FrameLoW-1:0] frame;
    logic [HsfW-1:0]     hsf;
    logic [SymW-1:0]     sym;
    logic [OffsetW-1:0]  offset;
  } sau_dispatch_sym_start_t;

  typedef struct packed {
    logic [SrcW-1:0]    source;
    logic [TagW-1:0]    tag;
    sau_dispatch_op_e   op;
    logic [ReqAccW-1:0] acc;
    sau_dispatch_form_e form;
    logic               drop_late;
    logic [StartW-1:0]  start;
    logic [WordW-1:0]   word;
  } sau_dispatch_req_t;

  typedef struct packed {
    sau_dispatch_kind_e   kind;
    logic [SrcW-1:0]      source;
    logic [TagW-1:0]      tag;
    sau_dispatch_status_e status;
    sau_dispatch_handle_t handle;
    logic [DataW-1:0]     data;
  } sau_dispatch_rsp_t;

  // End message data fields
  localparam int unsigned EndLateLsb = 0;
  localparam int unsigned EndCodeLsb = 16;

  // ==========================================================================
  // Accelerator transfers
  // ==========================================================================
  typedef struct packed {
    sau_dispatch_handle_t handle;
    logic [WordW-1:0]     word;
  } sau_dispatch_start_t;

  typedef struct packed {
    sau_dispatch_handle_t handle;
    logic [CodeW-1:0]     code;
  } sau_dispatch_done_t;

  // ==========================================================================
  // Internal transfers between the units
  // ==========================================================================
  // Ingress to the queues, cycle t + 3: the key of a submit in its lead
  // check, so the queue can place it, or the slot of a cancel to look up
  typedef struct packed {
    logic             valid;
    logic             cancel;
    logic [AccW-1:0]  acc;
    logic [KeyW-1:0]  key;
    logic [SlotW-1:0] slot;
  } sau_dispatch_probe_t;

  // Ingress to the queues, cycle t + 4: an accepted submit to insert, or a
  // cancel to execute. The probe of the cycle before carried the same
  // request. A cancel here has passed its handle check.
  typedef struct packed {
    logic             valid;
    logic             cancel;
    logic [AccW-1:0]  acc;
    logic [KeyW-1:0]  key;
    logic [SlotW-1:0] slot;
    logic [SrcW-1:0]  source;
    logic             drop_late;
  } sau_dispatch_exec_t;

  // Ingress to the launch units, end of t + 3: job word of a new job
  typedef struct packed {
    logic             valid;
    logic [AccW-1:0]  acc;
    logic [SlotW-1:0] slot;
    logic [WordW-1:0] word;
  } sau_dispatch_word_wr_t;

  // Ingress to the response unit, end of t + 4
  typedef struct packed {
    logic                 valid;
    logic [SrcW-1:0]      source;
    logic [TagW-1:0]      tag;
    sau_dispatch_status_e status;
    sau_dispatch_handle_t handle;
    logic [DataW-1:0]     data;
  } sau_dispatch_rsp_wr_t;

  // Ends of one accelerator's jobs, registered: ends of cycle e are seen by
  // the response unit in e + 1. A done and a drop end one job each.
  typedef struct packed {
    logic                 one_valid;
    logic [SlotW-1:0]     one_slot;
    sau_dispatch_status_e one_status;
    logic [CodeW-1:0]     one_code;
  } sau_dispatch_end_one_t;

  // Monitor inputs of one accelerator, registered: events of cycle e are
  // seen by the monitor in e + 1
  typedef struct packed {
    logic                 submitted;
    logic                 started;
    logic                 late;
    logic [LateW-1:0]     late_value;
    sau_dispatch_handle_t start_handle;
    logic [SrcW-1:0]      start_source;
    logic                 dropped;
    logic [LateW-1:0]     drop_late_value;
    sau_dispatch_handle_t drop_handle;
    logic [SrcW-1:0]      drop_source;
    logic [SlotW:0]       reset_ended;
    logic                 stray;
    sau_dispatch_handle_t stray_handle;
    logic [CodeW-1:0]     stray_code;
  } sau_dispatch_mon_t;

  // Event FIFO entry
  typedef struct packed {
    sau_dispatch_event_e  kind;
    logic                 backward;
    logic [AccW-1:0]      acc;
    logic [SrcW-1:0]      source;
    sau_dispatch_handle_t handle;
    logic [31:0]          data;
  } sau_dispatch_event_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Key k is at or before key j
  function automatic logic key_at_or_before(logic [KeyW-1:0] k, logic [KeyW-1:0] j);
    logic [KeyW-1:0] diff;
    diff = j - k;
    return !diff[WindowBit];
  endfunction

  function automatic logic [LateW-1:0] saturate_late(logic [WaitW-1:0] value);
    return (value > WaitW'({LateW{1'b1}})) ? {LateW{1'b1}} : value[LateW-1:0];
  endfunction

endpackage
