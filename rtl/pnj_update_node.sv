`include "pnj_assert.svh"

module pnj_update_node
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  view_t                    view_i,
    input  step_t                    step_i,
    input  logic    [ChunkWidth-1:0] bit_i,
    input  logic                     insert_i,
    output counts_t                  counts_o
);

  logic [ChunkWidth-1:0] position;
  logic [ ChunkSize-1:0] compact_children;
  logic [ ChunkSize-1:0] wide_children;
  logic [ ChunkSize-1:0] below_position;
  logic [ ChunkSize-1:0] below_bit;

  assign position = step_i.pos[ChunkWidth-1:0];

  logic [ChunkSize-1:0] child_map;
  logic [ChunkSize-1:0] compact_map;
  logic [ChunkSize-1:0] internal_map;

  // edited maps
  always_comb begin
    child_map = view_i.child;
    compact_map = view_i.compact;
    internal_map = view_i.internal;
    if (step_i.child) begin
      child_map[position]   = (step_i.new_fmt != FmtNone);
      compact_map[position] = (step_i.new_fmt == FmtCompact);
    end else begin
      internal_map[bit_i] = insert_i;
    end
  end

  assign counts_o.child = child_map;
  assign counts_o.compact = compact_map;
  assign counts_o.internal = internal_map;
  assign compact_children = view_i.child & view_i.compact;
  assign wide_children = view_i.child & ~view_i.compact;
  assign below_position = below_mask(position);
  assign below_bit = below_mask(bit_i);

  // counts before and after, ranks of the edited entry
  assign counts_o.count_c = rank_t'(popcount64(compact_children));
  assign counts_o.count_w = rank_t'(popcount64(wide_children));
  assign counts_o.count_r = rank_t'(popcount64(view_i.internal));
  assign counts_o.rank_c = rank_t'(popcount64(compact_children & below_position));
  assign counts_o.rank_w = rank_t'(popcount64(wide_children & below_position));
  assign counts_o.rank_r = rank_t'(popcount64(view_i.internal & below_bit));
  assign counts_o.new_count_c = rank_t'(popcount64(child_map & compact_map));
  assign counts_o.new_count_w = rank_t'(popcount64(child_map & ~compact_map));
  assign counts_o.new_count_r = rank_t'(popcount64(internal_map));

  // the entries that survive a collapse into a compact word, and the rank of that child in its
  // old array
  assign counts_o.first_child = lowest_bit(child_map);
  assign counts_o.first_rank = rank_t'(popcount64(
      (view_i.compact[lowest_bit(
          child_map
      )] ? compact_children : wide_children) & below_mask(
          lowest_bit(child_map))
  ));
  assign counts_o.first_bit = lowest_bit(internal_map);
  assign counts_o.second_bit = lowest_bit(without_lowest(internal_map));

  // the view's bases and inline results pass by this module; only its maps are counted
  logic unused_view;
  assign unused_view = ^{view_i.cbase, view_i.wbase, view_i.rbase, view_i.fmt, view_i.chunk,
                         view_i.others_empty, view_i.result0, view_i.result1, view_i.form,
                         step_i.depth, step_i.pos[7:6], step_i.old_fmt, step_i.raise, step_i.stay,
                         step_i.raise_word};

  `PNJ_ASSERT(compact_subset_a, valid_i |-> (view_i.compact & ~view_i.child) == '0)
  `PNJ_ASSERT(
      edit_changes_child_a,
      valid_i && step_i.child |-> (step_i.old_fmt != step_i.new_fmt) || (step_i.new_fmt == FmtCompact))

endmodule
