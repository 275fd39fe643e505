class pnj_tests;
  pnj_env env;
  pnj_walker walker;
  pnj_backdoor_port port;
  bit reduced;
  int seed;

  function new(pnj_env env, pnj_walker walker, pnj_backdoor_port port, bit reduced, int seed);
    this.env = env;
    this.walker = walker;
    this.port = port;
    this.reduced = reduced;
    this.seed = seed;
  endfunction

  logic [15:0] next_id = '0;

  function logic [15:0] id();
    return next_id++;
  endfunction

  function int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function string plusarg_string(string name, string fallback);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return fallback;
  endfunction

  function lookup_item_t item_at(int vrf, bit family, logic [127:0] dst);
    return env.make_item(12'(vrf), family, dst);
  endfunction

  function void look(int vrf, bit family, logic [127:0] dst);
    env.lookup(item_at(vrf, family, dst));
  endfunction

  // lookups at both ends of a prefix, just outside them, and inside
  function void look_around(int vrf, bit family, int len, logic [127:0] prefix);
    logic [127:0] first = prefix_mask(prefix, len, family);
    logic [127:0] last = prefix_last(prefix, len, family);
    logic [127:0] middle = first | (env.random128() & ~prefix_mask('1, len, family));
    if (!family) middle[127:32] = '0;
    look(vrf, family, first);
    look(vrf, family, last);
    look(vrf, family, middle);
    if (family ? first != 0 : first[31:0] != 0) look(vrf, family, first - 1);
    if (family ? last != '1 : last[31:0] != 32'hFFFF_FFFF) look(vrf, family, last + 1);
  endfunction

  function logic [127:0] random_prefix(bit family, int len);
    logic [127:0] value = env.random128();
    if (family) value[127:125] = 3'b001;
    else value[127:32] = '0;
    return prefix_mask(value, len, family);
  endfunction

  function int random_result();
    return env.range(0, 16383);
  endfunction

  task start();
    env.reset_dut(env.range(3, 12));
    env.wait_sweep(SweepWords + 4096);
    env.rate = 1.0;
    env.burst = 1.0;
    env.rsp_ready_percent = 100;
    env.cpl_ready_percent = 100;
    env.long_stall_permille = 0;
    env.cmd_gap_percent = 0;
    env.gap_percent = 0;
    env.pool.delete();
    env.recirc_pool.delete();
    env.pattern.delete();
  endtask

  task backpressure();
    if ($test$plusargs("no_backpressure")) return;
    env.rsp_ready_percent = 75;
    env.cpl_ready_percent = 60;
    env.long_stall_permille = 2;
    env.cmd_gap_percent = 20;
    env.gap_percent = 10;
  endtask

  task settle();
    env.wait_idle();
    env.wait_cycles(200);
  endtask

  task check_counters();
    logic [31:0] value;
    env.expect_reg(RegLookups, 32'(env.accepted), "LOOKUPS");
    env.expect_reg(RegStallCycles, 32'(env.stall_cycles), "STALL_CYCLES");
    for (int s = 0; s < 8; s++) env.expect_reg(RegCmdCount + 12'(4 * s), 32'(env.status_count[s]), $sformatf("CMD_COUNT[%0d]", s));
  endtask

  task walk_check(string when);
    int errors;
    settle();
    errors = walker.walk_tables();
    if (errors == 0) walker.check_occupancy();
    if (walker.walk_wide_for_compact > 0) env.scenarios.hit("wide_for_compact");
    if (walker.walk_in_place > walker.walk_wide_for_compact) env.scenarios.hit("in_place_words");
    if (walker.walk_empty_leaves > 0) env.scenarios.hit("walk_empty_leaf");
    if (walker.walk_short_leaves > 0) env.scenarios.hit("walk_one_prefix_leaf");
    if (walker.walk_bare_chains > 0) env.scenarios.hit("walk_chain_without_prefix");
    if (walker.walk_compact_forms > 0) env.scenarios.hit("walk_compact_form");
    if (walker.vacancy_total(1'b0) > 0) env.scenarios.hit("walk_vacant_wide");
    if (walker.vacancy_total(1'b1) > 0) env.scenarios.hit("walk_vacant_compact");
    env.note($sformatf("walk %s: %0d ipv4 and %0d ipv6 routes, %0d nodes, %0d wide for compact, %0d in place (%0d empty leaves, %0d one-prefix leaves, %0d chains without a prefix), %0d compact forms (%0d leaves, %0d chains, %0d tails), %0d vacant positions in %0d nodes (%0d wide, %0d compact), %0d errors",
                       when, walker.walk_prefixes[0], walker.walk_prefixes[1], walker.walk_nodes,
                       walker.walk_wide_for_compact, walker.walk_in_place, walker.walk_empty_leaves,
                       walker.walk_short_leaves, walker.walk_bare_chains, walker.walk_compact_forms,
                       walker.walk_compact_form_kinds[0], walker.walk_compact_form_kinds[1],
                       walker.walk_compact_form_kinds[2], walker.walk_vacancies.size(), walker.walk_vacant_nodes,
                       walker.vacancy_total(1'b0), walker.vacancy_total(1'b1), walker.walk_errors));
  endtask

  // one reset in the traffic between these two calls, at a cycle within span of the first, unless +no_mid_reset
  task open_reset_window(int span);
    pnj_reset_plan plan;
    if ($test$plusargs("no_mid_reset") || env.mid_reset_armed) return;
    plan = new(env, span);
    if (plan.randomize() == 0) begin
      env.fail("the reset plan could not be drawn");
      return;
    end
    env.arm_mid_reset(plan.at, plan.hold);
    env.note($sformatf("reset planned for cycle %0d", plan.at));
    env.scenarios.claim("reset_in_traffic");
    fork
      env.mid_reset();
    join_none
  endtask

  // end of the window: a reset not yet reached comes once the queued traffic has drained, or at once without drain
  task close_reset_window(bit drain = 1'b1);
    if (!env.mid_reset_armed) return;
    while (drain && !env.mid_reset_fired && !env.idle() && !env.abort) env.wait_cycles(1);
    if (!env.mid_reset_fired) env.note("traffic ended before the planned reset");
    env.mid_reset_due = 1'b1;
    while ((!env.mid_reset_fired || env.restoring) && !env.abort) env.wait_cycles(1);
  endtask

  task load(pnj_command c);
    env.send(c);
    while (env.cmd_queue.size() > 8 && !env.abort) env.wait_cycles(1);
  endtask

  // reset and registers

  task test_reset_sweep();
    logic [31:0] data;
    bit slverr;
    int waits;
    longint release_cycle;
    pnj_command c;

    for (int round = 0; round < 2; round++) begin
      env.reset_dut(env.range(3, 12));
      release_cycle = env.reset_release_cycle;

      // first cycle after reset
      env.apb_transfer(1'b0, RegId, '0, data, slverr, waits);
      if (data !== 32'h504E_4A01 || slverr || waits != 0)
        env.fail($sformatf("ID in the first cycle after reset: 0x%08h, pslverr %0d, %0d wait states", data, slverr, waits));

      if (round == 0) begin
        env.write(RegCtrl, 32'h25);
        env.write(RegHashSeed, 32'h1234);
        env.write(RegIrqEnable, 32'hF);
      end

      // a lookup and a command wait through the sweep
      look(5, 1'b0, 128'h0A00_0001);
      c = route_add(id(), 1'b0, 5, 0, '0, 77);
      c.expect_completion(StOk);
      env.send(c);

      do begin
        env.read(RegStatus, data);
        if (!data[0] && env.sweep_seen && env.sweep_cycle < env.cycle - 2) env.fail("ports ready before SWEEP_DONE");
      end while (!data[0] && !env.abort && env.cycle - release_cycle < SweepWords + 4096);
      env.wait_cycles(3);
      if (!env.sweep_seen) env.fail("SWEEP_DONE set while the ports stay not ready");
      if (env.sweep_cycle - release_cycle < SweepWords || env.sweep_cycle - release_cycle > SweepWords + 128)
        env.fail($sformatf("sweep took %0d cycles", env.sweep_cycle - release_cycle));
      env.note($sformatf("sweep took %0d cycles", env.sweep_cycle - release_cycle));
      settle();
      if (env.first_accept_cycle != env.sweep_cycle)
        env.fail($sformatf("lookup held through the sweep accepted at cycle %0d, ports ready at %0d",
                           env.first_accept_cycle, env.sweep_cycle));
      if (env.first_beat_cycle != env.sweep_cycle)
        env.fail($sformatf("command held through the sweep accepted at cycle %0d, ports ready at %0d",
                           env.first_beat_cycle, env.sweep_cycle));

      env.expect_reg(RegId, 32'h504E_4A01, "ID");
      env.expect_reg(RegCtrl, round == 0 ? 32'h25 : 32'h10, "CTRL");
      env.expect_reg(RegHashSeed, round == 0 ? 32'h1234 : 32'hFFFF, "HASH_SEED");
      env.expect_reg(RegStatus, 32'h1, "STATUS");
      env.expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS");
      env.expect_reg(RegIrqEnable, round == 0 ? 32'hF : 32'h0, "IRQ_ENABLE");
      env.expect_reg(RegErrMem, 32'h0, "ERR_MEM");
      env.expect_reg(RegErrAddr, 32'h0, "ERR_ADDR");
      env.expect_reg(RegRecirculations, 32'h0, "RECIRCULATIONS");
      env.expect_reg(RegLostWords, 32'h0, "LOST_WORDS");
      check_counters();
      for (int m = 0; m < NumMem; m++) env.expect_reg(RegParityCount + 12'(4 * m), 0, $sformatf("PARITY_COUNT[%0d]", m));
      for (int a = 0; a < NumAlloc; a++) env.expect_reg(RegOccupancy + 12'(4 * a), 0, $sformatf("OCCUPANCY[%0d]", a));
      if (env.vif.irq !== 1'b0) env.fail("irq_o high with IRQ_STATUS clear");
    end
  endtask

  task expect_slverr(bit write, logic [11:0] addr);
    logic [31:0] data;
    bit slverr;
    int waits;
    env.apb_transfer(write, addr, 32'hFFFF_FFFF, data, slverr, waits);
    if (!slverr || (!write && data !== 0))
      env.fail($sformatf("unmapped 0x%03h %s: pslverr %0d data 0x%08h", addr, write ? "write" : "read", slverr, data));
    if (waits != 0) env.fail($sformatf("APB %s of 0x%03h took %0d wait states", write ? "write" : "read", addr, waits));
  endtask

  task test_register_access();
    logic [31:0] data;
    pnj_command c;
    logic [11:0] unmapped[] = '{12'h038, 12'h03C, 12'h060, 12'h0FC, 12'h238, 12'h3FC, 12'h45C, 12'h800, 12'hFFC};
    logic [11:0] read_only[] = '{RegId, RegStatus, RegErrMem, RegErrAddr, RegLostWords, RegLastUpdateSlots,
                                 RegOccupancy, RegOccupancy + 12'h58};
    start();

    env.write(RegCtrl, 32'hFFFF_FFFF);
    env.expect_reg(RegCtrl, 32'hFF, "CTRL");
    env.write(RegCtrl, 32'h10);
    env.write(RegHashSeed, 32'hFFFF_5A5A);
    env.expect_reg(RegHashSeed, 32'h5A5A, "HASH_SEED");
    env.write(RegHashSeed, 32'hFFFF);
    env.write(RegIrqEnable, 32'hFFFF_FFFF);
    env.expect_reg(RegIrqEnable, 32'hF, "IRQ_ENABLE");
    env.write(RegIrqEnable, 32'h0);
    env.expect_reg(RegId + 12'h1, 32'h504E_4A01, "ID at byte address 1");
    env.expect_reg(RegId + 12'h3, 32'h504E_4A01, "ID at byte address 3");

    foreach (read_only[i]) begin
      logic [31:0] held;
      env.read(read_only[i], held);
      env.write(read_only[i], ~held);
      env.expect_reg(read_only[i], held, $sformatf("read-only 0x%03h after a write", read_only[i]));
    end
    foreach (unmapped[i]) begin
      expect_slverr(1'b0, unmapped[i]);
      expect_slverr(1'b1, unmapped[i]);
      expect_slverr(1'b0, unmapped[i]);
    end

    // interrupt from a failed command
    c = route_add(id(), 1'b0, 0, 33, '0, 1);
    c.expect_completion(StMalformed, RsLength);
    env.run(c);
    env.wait_cycles(20);
    env.expect_reg(RegIrqStatus, 32'h2, "IRQ_STATUS after a malformed command");
    if (env.vif.irq !== 1'b0) env.fail("irq_o high with IRQ_ENABLE clear");
    env.write(RegIrqEnable, 32'h2);
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b1) env.fail("irq_o low with CMD_FAILED set and enabled");
    env.write(RegIrqStatus, 32'h0);
    env.expect_reg(RegIrqStatus, 32'h2, "IRQ_STATUS after writing 0");
    env.write(RegIrqStatus, 32'hD);
    env.expect_reg(RegIrqStatus, 32'h2, "IRQ_STATUS after writing 1 to other bits");
    env.write(RegIrqStatus, 32'h2);
    env.expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS after W1C");
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) env.fail("irq_o high after IRQ_STATUS was cleared");

    // write-clear counters
    for (int i = 0; i < 50; i++) look(0, 1'b0, env.random128());
    settle();
    check_counters();
    env.write(RegLookups, 32'h1234_5678);
    env.expect_reg(RegLookups, 0, "LOOKUPS after a write");
    env.accepted = 0;
    env.write(RegCmdCount + 12'h4, 0);
    env.expect_reg(RegCmdCount + 12'h4, 0, "CMD_COUNT[1] after a write");
    env.status_count[1] = 0;
    for (int i = 0; i < 30; i++) look(0, 1'b1, env.random128());
    settle();
    check_counters();
    env.note("counter saturation at 0xFFFFFFFF is not checked: it needs 2^32 events");
  endtask

  task test_register_counters();
    pnj_command c;
    logic [31:0] last;
    logic [31:0] most;
    start();
    backpressure();
    env.long_stall_permille = 10;

    for (int i = 0; i < 40; i++) begin
      c = route_add(id(), 1'(i % 2), i % 3, i % 2 ? 48 : 24, random_prefix(1'(i % 2), i % 2 ? 48 : 24), random_result());
      env.send(c);
      if (i % 5 == 0) env.send(route_delete(id(), 1'b0, 9, 16, random_prefix(1'b0, 16)));
      if (i % 7 == 0) env.send(route_add(id(), 1'b0, 0, 40, '0, 0));
      for (int j = 0; j < 50; j++) look(env.range(0, 3), 1'(env.range(0, 1)), random_prefix(1'(env.range(0, 1)), 128));
    end
    settle();
    check_counters();
    if (env.stall_cycles == 0) env.fail("backpressure caused no request stall, STALL_CYCLES untested");
    env.run(route_add(id(), 1'b0, 0, 40, '0, 0));
    settle();
    env.read(RegLastUpdateSlots, last);
    if (last != 0) env.fail($sformatf("LAST_UPDATE_SLOTS %0d after a lone malformed command", last));
    env.run(route_add(id(), 1'b0, 1, 20, random_prefix(1'b0, 20), 5));
    env.wait_cycles(200);
    env.read(RegLastUpdateSlots, last);
    env.read(RegMaxUpdateSlots, most);
    if (last == 0 || most < last) env.fail($sformatf("LAST_UPDATE_SLOTS %0d, MAX_UPDATE_SLOTS %0d after a route add", last, most));
    env.write(RegMaxUpdateSlots, 0);
    env.expect_reg(RegMaxUpdateSlots, 0, "MAX_UPDATE_SLOTS after a write");
    env.write(RegStallCycles, 0);
    env.stall_cycles = 0;
    env.write(RegRecirculations, 0);
    env.expect_reg(RegRecirculations, 0, "RECIRCULATIONS after a write");
    for (int s = 0; s < 8; s++) env.write(RegCmdCount + 12'(4 * s), 0);
    foreach (env.status_count[s]) env.status_count[s] = 0;
    env.run(route_delete(id(), 1'b0, 1, 20, '0));
    settle();
    check_counters();
  endtask

  // lookups on empty tables

  task test_empty_lookups();
    logic [31:0] value;
    start();
    backpressure();
    open_reset_window(4000);
    for (int i = 0; i < plusarg_int("lookups", 4000); i++)
      look(env.range(0, 4095), 1'(env.range(0, 1)), env.random128());
    close_reset_window();
    settle();
    check_counters();
    // the only command is the route delete after a reset, which fails NOT_FOUND
    env.expect_reg(RegIrqStatus, env.status_count[StNotFound] > 0 ? 32'h2 : 32'h0, "IRQ_STATUS");
    env.expect_reg(RegErrMem, 0, "ERR_MEM");
    for (int m = 0; m < NumMem; m++) env.expect_reg(RegParityCount + 12'(4 * m), 0, $sformatf("PARITY_COUNT[%0d]", m));
  endtask

  // malformed commands

  function pnj_command malformed(logic [63:0] beats[$], int reason, string name);
    pnj_command c = new();
    foreach (beats[i]) c.add(beats[i]);
    c.close();
    c.name = name;
    c.expect_completion(StMalformed, reason);
    return c;
  endfunction

  function pnj_command reframe(pnj_command c, int beats, int reason, string name);
    pnj_command r = new();
    for (int i = 0; i < beats; i++) r.add(i < c.beats.size() ? c.beats[i] : 64'h0123_4567_89AB_CDEF * (i + 1));
    r.close();
    r.name = name;
    r.expect_completion(StMalformed, reason);
    return r;
  endfunction

  task test_malformed_commands();
    pnj_command list[$];
    pnj_command c;
    acl_rule_t rule;
    int members[$];
    int valid = 0;
    logic [31:0] value;
    start();
    backpressure();

    // opcode
    list.push_back(malformed('{{8'h00, 16'h0001, 40'h0}}, RsOpcode, "opcode 0x00"));
    list.push_back(malformed('{{8'h08, 16'h0002, 40'h0}}, RsOpcode, "opcode 0x08"));
    list.push_back(malformed('{{8'hFF, 16'h0003, 40'hFF_FFFF_FFFF}, 64'h1, 64'h2}, RsOpcode, "opcode 0xff, 3 beats"));
    list.push_back(reframe(route_add(16'h0004, 1'b0, 0, 40, '1, 0), 1, RsOpcode, "x"));
    list[$].beats[0][63:56] = 8'h80;
    list[$].name = "opcode 0x80 with a bad length";

    // beat counts, early and late
    c = route_add(16'h0010, 1'b0, 0, 24, 128'h0A01_0200, 1);
    list.push_back(reframe(c, 1, RsBeats, "ipv4 route add, 1 beat"));
    list.push_back(reframe(c, 3, RsBeats, "ipv4 route add, 3 beats"));
    c = route_add(16'h0011, 1'b1, 0, 48, 128'h2001_0DB8_0001 << 80, 1);
    list.push_back(reframe(c, 1, RsBeats, "ipv6 route add, 1 beat"));
    list.push_back(reframe(c, 2, RsBeats, "ipv6 route add, 2 beats"));
    list.push_back(reframe(c, 4, RsBeats, "ipv6 route add, 4 beats"));
    c = route_delete(16'h0012, 1'b1, 0, 48, 128'h2001_0DB8_0001 << 80);
    list.push_back(reframe(c, 2, RsBeats, "ipv6 route delete, 2 beats"));
    c = host_add(16'h0013, 1'b0, 0, 128'h0A00_0001, 1);
    list.push_back(reframe(c, 1, RsBeats, "ipv4 host add, 1 beat"));
    c = host_delete(16'h0014, 1'b1, 0, 128'h2001 << 112);
    list.push_back(reframe(c, 5, RsBeats, "ipv6 host delete, 5 beats"));
    rule = acl_any(3, 9);
    c = acl_write(16'h0015, rule);
    for (int n = 1; n <= 6; n++) list.push_back(reframe(c, n, RsBeats, $sformatf("acl write, %0d beats", n)));
    list.push_back(reframe(c, 8, RsBeats, "acl write, 8 beats"));
    c = acl_delete(16'h0016, 3);
    list.push_back(reframe(c, 2, RsBeats, "acl delete, 2 beats"));
    members = '{1, 2, 3, 4, 5};
    c = ecmp_write(16'h0017, 4, members);
    list.push_back(reframe(c, 1, RsBeats, "ecmp write of 5, 1 beat"));
    list.push_back(reframe(c, 2, RsBeats, "ecmp write of 5, 2 beats"));
    list.push_back(reframe(c, 4, RsBeats, "ecmp write of 5, 4 beats"));
    members.delete();
    c = ecmp_write(16'h0018, 4, members);
    list.push_back(reframe(c, 2, RsBeats, "ecmp write of 0, 2 beats"));

    // length
    list.push_back(reframe(route_add(16'h0020, 1'b0, 0, 33, '0, 1), 2, RsLength, "ipv4 route /33"));
    list.push_back(reframe(route_add(16'h0021, 1'b1, 0, 128, '0, 1), 3, RsLength, "ipv6 route /128"));
    list.push_back(reframe(route_delete(16'h0022, 1'b1, 0, 255, '0), 3, RsLength, "ipv6 route delete /255"));
    c = route_command(OpHostAdd, 16'h0023, 1'b0, 0, 31, 128'h0A00_0000, 1);
    list.push_back(reframe(c, 2, RsLength, "ipv4 host /31"));
    c = route_command(OpHostDelete, 16'h0024, 1'b1, 0, 127, '0, 0);
    list.push_back(reframe(c, 3, RsLength, "ipv6 host /127"));
    rule = acl_any(5, 1);
    rule.family = 1'b0;
    rule.src_len = 33;
    list.push_back(reframe(acl_write(16'h0025, rule), 7, RsLength, "ipv4 acl source /33"));
    rule = acl_any(5, 1);
    rule.dst_len = 129;
    list.push_back(reframe(acl_write(16'h0026, rule), 7, RsLength, "ipv6 acl destination /129"));

    // host bits
    list.push_back(reframe(route_add(16'h0030, 1'b0, 0, 24, 128'h0A01_0201, 1), 2, RsHostBits, "ipv4 /24 host bit"));
    list.push_back(reframe(route_add(16'h0031, 1'b0, 0, 0, 128'h8000_0000, 1), 2, RsHostBits, "ipv4 /0 host bit"));
    list.push_back(reframe(route_delete(16'h0032, 1'b1, 0, 64, {64'h2001_0DB8_0000_0000, 64'h1}), 3, RsHostBits,
                           "ipv6 /64 host bit"));
    list.push_back(reframe(route_add(16'h0033, 1'b1, 0, 127, '1, 1), 3, RsHostBits, "ipv6 /127 host bit"));
    rule = acl_any(6, 1);
    rule.src_len = 8;
    rule.src = 128'h1 << 100;
    list.push_back(reframe(acl_write(16'h0034, rule), 7, RsHostBits, "ipv6 acl source host bit"));
    rule = acl_any(6, 1);
    rule.family = 1'b0;
    rule.dst_len = 16;
    rule.dst = 128'h0A01_0001;
    list.push_back(reframe(acl_write(16'h0035, rule), 7, RsHostBits, "ipv4 acl destination host bit"));

    // reserved
    c = route_add(16'h0040, 1'b0, 0, 8, 128'h0A00_0000, 1);
    c.beats[0][15] = 1'b1;
    list.push_back(reframe(c, 2, RsReserved, "route header bit 15"));
    c = route_delete(16'h0041, 1'b0, 0, 8, 128'h0A00_0000);
    c.beats[0][0] = 1'b1;
    list.push_back(reframe(c, 2, RsReserved, "route delete with a result"));
    c = route_delete(16'h0042, 1'b0, 0, 8, 128'h0A00_0000);
    c.beats[0][14] = 1'b1;
    list.push_back(reframe(c, 2, RsReserved, "route delete with ecmp set"));
    c = host_delete(16'h0043, 1'b1, 0, 128'h2001 << 112);
    c.beats[0][13] = 1'b1;
    list.push_back(reframe(c, 3, RsReserved, "host delete with a result"));
    c = route_add(16'h0044, 1'b0, 0, 8, 128'h0A00_0000, 1);
    c.beats[1][40] = 1'b1;
    list.push_back(reframe(c, 2, RsReserved, "ipv4 prefix upper bits"));
    c = host_add(16'h0045, 1'b0, 0, 128'h0A00_0001, 1);
    c.beats[1][63] = 1'b1;
    list.push_back(reframe(c, 2, RsReserved, "ipv4 host upper bits"));
    c = acl_write(16'h0046, acl_any(7, 1));
    c.beats[0][2] = 1'b1;
    list.push_back(reframe(c, 7, RsReserved, "acl header bit 2"));
    c = acl_write(16'h0047, acl_any(7, 1));
    c.beats[2][20] = 1'b1;
    list.push_back(reframe(c, 7, RsReserved, "acl beat 2 bit 20"));
    rule = acl_any(7, 1);
    rule.family = 1'b0;
    c = acl_write(16'h0048, rule);
    c.beats[3][0] = 1'b1;
    list.push_back(reframe(c, 7, RsReserved, "ipv4 acl beat 3"));
    c = acl_write(16'h0049, rule);
    c.beats[6][32] = 1'b1;
    list.push_back(reframe(c, 7, RsReserved, "ipv4 acl beat 6 upper bits"));
    c = acl_delete(16'h004A, 7);
    c.beats[0][29] = 1'b1;
    list.push_back(reframe(c, 1, RsReserved, "acl delete bit 29"));
    members = '{1, 2, 3, 4, 5};
    c = ecmp_write(16'h004B, 4, members);
    c.beats[0][0] = 1'b1;
    list.push_back(reframe(c, 3, RsReserved, "ecmp header bit 0"));
    c = ecmp_write(16'h004C, 4, members);
    c.beats[1][31] = 1'b1;
    list.push_back(reframe(c, 3, RsReserved, "ecmp member lane bit 15"));
    c = ecmp_write(16'h004D, 4, members);
    c.beats[2][20] = 1'b1;
    list.push_back(reframe(c, 3, RsReserved, "ecmp unused lane"));

    // count
    list.push_back(malformed('{{8'h07, 16'h0050, 10'd1, 7'd65, 23'd0}, 64'h0}, RsCount, "ecmp count 65"));
    list.push_back(malformed('{{8'h07, 16'h0051, 10'd1, 7'd127, 23'd0}}, RsCount, "ecmp count 127, 1 beat"));

    // port range
    rule = acl_any(8, 1);
    rule.src_port_lo = 100;
    rule.src_port_hi = 99;
    list.push_back(reframe(acl_write(16'h0060, rule), 7, RsPortRange, "acl source ports 100 to 99"));
    rule = acl_any(8, 1);
    rule.dst_port_lo = 16'hFFFF;
    rule.dst_port_hi = 0;
    list.push_back(reframe(acl_write(16'h0061, rule), 7, RsPortRange, "acl destination ports 65535 to 0"));

    // index
    list.push_back(reframe(route_add(16'h0070, 1'b0, 0, 8, 128'h0A00_0000, 32'h4400), 2, RsIndex, "route group 1024"));
    list.push_back(reframe(host_add(16'h0071, 1'b1, 0, '1, 32'h7FFF), 3, RsIndex, "host group 16383"));

    // reason priority
    c = route_add(16'h0080, 1'b0, 0, 40, 128'h0A00_0001, 32'h4400);
    c.beats[0][16] = 1'b1;
    list.push_back(reframe(c, 2, RsLength, "length, reserved and index"));
    c = route_add(16'h0081, 1'b0, 0, 8, 128'h0A00_0001, 32'h4400);
    c.beats[1][33] = 1'b1;
    list.push_back(reframe(c, 2, RsHostBits, "host bits, reserved and index"));
    c = route_add(16'h0082, 1'b0, 0, 8, 128'h0A00_0000, 32'h4400);
    c.beats[0][17] = 1'b1;
    list.push_back(reframe(c, 2, RsReserved, "reserved and index"));
    list.push_back(reframe(route_add(16'h0083, 1'b0, 0, 40, 128'h0A00_0001, 1), 3, RsBeats, "beats and length"));
    list.push_back(malformed('{{8'h07, 16'h0084, 10'd1, 7'd70, 23'd1}}, RsReserved, "ecmp count 70 with reserved"));
    rule = acl_any(9, 1);
    rule.src_port_lo = 5;
    rule.src_port_hi = 4;
    rule.src_len = 130;
    c = acl_write(16'h0085, rule);
    c.beats[0][0] = 1'b1;
    list.push_back(reframe(c, 7, RsLength, "length, reserved and port range"));
    rule.src_len = 0;
    list.push_back(reframe(acl_write(16'h0086, rule), 7, RsPortRange, "port range alone after a fix"));
    c = acl_write(16'h0087, rule);
    c.beats[2][63] = 1'b1;
    list.push_back(reframe(c, 7, RsReserved, "reserved and port range"));

    // each malformed command, then a good one, then lookups of everything added
    foreach (list[i]) begin
      logic [127:0] prefix = {96'b0, 8'd10, 8'(i), 16'd0};
      env.send(list[i]);
      if (i % 3 == 0) begin
        c = route_add(id(), 1'b0, 7, 16, prefix, 100 + i);
        c.expect_completion(StOk);
        env.send(c);
        valid++;
      end
    end
    settle();
    for (int i = 0; i < list.size(); i++) look_around(7, 1'b0, 16, {96'b0, 8'd10, 8'(i), 16'd0});
    settle();
    check_counters();
    if (env.status_count[StMalformed] != list.size())
      env.fail($sformatf("%0d malformed completions for %0d malformed commands", env.status_count[StMalformed],
                         list.size()));
    env.expect_reg(RegIrqStatus, 32'h2, "IRQ_STATUS");

    // deferred releases of earlier commands have run by now, so a lone malformed command counts no slot
    c = malformed('{{8'h09, 16'h00FF, 40'h0}}, RsOpcode, "lone opcode 0x09");
    env.run(c);
    settle();
    env.expect_reg(RegLastUpdateSlots, 0, "LAST_UPDATE_SLOTS after a lone malformed command");
    walk_check("after the malformed commands");
  endtask

  // malformed commands whose fault is known before their last beat, held after the faulty beat

  function pnj_command early_fault(pnj_command c, int beats, int fault_beat, int reason, string name);
    pnj_command r = reframe(c, beats, reason, name);
    r.hold_beat = fault_beat;
    r.hold_cycles = env.range(1, 40);
    r.early_fault = 1'b1;
    return r;
  endfunction

  task test_malformed_beat_gaps();
    pnj_command list[$];
    pnj_command c;
    acl_rule_t rule;
    int members[$];
    int sent = 0;
    start();
    backpressure();
    for (int i = 0; i < 4; i++) begin
      c = route_add(id(), 1'b0, 7, 16, {96'b0, 8'd10, 8'(i), 16'd0}, 300 + i);
      c.expect_completion(StOk);
      env.send(c);
    end
    settle();

    // fault in the header
    list.push_back(early_fault(malformed('{{8'h00, 16'h0101, 40'h0}}, RsOpcode, "x"), 3, 0, RsOpcode, "opcode 0x00, 3 beats"));
    list.push_back(early_fault(malformed('{{8'h0B, 16'h0102, 40'h0}}, RsOpcode, "x"), 7, 0, RsOpcode, "opcode 0x0b, 7 beats"));
    list.push_back(early_fault(route_add(16'h0103, 1'b0, 7, 33, '0, 1), 2, 0, RsLength, "ipv4 route add /33"));
    list.push_back(early_fault(route_add(16'h0104, 1'b1, 7, 128, '0, 1), 3, 0, RsLength, "ipv6 route add /128"));
    c = route_add(16'h0105, 1'b0, 7, 16, 128'h0A00_0000, 1);
    c.beats[0][15] = 1'b1;
    list.push_back(early_fault(c, 2, 0, RsReserved, "ipv4 route add, header bit 15"));
    c = host_delete(16'h0106, 1'b1, 7, 128'h2001 << 112);
    c.beats[0][5] = 1'b1;
    list.push_back(early_fault(c, 3, 0, RsReserved, "ipv6 host delete with a result"));
    list.push_back(early_fault(route_add(16'h0107, 1'b1, 7, 48, 128'h2001_0DB8_0001 << 80, 32'h4400), 3, 0, RsIndex,
                               "ipv6 route add to group 1024"));
    list.push_back(early_fault(host_add(16'h0108, 1'b0, 7, 128'h0A00_0009, 32'h7FFF), 2, 0, RsIndex,
                               "ipv4 host add to group 16383"));
    c = ecmp_write(16'h0109, 4, members);
    c.beats[0][29:23] = 7'd65;
    list.push_back(early_fault(c, 6, 0, RsCount, "ecmp write of 65, 6 beats"));
    members = '{1, 2, 3, 4, 5};
    c = ecmp_write(16'h010A, 4, members);
    c.beats[0][3] = 1'b1;
    list.push_back(early_fault(c, 3, 0, RsReserved, "ecmp write of 5, header bit 3"));
    c = acl_write(16'h010B, acl_any(12, 1));
    c.beats[0][2] = 1'b1;
    list.push_back(early_fault(c, 7, 0, RsReserved, "acl write, header bit 2"));
    list.push_back(early_fault(acl_delete(16'h010C, 12), 4, 0, RsBeats, "acl delete, 4 beats"));

    // fault in a later beat, ahead of the last
    rule = acl_any(12, 1);
    rule.dst_port_lo = 9;
    rule.dst_port_hi = 8;
    list.push_back(early_fault(acl_write(16'h0110, rule), 7, 1, RsPortRange, "acl write, port range in beat 1"));
    rule = acl_any(12, 1);
    rule.family = 1'b0;
    rule.src_len = 33;
    list.push_back(early_fault(acl_write(16'h0111, rule), 7, 2, RsLength, "ipv4 acl write, source /33 in beat 2"));
    c = route_add(16'h0112, 1'b1, 7, 8, 128'h2000 << 112, 1);
    c.beats[1][40] = 1'b1;
    list.push_back(early_fault(c, 3, 1, RsHostBits, "ipv6 route add /8, host bit in beat 1"));
    list.push_back(early_fault(route_add(16'h0113, 1'b1, 7, 48, 128'h2001_0DB8_0001 << 80, 1), 5, 2, RsBeats,
                               "ipv6 route add, 5 beats"));
    list.push_back(early_fault(acl_write(16'h0114, acl_any(12, 1)), 9, 6, RsBeats, "acl write, 9 beats"));

    // alone with the completion taken at once, then back to back with gaps and held completions
    for (int round = 0; round < 2; round++) begin
      env.cmd_gap_percent = round == 0 ? 0 : 50;
      env.cpl_ready_percent = round == 0 ? 100 : 50;
      foreach (list[i]) begin
        pnj_command again = new();
        again.beats = list[i].beats;
        again.last = list[i].last;
        again.name = list[i].name;
        again.hold_beat = list[i].hold_beat;
        again.hold_cycles = env.range(1, 40);
        again.early_fault = 1'b1;
        again.expect_completion(list[i].expect_status, list[i].expect_detail);
        env.send(again);
        sent++;
        if (round == 0) settle();
        else if (env.range(0, 2) == 0) begin
          c = route_add(id(), 1'b0, 7, 24, {96'b0, 8'd10, 8'(i % 4), 8'(i), 8'd0}, 400 + i);
          c.expect_completion(StOk);
          env.send(c);
        end
        for (int k = 0; k < 4; k++) look_around(7, 1'b0, 16, {96'b0, 8'd10, 8'(k), 16'd0});
      end
      settle();
    end
    if (env.status_count[StMalformed] != sent)
      env.fail($sformatf("%0d malformed completions for %0d malformed commands", env.status_count[StMalformed], sent));
    check_counters();
  endtask

  // routes

  task test_route_default();
    int vrfs[] = '{0, 1, 4095};
    start();
    backpressure();
    foreach (vrfs[i]) begin
      for (int family = 0; family < 2; family++) begin
        pnj_command c;
        for (int step = 0; step < 4; step++) begin
          case (step)
            0: c = route_add(id(), 1'(family), vrfs[i], 0, '0, random_result());
            1: c = route_add(id(), 1'(family), vrfs[i], 0, '0, random_result());
            2: c = route_delete(id(), 1'(family), vrfs[i], 0, '0);
            default: c = route_delete(id(), 1'(family), vrfs[i], 0, '0);
          endcase
          c.expect_completion(step == 3 ? StNotFound : StOk);
          env.send(c);
          for (int j = 0; j < 40; j++) begin
            look(vrfs[i], 1'(family), env.random128());
            look(vrfs[(i + 1) % 3], 1'(family), env.random128());
            look(vrfs[i], 1'(1 - family), env.random128());
          end
          if (step == 0) walk_check("with a default");
        end
        c = route_add(id(), 1'(family), vrfs[i], 0, '0, random_result());
        env.send(c);
      end
    end
    settle();
    for (int j = 0; j < 200; j++) look(vrfs[j % 3], 1'(j % 2), env.random128());
    walk_check("with every default");
    check_counters();
  endtask

  typedef struct {
    int vrf;
    bit family;
    int len;
    logic [127:0] prefix;
  } route_t;

  task add_routes(route_t routes[$], bit check_ok = 1'b1);
    foreach (routes[i]) begin
      pnj_command c = route_add(id(), routes[i].family, routes[i].vrf, routes[i].len, routes[i].prefix, random_result());
      if (check_ok) c.expect_completion(StOk);
      load(c);
    end
  endtask

  function route_t route(int vrf, bit family, int len, logic [127:0] prefix);
    route_t r;
    r.vrf = vrf;
    r.family = family;
    r.len = len;
    r.prefix = prefix_mask(prefix, len, family);
    return r;
  endfunction

  function string route_name(route_t r);
    return $sformatf("vrf %0d family %0d /%0d %h", r.vrf, r.family, r.len, r.prefix);
  endfunction

  task check_recirculations(address_t addresses[$], int count);
    logic [31:0] value;
    longint earlier;
    settle();
    env.write(RegRecirculations, 0);
    earlier = env.recirc_accepted;
    for (int i = 0; i < count; i++) begin
      address_t a = addresses[env.range(0, addresses.size() - 1)];
      look(int'(a.vrf), a.family, a.addr);
    end
    settle();
    env.read(RegRecirculations, value);
    if (longint'(value) != env.recirc_accepted - earlier)
      env.fail($sformatf("RECIRCULATIONS %0d, %0d lookups recirculate by the table", value, env.recirc_accepted - earlier));
  endtask

  task test_route_basic();
    route_t routes[$];
    address_t probes[$];
    logic [127:0] base4 = {96'b0, env.next32()};
    logic [127:0] base6 = random_prefix(1'b1, 128);
    start();
    backpressure();

    for (int len = 1; len <= 32; len++) routes.push_back(route(9, 1'b0, len, base4));
    for (int i = 0; i < 150; i++) routes.push_back(route(9, 1'b0, env.range(1, 32), random_prefix(1'b0, 32)));
    for (int i = 0; i < 60; i++) routes.push_back(route(9, 1'b0, env.range(20, 32), base4 ^ env.range(0, 4095)));
    add_routes(routes);
    settle();
    foreach (routes[i]) look_around(routes[i].vrf, routes[i].family, routes[i].len, routes[i].prefix);
    walk_check("ipv4 loaded");

    routes.delete();
    for (int len = 1; len <= 127; len++) routes.push_back(route(9, 1'b1, len, base6));
    for (int i = 0; i < 24; i++) routes.push_back(route(9, 1'b1, env.range(68, 127), base6 ^ (128'(env.next32()) << 10)));
    for (int i = 0; i < 100; i++) routes.push_back(route(9, 1'b1, env.range(1, 127), random_prefix(1'b1, 128)));
    add_routes(routes);
    settle();
    foreach (routes[i]) begin
      address_t a;
      look_around(routes[i].vrf, routes[i].family, routes[i].len, routes[i].prefix);
      a.vrf = 9;
      a.family = 1'b1;
      a.addr = routes[i].prefix | (env.random128() & ~prefix_mask('1, routes[i].len, 1'b1));
      probes.push_back(a);
    end
    walk_check("ipv6 loaded");
    check_recirculations(probes, 400);

    // every route out again, in random order
    routes.delete();
    for (int len = 1; len <= 32; len++) routes.push_back(route(9, 1'b0, len, base4));
    for (int len = 1; len <= 127; len++) routes.push_back(route(9, 1'b1, len, base6));
    routes.shuffle();
    foreach (routes[i]) begin
      pnj_command c = route_delete(id(), routes[i].family, routes[i].vrf, routes[i].len, routes[i].prefix);
      c.expect_completion(StOk);
      load(c);
      look_around(routes[i].vrf, routes[i].family, routes[i].len, routes[i].prefix);
    end
    settle();
    walk_check("after the deletes");
    check_counters();
  endtask

  task test_route_edges();
    route_t routes[$];
    address_t probes[$];
    logic [127:0] p67 = random_prefix(1'b1, 67);
    logic [127:0] lone = random_prefix(1'b1, 84);
    pnj_command c;
    start();
    backpressure();

    // ipv4 /32 in the trie under shorter routes
    routes.push_back(route(2, 1'b0, 8, 128'h0A00_0000));
    routes.push_back(route(2, 1'b0, 24, 128'h0A01_0200));
    routes.push_back(route(2, 1'b0, 32, 128'h0A01_0203));
    routes.push_back(route(2, 1'b0, 32, 128'hFFFF_FFFF));
    routes.push_back(route(2, 1'b0, 32, 128'h0));
    routes.push_back(route(2, 1'b0, 31, 128'h0A01_0204));
    // ipv6 at the pass boundary, /127 pairs, and a lone deep route that ends in pass 1
    routes.push_back(route(2, 1'b1, 66, p67));
    routes.push_back(route(2, 1'b1, 67, p67));
    routes.push_back(route(2, 1'b1, 68, p67));
    routes.push_back(route(2, 1'b1, 68, p67 | (128'h1 << 60)));
    routes.push_back(route(2, 1'b1, 127, p67 | 128'h2));
    routes.push_back(route(2, 1'b1, 127, p67 | 128'h4));
    routes.push_back(route(2, 1'b1, 126, p67 | 128'h4));
    routes.push_back(route(2, 1'b1, 127, '1 << 1));
    routes.push_back(route(2, 1'b1, 84, lone));
    add_routes(routes);
    c = route_add(id(), 1'b1, 2, 128, p67 | 128'h3, 1);
    c.expect_completion(StMalformed, RsLength);
    env.send(c);
    c = route_add(id(), 1'b0, 2, 33, 128'h0A01_0203, 1);
    c.expect_completion(StMalformed, RsLength);
    env.send(c);
    settle();
    foreach (routes[i]) look_around(routes[i].vrf, routes[i].family, routes[i].len, routes[i].prefix);
    look(2, 1'b1, p67 | 128'h3);
    look(2, 1'b1, p67 | 128'h2);
    look(2, 1'b1, p67 | 128'h5);
    walk_check("edges loaded");

    // the lone /84 is a tail at depth 10, past bit 67, and must not recirculate
    for (int i = 0; i < 8; i++) begin
      address_t a;
      a.vrf = 2;
      a.family = 1'b1;
      a.addr = lone | (env.random128() >> 84);
      probes.push_back(a);
    end
    check_recirculations(probes, 100);
    if (pnj_model_recirculates(2, longint'(lone[127:64]), longint'(lone[63:0])))
      env.fail("model: the lone /84 recirculates");

    routes.shuffle();
    foreach (routes[i]) begin
      c = route_delete(id(), routes[i].family, routes[i].vrf, routes[i].len, routes[i].prefix);
      c.expect_completion(StOk);
      load(c);
      look_around(routes[i].vrf, routes[i].family, routes[i].len, routes[i].prefix);
    end
    walk_check("after the deletes");
  endtask

  // two prefixes of one stride in a node of their own, each result replaced in turn
  task test_route_replace_leaf();
    start();
    backpressure();
    for (int round = 0; round < plusarg_int("rounds", 24) && !env.abort; round++) begin
      bit family = 1'(round % 2);
      int depth = env.range(1, family ? 10 : 4);
      int first = 8 + 6 * (depth - 1);
      int short_len = first + env.range(1, 5);
      int long_len = env.range(short_len + 1, first + 6);
      int vrf = env.range(0, 4095);
      logic [127:0] base = random_prefix(family, family ? 128 : 32);
      route_t pair[2];
      pnj_command c;
      pair[0] = route(vrf, family, short_len, base);
      pair[1] = route(vrf, family, long_len, base);
      foreach (pair[i]) begin
        c = route_add(id(), family, vrf, pair[i].len, pair[i].prefix, random_result());
        c.expect_completion(StOk);
        load(c);
      end
      settle();
      foreach (pair[i]) look_around(vrf, family, pair[i].len, pair[i].prefix);

      // replace one result at a time and look up both prefixes after each
      for (int k = 0; k < 2; k++) begin
        int which = (round / 2) % 2 == 0 ? k : 1 - k;
        c = route_add(id(), family, vrf, pair[which].len, pair[which].prefix, random_result());
        c.expect_completion(StOk);
        load(c);
        settle();
        foreach (pair[i]) look_around(vrf, family, pair[i].len, pair[i].prefix);
      end
      walk_check($sformatf("round %0d", round));

      foreach (pair[i]) begin
        c = route_delete(id(), family, vrf, pair[i].len, pair[i].prefix);
        c.expect_completion(StOk);
        load(c);
      end
      settle();
    end
    walk_check("after the rounds");
    check_counters();
  endtask

  task test_route_delete_twice();
    route_t path[$];
    route_t deep[$];
    bit deleted[string];
    int lengths[] = '{68, 69, 74, 76, 79, 80, 82, 86};
    logic [127:0] base6 = random_prefix(1'b1, 128);
    pnj_command c;
    start();
    backpressure();

    // every length on one path in the last vrf, then deep prefixes of the path added again
    path.push_back(route(4095, 1'b1, 0, '0));
    for (int len = 1; len <= 127; len++) path.push_back(route(4095, 1'b1, len, base6));
    foreach (lengths[i]) deep.push_back(route(4095, 1'b1, lengths[i], base6 ^ (128'(env.next32()) << 10)));
    add_routes(path);
    add_routes(deep);
    settle();
    foreach (deep[i]) look_around(deep[i].vrf, deep[i].family, deep[i].len, deep[i].prefix);
    walk_check("path loaded");

    // each deep prefix deleted twice back to back, so the second walk follows the first commit
    deep.shuffle();
    foreach (deep[i]) begin
      c = route_delete(id(), deep[i].family, deep[i].vrf, deep[i].len, deep[i].prefix);
      c.expect_completion(StOk);
      env.send(c);
      c = route_delete(id(), deep[i].family, deep[i].vrf, deep[i].len, deep[i].prefix);
      c.expect_completion(StNotFound);
      env.send(c);
      deleted[route_name(deep[i])] = 1'b1;
      look_around(deep[i].vrf, deep[i].family, deep[i].len, deep[i].prefix);
      look_around(deep[i].vrf, deep[i].family, deep[i].len + 1, base6);
    end
    settle();
    walk_check("deep prefixes deleted");

    // the rest of the path in random order
    path.shuffle();
    foreach (path[i]) begin
      c = route_delete(id(), path[i].family, path[i].vrf, path[i].len, path[i].prefix);
      c.expect_completion(deleted.exists(route_name(path[i])) ? StNotFound : StOk);
      load(c);
      look_around(path[i].vrf, path[i].family, path[i].len, path[i].prefix);
    end
    settle();
    walk_check("after the deletes");
    check_counters();
  endtask

  // generator cases through the command port

  int case_kind;
  int case_count;
  bit report_no_memory;

  task load_case(string name, int count, bit with_lookups);
    int vrf;
    int family;
    int len;
    longint hi;
    longint lo;
    int result;
    case_kind = pnj_gen_case_number(name);
    if (case_kind < 0) begin
      env.fail($sformatf("unknown generator case %s", name));
      env.abort = 1'b1;
      return;
    end
    case_count = pnj_gen_case(case_kind, count, seed, plusarg_int("step", 0));
    env.note($sformatf("case %s: %0d prefixes of %0d", name, case_count, count));
    if (with_lookups) begin
      for (int i = 0; i < 3 * case_count; i++) begin
        pnj_gen_lookup(i, vrf, family, hi, lo);
        env.add_pool(12'(vrf), 1'(family), {hi, lo});
      end
    end
    for (int i = 0; i < case_count; i++) begin
      pnj_gen_prefix(i, vrf, family, len, hi, lo, result);
      load(route_add(id(), 1'(family), vrf, len, {hi, lo}, result));
      if (with_lookups && env.auto_lookups < 4) env.auto_lookups += 8;
      if (report_no_memory && env.no_memory_count > 0) begin
        memory_table($sformatf("%s_first_no_memory", name), i + 1, 1'b0);
        report_no_memory = 1'b0;
      end
    end
  endtask

  task test_route_churn();
    int count = plusarg_int("count", 300);
    int updates = plusarg_int("updates", 600);
    bit loaded[int];
    int vrf;
    int family;
    int len;
    longint hi;
    longint lo;
    int result;
    start();
    backpressure();
    open_reset_window(60000);
    load_case(plusarg_string("case", "concentrated_random_step"), 2 * count, 1'b1);
    settle();
    // the first half stays, the second half churns
    for (int i = 0; i < case_count; i++) loaded[i] = 1'b1;
    for (int u = 0; u < updates && !env.abort; u++) begin
      int pick = env.range(case_count / 2, case_count - 1);
      pnj_gen_prefix(pick, vrf, family, len, hi, lo, result);
      if (loaded[pick] && env.range(0, 3) == 0)
        load(route_add(id(), 1'(family), vrf, len, {hi, lo}, random_result()));
      else if (loaded[pick]) begin
        load(route_delete(id(), 1'(family), vrf, len, {hi, lo}));
        loaded[pick] = 1'b0;
      end else begin
        load(route_add(id(), 1'(family), vrf, len, {hi, lo}, result));
        loaded[pick] = 1'b1;
      end
      env.auto_lookups += env.range(0, 40);
      env.wait_cycles(env.range(0, 60));
    end
    close_reset_window();
    walk_check("after the churn");
    check_counters();
  endtask

  // words per memory in the capacity derivation of the specification, by occupancy index
  function int capacity_words(int index, bit spread);
    int single[NumAlloc] = '{2, 288, 18432, 7915, 113, 1, 1, 1, 1, 1, 1, 3249, 3249, 279923, 49882, 11213, 7725, 7075,
                             3249, 3249, 3249, 15166, 8192};
    int wide[NumAlloc] = '{8192, 24437, 364, 4, 0, 0, 0, 0, 0, 0, 0, 279872, 93345, 54178, 44344, 11038, 7820, 7139,
                           3258, 3258, 3258, 19, 8192};
    return spread ? wide[index] : single[index];
  endfunction

  function int capacity_reserve(int index);
    if (index == 0) return 1;
    if (index <= 20) return 66;
    if (index == 21) return 33;
    return 32;
  endfunction

  // occupancy per memory from the OCCUPANCY registers, against the derivation at full count
  task capacity_table(string name, bit spread, int loaded, bit judge);
    int words[NumAlloc];
    read_occupancy(words);
    for (int a = 0; a < NumAlloc; a++) begin
      int larger = capacity_words(a, 1'b0) > capacity_words(a, 1'b1) ? capacity_words(a, 1'b0) : capacity_words(a, 1'b1);
      real measured = 100.0 * real'(words[a] + capacity_reserve(a)) / real'(alloc_depth(a));
      real derived = 100.0 * real'(capacity_words(a, spread) + capacity_reserve(a)) / real'(alloc_depth(a));
      real table_occupancy = 100.0 * real'(larger) / real'(alloc_depth(a));
      figure($sformatf("occupancy_%s_%0d_memory_%0d", name, loaded, a),
             $sformatf("%0d words %0.1f%% with reserve %0.1f%% without", words[a], measured,
                       100.0 * real'(words[a]) / real'(alloc_depth(a))),
             reduced ? "none" : $sformatf("%0d words %0.1f%% with reserve, table %0.1f%% of %0d words",
                                          capacity_words(a, spread), derived, table_occupancy, alloc_depth(a)));
      // the table rounds its occupancy to one decimal
      if (judge && measured > derived + 0.05)
        env.fail($sformatf("occupancy index %0d at %0.2f%%, over the %0.1f%% of the capacity derivation", a, measured,
                           derived));
    end
  endtask

  // a capacity case loaded through the command port, IPv4 first, then every generated lookup
  task test_capacity();
    string name = plusarg_string("case", "capacity_single_vrf");
    bit spread = name == "capacity_spread_vrf";
    int vrf;
    int family;
    int len;
    longint hi;
    longint lo;
    int result;
    int loaded = 0;
    bit full_count;
    start();
    case_count = pnj_gen_case(pnj_gen_case_number(name), plusarg_int("count", 256), seed, 0);
    env.note($sformatf("case %s: %0d prefixes", name, case_count));
    full_count = !reduced && case_count >= 262144 + 65536;

    // the load of load_case, split by family so that the IPv4 trie can be measured alone
    for (int family_pass = 0; family_pass < 2 && !env.abort; family_pass++) begin
      for (int i = 0; i < case_count && !env.abort; i++) begin
        pnj_gen_prefix(i, vrf, family, len, hi, lo, result);
        if (family != family_pass) continue;
        load(route_add(id(), 1'(family), vrf, len, {hi, lo}, result));
        loaded++;

        // progress often enough that a run stopped early still shows its count and occupancy
        if (loaded % 16384 == 0) begin
          settle();
          env.note($sformatf("%0d of %0d prefixes loaded at cycle %0d, %0d OK", loaded, case_count, env.cycle,
                             env.status_count[StOk]));
          capacity_table(name, spread, loaded, 1'b0);
        end else if (loaded % 2048 == 0) begin
          env.note($sformatf("%0d of %0d prefixes sent at cycle %0d, %0d OK", loaded, case_count, env.cycle,
                             env.status_count[StOk]));
        end

        // a simulator's output to a file is buffered, and a run killed at its time limit would lose hours of it
        if (loaded % 2048 == 0) $fflush();
      end
      settle();
      if (family_pass == 0 && walker.walk_tables() == 0 && walker.walk_prefixes[0] > 0)
        figure($sformatf("bits_per_ipv4_prefix_%s_%0d", name, walker.walk_prefixes[0]),
               $sformatf("%0.1f", walker.trie_bits() / real'(walker.walk_prefixes[0])), full_count ? "96" : "none");
      $fflush();
    end
    if (env.status_count[StOk] != case_count)
      env.fail($sformatf("%0d of %0d prefixes loaded", env.status_count[StOk], case_count));
    env.note($sformatf("%0d prefixes loaded at cycle %0d", loaded, env.cycle));
    capacity_table(name, spread, loaded, full_count);
    $fflush();

    for (int i = 0; i < 3 * case_count; i++) begin
      pnj_gen_lookup(i, vrf, family, hi, lo);
      look(vrf, 1'(family), {hi, lo});
      if (i % 64 == 63) env.wait_idle();
    end
    walk_check("with the case loaded");
    figure($sformatf("%s_loaded", name), $sformatf("%0d", env.status_count[StOk]), $sformatf("%0d", case_count));
    figure($sformatf("%s_lookups", name), $sformatf("%0d", 3 * case_count), "100000");
  endtask

  // an add and a delete of one prefix back to back, with lookups between and around them
  task test_add_delete_back_to_back();
    start();
    backpressure();
    open_reset_window(40000);
    for (int round = 0; round < plusarg_int("rounds", 60); round++) begin
      bit family = 1'(env.range(0, 1));
      int len = family ? env.range(1, 127) : env.range(1, 32);
      logic [127:0] prefix = random_prefix(family, len);
      pnj_command c;
      while (env.cmd_queue.size() > 0 && !env.abort) env.wait_cycles(1);
      if (env.range(0, 1)) env.send(route_add(id(), family, 1, len > 1 ? len - 1 : len, prefix, random_result()));
      c = route_add(id(), family, 1, len, prefix, random_result());
      c.expect_completion(StOk);
      env.send(c);
      // lookups spread over the add until it completes, so that its commit falls between two of them
      for (int i = 0; i < env.range(0, 3); i++) look(1, family, prefix);
      for (int i = 0; (i < 12 || env.sent.size() + env.cmd_queue.size() > 0) && !env.abort; i++) begin
        look(1, family, prefix);
        env.wait_cycles(env.range(0, 30));
      end
      c = route_delete(id(), family, 1, len, prefix);
      c.expect_completion(StOk);
      env.send(c);
      for (int i = 0; i < 20; i++) look_around(1, family, len, prefix);
      env.wait_cycles(env.range(0, 100));
    end
    close_reset_window();
    walk_check("after the adds and deletes");
    check_counters();
  endtask

  task test_default_delete_traffic();
    route_t routes[$];
    start();
    env.rsp_ready_percent = 90;
    routes.push_back(route(2, 1'b0, 0, '0));
    for (int i = 0; i < 40; i++) routes.push_back(route(2, 1'b0, env.range(8, 24), random_prefix(1'b0, 32)));
    routes.push_back(route(2, 1'b1, 0, '0));
    for (int i = 0; i < 20; i++) routes.push_back(route(2, 1'b1, env.range(16, 100), random_prefix(1'b1, 128)));
    add_routes(routes);
    settle();
    foreach (routes[i]) begin
      env.add_pool(2, routes[i].family, routes[i].prefix | (env.random128() & ~prefix_mask('1, routes[i].len, routes[i].family)));
      env.add_pool(2, routes[i].family, random_prefix(routes[i].family, 128));
    end
    env.auto_lookups = 1 << 30;
    open_reset_window(15000);
    for (int round = 0; round < plusarg_int("rounds", 30); round++) begin
      bit family = 1'(round % 2);
      env.send(route_delete(id(), family, 2, 0, '0));
      env.wait_cycles(env.range(30, 400));
      env.send(route_add(id(), family, 2, 0, '0, random_result()));
      env.wait_cycles(env.range(30, 400));
    end
    close_reset_window();
    env.auto_lookups = 0;
    settle();
    check_counters();
  endtask

  // a depth-1 node with 64 children of every format, and a root chunk with 64 children
  task test_last_prefix_shrink();
    route_t children[64][$];
    int order[$];
    start();
    backpressure();
    for (int c = 0; c < 64; c++) begin
      logic [127:0] base = {96'b0, 8'd10, 6'(c), 18'b0};
      case (c % 4)
        0: children[c].push_back(route(4, 1'b0, 16, base));
        1: begin
          children[c].push_back(route(4, 1'b0, 14, base));
          children[c].push_back(route(4, 1'b0, 15, base));
        end
        2: begin
          children[c].push_back(route(4, 1'b0, 22, base | 32'h0000_3C00));
          children[c].push_back(route(4, 1'b0, 23, base | 32'h0000_3E00));
        end
        default: begin
          children[c].push_back(route(4, 1'b0, 14, base));
          children[c].push_back(route(4, 1'b0, 16, base));
          children[c].push_back(route(4, 1'b0, 18, base | 32'h0000_C000));
          children[c].push_back(route(4, 1'b0, 24, base | 32'h0000_0100));
        end
      endcase
      add_routes(children[c]);
      order.push_back(c);
    end
    add_routes('{route(4, 1'b0, 8, 128'h0A00_0000)});
    for (int p = 0; p < 64; p++) add_routes('{route(5, 1'b0, 8, {96'b0, 8'(p), 24'b0})});
    walk_check("full node and root chunk");

    order.shuffle();
    foreach (order[i]) begin
      route_t gone[$] = children[order[i]];
      foreach (gone[j]) begin
        pnj_command c = route_delete(id(), gone[j].family, gone[j].vrf, gone[j].len, gone[j].prefix);
        c.expect_completion(StOk);
        load(c);
      end
      for (int k = 0; k < 64; k += 7) look_around(4, 1'b0, 16, {96'b0, 8'd10, 6'(k), 18'b0});
      look_around(4, 1'b0, 16, {96'b0, 8'd10, 6'(order[i]), 18'b0});
      if (i % 16 == 15) walk_check($sformatf("after %0d children removed", i + 1));
    end
    order.delete();
    for (int p = 0; p < 64; p++) order.push_back(p);
    order.shuffle();
    foreach (order[i]) begin
      pnj_command c = route_delete(id(), 1'b0, 5, 8, {96'b0, 8'(order[i]), 24'b0});
      c.expect_completion(StOk);
      load(c);
      look(5, 1'b0, {96'b0, 8'(order[i]), 24'h123456});
      look(5, 1'b0, {96'b0, 8'(order[(i + 1) % 64]), 24'h123456});
    end
    walk_check("after the deletes");
  endtask

  // every root chunk at 64 children and every root result, added and deleted under traffic
  task test_root_chunk_full();
    route_t routes[$];
    logic [31:0] slots;
    start();
    backpressure();
    if (!$test$plusargs("root_results_only"))
      for (int p = 0; p < 256; p++) routes.push_back(route(5, 1'b0, 8, {96'b0, 8'(p), 24'b0}));
    for (int len = 1; len < 8; len++)
      for (int v = 0; v < (1 << len); v++) routes.push_back(route(5, 1'b0, len, {96'b0, 32'(v) << (32 - len)}));
    for (int i = 0; i < 512; i++) env.add_pool(5, 1'b0, {96'b0, env.next32()});
    env.write(RegMaxUpdateSlots, 0);
    env.auto_lookups = 1 << 30;
    foreach (routes[i]) begin
      pnj_command c = route_add(id(), 1'b0, 5, routes[i].len, routes[i].prefix, random_result());
      c.expect_completion(StOk);
      load(c);
    end
    env.auto_lookups = 0;
    walk_check("with full root chunks");
    for (int p = 0; p < 256; p++) look_around(5, 1'b0, 8, {96'b0, 8'(p), 24'b0});
    routes.shuffle();
    env.auto_lookups = 1 << 30;
    foreach (routes[i]) begin
      pnj_command c = route_delete(id(), 1'b0, 5, routes[i].len, routes[i].prefix);
      c.expect_completion(StOk);
      load(c);
    end
    env.auto_lookups = 0;
    walk_check("after the deletes");
    env.read(RegMaxUpdateSlots, slots);
    figure("max_update_slots_root_chunk_full", $sformatf("%0d", slots), "128");
    if (slots > 104) env.fail($sformatf("MAX_UPDATE_SLOTS %0d over the 104 derived for any IPv4 update", slots));
  endtask

  task read_occupancy(output int values[NumAlloc]);
    logic [31:0] value;
    for (int a = 0; a < NumAlloc; a++) begin
      env.read(RegOccupancy + 12'(4 * a), value);
      values[a] = int'(value);
    end
  endtask

  // alloc_depth() of the reduced and default configurations, by occupancy index
  function int alloc_depth(int index);
    int full[NumAlloc] = '{9728, 29184, 22016, 9728, 512, 512, 512, 512, 512, 512, 512, 331776, 110592, 331776, 61440,
                           16384, 12288, 12288, 4096, 4096, 4096, 20480, 10240};
    if (!reduced) return full[index];
    if (index == 0) return 64;
    if (index <= 10) return 512;
    if (index <= 20) return 2048;
    if (index == 21) return 4096;
    return 512;
  endfunction

  task test_exhaustion_mid_insert();
    route_t routes[$];
    int ahead[NumAlloc];
    int after[NumAlloc];
    int limit = plusarg_int("count", 6000);
    int failed = 0;
    pnj_command c;
    start();
    pnj_model_config(819, 1, -1);
    env.rsp_ready_percent = 90;
    env.auto_lookups = 0;

    // lone /127s that branch at bits 8 to 19 and each need a chain of single words
    for (int i = 0; i < limit && !failed && !env.abort; i++) begin
      logic [127:0] prefix = random_prefix(1'b1, 127);
      prefix[127:120] = 8'h2A;
      routes.push_back(route(0, 1'b1, 127, prefix));
      c = route_add(id(), 1'b1, 0, 127, prefix, random_result());
      if (i >= plusarg_int("snapshot_after", 0)) begin
        settle();
        read_occupancy(ahead);
      end
      env.send(c);
      look(0, 1'b1, prefix);
      env.wait_idle();
      if (env.no_memory_count > 0) begin
        failed = 1;
        routes.pop_back();
        env.wait_cycles(200);
        read_occupancy(after);
        for (int a = 0; a < NumAlloc; a++)
          if (ahead[a] != after[a])
            env.fail($sformatf("OCCUPANCY[%0d] %0d before the failed insert, %0d after", a, ahead[a], after[a]));
        env.note($sformatf("NO_MEMORY in memory %0d after %0d routes", env.no_memory_detail, routes.size()));
      end
    end
    if (!failed) begin
      env.fail($sformatf("no NO_MEMORY after %0d inserts", limit));
      return;
    end
    foreach (routes[i]) if (i % 5 == 0) look_around(0, 1'b1, 127, routes[i].prefix);
    walk_check("after the failed insert");

    // deletes of every shape must complete in the full memory
    routes.shuffle();
    for (int i = 0; i < plusarg_int("deletes", 40) && i < routes.size(); i++) begin
      c = route_delete(id(), 1'b1, 0, 127, routes[i].prefix);
      c.expect_completion(StOk);
      env.send(c);
      look_around(0, 1'b1, 127, routes[i].prefix);
    end
    walk_check("after the deletes");
  endtask

  // the costliest route update: an IPv6 /127 below a depth-1 chain whose root chunk is full
  task test_slots_worst_shape();
    route_t routes[$];
    logic [127:0] first;
    logic [127:0] second;
    logic [31:0] last;
    logic [31:0] most;
    logic [7:0] chain_position = 8'h41;
    route_t spares[$];
    pnj_command c;
    start();
    env.rsp_ready_percent = 90;

    // a wide child at every even position of root chunk 1, a tail at every odd one
    for (int p = 64; p < 128; p++) begin
      if (p[0] == 1'b0) begin
        routes.push_back(route(7, 1'b1, 16, {8'(p), 8'h00, 112'b0}));
        routes.push_back(route(7, 1'b1, 16, {8'(p), 8'hC4, 112'b0}));
      end else if (8'(p) != chain_position) begin
        routes.push_back(route(7, 1'b1, 16, {8'(p), 8'h5C, 112'b0}));
      end
    end
    routes.push_back(route(7, 1'b1, 8, {chain_position, 120'b0}));
    first = {chain_position, 6'b000000, 114'(env.random128())};
    routes.push_back(route(7, 1'b1, 127, first));
    add_routes(routes);

    // lone /127s of another vrf, added and deleted, leave single words on the free lists of
    // every compact RAM, so the update below pops them and needs refill reads
    for (int i = 0; i < plusarg_int("spares", 8); i++) spares.push_back(route(8, 1'b1, 127, env.random128()));
    add_routes(spares);
    foreach (spares[i]) begin
      c = route_delete(id(), 1'b1, 8, 127, spares[i].prefix);
      c.expect_completion(StOk);
      load(c);
    end
    walk_check("with the chain below a full root chunk");

    // the second /127 parts from the first at the depth-1 chunk and needs 15 single words
    second = prefix_mask({chain_position, 6'b111111, 114'(env.random128())}, 127, 1'b1);
    settle();
    env.write(RegMaxUpdateSlots, 0);
    c = route_add(id(), 1'b1, 7, 127, second, random_result());
    c.expect_completion(StOk);
    env.run(c);
    routes.push_back(route(7, 1'b1, 127, second));
    env.wait_cycles(200);
    env.read(RegLastUpdateSlots, last);
    env.read(RegMaxUpdateSlots, most);
    figure("max_update_slots_worst_shape", $sformatf("%0d", most), "128");
    env.note($sformatf("worst shape add: %0d slots", last));
    if (most > 128) env.fail($sformatf("MAX_UPDATE_SLOTS %0d over 128 after the worst shape add", most));
    foreach (routes[i]) look_around(7, 1'b1, routes[i].len, routes[i].prefix);
    walk_check("after the worst shape add");

    // and back
    env.write(RegMaxUpdateSlots, 0);
    c = route_delete(id(), 1'b1, 7, 127, second);
    c.expect_completion(StOk);
    env.run(c);
    routes.pop_back();
    env.wait_cycles(200);
    env.read(RegMaxUpdateSlots, most);
    env.note($sformatf("worst shape delete: %0d slots", most));
    if (most > 128) env.fail($sformatf("MAX_UPDATE_SLOTS %0d over 128 after the worst shape delete", most));
    foreach (routes[i]) look_around(7, 1'b1, routes[i].len, routes[i].prefix);
    walk_check("after the delete");
  endtask

  task test_recirc_subtree_update();
    route_t routes[$];
    address_t probes[$];
    logic [127:0] base = random_prefix(1'b1, 64);
    start();
    env.rsp_ready_percent = 90;
    routes.push_back(route(6, 1'b1, 64, base));
    routes.push_back(route(6, 1'b1, 80, base | (128'h1234 << 48)));
    for (int i = 0; i < 8; i++) routes.push_back(route(6, 1'b1, 100, base | (128'(env.next32()) << 28) & ~(128'hF << 60)));
    add_routes(routes);
    settle();
    foreach (routes[i]) begin
      address_t a;
      a.vrf = 6;
      a.family = 1'b1;
      a.addr = routes[i].prefix | (env.random128() & ~prefix_mask('1, routes[i].len, 1'b1));
      probes.push_back(a);
      env.recirc_pool.push_back(a);
      env.pool.push_back(a);
    end
    check_recirculations(probes, 300);

    env.auto_lookups = 1 << 30;
    open_reset_window(20000);
    for (int round = 0; round < plusarg_int("rounds", 40); round++) begin
      logic [127:0] prefix = base | ((128'(env.next32()) << 28) & ~(128'hF << 60));
      address_t a;
      a.vrf = 6;
      a.family = 1'b1;
      a.addr = prefix | (env.random128() >> 100);
      env.pool.push_back(a);
      env.send(route_add(id(), 1'b1, 6, 100, prefix, random_result()));
      env.wait_cycles(env.range(20, 300));
      if (env.range(0, 1)) env.send(route_add(id(), 1'b1, 6, 100, prefix, random_result()));
      env.send(route_delete(id(), 1'b1, 6, 100, prefix));
      env.wait_cycles(env.range(20, 300));
    end
    close_reset_window();
    env.auto_lookups = 0;
    walk_check("after the updates");
  endtask

  // parity

  function int vrf_entry_root(int vrf, bit family);
    logic [1023:0] word;
    if (!port.read_word(0, 2 * vrf + family, word) || !word[31]) return -1;
    return int'(word[30:17]);
  endfunction

  task parity_lookups(int vrf, bit family, logic [127:0] addr, int count, int parity, int route_limit);
    for (int i = 0; i < count; i++) begin
      lookup_item_t item = item_at(vrf, family, addr);
      item.parity = parity;
      item.route_limit = route_limit;
      env.lookup(item);
    end
  endtask

  // parity tests need the backdoor; without it they fail rather than pass
  function bit backdoor_ready(int vrf, bit family);
    logic [1023:0] word;
    if (port.read_word(0, 2 * vrf + family, word)) return 1'b1;
    env.fail($sformatf("cannot run: the VRF entry of vrf %0d reads back with bad parity through the backdoor", vrf));
    return 1'b0;
  endfunction

  task expect_parity_capture(int mem, int addr, int count);
    logic [31:0] counted;
    env.read(RegParityCount + 12'(4 * mem), counted);
    if (counted != 32'(count)) env.fail($sformatf("PARITY_COUNT[%0d] reads %0d, expected %0d", mem, counted, count));
    else if (count > 0) env.scenarios.hit({"lookup_parity_", memory_class(mem)});
    env.expect_reg(RegErrMem, 32'h8000_0000 | 32'(mem), "ERR_MEM");
    env.expect_reg(RegErrAddr, 32'(addr), "ERR_ADDR");
    env.expect_reg(RegIrqStatus, 32'h1, "IRQ_STATUS");
    if (env.vif.irq !== 1'b1) env.fail("irq_o low with LOOKUP_PARITY set and enabled");
    env.write(RegIrqStatus, 32'h1);
    env.expect_reg(RegErrMem, 32'h0, "ERR_MEM after clearing LOOKUP_PARITY");
    env.write(RegParityCount + 12'(4 * mem), 0);
  endtask

  task test_lookup_parity_inject();
    int root;
    int count = 20;
    logic [1023:0] word;
    int result_index;
    start();
    env.write(RegIrqEnable, 32'h1);
    add_routes('{route(3, 1'b0, 0, '0), route(3, 1'b0, 7, 128'h0A00_0000), route(3, 1'b0, 8, 128'h0A00_0000),
                 route(3, 1'b0, 16, 128'h0A01_0000), route(3, 1'b0, 24, 128'h0A01_0200), route(4, 1'b0, 8, 128'h0A00_0000)});
    settle();
    if (!backdoor_ready(3, 1'b0)) return;

    // vrf entry: no route and no default
    port.flip_bit(0, 6, 0);
    parity_lookups(3, 1'b0, 128'h0A01_0203, count, 1, -1);
    parity_lookups(4, 1'b0, 128'h0A01_0203, count, 0, RouteWhole);
    settle();
    expect_parity_capture(0, 6, count);
    port.flip_bit(0, 6, 0);
    parity_lookups(3, 1'b0, 128'h0A01_0203, count, 0, RouteWhole);
    settle();

    // root node: only the default is left
    root = vrf_entry_root(3, 1'b0);
    if (root < 0) begin
      env.fail("backdoor: no root word for vrf 3");
      return;
    end
    port.flip_bit(1, root, 3);
    parity_lookups(3, 1'b0, 128'h0A01_0203, count, 1, 1);
    settle();
    expect_parity_capture(1, root, count);
    port.flip_bit(1, root, 3);

    // result word of the /7, held in the root's result array
    void'(port.read_word(1, root, word));
    result_index = int'(word[20*2+:20]) + walker.popcount_range({1'b0, word[486:232]}, 128, 132);
    port.flip_bit(22, result_index >> 1, 29);
    parity_lookups(3, 1'b0, 128'h0B00_0001, count, 1, -1);
    parity_lookups(3, 1'b0, 128'h0A01_0203, count, 0, RouteWhole);
    settle();
    expect_parity_capture(22, result_index >> 1, count);
    port.flip_bit(22, result_index >> 1, 29);
    parity_lookups(3, 1'b0, 128'h0B00_0001, count, 0, RouteWhole);
    walk_check("after the parity errors");
  endtask

  task test_update_parity_copy();
    int root;
    logic [1023:0] word;
    int first;
    pnj_command c;
    start();
    add_routes('{route(8, 1'b0, 8, 128'h0100_0000), route(8, 1'b0, 8, 128'h0200_0000), route(8, 1'b0, 8, 128'h0300_0000)});
    settle();
    if (!backdoor_ready(8, 1'b0)) return;
    root = vrf_entry_root(8, 1'b0);
    if (root < 0) begin
      env.fail("backdoor: no root word for vrf 8");
      return;
    end
    void'(port.read_word(1, root, word));
    first = int'(word[80+:19]);

    // the add copies chunk 0's compact array, whose first word is now bad
    port.flip_bit(12, first, 0);
    pnj_model_config(819, 0, 12);
    c = route_add(id(), 1'b0, 8, 8, 128'h0400_0000, 44);
    c.expect_completion(StParity, 12);
    env.send(c);
    settle();
    pnj_model_config(819, 0, -1);
    parity_lookups(8, 1'b0, 128'h0100_0001, 5, 1, 8);
    parity_lookups(8, 1'b0, 128'h0200_0001, 5, 0, RouteWhole);
    parity_lookups(8, 1'b0, 128'h0400_0001, 5, 0, RouteWhole);
    settle();
    env.expect_reg(RegIrqStatus, 32'hB, "IRQ_STATUS");
    check_counters();

    port.flip_bit(12, first, 0);
    c = route_add(id(), 1'b0, 8, 8, 128'h0400_0000, 44);
    c.expect_completion(StOk);
    env.send(c);
    parity_lookups(8, 1'b0, 128'h0400_0001, 5, 0, RouteWhole);
    walk_check("after the retry");
  endtask

  // host routes, acl and ecmp

  task test_host_and_trie_32();
    logic [127:0] a4 = 128'h0A01_0203;
    logic [127:0] a6 = random_prefix(1'b1, 128);
    pnj_command c;
    start();
    backpressure();
    for (int order = 0; order < 2; order++) begin
      for (int family = 0; family < 2; family++) begin
        logic [127:0] addr = family ? a6 : a4;
        int len = family ? 127 : 32;
        logic [127:0] prefix = family ? {addr[127:1], 1'b0} : addr;
        pnj_command steps[$];
        if (order == 0) begin
          steps.push_back(host_add(id(), 1'(family), 1, addr, 1000));
          steps.push_back(route_add(id(), 1'(family), 1, len, prefix, 2000));
          steps.push_back(host_delete(id(), 1'(family), 1, addr));
          steps.push_back(route_delete(id(), 1'(family), 1, len, prefix));
        end else begin
          steps.push_back(route_add(id(), 1'(family), 1, len, prefix, 2001));
          steps.push_back(host_add(id(), 1'(family), 1, addr, 1001));
          steps.push_back(route_delete(id(), 1'(family), 1, len, prefix));
          steps.push_back(host_delete(id(), 1'(family), 1, addr));
        end
        foreach (steps[s]) begin
          steps[s].expect_completion(StOk);
          env.send(steps[s]);
          for (int j = 0; j < 10; j++) look(1, 1'(family), addr);
          look(1, 1'(family), addr ^ 128'h1);
        end
        c = host_delete(id(), 1'(family), 1, addr);
        c.expect_completion(StNotFound);
        env.send(c);
      end
    end
    settle();
    check_counters();
  endtask

  task test_host_routes();
    logic [127:0] hosts[$];
    bit family[$];
    pnj_command c;
    start();
    backpressure();
    add_routes('{route(3, 1'b0, 8, 128'h0A00_0000), route(3, 1'b1, 16, 128'h2001 << 112)});
    open_reset_window(10000);
    for (int i = 0; i < plusarg_int("count", 200); i++) begin
      bit f = 1'(env.range(0, 1));
      logic [127:0] addr = f ? (128'h2001 << 112) | (env.random128() >> 16) : {96'b0, 8'd10, 24'(env.next32())};
      hosts.push_back(addr);
      family.push_back(f);
      c = host_add(id(), f, 3, addr, env.range(0, 1) ? random_result() : ecmp_result(env.range(0, 1023)));
      env.send(c);
      look(3, f, addr);
    end
    close_reset_window();
    settle();
    foreach (hosts[i]) begin
      look(3, family[i], hosts[i]);
      look(3, family[i], hosts[i] ^ 128'h1);
      look(4, family[i], hosts[i]);
    end
    foreach (hosts[i]) if (i % 2 == 0) env.send(host_delete(id(), family[i], 3, hosts[i]));
    settle();
    foreach (hosts[i]) look(3, family[i], hosts[i]);
    settle();
    check_counters();
  endtask

  task test_acl_rules();
    acl_rule_t rule;
    pnj_command c;
    int edges[] = '{999, 1000, 1499, 1500, 1600, 1601, 2000, 2001};
    start();
    backpressure();
    add_routes('{route(0, 1'b0, 0, '0), route(0, 1'b1, 0, '0)});

    open_reset_window(100000);
    for (int r = 0; r < plusarg_int("count", 120); r++) begin
      rule = acl_any(env.range(0, 1023), env.range(0, 255));
      rule.family = 1'(env.range(0, 1));
      rule.src_len = rule.family ? env.range(0, 128) : env.range(0, 32);
      rule.dst_len = rule.family ? env.range(0, 128) : env.range(0, 32);
      rule.src = prefix_mask(rule.family ? env.random128() : {96'b0, 8'd10, 24'(env.next32())}, rule.src_len, rule.family);
      rule.dst = prefix_mask(rule.family ? env.random128() : {96'b0, 8'd10, 24'(env.next32())}, rule.dst_len, rule.family);
      rule.src_port_lo = env.range(0, 2000);
      rule.src_port_hi = rule.src_port_lo + env.range(0, 63000);
      if (rule.src_port_hi > 65535) rule.src_port_hi = 65535;
      rule.dst_port_lo = env.range(0, 1) ? 443 : env.range(0, 1000);
      rule.dst_port_hi = rule.dst_port_lo + env.range(0, 1000);
      rule.proto_any = 1'(env.range(0, 1));
      rule.protocol = 6;
      rule.dscp_any = 1'(env.range(0, 3) != 0);
      rule.dscp = env.range(0, 63);
      env.send(acl_write(id(), rule));
      if (r % 10 == 9) env.send(acl_delete(id(), env.range(0, 1023)));
      for (int j = 0; j < 10; j++) look(0, 1'(env.range(0, 1)), env.range(0, 1) ? env.random128() : {96'b0, 8'd10, 24'(env.next32())});
    end
    close_reset_window();

    // a rule whose ports split an existing class, then probes at every edge
    rule = acl_any(1000, 1);
    rule.dst_port_lo = 1000;
    rule.dst_port_hi = 2000;
    env.send(acl_write(id(), rule));
    rule = acl_any(999, 2);
    rule.dst_port_lo = 1500;
    rule.dst_port_hi = 1600;
    env.send(acl_write(id(), rule));
    c = acl_write(id(), rule);
    c.expect_completion(StInUse);
    env.send(c);
    c = acl_delete(id(), 998);
    env.send(c);
    settle();
    foreach (edges[i]) begin
      lookup_item_t item = item_at(0, 1'b0, 128'h0A00_0001);
      item.req.dst_port = 16'(edges[i]);
      env.lookup(item);
    end
    settle();
    check_counters();
  endtask

  task test_ecmp_groups();
    int members[$];
    pnj_command c;
    lookup_item_t item;
    logic [31:0] slots;
    start();
    backpressure();
    for (int g = 0; g < 16; g++) begin
      members.delete();
      for (int m = 0; m < (g == 0 ? 64 : g == 1 ? 1 : env.range(1, 64)); m++) members.push_back(env.range(0, 16383));
      env.send(ecmp_write(id(), g, members));
      env.send(route_add(id(), 1'b0, 0, 16, {96'b0, 8'd10, 8'(g), 16'b0}, ecmp_result(g)));
      env.send(route_add(id(), 1'b1, 0, 48, (128'h2001_0DB8 << 96) | (128'(g) << 80), ecmp_result(g)));
    end
    env.send(route_add(id(), 1'b0, 0, 16, 128'h0A63_0000, ecmp_result(700)));
    env.send(route_add(id(), 1'b0, 0, 8, 128'h0A00_0000, 5));
    settle();
    for (int i = 0; i < 2000; i++) look(0, 1'(i % 2), i % 2 ? (128'h2001_0DB8 << 96) | (128'(env.range(0, 16)) << 80) | (env.random128() >> 48)
                                                      : {96'b0, 8'd10, 8'(env.range(0, 16)), 16'(env.next32())});

    // rewrites and empties under traffic
    for (int i = 0; i < 2000; i++) env.add_pool(0, 1'b0, {96'b0, 8'd10, 8'(env.range(0, 16)), 16'(env.next32())});
    env.auto_lookups = 1 << 30;
    open_reset_window(6000);
    for (int round = 0; round < 40; round++) begin
      int g = env.range(0, 15);
      members.delete();
      for (int m = 0; m < env.range(0, 64); m++) members.push_back(env.range(0, 16383));
      env.send(ecmp_write(id(), g, members));
      env.wait_cycles(env.range(20, 200));
    end
    close_reset_window();
    env.auto_lookups = 0;
    settle();

    // slots of 64-member rewrites, the allocator's included
    env.write(RegMaxUpdateSlots, 0);
    env.auto_lookups = 1 << 30;
    for (int round = 0; round < 24; round++) begin
      members.delete();
      for (int m = 0; m < 64; m++) members.push_back(env.range(0, 16383));
      env.send(ecmp_write(id(), round % 8, members));
    end
    env.auto_lookups = 0;
    settle();
    env.read(RegLastUpdateSlots, slots);
    if (slots < 34) env.fail($sformatf("LAST_UPDATE_SLOTS %0d after a 64-member write, under the 34 it issues itself", slots));
    env.read(RegMaxUpdateSlots, slots);
    figure("max_update_slots_ecmp_64", $sformatf("%0d", slots), "46");
    if (slots > 46) env.fail($sformatf("MAX_UPDATE_SLOTS %0d over the 46 derived for a 64-member ECMP write", slots));
    check_counters();
  endtask

  // the worked example of the ecmp hash, through the block
  task test_hash_worked_example();
    int members[$];
    lookup_item_t item;
    int seeds[] = '{32'hFFFF, 32'h1234};
    start();
    if (pnj_model_selftest() != 0) env.fail({"model hash against the worked example: ", pnj_model_message()});
    for (int i = 0; i < 64; i++) members.push_back(100 + i);
    env.send(ecmp_write(id(), 1, members));
    members = '{200, 201, 202, 203, 204};
    env.send(ecmp_write(id(), 2, members));
    env.send(route_add(id(), 1'b0, 0, 24, 128'hC000_0200, ecmp_result(2)));
    env.send(route_add(id(), 1'b0, 1, 24, 128'hC000_0200, ecmp_result(1)));
    env.send(route_add(id(), 1'b1, 0, 32, 128'h2001_0DB8 << 96, ecmp_result(2)));
    env.send(route_add(id(), 1'b1, 1, 32, 128'h2001_0DB8 << 96, ecmp_result(1)));
    settle();
    foreach (seeds[s]) begin
      env.write(RegHashSeed, 32'(seeds[s]));
      for (int vrf = 0; vrf < 2; vrf++) begin
        item = item_at(vrf, 1'b0, 128'hC000_0201);
        item.req.src = 128'hC633_6407;
        item.req.protocol = 6;
        item.req.src_port = 49152;
        item.req.dst_port = 443;
        env.lookup(item);
        item = item_at(vrf, 1'b1, 128'h2001_0DB8_0000_0000_0000_0000_0000_0001);
        item.req.src = 128'h2001_0DB8_0001_0000_0000_0000_0000_0002;
        item.req.protocol = 17;
        item.req.src_port = 1024;
        item.req.dst_port = 53;
        env.lookup(item);
      end
      settle();
    end
    check_counters();
  endtask

  // a rewrite of a group whose word reads back bad completes PARITY and leaves the group as it was
  task test_ecmp_parity();
    int members[$];
    pnj_command c;
    start();
    env.write(RegIrqEnable, 32'h1);
    for (int m = 0; m < 5; m++) members.push_back(300 + m);
    env.send(ecmp_write(id(), 3, members));
    env.send(route_add(id(), 1'b0, 2, 16, 128'h0A03_0000, ecmp_result(3)));
    settle();
    if (!backdoor_ready(2, 1'b0)) return;

    port.flip_bit(23, 3, 0);
    pnj_model_config(819, 0, 23);
    members = '{400, 401};
    c = ecmp_write(id(), 3, members);
    c.expect_completion(StParity, 23);
    env.send(c);
    settle();
    pnj_model_config(819, 0, -1);
    parity_lookups(2, 1'b0, 128'h0A03_0001, 5, 1, -1);
    settle();
    env.expect_reg(RegIrqStatus, 32'hB, "IRQ_STATUS");
    env.write(RegIrqStatus, 32'hA);
    expect_parity_capture(23, 3, 5);

    // once the word is good again the old members answer, and the rewrite goes through
    port.flip_bit(23, 3, 0);
    parity_lookups(2, 1'b0, 128'h0A03_0001, 5, 0, RouteWhole);
    c = ecmp_write(id(), 3, members);
    c.expect_completion(StOk);
    env.send(c);
    settle();
    parity_lookups(2, 1'b0, 128'h0A03_0001, 5, 0, RouteWhole);
    settle();
    check_counters();
  endtask

  task test_mixed_churn();
    acl_rule_t rule;
    int members[$];
    start();
    backpressure();
    open_reset_window(60000);
    load_case(plusarg_string("case", "concentrated_random_step"), plusarg_int("count", 200), 1'b1);
    for (int u = 0; u < plusarg_int("updates", 300) && !env.abort; u++) begin
      int vrf;
      int family;
      int len;
      longint hi;
      longint lo;
      int result;
      pnj_gen_prefix(env.range(0, case_count - 1), vrf, family, len, hi, lo, result);
      case (env.range(0, 5))
        0: env.send(route_delete(id(), 1'(family), vrf, len, {hi, lo}));
        1: env.send(route_add(id(), 1'(family), vrf, len, {hi, lo}, env.range(0, 1) ? result : ecmp_result(env.range(0, 15))));
        2: env.send(env.range(0, 1) ? host_add(id(), 1'(family), vrf, {hi, lo} | 128'h1, result)
                                    : host_delete(id(), 1'(family), vrf, {hi, lo} | 128'h1));
        3: begin
          members.delete();
          for (int m = 0; m < env.range(0, 8); m++) members.push_back(env.range(0, 16383));
          env.send(ecmp_write(id(), env.range(0, 15), members));
        end
        4: begin
          rule = acl_any(env.range(0, 63), env.range(0, 255));
          rule.dst_port_lo = env.range(0, 1000);
          rule.dst_port_hi = rule.dst_port_lo + env.range(0, 5000);
          env.send(acl_write(id(), rule));
        end
        default: env.send(acl_delete(id(), env.range(0, 63)));
      endcase
      env.auto_lookups += env.range(0, 40);
      env.wait_cycles(env.range(0, 80));
    end
    close_reset_window();
    settle();
    check_counters();
  endtask

  // shipped configuration

  task test_full_size();
    route_t spread[$];
    route_t routes[$];
    address_t probes[$];
    logic [127:0] hosts[$];
    bit host_family[$];
    int host_vrf[$];
    int vrfs[$];
    int members[$];
    int sweep;
    int occupancy[NumAlloc];
    bit deleted[string];
    logic [127:0] base4 = {96'b0, env.next32()};
    logic [127:0] base6 = random_prefix(1'b1, 128);
    acl_rule_t rule;
    lookup_item_t item;
    pnj_command c;

    start();
    if (reduced) env.fail("full_size runs only in the shipped configuration");

    // sweep
    sweep = int'(env.sweep_cycle - env.reset_release_cycle);
    env.note($sformatf("sweep took %0d cycles", sweep));
    if (sweep < SweepWords || sweep > SweepWords + 128) env.fail($sformatf("sweep took %0d cycles", sweep));
    env.expect_reg(RegStatus, 32'h1, "STATUS");
    for (int a = 0; a < NumAlloc; a++) env.expect_reg(RegOccupancy + 12'(4 * a), 0, $sformatf("OCCUPANCY[%0d]", a));
    for (int i = 0; i < 64; i++) look(env.range(0, 4095), 1'(i % 2), env.random128());
    settle();
    backpressure();

    // one route per family in VRFs across the whole VRF range, more roots than the reduced pool holds
    vrfs = '{0, 1, 4095, 4094, 2048, 2047};
    while (vrfs.size() < plusarg_int("vrfs", 80)) vrfs.push_back(env.range(2, 4093));
    foreach (vrfs[i]) begin
      spread.push_back(route(vrfs[i], 1'b0, env.range(1, 32), random_prefix(1'b0, 32)));
      spread.push_back(route(vrfs[i], 1'b1, env.range(1, 127), random_prefix(1'b1, 128)));
    end
    add_routes('{route(0, 1'b0, 0, '0), route(4095, 1'b1, 0, '0)});
    add_routes(spread);

    // every length on one path in the last VRF, and deep IPv6 routes that recirculate
    for (int len = 1; len <= 32; len++) routes.push_back(route(4095, 1'b0, len, base4));
    for (int len = 1; len <= 127; len++) routes.push_back(route(4095, 1'b1, len, base6));
    for (int i = 0; i < 16; i++) routes.push_back(route(4095, 1'b1, env.range(68, 127), base6 ^ (128'(env.next32()) << 10)));
    routes.push_back(route(4095, 1'b1, 84, random_prefix(1'b1, 84)));
    add_routes(routes);
    routes = {spread, routes};

    // a generator case over several VRFs, with its lookups running meanwhile
    load_case("capacity_spread_vrf", plusarg_int("count", 512), 1'b1);
    settle();
    if (env.no_memory_count > 0) env.fail("NO_MEMORY in the shipped configuration");
    read_occupancy(occupancy);
    if (occupancy[0] <= 64)
      env.fail($sformatf("%0d root words in use, no more than the reduced root pool holds", occupancy[0]));

    foreach (routes[i]) begin
      address_t a;
      look_around(routes[i].vrf, routes[i].family, routes[i].len, routes[i].prefix);
      a.vrf = 12'(routes[i].vrf);
      a.family = routes[i].family;
      a.addr = routes[i].prefix | (env.random128() & ~prefix_mask('1, routes[i].len, routes[i].family));
      if (!a.family) a.addr[127:32] = '0;
      probes.push_back(a);
    end
    check_recirculations(probes, 400);
    walk_check("routes loaded");

    // host routes in every bucket range of the full table, over trie routes and on their own
    for (int i = 0; i < plusarg_int("hosts", 200); i++) begin
      bit family = 1'(env.range(0, 1));
      int vrf = vrfs[env.range(0, vrfs.size() - 1)];
      logic [127:0] addr = family ? random_prefix(1'b1, 128) : {96'b0, env.next32()};
      hosts.push_back(addr);
      host_family.push_back(family);
      host_vrf.push_back(vrf);
      c = host_add(id(), family, vrf, addr, random_result());
      c.expect_completion(StOk);
      env.send(c);
      look(vrf, family, addr);
    end
    settle();
    foreach (hosts[i]) begin
      look(host_vrf[i], host_family[i], hosts[i]);
      look(host_vrf[i], host_family[i], hosts[i] ^ 128'h1);
      look(host_vrf[i] ^ 1, host_family[i], hosts[i]);
    end
    foreach (hosts[i]) begin
      if (i % 3 != 0) continue;
      c = host_delete(id(), host_family[i], host_vrf[i], hosts[i]);
      c.expect_completion(StOk);
      env.send(c);
    end
    settle();
    foreach (hosts[i]) look(host_vrf[i], host_family[i], hosts[i]);

    // a third of the routes out again
    // a deep route at /86 or shorter masks to the path's own prefix of that length, so the list can
    // hold a prefix twice and its second delete finds nothing
    routes.shuffle();
    foreach (routes[i]) begin
      string key = route_name(routes[i]);
      if (i % 3 != 0) continue;
      c = route_delete(id(), routes[i].family, routes[i].vrf, routes[i].len, routes[i].prefix);
      c.expect_completion(deleted.exists(key) ? StNotFound : StOk);
      deleted[key] = 1'b1;
      load(c);
      look_around(routes[i].vrf, routes[i].family, routes[i].len, routes[i].prefix);
    end
    settle();
    walk_check("after the deletes");
    check_counters();
    env.note($sformatf("routes and hosts done with %0d errors", env.errors));

    // ecmp groups at both ends of the group table, and routes that use them
    for (int g = 0; g < 8; g++) begin
      int group = g < 2 ? 1023 * g : env.range(2, 1022);
      members.delete();
      for (int m = 0; m < (g == 0 ? 64 : env.range(1, 64)); m++) members.push_back(env.range(0, 16383));
      env.send(ecmp_write(id(), group, members));
      env.send(route_add(id(), 1'b0, 4095, 16, {96'b0, 8'd172, 8'(g), 16'b0}, ecmp_result(group)));
      env.send(route_add(id(), 1'b1, 4095, 48, (128'h2001_0DB8 << 96) | (128'(g) << 80), ecmp_result(group)));
    end
    settle();
    for (int i = 0; i < 400; i++)
      look(4095, 1'(i % 2), i % 2 ? (128'h2001_0DB8 << 96) | (128'(env.range(0, 8)) << 80) | (env.random128() >> 48)
                                  : {96'b0, 8'd172, 8'(env.range(0, 8)), 16'(env.next32())});

    // acl rules at both ends of the rule range, both families
    for (int r = 0; r < 12; r++) begin
      rule = acl_any(r < 2 ? 1023 * r : env.range(2, 1022), env.range(0, 255));
      rule.family = 1'(r % 2);
      rule.dst_len = rule.family ? env.range(0, 64) : env.range(0, 24);
      rule.dst = prefix_mask(rule.family ? (128'h2001_0DB8 << 96) : {96'b0, 8'd172, 24'(env.next32())}, rule.dst_len,
                             rule.family);
      rule.dst_port_lo = env.range(0, 1) ? 443 : env.range(0, 2000);
      rule.dst_port_hi = rule.dst_port_lo + env.range(0, 1000);
      rule.proto_any = 1'(env.range(0, 1));
      rule.protocol = 6;
      env.send(acl_write(id(), rule));
    end
    env.send(acl_delete(id(), 1023));
    settle();
    for (int i = 0; i < 400; i++) begin
      item = item_at(4095, 1'(i % 2), i % 2 ? (128'h2001_0DB8 << 96) | (env.random128() >> 32)
                                           : {96'b0, 8'd172, 8'(env.range(0, 8)), 16'(env.next32())});
      if (env.range(0, 1)) item.req.dst_port = 16'd443;
      env.lookup(item);
    end
    settle();
    walk_check("with ecmp and acl");
    check_counters();
  endtask

  // reset and backpressure

  task test_reset_mid_traffic();
    logic [31:0] data;
    bit slverr;
    int waits;
    for (int round = 0; round < plusarg_int("rounds", 3); round++) begin
      start();
      backpressure();
      load_case("random_random_step", 400, 1'b1);
      env.auto_lookups = 1 << 30;
      env.wait_cycles(env.range(1, 3000));
      env.note("reset in mid-traffic");
      env.reset_dut(env.range(1, 20));
      env.apb_transfer(1'b0, RegId, '0, data, slverr, waits);
      if (data !== 32'h504E_4A01 || slverr || waits != 0)
        env.fail($sformatf("ID in the first cycle after reset: 0x%08h, pslverr %0d, %0d wait states", data, slverr, waits));
      env.wait_sweep(SweepWords + 4096);
      env.expect_reg(RegStatus, 32'h1, "STATUS after the sweep");
      for (int i = 0; i < 300; i++) begin
        int vrf;
        int family;
        longint hi;
        longint lo;
        pnj_gen_lookup(i, vrf, family, hi, lo);
        look(vrf, 1'(family), {hi, lo});
      end
      settle();
      check_counters();
      walk_check("after the reset");
    end
  endtask

  // one stall of the response stream while lookups arrive at one per cycle
  task test_response_stall();
    start();
    env.rsp_ready_percent = 100;
    for (int i = 0; i < plusarg_int("lookups", 400); i++) look(0, 1'b0, {96'b0, env.next32()});
    env.wait_cycles(plusarg_int("before", 40));
    env.rsp_low_left = plusarg_int("hold", 300);
    settle();
    check_counters();
  endtask

  task test_response_backpressure();
    start();
    load_case("concentrated_random_step", 100, 1'b1);
    settle();
    env.rsp_ready_percent = 30;
    env.long_stall_permille = 20;
    open_reset_window(10000);
    env.auto_lookups = plusarg_int("lookups", 6000);
    close_reset_window();
    env.wait_idle();
    if (env.stall_cycles == 0) env.fail("response backpressure never reached req_ready_o");
    settle();
    check_counters();
  endtask

  // measurements

  function void figure(string name, string value, string target);
    $display("FIGURE %s %s %s", name, value, target);
  endfunction

  // recirculation patterns of the envelope, per 128 requests
  function void set_pattern(string kind);
    env.pattern.delete();
    for (int i = 0; i < 128; i++) env.pattern.push_back(1'b0);
    if (kind == "burst") begin
      for (int b = 0; b < 4; b++) for (int k = 0; k < 4; k++) env.pattern[16 * b + k] = 1'b1;
      env.pattern[80] = 1'b1;
    end else begin
      for (int k = 0; k < 17; k++) env.pattern[(k * 128) / 17] = 1'b1;
    end
  endfunction

  task envelope_run(string kind, int cycles, bit updates);
    route_t churn[$];
    bit present[$];
    address_t candidates[$];
    logic [31:0] value;
    longint stop;
    int recirc_clusters = 16;
    logic [31:0] stalls;
    start();

    // ipv4 table, ipv6 routes below bit 68 in clusters that recirculate, and plain ipv6 routes
    load_case("concentrated_random_step", plusarg_int("count", 400), 1'b1);
    for (int c = 0; c < recirc_clusters; c++) begin
      logic [127:0] base = random_prefix(1'b1, 64);
      add_routes('{route(0, 1'b1, 64, base), route(0, 1'b1, 100, base | (128'h1 << 30)),
                   route(0, 1'b1, 100, base | (128'h3 << 30))});
      for (int k = 0; k < 8; k++) begin
        address_t a;
        a.vrf = 0;
        a.family = 1'b1;
        a.addr = base | (128'h1 << 30) | (env.random128() >> 100);
        candidates.push_back(a);
      end
    end
    settle();
    foreach (candidates[k])
      if (pnj_model_recirculates(0, longint'(candidates[k].addr[127:64]), longint'(candidates[k].addr[63:0])) != 0)
        env.recirc_pool.push_back(candidates[k]);
    for (int i = env.pool.size() - 1; i >= 0; i--)
      if (env.pool[i].family && pnj_model_recirculates(int'(env.pool[i].vrf), longint'(env.pool[i].addr[127:64]),
                                                       longint'(env.pool[i].addr[63:0])))
        env.pool.delete(i);
    for (int i = 0; i < 64; i++) begin
      churn.push_back(route(0, 1'b0, 24, {96'b0, 8'd198, 16'(env.next32()), 8'b0}));
      present.push_back(1'b0);
    end
    settle();
    if (env.recirc_pool.size() == 0) env.fail("no recirculating address in the table");

    env.write(RegStallCycles, 0);
    env.write(RegMaxUpdateSlots, 0);
    env.write(RegRecirculations, 0);
    env.stall_cycles = 0;
    env.recirc_accepted = 0;
    env.latency_max = 0;
    env.latency_max_recirc = 0;
    set_pattern(kind);
    env.rate = 0.776;
    env.burst = 3.0;
    env.tokens = 0;
    env.auto_lookups = 1 << 30;

    stop = env.cycle + cycles;
    open_reset_window(cycles);
    while (env.cycle < stop && !env.abort) begin
      if (updates) begin
        int k = env.range(0, churn.size() - 1);
        if (present[k]) env.send(route_delete(id(), 1'b0, 0, 24, churn[k].prefix));
        else env.send(route_add(id(), 1'b0, 0, 24, churn[k].prefix, random_result()));
        present[k] = !present[k];
        env.wait_cycles(env.range(575, 1725));
      end else begin
        env.wait_cycles(1000);
      end
    end
    close_reset_window();
    env.auto_lookups = 0;
    settle();

    env.read(RegStallCycles, stalls);
    figure({"stall_cycles_", kind}, $sformatf("%0d", stalls), "0");
    if (stalls != 0 || env.stall_cycles != 0)
      env.fail($sformatf("%0d request stall cycles (testbench count %0d)", stalls, env.stall_cycles));
    figure({"latency_max_", kind}, $sformatf("%0d", env.latency_max), "64");
    figure({"latency_max_recirculated_", kind}, $sformatf("%0d", env.latency_max_recirc), "none");
    if (env.latency_max > 64) env.fail($sformatf("latency of a lookup not recirculated reached %0d cycles", env.latency_max));
    env.read(RegMaxUpdateSlots, value);
    figure({"max_update_slots_", kind}, $sformatf("%0d", value), "128");
    if (updates && value > 128) env.fail($sformatf("MAX_UPDATE_SLOTS %0d over 128", value));
    figure({"recirculated_share_", kind}, $sformatf("%0.3f", real'(env.recirc_accepted) / real'(env.accepted)), "0.14");
    env.read(RegRecirculations, value);
    if (longint'(value) != env.recirc_accepted)
      env.fail($sformatf("RECIRCULATIONS %0d, %0d lookups recirculate by the table", value, env.recirc_accepted));
  endtask

  // allocator register of a memory by occupancy index, or of the first refused request's memory
  // as the refusal left it for index -1
  function int alloc_register(int index, int item);
    return index < 0 ? walker.port.refusal_value(item) : walker.port.alloc_value(index, item);
  endfunction

  // free space of one allocator: gap, lists, reserve and high-water mark
  function string free_space(int index);
    int free = alloc_register(index, 1);
    int gap = alloc_register(index, 0);
    int large_words = alloc_register(index, 7);
    int blocks = 0;
    int listed = large_words;
    string lists = "";
    for (int k = 0; k < MaxBlock; k++) begin
      int count = alloc_register(index, 10 + k);
      if (count == 0) continue;
      blocks += count;
      listed += count * (k + 1);
      lists = {lists, $sformatf(" %0dx%0d", count, k + 1)};
    end
    if (large_words > 0) begin
      blocks += alloc_register(index, 10 + MaxBlock);
      lists = {lists, $sformatf(" large %0d in %0d, head %0d", large_words,
                                alloc_register(index, 10 + MaxBlock), alloc_register(index, 8))};
    end
    return $sformatf("free %0d, gap %0d (%0d to %0d), %0d in %0d listed blocks%s, %0d off the lists, reserve %0d, high-water mark %0d, lost %0d",
                     free, gap, alloc_register(index, 3), alloc_register(index, 4), listed, blocks,
                     lists == "" ? "" : {":", lists}, free - gap - listed, alloc_register(index, 5),
                     alloc_register(index, 6), alloc_register(index, 9));
  endfunction

  // every allocatable memory from its OCCUPANCY register and the allocator's own registers, and
  // the first refused request. Commands are still in flight at the first NO_MEMORY, so the
  // register and backdoor figures are read some cycles apart and are only checked against each
  // other once the load has settled.
  task memory_table(string name, int sent, bit settled);
    int words[NumAlloc];
    int failing = walker.alloc_index(env.no_memory_detail);
    read_occupancy(words);
    env.note($sformatf("%s: %0d adds sent, %0d OK, %0d NO_MEMORY, first in memory %0d", name, sent,
                       env.status_count[StOk], env.no_memory_count, env.no_memory_detail));
    if (failing >= 0)
      figure(name, $sformatf("memory %0d at %0d of %0d words with a reserve of %0d", env.no_memory_detail,
                             words[failing], alloc_depth(failing), walker.port.alloc_value(failing, 5)), "none");
    if (walker.port.refusal_value(-1) > 0) begin
      string kind = walker.port.refusal_value(-4) != 0 ? "privileged" : "ordinary";
      env.note($sformatf("%s: %0d allocations refused, the first of %0d words in memory index %0d, %s, with %s", name,
                         walker.port.refusal_value(-1), walker.port.refusal_value(-3), walker.port.refusal_value(-2),
                         kind, free_space(-1)));
    end
    for (int a = 0; a < NumAlloc; a++) begin
      string mark = a == failing ? " (failed)" : "";
      env.note($sformatf("%s memory index %0d%s: occupancy %0d of %0d (%0.1f%% with the reserve), %0d refused, %s", name,
                         a, mark, words[a], alloc_depth(a), 100.0 * real'(words[a] + walker.port.alloc_value(a, 5)) /
                         real'(alloc_depth(a)), walker.port.refusal_value(-100 - a), free_space(a)));
      if (settled && words[a] + walker.port.alloc_value(a, 1) + walker.port.alloc_value(a, 9) != alloc_depth(a))
        env.fail($sformatf("memory index %0d: OCCUPANCY %0d, free and lost words do not add up to its depth %0d", a,
                           words[a], alloc_depth(a)));
    end
  endtask

  task test_memstats();
    int count = plusarg_int("count", 300);
    string only = plusarg_string("case", "");
    for (int kind = 0; kind <= 10; kind++) begin
      string name = pnj_gen_case_name(kind);
      real bits;
      if (only != "" && only != name) continue;
      start();
      pnj_model_config(819, 1, -1);
      report_no_memory = 1'b1;
      walker.port.clear_refusals();
      load_case(name, count, 1'b0);
      report_no_memory = 1'b0;
      settle();
      if (env.no_memory_count > 0) begin
        memory_table($sformatf("%s_end", name), case_count, 1'b1);
        env.fail($sformatf("case %s does not fit the configuration at %0d prefixes", name, count));
      end
      if (walker.walk_tables() != 0) continue;
      bits = walker.trie_bits() / real'(walker.walk_prefixes[kind <= 8 ? 0 : 1]);
      figure($sformatf("bits_per_prefix_%s_%0d", name, case_count), $sformatf("%0.1f", bits),
             name == "concentrated_random_step" ? "96" : "none");
      // the target is stated for 256k prefixes in the default configuration
      if (name == "concentrated_random_step") begin
        if (reduced || case_count < 262144)
          env.note($sformatf("bits per prefix not judged against 96: %0d prefixes in the %s configuration", case_count,
                             reduced ? "reduced" : "default"));
        else if (bits > 96.0) env.fail($sformatf("%0.1f bits per prefix in the /24-concentrated random-step case", bits));
      end
    end
  endtask

  task test_alloc_fill();
    int candidates = plusarg_int("count", 12000);
    bit loaded[int];
    int order[$];
    int vrf;
    int family;
    int len;
    longint hi;
    longint lo;
    int result;
    logic [31:0] occupancy;
    int index;
    start();
    pnj_model_config(819, 1, -1);
    env.rsp_ready_percent = 100;
    case_count = pnj_gen_case(pnj_gen_case_number(plusarg_string("case", "random_random_step")), candidates, seed, 0);
    for (int i = 0; i < case_count && env.no_memory_count == 0 && !env.abort; i++) begin
      if (order.size() > 0 && env.range(0, 3) == 0) begin
        int k = env.range(0, order.size() - 1);
        pnj_gen_prefix(order[k], vrf, family, len, hi, lo, result);
        env.send(route_delete(id(), 1'(family), vrf, len, {hi, lo}));
        order.delete(k);
      end
      pnj_gen_prefix(i, vrf, family, len, hi, lo, result);
      env.send(route_add(id(), 1'(family), vrf, len, {hi, lo}, result));
      order.push_back(i);
      env.wait_idle();
    end
    if (env.no_memory_count == 0) begin
      env.fail($sformatf("no NO_MEMORY within %0d prefixes", case_count));
      return;
    end
    env.wait_cycles(200);
    index = walker.alloc_index(env.no_memory_detail);
    if (index < 0) begin
      env.fail($sformatf("NO_MEMORY names memory %0d, which is not allocatable", env.no_memory_detail));
      return;
    end
    env.read(RegOccupancy + 12'(4 * index), occupancy);
    figure("alloc_fill_percent", $sformatf("%0.1f", 100.0 * real'(occupancy) / real'(alloc_depth(index))), "85");
    env.note($sformatf("first NO_MEMORY in memory %0d at %0d of %0d words, %0d routes", env.no_memory_detail, occupancy,
                       alloc_depth(index), order.size() - 1));
    env.note($sformatf("first refusal of %0d words, with %s", walker.port.refusal_value(-3), free_space(-1)));
    if (real'(occupancy) < 0.85 * real'(alloc_depth(index)))
      env.fail($sformatf("first NO_MEMORY at %0.1f%% occupancy of memory %0d", 100.0 * real'(occupancy) /
                         real'(alloc_depth(index)), env.no_memory_detail));
    walk_check("at the first NO_MEMORY");
  endtask

  `include "pnj_tb_ecmp_host_tests.svh"
  `include "pnj_tb_acl_tests.svh"
  `include "pnj_tb_corner_tests.svh"
  `include "pnj_tb_port_tests.svh"
  `include "pnj_tb_cmd_tests.svh"
  `include "pnj_tb_alloc_tests.svh"
  `include "pnj_tb_copy_tests.svh"
  `include "pnj_tb_cross_tests.svh"

  task run_test(string name);
    bit known;
    env.scenarios.claim_case(name);
    case (name)
      "reset_sweep": test_reset_sweep();
      "register_access": test_register_access();
      "register_counters": test_register_counters();
      "empty_lookups": test_empty_lookups();
      "malformed_commands": test_malformed_commands();
      "malformed_beat_gaps": test_malformed_beat_gaps();
      "route_default": test_route_default();
      "route_basic": test_route_basic();
      "route_edges": test_route_edges();
      "route_delete_twice": test_route_delete_twice();
      "route_replace_leaf": test_route_replace_leaf();
      "default_delete_traffic": test_default_delete_traffic();
      "add_delete_back_to_back": test_add_delete_back_to_back();
      "capacity_single_vrf": test_capacity();
      "capacity_spread_vrf": test_capacity();
      "last_prefix_shrink": test_last_prefix_shrink();
      "root_chunk_full": test_root_chunk_full();
      "exhaustion_mid_insert": test_exhaustion_mid_insert();
      "exhaustion_delete_all": test_exhaustion_mid_insert();
      "slots_worst_shape": test_slots_worst_shape();
      "recirc_subtree_update": test_recirc_subtree_update();
      "lookup_parity_inject": test_lookup_parity_inject();
      "update_parity_copy": test_update_parity_copy();
      "host_and_trie_32": test_host_and_trie_32();
      "host_routes": test_host_routes();
      "acl_rules": test_acl_rules();
      "ecmp_groups": test_ecmp_groups();
      "hash_worked_example": test_hash_worked_example();
      "ecmp_parity": test_ecmp_parity();
      "mixed_churn": test_mixed_churn();
      "reset_mid_traffic": test_reset_mid_traffic();
      "response_backpressure": test_response_backpressure();
      "response_stall": test_response_stall();
      "memstats": test_memstats();
      "alloc_fill": test_alloc_fill();
      "full_size": test_full_size();
      // variants of one test differ in their plusargs only
      default:
        if (name.substr(0, 10) == "route_churn") test_route_churn();
        else if (name.substr(0, 3) == "acl_") run_acl_test(name);
        else if (name.substr(0, 3) == "rate" || name.substr(0, 6) == "latency")
          envelope_run(plusarg_string("pattern", "share"), plusarg_int("cycles", 200000), 1'b1);
        else begin
          run_ecmp_host(name, known);
          if (!known) run_corner_test(name, known);
          if (!known) run_port_test(name, known);
          if (!known) run_cmd_test(name, known);
          if (!known) run_alloc_test(name, known);
          if (!known) run_copy_test(name, known);
          if (!known) run_cross_test(name, known);
          if (!known) env.fail($sformatf("unknown test %s", name));
        end
    endcase
  endtask
endclass
