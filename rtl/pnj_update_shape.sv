`include "pnj_assert.svh"

module pnj_update_shape
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  step_t                      step_i,
    input  view_t                      view_i,
    input  counts_t                    counts_i,
    input  logic                       in_place_i,
    input  logic                       stop_i,
    input  logic                       trim_place_i,
    input  trim_t                      trim_i,
    input  logic                       claimed_i,
    input  logic                       replace_i,
    input  kind_e                      decided_kind_i,
    input  compact_word_t              sibling_i,
    input  logic                       sibling_node_i,
    input  result_t                    result0_i,
    input  result_t                    result1_i,
    input  logic                       root_valid_i,
    input  root_node_t                 root_i,
    output logic                       is_root_o,
    output logic                       candidate_o,
    output kind_e                      decide_kind_o,
    output logic                       need_results_o,
    output logic                       need_sibling_o,
    output logic                       sibling_wide_o,
    output rank_t                      sibling_rank_o,
    output logic                       apply_o,
    output kind_e                      final_kind_o,
    output arr_op_t       [NumArr-1:0] final_ops_o,
    output node_word_t                 final_word_o,
    output root_node_t                 final_root_o,
    output logic                       final_raise_o,
    output logic                       absorb_failed_o,
    output logic                       emptied_o,
    output logic                       left_empty_o
);

  logic                  result_real;
  rank_t                 children;
  logic                  own_first;
  logic                  doomed;
  logic  [ChunkSize-1:0] trim_cut;

  assign trim_cut = trim_i.active ? trim_i.cut : '0;

  // the edited maps come in the counts; the view gives the bases and the old format
  logic unused_view;
  assign unused_view = ^{view_i.child, view_i.compact, view_i.internal, view_i.result0,
                         view_i.result1};

  function automatic logic kept(input op_kind_e kind);
    return (kind == OpKeep) || (kind == OpTrim);
  endfunction

  // a tail word is read only in its length, bits and result
  /* verilator lint_off UNUSEDSIGNAL */
  // canonical kind before any read

  always_comb begin
    is_root_o = (step_i.depth == '0);
    children = counts_i.new_count_c + counts_i.new_count_w;
    candidate_o = !is_root_o && (children == rank_t'(1)) && (counts_i.new_count_r == '0);
    if (is_root_o) begin
      decide_kind_o = (children == '0) && (counts_i.new_count_r == '0) && view_i.others_empty ?
          KindNone : KindRoot;
    end else if (children == '0) begin
      decide_kind_o = (counts_i.new_count_r == '0) ? KindNone :
          (counts_i.new_count_r == rank_t'(1)) ? KindTail :
          (counts_i.new_count_r == rank_t'(2)) ? KindLeaf : KindWide;
    end else if ((children == rank_t'(1)) && (counts_i.new_count_r <= rank_t'(1))) begin
      decide_kind_o = KindChain;
    end else begin
      decide_kind_o = KindWide;
    end
    // in place the root keeps its word, and a node in a wide slot keeps the slot
    if (in_place_i && is_root_o) decide_kind_o = KindRoot;
    result_real = (view_i.fmt == FmtWide) && !view_i.form && (counts_i.count_r != '0);
    // The result buffer holds the array built below, so a wide node left by an in-place delete
    // that would take its results inline stays wide.
    if (claimed_i && result_real && step_i.child && (counts_i.new_count_r != '0) &&
        (decide_kind_o != KindWide) && (decide_kind_o != KindRoot)) begin
      decide_kind_o = KindWide;
    end
    // a child whose tail this node cannot take stays where it is, so no result is read
    own_first = step_i.child && (counts_i.first_child == step_i.pos[ChunkWidth-1:0]);
    doomed = step_i.child && step_i.raise && step_i.stay && !candidate_o;
    need_results_o = replace_i || (result_real && !doomed && (counts_i.new_count_r != '0) &&
        (!step_i.child || ((decide_kind_o != KindWide) && (decide_kind_o != KindRoot))));
    // the one child left is read from whichever array holds it
    need_sibling_o = !replace_i && candidate_o && (decide_kind_o == KindChain) && !own_first;
    sibling_wide_o = !counts_i.compact[counts_i.first_child];
    sibling_rank_o = counts_i.first_rank;
    // the parent of an emptied stop node takes the removal when it becomes compact, and trims
    // otherwise
    apply_o = trim_place_i && !is_root_o && (decide_kind_o != KindWide);
  end

  // final kind, arrays and word of the step

  always_comb begin
    compact_tail_t                   rising;
    logic                            raisable;
    logic          [ ChunkWidth-1:0] q;
    logic          [  ChunkSize-1:0] internal;
    wide_node_t                      wide;
    root_node_t                      root;
    logic          [4*ChunkSize-1:0] root_internal;
    ptr_t                            child_ptr;
    compact_tail_t                   final_tail;
    logic                            sibling_empty;
    logic                            empty_leaf;
    q = counts_i.first_child;
    rising = own_first ? compact_tail_t'(step_i.raise_word) : compact_tail_t'(sibling_i);
    raisable = own_first ? step_i.raise : (!sibling_node_i && (rising.kind == CompactTail) &&
                                           (32'(rising.tail_len) <= RaiseLenMax));
    // the sibling read finds the empty leaf that an in-place delete left: the node holds nothing
    sibling_empty = candidate_o && !own_first && !sibling_node_i && (sibling_i == '0);
    final_kind_o = decided_kind_i;
    // a root that a trim leaves with nothing goes
    if (is_root_o && trim_i.active && ((counts_i.child & ~trim_cut) == '0) &&
        (counts_i.new_count_r == '0) && view_i.others_empty) begin
      final_kind_o = KindNone;
    end
    if (candidate_o && (decided_kind_i == KindChain) && sibling_empty) begin
      final_kind_o = KindNone;
    end else if (candidate_o && (decided_kind_i == KindChain) && raisable) begin
      final_kind_o = KindTail;
    end
    // In place, a node that may not leave its parent's array and holds nothing becomes the empty
    // leaf, or keeps its wide format with maps and bases 0 when it is a wide node.
    empty_leaf = stop_i && !is_root_o && (final_kind_o == KindNone) &&
        ((view_i.fmt == FmtCompact) || view_i.form);
    if (stop_i && !is_root_o && (final_kind_o == KindNone)) begin
      final_kind_o = empty_leaf ? KindLeaf : KindWide;
    end

    // child arrays
    for (int unsigned a = 0; a < 2; a++) begin
      node_fmt_e arr_fmt;
      logic      touched;
      rank_t     old_n;
      rank_t     rank;
      arr_fmt = (a == ArrCompact) ? FmtCompact : FmtWide;
      old_n = (a == ArrCompact) ? counts_i.count_c : counts_i.count_w;
      rank = (a == ArrCompact) ? counts_i.rank_c : counts_i.rank_w;
      touched = step_i.child && ((step_i.old_fmt == arr_fmt) != (step_i.new_fmt == arr_fmt));
      final_ops_o[a] = '0;
      final_ops_o[a].old_real = (old_n != '0);
      final_ops_o[a].old_base = (a == ArrCompact) ? view_i.cbase : view_i.wbase;
      final_ops_o[a].old_n = old_n;
      final_ops_o[a].new_n = old_n;
      final_ops_o[a].rank = rank;
      final_ops_o[a].src = SrcChild;
      if ((final_kind_o == KindTail) || (final_kind_o == KindLeaf) || (final_kind_o == KindNone)) begin
        final_ops_o[a].kind  = (old_n != '0) ? OpDrop : OpNone;
        final_ops_o[a].new_n = '0;
      end else if (in_place_i && (final_kind_o == KindChain) && (old_n > rank_t'(1)) &&
                   (counts_i.compact[q] == (a == ArrCompact))) begin
        // in place a chain keeps its child's word and gives back the rest of that array
        final_ops_o[a].kind  = OpSplit;
        final_ops_o[a].new_n = rank_t'(1);
        final_ops_o[a].rank  = counts_i.first_rank;
      end else if (touched && (step_i.new_fmt == arr_fmt)) begin
        final_ops_o[a].kind  = (old_n == '0) ? OpFresh : OpCopy;
        final_ops_o[a].edit  = (old_n == '0) ? EditNone : EditInsert;
        final_ops_o[a].new_n = old_n + 1'b1;
      end else if (touched) begin
        final_ops_o[a].kind  = (old_n == rank_t'(1)) ? OpDrop : OpCopy;
        final_ops_o[a].edit  = (old_n == rank_t'(1)) ? EditNone : EditRemove;
        final_ops_o[a].new_n = old_n - 1'b1;
      end else begin
        final_ops_o[a].kind = (old_n != '0) ? OpKeep : OpNone;
      end
      if (trim_i.active && (trim_i.wide == (a == ArrWide)) && (final_kind_o != KindNone)) begin
        final_ops_o[a].new_n = trim_i.keep;
        final_ops_o[a].edit  = EditNone;
        final_ops_o[a].kind  = (trim_i.keep == '0) ? OpDrop : OpTrim;
      end
    end

    // result array; compact words keep their results inline
    final_ops_o[ArrResult] = '0;
    final_ops_o[ArrResult].old_real = result_real;
    final_ops_o[ArrResult].old_base = view_i.rbase;
    final_ops_o[ArrResult].old_n = result_real ? counts_i.count_r : '0;
    final_ops_o[ArrResult].new_n = counts_i.new_count_r;
    final_ops_o[ArrResult].rank = counts_i.rank_r;
    final_ops_o[ArrResult].src = SrcResults;
    if ((final_kind_o == KindWide) || (final_kind_o == KindRoot)) begin
      if (!step_i.child || !result_real) begin
        final_ops_o[ArrResult].kind = (counts_i.new_count_r != '0) ? OpFresh : result_real ? OpDrop : OpNone;
      end else begin
        final_ops_o[ArrResult].kind = OpKeep;
      end
    end else begin
      final_ops_o[ArrResult].kind  = result_real ? OpDrop : OpNone;
      final_ops_o[ArrResult].new_n = '0;
    end

    // new word
    case (counts_i.compact[q] ? final_ops_o[ArrCompact].kind : final_ops_o[ArrWide].kind)
      OpKeep: child_ptr = counts_i.compact[q] ? view_i.cbase : view_i.wbase;
      OpSplit:
      child_ptr = (counts_i.compact[q] ? view_i.cbase : view_i.wbase) + ptr_t'(counts_i.first_rank);
      default: child_ptr = '0;
    endcase
    internal = counts_i.internal;
    wide = '0;
    wide.child_map = counts_i.child & ~trim_cut;
    wide.compact_map = counts_i.compact & ~trim_cut;
    wide.internal_map = internal[ChunkSize-2:0];
    wide.compact_base = kept(final_ops_o[ArrCompact].kind) ? view_i.cbase : '0;
    wide.wide_base = kept(final_ops_o[ArrWide].kind) ? view_i.wbase : '0;
    wide.result_base = (final_ops_o[ArrResult].kind == OpKeep) ? {view_i.rbase, 1'b0} : '0;
    final_word_o = node_word_t'(wide);
    case (final_kind_o)
      KindTail: begin
        if (counts_i.new_count_r != '0) begin
          final_word_o =
              node_word_t'(make_inner_tail(heap_t'(counts_i.first_bit) + 1'b1, result0_i));
        end else begin
          final_word_o =
              node_word_t'(make_tail(rising.tail_len + 5'(Stride),
                                     {q, rising.tail_bits[TailBits-1:Stride]}, rising.result));
        end
      end
      KindLeaf: begin
        final_word_o = empty_leaf ? '0 : node_word_t'(make_leaf(
          heap_t'(counts_i.first_bit) + 1'b1,
          result0_i,
          heap_t'(counts_i.second_bit) + 1'b1,
          result1_i
        ));
      end
      KindChain: begin
        final_word_o = node_word_t'(make_chain(
          q,
          counts_i.compact[q],
          child_ptr,
          (counts_i.new_count_r != '0) ? heap_t'(counts_i.first_bit) + 1'b1 : '0,
          result0_i
        ));
      end
      default: ;
    endcase
    final_tail = compact_tail_t'(final_word_o[CompactWordWidth-1:0]);
    // in place only a child of the root may not raise its tail
    final_raise_o = !(stop_i && (step_i.depth <= depth_t'(1))) && (final_kind_o == KindTail) &&
        (32'(final_tail.tail_len) <= RaiseLenMax);
    absorb_failed_o = step_i.child && step_i.raise && step_i.stay && (final_kind_o != KindTail);

    // root word: only the edited chunk and its bases change
    root = root_valid_i ? root_i : '0;
    root_internal = {1'b0, root.internal_map};
    root.child_map[ChunkSize*view_i.chunk+:ChunkSize] = counts_i.child & ~trim_cut;
    root.compact_map[ChunkSize*view_i.chunk+:ChunkSize] = counts_i.compact & ~trim_cut;
    root_internal[ChunkSize*view_i.chunk+:ChunkSize] = counts_i.internal;
    root.internal_map = root_internal[4*ChunkSize-2:0];
    if (!kept(final_ops_o[ArrCompact].kind)) root.compact_base[view_i.chunk] = '0;
    if (!kept(final_ops_o[ArrWide].kind)) root.wide_base[view_i.chunk] = '0;
    if (final_ops_o[ArrResult].kind != OpKeep) root.result_base[view_i.chunk] = '0;
    final_root_o = root;

    // a stop node left with nothing, and a wide node that a trim leaves so
    emptied_o = !is_root_o && stop_i && in_place_i && !trim_place_i && (empty_leaf ||
        ((final_kind_o == KindWide) && (children == '0) && (counts_i.new_count_r == '0)));
    left_empty_o = !is_root_o && trim_i.active && (final_kind_o == KindWide) &&
        ((counts_i.child & ~trim_cut) == '0) && (counts_i.new_count_r == '0);
  end

  /* verilator lint_on UNUSEDSIGNAL */

  `PNJ_ASSERT(
      in_place_no_copy_a,
      valid_i && in_place_i && !absorb_failed_o |-> (final_ops_o[ArrCompact].kind inside {OpNone, OpKeep, OpDrop, OpTrim, OpSplit}) && (final_ops_o[ArrWide].kind inside {OpNone, OpKeep, OpDrop, OpTrim, OpSplit}) || (trim_place_i && !trim_i.active))
  `PNJ_ASSERT(
      split_by_chain_a,
      valid_i && ((final_ops_o[ArrCompact].kind == OpSplit) || (final_ops_o[ArrWide].kind == OpSplit)) |-> in_place_i && (final_kind_o == KindChain) && !is_root_o)
  `PNJ_ASSERT(trim_at_wide_a, valid_i && trim_i.active |-> is_root_o || (final_kind_o == KindWide))
  `PNJ_ASSERT(root_stays_root_a,
              valid_i && is_root_o |-> (final_kind_o == KindRoot) || (final_kind_o == KindNone))
  `PNJ_ASSERT(
      chain_has_one_array_a,
      valid_i && (final_kind_o == KindChain) |-> ((final_ops_o[ArrCompact].new_n + final_ops_o[ArrWide].new_n) == rank_t'(1)) || ((final_ops_o[ArrCompact].kind == OpKeep) != (final_ops_o[ArrWide].kind == OpKeep)))

endmodule
