// ============================================================================
// sau_port_queue.sv
// Request port queue with decode and head age
// ============================================================================
module sau_port_queue
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg   = SauClusterCfg,
  parameter type      req_t = sau_req_t,

  localparam int unsigned AgeBits  = Cfg.age_bits,
  localparam int unsigned NumLanes = Cfg.num_mem_banks * Cfg.lanes_per_bank,
  localparam int unsigned NumBanks = Cfg.num_lock_banks
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       in_reset_i,
  input  logic                       valid_i,
  output logic                       ready_o,
  input  req_t                       req_i,
  output logic                       head_valid_o,
  output req_t                       head_req_o,
  output sau_target_e                head_target_o,
  output logic        [NumLanes-1:0] head_lane_hot_o,
  output logic        [NumBanks-1:0] head_bank_hot_o,
  output logic                       head_release_o,
  output sau_status_e                head_status_o,
  output logic        [ AgeBits-1:0] head_age_o,
  input  logic                       pop_i
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int unsigned Depth = Cfg.port_queue_depth;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned MemBytes = Cfg.num_mem_banks * Cfg.words_per_bank * 8;
  localparam int unsigned WordShift = 3;
  localparam int unsigned CoreLsb = DbIdW;
  localparam int unsigned DbFieldMsb = CoreLsb + CoreIdW - 1;

  localparam logic [AgeBits-1:0] AgeMax = '1;

  // Fields that steer arbitration, with the target decoded one-hot
  typedef struct packed {
    sau_target_e         target;
    sau_status_e         status;
    logic                is_release;
    logic [NumLanes-1:0] lane_hot;
    logic [NumBanks-1:0] bank_hot;
  } head_t;

  typedef struct packed {
    req_t  req;
    head_t head;
  } entry_t;

  // ==========================================================================
  // Decode
  // ==========================================================================
  head_t                head_in;
  entry_t               entry_in;
  logic   [  AddrW-1:0] addr;
  logic   [  AddrW-1:0] word;
  logic   [LaneIdW-1:0] lane;
  logic   [BankIdW-1:0] bank;
  logic                 is_mem;
  logic                 is_lock;
  logic                 is_db;
  logic                 mem_range;
  logic                 mem_misaligned;
  logic                 lock_range;
  logic                 db_range;

  assign addr    = req_i.addr;
  assign word    = addr >> WordShift;
  assign is_mem  = is_mem_op(req_i.op);
  assign is_lock = is_lock_op(req_i.op);
  assign is_db   = is_db_op(req_i.op);
  assign lane    = LaneIdW'(word & AddrW'(NumLanes - 1));
  assign bank    = BankIdW'(addr[LockIdW-1:0] & LockIdW'(NumBanks - 1));

  always_comb begin
    mem_range      = 32'(addr) >= MemBytes;
    mem_misaligned = req_i.size64 ? (addr[2:0] != '0) : (addr[1:0] != '0);

    lock_range = (addr[AddrW-1:LockIdW] != '0) || (32'(addr[LockIdW-1:0]) >= Cfg.num_locks);

    // Claim and enable name a whole core, so their doorbell field is not
    // range checked even where a build has fewer than 32 doorbells.
    db_range = (addr[AddrW-1:DbFieldMsb+1] != '0)
        || (32'(addr[DbFieldMsb:CoreLsb]) >= Cfg.num_cores)
        || ((32'(addr[DbIdW-1:0]) >= Cfg.doorbells_per_core)
            && !(req_i.op inside {OP_DB_CLAIM, OP_DB_ENABLE}));
    if (req_i.op == OP_TIME_READ) begin
      db_range = 1'b0;
    end
  end

  always_comb begin
    head_in.status = ST_OK;
    head_in.target = TGT_ERR;

    if (is_mem) begin
      head_in.target = TGT_MEM;
    end else if (is_lock) begin
      head_in.target = TGT_LOCK;
    end else if (is_db) begin
      head_in.target = TGT_DB;
    end

    if (!(is_mem || is_lock || is_db)) begin
      head_in.status = ST_BAD_OP;
    end else if (is_mem && mem_range) begin
      head_in.status = ST_RANGE;
    end else if (is_mem && mem_misaligned) begin
      head_in.status = ST_MISALIGNED;
    end else if (is_lock && lock_range) begin
      head_in.status = ST_RANGE;
    end else if (is_db && db_range) begin
      head_in.status = ST_RANGE;
    end

    if (head_in.status != ST_OK) begin
      head_in.target = TGT_ERR;
    end

    head_in.is_release = req_i.op == OP_RELEASE;
    head_in.lane_hot   = '0;
    head_in.bank_hot   = '0;
    for (int unsigned k = 0; k < NumLanes; k++) begin
      head_in.lane_hot[k] = (head_in.target == TGT_MEM) && (lane == LaneIdW'(k));
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      head_in.bank_hot[b] = (head_in.target == TGT_LOCK) && (bank == BankIdW'(b));
    end

    entry_in.req  = req_i;
    entry_in.head = head_in;
  end

  // ==========================================================================
  // Queue control
  // ==========================================================================
  entry_t              entry_q     [Depth];
  logic   [  PtrW-1:0] read_ptr_q;
  logic   [  PtrW-1:0] write_ptr_q;
  logic   [CountW-1:0] count_q;
  logic                push;
  logic                stored;

  // Room comes from the count alone, so ready never waits on this cycle's pop
  assign ready_o = (count_q < CountW'(Depth)) && !in_reset_i;
  assign push    = valid_i && ready_o;
  assign stored  = count_q != '0;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else if (in_reset_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop_i);
    end
  end

  // Entry storage is data only, qualified by the count
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= entry_in;
    end
  end

  // ==========================================================================
  // Head
  // ==========================================================================
  // Only the steering fields are copied into a head register, so the late
  // pop selects few bits. The request itself is read from storage at the
  // read pointer, which is a register.
  head_t head_q;
  head_t head_stay;
  head_t head_popped;

  assign head_stay   = (count_q == '0) ? head_in : head_q;
  assign head_popped = (count_q > CountW'(1)) ? entry_q[next_ptr(read_ptr_q)].head : head_in;

  always_ff @(posedge clk_i) begin
    head_q <= pop_i ? head_popped : head_stay;
  end

  assign head_valid_o    = stored && !in_reset_i;
  assign head_req_o      = entry_q[read_ptr_q].req;
  assign head_target_o   = head_q.target;
  assign head_lane_hot_o = head_q.lane_hot;
  assign head_bank_hot_o = head_q.bank_hot;
  assign head_release_o  = head_q.is_release;
  assign head_status_o   = head_q.status;

  // ==========================================================================
  // Head age
  // ==========================================================================
  // The count is formed from registers alone, so the late pop only clears it
  logic [AgeBits-1:0] age_q;
  logic [AgeBits-1:0] age_stay;

  always_comb begin
    age_stay = '0;
    if (stored) begin
      age_stay = (age_q == AgeMax) ? AgeMax : age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= (in_reset_i || pop_i) ? '0 : age_stay;
    end
  end

  assign head_age_o = age_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  if ((NumLanes & (NumLanes - 1)) != 0 || (NumBanks & (NumBanks - 1)) != 0) begin : g_cfg_check
    $error("lane and lock bank counts must be powers of two");
  end

  assert property (pop_i |-> head_valid_o)
  else $error("pop of an empty or flushed queue");

  assert property (push |-> count_q < CountW'(Depth))
  else $error("push into a full queue");

  assert property (count_q <= CountW'(Depth))
  else $error("queue count above depth");

  assert property (in_reset_i |-> !ready_o && !head_valid_o)
  else $error("queue active in reset");

  assert property (in_reset_i |=> count_q == '0)
  else $error("queue not flushed by reset");

  assert property (stored |-> head_q == entry_q[read_ptr_q].head)
  else $error("head register differs from the entry at the read pointer");

  assert property (stored |-> ((head_q.lane_hot != '0) == (head_q.target == TGT_MEM))
                              && ((head_q.bank_hot != '0) == (head_q.target == TGT_LOCK)))
  else $error("head target decode disagrees with the target");

  assert property (stored |-> $onehot0(head_q.lane_hot) && $onehot0(head_q.bank_hot))
  else $error("head target decode not one-hot");

  assert property (pop_i || !stored |=> age_q == '0)
  else $error("new head does not start at age zero");

  assert property (head_valid_o && !pop_i && age_q != AgeMax |=> age_q == $past(age_q) + 1'b1)
  else $error("head age did not count");
`endif

endmodule
