`include "pnj_assert.svh"

module pnj_alloc
  import pnj_pkg::*;
#(
    parameter bit Reduced = 1'b0,
    parameter int unsigned LogDepth = 32,
    parameter int unsigned DeferDepth = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       alloc_valid_i,
    output logic       alloc_ready_o,
    input  alloc_req_t alloc_i,
    output logic       alloc_rsp_valid_o,
    output alloc_rsp_t alloc_rsp_o,
    input  logic       free_valid_i,
    output logic       free_ready_o,
    input  free_req_t  free_i,
    input  logic       cmd_start_i,
    input  logic       cmd_commit_i,
    input  mtag_t      commit_mtag_i,
    input  logic       cmd_abort_i,
    output logic       busy_o,

    output logic                       req_valid_o,
    input  logic                       req_ready_i,
    output maint_op_t                  req_op_o,
    output key_t                       req_key_o,
    output logic      [WdataWidth-1:0] req_wdata_o,
    input  mtag_t                      issued_mtag_i,

    input  logic          ride_i,
    output logic    [1:0] rider_valid_o,
    output mem_id_t [1:0] rider_mem_o,
    output ptr_t    [1:0] rider_addr_o,
    input  logic    [1:0] rider_take_i,

    input mret_t   [NumRet-1:0] ret_i,
    input retire_t              mretire_i,

    output logic [NumAlloc-1:0][31:0] occupancy_o,
    output logic                      lost_valid_o,
    output logic [        15:0]       lost_words_o
);

  localparam int unsigned BurstSlots = 6;
  localparam int unsigned NumLists = MaxBlock + 1;
  localparam int unsigned ListWidth = $clog2(NumLists);
  localparam int unsigned FreeTagWidth = SizeWidth + PtrWidth;
  localparam int unsigned SlotWidth = 1 + 2 * PtrWidth + SizeWidth;
  localparam int unsigned CmdWordsWidth = 16;

  `include "pnj_alloc_tags.svh"

  // memory properties, in allocator order
  function automatic bit mem_banked(input int unsigned alloc);
    return (alloc >= AllocWideBase) && (alloc <= AllocResult);
  endfunction

  // one command's worst allocation in a memory: a 64-entry child array, a 64-result array
  // (32 words) or 64 members (32 words), a root word
  function automatic int unsigned mem_reserve(input int unsigned alloc);
    if (alloc == AllocRoot) return 1;
    if (alloc < AllocResult) return MaxBlock;
    return MaxBlock / 2;
  endfunction

  function automatic mem_id_t mem_id(input int unsigned alloc);
    return (alloc == AllocMember) ? MemMember : mem_id_t'(alloc + 1);
  endfunction

  function automatic int unsigned mem_source(input int unsigned alloc);
    if (alloc == AllocRoot) return RetRoot;
    if (alloc < AllocCompactBase) return RetStageBase + alloc - AllocWideBase;
    if (alloc < AllocResult) return RetStageBase + alloc - AllocCompactBase;
    if (alloc == AllocResult) return RetResult;
    return RetNexthop;
  endfunction

  function automatic int unsigned mem_width(input int unsigned alloc);
    if (alloc == AllocRoot) return RootWordWidth;
    if (alloc < AllocCompactBase) return WideWordWidth;
    if (alloc < AllocResult) return CompactWordWidth;
    if (alloc == AllocResult) return ResultWordWidth;
    return MemberWordWidth;
  endfunction

  typedef logic [ListWidth-1:0] list_t;

  // per-memory class state
  logic          [  NumAlloc-1:0]                    plan_wait;
  logic          [  NumAlloc-1:0]                    plan_ok;
  ptr_t          [  NumAlloc-1:0]                    plan_addr;
  logic          [  NumAlloc-1:0]                    plan_lead;
  logic          [  NumAlloc-1:0]                    plan_high;
  ptr_t          [  NumAlloc-1:0]                    plan_lead_addr;
  list_t         [  NumAlloc-1:0]                    plan_list;
  logic          [  NumAlloc-1:0]                    plan_bump;
  logic          [  NumAlloc-1:0]                    plan_larger;
  ptr_t          [  NumAlloc-1:0]                    plan_whole;
  logic          [  NumAlloc-1:0]                    alloc_apply;
  ptr_t          [  NumAlloc-1:0]                    query_head;
  ptr_t          [  NumAlloc-1:0]                    query_next;
  logic          [  NumAlloc-1:0]                    query_known;
  ptr_t          [  NumAlloc-1:0]                    query_count;
  ptr_t          [  NumAlloc-1:0]                    bottom;
  ptr_t          [  NumAlloc-1:0]                    top;
  logic          [  NumAlloc-1:0][     NumLists-1:0] taint;
  logic          [  NumAlloc-1:0]                    refill_block;
  logic          [  NumAlloc-1:0]                    refill_req;
  ptr_t          [  NumAlloc-1:0]                    refill_addr;
  logic          [  NumAlloc-1:0]                    refill_pair;
  logic          [  NumAlloc-1:0]                    refill_grant;
  logic          [  NumAlloc-1:0]                    refill_busy;
  logic          [  NumAlloc-1:0]                    ret_valid;
  logic          [  NumAlloc-1:0]                    ret_ok;
  logic          [  NumAlloc-1:0][ FreeTagWidth-1:0] ret_tag;
  logic          [  NumAlloc-1:0]                    class_ret_valid;
  logic          [  NumAlloc-1:0]                    lost_valid;
  ptr_t          [  NumAlloc-1:0]                    lost_words;
  logic          [  NumAlloc-1:0]                    lost_ack;
  logic          [  NumAlloc-1:0]                    release_here;

  // request, plan and response
  logic                                              req_valid_q;
  alloc_req_t                                        req_q;
  logic                                              plan_valid_q;
  logic                                              plan_ok_q;
  ptr_t                                              plan_addr_q;
  logic                                              plan_bump_q;
  logic                                              plan_larger_q;
  logic                                              plan_lead_q;
  logic                                              plan_high_q;
  ptr_t                                              plan_whole_q;
  ptr_t                                              plan_lead_addr_q;
  list_t                                             plan_list_q;
  ptr_t                                              plan_last_q;
  logic          [           1:0]                    rest;
  ptr_t                                              rest_size;
  logic          [ SizeWidth-1:0]                    rest_words;
  ptr_t                                              rest_start;
  list_t                                             rest_list;
  list_t                                             alloc_query_list;
  logic          [  NumAlloc-1:0]                    alloc_here;
  logic                                              alloc_unlink;
  alloc_record_t                                     record;
  logic                                              capture;
  logic                                              release_pending;
  logic                                              planning;
  logic                                              busy;
  logic                                              busy_q;
  logic                                              plan_stale;
  logic          [  NumAlloc-1:0]                    plan_fresh;
  logic                                              apply_valid_q;
  ptr_t                                              alloc_head_q;
  ptr_t                                              alloc_next_q;
  ptr_t                                              alloc_count_q;
  ptr_t                                              rel_head_q;
  ptr_t                                              rel_next_q;
  logic                                              rel_known_q;
  ptr_t                                              rel_count_q;
  ptr_t                                              relist_head_q;
  ptr_t                                              relist_next_q;
  ptr_t                                              relist_count_q;
  logic                                              awake_q;
  logic                                              free_ready;
  logic                                              can_plan;
  logic                                              privileged;
  alloc_burst_t                                      plan_burst;
  logic          [           2:0]                    plan_burst_count;
  logic                                              rsp_valid_q;
  alloc_rsp_t                                        rsp_q;

  // command state
  logic          [  NumAlloc-1:0]                    hold_q;
  logic          [  NumAlloc-1:0][CmdWordsWidth-1:0] freed_q;
  logic          [  NumAlloc-1:0][CmdWordsWidth-1:0] taken_q;
  logic                                              relist_full;
  logic                                              relist_active;
  logic                                              relist_empty;
  logic          [  NumAlloc-1:0]                    relist_here;
  alloc_id_t                                         relist_mem;
  logic                                              relist_release_valid;
  size_t                                             relist_release_size;
  logic                                              relist_unlink_valid;
  list_t                                             relist_unlink_list;
  ptr_t                                              relist_unlink_link;
  ptr_t                                              relist_unlink_size;
  logic                                              relist_push_valid;
  list_t                                             relist_push_list;
  ptr_t                                              relist_push_addr;
  ptr_t                                              relist_push_size;
  logic                                              relist_replace_valid;
  ptr_t                                              relist_replace_addr;
  ptr_t                                              relist_replace_size;
  logic                                              relist_bottom_valid;
  ptr_t                                              relist_bottom;
  logic                                              relist_top_raise;
  list_t                                             relist_query_list;
  logic                                              relist_burst_valid;
  logic                                              relist_burst_ready;
  logic          [           2:0]                    relist_burst_count;
  logic          [BurstSlots-1:0][    SlotWidth-1:0] relist_burst;

  // deferred frees and the release engine
  logic                                              defer_head_valid;
  free_req_t                                         defer_head;
  logic                                              defer_pop;
  logic                                              defer_empty;
  logic                                              free_push;
  logic                                              rel_start;
  alloc_id_t                                         rel_start_mem;
  ptr_t                                              rel_start_addr;
  size_t                                             rel_start_size;
  logic                                              rel_idle;
  alloc_id_t                                         rel_mem;
  list_t                                             rel_query_list;
  logic                                              rel_unlink_valid;
  list_t                                             rel_unlink_list;
  logic          [           1:0]                    rel_unlink_kind;
  ptr_t                                              rel_unlink_link;
  ptr_t                                              rel_unlink_size;
  logic                                              rel_push_valid;
  list_t                                             rel_push_list;
  ptr_t                                              rel_push_addr;
  ptr_t                                              rel_push_size;
  logic                                              rel_bottom_valid;
  ptr_t                                              rel_bottom;
  logic                                              rel_top_raise;
  logic                                              rel_release_valid;
  size_t                                             rel_release_size;
  logic                                              rel_burst_valid;
  logic                                              rel_burst_ready;
  logic          [           2:0]                    rel_burst_count;
  logic          [BurstSlots-1:0][    SlotWidth-1:0] rel_burst;

  // slot issue
  alloc_slot_t   [BurstSlots-1:0]                    issue_q;
  logic          [           2:0]                    issue_count_q;
  logic          [           2:0]                    issue_index_q;
  alloc_id_t                                         issue_mem_q;
  logic                                              issue_empty;
  logic                                              buffer_reserved;
  logic                                              refill_found;
  alloc_id_t                                         refill_pick;
  logic                                              refill_load;
  alloc_slot_t                                       issue_head;

  // refill reads that wait for a carrier slot of the trie updater
  logic          [  NumAlloc-1:0]                    refill_alone;
  logic          [  NumAlloc-1:0]                    rideable;
  logic          [  NumAlloc-1:0]                    rider_grant;
  logic          [           2:0][              1:0] rider_found;
  alloc_id_t     [           2:0][              1:0] rider_pick;
  logic          [           1:0]                    rider_valid_q;
  alloc_id_t     [           1:0]                    rider_mem_q;

  assign issue_empty = issue_index_q == issue_count_q;

  // returns: the allocator's reads of a memory come back from its unit in issue order, to
  // the release engine while it works in that memory and to the memory's refill otherwise
  for (genvar a = 0; a < NumAlloc; a++) begin : gen_ret
    localparam int unsigned Source = mem_source(a);
    localparam int unsigned FreeBit = mem_width(a);
    // the trie updater uses the other fields of a return
    /* verilator lint_off UNUSEDSIGNAL */
    mret_t ret;
    /* verilator lint_on UNUSEDSIGNAL */
    assign ret = ret_i[Source];
    assign ret_valid[a] = ret.valid && (mtag_requester(ret.mtag) == RequesterWidth'(ReqAlloc)) && !ret.walk
                          && (ret.mem == mem_id(a));
    assign ret_ok[a] = !ret.perr && ret.data[FreeBit];
    assign ret_tag[a] = ret.data[FreeTagWidth-1:0];
    assign release_here[a] = !rel_idle && (rel_mem == alloc_id_t'(a));
    assign class_ret_valid[a] = ret_valid[a] && !release_here[a];
  end

  // allocation: the plan of a waiting request is registered every cycle, and is taken when
  // its memory did not change while it was formed, is quiet now and every earlier allocator
  // slot has gone out
  assign privileged = freed_q[req_q.mem] >= taken_q[req_q.mem] + CmdWordsWidth'(req_q.size);
  assign planning = req_valid_q && !plan_valid_q && !apply_valid_q;
  assign can_plan = planning && plan_fresh[req_q.mem] && !plan_wait[req_q.mem] &&
                    !refill_busy[req_q.mem] && !release_here[req_q.mem] && issue_empty &&
                    !relist_active;
  assign plan_stale = (alloc_valid_i && alloc_ready_o) || free_push || cmd_start_i;
  // a request that finds no room waits while released frees may still return some
  assign release_pending = !rel_idle || (defer_head_valid && !hold_q[defer_head.mem]);
  assign capture = can_plan && (plan_ok[req_q.mem] || !release_pending);
  assign buffer_reserved = capture || plan_valid_q || apply_valid_q;
  assign alloc_ready_o = awake_q && !req_valid_q;

  // second allocation stage: what becomes of the rest of a split block, and its tag writes
  localparam int unsigned LargeList = MaxBlock;
  localparam logic [1:0] UnlinkHeadKind = 2'd0;
  localparam logic [1:0] UnlinkPopKind = 2'd3;

  assign rest_size  = plan_whole_q - ptr_t'(plan_lead_q) - ptr_t'(req_q.size);
  assign rest_words = plan_whole_q[SizeWidth-1:0] - SizeWidth'(plan_lead_q) - req_q.size;
  assign rest_start = plan_high_q ? plan_lead_addr_q : plan_addr_q + ptr_t'(req_q.size);
  assign rest_list  = list_t'(rest_words - 1'b1);

  always_comb begin
    rest = RestNone;
    if (plan_larger_q) begin
      if ((plan_list_q == list_t'(LargeList)) && (rest_size > ptr_t'(MaxBlock))) begin
        rest = RestReplace;
      end else if (rest_size >= ptr_t'(2)) begin
        rest = RestPush;
      end else if (rest_size == ptr_t'(1)) begin
        rest = RestFragment;
      end
    end
  end

  assign alloc_query_list = (rest == RestReplace) ? list_t'(LargeList) : rest_list;
  assign alloc_unlink = !plan_bump_q && (rest != RestReplace);

  always_comb begin
    alloc_burst_t rem;
    logic [2:0] rem_count;
    logic old_valid;
    logic next_valid;
    old_valid = alloc_count_q != '0;
    next_valid = alloc_count_q >= ptr_t'(2);
    plan_burst = '0;
    plan_burst_count = '0;
    rem = '0;
    rem_count = '0;
    if (plan_lead_q) begin
      plan_burst[0] = tag_write(plan_lead_addr_q, SizeWidth'(1), '0);
      plan_burst_count = 3'd1;
    end
    case (rest)
      RestFragment: begin
        rem[0] = tag_write(rest_start, SizeWidth'(1), '0);
        rem_count = 3'd1;
      end
      RestPush: begin
        rem[0] = tag_write(rest_start, rest_words, old_valid ? alloc_head_q : NullLink);
        rem[1] = tag_write(plan_last_q, rest_words, NullLink);
        rem[2] = tag_write(alloc_head_q + ptr_t'(rest_words) - 1'b1, rest_words, rest_start);
        rem_count = old_valid ? 3'd3 : 3'd2;
      end
      RestReplace: begin
        // the rest stays at the head of the large list in front of the same next block
        rem[0] = tag_write(rest_start, LargeMark, rest_size);
        rem[1] = tag_write(
          plan_addr_q + (ptr_t'(req_q.size) + ptr_t'(1)),
          LargeMark,
          next_valid ? alloc_next_q : NullLink
        );
        rem[2] = tag_write(plan_addr_q + (ptr_t'(req_q.size) + ptr_t'(2)), LargeMark, NullLink);
        rem[3] = tag_write(plan_last_q, LargeMark, rest_size);
        rem[4] = tag_write(alloc_next_q + ptr_t'(2), LargeMark, rest_start);
        rem_count = next_valid ? 3'd5 : 3'd4;
      end
      default: ;
    endcase
    for (int unsigned i = 0; i < BurstSlots; i++) begin
      if (i < 32'(rem_count) && (i + 32'(plan_burst_count)) < BurstSlots) begin
        plan_burst[i+32'(plan_burst_count)] = rem[i];
      end
    end
    plan_burst_count = plan_burst_count + rem_count;
  end

  always_comb begin
    alloc_apply = '0;
    alloc_apply[req_q.mem] = apply_valid_q && plan_ok_q;
  end

  // the request ports open the cycle after reset ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      plan_valid_q <= 1'b0;
      apply_valid_q <= 1'b0;
      plan_ok_q <= 1'b0;
      plan_addr_q <= '0;
      plan_bump_q <= 1'b0;
      plan_larger_q <= 1'b0;
      plan_lead_q <= 1'b0;
      plan_high_q <= 1'b0;
      plan_whole_q <= '0;
      plan_lead_addr_q <= '0;
      plan_list_q <= '0;
      plan_last_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= 1'b0;
      if (alloc_valid_i && alloc_ready_o) begin
        req_valid_q <= 1'b1;
        req_q <= alloc_i;
      end
      if (capture) begin
        plan_valid_q <= 1'b1;
        // a full allocation log refuses the request, so that an abort can return every block
        plan_ok_q <= plan_ok[req_q.mem] && !relist_full;
        plan_addr_q <= plan_addr[req_q.mem];
        plan_bump_q <= plan_bump[req_q.mem];
        plan_larger_q <= plan_larger[req_q.mem];
        plan_lead_q <= plan_lead[req_q.mem];
        plan_high_q <= plan_high[req_q.mem];
        plan_whole_q <= plan_whole[req_q.mem];
        plan_lead_addr_q <= plan_lead_addr[req_q.mem];
        plan_list_q <= plan_list[req_q.mem];
      end
      // the list state of the rest's list is registered in between
      if (plan_valid_q) begin
        plan_valid_q  <= 1'b0;
        apply_valid_q <= 1'b1;
        // last word of the block being split, whose end tag the rest takes over
        plan_last_q   <= plan_high_q ? plan_addr_q - 1'b1 : plan_lead_addr_q + plan_whole_q - 1'b1;
      end
      if (apply_valid_q) begin
        apply_valid_q <= 1'b0;
        req_valid_q <= 1'b0;
        rsp_valid_q <= 1'b1;
        rsp_q.ok <= plan_ok_q;
        rsp_q.addr <= plan_ok_q ? plan_addr_q : '0;
      end
    end
  end

  assign alloc_rsp_valid_o = rsp_valid_q;
  assign alloc_rsp_o = rsp_q;

  // command: per-memory words freed and taken, the held memories and the allocation log
  assign free_ready_o = awake_q && free_ready;
  assign free_push = free_valid_i && free_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q  <= '0;
      freed_q <= '0;
      taken_q <= '0;
    end else begin
      if (cmd_start_i) begin
        freed_q <= '0;
        taken_q <= '0;
      end
      if (free_push) begin
        freed_q[free_i.mem] <= freed_q[free_i.mem] + CmdWordsWidth'(free_i.size);
      end
      if (apply_valid_q && plan_ok_q) begin
        taken_q[req_q.mem] <= taken_q[req_q.mem] + CmdWordsWidth'(req_q.size);
        hold_q[req_q.mem]  <= 1'b1;
      end
      // a commit during an undo is of a command that could allocate nothing, so the holds
      // still belong to the aborted command until its blocks are back
      if ((cmd_commit_i && !relist_active) || (relist_active && relist_empty)) begin
        hold_q <= '0;
      end
    end
  end

  // the record of each allocation, for an exact undo
  always_comb begin
    alloc_id_t m;
    m = req_q.mem;
    record = '0;
    record.mem = m;
    record.source = plan_larger_q ? SourceLarger : plan_bump_q ? SourceBump : SourceOwn;
    record.addr = plan_addr_q;
    record.size = req_q.size;
    record.lead = plan_lead_q;
    record.high = plan_high_q;
    record.whole = plan_whole_q;
    record.rest = rest;
  end

  pnj_alloc_relist #(
      .LogDepth(LogDepth)
  ) u_relist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .record_valid_i (apply_valid_q && plan_ok_q),
      .record_i       (record),
      .commit_i       (cmd_commit_i),
      .abort_i        (cmd_abort_i),
      .full_o         (relist_full),
      .active_o       (relist_active),
      .empty_o        (relist_empty),
      .mem_o          (relist_mem),
      .wait_i         (refill_busy[relist_mem] || !rel_idle),
      .query_list_o   (relist_query_list),
      .query_head_i   (relist_head_q),
      .query_next_i   (relist_next_q),
      .query_count_i  (relist_count_q),
      .unlink_valid_o (relist_unlink_valid),
      .unlink_list_o  (relist_unlink_list),
      .unlink_link_o  (relist_unlink_link),
      .unlink_size_o  (relist_unlink_size),
      .push_valid_o   (relist_push_valid),
      .push_list_o    (relist_push_list),
      .push_addr_o    (relist_push_addr),
      .push_size_o    (relist_push_size),
      .replace_valid_o(relist_replace_valid),
      .replace_addr_o (relist_replace_addr),
      .replace_size_o (relist_replace_size),
      .bottom_valid_o (relist_bottom_valid),
      .bottom_o       (relist_bottom),
      .top_raise_o    (relist_top_raise),
      .release_valid_o(relist_release_valid),
      .release_size_o (relist_release_size),
      .burst_valid_o  (relist_burst_valid),
      .burst_ready_i  (relist_burst_ready),
      .burst_count_o  (relist_burst_count),
      .burst_o        (relist_burst)
  );

  pnj_alloc_defer #(
      .Depth(DeferDepth)
  ) u_defer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (free_valid_i && awake_q),
      .push_ready_o (free_ready),
      .push_i       (free_i),
      .commit_i     (cmd_commit_i),
      .commit_mtag_i(commit_mtag_i),
      .abort_i      (cmd_abort_i),
      .retire_i     (mretire_i),
      .head_valid_o (defer_head_valid),
      .head_o       (defer_head),
      .pop_i        (defer_pop),
      .empty_o      (defer_empty)
  );

  // release start: deferred frees whose commit has retired, while their memory holds no
  // unwritten block and no refill, never during an undo and never beside an allocation
  always_comb begin
    rel_start = 1'b0;
    defer_pop = 1'b0;
    rel_start_mem = defer_head.mem;
    rel_start_addr = defer_head.addr;
    rel_start_size = defer_head.size;
    if (rel_idle && !plan_valid_q && !apply_valid_q && !capture && !relist_active && defer_head_valid &&
        !hold_q[defer_head.mem] && !refill_busy[defer_head.mem] &&
        !refill_grant[defer_head.mem]) begin
      rel_start = 1'b1;
      defer_pop = 1'b1;
    end
  end

  pnj_alloc_release u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (rel_start),
      .start_mem_i    (rel_start_mem),
      .start_addr_i   (rel_start_addr),
      .start_size_i   (rel_start_size),
      .idle_o         (rel_idle),
      .mem_o          (rel_mem),
      .bottom_i       (bottom[rel_mem]),
      .top_i          (top[rel_mem]),
      .start_top_i    (top[rel_start_mem]),
      .taint_i        (taint[rel_mem]),
      .query_list_o   (rel_query_list),
      .query_head_i   (rel_head_q),
      .query_next_i   (rel_next_q),
      .query_known_i  (rel_known_q),
      .query_count_i  (rel_count_q),
      .unlink_valid_o (rel_unlink_valid),
      .unlink_list_o  (rel_unlink_list),
      .unlink_kind_o  (rel_unlink_kind),
      .unlink_link_o  (rel_unlink_link),
      .unlink_size_o  (rel_unlink_size),
      .push_valid_o   (rel_push_valid),
      .push_list_o    (rel_push_list),
      .push_addr_o    (rel_push_addr),
      .push_size_o    (rel_push_size),
      .bottom_valid_o (rel_bottom_valid),
      .bottom_o       (rel_bottom),
      .top_raise_o    (rel_top_raise),
      .release_valid_o(rel_release_valid),
      .release_size_o (rel_release_size),
      .burst_valid_o  (rel_burst_valid),
      .burst_ready_i  (rel_burst_ready),
      .burst_count_o  (rel_burst_count),
      .burst_o        (rel_burst),
      .ret_valid_i    (ret_valid[rel_mem] && release_here[rel_mem]),
      .ret_ok_i       (ret_ok[rel_mem]),
      .ret_tag_i      (ret_tag[rel_mem])
  );

  // list state of the memory each engine works in, registered; an engine waits a cycle
  // after choosing a list before it uses the state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_head_q <= '0;
      alloc_next_q <= '0;
      alloc_count_q <= '0;
      rel_head_q <= '0;
      rel_next_q <= '0;
      rel_known_q <= 1'b0;
      rel_count_q <= '0;
      relist_head_q <= '0;
      relist_next_q <= '0;
      relist_count_q <= '0;
    end else begin
      alloc_head_q <= query_head[req_q.mem];
      alloc_next_q <= query_next[req_q.mem];
      alloc_count_q <= query_count[req_q.mem];
      rel_head_q <= query_head[rel_mem];
      rel_next_q <= query_next[rel_mem];
      rel_known_q <= query_known[rel_mem];
      rel_count_q <= query_count[rel_mem];
      relist_head_q <= query_head[relist_mem];
      relist_next_q <= query_next[relist_mem];
      relist_count_q <= query_count[relist_mem];
    end
  end

  // one class per memory
  for (genvar a = 0; a < NumAlloc; a++) begin : gen_class
    assign relist_here[a] = relist_active && !relist_empty && rel_idle && (relist_mem == alloc_id_t'(a));
    assign refill_block[a] = release_here[a] || relist_here[a] ||
                             (req_valid_q && (req_q.mem == alloc_id_t'(a)) &&
                              (capture || plan_valid_q || apply_valid_q));

    // list changes come from an undo, an allocation or a release, never two at once
    list_t       query_list;
    logic        unlink_valid;
    list_t       unlink_list;
    logic  [1:0] unlink_kind;
    ptr_t        unlink_link;
    ptr_t        unlink_size;
    logic        push_valid;
    list_t       push_list;
    ptr_t        push_addr;
    ptr_t        push_size;
    logic        replace_valid;
    ptr_t        replace_addr;
    ptr_t        replace_size;

    assign alloc_here[a] = apply_valid_q && plan_ok_q && (req_q.mem == alloc_id_t'(a));

    always_comb begin
      query_list = rel_query_list;
      unlink_valid = rel_unlink_valid && release_here[a];
      unlink_list = rel_unlink_list;
      unlink_kind = rel_unlink_kind;
      unlink_link = rel_unlink_link;
      unlink_size = rel_unlink_size;
      push_valid = rel_push_valid && release_here[a];
      push_list = rel_push_list;
      push_addr = rel_push_addr;
      push_size = rel_push_size;
      replace_valid = 1'b0;
      replace_addr = relist_replace_addr;
      replace_size = relist_replace_size;
      if (relist_here[a]) begin
        query_list = relist_query_list;
        unlink_valid = relist_unlink_valid;
        unlink_list = relist_unlink_list;
        unlink_kind = UnlinkHeadKind;
        unlink_link = relist_unlink_link;
        unlink_size = relist_unlink_size;
        push_valid = relist_push_valid;
        push_list = relist_push_list;
        push_addr = relist_push_addr;
        push_size = relist_push_size;
        replace_valid = relist_replace_valid;
      end else if ((plan_valid_q || apply_valid_q) && (req_q.mem == alloc_id_t'(a))) begin
        query_list = alloc_query_list;
        unlink_valid = alloc_here[a] && alloc_unlink;
        unlink_list = plan_list_q;
        unlink_kind = UnlinkPopKind;
        unlink_size = plan_larger_q ? plan_whole_q : ptr_t'(req_q.size);
        push_valid = alloc_here[a] && (rest == RestPush);
        push_list = rest_list;
        push_addr = rest_start;
        push_size = ptr_t'(rest_words);
        replace_valid = alloc_here[a] && (rest == RestReplace);
        replace_addr = rest_start;
        replace_size = rest_size;
      end
    end

    pnj_alloc_class #(
        .Depth  (alloc_depth(a, Reduced)),
        .Banked (mem_banked(a)),
        .Reserve(mem_reserve(a))
    ) u_class (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .plan_size_i(req_q.size),
        .plan_priv_i(privileged),
        .plan_stale_i(plan_stale),
        .plan_fresh_o(plan_fresh[a]),
        .plan_wait_o(plan_wait[a]),
        .plan_ok_o(plan_ok[a]),
        .plan_addr_o(plan_addr[a]),
        .plan_lead_o(plan_lead[a]),
        .plan_high_o(plan_high[a]),
        .plan_lead_addr_o(plan_lead_addr[a]),
        .plan_bump_o(plan_bump[a]),
        .plan_larger_o(plan_larger[a]),
        .plan_whole_o(plan_whole[a]),
        .plan_list_o(plan_list[a]),
        .alloc_apply_i(alloc_apply[a]),
        .apply_bump_i(plan_bump_q),
        .query_list_i(query_list),
        .query_head_o(query_head[a]),
        .query_next_o(query_next[a]),
        .query_known_o(query_known[a]),
        .query_count_o(query_count[a]),
        .bottom_o(bottom[a]),
        .top_o(top[a]),
        .taint_o(taint[a]),
        .unlink_valid_i(unlink_valid),
        .unlink_list_i(unlink_list),
        .unlink_kind_i(unlink_kind),
        .unlink_link_i(unlink_link),
        .unlink_size_i(unlink_size),
        .push_valid_i(push_valid),
        .push_list_i(push_list),
        .push_addr_i(push_addr),
        .push_size_i(push_size),
        .replace_valid_i(replace_valid),
        .replace_addr_i(replace_addr),
        .replace_size_i(replace_size),
        .bottom_valid_i      (rel_bottom_valid && release_here[a] ||
                              relist_bottom_valid && relist_here[a]),
        .bottom_i(relist_here[a] ? relist_bottom : rel_bottom),
        .top_raise_i(rel_top_raise && release_here[a] || relist_top_raise && relist_here[a]),
        .release_valid_i     (rel_release_valid && release_here[a] ||
                              relist_release_valid && relist_here[a]),
        .release_size_i(relist_here[a] ? relist_release_size : rel_release_size),
        .block_i(refill_block[a]),
        .refill_req_o(refill_req[a]),
        .refill_addr_o(refill_addr[a]),
        .refill_pair_o(refill_pair[a]),
        .refill_grant_i(refill_grant[a]),
        .refill_busy_o(refill_busy[a]),
        .ret_valid_i(class_ret_valid[a]),
        .ret_bad_i(!ret_ok[a]),
        .ret_tag_i(ret_tag[a]),
        .lost_valid_o(lost_valid[a]),
        .lost_words_o(lost_words[a]),
        .lost_ack_i(lost_ack[a]),
        .occupancy_o(occupancy_o[a])
    );
  end

  // slot issue: one burst at a time, from the allocation, the release engine or a refill
  // while the trie updater can carry reads, a one-read refill waits for a carrier unless an
  // allocation in its memory needs it
  for (genvar a = 0; a < NumAlloc; a++) begin : gen_ride
    assign refill_alone[a] = !ride_i || refill_pair[a] || (req_valid_q && (req_q.mem == alloc_id_t'(a)));
    assign rideable[a] = refill_req[a] && !refill_alone[a];
  end

  always_comb begin
    refill_found = 1'b0;
    refill_pick  = '0;
    for (int a = NumAlloc - 1; a >= 0; a--) begin
      if (refill_req[a] && refill_alone[a]) begin
        refill_found = 1'b1;
        refill_pick  = alloc_id_t'(a);
      end
    end
  end

  // two candidates in different memories, so that a carrier write always misses one of them;
  // the next pair is formed for each possible take, which comes late in the cycle
  function automatic logic [NumAlloc-1:0] one_hot(input alloc_id_t alloc);
    logic [NumAlloc-1:0] bits;
    bits = '0;
    bits[alloc] = 1'b1;
    return bits;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      logic [NumAlloc-1:0] left;
      left = rideable;
      if (k != 0) left = left & ~one_hot(rider_mem_q[k-1]);
      rider_found[k] = '0;
      rider_pick[k]  = '0;
      for (int unsigned i = 0; i < 2; i++) begin
        for (int a = NumAlloc - 1; a >= 0; a--) begin
          if (left[a]) begin
            rider_found[k][i] = 1'b1;
            rider_pick[k][i]  = alloc_id_t'(a);
          end
        end
        if (rider_found[k][i]) left[rider_pick[k][i]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rider_valid_q <= '0;
      rider_mem_q   <= '0;
    end else if (rider_take_i[0]) begin
      rider_valid_q <= rider_found[1];
      rider_mem_q   <= rider_pick[1];
    end else if (rider_take_i[1]) begin
      rider_valid_q <= rider_found[2];
      rider_mem_q   <= rider_pick[2];
    end else begin
      rider_valid_q <= rider_found[0];
      rider_mem_q   <= rider_pick[0];
    end
  end

  // a candidate is offered only while its memory still wants the same read
  for (genvar i = 0; i < 2; i++) begin : gen_rider
    assign rider_valid_o[i] = rider_valid_q[i] && rideable[rider_mem_q[i]];
    assign rider_mem_o[i]   = mem_id(32'(rider_mem_q[i]));
    assign rider_addr_o[i]  = refill_addr[rider_mem_q[i]];
  end

  always_comb begin
    rider_grant = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (rider_take_i[i]) rider_grant[rider_mem_q[i]] = 1'b1;
    end
  end

  assign relist_burst_ready = issue_empty && !buffer_reserved;
  assign rel_burst_ready = issue_empty && !buffer_reserved && !relist_burst_valid;
  assign refill_load = refill_found && issue_empty && !buffer_reserved && !relist_burst_valid &&
                       !rel_burst_valid;

  always_comb begin
    refill_grant = rider_grant;
    refill_grant[refill_pick] = refill_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      issue_count_q <= '0;
      issue_index_q <= '0;
      issue_mem_q <= '0;
    end else begin
      if (req_valid_o && req_ready_i) begin
        issue_index_q <= issue_index_q + 1'b1;
      end
      if (apply_valid_q && plan_ok_q) begin
        issue_q <= plan_burst;
        issue_count_q <= plan_burst_count;
        issue_index_q <= '0;
        issue_mem_q <= req_q.mem;
      end else if (relist_burst_valid && relist_burst_ready) begin
        for (int unsigned i = 0; i < BurstSlots; i++) begin
          issue_q[i] <= alloc_slot_t'(relist_burst[i]);
        end
        issue_count_q <= relist_burst_count;
        issue_index_q <= '0;
        issue_mem_q   <= relist_mem;
      end else if (rel_burst_valid && rel_burst_ready) begin
        for (int unsigned i = 0; i < BurstSlots; i++) begin
          issue_q[i] <= alloc_slot_t'(rel_burst[i]);
        end
        issue_count_q <= rel_burst_count;
        issue_index_q <= '0;
        issue_mem_q   <= rel_mem;
      end else if (refill_load) begin
        issue_q <= '0;
        issue_q[0] <= tag_read(refill_addr[refill_pick]);
        issue_q[1] <= tag_read(refill_addr[refill_pick] + 1'b1);
        issue_count_q <= refill_pair[refill_pick] ? 3'd2 : 3'd1;
        issue_index_q <= '0;
        issue_mem_q <= refill_pick;
      end
    end
  end

  assign issue_head  = issue_q[issue_index_q];
  assign req_valid_o = !issue_empty;
  assign req_key_o   = '0;

  always_comb begin
    mem_id_t id;
    id = mem_id(32'(issue_mem_q));
    req_op_o = '0;
    req_op_o.wr_src = WsrcFifo;
    req_op_o.rd_mem = MemNone;
    req_op_o.wr_mem = MemNone;
    if (issue_head.rd) begin
      req_op_o.rd_en   = 1'b1;
      req_op_o.rd_mem  = id;
      req_op_o.rd_addr = issue_head.addr;
    end else begin
      req_op_o.wr_en   = 1'b1;
      req_op_o.wr_mem  = id;
      req_op_o.wr_addr = issue_head.addr;
    end
  end

  // write data: the tag, with the free mark just above the memory's own word
  always_comb begin
    req_wdata_o = '0;
    req_wdata_o[FreeTagWidth-1:0] = {issue_head.size, issue_head.value};
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      if (issue_mem_q == alloc_id_t'(a)) begin
        req_wdata_o[mem_width(a)] = 1'b1;
      end
    end
  end

  // lost words, one report at a time
  logic             lost_found;
  alloc_id_t        lost_pick;
  logic             lost_valid_q;
  logic      [15:0] lost_words_q;

  always_comb begin
    lost_found = 1'b0;
    lost_pick  = '0;
    for (int a = NumAlloc - 1; a >= 0; a--) begin
      if (lost_valid[a]) begin
        lost_found = 1'b1;
        lost_pick  = alloc_id_t'(a);
      end
    end
    lost_ack = '0;
    lost_ack[lost_pick] = lost_found;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_valid_q <= 1'b0;
      lost_words_q <= '0;
    end else begin
      lost_valid_q <= lost_found;
      lost_words_q <= (lost_words[lost_pick] > ptr_t'(16'hffff)) ? 16'hffff
                                                                 : lost_words[lost_pick][15:0];
    end
  end

  assign lost_valid_o = lost_valid_q;
  assign lost_words_o = lost_words_q;

  // busy is registered; it rises the cycle after a request, a free or an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy || cmd_abort_i || (alloc_valid_i && alloc_ready_o) || free_push;
    end
  end

  assign busy_o = busy_q;

  assign busy = req_valid_q || !rel_idle || relist_active || !defer_empty || !issue_empty ||
                  (refill_busy != '0) || (refill_req != '0) || (lost_valid != '0);

  // handshakes and invariants
  `PNJ_ASSERT(alloc_stable_a, alloc_valid_i && !alloc_ready_o |=> $stable(alloc_i))
  `PNJ_ASSERT(slot_stable_a, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_op_o))
  `PNJ_ASSERT(own_mtag_a, req_valid_o && req_ready_i |-> (mtag_requester(issued_mtag_i) == RequesterWidth'(ReqAlloc)))
  `PNJ_ASSERT(alloc_mem_a, alloc_valid_i |-> (32'(alloc_i.mem) < NumAlloc))
  `PNJ_ASSERT(alloc_size_a,
              alloc_valid_i |-> (alloc_i.size != '0) && (alloc_i.size <= size_t'(MaxBlock)))
  `PNJ_ASSERT(free_mem_a, free_valid_i |-> (32'(free_i.mem) < NumAlloc))
  `PNJ_ASSERT(commands_apart_a, !(cmd_commit_i && cmd_abort_i))
  `PNJ_ASSERT(no_allocation_in_relist_a, relist_active |-> !plan_valid_q && !apply_valid_q)
  `PNJ_ASSERT(abort_when_answered_a, cmd_abort_i |-> !req_valid_q)
  `PNJ_ASSERT(burst_once_a, !(apply_valid_q && plan_ok_q && rel_burst_valid && rel_burst_ready))
  `PNJ_ASSERT(rider_offered_a, rider_take_i[0] |-> rider_valid_o[0])
  `PNJ_ASSERT(rider_offered_1_a, rider_take_i[1] |-> rider_valid_o[1])
  `PNJ_ASSERT(rider_apart_a, !(refill_load && rider_grant[refill_pick]))

endmodule
