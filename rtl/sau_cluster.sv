// ============================================================================
// sau_cluster.sv
// Cluster build top with direct ports
// ============================================================================
module sau_cluster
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

  // Broadcast bus
  output sau_bcast_t [Cfg.num_lock_banks-1:0] bcast_o,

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

  // Grants leave as broadcasts in this build
  sau_grant_t [Cfg.num_lock_banks-1:0] grant_unused;

  sau_core #(
    .Cfg  (Cfg),
    .req_t(req_t),
    .rsp_t(rsp_t)
  ) u_core (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_rst_ni    (req_rst_ni),
    .req_valid_i   (req_valid_i),
    .req_ready_o   (req_ready_o),
    .req_i         (req_i),
    .rsp_valid_o   (rsp_valid_o),
    .rsp_o         (rsp_o),
    .bcast_o       (bcast_o),
    .grant_o       (grant_unused),
    .advance_hold_i('0),
    .drain_req_o   (drain_req_o),
    .drain_ack_i   (drain_ack_i),
    .frame_pulse_i (frame_pulse_i),
    .time_o        (time_o),
    .db_irq_o      (db_irq_o),
    .sup_irq_o     (sup_irq_o),
    .starve_o      (starve_o),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned NumBanks = Cfg.num_lock_banks;
  localparam int unsigned NumLocks = Cfg.num_locks;

  localparam logic [TicketW-1:0] TicketMask = TicketW'((1 << Cfg.ticket_bits) - 1);

  if (Cfg.fabric) begin : g_cfg_check
    $error("cluster build elaborated with a fabric configuration");
  end

  // Last serving value broadcast per lock, zero after the block reset
  logic [NumLocks-1:0][TicketW-1:0] serving_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serving_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (bcast_o[b].valid) begin
          serving_q[bcast_o[b].lock] <= bcast_o[b].serving;
        end
      end
    end
  end

  // Each advance moves serving by one plus its skips, and a lock never has
  // more than num_req tickets outstanding.
  for (genvar b = 0; b < NumBanks; b++) begin : g_lane_check
    logic [TicketW-1:0] step;

    assign step = (bcast_o[b].serving - serving_q[bcast_o[b].lock]) & TicketMask;

    assert property (bcast_o[b].valid |-> (bcast_o[b].lock & LockIdW'(NumBanks - 1)) == LockIdW'(b))
    else $error("lane %0d broadcast lock %0d of another bank", b, bcast_o[b].lock);

    assert property (bcast_o[b].valid |-> step != '0 && 32'(step) <= Cfg.num_req)
    else $error("lane %0d: lock %0d serving went from %0d to %0d", b, bcast_o[b].lock,
                serving_q[bcast_o[b].lock], bcast_o[b].serving);
  end
`endif

endmodule
