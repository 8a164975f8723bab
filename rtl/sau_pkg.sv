// ============================================================================
// sau_pkg.sv
// Shared configuration, codes and transfer types
// ============================================================================
package sau_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  typedef struct packed {
    int unsigned num_req;
    int unsigned num_cores;
    int unsigned num_locks;
    int unsigned num_lock_banks;
    int unsigned ticket_bits;
    int unsigned num_mem_banks;
    int unsigned lanes_per_bank;
    int unsigned words_per_bank;
    int unsigned doorbells_per_core;
    int unsigned num_classes;
    int unsigned port_queue_depth;
    int unsigned release_queue_depth;
    int unsigned fabric_table_depth;
    int unsigned event_fifo_depth;
    int unsigned drain_quiet_cycles;
    int unsigned age_bits;
    bit          fabric;
  } sau_cfg_t;

  localparam sau_cfg_t SauClusterCfg = '{
    num_req:             20,
    num_cores:           16,
    num_locks:           256,
    num_lock_banks:      4,
    ticket_bits:         8,
    num_mem_banks:       4,
    lanes_per_bank:      2,
    words_per_bank:      1024,
    doorbells_per_core:  32,
    num_classes:         4,
    port_queue_depth:    4,
    release_queue_depth: 4,
    fabric_table_depth:  64,
    event_fifo_depth:    16,
    drain_quiet_cycles:  8,
    age_bits:            10,
    fabric:              1'b0
  };

  localparam sau_cfg_t SauFabricCfg = '{
    num_req:             32,
    num_cores:           16,
    num_locks:           256,
    num_lock_banks:      4,
    ticket_bits:         8,
    num_mem_banks:       4,
    lanes_per_bank:      2,
    words_per_bank:      1024,
    doorbells_per_core:  32,
    num_classes:         4,
    port_queue_depth:    2,
    release_queue_depth: 4,
    fabric_table_depth:  64,
    event_fifo_depth:    16,
    drain_quiet_cycles:  8,
    age_bits:            10,
    fabric:              1'b1
  };

  localparam sau_cfg_t SauFormalCfg = '{
    num_req:             4,
    num_cores:           2,
    num_locks:           4,
    num_lock_banks:      2,
    ticket_bits:         4,
    num_mem_banks:       1,
    lanes_per_bank:      2,
    words_per_bank:      8,
    doorbells_per_core:  4,
    num_classes:         4,
    port_queue_depth:    2,
    release_queue_depth: 2,
    fabric_table_depth:  8,
    event_fifo_depth:    4,
    drain_quiet_cycles:  8,
    age_bits:            6,
    fabric:              1'b0
  };

  // Layout size: every unit and pipeline depth of the cluster build, with
  // fewer requesters, locks and doorbells, and one memory bank whose two
  // lanes each fill one register-file macro. Two requesters and two locks
  // per bank keep the synthesized block under 40,000 cells.
  localparam sau_cfg_t SauLayoutCfg = '{
    num_req:             2,
    num_cores:           2,
    num_locks:           8,
    num_lock_banks:      4,
    ticket_bits:         8,
    num_mem_banks:       1,
    lanes_per_bank:      2,
    words_per_bank:      256,
    doorbells_per_core:  4,
    num_classes:         4,
    port_queue_depth:    4,
    release_queue_depth: 4,
    fabric_table_depth:  64,
    event_fifo_depth:    16,
    drain_quiet_cycles:  8,
    age_bits:            10,
    fabric:              1'b0
  };

  // ==========================================================================
  // Field widths
  // ==========================================================================
  // Transfer types are sized for the largest build; the configuration bounds
  // the values that each build accepts.
  localparam int unsigned ReqIdW    = 5;
  localparam int unsigned LockIdW   = 8;
  localparam int unsigned TicketW   = 8;
  localparam int unsigned CoreIdW   = 4;
  localparam int unsigned DbIdW     = 5;
  localparam int unsigned AddrW     = 16;
  localparam int unsigned DataW     = 64;
  localparam int unsigned TimeW     = 64;
  localparam int unsigned FrameW    = 41;
  localparam int unsigned CycleW    = 23;
  localparam int unsigned RowW      = 9;
  localparam int unsigned LaneIdW   = 3;
  localparam int unsigned BankIdW   = 2;
  localparam int unsigned SlotW     = 2;
  localparam int unsigned StampW    = 32;
  localparam int unsigned SourceW   = 5;
  localparam int unsigned TagW      = 6;
  localparam int unsigned AgeW      = 10;

  // ==========================================================================
  // Opcodes
  // ==========================================================================
  typedef enum logic [4:0] {
    OP_FETCH_ADD = 5'h00,
    OP_FETCH_AND = 5'h01,
    OP_FETCH_OR  = 5'h02,
    OP_FETCH_XOR = 5'h03,
    OP_SWAP      = 5'h04,
    OP_CAS       = 5'h05,
    OP_SMIN      = 5'h06,
    OP_SMAX      = 5'h07,
    OP_UMIN      = 5'h08,
    OP_UMAX      = 5'h09,
    OP_TAKE      = 5'h10,
    OP_RELEASE   = 5'h11,
    OP_CANCEL    = 5'h12,
    OP_DB_RING   = 5'h18,
    OP_DB_ARM    = 5'h19,
    OP_DB_DISARM = 5'h1a,
    OP_DB_CLAIM  = 5'h1b,
    OP_DB_ENABLE = 5'h1c,
    OP_TIME_READ = 5'h1d
  } sau_op_e;

  // ==========================================================================
  // Atomic ALU
  // ==========================================================================
  typedef enum logic [2:0] {
    ALU_ADD,
    ALU_AND,
    ALU_OR,
    ALU_XOR,
    ALU_SWAP,
    ALU_CAS,
    ALU_MIN,
    ALU_MAX
  } sau_alu_fn_e;

  typedef struct packed {
    sau_alu_fn_e fn;
    logic        is_signed;
    logic        size64;
    logic        upper;
  } sau_alu_ctrl_t;

  // Control from an opcode
  // Values outside 5'h00 to 5'h09 give an add. No decoder issues them.
  function automatic sau_alu_ctrl_t sau_alu_ctrl(logic [4:0] op, logic size64, logic upper);
    sau_alu_ctrl_t ctrl;

    ctrl.is_signed = 1'b0;
    ctrl.size64    = size64;
    ctrl.upper     = upper;
    case (op)
      OP_FETCH_ADD: ctrl.fn = ALU_ADD;
      OP_FETCH_AND: ctrl.fn = ALU_AND;
      OP_FETCH_OR:  ctrl.fn = ALU_OR;
      OP_FETCH_XOR: ctrl.fn = ALU_XOR;
      OP_SWAP:      ctrl.fn = ALU_SWAP;
      OP_CAS:       ctrl.fn = ALU_CAS;
      OP_SMIN: begin
        ctrl.fn        = ALU_MIN;
        ctrl.is_signed = 1'b1;
      end
      OP_SMAX: begin
        ctrl.fn        = ALU_MAX;
        ctrl.is_signed = 1'b1;
      end
      OP_UMIN:      ctrl.fn = ALU_MIN;
      OP_UMAX:      ctrl.fn = ALU_MAX;
      default:      ctrl.fn = ALU_ADD;
    endcase
    return ctrl;
  endfunction

  // Operand placement
  // The ALU takes a 32-bit operand or compare value in the half that it
  // operates on, with zeros in the other half, because the upper half of a
  // 32-bit add shares the 64-bit carry chain. A request carries the value in
  // its low half.
  function automatic logic [DataW-1:0] sau_alu_place(logic [DataW-1:0] value, logic size64,
                                                     logic upper);
    if (size64) begin
      return value;
    end else if (upper) begin
      return {value[DataW/2-1:0], {(DataW / 2) {1'b0}}};
    end else begin
      return {{(DataW / 2) {1'b0}}, value[DataW/2-1:0]};
    end
  endfunction

  // ==========================================================================
  // Status codes
  // ==========================================================================
  typedef enum logic [3:0] {
    ST_OK             = 4'h0,
    ST_BAD_OP         = 4'h1,
    ST_MISALIGNED     = 4'h2,
    ST_RANGE          = 4'h3,
    ST_WAIT_BUSY      = 4'h4,
    ST_OWN_LOCK       = 4'h5,
    ST_CANCEL_PENDING = 4'h6,
    ST_NOT_OWNER      = 4'h7,
    ST_NOT_HELD       = 4'h8,
    ST_NO_WAIT        = 4'h9,
    ST_IN_RESET       = 4'ha,
    ST_STALE          = 4'hb
  } sau_status_e;

  // ==========================================================================
  // Port transfers
  // ==========================================================================
  typedef struct packed {
    sau_op_e            op;
    logic               size64;
    logic [AddrW-1:0]   addr;
    logic [DataW-1:0]   data;
    logic [DataW-1:0]   cmp;
  } sau_req_t;

  typedef struct packed {
    sau_status_e        status;
    logic [DataW-1:0]   data;
  } sau_rsp_t;

  typedef struct packed {
    logic               valid;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] serving;
  } sau_bcast_t;

  // Take response data fields
  localparam int unsigned TakeGrantedBit = 8;

  // ==========================================================================
  // Fabric transfers
  // ==========================================================================
  typedef struct packed {
    logic [SourceW-1:0] source;
    logic [TagW-1:0]    tag;
    sau_req_t           req;
  } sau_fab_req_t;

  typedef enum logic [0:0] {
    FAB_RSP     = 1'b0,
    FAB_SERVING = 1'b1
  } sau_fab_kind_e;

  typedef struct packed {
    sau_fab_kind_e      kind;
    logic [SourceW-1:0] source;
    logic [TagW-1:0]    tag;
    sau_rsp_t           rsp;
  } sau_fab_rsp_t;

  // ==========================================================================
  // Internal transfers
  // ==========================================================================
  typedef enum logic [1:0] {
    TGT_MEM  = 2'd0,
    TGT_LOCK = 2'd1,
    TGT_DB   = 2'd2,
    TGT_ERR  = 2'd3
  } sau_target_e;

  typedef enum logic [2:0] {
    EV_TAKE     = 3'd0,
    EV_RELEASE  = 3'd1,
    EV_CANCEL   = 3'd2,
    EV_COMPLETE = 3'd3,
    EV_FORCE    = 3'd4,
    EV_INSPECT  = 3'd5
  } sau_event_e;

  // Accepted memory operation, registered by the lane at the end of the
  // acceptance cycle
  typedef struct packed {
    logic               valid;
    logic [ReqIdW-1:0]  req_id;
    sau_op_e            op;
    logic               size64;
    logic               upper;
    logic [RowW-1:0]    row;
    logic [DataW-1:0]   data;
    logic [DataW-1:0]   cmp;
  } sau_lane_op_t;

  // Accepted lock-bank event
  typedef struct packed {
    logic               valid;
    sau_event_e         kind;
    logic [ReqIdW-1:0]  req_id;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
    logic [SlotW-1:0]   slot;
  } sau_lock_evt_t;

  // Accepted doorbell or time-base operation
  typedef struct packed {
    logic               valid;
    logic [ReqIdW-1:0]  req_id;
    sau_op_e            op;
    logic [CoreIdW-1:0] core;
    logic [DbIdW-1:0]   index;
    logic [DataW-1:0]   data;
  } sau_db_op_t;

  // Result of one accepted request on its way to the port
  typedef struct packed {
    logic               valid;
    logic [ReqIdW-1:0]  req_id;
    sau_rsp_t           rsp;
  } sau_result_t;

  // Waiter granted by a serving advance, in the cycle of the final loop step
  typedef struct packed {
    logic               valid;
    logic [ReqIdW-1:0]  req_id;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
  } sau_grant_t;

  // Release entering its requester's release queue
  typedef struct packed {
    logic               valid;
    logic [ReqIdW-1:0]  req_id;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
  } sau_rel_push_t;

  // Oldest acknowledged release of one requester for one lock bank
  typedef struct packed {
    logic               valid;
    logic [AgeW-1:0]    age;
    logic [SlotW-1:0]   slot;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
  } sau_rel_cand_t;

  // Supervisor command for one lock bank
  typedef struct packed {
    logic               valid;
    sau_event_e         kind;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] expected;
  } sau_cmd_t;

  // Write commands from a lock bank to the waiter table
  typedef struct packed {
    logic               valid;
    logic [ReqIdW-1:0]  req_id;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
  } sau_wait_set_t;

  typedef struct packed {
    logic               valid;
    logic [ReqIdW-1:0]  req_id;
  } sau_wait_cancel_t;

  // Skip-loop lookup and its answer
  typedef struct packed {
    logic               valid;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
  } sau_lookup_t;

  typedef struct packed {
    logic               hit;
    logic               live;
    logic [ReqIdW-1:0]  req_id;
  } sau_lookup_hit_t;

  // ==========================================================================
  // Waiter table
  // ==========================================================================
  typedef enum logic [1:0] {
    WAIT_FREE     = 2'd0,
    WAIT_WAITING  = 2'd1,
    WAIT_CANCELED = 2'd2
  } sau_wait_state_e;

  typedef struct packed {
    sau_wait_state_e    state;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
  } sau_wait_entry_t;

  typedef struct packed {
    logic               canceled;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
  } sau_cancel_rec_t;

  // ==========================================================================
  // Lock table
  // ==========================================================================
  typedef enum logic [1:0] {
    LOCK_FREE      = 2'd0,
    LOCK_HELD      = 2'd1,
    LOCK_RELEASING = 2'd2
  } sau_lock_state_e;

  typedef struct packed {
    sau_lock_state_e    state;
    logic [ReqIdW-1:0]  owner;
    logic [TicketW-1:0] next;
    logic [TicketW-1:0] serving;
    logic [StampW-1:0]  hold_start;
  } sau_lock_entry_t;

  // Supervisor command result, registered by the lock bank
  typedef struct packed {
    logic               valid;
    sau_status_e        status;
    sau_lock_entry_t    entry;
  } sau_cmd_rsp_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic is_mem_op(sau_op_e op);
    return op inside {OP_FETCH_ADD, OP_FETCH_AND, OP_FETCH_OR, OP_FETCH_XOR,
                      OP_SWAP, OP_CAS, OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX};
  endfunction

  function automatic logic is_lock_op(sau_op_e op);
    return op inside {OP_TAKE, OP_RELEASE, OP_CANCEL};
  endfunction

  function automatic logic is_db_op(sau_op_e op);
    return op inside {OP_DB_RING, OP_DB_ARM, OP_DB_DISARM, OP_DB_CLAIM,
                      OP_DB_ENABLE, OP_TIME_READ};
  endfunction

endpackage
