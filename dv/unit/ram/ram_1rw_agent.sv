// ============================================================================
// ram_1rw_agent.sv
// Random traffic and read check of one one-port RAM
// ============================================================================
module ram_1rw_agent #(
  parameter int unsigned Depth  = 256,
  parameter int unsigned Width  = 256,
  parameter int unsigned Cycles = 3000
) (
  input  logic        clk,
  output int unsigned passed,
  output int unsigned failed,
  output logic        done
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned WordsW = (Width + 31) / 32 * 32;

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wr_data;
  logic [Width-1:0] rd_data;

  logic [Width-1:0] model    [Depth];
  logic [Width-1:0] expected;
  logic             pending;

  sau_ram_1rw #(
    .Depth(Depth),
    .Width(Width)
  ) u_ram (
    .clk_i    (clk),
    .en_i     (en),
    .we_i     (we),
    .addr_i   (addr),
    .wr_data_i(wr_data),
    .rd_data_o(rd_data)
  );

  function automatic logic [Width-1:0] random_word();
    logic [WordsW-1:0] word;

    for (int unsigned index = 0; index < WordsW; index += 32) begin
      word[index+:32] = $urandom;
    end
    return word[Width-1:0];
  endfunction

  // Read data is checked one cycle after its read, at the falling edge
  task automatic check_read();
    if (pending) begin
      if (rd_data === expected) begin
        passed++;
      end else begin
        failed++;
        $error("%0d x %0d one-port RAM: read %h, expected %h", Depth, Width, rd_data, expected);
      end
    end
  endtask

  initial begin
    passed  = 0;
    failed  = 0;
    done    = 1'b0;
    pending = 1'b0;
    en      = 1'b0;
    we      = 1'b0;
    addr    = '0;
    wr_data = '0;

    // Fill
    for (int unsigned row = 0; row < Depth; row++) begin
      @(negedge clk);
      en           = 1'b1;
      we           = 1'b1;
      addr         = AddrW'(row);
      wr_data      = random_word();
      model[row]   = wr_data;
    end

    // Random reads and writes, with idle cycles
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      check_read();
      pending = 1'b0;
      en      = ($urandom_range(3) != 0);
      we      = ($urandom_range(1) != 0);
      addr    = AddrW'($urandom_range(Depth - 1));
      wr_data = random_word();
      if (en && we) begin
        model[addr] = wr_data;
      end else if (en) begin
        expected = model[addr];
        pending  = 1'b1;
      end
    end

    @(negedge clk);
    check_read();
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
