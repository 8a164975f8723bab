// ============================================================================
// sau_ram_1rw.sv
// One-port RAM, flops or one-port macros
// ============================================================================
module sau_ram_1rw #(
  parameter  int unsigned Depth = 256,
  parameter  int unsigned Width = 256,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wr_data_i,
  output logic [Width-1:0] rd_data_o
);

  // ==========================================================================
  // Implementation choice
  // ==========================================================================
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit          UseMacro      = (Depth * Width) > FlopLimitBits;

  // Depths that are a multiple of 256 take the data macro, all others the
  // 64-row tag macro. A depth below 64 leaves rows of its macro unused.
  localparam int unsigned MacroWidth    = 256;
  localparam bit          UseDataMacro  = (Depth % 256) == 0;
  localparam int unsigned MacroDepth    = UseDataMacro ? 256 : 64;
  localparam int unsigned MacroAddrW    = UseDataMacro ? 8 : 6;

  if (UseMacro) begin : g_macro

    // ========================================================================
    // One-port macros, tiled by depth and width
    // ========================================================================
    localparam int unsigned Tiles   = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadW    = Columns * MacroWidth;
    localparam int unsigned TileW   = (Tiles > 1) ? $clog2(Tiles) : 1;
    localparam int unsigned RowW    = (AddrW < MacroAddrW) ? AddrW : MacroAddrW;

    logic [      PadW-1:0] wr_data_padded;
    logic [      PadW-1:0] tile_data      [Tiles];
    logic [MacroAddrW-1:0] row;
    logic [     TileW-1:0] tile;
    logic [      PadW-1:0] rd_data_padded;

    if ((Depth > MacroDepth) && ((Depth % MacroDepth) != 0)) begin : g_bad_depth
      $error("sau_ram_1rw: no one-port macro fits %0d x %0d, a depth over 64 must be a multiple of 64",
             Depth, Width);
    end

    always_comb begin
      row           = '0;
      row[RowW-1:0] = addr_i[RowW-1:0];
    end

    always_comb begin
      wr_data_padded            = '0;
      wr_data_padded[Width-1:0] = wr_data_i;
    end

    if (Tiles > 1) begin : g_tile_select
      assign tile = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_single_tile
      assign tile = '0;
    end

    for (genvar tile_index = 0; tile_index < Tiles; tile_index++) begin : g_tile
      localparam logic [TileW-1:0] TileIndex = TileW'(unsigned'(tile_index));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (UseDataMacro) begin : g_data
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && (tile == TileIndex)),
            .we_in  (we_i),
            .addr_in(row),
            .wd_in  (wr_data_padded[column*MacroWidth+:MacroWidth]),
            .rd_out (tile_data[tile_index][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_tag
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && (tile == TileIndex)),
            .we_in  (we_i),
            .addr_in(row),
            .wd_in  (wr_data_padded[column*MacroWidth+:MacroWidth]),
            .rd_out (tile_data[tile_index][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Output tile select
    // The select is loaded on reads only, so it still names the tile of the
    // last read when a write follows. It has no reset, because the output is
    // defined only in the cycle after a read.
    if (Tiles > 1) begin : g_read_select
      logic [TileW-1:0] rd_tile_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          rd_tile_q <= tile;
        end
      end

      always_comb begin
        rd_data_padded = '0;
        for (int unsigned index = 0; index < Tiles; index++) begin
          if (rd_tile_q == TileW'(index)) begin
            rd_data_padded = tile_data[index];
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
      if (en_i && we_i) begin
        mem_q[addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rd_data_q <= mem_q[addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  if (Depth < 2 ** AddrW) begin : g_addr_range
    a_addr_range :
    assert property (@(posedge clk_i) en_i |-> addr_i < AddrW'(Depth))
    else $error("address %0d out of range", addr_i);
  end

  a_access_known :
  assert property (@(posedge clk_i) en_i |-> !$isunknown({we_i, addr_i}))
  else $error("write enable or address unknown");
`endif

endmodule
