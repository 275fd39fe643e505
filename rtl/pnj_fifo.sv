`include "pnj_assert.svh"

module pnj_fifo #(
    parameter int unsigned Depth = 4,
    parameter type T = logic,
    parameter bit CreditChecked = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  T                      push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output T                      pop_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1;

  T                      entries_q   [Depth];
  logic [IndexWidth-1:0] write_ptr_q;
  logic [IndexWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;

  assign push_ready_o = (count_q != CountWidth'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign pop_data_o = entries_q[read_ptr_q];
  assign count_o = count_q;

  function automatic logic [IndexWidth-1:0] next_index(input logic [IndexWidth-1:0] index);
    return (index == IndexWidth'(Depth - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= next_index(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= next_index(read_ptr_q);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // storage needs no reset: an entry is read only after it was written
  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[write_ptr_q] <= push_data_i;
    end
  end

  // a credit-checked fifo is never offered a word it cannot take
  if (CreditChecked) begin : gen_credit_check
    `PNJ_ASSUME_NEVER(push_when_full_a, push_valid_i && !push_ready_o)
  end
  `PNJ_ASSERT(count_bound_a, count_q <= CountWidth'(Depth))

endmodule
