// the reset drives both the flops and the disable of the assertions
/* verilator lint_off SYNCASYNCNET */
module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam int unsigned Requester = ReqEcmp;
  localparam int unsigned MemberWords = alloc_depth(AllocMember, 1'b1);
  localparam int unsigned NumGroups = 24;
  localparam int unsigned Commands = 1500;
  localparam int unsigned WdataDepth = 4;
  localparam int unsigned MaxOwnSlots = 34;
  localparam int unsigned WatchdogCycles = 20_000;
  localparam int unsigned MemberWordBits = MemberWordWidth + 1;
  localparam int MemberEdges[5] = '{0, 1, 2, 63, 64};

  typedef logic [MemberWordBits-1:0] member_word_t;
  typedef logic [NextHopWidth-1:0] hop_t;

  typedef struct {
    bit   valid;
    int   count;
    int   base;
    hop_t members[MaxMembers];
  } group_model_t;

  // a slot taken from the updater, carried out by the memory model after the pipeline latency
  typedef struct {
    maint_op_t   op;
    logic [28:0] data;
    mtag_t       mtag;
    int unsigned due;
  } slot_rec_t;

  // the command the updater is working on, as the testbench sees it
  typedef struct {
    int          group;
    int          count;
    hop_t        members[MaxMembers];
    bit          started;
    bit          read_issued;
    bit          read_returned;
    bit          read_bad;
    bit          freed;
    bit          alloc_asked;
    bit          alloc_answered;
    bit          alloc_ok;
    int          alloc_base;
    int          writes;
    bit          commit_issued;
    mtag_t       commit_mtag;
    bit          committed;
    bit          aborted;
    int unsigned slots;
    group_model_t old_group;
  } command_t;

  logic                        clk;
  logic                        rst_n;
  logic                        ecmp_valid;
  logic                        ecmp_ready;
  ecmp_cmd_t                   ecmp_cmd;
  logic                        ecmp_done;
  status_e                     ecmp_status;
  logic       [           7:0] ecmp_detail;
  logic                        req_valid;
  logic                        req_ready;
  maint_op_t                   req_op;
  key_t                        req_key;
  logic       [WdataWidth-1:0] req_wdata;
  mtag_t                       issued_mtag;
  mret_t      [    NumRet-1:0] ret;
  logic                        alloc_valid;
  logic                        alloc_ready;
  alloc_req_t                  alloc_req;
  logic                        alloc_rsp_valid;
  alloc_rsp_t                  alloc_rsp;
  logic                        free_valid;
  logic                        free_ready;
  free_req_t                   free_req;
  logic                        cmd_start;
  logic                        cmd_commit;
  mtag_t                       commit_mtag;
  logic                        cmd_abort;
  logic                        alloc_busy;

  pnj_update_ecmp #(
      .Requester(Requester)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ecmp_valid_i     (ecmp_valid),
      .ecmp_ready_o     (ecmp_ready),
      .ecmp_i           (ecmp_cmd),
      .ecmp_done_o      (ecmp_done),
      .ecmp_status_o    (ecmp_status),
      .ecmp_detail_o    (ecmp_detail),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready),
      .req_op_o         (req_op),
      .req_key_o        (req_key),
      .req_wdata_o      (req_wdata),
      .issued_mtag_i    (issued_mtag),
      .ret_i            (ret),
      .alloc_valid_o    (alloc_valid),
      .alloc_ready_i    (alloc_ready),
      .alloc_o          (alloc_req),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_rsp_i      (alloc_rsp),
      .free_valid_o     (free_valid),
      .free_ready_i     (free_ready),
      .free_o           (free_req),
      .cmd_start_o      (cmd_start),
      .cmd_commit_o     (cmd_commit),
      .commit_mtag_o    (commit_mtag),
      .cmd_abort_o      (cmd_abort),
      .alloc_busy_i     (alloc_busy)
  );

  `include "pnj_unit_clock.svh"

  // test state
  int unsigned seed;
  int unsigned cycle;
  int unsigned idle_cycles;
  int unsigned errors;
  string first_error;

  function automatic void fail(input string message);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", cycle, message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // group ids in use, the first and the last of the table among them
  int group_ids[NumGroups];
  group_model_t model[int];

  // memories as the slots leave them
  logic [GroupWordWidth-1:0] group_table[GroupDepth];
  bit group_bad[GroupDepth];
  member_word_t member_ram[MemberWords];

  // allocator model, first fit, with frees held until their commit retires
  bit used[MemberWords];
  int pending_free_addr;
  int pending_free_size;
  bit pending_free;
  bit release_armed;
  mtag_t release_mtag;
  int release_addr;
  int release_size;
  int alloc_due;
  bit alloc_due_ok;
  int alloc_due_base;
  int busy_left;

  // slot issuer model
  slot_rec_t inflight[$];
  int unsigned credits_group;
  int unsigned credits_member;
  logic [MtagWidth-RequesterWidth-1:0] tag_count;
  int unsigned latency;
  int unsigned last_due;
  int unsigned ready_percent;
  int unsigned alloc_fail_percent;
  int unsigned parity_percent;

  // commands
  command_t cmd;
  bit cmd_open;
  bit cmd_offered;
  int unsigned issued_commands;
  int unsigned gap;

  // coverage
  int unsigned seen_status[NumStatus];
  int unsigned seen_counts[65];
  int unsigned rewrites;
  int unsigned empties_of_valid;
  int unsigned noise_returns;
  int unsigned credit_stalls;
  int unsigned busy_waits;
  int unsigned max_slots;

  // member count picks, weighted to the edges
  function automatic int pick_count();
    case ($urandom_range(0, 9))
      0: return 0;
      1: return 1;
      2: return 2;
      3: return 63;
      4, 5: return 64;
      default: return $urandom_range(1, 64);
    endcase
  endfunction

  function automatic int words_of(input int count);
    return (count + 1) / 2;
  endfunction

  function automatic hop_t member_at(input int base, input int index);
    member_word_t word;
    word = member_ram[(base+index)/2];
    return ((base + index) % 2 == 1) ? word[27:14] : word[13:0];
  endfunction

  // every group as the model holds it, read through the memories as a lookup would
  function automatic void check_tables(input string when);
    bit owner[MemberWords];
    foreach (group_ids[i]) begin
      int g;
      group_entry_t word;
      group_model_t m;
      g = group_ids[i];
      m = model[g];
      word = group_entry_t'(group_table[g]);
      if (word.valid !== m.valid) begin
        fail($sformatf("%s: group %0d valid %b, model %b", when, g, word.valid, m.valid));
        continue;
      end
      if (!m.valid) continue;
      if (int'(word.count) != m.count || int'(word.base) != m.base) begin
        fail($sformatf("%s: group %0d count %0d base %0d, model %0d %0d", when, g, word.count,
                       word.base, m.count, m.base));
        continue;
      end
      if (m.base % 2 != 0) fail($sformatf("%s: group %0d base %0d is odd", when, g, m.base));
      for (int w = m.base / 2; w < m.base / 2 + words_of(m.count); w++) begin
        if (owner[w]) fail($sformatf("%s: member word %0d in two groups", when, w));
        owner[w] = 1'b1;
        if (member_ram[w][MemberWordWidth] !== 1'b0) begin
          fail($sformatf("%s: member word %0d keeps its free mark", when, w));
        end
      end
      for (int k = 0; k < m.count; k++) begin
        if (member_at(m.base, k) !== m.members[k]) begin
          fail($sformatf("%s: group %0d member %0d is %0d, model %0d", when, g, k,
                         member_at(m.base, k), m.members[k]));
        end
      end
      if (m.count % 2 == 1 && member_ram[(m.base+m.count)/2][27:14] !== '0) begin
        fail($sformatf("%s: group %0d odd half past the last member is not 0", when, g));
      end
    end
  endfunction

  function automatic int first_fit(input int size);
    for (int start = 0; start + size <= MemberWords; start++) begin
      bit fits;
      fits = 1'b1;
      for (int w = start; w < start + size; w++) begin
        if (used[w]) begin
          fits = 1'b0;
          break;
        end
      end
      if (fits) return start;
    end
    return -1;
  endfunction

  function automatic void mark(input int start, input int size, input bit value);
    for (int w = start; w < start + size; w++) used[w] = value;
  endfunction

  // a new command for a random group, sometimes with its group word damaged
  function automatic void new_command();
    command_t fresh;
    cmd = fresh;
    cmd.group = group_ids[$urandom_range(0, NumGroups - 1)];
    cmd.count = pick_count();
    for (int k = 0; k < MaxMembers; k++) cmd.members[k] = (k < cmd.count) ? hop_t'($urandom) : '0;
    cmd.old_group = model[cmd.group];
    if (urandom_chance(parity_percent)) group_bad[cmd.group] = 1'b1;
    ecmp_cmd = '0;
    ecmp_cmd.group = GroupWidth'(cmd.group);
    ecmp_cmd.count = MemberCountWidth'(cmd.count);
    for (int k = 0; k < cmd.count; k++) ecmp_cmd.members[k] = cmd.members[k];
    cmd_open = 1'b1;
    cmd_offered = 1'b0;
    gap = urandom_chance(50) ? 0 : $urandom_range(1, 30);
  endfunction

  // the slot of the memory model that leaves the pipeline this cycle
  function automatic void execute(input slot_rec_t slot);
    if (slot.op.rd_en) begin
      int g;
      g = int'(slot.op.rd_addr);
      ret[RetNexthop].valid = 1'b1;
      ret[RetNexthop].mtag = slot.mtag;
      ret[RetNexthop].mem = slot.op.rd_mem;
      ret[RetNexthop].addr = slot.op.rd_addr;
      ret[RetNexthop].perr = group_bad[g];
      ret[RetNexthop].data = RetDataWidth'(group_table[g]);
      if (cmd_open && cmd.started) begin
        cmd.read_returned = 1'b1;
        cmd.read_bad = group_bad[g];
      end
    end
    if (slot.op.wr_en && slot.op.wr_mem == MemGroup) begin
      group_table[int'(slot.op.wr_addr)] = slot.data[GroupWordWidth-1:0];
      group_bad[int'(slot.op.wr_addr)] = 1'b0;
      credits_group++;
      // the commit has retired, so the old block goes back
      if (release_armed && slot.mtag == release_mtag) begin
        mark(release_addr, release_size, 1'b0);
        release_armed = 1'b0;
      end
      check_tables("after a commit");
    end
    if (slot.op.wr_en && slot.op.wr_mem == MemMember) begin
      member_ram[int'(slot.op.wr_addr)] = slot.data;
      credits_member++;
    end
  endfunction

  // inputs of the cycle, set at the falling edge
  task automatic drive();
    ret = '0;
    while (inflight.size() != 0 && inflight[0].due <= cycle) execute(inflight.pop_front());
    if (!ret[RetNexthop].valid && urandom_chance(4)) begin
      // returns of other requesters on the same port are not the updater's
      ret[RetNexthop].valid = 1'b1;
      ret[RetNexthop].mtag = {RequesterWidth'(urandom_chance(50) ? ReqAlloc : ReqTrie),
                              8'($urandom)};
      ret[RetNexthop].mem = urandom_chance(50) ? MemMember : MemGroup;
      ret[RetNexthop].perr = 1'($urandom);
      ret[RetNexthop].data = RetDataWidth'({$urandom, $urandom});
      noise_returns++;
    end

    alloc_rsp_valid = 1'b0;
    alloc_rsp = '0;
    if (alloc_due == 0) begin
      alloc_rsp_valid = 1'b1;
      alloc_rsp.ok = alloc_due_ok;
      alloc_rsp.addr = alloc_due_ok ? ptr_t'(alloc_due_base) : '0;
    end
    if (alloc_due >= 0) alloc_due--;
    alloc_ready = (alloc_due < 0) && urandom_chance(70);
    free_ready = urandom_chance(60);
    if (busy_left > 0) busy_left--;
    alloc_busy = (busy_left > 0) || urandom_chance(5);

    issued_mtag = {RequesterWidth'(Requester), tag_count};
    req_ready = urandom_chance(ready_percent);
    if (req_valid && req_op.wr_en && req_op.wr_src == WsrcFifo) begin
      if (req_op.wr_mem == MemGroup && credits_group == 0) req_ready = 1'b0;
      if (req_op.wr_mem == MemMember && credits_member == 0) begin
        req_ready = 1'b0;
        credit_stalls++;
      end
    end

    if (!cmd_open && issued_commands < Commands) new_command();
    if (cmd_open && !cmd_offered && gap > 0) gap--;
    ecmp_valid = cmd_open && !cmd_offered && gap == 0;
  endtask

  // outputs of the cycle, sampled once the inputs have settled
  task automatic observe();
    if (ecmp_valid && ecmp_ready) begin
      cmd_offered = 1'b1;
      issued_commands++;
      idle_cycles = 0;
    end

    if (cmd_start) begin
      if (!cmd_offered || cmd.started) fail("cmd_start outside a command or twice");
      if (alloc_busy) fail("cmd_start while the allocator is busy");
      cmd.started = 1'b1;
    end
    if (!cmd.started && cmd_offered && alloc_busy) busy_waits++;

    if (req_valid && req_ready) begin
      slot_rec_t slot;
      cmd.slots++;
      if (!cmd.started) fail("slot before cmd_start");
      if (req_op.walk) fail("walk slot");
      if (req_op.rd_en == req_op.wr_en) fail("slot with no access or with two");
      if (req_op.rd_en) begin
        if (req_op.rd_mem != MemGroup || int'(req_op.rd_addr) != cmd.group || req_op.rd_copy) begin
          fail($sformatf("read of memory %0d address %0d", req_op.rd_mem, req_op.rd_addr));
        end
        if (cmd.read_issued) fail("second read");
        cmd.read_issued = 1'b1;
      end
      if (req_op.wr_en) begin
        if (req_op.wr_src != WsrcFifo) fail("write not from the write-data fifo");
        if (!cmd.read_returned || cmd.read_bad) fail("write before the group read returned good");
        if (!cmd.alloc_ok && cmd.count != 0) fail("write without a block");
        if (cmd.commit_issued) fail("write after the commit");
        if (req_op.wr_mem == MemMember) begin
          int k;
          logic [28:0] expect_word;
          k = int'(req_op.wr_addr) - cmd.alloc_base;
          if (k < 0 || k >= words_of(cmd.count)) begin
            fail($sformatf("member write to word %0d outside the block at %0d", req_op.wr_addr,
                           cmd.alloc_base));
          end else begin
            expect_word = {1'b0, (2 * k + 1 < cmd.count) ? cmd.members[2*k+1] : hop_t'(0),
                           cmd.members[2*k]};
            if (req_wdata[28:0] !== expect_word) begin
              fail($sformatf("member word %0d is %h, expected %h", k, req_wdata[28:0],
                             expect_word));
            end
          end
          cmd.writes++;
          credits_member--;
        end else if (req_op.wr_mem == MemGroup) begin
          group_entry_t expect_group;
          expect_group = '0;
          if (cmd.count != 0) begin
            expect_group = '{valid: 1'b1, count: 7'(cmd.count), base: 15'(2 * cmd.alloc_base)};
          end
          if (int'(req_op.wr_addr) != cmd.group) fail("group write to another group");
          if (cmd.writes != words_of(cmd.count)) begin
            fail($sformatf("commit after %0d of %0d member writes", cmd.writes,
                           words_of(cmd.count)));
          end
          if (req_wdata[GroupWordWidth-1:0] !== expect_group) begin
            fail($sformatf("group word %h, expected %h", req_wdata[GroupWordWidth-1:0],
                           expect_group));
          end
          cmd.commit_issued = 1'b1;
          cmd.commit_mtag = issued_mtag;
          credits_group--;
        end else begin
          fail($sformatf("write to memory %0d", req_op.wr_mem));
        end
      end
      slot.op = req_op;
      slot.data = req_wdata[28:0];
      slot.mtag = issued_mtag;
      last_due = (cycle + latency > last_due) ? cycle + latency : last_due + 1;
      slot.due = last_due;
      inflight.push_back(slot);
      tag_count++;
    end

    if (free_valid && free_ready) begin
      int old_words;
      old_words = words_of(cmd.old_group.count);
      if (!cmd.read_returned || cmd.read_bad) fail("free before the group read returned good");
      if (cmd.alloc_asked) fail("free after the allocation");
      if (cmd.freed) fail("second free");
      if (!cmd.old_group.valid) fail("free of a group that was empty");
      if (free_req.mem != alloc_id_t'(AllocMember) || int'(free_req.addr) != cmd.old_group.base / 2
          || int'(free_req.size) != old_words) begin
        fail($sformatf("free of %0d words at %0d in memory %0d, expected %0d at %0d",
                       free_req.size, free_req.addr, free_req.mem, old_words,
                       cmd.old_group.base / 2));
      end
      cmd.freed = 1'b1;
      pending_free = 1'b1;
      pending_free_addr = int'(free_req.addr);
      pending_free_size = int'(free_req.size);
    end

    if (alloc_valid && alloc_ready) begin
      int base;
      if (!cmd.read_returned || cmd.read_bad) begin
        fail("allocation before the group read returned good");
      end
      if (cmd.alloc_asked) fail("second allocation");
      if (cmd.old_group.valid && !cmd.freed) fail("allocation before the old block was freed");
      if (alloc_req.mem != alloc_id_t'(AllocMember) || int'(alloc_req.size) != words_of(cmd.count)
          || cmd.count == 0) begin
        fail($sformatf("allocation of %0d words in memory %0d for %0d members", alloc_req.size,
                       alloc_req.mem, cmd.count));
      end
      cmd.alloc_asked = 1'b1;
      base = urandom_chance(alloc_fail_percent) ? -1 : first_fit(int'(alloc_req.size));
      alloc_due_ok = (base >= 0);
      alloc_due_base = base;
      if (base >= 0) mark(base, int'(alloc_req.size), 1'b1);
      alloc_due = $urandom_range(1, 5);
      cmd.alloc_ok = alloc_due_ok;
      cmd.alloc_base = base;
    end
    if (alloc_rsp_valid) cmd.alloc_answered = 1'b1;

    if (cmd_commit) begin
      if (!cmd.commit_issued || cmd.committed) fail("commit without a group write");
      if (commit_mtag !== cmd.commit_mtag) begin
        fail($sformatf("commit tag %h, group write tag %h", commit_mtag, cmd.commit_mtag));
      end
      cmd.committed = 1'b1;
      if (pending_free) begin
        release_armed = 1'b1;
        release_mtag = commit_mtag;
        release_addr = pending_free_addr;
        release_size = pending_free_size;
        pending_free = 1'b0;
      end
      busy_left = $urandom_range(0, 20);
    end
    if (cmd_abort) begin
      if (cmd.commit_issued || cmd.aborted) fail("abort after a commit or twice");
      if (cmd.alloc_asked && !cmd.alloc_answered) fail("abort while the allocator is answering");
      cmd.aborted = 1'b1;
      if (cmd.alloc_ok) mark(cmd.alloc_base, words_of(cmd.count), 1'b0);
      pending_free = 1'b0;
      busy_left = $urandom_range(0, 20);
    end

    if (ecmp_done) begin
      status_e want;
      logic [7:0] want_detail;
      want = StatusOk;
      want_detail = '0;
      if (cmd.read_bad) begin
        want = StatusParity;
        want_detail = 8'(MemGroup);
      end else if (cmd.count != 0 && !cmd.alloc_ok) begin
        want = StatusNoMemory;
        want_detail = 8'(MemMember);
      end
      if (!cmd_offered) fail("done without a command");
      if (ecmp_status != want || ecmp_detail != want_detail) begin
        fail($sformatf("group %0d count %0d: status %0d detail %0d, expected %0d %0d", cmd.group,
                       cmd.count, ecmp_status, ecmp_detail, want, want_detail));
      end
      if (want == StatusOk) begin
        if (!cmd.committed || cmd.aborted) fail("ok without a commit");
        if (cmd.slots != 2 + words_of(cmd.count)) begin
          fail($sformatf("%0d slots for %0d members", cmd.slots, cmd.count));
        end
        if (cmd.old_group.valid) rewrites++;
        if (cmd.old_group.valid && cmd.count == 0) empties_of_valid++;
        model[cmd.group].valid = (cmd.count != 0);
        model[cmd.group].count = cmd.count;
        model[cmd.group].base = (cmd.count != 0) ? 2 * cmd.alloc_base : 0;
        model[cmd.group].members = cmd.members;
        seen_counts[cmd.count]++;
      end else begin
        if (cmd.committed || !cmd.aborted) fail("failure without an abort, or with a commit");
        if (cmd.writes != 0 || cmd.commit_issued) fail("failed command wrote");
        if (cmd.slots != 1) fail($sformatf("failed command used %0d slots", cmd.slots));
        group_bad[cmd.group] = 1'b0;
      end
      if (cmd.slots > max_slots) max_slots = cmd.slots;
      if (cmd.slots > MaxOwnSlots) fail($sformatf("%0d slots", cmd.slots));
      seen_status[int'(want)]++;
      cmd_open = 1'b0;
      cmd_offered = 1'b0;
      cmd.started = 1'b0;
      idle_cycles = 0;
    end
  endtask

  initial begin
    seed = run_seed();
    void'($urandom(seed));
    cycle = 0;
    idle_cycles = 0;
    errors = 0;
    cmd_open = 1'b0;
    cmd_offered = 1'b0;
    issued_commands = 0;
    gap = 0;
    tag_count = '0;
    credits_group = WdataDepth;
    credits_member = WdataDepth;
    last_due = 0;
    latency = 30;
    ready_percent = 80;
    alloc_fail_percent = 3;
    parity_percent = 5;
    pending_free = 1'b0;
    release_armed = 1'b0;
    alloc_due = -1;
    busy_left = 0;
    rewrites = 0;
    empties_of_valid = 0;
    noise_returns = 0;
    credit_stalls = 0;
    busy_waits = 0;
    max_slots = 0;
    foreach (group_table[g]) begin
      group_table[g] = '0;
      group_bad[g] = 1'b0;
    end
    foreach (member_ram[w]) begin
      member_ram[w] = {1'b1, 28'($urandom)};
      used[w] = 1'b0;
    end
    group_ids[0] = 0;
    group_ids[1] = GroupDepth - 1;
    for (int i = 2; i < NumGroups; i++) group_ids[i] = 2 + 41 * i;
    foreach (group_ids[i]) begin
      group_model_t empty;
      empty.valid = 1'b0;
      empty.count = 0;
      empty.base = 0;
      foreach (empty.members[k]) empty.members[k] = '0;
      model[group_ids[i]] = empty;
    end

    rst_n = 1'b0;
    ecmp_valid = 1'b0;
    ecmp_cmd = '0;
    req_ready = 1'b0;
    issued_mtag = '0;
    ret = '0;
    alloc_ready = 1'b0;
    alloc_rsp_valid = 1'b0;
    alloc_rsp = '0;
    free_ready = 1'b0;
    alloc_busy = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    forever begin
      @(negedge clk);
      drive();
      #1;
      observe();
      @(posedge clk);
      cycle++;
      idle_cycles++;
      if (idle_cycles > WatchdogCycles) begin
        fail($sformatf("watchdog: %0d cycles without a command taken or done", idle_cycles));
        break;
      end
      if (issued_commands == Commands && !cmd_open && inflight.size() == 0) break;

      // traffic knobs, changed now and then
      if ($urandom_range(0, 499) == 0) begin
        latency = $urandom_range(4, 45);
        ready_percent = urandom_chance(30) ? 100 : $urandom_range(10, 95);
        alloc_fail_percent = urandom_chance(70) ? 3 : $urandom_range(0, 30);
        parity_percent = urandom_chance(70) ? 5 : $urandom_range(0, 30);
      end
    end

    check_tables("at the end");
    $display("seed %0d: %0d commands in %0d cycles, most slots %0d", seed, issued_commands, cycle,
             max_slots);
    $display("  ok %0d, no memory %0d, parity %0d, rewrites %0d, emptied %0d",
             seen_status[int'(StatusOk)], seen_status[int'(StatusNoMemory)],
             seen_status[int'(StatusParity)], rewrites,
             empties_of_valid);
    $display("  noise returns %0d, credit stalls %0d, busy waits %0d", noise_returns, credit_stalls,
             busy_waits);
    foreach (MemberEdges[i]) begin
      if (seen_counts[MemberEdges[i]] == 0) begin
        fail($sformatf("no group of %0d members written", MemberEdges[i]));
      end
    end
    if (seen_status[int'(StatusNoMemory)] == 0 || seen_status[int'(StatusParity)] == 0 ||
        rewrites == 0 || empties_of_valid == 0 || credit_stalls == 0 || busy_waits == 0) begin
      fail("a case was not covered");
    end
    finish_test((errors == 0) ? "" : $sformatf("%0d errors, the first at %s", errors, first_error));
  end

endmodule
