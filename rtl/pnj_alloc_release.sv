`include "pnj_assert.svh"

module pnj_alloc_release
  import pnj_pkg::*;
#(
    localparam int unsigned NumLists = MaxBlock + 1,
    localparam int unsigned ListWidth = $clog2(NumLists),
    localparam int unsigned SlotWidth = 1 + 2 * PtrWidth + SizeWidth,
    localparam int unsigned BurstSlots = 6,
    localparam int unsigned TagBits = SizeWidth + PtrWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      start_i,
    input  alloc_id_t start_mem_i,
    input  ptr_t      start_addr_i,
    input  size_t     start_size_i,
    input  ptr_t      start_top_i,
    output logic      idle_o,
    output alloc_id_t mem_o,

    // state of the memory being released into
    input  ptr_t                 bottom_i,
    input  ptr_t                 top_i,
    input  logic [ NumLists-1:0] taint_i,
    output logic [ListWidth-1:0] query_list_o,
    input  ptr_t                 query_head_i,
    input  ptr_t                 query_next_i,
    input  logic                 query_known_i,
    input  ptr_t                 query_count_i,

    output logic                  unlink_valid_o,
    output logic  [ListWidth-1:0] unlink_list_o,
    output logic  [          1:0] unlink_kind_o,
    output ptr_t                  unlink_link_o,
    output ptr_t                  unlink_size_o,
    output logic                  push_valid_o,
    output logic  [ListWidth-1:0] push_list_o,
    output ptr_t                  push_addr_o,
    output ptr_t                  push_size_o,
    output logic                  grow_valid_o,
    output ptr_t                  grow_addr_o,
    output ptr_t                  grow_size_o,
    output ptr_t                  grow_added_o,
    output logic                  bottom_valid_o,
    output ptr_t                  bottom_o,
    output logic                  top_raise_o,
    output logic                  release_valid_o,
    output size_t                 release_size_o,

    // slots, a burst at a time
    output logic                                 burst_valid_o,
    input  logic                                 burst_ready_i,
    output logic [           2:0]                burst_count_o,
    output logic [BurstSlots-1:0][SlotWidth-1:0] burst_o,

    // returns of the memory being released into, in issue order
    input logic               ret_valid_i,
    input logic               ret_ok_i,
    input logic [TagBits-1:0] ret_tag_i
);

  `include "pnj_alloc_tags.svh"

  localparam int unsigned LargeList = MaxBlock;
  localparam logic [1:0] UnlinkHead = 2'd0;
  localparam logic [1:0] UnlinkNext = 2'd1;
  localparam logic [1:0] UnlinkMiddle = 2'd2;

  typedef enum logic [3:0] {
    StIdle,
    StTop,
    StSingle,
    StProbe,
    StProbeWait,
    StLink,
    StLinkWait,
    StUnlinkLow,
    StUnlinkHigh,
    StPlace
  } state_e;

  typedef enum logic [1:0] {
    SideNone,
    SideFragment,
    SideBlock
  } side_e;

  // which word a read returns
  typedef enum logic [1:0] {
    ReadLowLast,
    ReadHighFirst,
    ReadLowFirst,
    ReadHighLast
  } read_e;

  typedef struct packed {
    side_e kind;
    ptr_t  start;
    ptr_t  size;
    ptr_t  prev;
    ptr_t  next;
  } side_t;

  state_e state_q, state_d;
  alloc_id_t mem_q;
  ptr_t addr_q;
  size_t size_q;
  side_t low_q, low_d;
  side_t high_q, high_d;
  logic settled_q;
  logic low_taken_q, low_taken_d;
  logic in_place;
  logic head_leaves;
  read_e [BurstSlots-1:0] expect_q, expect_d;
  logic [2:0] expect_count_q, expect_count_d;
  logic [2:0] ret_index_q, ret_index_d;

  alloc_burst_t burst;
  logic [2:0] burst_count;
  logic burst_valid;

  logic [SizeWidth-1:0] ret_size;
  ptr_t ret_value;
  ptr_t block_end;
  ptr_t merged_start;
  ptr_t merged_end;
  ptr_t merged_size;
  side_t side;

  assign ret_size = ret_tag_i[TagBits-1-:SizeWidth];
  assign ret_value = ret_tag_i[PtrWidth-1:0];
  assign block_end = addr_q + ptr_t'(size_q);
  assign merged_start = (low_q.kind != SideNone) ? low_q.start : addr_q;
  assign merged_end = (high_q.kind != SideNone) ? high_q.start + high_q.size : block_end;
  assign merged_size = merged_end - merged_start;
  assign side = (state_q == StUnlinkLow) ? low_q : high_q;
  // a lower neighbour of the large list stays listed and grows to take the merged block
  assign in_place = (low_q.kind == SideBlock) && (low_q.size > ptr_t'(MaxBlock)) && !low_taken_q;
  // a large neighbour leaves its list only as the head, by the list's registers
  assign head_leaves = (side.start == query_head_i) &&
      (query_known_i || (query_count_i == ptr_t'(1)));

  function automatic logic [ListWidth-1:0] list_of(input ptr_t size);
    return (size > ptr_t'(MaxBlock)) ? ListWidth'(LargeList) : ListWidth'(size - 1'b1);
  endfunction

  always_comb begin
    case (state_q)
      StTop: query_list_o = '0;
      StUnlinkLow, StUnlinkHigh: query_list_o = list_of(side.size);
      default: query_list_o = list_of(merged_size);
    endcase
  end

  always_comb begin
    state_d = state_q;
    low_d = low_q;
    high_d = high_q;
    low_taken_d = low_taken_q;
    expect_d = expect_q;
    expect_count_d = expect_count_q;
    ret_index_d = ret_index_q;
    burst = '0;
    burst_count = '0;
    burst_valid = 1'b0;
    unlink_valid_o = 1'b0;
    unlink_kind_o = UnlinkMiddle;
    unlink_link_o = '0;
    unlink_size_o = side.size;
    push_valid_o = 1'b0;
    push_addr_o = merged_start;
    push_size_o = merged_size;
    grow_valid_o = 1'b0;
    bottom_valid_o = 1'b0;
    top_raise_o = 1'b0;
    release_valid_o = 1'b0;

    case (state_q)
      StIdle: ;

      // a single word of the top region goes back to the top pointer or the single list
      StTop: begin
        if (!settled_q) begin
          // list state is registered: wait for it
        end else if (addr_q == top_i) begin
          top_raise_o = 1'b1;
          release_valid_o = 1'b1;
          state_d = StIdle;
        end else begin
          burst[0] =
              tag_write(addr_q, SizeWidth'(1), (query_count_i != '0) ? query_head_i : NullLink);
          burst_count = 3'd1;
          burst_valid = 1'b1;
          if (burst_ready_i) begin
            push_valid_o = 1'b1;
            push_addr_o = addr_q;
            push_size_o = ptr_t'(1);
            release_valid_o = 1'b1;
            state_d = StIdle;
          end
        end
      end

      // A single word of the multi-word region is marked free off every list, with no read, so
      // that its release costs one slot, and the next release beside it absorbs it.
      StSingle: begin
        if (!settled_q) begin
          // the bump pointer is registered: wait for it
        end else if (block_end == bottom_i) begin
          bottom_valid_o = 1'b1;
          release_valid_o = 1'b1;
          state_d = StIdle;
        end else begin
          burst[0] = tag_write(addr_q, SizeWidth'(1), '0);
          burst_count = 3'd1;
          burst_valid = 1'b1;
          if (burst_ready_i) begin
            release_valid_o = 1'b1;
            state_d = StIdle;
          end
        end
      end

      // read the word below the block and the word above it, never past the bump pointer
      StProbe: begin
        expect_count_d = '0;
        if (addr_q != '0) begin
          burst[0] = tag_read(addr_q - 1'b1);
          expect_d[0] = ReadLowLast;
          expect_count_d = 3'd1;
        end
        if (block_end < bottom_i) begin
          burst[expect_count_d] = tag_read(block_end);
          expect_d[expect_count_d] = ReadHighFirst;
          expect_count_d = expect_count_d + 1'b1;
        end
        burst_count = expect_count_d;
        burst_valid = expect_count_d != '0;
        ret_index_d = '0;
        if (expect_count_d == '0) begin
          state_d = StPlace;
        end else if (burst_ready_i) begin
          state_d = StProbeWait;
        end
      end

      // the rest of each free neighbour's tags: its other end and its links
      StLink: begin
        expect_count_d = '0;
        if (low_q.kind == SideBlock) begin
          burst[expect_count_d] = tag_read(low_q.start);
          expect_d[expect_count_d] = ReadLowFirst;
          expect_count_d = expect_count_d + 1'b1;
        end
        if (high_q.kind == SideBlock) begin
          burst[expect_count_d] = tag_read(high_q.start + high_q.size - 1'b1);
          expect_d[expect_count_d] = ReadHighLast;
          expect_count_d = expect_count_d + 1'b1;
        end
        burst_count = expect_count_d;
        burst_valid = expect_count_d != '0;
        ret_index_d = '0;
        if (expect_count_d == '0) begin
          state_d = StUnlinkLow;
        end else if (burst_ready_i) begin
          state_d = StLinkWait;
        end
      end

      StProbeWait, StLinkWait: begin
        if (ret_valid_i) begin
          ret_index_d = ret_index_q + 1'b1;
          case (expect_q[ret_index_q])
            ReadLowLast: begin
              low_d.kind = SideNone;
              if (ret_ok_i && (ret_size == SizeWidth'(1))) begin
                low_d.kind  = SideFragment;
                low_d.start = addr_q - 1'b1;
                low_d.size  = ptr_t'(1);
              end else if (ret_ok_i && (ret_size != LargeMark) && (ret_size <= SizeWidth'(MaxBlock))) begin
                low_d.kind = SideBlock;
                low_d.size = ptr_t'(ret_size);
                low_d.prev = ret_value;
              end else if (ret_ok_i && (ret_size == LargeMark) && (ret_value > ptr_t'(MaxBlock))) begin
                low_d.kind = SideBlock;
                low_d.size = ret_value;
              end
              low_d.start = addr_q - low_d.size;
              if ((low_d.kind == SideBlock) && ((low_d.size > addr_q) || taint_i[list_of(
                      low_d.size
                  )])) begin
                low_d.kind = SideNone;
              end
            end
            ReadHighFirst: begin
              high_d.kind  = SideNone;
              high_d.start = block_end;
              if (ret_ok_i && (ret_size == SizeWidth'(1))) begin
                high_d.kind = SideFragment;
                high_d.size = ptr_t'(1);
              end else if (ret_ok_i && (ret_size != LargeMark) && (ret_size <= SizeWidth'(MaxBlock))) begin
                high_d.kind = SideBlock;
                high_d.size = ptr_t'(ret_size);
                high_d.next = ret_value;
              end else if (ret_ok_i && (ret_size == LargeMark) && (ret_value > ptr_t'(MaxBlock))) begin
                high_d.kind = SideBlock;
                high_d.size = ret_value;
              end
              if ((high_d.kind == SideBlock) &&
                  ((high_d.size > bottom_i - block_end) || taint_i[list_of(
                      high_d.size
                  )])) begin
                high_d.kind = SideNone;
              end
            end
            // a neighbour whose tags disagree is left alone
            ReadLowFirst: begin
              if (!ret_ok_i || (ret_size != size_field(
                      low_q.size
                  )) || ((low_q.size > ptr_t'(MaxBlock)) && (ret_value != low_q.size))) begin
                low_d.kind = SideNone;
              end else if (low_q.size <= ptr_t'(MaxBlock)) begin
                low_d.next = ret_value;
              end
            end
            ReadHighLast: begin
              if (!ret_ok_i || (ret_size != size_field(
                      high_q.size
                  )) || ((high_q.size > ptr_t'(MaxBlock)) && (ret_value != high_q.size))) begin
                high_d.kind = SideNone;
              end else if (high_q.size <= ptr_t'(MaxBlock)) begin
                high_d.prev = ret_value;
              end
            end
            default: ;
          endcase
          if (ret_index_d == expect_count_q) begin
            state_d = (state_q == StProbeWait) ? StLink : StUnlinkLow;
          end
        end
      end

      // take a free neighbour off its list; the head and the next block live in registers
      StUnlinkLow, StUnlinkHigh: begin
        if (!settled_q) begin
          // list state is registered: wait for it
        end else if ((side.kind == SideBlock) && (side.size > ptr_t'(MaxBlock))) begin
          // the lower one stays listed unless the block returns to the gap
          state_d = (state_q == StUnlinkLow) ? StUnlinkHigh : StPlace;
          if ((state_q == StUnlinkLow) && (block_end != bottom_i)) begin
            // grown in place
          end else if (head_leaves) begin
            unlink_valid_o = 1'b1;
            unlink_kind_o = UnlinkHead;
            low_taken_d = state_q == StUnlinkLow;
          end else if (state_q == StUnlinkLow) begin
            low_d.kind = SideNone;
          end else begin
            high_d.kind = SideNone;
          end
        end else if (side.kind == SideBlock) begin
          unlink_link_o = side.next;
          if (side.start == query_head_i) begin
            unlink_kind_o = UnlinkHead;
          end else if (query_known_i && (query_count_i >= ptr_t'(2)) &&
                       (side.start == query_next_i)) begin
            unlink_kind_o = UnlinkNext;
            burst[0] = next_write(query_head_i, side.size, side.next);
            burst[1] = prev_write(side.next, side.size, query_head_i);
            burst_count = (side.next != NullLink) ? 3'd2 : 3'd1;
          end else begin
            burst[0] = next_write(side.prev, side.size, side.next);
            burst[1] = prev_write(side.next, side.size, side.prev);
            burst_count = (side.next != NullLink) ? 3'd2 : 3'd1;
          end
          burst_valid = burst_count != '0;
          if (burst_ready_i || (burst_count == '0)) begin
            unlink_valid_o = 1'b1;
            state_d = (state_q == StUnlinkLow) ? StUnlinkHigh : StPlace;
            // the high neighbour may have named the low one as a list neighbour
            if ((state_q == StUnlinkLow) && (high_q.kind == SideBlock) && (list_of(
                    high_q.size
                ) == list_of(
                    low_q.size
                ))) begin
              if (high_q.prev == low_q.start) high_d.prev = low_q.prev;
              if (high_q.next == low_q.start) high_d.next = low_q.next;
            end
          end
        end else begin
          state_d = (state_q == StUnlinkLow) ? StUnlinkHigh : StPlace;
        end
      end

      // the merged block returns to the bump region, stays as a fragment or goes on its list
      StPlace: begin
        if (!settled_q) begin
          // list state is registered: wait for it
        end else if (in_place) begin
          burst[0] = tag_write(merged_start, LargeMark, merged_size);
          burst[1] = tag_write(merged_end - 1'b1, LargeMark, merged_size);
          burst_count = 3'd2;
        end else if (merged_end == bottom_i) begin
          bottom_valid_o = 1'b1;
        end else if (merged_size == ptr_t'(1)) begin
          burst[0] = tag_write(merged_start, SizeWidth'(1), '0);
          burst_count = 3'd1;
        end else begin
          push_writes(merged_start, merged_size, query_count_i != '0, query_head_i, burst,
                      burst_count);
        end
        burst_valid = settled_q && (burst_count != '0);
        if (settled_q && (burst_ready_i || (burst_count == '0))) begin
          grow_valid_o = in_place;
          push_valid_o = !in_place && (merged_end != bottom_i) && (merged_size != ptr_t'(1));
          release_valid_o = 1'b1;
          state_d = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase
  end

  assign unlink_list_o = query_list_o;
  assign bottom_o = merged_start;
  assign push_list_o = query_list_o;
  assign grow_addr_o = merged_start;
  assign grow_size_o = merged_size;
  assign grow_added_o = merged_size - low_q.size;
  assign release_size_o = size_q;
  assign burst_valid_o = burst_valid;
  assign burst_count_o = burst_count;
  assign idle_o = state_q == StIdle;
  assign mem_o = mem_q;

  for (genvar i = 0; i < BurstSlots; i++) begin : gen_burst
    assign burst_o[i] = burst[i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      mem_q <= '0;
      addr_q <= '0;
      size_q <= '0;
      low_q <= '0;
      high_q <= '0;
      low_taken_q <= 1'b0;
      expect_q <= '0;
      expect_count_q <= '0;
      ret_index_q <= '0;
      settled_q <= 1'b0;
    end else begin
      settled_q <= (state_d == state_q) && !start_i;
      state_q <= state_d;
      low_q <= low_d;
      high_q <= high_d;
      low_taken_q <= low_taken_d;
      expect_q <= expect_d;
      expect_count_q <= expect_count_d;
      ret_index_q <= ret_index_d;
      if (start_i) begin
        mem_q <= start_mem_i;
        addr_q <= start_addr_i;
        size_q <= start_size_i;
        low_q <= '0;
        high_q <= '0;
        low_taken_q <= 1'b0;
        if (start_size_i != size_t'(1)) state_q <= StProbe;
        else state_q <= (start_addr_i >= start_top_i) ? StTop : StSingle;
      end
    end
  end

  `PNJ_ASSERT(start_when_idle_a, start_i |-> (state_q == StIdle))
  `PNJ_ASSERT(return_expected_a,
              ret_valid_i |-> ((state_q == StProbeWait) || (state_q == StLinkWait)))
  `PNJ_ASSERT(unlink_from_list_a, unlink_valid_o |-> (query_count_i != '0))
  `PNJ_ASSERT(middle_has_prev_a,
              unlink_valid_o && (unlink_kind_o == UnlinkMiddle) |-> (side.prev != NullLink))
  `PNJ_ASSERT(released_below_bottom_a, (state_q == StProbe) |-> (block_end <= bottom_i))
  `PNJ_ASSERT(single_below_bottom_a, (state_q == StSingle) |-> (block_end <= bottom_i))

endmodule
