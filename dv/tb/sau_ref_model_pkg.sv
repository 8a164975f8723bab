// ============================================================================
// sau_ref_model_pkg.sv
// Cycle-predicting reference model of both builds
// ============================================================================
package sau_ref_model_pkg;

  import sau_pkg::*;
  import sau_tb_types_pkg::*;

  // ==========================================================================
  // Fixed timing and register map
  // ==========================================================================
  localparam longint   Latency        = 4;
  localparam longint   MemExecute     = 3;
  localparam longint   CountDelay     = 2;

  localparam int       RegId          = 'h000;
  localparam int       RegConfig      = 'h004;
  localparam int       RegCtrl        = 'h008;
  localparam int       RegCmd         = 'h010;
  localparam int       RegCmdStatus   = 'h014;
  localparam int       RegInspect0    = 'h018;
  localparam int       RegInspect1    = 'h01c;
  localparam int       RegTimeLo      = 'h020;
  localparam int       RegTimeHi      = 'h024;
  localparam int       RegIrqStatus   = 'h030;
  localparam int       RegWaitLimit   = 'h040;
  localparam int       RegHoldLimit   = 'h050;
  localparam int       RegEventLevel  = 'h060;
  localparam int       RegEventLock   = 'h064;
  localparam int       RegEventWait   = 'h068;
  localparam int       RegClassEvents = 'h070;
  localparam int       RegReflagged   = 'h080;
  localparam int       RegClassMap    = 'h100;

  localparam logic [31:0] IdValue     = 32'h5341_0100;

  // Pending channel transfer with no table entry
  localparam int       Message        = -1;

  // ==========================================================================
  // Model records
  // ==========================================================================
  // Request waiting in its port queue, with its fabric table entry
  typedef struct {
    sau_req_t    req;
    sau_target_e target;
    sau_status_e error;
    longint      head_since;
    int          slot;
  } port_entry_t;

  // Accepted request until its response cycle
  typedef struct {
    longint      accepted;
    longint      due;
    int          slot;
    sau_target_e target;
    sau_status_e status;
    logic [63:0] data;
    bit          known;
    bit          waiting;
    int          lock;
    int          ticket;
  } flight_t;

  // Memory operation until its execute cycle
  typedef struct {
    int          requester;
    longint      accepted;
    int          word;
    logic [4:0]  op;
    bit          size64;
    bit          upper;
    logic [63:0] data;
    logic [63:0] cmp;
  } mem_exec_t;

  // Word as it stood before a write still in flight
  typedef struct {
    int        word;
    bit [63:0] value;
    bit [1:0]  known;
    longint    written;
  } mem_undo_t;

  // Lock-bank event until its execute or check cycle
  typedef struct {
    bit         valid;
    sau_event_e kind;
    int         requester;
    int         lock;
    int         ticket;
    longint     accepted;
  } bank_event_t;

  // Doorbell operation until its execute cycle
  typedef struct {
    bit          valid;
    int          requester;
    logic [4:0]  op;
    int          core;
    int          index;
    logic [63:0] data;
    longint      accepted;
  } db_event_t;

  typedef enum bit [1:0] {
    REL_NEW     = 2'd0,
    REL_COVERED = 2'd1,
    REL_DONE    = 2'd2
  } release_state_e;

  typedef struct {
    int             lock;
    int             ticket;
    release_state_e state;
    bit             dropped;
    longint         since;
    longint         id;
  } release_entry_t;

  // Fairness event, in its record and in the event FIFO
  typedef struct {
    bit     queued;
    int     lock;
    int     ticket;
    int     requester;
    bit     hold;
    longint length;
  } fair_event_t;

  // Counter increment on its way to CLASS_EVENTS or REFLAGGED
  typedef struct {
    longint due;
    int     event_class;
    bit     reflag;
  } count_update_t;

  typedef enum bit [1:0] {
    CMD_IDLE     = 2'd0,
    CMD_OFFERED  = 2'd1,
    CMD_ACCEPTED = 2'd2
  } cmd_state_e;

  typedef enum bit [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_TABLE  = 2'd1,
    SLOT_ISSUED = 2'd2
  } slot_state_e;

  // Fabric table entry, from the channel handshake until its response leaves
  typedef struct {
    slot_state_e state;
    int          source;
    logic [5:0]  tag;
    sau_req_t    req;
    longint      arrival;
  } slot_t;

  // Transfer waiting for the response channel. Data read from a memory word
  // never written is unknown and matches anything.
  typedef struct {
    sau_fab_rsp_t rsp;
    bit           known;
    bit           presented;
    int           slot;
    int           bank;
    longint       since;
  } pending_t;

  // ==========================================================================
  // Model
  // ==========================================================================
  // Cfg.fabric selects the front end, either the request and response ports
  // with the broadcast bus or the fabric channels with their table and grant
  // messages.
  class sau_ref_model #(sau_cfg_t Cfg = TbCfg);

    // ========================================================================
    // Build constants
    // ========================================================================
    localparam bit        Fabric        = Cfg.fabric;
    localparam int        ReqCount      = Cfg.num_req;
    localparam int        CoreCount     = Cfg.num_cores;
    localparam int        LockCount     = Cfg.num_locks;
    localparam int        LockBanks     = Cfg.num_lock_banks;
    localparam int        LaneCount     = Cfg.num_mem_banks * Cfg.lanes_per_bank;
    localparam int        WordCount     = Cfg.num_mem_banks * Cfg.words_per_bank;
    localparam int        DoorbellCount = Cfg.doorbells_per_core;
    localparam int        ClassCount    = Cfg.num_classes;
    localparam int        PortDepth     = Cfg.port_queue_depth;
    localparam int        ReleaseDepth  = Cfg.release_queue_depth;
    localparam int        EventDepth    = Cfg.event_fifo_depth;
    localparam int        TableDepth    = Cfg.fabric_table_depth;
    localparam longint    QuietCycles   = longint'(Cfg.drain_quiet_cycles);
    localparam longint    AgeSaturate   = 64'd1 << Cfg.age_bits;
    localparam int        Supervisor    = ReqCount;

    // A reduced build maps the class registers of its own locks only, and
    // its enable masks hold one bit per doorbell.
    localparam int        ClassMapRegs  = (LockCount + 15) / 16;
    localparam bit [31:0] DoorbellMask  = 32'((64'd1 << DoorbellCount) - 1);

    localparam logic [31:0] ConfigValue = {7'd0, Cfg.fabric, 4'd0, 4'(Cfg.num_lock_banks),
                                           8'(Cfg.num_cores), 8'(Cfg.num_req)};

    typedef sau_snapshot#(Cfg)::ports_in_t    ports_in_t;
    typedef sau_snapshot#(Cfg)::ports_out_t   ports_out_t;
    typedef sau_snapshot#(Cfg)::channel_in_t  channel_in_t;
    typedef sau_snapshot#(Cfg)::channel_out_t channel_out_t;

    // Inputs of one clock edge, for either front end. The fabric channel
    // carries the outputs seen in the cycle, which tell which transfer left.
    typedef struct packed {
      logic                          rst_n;
      logic [ReqCount-1:0]           req_rst_n;
      logic [ReqCount-1:0]           drain_ack;
      logic                          frame_pulse;
      logic                          psel;
      logic                          penable;
      logic                          pwrite;
      logic [11:0]                   paddr;
      logic [31:0]                   pwdata;
      logic [ReqCount-1:0]           port_valid;
      sau_req_t [ReqCount-1:0]       port_req;
      logic                          chan_valid;
      sau_fab_req_t                  chan_req;
      logic                          chan_ready;
      logic                          rsp_ready;
      logic                          rsp_valid;
      sau_fab_rsp_t                  rsp_seen;
    } edge_in_t;

    // Statistics
    longint unsigned cycle;
    longint unsigned atomics_done;
    longint unsigned grants, broadcasts, messages, refusals;
    longint unsigned discarded, transfers, peak_table;

    // Cycle bookkeeping
    protected longint now;
    protected longint since_reset;
    protected bit     in_reset [ReqCount];

    // Ports and responses
    protected port_entry_t port_q   [ReqCount][$];
    protected flight_t     flight_q [ReqCount][$];
    protected int          lane_next [LaneCount];
    protected int          db_next;

    // Fabric table and response channel
    protected slot_t       slots [TableDepth];
    protected pending_t    pending [$];
    protected bit          message_full [LockBanks];

    // Synchronization memory
    protected bit [63:0] mem       [WordCount];
    protected bit [1:0]  mem_known [WordCount];
    protected mem_exec_t mem_q [$];
    protected mem_undo_t mem_undo [$];

    // Lock engine
    protected sau_lock_entry_t locks   [LockCount];
    protected sau_wait_entry_t waits   [ReqCount];
    protected sau_cancel_rec_t records [ReqCount];
    protected bank_event_t     bank_evt    [LockBanks];
    protected bit              loop_active [LockBanks];
    protected int              loop_lock   [LockBanks];
    protected sau_bcast_t      bcast_reg   [LockBanks];

    // Release queues and drain handshake
    protected release_entry_t rel_q [ReqCount][$];
    protected bit             rel_accepted [ReqCount];
    protected bit             drain_req    [ReqCount];
    protected longint         rel_id;

    // Time base and doorbells
    protected logic [63:0] time_base;
    protected bit          time_known;
    protected bit          reload;
    protected logic [40:0] reload_frame;
    protected bit [31:0]   db_pending [CoreCount];
    protected bit [31:0]   db_armed   [CoreCount];
    protected bit [31:0]   db_enable  [CoreCount];
    protected bit [63:0]   db_compare [CoreCount][DoorbellCount];
    protected bit          irq_reg    [CoreCount];
    protected db_event_t   db_evt;

    // Registers and supervisor command
    protected bit [1:0]        ctrl;
    protected bit [1:0]        irq_status;
    protected bit [1:0]        irq_set_now;
    protected bit [31:0]       wait_limit   [ClassCount];
    protected bit [31:0]       hold_limit   [ClassCount];
    protected bit [31:0]       class_map    [ClassMapRegs];
    protected bit [31:0]       class_events [ClassCount];
    protected bit [31:0]       reflagged;
    protected count_update_t   counts_due [$];
    protected bit [31:0]       time_hi;
    protected sau_status_e     cmd_status;
    protected sau_lock_entry_t inspect;
    protected cmd_state_e      cmd_state;
    protected sau_event_e      cmd_kind;
    protected int              cmd_lock;
    protected int              cmd_expected;
    protected longint          cmd_since;
    protected longint          cmd_done;
    protected bit              cmd_refused;

    // Fairness monitor
    // Records are indexed by requester for waits and by num_req plus the lock
    // for holds, so index order is the order in which they enter the FIFO.
    protected longint      wait_start   [ReqCount];
    protected bit          wait_flagged [ReqCount];
    protected longint      hold_grant   [LockCount];
    protected bit          hold_flagged [LockCount];
    protected fair_event_t fair_record  [ReqCount + LockCount];
    protected int          queued_count;
    protected fair_event_t events [$];
    protected bit [31:0]   wait_limit_prior [ClassCount];
    protected bit [31:0]   hold_limit_prior [ClassCount];
    protected bit [31:0]   class_map_prior  [ClassMapRegs];
    protected bit          starve_reg;

    // ========================================================================
    // Construction and reset
    // ========================================================================
    function new();
      cycle        = 0;
      atomics_done = 0;
      grants       = 0;
      broadcasts   = 0;
      messages     = 0;
      refusals     = 0;
      discarded    = 0;
      transfers    = 0;
      peak_table   = 0;
      now          = 0;
      rel_id       = 0;
      foreach (mem[w]) begin
        mem[w]       = '0;
        mem_known[w] = '0;
      end
      foreach (db_compare[k, i]) db_compare[k][i] = '0;
      reset_state();
      time_known = 1'b0;
    endfunction

    // Memory contents and doorbell compare values survive the block reset.
    protected function void reset_state();
      since_reset = 0;
      foreach (in_reset[r]) begin
        in_reset[r]     = 1'b1;
        rel_accepted[r] = 1'b0;
        drain_req[r]    = 1'b0;
        waits[r]        = '0;
        records[r]      = '0;
        wait_start[r]   = 0;
        wait_flagged[r] = 1'b0;
        port_q[r].delete();
        flight_q[r].delete();
        rel_q[r].delete();
      end
      foreach (lane_next[i]) lane_next[i] = 0;
      db_next = 0;
      mem_q.delete();
      foreach (slots[i]) slots[i].state = SLOT_FREE;
      pending.delete();
      foreach (message_full[b]) message_full[b] = 1'b0;

      foreach (locks[l]) begin
        locks[l]        = '0;
        hold_grant[l]   = 0;
        hold_flagged[l] = 1'b0;
      end
      foreach (bank_evt[b]) begin
        bank_evt[b]    = '{valid: 1'b0, kind: EV_TAKE, requester: 0, lock: 0, ticket: 0,
                           accepted: 0};
        loop_active[b] = 1'b0;
        loop_lock[b]   = 0;
        bcast_reg[b]   = '0;
      end

      time_base    = '0;
      time_known   = 1'b1;
      reload       = 1'b0;
      reload_frame = '0;
      foreach (db_pending[k]) begin
        db_pending[k] = '0;
        db_armed[k]   = '0;
        db_enable[k]  = '0;
        irq_reg[k]    = 1'b0;
      end
      db_evt = '{default: 0};

      ctrl        = '0;
      irq_status  = '0;
      irq_set_now = '0;
      foreach (wait_limit[i]) begin
        wait_limit[i]       = '0;
        hold_limit[i]       = '0;
        wait_limit_prior[i] = '0;
        hold_limit_prior[i] = '0;
        class_events[i]     = '0;
      end
      foreach (class_map[i]) begin
        class_map[i]       = '0;
        class_map_prior[i] = '0;
      end
      reflagged    = '0;
      counts_due.delete();
      time_hi      = '0;
      cmd_status   = ST_OK;
      inspect      = '0;
      cmd_state    = CMD_IDLE;
      cmd_kind     = EV_INSPECT;
      cmd_lock     = 0;
      cmd_expected = 0;
      cmd_since    = 0;
      cmd_done     = 0;
      cmd_refused  = 1'b0;

      foreach (fair_record[i]) fair_record[i] = '{default: 0};
      queued_count = 0;
      events.delete();
      starve_reg = 1'b0;
    endfunction

    // ========================================================================
    // Decode
    // ========================================================================
    // A memory address past the words of a reduced build is out of range, as
    // addr[15] is past the 32 KiB of the full build. A claim or enable ignores
    // the doorbell field, so only its core is checked.
    protected function void decode(sau_req_t req, output sau_target_e target,
                                   output sau_status_e error);
      logic [4:0] op;
      op     = req.op;
      target = TGT_ERR;
      error  = ST_OK;
      if (is_mem_op(sau_op_e'(op))) begin
        if (req.addr[15] || int'(req.addr[14:3]) >= WordCount) error = ST_RANGE;
        else if (req.size64 ? (req.addr[2:0] != 3'd0) : (req.addr[1:0] != 2'd0))
          error = ST_MISALIGNED;
        else target = TGT_MEM;
      end else if (is_lock_op(sau_op_e'(op))) begin
        if (req.addr[15:8] != 8'd0 || int'(req.addr[7:0]) >= LockCount) error = ST_RANGE;
        else target = TGT_LOCK;
      end else if (is_db_op(sau_op_e'(op))) begin
        if (op != OP_TIME_READ &&
            (req.addr[15:9] != 7'd0 || int'(req.addr[8:5]) >= CoreCount ||
             (!(op inside {OP_DB_CLAIM, OP_DB_ENABLE}) && int'(req.addr[4:0]) >= DoorbellCount)))
          error = ST_RANGE;
        else target = TGT_DB;
      end else begin
        error = ST_BAD_OP;
      end
    endfunction

    // Lanes are numbered by the low word bits, as w[2:0] numbers the eight
    // lanes of the full build.
    protected function int word_of(sau_req_t req);
      return int'(req.addr[14:3]);
    endfunction

    protected function int lane_of(sau_req_t req);
      return word_of(req) % LaneCount;
    endfunction

    protected function int lock_bank_of(int lock);
      return lock % LockBanks;
    endfunction

    protected function int class_of(int lock);
      bit [31:0] map;
      map = class_map_prior[lock / 16];
      return int'(map[2*(lock % 16) +: 2]);
    endfunction

    // ========================================================================
    // Front ends
    // ========================================================================
    protected function edge_in_t from_ports(ports_in_t in);
      edge_in_t e;
      e             = '0;
      e.rst_n       = in.rst_n;
      e.req_rst_n   = in.req_rst_n;
      e.drain_ack   = in.drain_ack;
      e.frame_pulse = in.frame_pulse;
      e.psel        = in.psel;
      e.penable     = in.penable;
      e.pwrite      = in.pwrite;
      e.paddr       = in.paddr;
      e.pwdata      = in.pwdata;
      e.port_valid  = in.req_valid;
      e.port_req    = in.req;
      return e;
    endfunction

    protected function edge_in_t from_channel(channel_in_t in, channel_out_t seen);
      edge_in_t e;
      e             = '0;
      e.rst_n       = in.rst_n;
      e.req_rst_n   = in.req_rst_n;
      e.drain_ack   = in.drain_ack;
      e.frame_pulse = in.frame_pulse;
      e.psel        = in.psel;
      e.penable     = in.penable;
      e.pwrite      = in.pwrite;
      e.paddr       = in.paddr;
      e.pwdata      = in.pwdata;
      e.chan_valid  = in.req_valid;
      e.chan_req    = in.req;
      e.chan_ready  = seen.req_ready;
      e.rsp_ready   = in.rsp_ready;
      e.rsp_valid   = seen.rsp_valid;
      e.rsp_seen    = seen.rsp;
      return e;
    endfunction

    // ========================================================================
    // Outputs
    // ========================================================================
    // spec: every output, APB included, is low while rst_ni is low.
    function ports_out_t predict(ports_in_t in);
      ports_out_t out;
      out = '0;
      out.time_base = time_base;
      if (in.rst_n !== 1'b1) return out;

      for (int r = 0; r < ReqCount; r++) begin
        out.req_ready[r] = !in_reset[r] && port_q[r].size() < PortDepth;
        out.drain_req[r] = drain_req[r];
        if (!in_reset[r] && flight_q[r].size() != 0 && flight_q[r][0].due == now) begin
          out.rsp_valid[r]  = 1'b1;
          out.rsp[r].status = flight_q[r][0].status;
          out.rsp[r].data   = flight_q[r][0].data;
        end
      end
      for (int b = 0; b < LockBanks; b++) out.bcast[b] = bcast_reg[b];
      out.time_base = time_base;
      common_outputs(from_ports(in), out.db_irq, out.sup_irq, out.starve, out.prdata,
                     out.pready, out.pslverr);
      return out;
    endfunction

    // The response channel is left for the scoreboard: rsp_valid is high
    // when a transfer must be presented, and rsp holds the oldest of them.
    function channel_out_t predict_channel(channel_in_t in);
      channel_out_t out;
      int           first;
      out = '0;
      out.time_base = time_base;
      if (in.rst_n !== 1'b1) return out;

      out.req_ready = free_slot() >= 0 && since_reset != 0;
      first = first_required();
      if (first >= 0) begin
        out.rsp_valid = 1'b1;
        out.rsp       = pending[first].rsp;
      end
      for (int r = 0; r < ReqCount; r++) out.drain_req[r] = drain_req[r];
      out.time_base = time_base;
      common_outputs(from_channel(in, '0), out.db_irq, out.sup_irq, out.starve, out.prdata,
                     out.pready, out.pslverr);
      return out;
    endfunction

    protected function void common_outputs(edge_in_t in, output logic [CoreCount-1:0] db_irq,
                                           output logic sup_irq, output logic starve,
                                           output logic [31:0] prdata, output logic pready,
                                           output logic pslverr);
      bit start_cmd;
      for (int k = 0; k < CoreCount; k++) db_irq[k] = irq_reg[k] && !in_reset[k];
      sup_irq = |(irq_status & ctrl);
      starve  = starve_reg;
      apb_eval(in, prdata, pready, pslverr, start_cmd);
    endfunction

    function logic [ReqCount-1:0] rsp_data_known();
      logic [ReqCount-1:0] known;
      known = '1;
      for (int r = 0; r < ReqCount; r++) begin
        if (!in_reset[r] && flight_q[r].size() != 0 && flight_q[r][0].due == now)
          known[r] = flight_q[r][0].known;
      end
      return known;
    endfunction

    // ========================================================================
    // Response channel view
    // ========================================================================
    // spec: responses of a source in reset are freed at the end of the cycle,
    // so in that cycle they may be sent but need not be.
    protected function bit optional(int index);
      return pending[index].slot >= 0 && !pending[index].presented &&
             in_reset[pending[index].rsp.source];
    endfunction

    protected function int first_required();
      foreach (pending[i]) begin
        if (!optional(i)) return i;
      end
      return -1;
    endfunction

    // Oldest pending transfer equal to the one seen on the channel
    function int match(sau_fab_rsp_t seen);
      foreach (pending[i]) begin
        sau_fab_rsp_t want;
        want = pending[i].rsp;
        if (seen.kind === want.kind && seen.source === want.source && seen.tag === want.tag &&
            seen.rsp.status === want.rsp.status &&
            (!pending[i].known || seen.rsp.data === want.rsp.data) &&
            !$isunknown({seen.kind, seen.source, seen.tag, seen.rsp.status}))
          return i;
      end
      return -1;
    endfunction

    function bit source_in_reset(int source);
      return in_reset[source];
    endfunction

    function int pending_count();
      return pending.size();
    endfunction

    function int table_used();
      int used;
      used = 0;
      foreach (slots[i]) if (slots[i].state != SLOT_FREE) used++;
      return used;
    endfunction

    function string pending_image();
      string text;
      text = "";
      foreach (pending[i]) begin
        text = {text, $sformatf("\n    %s source %0d tag %0d status 0x%0h data 0x%016h since %0d%s",
                                pending[i].rsp.kind == FAB_RSP ? "response" : "serving ",
                                pending[i].rsp.source, pending[i].rsp.tag, pending[i].rsp.rsp.status,
                                pending[i].rsp.rsp.data, pending[i].since,
                                optional(i) ? " (source in reset)" : "")};
      end
      return (text == "") ? " none" : text;
    endfunction

    protected function bit slot_presented(int slot);
      foreach (pending[i]) if (pending[i].slot == slot && pending[i].presented) return 1'b1;
      return 1'b0;
    endfunction

    protected function int free_slot();
      foreach (slots[i]) begin
        if (slots[i].state == SLOT_FREE) return i;
      end
      return -1;
    endfunction

    // Oldest entry of a source not yet taken by its virtual port, from the
    // cycle after its arrival
    protected function int oldest_waiting(int r);
      int     found;
      longint oldest;
      found  = -1;
      oldest = 0;
      foreach (slots[i]) begin
        if (slots[i].state == SLOT_TABLE && slots[i].source == r && slots[i].arrival < now &&
            (found < 0 || slots[i].arrival < oldest)) begin
          found  = i;
          oldest = slots[i].arrival;
        end
      end
      return found;
    endfunction

    // ========================================================================
    // Clock edge
    // ========================================================================
    // The time base is cleared at the first clock edge in the block reset, so
    // it is unknown until a reset cycle has been stepped.
    function bit time_base_known();
      return time_known;
    endfunction

    function void step(ports_in_t in);
      clock(from_ports(in));
    endfunction

    function void step_channel(channel_in_t in, channel_out_t seen);
      clock(from_channel(in, seen));
    endfunction

    protected function void clock(edge_in_t in);
      bit              ready        [ReqCount];
      int              feed         [ReqCount];
      bit              message_busy [LockBanks];
      bit              offered      [ReqCount];
      bit              head_taken   [ReqCount];
      bit              bank_busy    [LockBanks];
      bit              loop_freed   [ReqCount];
      bit              new_release  [ReqCount];
      release_entry_t  release_push [ReqCount];
      longint          popped_id    [ReqCount][$];
      bit              rel_now      [ReqCount];
      sau_wait_entry_t ws           [ReqCount];
      sau_cancel_rec_t cs           [ReqCount];
      logic [31:0]     apb_rdata;
      logic            apb_ready;
      logic            apb_error;
      bit              start_cmd;
      int              fifo_entry;
      int              slot;

      cycle++;
      if (in.rst_n !== 1'b1) begin
        discard_writes();
        reset_state();
        now++;
        return;
      end

      // Start-of-cycle view
      // spec: the head of a requester in reset is offered to no target, so no
      // request is accepted in a cycle in which its requester is in reset.
      message_busy = message_full;
      slot         = free_slot();
      for (int r = 0; r < ReqCount; r++) begin
        feed[r]         = Fabric ? oldest_waiting(r) : -1;
        ready[r]        = !in_reset[r] && port_q[r].size() < PortDepth;
        offered[r]      = !in_reset[r] && port_q[r].size() != 0;
        head_taken[r]   = 1'b0;
        loop_freed[r]   = 1'b0;
        new_release[r]  = 1'b0;
        rel_now[r]      = 1'b0;
        release_push[r] = '{lock: 0, ticket: 0, state: REL_NEW, dropped: 1'b0, since: 0, id: 0};
      end
      for (int b = 0; b < LockBanks; b++) begin
        bank_busy[b] = loop_active[b] ||
                       (bank_evt[b].valid && bank_evt[b].kind inside {EV_COMPLETE, EV_FORCE});
        if (!Fabric) message_busy[b] = 1'b0;
      end
      ws = waits;
      cs = records;
      irq_set_now = '0;

      // Fairness flags on the tables of the start of the cycle
      fifo_entry = pick_record();
      flag_fairness();

      apb_eval(in, apb_rdata, apb_ready, apb_error, start_cmd);
      apb_read_effects(in);

      if (Fabric) take_transfer(in);

      // Requester resets kill work in flight
      for (int r = 0; r < ReqCount; r++) begin
        if (in_reset[r]) kill_requester(r);
      end

      // Responses of this cycle
      for (int r = 0; r < ReqCount; r++) begin
        if (flight_q[r].size() != 0 && flight_q[r][0].due == now) begin
          flight_t f;
          f = flight_q[r].pop_front();
          if (f.target == TGT_MEM) atomics_done++;
          if (f.status != ST_OK) refusals++;
          if (Fabric) queue_response(r, f);
        end
      end

      // Lock banks
      for (int b = 0; b < LockBanks; b++) bcast_reg[b] = '0;
      for (int b = 0; b < LockBanks; b++) begin
        if (bank_evt[b].valid) begin
          bank_event_t ev;
          ev = bank_evt[b];
          bank_evt[b].valid = 1'b0;
          case (ev.kind)
            EV_TAKE:     exec_take(ev, ws, cs);
            EV_RELEASE:  exec_release(ev, new_release[ev.requester], release_push[ev.requester]);
            EV_CANCEL:   exec_cancel(ev, ws, cs);
            EV_COMPLETE: check_completion(b, ev);
            EV_FORCE:    check_force(b, ev);
            default:     exec_inspect(ev);
          endcase
        end else if (loop_active[b]) begin
          loop_step(b, ws, cs, loop_freed);
        end
      end

      // Waiters of requesters in reset
      for (int r = 0; r < ReqCount; r++) begin
        if (in_reset[r] && ws[r].state == WAIT_WAITING && !loop_freed[r]) begin
          if (!cs[r].canceled) begin
            records[r]     = '{canceled: 1'b1, lock: ws[r].lock, ticket: ws[r].ticket};
            waits[r].state = WAIT_FREE;
          end else begin
            waits[r].state = WAIT_CANCELED;
          end
        end
      end

      // Memory execute stage
      while (mem_undo.size() != 0 && mem_undo[0].written <= now) void'(mem_undo.pop_front());
      while (mem_q.size() != 0 && mem_q[0].accepted + MemExecute == now) begin
        exec_mem(mem_q[0]);
        void'(mem_q.pop_front());
      end

      // Doorbells and time base
      exec_doorbells(in);

      // Acceptance
      accept_errors(offered, head_taken);
      accept_memory(offered, head_taken);
      accept_doorbells(offered, head_taken);
      for (int b = 0; b < LockBanks; b++) begin
        if (!bank_busy[b])
          accept_lock_bank(b, offered, head_taken, rel_now, popped_id, message_busy[b]);
      end

      // Release queues and drain handshake
      for (int r = 0; r < ReqCount; r++) begin
        update_drain(r, in.drain_ack[r]);
        for (int i = 0; i < popped_id[r].size(); i++) begin
          for (int e = 0; e < rel_q[r].size(); e++) begin
            if (rel_q[r][e].id == popped_id[r][i]) begin
              rel_q[r].delete(e);
              break;
            end
          end
        end
        for (int e = rel_q[r].size() - 1; e >= 0; e--) begin
          if (rel_q[r][e].dropped) rel_q[r].delete(e);
        end
        if (new_release[r]) rel_q[r].push_back(release_push[r]);
        rel_accepted[r] = rel_now[r];
      end

      // Port queues, or virtual ports fed from the table in arrival order
      for (int r = 0; r < ReqCount; r++) begin
        if (in_reset[r]) begin
          port_q[r].delete();
        end else begin
          if (head_taken[r]) void'(port_q[r].pop_front());
          if (ready[r] && (Fabric ? feed[r] >= 0 : in.port_valid[r] === 1'b1)) begin
            port_entry_t entry;
            entry.head_since = -1;
            if (Fabric) begin
              entry.req  = slots[feed[r]].req;
              entry.slot = feed[r];
              slots[feed[r]].state = SLOT_ISSUED;
            end else begin
              entry.req  = in.port_req[r];
              entry.slot = -1;
            end
            decode(entry.req, entry.target, entry.error);
            port_q[r].push_back(entry);
          end
          if (port_q[r].size() != 0 && port_q[r][0].head_since < 0)
            port_q[r][0].head_since = now + 1;
        end
      end

      if (Fabric) update_table(in, slot);

      // Event FIFO and its counters
      enter_record(fifo_entry);
      apply_counts();

      // Register writes
      apb_write_effects(in, start_cmd);

      // Requester reset register
      for (int r = 0; r < ReqCount; r++) in_reset[r] = (in.req_rst_n[r] !== 1'b1);
      since_reset++;
      now++;
    endfunction

    // ========================================================================
    // Fabric table and response channel
    // ========================================================================
    protected function void take_transfer(edge_in_t in);
      int taken;
      taken = -1;
      if (in.rsp_ready === 1'b1 && in.rsp_valid === 1'b1) taken = match(in.rsp_seen);
      if (taken < 0) return;
      if (pending[taken].slot >= 0) slots[pending[taken].slot].state = SLOT_FREE;
      else message_full[pending[taken].bank] = 1'b0;
      pending.delete(taken);
      transfers++;
    endfunction

    // Response given in this cycle, pending from the next
    protected function void queue_response(int r, flight_t f);
      pending_t p;
      p.rsp.kind       = FAB_RSP;
      p.rsp.source     = SourceW'(r);
      p.rsp.tag        = slots[f.slot].tag;
      p.rsp.rsp.status = f.status;
      p.rsp.rsp.data   = f.data;
      p.known          = f.known;
      p.presented      = 1'b0;
      p.slot           = f.slot;
      p.bank           = 0;
      p.since          = now + 1;
      pending.push_back(p);
    endfunction

    // The handshake seen is followed, so that a ready mismatch, reported by
    // the scoreboard, does not leave the table out of step. A response
    // presented without ready stays on the channel until taken, and its entry
    // with it. A now-serving message is never dropped.
    protected function void update_table(edge_in_t in, int slot);
      int held;

      // Request channel
      if (in.chan_valid === 1'b1 && in.chan_ready === 1'b1 && slot >= 0) begin
        if (int'(in.chan_req.source) >= ReqCount || in_reset[in.chan_req.source]) begin
          discarded++;
        end else begin
          slots[slot] = '{state: SLOT_TABLE, source: int'(in.chan_req.source),
                          tag: in.chan_req.tag, req: in.chan_req.req, arrival: now};
        end
      end

      // Entries and responses of sources in reset
      held = (in.rsp_ready !== 1'b1 && in.rsp_valid === 1'b1) ? match(in.rsp_seen) : -1;
      if (held >= 0) pending[held].presented = 1'b1;
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (pending[i].slot >= 0 && in_reset[pending[i].rsp.source] && !pending[i].presented)
          pending.delete(i);
      end
      foreach (slots[i]) begin
        if (slots[i].state != SLOT_FREE && in_reset[slots[i].source] && !slot_presented(i))
          slots[i].state = SLOT_FREE;
      end
      if (table_used() > peak_table) peak_table = table_used();
    endfunction

    // ========================================================================
    // Requester reset
    // ========================================================================
    // Everything of the requester still in flight was accepted before this
    // cycle and answers in it or later, so all of it is killed. Work that has
    // executed already has left its effect in the tables.
    protected function void kill_requester(int r);
      flight_q[r].delete();
      for (int i = mem_q.size() - 1; i >= 0; i--) begin
        if (mem_q[i].requester == r) mem_q.delete(i);
      end
      for (int b = 0; b < LockBanks; b++) begin
        if (bank_evt[b].valid && bank_evt[b].requester == r &&
            bank_evt[b].kind inside {EV_TAKE, EV_RELEASE, EV_CANCEL})
          bank_evt[b].valid = 1'b0;
      end
      if (db_evt.valid && db_evt.requester == r) db_evt.valid = 1'b0;
    endfunction

    // ========================================================================
    // Response bookkeeping
    // ========================================================================
    protected function void finish(int r, longint accepted, sau_status_e status,
                                   logic [63:0] data, bit known);
      for (int i = 0; i < flight_q[r].size(); i++) begin
        if (flight_q[r][i].accepted == accepted) begin
          flight_q[r][i].status = status;
          flight_q[r][i].data   = (status == ST_OK) ? data : 64'd0;
          flight_q[r][i].known  = (status == ST_OK) ? known : 1'b1;
          return;
        end
      end
      $error("sau_ref_model: no response record for requester %0d accepted in %0d", r, accepted);
    endfunction

    protected function void launch(int r, sau_target_e target, sau_status_e status);
      flight_t f;
      f.accepted = now;
      f.due      = now + Latency;
      f.slot     = port_q[r][0].slot;
      f.target   = target;
      f.status   = status;
      f.data     = '0;
      f.known    = 1'b1;
      f.waiting  = 1'b0;
      f.lock     = 0;
      f.ticket   = 0;
      flight_q[r].push_back(f);
    endfunction

    // ========================================================================
    // Acceptance
    // ========================================================================
    protected function void accept_errors(bit offered [ReqCount], ref bit head_taken [ReqCount]);
      for (int r = 0; r < ReqCount; r++) begin
        if (offered[r] && port_q[r][0].target == TGT_ERR) begin
          launch(r, TGT_ERR, port_q[r][0].error);
          head_taken[r] = 1'b1;
        end
      end
    endfunction

    protected function void accept_memory(bit offered [ReqCount], ref bit head_taken [ReqCount]);
      for (int lane = 0; lane < LaneCount; lane++) begin
        for (int i = 0; i < ReqCount; i++) begin
          int r;
          r = (lane_next[lane] + i) % ReqCount;
          if (offered[r] && !head_taken[r] && port_q[r][0].target == TGT_MEM &&
              lane_of(port_q[r][0].req) == lane) begin
            mem_exec_t m;
            sau_req_t  req;
            req         = port_q[r][0].req;
            m.requester = r;
            m.accepted  = now;
            m.word      = word_of(req);
            m.op        = req.op;
            m.size64    = req.size64;
            m.upper     = req.addr[2];
            m.data      = req.data;
            m.cmp       = req.cmp;
            mem_q.push_back(m);
            launch(r, TGT_MEM, ST_OK);
            head_taken[r]   = 1'b1;
            lane_next[lane] = (r + 1) % ReqCount;
            break;
          end
        end
      end
    endfunction

    protected function void accept_doorbells(bit offered [ReqCount], ref bit head_taken [ReqCount]);
      for (int i = 0; i < ReqCount; i++) begin
        int r;
        r = (db_next + i) % ReqCount;
        if (offered[r] && !head_taken[r] && port_q[r][0].target == TGT_DB) begin
          sau_req_t req;
          req              = port_q[r][0].req;
          db_evt.valid     = 1'b1;
          db_evt.requester = r;
          db_evt.op        = req.op;
          db_evt.core      = int'(req.addr[8:5]);
          db_evt.index     = int'(req.addr[4:0]);
          db_evt.data      = req.data;
          db_evt.accepted  = now;
          launch(r, TGT_DB, ST_OK);
          head_taken[r] = 1'b1;
          db_next       = (r + 1) % ReqCount;
          break;
        end
      end
    endfunction

    // spec: ages of 2^age_bits cycles and more are equal, and an age of
    // 2^age_bits - 1 still ranks below them.
    protected function longint age_of(longint since);
      longint age;
      age = now - since;
      return (age > AgeSaturate) ? AgeSaturate : age;
    endfunction

    protected function bit release_room(int r);
      return (rel_q[r].size() + int'(rel_accepted[r])) < ReleaseDepth;
    endfunction

    // Candidates are visited in tie-break order (requester, completion before
    // head, supervisor last), so only a strictly older event replaces the
    // current choice.
    // spec: in the fabric build, while the bank's message entry is full at the
    // start of the cycle, release completions and force-advances are not
    // offered.
    protected function void accept_lock_bank(int b, bit offered [ReqCount],
                                             ref bit head_taken [ReqCount],
                                             ref bit rel_now [ReqCount],
                                             ref longint popped_id [ReqCount][$],
                                             input bit hold_advances);
      int     best_kind;
      int     best_req;
      int     best_entry;
      longint best_age;

      best_kind  = 0;
      best_req   = -1;
      best_entry = -1;
      best_age   = -1;

      for (int r = 0; r < ReqCount; r++) begin
        // oldest completion for this bank
        for (int e = 0; e < rel_q[r].size(); e++) begin
          if (hold_advances) break;
          if (rel_q[r][e].state == REL_DONE && lock_bank_of(rel_q[r][e].lock) == b) begin
            if (age_of(rel_q[r][e].since) > best_age) begin
              best_age   = age_of(rel_q[r][e].since);
              best_kind  = 1;
              best_req   = r;
              best_entry = e;
            end
            break;
          end
        end

        // port head
        if (offered[r] && port_q[r][0].target == TGT_LOCK &&
            lock_bank_of(int'(port_q[r][0].req.addr[7:0])) == b &&
            (port_q[r][0].req.op != OP_RELEASE || release_room(r))) begin
          if (age_of(port_q[r][0].head_since) > best_age) begin
            best_age  = age_of(port_q[r][0].head_since);
            best_kind = 2;
            best_req  = r;
          end
        end
      end

      if (cmd_state == CMD_OFFERED && lock_bank_of(cmd_lock) == b &&
          !(hold_advances && cmd_kind == EV_FORCE)) begin
        if (age_of(cmd_since) > best_age) begin
          best_age  = age_of(cmd_since);
          best_kind = 3;
          best_req  = Supervisor;
        end
      end

      case (best_kind)
        1: begin
          bank_evt[b] = '{valid: 1'b1, kind: EV_COMPLETE, requester: best_req,
                          lock: rel_q[best_req][best_entry].lock,
                          ticket: rel_q[best_req][best_entry].ticket, accepted: now};
          popped_id[best_req].push_back(rel_q[best_req][best_entry].id);
        end
        2: begin
          sau_req_t   req;
          sau_event_e kind;
          req  = port_q[best_req][0].req;
          kind = (req.op == OP_TAKE) ? EV_TAKE : (req.op == OP_RELEASE) ? EV_RELEASE : EV_CANCEL;
          bank_evt[b] = '{valid: 1'b1, kind: kind, requester: best_req,
                          lock: int'(req.addr[7:0]), ticket: 0, accepted: now};
          launch(best_req, TGT_LOCK, ST_OK);
          head_taken[best_req] = 1'b1;
          if (kind == EV_RELEASE) rel_now[best_req] = 1'b1;
        end
        3: begin
          bank_evt[b] = '{valid: 1'b1, kind: cmd_kind, requester: Supervisor,
                          lock: cmd_lock, ticket: cmd_expected, accepted: now};
          cmd_state = CMD_ACCEPTED;
          cmd_done  = now + 2;
        end
        default: ;
      endcase
    endfunction

    // ========================================================================
    // Lock engine
    // ========================================================================
    protected function void exec_take(bank_event_t ev, sau_wait_entry_t ws [ReqCount],
                                      sau_cancel_rec_t cs [ReqCount]);
      int              r;
      int              l;
      int              ticket;
      sau_lock_entry_t lk;
      r  = ev.requester;
      l  = ev.lock;
      lk = locks[l];

      if (ws[r].state != WAIT_FREE) begin
        finish(r, ev.accepted, ST_WAIT_BUSY, '0, 1'b1);
      end else if (lk.state != LOCK_FREE && int'(lk.owner) == r) begin
        finish(r, ev.accepted, ST_OWN_LOCK, '0, 1'b1);
      end else if (cs[r].canceled && int'(cs[r].lock) == l) begin
        finish(r, ev.accepted, ST_CANCEL_PENDING, '0, 1'b1);
      end else begin
        ticket        = int'(lk.next);
        locks[l].next = lk.next + 1'b1;
        if (lk.state == LOCK_FREE) begin
          grant(l, r);
          finish(r, ev.accepted, ST_OK, 64'(ticket) | (64'd1 << TakeGrantedBit), 1'b1);
        end else begin
          waits[r]        = '{state: WAIT_WAITING, lock: LockIdW'(l), ticket: TicketW'(ticket)};
          wait_start[r]   = now;
          wait_flagged[r] = 1'b0;
          finish(r, ev.accepted, ST_OK, 64'(ticket), 1'b1);
          for (int i = 0; i < flight_q[r].size(); i++) begin
            if (flight_q[r][i].accepted == ev.accepted) begin
              flight_q[r][i].waiting = 1'b1;
              flight_q[r][i].lock    = l;
              flight_q[r][i].ticket  = ticket;
            end
          end
        end
      end
    endfunction

    // Owner change to HELD
    // spec: the hold start is the monitor count, which is zero in the first
    // cycle after the block reset and wraps at 32 bits.
    protected function void grant(int l, int r);
      locks[l].state      = LOCK_HELD;
      locks[l].owner      = ReqIdW'(r);
      locks[l].hold_start = StampW'(since_reset);
      hold_grant[l]       = now;
      hold_flagged[l]     = 1'b0;
      grants++;
    endfunction

    // spec: a release of a lock that is RELEASING for another requester is
    // answered ST_NOT_HELD, because only a HELD lock is "held by another".
    protected function void exec_release(bank_event_t ev, ref bit pushed,
                                         ref release_entry_t entry);
      int              r;
      int              l;
      sau_lock_entry_t lk;
      r  = ev.requester;
      l  = ev.lock;
      lk = locks[l];

      // spec: an accepted release answers with data zero.
      if (lk.state == LOCK_HELD && int'(lk.owner) == r) begin
        locks[l].state = LOCK_RELEASING;
        pushed = 1'b1;
        entry  = '{lock: l, ticket: int'(lk.serving), state: REL_NEW, dropped: 1'b0, since: 0,
                   id: rel_id};
        rel_id++;
        finish(r, ev.accepted, ST_OK, '0, 1'b1);
      end else if (lk.state == LOCK_HELD) begin
        finish(r, ev.accepted, ST_NOT_OWNER, '0, 1'b1);
      end else begin
        finish(r, ev.accepted, ST_NOT_HELD, '0, 1'b1);
      end
    endfunction

    protected function void exec_cancel(bank_event_t ev, sau_wait_entry_t ws [ReqCount],
                                        sau_cancel_rec_t cs [ReqCount]);
      int r;
      int l;
      r = ev.requester;
      l = ev.lock;

      if (ws[r].state == WAIT_WAITING && int'(ws[r].lock) == l) begin
        if (!cs[r].canceled) begin
          records[r]     = '{canceled: 1'b1, lock: ws[r].lock, ticket: ws[r].ticket};
          waits[r].state = WAIT_FREE;
        end else begin
          waits[r].state = WAIT_CANCELED;
        end
        finish(r, ev.accepted, ST_OK, 64'(ws[r].ticket), 1'b1);
      end else begin
        finish(r, ev.accepted, ST_NO_WAIT, '0, 1'b1);
      end
    endfunction

    protected function void start_advance(int b, int l);
      locks[l].serving = locks[l].serving + 1'b1;
      loop_active[b]   = 1'b1;
      loop_lock[b]     = l;
    endfunction

    protected function void check_completion(int b, bank_event_t ev);
      sau_lock_entry_t lk;
      lk = locks[ev.lock];
      if (lk.state == LOCK_RELEASING && int'(lk.owner) == ev.requester &&
          int'(lk.serving) == ev.ticket)
        start_advance(b, ev.lock);
    endfunction

    // spec: a force-advance that acts ends the hold of the old owner in its
    // check cycle, and a force-advance leaves INSPECT0 and INSPECT1 alone.
    protected function void check_force(int b, bank_event_t ev);
      sau_lock_entry_t lk;
      lk = locks[ev.lock];
      if (lk.state inside {LOCK_HELD, LOCK_RELEASING} && int'(lk.serving) == ev.ticket) begin
        if (lk.state == LOCK_RELEASING) drop_release(int'(lk.owner), ev.lock);
        locks[ev.lock].owner      = '0;
        locks[ev.lock].state      = LOCK_RELEASING;
        start_advance(b, ev.lock);
        cmd_status  = ST_OK;
        cmd_refused = 1'b0;
      end else begin
        cmd_status  = ST_STALE;
        cmd_refused = 1'b1;
      end
    endfunction

    // spec: an inspect copies the lock in its execute cycle a + 1 and does not
    // make the bank busy.
    protected function void exec_inspect(bank_event_t ev);
      inspect     = locks[ev.lock];
      cmd_status  = ST_OK;
      cmd_refused = 1'b0;
    endfunction

    // One step of the skip loop.
    // spec: a step that reaches the WAITING entry of a requester in reset
    // frees it as a skip, and the reset then neither moves that ticket to the
    // canceled record nor marks the entry CANCELED.
    protected function void loop_step(int b, sau_wait_entry_t ws [ReqCount],
                                      sau_cancel_rec_t cs [ReqCount],
                                      ref bit loop_freed [ReqCount]);
      int l;
      int serving;
      int found;
      l       = loop_lock[b];
      serving = int'(locks[l].serving);

      // lock free
      if (locks[l].serving == locks[l].next) begin
        locks[l].state = LOCK_FREE;
        locks[l].owner = '0;
        end_loop(b, l, serving);
        return;
      end

      // live waiter
      for (int q = 0; q < ReqCount; q++) begin
        if (ws[q].state == WAIT_WAITING && int'(ws[q].lock) == l &&
            int'(ws[q].ticket) == serving && !in_reset[q]) begin
          waits[q].state = WAIT_FREE;
          loop_freed[q]  = 1'b1;
          grant(l, q);
          if (!upgrade_take(q, l, serving) && Fabric) send_serving(b, q, l, serving);
          end_loop(b, l, serving);
          return;
        end
      end

      // skip a canceled ticket
      found = 0;
      for (int q = 0; q < ReqCount && found == 0; q++) begin
        if (cs[q].canceled && int'(cs[q].lock) == l && int'(cs[q].ticket) == serving) begin
          records[q].canceled = 1'b0;
          found = 1;
        end else if (ws[q].state == WAIT_CANCELED && int'(ws[q].lock) == l &&
                     int'(ws[q].ticket) == serving) begin
          waits[q].state = WAIT_FREE;
          found = 1;
        end else if (ws[q].state == WAIT_WAITING && int'(ws[q].lock) == l &&
                     int'(ws[q].ticket) == serving) begin
          waits[q].state = WAIT_FREE;
          loop_freed[q]  = 1'b1;
          found = 1;
        end
      end
      if (found == 0)
        $error("sau_ref_model: ticket %0d of lock %0d is nowhere to be skipped", serving, l);
      locks[l].serving = locks[l].serving + 1'b1;
    endfunction

    // The fabric build has no broadcast bus. Its grants go out as messages.
    protected function void end_loop(int b, int l, int serving);
      loop_active[b] = 1'b0;
      if (Fabric) return;
      bcast_reg[b] = '{valid: 1'b1, lock: LockIdW'(l), serving: TicketW'(serving)};
      broadcasts++;
    endfunction

    // The broadcast, or the grant message, follows the final step by one
    // cycle. A waiting take whose response is not older than that is answered
    // as granted, and then no message is sent.
    protected function bit upgrade_take(int r, int l, int ticket);
      for (int i = 0; i < flight_q[r].size(); i++) begin
        if (flight_q[r][i].waiting && flight_q[r][i].lock == l &&
            flight_q[r][i].ticket == ticket && flight_q[r][i].due >= now + 1) begin
          flight_q[r][i].data[TakeGrantedBit] = 1'b1;
          flight_q[r][i].waiting = 1'b0;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // The message holds the bank's message entry until it is sent.
    protected function void send_serving(int b, int r, int l, int serving);
      pending_t p;
      p.rsp.kind       = FAB_SERVING;
      p.rsp.source     = SourceW'(r);
      p.rsp.tag        = '0;
      p.rsp.rsp.status = ST_OK;
      p.rsp.rsp.data   = {48'd0, 8'(serving), 8'(l)};
      p.known          = 1'b1;
      p.presented      = 1'b0;
      p.slot           = Message;
      p.bank           = b;
      p.since          = now + 1;
      pending.push_back(p);
      message_full[b] = 1'b1;
      messages++;
    endfunction

    // ========================================================================
    // Drain handshake
    // ========================================================================
    // The overtaken release leaves the queue at the end of the force check
    // cycle. Until then it counts for room and for the drain request of that
    // cycle, so a request can still rise for it and later complete nothing.
    protected function void drop_release(int r, int lock);
      for (int e = 0; e < rel_q[r].size(); e++) begin
        if (rel_q[r][e].lock == lock) rel_q[r][e].dropped = 1'b1;
      end
    endfunction

    protected function void update_drain(int r, logic ack);
      bit uncovered;
      if (drain_req[r] && ack === 1'b1) begin
        for (int e = 0; e < rel_q[r].size(); e++) begin
          if (rel_q[r][e].state == REL_COVERED) begin
            rel_q[r][e].state = REL_DONE;
            rel_q[r][e].since = now + 1;
          end
        end
        drain_req[r] = 1'b0;
        return;
      end

      uncovered = 1'b0;
      for (int e = 0; e < rel_q[r].size(); e++) begin
        if (rel_q[r][e].state == REL_NEW) uncovered = 1'b1;
      end
      if (!drain_req[r] && ack !== 1'b1 && uncovered && since_reset >= QuietCycles - 1) begin
        for (int e = 0; e < rel_q[r].size(); e++) begin
          if (rel_q[r][e].state == REL_NEW) rel_q[r][e].state = REL_COVERED;
        end
        drain_req[r] = 1'b1;
      end
    endfunction

    // ========================================================================
    // Synchronization memory
    // ========================================================================
    // A write reaches the memory only at the end of the response cycle a + 4,
    // and a block reset up to that cycle loses it. The model writes in the
    // execute cycle, as later operations already see the result then, and
    // keeps the old word to restore it on such a reset.
    protected function void discard_writes();
      while (mem_undo.size() != 0) begin
        mem_undo_t undo;
        undo = mem_undo.pop_back();
        mem[undo.word]       = undo.value;
        mem_known[undo.word] = undo.known;
      end
    endfunction

    protected function logic [63:0] alu64(logic [4:0] op, logic [63:0] old,
                                          logic [63:0] data, logic [63:0] cmp);
      case (op)
        OP_FETCH_ADD: return old + data;
        OP_FETCH_AND: return old & data;
        OP_FETCH_OR:  return old | data;
        OP_FETCH_XOR: return old ^ data;
        OP_SWAP:      return data;
        OP_CAS:       return (old == cmp) ? data : old;
        OP_SMIN:      return ($signed(old) < $signed(data)) ? old : data;
        OP_SMAX:      return ($signed(old) > $signed(data)) ? old : data;
        OP_UMIN:      return (old < data) ? old : data;
        default:      return (old > data) ? old : data;
      endcase
    endfunction

    // Sign extension keeps the 32-bit signed and unsigned orders intact.
    protected function logic [31:0] alu32(logic [4:0] op, logic [31:0] old,
                                          logic [31:0] data, logic [31:0] cmp);
      logic [63:0] result;
      result = alu64(op, {{32{old[31]}}, old}, {{32{data[31]}}, data}, {{32{cmp[31]}}, cmp});
      return result[31:0];
    endfunction

    // Known data is tracked per 32-bit half. Results that mix an unknown half
    // into a known one are marked unknown as a whole.
    protected function void exec_mem(mem_exec_t m);
      bit [63:0]   old;
      bit [1:0]    known;
      bit [63:0]   result;
      bit [1:0]    result_known;
      logic [63:0] rsp;
      bit          rsp_known;

      old   = mem[m.word];
      known = mem_known[m.word];

      if (m.size64) begin
        result = alu64(m.op, old, m.data, m.cmp);
        case (m.op)
          OP_SWAP:      result_known = 2'b11;
          OP_FETCH_AND,
          OP_FETCH_OR,
          OP_FETCH_XOR: result_known = known;
          OP_FETCH_ADD: result_known = {&known, known[0]};
          default:      result_known = {2{&known}};
        endcase
        rsp       = old;
        rsp_known = &known;
        if (!known[0]) rsp[31:0]  = 'x;
        if (!known[1]) rsp[63:32] = 'x;
      end else begin
        bit [31:0] half;
        half         = m.upper ? old[63:32] : old[31:0];
        result       = old;
        result_known = known;
        if (m.upper) result[63:32] = alu32(m.op, half, m.data[31:0], m.cmp[31:0]);
        else         result[31:0]  = alu32(m.op, half, m.data[31:0], m.cmp[31:0]);
        result_known[m.upper] = (m.op == OP_SWAP) ? 1'b1 : known[m.upper];
        rsp       = {32'd0, half};
        rsp_known = known[m.upper];
        if (!rsp_known) rsp[31:0] = 'x;
      end

      mem_undo.push_back('{word: m.word, value: old, known: known, written: now + 1});
      mem[m.word]       = result;
      mem_known[m.word] = result_known;
      finish(m.requester, m.accepted, ST_OK, rsp, rsp_known);
    endfunction

    // ========================================================================
    // Time base and doorbells
    // ========================================================================
    // spec: the 23-bit cycle count carries into the frame number when it
    // overflows without a frame pulse.
    protected function void exec_doorbells(edge_in_t in);
      bit [31:0]   fire       [CoreCount];
      bit [31:0]   claimed    [CoreCount];
      bit [31:0]   disarm     [CoreCount];
      bit [31:0]   rearm      [CoreCount];
      bit [31:0]   enable_new [CoreCount];
      bit          enable_set [CoreCount];

      for (int k = 0; k < CoreCount; k++) begin
        fire[k]       = '0;
        claimed[k]    = '0;
        disarm[k]     = '0;
        rearm[k]      = '0;
        enable_new[k] = '0;
        enable_set[k] = 1'b0;
        if (db_armed[k] != '0) begin
          for (int i = 0; i < DoorbellCount; i++) begin
            if (db_armed[k][i] &&
                (db_compare[k][i] == time_base ||
                 (reload && db_compare[k][i][63:23] == reload_frame)))
              fire[k][i] = 1'b1;
          end
        end
      end

      // Operation in its execute cycle
      if (db_evt.valid) begin
        int          k;
        int          i;
        logic [63:0] data;
        k    = db_evt.core;
        i    = db_evt.index;
        data = '0;
        if (db_evt.op != OP_TIME_READ && in_reset[k]) begin
          finish(db_evt.requester, db_evt.accepted, ST_IN_RESET, '0, 1'b1);
        end else begin
          case (db_evt.op)
            OP_DB_RING: fire[k][i] = 1'b1;
            OP_DB_ARM: begin
              // spec: an arm in the cycle in which the old compare value fires
              // leaves the doorbell armed with the new value when that value
              // lies after the time base.
              db_compare[k][i] = db_evt.data;
              if (db_evt.data <= time_base) fire[k][i] = 1'b1;
              else                          rearm[k][i] = 1'b1;
            end
            OP_DB_DISARM: begin
              data[0]      = db_armed[k][i] && !fire[k][i];
              disarm[k][i] = 1'b1;
            end
            OP_DB_CLAIM: begin
              data       = 64'(db_pending[k]);
              claimed[k] = db_pending[k];
            end
            OP_DB_ENABLE: begin
              data          = 64'(db_enable[k]);
              enable_new[k] = db_evt.data[31:0] & DoorbellMask;
              enable_set[k] = 1'b1;
            end
            default: data = time_base;
          endcase
          finish(db_evt.requester, db_evt.accepted, ST_OK, data, 1'b1);
        end
        db_evt.valid = 1'b0;
      end

      // spec: the interrupt of a core is also low in the first cycle after
      // its reset, because the pending bits seen then were lost in the reset.
      // A doorbell that fires while its core is in reset is lost as well.
      for (int k = 0; k < CoreCount; k++) begin
        irq_reg[k] = !in_reset[k] && ((db_pending[k] & db_enable[k]) != '0);
        if (in_reset[k]) begin
          db_pending[k] = '0;
          db_armed[k]   = '0;
          db_enable[k]  = '0;
        end else begin
          db_pending[k] = (db_pending[k] & ~claimed[k]) | fire[k];
          db_armed[k]   = ((db_armed[k] & ~fire[k] & ~disarm[k]) | rearm[k]);
          if (enable_set[k]) db_enable[k] = enable_new[k];
        end
      end

      // Time base of the next cycle
      reload       = in.frame_pulse === 1'b1;
      reload_frame = time_base[63:23];
      if (reload) time_base = {time_base[63:23] + 41'd1, 23'd0};
      else        time_base = time_base + 64'd1;
    endfunction

    // ========================================================================
    // Fairness monitor
    // ========================================================================
    // Runs before the lock banks, so waits and locks are those of the start of
    // the cycle, and limits and class map are those of the start of the
    // previous cycle.
    // spec: limits of zero are live, so every wait and hold is flagged until
    // software programs the limits.
    // spec: the logged length is the length in the flag cycle, which is more
    // than the limit plus one when a lowered limit brings the flag forward.
    // spec: a flag that finds its record queued still raises starve_o.
    // spec: a requester reset ends a wait in the first cycle in reset, and
    // that cycle is still timed as the last cycle of the wait.
    protected function void flag_fairness();
      bit any;
      any = 1'b0;

      // Waits
      for (int r = 0; r < ReqCount; r++) begin
        int l;
        l = int'(waits[r].lock);
        if (waits[r].state == WAIT_WAITING && !wait_flagged[r] &&
            now - wait_start[r] > longint'(wait_limit_prior[class_of(l)])) begin
          wait_flagged[r] = 1'b1;
          any             = 1'b1;
          capture(r, l, int'(waits[r].ticket), r, 1'b0, now - wait_start[r]);
        end
      end

      // Holds
      for (int l = 0; l < LockCount; l++) begin
        if (locks[l].state == LOCK_HELD && !hold_flagged[l] &&
            now - hold_grant[l] > longint'(hold_limit_prior[class_of(l)])) begin
          hold_flagged[l] = 1'b1;
          any             = 1'b1;
          capture(ReqCount + l, l, int'(locks[l].serving), int'(locks[l].owner), 1'b1,
                  now - hold_grant[l]);
        end
      end
      starve_reg = any;

      // Register view for the next cycle
      wait_limit_prior = wait_limit;
      hold_limit_prior = hold_limit;
      class_map_prior  = class_map;
    endfunction

    // A flag in the cycle in which its record enters the FIFO finds the
    // record still queued.
    // spec: CLASS_EVENTS, in the class that gave the limit, and REFLAGGED
    // count a flag of cycle c at the end of c + 2.
    protected function void capture(int index, int lock, int ticket, int requester, bit hold,
                                    longint length);
      if (fair_record[index].queued) begin
        counts_due.push_back('{due: now + CountDelay, event_class: 0, reflag: 1'b1});
        return;
      end
      fair_record[index] = '{queued: 1'b1, lock: lock, ticket: ticket, requester: requester,
                             hold: hold, length: length};
      queued_count++;
      counts_due.push_back('{due: now + CountDelay, event_class: class_of(lock), reflag: 1'b0});
    endfunction

    protected function void apply_counts();
      while (counts_due.size() != 0 && counts_due[0].due <= now) begin
        count_update_t update;
        update = counts_due.pop_front();
        if (update.reflag) reflagged++;
        else               class_events[update.event_class]++;
      end
    endfunction

    // spec: a record captured in cycle c enters the FIFO at the end of c + 1
    // at the earliest. Room is judged on the FIFO level at the start of the
    // cycle, so an EVENT_WAIT read in the same cycle frees no room for it.
    protected function int pick_record();
      if (queued_count == 0 || events.size() >= EventDepth) return -1;
      foreach (fair_record[i]) begin
        if (fair_record[i].queued) return i;
      end
      return -1;
    endfunction

    protected function void enter_record(int index);
      if (index < 0) return;
      events.push_back(fair_record[index]);
      fair_record[index].queued = 1'b0;
      queued_count--;
      irq_status[0]  = 1'b1;
      irq_set_now[0] = 1'b1;
    endfunction

    // ========================================================================
    // Register port
    // ========================================================================
    // spec: APB outputs are zero outside an access phase, a misaligned or
    // unlisted offset is unmapped, and a read of CMD returns zero without an
    // error.
    protected function void apb_eval(edge_in_t in, output logic [31:0] rdata,
                                     output logic ready, output logic error,
                                     output bit start_cmd);
      int addr;
      rdata     = '0;
      ready     = 1'b0;
      error     = 1'b0;
      start_cmd = 1'b0;
      if (!(in.psel === 1'b1 && in.penable === 1'b1)) return;

      // Command in progress
      if (cmd_state != CMD_IDLE) begin
        if (cmd_state == CMD_ACCEPTED && cmd_done == now) begin
          ready = 1'b1;
          error = cmd_refused;
        end
        return;
      end

      addr  = int'(in.paddr);
      ready = 1'b1;
      if (in.pwrite === 1'b1) begin
        if (addr == RegCmd) begin
          ready     = 1'b0;
          start_cmd = 1'b1;
        end else if (!reg_writable(addr)) begin
          error = 1'b1;
        end
      end else begin
        if (!reg_readable(addr)) error = 1'b1;
        else                     rdata = reg_read(addr);
      end
    endfunction

    protected function bit reg_writable(int addr);
      if (addr % 4 != 0) return 1'b0;
      return addr == RegCtrl || addr == RegIrqStatus ||
             (addr >= RegWaitLimit && addr < RegWaitLimit + 4 * ClassCount) ||
             (addr >= RegHoldLimit && addr < RegHoldLimit + 4 * ClassCount) ||
             (addr >= RegClassMap && addr < RegClassMap + 4 * ClassMapRegs);
    endfunction

    protected function bit reg_readable(int addr);
      if (addr % 4 != 0) return 1'b0;
      return reg_writable(addr) || addr == RegId || addr == RegConfig || addr == RegCmd ||
             addr == RegCmdStatus || addr == RegInspect0 || addr == RegInspect1 ||
             addr == RegTimeLo || addr == RegTimeHi || addr == RegEventLevel ||
             addr == RegEventLock || addr == RegEventWait || addr == RegReflagged ||
             (addr >= RegClassEvents && addr < RegClassEvents + 4 * ClassCount);
    endfunction

    protected function logic [31:0] reg_read(int addr);
      int index;
      if (addr >= RegClassMap) begin
        index = (addr - RegClassMap) / 4;
        return class_map[index];
      end
      if (addr >= RegWaitLimit && addr < RegWaitLimit + 4 * ClassCount)
        return wait_limit[(addr - RegWaitLimit) / 4];
      if (addr >= RegHoldLimit && addr < RegHoldLimit + 4 * ClassCount)
        return hold_limit[(addr - RegHoldLimit) / 4];
      if (addr >= RegClassEvents && addr < RegClassEvents + 4 * ClassCount)
        return class_events[(addr - RegClassEvents) / 4];
      case (addr)
        RegId:         return IdValue;
        RegConfig:     return ConfigValue;
        RegCtrl:       return 32'(ctrl);
        RegCmdStatus:  return 32'(cmd_status);
        RegInspect0:   return {inspect.serving, inspect.next, 3'd0, inspect.owner,
                               6'd0, inspect.state};
        RegInspect1:   return inspect.hold_start;
        RegTimeLo:     return time_base[31:0];
        RegTimeHi:     return time_hi;
        RegIrqStatus:  return 32'(irq_status);
        RegEventLevel: return 32'(events.size());
        RegEventLock: begin
          if (events.size() == 0) return '0;
          return {7'd0, events[0].hold, 3'd0, 5'(events[0].requester),
                  8'(events[0].ticket), 8'(events[0].lock)};
        end
        RegEventWait: begin
          if (events.size() == 0) return '0;
          return 32'(events[0].length);
        end
        RegReflagged:  return reflagged;
        default:       return '0;
      endcase
    endfunction

    // Read side effects use the state at the start of the cycle.
    // spec: EVENT_LOCK and EVENT_WAIT read zero while the event FIFO is empty,
    // and an EVENT_WAIT read then pops nothing.
    protected function void apb_read_effects(edge_in_t in);
      if (cmd_state != CMD_IDLE) return;
      if (!(in.psel === 1'b1 && in.penable === 1'b1) || in.pwrite === 1'b1) return;
      if (int'(in.paddr) == RegTimeLo) time_hi = time_base[63:32];
      if (int'(in.paddr) == RegEventWait && events.size() != 0) void'(events.pop_front());
    endfunction

    // spec: a fairness event and a write of one to IRQ_STATUS[0] in the same
    // cycle leave the bit set, and only CTRL[1:0] are stored.
    protected function void apb_write_effects(edge_in_t in, bit start_cmd);
      int          addr;
      logic [31:0] wdata;

      // Command handshake
      // spec: IRQ_STATUS[1] is set at the end of the pready cycle of a refused
      // command, so it reads as set and raises sup_irq_o one cycle later.
      if (cmd_state == CMD_ACCEPTED && cmd_done == now) begin
        cmd_state = CMD_IDLE;
        if (cmd_refused) irq_status[1] = 1'b1;
        return;
      end
      if (cmd_state != CMD_IDLE) return;
      addr  = int'(in.paddr);
      wdata = in.pwdata;
      if (start_cmd) begin
        cmd_state    = CMD_OFFERED;
        cmd_since    = now + 1;
        cmd_lock     = int'(wdata[7:0]) % LockCount;
        if (int'(wdata[7:0]) >= LockCount)
          $error("sau_ref_model: command names lock %0d of %0d", wdata[7:0], LockCount);
        cmd_expected = int'(wdata[15:8]);
        cmd_kind     = wdata[16] ? EV_FORCE : EV_INSPECT;
        return;
      end
      if (!(in.psel === 1'b1 && in.penable === 1'b1) || in.pwrite !== 1'b1) return;
      if (!reg_writable(addr)) return;

      if (addr == RegCtrl) begin
        ctrl = wdata[1:0];
      end else if (addr == RegIrqStatus) begin
        irq_status = (irq_status & ~wdata[1:0]) | irq_set_now;
      end else if (addr >= RegClassMap) begin
        class_map[(addr - RegClassMap) / 4] = wdata;
      end else if (addr >= RegHoldLimit) begin
        hold_limit[(addr - RegHoldLimit) / 4] = wdata;
      end else begin
        wait_limit[(addr - RegWaitLimit) / 4] = wdata;
      end
    endfunction

  endclass

endpackage
