`include "pnj_assert.svh"

module pnj_sched
  import pnj_pkg::*;
#(
    parameter int unsigned InputDepth = 16
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              sweep_done_i,
    input  logic              req_valid_i,
    output logic              req_ready_o,
    input  lookup_req_t       req_i,
    input  logic              maint_valid_i,
    output logic              maint_ready_o,
    input  maint_op_t         maint_op_i,
    input  key_t              maint_key_i,
    input  logic              bubble_i,
    input  logic              credit_i,
    input  logic        [7:0] maint_share_i,
    input  hash_t             hash_seed_i,
    output slot_t             slot_o,
    output admit_t            admit_o,
    output logic              lookup_accept_o,
    output logic              stall_o
);

  localparam int unsigned MaintDepth = 2;
  localparam int unsigned CreditWidth = $clog2(ReorderDepth + 1);
  localparam int unsigned ShareWidth = 8;
  localparam int unsigned Ipv4Width = 32;
  localparam int unsigned HashDataWidth = 2 * AddrWidth + ProtoWidth + 2 * PortWidth;
  localparam int unsigned LookupCountWidth = $clog2(InputDepth + 1);
  localparam int unsigned MaintCountWidth = $clog2(MaintDepth + 1);

  typedef struct packed {
    maint_op_t op;
    key_t      key;
  } maint_entry_t;

  typedef struct packed {
    tag_t                 tag;
    vrf_t                 vrf;
    family_e              family;
    addr_t                dst_addr;
    logic [DscpWidth-1:0] dscp;
  } route_part_t;

  typedef struct packed {
    addr_t                 src_addr;
    logic [ProtoWidth-1:0] protocol;
    logic [PortWidth-1:0]  src_port;
    logic [PortWidth-1:0]  dst_port;
    hash_t                 flow_hash;
  } flow_part_t;

  lookup_req_t                         lookup_head;
  route_part_t                         route_entry;
  route_part_t                         route_head;
  flow_part_t                          flow_entry;
  flow_part_t                          flow_head;
  logic                                lookup_push_ready;
  logic                                flow_push_ready;
  logic                                flow_waiting;
  logic                                lookup_queued;
  logic                                lookup_waiting;
  logic                                lookup_pop;
  logic                                lookup_bypass;
  logic         [LookupCountWidth-1:0] lookup_count;
  logic         [LookupCountWidth-1:0] flow_count;
  logic                                req_stalled;
  logic                                maint_stalled;
  maint_entry_t                        maint_entry;
  maint_entry_t                        maint_head;
  logic                                maint_push_ready;
  logic                                maint_waiting;
  logic                                maint_pop;
  logic         [ MaintCountWidth-1:0] maint_count;

  logic                                bubble_owed_q;
  logic         [     CreditWidth-1:0] credits_q;
  logic         [     CreditWidth-1:0] credits_d;
  seq_t                                seq_q;
  logic         [      ShareWidth-1:0] since_maint_q;
  logic         [      ShareWidth-1:0] since_maint_d;
  logic                                maint_forced;
  slot_kind_e                          issue_kind;
  logic                                issue;

  logic         [   HashDataWidth-1:0] low_data;
  logic         [   HashDataWidth-1:0] high_data;
  hash_t                               low_hash;
  hash_t                               high_hash;
  hash_t                               flow_hash;
  hash_t                               seed_hash;
  hash_t                               arrival_hash;
  hash_t                               hash;

  admit_t                              admit_d;
  slot_kind_e                          kind_q;
  admit_t                              admit_q;

  // input queues
  assign req_ready_o = sweep_done_i && lookup_push_ready;
  assign req_stalled = req_valid_i && !req_ready_o;
  assign maint_stalled = maint_valid_i && !maint_ready_o;
  assign lookup_accept_o = req_valid_i && req_ready_o;
  assign stall_o = req_stalled && sweep_done_i;

  // The request waits in two fifos popped together, because synthesis keeps no array over
  // 4096 bits in flops and a whole request is 331 bits wide.
  assign route_entry = '{
          tag: req_i.tag,
          vrf: req_i.vrf,
          family: req_i.family,
          dst_addr: req_i.dst_addr,
          dscp: req_i.dscp
      };
  assign flow_entry = '{
          src_addr: req_i.src_addr,
          protocol: req_i.protocol,
          src_port: req_i.src_port,
          dst_port: req_i.dst_port,
          flow_hash: arrival_hash
      };

  pnj_fifo #(
      .Depth(InputDepth),
      .T    (route_part_t)
  ) u_route_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_valid_i && sweep_done_i && !lookup_bypass),
      .push_ready_o(lookup_push_ready),
      .push_data_i (route_entry),
      .pop_valid_o (lookup_queued),
      .pop_ready_i (lookup_pop),
      .pop_data_o  (route_head),
      .count_o     (lookup_count)
  );

  pnj_fifo #(
      .Depth(InputDepth),
      .T    (flow_part_t)
  ) u_flow_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_valid_i && sweep_done_i && !lookup_bypass),
      .push_ready_o(flow_push_ready),
      .push_data_i (flow_entry),
      .pop_valid_o (flow_waiting),
      .pop_ready_i (lookup_pop),
      .pop_data_o  (flow_head),
      .count_o     (flow_count)
  );

  // A request that finds both fifos empty is issued from the port in the cycle it is accepted,
  // and enters the fifos only when the slot goes to someone else.
  always_comb begin
    if (lookup_queued) begin
      lookup_head.tag = route_head.tag;
      lookup_head.vrf = route_head.vrf;
      lookup_head.family = route_head.family;
      lookup_head.src_addr = flow_head.src_addr;
      lookup_head.dst_addr = route_head.dst_addr;
      lookup_head.protocol = flow_head.protocol;
      lookup_head.src_port = flow_head.src_port;
      lookup_head.dst_port = flow_head.dst_port;
      lookup_head.dscp = route_head.dscp;
    end else begin
      lookup_head = req_i;
    end
  end

  assign lookup_waiting = lookup_queued || lookup_accept_o;

  assign maint_ready_o = sweep_done_i && maint_push_ready;
  assign maint_entry = '{op: maint_op_i, key: maint_key_i};

  pnj_fifo #(
      .Depth(MaintDepth),
      .T    (maint_entry_t)
  ) u_maint_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(maint_valid_i && sweep_done_i),
      .push_ready_o(maint_push_ready),
      .push_data_i (maint_entry),
      .pop_valid_o (maint_waiting),
      .pop_ready_i (maint_pop),
      .pop_data_o  (maint_head),
      .count_o     (maint_count)
  );

  // admission choice
  assign maint_forced = (maint_share_i != '0)
      && ({1'b0, since_maint_q} + 1'b1 >= {1'b0, maint_share_i});

  always_comb begin
    issue_kind = SlotIdle;
    if (!bubble_owed_q && credits_q != '0) begin
      if (maint_waiting && (maint_forced || !lookup_waiting)) begin
        issue_kind = SlotMaint;
      end else if (lookup_waiting) begin
        issue_kind = SlotLookup;
      end
    end
  end

  assign issue = issue_kind != SlotIdle;
  assign lookup_pop = issue_kind == SlotLookup && lookup_queued;
  assign lookup_bypass = issue_kind == SlotLookup && !lookup_queued;
  assign maint_pop = issue_kind == SlotMaint;

  // ecmp hash
  // The crc is linear in seed and message, so the two parts have trees of their own. Both are
  // added as a request arrives, because a HASH_SEED write applies by acceptance and a queued
  // request keeps the seed of its own cycle. The upper address bits have a tree of their own that
  // the family gates at the end, to keep the family's fan-out off the front of the trees.
  assign low_data = {
    (AddrWidth - Ipv4Width)'(0),
    req_i.dst_addr[Ipv4Width-1:0],
    (AddrWidth - Ipv4Width)'(0),
    req_i.src_addr[Ipv4Width-1:0],
    req_i.protocol,
    req_i.src_port,
    req_i.dst_port
  };
  assign high_data = {
    req_i.dst_addr[AddrWidth-1:Ipv4Width],
    Ipv4Width'(0),
    req_i.src_addr[AddrWidth-1:Ipv4Width],
    (Ipv4Width + ProtoWidth + 2 * PortWidth)'(0)
  };

  pnj_crc16 #(
      .DataWidth(HashDataWidth)
  ) u_low_hash (
      .seed_i('0),
      .data_i(low_data),
      .crc_o (low_hash)
  );

  pnj_crc16 #(
      .DataWidth(HashDataWidth)
  ) u_high_hash (
      .seed_i('0),
      .data_i(high_data),
      .crc_o (high_hash)
  );

  assign flow_hash = (req_i.family == FamIpv6) ? low_hash ^ high_hash : low_hash;

  pnj_crc16 #(
      .DataWidth(HashDataWidth)
  ) u_seed_hash (
      .seed_i(hash_seed_i),
      .data_i('0),
      .crc_o (seed_hash)
  );

  assign arrival_hash = flow_hash ^ seed_hash;
  assign hash = lookup_queued ? flow_head.flow_hash : arrival_hash;

  // admission record, which also carries the slot's key and op
  always_comb begin
    admit_d = '0;
    admit_d.kind = issue_kind;
    admit_d.seq = seq_q;
    if (issue_kind == SlotMaint) begin
      admit_d.req.vrf = maint_head.key.vrf;
      admit_d.req.family = maint_head.key.family;
      admit_d.req.dst_addr = maint_head.key.addr;
      admit_d.op = maint_head.op;
    end else begin
      admit_d.req  = lookup_head;
      admit_d.hash = hash;
    end
  end

  // counters
  assign credits_d = credits_q + CreditWidth'(credit_i) - CreditWidth'(issue);
  always_comb begin
    if (maint_pop) begin
      since_maint_d = '0;
    end else if (since_maint_q == '1) begin
      since_maint_d = since_maint_q;
    end else begin
      since_maint_d = since_maint_q + 1'b1;
    end
  end

  // A bubble is paid in the cycle after bubble_i because an owed bubble outranks every other
  // choice and needs no credit, so one flag holds the whole count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bubble_owed_q <= 1'b0;
      credits_q <= CreditWidth'(ReorderDepth);
      seq_q <= '0;
      since_maint_q <= '0;
      kind_q <= SlotIdle;
    end else begin
      bubble_owed_q <= bubble_i;
      credits_q <= credits_d;
      seq_q <= seq_q + SeqWidth'(issue);
      since_maint_q <= since_maint_d;
      kind_q <= issue_kind;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      admit_q <= admit_d;
    end
  end

  always_comb begin
    slot_o = '0;
    slot_o.kind = kind_q;
    slot_o.seq = admit_q.seq;
    slot_o.key = '{vrf: admit_q.req.vrf, family: admit_q.req.family, addr: admit_q.req.dst_addr};
    slot_o.op = admit_q.op;
    admit_o = admit_q;
    admit_o.kind = kind_q;
  end

  // handshakes
  // A lookup sender may lower req_valid_i before its transfer, so no hold is asserted on it.
  `PNJ_ASSERT(maint_hold_a, maint_stalled |=> maint_valid_i && $stable(maint_entry))
  `PNJ_ASSERT(sweep_done_kept_a, sweep_done_i |=> sweep_done_i)

  // credits and queues
  `PNJ_ASSERT(credit_bound_a, credits_q <= CreditWidth'(ReorderDepth))
  `PNJ_ASSERT(credit_spent_a, issue |-> credits_q != '0)
  `PNJ_ASSERT(lookup_count_a, lookup_count <= LookupCountWidth'(InputDepth))
  `PNJ_ASSERT(
      fifos_together_a,
      flow_count == lookup_count && flow_waiting == lookup_queued && flow_push_ready == lookup_push_ready)
  `PNJ_ASSERT(maint_count_a, maint_count <= MaintCountWidth'(MaintDepth))
  `PNJ_ASSERT(bubble_paid_a, bubble_owed_q |-> issue_kind == SlotIdle)
  `PNJ_ASSERT(idle_before_sweep_a, !sweep_done_i |-> issue_kind == SlotIdle)

endmodule
