`include "pnj_assert.svh"

module pnj_update_blocks
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      abort_i,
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

  typedef enum logic [2:0] {
    BlocksIdle,
    BlocksFree,
    BlocksAlloc,
    BlocksWait,
    BlocksDone,
    BlocksFail
  } blocks_state_e;

  blocks_state_e       state_q;
  depth_t              depth_q;
  logic          [1:0] arr_q;
  logic                root_q;
  mem_id_t             fail_mem_q;
  ptr_t                base_q      [NumEntry];

  // current entry
  arr_op_t             op;
  entry_t              entry;
  logic                needs_free;
  logic                needs_alloc;
  logic                last_entry;
  mem_id_t             entry_mem;

  always_comb begin
    op = root_q ? root_block_i : level_i[depth_index(depth_q)].ops[arr_q];
    entry = root_q ? entry_t'(RootEntry) : entry_t'(32'(depth_q) * NumArr + 32'(arr_q));
    needs_free = op.old_real && (op.kind != OpKeep) && (op.kind != OpNone);
    needs_alloc = (op.kind == OpCopy) || (op.kind == OpFresh);
    last_entry = root_q;
    entry_mem = root_q ? MemRoot : arr_mem(depth_q, 32'(arr_q));

    free_o.mem = root_q ? alloc_id_t'(AllocRoot) : arr_alloc(depth_q, 32'(arr_q));
    free_o.addr = op.old_base;
    free_o.size = size_t'(root_q ? rank_t'(1) : arr_words(32'(arr_q), op.old_n));
    alloc_o.mem = free_o.mem;
    alloc_o.size = size_t'(root_q ? rank_t'(1) : arr_words(32'(arr_q), op.new_n));
  end

  logic unused_op;
  assign unused_op = ^{op.edit, op.rank, op.src};

  assign free_valid_o = (state_q == BlocksFree) && needs_free;
  assign alloc_valid_o = (state_q == BlocksAlloc) && needs_alloc;

  logic advance;
  logic response;
  assign response = alloc_rsp_valid_i &&
      ((state_q == BlocksWait) || ((state_q == BlocksAlloc) && alloc_valid_o && alloc_ready_i));
  always_comb begin
    case (state_q)
      BlocksFree: advance = !needs_free || free_ready_i;
      BlocksAlloc: advance = !needs_alloc || (alloc_ready_i && alloc_rsp_valid_i && alloc_rsp_i.ok);
      BlocksWait: advance = alloc_rsp_valid_i && alloc_rsp_i.ok;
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
    end else if (abort_i) begin
      state_q <= BlocksIdle;
    end else begin
      case (state_q)
        BlocksIdle: begin
          if (start_i) begin
            depth_q <= '0;
            arr_q   <= '0;
            root_q  <= 1'b0;
            state_q <= BlocksFree;
          end
        end
        BlocksFree, BlocksAlloc, BlocksWait: begin
          if (response && !alloc_rsp_i.ok) begin
            fail_mem_q <= entry_mem;
            state_q <= BlocksFail;
          end else if ((state_q == BlocksAlloc) && needs_alloc && alloc_ready_i &&
                       !alloc_rsp_valid_i) begin
            state_q <= BlocksWait;
          end else if (advance) begin
            if (state_q == BlocksWait) state_q <= BlocksAlloc;
            if (last_entry) begin
              depth_q <= '0;
              arr_q   <= '0;
              root_q  <= 1'b0;
              state_q <= (state_q == BlocksFree) ? BlocksAlloc : BlocksDone;
            end else if (32'(arr_q) == NumArr - 1) begin
              arr_q <= '0;
              if (32'(depth_q) == NumDepth - 1) root_q <= 1'b1;
              else depth_q <= depth_q + 1'b1;
            end else begin
              arr_q <= arr_q + 1'b1;
            end
          end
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
  end

  assign done_o = (state_q == BlocksDone);
  assign fail_o = (state_q == BlocksFail);
  assign fail_mem_o = fail_mem_q;

  for (genvar e = 0; e < NumEntry; e++) begin : gen_bases
    assign base_o[e] = base_q[e];
  end

  `PNJ_ASSERT(free_stable_a, free_valid_o && !free_ready_i |=> free_valid_o && $stable(free_o))
  `PNJ_ASSERT(alloc_stable_a, alloc_valid_o && !alloc_ready_i |=> alloc_valid_o && $stable(alloc_o))
  `PNJ_ASSERT(response_expected_a,
              alloc_rsp_valid_i |-> (state_q == BlocksWait) || (alloc_valid_o && alloc_ready_i))
  `PNJ_ASSERT(block_size_a,
              alloc_valid_o |-> (alloc_o.size != '0) && (32'(alloc_o.size) <= MaxBlock))

endmodule
