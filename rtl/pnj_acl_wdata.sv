`include "pnj_assert.svh"

module pnj_acl_wdata
  import pnj_acl_pkg::*;
#(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = WdataDepth,
    parameter logic [Width-1:0] SweepWord = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [Width-1:0] push_word_i,
    input  logic             pop_i,
    output logic             valid_o,
    output logic [Width-1:0] word_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [Width-1:0] word_t;
  typedef logic [CountWidth-1:0] count_t;

  count_t count_q;
  count_t write_position;
  word_t  head_q;
  word_t  tail_q   [1:Depth-1];
  word_t  entries  [Depth];
  word_t  entries_d[Depth];

  // The RAM takes its write data straight from the head register, so that only the parity tree
  // lies between a register and the RAM. Entries therefore shift down on a pop, and the head
  // resets to the word that the sweep writes.
  assign write_position = count_q - count_t'(pop_i);

  always_comb begin
    entries[0] = head_q;
    for (int unsigned entry = 1; entry < Depth; entry++) begin
      entries[entry] = tail_q[entry];
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (push_i && (write_position == count_t'(entry))) begin
        entries_d[entry] = push_word_i;
      end else if (pop_i && (entry + 1 < Depth)) begin
        entries_d[entry] = entries[entry+1];
      end else begin
        entries_d[entry] = entries[entry];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= SweepWord;
    end else begin
      count_q <= count_q + count_t'(push_i) - count_t'(pop_i);
      head_q  <= entries_d[0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 1; entry < Depth; entry++) begin
      tail_q[entry] <= entries_d[entry];
    end
  end

  assign valid_o = (count_q != '0);
  assign word_o  = head_q;

  `PNJ_ASSERT(pop_present_a, pop_i |-> count_q != '0)
  `PNJ_ASSERT(push_room_a, push_i |-> count_q < count_t'(Depth))

endmodule
