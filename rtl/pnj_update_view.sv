`include "pnj_assert.svh"

module pnj_update_view
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic       [         1:0] chunk_i,
    input  depth_t                    depth_i,
    input  logic                      root_valid_i,
    input  root_node_t                root_i,
    input  node_fmt_e  [NumDepth-1:0] node_fmt_i,
    input  node_word_t [NumDepth-1:0] node_word_i,
    output view_t                     view_o
);

  logic      [ChunkSize-1:0] load_child;
  logic      [ChunkSize-1:0] load_compact;
  logic      [ChunkSize-1:0] load_internal;
  ptr_t                      load_cbase;
  ptr_t                      load_wbase;
  ptr_t                      load_rbase;
  node_fmt_e                 load_fmt;
  logic                      load_form;
  logic      [          1:0] load_chunk;
  logic                      load_others_empty;
  result_t                   load_result0;
  result_t                   load_result1;

  // a node word is viewed through every format and read only in the fields of its own
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    node_word_t                       word;
    wide_node_t                       wide;
    compact_leaf_t                    leaf;
    compact_chain_t                   chain;
    logic           [4*ChunkSize-1:0] internal;
    word = node_word_i[depth_index(depth_i)];
    wide = wide_node_t'(word);
    leaf = compact_leaf_t'(word[CompactWordWidth-1:0]);
    chain = compact_chain_t'(word[CompactWordWidth-1:0]);
    internal = {1'b0, root_i.internal_map};
    load_child = '0;
    load_compact = '0;
    load_internal = '0;
    load_cbase = '0;
    load_wbase = '0;
    load_rbase = '0;
    load_fmt = FmtNone;
    load_form = 1'b0;
    load_chunk = chunk_i;
    load_others_empty = 1'b1;
    load_result0 = '0;
    load_result1 = '0;
    if (depth_i == '0) begin
      if (root_valid_i) begin
        load_fmt = FmtWide;
        load_child = root_i.child_map[ChunkSize*load_chunk+:ChunkSize];
        load_compact = root_i.compact_map[ChunkSize*load_chunk+:ChunkSize];
        load_internal = internal[ChunkSize*load_chunk+:ChunkSize];
        load_cbase = root_i.compact_base[load_chunk];
        load_wbase = root_i.wide_base[load_chunk];
        load_rbase = ptr_t'(root_i.result_base[load_chunk] >> 1);
        for (int unsigned c = 0; c < 4; c++) begin
          if ((2'(c) != load_chunk) && ((root_i.child_map[ChunkSize*c+:ChunkSize] != '0) ||
                                        (internal[ChunkSize*c+:ChunkSize] != '0))) begin
            load_others_empty = 1'b0;
          end
        end
      end
    end else if ((node_fmt_i[depth_index(depth_i)] == FmtWide) && !wide.compact_form) begin
      load_fmt = FmtWide;
      load_child = wide.child_map;
      load_compact = wide.compact_map;
      load_internal = {1'b0, wide.internal_map};
      load_cbase = wide.compact_base;
      load_wbase = wide.wide_base;
      load_rbase = ptr_t'(wide.result_base >> 1);
    end else if (chain.kind == CompactChain) begin
      load_form = wide.compact_form && (node_fmt_i[depth_index(depth_i)] == FmtWide);
      load_fmt = load_form ? FmtWide : FmtCompact;
      load_child[chain.child_pos] = 1'b1;
      load_compact[chain.child_pos] = chain.child_compact;
      if (chain.pos != '0) load_internal[chain.pos-1'b1] = 1'b1;
      load_cbase   = chain.child_ptr;
      load_wbase   = chain.child_ptr;
      load_result0 = chain.result;
    end else begin
      load_form = wide.compact_form && (node_fmt_i[depth_index(depth_i)] == FmtWide);
      load_fmt  = load_form ? FmtWide : FmtCompact;
      if (leaf.pos0 != '0) load_internal[leaf.pos0-1'b1] = 1'b1;
      if (leaf.pos1 != '0) load_internal[leaf.pos1-1'b1] = 1'b1;
      if ((leaf.pos1 != '0) && ((leaf.pos0 == '0) || (leaf.pos1 < leaf.pos0))) begin
        load_result0 = leaf.result1;
        load_result1 = leaf.result0;
      end else begin
        load_result0 = leaf.result0;
        load_result1 = leaf.result1;
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign view_o = '{
          child: load_child,
          compact: load_compact,
          internal: load_internal,
          cbase: load_cbase,
          wbase: load_wbase,
          rbase: load_rbase,
          fmt: load_fmt,
          form: load_form,
          chunk: load_chunk,
          others_empty: load_others_empty,
          result0: load_result0,
          result1: load_result1
      };

  `PNJ_ASSERT(compact_view_small_a,
              valid_i && ((view_o.fmt == FmtCompact) || view_o.form) |-> ($countones(view_o.child)
              + $countones(view_o.internal) <= 2))
  `PNJ_ASSERT(form_in_wide_slot_a,
              valid_i && view_o.form |-> (view_o.fmt == FmtWide) && (depth_i != '0))

endmodule
