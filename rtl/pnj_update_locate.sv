module pnj_update_locate
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  len_t                         len_i,
    input  addr_t                        key_i,
    input  depth_t                       dx_i,
    input  depth_t                       k_i,
    input  logic          [         7:0] xbit_i,
    input  heap_t                        xheap_i,
    input  result_t                      result_i,
    input  logic          [NumDepth-1:0] node_valid_i,
    input  node_fmt_e     [NumDepth-1:0] node_fmt_i,
    input  node_word_t    [NumDepth-1:0] node_word_i,
    input  logic          [       254:0] root_internal_i,
    output logic          [         7:0] xbit_o,
    output heap_t                        xheap_o,
    output depth_t                       k_o,
    output logic                         k_valid_o,
    output logic                         k_is_root_o,
    output logic                         k_is_wide_o,
    output logic                         k_is_tail_o,
    output logic                         k_is_leaf_o,
    output logic                         k_present_o,
    output compact_tail_t                k_tail_o,
    output compact_word_t                k_replaced_o,
    output logic                         k_empty_o
);

  // heap of the command's prefix in its own node

  always_comb begin
    logic [2:0] inner_len;
    logic [8:0] root_heap;
    inner_len = 3'(len_i - depth_offset(dx_i));
    root_heap = (9'd1 << len_i[2:0]) |
        9'(key_i[AddrWidth-1-:RootStride] >> (RootStride - 32'(len_i[2:0])));
    xheap_o = heap_index(inner_len, key_chunk(key_i, dx_i));
    xbit_o = (dx_i == '0) ? 8'(root_heap - 9'd1) : {2'b00, xheap_o - 1'b1};
    k_o = '0;
    k_valid_o = 1'b0;
    for (int unsigned d = 0; d < NumDepth; d++) begin
      if (node_valid_i[d] && (d <= 32'(dx_i))) begin
        k_o = depth_t'(d);
        k_valid_o = 1'b1;
      end
    end
  end


  // node at the deepest depth the key reaches; its word is read only in the fields of its format
  /* verilator lint_off UNUSEDSIGNAL */
  node_word_t     k_word;
  wide_node_t     k_wide;
  compact_leaf_t  k_leaf;
  compact_chain_t k_chain;
  compact_tail_t  k_tail;

  always_comb begin
    logic           [ LenWidth-1:0] tail_len;
    logic           [ TailBits-1:0] tail_mask;
    compact_tail_t                  replaced_tail;
    compact_leaf_t                  replaced_leaf;
    compact_chain_t                 replaced_chain;
    logic           [        255:0] root_internal;
    logic           [ChunkSize-1:0] wide_internal;
    k_word = node_word_i[depth_index(k_i)];
    k_wide = wide_node_t'(k_word);
    k_leaf = compact_leaf_t'(k_word[CompactWordWidth-1:0]);
    k_chain = compact_chain_t'(k_word[CompactWordWidth-1:0]);
    k_tail = compact_tail_t'(k_word[CompactWordWidth-1:0]);
    root_internal = {1'b0, root_internal_i};
    wide_internal = {1'b0, k_wide.internal_map};
    k_is_root_o = (k_i == '0);
    k_is_wide_o = !k_is_root_o && (node_fmt_i[depth_index(k_i)] == FmtWide) && !k_wide.compact_form;
    k_is_tail_o = !k_is_root_o && !k_is_wide_o && (k_tail.kind == CompactTail);
    tail_len = len_i - depth_offset(k_i);
    tail_mask = ~({TailBits{1'b1}} >> k_tail.tail_len);
    k_present_o = 1'b0;
    if (k_is_tail_o) begin
      k_present_o = (32'(tail_len) <= TailBits) && (tail_len[4:0] == k_tail.tail_len) &&
          ((k_tail.tail_bits & tail_mask) == key_tail(key_i, k_i));
    end else if (k_i == dx_i) begin
      if (k_is_root_o) begin
        k_present_o = root_internal[xbit_i];
      end else if (k_is_wide_o) begin
        k_present_o = wide_internal[xbit_i[5:0]];
      end else if (k_leaf.kind == CompactLeaf) begin
        k_present_o = (k_leaf.pos0 == xheap_i) || (k_leaf.pos1 == xheap_i);
      end else begin
        k_present_o = (k_chain.pos == xheap_i);
      end
    end
    // replacing a result keeps the word and changes the field of the matching prefix
    replaced_tail = k_tail;
    replaced_leaf = k_leaf;
    replaced_chain = k_chain;
    replaced_tail.result = result_i;
    replaced_chain.result = result_i;
    if (k_leaf.pos0 == xheap_i) replaced_leaf.result0 = result_i;
    else replaced_leaf.result1 = result_i;
    k_replaced_o = k_is_tail_o ? compact_word_t'(replaced_tail) :
        (k_leaf.kind == CompactLeaf) ? compact_word_t'(replaced_leaf) :
        compact_word_t'(replaced_chain);
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign k_is_leaf_o = (k_leaf.kind == CompactLeaf);

  // a word that an in-place delete left holding nothing: the empty leaf, as a compact word or a
  // form, or a wide node with neither child nor result
  assign k_empty_o = !k_is_root_o && (k_is_wide_o ?
      (k_wide.child_map == '0) && (k_wide.internal_map == '0) :
      (k_word[CompactWordWidth-1:0] == '0));
  assign k_tail_o = k_tail;

endmodule
