`include "pnj_assert.svh"

module pnj_update_trie
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
#(
    // the updater takes no depth from the configuration; the parameter keeps the unit ports uniform
    /* verilator lint_off UNUSEDPARAM */
    parameter bit Reduced = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        route_valid_i,
    output logic                        route_ready_o,
    input  route_cmd_t                  route_i,
    output logic                        route_done_o,
    output status_e                     route_status_o,
    output logic       [           7:0] route_detail_o,
    output logic                        req_valid_o,
    input  logic                        req_ready_i,
    output maint_op_t                   req_op_o,
    output key_t                        req_key_o,
    output logic       [WdataWidth-1:0] req_wdata_o,
    input  mtag_t                       issued_mtag_i,
    input  mret_t      [    NumRet-1:0] ret_i,
    input  retire_t                     mretire_i,
    output logic                        alloc_valid_o,
    input  logic                        alloc_ready_i,
    output alloc_req_t                  alloc_o,
    input  logic                        alloc_rsp_valid_i,
    input  alloc_rsp_t                  alloc_rsp_i,
    output logic                        free_valid_o,
    input  logic                        free_ready_i,
    output free_req_t                   free_o,
    output logic                        cmd_start_o,
    output logic                        cmd_commit_o,
    output mtag_t                       commit_mtag_o,
    output logic                        cmd_abort_o,
    output logic                        ride_o,
    input  logic                        alloc_busy_i,
    input  logic                        cleanup_allow_i,
    output logic                        cleanup_busy_o,
    output logic                        update_parity_o
);

  typedef enum logic [3:0] {
    TrieIdle,
    TrieStart,
    TrieWalkIssue,
    TrieWalkWait,
    TriePlan,
    TrieBlocks,
    TrieBuild,
    TrieCommit,
    TrieRetire,
    TrieMove,
    TrieAbort,
    TrieDone
  } trie_state_e;

  trie_state_e       state_q;
  route_cmd_t        cmd_q;
  logic              in_place_q;
  logic              retry_q;
  status_e           status_q;
  logic        [7:0] detail_q;
  logic              walk_accepted_q;
  logic              commit_q;
  logic              commit_issued_q;
  logic              commit_seen_q;
  mtag_t             commit_mtag_q;
  logic              retired_q;
  logic              moved_q;

  // Keys of deletes run in place, and of those that leave a wide node with nothing, deleted again
  // ahead of the next command. The command port takes no new command while a key waits, so the
  // queue holds a few keys at most, and one that finds it full is dropped.
  localparam int unsigned CleanupDepth = 4;
  route_cmd_t                  cleanup_key_q   [CleanupDepth];
  logic       [           2:0] cleanup_count_q;
  logic                        cleanup_q;
  logic                        cleanup_drain_q;
  logic                        cleanup_start;
  logic                        cleanup_push;
  logic                        cleanup_store;
  route_cmd_t                  cleanup_key;

  // slot output register
  logic                        out_valid_q;
  maint_op_t                   out_op_q;
  key_t                        out_key_q;
  logic       [WdataWidth-1:0] out_wdata_q;
  logic                        out_commit_q;
  logic                        out_free;
  logic                        out_fire;

  assign out_free = !out_valid_q || req_ready_i;
  assign out_fire = out_valid_q && req_ready_i;

  // walk and returns
  addr_t                            key_bits;
  logic                             walk_busy;
  logic                             reads_idle;
  logic                             perr;
  mem_id_t                          perr_mem;
  logic                             rdata_valid;
  mem_id_t                          rdata_mem;
  logic                             rdata_perr;
  logic                             trim_reads;
  logic                             left_empty;
  node_word_t                       rdata;
  logic                             result_valid;
  ptr_t                             result_addr;
  logic       [ResultWordWidth-1:0] result_word;
  vrf_entry_t                       path_vrf;
  root_node_t                       path_root;
  logic       [       NumDepth-1:0] path_valid;
  node_fmt_e  [       NumDepth-1:0] path_fmt;
  ptr_t       [       NumDepth-1:0] path_addr;
  node_word_t [       NumDepth-1:0] path_word;
  logic                             root_write;
  root_node_t                       root_word;
  logic                             node_write;
  depth_t                           node_depth;
  node_word_t                       node_word;
  logic                             clear;
  logic                             slots_idle;

  assign key_bits = (cmd_q.family == FamIpv4) ? {cmd_q.prefix[31:0], 96'b0} : cmd_q.prefix;
  assign clear = (state_q == TrieStart) && !alloc_busy_i;
  assign slots_idle = !out_valid_q && reads_idle;

  pnj_update_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .walk_start_i  (out_fire && out_op_q.walk),
      .walk_mtag_i   (issued_mtag_i),
      .key_bits_i    (key_bits),
      .family_i      (cmd_q.family),
      .walk_busy_o   (walk_busy),
      .read_issued_i (out_fire && out_op_q.rd_en),
      .lenient_i     (trim_reads),
      .reads_idle_o  (reads_idle),
      .perr_o        (perr),
      .perr_mem_o    (perr_mem),
      .ret_i         (ret_i),
      .rdata_valid_o (rdata_valid),
      .rdata_mem_o   (rdata_mem),
      .rdata_perr_o  (rdata_perr),
      .rdata_o       (rdata),
      .result_valid_o(result_valid),
      .result_addr_o (result_addr),
      .result_o      (result_word),
      .vrf_o         (path_vrf),
      .root_o        (path_root),
      .node_valid_o  (path_valid),
      .node_fmt_o    (path_fmt),
      .node_addr_o   (path_addr),
      .node_word_o   (path_word),
      .root_write_i  (root_write),
      .root_word_i   (root_word),
      .node_write_i  (node_write),
      .node_depth_i  (node_depth),
      .node_word_i   (node_word)
  );

  // plan
  logic                           plan_start;
  logic                           plan_abort;
  logic                           plan_done;
  plan_status_e                   plan_status;
  logic                           plan_rd_valid;
  logic                           plan_rd_ready;
  mem_id_t                        plan_rd_mem;
  ptr_t                           plan_rd_addr;
  level_t        [  NumDepth-1:0] levels;
  arr_op_t                        root_block;
  commit_t                        commit;
  result_t       [MaxResults-1:0] results;
  compact_word_t                  sibling;

  assign plan_start = ((state_q == TrieStart) && !alloc_busy_i && (cmd_q.length == '0)) ||
      ((state_q == TrieWalkWait) && walk_accepted_q && !walk_busy && !perr);
  assign plan_abort = (state_q == TriePlan) && perr;

  pnj_update_plan u_plan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (plan_start),
      .abort_i       (plan_abort),
      .cmd_i         (cmd_q),
      .in_place_i    (in_place_q),
      .cleanup_i     (cleanup_q),
      .done_o        (plan_done),
      .status_o      (plan_status),
      .vrf_i         (path_vrf),
      .root_i        (path_root),
      .node_valid_i  (path_valid),
      .node_fmt_i    (path_fmt),
      .node_word_i   (path_word),
      .root_write_o  (root_write),
      .root_word_o   (root_word),
      .node_write_o  (node_write),
      .node_depth_o  (node_depth),
      .node_word_o   (node_word),
      .rd_valid_o    (plan_rd_valid),
      .rd_ready_i    (plan_rd_ready),
      .rd_mem_o      (plan_rd_mem),
      .rd_addr_o     (plan_rd_addr),
      .slots_idle_i  (slots_idle),
      .rdata_valid_i (rdata_valid),
      .rdata_mem_i   (rdata_mem),
      .rdata_perr_i  (rdata_perr),
      .rdata_i       (rdata),
      .result_valid_i(result_valid),
      .result_addr_i (result_addr),
      .result_i      (result_word),
      .level_o       (levels),
      .root_block_o  (root_block),
      .commit_o      (commit),
      .results_o     (results),
      .sibling_o     (sibling),
      .trim_reads_o  (trim_reads),
      .trim_perr_o   (update_parity_o),
      .left_empty_o  (left_empty)
  );

  // blocks
  logic                   blocks_start;
  logic                   blocks_move;
  logic                   blocks_drawn;
  logic                   blocks_done;
  logic                   blocks_fail;
  mem_id_t                blocks_fail_mem;
  ptr_t    [NumEntry-1:0] bases;

  assign blocks_start = (state_q == TriePlan) && plan_done && !perr && (plan_status == PlanOk);
  assign blocks_move  = (state_q == TrieRetire) && retired_q;

  pnj_update_blocks u_blocks (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (blocks_start),
      .abort_i          (1'b0),
      .route_delete_i   (cmd_q.opcode == OpRouteDelete),
      .reverse_i        (in_place_q),
      .move_i           (blocks_move),
      .drawn_o          (blocks_drawn),
      .level_i          (levels),
      .root_block_i     (root_block),
      .done_o           (blocks_done),
      .fail_o           (blocks_fail),
      .fail_mem_o       (blocks_fail_mem),
      .base_o           (bases),
      .alloc_valid_o    (alloc_valid_o),
      .alloc_ready_i    (alloc_ready_i),
      .alloc_o          (alloc_o),
      .alloc_rsp_valid_i(alloc_rsp_valid_i),
      .alloc_rsp_i      (alloc_rsp_i),
      .free_valid_o     (free_valid_o),
      .free_ready_i     (free_ready_i),
      .free_o           (free_o)
  );

  // build
  logic                       build_abort;
  logic                       build_done;
  logic                       build_valid;
  logic                       build_ready;
  maint_op_t                  build_op;
  logic      [WdataWidth-1:0] build_wdata;
  logic                       build_commit;

  assign build_abort = (state_q == TrieBuild) && perr && !commit_issued_q;

  pnj_update_build u_build (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (blocks_done),
      .abort_i      (build_abort),
      .level_i      (levels),
      .root_block_i (root_block),
      .commit_i     (commit),
      .base_i       (bases),
      .results_i    (results),
      .sibling_i    (sibling),
      .vrf_id_i     (cmd_q.vrf),
      .family_i     (cmd_q.family),
      .root_i       (path_root),
      .node_fmt_i   (path_fmt),
      .node_addr_i  (path_addr),
      .node_word_i  (path_word),
      .barrier_i    (slots_idle && (!perr || moved_q)),
      .slot_valid_o (build_valid),
      .slot_ready_i (build_ready),
      .slot_op_o    (build_op),
      .slot_wdata_o (build_wdata),
      .slot_commit_o(build_commit),
      .done_o       (build_done)
  );

  // slot sources, one active per phase
  logic walk_valid;
  assign walk_valid = (state_q == TrieWalkIssue);
  assign plan_rd_ready = out_free && (state_q == TriePlan);
  assign build_ready = out_free && (state_q == TrieBuild);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_commit_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= walk_valid || (plan_rd_valid && plan_rd_ready) || (build_valid && build_ready);
      out_commit_q <= build_valid && build_ready && build_commit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_op_q <= '0;
      out_op_q.rd_mem <= MemNone;
      out_op_q.wr_mem <= MemNone;
      out_key_q <= '0;
      out_wdata_q <= '0;
      if (walk_valid) begin
        out_op_q.walk <= 1'b1;
        out_key_q <= '{vrf: cmd_q.vrf, family: cmd_q.family, addr: cmd_q.prefix};
      end else if (state_q == TriePlan) begin
        out_op_q.rd_en   <= 1'b1;
        out_op_q.rd_mem  <= plan_rd_mem;
        out_op_q.rd_addr <= plan_rd_addr;
      end else begin
        out_op_q <= build_op;
        out_wdata_q <= build_wdata;
      end
    end
  end

  assign req_valid_o = out_valid_q;
  assign req_op_o = out_op_q;
  assign req_key_o = out_key_q;
  assign req_wdata_o = out_wdata_q;

  // cleanups: one starts once no command waits, and its frees are released before the port
  // takes the next command, so that they count in none
  assign cleanup_start = (state_q == TrieIdle) && !route_valid_i && cleanup_allow_i &&
      (cleanup_count_q != '0);
  assign cleanup_busy_o = (cleanup_count_q != '0) || (cleanup_q && (state_q != TrieIdle)) ||
      cleanup_drain_q;
  assign cleanup_push = (state_q == TrieDone) && (status_q == StatusOk) && (in_place_q || left_empty);
  assign cleanup_store = cleanup_push && (32'(cleanup_count_q) < CleanupDepth);
  assign cleanup_key = cleanup_q ? cmd_q : '{
          opcode: OpRouteDelete,
          cmd_id: '0,
          family: cmd_q.family,
          vrf: cmd_q.vrf,
          length: cmd_q.length,
          result: '0,
          prefix: cmd_q.prefix
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleanup_count_q <= '0;
      cleanup_drain_q <= 1'b0;
    end else begin
      if (cleanup_start) begin
        cleanup_count_q <= cleanup_count_q - 1'b1;
      end else if (cleanup_store) begin
        cleanup_count_q <= cleanup_count_q + 1'b1;
      end
      if ((state_q == TrieDone) && cleanup_q) cleanup_drain_q <= 1'b1;
      else if (!alloc_busy_i) cleanup_drain_q <= 1'b0;
    end
  end

  // storage needs no reset: a key is read only below the count
  always_ff @(posedge clk_i) begin
    if (cleanup_start) begin
      for (int unsigned i = 0; i + 1 < CleanupDepth; i++) cleanup_key_q[i] <= cleanup_key_q[i+1];
    end else if (cleanup_store) begin
      cleanup_key_q[cleanup_count_q[1:0]] <= cleanup_key;
    end
  end

  // command sequence
  task automatic finish(input status_e status, input logic [7:0] detail);
    status_q <= status;
    detail_q <= detail;
    state_q  <= TrieAbort;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TrieIdle;
      cmd_q <= '0;
      in_place_q <= 1'b0;
      retry_q <= 1'b0;
      status_q <= StatusOk;
      detail_q <= '0;
      walk_accepted_q <= 1'b0;
      commit_q <= 1'b0;
      commit_issued_q <= 1'b0;
      commit_seen_q <= 1'b0;
      commit_mtag_q <= '0;
      retired_q <= 1'b0;
      moved_q <= 1'b0;
      cleanup_q <= 1'b0;
    end else begin
      commit_q <= out_fire && out_commit_q;
      // the first commit's retirement lets the move write the old result block
      if (out_fire && out_commit_q) retired_q <= 1'b0;
      else if (commit_seen_q && mretire_i.valid && (mretire_i.mtag == commit_mtag_q)) begin
        retired_q <= 1'b1;
      end
      if (out_fire && out_commit_q) commit_seen_q <= 1'b1;
      else if (state_q == TrieStart) commit_seen_q <= 1'b0;
      if (out_fire && out_commit_q) commit_mtag_q <= issued_mtag_i;
      case (state_q)
        TrieIdle: begin
          if (route_valid_i) begin
            cmd_q <= route_i;
            in_place_q <= 1'b0;
            cleanup_q <= 1'b0;
            state_q <= TrieStart;
          end else if (cleanup_start) begin
            cmd_q <= cleanup_key_q[0];
            in_place_q <= 1'b0;
            cleanup_q <= 1'b1;
            state_q <= TrieStart;
          end
        end
        TrieStart: begin
          commit_issued_q <= 1'b0;
          moved_q <= 1'b0;
          retry_q <= 1'b0;
          status_q <= StatusOk;
          detail_q <= '0;
          walk_accepted_q <= 1'b0;
          if (!alloc_busy_i) begin
            state_q <= (cmd_q.length == '0) ? TriePlan : TrieWalkIssue;
          end
        end
        TrieWalkIssue: begin
          if (out_free) state_q <= TrieWalkWait;
        end
        TrieWalkWait: begin
          if (out_fire && out_op_q.walk) walk_accepted_q <= 1'b1;
          if (walk_accepted_q && !walk_busy) begin
            if (perr) finish(StatusParity, 8'(perr_mem));
            else state_q <= TriePlan;
          end
        end
        TriePlan: begin
          if (perr) begin
            finish(StatusParity, 8'(perr_mem));
          end else if (plan_done) begin
            if (plan_status == PlanNotFound) finish(StatusNotFound, '0);
            else state_q <= TrieBlocks;
          end
        end
        TrieBlocks: begin
          if (blocks_fail) begin
            // a delete or cleanup that cannot get its canonical shape runs again in place
            retry_q <= (cmd_q.opcode == OpRouteDelete) && !in_place_q;
            finish(StatusNoMemory, 8'(blocks_fail_mem));
          end else if (blocks_done) begin
            state_q <= TrieBuild;
          end
        end
        TrieBuild: begin
          if (build_valid && build_ready && build_commit) commit_issued_q <= 1'b1;
          if (perr && !commit_issued_q) begin
            finish(StatusParity, 8'(perr_mem));
          end else if (build_done) begin
            state_q <= TrieCommit;
          end
        end
        // a parity error in the fence read comes after the commit and is not the command's
        TrieCommit: begin
          if (slots_idle && commit_seen_q) begin
            state_q <= (blocks_drawn && !moved_q) ? TrieRetire : TrieDone;
          end
        end
        TrieRetire: begin
          if (retired_q) state_q <= TrieMove;
        end
        TrieMove: begin
          moved_q <= 1'b1;
          commit_seen_q <= 1'b0;
          if (blocks_done) state_q <= TrieBuild;
        end
        TrieAbort: begin
          if (slots_idle && !walk_busy) begin
            if (retry_q) begin
              in_place_q <= 1'b1;
              state_q <= TrieStart;
            end else begin
              state_q <= TrieDone;
            end
          end
        end
        TrieDone: state_q <= TrieIdle;
        default:  state_q <= TrieIdle;
      endcase
    end
  end

  assign route_ready_o = (state_q == TrieIdle);
  assign cmd_start_o = clear;
  assign cmd_abort_o = (state_q == TrieAbort) && slots_idle && !walk_busy;
  assign cmd_commit_o = commit_q;
  assign commit_mtag_o = commit_mtag_q;
  assign route_done_o = (state_q == TrieDone) && !cleanup_q;
  assign route_status_o = status_q;
  assign route_detail_o = detail_q;

  // allocator refill reads may wait for a write-only build slot until the commit goes out
  assign ride_o = (state_q == TrieBlocks) || ((state_q == TrieBuild) && !commit_issued_q);

  `PNJ_ASSERT(req_stable_a, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_op_o)
                            && $stable(req_wdata_o))
  `PNJ_ASSERT(
      req_read_write_banks_a,
      req_valid_o && req_op_o.rd_en && req_op_o.wr_en && (req_op_o.rd_mem == req_op_o.wr_mem) |-> (req_op_o.rd_addr[0] != req_op_o.wr_addr[0]))
  `PNJ_ASSERT(commit_after_barrier_a,
              req_valid_o && out_commit_q |-> reads_idle && (!perr || moved_q))
  `PNJ_ASSERT(one_source_a, $onehot0({walk_valid, plan_rd_valid, build_valid}))
  `PNJ_ASSERT(done_once_a, route_done_o |=> !route_done_o)
  `PNJ_ASSERT(in_place_served_a, !(in_place_q && blocks_fail))
  `PNJ_ASSERT(cleanup_after_completion_a, cleanup_start |-> !route_done_o)
  `PNJ_ASSERT(cleanup_is_delete_a, cleanup_q |-> (cmd_q.opcode == OpRouteDelete))
  `PNJ_ASSERT(cleanup_count_a, 32'(cleanup_count_q) <= CleanupDepth)
  `PNJ_ASSERT(in_place_result_only_a,
              in_place_q && alloc_valid_o |-> (alloc_o.mem == alloc_id_t'(AllocResult)))
  `PNJ_ASSERT(move_by_delete_a, (state_q == TrieRetire) |-> (cmd_q.opcode == OpRouteDelete))
  `PNJ_ASSERT(move_no_abort_a, moved_q |-> (state_q != TrieAbort))

endmodule
