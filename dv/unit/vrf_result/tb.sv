// the models take whole records and read only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
// the reset drives both the flops and the disable of the assertions
/* verilator lint_off SYNCASYNCNET */
module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam bit Reduced = 1'b1;
  localparam int unsigned VrfStored = VrfWordWidth + 1;
  localparam int unsigned ResultDepth = alloc_depth(AllocResult, Reduced);
  localparam int unsigned BankDepth = ResultDepth / 2;
  localparam int unsigned ResultStored = ResultWordWidth + 2;
  localparam int unsigned WdataDepth = 4;
  localparam int unsigned ResultWdataDepth = 16;
  localparam int unsigned Latency = 2;
  localparam int unsigned PipeSize = 4;
  localparam int unsigned WatchdogCycles = 2000000;

  // result write-data entry: odd source, even source, free mark, two results
  localparam int unsigned FreeBit = ResultWordWidth;
  localparam int unsigned EvenSourceBit = ResultWordWidth + 1;
  localparam int unsigned OddSourceBit = ResultWordWidth + 4;
  localparam int unsigned EntryWidth = ResultWordWidth + 7;
  localparam int unsigned NumSources = 5;
  localparam int unsigned MaxWords = MaxBlock / 2;

  typedef logic [VrfWordWidth-1:0] vrf_word_t;
  typedef logic [ResultWordWidth:0] result_word_t;
  typedef logic [EntryWidth-1:0] result_entry_t;

  typedef struct {
    bit          busy;
    slot_t       slot;
    mret_t       ret;
    perr_event_t perr;
  } vrf_expect_t;

  typedef struct {
    bit           entry_valid;
    seq_t         seq;
    trie_result_t entry;
    mret_t        ret;
    perr_event_t  perr;
  } result_expect_t;

  typedef struct {
    result_word_t data;
    bit           bad;
  } copy_word_t;

  // one slot of an array copy, in old and new array word indices
  typedef struct {
    bit          read;
    int unsigned read_word;
    bit          write;
    int unsigned write_word;
    wsrc_e       source;
  } copy_step_t;

  // a result of an array, and whether the word it was copied from is bad
  typedef struct {
    result_t value;
    bit      bad;
  } array_result_t;

  logic         clk;
  logic         rst_n;
  wdata_push_t  wdata;
  slot_t        vrf_slot_in;
  slot_t        vrf_slot_out;
  logic         vrf_pop;
  mret_t        vrf_ret;
  perr_event_t  vrf_perr;
  logic         sweep_done;
  slot_t        result_slot;
  logic         entry_valid;
  seq_t         entry_seq;
  trie_result_t entry;
  logic         result_pop;
  mret_t        result_ret;
  perr_event_t  result_perr;

  pnj_vrf_table #(
      .Reduced(Reduced)
  ) u_vrf (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .slot_i      (vrf_slot_in),
      .slot_o      (vrf_slot_out),
      .wdata_i     (wdata),
      .wdata_pop_o (vrf_pop),
      .ret_o       (vrf_ret),
      .perr_o      (vrf_perr),
      .sweep_done_o(sweep_done)
  );

  pnj_result_stage #(
      .Reduced(Reduced)
  ) u_result (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_i       (result_slot),
      .entry_valid_o(entry_valid),
      .entry_seq_o  (entry_seq),
      .entry_o      (entry),
      .wdata_i      (wdata),
      .wdata_pop_o  (result_pop),
      .ret_o        (result_ret),
      .perr_o       (result_perr)
  );

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(WatchdogCycles)) u_watchdog ();

  initial rst_n = 1'b0;

  random_stream rng = new();

  // backdoor into the arrays: random contents and flipped bits
  function automatic void scribble_vrf();
    for (int i = 0; i < VrfDepth; i++) begin
      u_vrf.u_ram.gen_flops.mem_q[i] = VrfStored'({rng.rand32(), rng.rand32()});
    end
  endfunction

  function automatic void scribble_result();
    for (int i = 0; i < BankDepth; i++) begin
      u_result.gen_bank[0].u_ram.gen_flops.mem_q[i] = ResultStored'(rng.rand32());
      u_result.gen_bank[1].u_ram.gen_flops.mem_q[i] = ResultStored'(rng.rand32());
    end
  endfunction

  function automatic void flip_vrf(int unsigned index, int unsigned position);
    u_vrf.u_ram.gen_flops.mem_q[index][position] = !u_vrf.u_ram.gen_flops.mem_q[index][position];
  endfunction

  function automatic void flip_result(int unsigned word, int unsigned position);
    if (word % 2 == 0) begin
      u_result.gen_bank[0].u_ram.gen_flops.mem_q[word/2][position] =
          !u_result.gen_bank[0].u_ram.gen_flops.mem_q[word/2][position];
    end else begin
      u_result.gen_bank[1].u_ram.gen_flops.mem_q[word/2][position] =
          !u_result.gen_bank[1].u_ram.gen_flops.mem_q[word/2][position];
    end
  endfunction

  // test state
  int unsigned cycle;
  int unsigned errors;
  string stage;

  // vrf table model
  vrf_word_t vrf_model[VrfDepth];
  bit vrf_bad[VrfDepth];
  vrf_word_t vrf_fifo[$];
  vrf_expect_t vrf_expect[PipeSize];
  bit vrf_pop_expect[PipeSize];

  // result stage model
  result_word_t result_model[ResultDepth];
  bit result_known[ResultDepth];
  bit result_bad[ResultDepth];
  result_entry_t result_fifo[$];
  result_entry_t result_plan[$];
  copy_word_t copy_model[2];
  int unsigned copies_seen;
  result_expect_t result_expect[PipeSize];
  bit result_pop_expect[PipeSize];
  int unsigned known_words[$];

  // counts
  int unsigned vrf_lookups;
  int unsigned vrf_perrs;
  int unsigned result_reads;
  int unsigned result_perrs;
  int unsigned copy_writes;
  int unsigned copies_in_flight;
  int unsigned half_sources[NumSources];
  int unsigned halves_in_flight;
  int unsigned poisoned_halves;
  int unsigned result_fifo_full;
  int unsigned shifts;
  int unsigned shift_slots;
  bit last_copy_read;

  function automatic void fail(string what);
    errors++;
    $display("TEST FAILED: %s", what);
    $error("cycle %0d (%s): %s", cycle, stage, what);
  endfunction

  function automatic void clear_expectations();
    for (int i = 0; i < PipeSize; i++) begin
      vrf_expect[i].busy = 1'b0;
      vrf_expect[i].slot = idle_slot();
      vrf_expect[i].ret = '0;
      vrf_expect[i].perr = '0;
      vrf_pop_expect[i] = 1'b0;
      result_expect[i].entry_valid = 1'b0;
      result_expect[i].ret = '0;
      result_expect[i].perr = '0;
      result_pop_expect[i] = 1'b0;
    end
  endfunction

  function automatic key_t rand_key();
    key_t key;
    key.vrf = vrf_t'(rng.rand32());
    key.family = family_e'(rng.rand32() % 2);
    key.addr = rng.rand128();
    return key;
  endfunction

  function automatic maint_op_t other_op();
    maint_op_t op = maint_op_t'({rng.rand32(), rng.rand32(), rng.rand32()});
    op.walk   = 1'b0;
    op.rd_mem = MemRoot + mem_id_t'(rng.rand32() % 20);
    op.wr_mem = MemRoot + mem_id_t'(rng.rand32() % 20);
    return op;
  endfunction

  function automatic result_entry_t make_entry(int unsigned odd_source, int unsigned even_source,
                                               result_word_t word);
    result_entry_t packed_entry = EntryWidth'(word);
    packed_entry[OddSourceBit+:3]  = 3'(odd_source);
    packed_entry[EvenSourceBit+:3] = 3'(even_source);
    return packed_entry;
  endfunction

  // Random entries name only copy words that exist when they are pushed, and so also when they
  // are popped.
  function automatic int unsigned random_source();
    if (rng.chance(50) || copies_seen == 0) return 0;
    return rng.pick(1, (copies_seen == 1) ? 2 : NumSources - 1);
  endfunction

  // Write data bus: one push per cycle for any memory, at most four waiting per memory and
  // sixteen for the result ram. A word popped in this cycle frees its place only in the next one.
  // Entries planned for an array copy go ahead of random ones.
  function automatic void drive_wdata(int unsigned vrf_percent, int unsigned result_percent,
                                      int unsigned vrf_held, int unsigned result_held);
    wdata = '0;
    wdata.data = {32{rng.rand32()}};
    if (result_held < ResultWdataDepth && result_plan.size() != 0) begin
      wdata.valid = 1'b1;
      wdata.mem = MemResult;
      wdata.data[EntryWidth-1:0] = result_plan.pop_front();
      result_fifo.push_back(wdata.data[EntryWidth-1:0]);
    end else if (vrf_held < WdataDepth && rng.chance(vrf_percent)) begin
      wdata.valid = 1'b1;
      wdata.mem   = MemVrf;
      vrf_fifo.push_back(wdata.data[VrfWordWidth-1:0]);
    end else if (result_held < ResultWdataDepth && rng.chance(result_percent)) begin
      wdata.valid = 1'b1;
      wdata.mem = MemResult;
      wdata.data[EntryWidth-1:0] =
          make_entry(random_source(), random_source(), wdata.data[ResultWordWidth:0]);
      result_fifo.push_back(wdata.data[EntryWidth-1:0]);
    end else if (rng.chance(30)) begin
      wdata.valid = 1'b1;
      wdata.mem   = MemRoot + mem_id_t'(rng.rand32() % 20);
    end
    if (result_fifo.size() == ResultWdataDepth) result_fifo_full++;
  endfunction

  // vrf table: the slot of this cycle and what it must give two cycles later
  function automatic void drive_vrf(bit active, int unsigned fifo_ready);
    slot_t slot = '0;
    vrf_expect_t want;
    vrf_entry_t stored;
    int unsigned index;
    int unsigned choice = rng.rand32() % 100;
    want.busy = 1'b0;
    want.ret  = '0;
    want.perr = '0;
    slot.kind = SlotIdle;
    if (active && choice < 85) begin
      slot.seq   = seq_t'(rng.rand32());
      slot.pass2 = 1'b0;
      slot.key   = rand_key();
      slot.next  = node_ref_t'(rng.rand32());
      slot.best  = best_t'({rng.rand32(), rng.rand32()});
      slot.perr  = rng.chance(10);
      if (choice < 45) begin
        slot.kind = SlotLookup;
      end else begin
        slot.kind = SlotMaint;
        slot.op   = other_op();
        if (choice < 55) begin
          slot.op.walk  = 1'b1;
          slot.op.rd_en = 1'b0;
          slot.op.wr_en = 1'b0;
        end else if (choice < 70) begin
          slot.op.rd_en   = 1'b1;
          slot.op.rd_mem  = MemVrf;
          slot.op.rd_addr = ptr_t'(rng.rand32() % VrfDepth);
        end else if (choice < 80 && fifo_ready != 0) begin
          slot.op.rd_en   = rng.chance(50);
          slot.op.wr_en   = 1'b1;
          slot.op.wr_mem  = MemVrf;
          slot.op.wr_addr = ptr_t'(rng.rand32() % VrfDepth);
          slot.op.wr_src  = WsrcFifo;
        end
      end
    end
    want.slot = slot;

    if (slot.kind == SlotLookup || (slot.kind == SlotMaint && slot.op.walk)) begin
      index = 32'({slot.key.vrf, slot.key.family});
      stored = vrf_entry_t'(vrf_model[index]);
      want.slot.next = '0;
      want.slot.best = '0;
      if (vrf_bad[index]) begin
        if (slot.kind == SlotLookup) begin
          want.slot.perr = 1'b1;
          want.perr = '{valid: 1'b1, mem: MemVrf, addr: ptr_t'(index)};
          vrf_perrs++;
        end
      end else begin
        if (stored.root_valid) want.slot.next = '{fmt: FmtWide, ptr: ptr_t'(stored.root_ptr)};
        if (stored.default_valid) begin
          want.slot.best.valid = 1'b1;
          want.slot.best.is_inline = 1'b1;
          want.slot.best.value = rptr_t'(stored.default_result);
        end
      end
      if (slot.kind == SlotMaint) begin
        want.ret = '{
            valid: 1'b1,
            mtag: slot.op.mtag,
            mem: MemVrf,
            addr: ptr_t'(index),
            walk: 1'b1,
            pass2: slot.pass2,
            fmt: FmtNone,
            perr: vrf_bad[index],
            data: RetDataWidth'(vrf_model[index])
        };
      end
      vrf_lookups++;
    end else if (slot.kind == SlotMaint && slot.op.rd_en && slot.op.rd_mem == MemVrf) begin
      index = 32'(slot.op.rd_addr);
      want.ret = '{
          valid: 1'b1,
          mtag: slot.op.mtag,
          mem: MemVrf,
          addr: ptr_t'(index),
          walk: 1'b0,
          pass2: slot.pass2,
          fmt: FmtNone,
          perr: vrf_bad[index],
          data: RetDataWidth'(vrf_model[index])
      };
    end else if (slot.kind == SlotMaint && slot.op.wr_en && slot.op.wr_mem == MemVrf) begin
      index = 32'(slot.op.wr_addr);
      vrf_model[index] = vrf_fifo.pop_front();
      vrf_bad[index] = 1'b0;
      vrf_pop_expect[(cycle+1)%PipeSize] = 1'b1;
    end

    want.busy = slot.kind != SlotIdle;
    vrf_expect[(cycle+Latency)%PipeSize] = want;
    vrf_slot_in = slot;
  endfunction

  function automatic result_t half(result_word_t word, bit odd);
    return odd ? word[ResultWordWidth-1:ResultWidth] : word[ResultWidth-1:0];
  endfunction

  // A write from the fifo takes each half from its source and the free mark as given. It is bad
  // if either half comes from a bad copy word.
  function automatic void fifo_write(int unsigned word, result_entry_t data);
    int unsigned sources[2];
    result_t halves[2];
    copy_word_t copy;
    bit bad = 1'b0;
    sources[0] = 32'(data[EvenSourceBit+:3]);
    sources[1] = 32'(data[OddSourceBit+:3]);
    for (int unsigned h = 0; h < 2; h++) begin
      if (sources[h] == 0 || sources[h] >= NumSources) begin
        if (sources[h] != 0) fail($sformatf("testbench pushed source %0d", sources[h]));
        halves[h] = half(data[ResultWordWidth:0], h[0]);
      end else begin
        copy = copy_model[sources[h]>2];
        halves[h] = half(copy.data, sources[h] % 2 == 0);
        bad |= copy.bad;
        if (copy.bad) poisoned_halves++;
        if (sources[h] <= 2 && last_copy_read) begin
          fail("testbench: half from a copy word read in the slot directly ahead");
        end
        if (sources[h] > 2 && last_copy_read) halves_in_flight++;
      end
      if (sources[h] < NumSources) half_sources[sources[h]]++;
    end
    result_model[word] = {data[FreeBit], halves[1], halves[0]};
    result_bad[word]   = bad;
  endfunction

  // the entry that the next fifo write pops takes a half of the newest copy word
  function automatic bit head_takes_newest();
    int unsigned odd_source;
    int unsigned even_source;
    if (result_fifo.size() == 0) return 1'b0;
    odd_source = 32'(result_fifo[0][OddSourceBit+:3]);
    even_source = 32'(result_fifo[0][EvenSourceBit+:3]);
    return odd_source inside {1, 2} || even_source inside {1, 2};
  endfunction

  function automatic int unsigned known_word();
    return known_words[rng.rand32()%known_words.size()];
  endfunction

  function automatic void learn(int unsigned word);
    if (!result_known[word]) known_words.push_back(word);
    result_known[word] = 1'b1;
  endfunction

  // result stage: a slot, and what it must give two cycles later
  function automatic void drive_result(bit active, int unsigned fifo_ready, slot_t forced);
    slot_t slot;
    result_expect_t want;
    copy_word_t source;
    int unsigned word;
    int unsigned choice = rng.rand32() % 100;
    bit read_bank;

    slot = '0;
    slot.kind = SlotIdle;
    if (forced.kind != SlotIdle) begin
      slot = forced;
    end else if (active && choice < 85) begin
      slot.seq = seq_t'(rng.rand32());
      slot.pass2 = rng.chance(50);
      slot.key = rand_key();
      slot.next = node_ref_t'(rng.rand32());
      slot.perr = rng.chance(10);
      slot.best.len = len_t'(rng.rand32());
      if (choice < 50) begin
        slot.kind = SlotLookup;
        if (choice < 35 && known_words.size() != 0) begin
          slot.best.valid = 1'b1;
          slot.best.value = rptr_t'(2 * known_word() + rng.rand32() % 2);
        end else if (choice < 45) begin
          slot.best.valid = 1'b1;
          slot.best.is_inline = 1'b1;
          slot.best.value = rptr_t'(rng.rand32() % (1 << ResultWidth));
        end
      end else begin
        slot.kind = SlotMaint;
        slot.op   = other_op();
        if (choice < 58 && known_words.size() != 0) begin
          slot.op.walk = 1'b1;
          slot.op.rd_en = 1'b0;
          slot.op.wr_en = 1'b0;
          slot.best.valid = rng.chance(80);
          slot.best.value = rptr_t'(2 * known_word() + rng.rand32() % 2);
        end else begin
          if (choice < 72 && known_words.size() != 0) begin
            slot.op.rd_en   = 1'b1;
            slot.op.rd_copy = rng.chance(50);
            slot.op.rd_mem  = MemResult;
            slot.op.rd_addr = ptr_t'(known_word());
          end
          if (rng.chance(60)) begin
            slot.op.wr_en   = 1'b1;
            slot.op.wr_mem  = MemResult;
            slot.op.wr_addr = ptr_t'(rng.rand32() % ResultDepth);
            if (slot.op.rd_en && slot.op.rd_mem == MemResult
                && slot.op.wr_addr[0] == slot.op.rd_addr[0]) begin
              slot.op.wr_addr[0] = !slot.op.wr_addr[0];
            end
            slot.op.wr_src = wsrc_e'(rng.rand32() % 3);
            if (slot.op.wr_src == WsrcCopyLast && last_copy_read) slot.op.wr_src = WsrcCopyPrev;
            if (slot.op.wr_src == WsrcCopyPrev && copies_seen < 2) slot.op.wr_src = WsrcFifo;
            if (slot.op.wr_src == WsrcCopyLast && copies_seen < 1) slot.op.wr_src = WsrcFifo;
            if (slot.op.wr_src == WsrcFifo && (fifo_ready == 0 || (last_copy_read &&
                head_takes_newest()))) begin
              slot.op.wr_en = 1'b0;
            end
          end
        end
      end
    end

    want.entry_valid = slot.kind != SlotIdle;
    want.seq = slot.seq;
    want.entry = '0;
    want.ret = '0;
    want.perr = '0;

    // the write goes first: it takes the copy register as the slots ahead left it
    if (slot.kind == SlotMaint && slot.op.wr_en && slot.op.wr_mem == MemResult) begin
      word = 32'(slot.op.wr_addr);
      if (slot.op.wr_src == WsrcFifo) begin
        if (result_fifo.size() == 0) fail("result write issued ahead of its data");
        else fifo_write(word, result_fifo.pop_front());
        result_pop_expect[(cycle+1)%PipeSize] = 1'b1;
      end else begin
        source = copy_model[slot.op.wr_src==WsrcCopyPrev];
        result_model[word] = source.data;
        result_bad[word] = source.bad;
        copy_writes++;
        if (last_copy_read && slot.op.wr_src == WsrcCopyLast) begin
          fail("testbench: copy write of a word read in the slot directly ahead");
        end
        if (last_copy_read) copies_in_flight++;
      end
      learn(word);
    end

    last_copy_read = 1'b0;
    if (slot.kind == SlotMaint && slot.op.rd_en && slot.op.rd_mem == MemResult) begin
      word = 32'(slot.op.rd_addr);
      want.ret = '{
          valid: 1'b1,
          mtag: slot.op.mtag,
          mem: MemResult,
          addr: ptr_t'(word),
          walk: 1'b0,
          pass2: slot.pass2,
          fmt: FmtNone,
          perr: result_bad[word],
          data: RetDataWidth'(result_model[word])
      };
      if (slot.op.rd_copy) begin
        copy_model[1] = copy_model[0];
        copy_model[0] = '{data: result_model[word], bad: result_bad[word]};
        copies_seen++;
        last_copy_read = 1'b1;
      end
    end else if ((slot.kind == SlotLookup || (slot.kind == SlotMaint && slot.op.walk))
                 && slot.best.valid && !slot.best.is_inline) begin
      word = 32'(slot.best.value) >> 1;
      result_reads++;
      if (slot.kind == SlotMaint) begin
        want.ret = '{
            valid: 1'b1,
            mtag: slot.op.mtag,
            mem: MemResult,
            addr: ptr_t'(word),
            walk: 1'b1,
            pass2: slot.pass2,
            fmt: FmtNone,
            perr: result_bad[word],
            data: RetDataWidth'(result_model[word])
        };
      end else if (result_bad[word]) begin
        want.entry.perr = 1'b1;
        want.perr = '{valid: 1'b1, mem: MemResult, addr: ptr_t'(word)};
        result_perrs++;
      end else begin
        want.entry = '{
            hit: 1'b1,
            len: slot.best.len,
            result: half(result_model[word], slot.best.value[0]),
            perr: slot.perr
        };
      end
    end else if (slot.kind == SlotLookup && slot.best.valid) begin
      want.entry = '{
          hit: 1'b1,
          len: slot.best.len,
          result: result_t'(slot.best.value),
          perr: slot.perr
      };
    end
    if (slot.kind == SlotLookup) want.entry.perr |= slot.perr;

    result_expect[(cycle+Latency)%PipeSize] = want;
    result_slot = slot;
  endfunction

  // outputs of the cycle just clocked
  function automatic void check();
    vrf_expect_t vrf_want = vrf_expect[cycle%PipeSize];
    result_expect_t result_want = result_expect[cycle%PipeSize];

    if (vrf_slot_out.kind !== vrf_want.slot.kind) begin
      fail($sformatf(
           "vrf slot kind %s, model %s", vrf_slot_out.kind.name(), vrf_want.slot.kind.name()));
    end else if (vrf_want.busy && vrf_slot_out !== vrf_want.slot) begin
      fail($sformatf("vrf slot %h, model %h", vrf_slot_out, vrf_want.slot));
    end
    if (vrf_ret.valid !== vrf_want.ret.valid || (vrf_want.ret.valid && vrf_ret !== vrf_want.ret))
    begin
      fail($sformatf("vrf return %h, model %h", vrf_ret, vrf_want.ret));
    end
    if (vrf_perr.valid !== vrf_want.perr.valid
        || (vrf_want.perr.valid && vrf_perr !== vrf_want.perr)) begin
      fail($sformatf("vrf parity event %h, model %h", vrf_perr, vrf_want.perr));
    end
    if (vrf_pop !== vrf_pop_expect[cycle%PipeSize]) fail("vrf wdata_pop_o wrong");

    if (entry_valid !== result_want.entry_valid) begin
      fail($sformatf("entry_valid %b, model %b", entry_valid, result_want.entry_valid));
    end else if (entry_valid && (entry_seq !== result_want.seq || entry !== result_want.entry))
    begin
      fail($sformatf(
           "entry %0d %h, model %0d %h", entry_seq, entry, result_want.seq, result_want.entry));
    end
    if (result_ret.valid !== result_want.ret.valid
        || (result_want.ret.valid && result_ret !== result_want.ret)) begin
      fail($sformatf("result return %h, model %h", result_ret, result_want.ret));
    end
    if (result_perr.valid !== result_want.perr.valid
        || (result_want.perr.valid && result_perr !== result_want.perr)) begin
      fail($sformatf("result parity event %h, model %h", result_perr, result_want.perr));
    end
    if (result_pop !== result_pop_expect[cycle%PipeSize]) fail("result wdata_pop_o wrong");

    vrf_expect[cycle%PipeSize].busy = 1'b0;
    vrf_expect[cycle%PipeSize].slot = idle_slot();
    vrf_expect[cycle%PipeSize].ret = '0;
    vrf_expect[cycle%PipeSize].perr = '0;
    vrf_pop_expect[cycle%PipeSize] = 1'b0;
    result_expect[cycle%PipeSize].entry_valid = 1'b0;
    result_expect[cycle%PipeSize].ret = '0;
    result_expect[cycle%PipeSize].perr = '0;
    result_pop_expect[cycle%PipeSize] = 1'b0;
  endfunction

  // Write data counts for a write slot only from the cycle after its push, so the slot is
  // offered data pushed before this cycle.
  task automatic step(bit vrf_active, bit result_active, int unsigned push_percent, slot_t forced);
    int unsigned vrf_ready = vrf_fifo.size();
    int unsigned result_ready = result_fifo.size();
    drive_vrf(vrf_active && sweep_done, vrf_ready);
    drive_result(result_active, result_ready, forced);
    drive_wdata(push_percent, push_percent, vrf_ready, result_ready);
    @(negedge clk);
    cycle++;
    check();
  endtask

  task automatic idle_step();
    slot_t none = idle_slot();
    step(1'b0, 1'b0, 0, none);
  endtask

  function automatic void flip_some(int unsigned count);
    int unsigned index;
    int unsigned word;
    int unsigned position;
    for (int unsigned i = 0; i < count; i++) begin
      index = rng.rand32() % VrfDepth;
      position = rng.rand32() % VrfStored;
      flip_vrf(index, position);
      if (position < VrfWordWidth) vrf_model[index][position] = !vrf_model[index][position];
      vrf_bad[index] = !vrf_bad[index];
      if (known_words.size() != 0) begin
        word = known_word();
        position = rng.rand32() % ResultStored;
        flip_result(word, position);
        if (position <= FreeBit) result_model[word][position] = !result_model[word][position];
        result_bad[word] = !result_bad[word];
      end
    end
  endfunction

  // reset: the vrf table sweeps, the result ram keeps its words
  task automatic reset_units(bit scribble);
    rst_n = 1'b0;
    vrf_slot_in = idle_slot();
    result_slot = idle_slot();
    wdata = '0;
    if (scribble) scribble_vrf();
    repeat (rng.pick(
        1, 3
    )) begin
      @(negedge clk);
      cycle++;
      if (sweep_done !== 1'b0) fail("sweep_done_o high in reset");
    end
    rst_n = 1'b1;
    vrf_fifo.delete();
    result_fifo.delete();
    copies_seen = 0;
    last_copy_read = 1'b0;
    clear_expectations();
    for (int i = 0; i < VrfDepth; i++) begin
      vrf_model[i] = '0;
      vrf_bad[i]   = 1'b0;
    end
  endtask

  // the sweep takes exactly one cycle per entry; result traffic goes on meanwhile
  task automatic sweep(bit result_active);
    slot_t none = idle_slot();
    stage = "sweep";
    for (int unsigned i = 0; i < VrfDepth; i++) begin
      if (sweep_done !== 1'b0) fail($sformatf("sweep done after %0d cycles", i));
      step(1'b0, result_active, 20, none);
    end
    if (sweep_done !== 1'b1) fail("sweep not done after one cycle per entry");
  endtask

  // every entry reads back as zero with good parity
  task automatic read_all();
    slot_t none = idle_slot();
    stage = "read all";
    for (int unsigned i = 0; i < VrfDepth; i++) begin
      vrf_expect_t want;
      slot_t slot = '0;
      slot.kind = SlotMaint;
      slot.seq = seq_t'(i);
      slot.op.mtag = mtag_t'(i);
      slot.op.rd_en = 1'b1;
      slot.op.rd_mem = MemVrf;
      slot.op.rd_addr = ptr_t'(i);
      want.busy = 1'b1;
      want.slot = slot;
      want.perr = '0;
      want.ret = '{
          valid: 1'b1,
          mtag: slot.op.mtag,
          mem: MemVrf,
          addr: ptr_t'(i),
          walk: 1'b0,
          pass2: 1'b0,
          fmt: FmtNone,
          perr: 1'b0,
          data: '0
      };
      vrf_expect[(cycle+Latency)%PipeSize] = want;
      vrf_slot_in = slot;
      drive_result(1'b0, 0, none);
      wdata = '0;
      @(negedge clk);
      cycle++;
      check();
    end
  endtask

  function automatic void store_result(int unsigned word, result_word_t data, bit bad);
    learn(word);
    result_model[word] = data;
    result_bad[word]   = bad;
    if (word % 2 == 0) begin
      u_result.gen_bank[0].u_ram.gen_flops.mem_q[word/2] = {^data ^ bad, data};
    end else begin
      u_result.gen_bank[1].u_ram.gen_flops.mem_q[word/2] = {^data ^ bad, data};
    end
  endfunction

  // An array copy in the order of the update engine, with one word inserted at rank insert_at.
  // Slot t reads the source of new word copy_order(t) and writes copy_order(t - 2).
  task automatic array_copy(int unsigned length, int unsigned insert_at, bit interleave);
    slot_t slot;
    slot_t lookup;
    int unsigned source;
    int unsigned target;
    int unsigned words;
    int unsigned index;
    source = 2 * rng.pick(0, ResultDepth / 2 - 70);
    do begin
      target = 2 * rng.pick(0, ResultDepth / 2 - 70);
    end while (target + 140 > source && source + 140 > target);
    for (int unsigned i = 0; i < length; i++) begin
      store_result(source + i, result_word_t'(rng.rand32()), rng.chance(5));
    end
    drain_result_fifo();
    result_plan.push_back(make_entry(0, 0, result_word_t'(rng.rand32())));
    while (result_fifo.size() == 0) step(1'b0, 1'b0, 100, idle_slot());

    words = length + 1;
    for (int unsigned t = 0; t < words + 2; t++) begin
      slot = '0;
      slot.kind = SlotMaint;
      slot.seq = seq_t'(rng.rand32());
      slot.op.mtag = mtag_t'(rng.rand32());
      if (t < words) begin
        index = copy_order(t, words, insert_at + 1);
        if (index != insert_at) begin
          slot.op.rd_en   = 1'b1;
          slot.op.rd_copy = 1'b1;
          slot.op.rd_mem  = MemResult;
          slot.op.rd_addr = ptr_t'(source + ((index > insert_at) ? index - 1 : index));
        end
      end
      if (t >= 2) begin
        index = copy_order(t - 2, words, insert_at + 1);
        slot.op.wr_en   = 1'b1;
        slot.op.wr_mem  = MemResult;
        slot.op.wr_addr = ptr_t'(target + index);
        if (index == insert_at) begin
          slot.op.wr_src = WsrcFifo;
        end else if (t - 1 < words && copy_order(t - 1, words, insert_at + 1) != insert_at) begin
          slot.op.wr_src = WsrcCopyPrev;
        end else begin
          slot.op.wr_src = WsrcCopyLast;
        end
      end
      if (slot.op.rd_en && slot.op.wr_en && slot.op.rd_addr[0] == slot.op.wr_addr[0]) begin
        fail("copy order reads and writes one bank");
      end
      // lookups between the slots only move the reads further ahead of their writes
      while (interleave && rng.chance(40)) begin
        lookup = '0;
        lookup.kind = SlotLookup;
        lookup.seq = seq_t'(rng.rand32());
        lookup.best.valid = 1'b1;
        lookup.best.value = rptr_t'(2 * known_word() + rng.rand32() % 2);
        step(1'b1, 1'b0, 0, lookup);
      end
      step(1'b1, 1'b0, 0, slot);
    end

    // the new array read back by lookups
    for (int unsigned i = 0; i <= length; i++) begin
      slot = '0;
      slot.kind = SlotLookup;
      slot.seq = seq_t'(i);
      slot.best.valid = 1'b1;
      slot.best.len = len_t'(i);
      slot.best.value = rptr_t'(2 * (target + i) + rng.rand32() % 2);
      step(1'b1, 1'b0, 0, slot);
    end
  endtask

  // result array shifts, as the update engine plans them
  copy_step_t copy_steps[$];

  function automatic int old_index(int unsigned index, int unsigned rank, bit remove);
    if (remove) return (index >= rank) ? int'(index) + 1 : int'(index);
    if (index == rank) return -1;
    return (index > rank) ? int'(index) - 1 : int'(index);
  endfunction

  // source of an old result in the copy register: 1 or 2 for the even or odd half of the newest
  // copy word, 3 or 4 for the second newest
  function automatic int unsigned copy_source(int unsigned index, int newest, int prev);
    if (int'(index / 2) == newest) return 1 + index % 2;
    if (int'(index / 2) == prev) return 3 + index % 2;
    fail($sformatf("testbench schedule: result %0d is in neither copy word", index));
    return 0;
  endfunction

  // Word k of the new array is a plain copy below the change. From the change on it is written
  // from the fifo, with each half from a copy word, the inserted result or zero past the end.
  function automatic wsrc_e plan_write(int unsigned k, int unsigned length, int unsigned rank,
                                       bit remove, result_t inserted, int newest, int prev);
    int unsigned new_length = remove ? length - 1 : length + 1;
    int unsigned sources[2];
    result_word_t data = '0;
    int index;
    if (2 * k + 1 < rank) begin
      if (newest == int'(k)) return WsrcCopyLast;
      if (prev == int'(k)) return WsrcCopyPrev;
      fail($sformatf("testbench schedule: word %0d is in neither copy word", k));
    end
    for (int unsigned h = 0; h < 2; h++) begin
      index = old_index(2 * k + h, rank, remove);
      sources[h] = 0;
      if (2 * k + h < new_length) begin
        if (index < 0) data[h*ResultWidth+:ResultWidth] = inserted;
        else sources[h] = copy_source(index, newest, prev);
      end
    end
    result_plan.push_back(make_entry(sources[1], sources[0], data));
    return WsrcFifo;
  endfunction

  // An insert runs upward and a removal downward. Slot 2t reads the next old word and writes the
  // new word whose old words are then the two copy words, and the odd slots leave the newest
  // copy word time to reach the register.
  function automatic void plan_shift(int unsigned length, int unsigned rank, bit remove,
                                     result_t inserted);
    int unsigned old_words = (length + 1) / 2;
    int unsigned new_length = remove ? length - 1 : length + 1;
    int unsigned new_words = (new_length + 1) / 2;
    int unsigned top = old_words - 1;
    int newest = -1;
    int prev = -1;
    int write_word;
    copy_step_t planned;
    copy_step_t gap;
    copy_steps.delete();
    gap = '{read: 1'b0, read_word: 0, write: 1'b0, write_word: 0, source: WsrcFifo};
    for (int unsigned t = 0; t <= (remove ? old_words : new_words); t++) begin
      if (t != 0) copy_steps.push_back(gap);
      write_word = remove ? int'(top) - int'(t) + 1 : int'(t) - 1;
      planned = '{
          read: t < old_words,
          read_word: remove ? top - t : t,
          write: t > 0 && write_word < int'(new_words),
          write_word: (write_word < 0) ? 0 : write_word,
          source: WsrcFifo
      };
      if (planned.write) begin
        planned.source = plan_write(planned.write_word, length, rank, remove, inserted, newest,
                                    prev);
      end
      if (planned.read) begin
        prev   = newest;
        newest = int'(planned.read_word);
      end
      copy_steps.push_back(planned);
    end
  endfunction

  // writes that use up random write data left in the fifo
  task automatic drain_result_fifo();
    slot_t slot;
    idle_step();
    while (result_fifo.size() != 0) begin
      slot = '0;
      slot.kind = SlotMaint;
      slot.seq = seq_t'(rng.rand32());
      slot.op.mtag = mtag_t'(rng.rand32());
      slot.op.wr_en = 1'b1;
      slot.op.wr_mem = MemResult;
      slot.op.wr_addr = ptr_t'(rng.rand32() % ResultDepth);
      slot.op.wr_src = WsrcFifo;
      step(1'b1, 1'b0, 0, slot);
    end
  endtask

  // One result inserted or removed at rank in an array of length results. The new words are
  // checked against the array shifted as a list of results, then read back.
  task automatic result_shift(int unsigned length, int unsigned rank, bit remove);
    int unsigned old_words = (length + 1) / 2;
    int unsigned new_length = remove ? length - 1 : length + 1;
    int unsigned new_words = (new_length + 1) / 2;
    int unsigned source;
    int unsigned target;
    array_result_t results[$];
    bit old_free[MaxWords];
    result_t inserted;
    result_word_t data;
    result_word_t want;
    bit bad;
    bit want_bad;
    slot_t slot;

    drain_result_fifo();
    source = rng.pick(0, ResultDepth - MaxWords - 1);
    do begin
      target = rng.pick(0, ResultDepth - MaxWords - 1);
    end while (target % 2 != source % 2 ||
               (target < source + MaxWords && source < target + MaxWords));

    for (int unsigned w = 0; w < old_words; w++) begin
      data = result_word_t'(rng.rand32());
      bad  = rng.chance(4);
      store_result(source + w, data, bad);
      old_free[w] = data[FreeBit];
      results.push_back('{value: half(data, 1'b0), bad: bad});
      if (2 * w + 1 < length) results.push_back('{value: half(data, 1'b1), bad: bad});
    end
    inserted = result_t'(rng.rand32());
    if (remove) results.delete(rank);
    else results.insert(rank, '{value: inserted, bad: 1'b0});

    plan_shift(length, rank, remove, inserted);
    if (copy_steps.size() != 2 * ((old_words > new_words) ? old_words : new_words) + 1) begin
      fail($sformatf("shift of %0d words takes %0d slots", old_words, copy_steps.size()));
    end
    while (result_plan.size() != 0 && result_fifo.size() < ResultWdataDepth) begin
      step(1'b1, 1'b0, 0, idle_slot());
    end

    // the copy, slots back to back
    foreach (copy_steps[i]) begin
      slot = '0;
      slot.kind = SlotMaint;
      slot.seq = seq_t'(rng.rand32());
      slot.op.mtag = mtag_t'(rng.rand32());
      if (copy_steps[i].read) begin
        slot.op.rd_en   = 1'b1;
        slot.op.rd_copy = 1'b1;
        slot.op.rd_mem  = MemResult;
        slot.op.rd_addr = ptr_t'(source + copy_steps[i].read_word);
      end
      if (copy_steps[i].write) begin
        slot.op.wr_en   = 1'b1;
        slot.op.wr_mem  = MemResult;
        slot.op.wr_addr = ptr_t'(target + copy_steps[i].write_word);
        slot.op.wr_src  = copy_steps[i].source;
      end
      if (slot.op.rd_en && slot.op.wr_en && slot.op.rd_addr[0] == slot.op.wr_addr[0]) begin
        fail("shift schedule reads and writes one bank");
      end
      step(1'b1, 1'b0, 0, slot);
    end
    shifts++;
    shift_slots += copy_steps.size();

    for (int unsigned k = 0; k < new_words; k++) begin
      want = '0;
      want[ResultWidth-1:0] = results[2*k].value;
      want_bad = results[2*k].bad;
      if (2 * k + 1 < new_length) begin
        want[2*ResultWidth-1:ResultWidth] = results[2*k+1].value;
        want_bad |= results[2*k+1].bad;
      end
      want[FreeBit] = (2 * k + 1 < rank) ? old_free[k] : 1'b0;
      if (result_model[target+k] !== want || result_bad[target+k] != want_bad) begin
        fail($sformatf(
             "%s of rank %0d in %0d results: word %0d is %h%s, array says %h%s",
             remove ? "removal" : "insert",
             rank,
             length,
             k,
             result_model[target+k],
             result_bad[target+k] ? " bad" : "",
             want,
             want_bad ? " bad" : ""
             ));
      end
    end

    // every new word by a maintenance read, every new result by a lookup
    for (int unsigned k = 0; k < new_words; k++) begin
      slot = '0;
      slot.kind = SlotMaint;
      slot.seq = seq_t'(rng.rand32());
      slot.pass2 = rng.chance(50);
      slot.op.mtag = mtag_t'(rng.rand32());
      slot.op.rd_en = 1'b1;
      slot.op.rd_mem = MemResult;
      slot.op.rd_addr = ptr_t'(target + k);
      step(1'b1, 1'b0, 0, slot);
    end
    for (int unsigned j = 0; j < new_length; j++) begin
      slot = '0;
      slot.kind = SlotLookup;
      slot.seq = seq_t'(rng.rand32());
      slot.best.valid = 1'b1;
      slot.best.len = len_t'(j);
      slot.best.value = rptr_t'(2 * target + j);
      step(1'b1, 1'b0, 0, slot);
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned length;
    int unsigned sources_missing;
    slot_t none;
    seed = run_seed();
    rng.state = mixed_seed(seed);
    $display("vrf table and result stage test, seed %0d", seed);
    cycle = 0;
    errors = 0;
    stage = "start";
    copies_seen = 0;
    vrf_lookups = 0;
    vrf_perrs = 0;
    result_reads = 0;
    result_perrs = 0;
    copy_writes = 0;
    copies_in_flight = 0;
    halves_in_flight = 0;
    poisoned_halves = 0;
    result_fifo_full = 0;
    shifts = 0;
    shift_slots = 0;
    for (int unsigned i = 0; i < NumSources; i++) half_sources[i] = 0;
    last_copy_read = 1'b0;
    none = idle_slot();
    vrf_slot_in = none;
    result_slot = none;
    wdata = '0;
    for (int i = 0; i < ResultDepth; i++) begin
      result_known[i] = 1'b0;
      result_bad[i]   = 1'b0;
    end
    clear_expectations();

    // random contents before the first reset
    scribble_vrf();
    scribble_result();
    @(negedge clk);
    reset_units(1'b0);
    sweep(1'b1);
    read_all();

    stage = "random";
    for (int unsigned i = 0; i < 20000; i++) begin
      if (i % 1000 == 500) flip_some(4);
      step(1'b1, 1'b1, 40, none);
    end

    stage = "copies";
    for (int unsigned i = 0; i < 40; i++) begin
      length = rng.pick(1, 64);
      array_copy(length, rng.pick(0, length), rng.chance(50));
    end

    stage = "result inserts";
    for (length = 1; length < MaxBlock; length++) begin
      for (int unsigned rank = 0; rank <= length; rank++) result_shift(length, rank, 1'b0);
    end
    stage = "result removals";
    for (length = 2; length <= MaxBlock; length++) begin
      for (int unsigned rank = 0; rank < length; rank++) result_shift(length, rank, 1'b1);
    end

    stage = "reset";
    for (int unsigned i = 0; i < 300; i++) step(1'b1, 1'b1, 40, none);
    reset_units(1'b1);
    sweep(1'b1);
    read_all();

    stage = "after reset";
    for (int unsigned i = 0; i < 10000; i++) begin
      if (i % 1000 == 500) flip_some(4);
      step(1'b1, 1'b1, 40, none);
    end
    for (int unsigned i = 0; i < 20; i++) begin
      length = rng.pick(1, 64);
      array_copy(length, rng.pick(0, length), rng.chance(50));
    end
    for (int unsigned i = 0; i < 40; i++) begin
      length = rng.pick(2, MaxBlock - 1);
      result_shift(length, rng.pick(0, length - 1), rng.chance(50));
    end
    repeat (4) idle_step();

    $display("vrf lookups %0d, parity hits %0d; result reads %0d, parity hits %0d", vrf_lookups,
             vrf_perrs, result_reads, result_perrs);
    $display("copy writes %0d, with the newest read in flight %0d", copy_writes,
             copies_in_flight);
    $display("half sources %0d %0d %0d %0d %0d, with the newest read in flight %0d, from bad words %0d",
             half_sources[0], half_sources[1], half_sources[2], half_sources[3], half_sources[4],
             halves_in_flight, poisoned_halves);
    $display("array shifts %0d in %0d slots; result fifo full %0d times", shifts, shift_slots,
             result_fifo_full);
    if (vrf_perrs == 0 || result_perrs == 0 || copies_in_flight == 0) begin
      fail("parity errors or copies behind a read in flight never seen");
    end
    sources_missing = 0;
    for (int unsigned i = 0; i < NumSources; i++) if (half_sources[i] == 0) sources_missing++;
    if (sources_missing != 0 || halves_in_flight == 0 || poisoned_halves == 0) begin
      fail("a half source, a half behind a read in flight or a poisoned half never seen");
    end
    if (result_fifo_full == 0) fail("result fifo never full");
    finish_test((errors == 0) ? "" : $sformatf("%0d mismatches", errors));
  end

endmodule
