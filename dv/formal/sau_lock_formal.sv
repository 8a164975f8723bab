// ============================================================================
// sau_lock_formal.sv
// Formal harness of the lock banks and waiter table
// ============================================================================
module sau_lock_formal
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg = SauFormalCfg
) (
  input logic                                                    clk_i,
  input logic                                                    rst_ni,
  input logic [       Cfg.num_req-1:0]                           req_rst_ni,

  // Event choice per bank
  input logic [Cfg.num_lock_banks-1:0]                           pick_valid_i,
  input logic [Cfg.num_lock_banks-1:0][                     1:0] pick_source_i,
  input logic [Cfg.num_lock_banks-1:0][                     1:0] pick_kind_i,
  input logic [Cfg.num_lock_banks-1:0][$clog2(Cfg.num_req)-1:0] pick_req_i,
  input logic [Cfg.num_lock_banks-1:0]                           pick_lock_i,
  input logic [Cfg.num_lock_banks-1:0][             TicketW-1:0] pick_expected_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumReq   = Cfg.num_req;
  localparam int unsigned NumBanks = Cfg.num_lock_banks;
  localparam int unsigned BankSelW = $clog2(NumBanks);

  localparam logic [TicketW-1:0] TicketMask = TicketW'((1 << Cfg.ticket_bits) - 1);

  localparam logic [1:0] SourcePort     = 2'd0;
  localparam logic [1:0] SourceComplete = 2'd1;
  localparam logic [1:0] SourceCommand  = 2'd2;

  // ==========================================================================
  // Block reset
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // ==========================================================================
  // Requester resets
  // ==========================================================================
  logic [NumReq-1:0] in_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset <= '1;
    end else begin
      in_reset <= ~req_rst_ni;
    end
  end

  // ==========================================================================
  // Unit interconnect
  // ==========================================================================
  sau_lock_evt_t    [NumBanks-1:0] evt;
  logic             [NumBanks-1:0] busy;
  sau_result_t      [NumBanks-1:0] rsp;
  sau_cmd_rsp_t     [NumBanks-1:0] cmd_rsp;
  sau_grant_t       [NumBanks-1:0] grant;
  sau_bcast_t       [NumBanks-1:0] bcast;
  sau_rel_push_t    [NumBanks-1:0] rel_push;
  sau_wait_entry_t  [  NumReq-1:0] wait_entry;
  sau_cancel_rec_t  [  NumReq-1:0] cancel_rec;
  sau_wait_set_t    [NumBanks-1:0] wait_set;
  sau_wait_cancel_t [NumBanks-1:0] wait_cancel;
  sau_lookup_t      [NumBanks-1:0] lookup;
  sau_lookup_hit_t  [NumBanks-1:0] lookup_hit;
  logic             [NumBanks-1:0] consume;

  // ==========================================================================
  // Event choice
  // ==========================================================================
  // Each bank takes at most one event per cycle, never while busy. A port
  // event needs its requester out of reset. A requester has one port head, so
  // its second port event in a cycle is dropped, and there is one supervisor
  // command.
  //
  // The release queues are left out. A completion may name any requester,
  // any lock of the bank and any ticket at any time, which covers every
  // completion the queues can offer, stale ones included, in every order.
  // Queue room is not modelled, so a release is always offered.
  logic [NumBanks-1:0] port_pick;
  logic [NumBanks-1:0] complete_pick;
  logic [NumBanks-1:0] command_pick;

  always_comb begin
    logic [NumReq-1:0] port_used;
    logic              command_used;

    port_used    = '0;
    command_used = 1'b0;

    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic       legal;
      logic [1:0] kind;

      kind             = pick_kind_i[b];
      legal            = pick_valid_i[b] && !busy[b];
      evt[b]           = '0;
      port_pick[b]     = 1'b0;
      complete_pick[b] = 1'b0;
      command_pick[b]  = 1'b0;

      case (pick_source_i[b])
        SourcePort: begin
          port_pick[b] = legal && (kind != 2'd3) && !in_reset[pick_req_i[b]]
                      && !port_used[pick_req_i[b]];
          evt[b].kind = (kind == 2'd0) ? EV_TAKE : (kind == 2'd1) ? EV_RELEASE : EV_CANCEL;
          evt[b].lock = LockIdW'({pick_lock_i[b], BankSelW'(b)});
          if (port_pick[b]) begin
            port_used[pick_req_i[b]] = 1'b1;
          end
        end

        SourceComplete: begin
          complete_pick[b] = legal;
          evt[b].kind      = EV_COMPLETE;
          evt[b].lock      = LockIdW'({pick_lock_i[b], BankSelW'(b)});
          evt[b].ticket    = pick_expected_i[b] & TicketMask;
        end

        SourceCommand: begin
          command_pick[b] = legal && !command_used;
          command_used    = command_used || command_pick[b];
          evt[b].kind     = kind[0] ? EV_INSPECT : EV_FORCE;
          evt[b].lock     = LockIdW'({pick_lock_i[b], BankSelW'(b)});
          evt[b].ticket   = pick_expected_i[b];
        end

        default: begin
        end
      endcase

      evt[b].valid  = port_pick[b] || complete_pick[b] || command_pick[b];
      evt[b].req_id = command_pick[b] ? '0 : ReqIdW'(pick_req_i[b]);
    end
  end

  // ==========================================================================
  // Lock banks and waiter table
  // ==========================================================================
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_lock
    sau_lock_bank #(
      .Cfg   (Cfg),
      .BankId(bank)
    ) u_lock_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .evt_i        (evt[bank]),
      .busy_o       (busy[bank]),
      .in_reset_i   (in_reset),
      .stamp_i      ('0),
      .rsp_o        (rsp[bank]),
      .cmd_rsp_o    (cmd_rsp[bank]),
      .grant_o      (grant[bank]),
      .bcast_o      (bcast[bank]),
      .rel_push_o   (rel_push[bank]),
      .wait_entry_i (wait_entry),
      .cancel_rec_i (cancel_rec),
      .wait_set_o   (wait_set[bank]),
      .wait_cancel_o(wait_cancel[bank]),
      .lookup_o     (lookup[bank]),
      .lookup_i     (lookup_hit[bank]),
      .consume_o    (consume[bank]),
      .lock_table_o ()
    );
  end

  sau_waiter #(
    .Cfg(Cfg)
  ) u_waiter (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_reset_i   (in_reset),
    .wait_entry_o (wait_entry),
    .cancel_rec_o (cancel_rec),
    .wait_set_i   (wait_set),
    .wait_cancel_i(wait_cancel),
    .lookup_i     (lookup),
    .lookup_o     (lookup_hit),
    .consume_i    (consume)
  );

endmodule
