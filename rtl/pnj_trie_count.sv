module pnj_trie_count #(
    parameter int unsigned Width    = 64,
    parameter int unsigned SumWidth = 20
) (
    input  logic [   Width-1:0] bits_i,
    input  logic [SumWidth-1:0] base_i,
    output logic [SumWidth-1:0] sum_o
);

  // the base and every bit go into one sum, so synthesis builds a single carry-save tree
  // with one carry-propagate adder at its end instead of a count followed by an add
  always_comb begin
    sum_o = base_i;
    for (int i = 0; i < Width; i++) begin
      sum_o = sum_o + SumWidth'(bits_i[i]);
    end
  end

endmodule
