`include "pnj_assert.svh"

module pnj_alloc_serve
  import pnj_pkg::*;
#(
    localparam int unsigned NumLists = MaxBlock + 1,
    localparam int unsigned ListWidth = $clog2(NumLists),
    localparam int unsigned SlotWidth = 1 + 2 * PtrWidth + SizeWidth,
    localparam int unsigned BurstSlots = 6,
    localparam int unsigned RecordWidth = AllocIdWidth + 2 + 2 * PtrWidth + SizeWidth + 4
) (
    input logic clk_i,
    input logic rst_ni,

    output logic                      awake_o,
    input  logic                      alloc_valid_i,
    output logic                      alloc_ready_o,
    input  alloc_req_t                alloc_i,
    output logic                      alloc_rsp_valid_o,
    output alloc_rsp_t                alloc_rsp_o,
    input  logic                      cmd_commit_i,
    output logic       [NumAlloc-1:0] hold_o,

    // the waiting request and the plans of every memory for it
    output logic                                     waiting_o,
    output alloc_req_t                               waiting_req_o,
    output logic                                     privileged_o,
    input  logic       [NumAlloc-1:0]                plan_fresh_i,
    input  logic       [NumAlloc-1:0]                plan_wait_i,
    input  logic       [NumAlloc-1:0]                plan_ok_i,
    input  ptr_t       [NumAlloc-1:0]                plan_addr_i,
    input  logic       [NumAlloc-1:0]                plan_lead_i,
    input  logic       [NumAlloc-1:0]                plan_high_i,
    input  ptr_t       [NumAlloc-1:0]                plan_lead_addr_i,
    input  logic       [NumAlloc-1:0][ListWidth-1:0] plan_list_i,
    input  logic       [NumAlloc-1:0]                plan_bump_i,
    input  logic       [NumAlloc-1:0]                plan_drawn_i,
    input  logic       [NumAlloc-1:0]                plan_larger_i,
    input  ptr_t       [NumAlloc-1:0]                plan_whole_i,
    input  logic       [NumAlloc-1:0]                refill_busy_i,
    input  logic       [NumAlloc-1:0]                release_here_i,
    input  logic                                     release_pending_i,
    input  logic                                     issue_empty_i,
    input  logic                                     relist_active_i,
    input  logic                                     relist_empty_i,
    input  logic                                     relist_full_i,
    output logic                                     reserved_o,
    output logic       [NumAlloc-1:0]                apply_o,
    output logic                                     apply_bump_o,

    // state and changes of the memory allocated from
    output logic                 active_o,
    output logic [ListWidth-1:0] query_list_o,
    input  ptr_t [ NumAlloc-1:0] query_head_i,
    input  ptr_t [ NumAlloc-1:0] query_count_i,
    output logic                 unlink_valid_o,
    output logic [ListWidth-1:0] unlink_list_o,
    output ptr_t                 unlink_size_o,
    output logic                 push_valid_o,
    output logic [ListWidth-1:0] push_list_o,
    output ptr_t                 push_addr_o,
    output ptr_t                 push_size_o,
    output logic                 replace_valid_o,
    output ptr_t                 replace_addr_o,
    output ptr_t                 replace_size_o,

    // the tag writes and the undo record of an allocation served
    output logic                                  served_o,
    output logic [            2:0]                burst_count_o,
    output logic [ BurstSlots-1:0][SlotWidth-1:0] burst_o,
    output logic [RecordWidth-1:0]                record_o
);

  `include "pnj_alloc_tags.svh"

  localparam int unsigned LargeList = MaxBlock;

  typedef logic [ListWidth-1:0] list_t;

  logic                              awake_q;
  logic                              req_valid_q;
  alloc_req_t                        req_q;
  logic                              plan_valid_q;
  logic                              plan_ok_q;
  ptr_t                              plan_addr_q;
  logic                              plan_bump_q;
  logic                              plan_drawn_q;
  logic                              plan_larger_q;
  logic                              plan_lead_q;
  logic                              plan_high_q;
  ptr_t                              plan_whole_q;
  ptr_t                              plan_lead_addr_q;
  list_t                             plan_list_q;
  ptr_t                              plan_last_q;
  logic          [              1:0] rest;
  ptr_t                              rest_size;
  logic          [    SizeWidth-1:0] rest_words;
  ptr_t                              rest_start;
  list_t                             rest_list;
  alloc_record_t                     record;
  logic                              capture;
  logic                              planning;
  logic                              can_plan;
  logic                              privileged;
  logic                              apply_valid_q;
  ptr_t                              head_q;
  ptr_t                              count_q;
  alloc_burst_t                      plan_burst;
  logic          [              2:0] plan_burst_count;
  logic                              rsp_valid_q;
  alloc_rsp_t                        rsp_q;
  logic          [     NumAlloc-1:0] hold_q;

  // the request ports open the cycle after reset ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign awake_o = awake_q;

  // only a route delete may take the result RAM's reserve, and no other memory keeps one
  assign privileged = (req_q.mem == alloc_id_t'(AllocResult)) && req_q.route_delete;

  // the plan of a waiting request is registered every cycle, and is taken when its memory did
  // not change while it was formed, is quiet now and every earlier allocator slot has gone out
  assign planning = req_valid_q && !plan_valid_q && !apply_valid_q;
  assign can_plan = planning && plan_fresh_i[req_q.mem] && !plan_wait_i[req_q.mem] &&
                    !refill_busy_i[req_q.mem] && !release_here_i[req_q.mem] && issue_empty_i &&
                    !relist_active_i;
  assign capture = can_plan && (plan_ok_i[req_q.mem] || !release_pending_i);
  assign alloc_ready_o = awake_q && !req_valid_q;

  assign waiting_o = req_valid_q;
  assign waiting_req_o = req_q;
  assign privileged_o = privileged;
  assign reserved_o = capture || plan_valid_q || apply_valid_q;
  assign active_o = plan_valid_q || apply_valid_q;
  assign served_o = apply_valid_q && plan_ok_q;
  assign apply_bump_o = plan_bump_q;

  always_comb begin
    apply_o = '0;
    apply_o[req_q.mem] = apply_valid_q && plan_ok_q;
  end

  // what becomes of the rest of a split block, and its tag writes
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

  assign query_list_o = (rest == RestReplace) ? list_t'(LargeList) : rest_list;
  assign unlink_valid_o = served_o && !plan_bump_q && (rest != RestReplace);
  assign unlink_list_o = plan_list_q;
  assign unlink_size_o = plan_larger_q ? plan_whole_q : ptr_t'(req_q.size);
  assign push_valid_o = served_o && (rest == RestPush);
  assign push_list_o = rest_list;
  assign push_addr_o = rest_start;
  assign push_size_o = ptr_t'(rest_words);
  assign replace_valid_o = served_o && (rest == RestReplace);
  assign replace_addr_o = rest_start;
  assign replace_size_o = rest_size;

  always_comb begin
    alloc_burst_t rem;
    logic [2:0] rem_count;
    logic old_valid;
    old_valid = count_q != '0;
    plan_burst = '0;
    plan_burst_count = '0;
    rem = '0;
    rem_count = '0;
    // a lead word below the block, or above it in a split of the large head
    if (plan_lead_q) begin
      plan_burst[0] = tag_write(plan_high_q ? plan_addr_q + ptr_t'(req_q.size) : plan_lead_addr_q,
                                SizeWidth'(1), '0);
      plan_burst_count = 3'd1;
    end
    case (rest)
      RestFragment: begin
        rem[0] = tag_write(rest_start, SizeWidth'(1), '0);
        rem_count = 3'd1;
      end
      RestPush: begin
        rem[0] = tag_write(rest_start, rest_words, old_valid ? head_q : NullLink);
        rem[1] = tag_write(plan_last_q, rest_words, NullLink);
        rem[2] = tag_write(head_q + ptr_t'(rest_words) - 1'b1, rest_words, rest_start);
        rem_count = old_valid ? 3'd3 : 3'd2;
      end
      RestReplace: begin
        // the rest keeps the head's place and links, and takes a new length and last word
        rem[0] = tag_write(rest_start, LargeMark, rest_size);
        rem[1] = tag_write(plan_last_q, LargeMark, rest_size);
        rem_count = 3'd2;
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

  assign burst_o = plan_burst;

  // list state of the memory allocated from, registered; the rest's list is chosen a cycle
  // before its state is used
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= query_head_i[req_q.mem];
      count_q <= query_count_i[req_q.mem];
    end
  end
  assign burst_count_o = plan_burst_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      plan_valid_q <= 1'b0;
      apply_valid_q <= 1'b0;
      plan_ok_q <= 1'b0;
      plan_addr_q <= '0;
      plan_bump_q <= 1'b0;
      plan_drawn_q <= 1'b0;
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
        plan_ok_q <= plan_ok_i[req_q.mem] && !relist_full_i;
        plan_addr_q <= plan_addr_i[req_q.mem];
        plan_bump_q <= plan_bump_i[req_q.mem];
        plan_drawn_q <= plan_drawn_i[req_q.mem];
        plan_larger_q <= plan_larger_i[req_q.mem];
        plan_lead_q <= plan_lead_i[req_q.mem];
        plan_high_q <= plan_high_i[req_q.mem];
        plan_whole_q <= plan_whole_i[req_q.mem];
        plan_lead_addr_q <= plan_lead_addr_i[req_q.mem];
        plan_list_q <= plan_list_i[req_q.mem];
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
        rsp_q.drawn <= plan_ok_q && plan_drawn_q;
        rsp_q.addr <= plan_ok_q ? plan_addr_q : '0;
      end
    end
  end

  assign alloc_rsp_valid_o = rsp_valid_q;
  assign alloc_rsp_o = rsp_q;

  // held memories
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      if (apply_valid_q && plan_ok_q) begin
        hold_q[req_q.mem] <= 1'b1;
      end
      // a commit during an undo is of a command that could allocate nothing, so the holds
      // still belong to the aborted command until its blocks are back
      if ((cmd_commit_i && !relist_active_i) || (relist_active_i && relist_empty_i)) begin
        hold_q <= '0;
      end
    end
  end

  assign hold_o = hold_q;

  // the record of each allocation, for an exact undo
  always_comb begin
    record = '0;
    record.mem = req_q.mem;
    record.source = plan_larger_q ? SourceLarger : plan_bump_q ? SourceBump : SourceOwn;
    record.addr = plan_addr_q;
    record.size = req_q.size;
    record.lead = plan_lead_q;
    record.high = plan_high_q;
    record.whole = plan_whole_q;
    record.rest = rest;
  end

  assign record_o = record;

  `PNJ_ASSERT(
      drawn_by_delete_a,
      rsp_valid_q && rsp_q.drawn |-> req_q.route_delete && (req_q.mem == alloc_id_t'(AllocResult)))
  `PNJ_ASSERT(no_allocation_in_relist_a, relist_active_i |-> !plan_valid_q && !apply_valid_q)

  `PNJ_ASSERT(large_high_a,
              served_o && plan_larger_q && (plan_list_q == list_t'(LargeList)) |-> plan_high_q)

endmodule
