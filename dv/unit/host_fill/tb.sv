// the reset drives both the flops and the disable of the assertions
/* verilator lint_off SYNCASYNCNET */
module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

`ifdef PNJ_HOST_FULL
  localparam bit Reduced = 1'b0;
`else
  localparam bit Reduced = 1'b1;
`endif
  localparam int unsigned Buckets = host_buckets(Reduced);
  localparam int unsigned Entries = 4 * Buckets;
  localparam int unsigned FullBuckets = 5120;
  localparam int unsigned HostRoutes = 16_384;
  localparam int unsigned MaxSlots = 71;
  localparam int unsigned ChainRepeats = 3;
  localparam int unsigned EntryBits = HostEntryBits;
  localparam int unsigned CommandCycles = 5000;
  localparam int unsigned DrainCycles = 50;

  typedef logic [ResultWidth-1:0] result_bits_t;

  typedef struct {
    bit           lookup;
    key_t         key;
    bit           must_hit;
    bit           must_miss;
    result_bits_t result;
  } expect_t;

  logic                                             clk;
  logic                                             rst_n;

  logic                                             host_valid;
  logic                                             host_ready;
  route_cmd_t                                       host_cmd;
  logic                                             host_done;
  status_e                                          host_status;
  logic         [              7:0]                 host_detail;
  logic                                             req_valid;
  logic                                             req_ready;
  maint_op_t                                        req_op;
  key_t                                             req_key;
  logic         [   WdataWidth-1:0]                 req_wdata;
  mtag_t                                            issued_mtag;
  logic                                             maint_valid;
  logic                                             maint_ready;
  maint_op_t                                        maint_op;
  key_t                                             maint_key;
  wdata_push_t                                      wdata;
  logic                                             slots_valid;
  logic         [             15:0]                 slots;
  admit_t                                           admit;
  logic                                             table_valid;
  host_result_t                                     table_result;
  logic         [              1:0]                 table_pop;
  mret_t        [       NumRet-1:0]                 ret;
  mret_t                                            table_ret;
  perr_event_t  [              1:0]                 perr;
  logic                                             sweep_done;

  pnj_update_host #(
      .Reduced(Reduced)
  ) u_update_host (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .host_valid_i (host_valid),
      .host_ready_o (host_ready),
      .host_i       (host_cmd),
      .host_done_o  (host_done),
      .host_status_o(host_status),
      .host_detail_o(host_detail),
      .req_valid_o  (req_valid),
      .req_ready_i  (req_ready),
      .req_op_o     (req_op),
      .req_key_o    (req_key),
      .req_wdata_o  (req_wdata),
      .issued_mtag_i(issued_mtag),
      .ret_i        (ret)
  );

  pnj_unit_slots #(
      .Requester(ReqHost),
      .PopBase  (int'(MemHostBase)),
      .NumPops  (2),
      .RetPort  (RetHost)
  ) u_slots (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_op_i     (req_op),
      .req_key_i    (req_key),
      .req_wdata_i  (req_wdata),
      .issued_mtag_o(issued_mtag),
      .cmd_start_i  (host_valid && host_ready),
      .cmd_done_i   (host_done),
      .slots_valid_o(slots_valid),
      .slots_o      (slots),
      .ret_o        (ret),
      .maint_valid_o(maint_valid),
      .maint_ready_i(maint_ready),
      .maint_op_o   (maint_op),
      .maint_key_o  (maint_key),
      .wdata_o      (wdata),
      .pop_i        (table_pop),
      .ret_i        (table_ret)
  );

  pnj_host_table #(
      .Reduced(Reduced)
  ) u_table (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .admit_i     (admit),
      .host_valid_o(table_valid),
      .host_o      (table_result),
      .wdata_i     (wdata),
      .wdata_pop_o (table_pop),
      .ret_o       (table_ret),
      .perr_o      (perr),
      .sweep_done_o(sweep_done)
  );

  `include "pnj_unit_clock.svh"

  initial rst_n = 1'b0;

  random_stream rng = new();

  int unsigned cycle;
  int unsigned errors;
  string first_error;
  int unsigned vrfs;
  int unsigned maint_percent;
  bit quiet;

  result_bits_t held[key_t];
  key_t held_keys[$];
  key_t pending_key;
  bit pending_valid;
  key_t chain[$];
  expect_t expects[$];
  bit admit_maint_next;
  maint_op_t taken_op;
  key_t taken_key;

  int unsigned lookups;
  int unsigned chain_lookups;
  int unsigned most_slots;
  int unsigned most_cycles;
  int unsigned command_writes;
  int unsigned moves;

  function automatic void fail(string what);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", cycle, what);
    errors++;
    if (errors < 20) $display("cycle %0d: %s", cycle, what);
  endfunction

  function automatic key_t random_key();
    key_t key;
    key.vrf = vrf_t'(vrfs == 1 ? 1 : rng.rand32() % vrfs);
    key.family = family_e'(rng.rand32() % 2);
    key.addr = rng.rand128();
    if (key.family == FamIpv4) key.addr[127:32] = '0;
    return key;
  endfunction

  // A lookup of a key held must hit with its result, and of a key never added must miss. The key
  // of the command in flight may do either.
  function automatic admit_t lookup_slot(key_t key);
    admit_t  slot;
    expect_t want;
    slot = '0;
    slot.kind = SlotLookup;
    slot.req.vrf = key.vrf;
    slot.req.family = key.family;
    slot.req.dst_addr = key.addr;
    want.lookup = 1'b1;
    want.key = key;
    want.must_hit = held.exists(key) && !(pending_valid && key == pending_key);
    want.must_miss = !held.exists(key) && !(pending_valid && key == pending_key);
    want.result = held.exists(key) ? held[key] : '0;
    expects.push_back(want);
    lookups++;
    return slot;
  endfunction

  function automatic void check_result();
    expect_t want;
    if (table_valid !== 1'b1) return;
    if (expects.size() == 0) begin
      fail("host result with no slot admitted");
      return;
    end
    want = expects.pop_front();
    if (!want.lookup) begin
      if (table_result.hit !== 1'b0) fail("maintenance slot gave a hit");
    end else if (want.must_hit && (table_result.hit !== 1'b1
                                   || table_result.result !== want.result)) begin
      fail($sformatf(
           "key %h: hit %b result %h, held %h",
           want.key,
           table_result.hit,
           table_result.result,
           want.result
           ));
    end else if (want.must_miss && table_result.hit !== 1'b0) begin
      fail($sformatf("key %h not held gave a hit", want.key));
    end
    if (table_result.perr !== 1'b0) fail("parity error with no bad word");
  endfunction

  // The stand-in scheduler admits a taken maintenance slot in the next cycle. Keys of every bucket
  // or stash entry written are then looked up a few times while the rest of the chain moves.
  task automatic tick();
    admit_t slot;
    key_t   key;
    @(negedge clk);
    cycle++;
    check_result();
    slot = '0;
    if (sweep_done !== 1'b1 || quiet) begin
      slot.kind = SlotIdle;
    end else if (admit_maint_next) begin
      slot.kind = SlotMaint;
      slot.op = taken_op;
      slot.req.vrf = taken_key.vrf;
      slot.req.family = taken_key.family;
      slot.req.dst_addr = taken_key.addr;
      expects.push_back('{lookup: 1'b0, key: taken_key, must_hit: 1'b0, must_miss: 1'b0,
                        result: '0});
    end else if (chain.size() != 0) begin
      key  = chain.pop_front();
      slot = lookup_slot(key);
      chain_lookups++;
    end else if (held_keys.size() != 0 && rng.chance(30)) begin
      slot = lookup_slot(held_keys[rng.rand32()%held_keys.size()]);
    end else if (rng.chance(5)) begin
      slot = lookup_slot(random_key());
    end
    admit = slot;
    admit_maint_next = 1'b0;
    maint_ready = rng.chance(maint_percent);
    if (maint_valid === 1'b1 && maint_ready) begin
      admit_maint_next = 1'b1;
      taken_op = maint_op;
      taken_key = maint_key;
      if (maint_op.wr_en) begin
        command_writes++;
        for (int s = 0; s < 2; s++) begin
          if (wdata.data[s*EntryBits+EntryBits-1]) begin
            key = host_entry_key(wdata.data[s*EntryBits+:EntryBits]);
            repeat (ChainRepeats) chain.push_back(key);
          end
          if (maint_op.wr_addr >= ptr_t'(Buckets)) break;
        end
      end
    end
  endtask

  task automatic run_command(key_t key, result_bits_t result, output status_e status);
    int unsigned start;
    host_cmd = '0;
    host_cmd.opcode = OpHostAdd;
    host_cmd.cmd_id = 16'(rng.rand32());
    host_cmd.family = key.family;
    host_cmd.vrf = key.vrf;
    host_cmd.length = (key.family == FamIpv4) ? 8'd32 : 8'd128;
    host_cmd.result = result;
    host_cmd.prefix = key.addr;
    host_valid = 1'b1;
    pending_key = key;
    pending_valid = 1'b1;
    command_writes = 0;
    start = cycle;
    while (host_ready !== 1'b1) tick();
    tick();
    host_valid = 1'b0;
    while (host_done !== 1'b1) begin
      tick();
      if (cycle - start > CommandCycles) begin
        fail("command did not complete");
        break;
      end
    end
    status = host_status;
    if (cycle - start > most_cycles) most_cycles = cycle - start;

    // the completion stands once the command's last slot has been admitted
    tick();
    while (maint_valid === 1'b1 || admit_maint_next) tick();
    tick();
    if (32'(slots) > most_slots) most_slots = 32'(slots);
    if (32'(slots) > MaxSlots) fail($sformatf("%0d slots in one command", slots));
    if (status == StatusOk) begin
      if (!held.exists(key)) held_keys.push_back(key);
      held[key] = result;
      if (command_writes > 1) moves += command_writes - 1;
    end
    pending_valid = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    status_e status;
    key_t key;
    result_bits_t result;
    int unsigned first_full;
    seed = run_seed();
    if (!$value$plusargs("vrfs=%d", vrfs)) vrfs = 1;
    if (!$value$plusargs("maint=%d", maint_percent)) maint_percent = 70;
    rng.state = mixed_seed(seed);
    $display("host table fill, %0d buckets a way, %0d vrfs, slots taken at %0d%%, seed %0d",
             Buckets, vrfs, maint_percent, seed);
    cycle = 0;
    errors = 0;
    lookups = 0;
    chain_lookups = 0;
    most_slots = 0;
    most_cycles = 0;
    moves = 0;
    pending_valid = 1'b0;
    admit_maint_next = 1'b0;
    host_valid = 1'b0;
    host_cmd = '0;
    maint_ready = 1'b0;
    admit = '0;
    quiet = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (sweep_done !== 1'b1) tick();

    // add new keys up to the first table full
    status = StatusOk;
    while (status != StatusTableFull && errors == 0) begin
      key = random_key();
      result = result_bits_t'(rng.rand32());
      run_command(key, result, status);
      if (status != StatusOk && status != StatusTableFull) begin
        fail($sformatf("add completed with status %0d", status));
      end
      if (status == StatusTableFull && command_writes != 0) fail("table full after a write");
      if (held.size() % 2048 == 0 && status == StatusOk) begin
        $display("%0d keys held at cycle %0d", held.size(), cycle);
      end
    end
    first_full = held.size();

    // every key held, then the one refused, after the table full
    foreach (held_keys[i]) chain.push_back(held_keys[i]);
    chain.push_back(key);
    while (chain.size() != 0) tick();
    quiet = 1'b1;
    repeat (DrainCycles) tick();
    if (expects.size() != 0) fail("slots admitted with no host result");

    $display(
        "FIGURE host fill, %0d buckets a way, %0d vrfs, seed %0d: first TABLE_FULL with %0d keys held, %0.1f%% of %0d bucket entries",
        Buckets, vrfs, seed, first_full, 100.0 * first_full / Entries, Entries);
    $display(
        "FIGURE host updates, %0d buckets a way, slots taken at %0d%%, seed %0d: most slots %0d, most cycles %0d",
        Buckets, maint_percent, seed, most_slots, most_cycles);
    $display("moves %0d, lookups %0d, of them behind a write %0d", moves, lookups, chain_lookups);
    if (longint'(first_full) * FullBuckets < longint'(HostRoutes) * Buckets) begin
      fail($sformatf(
           "first table full with %0d keys, below %0d of %0d entries",
           first_full,
           HostRoutes,
           4 * FullBuckets
           ));
    end
    finish_test((errors == 0) ? "" :
        $sformatf("%0d mismatches, the first at %s", errors, first_error));
  end

endmodule
