// ============================================================================
// sau_dispatch.sv
// Job dispatcher top
// ============================================================================
module sau_dispatch
  import sau_dispatch_pkg::*;
#(
  parameter sau_dispatch_cfg_t Cfg     = DispatchFullCfg,
  parameter type               req_t   = sau_dispatch_req_t,
  parameter type               rsp_t   = sau_dispatch_rsp_t,
  parameter type               start_t = sau_dispatch_start_t,
  parameter type               done_t  = sau_dispatch_done_t,

  localparam int unsigned NumSrc   = Cfg.num_src,
  localparam int unsigned NumAcc   = Cfg.num_acc,
  localparam int unsigned ApbAddrW = 12,
  localparam int unsigned ApbDataW = 32
) (
  input logic              clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic [NumSrc-1:0] src_rst_ni,
  input logic [NumAcc-1:0] acc_rst_ni,
  input logic [ TimeW-1:0] time_i,

  // Request channel
  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_t req_i,

  // Response channel
  output logic rsp_valid_o,
  input  logic rsp_ready_i,
  output rsp_t rsp_o,

  // Accelerators
  output logic   [NumAcc-1:0] acc_start_valid_o,
  input  logic   [NumAcc-1:0] acc_start_ready_i,
  output start_t [NumAcc-1:0] acc_start_o,
  input  logic   [NumAcc-1:0] acc_done_valid_i,
  input  done_t  [NumAcc-1:0] acc_done_i,
  output logic                irq_o,

  // APB
  input  logic                psel_i,
  input  logic                penable_i,
  input  logic                pwrite_i,
  input  logic [ApbAddrW-1:0] paddr_i,
  input  logic [ApbDataW-1:0] pwdata_i,
  input  logic [         3:0] pstrb_i,
  input  logic [         2:0] pprot_i,
  output logic [ApbDataW-1:0] prdata_o,
  output logic                pready_o,
  output logic                pslverr_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned Jobs = Cfg.jobs_per_acc;
  localparam int unsigned NumSym = Cfg.sym_entries;
  localparam int unsigned LevelW = SlotW + 1;
  localparam int unsigned RspLevelW = $clog2(Cfg.rsp_fifo_depth + 1);
  localparam int unsigned EventLevelW = $clog2(Cfg.event_fifo_depth + 1);
  localparam int unsigned NumCounters = 5;
  localparam int unsigned FaultW = 3;

  // ==========================================================================
  // Time and reset registers
  // ==========================================================================
  // The reset inputs are registered as they arrive, and every source and
  // accelerator counts as in reset in the first cycle after the block reset.
  logic [ TimeW-1:0] time_q;
  logic [NumSrc-1:0] src_rst_q;
  logic [NumAcc-1:0] acc_rst_q;
  logic [NumSrc-1:0] src_reset;
  logic [NumAcc-1:0] acc_reset;
  logic [  KeyW-1:0] time_key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q    <= '0;
      src_rst_q <= '0;
      acc_rst_q <= '0;
    end else begin
      time_q    <= time_i;
      src_rst_q <= src_rst_ni;
      acc_rst_q <= acc_rst_ni;
    end
  end

  assign src_reset = ~src_rst_q;
  assign acc_reset = ~acc_rst_q;
  assign time_key  = time_q[KeyW-1:0];

  // ==========================================================================
  // Unit connections
  // ==========================================================================
  // Registers
  logic                  [       NumAcc-1:0]           acc_enable;
  logic                  [   HsfCyclesW-1:0]           hsf_cycles;
  logic                  [         HsfW-1:0]           hsf_count;
  logic                  [    SymCountW-1:0]           sym_count;
  logic                  [    SymStartW-1:0]           sym_start      [NumSym];
  logic                  [       LimitW-1:0]           grace          [NumAcc];
  logic                  [       LimitW-1:0]           late_limit     [NumAcc];
  logic                                                event_pop;
  logic                                                lost_clear;
  logic                  [NumEventKinds-1:0]           irq_clear;
  logic                  [       FaultW-1:0]           fault_clear;

  // Ingress
  sau_dispatch_probe_t                                 probe;
  sau_dispatch_exec_t                                  exec;
  sau_dispatch_word_wr_t                               word_wr;
  sau_dispatch_rsp_wr_t                                rsp_wr;
  logic                  [         GenW-1:0]           slot_gen       [NumAcc] [       Jobs];
  logic                  [         SrcW-1:0]           slot_src       [NumAcc] [       Jobs];
  logic                  [         TagW-1:0]           slot_tag       [NumAcc] [       Jobs];
  logic                  [       LevelW-1:0]           live_count     [NumAcc];
  logic                  [       NumAcc-1:0]           submitted;

  // Launch units
  logic                  [       NumAcc-1:0]           exec_removed;
  logic                  [       NumAcc-1:0][Jobs-1:0] launch_free;
  logic                  [       LevelW-1:0]           level          [NumAcc];
  sau_dispatch_end_one_t                               end_done       [NumAcc];
  sau_dispatch_end_one_t                               end_drop       [NumAcc];
  logic                  [         Jobs-1:0]           end_reset      [NumAcc];
  logic                  [         Jobs-1:0]           end_fault      [NumAcc];
  logic                  [        LateW-1:0]           slot_late      [NumAcc] [       Jobs];
  sau_dispatch_mon_t                                   launch_mon     [NumAcc];

  // Response unit
  logic                  [    RspLevelW-1:0]           rsp_fifo_level;
  logic                  [       NumAcc-1:0][Jobs-1:0] rsp_free;
  logic                  [       NumAcc-1:0][Jobs-1:0] free;

  // Monitor
  logic                                                fault;
  sau_dispatch_mon_t                                   mon            [NumAcc];
  sau_dispatch_event_t                                 event_head;
  logic                  [  EventLevelW-1:0]           event_level;
  logic                  [       CountW-1:0]           counter        [NumAcc] [NumCounters];
  logic                  [       CountW-1:0]           lost;
  logic                  [NumEventKinds-1:0]           irq_status;
  logic                  [       FaultW-1:0]           fault_status;

  // Slots freed at the end of the cycle, by kills or by messages taken or
  // discarded
  assign free = launch_free | rsp_free;

  // ==========================================================================
  // Ingress
  // ==========================================================================
  sau_dispatch_ingress #(
    .Cfg  (Cfg),
    .req_t(req_t)
  ) u_ingress (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready_o),
    .req_i           (req_i),
    .time_now_key_i  (time_i[KeyW-1:0]),
    .time_q_i        (time_q),
    .src_reset_i     (src_reset),
    .acc_enable_i    (acc_enable),
    .hsf_cycles_i    (hsf_cycles),
    .hsf_count_i     (hsf_count),
    .sym_count_i     (sym_count),
    .sym_start_i     (sym_start),
    .rsp_fifo_level_i(rsp_fifo_level),
    .probe_o         (probe),
    .exec_o          (exec),
    .word_wr_o       (word_wr),
    .rsp_wr_o        (rsp_wr),
    .exec_removed_i  (exec_removed),
    .free_i          (free),
    .slot_gen_o      (slot_gen),
    .slot_src_o      (slot_src),
    .slot_tag_o      (slot_tag),
    .live_count_o    (live_count),
    .submitted_o     (submitted)
  );

  // ==========================================================================
  // Launch units
  // ==========================================================================
  for (genvar a = 0; a < NumAcc; a++) begin : g_launch
    localparam logic [AccW-1:0] AccId = AccW'(a);

    sau_dispatch_probe_t   acc_probe;
    sau_dispatch_exec_t    acc_exec;
    sau_dispatch_word_wr_t acc_word_wr;

    always_comb begin
      acc_probe         = probe;
      acc_probe.valid   = probe.valid && probe.acc == AccId;
      acc_exec          = exec;
      acc_exec.valid    = exec.valid && exec.acc == AccId;
      acc_word_wr       = word_wr;
      acc_word_wr.valid = word_wr.valid && word_wr.acc == AccId;
    end

    sau_dispatch_launch #(
      .Cfg     (Cfg),
      .AccIndex(a),
      .start_t (start_t),
      .done_t  (done_t)
    ) u_launch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_key_i       (time_key),
      .fault_i          (fault),
      .src_reset_i      (src_reset),
      .acc_reset_i      (acc_reset[a]),
      .grace_i          (grace[a]),
      .late_limit_i     (late_limit[a]),
      .probe_i          (acc_probe),
      .exec_i           (acc_exec),
      .word_wr_i        (acc_word_wr),
      .slot_gen_i       (slot_gen[a]),
      .slot_src_i       (slot_src[a]),
      .exec_removed_o   (exec_removed[a]),
      .free_o           (launch_free[a]),
      .level_o          (level[a]),
      .acc_start_valid_o(acc_start_valid_o[a]),
      .acc_start_ready_i(acc_start_ready_i[a]),
      .acc_start_o      (acc_start_o[a]),
      .acc_done_valid_i (acc_done_valid_i[a]),
      .acc_done_i       (acc_done_i[a]),
      .end_done_o       (end_done[a]),
      .end_drop_o       (end_drop[a]),
      .end_reset_o      (end_reset[a]),
      .end_fault_o      (end_fault[a]),
      .slot_late_o      (slot_late[a]),
      .mon_o            (launch_mon[a])
    );

    // The ingress reports the accepted submits of every accelerator
    always_comb begin
      mon[a]           = launch_mon[a];
      mon[a].submitted = submitted[a];
    end
  end

  // ==========================================================================
  // Response unit
  // ==========================================================================
  sau_dispatch_resp #(
    .Cfg  (Cfg),
    .rsp_t(rsp_t)
  ) u_resp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .src_reset_i (src_reset),
    .rsp_wr_i    (rsp_wr),
    .end_done_i  (end_done),
    .end_drop_i  (end_drop),
    .end_reset_i (end_reset),
    .end_fault_i (end_fault),
    .slot_late_i (slot_late),
    .slot_gen_i  (slot_gen),
    .slot_src_i  (slot_src),
    .slot_tag_i  (slot_tag),
    .rsp_valid_o (rsp_valid_o),
    .rsp_ready_i (rsp_ready_i),
    .rsp_o       (rsp_o),
    .fifo_level_o(rsp_fifo_level),
    .free_o      (rsp_free)
  );

  // ==========================================================================
  // Monitor
  // ==========================================================================
  sau_dispatch_monitor #(
    .Cfg(Cfg)
  ) u_monitor (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .time_i        (time_i),
    .time_q_i      (time_q),
    .mon_i         (mon),
    .event_pop_i   (event_pop),
    .lost_clear_i  (lost_clear),
    .irq_clear_i   (irq_clear),
    .fault_clear_i (fault_clear),
    .fault_o       (fault),
    .event_head_o  (event_head),
    .event_level_o (event_level),
    .counter_o     (counter),
    .lost_o        (lost),
    .irq_status_o  (irq_status),
    .fault_status_o(fault_status)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  sau_dispatch_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .acc_enable_o  (acc_enable),
    .hsf_cycles_o  (hsf_cycles),
    .hsf_count_o   (hsf_count),
    .sym_count_o   (sym_count),
    .sym_start_o   (sym_start),
    .grace_o       (grace),
    .late_limit_o  (late_limit),
    .event_head_i  (event_head),
    .event_level_i (event_level),
    .counter_i     (counter),
    .lost_i        (lost),
    .irq_status_i  (irq_status),
    .fault_status_i(fault_status),
    .event_pop_o   (event_pop),
    .lost_clear_o  (lost_clear),
    .irq_clear_o   (irq_clear),
    .fault_clear_o (fault_clear),
    .level_i       (level),
    .live_i        (live_count),
    .irq_o         (irq_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  localparam int unsigned RspLatency = 5;

  default clocking @(posedge clk_i);
  endclocking

  // First cycle out of reset (cycle R)
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Response channel
  assert property (disable iff (!rst_ni) rsp_valid_o && !rsp_ready_i |=> rsp_valid_o)
  else $error("response withdrawn before it was taken");

  assert property (disable iff (!rst_ni) rsp_valid_o && !rsp_ready_i |=> $stable(rsp_o))
  else $error("response changed before it was taken");

  // Request channel
  assert property (!out_of_reset_q |-> !req_ready_o)
  else $error("request channel ready in reset or in the first cycle after it");

  // Offers
  for (genvar a = 0; a < NumAcc; a++) begin : g_offer_check
    assert property (disable iff (!rst_ni)
        acc_start_valid_o[a] && !acc_start_ready_i[a] |=> acc_start_valid_o[a] || acc_reset[a])
    else $error("offer to accelerator %0d withdrawn outside its reset", a);

    assert property (disable iff (!rst_ni)
        acc_start_valid_o[a] && !acc_start_ready_i[a] |=> acc_reset[a] || $stable(acc_start_o[a]))
    else $error("offer to accelerator %0d changed before it was taken", a);

    assert property (disable iff (!rst_ni) acc_reset[a] |-> !acc_start_valid_o[a])
    else $error("offer to accelerator %0d while it is in reset", a);
  end

  // Every response comes at least five cycles after its transfer. Requests
  // are answered in order, at most once each, so the responses taken can
  // never outnumber the requests transferred five or more cycles before.
  logic [RspLatency-1:0] transfer_q;
  int unsigned           matured_q;
  int unsigned           answered_q;
  logic                  answer;

  assign answer = rsp_valid_o && rsp_ready_i && rsp_o.kind == RSP_REQ;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfer_q <= '0;
      matured_q  <= 0;
      answered_q <= 0;
    end else begin
      transfer_q <= {transfer_q[RspLatency-2:0], req_valid_i && req_ready_o};
      matured_q  <= matured_q + 32'(transfer_q[RspLatency-2]);
      answered_q <= answered_q + 32'(answer);
    end
  end

  assert property (disable iff (!rst_ni) answer |-> answered_q < matured_q)
  else $error("response less than %0d cycles after its transfer", RspLatency);
  // verilog_format: on
`endif

endmodule
