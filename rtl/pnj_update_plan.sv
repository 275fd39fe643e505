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
    input  logic                                in_place_i,
    input  logic                                cleanup_i,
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
    input  logic                                rdata_perr_i,
    input  node_word_t                          rdata_i,
    input  logic                                result_valid_i,
    input  ptr_t                                result_addr_i,
    input  logic          [ResultWordWidth-1:0] result_i,
    output level_t        [       NumDepth-1:0] level_o,
    output arr_op_t                             root_block_o,
    output commit_t                             commit_o,
    output result_t       [     MaxResults-1:0] results_o,
    output compact_word_t                       sibling_o,
    output logic                                trim_reads_o,
    output logic                                trim_perr_o,
    output logic                                left_empty_o
);

  plan_state_e                 state_q;

  // command
  logic                        add_q;
  logic                        in_place_q;
  logic                        cleanup_q;
  family_e                     family_q;
  vrf_t                        vrf_id_q;
  len_t                        len_q;
  result_t                     result_q;
  addr_t                       key_q;
  depth_t                      dx_q;
  logic         [         7:0] xbit_q;
  heap_t                       xheap_q;
  depth_t                      k_q;
  logic                        k_valid_q;
  plan_status_e                status_q;

  // plan being built
  level_t                      level_q        [NumDepth];
  arr_op_t                     root_block_q;
  commit_t                     commit_q;

  // step at one depth: the edit coming from below or from the command
  step_t                       step_q;
  logic                        edit_insert_q;
  logic                        replace_q;

  // the step at the parent of an emptied stop node, which trims it when it is the end of its
  // array, and whether the stop node's own word commits when nothing is trimmed
  logic                        trim_place_q;
  logic                        fallback_q;
  logic                        left_empty_q;

  // new nodes along the key: spine and tail pair
  depth_t                      walk_q;
  depth_t                      spine_parent_q;
  logic                        after_pair_q;
  depth_t                      pair_top_q;
  logic         [TailBits-1:0] pair_bits_q;
  logic         [LenWidth-1:0] pair_len_q;
  result_t                     pair_result_q;

  // command set-up
  addr_t                       cmd_key;
  depth_t                      cmd_dx;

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
  logic                k_in_place;
  logic                k_empty;
  logic                k_stop;
  node_fmt_e           k_slot;
  logic                step_stop;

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
      .k_replaced_o   (k_replaced),
      .k_empty_o      (k_empty)
  );

  // In place, the steps never enter a wide node or the root, whose arrays would change length:
  // the node below one of them is rewritten instead. A tail under one becomes the empty leaf.
  assign k_stop = (k_q <= depth_t'(1)) || (node_fmt_i[depth_index(k_q-1'b1)] == FmtWide);
  assign k_slot = (node_fmt_i[depth_index(k_q)] == FmtWide) ? FmtWide : FmtCompact;
  assign k_in_place = !add_q && in_place_q && k_present && k_is_tail && k_stop;
  assign step_stop = in_place_q && ((step_q.depth <= depth_t'(1)) || (node_fmt_i[depth_index(
      step_q.depth-1'b1
  )] == FmtWide));

  // new nodes below the path
  logic          spine_fits;
  compact_word_t spine_word;
  logic          spine_raise;
  logic          pair_t_in;
  logic          pair_x_in;
  logic          pair_same;
  level_t        spine_level;
  level_t        pair_level;
  node_word_t    pair_word;
  logic          pair_sibling_valid;
  compact_word_t pair_sibling;

  pnj_update_spine u_spine (
      .len_i          (len_q),
      .key_i          (key_q),
      .result_i       (result_q),
      .depth_i        (walk_q),
      .pair_bits_i    (pair_bits_q),
      .pair_len_i     (pair_len_q),
      .pair_result_i  (pair_result_q),
      .spine_fits_o   (spine_fits),
      .spine_word_o   (spine_word),
      .pair_t_in_o    (pair_t_in),
      .pair_x_in_o    (pair_x_in),
      .pair_same_o    (pair_same),
      .spine_level_o  (spine_level),
      .pair_level_o   (pair_level),
      .pair_word_o    (pair_word),
      .sibling_valid_o(pair_sibling_valid),
      .sibling_o      (pair_sibling)
  );

  // the spine's top word is read only in its tail length
  /* verilator lint_off UNUSEDSIGNAL */
  compact_tail_t spine_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  assign spine_tail  = compact_tail_t'(spine_word);
  assign spine_raise = 32'(spine_tail.tail_len) <= RaiseLenMax;

  // view, counts, shape, reads and result buffer of the step
  logic                             step_rd_valid;
  mem_id_t                          step_rd_mem;
  ptr_t                             step_rd_addr;
  logic                             rd_more;
  node_fmt_e                        view_fmt;
  logic                             view_form;
  logic       [                1:0] view_chunk;
  logic                             need_read;
  logic                             trim_go;
  logic                             apply;
  logic                             trim_done;
  logic                             trim_cut;
  logic                             emptied;
  logic                             step_left_empty;
  logic                             is_root;
  kind_e                            final_kind;
  arr_op_t    [         NumArr-1:0] final_ops;
  node_word_t                       final_word;
  root_node_t                       final_root;
  logic                             final_raise;
  logic                             absorb_failed;
  ptr_t                             replace_addr;
  logic       [ResultWordWidth-1:0] replace_word;

  pnj_update_step u_step (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .state_i             (state_q),
      .start_i             (start_i),
      .abort_i             (abort_i),
      .step_i              (step_q),
      .xbit_i              (xbit_q),
      .insert_i            (edit_insert_q),
      .delete_i            (!add_q),
      .in_place_i          (in_place_q),
      .trim_place_i        (trim_place_q),
      .stop_i              (step_stop),
      .replace_i           (replace_q),
      .result_i            (result_q),
      .root_valid_i        (node_valid_i[0]),
      .root_i              (root_i),
      .node_fmt_i          (node_fmt_i),
      .node_word_i         (node_word_i),
      .pair_sibling_valid_i(pair_sibling_valid),
      .pair_sibling_i      (pair_sibling),
      .rd_valid_o          (step_rd_valid),
      .rd_ready_i          (rd_ready_i),
      .rd_mem_o            (step_rd_mem),
      .rd_addr_o           (step_rd_addr),
      .rd_more_o           (rd_more),
      .rdata_valid_i       (rdata_valid_i),
      .rdata_mem_i         (rdata_mem_i),
      .rdata_perr_i        (rdata_perr_i),
      .rdata_i             (rdata_i),
      .result_valid_i      (result_valid_i),
      .result_addr_i       (result_addr_i),
      .result_word_i       (result_i),
      .view_fmt_o          (view_fmt),
      .view_form_o         (view_form),
      .view_chunk_o        (view_chunk),
      .need_read_o         (need_read),
      .trim_go_o           (trim_go),
      .apply_o             (apply),
      .trim_done_o         (trim_done),
      .trim_cut_o          (trim_cut),
      .trim_perr_o         (trim_perr_o),
      .emptied_o           (emptied),
      .left_empty_o        (step_left_empty),
      .is_root_o           (is_root),
      .final_kind_o        (final_kind),
      .final_ops_o         (final_ops),
      .final_word_o        (final_word),
      .final_root_o        (final_root),
      .final_raise_o       (final_raise),
      .absorb_failed_o     (absorb_failed),
      .replace_addr_o      (replace_addr),
      .replace_word_o      (replace_word),
      .results_o           (results_o),
      .sibling_o           (sibling_o)
  );

  // In place, and in an add into a form, a node in a wide slot keeps the slot, as a form when its
  // new kind is compact, so that its parent's arrays stay as they are.
  logic      keep_slot;
  node_fmt_e slot_fmt;
  assign keep_slot = !is_root && (view_fmt == FmtWide) && (in_place_q || (add_q && view_form));
  assign slot_fmt = (final_kind == KindNone) ? FmtNone :
      ((final_kind == KindWide) || keep_slot) ? FmtWide : FmtCompact;

  // command id, the vrf entry's own flags and the upper bits of a return are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{k_tail.kind, k_tail.pad, cmd_i.cmd_id, vrf_i.root_valid, vrf_i.pad};

  // reads: the vrf entry of a default, or those of the step
  logic rd_fire;
  assign rd_valid_o = (state_q == PlanDefaultRead) || step_rd_valid;
  assign rd_mem_o = (state_q == PlanDefaultRead) ? MemVrf : step_rd_mem;
  assign rd_addr_o = (state_q == PlanDefaultRead) ? ptr_t'({vrf_id_q, family_q}) : step_rd_addr;
  assign rd_fire = rd_valid_o && rd_ready_i;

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
        node_word_o  = add_q ? node_word_t'(k_replaced) : '0;
        node_write_o = (add_q || k_in_place) && k_present && !k_is_root && !k_is_wide;
      end
      PlanSpine: begin
        node_depth_o = walk_q;
        node_word_o  = node_word_t'(spine_word);
        node_write_o = 1'b1;
      end
      PlanPair: begin
        node_depth_o = walk_q;
        node_word_o  = pair_word;
        node_write_o = 1'b1;
      end
      PlanFinal: begin
        root_write_o = is_root && !replace_q && !absorb_failed && (!trim_place_q || trim_cut);
        node_write_o = !is_root && !replace_q && !absorb_failed && (!trim_place_q || trim_cut);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PlanIdle;
      status_q <= PlanOk;
      add_q <= 1'b0;
      in_place_q <= 1'b0;
      cleanup_q <= 1'b0;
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
      trim_place_q <= 1'b0;
      fallback_q <= 1'b0;
      left_empty_q <= 1'b0;
      walk_q <= '0;
      spine_parent_q <= '0;
      after_pair_q <= 1'b0;
      pair_top_q <= '0;
      pair_bits_q <= '0;
      pair_len_q <= '0;
      pair_result_q <= '0;
      root_block_q <= '0;
      commit_q <= '0;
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
            in_place_q <= in_place_i;
            cleanup_q <= cleanup_i;
            family_q <= cmd_i.family;
            vrf_id_q <= cmd_i.vrf;
            len_q <= cmd_i.length;
            result_q <= cmd_i.result;
            key_q <= cmd_key;
            dx_q <= cmd_dx;
            status_q <= PlanOk;
            replace_q <= 1'b0;
            trim_place_q <= 1'b0;
            fallback_q <= 1'b0;
            left_empty_q <= 1'b0;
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
          if (cleanup_q && k_valid_q && !k_present && k_empty) begin
            // a cleanup removes the empty word that an in-place delete left on the prefix's path,
            // and in place it can only trim it
            step_q <= step_up(key_q, k_q - 1'b1, k_slot, FmtNone, 1'b0, 1'b0, '0);
            trim_place_q <= in_place_q && k_stop;
            state_q <= PlanLoad;
          end else if (cleanup_q || (!add_q && (!k_valid_q || !k_present))) begin
            // a cleanup never removes a route, which an add may have put back since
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
          end else if (k_in_place) begin
            level_q[k_q].kind <= KindLeaf;
            commit_q.kind <= CommitLevel;
            commit_q.depth <= k_q;
            step_q <= step_up(key_q, k_q - 1'b1, k_slot, FmtNone, 1'b0, 1'b0, '0);
            trim_place_q <= 1'b1;
            fallback_q <= 1'b1;
            state_q <= PlanLoad;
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
            step_q  <= step_up(key_q, k_q - 1'b1, k_slot, FmtNone, 1'b0, 1'b0, '0);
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
          level_q[walk_q] <= spine_level;
          walk_q <= walk_q + 1'b1;
          if (spine_fits) begin
            if (after_pair_q) begin
              state_q <= PlanPairTop;
            end else begin
              // a spine parent that holds nothing else takes the tail itself
              step_q <= step_up(
                  key_q, spine_parent_q, FmtNone, FmtCompact, spine_raise, 1'b0, spine_word
              );
              state_q <= PlanLoad;
            end
          end
        end

        PlanPair: begin
          walk_q <= walk_q + 1'b1;
          level_q[walk_q] <= pair_level;
          if (pair_t_in && pair_x_in) begin
            state_q <= PlanPairTop;
          end else if (pair_t_in) begin
            after_pair_q <= 1'b1;
            state_q <= PlanSpine;
          end else if (pair_x_in) begin
            state_q <= PlanPairTop;
          end else if (pair_same) begin
            pair_bits_q <= pair_bits_q << Stride;
            pair_len_q  <= pair_len_q - LenWidth'(Stride);
          end else begin
            after_pair_q <= 1'b1;
            state_q <= PlanSpine;
          end
        end

        // a tail held as a form becomes wide in its own slot
        PlanPairTop: begin
          if ((level_q[depth_index(pair_top_q)].kind == KindWide) && (k_slot == FmtCompact)) begin
            step_q  <= step_up(key_q, pair_top_q - 1'b1, FmtCompact, FmtWide, 1'b0, 1'b0, '0);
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
          if (apply) trim_place_q <= 1'b0;
          state_q <= trim_go ? PlanTrim : need_read ? PlanRead : PlanEdit;
        end

        PlanRead: begin
          if (rd_fire && !rd_more) state_q <= PlanReadWait;
        end

        PlanReadWait: begin
          if (slots_idle_i) begin
            state_q <= replace_q ? PlanReplace : PlanEdit;
          end
        end

        PlanTrim: begin
          if (trim_done) state_q <= PlanTrimWait;
        end

        PlanTrimWait: begin
          if (slots_idle_i) state_q <= PlanEdit;
        end

        PlanEdit: begin
          state_q <= PlanFinal;
        end

        PlanFinal: begin
          left_empty_q <= step_left_empty;
          if (trim_place_q && !trim_cut) begin
            // nothing to trim: the stop node's own word is the commit, if it has one
            if (!fallback_q) status_q <= PlanNotFound;
            state_q <= PlanDone;
          end else if (absorb_failed) begin
            // the parent keeps its shape, so the child is written in place
            commit_q.kind  <= CommitLevel;
            commit_q.depth <= step_q.depth + 1'b1;
            state_q        <= PlanDone;
          end else if (is_root) begin
            level_q[0].kind  <= final_kind;
            level_q[0].chunk <= view_chunk;
            level_q[0].ops   <= final_ops;
            if (view_fmt == FmtNone) begin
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
            level_q[step_q.depth].kind <= final_kind;
            level_q[step_q.depth].ops  <= final_ops;
            if ((slot_fmt == view_fmt) && !final_raise) begin
              commit_q.kind <= CommitLevel;
              commit_q.depth <= step_q.depth;
              state_q <= PlanDone;
              if (emptied) begin
                step_q <= step_up(key_q, step_q.depth - 1'b1, view_fmt, FmtNone, 1'b0, 1'b0, '0);
                trim_place_q <= 1'b1;
                fallback_q <= 1'b1;
                state_q <= PlanLoad;
              end
            end else begin
              step_q <= step_up(
                  key_q,
                  step_q.depth - 1'b1,
                  view_fmt,
                  final_raise ? FmtCompact : slot_fmt,
                  final_raise,
                  keep_slot || ((view_fmt == FmtCompact) && (slot_fmt == FmtCompact)),
                  final_word[CompactWordWidth-1:0]
              );
              state_q <= PlanLoad;
            end
          end
        end

        PlanReplace: begin
          commit_q.kind <= CommitResult;
          commit_q.addr <= replace_addr;
          commit_q.result_word <= replace_word;
          state_q <= PlanDone;
        end

        PlanDone: begin
          state_q <= PlanIdle;
        end

        default: state_q <= PlanIdle;
      endcase
    end
  end

  assign done_o = (state_q == PlanDone);
  assign trim_reads_o = (state_q == PlanTrim) || (state_q == PlanTrimWait);
  assign left_empty_o = left_empty_q;
  assign status_o = status_q;
  assign root_block_o = root_block_q;
  assign commit_o = commit_q;

  for (genvar d = 0; d < NumDepth; d++) begin : gen_levels
    assign level_o[d] = level_q[d];
  end

  `PNJ_ASSERT(spine_in_range_a, (state_q == PlanSpine) |-> (32'(walk_q) < NumDepth))
  `PNJ_ASSERT(in_place_delete_only_a, (state_q == PlanClassify) && in_place_q |-> !add_q)
  `PNJ_ASSERT(cleanup_is_delete_a, (state_q == PlanClassify) && cleanup_q |-> !add_q)
  `PNJ_ASSERT(in_place_root_trim_only_a,
              (state_q == PlanFinal) && in_place_q && step_q.child && is_root |-> trim_place_q)
  `PNJ_ASSERT(
      in_place_wide_child_by_trim_a,
      (state_q == PlanFinal) && in_place_q && step_q.child && (final_kind == KindWide) |-> trim_place_q || absorb_failed || emptied)
  `PNJ_ASSERT(
      in_place_no_move_a,
      (state_q == PlanFinal) && in_place_q && !is_root && (final_kind != KindNone) |-> (slot_fmt == view_fmt))
  `PNJ_ASSERT(apply_in_place_a,
              (state_q == PlanDecide) && apply |-> in_place_q && (view_fmt == FmtWide))
  `PNJ_ASSERT(
      trim_place_at_parent_a,
      (state_q == PlanFinal) && trim_place_q |-> step_q.child && (is_root || (view_fmt == FmtWide)))

endmodule
