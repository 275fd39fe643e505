`include "pnj_assert.svh"

module pnj_update_blocks
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      abort_i,
    input  logic                      route_delete_i,
    input  logic                      reverse_i,
    input  logic                      move_i,
    output logic                      drawn_o,
    input  level_t     [NumDepth-1:0] level_i,
    input  arr_op_t                   root_block_i,
    output logic                      done_o,
    output logic                      fail_o,
    output mem_id_t                   fail_mem_o,
    output ptr_t       [NumEntry-1:0] base_o,
    output logic                      alloc_valid_o,
    input  logic                      alloc_ready_i,
    output alloc_req_t                alloc_o,
    input  logic                      alloc_rsp_valid_i,
    input  alloc_rsp_t                alloc_rsp_i,
    output logic                      free_valid_o,
    input  logic                      free_ready_i,
    output free_req_t                 free_o
);

  typedef enum logic [3:0] {
    BlocksIdle,
    BlocksFree,
    BlocksFreeHigh,
    BlocksAlloc,
    BlocksWait,
    BlocksLate,
    BlocksMoveNew,
    BlocksMoveLast,
    BlocksDone,
    BlocksFail
  } blocks_state_e;

  blocks_state_e       state_q;
  depth_t              depth_q;
  logic          [1:0] arr_q;
  logic                root_q;
  mem_id_t             fail_mem_q;
  ptr_t                base_q       [NumEntry];

  // the result array that a new one replaces: its free waits for the allocation, which may have
  // drawn on the reserve and then needs the old block for the move
  logic                late_q;
  entry_t              late_entry_q;
  free_req_t           late_free_q;
  size_t               late_size_q;
  logic                drawn_q;
  logic                other_q;

  // in place the deepest levels go first, so that the block a trim gives back comes last and can
  // take in a word freed beside it
  logic                reverse_q;
  depth_t              first_depth;
  depth_t              last_depth;

  assign first_depth = (start_i ? reverse_i : reverse_q) ? depth_t'(NumDepth - 1) : '0;
  assign last_depth  = reverse_q ? '0 : depth_t'(NumDepth - 1);

  // current entry
  arr_op_t op;
  entry_t  entry;
  logic    needs_free;
  logic    split_high;
  logic    needs_alloc;
  logic    replaced;
  logic    last_entry;
  mem_id_t entry_mem;

  always_comb begin
    op = root_q ? root_block_i : level_i[depth_index(depth_q)].ops[arr_q];
    entry = root_q ? entry_t'(RootEntry) : entry_t'(32'(depth_q) * NumArr + 32'(arr_q));
    needs_alloc = (op.kind == OpCopy) || (op.kind == OpFresh);
    replaced = !root_q && (32'(arr_q) == ArrResult) && op.old_real && needs_alloc;
    needs_free = op.old_real && (op.kind != OpKeep) && (op.kind != OpNone) && !replaced &&
        ((op.kind != OpSplit) || (op.rank != '0));
    split_high = !root_q && (op.kind == OpSplit) && (op.rank + 1'b1 < op.old_n);
    last_entry = root_q;
    entry_mem = root_q ? MemRoot : arr_mem(depth_q, 32'(arr_q));

    free_o.mem = root_q ? alloc_id_t'(AllocRoot) : arr_alloc(depth_q, 32'(arr_q));
    free_o.addr = op.old_base;
    free_o.size = size_t'(root_q ? rank_t'(1) : arr_words(32'(arr_q), op.old_n));
    // a trimmed array gives back the words past its new end, and a split one the runs below and
    // above the word it keeps
    if (op.kind == OpTrim) begin
      free_o.addr = op.old_base + ptr_t'(op.new_n);
      free_o.size = size_t'(op.old_n - op.new_n);
    end
    if (op.kind == OpSplit) begin
      free_o.size = size_t'(op.rank);
    end
    if (state_q == BlocksFreeHigh) begin
      free_o.addr = op.old_base + ptr_t'(op.rank) + 1'b1;
      free_o.size = size_t'(op.old_n - op.rank - 1'b1);
    end
    alloc_o.mem = free_o.mem;
    alloc_o.size = size_t'(root_q ? rank_t'(1) : arr_words(32'(arr_q), op.new_n));
    alloc_o.route_delete = route_delete_i;
    case (state_q)
      BlocksLate: free_o = late_free_q;
      BlocksMoveNew:
      free_o = '{mem: late_free_q.mem, addr: base_q[late_entry_q], size: late_size_q};
      BlocksMoveLast: begin
        free_o = late_free_q;
        free_o.addr = late_free_q.addr + ptr_t'(late_size_q);
        free_o.size = late_free_q.size - late_size_q;
      end
      default: ;
    endcase
  end

  logic unused_op;
  assign unused_op = ^{op.edit, op.rank, op.src};

  assign free_valid_o = ((state_q == BlocksFree) && needs_free) || (state_q == BlocksFreeHigh) ||
      ((state_q == BlocksLate) && late_q && !drawn_q) || (state_q == BlocksMoveNew) ||
      ((state_q == BlocksMoveLast) && (late_free_q.size != late_size_q));
  assign alloc_valid_o = (state_q == BlocksAlloc) && needs_alloc;

  logic advance;
  logic response;
  assign response = alloc_rsp_valid_i &&
      ((state_q == BlocksWait) || ((state_q == BlocksAlloc) && alloc_valid_o && alloc_ready_i));
  always_comb begin
    case (state_q)
      BlocksFree: advance = !needs_free || free_ready_i;
      BlocksFreeHigh: advance = free_ready_i;
      BlocksAlloc: advance = !needs_alloc || (alloc_ready_i && alloc_rsp_valid_i && alloc_rsp_i.ok);
      BlocksWait: advance = alloc_rsp_valid_i && alloc_rsp_i.ok;
      BlocksLate, BlocksMoveNew, BlocksMoveLast: advance = !free_valid_o || free_ready_i;
      default: advance = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BlocksIdle;
      depth_q <= '0;
      arr_q <= '0;
      root_q <= 1'b0;
      fail_mem_q <= '0;
      late_q <= 1'b0;
      late_entry_q <= '0;
      late_free_q <= '0;
      late_size_q <= '0;
      drawn_q <= 1'b0;
      other_q <= 1'b0;
      reverse_q <= 1'b0;
    end else if (abort_i) begin
      state_q <= BlocksIdle;
    end else begin
      case (state_q)
        BlocksIdle: begin
          if (start_i) begin
            depth_q <= first_depth;
            arr_q <= '0;
            root_q <= 1'b0;
            late_q <= 1'b0;
            drawn_q <= 1'b0;
            other_q <= 1'b0;
            reverse_q <= reverse_i;
            state_q <= BlocksFree;
          end else if (move_i) begin
            state_q <= BlocksMoveNew;
          end
        end
        BlocksFree, BlocksFreeHigh, BlocksAlloc, BlocksWait: begin
          if (response && !alloc_rsp_i.ok) begin
            fail_mem_q <= entry_mem;
            state_q <= BlocksFail;
          end else if ((state_q == BlocksAlloc) && needs_alloc && alloc_ready_i &&
                       !alloc_rsp_valid_i) begin
            state_q <= BlocksWait;
          end else if ((state_q == BlocksFree) && advance && split_high) begin
            state_q <= BlocksFreeHigh;
          end else if (advance) begin
            if (state_q == BlocksWait) state_q <= BlocksAlloc;
            if (state_q == BlocksFreeHigh) state_q <= BlocksFree;
            if (state_q == BlocksFree && replaced) begin
              late_q <= 1'b1;
              late_entry_q <= entry;
              late_free_q <= '{
                  mem: free_o.mem,
                  addr: op.old_base,
                  size: size_t'(arr_words(ArrResult, op.old_n))
              };
              late_size_q <= alloc_o.size;
            end
            if ((state_q != BlocksFree) && replaced) drawn_q <= alloc_rsp_i.drawn;
            if ((state_q != BlocksFree) && needs_alloc && !replaced) other_q <= 1'b1;
            if (last_entry) begin
              depth_q <= first_depth;
              arr_q <= '0;
              root_q <= 1'b0;
              state_q <= ((state_q == BlocksFree) || (state_q == BlocksFreeHigh)) ? BlocksAlloc :
                  BlocksLate;
            end else if (32'(arr_q) == NumArr - 1) begin
              arr_q <= '0;
              if (depth_q == last_depth) root_q <= 1'b1;
              else if (reverse_q) depth_q <= depth_q - 1'b1;
              else depth_q <= depth_q + 1'b1;
            end else begin
              arr_q <= arr_q + 1'b1;
            end
          end
        end
        BlocksLate: begin
          if (advance) state_q <= BlocksDone;
        end
        // the move frees the new block and the old block's spare last word, and the build that
        // follows takes the old block's base
        BlocksMoveNew: begin
          if (advance) state_q <= BlocksMoveLast;
        end
        BlocksMoveLast: begin
          if (advance) state_q <= BlocksDone;
        end
        BlocksDone, BlocksFail: state_q <= BlocksIdle;
        default: state_q <= BlocksIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (response && alloc_rsp_i.ok) begin
      base_q[entry] <= alloc_rsp_i.addr;
    end
    if ((state_q == BlocksMoveLast) && advance) begin
      base_q[late_entry_q] <= late_free_q.addr;
    end
  end

  assign done_o = (state_q == BlocksDone);
  assign fail_o = (state_q == BlocksFail);
  assign fail_mem_o = fail_mem_q;
  assign drawn_o = drawn_q;

  for (genvar e = 0; e < NumEntry; e++) begin : gen_bases
    assign base_o[e] = base_q[e];
  end

  `PNJ_ASSERT(free_stable_a, free_valid_o && !free_ready_i |=> free_valid_o && $stable(free_o))
  `PNJ_ASSERT(alloc_stable_a, alloc_valid_o && !alloc_ready_i |=> alloc_valid_o && $stable(alloc_o))
  `PNJ_ASSERT(response_expected_a,
              alloc_rsp_valid_i |-> (state_q == BlocksWait) || (alloc_valid_o && alloc_ready_i))
  `PNJ_ASSERT(one_replaced_a, (state_q == BlocksFree) && replaced |-> !late_q)
  `PNJ_ASSERT(drawn_by_replaced_a,
              response && alloc_rsp_i.ok && alloc_rsp_i.drawn |-> replaced && route_delete_i)
  `PNJ_ASSERT(move_fits_a, late_q && drawn_q |-> late_size_q <= late_free_q.size)
  `PNJ_ASSERT(move_alone_a, (state_q == BlocksLate) && drawn_q |-> !other_q)
  `PNJ_ASSERT(move_after_drawn_a, move_i |-> drawn_q && late_q && (state_q == BlocksIdle))
  `PNJ_ASSERT(
      trim_shorter_a,
      (state_q == BlocksFree) && (op.kind == OpTrim) |-> (op.new_n != '0) && (op.new_n < op.old_n) && !root_q && (32'(arr_q) != ArrResult))
  `PNJ_ASSERT(
      split_keeps_one_a,
      (state_q == BlocksFree) && (op.kind == OpSplit) |-> !root_q && (32'(arr_q) != ArrResult) && (op.rank < op.old_n) && (op.old_n > rank_t'(1)) && !needs_alloc)
  `PNJ_ASSERT(block_size_a,
              alloc_valid_o |-> (alloc_o.size != '0) && (32'(alloc_o.size) <= MaxBlock))

endmodule
