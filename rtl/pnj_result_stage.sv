`include "pnj_assert.svh"

module pnj_result_stage
  import pnj_pkg::*;
#(
    parameter bit Reduced = 1'b0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  slot_t        slot_i,
    output logic         entry_valid_o,
    output seq_t         entry_seq_o,
    output trie_result_t entry_o,
    input  wdata_push_t  wdata_i,
    output logic         wdata_pop_o,
    output mret_t        ret_o,
    output perr_event_t  perr_o
);

  localparam int unsigned Depth = alloc_depth(AllocResult, Reduced);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = Depth / NumBanks;
  localparam int unsigned WordAddrWidth = $clog2(Depth);
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned WdataDepth = 16;
  localparam int unsigned WdataCountWidth = $clog2(WdataDepth + 1);

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  // half-word sources of a fifo write
  typedef enum logic [2:0] {
    HalfData     = 3'd0,
    HalfLastEven = 3'd1,
    HalfLastOdd  = 3'd2,
    HalfPrevEven = 3'd3,
    HalfPrevOdd  = 3'd4
  } half_src_e;

  // stored word, with the allocator's free mark above the results
  typedef struct packed {
    logic    free;
    result_t odd;
    result_t even;
  } word_t;

  typedef struct packed {
    half_src_e odd_src;
    half_src_e even_src;
    word_t     word;
  } wdata_entry_t;

  localparam int unsigned EntryWidth = $bits(wdata_entry_t);

  typedef struct packed {
    logic  perr;
    word_t word;
  } copy_word_t;

  // half of a written word, with the parity state of its source
  typedef struct packed {
    logic    perr;
    result_t value;
  } half_t;

  typedef struct packed {
    seq_t  seq;
    logic  pass2;
    best_t best;
    logic  perr;
    mtag_t mtag;
  } held_t;

  // request decode
  logic                               walks;
  logic                               lookup_read;
  logic                               maint_read;
  logic                               maint_write;
  logic                               copy_read;
  logic                               read;
  ptr_t                               read_ptr;
  word_addr_t                         read_word;
  word_addr_t                         write_word;
  logic                               read_bank;
  logic                               write_bank;

  // write data
  logic                               wdata_push;
  logic                               wdata_push_ready;
  logic                               wdata_pop;
  wdata_entry_t                       wdata_head;
  logic                               wdata_waiting;
  logic         [WdataCountWidth-1:0] wdata_count;
  copy_word_t                         write_word_data;
  copy_word_t                         copy_newest_q;
  copy_word_t                         copy_second_q;
  half_t        [                3:0] copy_halves;
  half_t                              odd_half;
  half_t                              even_half;

  // banks
  logic         [       NumBanks-1:0] bank_read;
  logic         [       NumBanks-1:0] bank_write;
  word_t        [       NumBanks-1:0] bank_rdata;
  logic         [       NumBanks-1:0] bank_rperr;

  // read stage
  slot_kind_e                         kind_q;
  held_t                              slot_q;
  logic                               lookup_read_q;
  logic                               maint_read_q;
  logic                               copy_read_q;
  logic                               read_bank_q;
  word_addr_t                         read_word_q;
  word_t                              rdata;
  logic                               rperr;
  result_t                            read_result;

  // outputs
  trie_result_t                       entry_d;
  logic                               entry_valid_q;
  seq_t                               entry_seq_q;
  trie_result_t                       entry_q;
  logic                               ret_valid_d;
  logic                               ret_valid_q;
  mtag_t                              ret_mtag_q;
  word_addr_t                         ret_addr_q;
  logic                               ret_walk_q;
  logic                               ret_pass2_q;
  logic                               ret_perr_q;
  word_t                              ret_data_q;
  logic                               perr_valid_d;
  logic                               perr_valid_q;
  word_addr_t                         perr_addr_q;
  logic                               wdata_pop_q;

  // the walk ends at s10, so key and next have no use here
  logic                               unused_walk;

  assign unused_walk = ^{slot_i.key, slot_i.next};

  // request decode
  assign walks = (slot_i.kind == SlotLookup) || (slot_i.kind == SlotMaint && slot_i.op.walk);
  assign lookup_read = walks && slot_i.best.valid && !slot_i.best.is_inline;
  assign maint_read = (slot_i.kind == SlotMaint) && slot_i.op.rd_en
      && (slot_i.op.rd_mem == MemResult);
  assign maint_write = (slot_i.kind == SlotMaint) && slot_i.op.wr_en
      && (slot_i.op.wr_mem == MemResult);
  assign copy_read = maint_read && slot_i.op.rd_copy;
  assign read = lookup_read || maint_read;
  assign read_ptr = maint_read ? slot_i.op.rd_addr : ptr_t'(slot_i.best.value >> 1);
  assign read_word = word_addr_t'(read_ptr);
  assign write_word = word_addr_t'(slot_i.op.wr_addr);
  assign read_bank = read_word[0];
  assign write_bank = write_word[0];

  // write data fifo
  assign wdata_push = wdata_i.valid && (wdata_i.mem == MemResult);
  assign wdata_pop = maint_write && (slot_i.op.wr_src == WsrcFifo);

  pnj_fifo #(
      .Depth        (WdataDepth),
      .T            (wdata_entry_t),
      .CreditChecked(1'b1)
  ) u_wdata_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wdata_push),
      .push_ready_o(wdata_push_ready),
      .push_data_i (wdata_entry_t'(wdata_i.data[EntryWidth-1:0])),
      .pop_valid_o (wdata_waiting),
      .pop_ready_i (wdata_pop),
      .pop_data_o  (wdata_head),
      .count_o     (wdata_count)
  );

  function automatic half_t half_from(input half_src_e source, input result_t own,
                                      input half_t [3:0] copies);
    case (source)
      HalfLastEven: return copies[0];
      HalfLastOdd: return copies[1];
      HalfPrevEven: return copies[2];
      HalfPrevOdd: return copies[3];
      default: return '{perr: 1'b0, value: own};
    endcase
  endfunction

  // A copy write takes the register only. The word of a copy read reaches the register at the
  // end of the cycle after the read, so the updater never writes the newest word in that cycle.
  always_comb begin
    copy_halves = '{
        '{perr: copy_second_q.perr, value: copy_second_q.word.odd},
        '{perr: copy_second_q.perr, value: copy_second_q.word.even},
        '{perr: copy_newest_q.perr, value: copy_newest_q.word.odd},
        '{perr: copy_newest_q.perr, value: copy_newest_q.word.even}
    };
    odd_half = half_from(wdata_head.odd_src, wdata_head.word.odd, copy_halves);
    even_half = half_from(wdata_head.even_src, wdata_head.word.even, copy_halves);

    // A half taken from a bad word poisons the whole new word, because which of its bits is
    // wrong is not known.
    case (slot_i.op.wr_src)
      WsrcCopyLast: write_word_data = copy_newest_q;
      WsrcCopyPrev: write_word_data = copy_second_q;
      default: begin
        write_word_data.perr = odd_half.perr || even_half.perr;
        write_word_data.word = '{
            free: wdata_head.word.free,
            odd: odd_half.value,
            even: even_half.value
        };
      end
    endcase
  end

  // result ram banks
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic       req;
    logic       we;
    bank_addr_t addr;

    assign bank_read[b] = read && (read_bank == 1'(b));
    assign bank_write[b] = maint_write && (write_bank == 1'(b));
    assign req = bank_read[b] || bank_write[b];
    assign we = bank_write[b];
    assign addr = bank_write[b] ? bank_addr_t'(write_word >> 1) : bank_addr_t'(read_word >> 1);

    pnj_ram_sp #(
        .Depth(BankDepth),
        .Width($bits(word_t))
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req),
        .we_i     (we),
        .addr_i   (addr),
        .wdata_i  (write_word_data.word),
        .wpoison_i(write_word_data.perr),
        .rdata_o  (bank_rdata[b]),
        .rperr_o  (bank_rperr[b])
    );

    `PNJ_ASSERT(read_or_write_a, !(bank_read[b] && bank_write[b]))
  end

  // read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= SlotIdle;
      lookup_read_q <= 1'b0;
      maint_read_q <= 1'b0;
      copy_read_q <= 1'b0;
      wdata_pop_q <= 1'b0;
    end else begin
      kind_q <= slot_i.kind;
      lookup_read_q <= lookup_read;
      maint_read_q <= maint_read;
      copy_read_q <= copy_read;
      wdata_pop_q <= wdata_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_i.kind != SlotIdle) begin
      slot_q <= '{
          seq: slot_i.seq,
          pass2: slot_i.pass2,
          best: slot_i.best,
          perr: slot_i.perr,
          mtag: slot_i.op.mtag
      };
      read_bank_q <= read_bank;
      read_word_q <= read_word;
    end
  end

  assign rdata = bank_rdata[read_bank_q];
  assign rperr = bank_rperr[read_bank_q];

  // copy register: it shifts as a copy read passes the ram, and the word arriving then goes
  // straight to the second place
  always_ff @(posedge clk_i) begin
    if (copy_read) begin
      copy_second_q <= copy_read_q ? '{perr: rperr, word: rdata} : copy_newest_q;
    end else if (copy_read_q) begin
      copy_newest_q <= '{perr: rperr, word: rdata};
    end
  end

  // trie result
  assign read_result = slot_q.best.value[0] ? rdata.odd : rdata.even;

  always_comb begin
    entry_d = '0;
    if (kind_q == SlotLookup) begin
      entry_d.perr = slot_q.perr;
      if (lookup_read_q) begin
        if (rperr) begin
          entry_d.perr = 1'b1;
        end else begin
          entry_d.hit = 1'b1;
          entry_d.len = slot_q.best.len;
          entry_d.result = read_result;
        end
      end else if (slot_q.best.valid) begin
        entry_d.hit = 1'b1;
        entry_d.len = slot_q.best.len;
        entry_d.result = result_t'(slot_q.best.value);
      end
    end
  end

  // returns and parity events
  assign ret_valid_d  = maint_read_q || (lookup_read_q && kind_q == SlotMaint);
  assign perr_valid_d = lookup_read_q && rperr && kind_q == SlotLookup;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
      ret_valid_q   <= 1'b0;
      perr_valid_q  <= 1'b0;
    end else begin
      entry_valid_q <= kind_q != SlotIdle;
      ret_valid_q   <= ret_valid_d;
      perr_valid_q  <= perr_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (kind_q != SlotIdle) begin
      entry_seq_q <= slot_q.seq;
      entry_q <= entry_d;
    end
    if (ret_valid_d) begin
      ret_mtag_q  <= slot_q.mtag;
      ret_addr_q  <= read_word_q;
      ret_walk_q  <= !maint_read_q;
      ret_pass2_q <= slot_q.pass2;
      ret_perr_q  <= rperr;
      ret_data_q  <= rdata;
    end
    if (perr_valid_d) begin
      perr_addr_q <= read_word_q;
    end
  end

  assign entry_valid_o = entry_valid_q;
  assign entry_seq_o = entry_seq_q;
  assign entry_o = entry_q;
  assign wdata_pop_o = wdata_pop_q;

  always_comb begin
    ret_o = '0;
    ret_o.valid = ret_valid_q;
    ret_o.mtag = ret_mtag_q;
    ret_o.mem = MemResult;
    ret_o.addr = ptr_t'(ret_addr_q);
    ret_o.walk = ret_walk_q;
    ret_o.pass2 = ret_pass2_q;
    ret_o.fmt = FmtNone;
    ret_o.perr = ret_perr_q;
    ret_o.data = RetDataWidth'(ret_data_q);
  end

  assign perr_o = '{valid: perr_valid_q, mem: MemResult, addr: ptr_t'(perr_addr_q)};

  // maintenance rules
  `PNJ_ASSERT(walk_alone_a,
              slot_i.kind == SlotMaint && slot_i.op.walk |-> !maint_read && !maint_write)
  `PNJ_ASSERT(wdata_present_a, wdata_pop |-> wdata_waiting)
  `PNJ_ASSERT(wdata_room_a, wdata_push |-> wdata_push_ready)
  `PNJ_ASSERT(wdata_bound_a, wdata_count <= WdataCountWidth'(WdataDepth))
  `PNJ_ASSERT(write_source_a, maint_write |-> slot_i.op.wr_src != 2'd3)
  `PNJ_ASSERT(copy_newest_filled_a,
              maint_write && slot_i.op.wr_src == WsrcCopyLast |-> !copy_read_q)
  `PNJ_ASSERT(
      half_newest_filled_a,
      wdata_pop && (wdata_head.odd_src inside {HalfLastEven, HalfLastOdd} || wdata_head.even_src inside {HalfLastEven, HalfLastOdd}) |-> !copy_read_q)
  `PNJ_ASSERT(half_source_a,
              wdata_pop |-> wdata_head.odd_src <= HalfPrevOdd && wdata_head.even_src <= HalfPrevOdd)
  `PNJ_ASSERT(read_in_range_a, read |-> 32'(read_ptr) < Depth)
  `PNJ_ASSERT(write_in_range_a, maint_write |-> 32'(slot_i.op.wr_addr) < Depth)

endmodule
