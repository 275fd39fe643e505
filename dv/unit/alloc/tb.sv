module tb #(
    parameter bit Reduced = 1'b1
);
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam int unsigned TagBits = SizeWidth + PtrWidth;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RandomCommands = 700;
  localparam ptr_t NullLink = '1;

  // block life in the model
  typedef enum int {
    BlockCurrent,
    BlockLive,
    BlockFreeing,
    BlockDeferred,
    BlockGone
  } block_state_e;

  typedef struct {
    int unsigned  mem;
    int unsigned  addr;
    int unsigned  size;
    block_state_e state;
    mtag_t        mtag;
    bit           released;
  } block_t;

  typedef struct {
    int unsigned due;
    mret_t       ret;
  } pending_ret_t;

  typedef struct {
    int unsigned due;
    mtag_t       mtag;
  } pending_retire_t;

  logic                              clk;
  logic                              rst_n;
  logic                              alloc_valid;
  logic                              alloc_ready;
  alloc_req_t                        alloc_req;
  logic                              alloc_rsp_valid;
  alloc_rsp_t                        alloc_rsp;
  logic                              free_valid;
  logic                              free_ready;
  free_req_t                         free_req;
  logic                              cmd_start;
  logic                              cmd_commit;
  mtag_t                             commit_mtag;
  logic                              cmd_abort;
  logic                              busy;
  logic                              ride;
  logic                              req_valid;
  logic                              req_ready;
  maint_op_t                         req_op;
  key_t                              req_key;
  logic       [WdataWidth-1:0]       req_wdata;
  mtag_t                             issued_mtag;
  mret_t      [    NumRet-1:0]       ret;
  retire_t                           mretire;
  logic       [  NumAlloc-1:0][31:0] occupancy;
  logic                              lost_valid;
  logic       [          15:0]       lost_words;

  pnj_alloc #(
      .Reduced(Reduced)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .alloc_valid_i    (alloc_valid),
      .alloc_ready_o    (alloc_ready),
      .alloc_i          (alloc_req),
      .alloc_rsp_valid_o(alloc_rsp_valid),
      .alloc_rsp_o      (alloc_rsp),
      .free_valid_i     (free_valid),
      .free_ready_o     (free_ready),
      .free_i           (free_req),
      .cmd_start_i      (cmd_start),
      .cmd_commit_i     (cmd_commit),
      .commit_mtag_i    (commit_mtag),
      .cmd_abort_i      (cmd_abort),
      .busy_o           (busy),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready),
      .req_op_o         (req_op),
      .req_key_o        (req_key),
      .req_wdata_o      (req_wdata),
      .issued_mtag_i    (issued_mtag),
      .ride_i           (ride),
      .rider_valid_o    (),
      .rider_mem_o      (),
      .rider_addr_o     (),
      .rider_take_i     (2'b00),
      .ret_i            (ret),
      .mretire_i        (mretire),
      .occupancy_o      (occupancy),
      .lost_valid_o     (lost_valid),
      .lost_words_o     (lost_words)
  );

  // memory properties, written out independently of the design
  function automatic int unsigned depth_of(input int unsigned mem);
    return alloc_depth(mem, Reduced);
  endfunction

  function automatic bit banked(input int unsigned mem);
    return mem >= 1 && mem <= 21;
  endfunction

  function automatic int unsigned reserve_of(input int unsigned mem);
    if (mem <= 20) return 0;
    if (mem == 21) return 33;
    return 32;
  endfunction

  function automatic mem_id_t id_of(input int unsigned mem);
    if (mem == 22) return mem_id_t'(24);
    return mem_id_t'(mem + 1);
  endfunction

  function automatic int unsigned source_of(input int unsigned mem);
    if (mem == 0) return 1;
    if (mem <= 10) return mem + 1;
    if (mem <= 20) return mem - 9;
    if (mem == 21) return 12;
    return 13;
  endfunction

  function automatic int unsigned width_of(input int unsigned mem);
    if (mem == 0) return 999;
    if (mem <= 10) return WideWordWidth;
    if (mem <= 20) return 49;
    if (mem == 21) return 30;
    return 28;
  endfunction

  function automatic int mem_of_id(input mem_id_t id);
    for (int unsigned m = 0; m < NumAlloc; m++) begin
      if (id_of(m) == id) return int'(m);
    end
    return -1;
  endfunction

  // behavioural memories: free mark, tag, parity and whether written since reset
  logic            [TagBits:0] ram              [NumAlloc] [];
  bit                          ram_bad          [NumAlloc] [];
  bit                          ram_written      [NumAlloc] [];
  int                          owner            [NumAlloc] [];

  block_t                      blocks           [       $];
  pending_ret_t                returns          [  NumRet] [       $];
  pending_retire_t             retires          [       $];
  int unsigned                 last_due         [  NumRet];

  // running totals and indexes of the block list, so that long runs stay linear
  int unsigned                 held_words       [NumAlloc];
  int unsigned                 used_words       [NumAlloc];
  int                          open_blocks      [       $];
  int                          deferred_blocks  [       $];
  int                          awaiting         [ longint];

  int unsigned                 seed;
  int unsigned                 cycle;
  int unsigned                 watchdog;
  int unsigned                 fill_mem;
  int unsigned                 errors;
  int unsigned                 ready_percent;
  int unsigned                 latency_min;
  int unsigned                 latency_span;
  int unsigned                 mtag_counter;
  int unsigned                 updater_counter;
  int unsigned                 lost_total;
  int unsigned                 spoiled          [NumAlloc];
  int unsigned                 lost_all;
  int unsigned                 lost_events;
  int unsigned                 reads_seen;
  int unsigned                 writes_seen;
  int unsigned                 allocations;
  int unsigned                 failures;
  int unsigned                 releases_checked;
  bit                          in_command;
  int unsigned                 result_freed;
  int unsigned                 result_taken;
  bit                          last_drawn;
  bit                          checking;

  string                       first_error;

  // $error ends a Verilator run at once, so there the test runs on to its summary line
  task automatic fail(input string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors <= 20) $display("error at cycle %0d: %s", cycle, message);
`ifndef VERILATOR
    $error("%s", message);
`endif
  endtask

  // clock, cycle count and watchdog, which the fill run turns off
  `include "pnj_unit_clock.svh"

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (watchdog != 0 && cycle == watchdog) begin
`ifndef VERILATOR
      $error("watchdog");
`endif
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // slot port: the testbench accepts slots in order, applies writes at once and answers
  // reads from the unit of the memory after a latency that keeps each unit in order
  always @(negedge clk) begin
    req_ready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      maint_op_t op;
      int m;
      op = req_op;
      if (op.walk || op.rd_copy || (op.rd_en == op.wr_en))
        fail("slot is not a plain read or write");
      if (op.rd_en) begin
        m = mem_of_id(op.rd_mem);
        if (m < 0) fail($sformatf("read of memory id %0d", op.rd_mem));
        else accept_read(m, int'(op.rd_addr));
      end else begin
        m = mem_of_id(op.wr_mem);
        if (op.wr_src != WsrcFifo) fail("allocator write does not take its data from the fifo");
        if (m < 0) fail($sformatf("write to memory id %0d", op.wr_mem));
        else accept_write(m, int'(op.wr_addr), req_wdata);
      end
      mtag_counter <= mtag_counter + 1;
    end
  end

  assign issued_mtag = {RequesterWidth'(ReqAlloc), (MtagWidth - RequesterWidth)'(mtag_counter)};

  task automatic accept_read(input int m, input int addr);
    pending_ret_t entry;
    int unsigned  src;
    int unsigned  due;
    reads_seen++;
    if (addr < 0 || addr >= int'(depth_of(m))) begin
      fail($sformatf("read past memory %0d: %0d", m, addr));
      return;
    end
    if (!ram_written[m][addr]) begin
      fail($sformatf("read of memory %0d word %0d never written", m, addr));
      $display(
          "debug: release state %0d mem %0d addr %0d size %0d, refill busy %b, bottom %0d top %0d",
          u_dut.u_release.state_q, u_dut.u_release.mem_q, u_dut.u_release.addr_q,
          u_dut.u_release.size_q, u_dut.refill_busy, u_dut.bottom[m], u_dut.top[m]);
    end
    src = source_of(m);
    due = cycle + latency_min + $urandom_range(latency_span);
    if (due <= last_due[src]) due = last_due[src] + 1;
    last_due[src] = due;
    entry.due = due;
    entry.ret = '0;
    entry.ret.valid = 1'b1;
    entry.ret.mtag = issued_mtag;
    entry.ret.mem = id_of(m);
    entry.ret.addr = ptr_t'(addr);
    entry.ret.perr = ram_bad[m][addr];
    entry.ret.data[TagBits-1:0] = ram[m][addr][TagBits-1:0];
    entry.ret.data[width_of(m)] = ram[m][addr][TagBits];
    if (!ram[m][addr][TagBits]) begin
      for (int unsigned b = TagBits; b < width_of(m); b++) entry.ret.data[b] = 1'($urandom);
    end
    returns[src].push_back(entry);
  endtask

  task automatic accept_write(input int m, input int addr, input logic [WdataWidth-1:0] data);
    int unsigned width;
    int o;
    writes_seen++;
    width = width_of(m);
    if (addr < 0 || addr >= int'(depth_of(m))) begin
      fail($sformatf("write past memory %0d: %0d", m, addr));
      return;
    end
    if (!data[width]) fail("allocator write without the free mark");
    for (int unsigned b = TagBits; b < WdataWidth; b++) begin
      if (b != width && data[b]) begin
        fail($sformatf("allocator write sets bit %0d", b));
        break;
      end
    end
    o = owner[m][addr];
    if (checking && o >= 0 && blocks[o].state != BlockGone) begin
      fail($sformatf(
           "allocator writes memory %0d word %0d of a block in use (state %0d)",
           m,
           addr,
           blocks[o].state
           ));
    end
    ram[m][addr] = {1'b1, data[TagBits-1:0]};
    ram_bad[m][addr] = 1'b0;
    ram_written[m][addr] = 1'b1;
  endtask

  // returns, with other requesters' returns between them on the same ports
  always @(negedge clk) begin
    for (int unsigned s = 0; s < NumRet; s++) begin
      ret[s] <= '0;
      if (returns[s].size() != 0 && returns[s][0].due <= cycle) begin
        ret[s] <= returns[s].pop_front().ret;
      end else if ($urandom_range(15) == 0) begin
        mret_t noise;
        noise = '0;
        noise.valid = 1'b1;
        noise.mtag = {1'b0, 7'($urandom)};
        noise.mem = (s >= 2 && s <= 11) ? mem_id_t'(s) : mem_id_t'($urandom_range(NumMem - 1));
        noise.walk = 1'($urandom);
        noise.data = {32{$urandom}};
        ret[s] <= noise;
      end
    end
  end

  // retirement: commits in order after a delay, other slots between them
  always @(negedge clk) begin
    mretire <= '0;
    if (retires.size() != 0 && retires[0].due <= cycle) begin
      mretire.valid <= 1'b1;
      mretire.mtag  <= retires[0].mtag;
      retire_commit(retires.pop_front().mtag);
    end else if ($urandom_range(3) == 0) begin
      mtag_t noise;
      noise = MtagWidth'($urandom);
      foreach (retires[i]) if (retires[i].mtag == noise) noise[MtagWidth-1] = 1'b1;
      foreach (retires[i]) if (retires[i].mtag == noise) noise = {1'b1, (MtagWidth - 1)'(0)};
      mretire.valid <= 1'b1;
      mretire.mtag  <= noise;
    end
  end

  task automatic retire_commit(input mtag_t mtag);
    for (int k = deferred_blocks.size() - 1; k >= 0; k--) begin
      int i;
      i = deferred_blocks[k];
      if (blocks[i].mtag == mtag) begin
        give_back(i);
        deferred_blocks.delete(k);
      end
    end
  endtask

  function automatic longint block_key(input int unsigned m, input int unsigned addr);
    return (longint'(m) << 32) | longint'(addr);
  endfunction

  // a block the model no longer uses, which the allocator must release once
  function automatic void give_back(input int index);
    blocks[index].state = BlockGone;
    used_words[blocks[index].mem] -= blocks[index].size;
    awaiting[block_key(blocks[index].mem, blocks[index].addr)] = index;
  endfunction

  int trace_mem = -1;
  initial void'($value$plusargs("trace=%d", trace_mem));
  always @(posedge clk) begin
    if (rst_n && trace_mem >= 0) begin
      if (u_dut.rel_start && u_dut.rel_start_mem == alloc_id_t'(trace_mem))
        $display(
            "trace %0d: release %0d+%0d bottom %0d top %0d",
            cycle,
            u_dut.rel_start_addr,
            u_dut.rel_start_size,
            u_dut.bottom[trace_mem],
            u_dut.top[trace_mem]
        );
      if (u_dut.u_serve.plan_valid_q && u_dut.u_serve.req_q.mem == alloc_id_t'(trace_mem))
        $display(
            "trace %0d: allocate %0d ok %b at %0d bottom %0d top %0d",
            cycle,
            u_dut.u_serve.req_q.size,
            u_dut.u_serve.plan_ok_q,
            u_dut.u_serve.plan_addr_q,
            u_dut.bottom[trace_mem],
            u_dut.top[trace_mem]
        );
      if (req_valid && req_ready && u_dut.u_issue.issue_mem_q == alloc_id_t'(trace_mem))
        $display(
            "trace %0d: slot %s %0d size %0d value %0d",
            cycle,
            req_op.rd_en ? "read" : "write",
            req_op.rd_en ? req_op.rd_addr : req_op.wr_addr,
            u_dut.u_issue.issue_head.size,
            u_dut.u_issue.issue_head.value
        );
      if (cmd_abort) $display("trace %0d: abort", cycle);
      if (u_dut.relist_release_valid && u_dut.relist_mem == alloc_id_t'(trace_mem))
        $display(
            "trace %0d: undo %0d+%0d", cycle, u_dut.u_relist.record.addr, u_dut.u_relist.record.size
        );
      if (cmd_commit) $display("trace %0d: commit", cycle);
    end
  end

  // every release or undo the allocator makes is of a block the model has given back, once
  task automatic match_release(input int unsigned m, input int unsigned addr,
                               input int unsigned size);
    longint key;
    int found;
    key = block_key(m, addr);
    found = awaiting.exists(key) ? awaiting[key] : -1;
    if (found >= 0 && blocks[found].size != size) found = -1;
    if (found < 0) begin
      fail($sformatf(
           "release of %0d+%0d in memory %0d that the model does not expect", addr, size, m));
    end else begin
      blocks[found].released = 1'b1;
      held_words[m] -= size;
      awaiting.delete(key);
    end
    releases_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && u_dut.rel_start) begin
      match_release(u_dut.rel_start_mem, u_dut.rel_start_addr, u_dut.rel_start_size);
    end
    if (rst_n && u_dut.relist_release_valid) begin
      match_release(u_dut.relist_mem, u_dut.u_relist.record.addr, u_dut.u_relist.record.size);
    end
  end

  // between operations the occupancy counts exactly the words the model has not seen released
  always @(posedge clk) begin
    if (rst_n && checking && u_dut.rel_idle && !u_dut.rel_start && !u_dut.relist_active &&
        !u_dut.relist_release_valid && !u_dut.u_serve.plan_valid_q &&
        !alloc_rsp_valid) begin
      for (int unsigned m = 0; m < NumAlloc; m++) begin
        if (occupancy[m] != words_held(m)) begin
          fail($sformatf("occupancy of memory %0d is %0d, model %0d", m, occupancy[m], words_held(m)
               ));
          checking = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && lost_valid) begin
      lost_total += 32'(lost_words);
      lost_all += 32'(lost_words);
      lost_events++;
    end
  end

  // model of the free space
  // words still held by the allocator: in use, or given back and not yet released
  function automatic int unsigned words_held(input int unsigned m);
    return held_words[m];
  endfunction

  function automatic int unsigned words_in_use(input int unsigned m);
    return used_words[m];
  endfunction

  task automatic check_grant(input int unsigned m, input int unsigned size,
                             input int unsigned addr);
    block_t b;
    if (addr + size > depth_of(m)) begin
      fail($sformatf("block %0d+%0d past memory %0d", addr, size, m));
      return;
    end
    if (banked(m) && size >= 2 && addr[0]) begin
      fail($sformatf("block of %0d words at odd address %0d in memory %0d", size, addr, m));
    end
    for (int unsigned w = addr; w < addr + size; w++) begin
      int o;
      o = owner[m][w];
      if (o >= 0 && blocks[o].state != BlockGone) begin
        fail($sformatf("memory %0d word %0d handed out twice (state %0d)", m, w, blocks[o].state));
      end
      owner[m][w] = blocks.size();
    end
    b.mem = m;
    b.addr = addr;
    b.size = size;
    b.state = BlockCurrent;
    b.mtag = '0;
    b.released = 1'b0;
    open_blocks.push_back(blocks.size());
    blocks.push_back(b);
    held_words[m] += size;
    used_words[m] += size;
  endtask

  // updater side
  task automatic start_command();
    @(negedge clk);
    cmd_start = 1'b1;
    @(negedge clk);
    cmd_start  = 1'b0;
    in_command = 1'b1;
    result_freed = 0;
    result_taken = 0;
  endtask

  task automatic allocate(input int unsigned m, input int unsigned size, output bit ok,
                          output int unsigned addr);
    @(negedge clk);
    alloc_valid = 1'b1;
    alloc_req.mem = alloc_id_t'(m);
    alloc_req.size = size_t'(size);
    // a command whose frees in the result RAM cover what it takes there stands for a route delete
    alloc_req.route_delete = (m == 21) && (result_freed >= result_taken + size);
    do @(posedge clk); while (!alloc_ready);
    @(negedge clk);
    alloc_valid = 1'b0;
    alloc_req   = '0;
    while (!alloc_rsp_valid) @(posedge clk);
    ok   = alloc_rsp.ok;
    addr = int'(alloc_rsp.addr);
    last_drawn = alloc_rsp.drawn;
    if (ok && (m == 21)) result_taken += size;
    allocations++;
    if (ok) begin
      check_grant(m, size, addr);
    end else begin
      failures++;
      // a spoiled tag keeps its block from merging, so only a clean memory is held to this
      if (checking && lost_total == 0 && spoiled[m] == 0 && words_held(
              m
          ) + size + 3 * reserve_of(
              m
          ) + 64 < depth_of(
              m
          ) / 2) begin
        fail($sformatf("memory %0d refuses %0d words with %0d in use", m, size, words_in_use(m)));
      end
    end
  endtask

  task automatic free_block(input int index);
    @(negedge clk);
    free_valid = 1'b1;
    free_req.mem = alloc_id_t'(blocks[index].mem);
    free_req.addr = ptr_t'(blocks[index].addr);
    free_req.size = size_t'(blocks[index].size);
    if (blocks[index].mem == 21) result_freed += blocks[index].size;
    do @(posedge clk); while (!free_ready);
    @(negedge clk);
    free_valid = 1'b0;
    blocks[index].state = BlockFreeing;
    open_blocks.push_back(index);
  endtask

  // build writes clear the free marks; they reach the memory before any later allocator slot
  task automatic build(input int index);
    for (
        int unsigned w = blocks[index].addr; w < blocks[index].addr + blocks[index].size; w++
    ) begin
      ram[blocks[index].mem][w] = {1'b0, TagBits'({$urandom, $urandom})};
      ram_bad[blocks[index].mem][w] = 1'b0;
      ram_written[blocks[index].mem][w] = 1'b1;
    end
  endtask

  task automatic build_all();
    foreach (open_blocks[k]) if (blocks[open_blocks[k]].state == BlockCurrent) build(open_blocks[k]);
  endtask

  task automatic commit(input int unsigned delay);
    mtag_t mtag;
    updater_counter += 1 + $urandom_range(5);
    mtag = {1'b0, 7'(updater_counter)};
    @(negedge clk);
    cmd_commit  = 1'b1;
    commit_mtag = mtag;
    foreach (open_blocks[k]) begin
      int i;
      i = open_blocks[k];
      if (blocks[i].state == BlockCurrent) blocks[i].state = BlockLive;
      if (blocks[i].state == BlockFreeing) begin
        blocks[i].state = BlockDeferred;
        blocks[i].mtag  = mtag;
        deferred_blocks.push_back(i);
      end
    end
    open_blocks.delete();
    retires.push_back('{due: cycle + delay, mtag: mtag});
    @(negedge clk);
    cmd_commit = 1'b0;
    in_command = 1'b0;
  endtask

  task automatic abort();
    @(negedge clk);
    cmd_abort = 1'b1;
    foreach (open_blocks[k]) begin
      int i;
      i = open_blocks[k];
      if (blocks[i].state == BlockCurrent) give_back(i);
      if (blocks[i].state == BlockFreeing) blocks[i].state = BlockLive;
    end
    open_blocks.delete();
    @(negedge clk);
    cmd_abort  = 1'b0;
    in_command = 1'b0;
  endtask

  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (!busy && retires.size() == 0) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic check_occupancy(input string where);
    for (int unsigned m = 0; m < NumAlloc; m++) begin
      if (occupancy[m] != words_in_use(m)) begin
        fail(
            $sformatf(
            "%s: occupancy of memory %0d is %0d, model %0d", where, m, occupancy[m], words_in_use(m)
            ));
        foreach (awaiting[key]) begin
          if (blocks[awaiting[key]].mem == m) begin
            $display("  block %0d+%0d given back but never released", blocks[awaiting[key]].addr,
                     blocks[awaiting[key]].size);
          end
        end
      end
    end
  endtask

  task automatic reset_model();
    blocks.delete();
    retires.delete();
    open_blocks.delete();
    deferred_blocks.delete();
    awaiting.delete();
    for (int unsigned m = 0; m < NumAlloc; m++) begin
      held_words[m] = 0;
      used_words[m] = 0;
      for (int unsigned w = 0; w < depth_of(m); w++) begin
        owner[m][w] = -1;
        ram_written[m][w] = 1'b0;
      end
    end
    for (int unsigned s = 0; s < NumRet; s++) returns[s].delete();
    lost_total = 0;
    for (int unsigned m = 0; m < NumAlloc; m++) spoiled[m] = 0;
  endtask

  task automatic drive_idle();
    alloc_valid = 1'b0;
    alloc_req = '0;
    free_valid = 1'b0;
    free_req = '0;
    cmd_start = 1'b0;
    cmd_commit = 1'b0;
    commit_mtag = '0;
    cmd_abort = 1'b0;
    ride = 1'b0;
  endtask

  // a whole command: optional frees, then allocations, builds and a commit or an abort
  task automatic live_blocks_of(input int unsigned m, ref int list[$]);
    list.delete();
    foreach (blocks[i]) if (blocks[i].mem == m && blocks[i].state == BlockLive) list.push_back(i);
  endtask

  // directed: release held while a popped neighbour is still free-marked
  task automatic case_hold();
    bit ok;
    int unsigned a, b, c, d;
    int first;
    $display("case: release beside a block handed out but not yet written");
    first = blocks.size();
    start_command();
    allocate(11, 4, ok, a);
    allocate(11, 4, ok, b);
    allocate(11, 4, ok, c);
    build_all();
    commit(5);
    wait_idle();
    start_command();
    free_block(first + 1);
    commit(5);
    wait_idle();
    start_command();
    free_block(first);
    commit(400);
    start_command();
    allocate(11, 4, ok, d);
    if (!ok || d != b) fail($sformatf("hold case: expected the listed block %0d, got %0d", b, d));
    // the earlier commit retires now; its release must wait for this command's build writes
    retires[0].due = cycle + 2;
    repeat (150) @(posedge clk);
    build_all();
    commit(5);
    wait_idle();
    check_occupancy("hold case");
  endtask

  // directed: a one-word remainder stays free in place and the next release absorbs it
  task automatic case_fragment();
    bit ok;
    int unsigned addr[16];
    int unsigned got;
    int first;
    $display("case: one-word split remainder");
    first = blocks.size();
    start_command();
    for (int i = 0; i < 15; i++) allocate(0, 4, ok, addr[i]);
    allocate(0, 3, ok, got);
    build_all();
    commit(3);
    wait_idle();
    start_command();
    free_block(first + 1);
    commit(3);
    wait_idle();
    start_command();
    allocate(0, 3, ok, got);
    if (!ok || got != 4) fail($sformatf("fragment case: expected the split at 4, got %0d", got));
    build_all();
    commit(3);
    wait_idle();
    start_command();
    free_block(first + 2);
    commit(3);
    wait_idle();
    start_command();
    allocate(0, 5, ok, got);
    if (!ok || got != 7)
      fail($sformatf("fragment case: expected the merged block at 7, got %0d", got));
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("fragment case");
  endtask

  // directed: a block released between two free neighbours that follow each other deep in one
  // list, so that the second unlink must use the links the first one left
  task automatic case_list_neighbours();
    bit ok;
    int unsigned addr[10];
    int unsigned got;
    int unsigned order[5] = '{8, 6, 4, 2, 0};
    int first;
    $display("case: release between two neighbours that are next to each other on their list");
    first = blocks.size();
    start_command();
    for (int i = 0; i < 10; i++) allocate(15, 4, ok, addr[i]);
    build_all();
    commit(3);
    wait_idle();
    for (int i = 1; i < 10; i++) begin
      if (addr[i] != addr[0] + 4 * i) fail("list case: the blocks are not side by side");
    end

    // one free a command, so that the list reads the blocks at offsets 0, 8, 16, 24 and 32
    foreach (order[k]) begin
      start_command();
      free_block(first + order[k]);
      commit(3);
      wait_idle();
    end
    start_command();
    free_block(first + 5);
    commit(3);
    wait_idle();

    // the list is left with three blocks, none of them inside the merged one
    start_command();
    for (int i = 0; i < 3; i++) begin
      allocate(15, 4, ok, got);
      if (!ok || (got >= addr[4] && got < addr[7]))
        fail($sformatf("list case: 4 words at %0d, inside the merged block", got));
    end
    expect_block("list case, merged block", 15, 12, 1'b1, addr[4]);
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("list case");
  endtask

  // directed: a release ready while a refill read is outstanding waits for it
  task automatic case_refill();
    bit ok;
    int unsigned addr;
    int unsigned got[5];
    int first;
    $display("case: release while a refill is outstanding");
    first = blocks.size();
    start_command();
    for (int i = 0; i < 11; i++) allocate(12, 6, ok, addr);
    build_all();
    commit(3);
    wait_idle();
    start_command();
    for (int i = 1; i < 9; i += 2) free_block(first + i);
    commit(3);
    wait_idle();
    start_command();
    free_block(first + 9);
    commit(1000);
    // fixed timing: the pop leaves three blocks listed, its refill read is away for 60 cycles
    // and the commit that ends the hold comes at once
    latency_min = 60;
    latency_span = 0;
    ready_percent = 100;
    start_command();
    allocate(12, 6, ok, got[0]);
    build_all();
    commit(3);
    retires[0].due = cycle + 1;
    start_command();
    for (int i = 1; i < 5; i++) allocate(12, 6, ok, got[i]);
    build_all();
    commit(3);
    latency_min = 2;
    latency_span = 12;
    ready_percent = 70;
    wait_idle();
    for (int i = 0; i < 5; i++) begin
      for (int j = 0; j < i; j++) if (got[i] == got[j]) fail("refill case: a block handed out twice");
    end
    check_occupancy("refill case");
  endtask

  // directed: an abort returns every block and the same requests then get the same blocks
  task automatic case_abort();
    bit ok;
    int unsigned sizes[6] = '{5, 2, 64, 1, 9, 2};
    int unsigned mems[6] = '{13, 13, 13, 13, 22, 21};
    int unsigned first_try[6];
    int unsigned second_try[6];
    int unsigned occupancy_before[NumAlloc];
    $display("case: abort restores the free space");
    wait_idle();
    for (int unsigned m = 0; m < NumAlloc; m++) occupancy_before[m] = occupancy[m];
    start_command();
    for (int i = 0; i < 6; i++) begin
      allocate(mems[i], sizes[i], ok, first_try[i]);
      if (i == 3) build_all();
    end
    abort();
    wait_idle();
    for (int unsigned m = 0; m < NumAlloc; m++) begin
      if (occupancy[m] != occupancy_before[m]) fail($sformatf("abort case: occupancy of %0d", m));
    end
    start_command();
    for (int i = 0; i < 6; i++) begin
      allocate(mems[i], sizes[i], ok, second_try[i]);
      if (second_try[i] != first_try[i]) begin
        fail($sformatf(
             "abort case: request %0d got %0d, before the abort %0d", i, second_try[i], first_try[i]
             ));
      end
    end
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("abort case");
  endtask

  // directed: a bad link drops the rest of its list into the lost-word count
  task automatic case_link_parity();
    bit ok;
    int unsigned got;
    int first;
    int unsigned lost_before;
    int unsigned lost_events_before;
    $display("case: free-list link with bad parity");
    first = blocks.size();
    start_command();
    for (int i = 0; i < 10; i++) allocate(14, 8, ok, got);
    build_all();
    commit(3);
    wait_idle();
    start_command();
    for (int i = 0; i < 10; i += 2) free_block(first + i);
    commit(3);
    wait_idle();
    // released in order, so the list is 8, 6, 4, 2, 0 from the head; spoil block 6's link
    ram_bad[14][blocks[first+6].addr] = 1'b1;
    lost_before = lost_total;
    lost_events_before = lost_events;
    start_command();
    allocate(14, 8, ok, got);
    if (got != blocks[first+8].addr) fail("link case: head of the list expected");
    repeat (100) @(posedge clk);
    allocate(14, 8, ok, got);
    if (got != blocks[first+6].addr) fail("link case: the block behind the head expected");
    allocate(14, 8, ok, got);
    if (got == blocks[first+4].addr || got == blocks[first+2].addr || got == blocks[first].addr) begin
      fail("link case: a block behind a bad link was handed out");
    end
    build_all();
    commit(3);
    wait_idle();
    if (lost_events != lost_events_before + 1 || lost_total != lost_before + 24) begin
      fail($sformatf(
           "link case: lost %0d words in %0d reports, expected 24 in one",
           lost_total - lost_before,
           lost_events - lost_events_before
           ));
    end
    check_occupancy("link case");
  endtask

  // directed: the member RAM keeps no reserve, so a fill takes every word, and a block that a
  // command frees serves only the commands after its commit has retired
  task automatic case_member_full();
    bit ok;
    int unsigned got;
    int list[$];
    int victim;
    $display("case: member RAM filled to its last word");
    for (int size = 32; size >= 1; size -= 31) begin
      ok = 1'b1;
      while (ok) begin
        start_command();
        for (int i = 0; i < 16 && ok; i++) allocate(22, size, ok, got);
        build_all();
        commit(3);
        wait_idle();
      end
    end
    if (gap_of(22) != 0) fail($sformatf("member case: %0d words left in the gap of a full member RAM", gap_of(22)));
    live_blocks_of(22, list);
    victim = -1;
    foreach (list[i]) if (blocks[list[i]].size == 32) victim = list[i];
    start_command();
    free_block(victim);
    allocate(22, 31, ok, got);
    if (ok) fail("member case: a block was served before the commit that frees its room retired");
    abort();
    wait_idle();
    start_command();
    free_block(victim);
    commit(3);
    wait_idle();
    start_command();
    allocate(22, 31, ok, got);
    if (!ok) fail("member case: the freed block did not serve the next command");
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("member case");
  endtask

  function automatic int unsigned gap_of(input int unsigned m);
    return int'(u_dut.top[m]) - int'(u_dut.bottom[m]);
  endfunction

  // allocations of one size, 16 to a command and then one, until one is refused
  task automatic fill_with(input int unsigned m, input int unsigned size);
    bit ok;
    int unsigned got;
    for (int batch = 16; batch >= 1; batch -= 15) begin
      ok = 1'b1;
      while (ok) begin
        start_command();
        for (int i = 0; i < batch && ok; i++) allocate(m, size, ok, got);
        if (!ok) abort();
        else begin
          build_all();
          commit(3);
        end
        wait_idle();
      end
    end
  endtask

  task automatic expect_block(input string what, input int unsigned m, input int unsigned size,
                              input bit ok_expected, input int addr_expected);
    bit ok;
    int unsigned got;
    allocate(m, size, ok, got);
    if (ok != ok_expected || (ok && addr_expected >= 0 && got != addr_expected))
      fail($sformatf(
           "%s: %0d words in memory %0d %s at %0d, expected %s at %0d",
           what,
           size,
           m,
           ok ? "granted" : "refused",
           got,
           ok_expected ? "granted" : "refused",
           addr_expected
           ));
  endtask

  // directed: the result RAM's reserve follows the largest block handed out and holds a lead
  // word, and a node RAM keeps none
  task automatic case_reserve_mark();
    int list[$];
    int first;
    int unsigned gap;
    $display("case: reserve from the high-water mark");

    // result RAM: 5-word blocks leave the bump pointer odd; the reserve is 6
    fill_with(21, 5);
    gap = gap_of(21);
    if (gap < 6 || gap >= 12 || !u_dut.bottom[21][0])
      fail($sformatf("mark case: result RAM gap %0d, bottom %0d after the fill", gap,
                     u_dut.bottom[21]));
    live_blocks_of(21, list);
    while (list.size() != 0 && blocks[list[0]].size != 5) void'(list.pop_front());
    if (list.size() == 0) begin
      fail("mark case: no 5-word block in the result RAM");
    end else begin
      start_command();
      free_block(list[0]);
      expect_block("mark case, delete at the odd bump pointer", 21, 5, 1'b1, -1);
      build_all();
      commit(3);
      wait_idle();
    end

    // compact S8 keeps no reserve: the fill takes the gap, and a listed block serves a request
    // that raises the mark with nothing else free
    first = blocks.size();
    start_command();
    expect_block("mark case, first block", 18, 20, 1'b1, 0);
    expect_block("mark case, neighbour", 18, 4, 1'b1, 20);
    build_all();
    commit(3);
    wait_idle();
    fill_with(18, 4);
    gap = gap_of(18);
    if (gap >= 4) fail($sformatf("mark case: compact S8 gap %0d after the fill", gap));
    start_command();
    free_block(first);
    free_block(first + 1);
    commit(3);
    wait_idle();
    start_command();
    expect_block("mark case, raise from a list", 18, 24, 1'b1, 0);
    abort();
    wait_idle();
    start_command();
    expect_block("mark case, split within the mark", 18, 20, 1'b1, 0);
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("mark case");
  endtask

  // directed: merges past 64 words go on the large list, whose head splits from its high end,
  // in place while more than 64 words remain
  task automatic case_large();
    int first;
    int split_first;
    $display("case: large list");
    first = blocks.size();
    start_command();
    expect_block("large case, block a", 19, 60, 1'b1, 0);
    expect_block("large case, block b", 19, 60, 1'b1, 60);
    expect_block("large case, block c", 19, 8, 1'b1, 120);
    build_all();
    commit(3);
    wait_idle();
    fill_with(19, 64);
    fill_with(19, 8);

    // a and b merge into one 120-word block on the large list
    if (blocks.size() < first + 2) begin
      fail("large case: the first blocks were not handed out");
      return;
    end
    start_command();
    free_block(first);
    free_block(first + 1);
    commit(3);
    wait_idle();
    if (u_dut.gen_class[19].u_class.count_q[MaxBlock] != 1)
      fail("large case: the merged block is not on the large list");

    // 120 - 10 leaves 110 in place; 110 - 7 starts on the odd bank, so the request moves down
    // a word; 102 - 36 leaves exactly 66
    split_first = blocks.size();
    start_command();
    expect_block("large case, split at the high end", 19, 10, 1'b1, 110);
    expect_block("large case, split with a word above", 19, 7, 1'b1, 102);
    expect_block("large case, split to 66 words", 19, 36, 1'b1, 66);
    build_all();
    commit(3);
    wait_idle();
    if (u_dut.gen_class[19].u_class.large_size_q != 66 ||
        u_dut.gen_class[19].u_class.head_q[MaxBlock] != 0)
      fail($sformatf(
           "large case: large head %0d words at %0d, expected 66 at 0",
           u_dut.gen_class[19].u_class.large_size_q,
           u_dut.gen_class[19].u_class.head_q[MaxBlock]
           ));

    // 66 - 30 leaves 36 words, which leave the large list for their size list
    start_command();
    expect_block("large case, split to a size list", 19, 30, 1'b1, 36);
    build_all();
    commit(3);
    wait_idle();
    if (u_dut.gen_class[19].u_class.count_q[MaxBlock] != 0 ||
        u_dut.gen_class[19].u_class.count_q[35] != 1)
      fail("large case: the 36-word rest is not on its size list");

    // the 7-word block takes the free word above it back when it is released
    start_command();
    free_block(split_first + 1);
    commit(3);
    wait_idle();
    if (u_dut.gen_class[19].u_class.count_q[7] == 0)
      fail("large case: the 7-word block did not merge with the word above it");
    check_occupancy("large case");
  endtask

  function automatic bit large_tag(input int unsigned m, input int unsigned addr,
                                   input int unsigned length);
    return ram[m][addr] == {1'b1, SizeWidth'(0), PtrWidth'(length)};
  endfunction

  task automatic expect_large(input string what, input int unsigned m, input int unsigned blocks,
                              input int unsigned head, input int unsigned length);
    int unsigned blocks_seen;
    int unsigned head_seen;
    int unsigned length_seen;
    case (m)
      4: begin
        blocks_seen = u_dut.gen_class[4].u_class.count_q[MaxBlock];
        head_seen = u_dut.gen_class[4].u_class.head_q[MaxBlock];
        length_seen = u_dut.gen_class[4].u_class.large_size_q;
      end
      3: begin
        blocks_seen = u_dut.gen_class[3].u_class.count_q[MaxBlock];
        head_seen = u_dut.gen_class[3].u_class.head_q[MaxBlock];
        length_seen = u_dut.gen_class[3].u_class.large_size_q;
      end
      default: begin
        fail($sformatf("%s: no view of memory %0d", what, m));
        return;
      end
    endcase
    if (blocks_seen != blocks || (blocks != 0 && (head_seen != head || length_seen != length)))
      fail($sformatf("%s: large list of %0d blocks, head %0d words at %0d, expected %0d, %0d at %0d",
                     what, blocks_seen, length_seen, head_seen, blocks, length, head));
  endtask

  task automatic free_alone(input int index);
    start_command();
    free_block(index);
    commit(3);
    wait_idle();
  endtask

  // blocks of the given sizes laid out from the bottom of a memory by one command, in order; first is
  // the index of the first of them, or -1 when they were not all handed out
  task automatic hand_out_run(input string label, input int mem, input int unsigned sizes[],
                              output int first);
    int unsigned at;
    first = blocks.size();
    start_command();
    at = 0;
    foreach (sizes[k]) begin
      expect_block({label, " case, block"}, mem, sizes[k], 1'b1, at);
      at += sizes[k];
    end
    build_all();
    commit(3);
    wait_idle();
    if (blocks.size() < first + sizes.size()) begin
      fail({label, " case: the blocks were not handed out"});
      first = -1;
    end
  endtask

  // directed: a lower large neighbour grows in place, an upper one merges only as head, and a
  // release at the bump pointer takes the large head back into the gap
  task automatic case_large_neighbours();
    int first;
    int unsigned reads;
    int unsigned writes;
    int unsigned sizes[11] = '{64, 8, 64, 8, 64, 8, 64, 8, 64, 8, 2};
    $display("case: large neighbours of a release");
    hand_out_run("neighbour", 3, sizes, first);
    if (first < 0) return;

    // [0,72) goes on the large list, then [72,136) grows it in place with two writes
    start_command();
    free_block(first);
    free_block(first + 1);
    commit(3);
    wait_idle();
    expect_large("neighbour case, first merge", 3, 1, 0, 72);
    reads = reads_seen;
    writes = writes_seen;
    free_alone(first + 2);
    expect_large("neighbour case, growth in place", 3, 1, 0, 136);
    if (reads_seen - reads != 3 || writes_seen - writes != 2)
      fail($sformatf("neighbour case: growth in place took %0d reads and %0d writes",
                     reads_seen - reads, writes_seen - writes));
    if (!large_tag(3, 0, 136) || !large_tag(3, 135, 136))
      fail("neighbour case: tags of the grown block");

    // [208,280) becomes head; [144,208) below it takes it off the list by its registers
    start_command();
    free_block(first + 5);
    free_block(first + 6);
    commit(3);
    wait_idle();
    expect_large("neighbour case, second large block", 3, 2, 208, 72);
    if (u_dut.gen_class[3].u_class.second_size_q != 136)
      fail("neighbour case: length of the second block");
    free_alone(first + 4);
    expect_large("neighbour case, upper head merged", 3, 2, 144, 136);
    if (!large_tag(3, 144, 136) || !large_tag(3, 279, 136))
      fail("neighbour case: tags of the block merged with the head");

    // [288,360) becomes head, so [144,280) is second and stays when [136,144) is released;
    // [0,136) below it grows in place although it is third
    start_command();
    free_block(first + 8);
    free_block(first + 9);
    commit(3);
    wait_idle();
    expect_large("neighbour case, third large block", 3, 3, 288, 72);
    reads = reads_seen;
    writes = writes_seen;
    free_alone(first + 3);
    expect_large("neighbour case, upper second left", 3, 3, 288, 72);
    if (reads_seen - reads != 4 || writes_seen - writes != 2)
      fail($sformatf("neighbour case: deep growth took %0d reads and %0d writes",
                     reads_seen - reads, writes_seen - writes));
    if (!large_tag(3, 0, 144) || !large_tag(3, 143, 144) || !large_tag(3, 144, 136))
      fail("neighbour case: tags after the deep growth");
    if (u_dut.gen_class[3].u_class.large_words_q != 352)
      fail($sformatf("neighbour case: %0d words on the large list, expected 352",
                     u_dut.gen_class[3].u_class.large_words_q));

    // [280,288) merges the head above it and grows the second below it, which becomes head
    free_alone(first + 7);
    expect_large("neighbour case, both sides large", 3, 2, 144, 216);
    if (!large_tag(3, 144, 216) || !large_tag(3, 359, 216))
      fail("neighbour case: tags of the block grown across both neighbours");
    if (u_dut.gen_class[3].u_class.second_size_q != 144)
      fail("neighbour case: the second block's length was not read back");

    // [360,362) ends at the bump pointer and takes the large head with it into the gap
    free_alone(first + 10);
    expect_large("neighbour case, head into the gap", 3, 1, 0, 144);
    if (u_dut.bottom[3] != 144)
      fail($sformatf("neighbour case: bump pointer %0d, expected 144", u_dut.bottom[3]));
    check_occupancy("neighbour case");
  endtask

  // directed: after a pop of the large head the refill reads the new second block's length; a
  // bad length drops the blocks behind the head into the lost-word count and keeps the head,
  // which still serves a delete
  task automatic case_large_refill_parity();
    int first;
    int list[$];
    int victim;
    int unsigned lost_before;
    int unsigned lost_events_before;
    int unsigned sizes[9] = '{64, 8, 2, 64, 8, 2, 64, 8, 2};
    $display("case: bad length of the large list's second block");
    hand_out_run("second", 4, sizes, first);
    if (first < 0) return;
    fill_with(4, 64);
    fill_with(4, 8);
    for (int k = 0; k < 9; k += 3) begin
      start_command();
      free_block(first + k);
      free_block(first + k + 1);
      commit(3);
      wait_idle();
    end
    expect_large("second case, three blocks", 4, 3, 148, 72);

    // the split pops [148,220); [74,146) is head and [0,72) is read as second
    ram_bad[4][0] = 1'b1;
    lost_before = lost_total;
    lost_events_before = lost_events;
    start_command();
    expect_block("second case, split that pops the head", 4, 60, 1'b1, 160);
    build_all();
    commit(3);
    wait_idle();
    expect_large("second case, head kept", 4, 1, 74, 72);
    if (lost_events != lost_events_before + 1 || lost_total != lost_before + 72)
      fail($sformatf("second case: lost %0d words in %0d reports, expected 72 in one",
                     lost_total - lost_before, lost_events - lost_events_before));

    // a delete of a 64-word array is served from the head that stayed
    live_blocks_of(4, list);
    victim = -1;
    foreach (list[i]) if (blocks[list[i]].size == 64) victim = list[i];
    if (victim < 0) begin
      fail("second case: no 64-word array to delete");
      return;
    end
    start_command();
    free_block(victim);
    expect_block("second case, delete from the kept head", 4, 60, 1'b1, 86);
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("second case");
  endtask

  // directed: the single list keeps three words in registers, so two single words are popped
  // before the refill of the first pop goes out
  task automatic case_single_pops();
    int first;
    int unsigned started;
    int unsigned got;
    bit ok;
    $display("case: two single pops before a refill");
    first = blocks.size();
    start_command();
    for (int k = 0; k < 8; k++) expect_block("single case, word", 5, 1, 1'b1, 511 - k);
    build_all();
    commit(3);
    wait_idle();
    start_command();
    for (int k = 0; k < 4; k++) free_block(first + k);
    commit(3);
    wait_idle();
    // the updater's carrier window holds the refill back, as it does while a route update
    // allocates
    latency_min = 300;
    ride = 1'b1;
    start_command();
    expect_block("single case, first pop", 5, 1, 1'b1, 508);
    started = cycle;
    allocate(5, 1, ok, got);
    if (!ok || got != 509 || cycle - started > 40)
      fail($sformatf("single case: second pop %s at %0d after %0d cycles", ok ? "granted" : "refused",
                     got, cycle - started));
    ride = 1'b0;
    latency_min = 2;
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("single case");
  endtask

  // directed: a release that unlinks a block from the middle of its list gives the block after
  // it the previous link, which a later unlink of that block follows
  task automatic case_middle_unlink();
    int first;
    int unsigned sizes[9] = '{4, 2, 4, 2, 2, 4, 2, 4, 2};
    $display("case: unlink from the middle of a list");
    hand_out_run("middle", 6, sizes, first);
    if (first < 0) return;

    // the four-word list holds D, C, B, A; B merges with the word pair above it from the middle
    start_command();
    free_block(first);
    free_block(first + 2);
    free_block(first + 5);
    free_block(first + 7);
    commit(3);
    wait_idle();
    free_alone(first + 3);
    start_command();
    expect_block("middle case, merged block", 6, 6, 1'b1, 6);
    build_all();
    commit(3);
    wait_idle();

    // A is unlinked from behind C, whose first word takes A's next link
    free_alone(first + 1);
    check_occupancy("middle case");
  endtask

  // directed: in the result RAM an ordinary request that would raise the high-water mark from a
  // list is refused while the gap holds only the old reserve, one within the mark is served from a
  // list with the gap at the reserve, and a delete of the largest array draws on the gap
  task automatic case_raise_then_delete();
    int first;
    int fill_first;
    int array;
    int unsigned gap;
    $display("case: delete after a refused raise");
    empty_memory(21);
    first = blocks.size();
    start_command();
    expect_block("raise case, block a", 21, 20, 1'b1, 0);
    expect_block("raise case, block b", 21, 4, 1'b1, 20);
    build_all();
    commit(3);
    wait_idle();
    fill_first = blocks.size();
    fill_with(21, 2);
    gap = gap_of(21);
    if (gap != 22) fail($sformatf("raise case: result RAM gap %0d after the fill, expected 22", gap));

    // four 2-word blocks apart from each other are freed too, so that the free words would cover
    // the raise and only the reserve refuses it
    start_command();
    free_block(first);
    free_block(first + 1);
    for (int k = 0; k < 4; k++) free_block(fill_first + 1 + 2 * k);
    commit(3);
    wait_idle();
    if (u_dut.gen_class[21].u_class.count_q[23] != 1)
      fail("raise case: the 24-word block is not listed");
    start_command();
    expect_block("raise case, raise from a list", 21, 24, 1'b0, -1);
    abort();
    wait_idle();

    // the array keeps 20 words, split from the listed block with the gap at the reserve
    start_command();
    array = blocks.size();
    expect_block("raise case, array at the mark", 21, 20, 1'b1, 0);
    build_all();
    commit(3);
    wait_idle();
    start_command();
    free_block(array);
    expect_block("raise case, delete of the largest array", 21, 19, 1'b1, -1);
    if (!last_drawn) fail("raise case: the delete out of the gap was not answered as drawn");
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("raise case");
  endtask

  // directed: a node RAM keeps no reserve, so a delete's array finds no room once the fill has
  // taken the gap (the updater then deletes in place), and an ordinary request splits a listed
  // block with nothing else free
  task automatic case_short_holder();
    int first;
    $display("case: full node RAM");
    first = blocks.size();
    start_command();
    expect_block("node case, array a", 16, 12, 1'b1, 0);
    expect_block("node case, block g", 16, 2, 1'b1, 12);
    build_all();
    commit(3);
    wait_idle();
    fill_with(16, 2);
    if (gap_of(16) >= 2)
      fail($sformatf("node case: compact S6 gap %0d after the fill", gap_of(16)));
    start_command();
    free_block(first);
    expect_block("node case, delete with no room", 16, 11, 1'b0, -1);
    abort();
    wait_idle();
    start_command();
    free_block(first);
    commit(3);
    wait_idle();
    start_command();
    expect_block("node case, ordinary request", 16, 2, 1'b1, -1);
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("node case");
  endtask

  // directed: a delete's one-word result array drawn from the top pointer returns to the gap when
  // it is released, as the move back of the updater releases it
  task automatic case_drawn_single();
    int fill_first;
    int word;
    int unsigned gap;
    $display("case: one word drawn from the top pointer");
    empty_memory(21);
    fill_first = blocks.size();
    fill_with(21, 2);
    start_command();
    expect_block("single case, ordinary word", 21, 1, 1'b1, -1);
    build_all();
    commit(3);
    wait_idle();
    gap = gap_of(21);
    start_command();
    free_block(fill_first);
    word = blocks.size();
    expect_block("single case, delete's word", 21, 1, 1'b1, int'(u_dut.top[21]) - 1);
    if (!last_drawn) fail("single case: the delete's word from the top pointer was not drawn");
    build_all();
    commit(3);
    wait_idle();
    if (gap_of(21) != gap - 1) fail($sformatf("single case: gap %0d, expected %0d", gap_of(21), gap - 1));
    start_command();
    free_block(word);
    commit(3);
    wait_idle();
    if (gap_of(21) != gap)
      fail($sformatf("single case: gap %0d once the word is released, expected %0d", gap_of(21), gap));
    check_occupancy("single case");
  endtask

  // a model block cut short: its last words become a block of their own, to be given back
  function automatic int cut_tail(input int index, input int unsigned keep);
    block_t tail;
    tail = blocks[index];
    tail.addr = blocks[index].addr + keep;
    tail.size = blocks[index].size - keep;
    blocks[index].size = keep;
    for (int unsigned w = tail.addr; w < tail.addr + tail.size; w++) owner[tail.mem][w] = blocks.size();
    blocks.push_back(tail);
    return blocks.size() - 1;
  endfunction

  // directed: the last word of a block below the multi-word bump pointer is released alone with
  // one write, free with size 1 and off every list, and the release of the rest absorbs it. At
  // the bump pointer the word goes back to the gap with no slot.
  task automatic case_single_below();
    localparam int unsigned M = 16;
    int lower;
    int upper;
    int tail;
    int unsigned reads;
    int unsigned writes;
    int unsigned singles;
    int unsigned bottom;
    $display("case: one-word release below the multi-word bump pointer");
    empty_memory(M);
    lower = blocks.size();
    upper = lower + 1;
    start_command();
    expect_block("single below case, lower block", M, 4, 1'b1, 0);
    expect_block("single below case, upper block", M, 4, 1'b1, 4);
    build_all();
    commit(3);
    wait_idle();

    tail = cut_tail(lower, 3);
    reads = reads_seen;
    writes = writes_seen;
    singles = u_dut.gen_class[M].u_class.count_q[0];
    free_alone(tail);
    if (reads_seen != reads || writes_seen != writes + 1)
      fail($sformatf("single below case: %0d reads and %0d writes for the word, expected one write",
                     reads_seen - reads, writes_seen - writes));
    if (ram[M][3] != {1'b1, SizeWidth'(1), PtrWidth'(0)})
      fail($sformatf("single below case: word 3 holds %h, not a free word of size 1", ram[M][3]));
    if (u_dut.gen_class[M].u_class.count_q[0] != singles)
      fail("single below case: the word went on the single list");
    check_occupancy("single below case, word released");

    free_alone(lower);
    if (u_dut.gen_class[M].u_class.count_q[3] != 1 || u_dut.gen_class[M].u_class.head_q[3] != 0)
      fail("single below case: the rest of the block did not take the word back");
    start_command();
    expect_block("single below case, merged block", M, 4, 1'b1, 0);
    build_all();
    commit(3);
    wait_idle();

    tail = cut_tail(upper, 3);
    bottom = u_dut.bottom[M];
    reads = reads_seen;
    writes = writes_seen;
    free_alone(tail);
    if (writes_seen != writes || reads_seen != reads || u_dut.bottom[M] != bottom - 1)
      fail($sformatf("single below case: bump pointer %0d after the word at its top, expected %0d",
                     u_dut.bottom[M], bottom - 1));
    empty_memory(M);
    check_occupancy("single below case");
  endtask

  // every live block of a memory freed from the top down, so that each release returns to the gap
  task automatic empty_memory(input int unsigned m);
    int list[$];
    live_blocks_of(m, list);
    list.sort() with (-blocks[item].addr);
    while (list.size() != 0) begin
      start_command();
      for (int k = 0; k < 16 && list.size() != 0; k++) free_block(list.pop_front());
      commit(3);
      wait_idle();
    end
    if (gap_of(m) != depth_of(m))
      fail($sformatf("memory %0d holds %0d words outside the gap once emptied", m,
                     depth_of(m) - gap_of(m)));
  endtask

  // directed: a result array rebuilt at its own size needs a lead word when the bump pointer is
  // odd. With a high-water mark of 5 the reserve is 6, so an ordinary 3-word request is refused
  // at a gap of 8; a reserve of 5 would grant it and leave the delete 6 words against a gap of 5
  task automatic case_equal_rebuild();
    int array;
    int unsigned gap;
    $display("case: result array rebuilt at its own size");
    empty_memory(21);
    start_command();
    array = blocks.size();
    expect_block("rebuild case, array", 21, 5, 1'b1, 0);
    expect_block("rebuild case, pad after a lead word", 21, 2, 1'b1, 6);
    build_all();
    commit(3);
    wait_idle();
    fill_with(21, 4);
    gap = gap_of(21);
    if (gap != 8 || u_dut.bottom[21][0])
      fail($sformatf("rebuild case: result RAM gap %0d, bottom %0d after the fill", gap,
                     u_dut.bottom[21]));
    start_command();
    expect_block("rebuild case, ordinary request", 21, 3, 1'b0, -1);
    abort();
    wait_idle();
    start_command();
    free_block(array);
    expect_block("rebuild case, delete", 21, 5, 1'b1, -1);
    build_all();
    commit(3);
    wait_idle();
    empty_memory(21);
    check_occupancy("rebuild case");
  endtask

  // directed: after a delete has drawn the result RAM's reserve from the gap, an ordinary request
  // within the mark is still served from a list, and the next delete splits the block that the
  // first one freed
  task automatic case_deletes_back_to_back();
    int first;
    int fill_first;
    int unsigned gap;
    int unsigned bottom;
    $display("case: deletes back to back");
    empty_memory(21);
    first = blocks.size();
    start_command();
    expect_block("delete case, array x", 21, 30, 1'b1, 0);
    expect_block("delete case, array w", 21, 30, 1'b1, 30);
    build_all();
    commit(3);
    wait_idle();
    fill_first = blocks.size();
    fill_with(21, 2);
    gap = gap_of(21);
    if (gap != 32) fail($sformatf("delete case: result RAM gap %0d after the fill, expected 32", gap));
    start_command();
    for (int k = 0; k < 16; k++) free_block(fill_first + 2 * k);
    commit(3);
    wait_idle();

    // the first delete shrinks x from 30 to 29 words out of the gap and draws on the reserve
    bottom = u_dut.bottom[21];
    start_command();
    free_block(first);
    expect_block("delete case, first delete", 21, 29, 1'b1, int'(bottom));
    if (!last_drawn) fail("delete case: the first delete was not answered as drawn");
    build_all();
    commit(3);
    wait_idle();

    // x's old block is listed; an ordinary request within the mark takes it
    start_command();
    expect_block("delete case, ordinary request", 21, 30, 1'b1, 0);
    abort();
    wait_idle();
    start_command();
    free_block(first + 1);
    expect_block("delete case, second delete", 21, 29, 1'b1, 0);
    if (last_drawn) fail("delete case: a delete served from a list was answered as drawn");
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("delete case");
  endtask

  // random commands over a few memories so that requests meet
  task automatic random_commands(input int unsigned count);
    int unsigned mems[5] = '{0, 1, 11, 21, 22};
    for (int unsigned n = 0; n < count; n++) begin
      int list[$];
      int unsigned m;
      int unsigned allocs;
      bit ok;
      int unsigned addr;
      m = mems[$urandom_range(4)];
      start_command();
      live_blocks_of(m, list);
      for (int unsigned f = $urandom_range(3); f > 0 && list.size() != 0; f--) begin
        int pick;
        pick = $urandom_range(list.size() - 1);
        free_block(list[pick]);
        list.delete(pick);
      end
      allocs = $urandom_range(3);
      if (words_in_use(m) > depth_of(m) * 3 / 4) allocs = $urandom_range(1);
      // no carrier takes a held refill here, so only the allocations that need one send it
      ride = ($urandom_range(2) == 0);
      for (int unsigned a = 0; a < allocs; a++) begin
        int unsigned size;
        int unsigned other;
        other = ($urandom_range(3) == 0) ? mems[$urandom_range(4)] : m;
        case ($urandom_range(
            3
        ))
          0: size = 1;
          1: size = 2 + $urandom_range(6);
          2: size = 2 + $urandom_range(62);
          default: size = 64;
        endcase
        if (other == 0) size = 1 + $urandom_range(3);
        if (other >= 21) size = 1 + $urandom_range(31);
        allocate(other, size, ok, addr);
        if (!ok) break;
        if ($urandom_range(1) != 0) build(blocks.size() - 1);
      end
      repeat ($urandom_range(20)) @(posedge clk);
      ride = 1'b0;
      if ($urandom_range(9) == 0) begin
        if ($urandom_range(1) != 0) build_all();
        abort();
      end else begin
        build_all();
        commit($urandom_range(3) == 0 ? 150 + $urandom_range(150) : 5 + $urandom_range(60));
      end
      if ($urandom_range(40) == 0) begin
        // a spoiled free word: the allocator must not trust it
        int unsigned w;
        m = mems[$urandom_range(4)];
        w = $urandom_range(depth_of(m) - 1);
        if (owner[m][w] < 0 || blocks[owner[m][w]].state == BlockGone) begin
          if (ram_written[m][w] && ram[m][w][TagBits]) begin
            ram_bad[m][w] = 1'b1;
            spoiled[m]++;
          end
        end
      end
      if (n % 100 == 99) begin
        wait_idle();
        check_occupancy($sformatf("after %0d random commands", n + 1));
      end
    end
  endtask

  // fill: one memory churned to its first refusal. A command grows a block by one word, shrinks
  // one by one word or adds one, in the proportions and with the sizes that the top-level churn
  // of tb/alloc_fill showed in compact S2 (reduced configuration, seeds 1 to 6, up to the first
  // NO_MEMORY). The freed block is released only after the commit retires.
  localparam int unsigned FillSizes = 34;
  localparam int unsigned FillWeight[FillSizes] = '{
      373, 666, 676, 691, 707, 709, 691, 704, 731, 742, 756, 780, 811, 835, 867, 922, 955, 958, 941,
      874, 795, 679, 558, 451, 319, 200, 125, 72, 37, 24, 14, 6, 3, 1};
  localparam int unsigned FillGrew = 13898;
  localparam int unsigned FillShrank = 4168;
  localparam int unsigned FillAddedOne = 337;
  localparam int unsigned FillAddedTwo = 270;

  function automatic int unsigned fill_size();
    int unsigned total;
    int unsigned pick;
    total = 0;
    foreach (FillWeight[i]) total += FillWeight[i];
    pick = $urandom_range(total - 1);
    foreach (FillWeight[i]) begin
      if (pick < FillWeight[i]) return i + 1;
      pick -= FillWeight[i];
    end
    return 1;
  endfunction

  task automatic fill(input int unsigned m);
    int live[int unsigned][$];
    int unsigned commands;
    int unsigned total;
    int unsigned depth;
    bit ok;
    real percent;
    $display("case: fill memory %0d of %0d words", m, depth_of(m));
    depth = depth_of(m);
    total = FillGrew + FillShrank + FillAddedOne + FillAddedTwo;
    commands = 0;
    ok = 1'b1;
    ready_percent = 90;
    while (ok && errors == 0) begin
      int unsigned pick;
      int unsigned take;
      int unsigned from;
      int victim;
      int unsigned addr;
      pick = $urandom_range(total - 1);
      take = 0;
      victim = -1;

      // grow or shrink a live block of a drawn size; add one when none is found
      for (int t = 0; t < 8 && take == 0 && pick < FillGrew + FillShrank; t++) begin
        int unsigned size;
        size = fill_size();
        from = (pick < FillGrew) ? size - 1 : size;
        if (size >= 2 && live.exists(from) && live[from].size() != 0) begin
          int k;
          take = (pick < FillGrew) ? size : size - 1;
          k = $urandom_range(live[from].size() - 1);
          victim = live[from][k];
          live[from].delete(k);
        end
      end
      if (take == 0) take = ($urandom_range(FillAddedOne + FillAddedTwo - 1) < FillAddedOne) ? 1 : 2;

      start_command();
      if (victim >= 0) free_block(victim);
      allocate(m, take, ok, addr);
      if (!ok) begin
        abort();
        if (victim >= 0) live[blocks[victim].size].push_back(victim);
        $display("first refusal: %0d words after %0d commands, %0d free words, %0d freed by the command",
                 take, commands, depth - words_in_use(m), (victim >= 0) ? blocks[victim].size : 0);
        break;
      end
      live[take].push_back(blocks.size() - 1);
      build_all();
      commit(20 + $urandom_range(40));
      commands++;
      if (commands % 20000 == 0)
        $display("%0d commands, %0d of %0d words in use", commands, words_in_use(m), depth);
    end
    wait_idle();
    check_occupancy("fill");
    percent = 100.0 * real'(occupancy[m]) / real'(depth);
    $display("FIGURE alloc_unit_fill_percent %0.1f 85", percent);
    $display("first refusal in memory %0d at %0d of %0d words", m, occupancy[m], depth);
    if (percent < 85.0) fail($sformatf("first refusal at %0.1f%% occupancy of memory %0d", percent, m));
  endtask

  // reset in mid-traffic: the allocator starts over on memories that keep their contents
  task automatic reset_in_traffic();
    bit ok;
    int unsigned addr;
    $display("case: reset in mid-traffic");
    start_command();
    allocate(11, 9, ok, addr);
    allocate(21, 2, ok, addr);
    fork
      begin
        allocate(22, 3, ok, addr);
      end
      begin
        repeat (1 + $urandom_range(3)) @(posedge clk);
      end
    join_any
    #2 rst_n = 1'b0;
    disable fork;
    drive_idle();
    reset_model();
    in_command = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    // a request in the first cycle after reset
    start_command();
    allocate(11, 5, ok, addr);
    if (!ok || addr != 0) fail($sformatf("first block after reset at %0d", addr));
    build_all();
    commit(3);
    wait_idle();
    check_occupancy("after reset");
  endtask

  initial begin
    seed = run_seed();
    void'($urandom(seed));
    $display("seed %0d", seed);
    cycle = 0;
    watchdog = WatchdogCycles;
    errors = 0;
    ready_percent = 70;
    latency_min = 2;
    latency_span = 12;
    mtag_counter = 0;
    updater_counter = 0;
    lost_events = 0;
    lost_all = 0;
    reads_seen = 0;
    writes_seen = 0;
    allocations = 0;
    failures = 0;
    releases_checked = 0;
    in_command = 1'b0;
    checking = 1'b1;
    for (int unsigned s = 0; s < NumRet; s++) last_due[s] = 0;
    for (int unsigned m = 0; m < NumAlloc; m++) begin
      ram[m] = new[depth_of(m)];
      ram_bad[m] = new[depth_of(m)];
      ram_written[m] = new[depth_of(m)];
      owner[m] = new[depth_of(m)];
      for (int unsigned w = 0; w < depth_of(m); w++) begin
        ram[m][w] = TagBits'({$urandom, $urandom});
        ram_bad[m][w] = 1'($urandom);
      end
    end
    reset_model();
    drive_idle();
    ret = '0;
    mretire = '0;
    req_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;

    if ($value$plusargs("fill=%d", fill_mem)) begin
      watchdog = 0;
      fill(fill_mem);
    end else begin
      case_hold();
      case_fragment();
      case_list_neighbours();
      case_refill();
      case_abort();
      case_link_parity();
      case_member_full();
      case_reserve_mark();
      case_large();
      case_large_neighbours();
      case_large_refill_parity();
      case_single_pops();
      case_middle_unlink();
      case_equal_rebuild();
      case_raise_then_delete();
      case_short_holder();
      case_deletes_back_to_back();
      case_drawn_single();
      case_single_below();
      reset_in_traffic();
      latency_span  = 40;
      ready_percent = 40;
      random_commands(RandomCommands / 2);
      reset_in_traffic();
      latency_span  = 8;
      ready_percent = 90;
      random_commands(RandomCommands / 2);
      wait_idle();
      check_occupancy("end");
    end

    $display("%0d allocations (%0d refused), %0d reads, %0d writes, %0d lost words in %0d reports",
             allocations, failures, reads_seen, writes_seen, lost_all, lost_events);
    if (reads_seen == 0 || writes_seen == 0) fail("no slots seen");
    finish_test((errors == 0) ? "" : $sformatf("%s (%0d errors)", first_error, errors));
  end

endmodule
