// ============================================================================
// sau_l2_axi_agent.svh
// Shared L2 AXI memory agent
// ============================================================================

localparam logic [1:0] AxiOkay   = 2'b00;
localparam logic [1:0] AxiSlvErr = 2'b10;
localparam logic [1:0] AxiDecErr = 2'b11;

class l2_axi_read;

  logic [AxiIdW-1:0] id;
  line_t             line;
  longint            ar_cycle;
  longint            due;
  int unsigned       beat;
  logic [1:0]        resp       [4];
  line_data_t        data;
  l2_bus_error       error;

endclass

class l2_axi_write;

  logic [AxiIdW-1:0] id;
  line_t             line;
  longint            aw_cycle;
  int unsigned       beats;
  line_data_t        data;
  line_data_t        stale;
  logic [1:0]        bresp;
  longint            due;

endclass

// ============================================================================
// Memory agent
// ============================================================================
// Reads are returned by ID in any order, optionally interleaved beat by
// beat, after random delays. Errors are injected on chosen lines (one shot)
// or at random. A write with an error response leaves memory unchanged.
class l2_axi;

  l2_shared          sh;

  l2_axi_read        reads          [$];
  l2_axi_write       writes         [$];
  l2_axi_write       answers        [$];
  l2_axi_read        r_sel;
  l2_axi_write       b_sel;

  // Driven values
  bit                arready_drive  = 1;
  bit                awready_drive  = 1;
  bit                wready_drive   = 1;
  bit                rvalid_drive;
  bit                bvalid_drive;
  logic [AxiIdW-1:0] rid_drive;
  logic [127:0]      rdata_drive;
  logic [1:0]        rresp_drive;
  bit                rlast_drive;
  logic [AxiIdW-1:0] bid_drive;
  logic [1:0]        bresp_drive;

  // Knobs
  int unsigned       ar_ready_permille = 1000;
  int unsigned       aw_ready_permille = 1000;
  int unsigned       w_ready_permille  = 1000;
  int unsigned       r_delay_min       = 1;
  int unsigned       r_delay_max       = 1;
  int unsigned       b_delay_min       = 1;
  int unsigned       b_delay_max       = 1;
  int unsigned       r_gap_permille;
  bit                interleave;
  int unsigned       read_error_permille;
  int unsigned       write_error_permille;
  logic [1:0]        read_error_line  [line_t];
  logic [1:0]        write_error_line [line_t];
  bit                hold_reads;
  bit                hold_line        [line_t];
  bit                hold_answers;
  longint            extra_delay      [line_t];

  // Observed
  l2_axi_sample_t    last;
  bit                last_valid;
  longint unsigned   ar_count         [NumBanks];
  longint unsigned   aw_count         [NumBanks];
  longint            ar_cycle_of      [line_t];
  longint            ar_rise_of       [line_t];
  longint            last_r_cycle     [line_t];
  longint            b_cycle_of       [line_t];
  longint unsigned   r_beats;
  longint unsigned   w_beats;
  l2_bus_error       first_error;
  longint unsigned   error_count;

  function new(l2_shared sh);
    this.sh = sh;
  endfunction

  function bit idle();
    return reads.size() == 0 && writes.size() == 0 && answers.size() == 0;
  endfunction

  function void block_reset();
    reads.delete();
    writes.delete();
    answers.delete();
    r_sel        = null;
    b_sel        = null;
    rvalid_drive = 0;
    bvalid_drive = 0;
    last_valid   = 0;
  endfunction

  function bit read_open(line_t line);
    foreach (reads[i]) if (reads[i].line == line) return 1;
    return 0;
  endfunction

  function bit write_back_open(line_t line);
    foreach (writes[i]) if (writes[i].line == line) return 1;
    foreach (answers[i]) if (answers[i].line == line) return 1;
    return 0;
  endfunction

  function void note_error(l2_bus_error error);
    error_count++;
    if (first_error == null) first_error = error;
    sh.bus_errors.push_back(error);
  endfunction

  // ==========================================================================
  // Observation
  // ==========================================================================
  function void observe(longint cycle, l2_axi_sample_t a);
    sh.check(a.rready === 1'b1 && a.bready === 1'b1, "RREADY or BREADY low out of reset");

    // Payloads hold while valid waits for ready
    if (last_valid) begin
      if (last.arvalid === 1'b1 && !last.arready)
        sh.check(a.arvalid === 1'b1 && a.arid == last.arid && a.araddr == last.araddr,
                 "AR withdrawn or changed before ARREADY");
      if (last.awvalid === 1'b1 && !last.awready)
        sh.check(a.awvalid === 1'b1 && a.awid == last.awid && a.awaddr == last.awaddr,
                 "AW withdrawn or changed before AWREADY");
      if (last.wvalid === 1'b1 && !last.wready)
        sh.check(a.wvalid === 1'b1 && a.wdata == last.wdata && a.wlast == last.wlast,
                 "W withdrawn or changed before WREADY");
    end
    sh.check(!$isunknown(a.arvalid) && !$isunknown(a.awvalid) && !$isunknown(a.wvalid),
             "AXI valid unknown");

    // First cycle of each AR, which may wait for ARREADY
    if (a.arvalid === 1'b1 && !(last_valid && last.arvalid === 1'b1 && !last.arready))
      ar_rise_of[line_t'(a.araddr[31:6])] = cycle;

    if (a.arvalid === 1'b1 && a.arready) read_address(cycle, a);
    if (a.awvalid === 1'b1 && a.awready) write_address(cycle, a);
    if (a.wvalid === 1'b1 && a.wready) write_beat(cycle, a);
    if (rvalid_drive && a.rready === 1'b1) read_beat_sent(cycle);
    if (bvalid_drive && a.bready === 1'b1) answer_sent(cycle);

    last       = a;
    last_valid = 1;
  endfunction

  function void read_address(longint cycle, l2_axi_sample_t a);
    l2_axi_read  read = new();
    line_t       line = a.araddr[31:6];
    logic [1:0]  code = AxiOkay;
    int unsigned bad_beat;

    sh.check(a.arlen == 8'd3 && a.arsize == 3'd4 && a.arburst == 2'd1 && a.arlock == 1'b0 &&
             a.arcache == 4'h3 && a.arprot == 3'd0 && a.arqos == 4'd0 && a.araddr[5:0] == '0,
             $sformatf("AR 0x%08h: len %0d size %0d burst %0d lock %b cache 0x%0h prot %0d qos %0d",
                       a.araddr, a.arlen, a.arsize, a.arburst, a.arlock, a.arcache, a.arprot, a.arqos));
    sh.check(a.arid[4:3] == a.araddr[7:6], $sformatf("AR 0x%08h with ID 0x%02h of another bank",
                                                     a.araddr, a.arid));
    foreach (reads[i]) begin
      if (reads[i].id == a.arid) sh.fail($sformatf("AR ID 0x%02h reused before its read ended", a.arid));
      if (reads[i].line == line) sh.fail($sformatf("AR 0x%08h while a fill of the line is open", a.araddr));
    end
    sh.check(!write_back_open(line),
             $sformatf("AR 0x%08h while a write-back of the line is unanswered", a.araddr));

    read.id       = a.arid;
    read.line     = line;
    read.ar_cycle = cycle;
    read.due      = cycle + $urandom_range(r_delay_max, r_delay_min);
    if (extra_delay.exists(line)) read.due += extra_delay[line];
    read.data     = sh.mem.read(line);
    if (read_error_line.exists(line)) begin
      code = read_error_line[line];
      read_error_line.delete(line);
    end else if (read_error_permille > 0 && $urandom_range(999) < read_error_permille) begin
      code = $urandom_range(1) ? AxiSlvErr : AxiDecErr;
    end
    bad_beat = $urandom_range(3);
    for (int b = 0; b < 4; b++) read.resp[b] = (b == bad_beat) ? code : AxiOkay;
    if (code != AxiOkay) begin
      read.error             = new();
      read.error.line        = line;
      read.error.decode      = code == AxiDecErr;
      read.error.issue_cycle = cycle;
      read.error.end_cycle   = Never;
      note_error(read.error);
      read.data[128*bad_beat+:128] = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
    reads.push_back(read);
    ar_count[int'(a.araddr[7:6])]++;
    ar_cycle_of[line] = cycle;
  endfunction

  function void write_address(longint cycle, l2_axi_sample_t a);
    l2_axi_write write = new();
    line_t       line = a.awaddr[31:6];
    sh.check(a.awlen == 8'd3 && a.awsize == 3'd4 && a.awburst == 2'd1 && a.awlock == 1'b0 &&
             a.awcache == 4'h3 && a.awprot == 3'd0 && a.awqos == 4'd0 && a.awaddr[5:0] == '0,
             $sformatf("AW 0x%08h: len %0d size %0d burst %0d lock %b cache 0x%0h prot %0d qos %0d",
                       a.awaddr, a.awlen, a.awsize, a.awburst, a.awlock, a.awcache, a.awprot, a.awqos));
    sh.check(a.awid[4:3] == a.awaddr[7:6], $sformatf("AW 0x%08h with ID 0x%02h of another bank",
                                                     a.awaddr, a.awid));
    foreach (writes[i])
      if (writes[i].id == a.awid) sh.fail($sformatf("AW ID 0x%02h reused before its write ended", a.awid));
    foreach (answers[i])
      if (answers[i].id == a.awid) sh.fail($sformatf("AW ID 0x%02h reused before its B", a.awid));
    sh.check(!write_back_open(line), $sformatf("AW 0x%08h while a write-back of the line is open",
                                               a.awaddr));
    write.id       = a.awid;
    write.line     = line;
    write.aw_cycle = cycle;
    writes.push_back(write);
    aw_count[int'(a.awaddr[7:6])]++;
  endfunction

  function void write_beat(longint cycle, l2_axi_sample_t a);
    l2_axi_write write;
    w_beats++;
    foreach (writes[i]) begin
      if (writes[i].beats < 4) begin
        write = writes[i];
        break;
      end
    end
    if (write == null) begin
      sh.fail("W beat with no AW accepted for it");
      return;
    end
    sh.check(a.wstrb == '1 && a.wlast === (write.beats == 3),
             $sformatf("W beat %0d of 0x%08h: strobes 0x%04h last %b", write.beats,
                       line_address(write.line), a.wstrb, a.wlast));
    write.data[128*write.beats+:128] = a.wdata;
    write.beats++;
    if (write.beats < 4) return;

    writes.delete(0);
    write.bresp = AxiOkay;
    if (write_error_line.exists(write.line)) begin
      write.bresp = write_error_line[write.line];
      write_error_line.delete(write.line);
    end else if (write_error_permille > 0 && $urandom_range(999) < write_error_permille) begin
      write.bresp = $urandom_range(1) ? AxiSlvErr : AxiDecErr;
    end
    write.stale = sh.mem.read(write.line);
    if (write.bresp == AxiOkay) sh.mem.write(write.line, write.data);
    write.due = cycle + $urandom_range(b_delay_max, b_delay_min);
    answers.push_back(write);
  endfunction

  function void read_beat_sent(longint cycle);
    r_beats++;
    r_sel.beat++;
    if (r_sel.beat < 4) return;
    last_r_cycle[r_sel.line] = cycle;
    if (r_sel.error != null) r_sel.error.end_cycle = cycle;
    foreach (reads[i]) begin
      if (reads[i] == r_sel) begin
        reads.delete(i);
        break;
      end
    end
    r_sel = null;
  endfunction

  function void answer_sent(longint cycle);
    b_cycle_of[b_sel.line] = cycle;
    if (b_sel.bresp != AxiOkay) begin
      l2_bus_error error = new();
      error.line        = b_sel.line;
      error.writeback   = 1;
      error.decode      = b_sel.bresp == AxiDecErr;
      error.issue_cycle = b_sel.aw_cycle;
      error.end_cycle   = cycle;
      note_error(error);
      sh.model.lost_writeback(b_sel.line, b_sel.stale, b_sel.aw_cycle, cycle, !sh.clean_issued);
    end
    foreach (answers[i]) begin
      if (answers[i] == b_sel) begin
        answers.delete(i);
        break;
      end
    end
    b_sel = null;
  endfunction

  // ==========================================================================
  // Planning
  // ==========================================================================
  function bit chance(int unsigned permille);
    return permille >= 1000 || $urandom_range(999) < permille;
  endfunction

  function void plan(longint next_cycle);
    arready_drive = chance(ar_ready_permille);
    awready_drive = chance(aw_ready_permille);
    wready_drive  = chance(w_ready_permille);

    // Read data
    if (r_sel != null && r_sel.beat > 0 && interleave && $urandom_range(3) == 0) r_sel = null;
    if (r_sel == null && !hold_reads) begin
      l2_axi_read ready[$];
      foreach (reads[i]) begin
        if (reads[i].due <= next_cycle && !hold_line.exists(reads[i].line)) ready.push_back(reads[i]);
      end
      foreach (ready[i]) begin
        if (ready[i].beat > 0 && !interleave) begin
          r_sel = ready[i];
          break;
        end
      end
      if (r_sel == null && ready.size() > 0) r_sel = ready[$urandom_range(ready.size() - 1)];
    end
    rvalid_drive = r_sel != null && !hold_reads && (r_gap_permille == 0 || !chance(r_gap_permille));
    if (r_sel != null) begin
      rid_drive   = r_sel.id;
      rdata_drive = r_sel.data[128*r_sel.beat+:128];
      rresp_drive = r_sel.resp[r_sel.beat];
      rlast_drive = r_sel.beat == 3;
    end else begin
      rid_drive   = '0;
      rdata_drive = '0;
      rresp_drive = '0;
      rlast_drive = 0;
    end

    // Write responses
    if (b_sel == null && !hold_answers) begin
      l2_axi_write ready[$];
      foreach (answers[i]) if (answers[i].due <= next_cycle) ready.push_back(answers[i]);
      if (ready.size() > 0) b_sel = ready[$urandom_range(ready.size() - 1)];
    end
    bvalid_drive = b_sel != null;
    bid_drive    = b_sel != null ? b_sel.id : '0;
    bresp_drive  = b_sel != null ? b_sel.bresp : '0;
  endfunction

endclass
