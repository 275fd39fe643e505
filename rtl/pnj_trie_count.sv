module pnj_trie_count #(
    parameter int unsigned Width    = 63,
    parameter int unsigned SumWidth = 20,
    localparam int unsigned LowWidth = $clog2(Width + 1)
) (
    input  logic [   Width-1:0] bits_i,
    input  logic [SumWidth-1:0] base_i,
    output logic [SumWidth-1:0] sum_o
);

  logic [           LowWidth:0] low_sum;
  logic [SumWidth-LowWidth-1:0] upper;
  logic [SumWidth-LowWidth-1:0] upper_next;

  // The count never exceeds Width, so only the low bits of the base take a real add. The low base
  // bits and every bit go into one sum, which synthesis builds as a single carry-save tree.
  always_comb begin
    low_sum = {1'b0, base_i[LowWidth-1:0]};
    for (int i = 0; i < Width; i++) begin
      low_sum = low_sum + (LowWidth + 1)'(bits_i[i]);
    end
  end

  // carry select of the upper bits
  assign upper = base_i[SumWidth-1:LowWidth];
  assign upper_next = upper + 1'b1;
  assign sum_o = {low_sum[LowWidth] ? upper_next : upper, low_sum[LowWidth-1:0]};

endmodule
