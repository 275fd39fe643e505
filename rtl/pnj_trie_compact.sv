module pnj_trie_compact
  import pnj_pkg::*;
#(
    localparam int unsigned LenBits     = $clog2(Stride),
    localparam int unsigned TailLenBits = $clog2(TailBits + 1)
) (
    input  logic      [CompactWordWidth-1:0] word_i,
    input  logic      [          Stride-1:0] chunk_i,
    input  logic      [        TailBits-1:0] window_i,
    output node_ref_t                        next_o,
    output logic                             match_o,
    output logic      [     TailLenBits-1:0] match_len_o,
    output result_t                          result_o
);

  compact_kind_e                 kind;
  compact_leaf_t                 leaf;
  compact_chain_t                chain;
  compact_tail_t                 tail;
  logic                          leaf_hit0;
  logic                          leaf_hit1;
  logic                          leaf_take1;
  heap_t                         leaf_pos;
  logic                          chain_hit;
  logic                          tail_hit;
  logic           [TailBits-1:0] tail_mask;
  logic                          unused_fields;

  assign leaf = compact_leaf_t'(word_i);
  assign chain = compact_chain_t'(word_i);
  assign tail = compact_tail_t'(word_i);
  assign kind = leaf.kind;
  assign unused_fields = ^{chain.kind, tail.kind, leaf.pad, tail.pad};

  // an inline prefix lies on the path when its heap position is one of the chunk's own
  function automatic logic on_path(input heap_t pos, input logic [Stride-1:0] chunk);
    logic hit;
    hit = 1'b0;
    for (int len = 0; len < Stride; len++) begin
      hit = hit || (pos == heap_index(LenBits'(len), chunk));
    end
    return hit;
  endfunction

  function automatic logic [LenBits-1:0] heap_len(input heap_t pos);
    logic [LenBits-1:0] len;
    len = '0;
    for (int bit_index = 0; bit_index < Stride; bit_index++) begin
      if (pos[bit_index]) begin
        len = LenBits'(bit_index);
      end
    end
    return len;
  endfunction

  // leaf: the longer of two prefixes wins
  assign leaf_hit0 = on_path(leaf.pos0, chunk_i);
  assign leaf_hit1 = on_path(leaf.pos1, chunk_i);
  assign leaf_take1 = leaf_hit1 && (!leaf_hit0 || (leaf.pos1 > leaf.pos0));
  assign leaf_pos = leaf_take1 ? leaf.pos1 : leaf.pos0;

  // chain
  assign chain_hit = on_path(chain.pos, chunk_i);

  // tail: the first tail_len bits from the offset
  assign tail_mask = ~({TailBits{1'b1}} >> tail.tail_len);
  assign tail_hit = (32'(tail.tail_len) <= TailBits) &&
      (((window_i ^ tail.tail_bits) & tail_mask) == '0);

  always_comb begin
    next_o = '{fmt: FmtNone, ptr: '0};
    match_o = 1'b0;
    match_len_o = '0;
    result_o = '0;
    case (kind)
      CompactLeaf: begin
        match_o = leaf_hit0 || leaf_hit1;
        match_len_o = TailLenBits'(heap_len(leaf_pos));
        result_o = leaf_take1 ? leaf.result1 : leaf.result0;
      end
      CompactChain: begin
        match_o = chain_hit;
        match_len_o = TailLenBits'(heap_len(chain.pos));
        result_o = chain.result;
        if (chain.child_pos == chunk_i) begin
          next_o.fmt = chain.child_compact ? FmtCompact : FmtWide;
          next_o.ptr = chain.child_ptr;
        end
      end
      CompactTail: begin
        match_o = tail_hit;
        match_len_o = tail.tail_len;
        result_o = tail.result;
      end
      default: begin
      end
    endcase
  end

endmodule
