// the model reads only the fields it needs from whole slots and node words
/* verilator lint_off UNUSEDSIGNAL */
module stage_bench
  import pnj_pkg::*;
  import pnj_unit_pkg::*;
#(
    parameter int unsigned Stage     = 1,
    parameter bit          AllCopies = 1'b0
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned WideDepth = alloc_depth(AllocWideBase + Stage - 1, 1'b1);
  localparam int unsigned CompactDepth = alloc_depth(AllocCompactBase + Stage - 1, 1'b1);
  localparam mem_id_t WideMem = wide_mem(Stage);
  localparam mem_id_t CompactMem = compact_mem(Stage);
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned Ipv4Depth = 5;
  localparam int unsigned MaxArray = 64;
  localparam int unsigned Positions = 1 << Stride;
  localparam int unsigned RandomCycles = 24000;
  localparam int unsigned SomeCopies = 150;
  localparam int unsigned ErrorPrints = 20;

  localparam int unsigned WideStored = WideWordWidth + 1;
  localparam int unsigned CompactStored = CompactWordWidth + 1;
  typedef logic [WideStored-1:0] word_t;

  // a stored word as the model sees it; compact words sit in the low bits
  typedef struct {
    word_t data;
    bit    bad;
  } mword_t;

  typedef struct {
    slot_t       slot;
    bit          has_data;
    bit          data_wide;
    word_t       data;
    bit          pushed;
    int unsigned ready;
  } item_t;

  typedef struct {
    int unsigned due;
    slot_t       slot;
    bit          ret_valid;
    mret_t       ret;
    bit          perr_valid;
    perr_event_t perr;
  } expect_t;

  typedef struct {
    int unsigned due;
    logic [1:0]  pop;
  } pop_expect_t;

  typedef struct {
    bit          wide;
    int unsigned addr;
    int unsigned bit_index;
  } flip_t;

  typedef enum int unsigned {
    CovWideLen0,
    CovWideLen1,
    CovWideLen2,
    CovWideLen3,
    CovWideLen4,
    CovWideLen5,
    CovWideNoMatch,
    CovChildWide,
    CovChildCompact,
    CovNoChild,
    CovLeafMatch,
    CovLeafBoth,
    CovLeafMiss,
    CovChainChild,
    CovChainPrefix,
    CovTailMatch,
    CovTailMiss,
    CovTailLong,
    CovKindOther,
    CovPerrLookup,
    CovPerrWalk,
    CovPerrCopy,
    CovWalkRead,
    CovIpv4Read,
    CovIpv4Pass,
    CovPass2Read,
    CovCopyInFlight,
    CovCopyDone,
    CovReset,
    CovForeign,
    CovChildCarry,
    CovResultCarry,
    CovFormLeaf,
    CovFormEmpty,
    CovFormChainCompact,
    CovFormChainWide,
    CovFormTailZero,
    CovFormTailFull,
    CovFormTailMiss,
    CovFormWalk,
    CovVacantCompact,
    CovVacantWide,
    CovVacantCompactCount,
    CovVacantWideCount,
    CovCount
  } cov_e;

  logic              rst_n;
  slot_t             slot_in;
  slot_t             slot_out;
  wdata_push_t       wdata;
  logic        [1:0] wdata_pop;
  mret_t             ret;
  perr_event_t       perr;

  pnj_trie_stage #(
      .Stage  (Stage),
      .Reduced(1'b1)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .slot_i     (slot_in),
      .slot_o     (slot_out),
      .wdata_i    (wdata),
      .wdata_pop_o(wdata_pop),
      .ret_o      (ret),
      .perr_o     (perr)
  );

  // model state
  mword_t      wide_model         [   WideDepth];
  mword_t      compact_model      [CompactDepth];
  word_t       wide_fifo          [           $];
  word_t       compact_fifo       [           $];
  int unsigned wide_credit;
  int unsigned compact_credit;
  mword_t      copy_last;
  mword_t      copy_prev;
  bit          copy_last_known;
  bit          copy_prev_known;
  bit          copy_last_wide;
  bit          copy_prev_wide;
  bit          last_was_copy_read;

  // stimulus and expectations
  item_t       program_q          [           $];
  slot_t       lookup_q           [           $];
  flip_t       flip_q             [           $];
  expect_t     expect_q           [           $];
  pop_expect_t pop_q              [           $];
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned resets;
  int unsigned cov                [    CovCount];
  int unsigned maint_pct;
  int unsigned lookup_pct;
  int unsigned walk_pct;
  int unsigned aim_pct;
  bit          reset_request;
  bit          filled;
  bit          in_reset;
  int unsigned reset_left;

  task automatic fail(input string message);
    errors++;
    if (errors <= ErrorPrints) begin
      $display("ERROR: stage %0d cycle %0d: %s", Stage, cycle, message);
    end
  endtask

  // address bits counted from the most significant
  function automatic logic abit(input key_t key, input int unsigned k);
    /* verilator no_inline_task */
    if (key.family == FamIpv4) begin
      return (k < 32) ? key.addr[31-k] : 1'b0;
    end
    return (k < AddrWidth) ? key.addr[AddrWidth-1-k] : 1'b0;
  endfunction

  function automatic key_t set_window(input key_t key, input int unsigned offset,
                                      input logic [TailBits-1:0] window);
    /* verilator no_inline_task */
    key_t result;
    result = key;
    for (int unsigned k = 0; k < TailBits; k++) begin
      if (key.family == FamIpv4) begin
        if (offset + k < 32) result.addr[31-offset-k] = window[TailBits-1-k];
      end else if (offset + k < AddrWidth) begin
        result.addr[AddrWidth-1-offset-k] = window[TailBits-1-k];
      end
    end
    return result;
  endfunction

  function automatic int unsigned depth_of(input slot_t slot);
    /* verilator no_inline_task */
    return slot.pass2 ? Stage + NumStages : Stage;
  endfunction

  function automatic int unsigned offset_of(input int unsigned depth);
    /* verilator no_inline_task */
    return 8 + 6 * (depth - 1);
  endfunction

  function automatic word_t random_word();
    /* verilator no_inline_task */
    logic [8*32-1:0] bits;
    for (int i = 0; i < 8; i++) bits[i*32+:32] = $urandom();
    return word_t'(bits);
  endfunction

  // a compact word held in a wide word
  function automatic word_t compact_form_word(input logic [CompactWordWidth-1:0] bits);
    /* verilator no_inline_task */
    wide_node_t node;
    node = '0;
    node.compact_form = 1'b1;
    return word_t'(node) | word_t'(bits);
  endfunction

  function automatic bit is_compact_form(input mword_t word);
    /* verilator no_inline_task */
    wide_node_t node;
    node = wide_node_t'(word.data);
    return node.compact_form;
  endfunction

  // one wide word in eight is a compact form
  function automatic word_t random_wide_node();
    /* verilator no_inline_task */
    wide_node_t node;
    if ($urandom_range(7) == 0) begin
      return compact_form_word(CompactWordWidth'(random_compact_node()));
    end
    node.compact_form = 1'b0;
    node.vacant_compact = 1'($urandom_range(1));
    node.child_map = random_map($urandom_range(5));
    node.compact_map = node.child_map & random_map($urandom_range(5));
    // one node in four has vacant positions
    if ($urandom_range(3) == 0) node.compact_map |= ~node.child_map & random_map($urandom_range(4));
    node.internal_map = 63'(random_map($urandom_range(5)));
    node.wide_base = ptr_t'($urandom());
    node.compact_base = ptr_t'($urandom());
    node.result_base = rptr_t'($urandom());
    return word_t'(node);
  endfunction

  function automatic heap_t random_pos();
    /* verilator no_inline_task */
    return ($urandom_range(7) == 0) ? heap_t'(0) : heap_t'($urandom());
  endfunction

  function automatic word_t random_compact_node();
    /* verilator no_inline_task */
    logic [CompactWordWidth-1:0] bits;
    int unsigned choice;
    choice = $urandom_range(19);
    bits   = CompactWordWidth'(random_word());
    if (choice < 6) begin
      compact_leaf_t leaf;
      leaf = compact_leaf_t'(bits);
      leaf.kind = CompactLeaf;
      leaf.pos0 = random_pos();
      leaf.pos1 = random_pos();
      // an ancestor of the first prefix, so that both can lie on one path
      if ($urandom_range(3) == 0) leaf.pos1 = leaf.pos0 >> $urandom_range(Stride - 1);
      bits = leaf;
    end else if (choice < 12) begin
      compact_chain_t chain;
      chain = compact_chain_t'(bits);
      chain.kind = CompactChain;
      chain.pos = random_pos();
      bits = chain;
    end else if (choice < 19) begin
      compact_tail_t tail;
      tail = compact_tail_t'(bits);
      tail.kind = CompactTail;
      tail.tail_len = ($urandom_range(19) == 0) ? 5'($urandom_range(31, 25)) :
          5'($urandom_range(24));
      bits = tail;
    end else begin
      bits[CompactWordWidth-1-:2] = 2'd3;
    end
    return word_t'(bits);
  endfunction

  // window that leads the lookup towards something the node holds
  function automatic logic [TailBits-1:0] aim_window(input bit wide, input mword_t word);
    /* verilator no_inline_task */
    logic [TailBits-1:0] window;
    logic [Stride-1:0] chunk;
    int unsigned choice;
    window = TailBits'($urandom());
    chunk  = window[TailBits-1-:Stride];
    choice = $urandom_range(2);
    if (wide && !is_compact_form(word)) begin
      wide_node_t  node;
      int unsigned picks[$];
      node = wide_node_t'(word.data);
      if (choice == 0) begin
        for (int unsigned pos = 0; pos < 64; pos++) if (node.child_map[pos]) picks.push_back(pos);
        if (picks.size() != 0) chunk = Stride'(picks[$urandom_range(picks.size()-1)]);
      end else if (choice == 1) begin
        for (int unsigned bit_index = 0; bit_index < 63; bit_index++) begin
          if (node.internal_map[bit_index]) picks.push_back(bit_index + 1);
        end
        if (picks.size() != 0) begin
          int unsigned heap;
          int unsigned len;
          heap = picks[$urandom_range(picks.size()-1)];
          len  = floor_log2(heap);
          for (int unsigned k = 0; k < len; k++) chunk[Stride-1-k] = heap[len-1-k];
        end
      end
    end else begin
      logic [CompactWordWidth-1:0] bits;
      int unsigned heap;
      bits = CompactWordWidth'(word.data);
      heap = 0;
      case (compact_kind_e'(bits[CompactWordWidth-1-:2]))
        CompactLeaf: begin
          compact_leaf_t leaf;
          leaf = compact_leaf_t'(bits);
          heap = (choice == 0) ? int'(leaf.pos0) : int'(leaf.pos1);
        end
        CompactChain: begin
          compact_chain_t chain;
          chain = compact_chain_t'(bits);
          if (choice == 0) chunk = chain.child_pos;
          else heap = int'(chain.pos);
        end
        CompactTail: begin
          compact_tail_t tail;
          tail = compact_tail_t'(bits);
          if (choice != 2) begin
            window = tail.tail_bits;
            if (choice == 1 && tail.tail_len != 0 && int'(tail.tail_len) <= TailBits) begin
              window[TailBits-1-$urandom_range(tail.tail_len-1)] ^= 1'b1;
            end
            return window;
          end
        end
        default: begin
        end
      endcase
      if (heap != 0) begin
        int unsigned len;
        len = floor_log2(heap);
        for (int unsigned k = 0; k < len; k++) chunk[Stride-1-k] = heap[len-1-k];
      end
    end
    window[TailBits-1-:Stride] = chunk;
    return window;
  endfunction

  function automatic slot_t random_lookup();
    slot_t slot;
    bit ipv4;
    int unsigned fmt_choice;
    slot = random_slot();
    if ($urandom_range(99) < walk_pct) begin
      slot.kind = SlotMaint;
      slot.op.walk = 1'b1;
      slot.op.rd_en = 1'b0;
      slot.op.wr_en = 1'b0;
    end else begin
      slot.kind = SlotLookup;
    end
    ipv4 = (Stage <= Ipv4Depth) ? ($urandom_range(1) == 0) : ($urandom_range(5) == 0);
    slot.key = random_key(ipv4);
    slot.pass2 = ipv4 ? 1'b0 : 1'($urandom_range(1));
    fmt_choice = $urandom_range(19);
    if (fmt_choice < 9) begin
      slot.next = '{fmt: FmtWide, ptr: ptr_t'($urandom_range(WideDepth - 1))};
    end else if (fmt_choice < 18) begin
      slot.next = '{fmt: FmtCompact, ptr: ptr_t'($urandom_range(CompactDepth - 1))};
    end else begin
      slot.next.fmt = FmtNone;
    end
    if (slot.next.fmt != FmtNone && $urandom_range(99) < aim_pct) begin
      bit wide;
      wide = (slot.next.fmt == FmtWide);
      slot.key = set_window(
          slot.key,
          offset_of(
              depth_of(slot)
          ),
          aim_window(
              wide, wide ? wide_model[int'(slot.next.ptr)] : compact_model[int'(slot.next.ptr)])
      );
    end
    return slot;
  endfunction

  // reference lookup of one stage
  function automatic void model_follow(input slot_t slot, output slot_t result, output bit read,
                                       output bit read_wide, output ptr_t addr,
                                       output mword_t word);
    int unsigned depth;
    int unsigned offset;
    int unsigned chunk;
    result = slot;
    read = 1'b0;
    read_wide = 1'b0;
    addr = slot.next.ptr;
    word = '{data: '0, bad: 1'b0};
    depth = depth_of(slot);
    if (slot.next.fmt != FmtWide && slot.next.fmt != FmtCompact) return;
    if (slot.key.family == FamIpv4 && depth > Ipv4Depth) begin
      cov[CovIpv4Pass]++;
      return;
    end
    read = 1'b1;
    read_wide = (slot.next.fmt == FmtWide);
    word = read_wide ? wide_model[int'(addr)] : compact_model[int'(addr)];
    if (slot.key.family == FamIpv4) cov[CovIpv4Read]++;
    if (slot.pass2) cov[CovPass2Read]++;
    offset = offset_of(depth);
    chunk  = 0;
    for (int unsigned k = 0; k < Stride; k++)
    chunk = (chunk << 1) | 32'(abit(slot.key, offset + k));

    if (word.bad) begin
      result.next = '{fmt: FmtNone, ptr: '0};
      result.perr = 1'b1;
      return;
    end

    result.next = '{fmt: FmtNone, ptr: '0};
    if (read_wide && !is_compact_form(word)) begin
      wide_node_t node;
      bit found;
      node = wide_node_t'(word.data);
      if (node.child_map[chunk]) begin
        bit is_compact;
        int unsigned count;
        is_compact = node.compact_map[chunk];
        count = 0;
        // a vacant word below counts in the array that vacant_compact names
        for (int unsigned pos = 0; pos < chunk; pos++) begin
          if (node.child_map[pos] && node.compact_map[pos] == is_compact) begin
            count++;
          end else if (!node.child_map[pos] && node.compact_map[pos] &&
                       node.vacant_compact == is_compact) begin
            count++;
            cov[is_compact?CovVacantCompactCount : CovVacantWideCount]++;
          end
        end
        result.next.fmt = is_compact ? FmtCompact : FmtWide;
        result.next.ptr = (is_compact ? node.compact_base : node.wide_base) + ptr_t'(count);
        cov[is_compact?CovChildCompact : CovChildWide]++;
        if (32'((is_compact ? node.compact_base : node.wide_base) & 63) + count > 63) begin
          cov[CovChildCarry]++;
        end
      end else if (node.compact_map[chunk]) begin
        cov[node.vacant_compact?CovVacantCompact : CovVacantWide]++;
      end else begin
        cov[CovNoChild]++;
      end
      found = 1'b0;
      for (int len = Stride - 1; len >= 0 && !found; len--) begin
        int unsigned heap;
        heap = (1 << len) + (chunk >> (Stride - len));
        if (node.internal_map[heap-1]) begin
          int unsigned count;
          count = 0;
          for (int unsigned bit_index = 0; bit_index + 1 < heap; bit_index++) begin
            count += node.internal_map[bit_index];
          end
          result.best = '{
              valid: 1'b1,
              len: len_t'(offset + len),
              is_inline: 1'b0,
              value: node.result_base + rptr_t'(count)
          };
          found = 1'b1;
          cov[CovWideLen0+len]++;
          if (32'(node.result_base & 63) + count > 63) cov[CovResultCarry]++;
        end
      end
      if (!found) cov[CovWideNoMatch]++;
    end else begin
      logic [CompactWordWidth-1:0] bits;
      heap_t positions[2];
      result_t results[2];
      int best_len;
      bits = CompactWordWidth'(word.data);
      best_len = -1;
      if (read_wide && bits == '0) cov[CovFormEmpty]++;
      case (compact_kind_e'(bits[CompactWordWidth-1-:2]))
        CompactLeaf: begin
          compact_leaf_t leaf;
          int matched;
          leaf = compact_leaf_t'(bits);
          positions[0] = leaf.pos0;
          positions[1] = leaf.pos1;
          results[0] = leaf.result0;
          results[1] = leaf.result1;
          matched = 0;
          for (int i = 0; i < 2; i++) begin
            if (positions[i] != 0) begin
              int unsigned len;
              int unsigned value;
              len   = floor_log2(int'(positions[i]));
              value = int'(positions[i]) - (1 << len);
              if ((chunk >> (Stride - len)) == value) begin
                matched++;
                if (int'(len) > best_len) begin
                  best_len = len;
                  result.best = '{
                      valid: 1'b1,
                      len: len_t'(offset + len),
                      is_inline: 1'b1,
                      value: rptr_t'(results[i])
                  };
                end
              end
            end
          end
          cov[(matched==0)?CovLeafMiss : (matched==2)?CovLeafBoth : CovLeafMatch]++;
          if (read_wide && matched != 0) cov[CovFormLeaf]++;
        end
        CompactChain: begin
          compact_chain_t chain;
          chain = compact_chain_t'(bits);
          if (chain.pos != 0) begin
            int unsigned len;
            int unsigned value;
            len   = floor_log2(int'(chain.pos));
            value = int'(chain.pos) - (1 << len);
            if ((chunk >> (Stride - len)) == value) begin
              result.best = '{
                  valid: 1'b1,
                  len: len_t'(offset + len),
                  is_inline: 1'b1,
                  value: rptr_t'(chain.result)
              };
              cov[CovChainPrefix]++;
            end
          end
          if (int'(chain.child_pos) == chunk) begin
            result.next.fmt = chain.child_compact ? FmtCompact : FmtWide;
            result.next.ptr = chain.child_ptr;
            cov[CovChainChild]++;
            if (read_wide) cov[chain.child_compact?CovFormChainCompact : CovFormChainWide]++;
          end
        end
        CompactTail: begin
          compact_tail_t tail;
          bit same;
          tail = compact_tail_t'(bits);
          same = (int'(tail.tail_len) <= TailBits);
          for (int unsigned k = 0; k < tail.tail_len && k < TailBits; k++) begin
            if (abit(slot.key, offset + k) != tail.tail_bits[TailBits-1-k]) same = 1'b0;
          end
          if (same) begin
            result.best = '{
                valid: 1'b1,
                len: len_t'(offset + int'(tail.tail_len)),
                is_inline: 1'b1,
                value: rptr_t'(tail.result)
            };
            cov[CovTailMatch]++;
            if (int'(tail.tail_len) > Stride) cov[CovTailLong]++;
            if (read_wide && tail.tail_len == 0) cov[CovFormTailZero]++;
            if (read_wide && int'(tail.tail_len) == TailBits) cov[CovFormTailFull]++;
          end else begin
            cov[CovTailMiss]++;
            if (read_wide) cov[CovFormTailMiss]++;
          end
        end
        default: cov[CovKindOther]++;
      endcase
    end
  endfunction

  function automatic mret_t make_ret(input slot_t slot, input bit wide, input ptr_t addr,
                                     input mword_t word);
    /* verilator no_inline_task */
    mret_t result;
    result = '0;
    result.valid = 1'b1;
    result.mtag = slot.op.mtag;
    result.mem = wide ? WideMem : CompactMem;
    result.addr = addr;
    result.walk = slot.op.walk;
    result.pass2 = slot.pass2;
    result.fmt = wide ? FmtWide : FmtCompact;
    result.perr = word.bad;
    result.data = RetDataWidth'(word.data);
    return result;
  endfunction

  function automatic bit ours(input mem_id_t mem);
    /* verilator no_inline_task */
    return mem == WideMem || mem == CompactMem;
  endfunction

  // the register as the slots ahead left it; the newest word only once it has arrived
  task automatic check_copy_register();
    if (copy_prev_known && (dut.copy_second_q.data !== copy_prev.data ||
                            dut.copy_second_q.perr !== copy_prev.bad)) begin
      fail("second newest copy word differs from the model");
    end
    if (copy_last_known && !last_was_copy_read && (dut.copy_newest_q.data !== copy_last.data ||
                                                  dut.copy_newest_q.perr !== copy_last.bad)) begin
      fail("newest copy word differs from the model");
    end
  endtask

  // present one slot and record what must come out
  task automatic drive(input slot_t slot);
    expect_t entry;
    logic [1:0] pop;
    if (rst_n) check_copy_register();
    pop   = '0;
    entry = '{due: cycle + 2, slot: slot, ret_valid: 1'b0, ret: '0, perr_valid: 1'b0, perr: '0};
    if (slot.kind == SlotLookup || (slot.kind == SlotMaint && slot.op.walk)) begin
      bit read;
      bit read_wide;
      ptr_t addr;
      mword_t word;
      model_follow(slot, entry.slot, read, read_wide, addr, word);
      if (read && slot.kind == SlotMaint) begin
        entry.ret_valid = 1'b1;
        entry.ret = make_ret(slot, read_wide, addr, word);
        cov[CovWalkRead]++;
        if (read_wide && is_compact_form(word)) cov[CovFormWalk]++;
        if (word.bad) cov[CovPerrWalk]++;
      end else if (read && word.bad) begin
        entry.perr_valid = 1'b1;
        entry.perr = '{valid: 1'b1, mem: read_wide ? WideMem : CompactMem, addr: addr};
        cov[CovPerrLookup]++;
      end
      last_was_copy_read = 1'b0;
    end else if (slot.kind == SlotMaint) begin
      bit copy_read;
      copy_read = 1'b0;
      if ((slot.op.rd_en && !ours(
              slot.op.rd_mem
          )) || (slot.op.wr_en && !ours(
              slot.op.wr_mem
          ))) begin
        cov[CovForeign]++;
      end

      // the write takes the copy register as it stands before this slot's own read
      if (slot.op.wr_en && ours(slot.op.wr_mem)) begin
        bit wide;
        mword_t word;
        wide = (slot.op.wr_mem == WideMem);
        if (slot.op.wr_src == WsrcFifo) begin
          if ((wide ? wide_fifo.size() : compact_fifo.size()) == 0) begin
            fail("testbench: write with no data pushed");
            word = '{data: '0, bad: 1'b0};
          end else begin
            word.data = wide ? wide_fifo.pop_front() : compact_fifo.pop_front();
            word.bad  = 1'b0;
          end
          pop[wide?0 : 1] = 1'b1;
        end else begin
          bit known;
          known = (slot.op.wr_src == WsrcCopyPrev) ? copy_prev_known : copy_last_known;
          if (!known) fail("testbench: copy write from an unknown copy word");
          if (((slot.op.wr_src == WsrcCopyPrev) ? copy_prev_wide : copy_last_wide) != wide) begin
            fail("testbench: copy write into the other memory of the stage");
          end
          if (slot.op.wr_src == WsrcCopyLast && last_was_copy_read) begin
            fail("testbench: copy write of a word read in the slot directly ahead");
          end
          word = (slot.op.wr_src == WsrcCopyPrev) ? copy_prev : copy_last;
          if (last_was_copy_read) cov[CovCopyInFlight]++;
        end
        if (wide) begin
          wide_model[int'(slot.op.wr_addr)] = word;
        end else begin
          word.data = word_t'(word.data[CompactStored-1:0]);
          compact_model[int'(slot.op.wr_addr)] = word;
        end
      end

      if (slot.op.rd_en && ours(slot.op.rd_mem)) begin
        bit wide;
        mword_t word;
        wide = (slot.op.rd_mem == WideMem);
        word = wide ? wide_model[int'(slot.op.rd_addr)] : compact_model[int'(slot.op.rd_addr)];
        entry.ret_valid = 1'b1;
        entry.ret = make_ret(slot, wide, slot.op.rd_addr, word);
        if (slot.op.rd_copy) begin
          copy_prev = copy_last;
          copy_prev_known = copy_last_known;
          copy_prev_wide = copy_last_wide;
          copy_last = word;
          copy_last_known = 1'b1;
          copy_last_wide = wide;
          copy_read = 1'b1;
          if (word.bad) cov[CovPerrCopy]++;
        end
      end
      last_was_copy_read = copy_read;
    end else begin
      last_was_copy_read = 1'b0;
    end
    if (slot.kind != SlotIdle) expect_q.push_back(entry);
    if (pop != '0) pop_q.push_back('{due: cycle + 1, pop: pop});
    slot_in = slot;
  endtask

  // outputs of this cycle against the model
  task automatic check_outputs();
    expect_t entry;
    logic [1:0] pop;
    if (expect_q.size() != 0 && expect_q[0].due < cycle) begin
      fail("expectation left behind");
      expect_q.delete();
    end
    if (expect_q.size() != 0 && expect_q[0].due == cycle) begin
      entry = expect_q.pop_front();
    end else begin
      entry = '{due: cycle, slot: '0, ret_valid: 1'b0, ret: '0, perr_valid: 1'b0, perr: '0};
      entry.slot.kind = SlotIdle;
    end
    if (entry.slot.kind == SlotIdle) begin
      if (slot_out.kind !== SlotIdle) fail($sformatf("slot kind %0d where idle", slot_out.kind));
    end else if (slot_out !== entry.slot) begin
      fail($sformatf("slot\n  got  %h\n  want %h", slot_out, entry.slot));
    end
    if (ret.valid !== entry.ret_valid) begin
      fail($sformatf("return valid %b, want %b", ret.valid, entry.ret_valid));
    end else if (entry.ret_valid && ret !== entry.ret) begin
      fail($sformatf("return\n  got  %h\n  want %h", ret, entry.ret));
    end
    if (perr.valid !== entry.perr_valid) begin
      fail($sformatf("parity event valid %b, want %b", perr.valid, entry.perr_valid));
    end else if (entry.perr_valid && perr !== entry.perr) begin
      fail($sformatf("parity event %h, want %h", perr, entry.perr));
    end

    pop = '0;
    if (pop_q.size() != 0 && pop_q[0].due == cycle) pop = pop_q.pop_front().pop;
    if (wdata_pop !== pop) fail($sformatf("write-data pop %b, want %b", wdata_pop, pop));
    if (wdata_pop[0]) wide_credit++;
    if (wdata_pop[1]) compact_credit++;
  endtask

  // stored bit flipped behind the design's back
  task automatic apply_flip(input flip_t flip);
    int unsigned bank;
    int unsigned row;
    bank = flip.addr % 2;
    row  = flip.addr / 2;
    if (flip.wide) begin
      if (bank == 0) begin
        dut.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[row][flip.bit_index] ^= 1'b1;
      end else begin
        dut.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[row][flip.bit_index] ^= 1'b1;
      end
      if (flip.bit_index < WideStored) wide_model[flip.addr].data[flip.bit_index] ^= 1'b1;
      wide_model[flip.addr].bad ^= 1'b1;
    end else begin
      if (bank == 0) begin
        dut.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[row][flip.bit_index] ^= 1'b1;
      end else begin
        dut.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[row][flip.bit_index] ^= 1'b1;
      end
      if (flip.bit_index < CompactStored) begin
        compact_model[flip.addr].data[flip.bit_index] ^= 1'b1;
      end
      compact_model[flip.addr].bad ^= 1'b1;
    end
  endtask

  function automatic bit item_ready(input item_t item);
    return !item.has_data || (item.pushed && cycle >= item.ready);
  endfunction

  // write data goes out in program order, ahead of its slot
  task automatic push_data();
    wdata = '0;
    for (int i = 0; i < program_q.size(); i++) begin
      if (program_q[i].has_data && !program_q[i].pushed) begin
        bit wide;
        wide = program_q[i].data_wide;
        if ((wide ? wide_credit : compact_credit) != 0) begin
          wdata.valid = 1'b1;
          wdata.mem   = wide ? WideMem : CompactMem;
          wdata.data  = RetDataWidth'(program_q[i].data);
          if (wide) begin
            wide_credit--;
            wide_fifo.push_back(program_q[i].data);
          end else begin
            compact_credit--;
            compact_fifo.push_back(program_q[i].data);
          end
          program_q[i].pushed = 1'b1;
          program_q[i].ready  = cycle + 1 + $urandom_range(2);
        end
        break;
      end
    end
    if (!wdata.valid && $urandom_range(7) == 0) begin
      wdata.valid = 1'b1;
      wdata.mem   = ($urandom_range(1) == 0) ? wide_mem(Stage % NumStages + 1) : MemResult;
      for (int i = 0; i < WdataWidth; i += 32) wdata.data[i+:32] = $urandom();
    end
  endtask

  task automatic start_reset();
    rst_n = 1'b0;
    in_reset = 1'b1;
    reset_request = 1'b0;
    reset_left = $urandom_range(4, 1);
    wdata = '0;
    expect_q.delete();
    pop_q.delete();
    program_q.delete();
    wide_fifo.delete();
    compact_fifo.delete();
    wide_credit = FifoDepth;
    compact_credit = FifoDepth;
    copy_last_known = 1'b0;
    copy_prev_known = 1'b0;
    last_was_copy_read = 1'b0;
    resets++;
    cov[CovReset]++;
    slot_in = random_slot();
    slot_in.kind = SlotIdle;
  endtask

  // a maintenance read in the first cycle out of reset
  function automatic slot_t reset_read_slot();
    /* verilator no_inline_task */
    slot_t slot;
    slot = random_maint_slot();
    slot.op.rd_en = 1'b1;
    slot.op.rd_mem = ($urandom_range(1) == 0) ? WideMem : CompactMem;
    slot.op.rd_addr =
        ptr_t'($urandom_range((slot.op.rd_mem == WideMem) ? WideDepth - 1 : CompactDepth - 1));
    return slot;
  endfunction

  `include "pnj_trie_drive.svh"

  // driver: outputs are checked and inputs changed on the falling edge
  initial begin
    rst_n = 1'b0;
    in_reset = 1'b1;
    reset_left = 3;
    reset_request = 1'b0;
    filled = 1'b0;
    cycle = 0;
    errors = 0;
    resets = 0;
    wide_credit = FifoDepth;
    compact_credit = FifoDepth;
    copy_last_known = 1'b0;
    copy_prev_known = 1'b0;
    last_was_copy_read = 1'b0;
    maint_pct = 100;
    lookup_pct = 0;
    walk_pct = 10;
    aim_pct = 60;
    foreach (cov[i]) cov[i] = 0;
    wdata = '0;
    slot_in = '0;
    seed = run_seed();
    void'($urandom(seed * 97 + Stage));
    drive_slots();
  end

  // scenario helpers, run on the rising edge so they never race the driver
  function automatic item_t maint_item(input slot_t slot);
    /* verilator no_inline_task */
    return '{slot: slot, has_data: 1'b0, data_wide: 1'b0, data: '0, pushed: 1'b0, ready: 0};
  endfunction

  function automatic item_t write_item(input bit wide, input int unsigned addr, input word_t data);
    /* verilator no_inline_task */
    item_t item;
    slot_t slot;
    slot = random_maint_slot();
    slot.op.wr_en = 1'b1;
    slot.op.wr_mem = wide ? WideMem : CompactMem;
    slot.op.wr_addr = ptr_t'(addr);
    slot.op.wr_src = WsrcFifo;
    item = maint_item(slot);
    item.has_data = 1'b1;
    item.data_wide = wide;
    item.data = wide ? data : word_t'(data[CompactStored-1:0]);
    return item;
  endfunction

  function automatic item_t read_item(input bit wide, input int unsigned addr, input bit copy);
    /* verilator no_inline_task */
    slot_t slot;
    slot = random_maint_slot();
    slot.op.rd_en = 1'b1;
    slot.op.rd_copy = copy;
    slot.op.rd_mem = wide ? WideMem : CompactMem;
    slot.op.rd_addr = ptr_t'(addr);
    return maint_item(slot);
  endfunction

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic drain();
    while (program_q.size() != 0 || lookup_q.size() != 0 || in_reset) @(posedge clk_i);
    wait_cycles(4);
  endtask

  task automatic fill_memories();
    for (int unsigned addr = 0; addr < WideDepth + CompactDepth; addr++) begin
      if (addr < WideDepth) begin
        program_q.push_back(write_item(1'b1, addr, random_wide_node()));
      end else begin
        program_q.push_back(write_item(1'b0, addr - WideDepth, random_compact_node()));
      end
      while (program_q.size() > 8) @(posedge clk_i);
    end
    drain();
  endtask

  // dense wide nodes with carrying bases, every chunk of each
  task automatic carry_bases();
    for (int node = 0; node < 6; node++) begin
      wide_node_t value;
      ptr_t addr;
      addr = ptr_t'($urandom_range(WideDepth - 1));
      value = wide_node_t'(random_wide_node());
      value.compact_form = 1'b0;
      value.vacant_compact = 1'b0;
      value.child_map = random_map(4);
      value.compact_map = value.child_map & random_map($urandom_range(5));
      value.internal_map = 63'(random_map(4));
      value.wide_base = ptr_t'(carry_base(PtrWidth));
      value.compact_base = ptr_t'(carry_base(PtrWidth));
      value.result_base = carry_base(ResultPtrWidth);
      program_q.push_back(write_item(1'b1, addr, word_t'(value)));
      drain();
      for (int unsigned chunk = 0; chunk < 64; chunk++) begin
        slot_t slot;
        logic [TailBits-1:0] window;
        slot = random_slot();
        slot.kind = SlotLookup;
        slot.key = random_key(Stage <= Ipv4Depth && $urandom_range(1) == 0);
        slot.pass2 = 1'b0;
        slot.next = '{fmt: FmtWide, ptr: addr};
        window = TailBits'($urandom());
        window[TailBits-1-:Stride] = Stride'(chunk);
        slot.key = set_window(slot.key, offset_of(depth_of(slot)), window);
        lookup_q.push_back(slot);
      end
      drain();
    end
  endtask

  // every chunk against a few nodes of each memory, for each way this stage is reached
  task automatic sweep_chunks();
    for (int mode = 0; mode < 3; mode++) begin
      bit ipv4;
      bit pass2;
      ipv4  = (mode == 0);
      pass2 = (mode == 2);
      if (ipv4 && Stage > Ipv4Depth) continue;
      for (int node = 0; node < 12; node++) begin
        bit   wide;
        ptr_t addr;
        wide = (node < 6);
        addr = ptr_t'($urandom_range(wide ? WideDepth - 1 : CompactDepth - 1));
        for (int unsigned chunk = 0; chunk < 64; chunk++) begin
          slot_t slot;
          logic [TailBits-1:0] window;
          slot = random_slot();
          slot.kind = ($urandom_range(7) == 0) ? SlotMaint : SlotLookup;
          slot.op.walk = 1'b1;
          slot.op.rd_en = 1'b0;
          slot.op.wr_en = 1'b0;
          slot.key = random_key(ipv4);
          slot.pass2 = pass2;
          slot.next = '{fmt: wide ? FmtWide : FmtCompact, ptr: addr};
          window = TailBits'($urandom());
          window[TailBits-1-:Stride] = Stride'(chunk);
          slot.key = set_window(slot.key, offset_of(depth_of(slot)), window);
          lookup_q.push_back(slot);
        end
      end
    end
    drain();
  endtask

  // one lookup or walk at a wide word, in the given way of reaching this stage
  function automatic slot_t form_lookup(input ptr_t addr, input int unsigned mode,
                                        input logic [TailBits-1:0] window);
    /* verilator no_inline_task */
    slot_t slot;
    slot = random_slot();
    slot.kind = ($urandom_range(7) == 0) ? SlotMaint : SlotLookup;
    slot.op.walk = 1'b1;
    slot.op.rd_en = 1'b0;
    slot.op.wr_en = 1'b0;
    slot.key = random_key(mode == 0);
    slot.pass2 = (mode == 2);
    slot.next = '{fmt: FmtWide, ptr: addr};
    slot.key = set_window(slot.key, offset_of(depth_of(slot)), window);
    return slot;
  endfunction

  // write one compact form and read it back, then look up through it in every way this stage is
  // reached, at every chunk or, for a tail, at its own bits and at each of them flipped
  task automatic form_lookups(input logic [CompactWordWidth-1:0] bits);
    ptr_t addr;
    compact_tail_t tail;
    addr = ptr_t'($urandom_range(WideDepth - 1));
    tail = compact_tail_t'(bits);
    program_q.push_back(write_item(1'b1, addr, compact_form_word(bits)));
    program_q.push_back(read_item(1'b1, addr, 1'b0));
    drain();
    for (int unsigned mode = 0; mode < 3; mode++) begin
      if (mode == 0 && Stage > Ipv4Depth) continue;
      if (tail.kind == CompactTail) begin
        for (int bit_index = -1; bit_index < int'(TailBits); bit_index++) begin
          logic [TailBits-1:0] window;
          window = tail.tail_bits;
          if (bit_index >= 0) window[bit_index] ^= 1'b1;
          lookup_q.push_back(form_lookup(addr, mode, window));
        end
      end else begin
        for (int unsigned chunk = 0; chunk < Positions; chunk++) begin
          logic [TailBits-1:0] window;
          window = TailBits'($urandom());
          window[TailBits-1-:Stride] = Stride'(chunk);
          lookup_q.push_back(form_lookup(addr, mode, window));
        end
      end
      while (lookup_q.size() > 8) @(posedge clk_i);
    end
    drain();
  endtask

  // compact forms of every kind in wide words: leaves with each position as either prefix, chains
  // to a compact and to a wide child, tails of length 0 and 24, and the empty leaf
  task automatic compact_forms();
    for (int unsigned pos = 1; pos < Positions; pos++) begin
      for (int unsigned first = 0; first < 2; first++) begin
        compact_leaf_t leaf;
        leaf = compact_leaf_t'(CompactWordWidth'(random_word()));
        leaf.kind = CompactLeaf;
        leaf.pos0 = first ? heap_t'(pos) : random_pos();
        leaf.pos1 = first ? random_pos() : heap_t'(pos);
        leaf.pad = '0;
        form_lookups(leaf);
      end
    end
    for (int unsigned index = 0; index < 8; index++) begin
      compact_chain_t chain;
      chain = compact_chain_t'(CompactWordWidth'(random_word()));
      chain.kind = CompactChain;
      chain.child_compact = index[0];
      chain.pos = random_pos();
      form_lookups(chain);
    end
    for (int unsigned index = 0; index < 8; index++) begin
      compact_tail_t tail;
      tail = compact_tail_t'(CompactWordWidth'(random_word()));
      tail.kind = CompactTail;
      tail.tail_len = index[0] ? 5'(TailBits) : 5'd0;
      tail.pad = '0;
      form_lookups(tail);
    end
    form_lookups('0);
  endtask

  // positions of one array with vacant words among them, the others children of both arrays
  function automatic wide_node_t vacant_node(
      input bit vacant_compact, input logic [Positions-1:0] vacant,
      input logic [Positions-1:0] compact_children, input logic [Positions-1:0] wide_children);
    /* verilator no_inline_task */
    wide_node_t node;
    node = '0;
    node.vacant_compact = vacant_compact;
    node.child_map = compact_children | wide_children;
    node.compact_map = compact_children | vacant;
    node.internal_map = 63'(random_map(3));
    node.wide_base = ptr_t'(carry_base(PtrWidth));
    node.compact_base = ptr_t'(carry_base(PtrWidth));
    node.result_base = rptr_t'($urandom());
    return node;
  endfunction

  // expected index of a child, counted from the rules of the node format
  function automatic ptr_t expected_child(input wide_node_t node, input int unsigned pos);
    /* verilator no_inline_task */
    logic [Positions-1:0] vacant;
    logic [Positions-1:0] members;
    int unsigned count;
    vacant = ~node.child_map & node.compact_map;
    if (node.compact_map[pos]) begin
      members = (node.child_map & node.compact_map) | (node.vacant_compact ? vacant : '0);
    end else begin
      members = (node.child_map & ~node.compact_map) | (node.vacant_compact ? '0 : vacant);
    end
    count = 0;
    for (int unsigned below = 0; below < pos; below++) count += members[below];
    return (node.compact_map[pos] ? node.compact_base : node.wide_base) + ptr_t'(count);
  endfunction

  // Lookups at every chunk of nodes with vacant positions first, last and between children of
  // both arrays, for either array. The next node is checked here from the rules and again by the
  // reference model at the output.
  task automatic vacant_lookups();
    logic [Positions-1:0] vacant[4];
    logic [Positions-1:0] compact_children[4];
    logic [Positions-1:0] wide_children[4];
    vacant[0] = 64'h8000_0000_0000_0001;
    compact_children[0] = 64'h0000_0000_0000_0f00;
    wide_children[0] = 64'h0000_00f0_0000_0000;
    vacant[1] = 64'h0000_0100_0010_0000;
    compact_children[1] = 64'h0000_0a00_00a0_0002;
    wide_children[1] = 64'h4000_0400_0005_0000;
    vacant[2] = 64'h5555_0000_0000_aaaa;
    compact_children[2] = 64'h0000_ff00_0000_0000;
    wide_children[2] = 64'h2222_00ff_ffff_5555;
    vacant[3] = 64'h0000_0000_0000_0001;
    compact_children[3] = 64'h7fff_ffff_ffff_fffe;
    wide_children[3] = 64'h0;
    for (int unsigned shape = 0; shape < 4; shape++) begin
      for (int unsigned kind = 0; kind < 2; kind++) begin
        wide_node_t node;
        ptr_t addr;
        node = vacant_node(kind[0], vacant[shape], compact_children[shape], wide_children[shape]);
        addr = ptr_t'($urandom_range(WideDepth - 1));
        program_q.push_back(write_item(1'b1, addr, word_t'(node)));
        drain();
        for (int unsigned mode = 0; mode < 3; mode++) begin
          if (mode == 0 && Stage > Ipv4Depth) continue;
          for (int unsigned chunk = 0; chunk < Positions; chunk++) begin
            slot_t slot;
            slot_t want;
            bit read;
            bit read_wide;
            ptr_t read_addr;
            logic [TailBits-1:0] window;
            mword_t word;
            int unsigned position;
            ptr_t expected;
            window = TailBits'($urandom());
            window[TailBits-1-:Stride] = Stride'(chunk);
            slot = form_lookup(addr, mode, window);
            // an IPv4 key past its last bit reads zeros, so the position is taken from the key
            position = 0;
            for (int unsigned k = 0; k < Stride; k++) begin
              position = (position << 1) | 32'(abit(slot.key, offset_of(depth_of(slot)) + k));
            end
            model_follow(slot, want, read, read_wide, read_addr, word);
            expected = expected_child(node, position);
            if (!node.child_map[position]) begin
              if (want.next.fmt != FmtNone) begin
                fail($sformatf("model leaves at position %0d", position));
              end
            end else if (want.next.ptr != expected ||
                         want.next.fmt != (node.compact_map[position] ? FmtCompact : FmtWide)) begin
              fail($sformatf("model child at position %0d differs from the format rules", position
                   ));
            end
            lookup_q.push_back(slot);
            while (lookup_q.size() > 8) @(posedge clk_i);
          end
        end
        drain();
      end
    end
  endtask

  task automatic random_traffic(input int unsigned cycles);
    int unsigned start;
    start = cycle;
    while (cycle - start < cycles) begin
      int unsigned choice;
      bit wide;
      int unsigned depth;
      choice = $urandom_range(99);
      wide = ($urandom_range(1) == 0);
      depth = wide ? WideDepth : CompactDepth;
      maint_pct = ($urandom_range(3) == 0) ? 100 : 50;
      if (choice < 30) begin
        program_q.push_back(
            write_item(
            wide, $urandom_range(depth - 1), wide ? random_wide_node() : random_compact_node()));
      end else if (choice < 50) begin
        program_q.push_back(read_item(wide, $urandom_range(depth - 1), 1'($urandom_range(1))));
      end else if (choice < 60) begin
        // write then read the same word in the next slot
        int unsigned addr;
        addr = $urandom_range(depth - 1);
        program_q.push_back(write_item(wide, addr, wide ? random_wide_node() : random_compact_node()
                            ));
        program_q.push_back(read_item(wide, addr, 1'b0));
      end else if (choice < 70) begin
        // two copy reads, then a read and a copy write in one slot on the other bank; the newest
        // word only behind a slot without a copy read
        item_t item;
        int unsigned addr;
        bit spaced;
        addr   = $urandom_range(depth - 2);
        spaced = ($urandom_range(1) == 0);
        program_q.push_back(read_item(wide, addr, 1'b1));
        program_q.push_back(read_item(wide, addr + 1, 1'b1));
        if (spaced) program_q.push_back(read_item(!wide, $urandom_range(WideDepth - 1), 1'b0));
        item = read_item(wide, $urandom_range(depth - 1), 1'($urandom_range(1)));
        item.slot.op.wr_en = 1'b1;
        item.slot.op.wr_mem = wide ? WideMem : CompactMem;
        item.slot.op.wr_src = (spaced && $urandom_range(1) == 0) ? WsrcCopyLast : WsrcCopyPrev;
        item.slot.op.wr_addr = ptr_t'($urandom_range(depth - 1));
        item.slot.op.wr_addr[0] = ~item.slot.op.rd_addr[0];
        program_q.push_back(item);
      end else if (choice < 78) begin
        // other memories on the same slot
        item_t item;
        slot_t slot;
        slot = random_maint_slot();
        slot.op.rd_en = 1'($urandom_range(1));
        slot.op.rd_copy = 1'($urandom_range(1));
        slot.op.rd_mem = wide_mem(Stage % NumStages + 1);
        slot.op.wr_en = 1'($urandom_range(1));
        slot.op.wr_mem = ($urandom_range(1) == 0) ? compact_mem(Stage % NumStages + 1) : MemRoot;
        slot.op.rd_en = slot.op.rd_en || !slot.op.wr_en;
        item = maint_item(slot);
        program_q.push_back(item);
      end else if (choice < 86) begin
        // parity error, then lookups aimed at the word
        flip_t flip;
        flip.wide = wide;
        flip.addr = $urandom_range(depth - 1);
        flip.bit_index = $urandom_range(wide ? WideStored : CompactStored);
        flip_q.push_back(flip);
        wait_cycles(1);
        for (int i = 0; i < 3; i++) begin
          slot_t slot;
          slot = random_lookup();
          if (slot.key.family == FamIpv4 && Stage > Ipv4Depth) continue;
          slot.next = '{fmt: wide ? FmtWide : FmtCompact, ptr: ptr_t'(flip.addr)};
          lookup_q.push_back(slot);
        end
      end else if (choice < 87) begin
        reset_request = 1'b1;
        wait_cycles(1);
      end
      lookup_pct = $urandom_range(100);
      while (program_q.size() > 8 || lookup_q.size() > 8) @(posedge clk_i);
      wait_cycles($urandom_range(3));
    end
    drain();
  endtask

  // copies planned ahead of their checks, two at most in flight
  bit          job_wide  [2];
  bit          job_insert[2];
  int unsigned job_rank  [2];
  int unsigned job_target[2];
  int unsigned job_words [2];
  mword_t      job_want  [2] [MaxArray + 1];

  function automatic int unsigned old_index(input bit insert, input int unsigned rank,
                                            input int unsigned index);
    /* verilator no_inline_task */
    if (insert) return (index > rank) ? index - 1 : index;
    return (index >= rank) ? index + 1 : index;
  endfunction

  // the slots of one array copy of size old words, with an entry inserted or removed at rank, in
  // the order of the update engine
  task automatic plan_copy(input int unsigned job, input bit wide, input bit insert,
                           input int unsigned size, input int unsigned rank, input bit poison);
    int unsigned depth;
    int unsigned source;
    int unsigned target;
    int unsigned words;
    int unsigned lead;
    int unsigned slots;
    word_t new_word;
    mem_id_t mem;
    depth = wide ? WideDepth : CompactDepth;
    mem = wide ? WideMem : CompactMem;
    words = insert ? size + 1 : size - 1;
    lead = insert ? rank + 1 : rank;

    // blocks of two words or more keep their bank parity, and a single word sits on either bank
    source = $urandom_range(depth / 2 - MaxArray);
    target = depth / 2 + job * depth / 4 + $urandom_range(depth / 4 - MaxArray - 2);
    if (size > 1 && words > 1) target[0] = source[0];
    new_word = wide ? random_wide_node() : random_compact_node();

    if (poison) begin
      flip_q.push_back('{wide: wide, addr: source + $urandom_range(size - 1),
                       bit_index: $urandom_range(wide ? WideStored : CompactStored)});
      while (flip_q.size() != 0) @(posedge clk_i);
      wait_cycles(1);
    end

    for (int unsigned k = 0; k < words; k++) begin
      if (insert && k == rank) begin
        job_want[job][k] = '{data: new_word, bad: 1'b0};
      end else begin
        int unsigned from;
        from = source + old_index(insert, rank, k);
        job_want[job][k] = wide ? wide_model[from] : compact_model[from];
        if (!wide) job_want[job][k].data = word_t'(job_want[job][k].data[CompactStored-1:0]);
      end
    end
    job_wide[job] = wide;
    job_insert[job] = insert;
    job_rank[job] = rank;
    job_target[job] = target;
    job_words[job] = words;

    slots = 0;
    for (int unsigned t = 0; t < words + 2; t++) begin
      item_t item;
      bit read;
      bit write;
      bit inserted;
      int unsigned read_index;
      int unsigned write_index;
      wsrc_e write_source;
      read = 1'b0;
      read_index = 0;
      if (t < words) begin
        read_index = copy_order(t, words, lead);
        read = !(insert && read_index == rank);
      end
      write = (t >= 2);
      write_index = write ? copy_order(t - 2, words, lead) : 0;
      inserted = insert && write && write_index == rank;
      write_source = WsrcCopyLast;
      if (inserted) begin
        write_source = WsrcFifo;
      end else if (t - 1 < words && !(insert && copy_order(t - 1, words, lead) == rank)) begin
        write_source = WsrcCopyPrev;
      end

      item = inserted ? write_item(wide, target + write_index, new_word) :
          maint_item(random_maint_slot());
      if (read) begin
        item.slot.op.rd_en   = 1'b1;
        item.slot.op.rd_copy = 1'b1;
        item.slot.op.rd_mem  = mem;
        item.slot.op.rd_addr = ptr_t'(source + old_index(insert, rank, read_index));
      end
      if (write) begin
        item.slot.op.wr_en   = 1'b1;
        item.slot.op.wr_mem  = mem;
        item.slot.op.wr_addr = ptr_t'(target + write_index);
        item.slot.op.wr_src  = write_source;
      end
      if (read && write && item.slot.op.rd_addr[0] == item.slot.op.wr_addr[0]) begin
        fail($sformatf("copy order reads and writes one bank in slot %0d", t));
      end
      program_q.push_back(item);
      slots++;
    end
    if (slots != words + 2) begin
      fail($sformatf("copy into %0d words took %0d slots", words, slots));
    end
  endtask

  // the new arrays as the slots left them, then as the design holds them
  task automatic check_copies(input int unsigned jobs, input int unsigned epoch);
    while (program_q.size() != 0) @(posedge clk_i);
    if (resets != epoch) return;
    for (int unsigned job = 0; job < jobs; job++) begin
      for (int unsigned k = 0; k < job_words[job]; k++) begin
        mword_t got;
        got = job_wide[job] ? wide_model[job_target[job]+k] : compact_model[job_target[job]+k];
        if (got != job_want[job][k]) begin
          fail($sformatf(
               "copy word %0d of %0d (insert %0d rank %0d) is wrong",
               k,
               job_words[job],
               job_insert[job],
               job_rank[job]
               ));
        end
      end
      for (int unsigned k = 0; k < job_words[job]; k++)
      program_q.push_back(read_item(job_wide[job], job_target[job] + k, 1'b0));
    end
    maint_pct = 100;
    while (program_q.size() != 0) @(posedge clk_i);
    if (resets == epoch) cov[CovCopyDone] += jobs;
  endtask

  // one copy, its slots back to back or with lookups between them
  task automatic array_copy(input bit wide, input bit insert, input int unsigned size,
                            input int unsigned rank, input bit back_to_back);
    int unsigned epoch;
    epoch = resets;
    maint_pct = back_to_back ? 100 : 40;
    lookup_pct = back_to_back ? 0 : 60;
    plan_copy(0, wide, insert, size, rank, $urandom_range(9) == 0);
    check_copies(1, epoch);
  endtask

  // two copies whose slots follow each other with nothing between
  task automatic copy_pair(input bit wide0, input bit insert0, input int unsigned size0,
                           input int unsigned rank0, input bit wide1, input bit insert1,
                           input int unsigned size1, input int unsigned rank1, input bit poison,
                           input bit interleave);
    int unsigned epoch;
    epoch = resets;
    maint_pct = 0;
    lookup_pct = 0;
    plan_copy(0, wide0, insert0, size0, rank0, poison);
    plan_copy(1, wide1, insert1, size1, rank1, 1'b0);
    maint_pct  = interleave ? 50 : 100;
    lookup_pct = interleave ? 50 : 0;
    check_copies(2, epoch);
  endtask

  // inserts and removes at both ends of 8- and 64-entry arrays
  task automatic copy_ends();
    int unsigned sizes [4] = '{7, 8, 63, 64};
    int unsigned count;
    count = 0;
    foreach (sizes[i]) begin
      for (int unsigned end_index = 0; end_index < 2; end_index++) begin
        if (sizes[i] < MaxArray) begin
          array_copy(count % 2 == 0, 1'b1, sizes[i], end_index * sizes[i], count % 3 == 0);
          count++;
        end
        array_copy(count % 2 == 0, 1'b0, sizes[i], end_index * (sizes[i] - 1), count % 3 == 0);
        count++;
        copy_pair(1'b1, 1'b0, sizes[i], end_index * (sizes[i] - 1), 1'b1, 1'b1, sizes[i] - 1,
                  end_index * (sizes[i] - 1), 1'b1, count % 2 == 0);
        copy_pair(1'b0, 1'b1, sizes[i] - 1, end_index * (sizes[i] - 1), 1'b1, 1'b0, sizes[i],
                  end_index * (sizes[i] - 1), 1'b0, count % 2 != 0);
        count++;
      end
    end
    drain();
  endtask

  task automatic copies();
    if (AllCopies) begin
      int unsigned count;
      count = 0;
      for (int unsigned size = 1; size <= MaxArray; size++) begin
        for (int unsigned rank = 0; rank <= size; rank++) begin
          if (size < MaxArray) array_copy(count % 2 == 0, 1'b1, size, rank, count % 3 != 0);
          count++;
          if (rank < size && size > 1) begin
            array_copy(count % 2 == 0, 1'b0, size, rank, count % 3 != 0);
          end
          count++;
        end
      end
    end else begin
      for (int i = 0; i < SomeCopies; i++) begin
        int unsigned size;
        bit insert;
        insert = ($urandom_range(1) == 0);
        size   = insert ? $urandom_range(MaxArray - 1, 1) : $urandom_range(MaxArray, 2);
        array_copy($urandom_range(1) == 0, insert, size, $urandom_range(insert ? size : size - 1),
                   $urandom_range(1) == 0);
      end
    end
    copy_ends();
    drain();
  endtask

  task automatic check_coverage();
    for (int i = 0; i < CovCount; i++) begin
      cov_e point;
      point = cov_e'(i);
      if (point == CovIpv4Read && Stage > Ipv4Depth) continue;
      if (point == CovIpv4Pass && Stage <= Ipv4Depth) continue;
      if (cov[i] == 0) fail($sformatf("cover point %s never hit", point.name()));
    end
  endtask

  // scenario
  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    @(posedge clk_i);
    void'($urandom(seed * 131 + Stage));
    while (in_reset) @(posedge clk_i);

    maint_pct  = 100;
    lookup_pct = 0;
    fill_memories();
    filled = 1'b1;

    lookup_pct = 30;
    sweep_chunks();
    carry_bases();
    compact_forms();
    vacant_lookups();

    random_traffic(RandomCycles);

    maint_pct = 100;
    copies();

    // reset in the middle of back-to-back copies, then one more copy
    fork
      array_copy(1'b1, 1'b1, 40, 17, 1'b1);
      begin
        wait_cycles(20);
        reset_request = 1'b1;
      end
    join
    drain();
    array_copy(1'b0, 1'b0, 33, 5, 1'b1);
    drain();

    check_coverage();
    $display("stage %0d: %0d cycles, %0d resets, %0d copies, %0d errors", Stage, cycle, resets,
             cov[CovCopyDone], errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
