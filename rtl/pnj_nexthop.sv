`include "pnj_assert.svh"

module pnj_nexthop
  import pnj_pkg::*;
#(
    parameter bit Reduced = 1'b0
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               retire_valid_i,
    input  reorder_out_t       retire_i,
    output logic               room_o,
    output logic               rsp_valid_o,
    input  logic               rsp_ready_i,
    output lookup_rsp_t        rsp_o,
    output retire_t            mretire_o,
    input  wdata_push_t        wdata_i,
    output logic         [1:0] wdata_pop_o,
    output mret_t              ret_o,
    output perr_event_t        perr_o,
    output logic               sweep_done_o
);

  // stages, each one clock
  localparam int unsigned StageProduct = 0;
  localparam int unsigned StageMember = 1;
  localparam int unsigned StageOut = 2;
  localparam int unsigned PipeDepth = 3;

  localparam int unsigned OutputDepth = 8;
  localparam int unsigned WdataDepth = 4;
  localparam int unsigned ReserveWidth = $clog2(OutputDepth + 1);
  localparam int unsigned GroupCountWidth = GroupWordWidth - 1 - MemberPtrWidth;
  localparam int unsigned ProductWidth = HashWidth + GroupCountWidth;
  localparam int unsigned TripleWidth = HashWidth + 2;
  localparam int unsigned CountDigits = (GroupCountWidth - 1) / 2;
  localparam int unsigned MemberDepth = alloc_depth(AllocMember, Reduced);
  localparam int unsigned MemberAddrWidth = $clog2(MemberDepth);
  localparam int unsigned PerrAddrWidth =
      (MemberAddrWidth > GroupWidth) ? MemberAddrWidth : GroupWidth;
  localparam int unsigned PopGroup = 0;
  localparam int unsigned PopMember = 1;
  localparam len_t HostLenIpv4 = len_t'(32);
  localparam len_t HostLenIpv6 = len_t'(128);

  typedef logic [GroupWidth-1:0] group_index_t;
  typedef logic [GroupCountWidth-1:0] offset_t;
  typedef logic [MemberAddrWidth-1:0] member_addr_t;
  // member word with the allocator's free mark on top
  typedef logic [MemberWordWidth:0] member_word_t;
  typedef logic [NextHopWidth-1:0] next_hop_t;

  // slot as it moves through the resolver, filled in stage by stage
  typedef struct packed {
    logic lookup;
    tag_t tag;
    logic route_hit;
    result_t result;
    len_t match_len;
    hash_t hash;
    acl_result_t acl;
    logic perr;
    maint_op_t op;
    logic group_read;
    logic group_write;
    group_entry_t group;
    logic group_perr;
    offset_t offset;
    logic member_read;
    logic member_odd;
    member_addr_t member_addr;
  } stage_t;

  logic         [     PipeDepth-1:0] valid_q;
  stage_t                            stage_q           [  PipeDepth];
  stage_t                            entry;

  logic                              sweep_done_q;
  group_index_t                      sweep_addr_q;

  logic                              group_fifo_valid;
  logic         [GroupWordWidth-1:0] group_fifo_data;
  logic                              member_fifo_valid;
  member_word_t                      member_fifo_data;
  logic                              group_pop;
  logic                              member_pop;
  logic         [               1:0] wdata_pop_q;

  logic                              group_req;
  logic                              group_we;
  group_index_t                      group_addr;
  group_entry_t                      group_wdata;
  logic         [GroupWordWidth-1:0] group_rdata;
  logic                              group_rperr;
  group_entry_t                      group_word;

  // the low product bits are the fraction that the member choice drops
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [  ProductWidth-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [   TripleWidth-1:0] hash_triple_q;
  logic         [  ProductWidth-1:0] partial           [CountDigits];

  stage_t                            member_stage;
  member_ptr_t                       member_index;
  logic                              member_lookup;
  logic                              member_maint_read;
  logic                              member_write;
  logic                              member_read;
  member_addr_t                      read_addr;
  member_addr_t                      write_addr;
  logic                              member_req;
  member_addr_t                      member_ram_addr;
  logic                              member_ram_perr;

  // hash and offset are spent before the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                            out_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              lookup_out;
  logic                              maint_out;
  member_word_t                      member_rdata;
  logic                              member_rperr;
  next_hop_t                         member_hop;
  logic                              ecmp_miss;
  logic                              route_hit;
  lookup_rsp_t                       rsp_push;
  logic                              rsp_pop;
  logic                              rsp_push_ready;
  logic         [  ReserveWidth-1:0] rsp_count;

  logic                              lookup_in;
  logic         [     PipeDepth-1:0] stage_lookups;
  logic         [  ReserveWidth-1:0] reserved_q;
  logic         [  ReserveWidth-1:0] reserved_d;
  logic                              room_q;

  logic                              ret_valid_q;
  mtag_t                             ret_mtag_q;
  mem_id_t                           ret_mem_q;
  ptr_t                              ret_addr_q;
  logic                              ret_perr_q;
  member_word_t                      ret_data_q;
  logic                              mretire_valid_q;
  logic                              perr_valid_q;
  logic                              perr_group_q;
  logic         [ PerrAddrWidth-1:0] perr_addr_q;

  // slot decode; a host hit wins over the trie
  always_comb begin
    entry = '0;
    entry.lookup = (retire_i.kind == SlotLookup);
    entry.tag = retire_i.tag;
    entry.route_hit = retire_i.host.hit || retire_i.trie.hit;
    entry.result = retire_i.host.hit ? retire_i.host.result : retire_i.trie.result;
    entry.match_len = !retire_i.host.hit ? retire_i.trie.len :
        (retire_i.family == FamIpv6) ? HostLenIpv6 : HostLenIpv4;
    entry.hash = retire_i.hash;
    entry.acl = retire_i.acl;
    entry.perr = retire_i.trie.perr || retire_i.host.perr || retire_i.acl.perr;
    entry.op = retire_i.op;
    entry.group_read = entry.lookup ? (entry.route_hit && entry.result.ecmp) :
        (retire_i.op.rd_en && (retire_i.op.rd_mem == MemGroup));
    entry.group_write = !entry.lookup && retire_i.op.wr_en && (retire_i.op.wr_mem == MemGroup);
  end

  // stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[PipeDepth-2:0], retire_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[StageProduct] <= entry;
    hash_triple_q <= 3 * TripleWidth'(entry.hash);

    stage_q[StageMember] <= stage_q[StageProduct];
    stage_q[StageMember].group <= group_word;
    stage_q[StageMember].group_perr <= group_rperr && stage_q[StageProduct].group_read;
    stage_q[StageMember].offset <= product[ProductWidth-1-:GroupCountWidth];

    stage_q[StageOut] <= member_stage;
    stage_q[StageOut].member_read <= member_read;
    stage_q[StageOut].member_odd <= member_index[0];
    stage_q[StageOut].member_addr <= read_addr;
  end

  // group table sweep after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
      sweep_addr_q <= '0;
    end else if (!sweep_done_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == group_index_t'(GroupDepth - 1)) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  assign sweep_done_o = sweep_done_q;

  // write-data fifos; the update engine holds their credits, so fullness is not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  pnj_fifo #(
      .Depth        (WdataDepth),
      .T            (logic [GroupWordWidth-1:0]),
      .CreditChecked(1'b1)
  ) u_group_wdata (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wdata_i.valid && (wdata_i.mem == MemGroup)),
      .push_ready_o(),
      .push_data_i (wdata_i.data[GroupWordWidth-1:0]),
      .pop_valid_o (group_fifo_valid),
      .pop_ready_i (group_pop),
      .pop_data_o  (group_fifo_data),
      .count_o     ()
  );

  pnj_fifo #(
      .Depth        (WdataDepth),
      .T            (member_word_t),
      .CreditChecked(1'b1)
  ) u_member_wdata (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wdata_i.valid && (wdata_i.mem == MemMember)),
      .push_ready_o(),
      .push_data_i (wdata_i.data[MemberWordWidth:0]),
      .pop_valid_o (member_fifo_valid),
      .pop_ready_i (member_pop),
      .pop_data_o  (member_fifo_data),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign group_pop  = retire_valid_i && entry.group_write;
  assign member_pop = member_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_pop_q <= '0;
    end else begin
      wdata_pop_q[PopGroup]  <= group_pop;
      wdata_pop_q[PopMember] <= member_pop;
    end
  end

  assign wdata_pop_o = wdata_pop_q;

  // group read or write
  // The group ram is addressed straight from the reorder buffer's retirement register, which
  // leaves the decode and the address mux as the only logic ahead of the macro.
  always_comb begin
    group_addr = entry.result.value[GroupWidth-1:0];
    if (!sweep_done_q) begin
      group_addr = sweep_addr_q;
    end else if (entry.group_write) begin
      group_addr = group_index_t'(entry.op.wr_addr);
    end else if (!entry.lookup) begin
      group_addr = group_index_t'(entry.op.rd_addr);
    end
  end

  assign group_req = !sweep_done_q || (retire_valid_i && (entry.group_read || entry.group_write));
  assign group_we = !sweep_done_q || (retire_valid_i && entry.group_write);
  assign group_wdata = sweep_done_q ? group_entry_t'(group_fifo_data) : '0;

  pnj_ram_sp #(
      .Depth(GroupDepth),
      .Width(GroupWordWidth)
  ) u_group_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (group_req),
      .we_i     (group_we),
      .addr_i   (group_addr),
      .wdata_i  (group_wdata),
      .wpoison_i(1'b0),
      .rdata_o  (group_rdata),
      .rperr_o  (group_rperr)
  );

  // member choice
  // The multiply runs behind the group ram in the same cycle, so three times the hash is registered
  // a cycle early and the count is taken two bits at a time. Its top bit is set only for a count of
  // 64 and adds the hash shifted.
  assign group_word = group_entry_t'(group_rdata);

  always_comb begin
    product = '0;
    if (group_word.count[GroupCountWidth-1]) begin
      product = ProductWidth'(stage_q[StageProduct].hash) << (GroupCountWidth - 1);
    end
    for (int unsigned digit = 0; digit < CountDigits; digit++) begin
      case (group_word.count[2*digit+:2])
        2'd1: partial[digit] = ProductWidth'(stage_q[StageProduct].hash) << (2 * digit);
        2'd2: partial[digit] = ProductWidth'(stage_q[StageProduct].hash) << (2 * digit + 1);
        2'd3: partial[digit] = ProductWidth'(hash_triple_q) << (2 * digit);
        default: partial[digit] = '0;
      endcase
      product = product + partial[digit];
    end
  end

  // member read or write
  assign member_stage = stage_q[StageMember];
  assign member_index = member_stage.group.base + member_ptr_t'(member_stage.offset);
  assign member_lookup = valid_q[StageMember] && member_stage.lookup && member_stage.route_hit &&
      member_stage.result.ecmp && member_stage.group.valid && !member_stage.group_perr;
  assign member_maint_read = valid_q[StageMember] && !member_stage.lookup &&
      member_stage.op.rd_en && (member_stage.op.rd_mem == MemMember);
  assign member_write = valid_q[StageMember] && !member_stage.lookup && member_stage.op.wr_en &&
      (member_stage.op.wr_mem == MemMember);
  assign member_read = member_lookup || member_maint_read;
  assign read_addr = member_lookup ? member_addr_t'(member_index >> 1) :
      member_addr_t'(member_stage.op.rd_addr);
  assign write_addr = member_addr_t'(member_stage.op.wr_addr);

  // one bank: no slot reads and writes the member ram together
  assign member_req = member_read || member_write;
  assign member_ram_addr = member_write ? write_addr : read_addr;

  pnj_ram_sp #(
      .Depth(MemberDepth),
      .Width(MemberWordWidth + 1)
  ) u_member_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (member_req),
      .we_i     (member_write),
      .addr_i   (member_ram_addr),
      .wdata_i  (member_fifo_data),
      .wpoison_i(1'b0),
      .rdata_o  (member_rdata),
      .rperr_o  (member_ram_perr)
  );

  // response
  assign out_stage = stage_q[StageOut];
  assign lookup_out = valid_q[StageOut] && out_stage.lookup;
  assign maint_out = valid_q[StageOut] && !out_stage.lookup;
  assign member_rperr = member_ram_perr && out_stage.member_read;
  assign member_hop = out_stage.member_odd ? member_rdata[MemberWordWidth-1-:NextHopWidth] :
      member_rdata[NextHopWidth-1:0];
  assign ecmp_miss = out_stage.result.ecmp &&
      (!out_stage.group.valid || out_stage.group_perr || member_rperr);
  assign route_hit = out_stage.route_hit && !ecmp_miss;

  always_comb begin
    rsp_push = '0;
    rsp_push.tag = out_stage.tag;
    rsp_push.route_hit = route_hit;
    if (route_hit) begin
      rsp_push.next_hop  = out_stage.result.ecmp ? member_hop : out_stage.result.value;
      rsp_push.match_len = out_stage.match_len;
    end
    if (out_stage.acl.hit) begin
      rsp_push.acl_hit = 1'b1;
      rsp_push.acl_rule = out_stage.acl.rule;
      rsp_push.acl_action = out_stage.acl.action;
    end
    rsp_push.parity_error = out_stage.perr || out_stage.group_perr || member_rperr;
  end

  pnj_fifo #(
      .Depth        (OutputDepth),
      .T            (lookup_rsp_t),
      .CreditChecked(1'b1)
  ) u_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(lookup_out),
      .push_ready_o(rsp_push_ready),
      .push_data_i (rsp_push),
      .pop_valid_o (rsp_valid_o),
      .pop_ready_i (rsp_ready_i),
      .pop_data_o  (rsp_o),
      .count_o     (rsp_count)
  );

  // output room: fifo entries plus lookups still in the stages. the reorder buffer registers
  // its retirement, so one more lookup can arrive after room falls: keep a spare entry
  assign lookup_in = retire_valid_i && (retire_i.kind == SlotLookup);
  assign rsp_pop = rsp_valid_o && rsp_ready_i;
  assign reserved_d = reserved_q + ReserveWidth'(lookup_in) - ReserveWidth'(rsp_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      room_q <= 1'b0;
    end else begin
      reserved_q <= reserved_d;
      room_q <= (reserved_d + ReserveWidth'(2) <= ReserveWidth'(OutputDepth));
    end
  end

  assign room_o = room_q;

  // returns, retirement and parity events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
      mretire_valid_q <= 1'b0;
      perr_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= maint_out && (out_stage.group_read || out_stage.member_read);
      mretire_valid_q <= maint_out;
      perr_valid_q <= lookup_out && (out_stage.group_perr || member_rperr);
    end
  end

  always_ff @(posedge clk_i) begin
    ret_mtag_q <= out_stage.op.mtag;
    ret_mem_q <= out_stage.op.rd_mem;
    ret_addr_q <= out_stage.op.rd_addr;
    ret_perr_q <= out_stage.group_read ? out_stage.group_perr : member_rperr;
    ret_data_q <= out_stage.group_read ? member_word_t'(out_stage.group) : member_rdata;
    perr_group_q <= out_stage.group_perr;
    perr_addr_q <= out_stage.group_perr ? PerrAddrWidth'(out_stage.result.value[GroupWidth-1:0]) :
        PerrAddrWidth'(out_stage.member_addr);
  end

  always_comb begin
    ret_o = '0;
    ret_o.valid = ret_valid_q;
    ret_o.mtag = ret_mtag_q;
    ret_o.mem = ret_mem_q;
    ret_o.addr = ret_addr_q;
    ret_o.fmt = FmtNone;
    ret_o.perr = ret_perr_q;
    ret_o.data = RetDataWidth'(ret_data_q);
  end

  assign mretire_o = '{valid: mretire_valid_q, mtag: ret_mtag_q};
  assign perr_o = '{
          valid: perr_valid_q,
          mem: perr_group_q ? MemGroup : MemMember,
          addr: ptr_t'(perr_addr_q)
      };

  always_comb begin
    for (int unsigned stage = 0; stage < PipeDepth; stage++) begin
      stage_lookups[stage] = stage_q[stage].lookup;
    end
  end

  // slot protocol
  `PNJ_ASSUME_NEVER(retire_kind_a,
                    retire_valid_i && (retire_i.kind != SlotLookup) && (retire_i.kind != SlotMaint))
  `PNJ_ASSUME_NEVER(retire_in_sweep_a, retire_valid_i && !sweep_done_q)
  `PNJ_ASSERT(room_honoured_a, lookup_in |-> $past(room_o))
  `PNJ_ASSUME_NEVER(group_read_write_a, retire_valid_i && entry.group_read && entry.group_write)
  `PNJ_ASSUME_NEVER(group_wsrc_a,
                    retire_valid_i && entry.group_write && (retire_i.op.wr_src != WsrcFifo))
  `PNJ_ASSUME_NEVER(group_copy_a,
                    retire_valid_i && !entry.lookup && entry.group_read && retire_i.op.rd_copy)
  `PNJ_ASSUME_NEVER(
      group_write_range_a,
      retire_valid_i && entry.group_write && (retire_i.op.wr_addr >= ptr_t'(GroupDepth)))
  `PNJ_ASSUME_NEVER(
      group_read_range_a,
      retire_valid_i && !entry.lookup && entry.group_read && (retire_i.op.rd_addr >= ptr_t'(GroupDepth)))
  `PNJ_ASSUME_NEVER(member_read_write_a, member_write && member_read)
  `PNJ_ASSUME_NEVER(member_write_range_a,
                    member_write && (member_stage.op.wr_addr >= ptr_t'(MemberDepth)))
  `PNJ_ASSUME_NEVER(member_read_range_a,
                    member_maint_read && (member_stage.op.rd_addr >= ptr_t'(MemberDepth)))
  `PNJ_ASSUME_NEVER(member_wsrc_a, member_write && (member_stage.op.wr_src != WsrcFifo))
  `PNJ_ASSUME_NEVER(member_copy_a, member_maint_read && member_stage.op.rd_copy)
  `PNJ_ASSERT(member_lookup_range_a, member_lookup |-> (32'(member_index >> 1) < MemberDepth))

  // write-data fifos hold the word of every write slot
  `PNJ_ASSERT(group_wdata_present_a, group_pop |-> group_fifo_valid)
  `PNJ_ASSERT(member_wdata_present_a, member_pop |-> member_fifo_valid)

  // the response fifo never overflows and its head holds
  `PNJ_ASSERT(rsp_room_a, lookup_out |-> rsp_push_ready)
  `PNJ_ASSERT(reserved_count_a, reserved_q == rsp_count + ReserveWidth'(unsigned'($countones
              (valid_q & stage_lookups))))
  `PNJ_ASSERT(rsp_hold_a, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))

endmodule
