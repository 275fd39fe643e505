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
  localparam int unsigned RecordWidth = AllocIdWidth + 2 + 2 * PtrWidth + SizeWidth + 4;

  `include "pnj_alloc_tags.svh"

  // memory properties, in allocator order
  function automatic bit mem_banked(input int unsigned alloc);
    return (alloc >= AllocWideBase) && (alloc <= AllocResult);
  endfunction

  // reserves: the result RAM keeps a 64-result array (32 words) and a lead word for deletes.
  // the node RAMs and the root pool keep none, since a delete that finds no room there runs in
  // place, and the member RAM none, since an ecmp write may always fail for room
  function automatic int unsigned mem_reserve(input int unsigned alloc);
    return (alloc == AllocResult) ? MaxBlock / 2 : 0;
  endfunction

  function automatic int unsigned mem_reserve_extra(input int unsigned alloc);
    return (alloc == AllocResult) ? 1 : 0;
  endfunction

  // in the result RAM the gap alone holds the reserve
  function automatic bit mem_gap_only(input int unsigned alloc);
    return alloc == AllocResult;
  endfunction

  function automatic int unsigned mem_source(input int unsigned alloc);
    if (alloc == AllocRoot) return RetRoot;
    if (alloc < AllocCompactBase) return RetStageBase + alloc - AllocWideBase;
    if (alloc < AllocResult) return RetStageBase + alloc - AllocCompactBase;
    if (alloc == AllocResult) return RetResult;
    return RetNexthop;
  endfunction

  typedef logic [ListWidth-1:0] list_t;

  // per-memory class state
  logic       [   NumAlloc-1:0]                   plan_wait;
  logic       [   NumAlloc-1:0]                   plan_ok;
  ptr_t       [   NumAlloc-1:0]                   plan_addr;
  logic       [   NumAlloc-1:0]                   plan_lead;
  logic       [   NumAlloc-1:0]                   plan_high;
  ptr_t       [   NumAlloc-1:0]                   plan_lead_addr;
  list_t      [   NumAlloc-1:0]                   plan_list;
  logic       [   NumAlloc-1:0]                   plan_bump;
  logic       [   NumAlloc-1:0]                   plan_drawn;
  logic       [   NumAlloc-1:0]                   plan_larger;
  ptr_t       [   NumAlloc-1:0]                   plan_whole;
  logic       [   NumAlloc-1:0]                   plan_fresh;
  logic       [   NumAlloc-1:0]                   alloc_apply;
  ptr_t       [   NumAlloc-1:0]                   query_head;
  ptr_t       [   NumAlloc-1:0]                   query_next;
  logic       [   NumAlloc-1:0]                   query_known;
  ptr_t       [   NumAlloc-1:0]                   query_count;
  ptr_t       [   NumAlloc-1:0]                   bottom;
  ptr_t       [   NumAlloc-1:0]                   top;
  logic       [   NumAlloc-1:0][    NumLists-1:0] taint;
  logic       [   NumAlloc-1:0]                   refill_block;
  logic       [   NumAlloc-1:0]                   refill_req;
  ptr_t       [   NumAlloc-1:0]                   refill_addr;
  logic       [   NumAlloc-1:0]                   refill_grant;
  logic       [   NumAlloc-1:0]                   refill_busy;
  logic       [   NumAlloc-1:0]                   ret_valid;
  logic       [   NumAlloc-1:0]                   ret_ok;
  logic       [   NumAlloc-1:0][FreeTagWidth-1:0] ret_tag;
  logic       [   NumAlloc-1:0]                   class_ret_valid;
  logic       [   NumAlloc-1:0]                   lost_valid;
  ptr_t       [   NumAlloc-1:0]                   lost_words;
  logic       [   NumAlloc-1:0]                   lost_ack;
  logic       [   NumAlloc-1:0]                   release_here;

  // allocation
  logic                                           waiting;
  alloc_req_t                                     waiting_req;
  logic                                           privileged;
  logic                                           buffer_reserved;
  logic                                           plan_stale;
  logic                                           release_pending;
  logic                                           apply_bump;
  logic                                           served;
  logic       [            2:0]                   served_burst_count;
  logic       [ BurstSlots-1:0][   SlotWidth-1:0] served_burst;
  logic       [RecordWidth-1:0]                   record;
  logic       [   NumAlloc-1:0]                   hold;
  logic                                           serve_active;
  list_t                                          serve_query_list;
  logic                                           serve_unlink_valid;
  list_t                                          serve_unlink_list;
  ptr_t                                           serve_unlink_size;
  logic                                           serve_push_valid;
  list_t                                          serve_push_list;
  ptr_t                                           serve_push_addr;
  ptr_t                                           serve_push_size;
  logic                                           serve_replace_valid;
  ptr_t                                           serve_replace_addr;
  ptr_t                                           serve_replace_size;
  ptr_t                                           rel_head_q;
  ptr_t                                           rel_next_q;
  logic                                           rel_known_q;
  ptr_t                                           rel_count_q;
  ptr_t                                           relist_head_q;
  ptr_t                                           relist_next_q;
  ptr_t                                           relist_count_q;
  logic                                           awake;
  logic                                           free_ready;
  logic                                           free_push;
  logic                                           busy;
  logic                                           busy_q;
  logic                                           issue_empty;

  // undo of an aborted command
  logic                                           relist_full;
  logic                                           relist_active;
  logic                                           relist_empty;
  logic       [   NumAlloc-1:0]                   relist_here;
  alloc_id_t                                      relist_mem;
  logic                                           relist_release_valid;
  size_t                                          relist_release_size;
  logic                                           relist_unlink_valid;
  list_t                                          relist_unlink_list;
  ptr_t                                           relist_unlink_link;
  ptr_t                                           relist_unlink_size;
  logic                                           relist_push_valid;
  list_t                                          relist_push_list;
  ptr_t                                           relist_push_addr;
  ptr_t                                           relist_push_size;
  logic                                           relist_replace_valid;
  ptr_t                                           relist_replace_addr;
  ptr_t                                           relist_replace_size;
  logic                                           relist_bottom_valid;
  ptr_t                                           relist_bottom;
  logic                                           relist_top_raise;
  list_t                                          relist_query_list;
  logic                                           relist_burst_valid;
  logic                                           relist_burst_ready;
  logic       [            2:0]                   relist_burst_count;
  logic       [ BurstSlots-1:0][   SlotWidth-1:0] relist_burst;

  // deferred frees and the release engine
  logic                                           defer_head_valid;
  free_req_t                                      defer_head;
  logic                                           defer_pop;
  logic                                           defer_empty;
  logic                                           rel_start;
  alloc_id_t                                      rel_start_mem;
  ptr_t                                           rel_start_addr;
  size_t                                          rel_start_size;
  logic                                           rel_idle;
  alloc_id_t                                      rel_mem;
  list_t                                          rel_query_list;
  logic                                           rel_unlink_valid;
  list_t                                          rel_unlink_list;
  logic       [            1:0]                   rel_unlink_kind;
  ptr_t                                           rel_unlink_link;
  ptr_t                                           rel_unlink_size;
  logic                                           rel_push_valid;
  list_t                                          rel_push_list;
  ptr_t                                           rel_push_addr;
  ptr_t                                           rel_push_size;
  logic                                           rel_grow_valid;
  ptr_t                                           rel_grow_addr;
  ptr_t                                           rel_grow_size;
  ptr_t                                           rel_grow_added;
  logic                                           rel_bottom_valid;
  ptr_t                                           rel_bottom;
  logic                                           rel_top_raise;
  logic                                           rel_release_valid;
  size_t                                          rel_release_size;
  logic                                           rel_burst_valid;
  logic                                           rel_burst_ready;
  logic       [            2:0]                   rel_burst_count;
  logic       [ BurstSlots-1:0][   SlotWidth-1:0] rel_burst;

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

  // the serve unit alone reads whether a request comes from a route delete
  logic unused_request;
  assign unused_request = waiting_req.route_delete;

  assign free_ready_o = awake && free_ready;
  assign free_push = free_valid_i && free_ready_o;
  assign plan_stale = (alloc_valid_i && alloc_ready_o) || free_push || cmd_start_i;
  // a request that finds no room waits while released frees may still return some
  assign release_pending = !rel_idle || (defer_head_valid && !hold[defer_head.mem]);

  pnj_alloc_serve u_serve (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .awake_o          (awake),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_ready_o    (alloc_ready_o),
      .alloc_i          (alloc_i),
      .alloc_rsp_valid_o(alloc_rsp_valid_o),
      .alloc_rsp_o      (alloc_rsp_o),
      .cmd_commit_i     (cmd_commit_i),
      .hold_o           (hold),
      .waiting_o        (waiting),
      .waiting_req_o    (waiting_req),
      .privileged_o     (privileged),
      .plan_fresh_i     (plan_fresh),
      .plan_wait_i      (plan_wait),
      .plan_ok_i        (plan_ok),
      .plan_addr_i      (plan_addr),
      .plan_lead_i      (plan_lead),
      .plan_high_i      (plan_high),
      .plan_lead_addr_i (plan_lead_addr),
      .plan_list_i      (plan_list),
      .plan_bump_i      (plan_bump),
      .plan_drawn_i     (plan_drawn),
      .plan_larger_i    (plan_larger),
      .plan_whole_i     (plan_whole),
      .refill_busy_i    (refill_busy),
      .release_here_i   (release_here),
      .release_pending_i(release_pending),
      .issue_empty_i    (issue_empty),
      .relist_active_i  (relist_active),
      .relist_empty_i   (relist_empty),
      .relist_full_i    (relist_full),
      .reserved_o       (buffer_reserved),
      .apply_o          (alloc_apply),
      .apply_bump_o     (apply_bump),
      .active_o         (serve_active),
      .query_list_o     (serve_query_list),
      .query_head_i     (query_head),
      .query_count_i    (query_count),
      .unlink_valid_o   (serve_unlink_valid),
      .unlink_list_o    (serve_unlink_list),
      .unlink_size_o    (serve_unlink_size),
      .push_valid_o     (serve_push_valid),
      .push_list_o      (serve_push_list),
      .push_addr_o      (serve_push_addr),
      .push_size_o      (serve_push_size),
      .replace_valid_o  (serve_replace_valid),
      .replace_addr_o   (serve_replace_addr),
      .replace_size_o   (serve_replace_size),
      .served_o         (served),
      .burst_count_o    (served_burst_count),
      .burst_o          (served_burst),
      .record_o         (record)
  );

  pnj_alloc_relist #(
      .LogDepth(LogDepth)
  ) u_relist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .record_valid_i (served),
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
      .push_valid_i (free_valid_i && awake),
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
    if (rel_idle && !buffer_reserved && !relist_active && defer_head_valid &&
        !hold[defer_head.mem] && !refill_busy[defer_head.mem] &&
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
      .grow_valid_o   (rel_grow_valid),
      .grow_addr_o    (rel_grow_addr),
      .grow_size_o    (rel_grow_size),
      .grow_added_o   (rel_grow_added),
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
      rel_head_q <= '0;
      rel_next_q <= '0;
      rel_known_q <= 1'b0;
      rel_count_q <= '0;
      relist_head_q <= '0;
      relist_next_q <= '0;
      relist_count_q <= '0;
    end else begin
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
  localparam logic [1:0] UnlinkHeadKind = 2'd0;
  localparam logic [1:0] UnlinkPopKind = 2'd3;

  for (genvar a = 0; a < NumAlloc; a++) begin : gen_class
    assign relist_here[a] = relist_active && !relist_empty && rel_idle && (relist_mem == alloc_id_t'(a));
    assign refill_block[a] = release_here[a] || relist_here[a] ||
                             (waiting && (waiting_req.mem == alloc_id_t'(a)) && buffer_reserved);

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
    logic        grow_valid;
    ptr_t        grow_addr;
    ptr_t        grow_size;

    assign grow_valid = rel_grow_valid && release_here[a];
    assign grow_addr  = rel_grow_addr;
    assign grow_size  = rel_grow_size;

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
      end else if (serve_active && (waiting_req.mem == alloc_id_t'(a))) begin
        query_list = serve_query_list;
        unlink_valid = serve_unlink_valid;
        unlink_list = serve_unlink_list;
        unlink_kind = UnlinkPopKind;
        unlink_size = serve_unlink_size;
        push_valid = serve_push_valid;
        push_list = serve_push_list;
        push_addr = serve_push_addr;
        push_size = serve_push_size;
        replace_valid = serve_replace_valid;
        replace_addr = serve_replace_addr;
        replace_size = serve_replace_size;
      end
    end

    pnj_alloc_class #(
        .Depth       (alloc_depth(a, Reduced)),
        .Banked      (mem_banked(a)),
        .Reserve     (mem_reserve(a)),
        .ReserveExtra(mem_reserve_extra(a)),
        .GapOnly     (mem_gap_only(a))
    ) u_class (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .plan_size_i(waiting_req.size),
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
        .plan_drawn_o(plan_drawn[a]),
        .plan_larger_o(plan_larger[a]),
        .plan_whole_o(plan_whole[a]),
        .plan_list_o(plan_list[a]),
        .alloc_apply_i(alloc_apply[a]),
        .apply_bump_i(apply_bump),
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
        .grow_valid_i(grow_valid),
        .grow_addr_i(grow_addr),
        .grow_size_i(grow_size),
        .grow_added_i(rel_grow_added),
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

  // slot issue
  pnj_alloc_issue u_issue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_burst_valid_i (served),
      .alloc_burst_count_i (served_burst_count),
      .alloc_burst_i       (served_burst),
      .alloc_mem_i         (waiting_req.mem),
      .alloc_reserved_i    (buffer_reserved),
      .relist_burst_valid_i(relist_burst_valid),
      .relist_burst_ready_o(relist_burst_ready),
      .relist_burst_count_i(relist_burst_count),
      .relist_burst_i      (relist_burst),
      .relist_mem_i        (relist_mem),
      .rel_burst_valid_i   (rel_burst_valid),
      .rel_burst_ready_o   (rel_burst_ready),
      .rel_burst_count_i   (rel_burst_count),
      .rel_burst_i         (rel_burst),
      .rel_mem_i           (rel_mem),
      .empty_o             (issue_empty),
      .refill_req_i        (refill_req),
      .refill_busy_i       (refill_busy),
      .plan_wait_i         (plan_wait),
      .refill_addr_i       (refill_addr),
      .refill_grant_o      (refill_grant),
      .waiting_i           (waiting),
      .waiting_mem_i       (waiting_req.mem),
      .ride_i              (ride_i),
      .rider_valid_o       (rider_valid_o),
      .rider_mem_o         (rider_mem_o),
      .rider_addr_o        (rider_addr_o),
      .rider_take_i        (rider_take_i),
      .req_valid_o         (req_valid_o),
      .req_ready_i         (req_ready_i),
      .req_op_o            (req_op_o),
      .req_key_o           (req_key_o),
      .req_wdata_o         (req_wdata_o),
      .issued_mtag_i       (issued_mtag_i)
  );

  // lost words
  pnj_alloc_lost u_lost (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lost_valid_i(lost_valid),
      .lost_words_i(lost_words),
      .lost_ack_o  (lost_ack),
      .lost_valid_o(lost_valid_o),
      .lost_words_o(lost_words_o)
  );

  // busy is registered; it rises the cycle after a request, a free or an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy || cmd_abort_i || (alloc_valid_i && alloc_ready_o) || free_push;
    end
  end

  assign busy_o = busy_q;

  assign busy = waiting || !rel_idle || relist_active || !defer_empty || !issue_empty ||
                  (refill_busy != '0) || (refill_req != '0) || (lost_valid != '0);

  // handshakes and invariants
  `PNJ_ASSERT(alloc_stable_a, alloc_valid_i && !alloc_ready_o |=> $stable(alloc_i))
  `PNJ_ASSERT(alloc_mem_a, alloc_valid_i |-> (32'(alloc_i.mem) < NumAlloc))
  `PNJ_ASSERT(alloc_size_a,
              alloc_valid_i |-> (alloc_i.size != '0) && (alloc_i.size <= size_t'(MaxBlock)))
  `PNJ_ASSERT(free_mem_a, free_valid_i |-> (32'(free_i.mem) < NumAlloc))
  `PNJ_ASSERT(commands_apart_a, !(cmd_commit_i && cmd_abort_i))
  `PNJ_ASSERT(abort_when_answered_a, cmd_abort_i |-> !waiting)

endmodule
