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
    input  logic                                delete_i,
    input  logic                                in_place_i,
    input  logic                                trim_place_i,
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
    input  logic                                rdata_perr_i,
    input  node_word_t                          rdata_i,
    input  logic                                result_valid_i,
    input  ptr_t                                result_addr_i,
    input  logic          [ResultWordWidth-1:0] result_word_i,
    output node_fmt_e                           view_fmt_o,
    output logic                                view_form_o,
    output logic          [                1:0] view_chunk_o,
    output logic                                need_read_o,
    output logic                                trim_go_o,
    output logic                                apply_o,
    output logic                                trim_done_o,
    output logic                                trim_cut_o,
    output logic                                trim_perr_o,
    output logic                                emptied_o,
    output logic                                left_empty_o,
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
  logic          sibling_node_q;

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
  logic    rd_sibling_wide_q;
  ptr_t    rd_sibling_addr_q;
  mem_id_t rd_sibling_mem_q;
  kind_e   decided_kind_q;

  // trim found by the scan of the step
  trim_t   trim_q;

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
  logic  sibling_wide;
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
      .trim_place_i   (trim_place_i),
      .trim_i         (trim_q),
      .claimed_i      (results_claimed_q),
      .replace_i      (replace_i),
      .decided_kind_i (decided_kind_q),
      .sibling_i      (sibling_q),
      .sibling_node_i (sibling_node_q),
      .result0_i      (word_result0),
      .result1_i      (word_result1),
      .root_valid_i   (root_valid_i),
      .root_i         (root_i),
      .is_root_o      (is_root_o),
      .candidate_o    (candidate),
      .decide_kind_o  (decide_kind),
      .need_results_o (need_results),
      .need_sibling_o (need_sibling),
      .sibling_wide_o (sibling_wide),
      .sibling_rank_o (sibling_rank),
      .apply_o        (apply_o),
      .final_kind_o   (final_kind_o),
      .final_ops_o    (final_ops_o),
      .final_word_o   (final_word_o),
      .final_root_o   (final_root_o),
      .final_raise_o  (final_raise_o),
      .absorb_failed_o(absorb_failed_o),
      .emptied_o      (emptied_o),
      .left_empty_o   (left_empty_o)
  );

  /* verilator lint_on UNUSEDSIGNAL */

  // reads of the step: result words first, then the sibling, or the words of a trim
  logic    [ChunkWidth-2:0] read_word;
  logic                     step_read;
  logic                     rd_fire;
  logic                     scan_read;
  ptr_t                     scan_addr;
  mem_id_t                  scan_mem_q;

  assign read_word = (ChunkWidth - 1)'(result_addr_i - rd_base_q);
  assign step_read = (state_i == PlanRead) && ((rd_next_q < rd_words_q) || rd_sibling_q);
  assign rd_valid_o = step_read || ((state_i == PlanTrim) && scan_read);
  assign rd_fire = step_read && rd_ready_i;
  assign rd_more_o = (rd_next_q < rd_words_q) && ((rd_next_q + 1'b1 < rd_words_q) || rd_sibling_q);
  always_comb begin
    if (state_i == PlanTrim) begin
      rd_mem_o  = scan_mem_q;
      rd_addr_o = scan_addr;
    end else if (rd_next_q < rd_words_q) begin
      rd_mem_o  = MemResult;
      rd_addr_o = rd_base_q + ptr_t'(rd_next_q);
    end else begin
      rd_mem_o  = rd_sibling_mem_q;
      rd_addr_o = rd_sibling_addr_q;
    end
  end

  // Trim of an emptied end child. The scan reads the child's array from its top down, past the
  // step's own child, to the first word that holds something. The first read goes alone, and
  // up to TrimWindow follow once it has found an empty word, so that a scan that ends at once
  // costs one slot. A canonical delete scans when it takes the top child out of its array.
  localparam int unsigned TrimWindow = 16;
  localparam int unsigned FlightWidth = $clog2(TrimWindow);

  node_fmt_e                   x_fmt;
  rank_t                       x_count;
  rank_t                       x_rank;
  logic      [  ChunkSize-1:0] x_children;
  logic                        scan_start;

  logic                        scan_q;
  logic                        scan_place_q;
  logic                        scan_wide_q;
  ptr_t                        scan_base_q;
  rank_t                       scan_count_q;
  rank_t                       scan_rank_q;
  rank_t                       scan_skip_q;
  logic                        scan_left_q;
  logic      [  ChunkSize-1:0] scan_map_q;
  logic      [  ChunkSize-1:0] scan_children_q;
  logic      [  FlightWidth:0] flight_q;
  logic      [FlightWidth-1:0] flight_head_q;
  logic      [FlightWidth-1:0] flight_tail_q;
  logic      [ ChunkWidth-1:0] flight_pos_q    [TrimWindow];
  rank_t                       flight_rank_q   [TrimWindow];
  logic                        back_q;
  logic                        back_perr_q;
  logic                        back_empty_q;
  logic                        found_q;
  logic                        judged_q;
  logic      [ ChunkWidth-1:0] found_pos_q;
  rank_t                       found_rank_q;
  logic                        perr_q;

  logic      [ ChunkWidth-1:0] scan_pos;
  logic                        scan_skip;
  logic                        scan_issue;
  logic                        scan_advance;
  logic                        back;
  logic                        back_empty;
  logic                        found;

  always_comb begin
    x_fmt = step_i.old_fmt;
    x_count = (x_fmt == FmtWide) ? counts_q.count_w : counts_q.count_c;
    x_rank = (x_fmt == FmtWide) ? counts_q.rank_w : counts_q.rank_c;
    x_children = view_q.child & ((x_fmt == FmtWide) ? ~view_q.compact : view_q.compact);
  end

  assign trim_go_o = (trim_place_i && !apply_o) || (delete_i && !in_place_i && step_i.child &&
      (x_fmt != FmtNone) && (step_i.new_fmt != x_fmt) &&
      (is_root_o ? (decide_kind == KindRoot) : (view_q.fmt == FmtWide) && (decide_kind == KindWide)) &&
      (x_count >= rank_t'(2)) && (x_rank == x_count - 1'b1));
  assign scan_start = (state_i == PlanDecide) && trim_go_o;

  assign scan_pos = highest_bit(scan_map_q);
  assign scan_skip = scan_left_q && !found_q && (scan_rank_q == scan_skip_q);
  assign scan_read = scan_left_q && !found_q && !scan_skip &&
      (32'(flight_q) < (judged_q ? TrimWindow : 1));
  assign scan_addr = scan_base_q + ptr_t'(scan_rank_q);
  assign scan_issue = (state_i == PlanTrim) && scan_read && rd_ready_i;
  assign scan_advance = (state_i == PlanTrim) && (scan_skip || (scan_read && rd_ready_i));
  assign trim_done_o = found_q || !scan_left_q;

  // a return is judged a cycle after it arrives, against the oldest read in flight
  assign back = rdata_valid_i && ((state_i == PlanTrim) || (state_i == PlanTrimWait)) &&
      (rdata_mem_i == scan_mem_q);
  // a wide word read by a trim is judged by its maps, or a form by the compact word in it
  /* verilator lint_off UNUSEDSIGNAL */
  wide_node_t back_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  assign back_wide = wide_node_t'(rdata_i);
  assign back_empty = scan_wide_q ? wide_empty(rdata_i) : (rdata_i[CompactWordWidth-1:0] == '0);
  assign found = back_q && !found_q && (back_perr_q || !back_empty_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= 1'b0;
      scan_left_q <= 1'b0;
      flight_q <= '0;
      flight_head_q <= '0;
      flight_tail_q <= '0;
      back_q <= 1'b0;
      found_q <= 1'b0;
      judged_q <= 1'b0;
      perr_q <= 1'b0;
      trim_q <= '0;
    end else if (abort_i) begin
      scan_q <= 1'b0;
      scan_left_q <= 1'b0;
      flight_q <= '0;
      flight_head_q <= '0;
      flight_tail_q <= '0;
      back_q <= 1'b0;
      found_q <= 1'b0;
      judged_q <= 1'b0;
      perr_q <= 1'b0;
    end else begin
      back_q <= back;
      perr_q <= found && back_perr_q;
      if (state_i == PlanLoad) begin
        scan_q <= 1'b0;
        trim_q <= '0;
      end
      if (scan_start) begin
        scan_q <= 1'b1;
        scan_left_q <= 1'b1;
        scan_rank_q <= x_count - 1'b1;
        flight_q <= '0;
        flight_head_q <= '0;
        flight_tail_q <= '0;
        found_q <= 1'b0;
        judged_q <= 1'b0;
      end else begin
        if (scan_advance) begin
          scan_rank_q <= scan_rank_q - 1'b1;
          if (scan_rank_q == '0) scan_left_q <= 1'b0;
        end
        if (scan_issue) flight_tail_q <= flight_tail_q + 1'b1;
        if (back_q) flight_head_q <= flight_head_q + 1'b1;
        flight_q <= flight_q + (FlightWidth + 1)'(scan_issue) - (FlightWidth + 1)'(back_q);
        if (found) found_q <= 1'b1;
        if (back_q) judged_q <= 1'b1;
      end
      // the words kept run up to the word found, or none is kept
      if ((state_i == PlanEdit) && scan_q) begin
        trim_q.active <= scan_place_q ? (!found_q || (found_rank_q < scan_skip_q)) :
            (!found_q || (found_rank_q + rank_t'(2) < scan_count_q));
        trim_q.wide <= scan_wide_q;
        trim_q.keep <= found_q ? found_rank_q + 1'b1 : '0;
        trim_q.cut <= scan_children_q & ~(found_q ? (below_mask(
            found_pos_q
        ) | (64'd1 << found_pos_q)) : '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_start) begin
      scan_place_q <= trim_place_i;
      scan_wide_q <= (x_fmt == FmtWide);
      scan_base_q <= (x_fmt == FmtWide) ? view_q.wbase : view_q.cbase;
      scan_mem_q <= arr_mem(step_i.depth, (x_fmt == FmtWide) ? ArrWide : ArrCompact);
      scan_count_q <= x_count;
      scan_skip_q <= x_rank;
      scan_map_q <= x_children;
      // the step's own child leaves by its edit, and the cut takes the words above the one found
      scan_children_q <= x_children & ~(64'd1 << step_i.pos[ChunkWidth-1:0]);
    end else if (scan_advance) begin
      scan_map_q <= scan_map_q & ~(64'd1 << scan_pos);
    end
    if (scan_issue) begin
      flight_pos_q[flight_tail_q]  <= scan_pos;
      flight_rank_q[flight_tail_q] <= scan_rank_q;
    end
    if (back) begin
      back_perr_q  <= rdata_perr_i;
      back_empty_q <= back_empty;
    end
    if (found) begin
      found_pos_q  <= flight_pos_q[flight_head_q];
      found_rank_q <= flight_rank_q[flight_head_q];
    end
  end

  assign trim_cut_o  = trim_q.active;
  assign trim_perr_o = perr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_words_q <= '0;
      rd_next_q <= '0;
      rd_base_q <= '0;
      rd_sibling_q <= 1'b0;
      rd_sibling_wide_q <= 1'b0;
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
          rd_sibling_wide_q <= sibling_wide;
          rd_sibling_addr_q <= (sibling_wide ? view_q.wbase : view_q.cbase) + ptr_t'(sibling_rank);
          rd_sibling_mem_q <= arr_mem(step_i.depth, sibling_wide ? ArrWide : ArrCompact);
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
        if (pair_sibling_valid_i) begin
          sibling_q <= pair_sibling_i;
          sibling_node_q <= 1'b0;
        end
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
        // a wide node read as the sibling is a node, whatever it holds
        if (rdata_valid_i && (rdata_mem_i != MemVrf)) begin
          sibling_q <= rdata_i[CompactWordWidth-1:0];
          sibling_node_q <= rd_sibling_wide_q && !is_form(rdata_i);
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
  assign view_form_o = view_q.form;
  assign view_chunk_o = view_q.chunk;
  assign need_read_o = replace_i || need_results || need_sibling;

  // a replaced result keeps the other half of its word
  assign replace_addr_o = rd_base_q;
  assign replace_word_o = counts_q.rank_r[0] ? {result_i, results_q[0]} : {results_q[1], result_i};
  assign sibling_o = sibling_q;

  for (genvar e = 0; e < MaxResults; e++) begin : gen_results
    assign results_o[e] = results_q[e];
  end

  `PNJ_ASSERT(trim_alone_a, (state_i == PlanDecide) && trim_go_o |-> !need_read_o)
  `PNJ_ASSERT(
      sibling_from_its_array_a,
      (state_i == PlanRead) && rdata_valid_i && (rdata_mem_i != MemVrf) |-> (rdata_mem_i == rd_sibling_mem_q))
  `PNJ_ASSERT(trim_return_expected_a, back |-> (flight_q != '0))
  `PNJ_ASSERT(
      trimmed_wide_bare_a,
      back && scan_wide_q && back_empty && !rdata_perr_i |-> (back_wide.result_base == '0) && (back_wide.compact_base == '0) && (back_wide.wide_base == '0))
  `PNJ_ASSERT(claimed_results_kept_a,
              (state_i == PlanDecide) && results_claimed_q |-> !need_results)
  `PNJ_ASSERT(
      one_result_array_a,
      (state_i == PlanFinal) && results_claimed_q |-> (final_ops_o[ArrResult].kind != OpFresh))

endmodule
