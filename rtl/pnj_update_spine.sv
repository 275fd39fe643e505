module pnj_update_spine
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  len_t                         len_i,
    input  addr_t                        key_i,
    input  result_t                      result_i,
    input  depth_t                       depth_i,
    input  logic          [TailBits-1:0] pair_bits_i,
    input  logic          [LenWidth-1:0] pair_len_i,
    input  result_t                      pair_result_i,
    output logic                         spine_fits_o,
    output compact_word_t                spine_word_o,
    output logic                         pair_t_in_o,
    output logic                         pair_x_in_o,
    output logic                         pair_same_o,
    output level_t                       spine_level_o,
    output level_t                       pair_level_o,
    output node_word_t                   pair_word_o,
    output logic                         sibling_valid_o,
    output compact_word_t                sibling_o
);

  logic       [  LenWidth-1:0] spine_len;
  logic       [  LenWidth-1:0] pair_x_len;
  logic       [ChunkWidth-1:0] pair_t_chunk;
  logic       [ChunkWidth-1:0] pair_x_chunk;
  heap_t                       pair_t_heap;
  heap_t                       pair_x_heap;
  wide_node_t                  pair_wide;
  logic                        pair_x_above;
  logic                        pair_next_wide;

  // the key's own tail, or a chain on towards it
  always_comb begin
    spine_len = len_i - depth_offset(depth_i);
    spine_fits_o = (32'(spine_len) <= TailBits);
    spine_word_o = spine_fits_o ? make_tail(spine_len[4:0], key_tail(key_i, depth_i), result_i) :
        make_chain(key_chunk(key_i, depth_i), 1'b1, '0, '0, '0);
  end

  // an old tail and the new prefix below one node
  always_comb begin
    pair_x_len = spine_len;
    pair_t_in_o = (32'(pair_len_i) < Stride);
    pair_x_in_o = (32'(pair_x_len) < Stride);
    pair_t_chunk = pair_bits_i[TailBits-1-:ChunkWidth];
    pair_x_chunk = key_chunk(key_i, depth_i);
    pair_t_heap = heap_index(pair_len_i[2:0], pair_t_chunk);
    pair_x_heap = heap_index(pair_x_len[2:0], pair_x_chunk);
    pair_same_o = (pair_t_chunk == pair_x_chunk);
    pair_x_above = (pair_x_chunk > pair_t_chunk);
    // the two prefixes part at the next depth, below a chain, in a wide node
    pair_next_wide = (32'(pair_len_i) >= 2 * Stride) && (32'(pair_x_len) >= 2 * Stride) &&
        (pair_bits_i[TailBits-1-Stride-:ChunkWidth] != key_chunk(key_i, depth_i + 1'b1));
    pair_wide = '0;
    pair_wide.child_map[pair_t_chunk] = 1'b1;
    pair_wide.child_map[pair_x_chunk] = 1'b1;
    pair_wide.compact_map = pair_wide.child_map;
    sibling_valid_o = !pair_t_in_o && (pair_x_in_o || !pair_same_o);
    sibling_o = make_tail(5'(pair_len_i - LenWidth'(Stride)), pair_bits_i << Stride, pair_result_i);
  end

  // word of the node where they meet
  always_comb begin
    if (pair_t_in_o && pair_x_in_o) begin
      pair_word_o = (pair_t_heap < pair_x_heap) ?
          node_word_t'(make_leaf(pair_t_heap, pair_result_i, pair_x_heap, result_i)) :
          node_word_t'(make_leaf(pair_x_heap, result_i, pair_t_heap, pair_result_i));
    end else if (pair_t_in_o) begin
      pair_word_o = node_word_t'(make_chain(pair_x_chunk, 1'b1, '0, pair_t_heap, pair_result_i));
    end else if (pair_x_in_o) begin
      pair_word_o = node_word_t'(make_chain(pair_t_chunk, 1'b1, '0, pair_x_heap, result_i));
    end else if (pair_same_o) begin
      pair_word_o = node_word_t'(make_chain(pair_x_chunk, !pair_next_wide, '0, '0, '0));
    end else begin
      pair_word_o = node_word_t'(pair_wide);
    end
  end

  // levels of the new nodes
  assign spine_level_o = new_level(
      spine_fits_o ? KindTail : KindChain, spine_fits_o ? '0 : fresh_op(rank_t'(1), SrcChild, '0)
  );

  always_comb begin
    pair_level_o = '0;
    if (pair_t_in_o && pair_x_in_o) begin
      pair_level_o = new_level(KindLeaf, '0);
    end else if (pair_t_in_o) begin
      pair_level_o = new_level(KindChain, fresh_op(rank_t'(1), SrcChild, '0));
    end else if (pair_x_in_o) begin
      pair_level_o = new_level(KindChain, fresh_op(rank_t'(1), SrcSibling, '0));
    end else if (pair_same_o) begin
      pair_level_o.kind = KindChain;
      if (pair_next_wide) pair_level_o.ops[ArrWide] = fresh_op(rank_t'(1), SrcChild, '0);
      else pair_level_o.ops[ArrCompact] = fresh_op(rank_t'(1), SrcChild, '0);
    end else begin
      pair_level_o = new_level(KindWide, fresh_op(rank_t'(2), SrcPair, rank_t'(pair_x_above)));
    end
  end

endmodule
