module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam int unsigned WatchdogCycles = 3000000;
  localparam int unsigned CmdTimeout = 20000;
  localparam int unsigned SlotLimit = 128;
  localparam int unsigned RootWords = 64;
  localparam int unsigned WideWords = 512;
  localparam int unsigned CompactWords = 2048;
  localparam int unsigned ResultWords = 4096;
  localparam int unsigned NumStage = 10;
  localparam int unsigned PortResult = 12;

  // dut ports
  logic                  clk;
  logic                  rst_n;
  logic                  route_valid;
  logic                  route_ready;
  route_cmd_t            route;
  logic                  route_done;
  status_e               route_status;
  logic [           7:0] route_detail;
  logic                  req_valid;
  logic                  req_ready;
  maint_op_t             req_op;
  key_t                  req_key;
  logic [WdataWidth-1:0] req_wdata;
  mtag_t                 issued_mtag;
  mret_t [   NumRet-1:0] ret;
  retire_t               mretire;
  logic                  alloc_valid;
  logic                  alloc_ready;
  alloc_req_t            alloc_req;
  logic                  alloc_rsp_valid;
  alloc_rsp_t            alloc_rsp;
  logic                  free_valid;
  logic                  free_ready;
  free_req_t             free_req;
  logic                  cmd_start;
  logic                  cmd_commit;
  mtag_t                 commit_mtag;
  logic                  cmd_abort;
  logic                  alloc_busy;
  logic                  cleanup_busy;
  logic                  update_parity;

  pnj_update_trie #(
      .Reduced(1'b1)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .route_valid_i    (route_valid),
      .route_ready_o    (route_ready),
      .route_i          (route),
      .route_done_o     (route_done),
      .route_status_o   (route_status),
      .route_detail_o   (route_detail),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready),
      .req_op_o         (req_op),
      .req_key_o        (req_key),
      .req_wdata_o      (req_wdata),
      .issued_mtag_i    (issued_mtag),
      .mretire_i        (mretire),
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
      .ride_o           (),
      .alloc_busy_i     (alloc_busy),
      .cleanup_allow_i  (!route_valid),
      .cleanup_busy_o   (cleanup_busy),
      .update_parity_o  (update_parity)
  );

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(WatchdogCycles)) u_watchdog ();

  initial rst_n = 1'b0;

  int unsigned errors = 0;
  bit verbose = 0;
  longint unsigned cycle = 0;

  localparam int unsigned ErrorLimit = 30;

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
    if (errors >= ErrorLimit) begin
      $display("TEST FAILED: %0d errors, stopped", errors);
      $finish;
    end
  endfunction

  random_stream rng = new();

  // ---------------------------------------------------------------------------------------------
  // geometry, written from the interface contract
  function automatic int unsigned offset_of(int unsigned depth);
    return (depth == 0) ? 0 : 8 + 6 * (depth - 1);
  endfunction

  function automatic int unsigned stage_of(int unsigned depth);
    return (depth > NumStage) ? depth - NumStage : depth;
  endfunction

  function automatic int unsigned last_depth(family_e family);
    return (family == FamIpv4) ? 5 : 20;
  endfunction

  function automatic int unsigned depth_of_len(int unsigned len);
    if (len < 8) return 0;
    return (len - 8) / 6 + 1;
  endfunction

  // bits counted from the msb of the address, whatever the family
  function automatic int unsigned field(logic [127:0] bits, int unsigned first, int unsigned width);
    logic [127:0] shifted;
    if (width == 0) return 0;
    shifted = bits << first;
    return int'(shifted[127-:32] >> (32 - width));
  endfunction

  function automatic logic [127:0] top_bits(logic [127:0] bits, int unsigned len);
    return (len == 0) ? '0 : bits & ~({128{1'b1}} >> len);
  endfunction

  function automatic int unsigned popcount(logic [255:0] bits);
    int unsigned count = 0;
    for (int i = 0; i < 256; i++) count += bits[i];
    return count;
  endfunction

  function automatic logic [255:0] below(int unsigned position);
    logic [255:0] mask = '0;
    for (int unsigned i = 0; i < position; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // memories of the pipeline, each word with a parity-error flag
  logic [   VrfWordWidth-1:0] vrf_mem    [       VrfDepth];
  bit                         vrf_bad    [       VrfDepth];
  logic [  RootWordWidth-1:0] root_mem   [      RootWords];
  bit                         root_bad   [      RootWords];
  logic [  WideWordWidth-1:0] wide_m     [NumStage][WideWords];
  bit                         wide_bad   [NumStage][WideWords];
  logic [CompactWordWidth-1:0] compact_m [NumStage][CompactWords];
  bit                         compact_bad[NumStage][CompactWords];
  logic [ResultWordWidth-1:0] result_mem [    ResultWords];
  bit                         result_bad [    ResultWords];

  function automatic bit is_wide_mem(mem_id_t mem);
    return (mem >= MemWideBase) && (mem < MemCompactBase);
  endfunction

  function automatic bit is_compact_mem(mem_id_t mem);
    return (mem >= MemCompactBase) && (mem < MemResult);
  endfunction

  function automatic int unsigned mem_depth(mem_id_t mem);
    if (mem == MemVrf) return VrfDepth;
    if (mem == MemRoot) return RootWords;
    if (is_wide_mem(mem)) return WideWords;
    if (is_compact_mem(mem)) return CompactWords;
    if (mem == MemResult) return ResultWords;
    return 0;
  endfunction

  function automatic void mem_read(input mem_id_t mem, input int unsigned addr,
                                   output logic [1023:0] data, output bit bad);
    data = '0;
    bad = 0;
    if (addr >= mem_depth(mem)) begin
      fail($sformatf("access past the end of memory %0d at %0d", mem, addr));
      return;
    end
    if (mem == MemVrf) begin
      data = 1024'(vrf_mem[addr]);
      bad = vrf_bad[addr];
    end else if (mem == MemRoot) begin
      data = 1024'(root_mem[addr]);
      bad = root_bad[addr];
    end else if (is_wide_mem(mem)) begin
      data = 1024'(wide_m[mem-MemWideBase][addr]);
      bad = wide_bad[mem-MemWideBase][addr];
    end else if (is_compact_mem(mem)) begin
      data = 1024'(compact_m[mem-MemCompactBase][addr]);
      bad = compact_bad[mem-MemCompactBase][addr];
    end else begin
      data = 1024'(result_mem[addr]);
      bad = result_bad[addr];
    end
  endfunction

  function automatic void mem_write(mem_id_t mem, int unsigned addr, logic [1023:0] data, bit bad);
    if (addr >= mem_depth(mem)) begin
      fail($sformatf("write past the end of memory %0d at %0d", mem, addr));
      return;
    end
    if (mem == MemVrf) begin
      vrf_mem[addr] = data[VrfWordWidth-1:0];
      vrf_bad[addr] = bad;
    end else if (mem == MemRoot) begin
      root_mem[addr] = data[RootWordWidth-1:0];
      root_bad[addr] = bad;
    end else if (is_wide_mem(mem)) begin
      wide_m[mem-MemWideBase][addr] = data[WideWordWidth-1:0];
      wide_bad[mem-MemWideBase][addr] = bad;
    end else if (is_compact_mem(mem)) begin
      compact_m[mem-MemCompactBase][addr] = data[CompactWordWidth-1:0];
      compact_bad[mem-MemCompactBase][addr] = bad;
    end else begin
      result_mem[addr] = data[ResultWordWidth-1:0];
      result_bad[addr] = bad;
    end
  endfunction

  // a compact word held in a wide slot, and the compact word of a node in either slot
  function automatic bit is_form(int unsigned depth, bit compact, int unsigned addr);
    return !compact && wide_m[stage_of(depth)-1][addr][WideWordWidth-1];
  endfunction

  function automatic logic [CompactWordWidth-1:0] word_at(int unsigned depth, bit compact,
                                                         int unsigned addr);
    return compact ? compact_m[stage_of(depth)-1][addr] :
        wide_m[stage_of(depth)-1][addr][CompactWordWidth-1:0];
  endfunction

  function automatic int unsigned unit_of(mem_id_t mem);
    if (mem == MemVrf) return 0;
    if (mem == MemRoot) return 1;
    if (is_wide_mem(mem)) return 2 + 32'(mem - MemWideBase);
    if (is_compact_mem(mem)) return 2 + 32'(mem - MemCompactBase);
    return PortResult;
  endfunction

  function automatic result_t result_at(int unsigned index);
    logic [ResultWordWidth-1:0] word = result_mem[index>>1];
    return index[0] ? word[2*ResultWidth-1:ResultWidth] : word[ResultWidth-1:0];
  endfunction

  function automatic void clear_memories();
    for (int unsigned i = 0; i < VrfDepth; i++) begin
      vrf_mem[i] = '0;
      vrf_bad[i] = 0;
    end
    for (int unsigned i = 0; i < RootWords; i++) begin
      root_mem[i] = {rng.rand128(), rng.rand128(), rng.rand128(), rng.rand128(), rng.rand128(), rng.rand128(), rng.rand128(),
                     rng.rand128()}[RootWordWidth-1:0];
      root_bad[i] = 0;
    end
    for (int unsigned s = 0; s < NumStage; s++) begin
      for (int unsigned i = 0; i < WideWords; i++) begin
        wide_m[s][i] = {rng.rand128(), rng.rand128()}[WideWordWidth-1:0];
        wide_bad[s][i] = 0;
      end
      for (int unsigned i = 0; i < CompactWords; i++) begin
        compact_m[s][i] = rng.rand128()[CompactWordWidth-1:0];
        compact_bad[s][i] = 0;
      end
    end
    for (int unsigned i = 0; i < ResultWords; i++) begin
      result_mem[i] = rng.rand128()[ResultWordWidth-1:0];
      result_bad[i] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // pipeline stand-in: slots take effect in issue order, returns come back after fixed latencies
  typedef struct {
    longint unsigned due;
    mret_t           ret;
  } pending_ret_t;

  pending_ret_t       ret_queue     [NumRet][$];
  logic [1023:0]      copy_last     [NumRet];
  bit                 copy_last_bad [NumRet];
  logic [1023:0]      copy_prev     [NumRet];
  bit                 copy_prev_bad [NumRet];
  mem_id_t            copy_last_mem [NumRet];
  mem_id_t            copy_prev_mem [NumRet];
  int                 copy_read_unit;
  logic [6:0]         mtag_count;
  int unsigned        reads_in_flight;

  assign issued_mtag = {1'b0, mtag_count};

  // latencies are fixed for a run and drawn from its seed, so that returns of different
  // memories meet in some runs
  int unsigned latency[NumRet];
  int unsigned pass2_latency;

  function automatic void draw_latencies();
    latency[0] = rng.pick(3, 5);
    latency[1] = latency[0] + rng.pick(2, 4);
    for (int unsigned p = 2; p < PortResult; p++) latency[p] = latency[p-1] + 2;
    latency[PortResult] = rng.pick(14, 40);
    pass2_latency = latency[PortResult-1] + rng.pick(2, 6);
  endfunction

  function automatic int unsigned latency_of(int unsigned port, bit pass2);
    return pass2 ? pass2_latency + latency[port] - latency[1] : latency[port];
  endfunction

  // a slot enters the pipeline some cycles after the updater hands it over, as lookups go first;
  // its effects are applied at hand-over, which keeps their order
  longint unsigned slot_admit;
  longint unsigned last_admit;
  longint unsigned commit_admit;

  function automatic void admit_slot();
    slot_admit = cycle + (rng.chance(50) ? 0 : rng.pick(1, 16));
    if (slot_admit <= last_admit) slot_admit = last_admit + 1;
    last_admit = slot_admit;
  endfunction

  function automatic void push_return(int unsigned port, mtag_t mtag, mem_id_t mem,
                                      int unsigned addr, bit walk, bit pass2, node_fmt_e fmt,
                                      bit bad, logic [1023:0] data);
    pending_ret_t entry;
    entry.due = slot_admit + latency_of(port, pass2);
    entry.ret = '0;
    entry.ret.valid = 1'b1;
    entry.ret.mtag = mtag;
    entry.ret.mem = mem;
    entry.ret.addr = ptr_t'(addr);
    entry.ret.walk = walk;
    entry.ret.pass2 = pass2;
    entry.ret.fmt = fmt;
    entry.ret.perr = bad;
    entry.ret.data = data;
    ret_queue[port].push_back(entry);
    if (!walk) reads_in_flight++;
  endfunction

  // child address of a root or wide node, as a lookup computes it
  function automatic void child_of_wide(input logic [255:0] child_map, input logic [255:0] compact_map,
                                        input int unsigned chunk_start, input int unsigned position,
                                        input int unsigned compact_base, input int unsigned wide_base,
                                        output bit compact, output int unsigned addr);
    logic [255:0] mask = below(position) & ~below(chunk_start);
    compact = compact_map[position];
    if (compact) addr = compact_base + popcount(child_map & compact_map & mask);
    else addr = wide_base + popcount(child_map & ~compact_map & mask);
  endfunction

  function automatic void walk_model(key_t key, mtag_t mtag);
    logic [127:0]  bits;
    logic [1023:0] data;
    bit            bad;
    int unsigned   index;
    vrf_entry_t    entry;
    root_node_t    root;
    int unsigned   position;
    int unsigned   chunk;
    bit            compact;
    int unsigned   addr;
    bits = (key.family == FamIpv4) ? {key.addr[31:0], 96'b0} : key.addr;
    index = {key.vrf, key.family};
    mem_read(MemVrf, index, data, bad);
    push_return(0, mtag, MemVrf, index, 1, 0, FmtNone, bad, data);
    // a word with bad parity ends the walk slot, as it ends a lookup
    if (bad) return;
    entry = vrf_entry_t'(data[VrfWordWidth-1:0]);
    // a result-stage word that the walk reads on its way out; the updater does not use it
    if (rng.chance(50)) begin
      pending_ret_t extra;
      extra.due = slot_admit + 2 * pass2_latency + 8;
      extra.ret = '0;
      extra.ret.valid = 1'b1;
      extra.ret.mtag = mtag;
      extra.ret.mem = MemResult;
      extra.ret.walk = 1'b1;
      extra.ret.data = 1024'(rng.rand32());
      ret_queue[PortResult].push_back(extra);
    end
    if (!entry.root_valid) return;
    mem_read(MemRoot, entry.root_ptr, data, bad);
    push_return(1, mtag, MemRoot, entry.root_ptr, 1, 0, FmtWide, bad, data);
    if (bad) return;
    root = root_node_t'(data[RootWordWidth-1:0]);
    position = field(bits, 0, 8);
    if (!root.child_map[position]) return;
    chunk = position >> 6;
    child_of_wide(root.child_map, root.compact_map, 64 * chunk, position,
                  root.compact_base[chunk], root.wide_base[chunk], compact, addr);
    for (int unsigned depth = 1; depth <= last_depth(key.family); depth++) begin
      int unsigned stage = stage_of(depth);
      mem_id_t mem = compact ? compact_mem(stage) : wide_mem(stage);
      bit pass2 = depth > NumStage;
      mem_read(mem, addr, data, bad);
      push_return(1 + stage, mtag, mem, addr, 1, pass2, compact ? FmtCompact : FmtWide, bad, data);
      if (bad || (depth == last_depth(key.family))) return;
      position = field(bits, offset_of(depth), 6);
      if (!compact && !data[WideWordWidth-1]) begin
        wide_node_t wide = wide_node_t'(data[WideWordWidth-1:0]);
        if (!wide.child_map[position]) return;
        child_of_wide(256'(wide.child_map), 256'(wide.compact_map), 0, position,
                      wide.compact_base, wide.wide_base, compact, addr);
      end else begin
        compact_chain_t chain = compact_chain_t'(data[CompactWordWidth-1:0]);
        if ((chain.kind != CompactChain) || (chain.child_pos != position)) return;
        compact = chain.child_compact;
        addr = chain.child_ptr;
      end
    end
  endfunction

  // slot log of the running command
  typedef struct {
    maint_op_t op;
    longint unsigned cycle;
  } slot_record_t;

  slot_record_t slot_log[$];
  slot_record_t cleanup_log[$];
  bit           committed_in_cmd;
  mtag_t        unowned_write_mtag;
  bit           unowned_write;
  bit           write_seen;

  function automatic bit owned_by_command(mem_id_t mem, int unsigned addr);
    foreach (cmd_blocks[i]) begin
      if ((cmd_blocks[i].mem == mem) && (addr >= cmd_blocks[i].addr) &&
          (addr < cmd_blocks[i].addr + cmd_blocks[i].size)) return 1;
    end
    return 0;
  endfunction

  function automatic void process_slot(maint_op_t op, key_t key, logic [1023:0] wdata, mtag_t mtag);
    logic [1023:0] data;
    bit            bad;
    int unsigned   unit;
    logic [1023:0] last_before;
    bit            last_bad_before;
    logic [1023:0] prev_before;
    bit            prev_bad_before;
    slot_record_t  record;
    int unsigned   reads_before = reads_in_flight;
    record.op = op;
    record.cycle = cycle;
    if (dut.cleanup_q) cleanup_log.push_back(record);
    else slot_log.push_back(record);
    admit_slot();
    if (op.walk) begin
      if (op.rd_en || op.wr_en) fail("walk slot with a read or write");
      copy_read_unit = -1;
      walk_model(key, mtag);
      return;
    end
    if (op.rd_en && op.wr_en && (op.rd_mem == op.wr_mem) && (op.rd_addr[0] == op.wr_addr[0])) begin
      fail($sformatf("slot reads and writes bank %0d of memory %0d", op.rd_addr[0], op.rd_mem));
    end
    // a copy write takes the register only: never the word of the slot directly ahead, and
    // always a word of its own memory
    if (op.wr_en && op.wr_src != WsrcFifo) begin
      unit = unit_of(op.wr_mem);
      last_before = copy_last[unit];
      last_bad_before = copy_last_bad[unit];
      prev_before = copy_prev[unit];
      prev_bad_before = copy_prev_bad[unit];
      if (op.wr_src == WsrcCopyLast && copy_read_unit == int'(unit)) begin
        fail($sformatf("copy write to memory %0d takes the read of the slot directly ahead",
                       op.wr_mem));
      end
      if (((op.wr_src == WsrcCopyLast) ? copy_last_mem[unit] : copy_prev_mem[unit]) != op.wr_mem)
      begin
        fail($sformatf("copy write to memory %0d takes a word of another memory", op.wr_mem));
      end
    end
    copy_read_unit = -1;
    if (op.rd_en) begin
      unit = unit_of(op.rd_mem);
      mem_read(op.rd_mem, op.rd_addr, data, bad);
      if (op.rd_copy) begin
        copy_prev[unit] = copy_last[unit];
        copy_prev_bad[unit] = copy_last_bad[unit];
        copy_prev_mem[unit] = copy_last_mem[unit];
        copy_last[unit] = data;
        copy_last_bad[unit] = bad;
        copy_last_mem[unit] = op.rd_mem;
        copy_read_unit = int'(unit);
      end
      push_return(unit, mtag, op.rd_mem, op.rd_addr, 0, 0,
                  is_wide_mem(op.rd_mem) ? FmtWide : is_compact_mem(op.rd_mem) ? FmtCompact : FmtNone,
                  bad, data);
    end
    if (op.wr_en) begin
      write_seen = 1;
      if (!owned_by_command(op.wr_mem, op.wr_addr) && !(moving && (op.wr_mem == MemResult))) begin
        if (unowned_write) fail("two writes outside the command's blocks");
        if (reads_before != 0) fail("commit issued before every read returned");
        unowned_write = 1;
        unowned_write_mtag = mtag;
        commit_admit = slot_admit;
        retire_queue.push_back('{due: cycle + rng.pick(20, 60), mtag: mtag});
      end
      case (op.wr_src)
        WsrcFifo: mem_write(op.wr_mem, op.wr_addr, wdata, 0);
        WsrcCopyLast: mem_write(op.wr_mem, op.wr_addr, last_before, last_bad_before);
        WsrcCopyPrev: mem_write(op.wr_mem, op.wr_addr, prev_before, prev_bad_before);
        default: fail("write source not defined");
      endcase
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && req_valid && req_ready) begin
      process_slot(req_op, req_key, req_wdata, issued_mtag);
      mtag_count <= mtag_count + 1'b1;
    end
  end

  int unsigned update_parity_events;

  always @(posedge clk) begin
    if (rst_n && update_parity) update_parity_events++;
    if (rst_n && dut.cleanup_q && dut.cmd_start_o && dut.in_place_q) cleanups_in_place++;
  end

  always @(posedge clk) begin
    if (rst_n && dut.cleanup_start) begin
      check_cleanup_slots();
      cleanups_seen++;
      if (verbose) begin
        $display("%0d: cleanup of /%0d %h", cycle, dut.cleanup_key_q[0].length,
                 dut.cleanup_key_q[0].prefix);
      end
    end
  end

  always @(negedge clk) begin
    mretire = '0;
    if (rst_n && (retire_queue.size() != 0) && (retire_queue[0].due <= cycle)) begin
      mretire.valid = 1'b1;
      mretire.mtag = retire_queue[0].mtag;
      void'(retire_queue.pop_front());
    end
    for (int unsigned p = 0; p < NumRet; p++) begin
      ret[p] = '0;
      if ((ret_queue[p].size() != 0) && (ret_queue[p][0].due <= cycle)) begin
        ret[p] = ret_queue[p][0].ret;
        void'(ret_queue[p].pop_front());
        if (!ret[p].walk) reads_in_flight--;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // allocator stand-in: first fit over a map of used words, multi-word blocks at even addresses
  // from the bottom and single words from the top, deferred frees released by the commit
  typedef struct {
    mem_id_t     mem;
    int unsigned addr;
    int unsigned size;
    // the end of an allocated block, cut off by a trim, and the block's start
    bit          cut;
    int unsigned base;
  } block_t;

  bit          used        [NumAlloc][];
  int unsigned forms_seen;
  int unsigned partial_frees;
  // the frees of the last command's last run, and the allocations of runs in place
  block_t      free_log    [$];
  int unsigned in_place_allocs;
  int unsigned allocated   [mem_id_t][int unsigned];
  block_t      cmd_blocks  [$];
  block_t      cmd_frees   [$];
  bit          cmd_open;
  bit          cmd_allocated;
  int          refuse_at;
  bit          refuse_node;
  bit          refuse_cleanup;
  int unsigned in_place_percent;
  int unsigned alloc_count;
  bit          rsp_pending;
  longint unsigned rsp_due;
  alloc_rsp_t  rsp_next;
  int unsigned alloc_percent;

  // a delete's result array answered as drawn from the reserve is moved back after the commit
  // retires: the command stays open for the move's frees and its second commit
  bit          cmd_drawn;
  bit          moving;
  int unsigned moves_seen;

  // a delete whose allocation was refused runs once more in the in-place form, which allocates
  // only in the result RAM
  bit          try_refused;
  bit          retry_in_place;
  bit          run_in_place;
  typedef struct {
    longint unsigned due;
    mtag_t           mtag;
  } pending_retire_t;
  pending_retire_t retire_queue[$];

  function automatic mem_id_t alloc_mem(int unsigned alloc);
    if (alloc == AllocRoot) return MemRoot;
    if (alloc < AllocCompactBase) return wide_mem(alloc - AllocWideBase + 1);
    if (alloc < AllocResult) return compact_mem(alloc - AllocCompactBase + 1);
    return MemResult;
  endfunction

  function automatic void reset_allocator();
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      used[a] = new[alloc_depth(a, 1'b1)];
    end
    allocated.delete();
    cmd_blocks.delete();
    cmd_frees.delete();
    cmd_open = 0;
    rsp_pending = 0;
    refuse_at = -1;
    cmd_drawn = 0;
    moving = 0;
    retire_queue.delete();
    try_refused = 0;
    retry_in_place = 0;
    run_in_place = 0;
  endfunction

  // the allocated block that holds a run of words, or -1
  function automatic int holding_block(mem_id_t mem, int unsigned addr, int unsigned size);
    if (!allocated.exists(mem)) return -1;
    foreach (allocated[mem][base]) begin
      if ((base <= addr) && (addr + size <= base + allocated[mem][base])) return int'(base);
    end
    return -1;
  endfunction

  // a part of a block, cut by a trim or left around the word that a chain keeps, leaves the rest
  // of the block allocated as one or two blocks
  function automatic void release_block(int unsigned alloc, block_t block);
    if (block.cut) begin
      int base = holding_block(block.mem, block.addr, block.size);
      if (base < 0) begin
        fail($sformatf("release of words %0d to %0d of memory %0d outside every block",
                       block.addr, block.addr + block.size - 1, block.mem));
      end else begin
        int unsigned length = allocated[block.mem][base];
        allocated[block.mem].delete(base);
        if (block.addr > base) allocated[block.mem][base] = block.addr - base;
        if (block.addr + block.size < base + length) begin
          allocated[block.mem][block.addr+block.size] = base + length - block.addr - block.size;
        end
      end
    end else begin
      allocated[block.mem].delete(block.addr);
    end
    for (int unsigned i = 0; i < block.size; i++) used[alloc][block.addr+i] = 0;
  endfunction

  function automatic int find_space(int unsigned alloc, int unsigned size);
    int unsigned depth = used[alloc].size();
    int unsigned start = 0;
    if (size == 1) begin
      for (int i = int'(depth) - 1; i >= 0; i--) if (!used[alloc][i]) return i;
      return -1;
    end
    while (start + size <= depth) begin
      int unsigned clash = 0;
      bit found = 1;
      for (int unsigned i = 0; i < size; i++) begin
        if (used[alloc][start+i]) begin
          found = 0;
          clash = start + i;
          break;
        end
      end
      if (found) return int'(start);
      start = (clash + 2) & ~32'd1;
    end
    return -1;
  endfunction

  function automatic int unsigned alloc_of(mem_id_t mem);
    if (mem == MemRoot) return AllocRoot;
    if (is_wide_mem(mem)) return AllocWideBase + 32'(mem - MemWideBase);
    if (is_compact_mem(mem)) return AllocCompactBase + 32'(mem - MemCompactBase);
    return AllocResult;
  endfunction

  function automatic alloc_rsp_t do_alloc(alloc_req_t req);
    alloc_rsp_t rsp = '0;
    int unsigned a = req.mem;
    int unsigned size = req.size;
    int unsigned addr;
    block_t block;
    if (!cmd_open) fail("allocation outside a command");
    if (write_seen) fail("allocation after a build write");
    if ((size == 0) || (size > MaxBlock)) fail($sformatf("allocation of %0d words", size));
    if (run_in_place) in_place_allocs++;
    if (run_in_place && (a != AllocResult)) begin
      fail($sformatf("allocation of %0d words in memory %0d by a delete run in place", size,
                     alloc_mem(a)));
    end
    cmd_allocated = 1;
    alloc_count++;
    // a cleanup refused in its canonical shape runs again in place
    if (refuse_cleanup && dut.cleanup_q && (alloc_count == 1)) return rsp;
    // a random delete refused in a node memory runs again in place
    if (refuse_node && (a != AllocResult)) begin
      refuse_node = 0;
      return rsp;
    end
    if ((refuse_at >= 0) && (alloc_count == 32'(refuse_at))) begin
      refuse_at = -1;
      return rsp;
    end
    begin
      int space = find_space(a, size);
      if (space < 0) return rsp;
      addr = space;
      for (int unsigned i = 0; i < size; i++) used[a][addr+i] = 1;
    end
    block.mem = alloc_mem(a);
    block.addr = addr;
    block.size = size;
    allocated[block.mem][addr] = size;
    cmd_blocks.push_back(block);
    rsp.ok = 1'b1;
    rsp.addr = ptr_t'(addr);
    if (req.route_delete && (a == AllocResult) && rng.chance(40)) begin
      rsp.drawn = 1'b1;
      cmd_drawn = 1;
    end
    return rsp;
  endfunction

  function automatic void do_free(free_req_t req);
    block_t block;
    block.mem = alloc_mem(req.mem);
    block.addr = req.addr;
    block.size = req.size;
    if (!cmd_open) fail("free outside a command");
    if (cmd_allocated && (block.mem != MemResult)) fail("free after an allocation of the same command");
    if (moving && allocated.exists(block.mem) && !allocated[block.mem].exists(block.addr)) begin
      // the old block's spare last word: the old block keeps the moved array
      foreach (allocated[block.mem][base]) begin
        if ((base < block.addr) && (base + allocated[block.mem][base] == block.addr + block.size)) begin
          allocated[block.mem][base] = block.addr - base;
          for (int unsigned i = 0; i < block.size; i++) used[AllocResult][block.addr+i] = 0;
          return;
        end
      end
    end
    // a trim gives back the end of a block, and a chain kept in place the words around its child
    begin
      int base = holding_block(block.mem, block.addr, block.size);
      if (base < 0) begin
        fail($sformatf("free of a block not allocated: memory %0d address %0d", block.mem, block.addr));
      end else if ((base != int'(block.addr)) || (allocated[block.mem][base] != block.size)) begin
        block.cut = 1;
        block.base = base;
        if (block.mem == MemResult) begin
          fail($sformatf("free of %0d words of a %0d-word result array", block.size,
                         allocated[block.mem][base]));
        end
        partial_frees++;
      end
    end
    foreach (cmd_frees[i]) begin
      if ((cmd_frees[i].mem == block.mem) && (cmd_frees[i].addr == block.addr)) begin
        fail("block freed twice by one command");
      end
    end
    cmd_frees.push_back(block);
    if (!dut.cleanup_q) free_log.push_back(block);
  endfunction

  int unsigned commits_seen;
  int unsigned aborts_seen;
  int unsigned starts_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cmd_start) begin
        if (cmd_open) fail("command start while a command is open");
        cmd_open = 1;
        cmd_allocated = 0;
        cmd_drawn = 0;
        moving = 0;
        cmd_blocks.delete();
        cmd_frees.delete();
        alloc_count = 0;
        write_seen = 0;
        unowned_write = 0;
        starts_seen++;
        if (!dut.cleanup_q) free_log.delete();
        run_in_place = retry_in_place;
        retry_in_place = 0;
        try_refused = 0;
      end
      if (route_done) retry_in_place = 0;
      if (free_valid && free_ready) do_free(free_req);
      if (alloc_valid && alloc_ready) begin
        if (rsp_pending) fail("second allocation before the first response");
        rsp_next = do_alloc(alloc_req);
        if (!rsp_next.ok) try_refused = 1;
        rsp_due = cycle + rng.pick(1, 3);
        rsp_pending = 1;
      end
      if (cmd_abort) begin
        if (!cmd_open) fail("abort outside a command");
        foreach (cmd_blocks[i]) release_block(alloc_of(cmd_blocks[i].mem), cmd_blocks[i]);
        cmd_blocks.delete();
        cmd_frees.delete();
        cmd_open = 0;
        aborts_seen++;
        retry_in_place = try_refused && !run_in_place;
      end
      if (cmd_commit) begin
        if (!cmd_open) fail("commit outside a command");
        if (!unowned_write || (unowned_write_mtag != commit_mtag)) begin
          fail("commit tag does not name the write outside the command's blocks");
        end
        unowned_write = 0;
        foreach (cmd_frees[i]) release_block(alloc_of(cmd_frees[i].mem), cmd_frees[i]);
        cmd_frees.delete();
        commits_seen++;
        if (cmd_drawn && !moving) begin
          moving = 1;
        end else begin
          if (moving) moves_seen++;
          cmd_blocks.delete();
          cmd_open = 0;
          moving = 0;
        end
      end
    end
  end

  always @(negedge clk) begin
    alloc_rsp_valid = 1'b0;
    alloc_rsp = '0;
    if (rst_n && rsp_pending && (cycle >= rsp_due)) begin
      alloc_rsp_valid = 1'b1;
      alloc_rsp = rsp_next;
      rsp_pending = 0;
    end
    req_ready = rng.chance(75);
    alloc_ready = rng.chance(alloc_percent);
    free_ready = rng.chance(70);
    alloc_busy = rng.chance(10);
  end

  // ---------------------------------------------------------------------------------------------
  // reference: the list of routes held, longest match by scanning it
  typedef struct {
    vrf_t         vrf;
    family_e      family;
    int unsigned  len;
    logic [127:0] bits;
    result_t      result;
  } route_t;

  route_t routes[$];

  function automatic int find_route(vrf_t vrf, family_e family, int unsigned len, logic [127:0] bits);
    foreach (routes[i]) begin
      if ((routes[i].vrf == vrf) && (routes[i].family == family) && (routes[i].len == len) &&
          (routes[i].bits == bits)) return i;
    end
    return -1;
  endfunction

  typedef struct {
    bit          hit;
    int unsigned len;
    result_t     result;
  } match_t;

  function automatic match_t reference_lookup(vrf_t vrf, family_e family, logic [127:0] bits);
    match_t best = '{hit: 0, len: 0, result: '0};
    foreach (routes[i]) begin
      if ((routes[i].vrf == vrf) && (routes[i].family == family) &&
          (top_bits(bits, routes[i].len) == routes[i].bits) &&
          (!best.hit || (routes[i].len > best.len))) begin
        best = '{hit: 1, len: routes[i].len, result: routes[i].result};
      end
    end
    return best;
  endfunction

  // lookup over the model memories, following the contract's formats
  function automatic match_t trie_lookup(vrf_t vrf, family_e family, logic [127:0] bits);
    match_t      best = '{hit: 0, len: 0, result: '0};
    vrf_entry_t  entry = vrf_entry_t'(vrf_mem[{vrf, family}]);
    root_node_t  root;
    int unsigned position;
    int unsigned chunk;
    bit          compact;
    int unsigned addr;
    if (entry.default_valid) best = '{hit: 1, len: 0, result: entry.default_result};
    if (!entry.root_valid) return best;
    root = root_node_t'(root_mem[entry.root_ptr]);
    position = field(bits, 0, 8);
    for (int unsigned l = 1; l <= 7; l++) begin
      int unsigned heap = (1 << l) + field(bits, 0, l);
      int unsigned c = (heap - 1) >> 6;
      logic [255:0] internal = {1'b0, root.internal_map};
      if (internal[heap-1]) begin
        int unsigned rank = popcount(internal & below(heap - 1) & ~below(64 * c));
        best = '{hit: 1, len: l, result: result_at(root.result_base[c] + rank)};
      end
    end
    if (!root.child_map[position]) return best;
    chunk = position >> 6;
    child_of_wide(root.child_map, root.compact_map, 64 * chunk, position, root.compact_base[chunk],
                  root.wide_base[chunk], compact, addr);
    for (int unsigned depth = 1; depth <= last_depth(family); depth++) begin
      int unsigned stage = stage_of(depth);
      int unsigned off = offset_of(depth);
      int unsigned chunk_value = field(bits, off, 6);
      if (!is_form(depth, compact, addr) && !compact) begin
        wide_node_t wide = wide_m[stage-1][addr];
        for (int unsigned l = 0; l <= 5; l++) begin
          int unsigned heap = (1 << l) + (chunk_value >> (6 - l));
          if ((off + l <= ((family == FamIpv4) ? 32 : 127)) && wide.internal_map[heap-1]) begin
            int unsigned rank = popcount(256'(wide.internal_map) & below(heap - 1));
            best = '{hit: 1, len: off + l, result: result_at(wide.result_base + rank)};
          end
        end
        if ((depth == last_depth(family)) || !wide.child_map[chunk_value]) return best;
        child_of_wide(256'(wide.child_map), 256'(wide.compact_map), 0, chunk_value,
                      wide.compact_base, wide.wide_base, compact, addr);
      end else begin
        logic [CompactWordWidth-1:0] word = word_at(depth, compact, addr);
        compact_leaf_t leaf = compact_leaf_t'(word);
        compact_chain_t chain = compact_chain_t'(word);
        compact_tail_t tail = compact_tail_t'(word);
        if (tail.kind == CompactTail) begin
          int unsigned len = off + tail.tail_len;
          if ((tail.tail_len == 0) ||
              (field(bits, off, tail.tail_len) == (tail.tail_bits >> (24 - tail.tail_len)))) begin
            best = '{hit: 1, len: len, result: tail.result};
          end
          return best;
        end
        for (int unsigned l = 0; l <= 5; l++) begin
          int unsigned heap = (1 << l) + (chunk_value >> (6 - l));
          if (leaf.kind == CompactLeaf) begin
            if (leaf.pos0 == heap) best = '{hit: 1, len: off + l, result: leaf.result0};
            if (leaf.pos1 == heap) best = '{hit: 1, len: off + l, result: leaf.result1};
          end else if (chain.pos == heap) begin
            best = '{hit: 1, len: off + l, result: chain.result};
          end
        end
        if ((leaf.kind != CompactChain) || (chain.child_pos != chunk_value) ||
            (depth == last_depth(family))) return best;
        compact = chain.child_compact;
        addr = chain.child_ptr;
      end
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // backdoor walker: prefixes held, canonical shape, blocks reachable exactly once
  typedef struct {
    vrf_t         vrf;
    family_e      family;
    int unsigned  depth;
    bit           compact;
    int unsigned  addr;
    logic [127:0] path;
  } node_t;

  typedef struct {
    vrf_t         vrf;
    family_e      family;
    int unsigned  depth;
    logic [127:0] path;
  } place_t;

  int unsigned shape_counts[string];


  // vrfs and families where a delete ran in place: their nodes may keep the format they had
  bit in_place_seen[bit [12:0]];

  function automatic void add_block(ref int unsigned seen[mem_id_t][int unsigned], input mem_id_t mem,
                                    input int unsigned addr, input int unsigned size,
                                    ref block_t blocks[$]);
    block_t block;
    for (int unsigned i = 0; i < size; i++) begin
      if (seen.exists(mem) && seen[mem].exists(addr + i)) begin
        fail($sformatf("word %0d of memory %0d reachable twice", addr + i, mem));
      end
      seen[mem][addr+i] = 1;
    end
    block.mem = mem;
    block.addr = addr;
    block.size = size;
    blocks.push_back(block);
  endfunction

  typedef struct {
    node_t node;
    string actual;
    string expected;
  } mismatch_t;

  node_t     thin[$];
  mismatch_t mismatch[$];

  function automatic void check_tables(string context_name);
    node_t        nodes[$];
    route_t       found[$];
    block_t       blocks[$];
    int unsigned  seen[mem_id_t][int unsigned];
    bit           has_root[bit [12:0]];
    int unsigned  errors_before = errors;

    // vrf entries and roots
    for (int unsigned vrf = 0; vrf < 4; vrf++) begin
      for (int unsigned family = 0; family < 2; family++) begin
        vrf_entry_t entry = vrf_mem[{vrf_t'(vrf), family_e'(family)}];
        if (entry.default_valid) begin
          found.push_back('{vrf: vrf_t'(vrf), family: family_e'(family), len: 0, bits: '0,
                            result: entry.default_result});
        end
        if (entry.root_valid) begin
          node_t root;
          root.vrf = vrf_t'(vrf);
          root.family = family_e'(family);
          root.depth = 0;
          root.compact = 0;
          root.addr = entry.root_ptr;
          root.path = '0;
          nodes.push_back(root);
          add_block(seen, MemRoot, entry.root_ptr, 1, blocks);
        end
      end
    end

    // every node, breadth first
    for (int unsigned n = 0; n < nodes.size(); n++) begin
      node_t node = nodes[n];
      int unsigned off = offset_of(node.depth);
      int unsigned next_stage = stage_of(node.depth + 1);
      if (node.depth == 0) begin
        root_node_t root = root_mem[node.addr];
        logic [255:0] internal = {1'b0, root.internal_map};
        if (root_bad[node.addr]) fail("root word with bad parity");
        for (int unsigned h = 2; h < 256; h++) begin
          if (internal[h-1]) begin
            int unsigned l = $clog2(h + 1) - 1;
            int unsigned c = (h - 1) >> 6;
            found.push_back('{vrf: node.vrf, family: node.family, len: l,
                              bits: 128'(h - (1 << l)) << (128 - l),
                              result: result_at(root.result_base[c] +
                                                popcount(internal & below(h - 1) & ~below(64 * c)))});
          end
        end
        if (internal[0]) fail("root holds a length-0 prefix");
        for (int unsigned c = 0; c < 4; c++) begin
          logic [255:0] chunk = {64'hFFFF_FFFF_FFFF_FFFF} << (64 * c);
          int unsigned n_c = popcount(root.child_map & root.compact_map & chunk);
          int unsigned n_w = popcount(root.child_map & ~root.compact_map & chunk);
          int unsigned n_r = popcount(internal & chunk);
          if (n_c != 0) add_block(seen, compact_mem(1), root.compact_base[c], n_c, blocks);
          if (n_w != 0) add_block(seen, wide_mem(1), root.wide_base[c], n_w, blocks);
          if (n_r != 0) begin
            if (root.result_base[c][0]) fail("result array at an odd index");
            add_block(seen, MemResult, root.result_base[c] >> 1, (n_r + 1) / 2, blocks);
          end
        end
        for (int unsigned p = 0; p < 256; p++) begin
          if (root.child_map[p]) begin
            node_t child;
            bit compact;
            int unsigned addr;
            child_of_wide(root.child_map, root.compact_map, 64 * (p >> 6), p,
                          root.compact_base[p>>6], root.wide_base[p>>6], compact, addr);
            child.vrf = node.vrf;
            child.family = node.family;
            child.depth = 1;
            child.compact = compact;
            child.addr = addr;
            child.path = 128'(p) << 120;
            nodes.push_back(child);
          end
        end
      end else if (!node.compact && !is_form(node.depth, node.compact, node.addr)) begin
        wide_node_t wide = wide_m[stage_of(node.depth)-1][node.addr];
        int unsigned n_c = popcount(256'(wide.child_map & wide.compact_map));
        int unsigned n_w = popcount(256'(wide.child_map & ~wide.compact_map));
        int unsigned n_r = popcount(256'(wide.internal_map));
        if (wide_bad[stage_of(node.depth)-1][node.addr]) fail("wide word with bad parity");
        if ((wide.compact_map & ~wide.child_map) != 0) fail("compact map outside the child map");
        if ((node.depth == last_depth(node.family)) && (wide.child_map != 0)) begin
          fail("children below the last depth");
        end
        for (int unsigned h = 1; h < 64; h++) begin
          if (wide.internal_map[h-1]) begin
            int unsigned l = $clog2(h + 1) - 1;
            found.push_back('{vrf: node.vrf, family: node.family, len: off + l,
                              bits: node.path | ((128'(h - (1 << l)) << (128 - l)) >> off),
                              result: result_at(wide.result_base +
                                                popcount(256'(wide.internal_map) & below(h - 1)))});
          end
        end
        if (n_c != 0) add_block(seen, compact_mem(next_stage), wide.compact_base, n_c, blocks);
        if (n_w != 0) add_block(seen, wide_mem(next_stage), wide.wide_base, n_w, blocks);
        if (n_r != 0) begin
          if (wide.result_base[0]) fail("result array at an odd index");
          add_block(seen, MemResult, wide.result_base >> 1, (n_r + 1) / 2, blocks);
        end
        for (int unsigned p = 0; p < 64; p++) begin
          if (wide.child_map[p]) begin
            node_t child;
            bit compact;
            int unsigned addr;
            child_of_wide(256'(wide.child_map), 256'(wide.compact_map), 0, p, wide.compact_base,
                          wide.wide_base, compact, addr);
            child.vrf = node.vrf;
            child.family = node.family;
            child.depth = node.depth + 1;
            child.compact = compact;
            child.addr = addr;
            child.path = node.path | ((128'(p) << 122) >> off);
            nodes.push_back(child);
          end
        end
      end else begin
        logic [CompactWordWidth-1:0] word = word_at(node.depth, node.compact, node.addr);
        compact_leaf_t leaf = compact_leaf_t'(word);
        compact_chain_t chain = compact_chain_t'(word);
        compact_tail_t tail = compact_tail_t'(word);
        if (node.compact && compact_bad[stage_of(node.depth)-1][node.addr]) begin
          fail("compact word with bad parity");
        end
        if (!node.compact) begin
          logic [WideWordWidth-1:0] held = wide_m[stage_of(node.depth)-1][node.addr];
          if (wide_bad[stage_of(node.depth)-1][node.addr]) fail("form with bad parity");
          if (held[WideWordWidth-2:CompactWordWidth] != '0) fail("form with wide bits set");
          forms_seen++;
        end
        if (tail.kind == CompactTail) begin
          found.push_back('{vrf: node.vrf, family: node.family, len: off + tail.tail_len,
                            bits: node.path | ((128'(tail.tail_bits) << 104) >> off),
                            result: tail.result});
          if (tail.tail_len > 24) fail("tail longer than 24 bits");
          if ((tail.tail_bits & (24'hFFFFFF >> tail.tail_len)) != 0) fail("tail bits past its length");
        end else begin
          heap_t positions[2];
          result_t results[2];
          int unsigned count;
          if (leaf.kind == CompactLeaf) begin
            positions = '{leaf.pos0, leaf.pos1};
            results = '{leaf.result0, leaf.result1};
            count = 2;
          end else if (chain.kind == CompactChain) begin
            positions[0] = chain.pos;
            results[0] = chain.result;
            count = 1;
          end else begin
            fail("compact word of no kind");
            count = 0;
          end
          for (int unsigned i = 0; i < count; i++) begin
            if (positions[i] != 0) begin
              int unsigned h = positions[i];
              int unsigned l = $clog2(h + 1) - 1;
              found.push_back('{vrf: node.vrf, family: node.family, len: off + l,
                                bits: node.path | ((128'(h - (1 << l)) << (128 - l)) >> off),
                                result: results[i]});
            end
          end
          if (chain.kind == CompactChain) begin
            node_t child;
            if (node.depth == last_depth(node.family)) fail("chain at the last depth");
            child.vrf = node.vrf;
            child.family = node.family;
            child.depth = node.depth + 1;
            child.compact = chain.child_compact;
            child.addr = chain.child_ptr;
            child.path = node.path | ((128'(chain.child_pos) << 122) >> off);
            add_block(seen, chain.child_compact ? compact_mem(next_stage) : wide_mem(next_stage),
                      chain.child_ptr, 1, blocks);
            nodes.push_back(child);
          end
        end
      end
    end

    // the prefixes found are exactly the routes held
    if (found.size() != routes.size()) begin
      fail($sformatf("%s: trie holds %0d prefixes, reference %0d", context_name, found.size(),
                     routes.size()));
    end
    foreach (found[i]) begin
      int r = find_route(found[i].vrf, found[i].family, found[i].len, found[i].bits);
      if (r < 0) begin
        fail($sformatf("%s: trie holds vrf %0d family %0d /%0d %h that the reference lacks",
                       context_name, found[i].vrf, found[i].family, found[i].len, found[i].bits));
      end else if (routes[r].result != found[i].result) begin
        fail($sformatf("%s: /%0d %h has result %h, reference %h", context_name, found[i].len,
                       found[i].bits, found[i].result, routes[r].result));
      end
    end

    // canonical shape of every node below the root
    foreach (routes[i]) begin
      if (routes[i].len != 0) has_root[{routes[i].vrf, routes[i].family}] = 1;
    end
    for (int unsigned vrf = 0; vrf < 4; vrf++) begin
      for (int unsigned family = 0; family < 2; family++) begin
        vrf_entry_t entry = vrf_mem[{vrf_t'(vrf), family_e'(family)}];
        if ((entry.root_valid != has_root.exists({vrf_t'(vrf), family_e'(family)})) &&
            !(entry.root_valid && in_place_seen.exists({vrf_t'(vrf), family_e'(family)}))) begin
          fail($sformatf("%s: vrf %0d family %0d root %0d", context_name, vrf, family,
                         entry.root_valid));
        end
      end
    end
    thin.delete();
    mismatch.delete();
    foreach (nodes[n]) begin
      node_t node = nodes[n];
      int unsigned off = offset_of(node.depth);
      int unsigned own = 0;
      int unsigned total = 0;
      int unsigned inner = 0;
      bit [63:0] positions = '0;
      int unsigned single_len = 0;
      string expected;
      string actual;
      if (node.depth == 0) continue;
      foreach (routes[i]) begin
        if ((routes[i].vrf == node.vrf) && (routes[i].family == node.family) &&
            (routes[i].len >= off) && (top_bits(routes[i].bits, off) == node.path)) begin
          total++;
          single_len = routes[i].len;
          if (routes[i].len < off + 6) inner++;
          else positions[field(routes[i].bits, off, 6)] = 1;
        end
      end
      if (total == 0) expected = "empty";
      else if ((total == 1) && (single_len - off <= 24)) expected = "tail";
      else if ((popcount(256'(positions)) == 0) && (inner == 2)) expected = "leaf";
      else if ((popcount(256'(positions)) == 1) && (inner <= 1)) expected = "chain";
      else expected = "wide";
      if (!node.compact && !is_form(node.depth, node.compact, node.addr)) begin
        actual = "wide";
      end else begin
        compact_tail_t tail = word_at(node.depth, node.compact, node.addr);
        compact_leaf_t leaf = compact_leaf_t'(tail);
        compact_chain_t chain = compact_chain_t'(tail);
        actual = (tail.kind == CompactTail) ? "tail" : (tail.kind == CompactLeaf) ? "leaf" : "chain";
        own = (tail.kind == CompactLeaf) ? 32'(leaf.pos0 != 0) + 32'(leaf.pos1 != 0) :
            (tail.kind == CompactChain) ? 32'(chain.pos != 0) : 1;
      end
      if (shape_counts.exists(actual)) shape_counts[actual]++;
      else shape_counts[actual] = 1;
      // words that an in-place delete leaves, and the nodes above them
      if (in_place_seen.exists({node.vrf, node.family}) && (actual != expected) &&
          ((actual == "wide") || ((actual == "leaf") && (own < 2)) ||
           ((actual == "chain") && (own == 0)))) begin
        thin.push_back(node);
        if (shape_counts.exists("in place")) shape_counts["in place"]++;
        else shape_counts["in place"] = 1;
      end else if (actual != expected) begin
        mismatch.push_back('{node: node, actual: actual, expected: expected});
      end
    end
    foreach (mismatch[m]) begin
      node_t node = mismatch[m].node;
      bit above_thin = 0;
      foreach (thin[t]) begin
        if ((thin[t].vrf == node.vrf) && (thin[t].family == node.family) &&
            (thin[t].depth > node.depth) &&
            (top_bits(thin[t].path, offset_of(node.depth)) == node.path)) above_thin = 1;
      end
      if (!above_thin) begin
        fail($sformatf("%s: node at depth %0d of vrf %0d family %0d path %h is %s, canonical %s",
                       context_name, node.depth, node.vrf, node.family, node.path,
                       mismatch[m].actual, mismatch[m].expected));
      end
    end

    // reachable blocks are exactly the allocated ones
    foreach (blocks[i]) begin
      if (!allocated.exists(blocks[i].mem) || !allocated[blocks[i].mem].exists(blocks[i].addr)) begin
        fail($sformatf("%s: reachable block %0d:%0d was never allocated", context_name,
                       blocks[i].mem, blocks[i].addr));
      end else if (allocated[blocks[i].mem][blocks[i].addr] != blocks[i].size) begin
        fail($sformatf("%s: block %0d:%0d holds %0d words in a %0d-word block", context_name,
                       blocks[i].mem, blocks[i].addr, blocks[i].size,
                       allocated[blocks[i].mem][blocks[i].addr]));
      end
    end
    foreach (allocated[mem]) begin
      foreach (allocated[mem][addr]) begin
        bit reached = 0;
        foreach (blocks[i]) begin
          if ((blocks[i].mem == mem) && (blocks[i].addr == addr)) reached = 1;
        end
        if (!reached) begin
          fail($sformatf("%s: allocated block %0d:%0d of %0d words is not reachable", context_name,
                         mem, addr, allocated[mem][addr]));
        end
      end
    end
    if (errors != errors_before) begin
      $display("check after %s failed; nodes:", context_name);
      foreach (nodes[n]) begin
        $display("  depth %0d %s addr %0d path %h word %h", nodes[n].depth,
                 (nodes[n].depth == 0) ? "root" : nodes[n].compact ? "compact" : "wide",
                 nodes[n].addr, nodes[n].path,
                 (nodes[n].depth == 0) ? 1024'(root_mem[nodes[n].addr]) :
                 nodes[n].compact ? 1024'(compact_m[stage_of(nodes[n].depth)-1][nodes[n].addr]) :
                 1024'(wide_m[stage_of(nodes[n].depth)-1][nodes[n].addr]));
      end
    end
  endfunction

  function automatic void check_lookups(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      vrf_t vrf;
      family_e family;
      logic [127:0] bits;
      match_t expect_match;
      match_t got;
      if ((routes.size() != 0) && rng.chance(80)) begin
        route_t r = routes[rng.pick(0, routes.size() - 1)];
        int unsigned flip = (r.len == 0) ? 0 : rng.pick(0, r.len - 1);
        vrf = r.vrf;
        family = r.family;
        bits = r.bits | (rng.rand128() >> r.len);
        if (rng.chance(30)) bits[127-flip] = ~bits[127-flip];
      end else begin
        vrf = vrf_t'(rng.pick(0, 3));
        family = family_e'(rng.pick(0, 1));
        bits = rng.rand128();
      end
      if (family == FamIpv4) bits[95:0] = '0;
      expect_match = reference_lookup(vrf, family, bits);
      got = trie_lookup(vrf, family, bits);
      if ((got.hit != expect_match.hit) ||
          (got.hit && ((got.len != expect_match.len) || (got.result != expect_match.result)))) begin
        fail($sformatf("lookup vrf %0d family %0d %h: trie %0d /%0d %h, reference %0d /%0d %h", vrf,
                       family, bits, got.hit, got.len, got.result, expect_match.hit,
                       expect_match.len, expect_match.result));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // slot counts: every command within the limit, every copy within its words plus two
  int unsigned max_slots;
  longint unsigned max_cycles;
  longint unsigned total_cycles;
  string       max_slots_cmd;
  int unsigned copies_checked;

  function automatic bit touches(maint_op_t op, mem_id_t mem);
    return (op.rd_en && op.rd_copy && (op.rd_mem == mem)) || (op.wr_en && (op.wr_mem == mem));
  endfunction

  // a copy keeps its spacing with slots that carry nothing
  function automatic bit empty_slot(maint_op_t op);
    return !op.walk && !op.rd_en && !op.wr_en;
  endfunction

  function automatic void check_slots(string name, ref slot_record_t log[$]);
    int unsigned slots = log.size();
    int unsigned i = 0;
    if (slots > max_slots) begin
      max_slots = slots;
      max_slots_cmd = name;
    end
    if (slots > SlotLimit) fail($sformatf("%s used %0d slots", name, slots));
    // a copy is a run of slots on one memory that starts with a copy read
    while (i < slots) begin
      maint_op_t op = log[i].op;
      if (op.rd_en && op.rd_copy) begin
        mem_id_t mem = op.rd_mem;
        int unsigned last = i;
        int unsigned writes = 0;
        bit copied = 0;
        while ((last + 1 < slots) && (touches(log[last+1].op, mem) ||
                                      empty_slot(log[last+1].op))) begin
          last++;
        end
        while (empty_slot(log[last].op)) last--;
        for (int unsigned j = i; j <= last; j++) begin
          if (log[j].op.wr_en && (log[j].op.wr_mem == mem)) writes++;
          if (log[j].op.wr_en && (log[j].op.wr_src != WsrcFifo)) copied = 1;
        end
        if (!copied) fail($sformatf("%s: copy reads in memory %0d with no copy write", name, mem));
        copies_checked++;
        if (last - i + 1 > writes + 2) begin
          fail($sformatf("%s: copy of %0d words in memory %0d took %0d slots", name, writes, mem,
                         last - i + 1));
        end
        i = last + 1;
      end else begin
        i++;
      end
    end
  endfunction

  // each cleanup's slots, by the same rules as a command's
  function automatic void check_cleanup_slots();
    if (cleanup_log.size() != 0) check_slots($sformatf("cleanup after command %0d", commands_run), cleanup_log);
    cleanup_log.delete();
  endfunction

  // The copy order for every array of 1 to 65 new words, every rank, plain copies, and both
  // banks of a one-word block: no slot reads and writes one bank, and every copy write finds its
  // word in the register, never as the read of the slot directly ahead. The updater's own order
  // must match it.
  function automatic void check_copy_orders();
    int unsigned cases = 0;
    for (int unsigned words = 1; words <= 65; words++) begin
      for (int unsigned edit = 0; edit < 3; edit++) begin
        int unsigned old_words;
        int unsigned ranks;
        if (edit == 1 && words < 2) continue;
        old_words = (edit == 1) ? words - 1 : (edit == 2) ? words + 1 : words;
        if (old_words > 65) continue;
        ranks = (edit == 1) ? words : (edit == 2) ? old_words : 1;
        for (int unsigned rank = 0; rank < ranks; rank++) begin
          for (int unsigned old_bank = 0; old_bank < ((old_words == 1) ? 2 : 1); old_bank++) begin
            for (int unsigned new_bank = 0; new_bank < ((words == 1) ? 2 : 1); new_bank++) begin
              int lead;
              int read_slot[130];
              int register_words[$];
              lead = (edit == 1) ? rank + 1 : (edit == 2) ? rank : words;
              cases++;
              foreach (read_slot[i]) read_slot[i] = -1;
              for (int unsigned t = 0; t < words + 2; t++) begin
                int read_old;
                read_old = -1;
                if (t < words) begin
                  int unsigned k;
                  k = copy_order(t, words, lead);
                  if (copy_order(t, words, lead) !=
                      32'(pnj_update_trie_pkg::copy_order(
                          pnj_update_trie_pkg::rank_t'(t), pnj_update_trie_pkg::rank_t'(words),
                          pnj_update_trie_pkg::rank_t'(lead))))
                  begin
                    fail($sformatf("updater copy order differs at slot %0d of %0d words, lead %0d",
                                   t, words, lead));
                  end
                  if (edit == 1) read_old = (k == rank) ? -1 : (k > rank) ? int'(k) - 1 : int'(k);
                  else if (edit == 2) read_old = (k >= rank) ? int'(k) + 1 : int'(k);
                  else read_old = int'(k);
                end
                if (t >= 2) begin
                  int unsigned k;
                  int source;
                  k = copy_order(t - 2, words, lead);
                  if (edit == 1) source = (k == rank) ? -1 : (k > rank) ? int'(k) - 1 : int'(k);
                  else if (edit == 2) source = (k >= rank) ? int'(k) + 1 : int'(k);
                  else source = int'(k);
                  if (source >= 0) begin
                    int size;
                    size = register_words.size();
                    if (size == 0 || !(register_words[size-1] == source ||
                        (size > 1 && register_words[size-2] == source))) begin
                      fail($sformatf("copy order: word %0d not in the register", source));
                    end else if (register_words[size-1] == source && read_slot[source] == int'(t) - 1)
                    begin
                      fail($sformatf("copy order: word %0d read in the slot directly ahead", source));
                    end
                  end
                  if (read_old >= 0 && ((old_bank + read_old) % 2) == ((new_bank + k) % 2)) begin
                    fail($sformatf("copy order: slot %0d of %0d words reads and writes one bank", t,
                                   words));
                  end
                end
                if (read_old >= 0) begin
                  register_words.push_back(read_old);
                  read_slot[read_old] = int'(t);
                end
              end
            end
          end
        end
      end
    end
    $display("copy orders checked: %0d cases", cases);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // commands: scenarios queue items, and one driver runs them
  typedef enum int unsigned {
    ItemRoute,
    ItemRandom,
    ItemDeleteAll,
    ItemCheck,
    ItemRefuse,
    ItemParity,
    ItemInPlace,
    ItemReset,
    ItemProbe
  } item_kind_e;

  // checks and settings between the commands of the trim cases
  typedef enum int unsigned {
    ProbeMaps,
    ProbeRootGone,
    ProbePoison,
    ProbeHeal,
    ProbeParityMark,
    ProbeParityCount,
    ProbeRange,
    ProbeReads,
    ProbeRefuseCleanups,
    ProbeCleanupsInPlace,
    ProbeHoldsNothing,
    ProbeForm,
    ProbeMark,
    ProbeSameNode,
    ProbeNoAlloc,
    ProbeFreed,
    ProbeFreeCount,
    ProbeChildAt
  } probe_e;

  typedef struct {
    item_kind_e   kind;
    opcode_e      opcode;
    vrf_t         vrf;
    family_e      family;
    int unsigned  len;
    logic [127:0] bits;
    result_t      result;
    bit           full_check;
    int unsigned  param;
    bit           ipv6;
    probe_e       probe;
    logic [63:0]  want_compact;
    logic [63:0]  want_wide;
  } item_t;

  item_t       items[$];
  int unsigned status_counts[status_e];
  int unsigned commands_run;
  int unsigned resets_done;
  int unsigned retried_deletes;
  int unsigned cleanups_seen;
  int unsigned cleanups_in_place;
  int unsigned trims_checked;

  function automatic route_cmd_t make_cmd(opcode_e opcode, vrf_t vrf, family_e family,
                                          int unsigned len, logic [127:0] bits, result_t result);
    route_cmd_t cmd = '0;
    cmd.opcode = opcode;
    cmd.cmd_id = 16'(commands_run);
    cmd.family = family;
    cmd.vrf = vrf;
    cmd.length = len_t'(len);
    cmd.result = (opcode == OpRouteAdd) ? result : '0;
    cmd.prefix = (family == FamIpv4) ? {96'b0, bits[127:96]} : bits;
    return cmd;
  endfunction

  function automatic item_t route_item(opcode_e opcode, vrf_t vrf, family_e family, int unsigned len,
                                       logic [127:0] bits, result_t result, bit full_check);
    item_t item;
    item.kind = ItemRoute;
    item.opcode = opcode;
    item.vrf = vrf;
    item.family = family;
    item.len = len;
    item.bits = top_bits(bits, len);
    item.result = result;
    item.full_check = full_check;
    item.param = 0;
    item.ipv6 = 0;
    item.probe = ProbeMaps;
    item.want_compact = '0;
    item.want_wide = '0;
    return item;
  endfunction

  function automatic void add(vrf_t vrf, family_e family, int unsigned len, logic [127:0] bits,
                              result_t result, bit full_check = 1);
    items.push_back(route_item(OpRouteAdd, vrf, family, len, bits, result, full_check));
  endfunction

  function automatic void delete_route(vrf_t vrf, family_e family, int unsigned len,
                                       logic [127:0] bits, bit full_check = 1);
    items.push_back(route_item(OpRouteDelete, vrf, family, len, bits, '0, full_check));
  endfunction

  function automatic void special(item_kind_e kind, int unsigned param = 0);
    item_t item = route_item(OpRouteAdd, '0, FamIpv4, 0, '0, '0, 1);
    item.kind = kind;
    item.param = param;
    items.push_back(item);
  endfunction

  function automatic void random_ops(int unsigned count, int unsigned add_percent, bit ipv6);
    for (int unsigned i = 0; i < count; i++) begin
      item_t item = route_item(OpRouteAdd, '0, FamIpv4, 0, '0, '0, 1);
      item.kind = ItemRandom;
      item.param = add_percent;
      item.ipv6 = ipv6;
      items.push_back(item);
    end
  endfunction

  function automatic void delete_all();
    special(ItemDeleteAll);
  endfunction

  // the command that an item stands for, chosen when it runs
  function automatic bit resolve(inout item_t item);
    case (item.kind)
      ItemRandom: begin
        vrf_t vrf = vrf_t'(rng.pick(1, 2));
        family_e family = item.ipv6 ? family_e'(rng.pick(0, 1)) : FamIpv4;
        int unsigned len = random_len(family);
        if (rng.chance(item.param) || (routes.size() == 0)) begin
          item = route_item(OpRouteAdd, vrf, family, len, random_bits(vrf, family, len),
                            result_t'(rng.rand32()), 1);
        end else if (rng.chance(92)) begin
          route_t r = routes[rng.pick(0, routes.size() - 1)];
          item = route_item(OpRouteDelete, r.vrf, r.family, r.len, r.bits, '0, 1);
        end else begin
          item = route_item(OpRouteDelete, vrf, family, len, random_bits(vrf, family, len), '0, 1);
        end
        return 1;
      end
      ItemDeleteAll: begin
        route_t r;
        if (routes.size() == 0) begin
          item.kind = ItemCheck;
          return 0;
        end
        special(ItemDeleteAll);
        items.insert(0, items.pop_back());
        r = routes[rng.pick(0, routes.size() - 1)];
        item = route_item(OpRouteDelete, r.vrf, r.family, r.len, r.bits, '0, routes.size() < 40);
        return 1;
      end
      ItemCheck: return 0;
      ItemProbe: begin
        run_probe(item);
        return 0;
      end
      default: return 1;
    endcase
  endfunction

  // parity tests: poison a word that the next command reads, through a copy, a read or its walk
  typedef enum int unsigned {
    PoisonCopy,
    PoisonRead,
    PoisonWalk
  } poison_e;

  mem_id_t     poisoned_mem;
  int unsigned poisoned_addr;

  function automatic bit poison_for(item_t item);
    vrf_entry_t entry = vrf_mem[{item.vrf, item.family}];
    root_node_t root = root_mem[entry.root_ptr];
    int unsigned position = field(item.bits, 0, 8);
    int unsigned where = root.wide_base[position>>6] +
        popcount(root.child_map & ~root.compact_map & below(position) & ~below(64 * (position >> 6)));
    wide_node_t wide = wide_m[0][where];
    if (!entry.root_valid || !root.child_map[position] || root.compact_map[position]) return 0;
    case (poison_e'(item.param))
      PoisonCopy: begin
        poisoned_mem = compact_mem(2);
        poisoned_addr = wide.compact_base;
      end
      PoisonRead: begin
        poisoned_mem = MemResult;
        poisoned_addr = wide.result_base >> 1;
      end
      default: begin
        poisoned_mem = MemRoot;
        poisoned_addr = entry.root_ptr;
      end
    endcase
    set_poison(1);
    return 1;
  endfunction

  function automatic void set_poison(bit bad);
    if (poisoned_mem == MemRoot) root_bad[poisoned_addr] = bad;
    else if (poisoned_mem == MemResult) result_bad[poisoned_addr] = bad;
    else compact_bad[poisoned_mem-MemCompactBase][poisoned_addr] = bad;
  endfunction

  // runs one command; reset_after > 0 resets the block that many cycles into it instead
  task automatic run_cmd(input route_cmd_t cmd, input int unsigned reset_after,
                         output status_e status, output logic [7:0] detail, output bit was_reset);
    longint unsigned start_cycle;
    slot_log.delete();
    was_reset = 0;
    @(negedge clk);
    route_valid = 1'b1;
    route = cmd;
    @(posedge clk);
    while (!route_ready) @(posedge clk);
    #1;
    route_valid = 1'b0;
    route = '0;
    start_cycle = cycle;
    status = StatusOk;
    detail = '0;
    while (1) begin
      @(posedge clk);
      if ((reset_after != 0) && (cycle - start_cycle >= 64'(reset_after))) begin
        rst_n = 1'b0;
        route_valid = 1'b0;
        repeat (3) @(posedge clk);
        reset_models();
        @(negedge clk);
        rst_n = 1'b1;
        was_reset = 1;
        resets_done++;
        return;
      end
      if (route_done) break;
      if (cycle - start_cycle > 64'(CmdTimeout)) begin
        fail($sformatf("command %0d did not complete", commands_run));
        return;
      end
    end
    status = route_status;
    detail = route_detail;
    if ((status == StatusOk) && (commit_admit > cycle)) begin
      fail($sformatf("command %0d completed before its commit entered the pipeline", commits_seen));
    end
    total_cycles += cycle - start_cycle;
    if (cycle - start_cycle > max_cycles) max_cycles = cycle - start_cycle;
    repeat (2) @(posedge clk);
    // the cleanups that the command leaves run before the tables are checked
    while (!route_ready || cleanup_busy) @(posedge clk);
    repeat (2) @(posedge clk);
    check_cleanup_slots();
  endtask

  function automatic void reset_models();
    for (int unsigned p = 0; p < NumRet; p++) ret_queue[p].delete();
    last_admit = cycle;
    reads_in_flight = 0;
    clear_memories();
    reset_allocator();
    routes.delete();
    in_place_seen.delete();
    slot_log.delete();
    cleanup_log.delete();
  endfunction

  // outcome of a command: reference, status and checks
  function automatic void finish(item_t item, route_cmd_t cmd, status_e status, logic [7:0] detail,
                                 int unsigned starts);
    string name = $sformatf("command %0d (%s vrf %0d family %0d /%0d %h)", commands_run,
                            (cmd.opcode == OpRouteAdd) ? "add" : "delete", cmd.vrf, cmd.family,
                            cmd.length, cmd.prefix);
    int found = find_route(item.vrf, item.family, item.len, item.bits);
    status_e expect_status = ((cmd.opcode == OpRouteDelete) && (found < 0)) ? StatusNotFound :
        StatusOk;
    if (item.kind == ItemRefuse) expect_status = StatusNoMemory;
    if (item.kind == ItemParity) expect_status = StatusParity;
    if (verbose) $display("%0d: %s -> %s, %0d slots", cycle, name, status.name(), slot_log.size());
    commands_run++;
    if (status_counts.exists(status)) status_counts[status]++;
    else status_counts[status] = 1;
    if (status != expect_status) begin
      fail($sformatf("%s completed %s, expected %s", name, status.name(), expect_status.name()));
    end
    if (cmd_open) fail($sformatf("%s left its command open", name));
    if (reads_in_flight != 0) fail($sformatf("%s completed with reads in flight", name));
    check_slots(name, slot_log);
    case (item.kind)
      ItemRefuse: begin
        if ((status == StatusNoMemory) && (detail == 0)) fail("NO_MEMORY without a memory id");
        refuse_at = -1;
      end
      ItemParity: begin
        if (detail != 8'(poisoned_mem)) begin
          fail($sformatf("PARITY names memory %0d, expected %0d", detail, poisoned_mem));
        end
        set_poison(0);
      end
      ItemInPlace: begin
        refuse_at = -1;
        if (starts_seen - starts < 2) fail("the delete did not run again in place");
      end
      default: ;
    endcase
    // a delete that failed still leaves the reference, so that a failing run ends
    if ((status == StatusOk) || ((cmd.opcode == OpRouteDelete) && (found >= 0))) begin
      if (cmd.opcode == OpRouteAdd) begin
        if (found >= 0) routes[found].result = item.result;
        else begin
          routes.push_back('{vrf: item.vrf, family: item.family, len: item.len, bits: item.bits,
                             result: item.result});
        end
      end else if (found >= 0) begin
        routes.delete(found);
      end
    end
    // a delete retried after a refused allocation runs in place
    if ((cmd.opcode == OpRouteDelete) && (starts_seen - starts > 1)) begin
      in_place_seen[{item.vrf, item.family}] = 1;
      retried_deletes++;
    end
    if (item.full_check) begin
      check_tables(name);
      check_lookups(24);
    end
  endfunction

  task automatic drive();
    while (items.size() != 0) begin
      item_t item = items.pop_front();
      route_cmd_t cmd;
      status_e status;
      logic [7:0] detail;
      bit was_reset;
      int unsigned starts = starts_seen;
      int unsigned reset_after = 0;
      bit random_item = item.kind == ItemRandom;
      if (!resolve(item)) begin
        if (item.kind != ItemProbe) begin
          check_tables("check");
          check_lookups(200);
        end
        continue;
      end
      case (item.kind)
        ItemRefuse: refuse_at = int'(item.param);
        ItemInPlace: refuse_at = 1;
        default: ;
      endcase
      refuse_node = random_item && (item.opcode == OpRouteDelete) && rng.chance(in_place_percent);
      case (item.kind)
        ItemParity: begin
          if (!poison_for(item)) fail("parity test set-up did not give a wide node");
        end
        ItemReset: begin
          vrf_t vrf = vrf_t'(rng.pick(1, 2));
          int unsigned len = random_len(FamIpv4);
          item = route_item(OpRouteAdd, vrf, FamIpv4, len, random_bits(vrf, FamIpv4, len), 15'h1, 1);
          item.kind = ItemReset;
          reset_after = rng.pick(1, 300);
        end
        default: ;
      endcase
      cmd = make_cmd(item.opcode, item.vrf, item.family, item.len, item.bits, item.result);
      run_cmd(cmd, reset_after, status, detail, was_reset);
      refuse_node = 0;
      if (!was_reset) finish(item, cmd, status, detail, starts);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // probes of the trim cases

  // the node at a depth of a path, as a lookup reaches it
  function automatic bit node_at(vrf_t vrf, family_e family, int unsigned depth, logic [127:0] bits,
                                 output bit compact, output int unsigned addr);
    vrf_entry_t entry = vrf_mem[{vrf, family}];
    root_node_t root;
    int unsigned position;
    compact = 0;
    addr = entry.root_ptr;
    if (!entry.root_valid) return 0;
    if (depth == 0) return 1;
    root = root_mem[entry.root_ptr];
    position = field(bits, 0, 8);
    if (!root.child_map[position]) return 0;
    child_of_wide(root.child_map, root.compact_map, 64 * (position >> 6), position,
                  root.compact_base[position>>6], root.wide_base[position>>6], compact, addr);
    for (int unsigned d = 1; d < depth; d++) begin
      int unsigned stage = stage_of(d);
      int unsigned chunk_value = field(bits, offset_of(d), 6);
      if (compact || is_form(d, compact, addr)) begin
        compact_chain_t chain = word_at(d, compact, addr);
        if ((chain.kind != CompactChain) || (chain.child_pos != chunk_value)) return 0;
        compact = chain.child_compact;
        addr = chain.child_ptr;
      end else begin
        wide_node_t wide = wide_m[stage-1][addr];
        if (!wide.child_map[chunk_value]) return 0;
        child_of_wide(256'(wide.child_map), 256'(wide.compact_map), 0, chunk_value,
                      wide.compact_base, wide.wide_base, compact, addr);
      end
    end
    return 1;
  endfunction

  // child maps and array bases of a wide node, or of the root chunk of the path
  function automatic void node_arrays(item_t item, output logic [63:0] compact_children,
                                      output logic [63:0] wide_children, output int unsigned compact_base,
                                      output int unsigned wide_base, output bit found);
    bit compact;
    int unsigned addr;
    compact_children = '0;
    wide_children = '0;
    compact_base = 0;
    wide_base = 0;
    found = node_at(item.vrf, item.family, item.len, item.bits, compact, addr) && !compact &&
        ((item.len == 0) || !is_form(item.len, compact, addr));
    if (!found) return;
    if (item.len == 0) begin
      root_node_t root = root_mem[addr];
      int unsigned c = field(item.bits, 0, 8) >> 6;
      compact_children = root.child_map[64*c+:64] & root.compact_map[64*c+:64];
      wide_children = root.child_map[64*c+:64] & ~root.compact_map[64*c+:64];
      compact_base = root.compact_base[c];
      wide_base = root.wide_base[c];
    end else begin
      wide_node_t wide = wide_m[stage_of(item.len)-1][addr];
      compact_children = wide.child_map & wide.compact_map;
      wide_children = wide.child_map & ~wide.compact_map;
      compact_base = wide.compact_base;
      wide_base = wide.wide_base;
    end
  endfunction

  // memory of the children of a node at a depth: 0 the compact array, 1 the wide array
  function automatic mem_id_t arr_mem_of(int unsigned arr, int unsigned depth);
    return (arr == 0) ? compact_mem(stage_of(depth + 1)) : wide_mem(stage_of(depth + 1));
  endfunction

  int unsigned forms_checked;
  int unsigned parity_mark;
  int unsigned range_first;
  int unsigned range_words;
  int unsigned cleanups_mark;
  int unsigned mark_base[2];
  int unsigned mark_addr;
  int unsigned mark_allocs;

  function automatic void run_probe(item_t item);
    logic [63:0] compact_children;
    logic [63:0] wide_children;
    int unsigned compact_base;
    int unsigned wide_base;
    bit found;
    bit compact;
    int unsigned addr;
    string where = $sformatf("probe %s of vrf %0d family %0d depth %0d %h", item.probe.name(),
                             item.vrf, item.family, item.len, item.bits);
    case (item.probe)
      ProbeMaps: begin
        node_arrays(item, compact_children, wide_children, compact_base, wide_base, found);
        if (!found) fail($sformatf("%s: no wide node or root there", where));
        else if ((compact_children != item.want_compact) || (wide_children != item.want_wide))
          fail($sformatf("%s: compact children %h and wide children %h, expected %h and %h", where,
                         compact_children, wide_children, item.want_compact, item.want_wide));
        else if (((compact_children == '0) && (compact_base != 0)) ||
                 ((wide_children == '0) && (wide_base != 0)))
          fail($sformatf("%s: the base of an empty array is not 0", where));
        else trims_checked++;
      end
      ProbeRootGone: begin
        vrf_entry_t entry = vrf_mem[{item.vrf, item.family}];
        if (entry.root_valid) fail($sformatf("%s: the root word is still valid", where));
        else trims_checked++;
      end
      // bad parity in the compact child of a node at a position given in param
      ProbePoison, ProbeHeal: begin
        item_t child = item;
        child.len = item.len + 1;
        child.bits = item.bits | ((128'(item.param) << 122) >> offset_of(item.len));
        if (!node_at(child.vrf, child.family, child.len, child.bits, compact, addr) || !compact)
          fail($sformatf("%s: no compact child at %0d", where, item.param));
        else compact_bad[stage_of(child.len)-1][addr] = (item.probe == ProbePoison);
      end
      ProbeParityMark: parity_mark = update_parity_events;
      ProbeParityCount: begin
        if (update_parity_events - parity_mark != item.param)
          fail($sformatf("%s: %0d update parity events, expected %0d", where,
                         update_parity_events - parity_mark, item.param));
        else trims_checked++;
      end
      // the words of the root chunk's compact array, which a trim may read and no other word
      ProbeRange: begin
        node_arrays(item, compact_children, wide_children, compact_base, wide_base, found);
        range_first = compact_base;
        range_words = popcount(256'(compact_children));
      end
      ProbeReads: begin
        int unsigned reads = 0;
        foreach (slot_log[i]) begin
          if (slot_log[i].op.rd_en && (slot_log[i].op.rd_mem == compact_mem(1))) begin
            reads++;
            if ((slot_log[i].op.rd_addr < range_first) ||
                (slot_log[i].op.rd_addr >= range_first + range_words))
              fail($sformatf("%s: read of word %0d outside the chunk's array at %0d of %0d words",
                             where, slot_log[i].op.rd_addr, range_first, range_words));
          end
        end
        if (reads != item.param)
          fail($sformatf("%s: %0d reads of the chunk's array, expected %0d", where, reads, item.param));
        else trims_checked++;
      end
      ProbeRefuseCleanups: begin
        refuse_cleanup = (item.param != 0);
        cleanups_mark = cleanups_in_place;
      end
      ProbeCleanupsInPlace: begin
        if (cleanups_in_place - cleanups_mark != item.param)
          fail($sformatf("%s: %0d cleanups ran again in place, expected %0d", where,
                         cleanups_in_place - cleanups_mark, item.param));
        else trims_checked++;
      end
      // a compact word in the wide slot of a node: param is its kind, want_compact[7:0] the tail
      // length, the chain's child position or the leaf's prefix count
      ProbeForm: begin
        if (!node_at(item.vrf, item.family, item.len, item.bits, compact, addr) ||
            !is_form(item.len, compact, addr)) begin
          fail($sformatf("%s: no form there", where));
        end else begin
          logic [CompactWordWidth-1:0] word = word_at(item.len, compact, addr);
          compact_tail_t tail = compact_tail_t'(word);
          compact_chain_t chain = compact_chain_t'(word);
          compact_leaf_t leaf = compact_leaf_t'(word);
          int unsigned detail = (tail.kind == CompactTail) ? 32'(tail.tail_len) :
              (tail.kind == CompactChain) ? 32'(chain.child_pos) :
              32'(leaf.pos0 != 0) + 32'(leaf.pos1 != 0);
          if ((32'(tail.kind) != item.param) || (detail != 32'(item.want_compact[7:0])))
            fail($sformatf("%s: form of kind %0d and detail %0d, expected %0d and %0d", where,
                           tail.kind, detail, item.param, item.want_compact[7:0]));
          else forms_checked++;
        end
      end
      // the arrays and address of a wide node, and the allocations made in place so far
      ProbeMark: begin
        node_arrays(item, compact_children, wide_children, compact_base, wide_base, found);
        if (!found) fail($sformatf("%s: no wide node or root there", where));
        void'(node_at(item.vrf, item.family, item.len, item.bits, compact, addr));
        mark_base[0] = compact_base;
        mark_base[1] = wide_base;
        mark_addr = addr;
        mark_allocs = in_place_allocs;
      end
      ProbeSameNode: begin
        if (!node_at(item.vrf, item.family, item.len, item.bits, compact, addr) || compact ||
            (addr != mark_addr))
          fail($sformatf("%s: the node left its slot at %0d", where, mark_addr));
        else forms_checked++;
      end
      ProbeNoAlloc: begin
        if (in_place_allocs != mark_allocs)
          fail($sformatf("%s: %0d allocations in place", where, in_place_allocs - mark_allocs));
        else forms_checked++;
      end
      // a run of the marked node's array (param 0 compact, 1 wide) at want_compact words from its
      // base, of want_wide words, freed by the last command
      ProbeFreed: begin
        mem_id_t mem = arr_mem_of(item.param, item.len);
        int unsigned first = mark_base[item.param] + 32'(item.want_compact);
        bit seen = 0;
        foreach (free_log[i]) begin
          if ((free_log[i].mem == mem) && (free_log[i].addr == first) &&
              (free_log[i].size == 32'(item.want_wide))) seen = 1;
        end
        if (!seen) fail($sformatf("%s: no free of %0d words at %0d in memory %0d", where,
                                  item.want_wide, first, mem));
        else forms_checked++;
      end
      ProbeFreeCount: begin
        mem_id_t mem = arr_mem_of(item.param, item.len);
        int unsigned count = 0;
        foreach (free_log[i]) if (free_log[i].mem == mem) count++;
        if (count != 32'(item.want_compact))
          fail($sformatf("%s: %0d frees in memory %0d, expected %0d", where, count, mem,
                         item.want_compact));
        else forms_checked++;
      end
      // the form chain's child at want_compact words from the marked base of array param
      ProbeChildAt: begin
        if (!node_at(item.vrf, item.family, item.len, item.bits, compact, addr) ||
            !is_form(item.len, compact, addr)) begin
          fail($sformatf("%s: no form there", where));
        end else begin
          compact_chain_t chain = compact_chain_t'(word_at(item.len, compact, addr));
          if ((chain.kind != CompactChain) || (chain.child_compact != (item.param == 0)) ||
              (32'(chain.child_ptr) != mark_base[item.param] + 32'(item.want_compact)))
            fail($sformatf("%s: chain %h, child expected at %0d", where, chain,
                           mark_base[item.param] + 32'(item.want_compact)));
          else forms_checked++;
        end
      end
      // a wide word that holds nothing, left where the node was
      ProbeHoldsNothing: begin
        if (!node_at(item.vrf, item.family, item.len, item.bits, compact, addr) || compact) begin
          fail($sformatf("%s: no wide node there", where));
        end else begin
          wide_node_t wide = wide_m[stage_of(item.len)-1][addr];
          if ((wide.child_map != '0) || (wide.internal_map != '0) || (wide.compact_base != '0) ||
              (wide.wide_base != '0) || (wide.result_base != '0))
            fail($sformatf("%s: the wide word holds %h", where, wide));
          else trims_checked++;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void probe(probe_e kind, vrf_t vrf, family_e family, int unsigned depth,
                                logic [127:0] bits, int unsigned param = 0,
                                logic [63:0] want_compact = '0, logic [63:0] want_wide = '0);
    item_t item = route_item(OpRouteAdd, vrf, family, 0, bits, '0, 1);
    item.kind = ItemProbe;
    item.probe = kind;
    item.bits = bits;
    item.len = depth;
    item.param = param;
    item.want_compact = want_compact;
    item.want_wide = want_wide;
    items.push_back(item);
  endfunction

  function automatic void delete_in_place(vrf_t vrf, family_e family, int unsigned len,
                                          logic [127:0] bits, bit full_check = 1);
    item_t item = route_item(OpRouteDelete, vrf, family, len, bits, '0, full_check);
    item.kind = ItemInPlace;
    items.push_back(item);
  endfunction

  function automatic logic [127:0] v4(int unsigned a, int unsigned b);
    return {8'(a), 8'(b), 112'b0};
  endfunction

  // Trims of emptied end children. An in-place delete leaves empty leaves below a word that holds
  // something, and an add that makes the top child wide moves it out of the compact array, so that
  // the empty leaves are left at its end for the next delete to trim.
  function automatic void directed_trims();
    logic [127:0] six;
    // cleanups are refused in canonical shape throughout, as in a full memory
    probe(ProbeRefuseCleanups, 0, FamIpv4, 0, '0, 1);
    // under a wide node: stopped by a word above, then a trim that reads above and below
    add(0, FamIpv4, 8, v4(10, 0), 15'h100);
    for (int unsigned q = 1; q <= 4; q++) add(0, FamIpv4, 16, v4(10, q << 2), 15'(q), 0);
    add(0, FamIpv4, 16, v4(10, 20), 15'h105, 0);
    add(0, FamIpv4, 17, v4(10, 20), 15'h106);
    delete_in_place(0, FamIpv4, 16, v4(10, 8));
    probe(ProbeMaps, 0, FamIpv4, 1, v4(10, 0), 0, 64'h3E, 64'h00);
    delete_in_place(0, FamIpv4, 16, v4(10, 16));
    add(0, FamIpv4, 18, v4(10, 20), 15'h107);
    probe(ProbeMaps, 0, FamIpv4, 1, v4(10, 0), 0, 64'h1E, 64'h20);
    delete_in_place(0, FamIpv4, 16, v4(10, 12));
    probe(ProbeMaps, 0, FamIpv4, 1, v4(10, 0), 0, 64'h02, 64'h20);

    // a canonical delete of the top child trims the empty leaves below it, with no allocation
    add(0, FamIpv4, 8, v4(11, 0), 15'h110);
    for (int unsigned q = 1; q <= 4; q++) add(0, FamIpv4, 16, v4(11, q << 2), 15'(q), 0);
    delete_in_place(0, FamIpv4, 16, v4(11, 8));
    delete_in_place(0, FamIpv4, 16, v4(11, 12));
    delete_route(0, FamIpv4, 16, v4(11, 16));
    probe(ProbeMaps, 0, FamIpv4, 1, v4(11, 0), 0, 64'h02, 64'h00);

    // a bad word met by a trim holds something: the delete completes and the error is reported
    add(0, FamIpv4, 8, v4(12, 0), 15'h120);
    for (int unsigned q = 1; q <= 4; q++) add(0, FamIpv4, 16, v4(12, q << 2), 15'(q), 0);
    add(0, FamIpv4, 16, v4(12, 20), 15'h125, 0);
    add(0, FamIpv4, 17, v4(12, 20), 15'h126);
    delete_in_place(0, FamIpv4, 16, v4(12, 8));
    delete_in_place(0, FamIpv4, 16, v4(12, 16));
    add(0, FamIpv4, 18, v4(12, 20), 15'h127);
    probe(ProbePoison, 0, FamIpv4, 1, v4(12, 0), 2);
    probe(ProbeParityMark, 0, FamIpv4, 1, v4(12, 0));
    delete_in_place(0, FamIpv4, 16, v4(12, 12), 0);
    probe(ProbeParityCount, 0, FamIpv4, 1, v4(12, 0), 1);
    probe(ProbeHeal, 0, FamIpv4, 1, v4(12, 0), 2);
    probe(ProbeMaps, 0, FamIpv4, 1, v4(12, 0), 0, 64'h06, 64'h20);

    // under a root chunk: the reads stay in the array of the chunk, between its neighbours
    add(0, FamIpv6, 16, 128'h3F00 << 112, 15'h13F);
    add(0, FamIpv6, 16, 128'h8000 << 112, 15'h180);
    for (int unsigned p = 65; p <= 67; p++) add(0, FamIpv6, 16, 128'(p) << 120, 15'(p), 0);
    add(0, FamIpv6, 8, 128'h44 << 120, 15'h144, 0);
    add(0, FamIpv6, 9, 128'h44 << 120, 15'h145);
    delete_in_place(0, FamIpv6, 16, 128'h42 << 120);
    delete_in_place(0, FamIpv6, 16, 128'h43 << 120);
    add(0, FamIpv6, 10, 128'h44 << 120, 15'h146);
    probe(ProbeMaps, 0, FamIpv6, 0, 128'h41 << 120, 0, 64'h0E, 64'h10);
    probe(ProbeRange, 0, FamIpv6, 0, 128'h41 << 120);
    delete_in_place(0, FamIpv6, 16, 128'h41 << 120);
    probe(ProbeReads, 0, FamIpv6, 0, 128'h41 << 120, 2);
    probe(ProbeMaps, 0, FamIpv6, 0, 128'h41 << 120, 0, 64'h00, 64'h10);
    probe(ProbeMaps, 0, FamIpv6, 0, 128'h3F << 120, 0, 64'h8000_0000_0000_0000, 64'h00);
    probe(ProbeMaps, 0, FamIpv6, 0, 128'h80 << 120, 0, 64'h01, 64'h00);

    // A cleanup refused in its canonical shape runs in place: twice with nothing to trim, then
    // trimming the wide node that the delete before it left with nothing. The node keeps two
    // children by its maps until the last delete, so it never takes a compact shape.
    six = 128'h06 << 120;
    add(0, FamIpv6, 16, 128'h0504 << 112, 15'h154, 0);
    add(0, FamIpv6, 16, 128'h0508 << 112, 15'h158, 0);
    add(0, FamIpv6, 16, 128'h0604 << 112, 15'h164, 0);
    add(0, FamIpv6, 16, 128'h0608 << 112, 15'h168, 0);
    add(0, FamIpv6, 16, 128'h060C << 112, 15'h16C);
    probe(ProbeMaps, 0, FamIpv6, 0, six, 0, 64'h8000_0000_0000_0000, 64'h60);
    probe(ProbeRefuseCleanups, 0, FamIpv6, 0, six, 1);
    delete_in_place(0, FamIpv6, 16, 128'h0604 << 112);
    probe(ProbeCleanupsInPlace, 0, FamIpv6, 0, six, 1);
    probe(ProbeMaps, 0, FamIpv6, 1, six, 0, 64'h0E, 64'h00);
    probe(ProbeRefuseCleanups, 0, FamIpv6, 0, six, 1);
    delete_in_place(0, FamIpv6, 16, 128'h0608 << 112);
    probe(ProbeCleanupsInPlace, 0, FamIpv6, 0, six, 1);
    probe(ProbeMaps, 0, FamIpv6, 1, six, 0, 64'h0E, 64'h00);
    probe(ProbeRefuseCleanups, 0, FamIpv6, 0, six, 1);
    delete_in_place(0, FamIpv6, 16, 128'h060C << 112);
    probe(ProbeCleanupsInPlace, 0, FamIpv6, 0, six, 1);
    probe(ProbeMaps, 0, FamIpv6, 0, six, 0, 64'h8000_0000_0000_0000, 64'h20);

    // a root that a trim in place leaves with nothing goes, and its vrf entry is the commit
    add(3, FamIpv4, 16, v4(20, 0), 15'h200, 0);
    add(3, FamIpv4, 16, v4(21, 0), 15'h210, 0);
    add(3, FamIpv4, 8, v4(22, 0), 15'h220, 0);
    add(3, FamIpv4, 9, v4(22, 0), 15'h221);
    delete_in_place(3, FamIpv4, 16, v4(21, 0));
    add(3, FamIpv4, 10, v4(22, 0), 15'h222);
    delete_in_place(3, FamIpv4, 8, v4(22, 0));
    delete_in_place(3, FamIpv4, 9, v4(22, 0));
    delete_route(3, FamIpv4, 10, v4(22, 0));
    probe(ProbeMaps, 3, FamIpv4, 0, v4(20, 0), 0, 64'h30_0000, 64'h00);
    delete_in_place(3, FamIpv4, 16, v4(20, 0));
    probe(ProbeRootGone, 3, FamIpv4, 0, v4(20, 0));

    // A wide node below the top of its root chunk's array loses its three results in place. The
    // last delete leaves it holding nothing, so it keeps its word and format, and the cleanup
    // refused in canonical shape trims nothing.
    for (int unsigned a = 29; a <= 31; a++) begin
      for (int unsigned len = 8; len <= 10; len++) begin
        add(2, FamIpv4, len, v4(a, 0), 15'(a * 4 + len), 0);
      end
    end
    probe(ProbeMaps, 2, FamIpv4, 0, v4(30, 0), 0, 64'h00, 64'hE000_0000);
    delete_in_place(2, FamIpv4, 8, v4(30, 0));
    delete_in_place(2, FamIpv4, 10, v4(30, 0));
    probe(ProbeRefuseCleanups, 2, FamIpv4, 0, v4(30, 0), 1);
    delete_in_place(2, FamIpv4, 9, v4(30, 0));
    probe(ProbeCleanupsInPlace, 2, FamIpv4, 0, v4(30, 0), 1);
    probe(ProbeHoldsNothing, 2, FamIpv4, 1, v4(30, 0));
    probe(ProbeMaps, 2, FamIpv4, 0, v4(30, 0), 0, 64'h00, 64'hE000_0000);
    // with cleanups served, the cleanup removes the emptied node from the array
    probe(ProbeRefuseCleanups, 0, FamIpv4, 0, '0, 0);
    delete_in_place(2, FamIpv4, 9, v4(29, 0));
    delete_in_place(2, FamIpv4, 8, v4(29, 0));
    delete_in_place(2, FamIpv4, 10, v4(29, 0));
    probe(ProbeMaps, 2, FamIpv4, 0, v4(29, 0), 0, 64'h00, 64'hC000_0000);
    delete_all();
  endfunction

  function automatic logic [127:0] v4x(int unsigned a, int unsigned b, int unsigned c);
    return {8'(a), 8'(b), 8'(c), 104'b0};
  endfunction

  // Deletes run in place that leave nodes of wide slots as forms, and adds into forms. The kinds,
  // lengths, positions and runs expected follow the rules for deletes in place, and every node
  // is checked against the reference after each command.
  function automatic void directed_forms();
    logic [127:0] n10 = top_bits(128'h2001_0DB8_4242_4243 << 64, 62);
    logic [127:0] n11 = top_bits(128'h2001_0DB8_9999_0001_C000 << 48, 68);
    int unsigned trimmed[6] = '{80, 81, 82, 84, 85, 86};

    // under a chain: the wide node keeps one tail child, which rises into it
    add(0, FamIpv4, 8, v4(40, 0), 15'h400, 0);
    add(0, FamIpv4, 24, v4x(40, 16, 16), 15'h401, 0);
    add(0, FamIpv4, 26, v4x(40, 16, 32), 15'h402);
    probe(ProbeMark, 0, FamIpv4, 2, v4(40, 16));
    delete_in_place(0, FamIpv4, 24, v4x(40, 16, 16));
    probe(ProbeForm, 0, FamIpv4, 2, v4(40, 16), 2, 12);
    probe(ProbeSameNode, 0, FamIpv4, 2, v4(40, 16));
    probe(ProbeNoAlloc, 0, FamIpv4, 2, v4(40, 16));
    probe(ProbeFreed, 0, FamIpv4, 2, v4(40, 16), 0, 0, 2);
    // adds into the form tail: a chain over the tail, then a wide node, in the same slot
    add(0, FamIpv4, 16, v4(40, 16), 15'h403);
    probe(ProbeForm, 0, FamIpv4, 2, v4(40, 16), 1, 2);
    probe(ProbeSameNode, 0, FamIpv4, 2, v4(40, 16));
    add(0, FamIpv4, 24, v4x(40, 16, 48), 15'h404);
    probe(ProbeMaps, 0, FamIpv4, 2, v4(40, 16), 0, 64'h0C, 64'h00);
    probe(ProbeSameNode, 0, FamIpv4, 2, v4(40, 16));

    // under a root chunk: a result deleted leaves a leaf with its results inline, and an add
    // makes it wide again in its slot
    for (int unsigned len = 8; len <= 10; len++) add(0, FamIpv4, len, v4(50, 0), 15'(500 + len), 0);
    probe(ProbeMark, 0, FamIpv4, 1, v4(50, 0));
    delete_in_place(0, FamIpv4, 10, v4(50, 0));
    probe(ProbeForm, 0, FamIpv4, 1, v4(50, 0), 0, 2);
    probe(ProbeSameNode, 0, FamIpv4, 1, v4(50, 0));
    probe(ProbeNoAlloc, 0, FamIpv4, 1, v4(50, 0));
    add(0, FamIpv4, 11, v4(50, 0), 15'h511);
    probe(ProbeMaps, 0, FamIpv4, 1, v4(50, 0), 0, 64'h00, 64'h00);
    probe(ProbeSameNode, 0, FamIpv4, 1, v4(50, 0));

    // chains kept in place: the removed child below the kept one, above it, and in the other
    // array, which leaves the kept child a single word
    add(0, FamIpv4, 8, v4(60, 0), 15'h600, 0);
    add(0, FamIpv4, 16, v4(60, 4), 15'h601, 0);
    add(0, FamIpv4, 16, v4(60, 8), 15'h602);
    probe(ProbeMark, 0, FamIpv4, 1, v4(60, 0));
    delete_in_place(0, FamIpv4, 16, v4(60, 4));
    probe(ProbeForm, 0, FamIpv4, 1, v4(60, 0), 1, 2);
    probe(ProbeChildAt, 0, FamIpv4, 1, v4(60, 0), 0, 1);
    probe(ProbeFreed, 0, FamIpv4, 1, v4(60, 0), 0, 0, 1);
    probe(ProbeFreeCount, 0, FamIpv4, 1, v4(60, 0), 0, 1);
    probe(ProbeNoAlloc, 0, FamIpv4, 1, v4(60, 0));
    add(0, FamIpv4, 8, v4(61, 0), 15'h610, 0);
    add(0, FamIpv4, 16, v4(61, 4), 15'h611, 0);
    add(0, FamIpv4, 16, v4(61, 8), 15'h612);
    probe(ProbeMark, 0, FamIpv4, 1, v4(61, 0));
    delete_in_place(0, FamIpv4, 16, v4(61, 8));
    probe(ProbeForm, 0, FamIpv4, 1, v4(61, 0), 1, 1);
    probe(ProbeChildAt, 0, FamIpv4, 1, v4(61, 0), 0, 0);
    probe(ProbeFreed, 0, FamIpv4, 1, v4(61, 0), 0, 1, 1);
    probe(ProbeFreeCount, 0, FamIpv4, 1, v4(61, 0), 0, 1);
    add(0, FamIpv4, 8, v4(62, 0), 15'h620, 0);
    add(0, FamIpv4, 16, v4(62, 4), 15'h621, 0);
    for (int unsigned len = 14; len <= 16; len++) add(0, FamIpv4, len, v4(62, 8), 15'(620 + len), 0);
    probe(ProbeMark, 0, FamIpv4, 1, v4(62, 0));
    delete_in_place(0, FamIpv4, 16, v4(62, 4));
    probe(ProbeForm, 0, FamIpv4, 1, v4(62, 0), 1, 2);
    probe(ProbeChildAt, 0, FamIpv4, 1, v4(62, 0), 1, 0);
    probe(ProbeFreed, 0, FamIpv4, 1, v4(62, 0), 0, 0, 1);
    probe(ProbeFreeCount, 0, FamIpv4, 1, v4(62, 0), 0, 1);
    probe(ProbeFreeCount, 0, FamIpv4, 1, v4(62, 0), 1, 0);

    // a chain kept over a chain, and a tail rising into it from below
    add(0, FamIpv4, 16, v4(70, 4), 15'h701, 0);
    add(0, FamIpv4, 14, v4(70, 8), 15'h702, 0);
    add(0, FamIpv4, 24, v4x(70, 8, 16), 15'h703);
    probe(ProbeMark, 0, FamIpv4, 1, v4(70, 0));
    delete_in_place(0, FamIpv4, 16, v4(70, 4));
    probe(ProbeForm, 0, FamIpv4, 1, v4(70, 0), 1, 2);
    probe(ProbeChildAt, 0, FamIpv4, 1, v4(70, 0), 0, 1);
    delete_in_place(0, FamIpv4, 24, v4x(70, 8, 16));
    probe(ProbeForm, 0, FamIpv4, 1, v4(70, 0), 2, 6);
    probe(ProbeSameNode, 0, FamIpv4, 1, v4(70, 0));
    probe(ProbeFreed, 0, FamIpv4, 1, v4(70, 0), 0, 1, 1);

    // Trims of a root chunk meeting forms: one that holds a leaf is kept by a trim in place, and
    // one that holds the empty leaf is cut with the node above it. The last delete trims in its
    // canonical shape, which allocates nothing, so it never runs in place.
    foreach (trimmed[i]) begin
      for (int unsigned len = 8; len <= 10; len++) begin
        if (i < 3) add(0, FamIpv4, len, v4(trimmed[i], 0), 15'(trimmed[i] * 4 + len), 0);
      end
    end
    delete_in_place(0, FamIpv4, 10, v4(81, 0));
    probe(ProbeForm, 0, FamIpv4, 1, v4(81, 0), 0, 2);
    for (int unsigned len = 10; len >= 8; len--) delete_in_place(0, FamIpv4, len, v4(82, 0));
    probe(ProbeMaps, 0, FamIpv4, 0, v4(80, 0), 0, 64'h00, 64'h3_0040);
    foreach (trimmed[i]) begin
      for (int unsigned len = 8; len <= 10; len++) begin
        if (i >= 3) add(0, FamIpv4, len, v4(trimmed[i], 0), 15'(trimmed[i] * 4 + len), 0);
      end
    end
    probe(ProbeRefuseCleanups, 0, FamIpv4, 0, '0, 1);
    for (int unsigned len = 10; len >= 8; len--) delete_in_place(0, FamIpv4, len, v4(85, 0));
    probe(ProbeForm, 0, FamIpv4, 1, v4(85, 0), 0, 0);
    for (int unsigned len = 10; len >= 9; len--) delete_in_place(0, FamIpv4, len, v4(86, 0));
    delete_route(0, FamIpv4, 8, v4(86, 0));
    probe(ProbeMaps, 0, FamIpv4, 0, v4(80, 0), 0, 64'h00, 64'h13_0040);
    probe(ProbeRefuseCleanups, 0, FamIpv4, 0, '0, 0);

    // the sibling read finds a form tail in the wide array, and it rises
    add(0, FamIpv4, 16, v4(90, 4), 15'h901, 0);
    for (int unsigned len = 14; len <= 16; len++) add(0, FamIpv4, len, v4(90, 8), 15'(900 + len), 0);
    delete_in_place(0, FamIpv4, 16, v4(90, 8));
    probe(ProbeForm, 0, FamIpv4, 2, v4(90, 8), 0, 2);
    delete_in_place(0, FamIpv4, 15, v4(90, 8));
    probe(ProbeForm, 0, FamIpv4, 2, v4(90, 8), 2, 0);
    probe(ProbeMark, 0, FamIpv4, 1, v4(90, 0));
    delete_in_place(0, FamIpv4, 16, v4(90, 4));
    probe(ProbeForm, 0, FamIpv4, 1, v4(90, 0), 2, 6);
    probe(ProbeFreed, 0, FamIpv4, 1, v4(90, 0), 0, 0, 1);
    probe(ProbeFreed, 0, FamIpv4, 1, v4(90, 0), 1, 0, 1);

    // A wide node that a trim left over one child keeps its format when a delete in place empties
    // it, and the root chunk trims it. The last canonical attempt is refused in the copy of the
    // chunk's wide array.
    probe(ProbeRefuseCleanups, 0, FamIpv4, 0, '0, 1);
    for (int unsigned q = 1; q <= 3; q++) add(0, FamIpv4, 16, v4(100, q << 2), 15'(1000 + q), q == 3);
    delete_in_place(0, FamIpv4, 16, v4(100, 8));
    delete_route(0, FamIpv4, 16, v4(100, 12));
    probe(ProbeMaps, 0, FamIpv4, 1, v4(100, 0), 0, 64'h02, 64'h00);
    delete_in_place(0, FamIpv4, 16, v4(100, 4));
    probe(ProbeMaps, 0, FamIpv4, 0, v4(100, 0), 0, 64'h00, 64'h413_0040);
    probe(ProbeRefuseCleanups, 0, FamIpv4, 0, '0, 0);

    // depth 10 under a chain, its tail child rising from pass 2, and depth 11 in pass 2
    add(0, FamIpv6, 60, n10, 15'h1060, 0);
    add(0, FamIpv6, 75, n10 | (128'h05 << 60) | (128'h55 << 53), 15'h1075, 0);
    add(0, FamIpv6, 80, n10 | (128'h09 << 60) | (128'hAAA << 48), 15'h1080);
    probe(ProbeMark, 0, FamIpv6, 10, n10);
    delete_in_place(0, FamIpv6, 75, n10 | (128'h05 << 60) | (128'h55 << 53));
    probe(ProbeForm, 0, FamIpv6, 10, n10, 2, 18);
    probe(ProbeSameNode, 0, FamIpv6, 10, n10);
    probe(ProbeNoAlloc, 0, FamIpv6, 10, n10);
    probe(ProbeFreed, 0, FamIpv6, 10, n10, 0, 0, 2);
    add(0, FamIpv6, 64, n11, 15'h1164, 0);
    add(0, FamIpv6, 81, n11 | (128'h05 << 54) | (128'h55 << 47), 15'h1181, 0);
    add(0, FamIpv6, 86, n11 | (128'h09 << 54) | (128'hAAA << 42), 15'h1186);
    probe(ProbeMark, 0, FamIpv6, 11, n11);
    delete_in_place(0, FamIpv6, 81, n11 | (128'h05 << 54) | (128'h55 << 47));
    probe(ProbeForm, 0, FamIpv6, 11, n11, 2, 18);
    probe(ProbeSameNode, 0, FamIpv6, 11, n11);
    probe(ProbeFreed, 0, FamIpv6, 11, n11, 0, 0, 2);
    delete_all();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // stimulus
  logic [127:0] bases[4][2];

  function automatic int unsigned random_len(family_e family);
    if (family == FamIpv4) begin
      case (rng.pick(0, 9))
        0: return rng.pick(1, 7);
        1, 2: return rng.pick(8, 16);
        3, 4, 5: return rng.pick(17, 26);
        6, 7: return rng.pick(26, 31);
        default: return 32;
      endcase
    end
    case (rng.pick(0, 9))
      0: return rng.pick(1, 20);
      1, 2: return rng.pick(20, 60);
      3, 4: return rng.pick(61, 70);
      5, 6: return rng.pick(70, 110);
      default: return rng.pick(110, 127);
    endcase
  endfunction

  // prefixes near a few bases, so that nodes are shared and shapes change often
  function automatic logic [127:0] random_bits(vrf_t vrf, family_e family, int unsigned len);
    logic [127:0] bits = bases[vrf][family];
    int unsigned spread = rng.pick(1, 10);
    if (rng.chance(10)) bits = rng.rand128();
    if (len > spread) bits ^= (rng.rand128() >> (len - spread)) & ~({128{1'b1}} >> len);
    else bits ^= rng.rand128();
    return top_bits(bits, len);
  endfunction

  function automatic void directed_basics();
    logic [127:0] v4 = 128'hC0A8_0100 << 96;
    logic [127:0] v6 = 128'h2001_0DB8_0000_0001_8000_0000_0000_0002;
    int unsigned v4_lens[$] = '{8, 24, 32, 3, 14, 26};
    int unsigned v6_lens[$] = '{127, 67, 68, 64, 1, 100, 122};
    int unsigned v6_mixed[$] = '{127, 126, 120, 68, 67, 60, 100, 101};
    int unsigned lens[$] = '{32, 24, 30, 28, 25, 26, 31};
    // default route, single prefixes in an empty vrf and their removal
    add(1, FamIpv4, 0, '0, 15'h0101);
    add(1, FamIpv4, 0, '0, 15'h0102);
    delete_route(1, FamIpv4, 0, '0);
    delete_route(1, FamIpv4, 0, '0);
    // a default kept when the first prefix of its vrf and family makes the root, and when the
    // last one removes it
    add(1, FamIpv4, 0, '0, 15'h0103);
    add(1, FamIpv4, 16, v4, 15'h0104);
    delete_route(1, FamIpv4, 16, v4);
    delete_route(1, FamIpv4, 0, '0);
    foreach (v4_lens[i]) begin
      add(1, FamIpv4, v4_lens[i], v4, 15'(v4_lens[i]));
      add(1, FamIpv4, v4_lens[i], v4, 15'(v4_lens[i] + 100));
      delete_route(1, FamIpv4, v4_lens[i], v4);
    end
    foreach (v6_lens[i]) begin
      add(2, FamIpv6, v6_lens[i], v6, 15'(v6_lens[i]));
      delete_route(2, FamIpv6, v6_lens[i], v6);
    end
    // tails expanding into chains, leaves and wide nodes, then collapsing
    for (int unsigned round = 0; round < 6; round++) begin
      foreach (lens[i]) begin
        add(1, FamIpv4, lens[i], v4 ^ (128'(round * 37 + i) << (128 - lens[i])), 15'(i));
      end
      delete_all();
    end
    foreach (v6_mixed[i]) begin
      add(2, FamIpv6, v6_mixed[i], v6 ^ (128'(i) << (128 - v6_mixed[i])), 15'(v6_mixed[i]));
    end
    delete_all();
  endfunction

  // a node's child array and result array grown to 64 and 63 entries and emptied again
  function automatic void directed_arrays();
    logic [127:0] v4 = 128'h0A00_0000 << 96;
    for (int unsigned p = 0; p < 64; p++) begin
      add(3, FamIpv4, 14, v4 | (128'(p) << 114), 15'(p), (p % 8 == 0) || (p > 60));
    end
    for (int unsigned l = 0; l < 6; l++) begin
      for (int unsigned v = 0; v < (1 << l); v++) begin
        add(3, FamIpv4, 8 + l, v4 | (128'(v) << (120 - l)), 15'(l * 64 + v), 0);
      end
    end
    special(ItemCheck);
    for (int unsigned l = 0; l < 6; l++) begin
      for (int unsigned v = 0; v < (1 << l); v++) begin
        delete_route(3, FamIpv4, 8 + l, v4 | (128'(v) << (120 - l)), 0);
      end
    end
    special(ItemCheck);
    for (int unsigned p = 0; p < 64; p++) begin
      delete_route(3, FamIpv4, 14, v4 | (128'((p * 29) % 64) << 114), (p % 8 == 0) || (p > 60));
    end
    // root chunk full of children and results
    for (int unsigned p = 0; p < 64; p++) begin
      add(3, FamIpv6, 8, 128'(64 + p) << 120, 15'(p), p > 60);
      add(3, FamIpv6, 7, 128'(64 + 2 * (p % 32)) << 120, 15'(p), 0);
    end
    special(ItemCheck);
    delete_all();
  endfunction

  // the costliest update: a chain beside 62 siblings of the root chunk becomes wide, takes a
  // deep ipv6 prefix and moves between the root's arrays
  function automatic void directed_worst();
    logic [127:0] chain_base = 128'h7E00_0000_0000_0000_0000_0000_0000_0000;
    for (int unsigned p = 0; p < 62; p++) add(3, FamIpv6, 8, 128'(64 + p) << 120, 15'(p), 0);
    add(3, FamIpv6, 8, chain_base, 15'h7E);
    add(3, FamIpv6, 20, chain_base | (128'h3 << 108), 15'h20);
    add(3, FamIpv6, 127, chain_base | (128'h5 << 112) | 128'h2, 15'h7F);
    delete_route(3, FamIpv6, 127, chain_base | (128'h5 << 112) | 128'h2);
    delete_all();
  endfunction

  // allocation refused halfway through, a parity error in a word a copy reads, and a delete
  // that runs in place because its canonical shape cannot be had
  function automatic void directed_errors();
    logic [127:0] v4 = 128'h0B00_0000 << 96;
    logic [127:0] leaf_base = 128'h0BA0_0000 << 96;
    logic [127:0] pair_base = 128'h0BC0_0000 << 96;
    item_t item;
    for (int unsigned p = 0; p < 12; p++) add(1, FamIpv4, 14, v4 | (128'(3 * p) << 114), 15'(p), 0);
    add(1, FamIpv4, 9, v4, 15'h77);
    add(1, FamIpv4, 15, leaf_base, 15'h15);
    add(1, FamIpv4, 16, leaf_base | (128'h1 << 112), 15'h16);
    for (int unsigned k = 1; k <= 3; k++) begin
      item = route_item(OpRouteAdd, 1, FamIpv4, 17, leaf_base | (128'h3 << 111), 15'h17, 1);
      item.kind = ItemRefuse;
      item.param = k;
      items.push_back(item);
    end
    add(1, FamIpv4, 17, leaf_base | (128'h3 << 111), 15'h17);
    for (int unsigned what = PoisonCopy; what <= PoisonWalk; what++) begin
      item = (what == PoisonRead) ?
          route_item(OpRouteAdd, 1, FamIpv4, 10, v4 | (128'd1 << 118), 15'h45, 1) :
          route_item(OpRouteAdd, 1, FamIpv4, 14, v4 | (128'd1 << 114), 15'h44, 1);
      item.kind = ItemParity;
      item.param = what;
      items.push_back(item);
    end
    add(1, FamIpv4, 20, pair_base | (128'h3 << 108), 15'h21);
    add(1, FamIpv4, 20, pair_base | (128'h7 << 108), 15'h22);
    item = route_item(OpRouteDelete, 1, FamIpv4, 20, pair_base | (128'h3 << 108), '0, 1);
    item.kind = ItemInPlace;
    items.push_back(item);
    delete_all();
  endfunction

  function automatic void reset_in_traffic(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      random_ops(rng.pick(5, 20), 70, 1);
      special(ItemReset);
      random_ops(3, 100, 0);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    seed = run_seed();
    verbose = $test$plusargs("verbose");
    rng.state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rng.rand32());
    draw_latencies();
    for (int unsigned v = 0; v < 4; v++) begin
      bases[v][0] = rng.rand128() & ~({128{1'b1}} >> 32);
      bases[v][1] = rng.rand128();
    end
    route_valid = 1'b0;
    route = '0;
    ret = '0;
    mtag_count = '0;
    alloc_percent = 80;
    in_place_percent = 25;
    refuse_node = 0;
    refuse_cleanup = 0;
    req_ready = 1'b0;
    alloc_ready = 1'b0;
    free_ready = 1'b0;
    alloc_busy = 1'b0;
    alloc_rsp_valid = 1'b0;
    alloc_rsp = '0;
    copy_read_unit = -1;
    for (int unsigned u = 0; u < NumRet; u++) begin
      copy_last[u] = '0;
      copy_prev[u] = '0;
      copy_last_mem[u] = MemNone;
      copy_prev_mem[u] = MemNone;
      copy_last_bad[u] = 0;
      copy_prev_bad[u] = 0;
    end
    clear_memories();
    reset_allocator();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    check_copy_orders();
    directed_basics();
    directed_arrays();
    directed_worst();
    directed_errors();
    directed_trims();
    directed_forms();
    random_ops(400, 65, 0);
    delete_all();
    random_ops(400, 65, 1);
    random_ops(300, 45, 1);
    delete_all();
    reset_in_traffic(8);
    random_ops(200, 60, 1);
    drive();

    $display("commands %0d, slots at most %0d (%s), copies checked %0d, deletes run in place %0d",
             commands_run, max_slots, max_slots_cmd, copies_checked, retried_deletes);
    $display("result arrays moved back: %0d, cleanups %0d (%0d run again in place)", moves_seen,
             cleanups_seen, cleanups_in_place);
    $display("resets in the middle of a command: %0d, trim probes passed %0d", resets_done,
             trims_checked);
    $display("forms met by the walker: %0d, partial frees: %0d, form probes passed %0d", forms_seen,
             partial_frees, forms_checked);
    $display("cycles per command: at most %0d, %0d on average", max_cycles,
             total_cycles / longint'(commands_run));
    foreach (status_counts[s]) $display("  status %s: %0d", s.name(), status_counts[s]);
    foreach (shape_counts[k]) $display("  nodes checked as %s: %0d", k, shape_counts[k]);
    finish_test((errors == 0) ? "" : $sformatf("%0d errors", errors));
  end

endmodule
