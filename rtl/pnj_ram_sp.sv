`include "pnj_assert.svh"

module pnj_ram_sp #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 wpoison_i,
    output logic [    Width-1:0] rdata_o,
    output logic                 rperr_o
);

  localparam int unsigned StoredWidth = Width + 1;

  logic [StoredWidth-1:0] wword;
  logic [StoredWidth-1:0] rword;

  // even parity in the top bit; poison writes it inverted so a copied bad word stays bad
  assign wword = {(^wdata_i) ^ wpoison_i, wdata_i};
  assign rdata_o = rword[Width-1:0];

`ifdef PNJ_ASAP7_MACROS
  localparam bit UseMacro = (Depth * StoredWidth > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
`ifdef PNJ_ASAP7_MACROS
    logic unused_stored_parity;

    assign unused_stored_parity = rword[Width];

    pnj_ram_macro_array #(
        .Depth(Depth),
        .Width(StoredWidth)
    ) u_array (
        .clk_i    (clk_i),
        .req_i    (req_i),
        .we_i     (we_i),
        .addr_i   (addr_i),
        .wdata_i  (wword),
        .rdata_o  (rword),
        .rparity_o(rperr_o)
    );
`endif
  end else begin : gen_flops
    logic [StoredWidth-1:0] mem_q  [Depth];
    logic [StoredWidth-1:0] rword_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wword;
        end else begin
          rword_q <= mem_q[addr_i];
        end
      end
    end

    assign rword = rword_q;
    assign rperr_o = ^rword;
  end

  `PNJ_ASSERT(addr_in_range_a, req_i |-> (32'(addr_i) < Depth))

endmodule
