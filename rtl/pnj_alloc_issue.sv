`include "pnj_assert.svh"

module pnj_alloc_issue
  import pnj_pkg::*;
#(
    localparam int unsigned SlotWidth  = 1 + 2 * PtrWidth + SizeWidth,
    localparam int unsigned BurstSlots = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // bursts of tag slots, the allocation's first
    input  logic                                      alloc_burst_valid_i,
    input  logic      [           2:0]                alloc_burst_count_i,
    input  logic      [BurstSlots-1:0][SlotWidth-1:0] alloc_burst_i,
    input  alloc_id_t                                 alloc_mem_i,
    input  logic                                      alloc_reserved_i,
    input  logic                                      relist_burst_valid_i,
    output logic                                      relist_burst_ready_o,
    input  logic      [           2:0]                relist_burst_count_i,
    input  logic      [BurstSlots-1:0][SlotWidth-1:0] relist_burst_i,
    input  alloc_id_t                                 relist_mem_i,
    input  logic                                      rel_burst_valid_i,
    output logic                                      rel_burst_ready_o,
    input  logic      [           2:0]                rel_burst_count_i,
    input  logic      [BurstSlots-1:0][SlotWidth-1:0] rel_burst_i,
    input  alloc_id_t                                 rel_mem_i,
    output logic                                      empty_o,

    // refill reads of every memory
    input  logic      [NumAlloc-1:0] refill_req_i,
    input  logic      [NumAlloc-1:0] refill_busy_i,
    input  logic      [NumAlloc-1:0] plan_wait_i,
    input  ptr_t      [NumAlloc-1:0] refill_addr_i,
    output logic      [NumAlloc-1:0] refill_grant_o,
    input  logic                     waiting_i,
    input  alloc_id_t                waiting_mem_i,

    input  logic          ride_i,
    output logic    [1:0] rider_valid_o,
    output mem_id_t [1:0] rider_mem_o,
    output ptr_t    [1:0] rider_addr_o,
    input  logic    [1:0] rider_take_i,

    output logic                       req_valid_o,
    input  logic                       req_ready_i,
    output maint_op_t                  req_op_o,
    output key_t                       req_key_o,
    output logic      [WdataWidth-1:0] req_wdata_o,
    input  mtag_t                      issued_mtag_i
);

  `include "pnj_alloc_tags.svh"

  localparam int unsigned FreeTagWidth = SizeWidth + PtrWidth;

  alloc_slot_t [BurstSlots-1:0]      issue_q;
  logic        [           2:0]      issue_count_q;
  logic        [           2:0]      issue_index_q;
  alloc_id_t                         issue_mem_q;
  logic                              issue_empty;
  logic                              refill_found;
  alloc_id_t                         refill_pick;
  logic                              refill_load;
  alloc_slot_t                       issue_head;

  // refill reads that wait for a carrier slot of the trie updater
  logic        [  NumAlloc-1:0]      refill_alone;
  logic        [  NumAlloc-1:0]      rideable;
  logic        [  NumAlloc-1:0]      rider_grant;
  logic        [           2:0][1:0] rider_found;
  alloc_id_t   [           2:0][1:0] rider_pick;
  logic        [           1:0]      rider_valid_q;
  alloc_id_t   [           1:0]      rider_mem_q;

  assign issue_empty = issue_index_q == issue_count_q;
  assign empty_o = issue_empty;

  // one burst at a time, from the allocation, the release engine or a refill. while the trie
  // updater can carry reads, a refill read waits for a carrier unless the allocation waiting in
  // its memory needs it, or cannot plan while the other read of a large-list refill is out
  for (genvar a = 0; a < NumAlloc; a++) begin : gen_ride
    assign refill_alone[a] = !ride_i ||
        (waiting_i && (waiting_mem_i == alloc_id_t'(a)) && (plan_wait_i[a] || refill_busy_i[a]));
    assign rideable[a] = refill_req_i[a] && !refill_alone[a];
  end

  always_comb begin
    refill_found = 1'b0;
    refill_pick  = '0;
    for (int a = NumAlloc - 1; a >= 0; a--) begin
      if (refill_req_i[a] && refill_alone[a]) begin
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
    assign rider_addr_o[i]  = refill_addr_i[rider_mem_q[i]];
  end

  always_comb begin
    rider_grant = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (rider_take_i[i]) rider_grant[rider_mem_q[i]] = 1'b1;
    end
  end

  assign relist_burst_ready_o = issue_empty && !alloc_reserved_i;
  assign rel_burst_ready_o = issue_empty && !alloc_reserved_i && !relist_burst_valid_i;
  assign refill_load = refill_found && issue_empty && !alloc_reserved_i && !relist_burst_valid_i &&
                       !rel_burst_valid_i;

  always_comb begin
    refill_grant_o = rider_grant;
    refill_grant_o[refill_pick] = refill_load;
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
      if (alloc_burst_valid_i) begin
        for (int unsigned i = 0; i < BurstSlots; i++) begin
          issue_q[i] <= alloc_slot_t'(alloc_burst_i[i]);
        end
        issue_count_q <= alloc_burst_count_i;
        issue_index_q <= '0;
        issue_mem_q   <= alloc_mem_i;
      end else if (relist_burst_valid_i && relist_burst_ready_o) begin
        for (int unsigned i = 0; i < BurstSlots; i++) begin
          issue_q[i] <= alloc_slot_t'(relist_burst_i[i]);
        end
        issue_count_q <= relist_burst_count_i;
        issue_index_q <= '0;
        issue_mem_q   <= relist_mem_i;
      end else if (rel_burst_valid_i && rel_burst_ready_o) begin
        for (int unsigned i = 0; i < BurstSlots; i++) begin
          issue_q[i] <= alloc_slot_t'(rel_burst_i[i]);
        end
        issue_count_q <= rel_burst_count_i;
        issue_index_q <= '0;
        issue_mem_q   <= rel_mem_i;
      end else if (refill_load) begin
        issue_q <= '0;
        issue_q[0] <= tag_read(refill_addr_i[refill_pick]);
        issue_count_q <= 3'd1;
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

  `PNJ_ASSERT(slot_stable_a, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_op_o))
  `PNJ_ASSERT(own_mtag_a, req_valid_o && req_ready_i |-> (mtag_requester(issued_mtag_i
                          ) == RequesterWidth'(ReqAlloc)))
  `PNJ_ASSERT(burst_once_a, !(alloc_burst_valid_i && rel_burst_valid_i && rel_burst_ready_o))
  `PNJ_ASSERT(rider_offered_a, rider_take_i[0] |-> rider_valid_o[0])
  `PNJ_ASSERT(rider_offered_1_a, rider_take_i[1] |-> rider_valid_o[1])
  `PNJ_ASSERT(rider_apart_a, !(refill_load && rider_grant[refill_pick]))

endmodule
