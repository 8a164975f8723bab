// ============================================================================
// sau_ram_1r1w.sv
// One-read one-write RAM, flops or register-file macros
// ============================================================================
module sau_ram_1r1w #(
  parameter  int unsigned Depth = 512,
  parameter  int unsigned Width = 64,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,

  // Read port
  input  logic             rd_en_i,
  input  logic [AddrW-1:0] rd_addr_i,
  output logic [Width-1:0] rd_data_o,

  // Write port
  input  logic             wr_en_i,
  input  logic [AddrW-1:0] wr_addr_i,
  input  logic [Width-1:0] wr_data_i
);

  // ==========================================================================
  // Implementation choice
  // ==========================================================================
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit          UseMacro      = (Depth * Width) >= FlopLimitBits;

  localparam int unsigned MacroDepth    = 128;
  localparam int unsigned MacroWidth    = 64;
  localparam int unsigned MacroAddrW    = 7;

  // A 64-row array takes the smaller macro, tiled by width only
  localparam int unsigned ShallowDepth  = 64;
  localparam bit          UseShallow    = UseMacro && (Depth == ShallowDepth);

  if (UseShallow) begin : g_shallow_macro

    // ========================================================================
    // 64-row register-file macros, tiled by width
    // ========================================================================
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadW    = Columns * MacroWidth;

    logic [PadW-1:0] wr_data_padded;
    logic [PadW-1:0] rd_data_padded;

    always_comb begin
      wr_data_padded            = '0;
      wr_data_padded[Width-1:0] = wr_data_i;
    end

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .rdata_out(rd_data_padded[column*MacroWidth+:MacroWidth]),
        .wen_in   (wr_en_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_padded[column*MacroWidth+:MacroWidth]),
        .wmask_in ({MacroWidth{1'b1}})
      );
    end

    assign rd_data_o = rd_data_padded[Width-1:0];

    if (PadW > Width) begin : g_pad_unused
      logic unused_pad;
      assign unused_pad = ^rd_data_padded[PadW-1:Width];
    end

  end else if (UseMacro) begin : g_macro

    // ========================================================================
    // Register-file macros, tiled by depth and width
    // ========================================================================
    localparam int unsigned Tiles   = Depth / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadW    = Columns * MacroWidth;
    localparam int unsigned TileW   = (Tiles > 1) ? $clog2(Tiles) : 1;

    logic [      PadW-1:0] wr_data_padded;
    logic [      PadW-1:0] tile_data      [Tiles];
    logic [MacroAddrW-1:0] rd_row;
    logic [MacroAddrW-1:0] wr_row;
    logic [     TileW-1:0] rd_tile;
    logic [     TileW-1:0] wr_tile;
    logic [      PadW-1:0] rd_data_padded;

    if ((Depth % MacroDepth) != 0) begin : g_bad_depth
      $error("sau_ram_1r1w: a macro-mapped depth must be 64 or a multiple of 128");
    end

    assign rd_row = rd_addr_i[MacroAddrW-1:0];
    assign wr_row = wr_addr_i[MacroAddrW-1:0];

    if (Tiles > 1) begin : g_tile_select
      assign rd_tile = rd_addr_i[AddrW-1:MacroAddrW];
      assign wr_tile = wr_addr_i[AddrW-1:MacroAddrW];
    end else begin : g_single_tile
      assign rd_tile = '0;
      assign wr_tile = '0;
    end

    always_comb begin
      wr_data_padded            = '0;
      wr_data_padded[Width-1:0] = wr_data_i;
    end

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      localparam logic [TileW-1:0] TileIndex = TileW'(unsigned'(tile));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .rdata_out(tile_data[tile][column*MacroWidth+:MacroWidth]),
          .wen_in   (wr_en_i && (wr_tile == TileIndex)),
          .ren_in   (rd_en_i && (rd_tile == TileIndex)),
          .raddr_in (rd_row),
          .waddr_in (wr_row),
          .wdata_in (wr_data_padded[column*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
        );
      end
    end

    // Output tile select
    // The select is a pipeline copy of the address and has no reset, because
    // the output is defined only in the cycle after a read. Each tile is
    // matched against it, so a select past the last tile reads zero rather
    // than an element outside the array. A single tile needs no select.
    if (Tiles > 1) begin : g_read_select
      logic [TileW-1:0] rd_tile_q;

      always_ff @(posedge clk_i) begin
        rd_tile_q <= rd_tile;
      end

      always_comb begin
        rd_data_padded = '0;
        for (int unsigned tile = 0; tile < Tiles; tile++) begin
          if (rd_tile_q == TileW'(tile)) begin
            rd_data_padded = tile_data[tile];
          end
        end
      end
    end else begin : g_read_single
      assign rd_data_padded = tile_data[0];
    end

    assign rd_data_o = rd_data_padded[Width-1:0];

    // Columns past Width are padding
    if (PadW > Width) begin : g_pad_unused
      logic unused_pad;
      assign unused_pad = ^rd_data_padded[PadW-1:Width];
    end

  end else begin : g_flop

    // ========================================================================
    // Flop array
    // ========================================================================
    logic [Width-1:0] mem_q     [Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // The array is read before the write of the same edge, as in the macro,
    // so a read of the word being written returns the old contents.
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  if (Depth < 2 ** AddrW) begin : g_addr_range
    a_rd_addr_range :
    assert property (@(posedge clk_i) rd_en_i |-> rd_addr_i < AddrW'(Depth))
    else $error("read address %0d out of range", rd_addr_i);

    a_wr_addr_range :
    assert property (@(posedge clk_i) wr_en_i |-> wr_addr_i < AddrW'(Depth))
    else $error("write address %0d out of range", wr_addr_i);
  end

  a_rd_addr_known :
  assert property (@(posedge clk_i) rd_en_i |-> !$isunknown(rd_addr_i))
  else $error("read address unknown");

  a_wr_addr_known :
  assert property (@(posedge clk_i) wr_en_i |-> !$isunknown(wr_addr_i))
  else $error("write address unknown");
`endif

endmodule
