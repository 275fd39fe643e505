`include "pnj_assert.svh"

module pnj_recirc
  import pnj_pkg::*;
#(
    parameter int unsigned MergeDepth = 8
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  slot_t s0_slot_i,
    output slot_t s1_slot_o,
    input  slot_t s10_slot_i,
    output slot_t done_slot_o,
    input  logic  issue_idle_i,
    output logic  bubble_o,
    output logic  recirc_o
);

  localparam int unsigned MergeCountWidth = $clog2(MergeDepth + 1);
  localparam int unsigned FrontCycles = 5;
  localparam int unsigned ComingWidth = $clog2(FrontCycles + 2);
  localparam int unsigned AfterWidth = 1 + ((MergeCountWidth > ComingWidth) ? MergeCountWidth : ComingWidth);

  logic                             s0_busy;
  logic                             merge_push;
  logic                             merge_waiting;
  logic                             merge_pop;
  slot_t                            merge_head;
  logic       [MergeCountWidth-1:0] merge_count;
  logic                             merge_push_ready;

  logic       [    FrontCycles-1:0] issue_idle_q;
  logic                             owed_q;
  logic       [    ComingWidth-1:0] idle_coming;
  logic       [     AfterWidth-1:0] merge_after;

  logic                             s10_walks;
  logic                             recirc_push;
  slot_t                            recirc_slot;

  slot_t                            s1_d;
  slot_kind_e                       s1_kind_q;
  slot_t                            s1_q;
  logic                             recirc_q;

  // split at the exit of s10
  assign s10_walks = (s10_slot_i.kind == SlotLookup)
      || (s10_slot_i.kind == SlotMaint && s10_slot_i.op.walk);
  assign recirc_push = s10_walks && !s10_slot_i.pass2 && (s10_slot_i.key.family == FamIpv6)
      && (s10_slot_i.next.fmt != FmtNone);

  always_comb begin
    recirc_slot = s10_slot_i;
    recirc_slot.pass2 = 1'b1;
    done_slot_o = s10_slot_i;
    if (recirc_push) begin
      done_slot_o.kind = SlotIdle;
    end
  end

  // merge into s1: a recirculation takes s1 in the cycle after it leaves s10, so it never waits
  assign s0_busy = s0_slot_i.kind != SlotIdle;
  assign merge_pop = merge_waiting && !recirc_push;
  assign merge_push = s0_busy && (recirc_push || merge_waiting);

  // owed idle slots
  // An idle slot is owed only when the idle slots on their way cannot empty the merge fifo. The
  // history covers the vrf table's two cycles and the root stage's three. An owed slot shows on
  // the scheduler's output two cycles after bubble_o, so owed_q covers the cycle between.
  always_comb begin
    idle_coming = ComingWidth'(owed_q) + ComingWidth'(issue_idle_i);
    for (int unsigned cycle = 0; cycle < FrontCycles - 1; cycle++) begin
      idle_coming += ComingWidth'(issue_idle_q[cycle]);
    end
  end

  assign merge_after = AfterWidth'(merge_count) + AfterWidth'(s0_busy);
  assign bubble_o = recirc_push && (merge_after > AfterWidth'(idle_coming));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_idle_q <= '1;
      owed_q <= 1'b0;
    end else begin
      issue_idle_q <= {issue_idle_q[FrontCycles-2:0], issue_idle_i};
      owed_q <= bubble_o;
    end
  end

  pnj_fifo #(
      .Depth        (MergeDepth),
      .T            (slot_t),
      .CreditChecked(1'b1)
  ) u_merge_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(merge_push),
      .push_ready_o(merge_push_ready),
      .push_data_i (s0_slot_i),
      .pop_valid_o (merge_waiting),
      .pop_ready_i (merge_pop),
      .pop_data_o  (merge_head),
      .count_o     (merge_count)
  );

  always_comb begin
    if (recirc_push) begin
      s1_d = recirc_slot;
    end else if (merge_waiting) begin
      s1_d = merge_head;
    end else begin
      s1_d = s0_slot_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_kind_q <= SlotIdle;
      recirc_q  <= 1'b0;
    end else begin
      s1_kind_q <= s1_d.kind;
      recirc_q  <= recirc_push && (s10_slot_i.kind == SlotLookup);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_d.kind != SlotIdle) begin
      s1_q <= s1_d;
    end
  end

  always_comb begin
    s1_slot_o = s1_q;
    s1_slot_o.kind = s1_kind_q;
  end

  assign recirc_o = recirc_q;

  `PNJ_ASSERT(merge_bound_a, merge_count <= MergeCountWidth'(MergeDepth))
  `PNJ_ASSERT(front_cycles_a, issue_idle_q[FrontCycles-1] == !s0_busy)
  `PNJ_ASSERT(merge_covered_a,
              merge_count <= MergeCountWidth'(idle_coming) + MergeCountWidth'(!s0_busy))
  `PNJ_ASSERT(merge_room_a, merge_push |-> merge_push_ready)
  `PNJ_ASSERT(merge_holds_work_a, merge_waiting |-> merge_head.kind != SlotIdle)
  `PNJ_ASSERT(pass2_is_ipv6_a,
              s10_slot_i.kind != SlotIdle && s10_slot_i.pass2 |-> s10_slot_i.key.family == FamIpv6)

endmodule
