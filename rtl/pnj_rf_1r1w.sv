`include "pnj_assert.svh"

module pnj_rf_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    output logic                 rperr_o
);

  localparam int unsigned StoredWidth = Width + 1;

  logic [StoredWidth-1:0] wword;
  logic [StoredWidth-1:0] rword;

  assign wword = {^wdata_i, wdata_i};
  assign rdata_o = rword[Width-1:0];
  assign rperr_o = ^rword;

`ifdef PNJ_ASAP7_MACROS
  localparam bit UseMacro = (Depth * StoredWidth > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
`ifdef PNJ_ASAP7_MACROS
    pnj_rf_macro_array #(
        .Depth(Depth),
        .Width(StoredWidth)
    ) u_array (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wword),
        .raddr_i(raddr_i),
        .rdata_o(rword)
    );
`endif
  end else begin : gen_flops
    logic [StoredWidth-1:0] mem_q  [Depth];
    logic [StoredWidth-1:0] rword_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wword;
      end
      rword_q <= mem_q[raddr_i];
    end

    assign rword = rword_q;
  end

  // a read of the word being written returns the old contents
  `PNJ_ASSERT(waddr_in_range_a, we_i |-> (32'(waddr_i) < Depth))
  `PNJ_ASSERT(raddr_in_range_a, 32'(raddr_i) < Depth)

endmodule
