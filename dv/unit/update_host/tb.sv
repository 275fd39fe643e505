// the model takes whole records and reads only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
// the reset drives both the flops and the disable of the assertions
/* verilator lint_off SYNCASYNCNET */
module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam bit Reduced = 1'b1;
  localparam int unsigned Requester = ReqHost;
  localparam int unsigned Buckets = host_buckets(Reduced);
  localparam int unsigned Stash = 8;
  localparam int unsigned EntryBits = HostEntryBits;
  localparam int unsigned WordBits = 2 * EntryBits;
  localparam int unsigned StatusBits = EntryBits + 3 * Stash;
  localparam int unsigned WdataDepth = 4;
  localparam int unsigned MaxSlots = 71;
  localparam int unsigned MaxMoves = 4;
  localparam int unsigned FullBuckets = 5120;
  localparam int unsigned HostRoutes = 16_384;
  localparam int unsigned ClusterKeys = 150;
  localparam int unsigned ClusterStride = 16;
  localparam int unsigned Commands = 3000;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned StallCycles = 2000;
  localparam ptr_t StashBase = ptr_t'(Buckets);
  localparam mem_id_t Way0 = MemHostBase;
  localparam mem_id_t Way1 = MemHostBase + 1;

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [ResultWidth-1:0] result_bits_t;

  // a slot taken from the updater, carried out by the table model after a fixed latency
  typedef struct {
    maint_op_t   op;
    key_t        key;
    word_t       data;
    int unsigned due;
  } slot_rec_t;

  typedef enum int {
    PhaseFill,
    PhaseChurn,
    PhaseCluster,
    PhaseParity
  } phase_e;

  logic                        clk;
  logic                        rst_n;
  logic                        host_valid;
  logic                        host_ready;
  route_cmd_t                  host_cmd;
  logic                        host_done;
  status_e                     host_status;
  logic       [           7:0] host_detail;
  logic                        req_valid;
  logic                        req_ready;
  maint_op_t                   req_op;
  key_t                        req_key;
  logic       [WdataWidth-1:0] req_wdata;
  mtag_t                       issued_mtag;
  mret_t      [    NumRet-1:0] ret;

  pnj_update_host #(
      .Reduced  (Reduced),
      .Requester(Requester)
  ) u_dut (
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

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(WatchdogCycles)) u_watchdog ();

  initial rst_n = 1'b0;

  random_stream rng = new();

  function automatic entry_t slot_of(word_t word, int unsigned slot);
    return word[slot*EntryBits+:EntryBits];
  endfunction

  int unsigned homes[key_t][2];

  function automatic int unsigned home(int unsigned way, key_t key);
    if (!homes.exists(key)) begin
      for (int w = 0; w < 2; w++) begin
        homes[key][w] = host_home(w, key, Buckets);
      end
    end
    return homes[key][way];
  endfunction

  // test state
  int unsigned cycle;
  int unsigned errors;
  string first_error;
  phase_e phase;
  bit finished;

  // table model: the two ways and the stash as the slots leave them
  word_t table_way[2][Buckets];
  bit bad_way[2][Buckets];
  entry_t table_stash[Stash];
  bit bad_stash[Stash];

  // keys held, as the completions say
  result_bits_t held[key_t];
  key_t held_keys[$];
  key_t cluster[$];

  // slot issuer and memories
  slot_rec_t inflight[$];
  int unsigned credits[2];
  int unsigned latency;
  int unsigned ready_percent;
  logic [MtagWidth-RequesterWidth-1:0] tag_count;
  int unsigned reads_out;

  // commands between their offer and the check of their outcome; the oldest is the one whose
  // slots the table model is carrying out, the newest the one the updater is working on
  typedef struct {
    bit           add;
    key_t         key;
    result_bits_t result;
    bit           predicted;
    status_e      want_status;
    int unsigned  want_writes;
    bit           must_fail;
    bit           completed;
    status_e      status;
    logic [7:0]   detail;
    int unsigned  slots;
    int unsigned  reads;
    int unsigned  writes;
    int unsigned  ops_left;
    bit           perr_seen;
    mem_id_t      perr_mem;
    int unsigned  visible_at;
    int unsigned  serial;
    int unsigned  start_cycle;
    int unsigned  cycles;
    int unsigned  writes_issued;
    bit           stop_mid_move;
    bit           bad_reread;
  } command_t;

  command_t cmds[$];
  bit active;
  bit offered;
  bit taken;
  int unsigned gap;
  int unsigned since_progress;
  int unsigned commands;
  int unsigned reset_at;

  // counts
  int unsigned status_seen[NumStatus];
  int unsigned moves_seen[MaxMoves+1];
  int unsigned stash_adds;
  int unsigned replaces;
  int unsigned most_slots;
  int unsigned first_full;
  int unsigned resets;
  int unsigned first_cycle_commands;
  int unsigned overlaps;
  int unsigned serials;
  int unsigned most_cycles;
  int unsigned stash_deletes;
  int unsigned full_unchanged;
  int unsigned mid_move_resets;
  bit reset_mid_move;
  int unsigned chain_lookups;
  int unsigned longest_chain;

  // keys met by the writes of the command whose slots are being carried out
  result_bits_t chain[key_t];
  int unsigned chain_owner;

  // buckets read by that command; a bucket read a second time may have
  // turned bad since its first read
  bit read_before[int unsigned];
  int unsigned read_owner;
  int unsigned rereads;
  int unsigned rereads_bad;

  // every mismatch is shown; the last line names the first
  function automatic void fail(string what);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", cycle, what);
    errors++;
    $display("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void clear_table();
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < Buckets; b++) begin
        table_way[w][b] = '0;
        bad_way[w][b]   = 1'b0;
      end
    end
    for (int i = 0; i < Stash; i++) begin
      table_stash[i] = '0;
      bad_stash[i]   = 1'b0;
    end
    held.delete();
    held_keys.delete();
    inflight.delete();
    credits[0] = WdataDepth;
    credits[1] = WdataDepth;
    reads_out  = 0;
  endfunction

  // keys: a few vrfs and both families
  function automatic key_t random_key();
    key_t key;
    key.vrf = rng.chance(50) ? vrf_t'(rng.rand32() % 4) : vrf_t'(rng.rand32());
    key.family = family_e'(rng.rand32() % 2);
    key.addr = rng.rand128();
    if (key.family == FamIpv4) key.addr[127:32] = '0;
    return key;
  endfunction

  // In the cluster phase keys come from a pool whose homes are among 16 buckets of each way, so
  // that paths cross, buckets repeat and the stash fills.
  function automatic void make_cluster();
    key_t key;
    cluster.delete();
    while (cluster.size() < ClusterKeys) begin
      key = random_key();
      if (home(0, key) % ClusterStride == 0 && home(1, key) % ClusterStride == 0) begin
        cluster.push_back(key);
      end else begin
        homes.delete(key);
      end
    end
  endfunction

  function automatic key_t new_key();
    if (phase == PhaseCluster) return cluster[rng.rand32()%cluster.size()];
    return random_key();
  endfunction

  function automatic bit bucket_free(int unsigned way, int unsigned bucket);
    return !table_way[way][bucket][EntryBits-1] || !table_way[way][bucket][WordBits-1];
  endfunction

  // Fewest moves that free a place for a new key, breadth first over the other buckets of the
  // entries met, up to MaxMoves levels; 0 when no bucket within them has room.
  function automatic int unsigned fewest_moves(key_t key);
    int unsigned level_way[$];
    int unsigned level_bucket[$];
    int unsigned next_way[$];
    int unsigned next_bucket[$];
    int unsigned way;
    int unsigned bucket;
    for (int w = 0; w < 2; w++) begin
      level_way.push_back(w);
      level_bucket.push_back(home(w, key));
    end
    for (int unsigned moves = 1; moves <= MaxMoves; moves++) begin
      next_way.delete();
      next_bucket.delete();
      foreach (level_way[i]) begin
        for (int s = 0; s < 2; s++) begin
          way = 1 - level_way[i];
          bucket = home(way, host_entry_key(slot_of(table_way[level_way[i]][level_bucket[i]], s)));
          if (bucket_free(way, bucket)) return moves;
          next_way.push_back(way);
          next_bucket.push_back(bucket);
        end
      end
      level_way = next_way;
      level_bucket = next_bucket;
    end
    return 0;
  endfunction

  // a key is findable where a lookup reads: its two home buckets and the stash
  function automatic bit findable(key_t key, result_bits_t result);
    entry_t entry;
    entry = host_entry(1'b1, key, result);
    for (int w = 0; w < 2; w++) begin
      for (int s = 0; s < 2; s++) begin
        if (slot_of(table_way[w][home(w, key)], s) == entry) return 1'b1;
      end
    end
    for (int i = 0; i < Stash; i++) if (table_stash[i] == entry) return 1'b1;
    return 1'b0;
  endfunction

  // After every write: an entry that leaves a place must still be findable elsewhere, unless the
  // write is the command's own change of that key, and an entry that arrives must sit at one of
  // its own places with the result the key holds.
  function automatic void check_write(int unsigned owner, entry_t before_write[],
                                      entry_t after_write[], int unsigned way, int unsigned bucket,
                                      bit stash);
    key_t key;
    bit   mine;
    for (int i = 0; i < after_write.size(); i++) begin
      if (after_write[i][EntryBits-1] && after_write[i] != before_write[i]) begin
        key  = host_entry_key(after_write[i]);
        mine = (key == cmds[owner].key);
        if (!mine && !held.exists(key)) begin
          fail($sformatf("write places key %h that is not held", key));
        end else if (!mine && after_write[i][ResultWidth-1:0] != held[key]) begin
          fail($sformatf(
               "write places key %h with result %h, held %h",
               key,
               after_write[i][ResultWidth-1:0],
               held[key]
               ));
        end else if (mine && (!cmds[owner].add
                              || after_write[i][ResultWidth-1:0] != cmds[owner].result)) begin
          fail("write places the command key with a result it must not have");
        end
        if (!stash && bucket != home(way, key)) begin
          fail($sformatf(
               "key %h written to way %0d bucket %0d, its home is %0d",
               key,
               way,
               bucket,
               home(
                   way, key
               )
               ));
        end
        if (mine && cmds[owner].visible_at == 0) cmds[owner].visible_at = cmds[owner].writes;
      end
    end
    for (int i = 0; i < before_write.size(); i++) begin
      if (before_write[i][EntryBits-1] && after_write[i] != before_write[i]) begin
        key = host_entry_key(before_write[i]);
        if (key != cmds[owner].key && !findable(key, before_write[i][ResultWidth-1:0])) begin
          fail($sformatf(
               "key %h is no longer findable after a write to way %0d bucket %0d", key, way, bucket
               ));
        end
      end
    end
  endfunction

  // Every key of the displacement chain is looked up after every write of the command: a held
  // key must be found with its result, and the command's own key from the write that placed it.
  function automatic void lookup_chain(int unsigned owner, entry_t entries[]);
    key_t key;
    if (chain_owner != cmds[owner].serial) begin
      chain.delete();
      chain_owner = cmds[owner].serial;
    end
    foreach (entries[i]) begin
      if (entries[i][EntryBits-1]) chain[host_entry_key(entries[i])] = entries[i][ResultWidth-1:0];
    end
    if (chain.size() > longest_chain) longest_chain = chain.size();
    foreach (chain[k]) begin
      key = k;
      chain_lookups++;
      if (key == cmds[owner].key) begin
        if (cmds[owner].add && cmds[owner].visible_at != 0 && !findable(
                key, cmds[owner].result
            )) begin
          fail($sformatf("command key %h lost after it was placed", key));
        end
      end else if (held.exists(key) && !findable(key, held[key])) begin
        fail($sformatf("key %h of the displacement chain is not found", key));
      end
    end
  endfunction

  // the whole table against the held keys: each once, in its own places, with its result
  function automatic void check_table();
    int unsigned count[key_t];
    key_t key;
    entry_t entry;
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < Buckets; b++) begin
        for (int s = 0; s < 2; s++) begin
          entry = slot_of(table_way[w][b], s);
          if (entry[EntryBits-1]) begin
            key = host_entry_key(entry);
            if (!held.exists(key)) fail($sformatf("way %0d bucket %0d holds key %h", w, b, key));
            else if (held[key] != entry[ResultWidth-1:0]) fail("entry with a stale result");
            else if (home(w, key) != b) fail("entry outside its home bucket");
            count[key] = count.exists(key) ? count[key] + 1 : 1;
          end
        end
      end
    end
    for (int i = 0; i < Stash; i++) begin
      if (table_stash[i][EntryBits-1]) begin
        key = host_entry_key(table_stash[i]);
        if (!held.exists(key)) fail($sformatf("stash entry %0d holds key %h", i, key));
        else if (held[key] != table_stash[i][ResultWidth-1:0]) fail("stash entry stale");
        count[key] = count.exists(key) ? count[key] + 1 : 1;
      end
    end
    foreach (held[k]) begin
      if (!count.exists(k)) fail($sformatf("held key %h is in no place", k));
      else if (count[k] != 1) fail($sformatf("held key %h is in %0d places", k, count[k]));
    end
  endfunction

  // the outcome a command must have, from the table as its first slot finds it
  function automatic void predict(int unsigned owner);
    int unsigned moves;
    bit stash_room;
    stash_room = 1'b0;
    cmds[owner].predicted = 1'b1;
    cmds[owner].must_fail = bad_way[0][home(0, cmds[owner].key)] ||
        bad_way[1][home(1, cmds[owner].key)];
    for (int i = 0; i < Stash; i++) begin
      if (bad_stash[i]) cmds[owner].must_fail = 1'b1;
      if (!table_stash[i][EntryBits-1]) stash_room = 1'b1;
    end
    cmds[owner].want_writes = 1;
    cmds[owner].want_status = StatusOk;
    if (!cmds[owner].add) begin
      for (int i = 0; i < Stash; i++) begin
        if (table_stash[i][EntryBits-1] && host_entry_key(table_stash[i]) == cmds[owner].key) begin
          stash_deletes++;
        end
      end
      if (!held.exists(cmds[owner].key)) begin
        cmds[owner].want_status = StatusNotFound;
        cmds[owner].want_writes = 0;
      end
    end else if (!held.exists(
            cmds[owner].key
        ) && !bucket_free(
            0, home(0, cmds[owner].key)
        ) && !bucket_free(
            1, home(1, cmds[owner].key)
        )) begin
      moves = fewest_moves(cmds[owner].key);
      cmds[owner].want_writes = 1 + moves;
      if (moves == 0) begin
        if (stash_room) begin
          stash_adds++;
        end else begin
          cmds[owner].want_status = StatusTableFull;
          cmds[owner].want_writes = 0;
        end
      end
    end
  endfunction

  // a key held in the stash, when there is one
  function automatic bit stash_key(output key_t key);
    int unsigned first;
    first = rng.rand32() % Stash;
    for (int i = 0; i < Stash; i++) begin
      if (table_stash[(first+i)%Stash][EntryBits-1]) begin
        key = host_entry_key(table_stash[(first+i)%Stash]);
        if (held.exists(key)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // commands: adds of new keys, replaces, deletes of held and absent keys, and in the parity
  // phase a bad word in a home bucket, the stash or somewhere a search may read
  function automatic void start_command();
    command_t cmd;
    int unsigned choice;
    choice = rng.rand32() % 100;
    case (phase)
      PhaseFill: cmd.add = (choice < 92) || held_keys.size() == 0;
      PhaseChurn: cmd.add = (choice < 55) || held_keys.size() == 0;
      PhaseCluster: cmd.add = (choice < 80) || held_keys.size() == 0;
      default: cmd.add = rng.chance(60);
    endcase
    if (!cmd.add && phase != PhaseFill && rng.chance(30) && stash_key(cmd.key)) begin
    end else if (held_keys.size() != 0 && ((cmd.add && rng.chance(
            8
        )) || (!cmd.add && rng.chance(
            85
        )))) begin
      cmd.key = held_keys[rng.rand32()%held_keys.size()];
    end else begin
      cmd.key = new_key();
    end
    cmd.result = cmd.add ? result_bits_t'(rng.rand32()) : '0;
    if (phase == PhaseParity) begin
      for (int w = 0; w < 2; w++) for (int b = 0; b < Buckets; b++) bad_way[w][b] = 1'b0;
      for (int i = 0; i < Stash; i++) bad_stash[i] = 1'b0;
      case (rng.rand32() % 6)
        0: bad_way[0][home(0, cmd.key)] = 1'b1;
        1: bad_way[1][home(1, cmd.key)] = 1'b1;
        2: bad_stash[rng.rand32()%Stash] = 1'b1;
        3: begin
          bad_way[1][home(1, cmd.key)] = 1'b1;
          if (rng.chance(50)) bad_way[0][home(0, cmd.key)] = 1'b1;
          else bad_stash[rng.rand32()%Stash] = 1'b1;
        end
        default: begin
          for (int i = 0; i < 40; i++) bad_way[rng.rand32()%2][rng.rand32()%Buckets] = 1'b1;
        end
      endcase
    end
    cmd.predicted = 1'b0;
    cmd.completed = 1'b0;
    cmd.slots = 0;
    cmd.reads = 0;
    cmd.writes = 0;
    cmd.ops_left = 0;
    cmd.perr_seen = 1'b0;
    cmd.visible_at = 0;
    cmd.serial = ++serials;
    cmd.start_cycle = 0;
    cmd.cycles = 0;
    cmd.writes_issued = 0;
    cmd.stop_mid_move = (phase != PhaseFill) && rng.chance(30);
    cmd.bad_reread = !cmd.stop_mid_move && rng.chance(10);
    if (cmds.size() != 0) overlaps++;
    cmds.push_back(cmd);
    host_cmd = '0;
    host_cmd.opcode = cmd.add ? OpHostAdd : OpHostDelete;
    host_cmd.cmd_id = 16'(rng.rand32());
    host_cmd.family = cmd.key.family;
    host_cmd.vrf = cmd.key.vrf;
    host_cmd.length = (cmd.key.family == FamIpv4) ? 8'd32 : 8'd128;
    host_cmd.result = cmd.result;
    host_cmd.prefix = cmd.key.addr;
    host_valid = 1'b1;
    offered = 1'b1;
    reset_at = ((phase == PhaseChurn || phase == PhaseParity) && rng.chance(2)) ? rng.pick(1, 60) : 0;
  endfunction

  // a command whose completion has come and whose slots are all carried out
  function automatic void finish_command(command_t cmd);
    status_e want;
    int unsigned index;
    if (!cmd.predicted) fail("a command with no slot carried out");
    want = cmd.perr_seen ? StatusParity : cmd.want_status;
    if (cmd.must_fail && !cmd.perr_seen) fail("a bad home bucket or stash entry gave no parity");
    if (cmd.status != want) begin
      fail($sformatf(
           "%s key %h: status %0d, expected %0d",
           cmd.add ? "add" : "delete",
           cmd.key,
           cmd.status,
           want
           ));
    end else if (cmd.detail != (cmd.perr_seen ? 8'(cmd.perr_mem) : 8'd0)) begin
      fail($sformatf("detail %0d, expected %0d", cmd.detail, cmd.perr_seen ? cmd.perr_mem : 0));
    end
    if (cmd.writes != ((want == StatusOk) ? cmd.want_writes : 0)) begin
      fail($sformatf(
           "%0d writes, expected %0d", cmd.writes, (want == StatusOk) ? cmd.want_writes : 0));
    end
    if (cmd.slots > MaxSlots) fail($sformatf("%0d slots in one command", cmd.slots));
    if (want == StatusTableFull) begin
      if (cmd.writes == 0 && cmd.slots == cmd.reads) full_unchanged++;
      else fail("a table full command wrote");
    end
    if (cmd.cycles > most_cycles) most_cycles = cmd.cycles;
    if (cmd.reads < 3) fail($sformatf("only %0d reads", cmd.reads));
    if (want == StatusOk && cmd.add && cmd.visible_at != cmd.writes) begin
      fail($sformatf("the key became findable at write %0d of %0d", cmd.visible_at, cmd.writes));
    end
    status_seen[want]++;
    if (cmd.slots > most_slots) most_slots = cmd.slots;
    if (want == StatusOk) begin
      if (cmd.add) begin
        if (held.exists(cmd.key)) begin
          replaces++;
        end else begin
          held_keys.push_back(cmd.key);
          if (cmd.want_writes > 1) moves_seen[cmd.want_writes-1]++;
        end
        held[cmd.key] = cmd.result;
      end else begin
        held.delete(cmd.key);
        index = 0;
        foreach (held_keys[i]) if (held_keys[i] == cmd.key) index = i;
        held_keys.delete(index);
      end
    end
    if (want == StatusTableFull && first_full == 0) first_full = held.size();
    check_table();
    commands++;
    if (commands % 250 == 0) ready_percent = rng.chance(30) ? 100 : rng.pick(30, 95);
  endfunction

  // the table model carries out one slot, for the oldest command with slots left
  function automatic void execute(slot_rec_t rec);
    logic [StatusBits-1:0] status;
    entry_t before_write[];
    entry_t after_write[];
    int unsigned way;
    int unsigned index;
    int unsigned owner;
    maint_op_t op;
    op = rec.op;
    owner = 0;
    while (owner < cmds.size() - 1 && cmds[owner].ops_left == 0) owner++;
    if (!cmds[owner].predicted) predict(owner);
    cmds[owner].ops_left--;
    if (op.rd_en) begin
      way = (op.rd_mem == Way0) ? 0 : 1;
      if (read_owner != cmds[owner].serial) begin
        read_before.delete();
        read_owner = cmds[owner].serial;
      end
      if (read_before.exists(way * 65536 + 32'(op.rd_addr))) begin
        rereads++;
        if (cmds[owner].bad_reread && !bad_way[way][op.rd_addr]) begin
          cmds[owner].bad_reread   = 1'b0;
          bad_way[way][op.rd_addr] = 1'b1;
          rereads_bad++;
        end
      end
      read_before[way*65536+32'(op.rd_addr)] = 1'b1;
      ret[RetHost] = '0;
      ret[RetHost].valid = 1'b1;
      ret[RetHost].mtag = op.mtag;
      ret[RetHost].mem = op.rd_mem;
      ret[RetHost].addr = op.rd_addr;
      ret[RetHost].fmt = FmtNone;
      if (way == 0 && op.rd_addr >= StashBase) begin
        index = 32'(op.rd_addr - StashBase);
        status = '0;
        status[EntryBits-1:0] = table_stash[index];
        for (int i = 0; i < Stash; i++) begin
          status[EntryBits+i] = table_stash[i][EntryBits-1];
          status[EntryBits+Stash+i] = table_stash[i][EntryBits-1] && !bad_stash[i] &&
              host_entry_key(table_stash[i]) == rec.key;
          status[EntryBits+2*Stash+i] = bad_stash[i];
        end
        ret[RetHost].perr = |status[EntryBits+2*Stash+:Stash];
        ret[RetHost].data = RetDataWidth'(status);
      end else begin
        index = 32'(op.rd_addr);
        ret[RetHost].perr = bad_way[way][index];
        ret[RetHost].data = RetDataWidth'(table_way[way][index]);
        if (bad_way[way][index]) begin
          index = rng.rand32() % WordBits;
          ret[RetHost].data[index] = !ret[RetHost].data[index];
        end
      end
      if (ret[RetHost].perr && !cmds[owner].perr_seen) begin
        cmds[owner].perr_seen = 1'b1;
        cmds[owner].perr_mem  = op.rd_mem;
      end
      reads_out--;
    end
    if (op.wr_en) begin
      way = (op.wr_mem == Way0) ? 0 : 1;
      credits[way]++;
      cmds[owner].writes++;
      if (cmds[owner].stop_mid_move && cmds[owner].writes == 1 && cmds[owner].want_writes > 1) begin
        reset_mid_move = 1'b1;
      end
      if (way == 0 && op.wr_addr >= StashBase) begin
        index = 32'(op.wr_addr - StashBase);
        before_write = new[1];
        after_write = new[1];
        before_write[0] = table_stash[index];
        table_stash[index] = rec.data[EntryBits-1:0];
        bad_stash[index] = 1'b0;
        after_write[0] = table_stash[index];
        check_write(owner, before_write, after_write, way, index, 1'b1);
        lookup_chain(owner, {before_write, after_write});
      end else begin
        index = 32'(op.wr_addr);
        before_write = new[2];
        after_write = new[2];
        for (int s = 0; s < 2; s++) before_write[s] = slot_of(table_way[way][index], s);
        table_way[way][index] = rec.data;
        bad_way[way][index]   = 1'b0;
        for (int s = 0; s < 2; s++) after_write[s] = slot_of(table_way[way][index], s);
        check_write(owner, before_write, after_write, way, index, 1'b0);
        lookup_chain(owner, {before_write, after_write});
      end
    end
  endfunction

  // The slot issuer: it takes a write only with a credit of its way, as the real one does, and
  // the tag counts every slot the updater is given.
  function automatic void issue_slots();
    slot_rec_t rec;
    bit write;
    int unsigned way;
    ptr_t limit;
    write = req_valid && req_op.wr_en;
    way = (write && req_op.wr_mem == Way1) ? 1 : 0;
    req_ready = rng.chance(ready_percent) && (!write || credits[way] != 0);
    issued_mtag = {RequesterWidth'(Requester), tag_count};
    if (req_valid === 1'b1) begin
      if (!active) fail("slot request without a command");
      if (req_op.walk || req_op.rd_en == req_op.wr_en || req_op.rd_copy) fail("unexpected op");
      limit = StashBase + ((req_op.rd_en ? req_op.rd_mem : req_op.wr_mem) == Way0 ? Stash : 0);
      if (req_op.rd_en && (req_op.rd_mem < Way0 || req_op.rd_mem > Way1
                           || req_op.rd_addr >= limit)) begin
        fail($sformatf("read of memory %0d address %0d", req_op.rd_mem, req_op.rd_addr));
      end
      if (req_op.wr_en && (req_op.wr_mem < Way0 || req_op.wr_mem > Way1
                           || req_op.wr_src != WsrcFifo || req_op.wr_addr >= limit)) begin
        fail($sformatf("write of memory %0d address %0d", req_op.wr_mem, req_op.wr_addr));
      end
      if (cmds.size() == 0 || req_key !== cmds[$].key) fail("slot key is not the command key");
      if (write && reads_out != 0) fail("write while a read is in flight");
    end
    if (req_valid === 1'b1 && req_ready && cmds.size() != 0) begin
      rec.op = req_op;
      rec.op.mtag = issued_mtag;
      rec.key = req_key;
      rec.data = req_wdata[WordBits-1:0];
      rec.due = cycle + latency;
      inflight.push_back(rec);
      tag_count++;
      cmds[$].slots++;
      cmds[$].ops_left++;
      since_progress = 0;
      if (write) begin
        credits[way]--;
        cmds[$].writes_issued++;
      end else begin
        cmds[$].reads++;
        reads_out++;
      end
    end
  endfunction

  // returns of other requesters beside the real ones, and traffic of the other units
  function automatic void drive_noise();
    for (int i = 0; i < NumRet; i++) begin
      ret[i] = mret_t'({34{rng.rand32()}});
      ret[i].valid = rng.chance(30);
      ret[i].mtag[MtagWidth-1-:RequesterWidth] =
          RequesterWidth'((Requester + rng.pick(1, NumRequesters - 1)) % NumRequesters);
    end
  endfunction

  task automatic reset_unit();
    resets++;
    rst_n = 1'b0;
    host_valid = 1'b0;
    req_ready = 1'b0;
    ret = '0;
    active = 1'b0;
    offered = 1'b0;
    taken = 1'b0;
    cmds.delete();
    repeat (rng.pick(
        1, 3
    )) begin
      @(negedge clk);
      cycle++;
      if (req_valid !== 1'b0 || host_done !== 1'b0) fail("outputs active in reset");
    end
    rst_n = 1'b1;
    clear_table();
    latency = rng.pick(4, 12);
    gap = rng.chance(50) ? 0 : rng.pick(1, 5);
  endtask

  // the command offered now is taken at the next edge when the updater is ready
  function automatic void accept_command();
    if (offered && host_ready === 1'b1) begin
      offered = 1'b0;
      active = 1'b1;
      taken = 1'b1;
      cmds[$].start_cycle = cycle;
    end
  endfunction

  // one cycle, from the falling edge: outputs of this cycle, inputs of the next
  task automatic tick();
    @(negedge clk);
    cycle++;
    since_progress++;
    drive_noise();
    if (taken) begin
      taken = 1'b0;
      host_valid = 1'b0;
      host_cmd = route_cmd_t'({6{rng.rand32()}});
    end

    // completion
    if (host_done === 1'b1) begin
      if (!active) begin
        fail("completion without a command");
      end else begin
        active = 1'b0;
        cmds[$].completed = 1'b1;
        cmds[$].cycles = cycle - cmds[$].start_cycle;
        cmds[$].status = host_status;
        cmds[$].detail = host_detail;
        gap = rng.chance(50) ? 0 : rng.pick(1, 20);
      end
      since_progress = 0;
    end

    // memories, then the check of every command that is done with them
    while (inflight.size() != 0 && inflight[0].due <= cycle && !reset_mid_move) begin
      execute(inflight.pop_front());
    end

    // a reset right after the first write of a path, with the others issued or not
    if (reset_mid_move) begin
      reset_mid_move = 1'b0;
      mid_move_resets++;
      reset_unit();
      return;
    end

    while (cmds.size() != 0 && cmds[0].completed && cmds[0].ops_left == 0) begin
      finish_command(cmds.pop_front());
    end
    issue_slots();

    // a reset now and then in the middle of a command
    if (active && reset_at != 0) begin
      reset_at--;
      if (reset_at == 0) begin
        reset_unit();
        if (rng.chance(50)) begin
          start_command();
          first_cycle_commands++;
          accept_command();
        end
        return;
      end
    end

    if (!offered && !active) begin
      if (gap != 0) gap--;
      else if (commands + cmds.size() < Commands) start_command();
      else if (cmds.size() == 0) finished = 1'b1;
    end
    accept_command();
    if (since_progress > StallCycles) begin
      fail("no progress");
      finished = 1'b1;
    end
  endtask

  initial begin
    int unsigned seed;
    seed = run_seed();
    rng.state = mixed_seed(seed);
    $display("host updater test, seed %0d", seed);
    cycle = 0;
    errors = 0;
    finished = 1'b0;
    commands = 0;
    tag_count = '0;
    active = 1'b0;
    offered = 1'b0;
    taken = 1'b0;
    since_progress = 0;
    most_slots = 0;
    first_full = 0;
    stash_adds = 0;
    replaces = 0;
    resets = 0;
    first_cycle_commands = 0;
    overlaps = 0;
    serials = 0;
    most_cycles = 0;
    stash_deletes = 0;
    full_unchanged = 0;
    mid_move_resets = 0;
    reset_mid_move = 1'b0;
    chain_lookups = 0;
    longest_chain = 0;
    chain_owner = 0;
    read_owner = 0;
    rereads = 0;
    rereads_bad = 0;
    foreach (status_seen[i]) status_seen[i] = 0;
    foreach (moves_seen[i]) moves_seen[i] = 0;
    phase = PhaseFill;
    ready_percent = 100;
    host_valid = 1'b0;
    host_cmd = '0;
    req_ready = 1'b0;
    issued_mtag = '0;
    ret = '0;
    @(negedge clk);
    reset_unit();
    resets = 0;

    // fill past the first table full, churn, pack keys into a few buckets, then parity errors
    while (!finished) begin
      tick();
      if (phase == PhaseFill && status_seen[StatusTableFull] >= 20) begin
        phase = PhaseChurn;
        $display("first table full with %0d keys held", first_full);
      end
      if (phase == PhaseChurn && commands >= Commands * 2 / 3 && !active && !offered
          && cmds.size() == 0) begin
        phase = PhaseCluster;
        reset_unit();
        make_cluster();
      end
      if (phase == PhaseCluster && commands >= Commands * 5 / 6) begin
        $display("clustered keys: %0d held of a pool of %0d", held.size(), cluster.size());
        phase = PhaseParity;
      end
    end

    $display("commands %0d: ok %0d, not found %0d, table full %0d, parity %0d", commands,
             status_seen[StatusOk], status_seen[StatusNotFound], status_seen[StatusTableFull],
             status_seen[StatusParity]);
    $display("adds with moves 1 to 4: %0d %0d %0d %0d, into the stash %0d, replaces %0d",
             moves_seen[1], moves_seen[2], moves_seen[3], moves_seen[4], stash_adds, replaces);
    $display("deletes from the stash %0d, table full with nothing written %0d", stash_deletes,
             full_unchanged);
    $display("chain lookups %0d, longest chain %0d keys", chain_lookups, longest_chain);
    $display("buckets of a path read again %0d, of them turned bad %0d", rereads, rereads_bad);
    $display("most slots %0d, most cycles %0d", most_slots, most_cycles);
    $display("resets %0d, in mid-move %0d, commands in the first cycle after reset %0d", resets,
             mid_move_resets, first_cycle_commands);
    $display("commands started before the last one's slots were done %0d", overlaps);

    // 16,384 host routes in 5,120 buckets a way, scaled to the buckets of this run
    if (longint'(first_full) * FullBuckets < longint'(HostRoutes) * Buckets) begin
      fail($sformatf(
           "first table full with %0d keys, below %0d of %0d", first_full, HostRoutes, FullBuckets
           ));
    end
    if (moves_seen[1] == 0 || moves_seen[2] == 0 || moves_seen[3] == 0 || moves_seen[4] == 0
        || stash_adds == 0 || replaces == 0 || stash_deletes == 0 || full_unchanged == 0
        || rereads == 0 || rereads_bad == 0
        || mid_move_resets == 0 || status_seen[StatusNotFound] == 0
        || status_seen[StatusParity] == 0 || first_cycle_commands == 0 || overlaps == 0) begin
      fail("a case was never met");
    end
    finish_test((errors == 0) ? "" :
        $sformatf("%0d mismatches, the first at %s", errors, first_error));
  end

endmodule
