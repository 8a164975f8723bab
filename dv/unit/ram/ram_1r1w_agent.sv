// ============================================================================
// ram_1r1w_agent.sv
// Random traffic and read check of one 1R1W RAM
// ============================================================================
module ram_1r1w_agent #(
  parameter int unsigned Depth  = 64,
  parameter int unsigned Width  = 64,
  parameter int unsigned Cycles = 3000
) (
  input  logic        clk,
  output int unsigned passed,
  output int unsigned failed,
  output logic        done
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned WordsW = (Width + 31) / 32 * 32;

  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [Width-1:0] rd_data;
  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [Width-1:0] wr_data;

  logic [Width-1:0] model    [Depth];
  logic [Width-1:0] expected;
  logic             pending;

  sau_ram_1r1w #(
    .Depth(Depth),
    .Width(Width)
  ) u_ram (
    .clk_i    (clk),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_data),
    .wr_en_i  (wr_en),
    .wr_addr_i(wr_addr),
    .wr_data_i(wr_data)
  );

  function automatic logic [Width-1:0] random_word();
    logic [WordsW-1:0] word;

    for (int unsigned index = 0; index < WordsW; index += 32) begin
      word[index+:32] = $urandom;
    end
    return word[Width-1:0];
  endfunction

  task automatic check_read();
    if (pending) begin
      if (rd_data === expected) begin
        passed++;
      end else begin
        failed++;
        $error("%0d x %0d 1R1W RAM: read %h, expected %h", Depth, Width, rd_data, expected);
      end
    end
  endtask

  initial begin
    passed  = 0;
    failed  = 0;
    done    = 1'b0;
    pending = 1'b0;
    rd_en   = 1'b0;
    rd_addr = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;

    // Fill
    for (int unsigned row = 0; row < Depth; row++) begin
      @(negedge clk);
      wr_en      = 1'b1;
      wr_addr    = AddrW'(row);
      wr_data    = random_word();
      model[row] = wr_data;
    end

    // Random traffic
    // A read of the row written on the same edge returns the old word. A
    // quarter of the reads are aimed at that row.
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      check_read();
      pending = 1'b0;
      wr_en   = ($urandom_range(2) != 0);
      wr_addr = AddrW'($urandom_range(Depth - 1));
      wr_data = random_word();
      rd_en   = ($urandom_range(3) != 0);
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : AddrW'($urandom_range(Depth - 1));
      if (rd_en) begin
        expected = model[rd_addr];
        pending  = 1'b1;
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
      end
    end

    @(negedge clk);
    check_read();
    rd_en = 1'b0;
    wr_en = 1'b0;
    done  = 1'b1;
  end

endmodule
