`include "pnj_assert.svh"

module pnj_update_plan
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic                                abort_i,
    input  route_cmd_t                          cmd_i,
    input  logic                                keep_wide_i,
    output logic                                done_o,
    output plan_status_e                        status_o,
    input  vrf_entry_t                          vrf_i,
    input  root_node_t                          root_i,
    input  logic          [       NumDepth-1:0] node_valid_i,
    input  node_fmt_e     [       NumDepth-1:0] node_fmt_i,
    input  node_word_t    [       NumDepth-1:0] node_word_i,
    output logic                                root_write_o,
    output root_node_t                          root_word_o,
    output logic                                node_write_o,
    output depth_t                              node_depth_o,
    output node_word_t                          node_word_o,
    output logic                                rd_valid_o,
    input  logic                                rd_ready_i,
    output mem_id_t                             rd_mem_o,
    output ptr_t                                rd_addr_o,
    input  logic                                slots_idle_i,
    input  logic                                rdata_valid_i,
    input  mem_id_t                             rdata_mem_i,
    input  node_word_t                          rdata_i,
    input  logic                                result_valid_i,
    input  ptr_t                                result_addr_i,
    input  logic          [ResultWordWidth-1:0] result_i,
    output level_t        [       NumDepth-1:0] level_o,
    output arr_op_t                             root_block_o,
    output commit_t                             commit_o,
    output result_t       [     MaxResults-1:0] results_o,
    output compact_word_t                       sibling_o
);

  typedef enum logic [4:0] {
    PlanIdle,
    PlanSetup,
    PlanClassify,
    PlanDefaultRead,
    PlanDefaultWait,
    PlanSpine,
    PlanPair,
    PlanPairTop,
    PlanLoad,
    PlanCount,
    PlanDecide,
    PlanRead,
    PlanReadWait,
    PlanEdit,
    PlanFinal,
    PlanReplace,
    PlanDone
  } plan_state_e;

  plan_state_e         state_q;

  // command
  logic                add_q;
  logic                keep_wide_q;
  family_e             family_q;
  vrf_t                vrf_id_q;
  len_t                len_q;
  result_t             result_q;
  addr_t               key_q;
  depth_t              dx_q;
  logic          [7:0] xbit_q;
  heap_t               xheap_q;
  depth_t              k_q;
  logic                k_valid_q;
  plan_status_e        status_q;

  // plan being built
  level_t              level_q           [  NumDepth];
  arr_op_t             root_block_q;
  commit_t             commit_q;
  result_t             results_q         [MaxResults];
  compact_word_t       sibling_q;

  // step at one depth: the edit coming from below or from the command

  step_t               step_q;
  logic                edit_insert_q;
  logic                replace_q;

  // node view and counts of the step
  view_t               view_q;
  counts_t             counts_q;

  // a result array built from the buffer keeps it; levels above use their own inline results
  logic                results_claimed_q;
  result_t             word_result0;
  result_t             word_result1;
  assign word_result0 = results_claimed_q ? view_q.result0 : results_q[0];
  assign word_result1 = results_claimed_q ? view_q.result1 : results_q[1];

  // reads of the step
  rank_t                  rd_words_q;
  rank_t                  rd_next_q;
  ptr_t                   rd_base_q;
  logic                   rd_sibling_q;
  ptr_t                   rd_sibling_addr_q;
  mem_id_t                rd_sibling_mem_q;
  kind_e                  decided_kind_q;

  // new nodes along the key: spine and tail pair
  depth_t                 walk_q;
  depth_t                 spine_parent_q;
  logic                   after_pair_q;
  depth_t                 pair_top_q;
  logic    [TailBits-1:0] pair_bits_q;
  logic    [LenWidth-1:0] pair_len_q;
  result_t                pair_result_q;

  function automatic depth_t len_depth(input len_t len);
    depth_t depth;
    depth = '0;
    for (int unsigned d = 1; d < NumDepth; d++) begin
      if (len >= depth_offset(depth_t'(d))) depth = depth_t'(d);
    end
    return depth;
  endfunction


  // command set-up
  addr_t  cmd_key;
  depth_t cmd_dx;

  always_comb begin
    addr_t bits;
    bits = (cmd_i.family == FamIpv4) ? {cmd_i.prefix[31:0], 96'b0} : cmd_i.prefix;
    cmd_key = bits & ~({AddrWidth{1'b1}} >> cmd_i.length);
    cmd_dx = len_depth(cmd_i.length);
  end

  // the prefix's own heap, and the node at the deepest depth the key reaches
  logic          [7:0] setup_xbit;
  heap_t               setup_xheap;
  depth_t              setup_k;
  logic                setup_k_valid;
  logic                k_is_root;
  logic                k_is_wide;
  logic                k_is_tail;
  logic                k_is_leaf;
  logic                k_present;
  compact_tail_t       k_tail;
  compact_word_t       k_replaced;

  pnj_update_locate u_locate (
      .len_i          (len_q),
      .key_i          (key_q),
      .dx_i           (dx_q),
      .k_i            (k_q),
      .xbit_i         (xbit_q),
      .xheap_i        (xheap_q),
      .result_i       (result_q),
      .node_valid_i   (node_valid_i),
      .node_fmt_i     (node_fmt_i),
      .node_word_i    (node_word_i),
      .root_internal_i(root_i.internal_map),
      .xbit_o         (setup_xbit),
      .xheap_o        (setup_xheap),
      .k_o            (setup_k),
      .k_valid_o      (setup_k_valid),
      .k_is_root_o    (k_is_root),
      .k_is_wide_o    (k_is_wide),
      .k_is_tail_o    (k_is_tail),
      .k_is_leaf_o    (k_is_leaf),
      .k_present_o    (k_present),
      .k_tail_o       (k_tail),
      .k_replaced_o   (k_replaced)
  );

  // node words are viewed through every format and read only in the fields of theirs
  /* verilator lint_off UNUSEDSIGNAL */

  // node view at the step's depth
  view_t load_view;

  pnj_update_view u_view (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (state_q == PlanLoad),
      .depth_i     (step_q.depth),
      .chunk_i     (step_q.child ? step_q.pos[7:6] : xbit_q[7:6]),
      .root_valid_i(node_valid_i[0]),
      .root_i      (root_i),
      .node_fmt_i  (node_fmt_i),
      .node_word_i (node_word_i),
      .view_o      (load_view)
  );

  // counts after the edit
  counts_t node_counts;

  pnj_update_node u_node (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (state_q == PlanCount),
      .view_i  (view_q),
      .step_i  (step_q),
      .bit_i   (xbit_q[ChunkWidth-1:0]),
      .insert_i(edit_insert_q),
      .counts_o(node_counts)
  );

  // canonical kind, arrays and new word of the step
  logic                    is_root;
  logic                    candidate;
  kind_e                   decide_kind;
  logic                    need_results;
  logic                    need_sibling;
  rank_t                   sibling_rank;
  kind_e                   final_kind;
  arr_op_t    [NumArr-1:0] final_ops;
  node_word_t              final_word;
  root_node_t              final_root;
  logic                    final_raise;
  logic                    absorb_failed;

  pnj_update_shape u_shape (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (state_q == PlanFinal),
      .step_i         (step_q),
      .view_i         (view_q),
      .counts_i       (counts_q),
      .keep_wide_i    (keep_wide_q),
      .replace_i      (replace_q),
      .decided_kind_i (decided_kind_q),
      .sibling_i      (sibling_q),
      .result0_i      (word_result0),
      .result1_i      (word_result1),
      .root_valid_i   (node_valid_i[0]),
      .root_i         (root_i),
      .is_root_o      (is_root),
      .candidate_o    (candidate),
      .decide_kind_o  (decide_kind),
      .need_results_o (need_results),
      .need_sibling_o (need_sibling),
      .sibling_rank_o (sibling_rank),
      .final_kind_o   (final_kind),
      .final_ops_o    (final_ops),
      .final_word_o   (final_word),
      .final_root_o   (final_root),
      .final_raise_o  (final_raise),
      .absorb_failed_o(absorb_failed)
  );

  /* verilator lint_on UNUSEDSIGNAL */

  // new nodes below the path
  logic          [  LenWidth-1:0] spine_len;
  logic                           spine_fits;
  compact_word_t                  spine_word;
  logic          [  LenWidth-1:0] pair_x_len;
  logic                           pair_t_in;
  logic                           pair_x_in;
  logic          [ChunkWidth-1:0] pair_t_chunk;
  logic          [ChunkWidth-1:0] pair_x_chunk;
  heap_t                          pair_t_heap;
  heap_t                          pair_x_heap;
  compact_word_t                  pair_sibling;
  wide_node_t                     pair_wide;
  logic                           pair_next_wide;

  always_comb begin
    spine_len = len_q - depth_offset(walk_q);
    spine_fits = (32'(spine_len) <= TailBits);
    spine_word = spine_fits ? make_tail(spine_len[4:0], key_tail(key_q, walk_q), result_q) :
        make_chain(key_chunk(key_q, walk_q), 1'b1, '0, '0, '0);
    pair_x_len = spine_len;
    pair_t_in = (32'(pair_len_q) < Stride);
    pair_x_in = (32'(pair_x_len) < Stride);
    pair_t_chunk = pair_bits_q[TailBits-1-:ChunkWidth];
    pair_x_chunk = key_chunk(key_q, walk_q);
    pair_t_heap = heap_index(pair_len_q[2:0], pair_t_chunk);
    pair_x_heap = heap_index(pair_x_len[2:0], pair_x_chunk);
    // the two prefixes part at the next depth, below a chain, in a wide node
    pair_next_wide = (32'(pair_len_q) >= 2 * Stride) && (32'(pair_x_len) >= 2 * Stride) &&
        (pair_bits_q[TailBits-1-Stride-:ChunkWidth] != key_chunk(key_q, walk_q + 1'b1));
    pair_wide = '0;
    pair_wide.child_map[pair_t_chunk] = 1'b1;
    pair_wide.child_map[pair_x_chunk] = 1'b1;
    pair_wide.compact_map = pair_wide.child_map;
    pair_sibling =
        make_tail(5'(pair_len_q - LenWidth'(Stride)), pair_bits_q << Stride, pair_result_q);
  end

  function automatic arr_op_t fresh_op(input rank_t count, input src_e src, input rank_t rank);
    arr_op_t op;
    op = '0;
    op.kind = OpFresh;
    op.new_n = count;
    op.src = src;
    op.rank = rank;
    return op;
  endfunction

  function automatic level_t new_level(input kind_e kind, input arr_op_t compact_op);
    level_t level;
    level = '0;
    level.kind = kind;
    level.ops[ArrCompact] = compact_op;
    return level;
  endfunction

  // command id, the vrf entry's own flags and the upper bits of a return are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{k_tail.kind, k_tail.pad, cmd_i.cmd_id, vrf_i.root_valid, vrf_i.pad,
                           rdata_i[WideWordWidth-1:CompactWordWidth]};

  // reads
  logic [ChunkWidth-2:0] read_word;
  assign read_word = (ChunkWidth - 1)'(result_addr_i - rd_base_q);

  logic rd_fire;
  logic rd_more;
  assign rd_more = (rd_next_q < rd_words_q) && ((rd_next_q + 1'b1 < rd_words_q) || rd_sibling_q);
  assign rd_valid_o = (state_q == PlanDefaultRead) ||
      ((state_q == PlanRead) && ((rd_next_q < rd_words_q) || rd_sibling_q));
  assign rd_fire = rd_valid_o && rd_ready_i;

  always_comb begin
    if (state_q == PlanDefaultRead) begin
      rd_mem_o  = MemVrf;
      rd_addr_o = ptr_t'({vrf_id_q, family_q});
    end else if (rd_next_q < rd_words_q) begin
      rd_mem_o  = MemResult;
      rd_addr_o = rd_base_q + ptr_t'(rd_next_q);
    end else begin
      rd_mem_o  = rd_sibling_mem_q;
      rd_addr_o = rd_sibling_addr_q;
    end
  end

  // path writes
  always_comb begin
    root_write_o = 1'b0;
    root_word_o  = final_root;
    node_write_o = 1'b0;
    node_depth_o = step_q.depth;
    node_word_o  = final_word;
    case (state_q)
      PlanClassify: begin
        node_depth_o = k_q;
        node_word_o  = node_word_t'(k_replaced);
        node_write_o = add_q && k_present && !k_is_root && !k_is_wide;
      end
      PlanSpine: begin
        node_depth_o = walk_q;
        node_word_o  = node_word_t'(spine_word);
        node_write_o = 1'b1;
      end
      PlanPair: begin
        node_depth_o = walk_q;
        node_write_o = 1'b1;
        if (pair_t_in && pair_x_in) begin
          node_word_o = (pair_t_heap < pair_x_heap) ?
              node_word_t'(make_leaf(pair_t_heap, pair_result_q, pair_x_heap, result_q)) :
              node_word_t'(make_leaf(pair_x_heap, result_q, pair_t_heap, pair_result_q));
        end else if (pair_t_in) begin
          node_word_o =
              node_word_t'(make_chain(pair_x_chunk, 1'b1, '0, pair_t_heap, pair_result_q));
        end else if (pair_x_in) begin
          node_word_o = node_word_t'(make_chain(pair_t_chunk, 1'b1, '0, pair_x_heap, result_q));
        end else if (pair_t_chunk == pair_x_chunk) begin
          node_word_o = node_word_t'(make_chain(pair_x_chunk, !pair_next_wide, '0, '0, '0));
        end else begin
          node_word_o = node_word_t'(pair_wide);
        end
      end
      PlanFinal: begin
        root_write_o = is_root && !replace_q && !absorb_failed;
        node_write_o = !is_root && !replace_q && !absorb_failed;
      end
      default: ;
    endcase
  end

  // next step one level up, or a result edit at a depth
  function automatic step_t step_up(input depth_t depth, input node_fmt_e old_fmt,
                                    input node_fmt_e new_fmt, input logic raise,
                                    input compact_word_t raise_word);
    step_t step;
    step.depth = depth;
    step.child = 1'b1;
    step.pos = key_position(key_q, depth);
    step.old_fmt = old_fmt;
    step.new_fmt = new_fmt;
    step.raise = raise;
    step.raise_word = raise_word;
    return step;
  endfunction

  function automatic step_t result_step(input depth_t depth);
    step_t step;
    step = '0;
    step.depth = depth;
    return step;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PlanIdle;
      status_q <= PlanOk;
      add_q <= 1'b0;
      keep_wide_q <= 1'b0;
      family_q <= FamIpv4;
      vrf_id_q <= '0;
      len_q <= '0;
      result_q <= '0;
      key_q <= '0;
      dx_q <= '0;
      xbit_q <= '0;
      xheap_q <= '0;
      k_q <= '0;
      k_valid_q <= 1'b0;
      step_q <= '0;
      edit_insert_q <= 1'b0;
      replace_q <= 1'b0;
      rd_words_q <= '0;
      rd_next_q <= '0;
      rd_base_q <= '0;
      rd_sibling_q <= 1'b0;
      rd_sibling_addr_q <= '0;
      rd_sibling_mem_q <= '0;
      decided_kind_q <= KindNone;
      walk_q <= '0;
      spine_parent_q <= '0;
      after_pair_q <= 1'b0;
      pair_top_q <= '0;
      pair_bits_q <= '0;
      pair_len_q <= '0;
      pair_result_q <= '0;
      root_block_q <= '0;
      commit_q <= '0;
      results_claimed_q <= 1'b0;
      for (int unsigned d = 0; d < NumDepth; d++) begin
        level_q[d] <= '0;
      end
    end else if (abort_i) begin
      state_q <= PlanIdle;
    end else begin
      case (state_q)
        PlanIdle: begin
          if (start_i) begin
            add_q <= (cmd_i.opcode == OpRouteAdd);
            keep_wide_q <= keep_wide_i;
            family_q <= cmd_i.family;
            vrf_id_q <= cmd_i.vrf;
            len_q <= cmd_i.length;
            result_q <= cmd_i.result;
            key_q <= cmd_key;
            dx_q <= cmd_dx;
            status_q <= PlanOk;
            replace_q <= 1'b0;
            results_claimed_q <= 1'b0;
            root_block_q <= '0;
            commit_q <= '0;
            for (int unsigned d = 0; d < NumDepth; d++) begin
              level_q[d] <= '0;
            end
            state_q <= (cmd_i.length == '0) ? PlanDefaultRead : PlanSetup;
          end
        end

        PlanSetup: begin
          xbit_q <= setup_xbit;
          xheap_q <= setup_xheap;
          k_q <= setup_k;
          k_valid_q <= setup_k_valid;
          state_q <= PlanClassify;
        end

        PlanClassify: begin
          edit_insert_q <= add_q;
          if (!add_q && (!k_valid_q || !k_present)) begin
            status_q <= PlanNotFound;
            state_q  <= PlanDone;
          end else if (!k_valid_q) begin
            // first prefix of the vrf and family: a new root
            step_q <= result_step('0);
            if (dx_q == '0) begin
              state_q <= PlanLoad;
            end else begin
              walk_q <= depth_t'(1);
              spine_parent_q <= '0;
              after_pair_q <= 1'b0;
              state_q <= PlanSpine;
            end
          end else if (add_q && k_present) begin
            if (k_is_root || k_is_wide) begin
              step_q <= result_step(k_q);
              replace_q <= 1'b1;
              state_q <= PlanLoad;
            end else begin
              level_q[k_q].kind <= k_is_tail ? KindTail : k_is_leaf ? KindLeaf : KindChain;
              commit_q.kind <= CommitLevel;
              commit_q.depth <= k_q;
              state_q <= PlanDone;
            end
          end else if (k_is_tail && add_q) begin
            walk_q <= k_q;
            pair_top_q <= k_q;
            pair_bits_q <= k_tail.tail_bits;
            pair_len_q <= LenWidth'(k_tail.tail_len);
            pair_result_q <= k_tail.result;
            state_q <= PlanPair;
          end else if (k_is_tail) begin
            step_q  <= step_up(k_q - 1'b1, FmtCompact, FmtNone, 1'b0, '0);
            state_q <= PlanLoad;
          end else if (k_q == dx_q) begin
            step_q  <= result_step(k_q);
            state_q <= PlanLoad;
          end else begin
            walk_q <= k_q + 1'b1;
            spine_parent_q <= k_q;
            after_pair_q <= 1'b0;
            state_q <= PlanSpine;
          end
        end

        PlanDefaultRead: begin
          if (rd_fire) state_q <= PlanDefaultWait;
        end

        PlanDefaultWait: begin
          if (rdata_valid_i && (rdata_mem_i == MemVrf)) begin
            vrf_entry_t entry;
            entry = vrf_entry_t'(rdata_i[VrfWordWidth-1:0]);
            commit_q.kind <= CommitVrf;
            if (add_q) begin
              entry.default_valid  = 1'b1;
              entry.default_result = result_q;
            end else begin
              if (!entry.default_valid) status_q <= PlanNotFound;
              entry.default_valid  = 1'b0;
              entry.default_result = '0;
            end
            commit_q.vrf <= entry;
            state_q <= PlanDone;
          end
        end

        PlanSpine: begin
          level_q[walk_q] <= new_level(
              spine_fits ? KindTail : KindChain,
              spine_fits ? '0 : fresh_op(
                  rank_t'(1), SrcChild, '0)
          );
          walk_q <= walk_q + 1'b1;
          if (spine_fits) begin
            if (after_pair_q) begin
              state_q <= PlanPairTop;
            end else begin
              step_q  <= step_up(spine_parent_q, FmtNone, FmtCompact, 1'b0, '0);
              state_q <= PlanLoad;
            end
          end
        end

        PlanPair: begin
          walk_q <= walk_q + 1'b1;
          if (pair_t_in && pair_x_in) begin
            level_q[walk_q] <= new_level(KindLeaf, '0);
            state_q <= PlanPairTop;
          end else if (pair_t_in) begin
            level_q[walk_q] <= new_level(KindChain, fresh_op(rank_t'(1), SrcChild, '0));
            after_pair_q <= 1'b1;
            state_q <= PlanSpine;
          end else if (pair_x_in) begin
            level_q[walk_q] <= new_level(KindChain, fresh_op(rank_t'(1), SrcSibling, '0));
            state_q <= PlanPairTop;
          end else if (pair_t_chunk == pair_x_chunk) begin
            level_q[walk_q].kind <= KindChain;
            level_q[walk_q].ops[ArrCompact] <= pair_next_wide ? '0 : fresh_op(
                rank_t'(1), SrcChild, '0
            );
            level_q[walk_q].ops[ArrWide] <= pair_next_wide ? fresh_op(
                rank_t'(1), SrcChild, '0
            ) : '0;
            pair_bits_q <= pair_bits_q << Stride;
            pair_len_q <= pair_len_q - LenWidth'(Stride);
          end else begin
            level_q[walk_q] <= new_level(
                KindWide, fresh_op(rank_t'(2), SrcPair, rank_t'(pair_x_chunk > pair_t_chunk))
            );
            after_pair_q <= 1'b1;
            state_q <= PlanSpine;
          end
        end

        PlanPairTop: begin
          if (level_q[depth_index(pair_top_q)].kind == KindWide) begin
            step_q  <= step_up(pair_top_q - 1'b1, FmtCompact, FmtWide, 1'b0, '0);
            state_q <= PlanLoad;
          end else begin
            commit_q.kind <= CommitLevel;
            commit_q.depth <= pair_top_q;
            state_q <= PlanDone;
          end
        end

        PlanLoad: begin
          state_q <= PlanCount;
        end

        PlanCount: begin
          state_q <= PlanDecide;
        end

        PlanDecide: begin
          decided_kind_q <= decide_kind;
          rd_next_q <= '0;
          rd_words_q <= replace_q ? rank_t'(1) : need_results ? arr_words(
              ArrResult, counts_q.count_r
          ) : '0;
          rd_base_q <= replace_q ? view_q.rbase + ptr_t'(counts_q.rank_r[RankWidth-1:1]) : view_q.rbase;
          rd_sibling_q <= need_sibling;
          rd_sibling_addr_q <= view_q.cbase + ptr_t'(sibling_rank);
          rd_sibling_mem_q <= compact_mem(32'(depth_stage(step_q.depth + 1'b1)));
          state_q <= (replace_q || need_results || need_sibling) ? PlanRead : PlanEdit;
        end

        PlanRead: begin
          if (rd_fire) begin
            if (rd_next_q < rd_words_q) begin
              rd_next_q <= rd_next_q + 1'b1;
            end else begin
              rd_sibling_q <= 1'b0;
            end
            if (!rd_more) state_q <= PlanReadWait;
          end
        end

        PlanReadWait: begin
          if (slots_idle_i) begin
            state_q <= replace_q ? PlanReplace : PlanEdit;
          end
        end

        PlanEdit: begin
          state_q <= PlanFinal;
        end

        PlanFinal: begin
          if (final_ops[ArrResult].kind == OpFresh) results_claimed_q <= 1'b1;
          if (absorb_failed) begin
            // the parent keeps its shape, so the child is written in place
            commit_q.kind  <= CommitLevel;
            commit_q.depth <= step_q.depth + 1'b1;
            state_q        <= PlanDone;
          end else if (is_root) begin
            level_q[0].kind  <= final_kind;
            level_q[0].chunk <= view_q.chunk;
            level_q[0].ops   <= final_ops;
            if (view_q.fmt == FmtNone) begin
              root_block_q <= fresh_op(rank_t'(1), SrcChild, '0);
              commit_q.kind <= CommitVrf;
              commit_q.vrf <= '{
                  root_valid: 1'b1,
                  root_ptr: '0,
                  default_valid: vrf_i.default_valid,
                  default_result: vrf_i.default_result,
                  pad: 1'b0
              };
              state_q <= PlanDone;
            end else if (final_kind == KindNone) begin
              root_block_q <= '{
                  kind: OpDrop,
                  old_real: 1'b1,
                  old_base: ptr_t'(vrf_i.root_ptr),
                  old_n: rank_t'(1),
                  new_n: '0,
                  edit: EditNone,
                  rank: '0,
                  src: SrcChild
              };
              commit_q.kind <= CommitVrf;
              commit_q.vrf <= '{
                  root_valid: 1'b0,
                  root_ptr: '0,
                  default_valid: vrf_i.default_valid,
                  default_result: vrf_i.default_result,
                  pad: 1'b0
              };
              state_q <= PlanDone;
            end else begin
              commit_q.kind <= CommitLevel;
              commit_q.depth <= '0;
              state_q <= PlanDone;
            end
          end else begin
            node_fmt_e new_fmt;
            level_q[step_q.depth].kind <= final_kind;
            level_q[step_q.depth].ops  <= final_ops;
            new_fmt = (final_kind == KindNone) ? FmtNone :
                (final_kind == KindWide) ? FmtWide : FmtCompact;
            if ((new_fmt == view_q.fmt) && !final_raise) begin
              commit_q.kind <= CommitLevel;
              commit_q.depth <= step_q.depth;
              state_q <= PlanDone;
            end else begin
              step_q <= step_up(
                  step_q.depth - 1'b1,
                  view_q.fmt,
                  new_fmt,
                  final_raise,
                  final_word[CompactWordWidth-1:0]
              );
              state_q <= PlanLoad;
            end
          end
        end

        PlanReplace: begin
          commit_q.kind <= CommitResult;
          commit_q.addr <= rd_base_q;
          commit_q.result_word <= counts_q.rank_r[0] ? {result_q, results_q[0]} : {results_q[1], result_q};
          state_q <= PlanDone;
        end

        PlanDone: begin
          state_q <= PlanIdle;
        end

        default: state_q <= PlanIdle;
      endcase
    end
  end

  // step data: node view, counts, result buffer and sibling word
  always_ff @(posedge clk_i) begin
    case (state_q)
      PlanPair: begin
        if (!pair_t_in && (pair_x_in || (pair_t_chunk != pair_x_chunk))) begin
          sibling_q <= pair_sibling;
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
          results_q[2*read_word]   <= result_i[ResultWidth-1:0];
          results_q[2*read_word+1] <= result_i[2*ResultWidth-1:ResultWidth];
        end
        if (rdata_valid_i && (rdata_mem_i != MemVrf)) begin
          sibling_q <= rdata_i[CompactWordWidth-1:0];
        end
      end
      PlanEdit: begin
        if (!step_q.child) begin
          for (int unsigned e = 0; e < MaxResults; e++) begin
            if (edit_insert_q) begin
              if (e == 32'(counts_q.rank_r)) results_q[e] <= result_q;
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

  assign done_o = (state_q == PlanDone);
  assign status_o = status_q;
  assign root_block_o = root_block_q;
  assign commit_o = commit_q;
  assign sibling_o = sibling_q;

  for (genvar d = 0; d < NumDepth; d++) begin : gen_levels
    assign level_o[d] = level_q[d];
  end

  for (genvar e = 0; e < MaxResults; e++) begin : gen_results
    assign results_o[e] = results_q[e];
  end

  `PNJ_ASSERT(claimed_results_kept_a,
              (state_q == PlanDecide) && results_claimed_q |-> !need_results)
  `PNJ_ASSERT(
      one_result_array_a,
      (state_q == PlanFinal) && results_claimed_q |-> (final_ops[ArrResult].kind != OpFresh))
  `PNJ_ASSERT(spine_in_range_a, (state_q == PlanSpine) |-> (32'(walk_q) < NumDepth))

endmodule
