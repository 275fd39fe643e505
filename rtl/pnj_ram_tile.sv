module pnj_ram_tile #(
    // 0 2048x39, 1 256x256, 2 128x64 register file
    parameter int unsigned Kind = 0,
    parameter int unsigned Rows = 4,
    parameter int unsigned Columns = 1,
    parameter int unsigned Width = 40,
    parameter int unsigned SelectWidth = 2,
    parameter int unsigned IndexWidth = 1,
    localparam int unsigned MacroDepth = (Kind == 0) ? 2048 : (Kind == 1) ? 256 : 128,
    localparam int unsigned MacroWidth = (Kind == 0) ? 39 : (Kind == 1) ? 256 : 64,
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth),
    localparam int unsigned TiledWidth = Columns * MacroWidth
) (
    input  logic                      clk_i,
    input  logic                      req_i,
    input  logic                      we_i,
    input  logic [    IndexWidth-1:0] index_i,
    input  logic [    IndexWidth-1:0] tile_i,
    input  logic [   SelectWidth-1:0] row_i,
    input  logic [MacroAddrWidth-1:0] addr_i,
    input  logic [    TiledWidth-1:0] wdata_i,
    output logic [         Width-1:0] rdata_o,
    output logic                      rparity_o
);

  localparam int unsigned MuxRows = 2 ** SelectWidth;

  logic                   selected;
  logic                   read;
  logic [       Rows-1:0] row_enable;
  logic [ TiledWidth-1:0] row_rdata  [MuxRows];
  logic [    MuxRows-1:0] row_parity;
  logic                   hit_q;
  logic [SelectWidth-1:0] select_q;

  // own row decode
  assign selected = (tile_i == index_i);
  assign read = req_i && !we_i && selected;

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    assign row_enable[r] = req_i && selected && (row_i == SelectWidth'(r));

    for (genvar c = 0; c < Columns; c++) begin : gen_column
      if (Kind == 1) begin : gen_wide
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_enable[r]),
            .we_in  (we_i),
            .addr_in(addr_i),
            .wd_in  (wdata_i[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Kind == 2) begin : gen_regfile
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_enable[r] && we_i),
            .waddr_in (addr_i),
            .wdata_in (wdata_i[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1),
            .rclk     (clk_i),
            .ren_in   (row_enable[r] && !we_i),
            .raddr_in (addr_i),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : gen_narrow
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (row_enable[r]),
            .we_in  (we_i),
            .addr_in(addr_i),
            .wd_in  (wdata_i[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  for (genvar r = Rows; r < MuxRows; r++) begin : gen_empty_row
    assign row_rdata[r] = '0;
  end

  // parity per row, ahead of the mux
  for (genvar r = 0; r < MuxRows; r++) begin : gen_row_parity
    assign row_parity[r] = ^row_rdata[r][Width-1:0];
  end

  // The hit is taken every cycle, so a tile that was not read drives zeros and the array can OR
  // its tiles. Neither register is reset, because both only steer data of the cycle after a read.
  always_ff @(posedge clk_i) begin
    hit_q <= read;
    if (read) begin
      select_q <= row_i;
    end
  end

  assign rdata_o   = {Width{hit_q}} & row_rdata[select_q][Width-1:0];
  assign rparity_o = hit_q && row_parity[select_q];

  if (Rows < 1 || Rows > MuxRows) begin : gen_rows_check
    $error("a tile holds 1 to 2**SelectWidth macro rows");
  end

endmodule
