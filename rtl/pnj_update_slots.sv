`include "pnj_assert.svh"

module pnj_update_slots
  import pnj_pkg::*;
#(
    parameter int unsigned NumReq = 2,
    parameter int unsigned FifoDepth = 4,
    parameter int unsigned ResultFifoDepth = 16,
    parameter int unsigned Carrier = 0,
    parameter int unsigned Rider = NumReq - 1,
    localparam int unsigned ReqIndexWidth = (NumReq > 1) ? $clog2(NumReq) : 1,
    localparam int unsigned TagCountWidth = MtagWidth - ReqIndexWidth,
    localparam int unsigned SlotCountWidth = 16,
    localparam int unsigned MemSpace = 2 ** MemIdWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumReq-1:0] req_valid_i,
    output logic [NumReq-1:0] req_ready_o,
    input maint_op_t [NumReq-1:0] req_op_i,
    input key_t [NumReq-1:0] req_key_i,
    input logic [NumReq-1:0][WdataWidth-1:0] req_wdata_i,
    output mtag_t issued_mtag_o,
    input logic [1:0] rider_valid_i,
    input mem_id_t [1:0] rider_mem_i,
    input ptr_t [1:0] rider_addr_i,
    output logic [1:0] rider_take_o,
    output logic maint_valid_o,
    input logic maint_ready_i,
    output maint_op_t maint_op_o,
    output key_t maint_key_o,
    output wdata_push_t wdata_o,
    input logic [NumMem-1:0] wdata_pop_i,
    input logic cmd_start_i,
    input logic cmd_done_i,
    output logic slots_valid_o,
    output logic [SlotCountWidth-1:0] slots_o
);

  typedef logic [ReqIndexWidth-1:0] req_index_t;
  typedef logic [TagCountWidth-1:0] tag_count_t;
  typedef logic [SlotCountWidth-1:0] slot_count_t;

  localparam mem_id_t MemLimit = mem_id_t'(NumMem);

  // requester view
  logic        [    NumReq-1:0] fifo_write;
  logic        [    NumReq-1:0] eligible;
  logic        [    NumReq-1:0] grant;
  req_index_t                   grant_index;
  logic                         room;
  logic                         accept;
  tag_count_t  [    NumReq-1:0] tag_count_q;
  req_index_t                   last_q;
  maint_op_t                    grant_op;
  key_t                         grant_key;
  logic        [WdataWidth-1:0] grant_data;
  tag_count_t                   grant_count;
  logic                         grant_push;

  // a read of the rider requester, carried by a write-only slot of the carrier
  logic                         carrier_open;
  logic        [           1:0] rider_fits;
  logic                         merge;
  logic                         merge_pick;
  logic                         out_merged_q;

  // write-data credits, one counter per memory
  logic        [  MemSpace-1:0] has_credit;
  logic        [    NumMem-1:0] take;
  logic        [    NumMem-1:0] held;

  // slot register towards the scheduler
  logic                         out_valid_q;
  logic                         out_push_q;
  maint_op_t                    out_op_q;
  key_t                         out_key_q;
  logic        [WdataWidth-1:0] out_data_q;

  // slot accounting
  logic                         in_cmd_q;
  logic                         counted_q;
  logic                         start_q;
  logic                         done_q;
  slot_count_t                  count_q;
  slot_count_t                  count_d;
  logic                         slots_valid_q;
  slot_count_t                  slots_q;

  // eligibility
  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      fifo_write[r] = req_op_i[r].wr_en && (req_op_i[r].wr_src == WsrcFifo);
      eligible[r]   = req_valid_i[r] && (!fifo_write[r] || has_credit[req_op_i[r].wr_mem]);
    end
  end

  // round robin: the first eligible requester after the last one served
  always_comb begin
    grant_index = '0;
    for (int r = NumReq - 1; r >= 0; r--) begin
      if (eligible[r]) begin
        grant_index = req_index_t'(r);
      end
    end
    for (int r = NumReq - 1; r >= 0; r--) begin
      if (eligible[r] && req_index_t'(r) > last_q) begin
        grant_index = req_index_t'(r);
      end
    end
  end

  assign room   = !out_valid_q || maint_ready_i;
  assign accept = room && (eligible != '0);

  always_comb begin
    grant_op = '0;
    grant_key = '0;
    grant_data = '0;
    grant_count = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      grant[r] = accept && (grant_index == req_index_t'(r));
      if (grant_index == req_index_t'(r)) begin
        grant_op = req_op_i[r];
        grant_key = req_key_i[r];
        grant_data = req_wdata_i[r];
        grant_count = tag_count_q[r];
      end
    end
  end

  assign grant_push = accept && grant_op.wr_en && (grant_op.wr_src == WsrcFifo);

  // the vrf entry is written only by a commit, whose tag must stay the carrier's own
  assign carrier_open = grant[Carrier] && req_op_i[Carrier].wr_en && !req_op_i[Carrier].rd_en &&
                        !req_op_i[Carrier].walk && (req_op_i[Carrier].wr_mem != MemVrf);
  for (genvar i = 0; i < 2; i++) begin : gen_rider
    assign rider_fits[i] = rider_valid_i[i] && (rider_mem_i[i] != req_op_i[Carrier].wr_mem);
  end
  assign merge = carrier_open && (rider_fits != '0);
  assign merge_pick = !rider_fits[0];
  assign rider_take_o = {merge && merge_pick, merge && !merge_pick};

  // mtag: requester index in the top bits, that requester's count below
  assign req_ready_o = grant;
  assign issued_mtag_o = {grant_index, grant_count};

  // credit counters; each requester's memory is decoded before the grant is known, which keeps
  // the grant off the decoder and the counters' adders
  always_comb begin
    for (int unsigned m = 0; m < NumMem; m++) begin
      take[m] = 1'b0;
      for (int unsigned r = 0; r < NumReq; r++) begin
        if (grant[r] && fifo_write[r] && req_op_i[r].wr_mem == mem_id_t'(m)) begin
          take[m] = 1'b1;
        end
      end
      held[m] = out_valid_q && out_push_q && (out_op_q.wr_mem == mem_id_t'(m));
    end
  end

  // the result RAM's fifo and some of the ACL's are deeper than the others; ids past the last
  // memory have no credit
  for (genvar m = 0; m < MemSpace; m++) begin : gen_credit
    if (m < NumMem) begin : gen_mem
      localparam int unsigned OtherDepth = acl_fifo_depth(m, FifoDepth);
      localparam int unsigned Depth = (m == MemResult) ? ResultFifoDepth : OtherDepth;
      localparam int unsigned Width = $clog2(Depth + 1);
      localparam logic [Width-1:0] Full = Width'(Depth);

      logic [Width-1:0] credit_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          credit_q <= Full;
        end else if (take[m] && !wdata_pop_i[m]) begin
          credit_q <= credit_q - Width'(1);
        end else if (!take[m] && wdata_pop_i[m]) begin
          credit_q <= credit_q + Width'(1);
        end
      end

      assign has_credit[m] = (credit_q != '0);

      `PNJ_ASSERT(credit_bound_a, credit_q <= Full)
      `PNJ_ASSUME_NEVER(credit_underflow_a, take[m] && credit_q == '0)
      `PNJ_ASSUME_NEVER(
          pop_without_word_a,
          wdata_pop_i[m] && (credit_q == Full || (held[m] && credit_q == Full - Width'(1))))
    end else begin : gen_none
      assign has_credit[m] = 1'b0;
    end
  end

  // requester state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_count_q <= '0;
      last_q <= req_index_t'(NumReq - 1);
    end else if (accept) begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        if (grant[r] || (merge && (r == Rider))) begin
          tag_count_q[r] <= tag_count_q[r] + tag_count_t'(1);
        end
      end
      last_q <= grant_index;
    end
  end

  // slot register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_push_q   <= 1'b0;
      out_merged_q <= 1'b0;
    end else if (room) begin
      out_valid_q  <= accept;
      out_push_q   <= grant_push;
      out_merged_q <= merge;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      out_op_q <= grant_op;
      out_op_q.mtag <= issued_mtag_o;
      out_key_q <= grant_key;
      // the return of a carried read goes to the rider by its tag
      if (merge) begin
        out_op_q.rd_en <= 1'b1;
        out_op_q.rd_mem <= rider_mem_i[merge_pick];
        out_op_q.rd_addr <= rider_addr_i[merge_pick];
        out_op_q.mtag <= {req_index_t'(Rider), tag_count_q[Rider]};
      end
    end
    if (grant_push) begin
      out_data_q <= grant_data;
    end
  end

  assign maint_valid_o = out_valid_q;
  assign maint_op_o = out_op_q;
  assign maint_key_o = out_key_q;

  // the push leaves in the cycle the scheduler takes the slot, so data always leads its slot
  assign wdata_o.valid = out_valid_q && out_push_q && maint_ready_i;
  assign wdata_o.mem = out_op_q.wr_mem;
  assign wdata_o.data = out_data_q;

  // slots per command; the count runs a cycle behind the grant to keep the adder off its path
  always_comb begin
    count_d = start_q ? '0 : count_q;
    if (counted_q && count_d != '1) begin
      count_d = count_d + slot_count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_cmd_q <= 1'b0;
      counted_q <= 1'b0;
      start_q <= 1'b0;
      done_q <= 1'b0;
      count_q <= '0;
      slots_valid_q <= 1'b0;
      slots_q <= '0;
    end else begin
      if (cmd_done_i) begin
        in_cmd_q <= 1'b0;
      end else if (cmd_start_i) begin
        in_cmd_q <= 1'b1;
      end
      counted_q <= accept && (in_cmd_q || cmd_start_i);
      start_q <= cmd_start_i;
      done_q <= cmd_done_i;
      count_q <= count_d;
      slots_valid_q <= done_q;
      if (done_q) begin
        slots_q <= count_d;
      end
    end
  end

  assign slots_valid_o = slots_valid_q;
  assign slots_o = slots_q;

  // requester and scheduler handshakes
  for (genvar r = 0; r < NumReq; r++) begin : gen_req_checks
    `PNJ_ASSERT(req_hold_a, req_valid_i[r] && !req_ready_o[r] |=> req_valid_i[r])
    `PNJ_ASSERT(req_op_hold_a, req_valid_i[r] && !req_ready_o[r] |=> $stable(req_op_i[r]))
    `PNJ_ASSERT(req_key_hold_a, req_valid_i[r] && !req_ready_o[r] |=> $stable(req_key_i[r]))
    `PNJ_ASSERT(req_data_hold_a, req_valid_i[r] && !req_ready_o[r] |=> $stable(req_wdata_i[r]))
    `PNJ_ASSUME_NEVER(bad_mem_a, req_valid_i[r] && fifo_write[r] && req_op_i[r].wr_mem >= MemLimit)
  end
  `PNJ_ASSERT(maint_hold_a, maint_valid_o && !maint_ready_i |=> maint_valid_o)
  `PNJ_ASSERT(maint_op_hold_a, maint_valid_o && !maint_ready_i |=> $stable(maint_op_o))
  `PNJ_ASSERT(maint_key_hold_a, maint_valid_o && !maint_ready_i |=> $stable(maint_key_o))
  `PNJ_ASSERT(one_accept_a, $onehot0(req_valid_i & req_ready_o))
  `PNJ_ASSERT(push_with_slot_a, wdata_o.valid |-> maint_valid_o && maint_ready_i && out_push_q)
  `PNJ_ASSUME_NEVER(start_with_done_a, cmd_start_i && cmd_done_i)
  `PNJ_ASSERT(rider_taken_once_a, $onehot0(rider_take_o))
  `PNJ_ASSERT(rider_with_carrier_a, (rider_take_o != '0) |-> accept && carrier_open)
  `PNJ_ASSERT(rider_other_memory_a,
              maint_valid_o && out_merged_q |-> (maint_op_o.rd_mem != maint_op_o.wr_mem))

endmodule
