`include "pnj_assert.svh"

module pnj_alloc_relist
  import pnj_pkg::*;
#(
    parameter int unsigned LogDepth = 32,
    localparam int unsigned NumLists = MaxBlock + 1,
    localparam int unsigned ListWidth = $clog2(NumLists),
    localparam int unsigned SlotWidth = 1 + 2 * PtrWidth + SizeWidth,
    localparam int unsigned BurstSlots = 6,
    localparam int unsigned RecordWidth = AllocIdWidth + 2 + 2 * PtrWidth + SizeWidth + 4
) (
    input logic clk_i,
    input logic rst_ni,

    // the current command's allocations, newest last
    input  logic                        record_valid_i,
    input  logic      [RecordWidth-1:0] record_i,
    input  logic                        commit_i,
    input  logic                        abort_i,
    output logic                        full_o,
    output logic                        active_o,
    output logic                        empty_o,
    output alloc_id_t                   mem_o,
    input  logic                        wait_i,

    // state and changes of the memory being undone
    output logic  [ListWidth-1:0] query_list_o,
    input  ptr_t                  query_head_i,
    input  ptr_t                  query_next_i,
    input  ptr_t                  query_count_i,
    output logic                  unlink_valid_o,
    output logic  [ListWidth-1:0] unlink_list_o,
    output ptr_t                  unlink_link_o,
    output ptr_t                  unlink_size_o,
    output logic                  push_valid_o,
    output logic  [ListWidth-1:0] push_list_o,
    output ptr_t                  push_addr_o,
    output ptr_t                  push_size_o,
    output logic                  replace_valid_o,
    output ptr_t                  replace_addr_o,
    output ptr_t                  replace_size_o,
    output logic                  bottom_valid_o,
    output ptr_t                  bottom_o,
    output logic                  top_raise_o,
    output logic                  release_valid_o,
    output size_t                 release_size_o,

    output logic                                 burst_valid_o,
    input  logic                                 burst_ready_i,
    output logic [           2:0]                burst_count_o,
    output logic [BurstSlots-1:0][SlotWidth-1:0] burst_o
);

  `include "pnj_alloc_tags.svh"

  localparam int unsigned LargeList = MaxBlock;
  localparam int unsigned IndexWidth = $clog2(LogDepth);
  localparam int unsigned CountWidth = $clog2(LogDepth + 1);

  alloc_record_t                  log_q       [LogDepth];
  logic          [CountWidth-1:0] count_q;
  logic                           active_q;
  logic                           rest_done_q;
  alloc_record_t                  record;
  alloc_record_t                  record_q;
  logic          [           1:0] settle_q;
  ptr_t                           start;
  ptr_t                           rest_size;
  logic          [ ListWidth-1:0] rest_list;
  logic          [ ListWidth-1:0] home_list;
  logic                           undo_rest;
  alloc_burst_t                   burst;
  logic          [           2:0] burst_count;
  logic                           step;
  logic                           last_step;

  function automatic logic [ListWidth-1:0] list_of(input ptr_t size);
    return (size > ptr_t'(MaxBlock)) ? ListWidth'(LargeList) : ListWidth'(size - 1'b1);
  endfunction

  // undo the newest allocation first, so each start finds the lists as it left them
  // the record and then the list state it names are registered, so a step waits two cycles
  assign record = record_q;
  assign start = (record.source != SourceLarger) ? record.addr :
      record.high ? record.addr - (record.whole - ptr_t'(record.size) - ptr_t'(record.lead)) :
      record.addr - ptr_t'(record.lead);
  assign rest_size = record.whole - ptr_t'(record.lead) - ptr_t'(record.size);
  assign rest_list = list_of(rest_size);
  assign home_list = (record.source == SourceLarger) ? list_of(
      record.whole
  ) : list_of(
      ptr_t'(record.size)
  );
  assign undo_rest = (record.source == SourceLarger) && !rest_done_q &&
                     ((record.rest == RestPush) || (record.rest == RestReplace));
  assign query_list_o = undo_rest ? rest_list : home_list;

  typedef enum logic [2:0] {
    UndoUnlink,
    UndoReplace,
    UndoTop,
    UndoBottom,
    UndoPush
  } undo_e;

  undo_e undo;

  always_comb begin
    burst = '0;
    burst_count = '0;
    if (undo_rest && (record.rest == RestPush)) begin
      // the remainder is still the head of its list
      undo = UndoUnlink;
    end else if (undo_rest) begin
      // the large head takes back its whole length; its links never moved
      undo = UndoReplace;
      burst[0] = tag_write(start, LargeMark, record.whole);
      burst[1] = tag_write(start + record.whole - 1'b1, LargeMark, record.whole);
      burst_count = 3'd2;
    end else if (record.source == SourceBump) begin
      undo = (record.size == size_t'(1)) ? UndoTop : UndoBottom;
    end else if (record.size == size_t'(1) && (record.source == SourceOwn)) begin
      // a word of the single list
      undo = UndoPush;
      burst[0] = tag_write(start, SizeWidth'(1), (query_count_i != '0) ? query_head_i : NullLink);
      burst_count = 3'd1;
    end else begin
      undo = UndoPush;
      push_writes(start, (record.source == SourceLarger) ? record.whole : ptr_t'(record.size),
                  query_count_i != '0, query_head_i, burst, burst_count);
    end
  end

  assign last_step = undo != UndoUnlink;
  assign unlink_valid_o = step && (undo == UndoUnlink);
  assign replace_valid_o = step && (undo == UndoReplace);
  assign top_raise_o = step && (undo == UndoTop);
  assign bottom_valid_o = step && (undo == UndoBottom);
  assign push_valid_o = step && (undo == UndoPush);

  assign step = active_q && (count_q != '0) && (settle_q == '0) && !wait_i &&
                (burst_ready_i || burst_count == '0);
  assign burst_valid_o = active_q && (count_q != '0) && (settle_q == '0) && !wait_i &&
                         (burst_count != '0);
  assign burst_count_o = burst_count;
  for (genvar i = 0; i < BurstSlots; i++) begin : gen_burst
    assign burst_o[i] = burst[i];
  end

  assign unlink_list_o = rest_list;
  assign unlink_link_o = query_next_i;
  assign unlink_size_o = rest_size;
  assign push_list_o = home_list;
  assign push_addr_o = start;
  assign push_size_o = (record.source == SourceLarger) ? record.whole : ptr_t'(record.size);
  assign replace_addr_o = start;
  assign replace_size_o = record.whole;
  assign bottom_o = record.addr - ptr_t'(record.lead);
  assign release_valid_o = step && last_step;
  assign release_size_o = record.size;

  assign full_o = count_q == CountWidth'(LogDepth);
  assign active_o = active_q;
  assign empty_o = count_q == '0;
  assign mem_o = record.mem;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      active_q <= 1'b0;
      rest_done_q <= 1'b0;
      settle_q <= '0;
    end else begin
      // the list state is the undo's own only while it is not held off
      if (abort_i || step || wait_i) begin
        settle_q <= 2'd2;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (record_valid_i) begin
        count_q <= count_q + 1'b1;
      end
      // a commit during an undo is of a command that could allocate nothing
      if (commit_i && !active_q) begin
        count_q <= '0;
      end
      if (abort_i) begin
        active_q <= 1'b1;
      end
      if (step) begin
        rest_done_q <= !last_step;
        if (last_step) count_q <= count_q - 1'b1;
      end
      if (active_q && (count_q == '0)) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    record_q <= log_q[IndexWidth'(count_q-1'b1)];
    if (record_valid_i) begin
      log_q[IndexWidth'(count_q)] <= alloc_record_t'(record_i);
    end
  end

  `PNJ_ASSERT(no_record_in_undo_a, record_valid_i |-> !active_q)
  `PNJ_ASSERT(record_room_a, record_valid_i |-> !full_o)
  `PNJ_ASSERT(
      undo_operation_a,
      step |-> unlink_valid_o || push_valid_o || replace_valid_o || bottom_valid_o || top_raise_o)
  `PNJ_ASSERT(
      rest_at_head_a,
      step && unlink_valid_o |-> (query_count_i != '0) && (query_head_i == (record.high ? start : record.addr + ptr_t'(record.size))))

endmodule
