`include "pnj_assert.svh"

module pnj_update_acl_scan
  import pnj_pkg::*;
  import pnj_acl_pkg::*;
  import pnj_update_acl_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  acl_cmd_t                        cmd_i,
    input  logic                            range_load_i,
    input  logic                            range_edges_i,
    input  logic                            scan_clear_i,
    input  logic                            scanning_i,
    input  logic                            field_start_i,
    input  field_t                          field_i,
    input  rank_t      [NumRangeFields-1:0] count_i,
    input  logic                            stream_fail_i,
    input  logic                            pop_i,
    input  ret_entry_t                      head_i,
    input  logic                            head_bound_i,
    input  bound_t                          head_word_i,
    input  rank_t                           head_rank_i,
    input  logic                            edge_place_i,
    input  edge_ref_t                       edge_ref_i,
    input  logic                            stack_clear_i,
    input  logic                            stack_pop_i,
    input  logic                            edge_is_lo_i,
    input  rank_t                           item_i,
    input  logic                            items_left_i,
    input  logic                            alloc_i,
    input  logic                            free_i,
    input  class_t                          free_class_i,
    input  rank_t                           next_from_i,
    input  class_t                          column_class_i,
    output logic                            edge_present_o,
    output logic                            edge_equal_o,
    output rank_t                           edge_pos_o,
    output class_t                          edge_split_o,
    output addr_t                           edge_value_o,
    output logic       [NumRangeFields-1:0] too_many_o,
    output logic                            alloc_valid_o,
    output class_t                          alloc_class_o,
    output logic                            next_any_o,
    output class_t                          next_class_o,
    output logic                            query_inside_o,
    output logic                            cmp_valid_o,
    output logic                            bit_valid_o,
    output edge_ref_t                       stack_top_o,
    output stack_ptr_t                      stack_ptr_o
);

  // rule ranges per field
  addr_t      [NumRangeFields-1:0] lo_q;
  addr_t      [NumRangeFields-1:0] hi_q;
  addr_t      [NumRangeFields-1:0] next_q;
  logic       [NumRangeFields-1:0] has_lo_q;
  logic       [NumRangeFields-1:0] has_next_q;

  // what the scan found
  rank_t      [NumRangeFields-1:0] pos_lo_q;
  rank_t      [NumRangeFields-1:0] pos_next_q;
  logic       [NumRangeFields-1:0] eq_lo_q;
  logic       [NumRangeFields-1:0] eq_next_q;
  class_t     [NumRangeFields-1:0] split_lo_q;
  class_t     [NumRangeFields-1:0] split_next_q;
  logic       [NumRangeFields-1:0] new_lo;
  logic       [NumRangeFields-1:0] new_next;

  // scan compare, one cycle behind the pop
  logic                            cmp_valid_q;
  rank_t                           cmp_rank_q;
  class_t                          cmp_class_q;
  logic                            cmp_below_lo_q;
  logic                            cmp_eq_lo_q;
  logic                            cmp_below_next_q;
  logic                            cmp_eq_next_q;

  // delete scan: the rule's bit in each class, base class first
  logic                            bit_valid_q;
  logic                            bit_q;
  rank_t                           bit_rank_q;
  logic                            prev_bit_q;
  rank_t                           vector_pop_q;

  // edges done, for the delete's releases and a write's rollback
  edge_ref_t  [      NumEdges-1:0] stack_q;
  stack_ptr_t                      stack_ptr_q;
  logic                            stack_push;
  edge_ref_t                       stack_entry;

  // class updates
  logic                            inside_write;
  class_t                          inside_class;
  logic                            inside_bit;
  logic                            unused_fields;

  assign unused_fields = ^{cmd_i, head_i, head_word_i};

  // ranges

  always_ff @(posedge clk_i) begin
    if (range_load_i) begin
      for (int unsigned field = 0; field < NumRangeFields; field++) begin
        addr_t value;
        len_t  length;
        addr_t host_mask;
        if (field == FieldSrcAddr || field == FieldDstAddr) begin
          value  = (field == FieldSrcAddr) ? cmd_i.src_prefix : cmd_i.dst_prefix;
          length = (field == FieldSrcAddr) ? cmd_i.src_len : cmd_i.dst_len;
          if (cmd_i.family == FamIpv4) begin
            value  = {MappedBits'(16'hffff), value[Ipv4Width-1:0]};
            length = length + len_t'(MappedBits);
          end
          host_mask = (length >= len_t'(AddrWidth)) ? '0 : ('1 >> length);
          lo_q[field] <= value & ~host_mask;
          hi_q[field] <= value | host_mask;
        end else begin
          lo_q[field] <= (field == FieldSrcPort) ? addr_t'(cmd_i.src_port_lo)
              : addr_t'(cmd_i.dst_port_lo);
          hi_q[field] <= (field == FieldSrcPort) ? addr_t'(cmd_i.src_port_hi)
              : addr_t'(cmd_i.dst_port_hi);
        end
      end
    end

    if (range_edges_i) begin
      for (int unsigned field = 0; field < NumRangeFields; field++) begin
        next_q[field]   <= hi_q[field] + 1'b1;
        has_lo_q[field] <= (lo_q[field] != '0);
        if (field == FieldSrcAddr || field == FieldDstAddr) begin
          has_next_q[field] <= (hi_q[field] != '1);
        end else begin
          has_next_q[field] <= (hi_q[field][PortWidth-1:0] != '1);
        end
      end
    end

    // scan: the compare is registered, then applied
    if (scan_clear_i) begin
      for (int unsigned field = 0; field < NumRangeFields; field++) begin
        pos_lo_q[field] <= '0;
        pos_next_q[field] <= '0;
        eq_lo_q[field] <= 1'b0;
        eq_next_q[field] <= 1'b0;
        split_lo_q[field] <= BaseClass;
        split_next_q[field] <= BaseClass;
      end
    end

    if (scanning_i && pop_i && head_bound_i) begin
      cmp_rank_q <= head_rank_i;
      cmp_class_q <= head_word_i.class_id;
      cmp_below_lo_q <= head_word_i.value < lo_q[field_i];
      cmp_eq_lo_q <= head_word_i.value == lo_q[field_i];
      cmp_below_next_q <= head_word_i.value < next_q[field_i];
      cmp_eq_next_q <= head_word_i.value == next_q[field_i];
    end

    if (cmp_valid_q) begin
      if (cmp_below_lo_q) begin
        pos_lo_q[field_i]   <= cmp_rank_q;
        split_lo_q[field_i] <= cmp_class_q;
      end
      if (cmp_eq_lo_q) begin
        eq_lo_q[field_i] <= 1'b1;
      end
      if (cmp_below_next_q) begin
        pos_next_q[field_i]   <= cmp_rank_q;
        split_next_q[field_i] <= cmp_class_q;
      end
      if (cmp_eq_next_q) begin
        eq_next_q[field_i] <= 1'b1;
      end
    end

    if (scanning_i && pop_i && !head_bound_i) begin
      bit_q <= head_i.rule_bit;
      bit_rank_q <= vector_pop_q;
    end
  end

  // table full: a new boundary is an edge with no equal boundary
  always_comb begin
    for (int unsigned field = 0; field < NumRangeFields; field++) begin
      new_lo[field] = has_lo_q[field] && !eq_lo_q[field];
      new_next[field] = has_next_q[field] && !eq_next_q[field];
      too_many_o[field] = (count_i[field] + rank_t'(new_lo[field]) + rank_t'(new_next[field]))
          > rank_t'(MaxBounds);
    end
  end

  // compare and bit strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      bit_valid_q <= 1'b0;
      stack_ptr_q <= '0;
    end else begin
      cmp_valid_q <= scanning_i && pop_i && head_bound_i && !head_i.perr && !stream_fail_i;
      bit_valid_q <= scanning_i && pop_i && !head_bound_i && !head_i.perr && !stream_fail_i
          && cmd_i.remove;

      if (stack_clear_i) begin
        stack_ptr_q <= '0;
      end else if (stack_pop_i) begin
        stack_ptr_q <= stack_ptr_q - 1'b1;
      end else if (stack_push) begin
        stack_ptr_q <= stack_ptr_q + 1'b1;
      end
    end
  end

  // these two hold through reset, as the sequencer's other unreset registers do
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (field_start_i) begin
        vector_pop_q <= '0;
      end else if (scanning_i && pop_i && !head_bound_i) begin
        vector_pop_q <= vector_pop_q + 1'b1;
      end

      if (field_start_i) begin
        prev_bit_q <= 1'b0;
      end else if (bit_valid_q) begin
        prev_bit_q <= bit_q;
      end
    end
  end

  // edges done: a write's placed boundaries, or a delete's edges as its scan finds them.
  // the delete's edges are where its bit turns on and off along the ranks
  always_comb begin
    stack_push  = 1'b0;
    stack_entry = edge_ref_i;
    if (edge_place_i) begin
      stack_push = 1'b1;
    end else if (bit_valid_q && ((bit_q && !prev_bit_q && bit_rank_q != '0)
                                 || (!bit_q && prev_bit_q))) begin
      stack_push  = 1'b1;
      stack_entry = '{field: field_i, rank: bit_rank_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (stack_push) begin
      stack_q[stack_index_t'(stack_ptr_q)] <= stack_entry;
    end
  end

  // the edge in hand, past the range or at its low end
  assign edge_present_o = edge_is_lo_i ? has_lo_q[edge_ref_i.field] : has_next_q[edge_ref_i.field];
  assign edge_equal_o = edge_is_lo_i ? eq_lo_q[edge_ref_i.field] : eq_next_q[edge_ref_i.field];
  assign edge_pos_o = edge_is_lo_i ? pos_lo_q[edge_ref_i.field] : pos_next_q[edge_ref_i.field];
  assign edge_split_o = edge_is_lo_i ? split_lo_q[edge_ref_i.field] : split_next_q[edge_ref_i.field];
  assign edge_value_o = edge_is_lo_i ? lo_q[edge_ref_i.field] : next_q[edge_ref_i.field];

  assign cmp_valid_o = cmp_valid_q;
  assign bit_valid_o = bit_valid_q;
  assign stack_top_o = stack_q[stack_index_t'(stack_ptr_q-1'b1)];
  assign stack_ptr_o = stack_ptr_q;

  // inside bits: the scan's compares, the base class, then each new class
  always_comb begin
    inside_write = 1'b0;
    inside_class = cmp_class_q;
    inside_bit   = !cmp_below_lo_q && (cmp_below_next_q || !has_next_q[field_i]);
    if (scanning_i && cmp_valid_q && !cmd_i.remove) begin
      inside_write = 1'b1;
    end else if (scanning_i && !cmd_i.remove) begin
      inside_write = (item_i == '0) && items_left_i;
      inside_class = BaseClass;
      inside_bit   = !has_lo_q[field_i];
    end else if (alloc_valid_o) begin
      inside_write = 1'b1;
      inside_class = alloc_class_o;
      inside_bit   = edge_is_lo_i;
    end
  end

  pnj_update_acl_classes u_classes (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc_i),
      .alloc_field_i (field_i),
      .alloc_valid_o (alloc_valid_o),
      .alloc_class_o (alloc_class_o),
      .free_i        (free_i),
      .free_field_i  (field_i),
      .free_class_i  (free_class_i),
      .inside_write_i(inside_write),
      .inside_field_i(field_i),
      .inside_class_i(inside_class),
      .inside_i      (inside_bit),
      .next_field_i  (field_i),
      .next_from_i   (next_from_i),
      .next_any_o    (next_any_o),
      .next_class_o  (next_class_o),
      .query_field_i (field_i),
      .query_class_i (column_class_i),
      .query_inside_o(query_inside_o)
  );

  `PNJ_ASSERT(one_push_a, stack_push |-> stack_ptr_q < stack_ptr_t'(NumEdges))

endmodule
