`include "pnj_assert.svh"

module pnj_trie_stage
  import pnj_pkg::*;
#(
    parameter int unsigned Stage   = 1,
    parameter bit          Reduced = 1'b0
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  slot_t             slot_i,
    output slot_t             slot_o,
    input  wdata_push_t       wdata_i,
    output logic        [1:0] wdata_pop_o,
    output mret_t             ret_o,
    output perr_event_t       perr_o
);

  localparam int unsigned WideDepth = alloc_depth(AllocWideBase + Stage - 1, Reduced);
  localparam int unsigned CompactDepth = alloc_depth(AllocCompactBase + Stage - 1, Reduced);
  localparam mem_id_t WideMem = wide_mem(Stage);
  localparam mem_id_t CompactMem = compact_mem(Stage);
  localparam int unsigned FirstOffset = stage_offset(Stage);
  localparam int unsigned SecondOffset = stage_offset(Stage + NumStages);
  localparam int unsigned Ipv4Width = 32;
  localparam bit Ipv4Stage = (FirstOffset <= Ipv4Width);
  localparam int unsigned Ipv4Offset = Ipv4Stage ? FirstOffset : Ipv4Width;
  localparam int unsigned Positions = 1 << Stride;
  localparam int unsigned HeapBits = Positions - 1;
  localparam int unsigned LenBits = $clog2(Stride);
  localparam int unsigned TailLenBits = $clog2(TailBits + 1);

  // stored words carry the allocator's free mark above the node
  localparam int unsigned WideStored = WideWordWidth + 1;
  localparam int unsigned CompactStored = CompactWordWidth + 1;

  typedef struct packed {
    logic perr;
    logic [WideStored-1:0] data;
  } copy_word_t;

  // lookup and maintenance decode
  logic                              lookup_like;
  logic                              maint_op;
  logic                              depth_reads;
  logic                              follow_wide;
  logic                              follow_compact;
  logic                              maint_rd_wide;
  logic                              maint_rd_compact;
  logic                              maint_wr_wide;
  logic                              maint_wr_compact;
  logic                              any_read;
  ptr_t                              read_addr;

  // address chunk and masks
  logic       [        TailBits-1:0] window;
  logic       [          Stride-1:0] chunk;
  logic       [       Positions-1:0] below;
  logic       [        HeapBits-1:0] level_below;

  // copy register
  logic                              copy_read;
  copy_word_t                        copy_newest_q;
  copy_word_t                        copy_second_q;
  logic                              copy_newest_wide_q;
  logic                              copy_second_wide_q;
  copy_word_t                        copy_source;
  logic                              copy_source_wide;
  copy_word_t                        read_word;

  // memories
  logic                              wide_pop;
  logic                              compact_pop;
  logic       [      WideStored-1:0] wide_rdata;
  logic                              wide_rperr;
  logic       [   CompactStored-1:0] compact_rdata;
  logic                              compact_rperr;
  logic       [                 1:0] wdata_pop_q;

  // read cycle register
  slot_kind_e                        kind_q;
  logic                              follow_q;
  logic                              read_q;
  logic                              read_wide_q;
  logic                              copy_read_q;
  slot_t                             slot_q;
  ptr_t                              read_addr_q;
  logic       [          Stride-1:0] chunk_q;
  logic       [        TailBits-1:0] window_q;
  logic       [       Positions-1:0] below_q;
  logic       [        HeapBits-1:0] level_below_q;

  // node decode
  wide_node_t                        wide_word;
  logic                              compact_form;
  logic       [CompactWordWidth-1:0] compact_word;
  node_ref_t                         wide_next;
  logic                              wide_match;
  logic       [         LenBits-1:0] wide_len;
  rptr_t                             wide_result;
  node_ref_t                         compact_next;
  logic                              compact_match;
  logic       [     TailLenBits-1:0] compact_len;
  result_t                           compact_result;
  len_t                              offset;
  slot_t                             slot_d;

  // output registers
  slot_kind_e                        out_kind_q;
  slot_t                             out_slot_q;
  logic                              ret_valid_q;
  mtag_t                             ret_mtag_q;
  logic                              ret_wide_q;
  ptr_t                              ret_addr_q;
  logic                              ret_walk_q;
  logic                              ret_pass2_q;
  copy_word_t                        ret_word_q;
  logic                              perr_valid_q;

  assign lookup_like = (slot_i.kind == SlotLookup) || (slot_i.kind == SlotMaint && slot_i.op.walk);
  assign maint_op = (slot_i.kind == SlotMaint) && !slot_i.op.walk;

  // IPv4 goes no deeper than depth 5 and never takes a second pass
  assign depth_reads = (slot_i.key.family == FamIpv6) || (Ipv4Stage && !slot_i.pass2);
  assign follow_wide = lookup_like && depth_reads && (slot_i.next.fmt == FmtWide);
  assign follow_compact = lookup_like && depth_reads && (slot_i.next.fmt == FmtCompact);

  assign maint_rd_wide = maint_op && slot_i.op.rd_en && (slot_i.op.rd_mem == WideMem);
  assign maint_rd_compact = maint_op && slot_i.op.rd_en && (slot_i.op.rd_mem == CompactMem);
  assign maint_wr_wide = maint_op && slot_i.op.wr_en && (slot_i.op.wr_mem == WideMem);
  assign maint_wr_compact = maint_op && slot_i.op.wr_en && (slot_i.op.wr_mem == CompactMem);
  assign any_read = follow_wide || follow_compact || maint_rd_wide || maint_rd_compact;
  assign read_addr = lookup_like ? slot_i.next.ptr : slot_i.op.rd_addr;

  // bits from the stage offset, zero past the end of the address
  function automatic logic [TailBits-1:0] bits_from(input addr_t addr, input int unsigned width,
                                                    input int unsigned start);
    return TailBits'({addr, TailBits'(0)} >> (width - start));
  endfunction

  always_comb begin
    if (slot_i.key.family == FamIpv4) begin
      window = bits_from(slot_i.key.addr, Ipv4Width, Ipv4Offset);
    end else if (slot_i.pass2) begin
      window = bits_from(slot_i.key.addr, AddrWidth, SecondOffset);
    end else begin
      window = bits_from(slot_i.key.addr, AddrWidth, FirstOffset);
    end
  end

  assign chunk = window[TailBits-1-:Stride];

  always_comb begin
    for (int pos = 0; pos < Positions; pos++) begin
      below[pos] = (pos < int'(chunk));
    end
    for (int len = 0; len < Stride; len++) begin
      for (int value = 0; value < (1 << len); value++) begin
        level_below[(1<<len)-1+value] = (value < (int'(chunk) >> (Stride - len)));
      end
    end
  end

  // A copy write takes the register only. The word of a copy read reaches the register at the
  // end of the cycle after the read, so the updater never writes the newest word in that cycle.
  assign copy_read = (maint_rd_wide || maint_rd_compact) && slot_i.op.rd_copy;
  assign copy_source = (slot_i.op.wr_src == WsrcCopyPrev) ? copy_second_q : copy_newest_q;
  assign copy_source_wide = (slot_i.op.wr_src == WsrcCopyPrev) ? copy_second_wide_q :
      copy_newest_wide_q;

  pnj_stage_mem #(
      .Depth(WideDepth),
      .Width(WideStored),
      .Mem  (WideMem)
  ) u_wide (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wdata_i    (wdata_i),
      .pop_o      (wide_pop),
      .rd_i       (follow_wide || maint_rd_wide),
      .rd_addr_i  (read_addr),
      .wr_i       (maint_wr_wide),
      .wr_addr_i  (slot_i.op.wr_addr),
      .wr_fifo_i  (slot_i.op.wr_src == WsrcFifo),
      .wr_data_i  (copy_source.data),
      .wr_poison_i(copy_source.perr),
      .rdata_o    (wide_rdata),
      .rperr_o    (wide_rperr)
  );

  pnj_stage_mem #(
      .Depth(CompactDepth),
      .Width(CompactStored),
      .Mem  (CompactMem)
  ) u_compact (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wdata_i    (wdata_i),
      .pop_o      (compact_pop),
      .rd_i       (follow_compact || maint_rd_compact),
      .rd_addr_i  (read_addr),
      .wr_i       (maint_wr_compact),
      .wr_addr_i  (slot_i.op.wr_addr),
      .wr_fifo_i  (slot_i.op.wr_src == WsrcFifo),
      .wr_data_i  (copy_source.data[CompactStored-1:0]),
      .wr_poison_i(copy_source.perr),
      .rdata_o    (compact_rdata),
      .rperr_o    (compact_rperr)
  );

  // read cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= SlotIdle;
      follow_q <= 1'b0;
      read_q <= 1'b0;
      read_wide_q <= 1'b0;
      copy_read_q <= 1'b0;
      wdata_pop_q <= '0;
    end else begin
      kind_q <= slot_i.kind;
      follow_q <= follow_wide || follow_compact;
      read_q <= any_read;
      read_wide_q <= follow_wide || maint_rd_wide;
      copy_read_q <= copy_read;
      wdata_pop_q <= {compact_pop, wide_pop};
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot_i;
    read_addr_q <= read_addr;
    chunk_q <= chunk;
    window_q <= window;
    below_q <= below;
    level_below_q <= level_below;
  end

  assign wdata_pop_o = wdata_pop_q;

  // count and add cycle
  always_comb begin
    read_word.perr = read_wide_q ? wide_rperr : compact_rperr;
    read_word.data = read_wide_q ? wide_rdata : WideStored'(compact_rdata);
  end

  // the register shifts as a copy read passes the ram, and the word arriving then goes straight
  // to the second place
  always_ff @(posedge clk_i) begin
    if (copy_read) begin
      copy_second_q <= copy_read_q ? read_word : copy_newest_q;
      copy_second_wide_q <= copy_newest_wide_q;
      copy_newest_wide_q <= maint_rd_wide;
    end else if (copy_read_q) begin
      copy_newest_q <= read_word;
    end
  end

  // compact form in a wide word
  // The mux stands only ahead of the compact decoder, to keep it off the wide count path, which is
  // the slowest of the stage.
  assign wide_word = wide_node_t'(wide_rdata[WideWordWidth-1:0]);
  assign compact_form = read_wide_q && wide_word.compact_form;
  assign compact_word = compact_form ? wide_rdata[CompactWordWidth-1:0] :
      compact_rdata[CompactWordWidth-1:0];

  pnj_trie_wide u_wide_node (
      .node_i       (wide_word),
      .chunk_i      (chunk_q),
      .below_i      (below_q),
      .level_below_i(level_below_q),
      .next_o       (wide_next),
      .match_o      (wide_match),
      .match_len_o  (wide_len),
      .result_o     (wide_result)
  );

  pnj_trie_compact u_compact_node (
      .word_i     (compact_word),
      .chunk_i    (chunk_q),
      .window_i   (window_q),
      .next_o     (compact_next),
      .match_o    (compact_match),
      .match_len_o(compact_len),
      .result_o   (compact_result)
  );

  assign offset = slot_q.pass2 ? len_t'(SecondOffset) : len_t'(FirstOffset);

  // a word with bad parity counts as empty
  always_comb begin
    slot_d = slot_q;
    slot_d.kind = kind_q;
    if (follow_q) begin
      if (read_word.perr) begin
        slot_d.next = '{fmt: FmtNone, ptr: '0};
        slot_d.perr = 1'b1;
      end else if (read_wide_q && !compact_form) begin
        slot_d.next = wide_next;
        if (wide_match) begin
          slot_d.best = '{
              valid: 1'b1,
              len: offset + len_t'(wide_len),
              is_inline: 1'b0,
              value: wide_result
          };
        end
      end else begin
        slot_d.next = compact_next;
        if (compact_match) begin
          slot_d.best = '{
              valid: 1'b1,
              len: offset + len_t'(compact_len),
              is_inline: 1'b1,
              value: rptr_t'(compact_result)
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_kind_q   <= SlotIdle;
      ret_valid_q  <= 1'b0;
      perr_valid_q <= 1'b0;
    end else begin
      out_kind_q   <= slot_d.kind;
      ret_valid_q  <= read_q && (kind_q == SlotMaint);
      perr_valid_q <= follow_q && (kind_q == SlotLookup) && read_word.perr;
    end
  end

  always_ff @(posedge clk_i) begin
    out_slot_q  <= slot_d;
    ret_mtag_q  <= slot_q.op.mtag;
    ret_wide_q  <= read_wide_q;
    ret_addr_q  <= read_addr_q;
    ret_walk_q  <= slot_q.op.walk;
    ret_pass2_q <= slot_q.pass2;
    ret_word_q  <= read_word;
  end

  always_comb begin
    slot_o = out_slot_q;
    slot_o.kind = out_kind_q;
    ret_o = '0;
    ret_o.valid = ret_valid_q;
    ret_o.mtag = ret_mtag_q;
    ret_o.mem = ret_wide_q ? WideMem : CompactMem;
    ret_o.addr = ret_addr_q;
    ret_o.walk = ret_walk_q;
    ret_o.pass2 = ret_pass2_q;
    ret_o.fmt = ret_wide_q ? FmtWide : FmtCompact;
    ret_o.perr = ret_word_q.perr;
    ret_o.data = RetDataWidth'(ret_word_q.data);
    perr_o = '{valid: perr_valid_q, mem: ret_o.mem, addr: ret_addr_q};
  end

  `PNJ_ASSERT(walk_alone_a,
              slot_i.kind == SlotMaint && slot_i.op.walk |-> !slot_i.op.rd_en && !slot_i.op.wr_en)
  `PNJ_ASSERT(
      write_source_a,
      maint_wr_wide || maint_wr_compact |-> slot_i.op.wr_src inside {WsrcFifo, WsrcCopyLast, WsrcCopyPrev})
  `PNJ_ASSERT(
      copy_newest_filled_a,
      (maint_wr_wide || maint_wr_compact) && slot_i.op.wr_src == WsrcCopyLast |-> !copy_read_q)
  `PNJ_ASSERT(
      copy_same_memory_a,
      (maint_wr_wide || maint_wr_compact) && slot_i.op.wr_src != WsrcFifo |-> copy_source_wide == maint_wr_wide)
  `PNJ_ASSERT(
      vacant_no_child_a,
      follow_q && !read_word.perr && read_wide_q && !compact_form && !wide_word.child_map[chunk_q] |-> slot_d.next.fmt == FmtNone)
  `PNJ_ASSERT(
      child_format_a,
      follow_q && !read_word.perr && read_wide_q && !compact_form && wide_word.child_map[chunk_q] |-> slot_d.next.fmt == (wide_word.compact_map[chunk_q] ? FmtCompact : FmtWide))
  `PNJ_ASSERT(ret_pulse_a, ret_valid_q |-> out_kind_q == SlotMaint)
  `PNJ_ASSERT(perr_pulse_a, perr_valid_q |-> out_kind_q == SlotLookup && out_slot_q.perr)

endmodule
