// ============================================================================
// dispatch_formal.sv
// Formal harness of the dispatcher launch units
// ============================================================================
module sau_dispatch_formal
  import sau_dispatch_pkg::*;
#(
    parameter sau_dispatch_cfg_t Cfg   = DispatchFormalCfg,
    // Launch units instantiated, from accelerator 0 up
    parameter int unsigned       Lanes = Cfg.num_acc,

    localparam int unsigned NumAcc = Cfg.num_acc,
    localparam int unsigned NumSrc = Cfg.num_src,
    localparam int unsigned Jobs   = Cfg.jobs_per_acc
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumSrc-1:0] src_rst_ni,
    input logic [NumAcc-1:0] acc_rst_ni,

    // Time base: low key bits of T(c - 1), and the fault detected in c
    input logic [KeyW-1:0] time_key_i,
    input logic            fault_i,

    // Requests, per accelerator: the probe of cycle t + 3 and its outcome
    input logic [NumAcc-1:0]            probe_valid_i,
    input logic [NumAcc-1:0]            probe_cancel_i,
    input logic [NumAcc-1:0][ KeyW-1:0] probe_key_i,
    input logic [NumAcc-1:0][SlotW-1:0] probe_slot_i,
    input logic [NumAcc-1:0]            accept_i,
    input logic [NumAcc-1:0][SlotW-1:0] grant_slot_i,
    input logic [NumAcc-1:0][ GenW-1:0] grant_gen_i,
    input logic [NumAcc-1:0][ SrcW-1:0] source_i,
    input logic [NumAcc-1:0]            drop_late_i,
    input logic [NumAcc-1:0][WordW-1:0] word_i,
    input logic [NumAcc-1:0][ Jobs-1:0] release_i,

    // Registers
    input logic [NumAcc-1:0][LimitW-1:0] grace_i,
    input logic [NumAcc-1:0][LimitW-1:0] late_limit_i,

    // Accelerators
    input logic               [NumAcc-1:0] acc_start_ready_i,
    input logic               [NumAcc-1:0] acc_done_valid_i,
    input sau_dispatch_done_t [NumAcc-1:0] acc_done_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam logic [KeyW-1:0] MinLead = KeyW'(Cfg.min_lead);
  localparam int unsigned IndexW = (Jobs > 1) ? $clog2(Jobs) : 1;

  // ==========================================================================
  // Block reset
  // ==========================================================================
  logic       started = 1'b0;
  logic [1:0] age = '0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    if (rst_ni && (age != 2'd3)) begin
      age <= age + 2'd1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // ==========================================================================
  // Time and reset registers
  // ==========================================================================
  // As in the top. The key moves forward by less than 2^30 in every cycle
  // without a fault. The first pair compared after the reset is T(R) and
  // T(R + 1), so the steps into R and R + 1 are free.
  logic [NumSrc-1:0] src_rst_q;
  logic [NumAcc-1:0] acc_rst_q;
  logic [  KeyW-1:0] time_key_q;
  logic [  KeyW-1:0] step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_rst_q  <= '0;
      acc_rst_q  <= '0;
      time_key_q <= '0;
    end else begin
      src_rst_q  <= src_rst_ni;
      acc_rst_q  <= acc_rst_ni;
      time_key_q <= time_key_i;
    end
  end

  assign step = time_key_i - time_key_q;

  always_comb begin
    if (rst_ni && (age >= 2'd2) && !fault_i) begin
      assume (!step[WindowBit]);
    end
  end

  // ==========================================================================
  // Launch units
  // ==========================================================================
  for (genvar a = 0; a < Lanes; a++) begin : g_lane
    localparam logic [AccW-1:0] AccId = AccW'(a);

    // Ingress in t + 3: lead check, allocation and handle check
    logic                  [Jobs-1:0] alloc_q;
    logic                  [Jobs-1:0] message_q;
    logic                  [GenW-1:0] gen_q         [Jobs];
    logic                  [SrcW-1:0] src_q         [Jobs];
    logic                             probe_valid;
    logic                             lead_ok;
    logic                             slot_free;
    logic                             allocate;
    logic                             cancel_ok;
    logic                  [Jobs-1:0] grant;
    logic                  [Jobs-1:0] probe_hit;

    sau_dispatch_probe_t              probe;
    sau_dispatch_exec_t               exec_q;
    sau_dispatch_word_wr_t            word_wr;

    logic                             exec_removed;
    logic                  [Jobs-1:0] kill_free;
    sau_dispatch_end_one_t            end_done;
    sau_dispatch_end_one_t            end_drop;
    logic                  [Jobs-1:0] end_reset;
    logic                  [Jobs-1:0] end_fault;
    logic                  [Jobs-1:0] ended_message;
    logic                  [Jobs-1:0] removed;

    always_comb begin
      logic [KeyW-1:0] lead;

      // Requests are taken from R + 1, so no probe comes before R + 4. Probes
      // from R + 1 here cover those and more.
      probe_valid = probe_valid_i[a] && (age != 2'd0);

      lead    = probe_key_i[a] - time_key_i;
      lead_ok = !lead[WindowBit] && (lead >= MinLead);

      for (int unsigned s = 0; s < Jobs; s++) begin
        grant[s]     = grant_slot_i[a] == SlotW'(s);
        probe_hit[s] = probe_slot_i[a] == SlotW'(s);
      end

      slot_free = (32'(grant_slot_i[a]) < Jobs) && ((grant & alloc_q) == '0);
      allocate = probe_valid && !probe_cancel_i[a] && accept_i[a] && lead_ok && slot_free;
      cancel_ok = probe_valid && probe_cancel_i[a] && accept_i[a] && ((probe_hit & alloc_q) != '0);

      probe.valid = probe_valid;
      probe.cancel = probe_cancel_i[a];
      probe.acc = AccId;
      probe.key = probe_key_i[a];
      probe.slot = probe_slot_i[a];

      word_wr.valid = probe_valid && !probe_cancel_i[a] && slot_free;
      word_wr.acc = AccId;
      word_wr.slot = grant_slot_i[a];
      word_wr.word = word_i[a];
    end

    // Execute in t + 4
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        exec_q <= '0;
      end else begin
        exec_q.valid     <= allocate || cancel_ok;
        exec_q.cancel    <= probe_cancel_i[a];
        exec_q.acc       <= AccId;
        exec_q.key       <= probe_key_i[a];
        exec_q.slot      <= probe_cancel_i[a] ? probe_slot_i[a] : grant_slot_i[a];
        exec_q.source    <= source_i[a];
        exec_q.drop_late <= drop_late_i[a];
      end
    end

    // Slot pool. A slot is freed at the end of a silent end, and at any
    // cycle after its message end, which stands for the message being taken
    // or discarded.
    assign ended_message = {Jobs{end_done.one_valid}} & (Jobs'(1) << IndexW'(end_done.one_slot))
        | {Jobs{end_drop.one_valid}} & (Jobs'(1) << IndexW'(end_drop.one_slot))
        | end_reset | end_fault;

    assign removed = kill_free
        | ({Jobs{exec_removed}} & (Jobs'(1) << IndexW'(exec_q.slot)))
        | (message_q & release_i[a]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_q   <= '0;
        message_q <= '0;
        for (int unsigned s = 0; s < Jobs; s++) begin
          gen_q[s] <= '0;
          src_q[s] <= '0;
        end
      end else begin
        alloc_q   <= (alloc_q & ~removed) | ({Jobs{allocate}} & grant);
        message_q <= (message_q | ended_message) & ~(message_q & release_i[a]);
        for (int unsigned s = 0; s < Jobs; s++) begin
          if (allocate && grant[s]) begin
            gen_q[s] <= grant_gen_i[a];
            src_q[s] <= source_i[a];
          end
        end
      end
    end

    sau_dispatch_launch #(
        .Cfg     (Cfg),
        .AccIndex(a)
    ) u_launch (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .time_key_i       (time_key_i),
        .fault_i          (fault_i),
        .src_reset_i      (~src_rst_q),
        .acc_reset_i      (~acc_rst_q[a]),
        .grace_i          (grace_i[a]),
        .late_limit_i     (late_limit_i[a]),
        .probe_i          (probe),
        .exec_i           (exec_q),
        .word_wr_i        (word_wr),
        .slot_gen_i       (gen_q),
        .slot_src_i       (src_q),
        .exec_removed_o   (exec_removed),
        .free_o           (kill_free),
        .level_o          (),
        .acc_start_valid_o(),
        .acc_start_ready_i(acc_start_ready_i[a]),
        .acc_start_o      (),
        .acc_done_valid_i (acc_done_valid_i[a]),
        .acc_done_i       (acc_done_i[a]),
        .end_done_o       (end_done),
        .end_drop_o       (end_drop),
        .end_reset_o      (end_reset),
        .end_fault_o      (end_fault),
        .slot_late_o      (),
        .mon_o            ()
    );

`ifdef DISPATCH_INVARIANTS
    // Slot pool invariant. The live jobs are read from the checker through
    // its binding, since the pool alone cannot tell a queued slot from one
    // whose end is not yet reported.
    logic [Jobs-1:0] live;
    logic [Jobs-1:0] exec_hit;
    logic            pool_quiet;
    logic            pool_holds;
    logic            pool_fresh;

    assign live = u_launch.u_dispatch_props.live;

    for (genvar s = 0; s < Jobs; s++) begin : g_exec_hit
      assign exec_hit[s] = exec_q.slot == SlotW'(s);
    end

    assign pool_quiet = (age >= 2'd2) || ((live == '0) && !exec_q.valid && (alloc_q == '0));
    assign pool_holds = (((live | message_q | ended_message) & ~alloc_q) == '0)
        && ((live & (message_q | ended_message)) == '0)
        && ((message_q & ended_message) == '0);
    assign pool_fresh = !exec_q.valid || exec_q.cancel || ((32'(exec_q.slot) < Jobs)
        && ((exec_hit & alloc_q) != '0)
        && ((exec_hit & (live | message_q | ended_message)) == '0));

    always_comb begin
      if (rst_ni) begin
        pool_a : assert (pool_quiet && pool_holds && pool_fresh);
      end
    end
`endif

  end

endmodule
