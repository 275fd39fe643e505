module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  // the reference model takes whole fields and reads only part of some
  /* verilator lint_off UNUSEDSIGNAL */

  parameter bit Reduced = 1'b1;
  localparam int unsigned MemberDepth = alloc_depth(AllocMember, Reduced);
  localparam int unsigned MemberWidth = MemberWordWidth + 1;
  localparam int unsigned OutputDepth = 8;
  localparam int unsigned Latency = 4;
  localparam int unsigned GroupPopLatency = 1;
  localparam int unsigned MemberPopLatency = 3;
  localparam int unsigned WdataDepth = 4;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RandomSlots = 60000;
  localparam int unsigned PopGroup = 0;
  localparam int unsigned PopMember = 1;

  typedef logic [MemberWidth-1:0] member_word_t;

  // one slot waiting to be retired into the resolver
  typedef struct {
    bit           lookup;
    bit           random_lookup;
    reorder_out_t slot;
    bit           need_push;
    mem_id_t      push_mem;
    member_word_t push_data;
    bit           pushed;
    int unsigned  pushed_cycle;
  } work_t;

  typedef struct {
    lookup_rsp_t rsp;
    int unsigned issue;
  } exp_rsp_t;

  typedef struct {
    mret_t       ret;
    bit          known;
    int unsigned issue;
  } exp_ret_t;

  typedef struct {
    mtag_t       mtag;
    int unsigned issue;
  } exp_mretire_t;

  typedef struct {
    perr_event_t event_word;
    int unsigned issue;
  } exp_perr_t;

  logic               clk;
  logic               rst_n;
  int unsigned        seed;
  int unsigned        cycle;

  logic               retire_valid;
  reorder_out_t       retire;
  logic               room;
  logic               room_prev;
  logic               rsp_valid;
  logic               rsp_ready;
  lookup_rsp_t        rsp;
  retire_t            mretire;
  wdata_push_t        wdata;
  logic         [1:0] wdata_pop;
  mret_t              ret;
  perr_event_t        perr;
  logic               sweep_done;

  pnj_nexthop #(
      .Reduced(Reduced)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .retire_valid_i(retire_valid),
      .retire_i      (retire),
      .room_o        (room),
      .rsp_valid_o   (rsp_valid),
      .rsp_ready_i   (rsp_ready),
      .rsp_o         (rsp),
      .mretire_o     (mretire),
      .wdata_i       (wdata),
      .wdata_pop_o   (wdata_pop),
      .ret_o         (ret),
      .perr_o        (perr),
      .sweep_done_o  (sweep_done)
  );

  // reference tables
  group_entry_t g_word             [ GroupDepth];
  bit           g_bad              [ GroupDepth];
  member_word_t m_word             [MemberDepth];
  bit           m_bad              [MemberDepth];
  bit           m_known            [MemberDepth];
  int unsigned  member_writes      [          $];
  int unsigned  member_write_at    [          $];

  // expected outputs, in order
  exp_rsp_t     exp_rsp            [          $];
  exp_ret_t     exp_ret            [          $];
  exp_mretire_t exp_mretire        [          $];
  exp_perr_t    exp_perr           [          $];
  int unsigned  exp_pop            [          2] [$];

  // stimulus state
  work_t        work               [          $];
  int unsigned  credit             [          2];
  bit           traffic_on;
  bit           random_lookups;
  bit           random_plans;
  int unsigned  lookup_rate;
  int unsigned  maint_rate;
  int unsigned  ready_mode;
  int unsigned  stall_left;
  hash_t        hash_seed;
  mtag_t        next_mtag;
  int unsigned  groups_in_use      [          $];
  int unsigned  issued;
  int unsigned  last_pop_at;
  bit           head_seen;

  // coverage
  int unsigned  cov_ecmp_hit;

  int unsigned  cov_ecmp_empty;
  int unsigned  cov_group_perr;
  int unsigned  cov_member_perr;
  int unsigned  cov_host_over_trie;
  int unsigned  cov_room_low;
  int unsigned  cov_resets;
  int unsigned  cov_responses;
  int unsigned  cov_returns;

  // crc-16, polynomial 0x1021, bit by bit, most significant bit first
  function automatic hash_t crc_byte(input hash_t crc, input logic [7:0] data);
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      logic feedback;
      feedback = crc[15] ^ data[bit_index];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic hash_t flow_hash(input hash_t seed_value, input lookup_req_t req);
    hash_t crc;
    addr_t dst;
    addr_t src;
    dst = req.dst_addr;
    src = req.src_addr;
    if (req.family == FamIpv4) begin
      dst[127:32] = '0;
      src[127:32] = '0;
    end
    crc = seed_value;
    for (int n = 15; n >= 0; n--) crc = crc_byte(crc, dst[8*n+:8]);
    for (int n = 15; n >= 0; n--) crc = crc_byte(crc, src[8*n+:8]);
    crc = crc_byte(crc, req.protocol);
    crc = crc_byte(crc, req.src_port[15:8]);
    crc = crc_byte(crc, req.src_port[7:0]);
    crc = crc_byte(crc, req.dst_port[15:8]);
    crc = crc_byte(crc, req.dst_port[7:0]);
    return crc;
  endfunction

  // known answers of the hash from the interface specification
  task automatic check_hash();
    string       check;
    hash_t       crc;
    lookup_req_t req;
    check = "123456789";
    crc   = 16'hFFFF;
    for (int n = 0; n < check.len(); n++) crc = crc_byte(crc, check[n]);
    if (crc != 16'h29B1) finish_test($sformatf("crc check value 0x%04h", crc));
    req = '0;
    req.family = FamIpv4;
    req.dst_addr = {96'hFFFF_FFFF_FFFF_FFFF_FFFF_FFFF, 32'hC000_0201};
    req.src_addr = {96'h1234, 32'hC633_6407};
    req.protocol = 8'd6;
    req.src_port = 16'd49152;
    req.dst_port = 16'd443;
    if (flow_hash(16'hFFFF, req) != 16'h7720) finish_test("hash of the IPv4 example");
    if (flow_hash(16'h1234, req) != 16'hE7B2) finish_test("hash of the IPv4 example, seed 0x1234");
    if (member_offset(16'h7720, 5) != 2 || member_offset(16'h7720, 64) != 29) begin
      finish_test("member choice of the IPv4 example");
    end
    if (member_offset(16'hE7B2, 5) != 4) finish_test("member choice of the IPv4 example, seed 0x1234");
    req.family   = FamIpv6;
    req.dst_addr = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;
    req.src_addr = 128'h2001_0db8_0001_0000_0000_0000_0000_0002;
    req.protocol = 8'd17;
    req.src_port = 16'd1024;
    req.dst_port = 16'd53;
    if (flow_hash(16'hFFFF, req) != 16'h8907) finish_test("hash of the IPv6 example");
    if (member_offset(16'h8907, 5) != 2 || member_offset(16'h8907, 64) != 34) begin
      finish_test("member choice of the IPv6 example");
    end
  endtask

  // member number within the group, by division rather than by shift
  function automatic int unsigned member_offset(input hash_t hash, input int unsigned count);
    return (int'(hash) * count) / 65536;
  endfunction

  // backdoor into the RAM arrays, stored words carry parity in the top bit
  function automatic logic [GroupWordWidth:0] group_peek(input int unsigned addr);
    return u_dut.u_group_ram.gen_flops.mem_q[addr];
  endfunction

  task automatic group_poke(input int unsigned addr, input logic [GroupWordWidth:0] stored);
    u_dut.u_group_ram.gen_flops.mem_q[addr] = stored;
  endtask

  function automatic logic [MemberWidth:0] member_peek(input int unsigned word);
    return u_dut.u_member_ram.gen_flops.mem_q[word];
  endfunction

  task automatic member_poke(input int unsigned word, input logic [MemberWidth:0] stored);
    u_dut.u_member_ram.gen_flops.mem_q[word] = stored;
  endtask

  task automatic flip_group(input int unsigned addr);
    int unsigned bit_index;
    logic [GroupWordWidth:0] stored;
    bit_index = $urandom_range(GroupWordWidth);
    stored = group_peek(addr);
    stored[bit_index] = !stored[bit_index];
    group_poke(addr, stored);
    g_bad[addr] = !g_bad[addr];
    if (bit_index < GroupWordWidth) g_word[addr] = g_word[addr] ^ (GroupWordWidth'(1) << bit_index);
  endtask

  task automatic flip_member(input int unsigned word);
    int unsigned bit_index;
    logic [MemberWidth:0] stored;
    bit_index = $urandom_range(MemberWidth);
    stored = member_peek(word);
    stored[bit_index] = !stored[bit_index];
    member_poke(word, stored);
    m_bad[word] = !m_bad[word];
    if (bit_index < MemberWidth) m_word[word] = m_word[word] ^ (MemberWidth'(1) << bit_index);
  endtask

  task automatic scramble_rams();
    for (int unsigned addr = 0; addr < GroupDepth; addr++) begin
      group_poke(addr, (GroupWordWidth + 1)'({$urandom, $urandom}));
    end
    for (int unsigned word = 0; word < MemberDepth; word++) begin
      member_poke(word, (MemberWidth + 1)'({$urandom, $urandom}));
    end
  endtask

  // reference model, applied to each slot as it is retired
  task automatic model_reset(input bit power_up);
    foreach (g_word[addr]) begin
      g_word[addr] = '0;
      g_bad[addr]  = 1'b0;
    end
    if (power_up) begin
      foreach (m_known[word]) m_known[word] = 1'b0;
    end else begin
      // writes still in the stages may or may not have landed
      foreach (member_writes[n]) begin
        if (member_write_at[n] + Latency + 2 >= cycle) m_known[member_writes[n]] = 1'b0;
      end
    end
    member_writes.delete();
    member_write_at.delete();
    exp_rsp.delete();
    exp_ret.delete();
    exp_mretire.delete();
    exp_perr.delete();
    exp_pop[0].delete();
    exp_pop[1].delete();
    work.delete();
    groups_in_use.delete();
    credit[0] = WdataDepth;
    credit[1] = WdataDepth;
    head_seen = 1'b0;
  endtask

  // expected answer of a lookup; returns 0 when it would read a word the model does not know
  function automatic bit model_lookup(input reorder_out_t slot, output lookup_rsp_t expected,
                                      output bit perr_valid, output perr_event_t perr_event);
    result_t            result;
    bit                 hit;
    int unsigned        length;
    bit                 bad;
    int unsigned        group;
    int unsigned        member;
    int unsigned        word;
    logic        [13:0] hop;

    expected = '0;
    perr_valid = 1'b0;
    perr_event = '0;
    hit = slot.host.hit || slot.trie.hit;
    result = slot.host.hit ? slot.host.result : slot.trie.result;
    length = slot.host.hit ? ((slot.family == FamIpv6) ? 128 : 32) : int'(slot.trie.len);
    hop = result.value;
    bad = slot.trie.perr || slot.host.perr || slot.acl.perr;
    if (hit && result.ecmp) begin
      group = int'(result.value[GroupWidth-1:0]);
      if (g_bad[group]) begin
        hit = 1'b0;
        bad = 1'b1;
        perr_valid = 1'b1;
        perr_event = '{valid: 1'b1, mem: MemGroup, addr: ptr_t'(group)};
      end else if (!g_word[group].valid) begin
        hit = 1'b0;
      end else begin
        member = (int'(g_word[group].base) + member_offset(slot.hash, int'(g_word[group].count))) %
            (1 << MemberPtrWidth);
        word = member / 2;
        if (word >= MemberDepth || !m_known[word]) return 1'b0;
        if (m_bad[word]) begin
          hit = 1'b0;
          bad = 1'b1;
          perr_valid = 1'b1;
          perr_event = '{valid: 1'b1, mem: MemMember, addr: ptr_t'(word)};
        end else begin
          hop = (member % 2 == 1) ? m_word[word][27:14] : m_word[word][13:0];
        end
      end
    end
    expected.tag = slot.tag;
    expected.route_hit = hit;
    expected.next_hop = hit ? hop : '0;
    expected.match_len = hit ? len_t'(length) : '0;
    expected.acl_hit = slot.acl.hit;
    expected.acl_rule = slot.acl.hit ? slot.acl.rule : '0;
    expected.acl_action = slot.acl.hit ? slot.acl.action : '0;
    expected.parity_error = bad;
    return 1'b1;
  endfunction

  task automatic model_maint(input maint_op_t op, input member_word_t fifo_data,
                             input int unsigned issue);
    exp_ret_t    item;
    int unsigned rd_addr;
    int unsigned wr_addr;

    rd_addr = int'(op.rd_addr);
    wr_addr = int'(op.wr_addr);

    // write first; a read in the same slot names another memory
    if (op.wr_en && op.wr_mem == MemGroup) begin
      g_word[wr_addr] = group_entry_t'(fifo_data[GroupWordWidth-1:0]);
      g_bad[wr_addr]  = 1'b0;
      exp_pop[PopGroup].push_back(issue + GroupPopLatency);
    end
    if (op.wr_en && op.wr_mem == MemMember) begin
      m_word[wr_addr]  = fifo_data;
      m_bad[wr_addr]   = 1'b0;
      m_known[wr_addr] = 1'b1;
      exp_pop[PopMember].push_back(issue + MemberPopLatency);
      member_writes.push_back(wr_addr);
      member_write_at.push_back(issue);
      if (member_writes.size() > 16) begin
        void'(member_writes.pop_front());
        void'(member_write_at.pop_front());
      end
    end

    // read
    if (op.rd_en && (op.rd_mem == MemGroup || op.rd_mem == MemMember)) begin
      item.ret = '0;
      item.ret.valid = 1'b1;
      item.ret.mtag = op.mtag;
      item.ret.mem = op.rd_mem;
      item.ret.addr = op.rd_addr;
      item.ret.fmt = FmtNone;
      item.issue = issue;
      if (op.rd_mem == MemGroup) begin
        item.ret.data = RetDataWidth'(g_word[rd_addr]);
        item.ret.perr = g_bad[rd_addr];
        item.known = 1'b1;
      end else begin
        item.ret.data = RetDataWidth'(m_word[rd_addr]);
        item.ret.perr = m_bad[rd_addr];
        item.known = m_known[rd_addr];
      end
      exp_ret.push_back(item);
    end
    exp_mretire.push_back('{mtag: op.mtag, issue: issue});
  endtask

  // slot builders
  function automatic logic [WdataWidth-1:0] random_bits();
    logic [WdataWidth-1:0] bits;
    for (int n = 0; n < WdataWidth; n += 32) bits[n+:32] = $urandom;
    return bits;
  endfunction

  function automatic reorder_out_t garbage_slot();
    return reorder_out_t'($bits(reorder_out_t)'(random_bits()));
  endfunction

  function automatic maint_op_t idle_op();
    maint_op_t op;
    op = maint_op_t'($bits(maint_op_t)'(random_bits()));
    op.walk = 1'b0;
    op.rd_en = 1'b0;
    op.rd_copy = 1'b0;
    op.wr_en = 1'b0;
    return op;
  endfunction

  task automatic add_maint(input maint_op_t op, input bit need_push, input mem_id_t push_mem,
                           input member_word_t push_data);
    work_t item;
    item.lookup = 1'b0;
    item.random_lookup = 1'b0;
    item.slot = garbage_slot();
    item.slot.kind = SlotMaint;
    item.slot.op = op;
    item.slot.op.mtag = next_mtag;
    next_mtag++;
    item.need_push = need_push;
    item.push_mem = push_mem;
    item.push_data = push_data;
    item.pushed = 1'b0;
    item.pushed_cycle = 0;
    work.push_back(item);
  endtask

  task automatic add_group_write(input int unsigned group, input group_entry_t entry);
    maint_op_t op;
    op = idle_op();
    op.wr_en = 1'b1;
    op.wr_mem = MemGroup;
    op.wr_addr = ptr_t'(group);
    op.wr_src = WsrcFifo;
    add_maint(op, 1'b1, MemGroup, member_word_t'(entry));
  endtask

  task automatic add_member_write(input int unsigned word, input member_word_t data);
    maint_op_t op;
    op = idle_op();
    op.wr_en = 1'b1;
    op.wr_mem = MemMember;
    op.wr_addr = ptr_t'(word);
    op.wr_src = WsrcFifo;
    add_maint(op, 1'b1, MemMember, data);
  endtask

  task automatic add_read(input mem_id_t mem, input int unsigned addr);
    maint_op_t op;
    op = idle_op();
    op.rd_en = 1'b1;
    op.rd_mem = mem;
    op.rd_addr = ptr_t'(addr);
    add_maint(op, 1'b0, MemNone, '0);
  endtask

  // a block of members and the group word that commits it
  task automatic add_ecmp_group(input int unsigned group, input int unsigned count,
                                input int unsigned base);
    for (int unsigned word = base / 2; word <= (base + count - 1) / 2; word++) begin
      add_member_write(word, member_word_t'({$urandom, $urandom}));
    end
    add_group_write(group, '{valid: 1'b1, count: 7'(count), base: member_ptr_t'(base)});
  endtask

  task automatic add_random_group();
    int unsigned count;
    int unsigned base;
    int unsigned group;
    count = urandom_chance(20) ? 64 : $urandom_range(1, 64);
    base = $urandom_range(2 * MemberDepth - count);
    group = urandom_chance(50) && groups_in_use.size() > 0 ?
        groups_in_use[$urandom_range(groups_in_use.size()-1)] : $urandom_range(GroupDepth - 1);
    add_ecmp_group(group, count, base);
    groups_in_use.push_back(group);
  endtask

  // slots for memories the resolver does not own, and walks
  task automatic add_foreign();
    maint_op_t op;
    op = idle_op();
    if (urandom_chance(30)) begin
      op.walk = 1'b1;
    end else begin
      op.rd_en = urandom_chance(60);
      op.rd_copy = urandom_chance(30);
      op.rd_mem = urandom_chance(50) ? MemResult : mem_id_t'($urandom_range(int'(MemHostBase), NumMem - 1));
      op.wr_en = urandom_chance(60);
      op.wr_mem = urandom_chance(50) ? MemVrf : MemAclAction;
      op.wr_src = wsrc_e'($urandom_range(2));
    end
    add_maint(op, 1'b0, MemNone, '0);
  endtask

  // random member operation: a read or a write, never both in one slot
  task automatic add_random_member_op();
    maint_op_t op;
    op = idle_op();
    if (urandom_chance(50)) begin
      op.rd_en   = 1'b1;
      op.rd_mem  = MemMember;
      op.rd_addr = ptr_t'($urandom_range(MemberDepth - 1));
    end else begin
      op.wr_en   = 1'b1;
      op.wr_mem  = MemMember;
      op.wr_addr = ptr_t'($urandom_range(MemberDepth - 1));
      op.wr_src  = WsrcFifo;
    end
    if (op.wr_en) begin
      add_maint(op, 1'b1, MemMember, member_word_t'({$urandom, $urandom}));
    end else begin
      add_maint(op, 1'b0, MemNone, '0);
    end
  endtask

  task automatic add_lookup(input reorder_out_t slot);
    work_t item;
    item.lookup = 1'b1;
    item.random_lookup = 1'b0;
    item.slot = slot;
    item.slot.kind = SlotLookup;
    item.need_push = 1'b0;
    item.push_mem = MemNone;
    item.push_data = '0;
    item.pushed = 1'b0;
    item.pushed_cycle = 0;
    work.push_back(item);
  endtask

  // a lookup with random fields; its hash is computed from the request it stands for
  function automatic reorder_out_t random_lookup();
    reorder_out_t slot;
    lookup_req_t  req;
    slot = garbage_slot();
    slot.kind = SlotLookup;
    req = lookup_req_t'($bits(lookup_req_t)'(random_bits()));
    slot.tag = req.tag;
    slot.family = req.family;
    slot.hash = flow_hash(hash_seed, req);
    slot.trie.hit = urandom_chance(70);
    slot.trie.len = len_t'(slot.family == FamIpv6 ? $urandom_range(127) : $urandom_range(32));
    slot.trie.result = random_result();
    slot.trie.perr = urandom_chance(3);
    slot.host.hit = urandom_chance(25);
    slot.host.result = random_result();
    slot.host.perr = urandom_chance(3);
    slot.acl.hit = urandom_chance(50);
    slot.acl.perr = urandom_chance(3);
    return slot;
  endfunction

  // a random lookup kept off member words the model does not know
  function automatic reorder_out_t make_lookup();
    reorder_out_t slot;
    lookup_rsp_t  expected;
    bit           perr_valid;
    perr_event_t  perr_event;
    slot = random_lookup();
    if (!model_lookup(slot, expected, perr_valid, perr_event)) begin
      slot.trie.result.ecmp = 1'b0;
      slot.host.result.ecmp = 1'b0;
    end
    return slot;
  endfunction

  function automatic result_t random_result();
    result_t result;
    result.ecmp  = urandom_chance(60);
    result.value = 14'($urandom);
    if (result.ecmp && groups_in_use.size() > 0 && urandom_chance(80)) begin
      result.value[GroupWidth-1:0] =
          GroupWidth'(groups_in_use[$urandom_range(groups_in_use.size()-1)]);
    end
    return result;
  endfunction

  // drive one slot and record what it must produce
  task automatic issue(input reorder_out_t slot, input member_word_t fifo_data);
    lookup_rsp_t expected;
    bit          perr_valid;
    perr_event_t perr_event;
    result_t     result;
    int unsigned at;
    at = cycle + 1;
    retire_valid = 1'b1;
    retire = slot;
    issued++;
    if (slot.kind == SlotLookup) begin
      if (!model_lookup(slot, expected, perr_valid, perr_event)) finish_test("lookup of an unknown word");
      exp_rsp.push_back('{rsp: expected, issue: at});
      if (perr_valid) exp_perr.push_back('{event_word: perr_event, issue: at});
      result = slot.host.hit ? slot.host.result : slot.trie.result;
      if (slot.host.hit && slot.trie.hit) cov_host_over_trie++;
      if ((slot.host.hit || slot.trie.hit) && result.ecmp) begin
        if (expected.route_hit) cov_ecmp_hit++;
        else if (!g_bad[result.value[GroupWidth-1:0]] && !g_word[result.value[GroupWidth-1:0]].valid)
          cov_ecmp_empty++;
      end
    end else begin
      model_maint(slot.op, fifo_data, at);
    end
  endtask

  // driver
  task automatic drive_idle();
    retire_valid = 1'b0;
    retire = garbage_slot();
    wdata.valid = 1'b0;
    wdata.mem = mem_id_t'($urandom);
    wdata.data = random_bits();
  endtask

  task automatic drive_pushes();
    // one push a cycle, in work order, as credits allow
    foreach (work[n]) begin
      if (work[n].need_push && !work[n].pushed) begin
        int unsigned memory;
        memory = (work[n].push_mem == MemGroup) ? PopGroup : PopMember;
        if (credit[memory] > 0) begin
          credit[memory]--;
          wdata.valid = 1'b1;
          wdata.mem = work[n].push_mem;
          wdata.data = random_bits();
          wdata.data[MemberWidth-1:0] = work[n].push_data;
          work[n].pushed = 1'b1;
          work[n].pushed_cycle = cycle;
        end
        return;
      end
    end
    if (urandom_chance(20)) begin
      wdata.valid = 1'b1;
      wdata.mem = urandom_chance(50) ? MemResult : mem_id_t'($urandom_range(int'(MemHostBase), NumMem - 1));
    end
  endtask

  // the reorder buffer registers its retirement, so it acts on room one cycle old
  always_ff @(posedge clk) room_prev <= room;

  task automatic drive_slot();
    bit head_ready;
    head_ready = work.size() > 0 && (work[0].lookup ? room_prev :
        (!work[0].need_push || (work[0].pushed && work[0].pushed_cycle < cycle)));
    if (head_ready && (work[0].lookup || urandom_chance(maint_rate))) begin
      work_t item;
      item = work.pop_front();
      issue(item.slot, item.push_data);
    end else if (random_lookups && room_prev && urandom_chance(
            lookup_rate
        ) && (work.size() == 0 || !work[0].lookup)) begin
      issue(make_lookup(), '0);
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && traffic_on) drive_cycle();
    end
  end

  task automatic drive_cycle();
    drive_idle();
    case (ready_mode)
      0: rsp_ready = 1'b1;
      1: rsp_ready = urandom_chance(50);
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          rsp_ready = 1'b0;
        end else begin
          rsp_ready = 1'b1;
          if (urandom_chance(2)) stall_left = $urandom_range(10, 120);
        end
      end
    endcase
    drive_pushes();
    if (sweep_done) drive_slot();
    if (random_plans && work.size() < 4) add_random_plan();
  endtask

  task automatic add_random_plan();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 25) begin
      add_random_group();
    end else if (pick < 35) begin
      add_group_write($urandom_range(GroupDepth - 1),
                      '{valid: 1'b0, count: 7'($urandom), base: member_ptr_t'($urandom)});
    end else if (pick < 65) begin
      add_random_member_op();
    end else if (pick < 75) begin
      add_read(MemGroup, $urandom_range(GroupDepth - 1));
    end else if (pick < 85) begin
      add_read(MemMember, $urandom_range(MemberDepth - 1));
    end else begin
      add_foreign();
    end
  endtask

  // monitor, sampling before each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (rst_n) check_outputs();
  end

  task automatic check_outputs();
    int unsigned now;
    now = cycle + 1;
    if (!room) cov_room_low++;

    // response stream
    if (rsp_valid) begin
      if (exp_rsp.size() == 0) finish_test("response with none expected");
      if (!head_seen) begin
        int unsigned due;
        head_seen = 1'b1;
        due = exp_rsp[0].issue + Latency;
        if (last_pop_at + 1 > due) due = last_pop_at + 1;
        if (now != due) begin
          finish_test($sformatf(
               "response of tag 0x%04h valid at cycle %0d, expected %0d", rsp.tag, now, due));
        end
      end
      if (rsp !== exp_rsp[0].rsp) begin
        finish_test($sformatf(
             "response tag 0x%04h hit %b hop 0x%04h len %0d acl %b/%0d/%0d perr %b, expected tag 0x%04h hit %b hop 0x%04h len %0d acl %b/%0d/%0d perr %b",
             rsp.tag,
             rsp.route_hit,
             rsp.next_hop,
             rsp.match_len,
             rsp.acl_hit,
             rsp.acl_rule,
             rsp.acl_action,
             rsp.parity_error,
             exp_rsp[0].rsp.tag,
             exp_rsp[0].rsp.route_hit,
             exp_rsp[0].rsp.next_hop,
             exp_rsp[0].rsp.match_len,
             exp_rsp[0].rsp.acl_hit,
             exp_rsp[0].rsp.acl_rule,
             exp_rsp[0].rsp.acl_action,
             exp_rsp[0].rsp.parity_error
             ));
      end
      if (rsp_ready) begin
        void'(exp_rsp.pop_front());
        last_pop_at = now;
        head_seen   = 1'b0;
        cov_responses++;
      end
    end else if (exp_rsp.size() > 0 && now >= exp_rsp[0].issue + Latency &&
                 now > last_pop_at + 1) begin
      finish_test($sformatf("response of tag 0x%04h missing at cycle %0d", exp_rsp[0].rsp.tag, now));
    end

    // returns
    if (ret.valid) begin
      if (exp_ret.size() == 0)
        finish_test($sformatf(
             "return of mtag %0d mem %0d addr %0d with none expected", ret.mtag, ret.mem, ret.addr
             ));
      if (now != exp_ret[0].issue + Latency) finish_test("return out of time");
      if (ret.mtag !== exp_ret[0].ret.mtag || ret.mem !== exp_ret[0].ret.mem ||
          ret.addr !== exp_ret[0].ret.addr || ret.walk !== 1'b0 || ret.pass2 !== 1'b0 ||
          ret.fmt !== FmtNone) begin
        finish_test($sformatf(
             "return mtag %0d mem %0d addr %0d, expected mtag %0d mem %0d addr %0d",
             ret.mtag,
             ret.mem,
             ret.addr,
             exp_ret[0].ret.mtag,
             exp_ret[0].ret.mem,
             exp_ret[0].ret.addr
             ));
      end
      if (exp_ret[0].known && (ret.perr !== exp_ret[0].ret.perr ||
                               ret.data !== exp_ret[0].ret.data)) begin
        finish_test($sformatf(
             "return of mem %0d addr %0d: data 0x%07h perr %b, expected 0x%07h perr %b",
             ret.mem,
             ret.addr,
             ret.data[31:0],
             ret.perr,
             exp_ret[0].ret.data[31:0],
             exp_ret[0].ret.perr
             ));
      end
      void'(exp_ret.pop_front());
      cov_returns++;
    end else if (exp_ret.size() > 0 && now >= exp_ret[0].issue + Latency) begin
      finish_test("return missing");
    end

    // maintenance retirement
    if (mretire.valid) begin
      if (exp_mretire.size() == 0) finish_test("retirement with none expected");
      if (now != exp_mretire[0].issue + Latency || mretire.mtag !== exp_mretire[0].mtag) begin
        finish_test($sformatf(
             "retirement of mtag %0d at cycle %0d, expected mtag %0d at %0d",
             mretire.mtag,
             now,
             exp_mretire[0].mtag,
             exp_mretire[0].issue + Latency
             ));
      end
      void'(exp_mretire.pop_front());
    end else if (exp_mretire.size() > 0 && now >= exp_mretire[0].issue + Latency) begin
      finish_test("retirement missing");
    end

    // parity events
    if (perr.valid) begin
      if (exp_perr.size() == 0) finish_test("parity event with none expected");
      if (now != exp_perr[0].issue + Latency || perr !== exp_perr[0].event_word) begin
        finish_test($sformatf(
             "parity event mem %0d addr %0d, expected mem %0d addr %0d",
             perr.mem,
             perr.addr,
             exp_perr[0].event_word.mem,
             exp_perr[0].event_word.addr
             ));
      end
      if (perr.mem == MemGroup) cov_group_perr++;
      else cov_member_perr++;
      void'(exp_perr.pop_front());
    end else if (exp_perr.size() > 0 && now >= exp_perr[0].issue + Latency) begin
      finish_test("parity event missing");
    end

    // write-data pops return credits
    for (int memory = 0; memory < 2; memory++) begin
      if (wdata_pop[memory]) begin
        if (exp_pop[memory].size() == 0 || exp_pop[memory][0] != now) begin
          finish_test($sformatf("write-data pop of fifo %0d at cycle %0d not expected", memory, now));
        end
        void'(exp_pop[memory].pop_front());
        credit[memory]++;
      end else if (exp_pop[memory].size() > 0 && exp_pop[memory][0] <= now) begin
        finish_test($sformatf("write-data pop of fifo %0d missing", memory));
      end
    end
  endtask

  // helpers for directed checks
  task automatic drain();
    int unsigned guard;
    guard = 0;
    while (work.size() > 0 || exp_rsp.size() > 0 || exp_ret.size() > 0 ||
           exp_mretire.size() > 0 || exp_pop[0].size() > 0 || exp_pop[1].size() > 0) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) finish_test("drain did not finish");
    end
    repeat (2) @(negedge clk);
  endtask

  task automatic start_reset(input bit power_up);
    rst_n = 1'b0;
    retire_valid = 1'b0;
    wdata.valid = 1'b0;
    model_reset(power_up);
    scramble_group_only();
  endtask

  task automatic scramble_group_only();
    for (int unsigned addr = 0; addr < GroupDepth; addr++) begin
      group_poke(addr, (GroupWordWidth + 1)'({$urandom, $urandom}));
    end
  endtask

  task automatic finish_reset();
    int unsigned waited;
    @(negedge clk);
    if (room || rsp_valid) finish_test("room or response during reset");
    rst_n = 1'b1;
    if (rsp_valid || ret.valid || mretire.valid || perr.valid || wdata_pop != 0 || sweep_done) begin
      finish_test("outputs active in the first cycle after reset");
    end

    // write data may be pushed from the first cycle after reset
    add_group_write($urandom_range(GroupDepth - 2),
                    '{valid: 1'b0, count: 7'd3, base: member_ptr_t'(5)});
    drive_idle();
    drive_pushes();
    waited = 0;
    while (!sweep_done) begin
      @(negedge clk);
      drive_idle();
      waited++;
      if (waited > GroupDepth + 4) finish_test("sweep did not finish");
    end
    if (waited != GroupDepth) finish_test($sformatf("sweep finished after %0d cycles", waited));
  endtask

  // directed checks
  task automatic check_sweep(input int unsigned groups);
    for (int unsigned n = 0; n < groups; n++) begin
      add_read(MemGroup, (groups == GroupDepth) ? n : $urandom_range(GroupDepth - 1));
    end
    for (int unsigned n = 0; n < 64; n++) begin
      reorder_out_t slot;
      slot = make_lookup();
      slot.host.hit = 1'b0;
      slot.trie.hit = 1'b1;
      slot.trie.perr = 1'b0;
      slot.host.perr = 1'b0;
      slot.acl.perr = 1'b0;
      slot.trie.result.ecmp = 1'b1;
      slot.trie.result.value = 14'($urandom);
      add_lookup(slot);
    end
    drain();
  endtask

  task automatic check_examples();
    reorder_out_t slot;
    lookup_req_t  req;
    // group 17 of five members at member index 100, group 18 of 64 at index 301
    add_ecmp_group(17, 5, 100);
    add_ecmp_group(18, 64, 301);
    req = '0;
    req.family = FamIpv4;
    req.dst_addr = 128'hC000_0201;
    req.src_addr = 128'hC633_6407;
    req.protocol = 8'd6;
    req.src_port = 16'd49152;
    req.dst_port = 16'd443;
    slot = '0;
    slot.kind = SlotLookup;
    slot.family = FamIpv4;
    slot.hash = flow_hash(16'hFFFF, req);
    slot.trie = '{hit: 1'b1, len: 8'd24, result: '{ecmp: 1'b1, value: 14'd17}, perr: 1'b0};
    slot.tag = 16'h0001;
    add_lookup(slot);
    slot.trie.result.value = 14'd18;
    slot.tag = 16'h0002;
    add_lookup(slot);

    // host precedence, both families
    slot.trie.result = '{ecmp: 1'b0, value: 14'h1111};
    slot.host = '{hit: 1'b1, result: '{ecmp: 1'b0, value: 14'h2222}, perr: 1'b0};
    slot.tag = 16'h0003;
    add_lookup(slot);
    slot.family = FamIpv6;
    slot.tag = 16'h0004;
    add_lookup(slot);
    slot.host.result = '{ecmp: 1'b1, value: 14'd18};
    slot.tag = 16'h0005;
    add_lookup(slot);

    // an empty group whose other fields are not zero
    add_group_write(19, '{valid: 1'b0, count: 7'd5, base: member_ptr_t'(100)});
    slot.host = '0;
    slot.trie.result = '{ecmp: 1'b1, value: 14'd19};
    slot.tag = 16'h0006;
    add_lookup(slot);
    drain();
    groups_in_use.push_back(17);
    groups_in_use.push_back(18);
    groups_in_use.push_back(19);
  endtask

  // damaged words stay in place for the random traffic that follows
  task automatic check_parity();
    reorder_out_t slot;
    int unsigned  word;
    drain();
    add_ecmp_group(17, 5, 100);
    add_ecmp_group(40, 64, 0);
    word = $urandom_range(MemberDepth - 1);
    add_member_write(word, '0);
    add_read(MemMember, word);
    drain();
    flip_group(17);
    flip_member($urandom_range(31));
    add_read(MemGroup, 17);
    for (int n = 0; n < 200; n++) begin
      slot = make_lookup();
      slot.host.hit = 1'b0;
      slot.trie.hit = !urandom_chance(25);
      slot.trie.result = '{ecmp: 1'b1, value: 14'(urandom_chance(30) ? 17 : 40)};
      add_lookup(slot);
    end
    drain();
    groups_in_use.push_back(17);
    groups_in_use.push_back(40);
  endtask

  task automatic check_latency();
    reorder_out_t slot;
    ready_mode = 0;
    drain();
    for (int n = 0; n < 40; n++) begin
      slot = make_lookup();
      add_lookup(slot);
      add_read(urandom_chance(50) ? MemGroup : MemMember, $urandom_range(31));
    end
    drain();
  endtask

  // with no response taken, exactly the output fifo fills; maintenance still retires
  task automatic check_room();
    int unsigned accepted;
    drain();
    traffic_on = 1'b0;
    rsp_ready  = 1'b0;
    accepted   = 0;
    for (int n = 0; n < 40; n++) begin
      @(negedge clk);
      drive_idle();
      if (room_prev) begin
        issue(make_lookup(), '0);
        accepted++;
      end
    end
    if (accepted != OutputDepth)
      finish_test($sformatf("%0d lookups accepted with no response taken", accepted));
    for (int n = 0; n < 8; n++) add_read(MemGroup, $urandom_range(GroupDepth - 1));
    while (work.size() > 0) begin
      @(negedge clk);
      drive_idle();
      drive_pushes();
      if (!work[0].lookup) begin
        issue(work[0].slot, '0);
        void'(work.pop_front());
      end
    end
    repeat (Latency + 2) begin
      @(negedge clk);
      drive_idle();
    end
    if (exp_mretire.size() != 0) finish_test("maintenance held back by a full output fifo");
    traffic_on = 1'b1;
    drain();
  endtask

  // random traffic, with a reset at a random moment when asked
  task automatic random_phase(input int unsigned slots, input bit hit_reset);
    int unsigned target;
    int unsigned late;
    random_plans = 1'b1;
    random_lookups = 1'b1;
    target = issued + slots;
    late = hit_reset ? $urandom_range(slots / 4, slots) : slots + 1;
    while (issued < target) begin
      @(negedge clk);
      if (urandom_chance(1)) begin
        lookup_rate = $urandom_range(30, 100);
        maint_rate  = $urandom_range(10, 100);
        ready_mode  = $urandom_range(2);
      end
      if (hit_reset && issued >= target - slots + late) begin
        repeat ($urandom_range(1, 4)) #1;
        traffic_on = 1'b0;
        random_plans = 1'b0;
        random_lookups = 1'b0;
        start_reset(1'b0);
        cov_resets++;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        finish_reset();
        traffic_on = 1'b1;
        check_sweep(64);
        return;
      end
    end
    random_plans   = 1'b0;
    random_lookups = 1'b0;
    drain();
  endtask

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(WatchdogCycles)) u_watchdog ();

  initial begin
    seed = run_seed();
    void'($urandom(seed));
    cycle = 0;
    issued = 0;
    next_mtag = '0;
    last_pop_at = 0;
    traffic_on = 1'b0;
    random_lookups = 1'b0;
    random_plans = 1'b0;
    lookup_rate = 80;
    maint_rate = 100;
    ready_mode = 0;
    stall_left = 0;
    hash_seed = 16'($urandom);
    rsp_ready = 1'b1;
    drive_idle();
    check_hash();

    start_reset(1'b1);
    scramble_rams();
    repeat (3) @(negedge clk);
    finish_reset();
    traffic_on = 1'b1;
    check_sweep(GroupDepth);
    check_examples();
    check_latency();
    check_parity();
    check_room();

    for (int phase = 0; phase < 6; phase++) begin
      random_phase(RandomSlots / 6, phase % 2 == 1);
      if (phase % 2 == 0) check_parity();
    end
    random_phase(RandomSlots / 6, 1'b0);

    $display("seed %0d: %0d slots, %0d responses, %0d returns in %0d cycles", seed, issued,
             cov_responses, cov_returns, cycle);
    $display(
        "ecmp hits %0d, empty-group misses %0d, group/member parity %0d/%0d, host over trie %0d",
        cov_ecmp_hit, cov_ecmp_empty, cov_group_perr, cov_member_perr, cov_host_over_trie);
    $display("room low %0d, resets %0d", cov_room_low, cov_resets);
    if (cov_ecmp_hit < 100 || cov_group_perr == 0 || cov_member_perr == 0 ||
        cov_host_over_trie == 0 || cov_room_low == 0 || cov_resets < 3) begin
      finish_test("a case was never exercised");
    end
    finish_test("");
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
