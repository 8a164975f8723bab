// ============================================================================
// sau_fab_coverage.svh
// Functional coverage of the fabric channels
// ============================================================================

typedef enum int {
  FAB_TARGET_MEMORY,
  FAB_TARGET_LOCK,
  FAB_TARGET_DOORBELL,
  FAB_TARGET_OTHER
} sau_fab_target_e;

typedef enum int {
  FAB_SRC_RESET_IDLE,
  FAB_SRC_RESET_BUSY,
  FAB_SRC_DISCARD,
  FAB_SRC_PRESENTED,
  FAB_SRC_TAG_REUSE
} sau_fab_source_kind_e;

class sau_fab_coverage;

  typedef struct {
    logic [5:0]      tag;
    sau_fab_target_e target;
    logic [15:0]     key;
  } entry_t;

  sau_fab_in_t prev_in;
  bit          started;
  bit          in_reset [NumSources];
  entry_t      outstanding [NumSources][$];
  int unsigned stall;
  bit          stall_serving;

  covergroup fab_table_cg with function sample(bit held);
    option.per_instance = 1;
    full_cp: coverpoint held {
      bins full_held = {1};
    }
  endgroup

  covergroup fab_order_cg with function sample(sau_fab_target_e target, int unsigned ahead);
    option.per_instance = 1;
    target_cp: coverpoint target {
      bins memory   = {FAB_TARGET_MEMORY};
      bins lock     = {FAB_TARGET_LOCK};
      bins doorbell = {FAB_TARGET_DOORBELL};
    }
    ahead_cp: coverpoint ahead {
      bins one  = {1};
      bins two  = {2};
      bins more = {[3:$]};
    }
    target_ahead: cross target_cp, ahead_cp;
  endgroup

  covergroup fab_stall_cg with function sample(int unsigned length, bit serving);
    option.per_instance = 1;
    length_cp: coverpoint length {
      bins one      = {1};
      bins short    = {[2:3]};
      bins moderate = {[4:15]};
      bins long     = {[16:$]};
    }
    kind_cp: coverpoint serving {
      bins response = {0};
      bins message  = {1};
    }
    length_kind: cross length_cp, kind_cp;
  endgroup

  covergroup fab_source_cg with function sample(sau_fab_source_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins reset_idle = {FAB_SRC_RESET_IDLE};
      bins reset_busy = {FAB_SRC_RESET_BUSY};
      bins discard    = {FAB_SRC_DISCARD};
      bins presented  = {FAB_SRC_PRESENTED};
      bins tag_reuse  = {FAB_SRC_TAG_REUSE};
    }
  endgroup

  function new();
    fab_table_cg  = new();
    fab_order_cg  = new();
    fab_stall_cg  = new();
    fab_source_cg = new();
    foreach (in_reset[s]) in_reset[s] = 1;
  endfunction

  function sau_fab_target_e target_of(sau_req_t req, output logic [15:0] key);
    key = '0;
    if (req.op <= OP_UMAX) begin
      key = {4'd0, req.addr[14:3]};
      return FAB_TARGET_MEMORY;
    end
    if (req.op inside {OP_TAKE, OP_RELEASE, OP_CANCEL}) begin
      key = {8'd0, req.addr[7:0]};
      return FAB_TARGET_LOCK;
    end
    if (req.op inside {OP_DB_RING, OP_DB_ARM, OP_DB_DISARM, OP_DB_CLAIM, OP_DB_ENABLE}) begin
      key = {12'd0, req.addr[8:5]};
      return FAB_TARGET_DOORBELL;
    end
    return FAB_TARGET_OTHER;
  endfunction

  // ==========================================================================
  // Per-cycle sampling
  // ==========================================================================
  function void sample(longint cycle, sau_fab_in_t in, sau_fab_out_t out, logic [NumSources-1:0] source_reset);
    bit first = !started || prev_in.rst_n !== 1'b1;
    started = 1;
    prev_in = in;

    if (in.rst_n !== 1'b1) begin
      foreach (outstanding[s]) outstanding[s].delete();
      foreach (in_reset[s]) in_reset[s] = 1;
      stall = 0;
      return;
    end

    // Source resets free the table entries of the source
    for (int s = 0; s < NumSources; s++) begin
      if (source_reset[s] && !in_reset[s] && !first) begin
        fab_source_cg.sample(outstanding[s].size() > 0 ? FAB_SRC_RESET_BUSY : FAB_SRC_RESET_IDLE);
      end
      if (source_reset[s]) outstanding[s].delete();
      in_reset[s] = source_reset[s];
    end

    // Request channel
    if (out.req_ready !== 1'b1 && !first) fab_table_cg.sample(in.req_valid === 1'b1);
    if (in.req_valid === 1'b1 && out.req_ready === 1'b1) request(in.req, source_reset);

    // Response channel
    if (out.rsp_valid === 1'b1) begin
      if (out.rsp.kind == FAB_RSP && source_reset[out.rsp.source]) fab_source_cg.sample(FAB_SRC_PRESENTED);
      if (in.rsp_ready === 1'b1) begin
        if (stall > 0) fab_stall_cg.sample(stall, stall_serving);
        stall = 0;
        if (out.rsp.kind == FAB_RSP) retire(out.rsp.source, out.rsp.tag);
      end else begin
        stall++;
        stall_serving = out.rsp.kind == FAB_SERVING;
      end
    end
  endfunction

  function void request(sau_fab_req_t req, logic [NumSources-1:0] source_reset);
    int unsigned ahead = 0;
    bit          reused = 0;
    entry_t      entry;

    if (source_reset[req.source]) begin
      fab_source_cg.sample(FAB_SRC_DISCARD);
      return;
    end
    entry.tag    = req.tag;
    entry.target = target_of(req.req, entry.key);
    for (int i = 0; i < outstanding[req.source].size(); i++) begin
      entry_t earlier = outstanding[req.source][i];
      if (earlier.tag == req.tag) reused = 1;
      if (entry.target != FAB_TARGET_OTHER && earlier.target == entry.target && earlier.key == entry.key) ahead++;
    end
    if (reused) fab_source_cg.sample(FAB_SRC_TAG_REUSE);
    if (ahead > 0) fab_order_cg.sample(entry.target, ahead);
    outstanding[req.source].push_back(entry);
  endfunction

  // Responses with a reused tag retire the oldest request with that tag
  function void retire(int source, logic [5:0] tag);
    for (int i = 0; i < outstanding[source].size(); i++) begin
      if (outstanding[source][i].tag == tag) begin
        outstanding[source].delete(i);
        return;
      end
    end
  endfunction

  function void report();
    $display("coverage: table %0.1f, same address %0.1f, stalls %0.1f, sources %0.1f",
             fab_table_cg.get_coverage(), fab_order_cg.get_coverage(), fab_stall_cg.get_coverage(),
             fab_source_cg.get_coverage());
  endfunction

endclass
