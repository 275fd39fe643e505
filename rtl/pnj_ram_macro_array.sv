module pnj_ram_macro_array #(
    parameter int unsigned Depth = 4096,
    parameter int unsigned Width = 40,
    parameter int unsigned TileRows = 4,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o,
    output logic                 rparity_o
);

  // macro choice
  localparam int unsigned KindNarrow = 0;
  localparam int unsigned KindWide = 1;
  localparam int unsigned KindRegfile = 2;

  // Shallow narrow arrays take the 128x64 register file, used as a single port. Other arrays take
  // whichever of the 2048x39 and 256x256 tilings has less macro area (3,354 and 2,752 um2 each).
  localparam int unsigned NarrowCount = ((Width + 38) / 39) * ((Depth + 2047) / 2048);
  localparam int unsigned WideCount = ((Width + 255) / 256) * ((Depth + 255) / 256);
  localparam int unsigned Kind = (Width < 128 && Depth <= 256) ? KindRegfile :
      (WideCount * 2752 < NarrowCount * 3354) ? KindWide : KindNarrow;

  // macro rows, grouped in tiles
  localparam int unsigned MacroDepth = (Kind == KindNarrow) ? 2048 : (Kind == KindWide) ? 256 : 128;
  localparam int unsigned MacroWidth = (Kind == KindNarrow) ? 39 : (Kind == KindWide) ? 256 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned TiledWidth = Columns * MacroWidth;
  localparam int unsigned SelectWidth = $clog2(TileRows);
  localparam int unsigned Tiles = (Rows + TileRows - 1) / TileRows;
  localparam int unsigned IndexWidth = (Tiles > 1) ? $clog2(Tiles) : 1;
  localparam int unsigned RowWidth = SelectWidth + IndexWidth;

  logic [MacroAddrWidth-1:0] macro_addr;
  logic [      RowWidth-1:0] row;
  logic [    TiledWidth-1:0] tiled_wdata;
  logic [         Width-1:0] tile_rdata  [Tiles];
  logic [         Tiles-1:0] tile_parity;

  if (Rows > 1) begin : gen_row_select
    assign macro_addr = addr_i[MacroAddrWidth-1:0];
    assign row = RowWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
  end else begin : gen_single_row
    assign macro_addr = MacroAddrWidth'(addr_i);
    assign row = '0;
  end

  assign tiled_wdata = TiledWidth'(wdata_i);

  // Every tile takes the whole address and decodes its own rows, and its number is an input tied
  // here, so that the full tiles of an array are one block when laid out.
  for (genvar t = 0; t < Tiles; t++) begin : gen_tile
    localparam int unsigned TileRowCount = (t + 1 < Tiles) ? TileRows : Rows - t * TileRows;

    pnj_ram_tile #(
        .Kind       (Kind),
        .Rows       (TileRowCount),
        .Columns    (Columns),
        .Width      (Width),
        .SelectWidth(SelectWidth),
        .IndexWidth (IndexWidth)
    ) u_tile (
        .clk_i    (clk_i),
        .req_i    (req_i),
        .we_i     (we_i),
        .index_i  (IndexWidth'(t)),
        .tile_i   (row[RowWidth-1:SelectWidth]),
        .row_i    (row[SelectWidth-1:0]),
        .addr_i   (macro_addr),
        .wdata_i  (tiled_wdata),
        .rdata_o  (tile_rdata[t]),
        .rparity_o(tile_parity[t])
    );
  end

  // only the tile read in the cycle before drives ones
  always_comb begin
    rdata_o = '0;
    for (int t = 0; t < Tiles; t++) begin
      rdata_o = rdata_o | tile_rdata[t];
    end
  end

  assign rparity_o = |tile_parity;

  if (TileRows < 2 || (2 ** SelectWidth) != TileRows) begin : gen_tile_rows_check
    $error("tile rows must be a power of two of at least 2");
  end

endmodule
