// the model reads only the fields it needs from whole slots and node words
/* verilator lint_off UNUSEDSIGNAL */
module root_bench
  import pnj_pkg::*;
  import pnj_unit_pkg::*;
(
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned Depth = alloc_depth(AllocRoot, 1'b1);
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned ErrorPrints = 20;
  localparam int unsigned ChunkBits = 64;

  typedef logic [RootWordWidth:0] word_t;

  typedef struct {
    word_t data;
    bit    bad;
  } mword_t;

  typedef struct {
    slot_t       slot;
    bit          has_data;
    word_t       data;
    bit          pushed;
    int unsigned ready;
  } item_t;

  // the slot leaves a cycle after its return and parity event
  typedef struct {
    int unsigned due;
    slot_t       slot;
    bit          ret_valid;
    mret_t       ret;
    bit          perr_valid;
    perr_event_t perr;
  } expect_t;

  typedef struct {
    int unsigned addr;
    int unsigned bit_index;
  } flip_t;

  typedef enum int unsigned {
    CovLen1,
    CovLen2,
    CovLen3,
    CovLen4,
    CovLen5,
    CovLen6,
    CovLen7,
    CovNoMatch,
    CovResultChunk0,
    CovResultChunk1,
    CovResultChunk2,
    CovResultChunk3,
    CovChildWide,
    CovChildCompact,
    CovNoChild,
    CovChildChunk0,
    CovChildChunk1,
    CovChildChunk2,
    CovChildChunk3,
    CovIpv4,
    CovIpv6,
    CovPerrLookup,
    CovPerrWalk,
    CovWalkRead,
    CovMaintRead,
    CovReset,
    CovForeign,
    CovChildCarry,
    CovResultCarry,
    CovCount
  } cov_e;

  logic        rst_n;
  slot_t       slot_in;
  slot_t       slot_out;
  wdata_push_t wdata;
  logic        wdata_pop;
  mret_t       ret;
  perr_event_t perr;

  pnj_trie_root #(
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

  mword_t      model         [   Depth];
  word_t       fifo          [       $];
  int unsigned credit;
  item_t       program_q     [       $];
  slot_t       lookup_q      [       $];
  flip_t       flip_q        [       $];
  expect_t     expect_q      [       $];
  expect_t     early_q       [       $];
  int unsigned pop_due       [       $];
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned resets;
  int unsigned cov           [CovCount];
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
    if (errors <= ErrorPrints) $display("ERROR: root cycle %0d: %s", cycle, message);
  endtask

  function automatic int unsigned position_of(input key_t key);
    /* verilator no_inline_task */
    return (key.family == FamIpv6) ? int'(key.addr[AddrWidth-1-:8]) : int'(key.addr[31-:8]);
  endfunction

  function automatic key_t set_position(input key_t key, input int unsigned position);
    /* verilator no_inline_task */
    key_t result;
    result = key;
    if (key.family == FamIpv6) result.addr[AddrWidth-1-:8] = 8'(position);
    else result.addr[31-:8] = 8'(position);
    return result;
  endfunction

  // each chunk of each map at its own density
  function automatic word_t random_root();
    /* verilator no_inline_task */
    root_node_t node;
    logic [255:0] internal;
    for (int chunk = 0; chunk < 4; chunk++) begin
      node.child_map[chunk*ChunkBits+:ChunkBits] = random_map($urandom_range(5));
      node.compact_map[chunk*ChunkBits+:ChunkBits] =
          node.child_map[chunk*ChunkBits+:ChunkBits] & random_map($urandom_range(5));
      internal[chunk*ChunkBits+:ChunkBits] = random_map($urandom_range(5));
      node.wide_base[chunk] = ptr_t'($urandom());
      node.compact_base[chunk] = ptr_t'($urandom());
      node.result_base[chunk] = rptr_t'($urandom());
    end
    node.internal_map = internal[254:0];
    return word_t'(node);
  endfunction

  // a position with a child or under a stored prefix of the word
  function automatic int unsigned aim_position(input mword_t word);
    /* verilator no_inline_task */
    root_node_t node;
    int unsigned picks[$];
    int unsigned position;
    node = root_node_t'(word.data[RootWordWidth-1:0]);
    position = $urandom_range(255);
    if ($urandom_range(1) == 0) begin
      for (int unsigned pos = 0; pos < 256; pos++) if (node.child_map[pos]) picks.push_back(pos);
      if (picks.size() != 0) position = picks[$urandom_range(picks.size()-1)];
    end else begin
      for (int unsigned bit_index = 1; bit_index < 255; bit_index++) begin
        if (node.internal_map[bit_index]) picks.push_back(bit_index + 1);
      end
      if (picks.size() != 0) begin
        int unsigned heap;
        int unsigned len;
        heap = picks[$urandom_range(picks.size()-1)];
        len  = floor_log2(heap);
        for (int unsigned k = 0; k < len; k++) position[7-k] = heap[len-1-k];
      end
    end
    return position;
  endfunction

  function automatic slot_t random_lookup();
    slot_t slot;
    slot = random_slot();
    if ($urandom_range(99) < walk_pct) begin
      slot.kind = SlotMaint;
      slot.op.walk = 1'b1;
      slot.op.rd_en = 1'b0;
      slot.op.wr_en = 1'b0;
    end else begin
      slot.kind = SlotLookup;
    end
    slot.key   = random_key($urandom_range(1) == 0);
    slot.pass2 = 1'b0;
    if ($urandom_range(9) == 0) begin
      slot.next.fmt = FmtNone;
    end else begin
      // the root reads for any format the table gives, though that is always wide
      slot.next.fmt = ($urandom_range(7) == 0) ? FmtCompact : FmtWide;
      slot.next.ptr = ptr_t'($urandom_range(Depth - 1));
      if ($urandom_range(99) < aim_pct) begin
        slot.key = set_position(slot.key, aim_position(model[int'(slot.next.ptr)]));
      end
    end
    return slot;
  endfunction

  // reference lookup of the root
  function automatic void model_follow(input slot_t slot, output slot_t result, output bit read,
                                       output mword_t word);
    root_node_t node;
    int unsigned position;
    int unsigned chunk;
    bit found;
    result = slot;
    read   = 1'b0;
    word   = '{data: '0, bad: 1'b0};
    if (slot.next.fmt == FmtNone) return;
    read = 1'b1;
    word = model[int'(slot.next.ptr)];
    cov[(slot.key.family==FamIpv4)?CovIpv4 : CovIpv6]++;
    if (word.bad) begin
      result.next = '{fmt: FmtNone, ptr: '0};
      result.perr = 1'b1;
      return;
    end
    node = root_node_t'(word.data[RootWordWidth-1:0]);
    position = position_of(slot.key);
    chunk = position / ChunkBits;

    result.next = '{fmt: FmtNone, ptr: '0};
    if (node.child_map[position]) begin
      bit is_compact;
      int unsigned count;
      is_compact = node.compact_map[position];
      count = 0;
      for (int unsigned pos = chunk * ChunkBits; pos < position; pos++) begin
        if (node.child_map[pos] && node.compact_map[pos] == is_compact) count++;
      end
      result.next.fmt = is_compact ? FmtCompact : FmtWide;
      result.next.ptr = (is_compact ? node.compact_base[chunk] : node.wide_base[chunk]) +
          ptr_t'(count);
      cov[is_compact?CovChildCompact : CovChildWide]++;
      cov[CovChildChunk0+chunk]++;
      if (32'((is_compact ? node.compact_base[chunk] : node.wide_base[chunk]) & 63) + count > 63)
        cov[CovChildCarry]++;
    end else begin
      cov[CovNoChild]++;
    end

    found = 1'b0;
    for (int len = RootStride - 1; len >= 1 && !found; len--) begin
      int unsigned heap;
      int unsigned result_chunk;
      heap = (1 << len) + (position >> (RootStride - len));
      if (node.internal_map[heap-1]) begin
        int unsigned count;
        result_chunk = (heap - 1) / ChunkBits;
        count = 0;
        for (
            int unsigned bit_index = result_chunk * ChunkBits; bit_index + 1 < heap; bit_index++
        ) begin
          count += node.internal_map[bit_index];
        end
        result.best = '{
            valid: 1'b1,
            len: len_t'(len),
            is_inline: 1'b0,
            value: node.result_base[result_chunk] + rptr_t'(count)
        };
        found = 1'b1;
        cov[CovLen1+len-1]++;
        if (32'(node.result_base[result_chunk] & 63) + count > 63) cov[CovResultCarry]++;
        cov[CovResultChunk0+result_chunk]++;
      end
    end
    if (!found) cov[CovNoMatch]++;
  endfunction

  function automatic mret_t make_ret(input slot_t slot, input ptr_t addr, input mword_t word);
    /* verilator no_inline_task */
    mret_t result;
    result = '0;
    result.valid = 1'b1;
    result.mtag = slot.op.mtag;
    result.mem = MemRoot;
    result.addr = addr;
    result.walk = slot.op.walk;
    result.pass2 = slot.pass2;
    result.fmt = FmtWide;
    result.perr = word.bad;
    result.data = RetDataWidth'(word.data);
    return result;
  endfunction

  task automatic drive(input slot_t slot);
    expect_t entry;
    expect_t early;
    entry = '{
        due: cycle + 3,
        slot: slot,
        ret_valid: 1'b0,
        ret: '0,
        perr_valid: 1'b0,
        perr: '0
    };
    early = entry;
    early.due = cycle + 2;
    if (slot.kind == SlotLookup || (slot.kind == SlotMaint && slot.op.walk)) begin
      bit read;
      mword_t word;
      model_follow(slot, entry.slot, read, word);
      if (read && slot.kind == SlotMaint) begin
        early.ret_valid = 1'b1;
        early.ret = make_ret(slot, slot.next.ptr, word);
        cov[CovWalkRead]++;
        if (word.bad) cov[CovPerrWalk]++;
      end else if (read && word.bad) begin
        early.perr_valid = 1'b1;
        early.perr = '{valid: 1'b1, mem: MemRoot, addr: slot.next.ptr};
        cov[CovPerrLookup]++;
      end
    end else if (slot.kind == SlotMaint) begin
      if ((slot.op.rd_en && slot.op.rd_mem != MemRoot) ||
          (slot.op.wr_en && slot.op.wr_mem != MemRoot)) begin
        cov[CovForeign]++;
      end
      if (slot.op.wr_en && slot.op.wr_mem == MemRoot) begin
        if (fifo.size() == 0) begin
          fail("testbench: write with no data pushed");
        end else begin
          model[int'(slot.op.wr_addr)] = '{data: fifo.pop_front(), bad: 1'b0};
        end
        pop_due.push_back(cycle + 1);
      end
      if (slot.op.rd_en && slot.op.rd_mem == MemRoot) begin
        early.ret_valid = 1'b1;
        early.ret = make_ret(slot, slot.op.rd_addr, model[int'(slot.op.rd_addr)]);
        cov[CovMaintRead]++;
      end
    end
    if (slot.kind != SlotIdle) begin
      expect_q.push_back(entry);
      early_q.push_back(early);
    end
    slot_in = slot;
  endtask

  task automatic check_outputs();
    expect_t entry;
    bit pop;
    if (expect_q.size() != 0 && expect_q[0].due < cycle) begin
      fail("slot expectation left behind");
      expect_q.delete();
    end
    if (early_q.size() != 0 && early_q[0].due < cycle) begin
      fail("return expectation left behind");
      early_q.delete();
    end

    if (expect_q.size() != 0 && expect_q[0].due == cycle) begin
      entry = expect_q.pop_front();
      if (slot_out !== entry.slot) begin
        fail($sformatf("slot\n  got  %h\n  want %h", slot_out, entry.slot));
      end
    end else if (slot_out.kind !== SlotIdle) begin
      fail($sformatf("slot kind %0d where idle", slot_out.kind));
    end

    if (early_q.size() != 0 && early_q[0].due == cycle) begin
      entry = early_q.pop_front();
    end else begin
      entry = '{due: cycle, slot: '0, ret_valid: 1'b0, ret: '0, perr_valid: 1'b0, perr: '0};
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

    pop = 1'b0;
    if (pop_due.size() != 0 && pop_due[0] == cycle) pop = (pop_due.pop_front() == cycle);
    if (wdata_pop !== pop) fail($sformatf("write-data pop %b, want %b", wdata_pop, pop));
    if (wdata_pop === 1'b1) credit++;
  endtask

  task automatic apply_flip(input flip_t flip);
    dut.u_ram.gen_flops.mem_q[flip.addr][flip.bit_index] ^= 1'b1;
    if (flip.bit_index <= RootWordWidth) model[flip.addr].data[flip.bit_index] ^= 1'b1;
    model[flip.addr].bad ^= 1'b1;
  endtask

  function automatic bit item_ready(input item_t item);
    return !item.has_data || (item.pushed && cycle >= item.ready);
  endfunction

  task automatic push_data();
    wdata = '0;
    for (int i = 0; i < program_q.size(); i++) begin
      if (program_q[i].has_data && !program_q[i].pushed) begin
        if (credit != 0) begin
          wdata.valid = 1'b1;
          wdata.mem   = MemRoot;
          wdata.data  = WdataWidth'(program_q[i].data);
          credit--;
          fifo.push_back(program_q[i].data);
          program_q[i].pushed = 1'b1;
          program_q[i].ready  = cycle + 1 + $urandom_range(2);
        end
        break;
      end
    end
    if (!wdata.valid && $urandom_range(7) == 0) begin
      wdata.valid = 1'b1;
      wdata.mem   = ($urandom_range(1) == 0) ? MemVrf : wide_mem(1);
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
    early_q.delete();
    pop_due.delete();
    program_q.delete();
    fifo.delete();
    credit = FifoDepth;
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
    slot.op.rd_mem = MemRoot;
    slot.op.rd_addr = ptr_t'($urandom_range(Depth - 1));
    return slot;
  endfunction

  `include "pnj_trie_drive.svh"

  initial begin
    rst_n = 1'b0;
    in_reset = 1'b1;
    reset_left = 3;
    reset_request = 1'b0;
    filled = 1'b0;
    cycle = 0;
    errors = 0;
    resets = 0;
    credit = FifoDepth;
    maint_pct = 100;
    lookup_pct = 0;
    walk_pct = 10;
    aim_pct = 70;
    foreach (cov[i]) cov[i] = 0;
    wdata   = '0;
    slot_in = '0;
    seed = run_seed();
    void'($urandom(seed * 97));
    drive_slots();
  end

  function automatic item_t maint_item(input slot_t slot);
    /* verilator no_inline_task */
    return '{slot: slot, has_data: 1'b0, data: '0, pushed: 1'b0, ready: 0};
  endfunction

  function automatic item_t write_item(input int unsigned addr, input word_t data);
    /* verilator no_inline_task */
    item_t item;
    slot_t slot;
    slot = random_maint_slot();
    slot.op.wr_en = 1'b1;
    slot.op.wr_mem = MemRoot;
    slot.op.wr_addr = ptr_t'(addr);
    slot.op.wr_src = WsrcFifo;
    item = maint_item(slot);
    item.has_data = 1'b1;
    item.data = data;
    return item;
  endfunction

  function automatic item_t read_item(input int unsigned addr);
    /* verilator no_inline_task */
    slot_t slot;
    slot = random_maint_slot();
    slot.op.rd_en = 1'b1;
    slot.op.rd_mem = MemRoot;
    slot.op.rd_addr = ptr_t'(addr);
    return maint_item(slot);
  endfunction

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic drain();
    while (program_q.size() != 0 || lookup_q.size() != 0 || in_reset) @(posedge clk_i);
    wait_cycles(5);
  endtask

  // dense root words with carrying bases in every chunk, every position of each
  task automatic carry_bases();
    for (int node = 0; node < 4; node++) begin
      root_node_t value;
      logic [255:0] internal;
      ptr_t addr;
      addr = ptr_t'($urandom_range(Depth - 1));
      for (int chunk = 0; chunk < 4; chunk++) begin
        value.child_map[chunk*ChunkBits+:ChunkBits] = random_map(4);
        value.compact_map[chunk*ChunkBits+:ChunkBits] =
            value.child_map[chunk*ChunkBits+:ChunkBits] & random_map($urandom_range(5));
        internal[chunk*ChunkBits+:ChunkBits] = random_map(4);
        value.wide_base[chunk] = ptr_t'(carry_base(PtrWidth));
        value.compact_base[chunk] = ptr_t'(carry_base(PtrWidth));
        value.result_base[chunk] = carry_base(ResultPtrWidth);
      end
      value.internal_map = internal[254:0];
      program_q.push_back(write_item(addr, word_t'(value)));
      drain();
      for (int unsigned position = 0; position < 256; position++) begin
        slot_t slot;
        slot = random_slot();
        slot.kind = SlotLookup;
        slot.pass2 = 1'b0;
        slot.key = set_position(random_key($urandom_range(1) == 0), position);
        slot.next = '{fmt: FmtWide, ptr: addr};
        lookup_q.push_back(slot);
        while (lookup_q.size() > 16) @(posedge clk_i);
      end
      drain();
    end
  endtask

  // every position of a few words, both families
  task automatic sweep_positions();
    for (int node = 0; node < 8; node++) begin
      ptr_t addr;
      addr = ptr_t'($urandom_range(Depth - 1));
      for (int unsigned position = 0; position < 256; position++) begin
        for (int family = 0; family < 2; family++) begin
          slot_t slot;
          slot = random_slot();
          slot.kind = ($urandom_range(7) == 0) ? SlotMaint : SlotLookup;
          slot.op.walk = 1'b1;
          slot.op.rd_en = 1'b0;
          slot.op.wr_en = 1'b0;
          slot.pass2 = 1'b0;
          slot.key = set_position(random_key(family == 0), position);
          slot.next = '{fmt: FmtWide, ptr: addr};
          lookup_q.push_back(slot);
        end
      end
      while (lookup_q.size() > 16) @(posedge clk_i);
    end
    drain();
  endtask

  task automatic random_traffic(input int unsigned cycles);
    int unsigned start;
    start = cycle;
    while (cycle - start < cycles) begin
      int unsigned choice;
      choice = $urandom_range(99);
      maint_pct = ($urandom_range(3) == 0) ? 100 : 50;
      if (choice < 25) begin
        program_q.push_back(write_item($urandom_range(Depth - 1), random_root()));
      end else if (choice < 45) begin
        program_q.push_back(read_item($urandom_range(Depth - 1)));
      end else if (choice < 55) begin
        int unsigned addr;
        addr = $urandom_range(Depth - 1);
        program_q.push_back(write_item(addr, random_root()));
        program_q.push_back(read_item(addr));
      end else if (choice < 65) begin
        // this pool on one side of the slot, another memory on the other
        item_t item;
        if ($urandom_range(1) == 0) begin
          item = read_item($urandom_range(Depth - 1));
          item.slot.op.wr_en = 1'b1;
          item.slot.op.wr_mem = wide_mem(1);
          item.slot.op.wr_src = wsrc_e'($urandom_range(2));
        end else begin
          item = write_item($urandom_range(Depth - 1), random_root());
          item.slot.op.rd_en = 1'b1;
          item.slot.op.rd_copy = 1'($urandom_range(1));
          item.slot.op.rd_mem = compact_mem(1);
        end
        program_q.push_back(item);
      end else if (choice < 72) begin
        item_t item;
        slot_t slot;
        slot = random_maint_slot();
        slot.op.rd_en = 1'b1;
        slot.op.rd_copy = 1'($urandom_range(1));
        slot.op.rd_mem = ($urandom_range(1) == 0) ? MemVrf : wide_mem(1);
        slot.op.wr_en = 1'($urandom_range(1));
        slot.op.wr_mem = MemResult;
        item = maint_item(slot);
        program_q.push_back(item);
      end else if (choice < 82) begin
        flip_t flip;
        flip.addr = $urandom_range(Depth - 1);
        flip.bit_index = $urandom_range(RootWordWidth + 1);
        flip_q.push_back(flip);
        wait_cycles(1);
        for (int i = 0; i < 3; i++) begin
          slot_t slot;
          slot = random_lookup();
          slot.next = '{fmt: FmtWide, ptr: ptr_t'(flip.addr)};
          lookup_q.push_back(slot);
        end
      end else if (choice < 83) begin
        reset_request = 1'b1;
        wait_cycles(1);
      end
      lookup_pct = $urandom_range(100);
      while (program_q.size() > 8 || lookup_q.size() > 8) @(posedge clk_i);
      wait_cycles($urandom_range(3));
    end
    drain();
  endtask

  task automatic check_coverage();
    for (int i = 0; i < CovCount; i++) begin
      cov_e point;
      point = cov_e'(i);
      if (cov[i] == 0) fail($sformatf("cover point %s never hit", point.name()));
    end
  endtask

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    @(posedge clk_i);
    void'($urandom(seed * 131));
    while (in_reset) @(posedge clk_i);

    maint_pct  = 100;
    lookup_pct = 0;
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      program_q.push_back(write_item(addr, random_root()));
      while (program_q.size() > 8) @(posedge clk_i);
    end
    drain();
    filled = 1'b1;

    lookup_pct = 30;
    sweep_positions();
    carry_bases();
    random_traffic(RandomCycles);

    check_coverage();
    $display("root: %0d cycles, %0d resets, %0d errors", cycle, resets, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
