module pnj_rf_macro_array #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 65,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  // macro tiling
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned MuxRows = (Rows > 1) ? 2 ** RowWidth : 1;
  localparam int unsigned TiledWidth = Columns * MacroWidth;

  logic [MacroAddrWidth-1:0] macro_waddr;
  logic [MacroAddrWidth-1:0] macro_raddr;
  logic [      RowWidth-1:0] write_row;
  logic [      RowWidth-1:0] read_row;
  logic [          Rows-1:0] write_enable;
  logic [          Rows-1:0] read_enable;
  logic [    TiledWidth-1:0] tiled_wdata;
  logic [    TiledWidth-1:0] row_rdata    [MuxRows];

  if (Rows > 1) begin : gen_row_select
    assign macro_waddr = waddr_i[MacroAddrWidth-1:0];
    assign macro_raddr = raddr_i[MacroAddrWidth-1:0];
    assign write_row = waddr_i[AddrWidth-1:MacroAddrWidth];
    assign read_row = raddr_i[AddrWidth-1:MacroAddrWidth];
  end else begin : gen_single_row
    assign macro_waddr = MacroAddrWidth'(waddr_i);
    assign macro_raddr = MacroAddrWidth'(raddr_i);
    assign write_row = '0;
    assign read_row = '0;
  end

  assign tiled_wdata = TiledWidth'(wdata_i);

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    assign write_enable[r] = we_i && (write_row == RowWidth'(r));
    assign read_enable[r]  = (read_row == RowWidth'(r));

    for (genvar c = 0; c < Columns; c++) begin : gen_column
      fakeregfile_128x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (write_enable[r]),
          .waddr_in (macro_waddr),
          .wdata_in (tiled_wdata[c*MacroWidth+:MacroWidth]),
          .wmask_in ('1),
          .rclk     (clk_i),
          .ren_in   (read_enable[r]),
          .raddr_in (macro_raddr),
          .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
      );
    end
  end

  // rows past the last macro read as zero, so the mux is defined for every select value
  if (Rows > 1) begin : gen_read_mux
    logic [RowWidth-1:0] read_row_q;

    for (genvar r = Rows; r < MuxRows; r++) begin : gen_empty_row
      assign row_rdata[r] = '0;
    end

    // no reset: the select only steers data that is valid the cycle after a read
    always_ff @(posedge clk_i) begin
      read_row_q <= read_row;
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];
  end else begin : gen_read_direct
    assign rdata_o = row_rdata[0][Width-1:0];
  end

endmodule
