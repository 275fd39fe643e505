module pnj_ram_macro_array #(
    parameter int unsigned Depth = 4096,
    parameter int unsigned Width = 40,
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

  // tiling
  localparam int unsigned MacroDepth = (Kind == KindNarrow) ? 2048 : (Kind == KindWide) ? 256 : 128;
  localparam int unsigned MacroWidth = (Kind == KindNarrow) ? 39 : (Kind == KindWide) ? 256 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned MuxRows = (Rows > 1) ? 2 ** RowWidth : 1;
  localparam int unsigned TiledWidth = Columns * MacroWidth;

  logic [MacroAddrWidth-1:0] macro_addr;
  logic [      RowWidth-1:0] row;
  logic [          Rows-1:0] row_enable;
  logic [    TiledWidth-1:0] tiled_wdata;
  logic [    TiledWidth-1:0] row_rdata   [MuxRows];
  logic [       MuxRows-1:0] row_parity;

  if (Rows > 1) begin : gen_row_select
    assign macro_addr = addr_i[MacroAddrWidth-1:0];
    assign row = addr_i[AddrWidth-1:MacroAddrWidth];
  end else begin : gen_single_row
    assign macro_addr = MacroAddrWidth'(addr_i);
    assign row = '0;
  end

  assign tiled_wdata = TiledWidth'(wdata_i);

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    assign row_enable[r] = req_i && (row == RowWidth'(r));

    for (genvar c = 0; c < Columns; c++) begin : gen_column
      if (Kind == KindWide) begin : gen_wide
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_enable[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (tiled_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Kind == KindRegfile) begin : gen_regfile
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_enable[r] && we_i),
            .waddr_in (macro_addr),
            .wdata_in (tiled_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1),
            .rclk     (clk_i),
            .ren_in   (row_enable[r] && !we_i),
            .raddr_in (macro_addr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : gen_narrow
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (row_enable[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (tiled_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  // The parity of each row is taken before the mux, so that the row select drives only a one-bit
  // mux on the parity path and the parity trees run beside the data mux.
  for (genvar r = 0; r < MuxRows; r++) begin : gen_row_parity
    assign row_parity[r] = ^row_rdata[r][Width-1:0];
  end

  // rows past the last macro read as zero, so the mux is defined for every select value
  if (Rows > 1) begin : gen_read_mux
    logic [RowWidth-1:0] read_row_q;

    for (genvar r = Rows; r < MuxRows; r++) begin : gen_empty_row
      assign row_rdata[r] = '0;
    end

    // no reset: the select only steers data that is valid the cycle after a read
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];
    assign rparity_o = row_parity[read_row_q];
  end else begin : gen_read_direct
    assign rdata_o = row_rdata[0][Width-1:0];
    assign rparity_o = row_parity[0];
  end

endmodule
