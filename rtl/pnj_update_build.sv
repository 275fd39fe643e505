`include "pnj_assert.svh"

module pnj_update_build
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic                           abort_i,
    input  level_t        [  NumDepth-1:0] level_i,
    input  arr_op_t                        root_block_i,
    input  commit_t                        commit_i,
    input  ptr_t          [  NumEntry-1:0] base_i,
    input  result_t       [MaxResults-1:0] results_i,
    input  compact_word_t                  sibling_i,
    input  vrf_t                           vrf_id_i,
    input  family_e                        family_i,
    input  root_node_t                     root_i,
    input  node_fmt_e     [  NumDepth-1:0] node_fmt_i,
    input  ptr_t          [  NumDepth-1:0] node_addr_i,
    input  node_word_t    [  NumDepth-1:0] node_word_i,
    input  logic                           barrier_i,
    output logic                           slot_valid_o,
    input  logic                           slot_ready_i,
    output maint_op_t                      slot_op_o,
    output logic          [WdataWidth-1:0] slot_wdata_o,
    output logic                           slot_commit_o,
    output logic                           done_o
);

  typedef enum logic [2:0] {
    BuildIdle,
    BuildScan,
    BuildCopy,
    BuildFresh,
    BuildBarrier,
    BuildCommit,
    BuildFence,
    BuildDone
  } build_state_e;

  build_state_e       state_q;
  depth_t             depth_q;
  logic         [1:0] arr_q;
  logic               root_q;

  // copy progress: slot of the copy, and fresh words written
  rank_t              slot_q;
  rank_t              wr_index_q;
  logic               copy_read_q;

  // current entry
  arr_op_t            op;
  entry_t             entry;
  ptr_t               new_base;
  mem_id_t            mem;
  logic               last_entry;

  always_comb begin
    op = root_q ? root_block_i : level_i[depth_index(depth_q)].ops[arr_q];
    entry = root_q ? entry_t'(RootEntry) : entry_t'(32'(depth_q) * NumArr + 32'(arr_q));
    new_base = base_i[entry];
    mem = root_q ? MemRoot : arr_mem(depth_q, 32'(arr_q));
    last_entry = root_q;
  end

  logic unused_op;
  assign unused_op = op.old_real;

  // new words: the child inserted by the current entry, and the commit
  logic [WdataWidth-1:0] child_word;
  logic [WdataWidth-1:0] edit_word;
  logic [WdataWidth-1:0] level_word;

  pnj_update_word u_child_word (
      .depth_i    (root_q ? '0 : depth_index(depth_q + 1'b1)),
      .level_i    (level_i),
      .base_i     (base_i),
      .root_i     (root_i),
      .node_word_i(node_word_i),
      .word_o     (child_word)
  );

  pnj_update_word u_commit_word (
      .depth_i    (depth_index(commit_i.depth)),
      .level_i    (level_i),
      .base_i     (base_i),
      .root_i     (root_i),
      .node_word_i(node_word_i),
      .word_o     (level_word)
  );

  assign edit_word = (op.src == SrcSibling) ? WdataWidth'(sibling_i) : child_word;

  // Copy with one inserted or removed entry. Slot t reads the source of new word copy_order(t)
  // and writes new word copy_order(t - 2), so that no write takes the read of the slot ahead.
  function automatic rank_t source(input rank_t index);
    if (op.edit == EditInsert) return (index > op.rank) ? index - 1'b1 : index;
    if (op.edit == EditRemove) return (index >= op.rank) ? index + 1'b1 : index;
    return index;
  endfunction

  function automatic logic from_fifo(input rank_t index);
    return (op.edit == EditInsert) && (index == op.rank);
  endfunction

  rank_t lead;
  rank_t read_index;
  rank_t read_source;
  rank_t between_index;
  rank_t write_index;
  logic  copy_read;
  logic  copy_write;
  logic  write_fifo;
  logic  bank_clash;
  wsrc_e copy_src;

  always_comb begin
    lead = (op.edit == EditInsert) ? op.rank + 1'b1 : (op.edit == EditRemove) ? op.rank : op.new_n;
    read_index = copy_order(slot_q, op.new_n, lead);
    read_source = source(read_index);
    between_index = copy_order(slot_q - 1'b1, op.new_n, lead);
    write_index = copy_order(slot_q - rank_t'(2), op.new_n, lead);
    copy_read = (slot_q < op.new_n) && !from_fifo(read_index);
    copy_write = (slot_q >= rank_t'(2));
    write_fifo = from_fifo(write_index);
    // the newest copy word only when the slot between read nothing
    if (write_fifo) copy_src = WsrcFifo;
    else if ((slot_q - 1'b1 < op.new_n) && !from_fifo(between_index)) copy_src = WsrcCopyPrev;
    else copy_src = WsrcCopyLast;
    bank_clash = ((op.old_base[0] ^ read_source[0]) == (new_base[0] ^ write_index[0]));
  end

  // fresh words
  rank_t                  fresh_words;
  logic  [WdataWidth-1:0] fresh_word;

  always_comb begin
    logic [ChunkWidth-1:0] even;
    even = {wr_index_q[ChunkWidth-2:0], 1'b0};
    fresh_words = root_q ? rank_t'(1) : arr_words(32'(arr_q), op.new_n);
    if (!root_q && (32'(arr_q) == ArrResult)) begin
      fresh_word = WdataWidth'({
        (rank_t'(even) + 1'b1 < op.new_n) ? results_i[even+1'b1] : '0, results_i[even]
      });
    end else if (op.src == SrcPair) begin
      fresh_word = (wr_index_q == op.rank) ? child_word : WdataWidth'(sibling_i);
    end else begin
      fresh_word = edit_word;
    end
  end

  // commit slot, and the vrf entry that a fence read takes behind it
  ptr_t fence_addr;
  assign fence_addr = ptr_t'({vrf_id_i, family_i});

  mem_id_t                  commit_mem;
  ptr_t                     commit_addr;
  logic    [WdataWidth-1:0] commit_word;
  logic                     commit_form;

  assign commit_form = (commit_i.kind == CommitLevel) && (commit_i.depth != '0) &&
      (node_fmt_i[depth_index(
      commit_i.depth
  )] == FmtWide) && (level_i[depth_index(
      commit_i.depth
  )].kind inside {KindTail, KindLeaf, KindChain});

  always_comb begin
    vrf_entry_t entry_word;
    entry_word = commit_i.vrf;
    if (root_block_i.kind == OpFresh) entry_word.root_ptr = root_ptr_t'(base_i[RootEntry]);
    case (commit_i.kind)
      CommitVrf: begin
        commit_mem  = MemVrf;
        commit_addr = ptr_t'({vrf_id_i, family_i});
        commit_word = WdataWidth'(entry_word);
      end
      CommitResult: begin
        commit_mem  = MemResult;
        commit_addr = commit_i.addr;
        commit_word = WdataWidth'(commit_i.result_word);
      end
      default: begin
        commit_mem  = node_mem(commit_i.depth, node_fmt_i[depth_index(commit_i.depth)]);
        commit_addr = node_addr_i[depth_index(commit_i.depth)];
        commit_word = level_word;
        // a compact kind written over a wide slot goes in as a form
        if (commit_form) commit_word = WdataWidth'(form_word(level_word[CompactWordWidth-1:0]));
      end
    endcase
  end

  // slot request
  always_comb begin
    slot_valid_o = 1'b0;
    slot_op_o = '0;
    slot_wdata_o = '0;
    slot_commit_o = 1'b0;
    case (state_q)
      // a slot with neither read nor write still goes out, to keep the spacing
      BuildCopy: begin
        slot_valid_o = 1'b1;
        slot_op_o.rd_en = copy_read;
        slot_op_o.rd_copy = copy_read;
        slot_op_o.rd_mem = copy_read ? mem : MemNone;
        slot_op_o.rd_addr = op.old_base + ptr_t'(read_source);
        slot_op_o.wr_en = copy_write;
        slot_op_o.wr_mem = copy_write ? mem : MemNone;
        slot_op_o.wr_addr = new_base + ptr_t'(write_index);
        slot_op_o.wr_src = copy_write ? copy_src : WsrcFifo;
        slot_wdata_o = (copy_write && write_fifo) ? edit_word : '0;
      end
      BuildFresh: begin
        slot_valid_o = 1'b1;
        slot_op_o.wr_en = 1'b1;
        slot_op_o.wr_mem = mem;
        slot_op_o.wr_addr = new_base + ptr_t'(wr_index_q);
        slot_op_o.wr_src = WsrcFifo;
        slot_op_o.rd_mem = MemNone;
        slot_wdata_o = fresh_word;
      end
      // The command completes only when a read behind the commit has returned, because the
      // commit can wait in the slot queue while later lookups pass it.
      BuildCommit: begin
        slot_valid_o = 1'b1;
        slot_op_o.wr_en = 1'b1;
        slot_op_o.wr_mem = commit_mem;
        slot_op_o.wr_addr = commit_addr;
        slot_op_o.wr_src = WsrcFifo;
        slot_op_o.rd_en = (commit_mem != MemVrf);
        slot_op_o.rd_mem = (commit_mem != MemVrf) ? MemVrf : MemNone;
        slot_op_o.rd_addr = fence_addr;
        slot_wdata_o = commit_word;
        slot_commit_o = 1'b1;
      end
      BuildFence: begin
        slot_valid_o = 1'b1;
        slot_op_o.rd_en = 1'b1;
        slot_op_o.rd_mem = MemVrf;
        slot_op_o.rd_addr = fence_addr;
        slot_op_o.wr_mem = MemNone;
      end
      default: ;
    endcase
  end

  logic slot_fire;
  assign slot_fire = slot_valid_o && slot_ready_i;

  // entry after the current one
  depth_t             next_depth;
  logic         [1:0] next_arr;
  logic               next_root;
  build_state_e       next_state;

  always_comb begin
    next_depth = depth_q;
    next_arr   = arr_q + 1'b1;
    next_root  = root_q;
    next_state = last_entry ? BuildBarrier : BuildScan;
    if (32'(arr_q) == NumArr - 1) begin
      next_arr = '0;
      if (32'(depth_q) == NumDepth - 1) next_root = 1'b1;
      else next_depth = depth_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BuildIdle;
      depth_q <= '0;
      arr_q <= '0;
      root_q <= 1'b0;
      slot_q <= '0;
      wr_index_q <= '0;
      copy_read_q <= 1'b0;
    end else if (abort_i) begin
      state_q <= BuildIdle;
    end else begin
      case (state_q)
        BuildIdle: begin
          if (start_i) begin
            depth_q <= '0;
            arr_q   <= '0;
            root_q  <= 1'b0;
            state_q <= BuildScan;
          end
        end
        BuildScan: begin
          slot_q <= '0;
          wr_index_q <= '0;
          copy_read_q <= 1'b0;
          if (op.kind == OpCopy) state_q <= BuildCopy;
          else if (op.kind == OpFresh) state_q <= BuildFresh;
          else begin
            depth_q <= next_depth;
            arr_q   <= next_arr;
            root_q  <= next_root;
            state_q <= next_state;
          end
        end
        BuildCopy: begin
          if (slot_fire) begin
            slot_q <= slot_q + 1'b1;
            copy_read_q <= copy_read;
            if (slot_q == op.new_n + 1'b1) begin
              depth_q <= next_depth;
              arr_q   <= next_arr;
              root_q  <= next_root;
              state_q <= next_state;
            end
          end
        end
        BuildFresh: begin
          if (slot_fire) begin
            wr_index_q <= wr_index_q + 1'b1;
            if (wr_index_q + 1'b1 == fresh_words) begin
              depth_q <= next_depth;
              arr_q   <= next_arr;
              root_q  <= next_root;
              state_q <= next_state;
            end
          end
        end
        BuildBarrier: begin
          if (barrier_i) state_q <= BuildCommit;
        end
        BuildCommit: begin
          if (slot_fire) state_q <= (commit_mem == MemVrf) ? BuildFence : BuildDone;
        end
        BuildFence: begin
          if (slot_fire) state_q <= BuildDone;
        end
        BuildDone: state_q <= BuildIdle;
        default:   state_q <= BuildIdle;
      endcase
    end
  end

  assign done_o = (state_q == BuildDone);

  `PNJ_ASSERT(copy_progress_a, (state_q == BuildCopy) |-> slot_valid_o)
  `PNJ_ASSERT(copy_banks_differ_a,
              (state_q == BuildCopy) && copy_read && copy_write |-> !bank_clash)
  `PNJ_ASSERT(copy_newest_spaced_a,
              (state_q == BuildCopy) && copy_write && (copy_src == WsrcCopyLast) |-> !copy_read_q)
  `PNJ_ASSERT(
      copy_sizes_a,
      (state_q == BuildCopy) |-> ((op.edit == EditInsert) && (op.new_n == op.old_n + 1'b1)) || ((op.edit == EditRemove) && (op.new_n + 1'b1 == op.old_n)) || ((op.edit == EditNone) && (op.new_n == op.old_n)))
  `PNJ_ASSERT(
      form_bare_a,
      slot_valid_o && slot_op_o.wr_en && (slot_op_o.wr_src == WsrcFifo) && (slot_op_o.wr_mem >= MemWideBase) && (slot_op_o.wr_mem < MemCompactBase) && slot_wdata_o[WideWordWidth-1] |-> (slot_wdata_o[WideWordWidth-2:CompactWordWidth] == '0))
  `PNJ_ASSERT(
      form_by_commit_only_a,
      slot_valid_o && slot_op_o.wr_en && (slot_op_o.wr_src == WsrcFifo) && (slot_op_o.wr_mem >= MemWideBase) && (slot_op_o.wr_mem < MemCompactBase) && slot_wdata_o[WideWordWidth-1] |-> slot_commit_o)
  `PNJ_ASSERT(
      fresh_single_word_a,
      (state_q == BuildFresh) && !root_q && (32'(arr_q) != ArrResult) |-> (op.new_n <= rank_t'(2)))

endmodule
