// ============================================================================
// sau_l2_items.svh
// Shared L2 testbench transactions and shared state
// ============================================================================

// ============================================================================
// Port sample of one cycle
// ============================================================================
typedef struct {
  bit                       rst_n;
  logic        [NumPorts-1:0] req_rst_n;
  logic        [NumPorts-1:0] req_valid;
  logic        [NumPorts-1:0] req_ready;
  sau_l2_req_t              req        [NumPorts];
  logic        [NumPorts-1:0] rsp_valid;
  logic        [NumPorts-1:0] rsp_ready;
  sau_l2_rsp_t              rsp        [NumPorts];
  logic        [NumPorts-1:0] drain_req;
  logic        [NumPorts-1:0] drain_ack;
  logic                     irq;
  logic        [31:0]       prdata;
  logic                     pready;
  logic                     pslverr;
} l2_port_sample_t;

typedef struct {
  logic [AxiIdW-1:0]   awid;
  logic [31:0]         awaddr;
  logic [7:0]          awlen;
  logic [2:0]          awsize;
  logic [1:0]          awburst;
  logic                awlock;
  logic [3:0]          awcache;
  logic [2:0]          awprot;
  logic [3:0]          awqos;
  logic                awvalid;
  logic                awready;
  logic [127:0]        wdata;
  logic [15:0]         wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic                bvalid;
  logic                bready;
  logic [AxiIdW-1:0]   arid;
  logic [31:0]         araddr;
  logic [7:0]          arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;
  logic                arlock;
  logic [3:0]          arcache;
  logic [2:0]          arprot;
  logic [3:0]          arqos;
  logic                arvalid;
  logic                arready;
  logic                rvalid;
  logic                rready;
} l2_axi_sample_t;

// ============================================================================
// Request
// ============================================================================
class l2_item;

  int              port;
  int              port_key;
  logic [3:0]      tag;
  logic [4:0]      op;
  logic [31:0]     addr;
  logic            size64;
  logic [15:0]     mask;
  logic [127:0]    data;
  logic            keep;
  sau_l2_status_e  status;
  sau_l2_kind_e    kind;
  int unsigned     beats;
  string           label;
  bit              fixed_tag;

  longint          presented     = -1;
  longint          hs            = -1;
  longint          first_visible = -1;
  longint          first_accept  = -1;
  longint          done_cycle    = -1;
  longint          discard_cycle = -1;
  longint          entry_floor   = -1;
  longint          leave_by      = Never;
  longint          leave_by_rise = -1;
  longint          beat_index;
  int unsigned     beats_seen;
  line_data_t      rdata;
  sau_l2_status_e  got_status;
  bit              answered;
  bit              discarded;
  bit              l1_fill;
  int unsigned     epoch;
  l2_write         write;

  function new(int port, logic [4:0] op, logic [31:0] addr, logic size64 = 0,
               logic [15:0] mask = '1, logic [127:0] data = '0, logic keep = 0);
    this.port   = port;
    this.op     = op;
    this.addr   = addr;
    this.size64 = size64;
    this.mask   = mask;
    this.data   = data;
    this.keep   = keep;
    tag         = '0;
    rdata       = '0;
    status      = expected_status(op, addr, size64, mask);
    kind        = expected_kind(op);
    beats       = expected_beats(op);
  endfunction

  function bit tag_fixed();
    return fixed_tag;
  endfunction

  function bit is_store();
    return l2_is_store(op);
  endfunction

  function line_t line();
    return line_of(addr);
  endfunction

  // Cycle window in which the response entered the output queue or was
  // discarded, as the ports show it
  function bit resolved();
    return answered || discarded;
  endfunction

  function longint leave_latest();
    return first_visible >= 0 ? first_visible - 1 : Never;
  endfunction

  // No response enters its queue before the data-out stage, nor behind more
  // than a full queue of beats taken later
  function longint leave_earliest();
    longint earliest = hs + HitLatency - 1;
    if (discarded && first_visible < 0) return discard_cycle < earliest ? discard_cycle : earliest;
    return entry_floor > earliest ? entry_floor : earliest;
  endfunction

  function string image();
    return $sformatf("port %0d tag %0d %s 0x%08h%s mask 0x%04h%s (handshake %0d)", port, tag,
                     op_name(op), addr, l2_is_atomic(op) ? (size64 ? " 64-bit" : " 32-bit") : "",
                     mask, keep ? " keep" : "", hs);
  endfunction

endclass

// ============================================================================
// APB transfer
// ============================================================================
class l2_apb_item;

  bit          write;
  logic [11:0] addr;
  logic [31:0] wdata;
  logic [31:0] rdata;
  bit          slverr;
  bit          done;
  longint      done_cycle;

  function new(bit write, logic [11:0] addr, logic [31:0] wdata = '0);
    this.write = write;
    this.addr  = addr;
    this.wdata = wdata;
  endfunction

endclass

// ============================================================================
// Failed burst on the memory port
// ============================================================================
class l2_bus_error;

  line_t      line;
  bit         writeback;
  bit         decode;
  longint     issue_cycle;
  longint     end_cycle;

endclass

// ============================================================================
// Shared state
// ============================================================================
class l2_shared;

  l2_scoreboard    sb;
  l2_memory        mem;
  l2_model         model;
  longint          cycle = -1;
  bit              clean_issued;
  l2_bus_error     bus_errors[$];
  line_t           pool[$];
  longint unsigned atomics_ok[NumBanks];
  longint unsigned invalidations[NumBanks];
  longint unsigned reads_issued[NumBanks];
  longint unsigned writes_issued[NumBanks];
  bit              counters_exact = 1;
  logic [31:0]     irq_enable;
  longint          irq_enable_cycle;

  function new();
    sb    = new();
    mem   = new();
    model = new(sb, mem);
  endfunction

  function void check(bit condition, string text);
    sb.check(condition, $sformatf("cycle %0d: %s", cycle, text));
  endfunction

  function void fail(string text);
    sb.fail($sformatf("cycle %0d: %s", cycle, text));
  endfunction

  // A bus error may answer a request whose line had a failed fill in or
  // just before its lifetime. The slack covers fills waiting for admission
  // behind other fills.
  function bit bus_error_allowed(l2_item item, longint answer_cycle);
    foreach (bus_errors[i]) begin
      if (!bus_errors[i].writeback && bus_errors[i].line == item.line() &&
          bus_errors[i].issue_cycle <= answer_cycle && bus_errors[i].end_cycle + 40 >= item.hs)
        return 1;
    end
    return 0;
  endfunction

  function line_t random_line();
    return pool[$urandom_range(pool.size() - 1)];
  endfunction

endclass
