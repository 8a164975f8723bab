// ============================================================================
// sau_l2_pkg.sv
// Shared L2 configuration, codes and transfer types
// ============================================================================
package sau_l2_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  typedef struct packed {
    int unsigned num_ports;
    int unsigned num_cores;
    int unsigned num_banks;
    int unsigned sets_per_bank;
    int unsigned ways;
    int unsigned trackers;
    int unsigned park_entries;
    int unsigned wb_buffers;
    int unsigned tag_bits;
    int unsigned port_queue_depth;
    int unsigned out_queue_beats;
  } sau_l2_cfg_t;

  localparam sau_l2_cfg_t L2FullCfg = '{
    num_ports:        20,
    num_cores:        16,
    num_banks:        4,
    sets_per_bank:    64,
    ways:             8,
    trackers:         8,
    park_entries:     8,
    wb_buffers:       2,
    tag_bits:         4,
    port_queue_depth: 4,
    out_queue_beats:  8
  };

  // Proofs and protocol models: 2 cores and 1 accelerator, one bank of four
  // lines in two sets of two ways
  localparam sau_l2_cfg_t L2FormalCfg = '{
    num_ports:        3,
    num_cores:        2,
    num_banks:        1,
    sets_per_bank:    2,
    ways:             2,
    trackers:         2,
    park_entries:     2,
    wb_buffers:       1,
    tag_bits:         1,
    port_queue_depth: 2,
    out_queue_beats:  8
  };

  // Layout size: every unit and pipeline depth of the full block, with 4
  // ports and one bank whose arrays keep their full shape, so each macro of
  // a bank is placed
  localparam sau_l2_cfg_t L2LayoutCfg = '{
    num_ports:        4,
    num_cores:        3,
    num_banks:        1,
    sets_per_bank:    64,
    ways:             8,
    trackers:         8,
    park_entries:     8,
    wb_buffers:       2,
    tag_bits:         4,
    port_queue_depth: 4,
    out_queue_beats:  8
  };

  // ==========================================================================
  // Field widths
  // ==========================================================================
  // Transfer types are sized for the full block; a configuration bounds the
  // values it uses.
  localparam int unsigned L2AddrW     = 32;
  localparam int unsigned LineBytes   = 64;
  localparam int unsigned LineOffW    = 6;
  localparam int unsigned LineAddrW   = L2AddrW - LineOffW;
  localparam int unsigned ChunkBytes  = 16;
  localparam int unsigned ChunkW      = 128;
  localparam int unsigned MaskW       = ChunkBytes;
  localparam int unsigned LineW       = 512;
  localparam int unsigned BeatsPerLine = LineW / ChunkW;
  localparam int unsigned RowW        = 256;
  localparam int unsigned L2TagW      = 4;
  localparam int unsigned PortW       = 5;
  localparam int unsigned BankW       = 2;
  localparam int unsigned TrackerW    = 3;
  localparam int unsigned ResetEpochW = 2;
  localparam int unsigned AxiIdW      = BankW + TrackerW;
  localparam int unsigned AxiDataW    = 128;
  localparam int unsigned AxiAddrW    = 32;
  localparam int unsigned ApbAddrW    = 12;
  localparam int unsigned CountW      = 32;

  // ==========================================================================
  // Opcodes
  // ==========================================================================
  // Atomics keep the synchronization unit's codes, so both blocks decode
  // them with one function.
  typedef enum logic [4:0] {
    L2_FETCH_ADD = 5'h00,
    L2_FETCH_AND = 5'h01,
    L2_FETCH_OR  = 5'h02,
    L2_FETCH_XOR = 5'h03,
    L2_SWAP      = 5'h04,
    L2_CAS       = 5'h05,
    L2_SMIN      = 5'h06,
    L2_SMAX      = 5'h07,
    L2_UMIN      = 5'h08,
    L2_UMAX      = 5'h09,
    L2_READ      = 5'h10,
    L2_READ_LINE = 5'h11,
    L2_WRITE     = 5'h12
  } sau_l2_op_e;

  // ==========================================================================
  // Status codes
  // ==========================================================================
  typedef enum logic [2:0] {
    L2_ST_OK         = 3'h0,
    L2_ST_BAD_OP     = 3'h1,
    L2_ST_MISALIGNED = 3'h2,
    L2_ST_EMPTY_MASK = 3'h3,
    L2_ST_BUS_ERR    = 3'h4
  } sau_l2_status_e;

  // ==========================================================================
  // Response kinds
  // ==========================================================================
  typedef enum logic [1:0] {
    L2_RSP_DATA   = 2'h0,
    L2_RSP_ACK    = 2'h1,
    L2_RSP_ATOMIC = 2'h2,
    L2_RSP_INV    = 2'h3
  } sau_l2_kind_e;

  // ==========================================================================
  // Port transfers
  // ==========================================================================
  typedef struct packed {
    sau_l2_op_e           op;
    logic [L2TagW-1:0]    tag;
    logic [L2AddrW-1:0]   addr;
    logic                 size64;
    logic [MaskW-1:0]     mask;
    logic [ChunkW-1:0]    data;
    logic                 keep;
  } sau_l2_req_t;

  typedef struct packed {
    sau_l2_kind_e         kind;
    logic [L2TagW-1:0]    tag;
    sau_l2_status_e       status;
    logic                 last;
    logic [LineAddrW-1:0] line;
    logic [ChunkW-1:0]    data;
  } sau_l2_rsp_t;

  // Atomic operands within the request's data
  localparam int unsigned OperandLsb = 0;
  localparam int unsigned CompareLsb = 64;

  // ==========================================================================
  // Opcode classes
  // ==========================================================================
  function automatic logic l2_is_atomic(logic [4:0] op);
    return op <= 5'(L2_UMAX);
  endfunction

  function automatic logic l2_is_known(logic [4:0] op);
    return l2_is_atomic(op) || (op == 5'(L2_READ)) || (op == 5'(L2_READ_LINE)) ||
           (op == 5'(L2_WRITE));
  endfunction

  // Writes and atomics are counted by the drain handshake
  function automatic logic l2_is_store(logic [4:0] op);
    return l2_is_atomic(op) || (op == 5'(L2_WRITE));
  endfunction

  // ==========================================================================
  // Address fields of the full block
  // ==========================================================================
  // Above the line offset come the bank, then the set, then the tag. The
  // full block has bank [7:6], set [13:8] and an 18-bit tag [31:14]. The
  // set starts at BankLsb + l2_bank_bits and the tag above the set.
  localparam int unsigned BankLsb = LineOffW;

  function automatic int unsigned l2_bank_bits(int unsigned num_banks);
    return (num_banks > 1) ? $clog2(num_banks) : 0;
  endfunction

  function automatic int unsigned l2_set_bits(int unsigned sets_per_bank);
    return (sets_per_bank > 1) ? $clog2(sets_per_bank) : 0;
  endfunction

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================
  // New request from the ingress into one bank
  typedef struct packed {
    logic [PortW-1:0]       port;
    logic [L2TagW-1:0]      tag;
    sau_l2_op_e             op;
    logic [L2AddrW-1:0]     addr;
    logic                   size64;
    logic [MaskW-1:0]       mask;
    logic [ChunkW-1:0]      data;
    logic                   keep;
    sau_l2_status_e         status;
    logic                   drain_epoch;
    logic [ResetEpochW-1:0] reset_epoch;
  } sau_l2_breq_t;

  // Data-read hazard of the request two cycles ahead of a new admission
  typedef struct packed {
    logic                   valid;
    logic                   pair;
    logic [LineAddrW-1:0]   line;
  } sau_l2_hazard_t;

  // Request entering a bank's data-read stage from its decision
  typedef struct packed {
    logic                   valid;
    sau_l2_op_e             op;
    logic                   respond;
    sau_l2_status_e         status;
    logic                   perform;
    logic                   read_line;
    logic                   fill;
    logic                   victim;
    logic [TrackerW-1:0]    tracker;
    logic [LineAddrW-1:0]   victim_line;
    logic [5:0]             set;
    logic [2:0]             way;
    logic [PortW-1:0]       port;
    logic [L2TagW-1:0]      tag;
    logic                   store;
    logic                   drain_epoch;
    logic [ResetEpochW-1:0] reset_epoch;
    logic [3:0]             offset;
    logic                   size64;
    logic [MaskW-1:0]       mask;
    logic [ChunkW-1:0]      data;
  } sau_l2_dreq_t;

  // Response from one bank's data-out stage, one per cycle
  typedef struct packed {
    logic                   valid;
    logic [PortW-1:0]       port;
    logic [ResetEpochW-1:0] reset_epoch;
    logic                   is_line;
    sau_l2_kind_e           kind;
    logic [L2TagW-1:0]      tag;
    sau_l2_status_e         status;
    logic [LineW-1:0]       data;
  } sau_l2_bout_t;

  // Request ended in a bank: answered, with or without error
  typedef struct packed {
    logic                   valid;
    logic [PortW-1:0]       port;
    logic                   store;
    logic                   drain_epoch;
    logic [ResetEpochW-1:0] reset_epoch;
  } sau_l2_done_t;

  // Invalidation offered by a bank's tracker to one core
  typedef struct packed {
    logic                   valid;
    logic [TrackerW-1:0]    tracker;
    logic [LineAddrW-1:0]   line;
  } sau_l2_inv_t;

  // Invalidation gone: accepted by its core, or dropped by its reset
  typedef struct packed {
    logic                   valid;
    logic [TrackerW-1:0]    tracker;
  } sau_l2_inv_ack_t;

  // Fill read from a bank's tracker to the memory port
  typedef struct packed {
    logic                   valid;
    logic [TrackerW-1:0]    tracker;
    logic [LineAddrW-1:0]   line;
  } sau_l2_fill_req_t;

  // Read beat routed back to its tracker
  typedef struct packed {
    logic                   valid;
    logic [TrackerW-1:0]    tracker;
    logic [1:0]             beat;
    logic                   error;
    logic [ChunkW-1:0]      data;
  } sau_l2_fill_beat_t;

  // Victim line handed to a write-back buffer
  typedef struct packed {
    logic                   valid;
    logic [TrackerW-1:0]    tracker;
    logic [LineAddrW-1:0]   line;
    logic [LineW-1:0]       data;
  } sau_l2_wb_t;

  // Write response routed back to its tracker
  typedef struct packed {
    logic                   valid;
    logic [TrackerW-1:0]    tracker;
    logic                   error;
  } sau_l2_wb_done_t;

  // Maintenance walker step into one bank
  typedef enum logic [1:0] {
    L2_MAINT_NONE  = 2'h0,
    L2_MAINT_CLEAN = 2'h1,
    L2_MAINT_FLUSH = 2'h2
  } sau_l2_maint_e;

  typedef struct packed {
    logic                   valid;
    sau_l2_maint_e          kind;
    logic [5:0]             set;
    logic [2:0]             way;
  } sau_l2_walk_t;

  // Outcome of a walker step at the decision stage
  typedef struct packed {
    logic                   valid;
    logic                   retry;
    logic                   writeback;
  } sau_l2_walk_result_t;

  // Bus error seen on the memory port
  typedef struct packed {
    logic                   valid;
    logic                   writeback;
    logic                   decode;
    logic [LineAddrW-1:0]   line;
  } sau_l2_bus_err_t;

  // Per-bank counter events of one cycle
  typedef struct packed {
    logic                   hit;
    logic                   miss;
    logic                   writeback;
    logic                   atomic;
    logic [PortW-1:0]       invalidations;
  } sau_l2_events_t;

  // ==========================================================================
  // Bank internals
  // ==========================================================================
  // Sized for the full bank. A configuration uses the low trackers, entries
  // and ways.
  localparam int unsigned MaxTrackers = 8;
  localparam int unsigned MaxEntries  = 8;
  localparam int unsigned MaxWays     = 8;
  localparam int unsigned EntryW      = 3;
  localparam int unsigned L2SetW      = 6;
  localparam int unsigned L2WayW      = 3;
  localparam int unsigned SharerW     = 16;
  localparam int unsigned TagFieldW   = 32;
  localparam int unsigned LruW        = MaxWays - 1;

  typedef enum logic [1:0] {
    L2_TRK_FILL  = 2'h0,
    L2_TRK_INV   = 2'h1,
    L2_TRK_EVICT = 2'h2,
    L2_TRK_CLEAN = 2'h3
  } sau_l2_trk_kind_e;

  typedef enum logic [1:0] {
    L2_WAIT_TRACKER = 2'h0,
    L2_WAIT_FREE    = 2'h1,
    L2_WAIT_ENTRY   = 2'h2
  } sau_l2_wait_e;

  // The two lowest free trackers. The first has no free tracker below it,
  // and the second is the first of those left. Both are picked in parallel
  // and their indexes ORed together. The decision and the trackers each
  // pick with this function, so they always name the same trackers.
  typedef struct packed {
    logic                   first_valid;
    logic                   second_valid;
    logic [TrackerW-1:0]    first;
    logic [TrackerW-1:0]    second;
  } sau_l2_free_pick_t;

  function automatic sau_l2_free_pick_t l2_free_pick(logic [MaxTrackers-1:0] free);
    sau_l2_free_pick_t      pick;
    logic [MaxTrackers-1:0] first_hot;
    logic [MaxTrackers-1:0] other;
    logic [MaxTrackers-1:0] second_hot;

    for (int unsigned tracker = 0; tracker < MaxTrackers; tracker++) begin
      first_hot[tracker] = free[tracker] &&
                           ((free & ((MaxTrackers'(1) << tracker) - MaxTrackers'(1))) == '0);
    end
    other = free & ~first_hot;
    for (int unsigned tracker = 0; tracker < MaxTrackers; tracker++) begin
      second_hot[tracker] = other[tracker] &&
                            ((other & ((MaxTrackers'(1) << tracker) - MaxTrackers'(1))) == '0);
    end

    pick              = '0;
    pick.first_valid  = |first_hot;
    pick.second_valid = |second_hot;
    for (int unsigned tracker = 0; tracker < MaxTrackers; tracker++) begin
      if (first_hot[tracker]) begin
        pick.first |= TrackerW'(tracker);
      end
      if (second_hot[tracker]) begin
        pick.second |= TrackerW'(tracker);
      end
    end
    return pick;
  endfunction

  // Tracker as the decision sees it
  typedef struct packed {
    logic                   valid;
    logic                   excludes;
    logic [LineAddrW-1:0]   line;
    logic [L2SetW-1:0]      set;
    logic [L2WayW-1:0]      way;
  } sau_l2_trk_view_t;

  // Park entry as the decision sees it
  typedef struct packed {
    logic                   valid;
    logic [LineAddrW-1:0]   line;
  } sau_l2_entry_view_t;

  // Gathered fill offered to the arbitration
  typedef struct packed {
    logic                   valid;
    logic [TrackerW-1:0]    tracker;
    logic [LineAddrW-1:0]   line;
    logic [L2WayW-1:0]      way;
  } sau_l2_fill_offer_t;

  // Ready parked request offered for re-admission
  typedef struct packed {
    logic                   valid;
    logic [EntryW-1:0]      entry;
    logic                   bus_error;
    sau_l2_breq_t           req;
  } sau_l2_readmit_t;

  // Tracker taken at the decision
  typedef struct packed {
    logic                   valid;
    logic [TrackerW-1:0]    tracker;
    sau_l2_trk_kind_e       kind;
    logic                   walk;
    logic                   writeback;
    logic [SharerW-1:0]     sharers;
    logic [LineAddrW-1:0]   line;
    logic [L2SetW-1:0]      set;
    logic [L2WayW-1:0]      way;
  } sau_l2_trk_take_t;

  // Park buffer change at the decision
  typedef struct packed {
    logic                   park;
    logic                   leave;
    logic                   readmitted;
    logic [EntryW-1:0]      entry;
    sau_l2_wait_e           wait_kind;
    logic [EntryW-1:0]      wait_entry;
    logic [TrackerW-1:0]    wait_tracker;
    sau_l2_breq_t           req;
  } sau_l2_park_t;

  // Decision results for the trackers and the park buffer. The first take
  // is a fill, invalidate or walker tracker, the second a victim's.
  typedef struct packed {
    sau_l2_trk_take_t [1:0] take;
    logic                   fill_passed;
    logic [TrackerW-1:0]    fill_tracker;
    sau_l2_park_t           park;
  } sau_l2_decide_t;

endpackage
