// the model takes whole records and reads only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
// the reset drives both the flops and the disable of the assertions
/* verilator lint_off SYNCASYNCNET */
module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam bit Reduced = 1'b1;
  localparam int unsigned Buckets = host_buckets(Reduced);
  localparam int unsigned Stash = 8;
  localparam int unsigned EntryBits = HostEntryBits;
  localparam int unsigned WordBits = 2 * EntryBits;
  localparam int unsigned StatusBits = EntryBits + 3 * Stash;
  localparam int unsigned Latency = 5;
  localparam int unsigned RetLatency = 4;
  localparam int unsigned PopLatency = 2;
  localparam int unsigned WdataDepth = 4;
  localparam int unsigned MaxHits = 12;
  localparam int unsigned RandomCycles = 100000;
  localparam int unsigned WatchdogCycles = 400000;
  localparam ptr_t StashBase = ptr_t'(Buckets);
  localparam mem_id_t Way0 = MemHostBase;
  localparam mem_id_t Way1 = MemHostBase + 1;

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [ResultWidth-1:0] result_bits_t;

  // a write waiting in a write-data fifo for its slot
  typedef struct {
    int unsigned way;
    bit          stash;
    int unsigned index;
    word_t       data;
  } write_t;

  // what one admitted slot must give
  typedef struct {
    bit           busy;
    bit           lookup;
    int unsigned  hits;
    result_bits_t results[MaxHits];
    bit           perr;
    mret_t        ret;
    perr_event_t  event0;
    perr_event_t  event1;
  } expect_t;

  logic               clk;
  logic               rst_n;
  admit_t             admit;
  logic               host_valid;
  host_result_t       host;
  wdata_push_t        wdata;
  logic         [1:0] wdata_pop;
  mret_t              ret;
  perr_event_t  [1:0] perr;
  logic               sweep_done;

  pnj_host_table #(
      .Reduced(Reduced)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .admit_i     (admit),
      .host_valid_o(host_valid),
      .host_o      (host),
      .wdata_i     (wdata),
      .wdata_pop_o (wdata_pop),
      .ret_o       (ret),
      .perr_o      (perr),
      .sweep_done_o(sweep_done)
  );

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(WatchdogCycles)) u_watchdog ();

  initial rst_n = 1'b0;

  random_stream rng = new();

  function automatic key_t masked(key_t key);
    if (key.family == FamIpv4) key.addr[127:32] = '0;
    return key;
  endfunction

  function automatic int unsigned home(int unsigned way, key_t key);
    return host_home(way, masked(key), Buckets);
  endfunction

  // keys: a few vrfs so that near misses are common
  function automatic key_t new_key();
    key_t key;
    key.vrf = rng.chance(50) ? vrf_t'(rng.rand32() % 4) : vrf_t'(rng.rand32());
    key.family = family_e'(rng.rand32() % 2);
    key.addr = rng.rand128();
    if (key.family == FamIpv4) key.addr[127:32] = '0;
    return key;
  endfunction

  // test state
  int unsigned cycle;
  int unsigned errors;
  string first_error;
  string stage;
  bit quiet;

  word_t way_model[2][Buckets];
  bit way_bad[2][Buckets];
  entry_t stash_model[Stash];
  bit stash_bad[Stash];
  word_t way_next[2][Buckets];
  entry_t stash_next[Stash];
  write_t writes[$];
  int unsigned credits[2];
  expect_t expects[$];
  mret_t rets[$];
  bit [1:0] pops[$];
  key_t keys[$];
  mtag_t next_mtag;

  // counts
  int unsigned lookups;
  int unsigned hits_way[2];
  int unsigned hits_stash;
  int unsigned hits_upper;
  int unsigned perrs_way[2];
  int unsigned perrs_stash;
  int unsigned reads_way[2];
  int unsigned reads_stash;
  int unsigned stash_matches;
  int unsigned pairs;
  int unsigned full_fifo;
  int unsigned early_slots;
  int unsigned resets;

  // every mismatch is shown; the last line names the first
  function automatic void fail(string what);
    if (errors == 0) first_error = $sformatf("cycle %0d (%s): %s", cycle, stage, what);
    errors++;
    $display("cycle %0d (%s): %s", cycle, stage, what);
  endfunction

  function automatic void clear_model();
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < Buckets; b++) begin
        way_model[w][b] = '0;
        way_next[w][b]  = '0;
        way_bad[w][b]   = 1'b0;
      end
    end
    for (int i = 0; i < Stash; i++) begin
      stash_model[i] = '0;
      stash_next[i]  = '0;
      stash_bad[i]   = 1'b0;
    end
    writes.delete();
    credits[0] = WdataDepth;
    credits[1] = WdataDepth;
    expects.delete();
    rets.delete();
    pops.delete();
    for (int i = 0; i < Latency; i++) expects.push_back(idle_expect());
    for (int i = 0; i < RetLatency; i++) rets.push_back('0);
    for (int i = 0; i < PopLatency; i++) pops.push_back(2'b00);
  endfunction

  function automatic expect_t idle_expect();
    expect_t want;
    want.busy = 1'b0;
    want.lookup = 1'b0;
    want.hits = 0;
    want.perr = 1'b0;
    want.ret = '0;
    want.event0 = '0;
    want.event1 = '0;
    return want;
  endfunction

  // backdoor: random contents and flipped bits
  function automatic void scribble();
    for (int b = 0; b < Buckets; b++) begin
      u_dut.gen_way[0].u_ram.gen_flops.mem_q[b] = (WordBits + 1)'({11{rng.rand32()}});
      u_dut.gen_way[1].u_ram.gen_flops.mem_q[b] = (WordBits + 1)'({11{rng.rand32()}});
    end
    for (int i = 0; i < Stash; i++) u_dut.stash_q[i] = (EntryBits + 1)'({5{rng.rand32()}});
  endfunction

  function automatic void flip_way(int unsigned way, int unsigned bucket, int unsigned position);
    if (way == 0) begin
      u_dut.gen_way[0].u_ram.gen_flops.mem_q[bucket][position] =
          !u_dut.gen_way[0].u_ram.gen_flops.mem_q[bucket][position];
    end else begin
      u_dut.gen_way[1].u_ram.gen_flops.mem_q[bucket][position] =
          !u_dut.gen_way[1].u_ram.gen_flops.mem_q[bucket][position];
    end
    if (position < WordBits) begin
      way_model[way][bucket][position] = !way_model[way][bucket][position];
      way_next[way][bucket][position]  = !way_next[way][bucket][position];
    end
    way_bad[way][bucket] = !way_bad[way][bucket];
  endfunction

  function automatic void flip_stash(int unsigned index, int unsigned position);
    u_dut.stash_q[index][position] = !u_dut.stash_q[index][position];
    if (position < EntryBits) begin
      stash_model[index][position] = !stash_model[index][position];
      stash_next[index][position]  = !stash_next[index][position];
    end
    stash_bad[index] = !stash_bad[index];
  endfunction

  // a write, pushed now on the write-data bus and carried out when its slot is admitted
  function automatic void plan_write();
    write_t write;
    key_t key;
    entry_t entry;
    int unsigned kind;
    int unsigned slot;
    kind = rng.rand32() % 100;
    write.stash = (kind >= 85);
    write.way = write.stash ? 0 : rng.rand32() % 2;
    if (credits[write.way] == 0) return;
    if (!write.stash) begin
      slot = rng.rand32() % 2;
      key = new_key();
      write.index = home(write.way, key);
      if (kind < 45) begin
        entry = host_entry(1'b1, key, result_bits_t'(rng.rand32()));
        keys.push_back(key);
      end else if (kind < 60 && keys.size() != 0) begin
        key = keys[rng.rand32()%keys.size()];
        write.index = home(write.way, key);
        entry = host_entry(1'b1, key, result_bits_t'(rng.rand32()));
      end else if (kind < 70) begin
        entry = '0;
      end else if (kind < 78) begin
        entry = {1'b0, (EntryBits - 1)'({5{rng.rand32()}})};
      end else begin
        write.index = rng.rand32() % Buckets;
        entry = host_entry(1'b1, key, result_bits_t'(rng.rand32()));
      end
      write.data = way_next[write.way][write.index];
      write.data[slot*EntryBits+:EntryBits] = entry;
      way_next[write.way][write.index] = write.data;
    end else begin
      write.index = rng.rand32() % Stash;
      key = new_key();
      if (kind < 93) begin
        entry = host_entry(1'b1, key, result_bits_t'(rng.rand32()));
        keys.push_back(key);
      end else if (kind < 97) begin
        entry = '0;
      end else begin
        entry = {1'b0, (EntryBits - 1)'({5{rng.rand32()}})};
      end
      write.data = {EntryBits'({5{rng.rand32()}}), entry};
      stash_next[write.index] = entry;
    end
    if (keys.size() > 600) void'(keys.pop_front());
    credits[write.way]--;
    if (credits[write.way] == 0) full_fifo++;
    writes.push_back(write);
    wdata.valid = 1'b1;
    wdata.mem = (write.way == 0) ? Way0 : Way1;
    wdata.data = {32{rng.rand32()}};
    wdata.data[WordBits-1:0] = write.data;
  endfunction

  // lookup keys: held keys, near misses, stash keys and random ones
  function automatic key_t lookup_key(output bit upper);
    key_t key;
    int unsigned choice;
    int unsigned position;
    choice = rng.rand32() % 100;
    upper  = 1'b0;
    if (keys.size() == 0 || choice < 15) return new_key();
    key = keys[rng.rand32()%keys.size()];
    if (choice < 25) begin
      position = rng.rand32();
      case (rng.rand32() % 3)
        0: key.vrf[position%VrfWidth] = !key.vrf[position%VrfWidth];
        1: key.family = family_e'(!key.family);
        default: begin
          position = position % ((key.family == FamIpv4) ? 32 : 128);
          key.addr[position] = !key.addr[position];
        end
      endcase
    end else if (choice < 35) begin
      int unsigned index = rng.rand32() % Stash;
      if (stash_model[index][156]) key = host_entry_key(stash_model[index]);
    end else if (choice < 45 && key.family == FamIpv4) begin
      key.addr[127:32] = {rng.rand32(), rng.rand32(), rng.rand32()};
      upper = 1'b1;
    end
    return key;
  endfunction

  function automatic void expect_lookup(key_t key, bit upper, ref expect_t want);
    key_t look;
    int unsigned bucket[2];
    entry_t entry;
    int unsigned first_bad;
    bit any_bad;
    look = masked(key);
    want.lookup = 1'b1;
    any_bad = 1'b0;
    first_bad = 0;
    for (int i = Stash - 1; i >= 0; i--) begin
      if (stash_bad[i]) begin
        any_bad   = 1'b1;
        first_bad = i;
      end
    end
    for (int w = 0; w < 2; w++) begin
      bucket[w] = home(w, look);
      if (!way_bad[w][bucket[w]]) begin
        for (int s = 0; s < 2; s++) begin
          entry = way_model[w][bucket[w]][s*EntryBits+:EntryBits];
          if (entry[156] && host_entry_key(entry) == look) begin
            if (want.hits < MaxHits) want.results[want.hits] = entry[14:0];
            want.hits++;
            hits_way[w]++;
            if (upper) hits_upper++;
          end
        end
      end else begin
        perrs_way[w]++;
      end
    end
    for (int i = 0; i < Stash; i++) begin
      if (!stash_bad[i] && stash_model[i][156] && host_entry_key(stash_model[i]) == look) begin
        if (want.hits < MaxHits) want.results[want.hits] = stash_model[i][14:0];
        want.hits++;
        hits_stash++;
      end
    end
    if (any_bad) perrs_stash++;
    want.perr = way_bad[0][bucket[0]] || way_bad[1][bucket[1]] || any_bad;
    want.event0.valid = way_bad[0][bucket[0]] || any_bad;
    want.event0.mem = Way0;
    want.event0.addr = way_bad[0][bucket[0]] ? ptr_t'(bucket[0]) : StashBase + ptr_t'(first_bad);
    want.event1.valid = way_bad[1][bucket[1]];
    want.event1.mem = Way1;
    want.event1.addr = ptr_t'(bucket[1]);
    lookups++;
  endfunction

  function automatic void expect_read(maint_op_t op, key_t key, ref expect_t want);
    logic [StatusBits-1:0] status;
    int unsigned index;
    int unsigned way;
    want.ret.valid = 1'b1;
    want.ret.mtag = op.mtag;
    want.ret.mem = op.rd_mem;
    want.ret.addr = op.rd_addr;
    want.ret.fmt = FmtNone;
    way = (op.rd_mem == Way0) ? 0 : 1;
    if (op.rd_mem == Way0 && op.rd_addr >= StashBase) begin
      index = 32'(op.rd_addr - StashBase);
      status = '0;
      status[EntryBits-1:0] = stash_model[index];
      for (int i = 0; i < Stash; i++) begin
        status[EntryBits+i] = stash_model[i][156];
        status[EntryBits+Stash+i] = stash_model[i][156] && !stash_bad[i] &&
            host_entry_key(stash_model[i]) == masked(key);
        status[EntryBits+2*Stash+i] = stash_bad[i];
        if (status[EntryBits+Stash+i]) stash_matches++;
      end
      want.ret.perr = |status[EntryBits+2*Stash+:Stash];
      want.ret.data = RetDataWidth'(status);
      reads_stash++;
    end else begin
      index = 32'(op.rd_addr);
      want.ret.perr = way_bad[way][index];
      want.ret.data = RetDataWidth'(way_model[way][index]);
      reads_way[way]++;
    end
  endfunction

  function automatic void apply_write(write_t write);
    if (write.stash) begin
      stash_model[write.index] = write.data[EntryBits-1:0];
      stash_bad[write.index]   = 1'b0;
    end else begin
      way_model[write.way][write.index] = write.data;
      way_bad[write.way][write.index]   = 1'b0;
    end
  endfunction

  function automatic admit_t maint_slot(ref expect_t want);
    admit_t slot;
    entry_t held;
    slot = admit_t'({32{rng.rand32()}});
    slot.kind = SlotMaint;
    slot.op.mtag = next_mtag++;
    slot.op.walk = 1'b0;
    slot.op.rd_en = 1'b0;
    slot.op.wr_en = 1'b0;
    slot.op.rd_copy = 1'b0;
    slot.op.wr_src = WsrcFifo;
    slot.op.rd_mem = MemRoot + mem_id_t'(rng.rand32() % 20);
    slot.op.wr_mem = MemRoot + mem_id_t'(rng.rand32() % 20);
    want.busy = 1'b1;
    if (rng.chance(30)) begin
      held = stash_model[rng.rand32()%Stash];
      {slot.req.vrf, slot.req.family, slot.req.dst_addr} = host_entry_key(held);
    end else if (keys.size() != 0 && rng.chance(70)) begin
      {slot.req.vrf, slot.req.family, slot.req.dst_addr} = keys[rng.rand32()%keys.size()];
      if (rng.chance(20)) slot.req.dst_addr[127:32] = {rng.rand32(), rng.rand32(), rng.rand32()};
    end
    return slot;
  endfunction

  // the slot of the oldest write, sometimes with a read of the other memory
  function automatic admit_t write_slot(ref expect_t want, ref bit [1:0] pop);
    admit_t slot;
    write_t write;
    slot = maint_slot(want);
    write = writes.pop_front();
    slot.op.wr_en = 1'b1;
    slot.op.wr_mem = (write.way == 0) ? Way0 : Way1;
    slot.op.wr_addr = write.stash ? StashBase + ptr_t'(write.index) : ptr_t'(write.index);
    pop[write.way] = 1'b1;
    if (rng.chance(30)) begin
      slot.op.rd_en = 1'b1;
      if (write.way == 0) begin
        slot.op.rd_mem  = Way1;
        slot.op.rd_addr = ptr_t'(rng.rand32() % Buckets);
      end else begin
        slot.op.rd_mem = Way0;
        slot.op.rd_addr = rng.chance(20) ? StashBase + ptr_t'(rng.rand32() % Stash) :
            ptr_t'(rng.rand32() % Buckets);
      end
      expect_read(slot.op, key_t'({slot.req.vrf, slot.req.family, slot.req.dst_addr}), want);
      pairs++;
    end
    apply_write(write);
    return slot;
  endfunction

  // a lookup, a write, a read, a walk, a slot naming only other memories, or idle
  function automatic admit_t random_slot(int unsigned lookup_percent, int unsigned write_percent,
                                         ref expect_t want, ref bit [1:0] pop);
    admit_t slot;
    bit upper;
    bit read_way0;
    int unsigned choice;
    slot = admit_t'({32{rng.rand32()}});
    want = idle_expect();
    pop  = 2'b00;
    if (quiet) begin
      slot.kind = SlotIdle;
      if (writes.size() != 0) slot = write_slot(want, pop);
      return slot;
    end
    choice = rng.rand32() % 100;
    if (choice < lookup_percent) begin
      slot.kind = SlotLookup;
      slot.req.dst_addr = '0;
      {slot.req.vrf, slot.req.family, slot.req.dst_addr} = lookup_key(upper);
      want.busy = 1'b1;
      expect_lookup(key_t'({slot.req.vrf, slot.req.family, slot.req.dst_addr}), upper, want);
      return slot;
    end
    if (choice >= 95 - write_percent / 4) begin
      slot.kind = SlotIdle;
      return slot;
    end
    choice = rng.rand32() % 100;
    if (writes.size() != 0 && choice < write_percent) return write_slot(want, pop);
    slot = maint_slot(want);
    if (choice < 75) begin
      read_way0 = rng.chance(50);
      slot.op.rd_en = 1'b1;
      slot.op.rd_mem = read_way0 ? Way0 : Way1;
      slot.op.rd_addr = (read_way0 && rng.chance(30)) ? StashBase + ptr_t'(rng.rand32() % Stash) :
          ptr_t'(rng.rand32() % Buckets);
      expect_read(slot.op, key_t'({slot.req.vrf, slot.req.family, slot.req.dst_addr}), want);
    end else if (choice < 85) begin
      slot.op.walk = 1'b1;
    end else begin
      slot.op.rd_en = rng.chance(50);
      slot.op.wr_en = rng.chance(50);
    end
    return slot;
  endfunction

  // outputs of this cycle against the slots admitted before
  function automatic void check();
    expect_t want;
    mret_t want_ret;
    bit [1:0] pop;
    bit found;
    want = expects.pop_front();
    want_ret = rets.pop_front();
    pop = pops.pop_front();
    if (host_valid !== want.busy) begin
      fail($sformatf("host_valid_o %b, expected %b", host_valid, want.busy));
    end else if (want.busy) begin
      if (host.hit !== (want.hits != 0) || host.perr !== (want.lookup && want.perr)) begin
        fail($sformatf(
             "host result hit %b perr %b, expected hit %b perr %b",
             host.hit,
             host.perr,
             want.hits != 0,
             want.lookup && want.perr
             ));
      end else if (want.hits != 0) begin
        found = 1'b0;
        for (int i = 0; i < want.hits; i++) if (host.result === want.results[i]) found = 1'b1;
        if (!found) fail($sformatf("host result %h is none of the held copies", host.result));
      end
    end
    if (ret.valid !== want_ret.valid) begin
      fail($sformatf("ret_o valid %b, expected %b", ret.valid, want_ret.valid));
    end else if (want_ret.valid && ret !== want_ret) begin
      fail($sformatf(
           "return mem %0d addr %0d perr %b data %h, expected mem %0d addr %0d perr %b data %h",
           ret.mem,
           ret.addr,
           ret.perr,
           ret.data[WordBits-1:0],
           want_ret.mem,
           want_ret.addr,
           want_ret.perr,
           want_ret.data[WordBits-1:0]
           ));
    end
    if (perr[0].valid !== want.event0.valid || perr[1].valid !== want.event1.valid) begin
      fail($sformatf(
           "parity events %b%b, expected %b%b",
           perr[1].valid,
           perr[0].valid,
           want.event1.valid,
           want.event0.valid
           ));
    end
    if (want.event0.valid && perr[0] !== want.event0) begin
      fail($sformatf(
           "way 0 parity event %0d/%0d, expected %0d/%0d",
           perr[0].mem,
           perr[0].addr,
           want.event0.mem,
           want.event0.addr
           ));
    end
    if (want.event1.valid && perr[1] !== want.event1) begin
      fail($sformatf(
           "way 1 parity event %0d/%0d, expected %0d/%0d",
           perr[1].mem,
           perr[1].addr,
           want.event1.mem,
           want.event1.addr
           ));
    end
    if (wdata_pop !== pop) fail($sformatf("wdata_pop_o %b, expected %b", wdata_pop, pop));
    for (int w = 0; w < 2; w++) if (wdata_pop[w] === 1'b1) credits[w]++;
    if (sweep_done !== 1'b1) fail("sweep_done_o fell");
  endfunction

  // one cycle of traffic
  task automatic step(int unsigned lookup_percent, int unsigned push_percent,
                      int unsigned write_percent);
    expect_t want;
    bit [1:0] pop;
    @(negedge clk);
    cycle++;
    check();
    wdata = '0;
    wdata.data = {32{rng.rand32()}};
    if (!quiet && rng.chance(push_percent)) begin
      plan_write();
    end else if (rng.chance(20)) begin
      wdata.valid = 1'b1;
      wdata.mem   = MemRoot + mem_id_t'(rng.rand32() % 20);
    end
    admit = random_slot(lookup_percent, write_percent, want, pop);
    expects.push_back(want);
    rets.push_back(want.ret);
    pops.push_back(pop);
  endtask

  // flips between slots: the pipeline is drained first so that no slot in flight sees them
  task automatic flip_some(int unsigned count, bit stash_too);
    int unsigned way;
    quiet = 1'b1;
    while (writes.size() != 0) step(0, 0, 100);
    repeat (Latency + 1) step(0, 0, 0);
    for (int i = 0; i < count; i++) begin
      way = rng.rand32() % 2;
      flip_way(way, rng.rand32() % Buckets, rng.rand32() % (WordBits + 1));
    end
    if (stash_too) repeat (rng.pick(1, 3)) flip_stash(rng.rand32() % Stash, rng.rand32() % (EntryBits + 1));
    quiet = 1'b0;
  endtask

  // stash entries with bad parity are rewritten, since every lookup reports them
  task automatic repair_stash();
    quiet = 1'b1;
    while (writes.size() != 0) step(0, 0, 100);
    repeat (Latency + 1) step(0, 0, 0);
    for (int i = 0; i < Stash; i++) begin
      if (stash_bad[i]) flip_stash(i, EntryBits);
    end
    quiet = 1'b0;
  endtask

  // reset, with the sweep checked to the cycle and traffic from its first cycle after
  task automatic reset_unit(bit random_contents);
    expect_t want;
    bit [1:0] pop;
    resets++;
    rst_n = 1'b0;
    admit = '0;
    wdata = '0;
    if (random_contents) scribble();
    repeat (rng.pick(
        1, 3
    )) begin
      @(negedge clk);
      cycle++;
      if (sweep_done !== 1'b0 || host_valid !== 1'b0 || ret.valid !== 1'b0 || wdata_pop !== '0
          || perr[0].valid !== 1'b0 || perr[1].valid !== 1'b0) begin
        fail("outputs active in reset");
      end
    end
    rst_n = 1'b1;
    clear_model();
    for (int i = 0; i <= Buckets; i++) begin
      @(negedge clk);
      cycle++;
      if (sweep_done !== (i == Buckets)) begin
        fail($sformatf("sweep_done_o %b after %0d cycles", sweep_done, i + 1));
      end
      if (host_valid !== 1'b0 || ret.valid !== 1'b0 || perr[0].valid !== 1'b0
          || perr[1].valid !== 1'b0) begin
        fail("output during the sweep");
      end
    end
    expects.delete();
    rets.delete();
    pops.delete();
    for (int i = 0; i < Latency - 1; i++) expects.push_back(idle_expect());
    for (int i = 0; i < RetLatency - 1; i++) rets.push_back('0);
    for (int i = 0; i < PopLatency - 1; i++) pops.push_back(2'b00);
    early_slots++;
    admit = random_slot(50, 50, want, pop);
    expects.push_back(want);
    rets.push_back(want.ret);
    pops.push_back(pop);
  endtask

  // every bucket and stash entry reads back empty with good parity
  task automatic read_all();
    expect_t want;
    admit_t  slot;
    stage = "read all";
    for (int i = 0; i < 2 * Buckets + Stash; i++) begin
      @(negedge clk);
      cycle++;
      check();
      wdata = '0;
      slot = '0;
      slot.kind = SlotMaint;
      slot.op.mtag = next_mtag++;
      slot.op.rd_en = 1'b1;
      slot.op.rd_mem = (i < Buckets || i >= 2 * Buckets) ? Way0 : Way1;
      slot.op.rd_addr = (i < 2 * Buckets) ? ptr_t'(i % Buckets) : StashBase + ptr_t'(i % Buckets);
      want = idle_expect();
      want.busy = 1'b1;
      expect_read(slot.op, '0, want);
      if (want.ret.data != '0 || want.ret.perr) fail("model not empty after the sweep");
      admit = slot;
      expects.push_back(want);
      rets.push_back(want.ret);
      pops.push_back(2'b00);
    end
  endtask

  initial begin
    int unsigned seed;
    seed = run_seed();
    rng.state = mixed_seed(seed);
    $display("host table test, seed %0d", seed);
    cycle = 0;
    errors = 0;
    quiet = 1'b0;
    next_mtag = '0;
    lookups = 0;
    hits_way = '{0, 0};
    hits_stash = 0;
    hits_upper = 0;
    perrs_way = '{0, 0};
    perrs_stash = 0;
    reads_way = '{0, 0};
    reads_stash = 0;
    stash_matches = 0;
    pairs = 0;
    full_fifo = 0;
    early_slots = 0;
    resets = 0;
    admit = '0;
    wdata = '0;

    stage = "sweep";
    scribble();
    @(negedge clk);
    reset_unit(1'b1);
    read_all();

    stage = "random";
    for (int unsigned i = 0; i < RandomCycles; i++) begin
      if (i % 3000 == 1500) flip_some(8, i % 9000 == 4500);
      if (i % 3000 == 2000) repair_stash();
      if (i % 20000 == 10000) begin
        stage = "reset in traffic";
        reset_unit(i % 40000 == 10000);
        if (i % 40000 == 10000) read_all();
        stage = "random";
      end
      step((i % 10000 < 5000) ? 50 : 20, (i % 10000 < 5000) ? 20 : 60, 50);
    end

    // drain
    stage = "drain";
    quiet = 1'b1;
    while (writes.size() != 0) step(0, 0, 100);
    repeat (Latency + 2) step(0, 0, 0);
    if (credits[0] != WdataDepth || credits[1] != WdataDepth) fail("write-data credits lost");

    $display("lookups %0d, hits way 0 %0d, way 1 %0d, stash %0d, ipv4 with upper bits %0d",
             lookups, hits_way[0], hits_way[1], hits_stash, hits_upper);
    $display("parity in lookups: way 0 %0d, way 1 %0d, stash %0d", perrs_way[0], perrs_way[1],
             perrs_stash);
    $display("reads: way 0 %0d, way 1 %0d, stash %0d with %0d matches; read and write pairs %0d",
             reads_way[0], reads_way[1], reads_stash, stash_matches, pairs);
    $display("full write-data fifos %0d, resets %0d, slots in the first cycle after a sweep %0d",
             full_fifo, resets, early_slots);
    if (hits_way[0] == 0 || hits_way[1] == 0 || hits_stash == 0 || hits_upper == 0
        || perrs_way[0] == 0 || perrs_way[1] == 0 || perrs_stash == 0 || stash_matches == 0
        || pairs == 0 || full_fifo == 0 || resets < 3) begin
      fail("a case was never met");
    end
    finish_test((errors == 0) ? "" :
        $sformatf("%0d mismatches, the first at %s", errors, first_error));
  end

endmodule
