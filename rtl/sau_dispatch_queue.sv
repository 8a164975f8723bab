// ============================================================================
// sau_dispatch_queue.sv
// Time-ordered job queue of one accelerator
// ============================================================================
module sau_dispatch_queue
  import sau_dispatch_pkg::*;
#(
  parameter sau_dispatch_cfg_t Cfg = DispatchFullCfg,

  localparam int unsigned Jobs   = Cfg.jobs_per_acc,
  localparam int unsigned NumSrc = Cfg.num_src,
  localparam int unsigned LevelW = SlotW + 1
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Shared state
  input logic [  KeyW-1:0] time_key_i,
  input logic              fault_i,
  input logic [NumSrc-1:0] src_reset_i,
  input logic              acc_reset_i,
  input logic [LimitW-1:0] grace_i,

  // Requests
  input  sau_dispatch_probe_t probe_i,
  input  sau_dispatch_exec_t  exec_i,
  output logic                exec_removed_o,

  // Offer
  input  logic             start_i,
  output logic             load_o,
  output logic [SlotW-1:0] load_slot_o,
  output logic             offered_o,
  output logic [SlotW-1:0] head_slot_o,
  output logic [WaitW-1:0] head_wait_o,
  output logic [SlotW-1:0] next_slot_o[2],

  // Ends
  output logic              drop_o,
  output logic [ SlotW-1:0] drop_slot_o,
  output logic [ LateW-1:0] drop_late_o,
  output logic [  SrcW-1:0] drop_source_o,
  output logic [  Jobs-1:0] fault_end_o,
  output logic [  Jobs-1:0] free_o,
  output logic [LevelW-1:0] level_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned SrcSpan = 1 << SrcW;

  localparam logic [WaitW-1:0] WaitMax = '1;

  // An entry first marked due at the end of cycle c became due in c - 1, so
  // its wait count starts at 2 in cycle c + 1.
  localparam logic [WaitW-1:0] MarkedWait = WaitW'(2);

  // Position masks
  localparam logic [Jobs-1:0] FromSecond = ~Jobs'(1);
  localparam logic [Jobs-1:0] FromThird = ~Jobs'(3);

  if (Jobs < 2 || Jobs > (1 << SlotW)) begin : g_bad_jobs
    $error("sau_dispatch_queue: jobs_per_acc must lie between 2 and the slot count");
  end

  if (NumSrc > SrcSpan) begin : g_bad_src
    $error("sau_dispatch_queue: num_src exceeds the source field");
  end

  // ==========================================================================
  // Types and helpers
  // ==========================================================================
  // Fields held for every entry
  typedef struct packed {
    logic [KeyW-1:0]  key;
    logic [SlotW-1:0] slot;
    logic [SrcW-1:0]  source;
    logic             drop_late;
    logic [WaitW-1:0] waited;
  } job_t;

  // Job and marks, as an entry moves
  typedef struct packed {
    job_t job;
    logic due;
    logic killed;
    logic behind;
    logic named;
  } entry_t;

  // Key k is at or before key j, as key_at_or_before of the package, with
  // the borrow into the window bit reduced as a tree of generate and
  // propagate pairs rather than rippled
  function automatic logic at_or_before(logic [KeyW-1:0] k, logic [KeyW-1:0] j);
    logic [KeyW-1:0] k_inverted;
    logic            group_generate [WindowBit];
    logic            group_propagate[WindowBit];
    logic            window_bit;

    k_inverted = ~k;
    for (int unsigned b = 0; b < WindowBit; b++) begin
      group_generate[b]  = j[b] & k_inverted[b];
      group_propagate[b] = j[b] ^ k_inverted[b];
    end

    // The subtract's carry in of one enters at bit 0
    group_generate[0] = group_generate[0] | group_propagate[0];

    for (int unsigned span = 1; span < WindowBit; span = span * 2) begin
      for (int unsigned b = 0; b + span < WindowBit; b = b + 2 * span) begin
        group_generate[b]  = group_generate[b+span] | (group_propagate[b+span] & group_generate[b]);
        group_propagate[b] = group_propagate[b+span] & group_propagate[b];
      end
    end

    window_bit = j[WindowBit] ^ k_inverted[WindowBit] ^ group_generate[0];
    return !window_bit;
  endfunction

  // A wait is past the grace when it exceeds the grace by two or more.
  // The wait, the complement of the grace and a row of ones are reduced in
  // carry-save form, and the carry out of their sum is the answer, taken as
  // a tree of generate and propagate pairs. No increment of the grace and
  // no ripple stands ahead of the offer load.
  function automatic logic past_grace_of(logic [WaitW-1:0] waited, logic [WaitW-1:0] grace);
    logic [WaitW:0] half_sum;
    logic [WaitW:0] half_carry;
    logic           group_generate [WaitW+1];
    logic           group_propagate[WaitW+1];

    half_sum   = {1'b0, waited ^ grace};
    half_carry = {waited | ~grace, 1'b0};
    for (int unsigned b = 0; b <= WaitW; b++) begin
      group_generate[b]  = half_sum[b] & half_carry[b];
      group_propagate[b] = half_sum[b] ^ half_carry[b];
    end

    for (int unsigned span = 1; span <= WaitW; span = span * 2) begin
      for (int unsigned b = 0; b + span <= WaitW; b = b + 2 * span) begin
        group_generate[b]  = group_generate[b+span] | (group_propagate[b+span] & group_generate[b]);
        group_propagate[b] = group_propagate[b+span] & group_propagate[b];
      end
    end
    return group_generate[0];
  endfunction

  // Bit i is set when any of bits 0 to i is set, in log2(Jobs) levels
  function automatic logic [Jobs-1:0] prefix_or(logic [Jobs-1:0] bits);
    logic [Jobs-1:0] result;
    result = bits;
    for (int unsigned span = 1; span < Jobs; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  function automatic logic [Jobs-1:0] slot_onehot(logic [SlotW-1:0] slot);
    logic [Jobs-1:0] result;
    for (int unsigned s = 0; s < Jobs; s++) begin
      result[s] = slot == SlotW'(s);
    end
    return result;
  endfunction

  function automatic logic source_in_reset(logic [NumSrc-1:0] resets, logic [SrcW-1:0] source);
    logic [SrcSpan-1:0] wide;
    wide             = '0;
    wide[NumSrc-1:0] = resets;
    return wide[source];
  endfunction

  function automatic logic [WaitW-1:0] count_up(logic [WaitW-1:0] value);
    return (value == WaitMax) ? value : value + 1'b1;
  endfunction

  function automatic entry_t pick(logic select, entry_t entry);
    return select ? entry : '0;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  // Entries fill positions 0 to level - 1. The marks are zero past the last
  // entry, and the job fields are read only under valid.
  job_t              job_q        [Jobs];
  logic [  Jobs-1:0] valid_q;
  logic [  Jobs-1:0] due_q;
  logic [  Jobs-1:0] killed_q;
  logic [  Jobs-1:0] behind_q;
  logic [  Jobs-1:0] named_q;
  logic              offered_q;
  logic [LevelW-1:0] level_q;

  logic              probe_submit;
  logic              probe_cancel;
  logic              insert;
  logic              cancel;

  assign probe_submit = probe_i.valid && !probe_i.cancel;
  assign probe_cancel = probe_i.valid && probe_i.cancel;
  assign insert       = exec_i.valid && !exec_i.cancel;
  assign cancel       = exec_i.valid && exec_i.cancel;

  // ==========================================================================
  // Entry compares
  // ==========================================================================
  // An entry has passed when its key is at or before T(c - 1), and it is
  // ahead when its key is at or before the probed one.
  logic [Jobs-1:0] passed;
  logic [Jobs-1:0] due_now;
  logic [Jobs-1:0] ahead;
  logic [Jobs-1:0] src_reset;

  for (genvar i = 0; i < Jobs; i++) begin : g_compare
    assign passed[i]    = at_or_before(job_q[i].key, time_key_i);
    assign due_now[i]   = valid_q[i] && (due_q[i] || passed[i]);
    assign ahead[i]     = at_or_before(job_q[i].key, probe_i.key);
    assign src_reset[i] = source_in_reset(src_reset_i, job_q[i].source);
  end

  // ==========================================================================
  // Head: drop, kill and offer load
  // ==========================================================================
  // Only the two front entries can drop or load, so only they compare their
  // wait with the grace. A count of one, due by T(c - 1) alone, is never
  // past the grace.
  logic [1:0] past_grace;
  logic [1:0] can_load;
  logic       drop_head;
  logic       kill_head;
  logic       head_leaves;
  logic       offer_free;
  logic       load_any;
  logic       load_head;
  logic       load_next;

  for (genvar k = 0; k < 2; k++) begin : g_front
    assign past_grace[k] = due_q[k] && past_grace_of(job_q[k].waited, WaitW'(grace_i));
    assign can_load[k]   = due_now[k]
        && !killed_q[k]
        && !src_reset[k]
        && !(job_q[k].drop_late && past_grace[k]);
  end

  assign drop_head = valid_q[0]
      && !offered_q
      && !killed_q[0]
      && job_q[0].drop_late
      && past_grace[0];

  assign kill_head = killed_q[0];
  assign head_leaves = start_i || drop_head || kill_head;

  // The fault is left out here and applied to the outputs and the flush
  // alone, which keeps it off the shift selects.
  assign offer_free = !offered_q || start_i;
  assign load_any = offer_free && !acc_reset_i && (head_leaves ? can_load[1] : can_load[0]);
  assign load_head = load_any && !head_leaves;
  assign load_next = load_any && head_leaves;

  // ==========================================================================
  // Cancel
  // ==========================================================================
  // The entry the cancel names is removed unless it holds or loads the
  // offer, drops or is killed. Past position 1 none of these can happen.
  logic [Jobs-1:0] cancel_hit;
  logic            cancel_head;
  logic            cancel_next;

  assign cancel_hit = {Jobs{cancel}} & named_q & ~killed_q;
  assign cancel_head = cancel_hit[0] && !offered_q && !drop_head && !load_head;
  assign cancel_next = cancel_hit[1] && !load_next;

  assign exec_removed_o = !fault_i && (cancel_head || cancel_next || |(cancel_hit & FromThird));

  // ==========================================================================
  // Kill sweep
  // ==========================================================================
  logic [Jobs-1:0] killed_behind;
  logic [Jobs-1:0] sweep;

  assign killed_behind = killed_q & FromSecond;
  assign sweep         = cancel ? '0 : killed_behind & ~(prefix_or(killed_behind) << 1);

  // ==========================================================================
  // Removal and shift
  // ==========================================================================
  // The head leaves by a departure or a cancel, and one more entry behind it
  // by the sweep or a cancel. Every entry moves up by the number of entries
  // leaving ahead of it, zero to two. A cancel at position 1 depends on the
  // offer load, so it joins the prefix at its last level.
  logic [Jobs-1:0] remove_early;
  logic [Jobs-1:0] remove;
  logic [Jobs-1:0] removed_before;
  logic            head_out;
  logic [Jobs-1:0] head_gone;
  logic [Jobs-1:0] keep;
  logic [Jobs-1:0] up_zero;
  logic [Jobs-1:0] up_one;
  logic [Jobs-1:0] up_two;

  assign remove_early   = sweep | (cancel_hit & FromThird);
  assign remove         = remove_early | (Jobs'(cancel_next) << 1);
  assign removed_before = (prefix_or(remove_early) << 1) | ({Jobs{cancel_next}} & FromThird);

  assign head_out       = head_leaves || cancel_head;
  assign head_gone      = {Jobs{head_out}} & FromSecond;
  assign keep           = valid_q & ~remove & ~Jobs'(head_out);

  assign up_zero        = ~head_gone & ~removed_before;
  assign up_one         = head_gone ^ removed_before;
  assign up_two         = head_gone & removed_before;

  // ==========================================================================
  // Insertion
  // ==========================================================================
  // The new job goes behind every entry of the probe's prefix. An entry that
  // loads the offer in this cycle stays at the head even where a forward
  // step made it due after the probe, so it joins the prefix.
  logic   [Jobs-1:0] behind_now;
  logic   [Jobs-1:0] boundary;
  logic   [Jobs-1:0] below;
  logic   [Jobs-1:0] land_zero;
  logic   [Jobs-1:0] land_one;
  logic   [Jobs-1:0] land_two;
  logic   [Jobs-1:0] take_new;
  logic              fresh_passed;
  logic              fresh_ahead;
  entry_t            fresh;

  assign behind_now   = behind_q | Jobs'(load_any) | (Jobs'(load_next) << 1);
  assign boundary     = {behind_now[Jobs-2:0], 1'b1} & ~behind_now;
  assign below        = {Jobs{insert}} & ~behind_now;

  assign land_zero    = boundary & up_zero;
  assign land_one     = boundary & up_one;
  assign land_two     = boundary & up_two;
  assign take_new     = {Jobs{insert}} & (land_zero | (land_one >> 1) | (land_two >> 2));

  assign fresh_passed = at_or_before(exec_i.key, time_key_i);
  assign fresh_ahead  = at_or_before(exec_i.key, probe_i.key);

  always_comb begin
    fresh.job.key       = exec_i.key;
    fresh.job.slot      = exec_i.slot;
    fresh.job.source    = exec_i.source;
    fresh.job.drop_late = exec_i.drop_late;
    fresh.job.waited    = fresh_passed ? MarkedWait : '0;

    fresh.due           = fresh_passed;
    fresh.killed        = source_in_reset(src_reset_i, exec_i.source);
    fresh.behind        = probe_submit && (fresh_passed || fresh_ahead);
    fresh.named         = probe_cancel && (exec_i.slot == probe_i.slot);
  end

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  // A source reset kills every job of the source except one that keeps the
  // offer into the next cycle.
  logic   [Jobs-1:0] offer_kept;
  entry_t            moved      [Jobs];

  assign offer_kept = Jobs'(offered_q && !acc_reset_i);

  for (genvar i = 0; i < Jobs; i++) begin : g_moved
    always_comb begin
      moved[i].job = job_q[i];
      if (due_q[i]) begin
        moved[i].job.waited = count_up(job_q[i].waited);
      end else begin
        moved[i].job.waited = passed[i] ? MarkedWait : '0;
      end
      moved[i].due    = due_now[i];
      moved[i].killed = killed_q[i] || (src_reset[i] && !offer_kept[i]);
      moved[i].behind = probe_submit && (due_now[i] || ahead[i]);
      moved[i].named  = probe_cancel && (job_q[i].slot == probe_i.slot);
    end
  end

  // ==========================================================================
  // Next state
  // ==========================================================================
  // Each position takes the new job or the entry that lands on it: from one
  // place ahead (pushed back by the insertion), its own place, or one or two
  // places behind.
  logic [Jobs-1:0] to_back;
  logic [Jobs-1:0] to_same;
  logic [Jobs-1:0] to_up_one;
  logic [Jobs-1:0] to_up_two;
  logic [Jobs-1:0] from_ahead;
  logic [Jobs-1:0] from_back_one;
  logic [Jobs-1:0] from_back_two;
  logic [Jobs-1:0] filled;

  assign to_back       = keep & up_zero & below;
  assign to_same       = keep & ((up_zero & ~below) | (up_one & below));
  assign to_up_one     = keep & ((up_one & ~below) | (up_two & below));
  assign to_up_two     = keep & up_two & ~below;

  assign from_ahead    = to_back << 1;
  assign from_back_one = to_up_one >> 1;
  assign from_back_two = to_up_two >> 2;
  assign filled        = take_new | from_ahead | to_same | from_back_one | from_back_two;

  entry_t entry_d[Jobs];

  for (genvar j = 0; j < Jobs; j++) begin : g_next
    entry_t placed;
    entry_t pushed;
    entry_t stayed;
    entry_t pulled_one;
    entry_t pulled_two;

    assign placed = pick(take_new[j], fresh);
    assign stayed = pick(to_same[j], moved[j]);

    if (j > 0) begin : g_pushed
      assign pushed = pick(from_ahead[j], moved[j-1]);
    end else begin : g_no_pushed
      assign pushed = '0;
    end

    if (j + 1 < Jobs) begin : g_pulled_one
      assign pulled_one = pick(from_back_one[j], moved[j+1]);
    end else begin : g_no_pulled_one
      assign pulled_one = '0;
    end

    if (j + 2 < Jobs) begin : g_pulled_two
      assign pulled_two = pick(from_back_two[j], moved[j+2]);
    end else begin : g_no_pulled_two
      assign pulled_two = '0;
    end

    assign entry_d[j] = placed | pushed | stayed | pulled_one | pulled_two;
  end

  // ==========================================================================
  // Fault flush
  // ==========================================================================
  // In a fault cycle only a head that held the offer at the start of the
  // cycle, and does not start, stays.
  logic              offer_stays;
  logic [  Jobs-1:0] alive;
  logic [  Jobs-1:0] valid_d;
  logic [  Jobs-1:0] due_d;
  logic [  Jobs-1:0] killed_d;
  logic [  Jobs-1:0] behind_d;
  logic [  Jobs-1:0] named_d;
  logic              offered_d;
  logic [LevelW-1:0] level_d;

  assign offer_stays = offered_q && !start_i;
  assign alive       = fault_i ? Jobs'(offer_stays) : '1;

  for (genvar j = 0; j < Jobs; j++) begin : g_marks
    assign valid_d[j]  = filled[j] && alive[j];
    assign due_d[j]    = entry_d[j].due && alive[j];
    assign killed_d[j] = entry_d[j].killed && alive[j];
    assign behind_d[j] = entry_d[j].behind && alive[j];
    assign named_d[j]  = entry_d[j].named && alive[j];
  end

  assign offered_d = (load_any && !fault_i) || (offer_stays && !acc_reset_i);

  always_comb begin
    if (fault_i) begin
      level_d = LevelW'(offer_stays);
    end else begin
      level_d = level_q + LevelW'(insert) - LevelW'(head_out) - LevelW'(|remove);
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      due_q     <= '0;
      killed_q  <= '0;
      behind_q  <= '0;
      named_q   <= '0;
      offered_q <= 1'b0;
      level_q   <= '0;
    end else begin
      valid_q   <= valid_d;
      due_q     <= due_d;
      killed_q  <= killed_d;
      behind_q  <= behind_d;
      named_q   <= named_d;
      offered_q <= offered_d;
      level_q   <= level_d;
    end
  end

  // Job fields are qualified by valid and are not reset
  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < Jobs; j++) begin
      job_q[j] <= entry_d[j].job;
    end
  end

  // ==========================================================================
  // Ends and frees
  // ==========================================================================
  // A job removed by the fault ends silently when it is killed at the end of
  // the cycle, the same rule as for a job inserted in that cycle.
  logic [Jobs-1:0] flush;
  logic [Jobs-1:0] killed_after;
  logic [Jobs-1:0] kill_free;
  logic [Jobs-1:0] fault_gone;
  logic            fresh_flushed;

  assign flush = {Jobs{fault_i}} & valid_q & ~Jobs'(offered_q);

  for (genvar i = 0; i < Jobs; i++) begin : g_killed_after
    assign killed_after[i] = moved[i].killed;
  end

  assign kill_free     = Jobs'(kill_head) | sweep | (flush & killed_after);
  assign fault_gone    = flush & ~killed_after;
  assign fresh_flushed = fault_i && insert;

  always_comb begin
    free_o      = '0;
    fault_end_o = '0;
    for (int unsigned i = 0; i < Jobs; i++) begin
      if (kill_free[i]) begin
        free_o = free_o | slot_onehot(job_q[i].slot);
      end
      if (fault_gone[i]) begin
        fault_end_o = fault_end_o | slot_onehot(job_q[i].slot);
      end
    end
    if (fresh_flushed && fresh.killed) begin
      free_o = free_o | slot_onehot(exec_i.slot);
    end
    if (fresh_flushed && !fresh.killed) begin
      fault_end_o = fault_end_o | slot_onehot(exec_i.slot);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign load_o      = load_any && !fault_i;
  assign load_slot_o = head_leaves ? job_q[1].slot : job_q[0].slot;
  assign offered_o   = offered_q;
  assign head_slot_o = valid_q[0] ? job_q[0].slot : '0;
  assign head_wait_o = due_q[0] ? job_q[0].waited : WaitW'(due_now[0]);

  for (genvar k = 0; k < 2; k++) begin : g_next_slot
    assign next_slot_o[k] = valid_d[k] ? entry_d[k].job.slot : '0;
  end

  assign drop_o        = drop_head && !fault_i;
  assign drop_slot_o   = job_q[0].slot;
  assign drop_late_o   = saturate_late(job_q[0].waited - 1'b1);
  assign drop_source_o = job_q[0].source;
  assign level_o       = level_q;

  // Request fields this queue does not use
  logic unused_request;

  assign unused_request = ^{probe_i.acc, exec_i.acc};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // The tree compare agrees with the package's wherever its result is used
  assert property (insert |-> fresh_passed == key_at_or_before(exec_i.key, time_key_i))
  else $error("tree key compare differs from the package compare");

  assert property (insert && probe_submit |-> fresh_ahead == key_at_or_before(
      exec_i.key, probe_i.key
  ))
  else $error("tree key compare differs from the package compare");

  logic [WaitW-1:0] grace_limit;
  logic [      1:0] tree_past;
  logic [      1:0] plain_past;

  assign grace_limit = WaitW'(grace_i) + 1'b1;

  for (genvar k = 0; k < 2; k++) begin : g_wait_check
    assign tree_past[k]  = past_grace_of(job_q[k].waited, WaitW'(grace_i));
    assign plain_past[k] = job_q[k].waited > grace_limit;
  end

  assert property (((tree_past ^ plain_past) & valid_q[1:0]) == '0)
  else $error("grace compare differs from the plain compare");

  // Each bit flags one position
  logic [Jobs-1:0] bad_fill;
  logic [Jobs-1:0] bad_marks;
  logic [Jobs-1:0] bad_prefix;
  logic [Jobs-1:0] bad_order;
  logic [Jobs-1:0] bad_slot;
  logic [Jobs-1:0] bad_select;

  always_comb begin
    bad_fill   = '0;
    bad_prefix = '0;
    bad_order  = '0;
    bad_slot   = '0;
    bad_select = '0;
    bad_marks  = (due_q | killed_q | behind_q | named_q) & ~valid_q;
    for (int unsigned i = 0; i < Jobs; i++) begin
      bad_fill[i] = valid_q[i] != (i < level_q);
      bad_select[i] =
          !$onehot0({take_new[i], from_ahead[i], to_same[i], from_back_one[i], from_back_two[i]});
      for (int unsigned other = i + 1; other < Jobs; other++) begin
        if (valid_q[i] && valid_q[other] && job_q[i].slot == job_q[other].slot) begin
          bad_slot[i] = 1'b1;
        end
      end
    end
    for (int unsigned i = 0; i + 1 < Jobs; i++) begin
      // A probe whose submit then fails its lead check can carry a key outside
      // the window, so the insertion marks form a prefix only when used.
      bad_prefix[i] = (due_q[i+1] && !due_q[i]) || (insert && behind_q[i+1] && !behind_q[i]);
      bad_order[i] = valid_q[i+1] && !due_q[i] && !due_q[i+1] &&
          !key_at_or_before(job_q[i].key, job_q[i+1].key);
    end
  end

  // Slot of the job that loaded the offer, to check that it stays the head
  logic [SlotW-1:0] offered_slot_q;

  always_ff @(posedge clk_i) begin
    if (load_o) begin
      offered_slot_q <= load_slot_o;
    end
  end

  assert property (level_q <= LevelW'(Jobs) && bad_fill == '0)
  else $error("queue level %0d does not match its entries %b", level_q, valid_q);

  assert property (bad_marks == '0)
  else $error("marks past the last entry: %b", bad_marks);

  assert property (bad_prefix == '0)
  else $error("due marks or insertion marks not a prefix of the queue: %b", bad_prefix);

  assert property (bad_order == '0)
  else $error("keys of unmarked entries out of window order: %b", bad_order);

  assert property (bad_slot == '0)
  else $error("two entries hold one slot: %b", bad_slot);

  assert property (bad_select == '0)
  else $error("two entries land on one position: %b", bad_select);

  assert property ($onehot0(named_q))
  else $error("cancel probe names more than one entry: %b", named_q);

  assert property (insert |-> level_q < LevelW'(Jobs))
  else $error("insertion into a full queue");

  assert property (offered_q |-> valid_q[0] && due_q[0] && !killed_q[0]
                                && (job_q[0].slot == offered_slot_q))
  else $error("offer held by a job that is not the due head that loaded it");

  assert property (load_o |-> !fault_i && !acc_reset_i)
  else $error("offer loaded in a fault cycle or during accelerator reset");

  assert property (load_o |-> (head_leaves ? (due_now[1] && !killed_q[1])
                                           : (due_now[0] && !killed_q[0])))
  else $error("offer loaded from a job that is not due or is killed");

  assert property (load_o |-> offer_free)
  else $error("offer loaded while the register holds a job that does not start");

  assert property ($onehot0({start_i, drop_o, kill_head}))
  else $error("more than one departure at the head");

  assert property (start_i |-> offered_q && !acc_reset_i)
  else $error("start handshake without an offer");

  assert property (exec_removed_o |-> cancel)
  else $error("removal reported without a cancel");

  assert property (insert |-> $past(probe_submit) && ($past(probe_i.key) == exec_i.key))
  else $error("insertion without its probe in the cycle before");

  assert property (cancel |-> $past(probe_cancel) && ($past(probe_i.slot) == exec_i.slot))
  else $error("cancel without its probe in the cycle before");
`endif

endmodule
