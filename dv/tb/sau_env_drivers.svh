// ============================================================================
// sau_env_drivers.svh
// L2 drain responder, APB agent, frame and reset drivers
// ============================================================================

// ============================================================================
// L2 drain responder
// ============================================================================
typedef enum int {
  L2_IDLE,
  L2_PENDING,
  L2_ACKED,
  L2_LATE
} sau_l2_state_e;

// The responder has no reset. A drain whose request falls without an
// acknowledgment is abandoned, but a late acknowledgment may still follow,
// at most QuietCycles - 1 cycles after the fall.
class sau_l2_responder;

  int unsigned       min_delay     = 0;
  int unsigned       max_delay     = 12;
  int unsigned       late_pct      = 50;
  bit                late_at_limit;

  sau_shared         shared;
  sau_l2_state_e     state [NumReq];
  longint            ack_cycle [NumReq];
  longint            fall_cycle [NumReq];
  logic [NumReq-1:0] drive_ack;
  longint unsigned   late_acks;

  // Directed acknowledgments, for tests that place completions exactly
  bit                manual [NumReq];
  longint            manual_ack [NumReq][$];

  function new(sau_shared shared);
    this.shared = shared;
    foreach (state[r]) state[r] = L2_IDLE;
    drive_ack = '0;
  endfunction

  function void observe_plan(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    sau_ack_rec_t taken;
    for (int r = 0; r < NumReq; r++) begin
      bit request = out.drain_req[r] === 1'b1;

      if (request && in.drain_ack[r]) begin
        taken.cycle     = cycle;
        taken.requester = r;
        shared.acks.push_back(taken);
      end

      if (manual[r]) begin
        state[r]     = L2_IDLE;
        drive_ack[r] = 1'b0;
        for (int i = 0; i < manual_ack[r].size(); i++) begin
          if (manual_ack[r][i] == cycle + 1) begin
            drive_ack[r] = 1'b1;
            manual_ack[r].delete(i);
            break;
          end
        end
        continue;
      end

      case (state[r])
        L2_IDLE: begin
          if (request) begin
            ack_cycle[r] = cycle + 1 + longint'($urandom_range(max_delay, min_delay));
            state[r]     = L2_PENDING;
          end
        end
        L2_PENDING: begin
          if (!request) begin
            fall_cycle[r] = cycle;
            if ($urandom_range(99) < late_pct) begin
              ack_cycle[r] = late_at_limit ? cycle + longint'(QuietCycles) - 1
                                           : cycle + longint'($urandom_range(QuietCycles - 1, 1));
              state[r]     = L2_LATE;
            end else begin
              state[r] = L2_IDLE;
            end
          end
        end
        L2_ACKED: state[r] = L2_IDLE;
        default: ;
      endcase

      drive_ack[r] = 1'b0;
      if ((state[r] == L2_PENDING || state[r] == L2_LATE) && ack_cycle[r] == cycle + 1) begin
        drive_ack[r] = 1'b1;
        if (state[r] == L2_LATE) late_acks++;
        state[r] = (state[r] == L2_PENDING) ? L2_ACKED : L2_IDLE;
      end
    end
  endfunction

  function bit idle();
    foreach (state[r]) if (state[r] != L2_IDLE) return 0;
    return 1;
  endfunction

  // The earliest cycle that a test can still place is two after the present
  // one, because the drive values of the next cycle are already planned.
  function void ack_at(int unsigned requester, longint cycle);
    manual[requester] = 1;
    manual_ack[requester].push_back(cycle);
  endfunction

  function void release_manual();
    foreach (manual[r]) begin
      manual[r] = 0;
      manual_ack[r].delete();
    end
  endfunction

endclass

// ============================================================================
// APB agent
// ============================================================================
typedef enum int {
  APB_IDLE,
  APB_SETUP,
  APB_ACCESS
} sau_apb_phase_e;

class sau_apb_agent;

  mailbox #(sau_apb_item) requests = new();
  sau_apb_item            current;
  sau_apb_phase_e         phase = APB_IDLE;
  bit                     random_on;
  int unsigned            random_pct = 5;
  bit                     random_force;
  longint unsigned        transfers;
  logic [3:0]             strobes;
  logic [2:0]             protection;

  // Drive values of the next cycle
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [11:0]            paddr;
  logic [31:0]            pwdata;
  logic [3:0]             pstrb;
  logic [2:0]             pprot;

  function new();
    drive_idle();
  endfunction

  function void drive_idle();
    psel    = 0;
    penable = 0;
    pwrite  = 0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  endfunction

  function void observe(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    case (phase)
      APB_SETUP: phase = APB_ACCESS;
      APB_ACCESS: begin
        if (out.pready === 1'b1) begin
          current.rdata     = out.prdata;
          current.slverr    = out.pslverr;
          current.end_cycle = cycle;
          current.done      = 1;
          current           = null;
          phase             = APB_IDLE;
          transfers++;
        end
      end
      default: ;
    endcase
  endfunction

  function void plan(longint next_cycle, bit next_rst_n);
    if (!next_rst_n) begin
      if (current != null) begin
        current.aborted = 1;
        current.done    = 1;
        current         = null;
      end
      phase = APB_IDLE;
      drive_idle();
      return;
    end

    if (phase == APB_IDLE) begin
      if (requests.try_get(current) == 0 && random_on && $urandom_range(99) < random_pct) begin
        current = random_item();
      end
      if (current != null) begin
        current.setup_cycle = next_cycle;
        phase               = APB_SETUP;
        strobes             = current.write && $urandom_range(7) == 0 ? 4'($urandom()) : 4'hf;
        protection          = 3'($urandom());
      end
    end

    if (phase == APB_IDLE) begin
      drive_idle();
    end else begin
      psel    = 1;
      penable = phase == APB_ACCESS;
      pwrite  = current.write;
      paddr   = current.addr;
      pwdata  = current.wdata;
      pstrb   = current.write ? strobes : 4'h0;
      pprot   = protection;
    end
  endfunction

  // Background register traffic
  function sau_apb_item random_item();
    sau_apb_item item;
    logic [11:0] read_map [$] = '{RegId, RegConfig, RegCtrl, RegCmdStatus, RegInspect0,
                                  RegInspect1, RegTimeLo, RegTimeHi, RegIrqStatus,
                                  RegWaitLimit, RegHoldLimit + 12'h4, RegEventLevel,
                                  RegEventLock, RegEventWait, RegClassEvent + 12'h8,
                                  RegReflagged, RegClassMap + 12'h14, 12'h0fc, 12'h02c,
                                  12'h3f0};
    case ($urandom_range(9))
      0, 1, 2, 3: item = new(0, read_map[$urandom_range(read_map.size() - 1)]);
      4:          item = new(1, RegIrqStatus, 32'($urandom_range(3)));
      5:          item = new(1, RegCtrl, 32'($urandom_range(3)));
      6:          item = new(1, RegCmd, {15'd0, 1'b0, 8'($urandom()), 8'($urandom() % NumLocks)});
      7:          item = new(1, read_map[$urandom_range(8, 0)], $urandom());
      8: begin
        if (random_force) item = new(1, RegCmd, {15'd0, 1'b1, 8'($urandom()), 8'($urandom() % NumLocks)});
        else item = new(0, RegTimeLo);
      end
      default:    item = new(0, 12'($urandom()) & 12'hffc);
    endcase
    return item;
  endfunction

  function bit idle();
    return phase == APB_IDLE && requests.num() == 0;
  endfunction

endclass

// ============================================================================
// Frame-pulse source
// ============================================================================
class sau_frame_source;

  int unsigned period;
  int unsigned jitter;
  longint      next_pulse = -1;
  longint      forced_pulse = -1;
  logic        drive_pulse;
  longint      pulses [$];

  function void plan(longint next_cycle, bit next_rst_n);
    drive_pulse = 0;
    if (next_cycle == forced_pulse) drive_pulse = 1;
    if (period != 0) begin
      if (next_pulse < 0) next_pulse = next_cycle + longint'(period);
      if (next_cycle >= next_pulse) begin
        drive_pulse = 1;
        next_pulse  = next_cycle + longint'(period) + longint'($urandom_range(jitter));
      end
    end
    if (drive_pulse) pulses.push_back(next_cycle);
  endfunction

endclass

// ============================================================================
// Block and requester reset driver
// ============================================================================
class sau_reset_driver;

  sau_shared         shared;

  // Block reset
  int unsigned       block_left;
  logic              rst_n = 1'b1;
  longint            release_cycle = -1;

  // Requester resets
  int unsigned       req_left [NumReq];
  logic [NumReq-1:0] req_rst_n = '1;
  longint            first_after [NumReq];
  int unsigned       random_rate;
  int unsigned       random_max_len = 6;
  longint unsigned   req_resets;

  function new(sau_shared shared);
    this.shared = shared;
    foreach (first_after[r]) first_after[r] = -1;
  endfunction

  function void block_reset(int unsigned cycles);
    block_left = cycles;
  endfunction

  function void requester_reset(logic [NumReq-1:0] mask, int unsigned cycles);
    for (int r = 0; r < NumReq; r++) begin
      if (mask[r] && req_left[r] < cycles) req_left[r] = cycles;
    end
  endfunction

  // Decide both resets for the next cycle. A requester held low in cycles
  // c0 to c1 is in reset up to c1 + 1, so its first cycle after is c1 + 2.
  function void plan(longint next_cycle);
    logic prev_rst_n = rst_n;

    rst_n = block_left == 0;
    if (block_left > 0) block_left--;
    if (rst_n && !prev_rst_n) begin
      release_cycle             = next_cycle;
      shared.last_reset_release = next_cycle;
    end

    if (random_rate != 0 && $urandom_range(9999) < random_rate) begin
      logic [NumReq-1:0] mask = '0;
      int unsigned count = $urandom_range(3, 1);
      for (int i = 0; i < count; i++) mask[$urandom_range(NumReq - 1)] = 1'b1;
      requester_reset(mask, $urandom_range(random_max_len, 1));
    end

    for (int r = 0; r < NumReq; r++) begin
      logic prev = req_rst_n[r];
      req_rst_n[r] = req_left[r] == 0;
      if (req_left[r] > 0) req_left[r]--;
      if (!prev && req_rst_n[r]) first_after[r] = next_cycle + 1;
      if (prev && !req_rst_n[r]) req_resets++;
    end
  endfunction

endclass
