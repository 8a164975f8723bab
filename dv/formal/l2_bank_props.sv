// ============================================================================
// l2_bank_props.sv
// Line, answer, order and re-admission properties of one bank
// ============================================================================
module sau_l2_bank_props
  import sau_l2_pkg::*;
#(
    parameter sau_l2_cfg_t Cfg          = L2FormalCfg,
    parameter int unsigned Bank         = 0,
    // Low reset epoch bits that tell requests apart
    parameter int unsigned EpochBits    = ResetEpochW,
    // Memory answers and invalidation steps counted as prompt, in cycles
    parameter int unsigned FillBound    = 8,
    parameter int unsigned InvBound     = 2,
    // Longest wait of a park entry while the trackers drain
    parameter int unsigned ReadmitBound = 8 * Cfg.park_entries + 4 * FillBound + 4 * InvBound,

    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned Trackers = Cfg.trackers,
    localparam int unsigned Entries  = Cfg.park_entries
) (
    input logic clk_i,
    input logic rst_ni,

    // Only some fields of the bank's transfers are checked.
    /* verilator lint_off UNUSEDSIGNAL */

    // Bank ports
    input logic                             new_valid_i,
    input sau_l2_breq_t                     new_req_i,
    input logic                             new_accept_i,
    input sau_l2_bout_t                     bout_i,
    input sau_l2_done_t                     done_i,
    input sau_l2_inv_t       [NumPorts-1:0] inv_i,
    input logic              [NumPorts-1:0] inv_grant_i,
    input sau_l2_inv_ack_t   [NumPorts-1:0] inv_ack_i,
    input sau_l2_fill_req_t                 fill_req_i,
    input logic                             fill_req_ready_i,
    input sau_l2_fill_beat_t                fill_beat_i,
    input sau_l2_wb_t                       wb_i,
    input sau_l2_wb_done_t                  wb_done_i,
    input logic                             walk_ready_i,

    // Signals between the tag pipeline, the trackers and the data path
    input sau_l2_trk_view_t   [Trackers-1:0] trk_view_i,
    input sau_l2_entry_view_t [ Entries-1:0] entry_view_i,
    input sau_l2_fill_offer_t                fill_offer_i,
    input logic                              fill_take_i,
    input sau_l2_readmit_t                   readmit_i,
    input logic                              readmit_take_i,
    input sau_l2_dreq_t                      dreq_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Sizes and keys
  // ==========================================================================
  // A request is known by its port, the low bits of its reset epoch and its
  // tag. A port reuses none of these while the request is in the bank.
  localparam int unsigned TagBits = Cfg.tag_bits;
  localparam int unsigned LocalW = EpochBits + TagBits;
  localparam int unsigned Local = 1 << LocalW;
  localparam int unsigned Keys = NumPorts * Local;
  localparam int unsigned KeyW = $clog2(Keys);
  localparam int unsigned AgeW = 8;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [LocalW-1:0] local_t;

  function automatic key_t key_of(logic [PortW-1:0] port, logic [ResetEpochW-1:0] epoch,
                                  logic [L2TagW-1:0] tag);
    local_t local_key;
    local_key = local_t'({epoch[EpochBits-1:0], tag[TagBits-1:0]});
    return key_t'(32'(port) * Local + 32'(local_key));
  endfunction

  function automatic local_t local_of(logic [ResetEpochW-1:0] epoch, logic [L2TagW-1:0] tag);
    return local_t'({epoch[EpochBits-1:0], tag[TagBits-1:0]});
  endfunction

  function automatic logic [AgeW-1:0] step(logic [AgeW-1:0] age);
    return (age == '1) ? age : age + AgeW'(1);
  endfunction

  // ==========================================================================
  // Observed events
  // ==========================================================================
  logic                 admit;
  logic                 finish;
  key_t                 admit_key;
  key_t                 finish_key;
  key_t                 perform_key;
  logic [LineAddrW-1:0] admit_line;
  logic                 store_perform;
  logic                 store_answer;

  assign admit = new_valid_i && new_accept_i;
  assign finish = done_i.valid;
  assign admit_key = key_of(new_req_i.port, new_req_i.reset_epoch, new_req_i.tag);
  assign finish_key = key_of(bout_i.port, bout_i.reset_epoch, bout_i.tag);
  assign perform_key = key_of(dreq_i.port, dreq_i.reset_epoch, dreq_i.tag);
  assign admit_line = new_req_i.addr[L2AddrW-1:LineOffW];
  assign store_perform = dreq_i.valid && dreq_i.perform && l2_is_store(dreq_i.op);
  assign store_answer  = bout_i.valid && (bout_i.status == L2_ST_OK) &&
                         ((bout_i.kind == L2_RSP_ACK) || (bout_i.kind == L2_RSP_ATOMIC));

  // ==========================================================================
  // Requests in the bank
  // ==========================================================================
  logic [ Keys-1:0]                flight_q;
  logic [ Keys-1:0][LineAddrW-1:0] line_q;
  logic [ Keys-1:0]                store_q;
  logic [ Keys-1:0]                drain_q;
  logic [ Keys-1:0]                error_q;
  logic [ Keys-1:0][    Local-1:0] before_q;

  // Same-port requests of the line still in flight when a request arrives
  logic [Local-1:0]                ahead;

  always_comb begin
    ahead = '0;
    for (int unsigned index = 0; index < Local; index++) begin
      key_t other;
      other = key_t'(32'(new_req_i.port) * Local + index);
      ahead[index] = flight_q[other] && !error_q[other] && (line_q[other] == admit_line) &&
                     !(finish && (finish_key == other));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      for (int unsigned key = 0; key < Keys; key++) begin
        before_q[key] <= '0;
      end
    end else begin
      if (finish) begin
        flight_q[finish_key] <= 1'b0;
        for (int unsigned index = 0; index < Local; index++) begin
          before_q[key_t'(32'(bout_i.port)*Local+index)][local_of(bout_i.reset_epoch, bout_i.tag)]
              <= 1'b0;
        end
      end
      if (admit) begin
        flight_q[admit_key] <= 1'b1;
        before_q[admit_key] <= (new_req_i.status == L2_ST_OK) ? ahead : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit) begin
      line_q[admit_key]  <= admit_line;
      store_q[admit_key] <= l2_is_store(new_req_i.op);
      drain_q[admit_key] <= new_req_i.drain_epoch;
      error_q[admit_key] <= new_req_i.status != L2_ST_OK;
    end
  end

  // ==========================================================================
  // Invalidations sent and not yet gone
  // ==========================================================================
  logic [NumPorts-1:0][Trackers-1:0]                sent_q;
  logic [NumPorts-1:0][Trackers-1:0][LineAddrW-1:0] sent_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
          if (inv_grant_i[port] && (32'(inv_i[port].tracker) == tracker)) begin
            sent_q[port][tracker] <= 1'b1;
          end
          if (inv_ack_i[port].valid && (32'(inv_ack_i[port].tracker) == tracker)) begin
            sent_q[port][tracker] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (inv_grant_i[port]) begin
        sent_line_q[port][inv_i[port].tracker] <= inv_i[port].line;
      end
    end
  end

  // An invalidation of the line offered to a core or in its slot
  function automatic logic line_invalidating(logic [LineAddrW-1:0] line);
    logic result;
    result = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (inv_i[port].valid && (inv_i[port].line == line)) begin
        result = 1'b1;
      end
      for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
        if (sent_q[port][tracker] && (sent_line_q[port][tracker] == line)) begin
          result = 1'b1;
        end
      end
    end
    return result;
  endfunction

  function automatic logic line_tracked(logic [LineAddrW-1:0] line);
    logic result;
    result = 1'b0;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (trk_view_i[tracker].valid && (trk_view_i[tracker].line == line)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Promptness of the neighbours
  // ==========================================================================
  logic [    AgeW-1:0]           read_wait_q;
  logic [Trackers-1:0]           read_open_q;
  logic [Trackers-1:0][     1:0] read_beats_q;
  logic [Trackers-1:0][AgeW-1:0] read_age_q;
  logic [Trackers-1:0]           wb_open_q;
  logic [Trackers-1:0][AgeW-1:0] wb_age_q;
  logic [NumPorts-1:0][AgeW-1:0] offer_wait_q;
  logic [NumPorts-1:0][AgeW-1:0] slot_wait_q;
  logic                          late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q  <= '0;
      read_open_q  <= '0;
      read_beats_q <= '0;
      read_age_q   <= '0;
      wb_open_q    <= '0;
      wb_age_q     <= '0;
      offer_wait_q <= '0;
      slot_wait_q  <= '0;
    end else begin
      read_wait_q <= (fill_req_i.valid && !fill_req_ready_i) ? step(read_wait_q) : '0;
      for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
        read_age_q[tracker] <= step(read_age_q[tracker]);
        if (fill_beat_i.valid && (32'(fill_beat_i.tracker) == tracker)) begin
          read_beats_q[tracker] <= read_beats_q[tracker] + 2'd1;
          if (read_beats_q[tracker] == 2'd3) begin
            read_open_q[tracker] <= 1'b0;
          end
        end
        if (fill_req_i.valid && fill_req_ready_i && (32'(fill_req_i.tracker) == tracker)) begin
          read_open_q[tracker]  <= 1'b1;
          read_beats_q[tracker] <= '0;
          read_age_q[tracker]   <= '0;
        end
        wb_age_q[tracker] <= step(wb_age_q[tracker]);
        if (wb_done_i.valid && (32'(wb_done_i.tracker) == tracker)) begin
          wb_open_q[tracker] <= 1'b0;
        end
        if (wb_i.valid && (32'(wb_i.tracker) == tracker)) begin
          wb_open_q[tracker] <= 1'b1;
          wb_age_q[tracker]  <= '0;
        end
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        offer_wait_q[port] <= (inv_i[port].valid && !inv_grant_i[port]) ? step(
            offer_wait_q[port]
        ) : '0;
        slot_wait_q[port] <= ((sent_q[port] != '0) && !inv_ack_i[port].valid) ? step(
            slot_wait_q[port]
        ) : '0;
      end
    end
  end

  always_comb begin
    late = 32'(read_wait_q) >= FillBound;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if ((read_open_q[tracker] && (32'(read_age_q[tracker]) >= FillBound)) ||
          (wb_open_q[tracker] && (32'(wb_age_q[tracker]) >= FillBound))) begin
        late = 1'b1;
      end
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if ((32'(offer_wait_q[port]) >= InvBound) || (32'(slot_wait_q[port]) >= InvBound)) begin
        late = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Park entry waits
  // ==========================================================================
  // A wait counts the cycles since the entry parked or was last re-admitted
  // in which no new request or walker step was admitted and every neighbour
  // was prompt.
  logic [Entries-1:0][AgeW-1:0] park_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_wait_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (!entry_view_i[entry].valid || admit || walk_ready_i || late ||
            (readmit_take_i && (32'(readmit_i.entry) == entry))) begin
          park_wait_q[entry] <= '0;
        end else begin
          park_wait_q[entry] <= step(park_wait_q[entry]);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic lines_trackers;
  logic lines_perform;
  logic lines_answer;
  logic lines_fill;
  logic answers_paired;
  logic answers_fresh;
  logic answers_known;
  logic order_line;
  logic readmit_bound;

  always_comb begin
    lines_trackers = 1'b1;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      for (int unsigned other = tracker + 1; other < Trackers; other++) begin
        if (trk_view_i[tracker].valid && trk_view_i[other].valid &&
            (trk_view_i[tracker].line == trk_view_i[other].line)) begin
          lines_trackers = 1'b0;
        end
      end
    end
  end

  assign lines_perform = !store_perform || (flight_q[perform_key] && !line_tracked(
      line_q[perform_key]
  ) && !line_invalidating(
      line_q[perform_key]
  ));
  assign lines_answer = !store_answer || !line_invalidating(line_q[finish_key]);
  assign lines_fill = !fill_take_i || !line_invalidating(fill_offer_i.line);

  assign answers_paired = bout_i.valid == done_i.valid;
  assign answers_fresh = !admit || ((32'(new_req_i.port) < NumPorts) && !flight_q[admit_key]);
  assign answers_known = !finish || ((32'(bout_i.port) < NumPorts) && flight_q[finish_key] &&
                         (done_i.port == bout_i.port) &&
                         (done_i.reset_epoch == bout_i.reset_epoch) &&
                         (done_i.store == store_q[finish_key]) &&
                         (done_i.drain_epoch == drain_q[finish_key]));

  assign order_line = !finish || error_q[finish_key] || (before_q[finish_key] == '0);

  always_comb begin
    readmit_bound = 1'b1;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (32'(park_wait_q[entry]) >= ReadmitBound) begin
        readmit_bound = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // ==========================================================================
  // Proof form
  // ==========================================================================
`ifdef L2_PROVE_LINES
  always_comb begin
    if (rst_ni) begin
      lines_trackers_a : assert (lines_trackers);
      lines_perform_a : assert (lines_perform);
      lines_answer_a : assert (lines_answer);
      lines_fill_a : assert (lines_fill);
    end
  end
`endif

`ifdef L2_PROVE_ANSWERS
  always_comb begin
    if (rst_ni) begin
      answers_paired_a : assert (answers_paired);
      answers_fresh_a : assert (answers_fresh);
      answers_known_a : assert (answers_known);
    end
  end
`endif

`ifdef L2_PROVE_ORDER
  always_comb begin
    if (rst_ni) begin
      order_line_a : assert (order_line);
    end
  end
`endif

`ifdef L2_PROVE_READMIT
  always_comb begin
    if (rst_ni) begin
      readmit_bound_a : assert (readmit_bound);
    end
  end
`endif

`ifdef L2_COVER
  // Fill, eviction and write-back in one trace
  logic filled_q;
  logic evicted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q  <= 1'b0;
      evicted_q <= 1'b0;
    end else begin
      filled_q  <= filled_q || fill_take_i;
      evicted_q <= evicted_q || (filled_q && wb_i.valid);
    end
  end

  fill_c :
  cover property (@(posedge clk_i) rst_ni && fill_take_i);
  evict_c :
  cover property (@(posedge clk_i) rst_ni && filled_q && wb_i.valid);
  written_back_c :
  cover property (@(posedge clk_i) rst_ni && evicted_q && wb_done_i.valid);
  invalidate_c :
  cover property (@(posedge clk_i) rst_ni && (inv_grant_i != '0));
  readmit_c :
  cover property (@(posedge clk_i) rst_ni && readmit_take_i && store_perform);
  order_c :
  cover property (@(posedge clk_i) rst_ni && finish && !error_q[finish_key] &&
                                   (before_q[finish_key] == '0) && admit && (ahead != '0));
  readmit_wait_c :
  cover property (@(posedge clk_i) rst_ni && ((park_wait_q[0] >= AgeW'(20)) ||
                                              (park_wait_q[1] >= AgeW'(20))));
  bus_error_c :
  cover property (@(posedge clk_i) rst_ni && bout_i.valid && (bout_i.status == L2_ST_BUS_ERR));
`endif

`else
  // ==========================================================================
  // Simulation form
  // ==========================================================================
  lines_trackers_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lines_trackers)
  else $error("bank %0d: two trackers hold one line", Bank);

  lines_perform_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_perform |-> lines_perform)
  else
    $error(
        "bank %0d: store of port %0d tag %0d performed on a held or invalidating line",
        Bank,
        dreq_i.port,
        dreq_i.tag
    );

  lines_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_answer |-> lines_answer)
  else
    $error(
        "bank %0d: store of port %0d tag %0d answered while its line is invalidated",
        Bank,
        bout_i.port,
        bout_i.tag
    );

  lines_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_take_i |-> lines_fill)
  else
    $error("bank %0d: fill of line %0h admitted while it is invalidated", Bank, fill_offer_i.line);

  answers_paired_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answers_paired)
  else $error("bank %0d: response and end in different cycles", Bank);

  answers_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> answers_fresh)
  else
    $error(
        "bank %0d: port %0d tag %0d admitted while in the bank", Bank, new_req_i.port, new_req_i.tag
    );

  answers_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> answers_known)
  else
    $error(
        "bank %0d: end of port %0d tag %0d not admitted, or its fields changed",
        Bank,
        bout_i.port,
        bout_i.tag
    );

  order_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> order_line)
  else
    $error(
        "bank %0d: port %0d tag %0d answered ahead of an older request of its line",
        Bank,
        bout_i.port,
        bout_i.tag
    );

  readmit_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) readmit_bound)
  else $error("bank %0d: park entry waited %0d cycles", Bank, ReadmitBound);
`endif

endmodule
