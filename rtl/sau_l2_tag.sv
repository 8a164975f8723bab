// ============================================================================
// sau_l2_tag.sv
// L2 bank tag pipeline: arbitration, lookup and decision
// ============================================================================
module sau_l2_tag
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg  = L2FullCfg,
  parameter int unsigned Bank = 0,

  localparam int unsigned Trackers = Cfg.trackers,
  localparam int unsigned Entries  = Cfg.park_entries
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // New requests
  input  logic           new_valid_i,
  input  sau_l2_breq_t   new_req_i,
  output logic           new_accept_o,
  output sau_l2_hazard_t hazard_o,
  output sau_l2_hazard_t hazard_next_o,

  // Maintenance walker
  input  sau_l2_walk_t        walk_i,
  output logic                walk_ready_o,
  output sau_l2_walk_result_t walk_result_o,

  // Trackers and park buffer
  input  sau_l2_trk_view_t   [Trackers-1:0]              trk_view_i,
  input  sau_l2_entry_view_t [ Entries-1:0]              entry_view_i,
  input  logic               [ Entries-1:0][Entries-1:0] entry_older_i,
  input  sau_l2_fill_offer_t                             fill_offer_i,
  input  sau_l2_readmit_t                                readmit_i,
  input  logic                                           wb_free_i,
  output logic                                           fill_take_o,
  output logic                                           readmit_take_o,
  output sau_l2_decide_t                                 decide_o,

  // Data path and counters
  output sau_l2_dreq_t   dreq_o,
  output sau_l2_events_t events_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumCores = Cfg.num_cores;
  localparam int unsigned Ways     = Cfg.ways;
  localparam int unsigned Sets     = Cfg.sets_per_bank;
  localparam int unsigned BankBits = l2_bank_bits(Cfg.num_banks);
  localparam int unsigned SetBits  = l2_set_bits(Sets);
  localparam int unsigned SetAddrW = (SetBits > 0) ? SetBits : 1;
  localparam int unsigned TagW     = LineAddrW - BankBits - SetBits;
  localparam int unsigned TreeBits = (Ways > 1) ? Ways - 1 : 1;
  localparam int unsigned WayBits  = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned FileWays = (Ways < 4) ? Ways : 4;
  localparam int unsigned Files    = Ways / FileWays;
  localparam int unsigned FileW    = FileWays * SharerW;
  localparam int unsigned FreeW    = $clog2(Entries + 1);

  if ((Ways < 2) || (Ways > MaxWays) || ((Ways & (Ways - 1)) != 0) || (TreeBits > LruW)) begin : g_bad_ways
    $error("sau_l2_tag: ways must be a power of two from 2 to 8");
  end

  if ((Trackers < 2) || (Trackers > MaxTrackers) || (Entries > MaxEntries)) begin : g_bad_trackers
    $error("sau_l2_tag: 2 to 8 trackers and up to 8 park entries");
  end

  if ((NumCores > SharerW) || (TagW > TagFieldW)) begin : g_bad_fields
    $error("sau_l2_tag: cores or tag bits exceed their fields");
  end

  // ==========================================================================
  // Types and helpers
  // ==========================================================================
  typedef enum logic [1:0] {
    SRC_NEW     = 2'h0,
    SRC_READMIT = 2'h1,
    SRC_FILL    = 2'h2,
    SRC_WALK    = 2'h3
  } source_e;

  typedef struct packed {
    source_e              source;
    sau_l2_breq_t         req;
    logic [EntryW-1:0]    entry;
    logic                 bus_error;
    logic [TrackerW-1:0]  tracker;
    logic [L2WayW-1:0]    way;
    sau_l2_maint_e        walk_kind;
    logic [LineAddrW-1:0] line;
    logic [L2SetW-1:0]    set;
  } stage_t;

  typedef logic [Ways-1:0][TagW-1:0] tag_row_t;
  typedef logic [Ways-1:0][SharerW-1:0] sharer_row_t;

  function automatic logic [L2SetW-1:0] line_set(logic [LineAddrW-1:0] line);
    logic [L2SetW-1:0] set;

    set = '0;
    if (SetBits > 0) begin
      set[SetAddrW-1:0] = SetAddrW'(line >> BankBits);
    end
    return set;
  endfunction

  function automatic logic [TagW-1:0] line_tag(logic [LineAddrW-1:0] line);
    return TagW'(line >> (BankBits + SetBits));
  endfunction

  function automatic logic [LineAddrW-1:0] make_line(logic [TagW-1:0] tag, logic [L2SetW-1:0] set);
    logic [LineAddrW-1:0] line;

    line = LineAddrW'(tag) << (BankBits + SetBits);
    line = line | (LineAddrW'(set[SetAddrW-1:0] & SetAddrW'(Sets - 1)) << BankBits);
    line = line | LineAddrW'(Bank);
    return line;
  endfunction

  function automatic logic [Ways-1:0] way_bit(logic [L2WayW-1:0] way);
    return Ways'(1) << way;
  endfunction

  // Written as a one-hot pick and an OR of indexes, so that synthesis does
  // not build a chain of muxes
  function automatic logic [L2WayW-1:0] lowest_way(logic [Ways-1:0] ways);
    logic [L2WayW-1:0] way;

    way = '0;
    for (int unsigned index = 0; index < Ways; index++) begin
      if (ways[index] && ((ways & ((Ways'(1) << index) - Ways'(1))) == '0)) begin
        way |= L2WayW'(index);
      end
    end
    return way;
  endfunction

  // Tree pseudo-LRU, nodes numbered from 1 with children 2n and 2n + 1. A
  // node bit of 1 points at the upper half, and a touch points every node on
  // the way's path away from it.
  function automatic logic [L2WayW-1:0] tree_victim(logic [TreeBits-1:0] tree);
    int unsigned node;

    node = 1;
    for (int unsigned level = 0; level < WayBits; level++) begin
      node = 2 * node + int'(tree[node-1]);
    end
    return L2WayW'(node - Ways);
  endfunction

  function automatic logic [TreeBits-1:0] tree_touch(logic [TreeBits-1:0] tree,
                                                     logic [L2WayW-1:0] way);
    int unsigned node;

    node = Ways + int'(way);
    for (int unsigned level = 0; level < WayBits; level++) begin
      tree[node/2-1] = (node % 2) == 0;
      node           = node / 2;
    end
    return tree;
  endfunction

  function automatic logic [SharerW-1:0] core_bit(logic [PortW-1:0] port);
    return (32'(port) < NumCores) ? (SharerW'(1) << port) : '0;
  endfunction

  // Fills, and stores without error, write their macro pair
  function automatic logic may_write(source_e source, sau_l2_status_e status, logic bus_error,
                                     sau_l2_op_e op);
    return (source == SRC_FILL) ||
           (((source == SRC_NEW) || (source == SRC_READMIT)) &&
            (status == L2_ST_OK) && !bus_error && l2_is_store(op));
  endfunction

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  logic                       s1_valid_q;
  logic                       s2_valid_q;
  logic                       s3_valid_q;
  stage_t                     s1_q;
  stage_t                     s2_q;
  stage_t                     s3_q;

  // Compare-stage results, held for the decision
  tag_row_t                   s3_tags_q;
  logic        [    Ways-1:0] s3_tag_match_q;
  sharer_row_t                s3_sharers_q;
  logic        [    Ways-1:0] s3_ways_valid_q;
  logic        [    Ways-1:0] s3_dirty_q;
  logic        [TreeBits-1:0] s3_tree_q;
  logic        [  L2WayW-1:0] s3_tree_way_q;
  logic        [Trackers-1:0] s3_trk_line_q;
  logic        [Trackers-1:0] s3_trk_set_q;
  logic        [ Entries-1:0] s3_entry_line_q;
  logic                       s3_same_set_q;

  // Copies of the same-set flag, one per group of forwarded state. Each
  // selects a wide mux at the start of the decision, where one shared flop
  // needed a buffer tree. Synthesis must not join them.
  (* keep *) logic                s3_same_set_valid_q;
  (* keep *) logic                s3_same_set_dirty_q;
  (* keep *) logic                s3_same_set_tree_q;
  (* keep *) logic [    Ways-1:0] s3_same_set_sharers_q;

  // The decision of the cycle before, for the requests behind it
  typedef struct packed {
    logic [L2SetW-1:0]    set;
    logic [Ways-1:0]      valid_ways;
    logic [Ways-1:0]      dirty_ways;
    logic [TreeBits-1:0]  tree;
    sharer_row_t          sharers;
    logic [EntryW-1:0]    park_entry;
    logic [LineAddrW-1:0] line;
    logic                 wrote;
    logic [L2WayW-1:0]    wrote_way;
  } decided_t;

  logic                                          decided_valid_q;

  // Copy of the decision's set state for the write into the state flops,
  // which fan out to every set. Synthesis must not join it with the
  // decision register, whose readers are on the decision's own path.
  typedef struct packed {
    logic                valid;
    logic [L2SetW-1:0]   set;
    logic [Ways-1:0]     valid_ways;
    logic [Ways-1:0]     dirty_ways;
    logic [TreeBits-1:0] tree;
  } state_write_t;

  (* keep *) state_write_t                       state_write_q;
  sau_l2_trk_take_t [         1:0]               decided_take_q;
  logic                                          decided_parked_q;
  decided_t                                      decided_q;
  sau_l2_events_t                                events_q;
  logic             [ SharerW-1:0]               invalidated_q;

  // ==========================================================================
  // State arrays
  // ==========================================================================
  logic             [    Sets-1:0][    Ways-1:0] valid_q;
  logic             [    Sets-1:0][    Ways-1:0] dirty_q;
  logic             [    Sets-1:0][TreeBits-1:0] tree_q;
  tag_row_t         [Trackers-1:0]               fill_rows_q;

  // ==========================================================================
  // Stage 0: arbitration
  // ==========================================================================
  sau_l2_hazard_t                                hazard;
  logic                                          walk_held;
  logic                                          walk_take;
  logic                                          new_take;
  logic             [   FreeW-1:0]               free_entries;
  logic             [         1:0]               new_in_flight;
  logic                                          credit;
  logic                                          s0_valid;
  stage_t                                        s0;

  assign walk_held = hazard.valid && (walk_i.set[0] == hazard.pair);

  assign fill_take_o    = fill_offer_i.valid;
  assign readmit_take_o = !fill_take_o && readmit_i.valid;
  assign walk_take      = !fill_take_o && !readmit_take_o && walk_i.valid && !walk_held;
  assign walk_ready_o   = walk_take;

  // Park credit
  always_comb begin
    free_entries = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_entries += FreeW'(!entry_view_i[entry].valid);
    end
    new_in_flight = 2'(s1_valid_q && (s1_q.source == SRC_NEW)) +
                    2'(s2_valid_q && (s2_q.source == SRC_NEW)) +
                    2'(s3_valid_q && (s3_q.source == SRC_NEW));
  end

  assign credit       = free_entries > FreeW'(new_in_flight);
  assign new_accept_o = !fill_take_o && !readmit_take_o && !walk_take && credit;
  assign new_take     = new_accept_o && new_valid_i;

  always_comb begin
    s0       = '0;
    s0_valid = 1'b1;
    if (fill_take_o) begin
      s0.source  = SRC_FILL;
      s0.tracker = fill_offer_i.tracker;
      s0.way     = fill_offer_i.way;
      s0.line    = fill_offer_i.line;
    end else if (readmit_take_o) begin
      s0.source    = SRC_READMIT;
      s0.req       = readmit_i.req;
      s0.entry     = readmit_i.entry;
      s0.bus_error = readmit_i.bus_error;
      s0.line      = readmit_i.req.addr[L2AddrW-1:LineOffW];
    end else if (walk_take) begin
      s0.source    = SRC_WALK;
      s0.way       = walk_i.way;
      s0.walk_kind = walk_i.kind;
      s0.set       = walk_i.set;
    end else begin
      s0_valid  = new_take;
      s0.source = SRC_NEW;
      s0.req    = new_req_i;
      s0.line   = new_req_i.addr[L2AddrW-1:LineOffW];
    end
    if (s0.source != SRC_WALK) begin
      s0.set = line_set(s0.line);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  // ==========================================================================
  // Stage 1: tag read, or the fill's tag write
  // ==========================================================================
  logic                      tag_write;
  logic [          TagW-1:0] tag_write_tag;
  logic [Ways*TagFieldW-1:0] tag_wr_data;
  logic [Ways*TagFieldW-1:0] tag_rd_data;
  logic [   Files*FileW-1:0] sharer_rd_data;
  logic [   Files*FileW-1:0] sharer_wr_data;
  logic                      sharer_write;
  logic [        L2SetW-1:0] sharer_wr_set;

  assign tag_write     = s1_valid_q && (s1_q.source == SRC_FILL);
  assign tag_write_tag = line_tag(s1_q.line);

  always_comb begin
    tag_wr_data = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      tag_wr_data[way*TagFieldW+:TagW] = fill_rows_q[s1_q.tracker][way];
    end
    tag_wr_data[s1_q.way*TagFieldW+:TagW] = tag_write_tag;
  end

  sau_ram_1rw #(
    .Depth(Sets),
    .Width(Ways * TagFieldW)
  ) u_tag_ram (
    .clk_i    (clk_i),
    .en_i     (s1_valid_q),
    .we_i     (tag_write),
    .addr_i   (s1_q.set[SetAddrW-1:0]),
    .wr_data_i(tag_wr_data),
    .rd_data_o(tag_rd_data)
  );

  for (genvar file = 0; file < Files; file++) begin : g_sharer_file
    sau_ram_1r1w #(
      .Depth(Sets),
      .Width(FileW)
    ) u_sharer_ram (
      .clk_i    (clk_i),
      .rd_en_i  (s1_valid_q),
      .rd_addr_i(s1_q.set[SetAddrW-1:0]),
      .rd_data_o(sharer_rd_data[file*FileW+:FileW]),
      .wr_en_i  (sharer_write),
      .wr_addr_i(sharer_wr_set[SetAddrW-1:0]),
      .wr_data_i(sharer_wr_data[file*FileW+:FileW])
    );
  end

  always_ff @(posedge clk_i) begin
    s2_q.source    <= s1_q.source;
    s2_q.req       <= s1_q.req;
    s2_q.entry     <= s1_q.entry;
    s2_q.bus_error <= s1_q.bus_error;
    s2_q.tracker   <= s1_q.tracker;
    s2_q.way       <= s1_q.way;
    s2_q.walk_kind <= s1_q.walk_kind;
    s2_q.line      <= s1_q.line;
    s2_q.set       <= s1_q.set;
  end

  always_ff @(posedge clk_i) begin
    s1_q.source    <= s0.source;
    s1_q.req       <= s0.req;
    s1_q.entry     <= s0.entry;
    s1_q.bus_error <= s0.bus_error;
    s1_q.tracker   <= s0.tracker;
    s1_q.way       <= s0.way;
    s1_q.walk_kind <= s0.walk_kind;
    s1_q.line      <= s0.line;
    s1_q.set       <= s0.set;
  end

  // ==========================================================================
  // Stage 2: compare
  // ==========================================================================
  tag_row_t                    s2_tags;
  logic        [     Ways-1:0] s2_tag_match;
  sharer_row_t                 s2_sharers;
  logic        [LineAddrW-1:0] s2_line;
  logic        [ Trackers-1:0] s2_trk_line;
  logic        [ Trackers-1:0] s2_trk_set;
  logic        [  Entries-1:0] s2_entry_line;
  logic                        s1_may_write;
  logic                        s2_may_write;

  // Tags as read, with the way that a younger fill writes in this cycle, so
  // that a miss hands its fill tracker the row as the macro will hold it
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      s2_tags[way] = tag_rd_data[way*TagFieldW+:TagW];
      if (tag_write && (s1_q.set == s2_q.set) && (32'(s1_q.way) == way)) begin
        s2_tags[way] = tag_write_tag;
      end
    end
  end

  assign s2_line = (s2_q.source == SRC_WALK) ? make_line(s2_tags[s2_q.way], s2_q.set) : s2_q.line;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      s2_tag_match[way] = s2_tags[way] == line_tag(s2_q.line);
    end
  end

  // Set state, with the decision of the cycle before. The register file
  // returned its sharers as old, and its valid, dirty and tree bits are
  // written only at the end of this cycle.
  logic                        s2_decided_set;
  logic        [     Ways-1:0] s2_ways_valid;
  logic        [     Ways-1:0] s2_dirty;
  logic        [ TreeBits-1:0] s2_tree;

  assign s2_decided_set = decided_valid_q && (decided_q.set == s2_q.set);

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      s2_sharers[way] = sharer_rd_data[way*SharerW+:SharerW];
    end
    s2_ways_valid = valid_q[s2_q.set[SetAddrW-1:0]];
    s2_dirty      = dirty_q[s2_q.set[SetAddrW-1:0]];
    s2_tree       = tree_q[s2_q.set[SetAddrW-1:0]];
    if (s2_decided_set) begin
      s2_sharers    = decided_q.sharers;
      s2_ways_valid = decided_q.valid_ways;
      s2_dirty      = decided_q.dirty_ways;
      s2_tree       = decided_q.tree;
    end
  end

  // Tracker and park entry matches
  always_comb begin
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      s2_trk_line[tracker] = trk_view_i[tracker].valid && (trk_view_i[tracker].line == s2_line);
      s2_trk_set[tracker]  = trk_view_i[tracker].valid && trk_view_i[tracker].excludes &&
                             (trk_view_i[tracker].set == s2_q.set);
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      s2_entry_line[entry] = entry_view_i[entry].valid && (entry_view_i[entry].line == s2_line);
    end
  end

  // Data hazard
  assign s2_may_write = s2_valid_q &&
                        may_write(s2_q.source, s2_q.req.status, s2_q.bus_error, s2_q.req.op);

  always_comb begin
    hazard       = '0;
    hazard.valid = s2_may_write;
    hazard.pair  = s2_q.set[0];
    hazard.line  = s2_q.line;
  end

  assign hazard_o = hazard;

  // The tag-read stage's hazard, which the compare stage carries next cycle
  assign s1_may_write = s1_valid_q &&
                        may_write(s1_q.source, s1_q.req.status, s1_q.bus_error, s1_q.req.op);

  always_comb begin
    hazard_next_o       = '0;
    hazard_next_o.valid = s1_may_write;
    hazard_next_o.pair  = s1_q.set[0];
    hazard_next_o.line  = s1_q.line;
  end

  always_ff @(posedge clk_i) begin
    s3_q.source     <= s2_q.source;
    s3_q.req        <= s2_q.req;
    s3_q.entry      <= s2_q.entry;
    s3_q.bus_error  <= s2_q.bus_error;
    s3_q.tracker    <= s2_q.tracker;
    s3_q.way        <= s2_q.way;
    s3_q.walk_kind  <= s2_q.walk_kind;
    s3_q.line       <= s2_line;
    s3_q.set        <= s2_q.set;
    s3_tags_q       <= s2_tags;
    s3_tag_match_q  <= s2_tag_match;
    s3_sharers_q    <= s2_sharers;
    s3_ways_valid_q <= s2_ways_valid;
    s3_dirty_q      <= s2_dirty;
    s3_tree_q       <= s2_tree;
    s3_tree_way_q   <= tree_victim(s2_tree);
    s3_trk_line_q   <= s2_trk_line;
    s3_trk_set_q    <= s2_trk_set;
    s3_entry_line_q <= s2_entry_line;
    s3_same_set_q   <= s3_valid_q && (s3_q.set == s2_q.set);
  end

  always_ff @(posedge clk_i) begin
    s3_same_set_valid_q   <= s3_valid_q && (s3_q.set == s2_q.set);
    s3_same_set_dirty_q   <= s3_valid_q && (s3_q.set == s2_q.set);
    s3_same_set_tree_q    <= s3_valid_q && (s3_q.set == s2_q.set);
    s3_same_set_sharers_q <= {Ways{s3_valid_q && (s3_q.set == s2_q.set)}};
  end

  // ==========================================================================
  // Stage 3: decision
  // ==========================================================================
  // Set state, with the decision of the cycle before
  logic        [    Ways-1:0] valid_ways;
  logic        [    Ways-1:0] dirty_ways;
  logic        [TreeBits-1:0] tree;
  sharer_row_t                sharers;
  tag_row_t                   tags;

  // The same-set flag already holds the decision's valid bit
  always_comb begin
    valid_ways = s3_same_set_valid_q ? decided_q.valid_ways : s3_ways_valid_q;
    dirty_ways = s3_same_set_dirty_q ? decided_q.dirty_ways : s3_dirty_q;
    tree       = s3_same_set_tree_q ? decided_q.tree : s3_tree_q;
    for (int unsigned way = 0; way < Ways; way++) begin
      sharers[way] = s3_same_set_sharers_q[way] ? decided_q.sharers[way] : s3_sharers_q[way];
    end
  end

  always_comb begin
    tags = s3_tags_q;
    if (tag_write && (s1_q.set == s3_q.set)) begin
      tags[s1_q.way] = tag_write_tag;
    end
  end

  // Trackers holding the line, and ways held or reserved
  logic [Trackers-1:0] taken_before;
  logic [Trackers-1:0] line_trackers;
  logic [    Ways-1:0] excluded;
  logic                line_held;
  logic [TrackerW-1:0] held_tracker;

  always_comb begin
    taken_before = '0;
    for (int unsigned take = 0; take < 2; take++) begin
      if (decided_take_q[take].valid) begin
        taken_before[decided_take_q[take].tracker] = 1'b1;
      end
    end

    line_trackers = '0;
    excluded      = '0;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      line_trackers[tracker] = s3_trk_line_q[tracker] && trk_view_i[tracker].valid &&
                               !taken_before[tracker];
      if (s3_trk_set_q[tracker] && trk_view_i[tracker].valid && trk_view_i[tracker].excludes &&
          !taken_before[tracker]) begin
        excluded |= way_bit(trk_view_i[tracker].way);
      end
    end
    // Every take is in the set of the decision before, so the compare
    // stage's same-set flag stands in for the set compare
    for (int unsigned take = 0; take < 2; take++) begin
      if (decided_take_q[take].valid && (decided_take_q[take].line == s3_q.line)) begin
        line_trackers[decided_take_q[take].tracker] = 1'b1;
      end
      if (decided_take_q[take].valid && (decided_take_q[take].kind != L2_TRK_EVICT) &&
          s3_same_set_q) begin
        excluded |= way_bit(decided_take_q[take].way);
      end
    end

    line_held    = |line_trackers;
    // At most one tracker holds a line
    held_tracker = '0;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (line_trackers[tracker]) begin
        held_tracker |= TrackerW'(tracker);
      end
    end
  end

  // Park entries of the line, the youngest first. A re-admitted request sees
  // only the entries older than its own.
  logic [Entries-1:0] line_entries;
  logic               entry_held;
  logic [ EntryW-1:0] youngest_entry;
  logic               readmitted;

  assign readmitted = s3_q.source == SRC_READMIT;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      line_entries[entry] = s3_entry_line_q[entry] && entry_view_i[entry].valid &&
                            (!readmitted || entry_older_i[entry][s3_q.entry]);
    end

    youngest_entry = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (line_entries[entry] && !(|(line_entries & entry_older_i[entry]))) begin
        youngest_entry = EntryW'(entry);
      end
    end
    entry_held = |line_entries;

    // An entry taken by the decision before is younger than all others
    if (!readmitted && decided_parked_q && (decided_q.line == s3_q.line)) begin
      entry_held     = 1'b1;
      youngest_entry = decided_q.park_entry;
    end
  end

  // Free trackers and entries
  logic                first_free_valid;
  logic                second_free_valid;
  logic [TrackerW-1:0] first_free;
  logic [TrackerW-1:0] second_free;
  logic [  EntryW-1:0] free_entry;
  logic [ Entries-1:0] free_entries_hot;

  always_comb begin
    sau_l2_free_pick_t pick;
    logic [MaxTrackers-1:0] free;

    free = '0;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      free[tracker] = !trk_view_i[tracker].valid;
    end
    pick = l2_free_pick(free);

    first_free_valid  = pick.first_valid;
    second_free_valid = pick.second_valid;
    first_free        = pick.first;
    second_free       = pick.second;

    // Lowest free entry
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_entries_hot[entry] = !entry_view_i[entry].valid;
      for (int unsigned lower = 0; lower < entry; lower++) begin
        if (!entry_view_i[lower].valid) begin
          free_entries_hot[entry] = 1'b0;
        end
      end
    end
    free_entry = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (free_entries_hot[entry]) begin
        free_entry |= EntryW'(entry);
      end
    end
  end

  // Lookup
  logic [  Ways-1:0] hit_ways;
  logic              hit;
  logic [L2WayW-1:0] hit_way;

  assign hit_ways = s3_tag_match_q & valid_ways;
  assign hit      = |hit_ways;
  assign hit_way  = lowest_way(hit_ways);

  // Victim: the lowest invalid way, else the tree's way, else the lowest
  // way left
  logic [   Ways-1:0] candidates;
  logic               victim_found;
  logic [ L2WayW-1:0] victim_way;
  logic               victim_valid;
  logic               victim_dirty;
  logic [SharerW-1:0] victim_sharers;
  logic               victim_work;
  logic               victim_tracker_ok;

  // The way that the decision before wrote is kept too. A younger request
  // of that line two cycles behind the writer was not held in arbitration,
  // and if this miss evicted the line, that request would miss and read a
  // dirty victim of the same macro pair in the cycle of the write.
  // The tree's way, taken in the compare stage unless the decision before
  // changed the tree
  logic [L2WayW-1:0] tree_way;

  assign tree_way = s3_same_set_tree_q ? tree_victim(decided_q.tree) : s3_tree_way_q;

  always_comb begin
    candidates = ~excluded;
    if (s3_same_set_q && decided_q.wrote) begin
      candidates &= ~way_bit(decided_q.wrote_way);
    end
    victim_found = |candidates;
    if (|(candidates & ~valid_ways)) begin
      victim_way = lowest_way(candidates & ~valid_ways);
    end else if (candidates[tree_way]) begin
      victim_way = tree_way;
    end else begin
      victim_way = lowest_way(candidates);
    end
    victim_valid   = valid_ways[victim_way];
    victim_dirty   = victim_valid && dirty_ways[victim_way];
    victim_sharers = victim_valid ? sharers[victim_way] : '0;
    victim_work    = victim_dirty || (|victim_sharers);

    // A valid victim needs a second free tracker even when it has no work
    victim_tracker_ok = victim_valid ? second_free_valid : first_free_valid;
  end

  // Outcome
  sau_l2_breq_t                       req;
  logic                               is_core;
  logic                               is_store;
  logic                               keep_own;
  logic                [ SharerW-1:0] own_bit;
  logic                [ SharerW-1:0] to_invalidate;
  logic                [ SharerW-1:0] kept_sharers;
  logic                [  L2WayW-1:0] walk_way;

  logic                [    Ways-1:0] new_valid;
  logic                [    Ways-1:0] new_dirty;
  logic                [TreeBits-1:0] new_tree;
  sharer_row_t                        new_sharers;
  sau_l2_decide_t                     decide;
  sau_l2_dreq_t                       dreq;
  sau_l2_walk_result_t                walk_result;
  sau_l2_events_t                     events;
  logic                [ SharerW-1:0] invalidated;
  logic                               outcome_hit;
  logic                               outcome_perform;

  assign req      = s3_q.req;
  assign is_core  = 32'(req.port) < NumCores;
  assign is_store = l2_is_store(req.op);
  assign own_bit  = core_bit(req.port);
  assign keep_own = (req.op == L2_WRITE) && req.keep && is_core;
  assign walk_way = s3_q.way;

  always_comb begin
    to_invalidate = sharers[hit_way] & ~(keep_own ? own_bit : '0);
    kept_sharers  = (keep_own && |(sharers[hit_way] & own_bit)) ? own_bit : '0;
  end

  always_comb begin
    new_valid              = valid_ways;
    new_dirty              = dirty_ways;
    new_tree               = tree;
    new_sharers            = sharers;

    // Fields that the outcome need not gate are set for every request, to
    // keep the late outcome's fan-out small. They are read only with their
    // valid bits.
    decide                   = '0;
    decide.take[0].tracker   = first_free;
    decide.take[0].line      = s3_q.line;
    decide.take[0].set       = s3_q.set;
    decide.take[1].tracker   = second_free;
    decide.take[1].kind      = L2_TRK_EVICT;
    decide.take[1].writeback = victim_dirty;
    decide.take[1].sharers   = victim_sharers;
    decide.take[1].line      = make_line(tags[victim_way], s3_q.set);
    decide.take[1].set       = s3_q.set;
    decide.take[1].way       = victim_way;
    walk_result            = '0;
    events                 = '0;
    invalidated            = '0;

    outcome_hit            = 1'b0;
    outcome_perform        = 1'b0;

    dreq                   = '0;
    dreq.valid             = s3_valid_q;
    dreq.op                = req.op;
    dreq.status            = req.status;
    dreq.read_line         = req.op == L2_READ_LINE;
    dreq.set               = s3_q.set;
    dreq.way               = hit_way;
    dreq.tracker           = (s3_q.source == SRC_FILL) ? s3_q.tracker :
                             (s3_q.source == SRC_WALK) ? first_free : second_free;
    dreq.victim_line       = (s3_q.source == SRC_WALK) ? s3_q.line :
                             make_line(tags[victim_way], s3_q.set);
    dreq.port              = req.port;
    dreq.tag               = req.tag;
    dreq.store             = is_store;
    dreq.drain_epoch       = req.drain_epoch;
    dreq.reset_epoch       = req.reset_epoch;
    dreq.offset            = req.addr[LineOffW-1:2];
    dreq.size64            = req.size64;
    dreq.mask              = req.mask;
    dreq.data              = req.data;

    // Park target of a request, filled in below where it parks
    decide.park.readmitted = readmitted;
    decide.park.entry      = readmitted ? s3_q.entry : free_entry;
    decide.park.req        = req;

    if (!s3_valid_q) begin
      dreq.valid = 1'b0;
    end else if (s3_q.source == SRC_FILL) begin

      // Fill
      new_valid[s3_q.way]   = 1'b1;
      new_dirty[s3_q.way]   = 1'b0;
      new_sharers[s3_q.way] = '0;
      new_tree              = tree_touch(tree, s3_q.way);
      decide.fill_passed    = 1'b1;
      decide.fill_tracker   = s3_q.tracker;
      dreq.op               = L2_READ_LINE;
      dreq.read_line        = 1'b0;
      dreq.store            = 1'b0;
      dreq.fill             = 1'b1;
      dreq.way              = s3_q.way;

    end else if (s3_q.source == SRC_WALK) begin

      // Walker step
      dreq.op           = L2_READ_LINE;
      dreq.read_line    = 1'b0;
      dreq.store        = 1'b0;
      dreq.way          = walk_way;
      walk_result.valid = 1'b1;
      if (excluded[walk_way]) begin
        walk_result.retry = 1'b1;
      end else if (valid_ways[walk_way] && (s3_q.walk_kind == L2_MAINT_CLEAN)) begin
        if (dirty_ways[walk_way]) begin
          if (!first_free_valid || !wb_free_i) begin
            walk_result.retry = 1'b1;
          end else begin
            decide.take[0].valid     = 1'b1;
            decide.take[0].kind      = L2_TRK_CLEAN;
            decide.take[0].walk      = 1'b1;
            decide.take[0].writeback = 1'b1;
            decide.take[0].way       = walk_way;
            new_dirty[walk_way]      = 1'b0;
            walk_result.writeback    = 1'b1;
            events.writeback         = 1'b1;
            dreq.victim              = 1'b1;
          end
        end
      end else if (valid_ways[walk_way] && (s3_q.walk_kind == L2_MAINT_FLUSH)) begin
        if (!first_free_valid || (dirty_ways[walk_way] && !wb_free_i)) begin
          walk_result.retry = 1'b1;
        end else begin
          // A clean line without sharers leaves nothing for its tracker
          decide.take[0].valid     = dirty_ways[walk_way] || (|sharers[walk_way]);
          decide.take[0].kind      = L2_TRK_EVICT;
          decide.take[0].walk      = 1'b1;
          decide.take[0].writeback = dirty_ways[walk_way];
          decide.take[0].sharers   = sharers[walk_way];
          decide.take[0].way       = walk_way;
          new_valid[walk_way]      = 1'b0;
          new_dirty[walk_way]      = 1'b0;
          new_sharers[walk_way]    = '0;
          walk_result.writeback    = dirty_ways[walk_way];
          events.writeback         = dirty_ways[walk_way];
          invalidated              = sharers[walk_way];
          dreq.victim              = dirty_ways[walk_way];
        end
      end

    end else if (req.status != L2_ST_OK) begin

      // Error answer
      dreq.respond = 1'b1;

    end else if (readmitted && s3_q.bus_error) begin

      // Failed fill
      dreq.respond      = 1'b1;
      dreq.status       = L2_ST_BUS_ERR;
      decide.park.leave = 1'b1;

    end else if (entry_held) begin

      // Behind a park entry of the line
      decide.park.park       = 1'b1;
      decide.park.wait_kind  = L2_WAIT_ENTRY;
      decide.park.wait_entry = youngest_entry;

    end else if (line_held) begin

      // Line held by a tracker
      decide.park.park         = 1'b1;
      decide.park.wait_kind    = L2_WAIT_TRACKER;
      decide.park.wait_tracker = held_tracker;

    end else if (hit) begin

      // Hit
      outcome_hit = 1'b1;
      new_tree    = tree_touch(tree, hit_way);
      if (!is_store) begin
        outcome_perform = 1'b1;
        if (req.op == L2_READ_LINE) begin
          new_sharers[hit_way] = sharers[hit_way] | own_bit;
        end
      end else if (to_invalidate == '0) begin
        outcome_perform      = 1'b1;
        new_dirty[hit_way]   = 1'b1;
        new_sharers[hit_way] = kept_sharers;
      end else if (first_free_valid) begin
        decide.take[0].valid     = 1'b1;
        decide.take[0].kind      = L2_TRK_INV;
        decide.take[0].sharers   = to_invalidate;
        decide.take[0].way       = hit_way;
        new_sharers[hit_way]     = kept_sharers;
        invalidated              = to_invalidate;
        decide.park.park         = 1'b1;
        decide.park.wait_kind    = L2_WAIT_TRACKER;
        decide.park.wait_tracker = first_free;
      end else begin
        decide.park.park      = 1'b1;
        decide.park.wait_kind = L2_WAIT_FREE;
      end

    end else if (!victim_found || !victim_tracker_ok || (victim_dirty && !wb_free_i)) begin

      // Miss without a way, trackers or a write-back buffer
      decide.park.park      = 1'b1;
      decide.park.wait_kind = L2_WAIT_FREE;

    end else begin

      // Miss
      decide.take[0].valid     = 1'b1;
      decide.take[0].kind      = L2_TRK_FILL;
      decide.take[0].way       = victim_way;
      decide.take[1].valid     = victim_work;
      new_valid[victim_way]    = 1'b0;
      new_dirty[victim_way]    = 1'b0;
      new_sharers[victim_way]  = '0;
      decide.park.park         = 1'b1;
      decide.park.wait_kind    = L2_WAIT_TRACKER;
      decide.park.wait_tracker = first_free;
      events.miss              = 1'b1;
      events.writeback         = victim_dirty;
      invalidated              = victim_sharers;
      dreq.victim              = victim_dirty;
      dreq.way                 = victim_way;
    end

    if (outcome_perform) begin
      dreq.respond      = 1'b1;
      dreq.perform      = 1'b1;
      decide.park.leave = readmitted;
      events.atomic     = l2_is_atomic(req.op);
    end
    if (dreq.respond && !outcome_perform) begin
      decide.park.leave = readmitted;
    end
    events.hit = outcome_hit;
  end

  assign decide_o      = decide;
  assign walk_result_o = walk_result;

  // ==========================================================================
  // State updates
  // ==========================================================================
  assign sharer_write  = s3_valid_q;
  assign sharer_wr_set = s3_q.set;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      sharer_wr_data[way*SharerW+:SharerW] = new_sharers[way];
    end
  end

  // Valid, dirty and tree bits are written a cycle late from a copy of the
  // decision register, which keeps the late outcome off the enables of every
  // set. The compare and decision stages take the decision register's row
  // meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
      tree_q  <= '0;
    end else if (state_write_q.valid) begin
      valid_q[state_write_q.set[SetAddrW-1:0]] <= state_write_q.valid_ways;
      dirty_q[state_write_q.set[SetAddrW-1:0]] <= state_write_q.dirty_ways;
      tree_q[state_write_q.set[SetAddrW-1:0]]  <= state_write_q.tree;
    end
  end

  // Rows for the fills' tag writes, kept current by every tag write of
  // their set. Every decision loads its row into the first free tracker,
  // taken or not, which keeps the outcome off this wide enable. The row of a
  // tracker that is not a fill is never read.
  always_ff @(posedge clk_i) begin
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (tag_write && (trk_view_i[tracker].set == s1_q.set)) begin
        fill_rows_q[tracker][s1_q.way] <= tag_write_tag;
      end
    end
    if (s3_valid_q && first_free_valid) begin
      fill_rows_q[first_free] <= tags;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_valid_q  <= 1'b0;
      decided_take_q   <= '0;
      decided_parked_q <= 1'b0;
    end else begin
      decided_valid_q  <= s3_valid_q;
      decided_take_q   <= s3_valid_q ? decide.take : '0;
      decided_parked_q <= s3_valid_q && decide.park.park && !readmitted;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_write_q <= '0;
    end else begin
      state_write_q.valid      <= s3_valid_q;
      state_write_q.set        <= s3_q.set;
      state_write_q.valid_ways <= new_valid;
      state_write_q.dirty_ways <= new_dirty;
      state_write_q.tree       <= new_tree;
    end
  end

  always_ff @(posedge clk_i) begin
    decided_q.set        <= s3_q.set;
    decided_q.valid_ways <= new_valid;
    decided_q.dirty_ways <= new_dirty;
    decided_q.tree       <= new_tree;
    decided_q.sharers    <= new_sharers;
    decided_q.park_entry <= free_entry;
    decided_q.line       <= s3_q.line;
    decided_q.wrote      <= dreq.fill || (dreq.perform && dreq.store);
    decided_q.wrote_way  <= dreq.way;
  end

  // ==========================================================================
  // Outputs to the data path and counters
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dreq_o        <= '0;
      events_q      <= '0;
      invalidated_q <= '0;
    end else begin
      dreq_o        <= dreq;
      events_q      <= s3_valid_q ? events : '0;
      invalidated_q <= s3_valid_q ? invalidated : '0;
    end
  end

  // The count is taken after the register, off the decision's path
  always_comb begin
    events_o               = events_q;
    events_o.invalidations = PortW'($countones(invalidated_q));
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_new_accept_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({new_accept_o, walk_ready_o}))
  else $error("bank %0d: accept unknown", Bank);

  // The trackers withhold a re-admission that the data hazard holds
  a_readmit_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    readmit_take_o && hazard.valid && (readmit_i.req.status == L2_ST_OK) &&
    !readmit_i.bus_error && (readmit_i.req.addr[LineOffW+BankBits] == hazard.pair) |->
      (readmit_i.req.addr[L2AddrW-1:LineOffW] == hazard.line))
  else $error("bank %0d: re-admission two cycles behind a writer of its pair", Bank);

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fill_take_o, readmit_take_o, walk_take, new_take}
  ))
  else $error("bank %0d: two sources admitted", Bank);

  a_new_request_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_take |-> (32'(new_req_i.addr[LineOffW+:BankW] & BankW'(Cfg.num_banks - 1)) == Bank))
  else $error("bank %0d: request of another bank admitted", Bank);

  a_park_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && decide.park.park && !readmitted |-> !entry_view_i[free_entry].valid)
  else $error("bank %0d: park buffer overflow", Bank);

  a_one_tracker_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_q.source inside {SRC_NEW, SRC_READMIT}) |-> $onehot0(
      line_trackers
  ))
  else $error("bank %0d: line %0h held by two trackers", Bank, s3_q.line);

  a_perform_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && outcome_perform |-> !line_held && !entry_held)
  else $error("bank %0d: request performed on a busy line %0h", Bank, s3_q.line);

  a_reserved_never_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && outcome_hit |-> !excluded[hit_way] || line_held)
  else $error("bank %0d: hit on reserved or held way %0d", Bank, hit_way);

  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_q.source inside {SRC_NEW, SRC_READMIT}) && (req.status == L2_ST_OK) |->
      $onehot0(
      hit_ways
  ))
  else $error("bank %0d: line %0h in two ways", Bank, s3_q.line);

  for (genvar take = 0; take < 2; take++) begin : g_take_check
    a_take_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && decide.take[take].valid |-> !trk_view_i[decide.take[take].tracker].valid)
    else $error("bank %0d: tracker %0d taken while busy", Bank, decide.take[take].tracker);
  end

  a_two_takes_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && decide.take[0].valid && decide.take[1].valid |->
      (decide.take[0].tracker != decide.take[1].tracker))
  else $error("bank %0d: one tracker taken twice", Bank);

  a_fill_way_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_q.source == SRC_FILL) |-> !valid_ways[s3_q.way])
  else $error("bank %0d: fill into valid way %0d", Bank, s3_q.way);

  a_walk_step_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_i.valid |-> !$isunknown(
      {walk_i.kind, walk_i.set, walk_i.way}
  ))
  else $error("bank %0d: walker step unknown", Bank);

  a_new_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_take |-> !$isunknown(
      {new_req_i.op, new_req_i.addr, new_req_i.port, new_req_i.status}
  ))
  else $error("bank %0d: new request unknown", Bank);
`endif

endmodule
