module pnj_trie_wide
  import pnj_pkg::*;
#(
    localparam int unsigned Positions = 1 << Stride,
    localparam int unsigned HeapBits  = Positions - 1,
    localparam int unsigned LenBits   = $clog2(Stride)
) (
    input  wide_node_t                 node_i,
    input  logic       [   Stride-1:0] chunk_i,
    input  logic       [Positions-1:0] below_i,
    input  logic       [ HeapBits-1:0] level_below_i,
    output node_ref_t                  next_o,
    output logic                       match_o,
    output logic       [  LenBits-1:0] match_len_o,
    output rptr_t                      result_o
);

  logic                child_hit;
  logic                compact_hit;
  logic [HeapBits-1:0] compact_bits;
  logic [HeapBits-1:0] wide_bits;
  logic                unused_below;
  logic                unused_form;
  ptr_t                compact_ptr;
  ptr_t                wide_ptr;
  logic [  Stride-1:0] on_path;
  logic [HeapBits-1:0] result_mask;

  // child address
  assign child_hit = node_i.child_map[chunk_i];
  assign compact_hit = node_i.compact_map[chunk_i];
  // A vacant position (compact_map set, child_map clear) has no child but keeps a word in the
  // array that vacant_compact names. Both arrays are counted from the word alone and the hit picks
  // one sum, which keeps the position's mux off the count. Position 63 is below no chunk value, so
  // its bit never counts and the count fits six bits.
  assign compact_bits = HeapBits'(node_i.compact_map & (node_i.child_map |
                                                        {Positions{node_i.vacant_compact}}) & below_i);
  assign wide_bits = HeapBits'((node_i.child_map ^ node_i.compact_map) &
                               ~(node_i.compact_map & {Positions{node_i.vacant_compact}}) & below_i);
  assign unused_below = below_i[Positions-1];
  // the stage sends a compact form to the compact decoder instead
  assign unused_form = node_i.compact_form;

  pnj_trie_count #(
      .Width   (HeapBits),
      .SumWidth(PtrWidth)
  ) u_compact_count (
      .bits_i(compact_bits),
      .base_i(node_i.compact_base),
      .sum_o (compact_ptr)
  );

  pnj_trie_count #(
      .Width   (HeapBits),
      .SumWidth(PtrWidth)
  ) u_wide_count (
      .bits_i(wide_bits),
      .base_i(node_i.wide_base),
      .sum_o (wide_ptr)
  );

  always_comb begin
    next_o = '{fmt: FmtNone, ptr: '0};
    if (child_hit) begin
      next_o.fmt = compact_hit ? FmtCompact : FmtWide;
      next_o.ptr = compact_hit ? compact_ptr : wide_ptr;
    end
  end

  // internal prefixes on the lookup's path
  always_comb begin
    for (int len = 0; len < Stride; len++) begin
      on_path[len] = node_i.internal_map[heap_index(LenBits'(len), chunk_i)-1'b1];
    end
  end

  always_comb begin
    match_len_o = '0;
    for (int len = 0; len < Stride; len++) begin
      if (on_path[len]) begin
        match_len_o = LenBits'(len);
      end
    end
  end

  assign match_o = |on_path;

  // the masks of the lengths on the path nest, so their union is the mask below the longest match
  // (a level counts whole under a deeper match and through its address mask at its own length)
  always_comb begin
    logic deeper;
    deeper = 1'b0;
    result_mask = '0;
    for (int len = Stride - 1; len >= 0; len--) begin
      for (int j = 0; j < (1 << len); j++) begin
        result_mask[(1<<len)-1+j] = deeper || (on_path[len] && level_below_i[(1<<len)-1+j]);
      end
      deeper = deeper || on_path[len];
    end
  end

  pnj_trie_count #(
      .Width   (HeapBits),
      .SumWidth(ResultPtrWidth)
  ) u_result_count (
      .bits_i(node_i.internal_map & result_mask),
      .base_i(node_i.result_base),
      .sum_o (result_o)
  );

endmodule
