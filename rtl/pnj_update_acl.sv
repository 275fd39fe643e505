`include "pnj_assert.svh"

module pnj_update_acl
  import pnj_pkg::*;
  import pnj_acl_pkg::*;
  import pnj_update_acl_pkg::*;
#(
    parameter int unsigned Requester = ReqAcl
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       acl_valid_i,
    output logic                       acl_ready_o,
    input  acl_cmd_t                   acl_i,
    output logic                       acl_done_o,
    output status_e                    acl_status_o,
    output logic      [           7:0] acl_detail_o,
    output logic                       update_parity_o,
    output logic                       req_valid_o,
    input  logic                       req_ready_i,
    output maint_op_t                  req_op_o,
    output key_t                       req_key_o,
    output logic      [WdataWidth-1:0] req_wdata_o,
    input  mtag_t                      issued_mtag_i,
    input  mret_t     [    NumRet-1:0] ret_i
);

  // command
  state_e                            state_q;
  acl_cmd_t                          cmd_q;
  logic                              done_q;
  status_e                           status_q;
  logic       [                 7:0] detail_q;
  logic                              update_parity_q;
  logic                              mapped_q;
  logic                              checked_q;
  logic                              rollback_q;
  logic                              late_perr_q;
  logic                              column_dirty_q;
  logic                              clearing_q;
  logic                              clear_perr_q;
  logic                              setup_q;
  rank_t      [  NumRangeFields-1:0] count_q;

  // stream counters
  field_t                            field_q;
  logic       [                 2:0] column_q;
  rank_t                             item_q;
  rank_t                             item_last_q;
  logic                              items_left_q;
  logic                              stream_fail_q;
  logic                              perr_q;
  mem_id_t                           perr_mem_q;
  logic                              columns_done_q;

  // current edge
  edge_e                             edge_q;
  logic       [$clog2(NumEdges)-1:0] edge_index_q;
  field_t                            edge_field;
  logic                              edge_is_lo;
  logic                              edge_present;
  rank_t                             edge_rank_q;
  bound_t                            edge_word_q;
  class_t                            edge_class_q;
  logic                              edge_alloc_q;

  // boundary move: reads run from first to last, each word is written one rank away
  logic                              move_up_q;
  logic                              move_fail_q;
  rank_t                             move_fail_rank_q;

  // scan results
  logic                              edge_equal;
  rank_t                             edge_pos;
  class_t                            edge_split;
  addr_t                             edge_value;
  logic       [  NumRangeFields-1:0] too_many;
  logic                              cmp_valid;

  logic                              bit_valid;
  edge_ref_t                         stack_top;
  stack_ptr_t                        stack_ptr;
  logic                              field_start;
  logic                              stack_pop;
  logic                              dup_seen_q;

  // stream
  logic                              ret_mine;
  logic                              head_valid;
  ret_entry_t                        head;
  logic                              head_bound;
  bound_t                            head_word;
  rank_t                             head_rank;
  logic                              pop;
  logic                              issue;
  logic                              idle;
  logic                              final_load;
  inflight_t                         inflight;
  logic                              unused_ret;

  // classes
  logic                              alloc;
  logic                              alloc_valid;
  class_t                            alloc_class;
  logic                              free_class;

  class_t                            free_class_id;

  logic                              query_inside;

  // column stream: the next class to read, found a cycle ahead
  logic                              next_any;
  class_t                            next_class;
  logic                              column_has;
  class_t                            column_next;
  logic                              column_ready_q;
  class_t                            column_class_q;

  assign acl_ready_o = (state_q == StIdle) && !done_q;
  assign unused_ret  = ^{issued_mtag_i, ret_i};

  pnj_update_acl_stream #(
      .Requester(Requester)
  ) u_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ret_i         (ret_i[RetAcl]),
      .state_i       (state_q),
      .edge_i        (edge_q),
      .cmd_i         (cmd_q),
      .field_i       (field_q),
      .column_i      (column_q),
      .clear_i       (clearing_q),
      .item_i        (item_q),
      .items_left_i  (items_left_q),
      .stream_fail_i (stream_fail_q),
      .move_up_i     (move_up_q),
      .edge_class_i  (edge_class_q),
      .edge_word_i   (edge_word_q),
      .edge_rank_i   (edge_rank_q),
      .column_ready_i(column_ready_q),
      .column_class_i(column_class_q),
      .query_inside_i(query_inside),
      .cmp_valid_i   (cmp_valid),
      .bit_valid_i   (bit_valid),
      .ret_mine_o    (ret_mine),
      .head_valid_o  (head_valid),
      .head_o        (head),
      .head_bound_o  (head_bound),
      .head_word_o   (head_word),
      .head_rank_o   (head_rank),
      .pop_o         (pop),
      .issue_o       (issue),
      .idle_o        (idle),
      .final_load_o  (final_load),
      .inflight_o    (inflight),
      .req_valid_o   (req_valid_o),
      .req_ready_i   (req_ready_i),
      .req_op_o      (req_op_o),
      .req_wdata_o   (req_wdata_o)
  );

  assign req_key_o = '0;

  // the next field of a scan starts after the valid bit or after the last rank of a field
  assign field_start = (state_q == StValid && pop && cmd_q.remove == head.word[0])
      || (state_q == StScan && idle && !stream_fail_q
          && field_q != field_t'(NumRangeFields - 1));
  assign stack_pop = (state_q == StRelease) && (edge_q == EdBegin) && (stack_ptr != '0)
      && !late_perr_q;

  pnj_update_acl_scan u_scan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_i         (cmd_q),
      .range_load_i  (state_q == StSetup && !setup_q),
      .range_edges_i (state_q == StSetup && setup_q),
      .scan_clear_i  (state_q == StValid && pop),
      .scanning_i    (state_q == StScan),
      .field_start_i (field_start),
      .field_i       (field_q),
      .count_i       (count_q),
      .stream_fail_i (stream_fail_q),
      .pop_i         (pop),
      .head_i        (head),
      .head_bound_i  (head_bound),
      .head_word_i   (head_word),
      .head_rank_i   (head_rank),
      .edge_place_i  (state_q == StEdge && edge_q == EdPlace && final_load),
      .edge_ref_i    ('{field: edge_field, rank: edge_rank_q}),
      .stack_clear_i (state_q == StIdle && acl_valid_i && acl_ready_o),
      .stack_pop_i   (stack_pop),
      .edge_is_lo_i  (edge_is_lo),
      .item_i        (item_q),
      .items_left_i  (items_left_q),
      .alloc_i       (alloc),
      .free_i        (free_class),
      .free_class_i  (free_class_id),
      .next_from_i   (item_q),
      .column_class_i(column_class_q),
      .edge_present_o(edge_present),
      .edge_equal_o  (edge_equal),
      .edge_pos_o    (edge_pos),
      .edge_split_o  (edge_split),
      .edge_value_o  (edge_value),
      .too_many_o    (too_many),
      .cmp_valid_o   (cmp_valid),
      .alloc_valid_o (alloc_valid),
      .alloc_class_o (alloc_class),
      .next_any_o    (next_any),
      .next_class_o  (next_class),
      .query_inside_o(query_inside),
      .bit_valid_o   (bit_valid),
      .stack_top_o   (stack_top),
      .stack_ptr_o   (stack_ptr)
  );

  // edge list: per field the edge past the range, then its low end
  assign edge_field = field_t'(edge_index_q >> 1);
  assign edge_is_lo = edge_index_q[0];

  // class updates
  always_comb begin
    alloc = (state_q == StEdge) && (edge_q == EdAlloc);
    free_class = 1'b0;
    free_class_id = edge_word_q.class_id;
    if (state_q == StEdge && edge_q == EdDrop && edge_alloc_q && idle) begin
      free_class = 1'b1;
      free_class_id = edge_class_q;
    end else if (state_q == StRelease && edge_q == EdUndoEnd && !move_fail_q && final_load
                 && edge_word_q.unused && !dup_seen_q) begin
      free_class = 1'b1;
      free_class_id = edge_class_q;
    end else if (state_q == StRelease && edge_q == EdUndo && idle && stream_fail_q
                 && !dup_seen_q) begin
      free_class = 1'b1;
      free_class_id = edge_class_q;
    end
  end

  // column cursor: a range field reads its classes in use, a table every class
  always_comb begin
    if (column_q < 3'(NumRangeFields)) begin
      column_has  = next_any;
      column_next = next_class;
    end else begin
      column_has  = item_q < rank_t'(vector_depth(32'(column_q)));
      column_next = class_t'(item_q);
    end
  end

  // the candidate found from the cursor is dropped when the cursor moves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_ready_q <= 1'b0;
    end else begin
      column_ready_q <= (state_q == StColumn) && items_left_q && column_has && !issue;
    end
  end

  always_ff @(posedge clk_i) begin
    column_class_q <= column_next;
  end

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      done_q <= 1'b0;
      status_q <= StatusOk;
      detail_q <= '0;
      update_parity_q <= 1'b0;
      mapped_q <= 1'b0;
      checked_q <= 1'b0;
      columns_done_q <= 1'b0;
      rollback_q <= 1'b0;
      late_perr_q <= 1'b0;
      column_dirty_q <= 1'b0;
      clearing_q <= 1'b0;
      clear_perr_q <= 1'b0;
      dup_seen_q <= 1'b0;
      setup_q <= 1'b0;
      count_q <= '0;
      field_q <= '0;
      column_q <= '0;
      item_q <= '0;
      item_last_q <= '0;
      items_left_q <= 1'b0;
      stream_fail_q <= 1'b0;
      perr_q <= 1'b0;
      perr_mem_q <= '0;
      edge_q <= EdBegin;
      edge_index_q <= '0;
      edge_alloc_q <= 1'b0;
      move_up_q <= 1'b0;
      move_fail_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      update_parity_q <= 1'b0;

      // stream issue
      if (issue && state_q != StColumn) begin
        if (item_q == item_last_q) begin
          items_left_q <= 1'b0;
        end
        item_q <= move_up_q ? item_q - 1'b1 : item_q + 1'b1;
      end

      // A bad return ends the stream, and later returns of it are dropped. The column clear goes
      // on, since its bit writes keep a bad word bad.
      if (pop && head.perr && state_q == StColumn && clearing_q) begin
        clear_perr_q <= 1'b1;
      end else if (pop && head.perr && !stream_fail_q) begin
        stream_fail_q <= 1'b1;
        move_fail_rank_q <= head_rank;
        if (!perr_q) begin
          perr_q <= 1'b1;
          perr_mem_q <= head.mem;
        end
      end

      case (state_q)
        StIdle: begin
          if (acl_valid_i && acl_ready_o) begin
            state_q <= acl_i.remove ? StValid : StSetup;
            setup_q <= 1'b0;
            items_left_q <= 1'b1;
            item_q <= '0;
            item_last_q <= '0;
            move_up_q <= 1'b0;
            stream_fail_q <= 1'b0;
            perr_q <= 1'b0;
            checked_q <= 1'b0;
            columns_done_q <= 1'b0;
            rollback_q <= 1'b0;
            late_perr_q <= 1'b0;
            column_dirty_q <= 1'b0;
            clearing_q <= 1'b0;
            clear_perr_q <= 1'b0;
          end
        end

        StSetup: begin
          setup_q <= 1'b1;
          if (setup_q) begin
            state_q <= StValid;
          end
        end

        StValid: begin
          if (pop) begin
            if (cmd_q.remove != head.word[0]) begin
              status_q <= cmd_q.remove ? StatusNotFound : StatusInUse;
              detail_q <= '0;
              state_q  <= StFinish;
            end else begin
              state_q <= StScan;
              field_q <= '0;
              item_q <= '0;
              item_last_q <= count_q[0];
              items_left_q <= 1'b1;
            end
          end
        end

        StScan: begin
          if (idle) begin
            if (stream_fail_q || field_q == field_t'(NumRangeFields - 1)) begin
              state_q <= stream_fail_q ? StDecide : StTables;
              item_q <= '0;
              item_last_q <= rank_t'(TableItems - 1);
              items_left_q <= !stream_fail_q;
            end else begin
              field_q <= field_q + 1'b1;
              item_q <= '0;
              item_last_q <= count_q[field_q+1'b1];
              items_left_q <= 1'b1;
            end
          end
        end

        StTables: begin
          if (idle) begin
            state_q <= StDecide;
          end
        end

        StDecide: begin
          state_q  <= StFinish;
          detail_q <= '0;
          if (perr_q) begin
            status_q <= StatusParity;
            detail_q <= 8'(perr_mem_q);
          end else if (cmd_q.remove) begin
            checked_q <= 1'b1;
            status_q  <= StatusOk;
            state_q   <= StCommit;
          end else if (too_many != '0) begin
            status_q <= StatusTableFull;
          end else begin
            checked_q <= 1'b1;
            status_q <= StatusOk;
            state_q <= mapped_q ? StEdge : StMap;
            item_q <= '0;
            item_last_q <= rank_t'(TableItems - 1);
            items_left_q <= !mapped_q;
            edge_q <= EdBegin;
            edge_index_q <= '0;
          end
        end

        StMap: begin
          if (idle) begin
            mapped_q <= 1'b1;
            state_q  <= StEdge;
          end
        end

        StEdge: begin
          field_q <= edge_field;
          case (edge_q)
            EdBegin: begin
              edge_alloc_q <= 1'b0;
              move_up_q <= 1'b0;
              move_fail_q <= 1'b0;
              stream_fail_q <= 1'b0;
              if (!edge_present) begin
                edge_q <= EdNext;
              end else if (edge_equal) begin
                edge_rank_q <= edge_pos + 1'b1;
                item_q <= edge_pos + 1'b1;
                item_last_q <= edge_pos + 1'b1;
                items_left_q <= 1'b1;
                edge_q <= EdRefRead;
              end else begin
                edge_rank_q <= edge_pos + 1'b1;
                edge_word_q <= '{
                    unused: 1'b0,
                    refcount: RefcountWidth'(1),
                    class_id: edge_split,
                    value: edge_value
                };
                edge_q <= EdAlloc;
              end
            end

            EdAlloc: begin
              if (alloc_valid) begin
                edge_alloc_q <= 1'b1;
                edge_class_q <= alloc_class;
                item_q <= '0;
                item_last_q <= '0;
                items_left_q <= 1'b1;
                edge_q <= EdCopy;
              end
            end

            EdCopy: begin
              if (idle) begin
                if (stream_fail_q) begin
                  edge_q <= EdDrop;
                end else begin
                  edge_word_q.class_id <= edge_class_q;
                  move_up_q <= 1'b1;
                  item_q <= count_q[edge_field];
                  item_last_q <= edge_rank_q;
                  items_left_q <= count_q[edge_field] >= edge_rank_q;
                  edge_q <= EdMove;
                end
              end
            end

            EdMove: begin
              if (idle) begin
                if (stream_fail_q) begin
                  // move back down what was moved up, then clear the rank above the old top
                  move_up_q <= 1'b0;
                  move_fail_q <= 1'b1;
                  stream_fail_q <= 1'b0;
                  item_q <= move_fail_rank_q + rank_t'(2);
                  item_last_q <= count_q[edge_field] + 1'b1;
                  items_left_q <= (move_fail_rank_q + rank_t'(2)) <= (count_q[edge_field] + 1'b1);
                  edge_rank_q <= count_q[edge_field] + 1'b1;
                  edge_word_q <= UnusedBound;
                  edge_q <= EdUndo;
                end else begin
                  edge_q <= EdPlace;
                end
              end
            end

            EdPlace: begin
              if (final_load) begin
                count_q[edge_field] <= count_q[edge_field] + rank_t'(edge_alloc_q);
                edge_q <= EdNext;
              end
            end

            EdRefRead: begin
              if (head_valid && pop) begin
                edge_word_q <= head_word;
                edge_word_q.refcount <= head_word.refcount + 1'b1;
                edge_q <= head.perr ? EdDrop : EdPlace;
              end
            end

            EdDrop: begin
              // the failed edge's class goes back before the edges done so far are undone
              if (idle) begin
                rollback_q <= 1'b1;
                state_q <= StRelease;
                edge_q <= EdBegin;
              end
            end

            EdUndo: begin
              // a second bad word stops the move back with one boundary in two ranks, which
              // classifies as before, so the top rank stays in use
              if (idle) begin
                if (stream_fail_q) begin
                  late_perr_q <= 1'b1;
                  count_q[edge_field] <= count_q[edge_field] + 1'b1;
                  items_left_q <= 1'b0;
                  edge_q <= EdDrop;
                end else begin
                  edge_q <= EdUndoEnd;
                end
              end
            end

            EdUndoEnd: begin
              if (final_load) begin
                edge_q <= EdDrop;
              end
            end

            default: begin
              if (32'(edge_index_q) == NumEdges - 1) begin
                state_q <= StColumn;
                column_q <= '0;
                field_q <= '0;
                item_q <= '0;
                items_left_q <= 1'b1;
                move_up_q <= 1'b0;
                stream_fail_q <= 1'b0;
              end else begin
                edge_index_q <= edge_index_q + 1'b1;
                edge_q <= EdBegin;
              end
            end
          endcase
        end

        StColumn: begin
          // one stream over the six fields
          if (issue) begin
            item_q <= rank_t'(column_class_q) + 1'b1;
          end else if (items_left_q && !column_has) begin
            if (column_q == 3'(NumFields - 1)) begin
              items_left_q <= 1'b0;
            end else begin
              column_q <= column_q + 1'b1;
              field_q  <= field_t'(column_q + 1'b1);
              item_q   <= '0;
            end
          end

          if (idle) begin
            if (stream_fail_q && !clearing_q) begin
              rollback_q <= 1'b1;
              column_dirty_q <= 1'b1;
              state_q <= StRelease;
              edge_q <= EdBegin;
            end else begin
              columns_done_q <= !clearing_q;
              state_q <= clearing_q ? StFinish : StAction;
              if (rollback_q) begin
                status_q <= StatusParity;
                detail_q <= 8'(perr_mem_q);
              end else begin
                update_parity_q <= clearing_q && (late_perr_q || clear_perr_q);
              end
            end
          end
        end

        StAction: begin
          if (final_load) begin
            state_q <= StCommit;
          end
        end

        StCommit: begin
          if (final_load) begin
            state_q <= cmd_q.remove ? StRelease : StFinish;
            edge_q  <= EdBegin;
          end
        end

        StRelease: begin
          case (edge_q)
            EdBegin: begin
              move_up_q <= 1'b0;
              move_fail_q <= 1'b0;
              stream_fail_q <= 1'b0;
              dup_seen_q <= 1'b0;
              if (stack_ptr == '0 || late_perr_q) begin
                if (cmd_q.remove || (column_dirty_q && !late_perr_q)) begin
                  // the column is cleared after the releases
                  state_q <= StColumn;
                  clearing_q <= 1'b1;
                  column_q <= '0;
                  field_q <= '0;
                  item_q <= '0;
                  items_left_q <= 1'b1;
                end else begin
                  state_q <= StFinish;
                  items_left_q <= 1'b0;
                  status_q <= StatusParity;
                  detail_q <= 8'(perr_mem_q);
                end
              end else begin
                field_q <= stack_top.field;
                edge_rank_q <= stack_top.rank;
                item_q <= stack_top.rank;
                item_last_q <= stack_top.rank;
                items_left_q <= 1'b1;
                edge_q <= EdRefRead;
              end
            end

            EdRefRead: begin
              if (head_valid && pop) begin
                edge_word_q  <= head_word;
                edge_class_q <= head_word.class_id;
                if (head.perr) begin
                  late_perr_q <= 1'b1;
                  edge_q <= EdBegin;
                end else if (head_word.refcount > RefcountWidth'(1)) begin
                  edge_word_q.refcount <= head_word.refcount - 1'b1;
                  edge_q <= EdUndoEnd;
                end else begin
                  // remove the boundary: ranks above move down by one
                  item_q <= edge_rank_q + 1'b1;
                  item_last_q <= count_q[field_q];
                  items_left_q <= edge_rank_q < count_q[field_q];
                  edge_q <= EdMove;
                end
              end
            end

            EdMove: begin
              // a copy of the released boundary above it keeps its class in use
              if (pop && !head.perr && !stream_fail_q
                  && head_word.class_id == edge_word_q.class_id) begin
                dup_seen_q <= 1'b1;
              end
              if (idle) begin
                if (stream_fail_q) begin
                  // move back up what was moved down, then put the boundary back
                  late_perr_q <= 1'b1;
                  move_up_q <= 1'b1;
                  move_fail_q <= 1'b1;
                  stream_fail_q <= 1'b0;
                  item_q <= move_fail_rank_q - rank_t'(2);
                  item_last_q <= edge_rank_q;
                  items_left_q <= (move_fail_rank_q - rank_t'(2)) >= edge_rank_q
                      && move_fail_rank_q >= edge_rank_q + rank_t'(2);
                  edge_q <= EdUndo;
                end else begin
                  edge_class_q <= edge_word_q.class_id;
                  edge_word_q <= UnusedBound;
                  edge_rank_q <= count_q[field_q];
                  edge_q <= EdUndoEnd;
                end
              end
            end

            EdUndo: begin
              // a second bad word leaves the released boundary out and the word above the bad
              // one in two ranks, so the count holds and its class is freed
              if (idle) begin
                edge_q <= stream_fail_q ? EdBegin : EdUndoEnd;
                items_left_q <= 1'b0;
              end
            end

            EdUndoEnd: begin
              if (final_load) begin
                if (edge_word_q.unused && !move_fail_q) begin
                  count_q[field_q] <= count_q[field_q] - 1'b1;
                end
                edge_q <= EdBegin;
              end
            end

            default: edge_q <= EdBegin;
          endcase
        end

        StFinish: begin
          if (idle && !final_load) begin
            done_q  <= 1'b1;
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (acl_valid_i && acl_ready_o) begin
      cmd_q <= acl_i;
    end
  end

  assign acl_done_o = done_q;
  assign acl_status_o = status_q;
  assign acl_detail_o = detail_q;
  assign update_parity_o = update_parity_q;

  `PNJ_ASSERT(done_idle_a, acl_done_o |-> !req_valid_o && inflight == '0)
  `PNJ_ASSERT(command_held_a, acl_valid_i && !acl_ready_o |=> acl_valid_i && $stable(acl_i))
  `PNJ_ASSUME_NEVER(ret_unexpected_a, ret_mine && inflight == '0)

  // ordering: nothing is written before the check passes, and the valid bit goes last
  `PNJ_ASSERT(write_after_check_a, req_valid_o && req_op_o.wr_en |-> checked_q)
  `PNJ_ASSERT(
      valid_last_a,
      req_valid_o && req_op_o.wr_en && req_op_o.wr_mem == MemAclValid && !cmd_q.remove |-> columns_done_q)
  `PNJ_ASSERT(valid_alone_a,
              req_valid_o && req_op_o.wr_en && req_op_o.wr_mem == MemAclValid |-> inflight == '0)
  `PNJ_ASSERT(table_room_a, state_q == StEdge |-> count_q[edge_field] <= rank_t'(MaxBounds))

endmodule
