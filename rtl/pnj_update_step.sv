`include "pnj_assert.svh"

module pnj_update_step
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  plan_state_e                         state_i,
    input  logic                                start_i,
    input  logic                                abort_i,
    input  step_t                               step_i,
    input  logic          [                7:0] xbit_i,
    input  logic                                insert_i,
    input  logic                                in_place_i,
    input  logic                                stop_i,
    input  logic                                replace_i,
    input  result_t                             result_i,
    input  logic                                root_valid_i,
    input  root_node_t                          root_i,
    input  node_fmt_e     [       NumDepth-1:0] node_fmt_i,
    input  node_word_t    [       NumDepth-1:0] node_word_i,
    input  logic                                pair_sibling_valid_i,
    input  compact_word_t                       pair_sibling_i,
    output logic                                rd_valid_o,
    input  logic                                rd_ready_i,
    output mem_id_t                             rd_mem_o,
    output ptr_t                                rd_addr_o,
    output logic                                rd_more_o,
    input  logic                                rdata_valid_i,
    input  mem_id_t                             rdata_mem_i,
    input  compact_word_t                       rdata_i,
    input  logic                                result_valid_i,
    input  ptr_t                                result_addr_i,
    input  logic          [ResultWordWidth-1:0] result_word_i,
    output node_fmt_e                           view_fmt_o,
    output logic          [                1:0] view_chunk_o,
    output logic                                need_read_o,
    output logic                                is_root_o,
    output kind_e                               final_kind_o,
    output arr_op_t       [         NumArr-1:0] final_ops_o,
    output node_word_t                          final_word_o,
    output root_node_t                          final_root_o,
    output logic                                final_raise_o,
    output logic                                absorb_failed_o,
    output ptr_t                                replace_addr_o,
    output logic          [ResultWordWidth-1:0] replace_word_o,
    output result_t       [     MaxResults-1:0] results_o,
    output compact_word_t                       sibling_o
);

  // node view and counts
  view_t         view_q;
  counts_t       counts_q;

  // result buffer and sibling word
  result_t       results_q         [MaxResults];
  compact_word_t sibling_q;

  // a result array built from the buffer keeps it; levels above use their own inline results
  logic          results_claimed_q;
  result_t       word_result0;
  result_t       word_result1;
  assign word_result0 = results_claimed_q ? view_q.result0 : results_q[0];
  assign word_result1 = results_claimed_q ? view_q.result1 : results_q[1];

  // reads
  rank_t   rd_words_q;
  rank_t   rd_next_q;
  ptr_t    rd_base_q;
  logic    rd_sibling_q;
  ptr_t    rd_sibling_addr_q;
  mem_id_t rd_sibling_mem_q;
  kind_e   decided_kind_q;

  // node words are viewed through every format and read only in the fields of theirs
  /* verilator lint_off UNUSEDSIGNAL */

  view_t   load_view;

  pnj_update_view u_view (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (state_i == PlanLoad),
      .depth_i     (step_i.depth),
      .chunk_i     (step_i.child ? step_i.pos[7:6] : xbit_i[7:6]),
      .root_valid_i(root_valid_i),
      .root_i      (root_i),
      .node_fmt_i  (node_fmt_i),
      .node_word_i (node_word_i),
      .view_o      (load_view)
  );

  counts_t node_counts;

  pnj_update_node u_node (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (state_i == PlanCount),
      .view_i  (view_q),
      .step_i  (step_i),
      .bit_i   (xbit_i[ChunkWidth-1:0]),
      .insert_i(insert_i),
      .counts_o(node_counts)
  );

  // canonical kind, arrays and new word
  logic  candidate;
  kind_e decide_kind;
  logic  need_results;
  logic  need_sibling;
  rank_t sibling_rank;

  pnj_update_shape u_shape (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (state_i == PlanFinal),
      .step_i         (step_i),
      .view_i         (view_q),
      .counts_i       (counts_q),
      .in_place_i     (in_place_i),
      .stop_i         (stop_i),
      .claimed_i      (results_claimed_q),
      .replace_i      (replace_i),
      .decided_kind_i (decided_kind_q),
      .sibling_i      (sibling_q),
      .result0_i      (word_result0),
      .result1_i      (word_result1),
      .root_valid_i   (root_valid_i),
      .root_i         (root_i),
      .is_root_o      (is_root_o),
      .candidate_o    (candidate),
      .decide_kind_o  (decide_kind),
      .need_results_o (need_results),
      .need_sibling_o (need_sibling),
      .sibling_rank_o (sibling_rank),
      .final_kind_o   (final_kind_o),
      .final_ops_o    (final_ops_o),
      .final_word_o   (final_word_o),
      .final_root_o   (final_root_o),
      .final_raise_o  (final_raise_o),
      .absorb_failed_o(absorb_failed_o)
  );

  /* verilator lint_on UNUSEDSIGNAL */

  // reads of the step: result words first, then the sibling
  logic [ChunkWidth-2:0] read_word;
  logic                  rd_fire;

  assign read_word = (ChunkWidth - 1)'(result_addr_i - rd_base_q);
  assign rd_valid_o = (state_i == PlanRead) && ((rd_next_q < rd_words_q) || rd_sibling_q);
  assign rd_fire = rd_valid_o && rd_ready_i;
  assign rd_more_o = (rd_next_q < rd_words_q) && ((rd_next_q + 1'b1 < rd_words_q) || rd_sibling_q);
  assign rd_mem_o = (rd_next_q < rd_words_q) ? MemResult : rd_sibling_mem_q;
  assign rd_addr_o = (rd_next_q < rd_words_q) ? rd_base_q + ptr_t'(rd_next_q) : rd_sibling_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_words_q <= '0;
      rd_next_q <= '0;
      rd_base_q <= '0;
      rd_sibling_q <= 1'b0;
      rd_sibling_addr_q <= '0;
      rd_sibling_mem_q <= '0;
      decided_kind_q <= KindNone;
      results_claimed_q <= 1'b0;
    end else if (!abort_i) begin
      case (state_i)
        PlanIdle: begin
          if (start_i) results_claimed_q <= 1'b0;
        end
        PlanDecide: begin
          decided_kind_q <= decide_kind;
          rd_next_q <= '0;
          rd_words_q <= replace_i ? rank_t'(1) : need_results ? arr_words(
              ArrResult, counts_q.count_r
          ) : '0;
          rd_base_q <= replace_i ? view_q.rbase + ptr_t'(counts_q.rank_r[RankWidth-1:1]) : view_q.rbase;
          rd_sibling_q <= need_sibling;
          rd_sibling_addr_q <= view_q.cbase + ptr_t'(sibling_rank);
          rd_sibling_mem_q <= compact_mem(32'(depth_stage(step_i.depth + 1'b1)));
        end
        PlanRead: begin
          if (rd_fire) begin
            if (rd_next_q < rd_words_q) begin
              rd_next_q <= rd_next_q + 1'b1;
            end else begin
              rd_sibling_q <= 1'b0;
            end
          end
        end
        PlanFinal: begin
          if (final_ops_o[ArrResult].kind == OpFresh) results_claimed_q <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  // node view, counts, result buffer and sibling word
  always_ff @(posedge clk_i) begin
    case (state_i)
      PlanPair: begin
        if (pair_sibling_valid_i) sibling_q <= pair_sibling_i;
      end
      PlanLoad: begin
        view_q <= load_view;
        if (!results_claimed_q) begin
          results_q[0] <= load_view.result0;
          results_q[1] <= load_view.result1;
        end
      end
      PlanCount: begin
        counts_q <= node_counts;
      end
      PlanRead, PlanReadWait: begin
        if (result_valid_i) begin
          results_q[2*read_word]   <= result_word_i[ResultWidth-1:0];
          results_q[2*read_word+1] <= result_word_i[2*ResultWidth-1:ResultWidth];
        end
        if (rdata_valid_i && (rdata_mem_i != MemVrf)) begin
          sibling_q <= rdata_i;
        end
      end
      PlanEdit: begin
        if (!step_i.child) begin
          for (int unsigned e = 0; e < MaxResults; e++) begin
            if (insert_i) begin
              if (e == 32'(counts_q.rank_r)) results_q[e] <= result_i;
              else if (e > 32'(counts_q.rank_r)) results_q[e] <= results_q[e-1];
            end else if ((e >= 32'(counts_q.rank_r)) && (e + 1 < MaxResults)) begin
              results_q[e] <= results_q[e+1];
            end
          end
        end
      end
      default: ;
    endcase
  end

  assign view_fmt_o = view_q.fmt;
  assign view_chunk_o = view_q.chunk;
  assign need_read_o = replace_i || need_results || need_sibling;

  // a replaced result keeps the other half of its word
  assign replace_addr_o = rd_base_q;
  assign replace_word_o = counts_q.rank_r[0] ? {result_i, results_q[0]} : {results_q[1], result_i};
  assign sibling_o = sibling_q;

  for (genvar e = 0; e < MaxResults; e++) begin : gen_results
    assign results_o[e] = results_q[e];
  end

  `PNJ_ASSERT(claimed_results_kept_a,
              (state_i == PlanDecide) && results_claimed_q |-> !need_results)
  `PNJ_ASSERT(
      one_result_array_a,
      (state_i == PlanFinal) && results_claimed_q |-> (final_ops_o[ArrResult].kind != OpFresh))

endmodule
