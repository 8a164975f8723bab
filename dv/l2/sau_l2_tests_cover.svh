// ============================================================================
// sau_l2_tests_cover.svh
// Shared L2 directed tests for cover points
// ============================================================================

// ============================================================================
// Every opcode and size on a miss, then on a hit
// ============================================================================
class l2_test_cover_access extends l2_test;

  localparam int unsigned Kinds = 23;

  function new(l2_env env);
    super.new(env);
  endfunction

  function l2_item access(int unsigned kind, line_t line);
    int unsigned port = NumCores + kind % 4;
    if (kind < 20) begin
      logic        size64 = kind[0];
      logic [4:0]  op = 5'(kind / 2);
      logic [31:0] addr = line_address(line) + 32'(8 * (kind % 8)) + (size64 ? 32'd0 : 32'(4 * (kind / 8 % 2)));
      return send(port, op, addr, size64, '1, random_data());
    end
    case (kind)
      20:      return send(port, L2_READ, line_address(line) + 32'h10, 0, 16'h0ff0);
      21:      return send(port, L2_READ_LINE, line_address(line));
      default: return send(port, L2_WRITE, line_address(line) + 32'h20, 0, 16'hf00f, random_data());
    endcase
  endfunction

  task body();
    line_t           lines [Kinds];
    l2_item          items [$];
    longint unsigned reads;

    for (int k = 0; k < Kinds; k++) lines[k] = line_at(k % NumBanks, 24 + k / NumBanks, 3);

    // One fill read per cold line
    reads = env.axi.ar_count.sum();
    for (int k = 0; k < Kinds; k++) items.push_back(access(k, lines[k]));
    wait_items(items);
    foreach (items[i]) expect_status(items[i], L2_ST_OK, "access on a miss");
    measure("fill reads of the cold accesses", longint'(env.axi.ar_count.sum() - reads), Kinds);
    quiesce();

    // Same lines, now resident
    items.delete();
    reads = env.axi.ar_count.sum();
    for (int k = 0; k < Kinds; k++) items.push_back(access(k, lines[k]));
    wait_items(items);
    foreach (items[i]) expect_status(items[i], L2_ST_OK, "access on a hit");
    measure("fill reads of the resident accesses", longint'(env.axi.ar_count.sum() - reads), 0);
  endtask

endclass

// ============================================================================
// All four banks answer one port in one cycle
// ============================================================================
// Port 16 writes one line of each bank while a different core holds a copy
// of each line and takes no beats. The four writes park on their
// invalidations, and the four cores take their invalidations in one cycle.
class l2_test_cover_four_banks extends l2_test;

  localparam int unsigned Writer = 16;

  function new(l2_env env);
    super.new(env);
  endfunction

  task body();
    line_t  lines [NumBanks];
    l2_item items [$];
    l2_item writes[NumBanks];
    longint release_cycle;

    for (int b = 0; b < NumBanks; b++) begin
      lines[b] = line_at(b, 33, 4);
      items.push_back(send(2 * b + 1, L2_READ_LINE, line_address(lines[b])));
    end
    wait_items(items);
    quiesce();

    for (int b = 0; b < NumBanks; b++) env.ports[2*b+1].hold_ready = 1;
    for (int b = 0; b < NumBanks; b++)
      writes[b] = send(Writer, L2_WRITE, line_address(lines[b]), 0, '1, random_data());
    env.wait_cycles(40);
    foreach (writes[b]) check(!writes[b].answered, $sformatf("%s answered before its invalidation was taken",
                                                             writes[b].image()));

    release_cycle = env.cycle;
    for (int b = 0; b < NumBanks; b++) env.ports[2*b+1].hold_ready = 0;
    foreach (writes[b]) wait_item(writes[b], 200);
    foreach (writes[b]) begin
      expect_status(writes[b], L2_ST_OK, "write behind its invalidation");
      check(writes[b].first_accept > release_cycle, $sformatf("%s answered at %0d, before the invalidation at %0d",
                                                            writes[b].image(), writes[b].first_accept,
                                                            release_cycle));
      check(!l1_valid(2 * b + 1, lines[b]), $sformatf("core %0d keeps line 0x%07h after the write", 2 * b + 1,
                                                     lines[b]));
    end
  endtask

endclass

// ============================================================================
// Clean-all and flush-all over dirty and shared lines
// ============================================================================
// The clean tracker carries no sharer vector, so a clean step over a shared
// line is sampled here from the ports: the walk has passed the line and its
// sharer still holds a valid copy.
class l2_test_cover_walk extends l2_test;

  localparam int unsigned Sharer = 3;
  localparam int unsigned Writer = 17;

  l2_bank_coverage walk_cov;

  function new(l2_env env);
    super.new(env);
    walk_cov = new();
  endfunction

  function bit written_back(line_t line, longint since);
    return env.axi.b_cycle_of.exists(line) && env.axi.b_cycle_of[line] > since;
  endfunction

  task make_lines(line_t dirty, line_t shared_line, line_t both);
    l2_item items[$];
    items.push_back(send(Sharer, L2_READ_LINE, line_address(shared_line)));
    items.push_back(send(Sharer, L2_READ_LINE, line_address(both)));
    wait_items(items);
    items.delete();
    items.push_back(send(Writer, L2_WRITE, line_address(dirty), 0, '1, random_data()));
    items.push_back(send(Sharer, L2_WRITE, line_address(both) + 32'h10, 0, 16'h00ff, random_data(),
                         l1_valid(Sharer, both)));
    wait_items(items);
    foreach (items[i]) expect_status(items[i], L2_ST_OK, "write ahead of the walk");
    quiesce();
  endtask

  task body();
    line_t  dirty = line_at(1, 40, 6);
    line_t  shared_line = line_at(1, 41, 6);
    line_t  both = line_at(1, 42, 6);
    longint start;

    // Clean-all
    make_lines(dirty, shared_line, both);
    check(l1_valid(Sharer, both), "the sharer lost its copy to its own write with keep");
    start = env.cycle;
    maintenance(1);
    write_reg(RegIrqStatus, 32'h1);
    check(written_back(dirty, start), "clean-all left a dirty line unwritten");
    check(written_back(both, start), "clean-all left a dirty shared line unwritten");
    check(!written_back(shared_line, start), "clean-all wrote back a clean line");
    check(l1_valid(Sharer, shared_line) && l1_valid(Sharer, both), "clean-all took a copy from its sharer");
    if (l1_valid(Sharer, shared_line)) walk_cov.l2_walk_cg.sample(L2_WALK_CLEAN, L2_LINE_SHARED);
    quiesce();

    // Flush-all
    make_lines(dirty, shared_line, both);
    start = env.cycle;
    maintenance(2);
    write_reg(RegIrqStatus, 32'h1);
    check(written_back(dirty, start), "flush-all left a dirty line unwritten");
    check(written_back(both, start), "flush-all left a dirty shared line unwritten");
    check(!written_back(shared_line, start), "flush-all wrote back a clean line");
    check(!l1_valid(Sharer, shared_line) && !l1_valid(Sharer, both), "a sharer keeps its copy after flush-all");
  endtask

endclass

// ============================================================================
// Port reset at every point of a request's life
// ============================================================================
// A line read of a resident line, or a miss held at the memory port, is
// handed over alone, and the port reset is planned a growing number of
// cycles after the request. The delays pass a hit through its queue,
// admission, decision, data stages and output queue.
class l2_test_cover_port_reset extends l2_test;

  localparam int unsigned Port = 18;

  function new(l2_env env);
    super.new(env);
  endfunction

  task reset_after(l2_item item, int unsigned delay, int unsigned length);
    longint begin_cycle;
    env.wait_cycles(delay);
    env.port_reset_left[Port] = length;
    env.port_resets++;
    while (!env.ports[Port].in_reset) @(env.cycle_done);
    begin_cycle = env.cycle;
    $display("port reset %0d cycles after the handshake", begin_cycle - item.hs);
    while (env.ports[Port].in_reset) @(env.cycle_done);
    check(item.hs >= 0 ? !item.answered || item.done_cycle < begin_cycle : !item.answered,
          $sformatf("%s answered after its port reset began in %0d", item.image(), begin_cycle));
  endtask

  task after_reset(l2_item lost, line_t line);
    l2_item again;
    again = send(Port, L2_READ, line_address(line), 0, '1);
    again.tag       = lost.tag;
    again.fixed_tag = 1;
    wait_item(again);
    expect_status(again, L2_ST_OK, "request with the tag of one lost to a port reset");
    quiesce();
  endtask

  task body();
    line_t  resident = line_at(2, 50, 7);
    line_t  cold = line_at(3, 51, 7);
    l2_item item;
    warm('{resident});

    // Hit, reset at each delay
    for (int unsigned delay = 1; delay <= 10; delay++) begin
      item = send(Port, L2_READ_LINE, line_address(resident));
      reset_after(item, delay, 1 + delay % 2);
      after_reset(item, resident);
    end

    // Miss parked on its fill
    env.axi.hold_reads = 1;
    item = send(Port, L2_READ_LINE, line_address(cold));
    reset_after(item, 12, 2);
    env.axi.hold_reads = 0;
    after_reset(item, cold);
  endtask

endclass

// ============================================================================
// Test by name
// ============================================================================
function automatic l2_test create_cover_test(string name, l2_env env);
  l2_test_cover_access     cover_access;
  l2_test_cover_four_banks cover_four_banks;
  l2_test_cover_walk       cover_walk;
  l2_test_cover_port_reset cover_port_reset;
  case (name)
    "l2_cover_access":     begin cover_access = new(env); return cover_access; end
    "l2_cover_four_banks": begin cover_four_banks = new(env); return cover_four_banks; end
    "l2_cover_walk":       begin cover_walk = new(env); return cover_walk; end
    "l2_cover_port_reset": begin cover_port_reset = new(env); return cover_port_reset; end
    default:               return null;
  endcase
endfunction
