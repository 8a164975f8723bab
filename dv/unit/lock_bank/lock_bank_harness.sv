// ============================================================================
// lock_bank_harness.sv
// Waiter table and lock banks under test
// ============================================================================
module lock_bank_harness
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg = SauFormalCfg
) (
  lock_bank_if bus
);

  localparam int unsigned NumBanks = Cfg.num_lock_banks;

  sau_wait_set_t    [NumBanks-1:0] wait_set;
  sau_wait_cancel_t [NumBanks-1:0] wait_cancel;
  sau_lookup_t      [NumBanks-1:0] lookup;
  sau_lookup_hit_t  [NumBanks-1:0] lookup_hit;
  logic             [NumBanks-1:0] consume;

  sau_waiter #(
    .Cfg(Cfg)
  ) u_waiter (
    .clk_i        (bus.clk),
    .rst_ni       (bus.rst_n),
    .in_reset_i   (bus.in_reset),
    .wait_entry_o (bus.wait_entry),
    .cancel_rec_o (bus.cancel_rec),
    .wait_set_i   (wait_set),
    .wait_cancel_i(wait_cancel),
    .lookup_i     (lookup),
    .lookup_o     (lookup_hit),
    .consume_i    (consume)
  );

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    sau_lock_bank #(
      .Cfg   (Cfg),
      .BankId(bank)
    ) u_lock_bank (
      .clk_i        (bus.clk),
      .rst_ni       (bus.rst_n),
      .evt_i        (bus.evt[bank]),
      .busy_o       (bus.busy[bank]),
      .in_reset_i   (bus.in_reset),
      .stamp_i      (bus.stamp),
      .rsp_o        (bus.rsp[bank]),
      .cmd_rsp_o    (bus.cmd_rsp[bank]),
      .grant_o      (bus.grant[bank]),
      .bcast_o      (bus.bcast[bank]),
      .rel_push_o   (bus.rel_push[bank]),
      .rel_drop_o   (bus.rel_drop[bank]),
      .wait_entry_i (bus.wait_entry),
      .cancel_rec_i (bus.cancel_rec),
      .wait_set_o   (wait_set[bank]),
      .wait_cancel_o(wait_cancel[bank]),
      .lookup_o     (lookup[bank]),
      .lookup_i     (lookup_hit[bank]),
      .consume_o    (consume[bank])
    );
  end

endmodule
