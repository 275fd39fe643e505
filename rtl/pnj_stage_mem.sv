`include "pnj_assert.svh"

module pnj_stage_mem
  import pnj_pkg::*;
#(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = CompactWordWidth,
    parameter mem_id_t     Mem   = MemNone
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  wdata_push_t             wdata_i,
    output logic                    pop_o,
    input  logic                    rd_i,
    input  ptr_t                    rd_addr_i,
    input  logic                    wr_i,
    input  ptr_t                    wr_addr_i,
    input  logic                    wr_fifo_i,
    input  logic        [Width-1:0] wr_data_i,
    input  logic                    wr_poison_i,
    output logic        [Width-1:0] rdata_o,
    output logic                    rperr_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = Depth / NumBanks;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned FifoDepth = 4;

  typedef logic [Width-1:0] word_t;

  word_t                             fifo_data;
  logic                              fifo_valid;
  logic                              fifo_push;
  logic                              unused_fifo;
  logic  [$clog2(FifoDepth + 1)-1:0] fifo_count;
  logic                              fifo_ready;
  word_t                             write_word;
  logic                              write_poison;
  word_t [             NumBanks-1:0] bank_rdata;
  logic  [             NumBanks-1:0] bank_rperr;
  logic                              rd_bank_q;

  // write data
  assign fifo_push = wdata_i.valid && (wdata_i.mem == Mem);
  assign pop_o = wr_i && wr_fifo_i;

  pnj_fifo #(
      .Depth        (FifoDepth),
      .T            (word_t),
      .CreditChecked(1'b1)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fifo_push),
      .push_ready_o(fifo_ready),
      .push_data_i (wdata_i.data[Width-1:0]),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (pop_o),
      .pop_data_o  (fifo_data),
      .count_o     (fifo_count)
  );

  assign unused_fifo  = fifo_ready ^ (^fifo_count);
  assign write_word   = wr_fifo_i ? fifo_data : wr_data_i;
  assign write_poison = !wr_fifo_i && wr_poison_i;

  // banks by address bit 0
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic                     bank_rd;
    logic                     bank_wr;
    logic [BankAddrWidth-1:0] bank_addr;

    assign bank_rd   = rd_i && (rd_addr_i[0] == 1'(bank));
    assign bank_wr   = wr_i && (wr_addr_i[0] == 1'(bank));
    assign bank_addr = bank_wr ? wr_addr_i[1+:BankAddrWidth] : rd_addr_i[1+:BankAddrWidth];

    pnj_ram_sp #(
        .Depth(BankDepth),
        .Width(Width)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (bank_rd || bank_wr),
        .we_i     (bank_wr),
        .addr_i   (bank_addr),
        .wdata_i  (write_word),
        .wpoison_i(write_poison),
        .rdata_o  (bank_rdata[bank]),
        .rperr_o  (bank_rperr[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else begin
      rd_bank_q <= rd_addr_i[0];
    end
  end

  assign rdata_o = bank_rdata[rd_bank_q];
  assign rperr_o = bank_rperr[rd_bank_q];

  if ((Depth % NumBanks) != 0) begin : gen_depth_check
    $error("stage memory depth must be even");
  end

  `PNJ_ASSERT(one_bank_access_a, rd_i && wr_i |-> rd_addr_i[0] != wr_addr_i[0])
  `PNJ_ASSERT(fifo_pop_valid_a, pop_o |-> fifo_valid)
  `PNJ_ASSERT(rd_addr_range_a, rd_i |-> 32'(rd_addr_i) < Depth)
  `PNJ_ASSERT(wr_addr_range_a, wr_i |-> 32'(wr_addr_i) < Depth)

endmodule
