// ============================================================================
// lock_bank_if.sv
// Signals between the lock bank testbench and the units
// ============================================================================
interface lock_bank_if;

  import sau_pkg::*;
  import lock_bank_tb_pkg::*;

  logic                           clk;
  logic                           rst_n;
  logic            [  NumReq-1:0] in_reset;
  logic            [  StampW-1:0] stamp;

  sau_lock_evt_t   [NumBanks-1:0] evt;
  logic            [NumBanks-1:0] busy;
  sau_result_t     [NumBanks-1:0] rsp;
  sau_cmd_rsp_t    [NumBanks-1:0] cmd_rsp;
  sau_grant_t      [NumBanks-1:0] grant;
  sau_bcast_t      [NumBanks-1:0] bcast;
  sau_rel_push_t   [NumBanks-1:0] rel_push;
  sau_rel_push_t   [NumBanks-1:0] rel_drop;

  sau_wait_entry_t [  NumReq-1:0] wait_entry;
  sau_cancel_rec_t [  NumReq-1:0] cancel_rec;

endinterface
