// ============================================================================
// sau_l2_coverage.svh
// Shared L2 functional covergroups
// ============================================================================

// ============================================================================
// Sample kinds
// ============================================================================
typedef enum int {
  L2_ACCESS_FETCH_ADD_32,
  L2_ACCESS_FETCH_ADD_64,
  L2_ACCESS_FETCH_AND_32,
  L2_ACCESS_FETCH_AND_64,
  L2_ACCESS_FETCH_OR_32,
  L2_ACCESS_FETCH_OR_64,
  L2_ACCESS_FETCH_XOR_32,
  L2_ACCESS_FETCH_XOR_64,
  L2_ACCESS_SWAP_32,
  L2_ACCESS_SWAP_64,
  L2_ACCESS_CAS_32,
  L2_ACCESS_CAS_64,
  L2_ACCESS_SMIN_32,
  L2_ACCESS_SMIN_64,
  L2_ACCESS_SMAX_32,
  L2_ACCESS_SMAX_64,
  L2_ACCESS_UMIN_32,
  L2_ACCESS_UMIN_64,
  L2_ACCESS_UMAX_32,
  L2_ACCESS_UMAX_64,
  L2_ACCESS_READ,
  L2_ACCESS_READ_LINE,
  L2_ACCESS_WRITE,
  L2_ACCESS_OTHER
} l2_access_e;

typedef enum int {
  L2_OUTCOME_HIT,
  L2_OUTCOME_MISS
} l2_outcome_e;

typedef enum int {
  L2_PARK_TRACKER,
  L2_PARK_FREE,
  L2_PARK_ENTRY,
  L2_PARK_AGAIN,
  L2_PARK_READMIT_CHAINED
} l2_park_e;

typedef enum int {
  L2_INV_WRITE_KEEP,
  L2_INV_WRITE_NO_KEEP,
  L2_INV_WRITE_ACCELERATOR,
  L2_INV_ATOMIC,
  L2_INV_VICTIM
} l2_inv_e;

typedef enum int {
  L2_RES_PARK_FULL,
  L2_RES_TRACKERS_BUSY,
  L2_RES_BOTH_FULL,
  L2_RES_WRITEBACK,
  L2_RES_WRITEBACK_ERROR,
  L2_RES_FILL_ERROR
} l2_resource_e;

typedef enum int {
  L2_WALK_CLEAN,
  L2_WALK_FLUSH
} l2_walk_e;

typedef enum int {
  L2_LINE_DIRTY,
  L2_LINE_SHARED
} l2_line_e;

typedef enum int {
  L2_QUEUE_FOUR_BANKS,
  L2_QUEUE_FULL
} l2_queue_e;

typedef enum int {
  L2_STATE_QUEUED,
  L2_STATE_ADMITTED,
  L2_STATE_PARKED,
  L2_STATE_DATA,
  L2_STATE_OUTPUT
} l2_state_e;

typedef enum int {
  L2_DRAIN_NO_STORES,
  L2_DRAIN_STORES,
  L2_DRAIN_ABANDONED,
  L2_DRAIN_AFTER_ABANDON,
  L2_DRAIN_AFTER_FALL
} l2_drain_e;

function automatic l2_access_e l2_access_of(logic [4:0] op, logic size64);
  if (l2_is_atomic(op)) return l2_access_e'(2 * int'(op) + int'(size64));
  case (op)
    5'(L2_READ):      return L2_ACCESS_READ;
    5'(L2_READ_LINE): return L2_ACCESS_READ_LINE;
    5'(L2_WRITE):     return L2_ACCESS_WRITE;
    default:          return L2_ACCESS_OTHER;
  endcase
endfunction

// ============================================================================
// Bank decisions, park buffer and trackers
// ============================================================================
class l2_bank_coverage;

  covergroup l2_access_cg with function sample (l2_access_e access, l2_outcome_e outcome);
    option.per_instance = 0;
    access_cp: coverpoint access {
      bins fetch_add_32 = {L2_ACCESS_FETCH_ADD_32};
      bins fetch_add_64 = {L2_ACCESS_FETCH_ADD_64};
      bins fetch_and_32 = {L2_ACCESS_FETCH_AND_32};
      bins fetch_and_64 = {L2_ACCESS_FETCH_AND_64};
      bins fetch_or_32 = {L2_ACCESS_FETCH_OR_32};
      bins fetch_or_64 = {L2_ACCESS_FETCH_OR_64};
      bins fetch_xor_32 = {L2_ACCESS_FETCH_XOR_32};
      bins fetch_xor_64 = {L2_ACCESS_FETCH_XOR_64};
      bins swap_32 = {L2_ACCESS_SWAP_32};
      bins swap_64 = {L2_ACCESS_SWAP_64};
      bins cas_32 = {L2_ACCESS_CAS_32};
      bins cas_64 = {L2_ACCESS_CAS_64};
      bins smin_32 = {L2_ACCESS_SMIN_32};
      bins smin_64 = {L2_ACCESS_SMIN_64};
      bins smax_32 = {L2_ACCESS_SMAX_32};
      bins smax_64 = {L2_ACCESS_SMAX_64};
      bins umin_32 = {L2_ACCESS_UMIN_32};
      bins umin_64 = {L2_ACCESS_UMIN_64};
      bins umax_32 = {L2_ACCESS_UMAX_32};
      bins umax_64 = {L2_ACCESS_UMAX_64};
      bins read = {L2_ACCESS_READ};
      bins read_line = {L2_ACCESS_READ_LINE};
      bins write = {L2_ACCESS_WRITE};
    }
    outcome_cp: coverpoint outcome {
      bins hit = {L2_OUTCOME_HIT};
      bins miss = {L2_OUTCOME_MISS};
    }
    access_outcome: cross access_cp, outcome_cp;
  endgroup

  covergroup l2_park_cg with function sample (l2_park_e kind);
    option.per_instance = 0;
    kind_cp: coverpoint kind {
      bins wait_tracker = {L2_PARK_TRACKER};
      bins wait_free = {L2_PARK_FREE};
      bins wait_entry = {L2_PARK_ENTRY};
      bins park_again = {L2_PARK_AGAIN};
      bins readmit_chained = {L2_PARK_READMIT_CHAINED};
    }
  endgroup

  covergroup l2_inv_cg with function sample (l2_inv_e kind);
    option.per_instance = 0;
    kind_cp: coverpoint kind {
      bins write_keep = {L2_INV_WRITE_KEEP};
      bins write_no_keep = {L2_INV_WRITE_NO_KEEP};
      bins write_accelerator = {L2_INV_WRITE_ACCELERATOR};
      bins atomic = {L2_INV_ATOMIC};
      bins victim = {L2_INV_VICTIM};
    }
  endgroup

  covergroup l2_resource_cg with function sample (l2_resource_e kind);
    option.per_instance = 0;
    kind_cp: coverpoint kind {
      bins park_full = {L2_RES_PARK_FULL};
      bins trackers_busy = {L2_RES_TRACKERS_BUSY};
      bins both_full = {L2_RES_BOTH_FULL};
      bins writeback = {L2_RES_WRITEBACK};
      bins writeback_error = {L2_RES_WRITEBACK_ERROR};
      bins fill_error = {L2_RES_FILL_ERROR};
    }
  endgroup

  covergroup l2_walk_cg with function sample (l2_walk_e kind, l2_line_e line);
    option.per_instance = 0;
    kind_cp: coverpoint kind {
      bins clean = {L2_WALK_CLEAN};
      bins flush = {L2_WALK_FLUSH};
    }
    line_cp: coverpoint line {
      bins dirty = {L2_LINE_DIRTY};
      bins shared = {L2_LINE_SHARED};
    }
    kind_line: cross kind_cp, line_cp;
  endgroup

  function new();
    l2_access_cg   = new();
    l2_park_cg     = new();
    l2_inv_cg      = new();
    l2_resource_cg = new();
    l2_walk_cg     = new();
  endfunction

  // Reads zero in a Verilator run, whose bins come from its data file
  function void report();
    $display("coverage: l2_access_cg %0.1f %%, l2_park_cg %0.1f %%, l2_inv_cg %0.1f %%, l2_resource_cg %0.1f %%, l2_walk_cg %0.1f %%",
             l2_access_cg.get_coverage(), l2_park_cg.get_coverage(), l2_inv_cg.get_coverage(),
             l2_resource_cg.get_coverage(), l2_walk_cg.get_coverage());
  endfunction

endclass

// ============================================================================
// Output queues and drains
// ============================================================================
class l2_top_coverage;

  covergroup l2_queue_cg with function sample (l2_queue_e kind);
    option.per_instance = 0;
    kind_cp: coverpoint kind {
      bins four_banks = {L2_QUEUE_FOUR_BANKS};
      bins full = {L2_QUEUE_FULL};
    }
  endgroup

  covergroup l2_drain_cg with function sample (l2_drain_e kind);
    option.per_instance = 0;
    kind_cp: coverpoint kind {
      bins no_stores = {L2_DRAIN_NO_STORES};
      bins stores = {L2_DRAIN_STORES};
      bins abandoned = {L2_DRAIN_ABANDONED};
      bins after_abandon = {L2_DRAIN_AFTER_ABANDON};
      bins after_fall = {L2_DRAIN_AFTER_FALL};
    }
  endgroup

  covergroup l2_response_cg with function sample (sau_l2_kind_e kind, sau_l2_status_e status);
    option.per_instance = 0;
    kind_cp: coverpoint kind {
      bins data = {L2_RSP_DATA};
      bins ack = {L2_RSP_ACK};
      bins atomic = {L2_RSP_ATOMIC};
      bins inv = {L2_RSP_INV};
    }
    status_cp: coverpoint status {
      bins ok = {L2_ST_OK};
      bins bad_op = {L2_ST_BAD_OP};
      bins misaligned = {L2_ST_MISALIGNED};
      bins empty_mask = {L2_ST_EMPTY_MASK};
      bins bus_err = {L2_ST_BUS_ERR};
    }
  endgroup

  function new();
    l2_queue_cg    = new();
    l2_drain_cg    = new();
    l2_response_cg = new();
  endfunction

  function void report();
    $display("coverage: l2_queue_cg %0.1f %%, l2_drain_cg %0.1f %%, l2_response_cg %0.1f %%",
             l2_queue_cg.get_coverage(), l2_drain_cg.get_coverage(), l2_response_cg.get_coverage());
  endfunction

endclass

// ============================================================================
// Port resets by the state of the port's requests
// ============================================================================
// Sampled by the top and by every bank, each for the states it can see.
class l2_reset_coverage;

  covergroup l2_port_reset_cg with function sample (l2_state_e state);
    option.per_instance = 0;
    state_cp: coverpoint state {
      bins queued = {L2_STATE_QUEUED};
      bins admitted = {L2_STATE_ADMITTED};
      bins parked = {L2_STATE_PARKED};
      bins data_stages = {L2_STATE_DATA};
      bins output_queue = {L2_STATE_OUTPUT};
    }
  endgroup

  function new();
    l2_port_reset_cg = new();
  endfunction

  function void report();
    $display("coverage: l2_port_reset_cg %0.1f %%", l2_port_reset_cg.get_coverage());
  endfunction

endclass
