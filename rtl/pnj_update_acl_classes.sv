`include "pnj_assert.svh"

module pnj_update_acl_classes
  import pnj_pkg::*;
  import pnj_acl_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  alloc_i,
    input  logic   [         1:0] alloc_field_i,
    output logic                  alloc_valid_o,
    output class_t                alloc_class_o,
    input  logic                  free_i,
    input  logic   [         1:0] free_field_i,
    input  class_t                free_class_i,
    input  logic                  inside_write_i,
    input  logic   [         1:0] inside_field_i,
    input  class_t                inside_class_i,
    input  logic                  inside_i,
    input  logic   [         1:0] next_field_i,
    input  logic   [ClassWidth:0] next_from_i,
    output logic                  next_any_o,
    output class_t                next_class_o,
    input  logic   [         1:0] query_field_i,
    input  class_t                query_class_i,
    output logic                  query_inside_o
);

  localparam int unsigned SearchWidth = 64;
  localparam int unsigned NumGroups = ClassDepth / SearchWidth;
  localparam int unsigned GroupIndexWidth = $clog2(NumGroups);
  localparam int unsigned OffsetWidth = $clog2(SearchWidth);

  typedef logic [ClassDepth-1:0] class_map_t;
  typedef logic [GroupIndexWidth-1:0] group_t;
  typedef logic [OffsetWidth-1:0] offset_t;

  class_map_t [NumRangeFields-1:0] used_q;
  class_map_t [NumRangeFields-1:0] inside_q;

  // search for a free class, one 64-class group every two cycles
  logic                            searching_q;
  logic                            loaded_q;
  group_t                          group_q;
  group_t                          loaded_group_q;
  logic       [   SearchWidth-1:0] free_word_q;
  logic                            free_any;
  offset_t                         free_offset;
  logic                            grant;
  class_t                          grant_class;

  pnj_acl_first #(
      .Width(SearchWidth)
  ) u_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (free_word_q),
      .any_o  (free_any),
      .index_o(free_offset)
  );

  assign grant = loaded_q && free_any;
  assign grant_class = {loaded_group_q, free_offset};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      searching_q <= 1'b0;
      loaded_q <= 1'b0;
      group_q <= '0;
    end else begin
      loaded_q <= 1'b0;
      if (grant) begin
        searching_q <= 1'b0;
      end else if (searching_q && !loaded_q) begin
        loaded_q <= 1'b1;
        group_q  <= group_q + 1'b1;
      end else if (alloc_i && !searching_q) begin
        searching_q <= 1'b1;
        group_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (searching_q && !loaded_q) begin
      free_word_q <= ~used_q[alloc_field_i][group_q*SearchWidth+:SearchWidth];
      loaded_group_q <= group_q;
    end
  end

  assign alloc_valid_o = grant;
  assign alloc_class_o = grant_class;

  // class state; the base class is always in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned field = 0; field < NumRangeFields; field++) begin
        used_q[field]   <= class_map_t'(1);
        inside_q[field] <= '0;
      end
    end else begin
      if (grant) begin
        used_q[alloc_field_i][grant_class] <= 1'b1;
      end
      if (free_i) begin
        used_q[free_field_i][free_class_i] <= 1'b0;
      end
      if (inside_write_i) begin
        inside_q[inside_field_i][inside_class_i] <= inside_i;
      end
    end
  end

  assign query_inside_o = inside_q[query_field_i][query_class_i];

  // first class in use at or above a class, for the column stream
  pnj_acl_first #(
      .Width(ClassDepth)
  ) u_next (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (used_q[next_field_i] & (class_map_t'('1) << next_from_i)),
      .any_o  (next_any_o),
      .index_o(next_class_o)
  );

  `PNJ_ASSERT(alloc_held_a, searching_q |-> alloc_i)
  `PNJ_ASSERT(alloc_found_a, searching_q && loaded_q && group_q == '0 |-> grant)
  `PNJ_ASSERT(free_in_use_a, free_i |-> used_q[free_field_i][free_class_i])
  `PNJ_ASSERT(base_kept_a, free_i |-> free_class_i != BaseClass)
  `PNJ_ASSERT(grant_apart_a,
              !(grant && free_i && free_field_i == alloc_field_i && free_class_i == grant_class))

endmodule
