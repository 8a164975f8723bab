// ============================================================================
// sau_core.sv
// Units of the synchronization unit, build independent
// ============================================================================
module sau_core
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg   = SauClusterCfg,
  parameter type      req_t = sau_req_t,
  parameter type      rsp_t = sau_rsp_t
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic       [     Cfg.num_req-1:0]   req_rst_ni,

  // Requester ports
  input  logic       [     Cfg.num_req-1:0]   req_valid_i,
  output logic       [     Cfg.num_req-1:0]   req_ready_o,
  input  req_t       [     Cfg.num_req-1:0]   req_i,
  output logic       [     Cfg.num_req-1:0]   rsp_valid_o,
  output rsp_t       [     Cfg.num_req-1:0]   rsp_o,

  // Serving changes
  output sau_bcast_t [Cfg.num_lock_banks-1:0] bcast_o,
  output sau_grant_t [Cfg.num_lock_banks-1:0] grant_o,
  input  logic       [Cfg.num_lock_banks-1:0] advance_hold_i,

  // Drain handshake
  output logic       [     Cfg.num_req-1:0]   drain_req_o,
  input  logic       [     Cfg.num_req-1:0]   drain_ack_i,

  // Time base and interrupts
  input  logic                                frame_pulse_i,
  output logic       [           TimeW-1:0]   time_o,
  output logic       [   Cfg.num_cores-1:0]   db_irq_o,
  output logic                                sup_irq_o,
  output logic                                starve_o,

  // APB
  input  logic                                psel_i,
  input  logic                                penable_i,
  input  logic                                pwrite_i,
  input  logic       [                11:0]   paddr_i,
  input  logic       [                31:0]   pwdata_i,
  input  logic       [                 3:0]   pstrb_i,
  input  logic       [                 2:0]   pprot_i,
  output logic       [                31:0]   prdata_o,
  output logic                                pready_o,
  output logic                                pslverr_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumReq   = Cfg.num_req;
  localparam int unsigned NumBanks = Cfg.num_lock_banks;
  localparam int unsigned NumLanes = Cfg.num_mem_banks * Cfg.lanes_per_bank;
  localparam int unsigned NumMem   = Cfg.num_mem_banks;

  // ==========================================================================
  // Requester resets and cycle stamp
  // ==========================================================================
  logic [NumReq-1:0] in_reset_q;
  logic [StampW-1:0] stamp_q;

  // Every requester counts as in reset in the first cycle after the block
  // reset, so no port takes a transfer before the queues are settled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= '1;
      stamp_q    <= '0;
    end else begin
      in_reset_q <= ~req_rst_ni;
      stamp_q    <= stamp_q + StampW'(1);
    end
  end

  // ==========================================================================
  // Unit interconnect
  // ==========================================================================
  sau_lane_op_t    [NumLanes-1:0]            lane_op;
  sau_result_t     [NumLanes-1:0]            lane_res;
  sau_db_op_t                                db_op;
  sau_result_t                               db_rsp;
  sau_lock_evt_t   [NumBanks-1:0]            lock_evt;
  logic            [NumBanks-1:0]            lock_busy;
  sau_result_t     [NumBanks-1:0]            lock_rsp;
  sau_cmd_rsp_t    [NumBanks-1:0]            cmd_rsp;
  sau_grant_t      [NumBanks-1:0]            grant;
  sau_bcast_t      [NumBanks-1:0]            bank_bcast;
  sau_result_t     [  NumReq-1:0]            err_res;

  logic            [  NumReq-1:0]            rel_room;
  logic            [  NumReq-1:0]            rel_accept;
  sau_rel_cand_t   [NumBanks-1:0][NumReq-1:0] rel_cand;
  logic            [NumBanks-1:0][NumReq-1:0] rel_pop;
  sau_rel_push_t   [NumBanks-1:0]            rel_push;
  sau_rel_push_t   [NumBanks-1:0]            rel_drop;

  sau_wait_entry_t [  NumReq-1:0]            wait_entry;
  sau_cancel_rec_t [  NumReq-1:0]            cancel_rec;
  sau_wait_set_t   [NumBanks-1:0]            wait_set;
  sau_wait_cancel_t [NumBanks-1:0]           wait_cancel;
  sau_lookup_t     [NumBanks-1:0]            lookup;
  sau_lookup_hit_t [NumBanks-1:0]            lookup_hit;
  logic            [NumBanks-1:0]            consume;

  sau_cmd_t                                  cmd;
  logic            [    AgeW-1:0]            cmd_age;
  logic                                      cmd_accept;

  localparam int unsigned LocksPerBank = Cfg.num_locks / NumBanks;
  localparam int unsigned NumClasses   = Cfg.num_classes;
  localparam int unsigned LevelW       = $clog2(Cfg.event_fifo_depth + 1);
  localparam int unsigned LimitW       = 32;
  localparam int unsigned CountW       = 32;
  localparam int unsigned ClassW       = 2;

  sau_lock_entry_t [NumBanks-1:0][LocksPerBank-1:0] bank_table;
  sau_lock_entry_t [Cfg.num_locks-1:0]              lock_table;

  logic            [Cfg.num_locks-1:0][ClassW-1:0]  class_map;
  logic            [  NumClasses-1:0][LimitW-1:0]   wait_limit;
  logic            [  NumClasses-1:0][LimitW-1:0]   hold_limit;
  logic                                             event_valid;
  logic            [     LockIdW-1:0]               event_lock;
  logic            [     TicketW-1:0]               event_ticket;
  logic            [      ReqIdW-1:0]               event_req;
  logic                                             event_hold;
  logic            [      CountW-1:0]               event_length;
  logic                                             event_pop;
  logic            [      LevelW-1:0]               event_level;
  logic                                             event_logged;
  logic            [  NumClasses-1:0][CountW-1:0]   class_events;
  logic            [      CountW-1:0]               reflagged;

  logic            [   TimeW-1:0]            time_base;
  logic                                      reload;
  logic            [  FrameW-1:0]            old_frame;

  // ==========================================================================
  // Ingress
  // ==========================================================================
  sau_ingress #(
    .Cfg  (Cfg),
    .req_t(req_t)
  ) u_ingress (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (req_valid_i),
    .req_ready_o   (req_ready_o),
    .req_i         (req_i),
    .in_reset_i    (in_reset_q),
    .lane_op_o     (lane_op),
    .db_op_o       (db_op),
    .lock_evt_o    (lock_evt),
    .lock_busy_i   (lock_busy),
    .advance_hold_i(advance_hold_i),
    .err_o         (err_res),
    .rel_room_i    (rel_room),
    .rel_accept_o  (rel_accept),
    .rel_cand_i    (rel_cand),
    .rel_pop_o     (rel_pop),
    .cmd_i         (cmd),
    .cmd_age_i     (cmd_age),
    .cmd_accept_o  (cmd_accept)
  );

  // ==========================================================================
  // Synchronization memory
  // ==========================================================================
  // Lane index is word address bits [2:0]: bank in [1:0], lane of the bank
  // in [2].
  for (genvar bank = 0; bank < NumMem; bank++) begin : g_mem
    sau_mem_bank #(
      .Cfg(Cfg)
    ) u_mem_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lane_op_i ({lane_op[bank+NumMem], lane_op[bank]}),
      .in_reset_i(in_reset_q),
      .lane_res_o({lane_res[bank+NumMem], lane_res[bank]})
    );
  end

  // ==========================================================================
  // Ticket engine
  // ==========================================================================
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_lock
    sau_lock_bank #(
      .Cfg   (Cfg),
      .BankId(bank)
    ) u_lock_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .evt_i        (lock_evt[bank]),
      .busy_o       (lock_busy[bank]),
      .in_reset_i   (in_reset_q),
      .stamp_i      (stamp_q),
      .rsp_o        (lock_rsp[bank]),
      .cmd_rsp_o    (cmd_rsp[bank]),
      .grant_o      (grant[bank]),
      .bcast_o      (bank_bcast[bank]),
      .rel_push_o   (rel_push[bank]),
      .rel_drop_o   (rel_drop[bank]),
      .wait_entry_i (wait_entry),
      .cancel_rec_i (cancel_rec),
      .wait_set_o   (wait_set[bank]),
      .wait_cancel_o(wait_cancel[bank]),
      .lookup_o     (lookup[bank]),
      .lookup_i     (lookup_hit[bank]),
      .consume_o    (consume[bank]),
      .lock_table_o (bank_table[bank])
    );
  end

  // Lock l is entry l / NumBanks of bank l mod NumBanks
  for (genvar lock = 0; lock < Cfg.num_locks; lock++) begin : g_lock_table
    assign lock_table[lock] = bank_table[lock%NumBanks][lock/NumBanks];
  end

  sau_waiter #(
    .Cfg(Cfg)
  ) u_waiter (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_reset_i   (in_reset_q),
    .wait_entry_o (wait_entry),
    .cancel_rec_o (cancel_rec),
    .wait_set_i   (wait_set),
    .wait_cancel_i(wait_cancel),
    .lookup_i     (lookup),
    .lookup_o     (lookup_hit),
    .consume_i    (consume)
  );

  sau_drain #(
    .Cfg(Cfg)
  ) u_drain (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rel_accept_i(rel_accept),
    .rel_push_i  (rel_push),
    .rel_room_o  (rel_room),
    .rel_cand_o  (rel_cand),
    .rel_pop_i   (rel_pop),
    .rel_drop_i  (rel_drop),
    .drain_req_o (drain_req_o),
    .drain_ack_i (drain_ack_i)
  );

  // ==========================================================================
  // Responses and broadcast
  // ==========================================================================
  sau_resp #(
    .Cfg  (Cfg),
    .rsp_t(rsp_t)
  ) u_resp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_reset_i (in_reset_q),
    .err_i      (err_res),
    .lock_rsp_i (lock_rsp),
    .db_rsp_i   (db_rsp),
    .lane_res_i (lane_res),
    .wait_set_i (wait_set),
    .grant_i    (grant),
    .bcast_i    (bank_bcast),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o      (rsp_o),
    .bcast_o    (bcast_o)
  );

  assign grant_o = grant;

  // ==========================================================================
  // Time base and doorbells
  // ==========================================================================
  sau_timebase #(
    .Cfg(Cfg)
  ) u_timebase (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frame_pulse_i(frame_pulse_i),
    .time_o       (time_base),
    .reload_o     (reload),
    .old_frame_o  (old_frame)
  );

  assign time_o = time_base;

  sau_doorbell #(
    .Cfg(Cfg)
  ) u_doorbell (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .db_op_i    (db_op),
    .time_i     (time_base),
    .reload_i   (reload),
    .old_frame_i(old_frame),
    .in_reset_i (in_reset_q),
    .db_rsp_o   (db_rsp),
    .irq_o      (db_irq_o)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  sau_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pprot_i     (pprot_i),
    .prdata_o    (prdata_o),
    .pready_o    (pready_o),
    .pslverr_o   (pslverr_o),
    .cmd_o       (cmd),
    .cmd_age_o   (cmd_age),
    .cmd_accept_i(cmd_accept),
    .cmd_rsp_i   (cmd_rsp),
    .time_i        (time_base),
    .event_valid_i (event_valid),
    .event_lock_i  (event_lock),
    .event_ticket_i(event_ticket),
    .event_req_i   (event_req),
    .event_hold_i  (event_hold),
    .event_length_i(event_length),
    .event_pop_o   (event_pop),
    .event_level_i (event_level),
    .event_logged_i(event_logged),
    .class_events_i(class_events),
    .reflagged_i   (reflagged),
    .class_map_o   (class_map),
    .wait_limit_o  (wait_limit),
    .hold_limit_o  (hold_limit),
    .sup_irq_o     (sup_irq_o)
  );

  // ==========================================================================
  // Fairness monitor
  // ==========================================================================
  sau_fairness #(
    .Cfg(Cfg)
  ) u_fairness (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .stamp_i       (stamp_q),
    .wait_entry_i  (wait_entry),
    .lock_table_i  (lock_table),
    .class_map_i   (class_map),
    .wait_limit_i  (wait_limit),
    .hold_limit_i  (hold_limit),
    .starve_o      (starve_o),
    .event_valid_o (event_valid),
    .event_lock_o  (event_lock),
    .event_ticket_o(event_ticket),
    .event_req_o   (event_req),
    .event_hold_o  (event_hold),
    .event_length_o(event_length),
    .event_pop_i   (event_pop),
    .event_level_o (event_level),
    .event_logged_o(event_logged),
    .class_events_o(class_events),
    .reflagged_o   (reflagged)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned Latency     = 4;
  localparam int unsigned QueueDepth  = Cfg.port_queue_depth;
  localparam int unsigned QueuedW     = $clog2(QueueDepth + 2);
  localparam int unsigned QuietCycles = Cfg.drain_quiet_cycles;
  localparam int unsigned QuietW      = $clog2(QuietCycles + 1);

  localparam logic [11:0] AddrId      = 12'h000;
  localparam logic [11:0] AddrConfig  = 12'h004;
  localparam logic [11:0] AddrCmd     = 12'h010;
  localparam logic [31:0] IdValue     = 32'h5341_0100;

  // --------------------------------------------------------------------------
  // Block reset
  // --------------------------------------------------------------------------
  logic              running_q;
  logic [QuietW-1:0] since_reset_q;
  logic              quiet;

  assign quiet = since_reset_q < QuietW'(QuietCycles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      since_reset_q <= '0;
    end else begin
      running_q <= 1'b1;
      if (quiet) begin
        since_reset_q <= since_reset_q + QuietW'(1);
      end
    end
  end

  // These two are sampled while the block reset is asserted too, so they
  // override the default disable.
  assert property (@(posedge clk_i) disable iff (1'b0)
      !(rst_ni && running_q) |-> req_ready_o == '0)
  else $error("port ready during the block reset or in its first cycle after");

  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni |-> drain_req_o == '0)
  else $error("drain request high during the block reset");

  // --------------------------------------------------------------------------
  // Port queues
  // --------------------------------------------------------------------------
  logic [ NumReq-1:0]              accepted;
  logic [ NumReq-1:0]              taken;
  logic [ NumReq-1:0][QueuedW-1:0] queued_q;
  logic [ NumReq-1:0]              queue_room;
  logic [ NumReq-1:0]              queue_empty;

  // Acceptance by any target, the error path included
  assign accepted = u_ingress.pop;
  assign taken    = req_valid_i & req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        if (in_reset_q[r]) begin
          queued_q[r] <= '0;
        end else begin
          queued_q[r] <= queued_q[r] + QueuedW'(taken[r]) - QueuedW'(accepted[r]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      queue_room[r]  = queued_q[r] < QueuedW'(QueueDepth);
      queue_empty[r] = queued_q[r] == '0;
    end
  end

  assert property (($past(~req_rst_ni) & req_ready_o) == '0)
  else $error("port ready while its requester is in reset: %h", $past(~req_rst_ni) & req_ready_o);

  assert property (req_ready_o == (queue_room & ~in_reset_q))
  else $error("port ready disagrees with queue room: ready %h, room %h", req_ready_o, queue_room);

  assert property ((accepted & queue_empty) == '0)
  else $error("acceptance from an empty port queue: %h", accepted & queue_empty);

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  // due_q[i] holds the acceptances of i + 1 cycles ago that no requester
  // reset has killed since.
  logic [Latency-1:0][NumReq-1:0] due_q;
  logic [ NumReq-1:0]             answer_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
    end else begin
      due_q[0] <= accepted;
      for (int unsigned i = 1; i < Latency; i++) begin
        due_q[i] <= due_q[i-1] & ~in_reset_q;
      end
    end
  end

  assign answer_due = due_q[Latency-1] & ~in_reset_q;

  assert property ((answer_due & ~rsp_valid_o) == '0)
  else $error("accepted request not answered four cycles later: %h", answer_due & ~rsp_valid_o);

  assert property ((rsp_valid_o & ~answer_due) == '0)
  else $error("response without a live acceptance four cycles before: %h", rsp_valid_o & ~answer_due);

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  logic [NumReq-1:0] granted;

  always_comb begin
    granted = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        if (grant[b].valid && grant[b].req_id == ReqIdW'(r)) begin
          granted[r] = 1'b1;
        end
      end
    end
  end

  assert property ((granted & in_reset_q) == '0)
  else $error("waiter granted while in reset: %h", granted & in_reset_q);

  // --------------------------------------------------------------------------
  // Drain handshake
  // --------------------------------------------------------------------------
  assert property (quiet |-> drain_req_o == '0)
  else $error("drain request high within %0d cycles of the block reset", QuietCycles);

  assert property (($past(drain_ack_i) & drain_req_o) == '0)
  else $error("drain request high in the cycle after an acknowledgment: %h",
              $past(drain_ack_i) & drain_req_o);

  assert property (($past(drain_req_o & ~drain_ack_i) & ~drain_req_o) == '0)
  else $error("drain request fell without an acknowledgment: %h",
              $past(drain_req_o & ~drain_ack_i) & ~drain_req_o);

  // The L2 may still acknowledge a drain abandoned by the block reset, but
  // only within the quiet period. No other drain is ever abandoned.
  assert property (!quiet |-> (drain_ack_i & ~drain_req_o) == '0)
  else $error("drain acknowledgment without a request: %h", drain_ack_i & ~drain_req_o);

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------
  logic apb_setup;
  logic apb_access;
  logic apb_read;
  logic cmd_write;

  assign apb_setup  = psel_i && !penable_i;
  assign apb_access = psel_i && penable_i;
  assign apb_read   = apb_access && !pwrite_i && pready_o;
  assign cmd_write  = pwrite_i && {paddr_i[11:2], 2'b00} == AddrCmd
                   && 32'(pwdata_i[LockIdW-1:0]) < Cfg.num_locks;

  assert property (pslverr_o |-> apb_access && pready_o)
  else $error("PSLVERR outside the last cycle of an access phase");

  assert property (apb_access && $past(apb_setup) && !cmd_write |-> pready_o)
  else $error("register access not completed in its first access cycle");

  assert property (cmd_accept |-> ##2 apb_access && pready_o)
  else $error("command write not completed two cycles after its acceptance");

  assert property (apb_access && cmd_write && pready_o |-> $past(cmd_accept, 2))
  else $error("command write completed without its command accepted two cycles before");

  assert property (apb_read && {paddr_i[11:2], 2'b00} == AddrId |-> prdata_o == IdValue)
  else $error("ID read returned %h", prdata_o);

  assert property (apb_read && {paddr_i[11:2], 2'b00} == AddrConfig
                   |-> prdata_o == {7'd0, Cfg.fabric, 4'd0, 4'(NumBanks), 8'(Cfg.num_cores), 8'(NumReq)})
  else $error("CONFIG read returned %h", prdata_o);
`endif

endmodule
