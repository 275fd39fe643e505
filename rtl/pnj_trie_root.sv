`include "pnj_assert.svh"

module pnj_trie_root
  import pnj_pkg::*;
#(
    parameter bit Reduced = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  slot_t       slot_i,
    output slot_t       slot_o,
    input  wdata_push_t wdata_i,
    output logic        wdata_pop_o,
    output mret_t       ret_o,
    output perr_event_t perr_o
);

  localparam int unsigned Depth = alloc_depth(AllocRoot, Reduced);
  localparam int unsigned RamAddrWidth = $clog2(Depth);
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned ChunkBits = 64;
  localparam int unsigned NumChunks = (1 << RootStride) / ChunkBits;
  localparam int unsigned ChunkWidth = $clog2(NumChunks);
  localparam int unsigned ChunkPosWidth = $clog2(ChunkBits);
  localparam int unsigned CountBits = ChunkBits - 1;
  localparam int unsigned LenBits = $clog2(RootStride);
  localparam int unsigned Ipv4Width = 32;

  // stored word carries the allocator's free mark above the node
  typedef logic [RootWordWidth:0] root_word_t;

  // decode
  logic                                 lookup_like;
  logic                                 maint_op;
  logic                                 follow;
  logic                                 maint_rd;
  logic                                 maint_wr;
  ptr_t                                 access_addr;
  logic       [         RootStride-1:0] position;
  logic       [          CountBits-1:0] below;

  // memory
  root_word_t                           fifo_data;
  logic                                 fifo_valid;
  logic                                 fifo_ready;
  logic       [$clog2(FifoDepth+1)-1:0] fifo_count;
  logic                                 unused_fifo;
  logic                                 fifo_pop;
  logic                                 wdata_pop_q;
  root_word_t                           rdata;
  logic                                 rperr;

  // read cycle register
  slot_kind_e                           kind2_q;
  logic                                 follow2_q;
  logic                                 read2_q;
  slot_t                                slot2_q;
  ptr_t                                 addr2_q;
  logic       [         RootStride-1:0] position2_q;
  logic       [          CountBits-1:0] below2_q;

  // select cycle
  root_node_t                           node;
  logic       [         ChunkWidth-1:0] chunk;
  logic       [      ChunkPosWidth-1:0] chunk_pos;
  logic       [          ChunkBits-1:0] child_chunk;
  logic       [          ChunkBits-1:0] compact_chunk;
  logic                                 child_hit;
  logic                                 compact_hit;
  logic       [         RootStride-1:0] on_path;
  logic       [            LenBits-1:0] match_len;
  logic       [         RootStride-1:0] match_index;
  logic       [    (1<<RootStride)-1:0] internal_padded;
  logic       [          CountBits-1:0] internal_below;

  // count cycle register
  slot_kind_e                           kind3_q;
  logic                                 follow3_q;
  logic                                 perr3_q;
  slot_t                                slot3_q;
  logic                                 child_hit3_q;
  logic                                 compact_hit3_q;
  logic       [          CountBits-1:0] child_bits3_q;
  ptr_t                                 child_base3_q;
  logic                                 match3_q;
  logic       [            LenBits-1:0] match_len3_q;
  logic       [          CountBits-1:0] result_bits3_q;
  rptr_t                                result_base3_q;

  // count cycle
  ptr_t                                 child_ptr;
  rptr_t                                result;
  slot_t                                slot_d;

  // output registers
  slot_kind_e                           out_kind_q;
  slot_t                                out_slot_q;
  logic                                 ret_valid_q;
  mtag_t                                ret_mtag_q;
  ptr_t                                 ret_addr_q;
  logic                                 ret_walk_q;
  logic                                 ret_pass2_q;
  logic                                 ret_perr_q;
  root_word_t                           ret_data_q;
  logic                                 perr_valid_q;

  assign lookup_like = (slot_i.kind == SlotLookup) || (slot_i.kind == SlotMaint && slot_i.op.walk);
  assign maint_op = (slot_i.kind == SlotMaint) && !slot_i.op.walk;
  assign follow = lookup_like && (slot_i.next.fmt != FmtNone);
  assign maint_rd = maint_op && slot_i.op.rd_en && (slot_i.op.rd_mem == MemRoot);
  assign maint_wr = maint_op && slot_i.op.wr_en && (slot_i.op.wr_mem == MemRoot);

  always_comb begin
    if (maint_wr) begin
      access_addr = slot_i.op.wr_addr;
    end else if (maint_rd) begin
      access_addr = slot_i.op.rd_addr;
    end else begin
      access_addr = slot_i.next.ptr;
    end
  end

  // position from the first eight address bits
  assign position = (slot_i.key.family == FamIpv6) ? slot_i.key.addr[AddrWidth-1-:RootStride] :
      slot_i.key.addr[Ipv4Width-1-:RootStride];

  // the last bit of a chunk is below no position, so a count fits six bits
  always_comb begin
    for (int pos = 0; pos < CountBits; pos++) begin
      below[pos] = (pos < int'(position[ChunkPosWidth-1:0]));
    end
  end

  // root pool
  assign fifo_pop = maint_wr;

  pnj_fifo #(
      .Depth        (FifoDepth),
      .T            (root_word_t),
      .CreditChecked(1'b1)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wdata_i.valid && (wdata_i.mem == MemRoot)),
      .push_ready_o(fifo_ready),
      .push_data_i (wdata_i.data[RootWordWidth:0]),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_data),
      .count_o     (fifo_count)
  );

  assign unused_fifo = fifo_ready ^ (^fifo_count);

  pnj_ram_sp #(
      .Depth(Depth),
      .Width(RootWordWidth + 1)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (follow || maint_rd || maint_wr),
      .we_i     (maint_wr),
      .addr_i   (access_addr[RamAddrWidth-1:0]),
      .wdata_i  (fifo_data),
      .wpoison_i(1'b0),
      .rdata_o  (rdata),
      .rperr_o  (rperr)
  );

  // read cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind2_q <= SlotIdle;
      follow2_q <= 1'b0;
      read2_q <= 1'b0;
      wdata_pop_q <= 1'b0;
    end else begin
      kind2_q <= slot_i.kind;
      follow2_q <= follow;
      read2_q <= follow || maint_rd;
      wdata_pop_q <= fifo_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    slot2_q <= slot_i;
    addr2_q <= access_addr;
    position2_q <= position;
    below2_q <= below;
  end

  assign wdata_pop_o = wdata_pop_q;

  // select cycle: chunk, child bits and the longest internal prefix
  assign node = root_node_t'(rdata[RootWordWidth-1:0]);
  assign chunk = position2_q[RootStride-1-:ChunkWidth];
  assign chunk_pos = position2_q[ChunkPosWidth-1:0];
  assign child_chunk = node.child_map[chunk*ChunkBits+:ChunkBits];
  assign compact_chunk = node.compact_map[chunk*ChunkBits+:ChunkBits];
  assign child_hit = child_chunk[chunk_pos];
  assign compact_hit = compact_chunk[chunk_pos];

  function automatic logic [RootStride-1:0] internal_index(input int unsigned len,
                                                           input logic [RootStride-1:0] pos);
    return RootStride'((1 << len) - 1) + RootStride'(pos >> (RootStride - len));
  endfunction

  // bit 0 would be the /0, which lives in the VRF entry
  always_comb begin
    on_path = '0;
    for (int len = 1; len < RootStride; len++) begin
      on_path[len] = node.internal_map[internal_index(len, position2_q)];
    end
  end

  always_comb begin
    match_len = '0;
    for (int len = 1; len < RootStride; len++) begin
      if (on_path[len]) begin
        match_len = LenBits'(len);
      end
    end
  end

  assign match_index = internal_index(int'(match_len), position2_q);
  assign internal_padded = {1'b0, node.internal_map};

  always_comb begin
    for (int pos = 0; pos < CountBits; pos++) begin
      internal_below[pos] = (pos < int'(match_index[ChunkPosWidth-1:0]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind3_q   <= SlotIdle;
      follow3_q <= 1'b0;
    end else begin
      kind3_q   <= kind2_q;
      follow3_q <= follow2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    slot3_q <= slot2_q;
    perr3_q <= rperr;
    child_hit3_q <= child_hit;
    compact_hit3_q <= compact_hit;
    child_bits3_q <= child_chunk[CountBits-1:0] & below2_q &
        (compact_hit ? compact_chunk[CountBits-1:0] : ~compact_chunk[CountBits-1:0]);
    child_base3_q <= compact_hit ? node.compact_base[chunk] : node.wide_base[chunk];
    match3_q <= |on_path;
    match_len3_q <= match_len;
    result_bits3_q <= internal_padded[match_index[RootStride-1-:ChunkWidth]*ChunkBits+:CountBits] &
        internal_below;
    result_base3_q <= node.result_base[match_index[RootStride-1-:ChunkWidth]];
  end

  // count cycle
  pnj_trie_count #(
      .Width   (CountBits),
      .SumWidth(PtrWidth)
  ) u_child_count (
      .bits_i(child_bits3_q),
      .base_i(child_base3_q),
      .sum_o (child_ptr)
  );

  pnj_trie_count #(
      .Width   (CountBits),
      .SumWidth(ResultPtrWidth)
  ) u_result_count (
      .bits_i(result_bits3_q),
      .base_i(result_base3_q),
      .sum_o (result)
  );

  // a word with bad parity counts as empty
  always_comb begin
    slot_d = slot3_q;
    slot_d.kind = kind3_q;
    if (follow3_q) begin
      if (perr3_q) begin
        slot_d.next = '{fmt: FmtNone, ptr: '0};
        slot_d.perr = 1'b1;
      end else begin
        slot_d.next = '{fmt: FmtNone, ptr: '0};
        if (child_hit3_q) begin
          slot_d.next.fmt = compact_hit3_q ? FmtCompact : FmtWide;
          slot_d.next.ptr = child_ptr;
        end
        if (match3_q) begin
          slot_d.best = '{
              valid: 1'b1,
              len: len_t'(match_len3_q),
              is_inline: 1'b0,
              value: result
          };
        end
      end
    end
  end

  // returns and parity events leave with the word, a cycle ahead of the slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_kind_q   <= SlotIdle;
      ret_valid_q  <= 1'b0;
      perr_valid_q <= 1'b0;
    end else begin
      out_kind_q   <= slot_d.kind;
      ret_valid_q  <= read2_q && (kind2_q == SlotMaint);
      perr_valid_q <= follow2_q && (kind2_q == SlotLookup) && rperr;
    end
  end

  always_ff @(posedge clk_i) begin
    out_slot_q  <= slot_d;
    ret_mtag_q  <= slot2_q.op.mtag;
    ret_addr_q  <= addr2_q;
    ret_walk_q  <= slot2_q.op.walk;
    ret_pass2_q <= slot2_q.pass2;
    ret_perr_q  <= rperr;
    ret_data_q  <= rdata;
  end

  always_comb begin
    slot_o = out_slot_q;
    slot_o.kind = out_kind_q;
    ret_o = '0;
    ret_o.valid = ret_valid_q;
    ret_o.mtag = ret_mtag_q;
    ret_o.mem = MemRoot;
    ret_o.addr = ret_addr_q;
    ret_o.walk = ret_walk_q;
    ret_o.pass2 = ret_pass2_q;
    ret_o.fmt = FmtWide;
    ret_o.perr = ret_perr_q;
    ret_o.data = RetDataWidth'(ret_data_q);
    perr_o = '{valid: perr_valid_q, mem: MemRoot, addr: ret_addr_q};
  end

  `PNJ_ASSERT(walk_alone_a,
              slot_i.kind == SlotMaint && slot_i.op.walk |-> !slot_i.op.rd_en && !slot_i.op.wr_en)
  `PNJ_ASSERT(read_or_write_a, !(maint_rd && maint_wr))
  `PNJ_ASSERT(no_copy_read_a, maint_rd |-> !slot_i.op.rd_copy)
  `PNJ_ASSERT(fifo_write_a, maint_wr |-> slot_i.op.wr_src == WsrcFifo)
  `PNJ_ASSERT(fifo_pop_valid_a, fifo_pop |-> fifo_valid)
  `PNJ_ASSERT(addr_range_a, follow || maint_rd || maint_wr |-> 32'(access_addr) < Depth)
  `PNJ_ASSERT(ret_pulse_a, ret_valid_q |-> kind3_q == SlotMaint)
  `PNJ_ASSERT(perr_pulse_a, perr_valid_q |-> kind3_q == SlotLookup)

endmodule
