  // deep ipv6 routes below bit 68 in clusters of vrf 0, whose addresses recirculate
  task recirc_clusters(int clusters, output logic [127:0] bases[$]);
    address_t candidates[$];
    bases.delete();
    for (int c = 0; c < clusters; c++) begin
      logic [127:0] base = random_prefix(1'b1, 64);
      bases.push_back(base);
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
    if (env.recirc_pool.size() == 0) env.fail("cannot run: no recirculating address in the table");
  endtask

  function logic [127:0] deep_prefix(logic [127:0] base);
    return base | (128'(env.range(4, 1023)) << 30);
  endfunction

  task expect_count(int mem, int count, string when);
    logic [31:0] value;
    env.read(RegParityCount + 12'(4 * mem), value);
    if (value != 32'(count)) env.fail($sformatf("PARITY_COUNT[%0d] reads %0d %s, expected %0d", mem, value, when, count));
  endtask

  task expect_capture(int mem, int addr, string when);
    env.expect_reg(RegErrMem, 32'h8000_0000 | 32'(mem), {"ERR_MEM ", when});
    env.expect_reg(RegErrAddr, 32'(addr), {"ERR_ADDR ", when});
  endtask

  // latency of every response against the figures of the interface specification

  task expect_latencies(string what, int expected[$]);
    string seen = "";
    foreach (env.latency_log[i]) seen = {seen, $sformatf(" %0d", env.latency_log[i])};
    env.note($sformatf("%s: latencies%s", what, seen));
    if (env.latency_log.size() != expected.size())
      env.fail($sformatf("%s: %0d responses, %0d expected", what, env.latency_log.size(), expected.size()));
    else
      foreach (expected[i])
        if (env.latency_log[i] != expected[i])
          env.fail($sformatf("%s: lookup %0d of %0d took %0d cycles to its response, %0d expected", what, i + 1,
                             expected.size(), env.latency_log[i], expected[i]));
    env.latency_log.delete();
  endtask

  task lookup_train(string what, lookup_item_t items[$], int expected[$]);
    settle();
    env.latency_log.delete();
    foreach (items[i]) env.lookup(items[i]);
    settle();
    expect_latencies(what, expected);
  endtask

  task test_lookup_latency();
    int vrf = 2;
    logic [127:0] base = 128'h2001_0DB8_0000_0042_0000_0000_0000_0000;
    int members[$] = '{300, 301, 302};
    lookup_item_t plain4;
    lookup_item_t host4;
    lookup_item_t ecmp4;
    lookup_item_t acl4;
    lookup_item_t miss4;
    lookup_item_t plain6;
    lookup_item_t deep6[2];
    lookup_item_t items[$];
    int expected[$];
    pnj_command c;
    start();
    add_routes('{route(vrf, 1'b0, 8, 128'h0A00_0000), route(vrf, 1'b0, 24, 128'h0A01_0200),
                 route(vrf, 1'b1, 48, 128'h2001_0DB8_0007 << 80), route(vrf, 1'b1, 64, base),
                 route(vrf, 1'b1, 100, base | (128'h5 << 28))});
    c = ecmp_write(id(), 5, members);
    c.expect_completion(StOk);
    load(c);
    c = route_add(id(), 1'b0, vrf, 16, 128'h0B0B_0000, ecmp_result(5));
    c.expect_completion(StOk);
    load(c);
    c = host_add(id(), 1'b0, vrf, 128'h0A01_0207, 4321);
    c.expect_completion(StOk);
    load(c);
    load(acl_expect(acl_write(id(), acl_ports(0, 66, 4000, 4000)), StOk));
    settle();

    plain4 = item_at(vrf, 1'b0, 128'h0A01_0299);
    host4 = item_at(vrf, 1'b0, 128'h0A01_0207);
    ecmp4 = item_at(vrf, 1'b0, 128'h0B0B_1234);
    acl4 = item_at(vrf, 1'b0, 128'h0A01_0231);
    acl4.req.dst_port = 4000;
    miss4 = item_at(vrf, 1'b0, 128'hC0A8_0001);
    plain6 = item_at(vrf, 1'b1, 128'h2001_0DB8_0007_0000_0000_0000_0000_0001);
    foreach (deep6[k]) deep6[k] = item_at(vrf, 1'b1, base | (128'h5 << 28) | 128'(env.range(0, 1 << 20)));
    if (!deep6[0].recirc || !deep6[1].recirc || plain6.recirc) begin
      env.fail("cannot run: the deep addresses do not recirculate by the table, or the plain one does");
      return;
    end
    env.keep_latency = 1'b1;

    // each alone on an idle block
    lookup_train("route alone", '{plain4}, '{34});
    lookup_train("host route alone", '{host4}, '{34});
    lookup_train("ecmp route alone", '{ecmp4}, '{34});
    lookup_train("acl hit alone", '{acl4}, '{34});
    lookup_train("route miss alone", '{miss4}, '{34});
    lookup_train("ipv6 route alone", '{plain6}, '{34});
    lookup_train("recirculated lookup alone", '{deep6[0]}, '{55});

    // back to back: a lookup accepted one cycle after a recirculated one leaves one cycle after it
    lookup_train("recirculated then plain", '{deep6[0], plain4}, '{55, 55});
    lookup_train("plain then recirculated", '{plain4, deep6[0]}, '{34, 55});
    lookup_train("two recirculated then three plain", '{deep6[0], deep6[1], plain6, host4, ecmp4}, '{55, 55, 55, 55, 55});
    items.delete();
    expected.delete();
    for (int i = 0; i < 16; i++) begin
      items.push_back(i % 3 == 0 ? plain4 : i % 3 == 1 ? ecmp4 : plain6);
      expected.push_back(34);
    end
    lookup_train("sixteen plain back to back", items, expected);
    items.delete();
    expected.delete();
    items.push_back(deep6[1]);
    expected.push_back(55);
    for (int i = 0; i < 12; i++) begin
      items.push_back(i % 2 ? host4 : acl4);
      expected.push_back(55);
    end
    lookup_train("recirculated then twelve plain", items, expected);
    env.keep_latency = 1'b0;
    check_counters();
  endtask

  // worst queueing inside the envelope

  // Requests come as densely as 0.776 n + 3 allows, with a pause of pause_length cycles from pause_at, and
  // requests 0 to 65 recirculate in groups of four at every 16th request, 18 of about 134.
  function void worst_plan(int pause_at, int pause_length, output bit plan[$], output bit recirc[$]);
    int times[$];
    plan.delete();
    recirc.delete();
    for (int t = 0; t < 170; t++) begin
      bit take = t < pause_at || t >= pause_at + pause_length;
      for (int i = 0; take && i < times.size(); i++)
        if (1000 * (times.size() - i + 1) > 776 * (t - times[i] + 1) + 3000) take = 1'b0;
      plan.push_back(take);
      if (take) begin
        recirc.push_back(times.size() < 66 && times.size() % 16 < 4);
        times.push_back(t);
      end
    end
  endfunction

  function bit inside_envelope(bit plan[$], bit recirc[$]);
    int times[$];
    int count;
    foreach (plan[t]) if (plan[t]) times.push_back(t);
    foreach (times[i])
      for (int j = i; j < times.size(); j++)
        if (1000 * (j - i + 1) > 776 * (times[j] - times[i] + 1) + 3000) return 1'b0;
    foreach (recirc[i]) begin
      count = 0;
      for (int j = i; j < i + 16 && j < recirc.size(); j++) count += recirc[j];
      if (count > 4) return 1'b0;
      count = 0;
      for (int j = i; j < i + 128 && j < recirc.size(); j++) count += recirc[j];
      if (count > 18) return 1'b0;
    end
    count = 0;
    foreach (recirc[i]) count += recirc[i];
    return 100 * count <= 14 * recirc.size();
  endfunction

  // one run of the plan, with an ecmp write handed over ecmp_lead cycles ahead of it unless ecmp_lead < 0
  task worst_run(string what, bit plan[$], bit recirc[$], int ecmp_lead, int expected_plain, int expected_index,
                 int expected_recirc);
    int members[$];
    int worst_plain = 0;
    int worst_recirc = 0;
    int worst_index = -1;
    pnj_command c;
    settle();
    env.latency_log.delete();
    if (ecmp_lead >= 0) begin
      for (int i = 0; i < 64; i++) members.push_back(env.range(0, 16383));
      c = ecmp_write(id(), 9, members);
      c.expect_completion(StOk);
      env.send(c);
      env.wait_cycles(ecmp_lead);
    end
    foreach (recirc[i]) begin
      address_t a = recirc[i] ? env.recirc_pool[env.range(0, env.recirc_pool.size() - 1)]
                              : env.pool[env.range(0, env.pool.size() - 1)];
      lookup_item_t item = env.make_item(a.vrf, a.family, a.addr);
      if (item.recirc != recirc[i]) env.fail($sformatf("%s: request %0d does not follow the plan", what, i));
      env.lookup(item);
    end
    env.keep_latency = 1'b1;
    env.req_plan = plan;
    settle();
    env.keep_latency = 1'b0;
    if (env.latency_log.size() != recirc.size()) begin
      env.fail($sformatf("%s: %0d responses, %0d expected", what, env.latency_log.size(), recirc.size()));
      return;
    end

    // worst lookups against the derivation
    foreach (recirc[i])
      if (recirc[i] && env.latency_log[i] > worst_recirc) worst_recirc = env.latency_log[i];
      else if (!recirc[i] && env.latency_log[i] > worst_plain) begin
        worst_plain = env.latency_log[i];
        worst_index = i;
      end
    env.note($sformatf("%s: latency %0d at most (request %0d), recirculated %0d at most", what, worst_plain, worst_index,
                       worst_recirc));
    figure({"latency_worst_", what}, $sformatf("%0d", worst_plain), "64");
    figure({"queueing_worst_", what}, $sformatf("%0d", worst_plain - 55), "9");
    if (worst_plain != expected_plain || worst_index != expected_index || worst_recirc != expected_recirc)
      env.fail($sformatf("%s: latency %0d at request %0d and %0d recirculated, derived %0d at request %0d and %0d", what,
                         worst_plain, worst_index, worst_recirc, expected_plain, expected_index, expected_recirc));
    if (worst_plain > 64)
      env.fail($sformatf("%s: latency of a lookup not recirculated reached %0d cycles inside the envelope", what,
                         worst_plain));
  endtask

  task test_worst_queueing();
    logic [127:0] bases[$];
    bit plan[$];
    bit recirc[$];
    logic [31:0] stalls;
    start();
    load_case("concentrated_random_step", plusarg_int("count", 40), 1'b1);
    recirc_clusters(4, bases);
    env.write(RegCtrl, 32'h10);
    settle();
    worst_plan(68, 3, plan, recirc);
    if (!inside_envelope(plan, recirc)) env.fail("the plan is outside the no-stall envelope");
    env.write(RegStallCycles, 0);
    env.stall_cycles = 0;

    // The expected latencies are those of the cycle model for each run.
    worst_run("engine_idle", plan, recirc, -1, 58, 20, 59);

    // The ecmp write goes 18 cycles ahead, so that its group read takes a forced slot at cycle 4 and its
    // member writes wait for slots from cycle 72, right after the pause. A change of the updater's timing
    // moves the stream and shows as a different worst lookup.
    worst_run("maintenance_after_pause", plan, recirc, plusarg_int("ecmp_lead", 18), 59, 66, 59);

    // The requests of the search's worst case, a pause of four cycles from cycle 22, with the member writes
    // of an ecmp write waiting for slots through most of the run. Of the leads from 0 to 160 cycles, 48
    // gave the longest latency. The search's 64 cycles need a maintenance slot waiting in every cycle.
    worst_plan(22, 4, plan, recirc);
    if (!inside_envelope(plan, recirc)) env.fail("the plan of the search's worst case is outside the envelope");
    worst_run("maintenance_throughout", plan, recirc, plusarg_int("ecmp_lead_throughout", 48), 62, 66, 62);

    env.read(RegStallCycles, stalls);
    if (stalls != 0 || env.stall_cycles != 0)
      env.fail($sformatf("%0d request stall cycles (testbench count %0d)", stalls, env.stall_cycles));
    check_counters();
  endtask

  // requests at the edges of the no-stall envelope: bursts of up to 13 back to back after a pause, four
  // recirculated lookups at the head of each burst as far as the limits allow, route updates at 500,000 a
  // second and MAINT_SHARE changed among the values the envelope allows

  task test_envelope_edges();
    logic [127:0] bases[$];
    route_t churn[$];
    bit present[$];
    logic [31:0] value;
    logic [31:0] stalls;
    longint stop;
    int shares[] = '{0, 16, 17, 40, 255};
    int cycles = plusarg_int("cycles", 30000);
    int share_writes;
    start();
    load_case("concentrated_random_step", plusarg_int("count", 300), 1'b1);
    recirc_clusters(16, bases);
    for (int i = 0; i < 64; i++) begin
      churn.push_back(route(0, 1'b0, 24, {96'b0, 8'd198, 16'(env.next32()), 8'b0}));
      present.push_back(1'b0);
    end
    settle();

    env.write(RegStallCycles, 0);
    env.write(RegMaxUpdateSlots, 0);
    env.write(RegRecirculations, 0);
    env.stall_cycles = 0;
    env.recirc_accepted = 0;
    env.latency_max = 0;
    env.latency_max_recirc = 0;
    env.envelope_level = 0;
    env.envelope_low = 0;
    env.burst_position = 0;
    env.envelope_requests = 0;
    env.envelope_recirc = 0;
    env.recirc_history.delete();
    env.envelope_hold = 1'b1;
    env.envelope_pacing = 1'b1;
    env.recirc_by_envelope = 1'b1;
    env.auto_lookups = 1 << 30;

    stop = env.cycle + cycles;
    fork
      // runs, and pauses long enough to allow the longest burst again
      while (env.cycle < stop && !env.abort) begin
        env.envelope_hold = 1'b0;
        env.wait_cycles(env.range(13, 120));
        env.envelope_hold = 1'b1;
        env.wait_cycles(env.range(4, 40));
      end
      while (env.cycle < stop && !env.abort) begin
        env.wait_cycles(env.range(300, 3000));
        env.write(RegCtrl, 32'(shares[env.range(0, shares.size() - 1)]));
        share_writes++;
      end
      while (env.cycle < stop && !env.abort) begin
        int k = env.range(0, churn.size() - 1);
        if (present[k]) env.send(route_delete(id(), 1'b0, 0, 24, churn[k].prefix));
        else env.send(route_add(id(), 1'b0, 0, 24, churn[k].prefix, random_result()));
        present[k] = !present[k];
        env.wait_cycles(env.range(575, 1725));
      end
    join
    env.envelope_hold = 1'b1;
    env.auto_lookups = 0;
    settle();
    env.envelope_pacing = 1'b0;
    env.recirc_by_envelope = 1'b0;
    env.write(RegCtrl, 32'h10);

    env.note($sformatf("%0d requests, %0d recirculated (%0.3f), %0d MAINT_SHARE writes, latency max %0d (recirculated %0d)",
                       env.envelope_requests, env.envelope_recirc,
                       real'(env.envelope_recirc) / real'(env.envelope_requests > 0 ? env.envelope_requests : 1),
                       share_writes, env.latency_max, env.latency_max_recirc));
    env.read(RegStallCycles, stalls);
    if (stalls != 0 || env.stall_cycles != 0)
      env.fail($sformatf("%0d request stall cycles inside the envelope (testbench count %0d)", stalls, env.stall_cycles));
    if (env.latency_max > 64)
      env.fail($sformatf("latency of a lookup not recirculated reached %0d cycles inside the envelope", env.latency_max));
    env.read(RegMaxUpdateSlots, value);
    if (value > 128) env.fail($sformatf("MAX_UPDATE_SLOTS %0d over 128", value));
    env.read(RegRecirculations, value);
    if (longint'(value) != env.recirc_accepted)
      env.fail($sformatf("RECIRCULATIONS %0d, %0d lookups recirculate by the table", value, env.recirc_accepted));
    if (env.envelope_recirc == 0) env.fail("no recirculated lookup was offered");
    check_counters();
  endtask

  // outside the envelope: most lookups recirculate, responses are held, deep updates run, MAINT_SHARE changes
  // at any time; then plain lookups with gaps under commands of every kind with MAINT_SHARE at any value

  task test_recirc_backpressure();
    logic [127:0] bases[$];
    logic [127:0] deep[$];
    address_t probes[$];
    acl_rule_t rules[$];
    longint stop;
    int share_writes;
    start();
    load_case("concentrated_random_step", plusarg_int("count", 150), 1'b1);
    recirc_clusters(8, bases);
    ecmp_covering_routes();
    ecmp_group_routes(4);
    load(acl_expect(fresh_write(4, 6), StOk));
    ecmp_pool(4, 8);
    settle();

    backpressure();
    env.rsp_ready_percent = 40;
    env.long_stall_permille = 8;
    env.random_tags = 1'b1;
    env.pattern.delete();
    for (int i = 0; i < 128; i++) env.pattern.push_back(env.range(0, 99) < 70);
    env.auto_lookups = 1 << 30;
    stop = env.cycle + plusarg_int("cycles", 12000);
    open_reset_window(12000);
    fork
      while (env.cycle < stop && !env.abort) begin
        env.wait_cycles(env.range(50, 800));
        env.write(RegCtrl, 32'(env.range(0, 3) == 0 ? 16 : env.range(16, 255)));
        share_writes++;
      end
      while (env.cycle < stop && !env.abort) begin
        logic [127:0] prefix = deep_prefix(bases[env.range(0, bases.size() - 1)]);
        env.send(route_add(id(), 1'b1, 0, 100, prefix, random_result()));
        deep.push_back(prefix);
        if (deep.size() > 4) begin
          int k = env.range(0, deep.size() - 1);
          env.send(route_delete(id(), 1'b1, 0, 100, deep[k]));
          deep.delete(k);
        end
        if (env.range(0, 2) == 0) env.send(fresh_write(4, env.range(1, 64)));
        env.wait_cycles(env.range(100, 600));
      end
    join
    env.auto_lookups = 0;
    close_reset_window();
    settle();
    env.note($sformatf("%0d lookups, %0d recirculated, %0d at most outstanding, %0d MAINT_SHARE writes", env.accepted,
                       env.recirc_accepted, env.max_outstanding, share_writes));
    check_counters();
    if (env.max_outstanding < 151 || env.max_outstanding > 152)
      env.fail($sformatf("at most %0d lookups outstanding, 151 or 152 expected under backpressure", env.max_outstanding));
    env.random_tags = 1'b0;
    env.rsp_ready_percent = 100;
    env.long_stall_permille = 0;

    // recirculations counted once each, with no update running
    foreach (env.recirc_pool[i]) probes.push_back(env.recirc_pool[i]);
    for (int i = 0; i < 16; i++) probes.push_back(env.pool[env.range(0, env.pool.size() - 1)]);
    check_recirculations(probes, 200);

    // plain lookups with gaps, MAINT_SHARE at any value, commands of every kind
    env.pattern.delete();
    env.gap_percent = 25;
    env.rsp_ready_percent = 75;
    for (int r = 0; r < 6; r++) rules.push_back(acl_ports(20 + r, 70 + r, 100 * r, 100 * r + 50));
    env.auto_lookups = 1 << 30;
    stop = env.cycle + plusarg_int("cycles", 12000);
    fork
      while (env.cycle < stop && !env.abort) begin
        int share = env.range(0, 3) == 0 ? env.range(0, 3) : env.range(0, 255);
        env.wait_cycles(env.range(1, 200));
        env.write(RegCtrl, 32'(share));
        share_writes++;
      end
      for (int round = 0; env.cycle < stop && !env.abort; round++) begin
        logic [127:0] key = {96'b0, 8'd10, 8'(env.range(0, 255)), 16'(env.next32())};
        env.send(route_add(id(), 1'b0, 0, 24, {96'b0, 8'd203, 16'(env.next32()), 8'b0}, random_result()));
        env.send(host_add(id(), 1'b0, 0, key, random_result()));
        env.send(fresh_write(4, env.range(0, 64)));
        if (round < rules.size()) env.send(acl_expect(acl_write(id(), rules[round]), StOk));
        else if (round < 2 * rules.size()) env.send(acl_expect(acl_delete(id(), rules[round - rules.size()].rule), StOk));
        env.send(host_delete(id(), 1'b0, 0, key));
        env.wait_cycles(env.range(100, 900));
      end
    join
    env.auto_lookups = 0;
    settle();
    env.write(RegCtrl, 32'h10);
    env.note($sformatf("%0d MAINT_SHARE writes in all", share_writes));
    check_counters();
    walk_check("after the share changes");
  endtask

  // lookups with any tag, duplicates included, under backpressure and route and ecmp updates; 151 or 152 lookups
  // accepted back to back with the responses held; ENGINE_BUSY over a command paused between beats and over a
  // completion held

  task test_port_handshake();
    pnj_command c;
    longint stop;
    int held;
    start();
    load_case("concentrated_random_step", plusarg_int("count", 150), 1'b1);
    ecmp_covering_routes();
    ecmp_group_routes(3);
    load(acl_expect(fresh_write(3, 7), StOk));
    ecmp_pool(3, 40);
    settle();

    backpressure();
    env.long_stall_permille = 5;
    env.random_tags = 1'b1;
    env.auto_lookups = 1 << 30;
    stop = env.cycle + plusarg_int("cycles", 12000);
    open_reset_window(12000);
    while (env.cycle < stop && !env.abort) begin
      logic [127:0] prefix = {96'b0, 8'd198, 16'(env.next32()), 8'b0};
      env.send(route_add(id(), 1'b0, 0, 24, prefix, random_result()));
      env.send(fresh_write(3, env.range(1, 64)));
      env.send(route_add(id(), 1'b0, 0, 40, '0, 0));
      env.send(route_delete(id(), 1'b0, 0, 24, prefix));
      env.wait_cycles(env.range(100, 500));
    end
    env.auto_lookups = 0;
    close_reset_window();
    settle();
    check_counters();
    env.random_tags = 1'b0;
    env.rsp_ready_percent = 100;
    env.long_stall_permille = 0;
    env.cmd_gap_percent = 0;
    env.gap_percent = 0;

    // with the responses held from idle, requests back to back are all accepted until 151 or 152 are outstanding
    env.rsp_low_left = 1 << 30;
    for (int i = 0; i < 170; i++) begin
      address_t a = env.pool[env.range(0, env.pool.size() - 1)];
      look(int'(a.vrf), a.family, a.addr);
    end
    for (int waited = 0; env.outstanding.size() < 151 && waited < 1000 && !env.abort; waited++) env.wait_cycles(1);
    env.wait_cycles(100);
    held = env.outstanding.size();
    if (held < 151 || held > 152)
      env.fail($sformatf("%0d lookups accepted with the responses held, 151 or 152 expected", held));
    else if (env.outstanding[held - 1].accept_cycle - env.outstanding[0].accept_cycle != held - 1)
      env.fail($sformatf("%0d lookups back to back accepted over %0d cycles with the responses held", held,
                         env.outstanding[held - 1].accept_cycle - env.outstanding[0].accept_cycle + 1));
    env.rsp_low_left = 0;
    settle();

    // ENGINE_BUSY from the first beat of a command to the transfer of its completion
    env.expect_reg(RegStatus, 32'h1, "STATUS with no command");
    env.cpl_ready_percent = 0;
    env.cmd_pause = 1'b1;
    c = route_add(id(), 1'b1, 0, 56, 128'h2001_0DB8_0000_5600 << 64, 77);
    c.expect_completion(StOk);
    env.send(c);
    while (env.cmd_beat == 0 && !env.abort) env.wait_cycles(1);
    env.wait_cycles(20);
    env.expect_reg(RegStatus, 32'h3, "STATUS with a command stopped after its first beat");
    env.cmd_pause = 1'b0;
    while (env.vif.cpl_tvalid !== 1'b1 && !env.abort) env.wait_cycles(1);
    env.wait_cycles(20);
    env.expect_reg(RegStatus, 32'h3, "STATUS with the completion held");
    env.cpl_ready_percent = 100;
    settle();
    env.expect_reg(RegStatus, 32'h1, "STATUS after the completion");
    look_around(0, 1'b1, 56, 128'h2001_0DB8_0000_5600 << 64);
    settle();
    check_counters();
  endtask

  // valid lowered while ready is low, on the lookup and the command streams, under backpressure and updates

  task test_valid_withdraw();
    longint stop;
    start();
    load_case("concentrated_random_step", plusarg_int("count", 150), 1'b1);
    ecmp_covering_routes();
    ecmp_group_routes(3);
    load(acl_expect(fresh_write(3, 7), StOk));
    ecmp_pool(3, 40);
    settle();

    backpressure();
    env.long_stall_permille = 5;
    env.withdraw_percent = 40;
    env.cmd_withdraw_percent = 40;
    env.auto_lookups = 1 << 30;
    stop = env.cycle + plusarg_int("cycles", 10000);
    open_reset_window(10000);
    while (env.cycle < stop && !env.abort) begin
      logic [127:0] prefix = {96'b0, 8'd198, 16'(env.next32()), 8'b0};
      env.send(route_add(id(), 1'b0, 0, 24, prefix, random_result()));
      env.send(fresh_write(3, env.range(1, 64)));
      env.send(route_delete(id(), 1'b0, 0, 24, prefix));
      env.wait_cycles(env.range(100, 500));
    end
    env.auto_lookups = 0;
    close_reset_window();
    settle();
    env.note($sformatf("%0d lookups withdrawn, %0d command beats withdrawn", env.withdrawn, env.cmd_withdrawn));
    if (env.withdrawn == 0 || env.cmd_withdrawn == 0) env.fail("no lookup or no command beat was withdrawn");
    env.withdraw_percent = 0;
    env.cmd_withdraw_percent = 0;
    check_counters();
  endtask

  // HASH_SEED applies to the requests accepted from the cycle after its write, also to those that then wait in the
  // input FIFO; first with the responses held, then at random under backpressure

  task test_hash_seed_timing();
    longint stop;
    int waited;
    start();
    ecmp_covering_routes();
    ecmp_group_routes(3);
    load(acl_expect(fresh_write(3, 64), StOk));
    settle();

    env.rsp_low_left = 1 << 30;
    ecmp_look(3, 152);
    while (env.accepted < 151 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.accepted < 151) env.fail($sformatf("cannot run: %0d lookups accepted with the responses held", env.accepted));
    env.wait_cycles(20);
    env.write(RegHashSeed, 32'h1234);
    env.rsp_low_left = 0;
    settle();
    ecmp_look(3, 32);
    settle();

    ecmp_pool(3, 40);
    backpressure();
    env.long_stall_permille = 5;
    env.auto_lookups = 1 << 30;
    stop = env.cycle + plusarg_int("cycles", 8000);
    while (env.cycle < stop && !env.abort) begin
      env.wait_cycles(env.range(20, 400));
      env.write(RegHashSeed, env.next32());
    end
    env.auto_lookups = 0;
    settle();
    check_counters();
  endtask

  // counters: clears by any write at any byte of the word, under traffic too; LAST and MAX_UPDATE_SLOTS;
  // recirculations of lookups and not of update walks

  task clear_counter(logic [11:0] addr, string name);
    logic [31:0] data;
    case (env.range(0, 2))
      0: data = 32'h0;
      1: data = 32'hFFFF_FFFF;
      default: data = env.next32();
    endcase
    env.write(addr + 12'(env.range(0, 3)), data);
    env.expect_reg(addr, 32'h0, {name, " after a write"});
  endtask

  task test_counter_rules();
    logic [127:0] bases[$];
    logic [31:0] value;
    logic [31:0] last;
    logic [31:0] most;
    int top = 0;
    pnj_command commands[$];
    pnj_command c;
    address_t probes[$];
    longint earlier;
    longint at_write;
    int cpl_before;
    int cpl_at_write;
    int members[$];
    start();
    add_routes('{route(1, 1'b0, 8, 128'h0A00_0000), route(1, 1'b0, 24, 128'h0A01_0200)});
    recirc_clusters(2, bases);
    settle();

    // update walks that recirculate are no lookups
    env.write(RegRecirculations, 0);
    for (int i = 0; i < 6; i++) begin
      logic [127:0] prefix = deep_prefix(bases[i % 2]);
      c = route_add(id(), 1'b1, 0, 100, prefix, random_result());
      c.expect_completion(StOk);
      env.send(c);
      c = route_delete(id(), 1'b1, 0, 100, prefix);
      c.expect_completion(StOk);
      env.send(c);
    end
    settle();
    env.expect_reg(RegRecirculations, 0, "RECIRCULATIONS after deep route updates and no lookup");
    foreach (env.recirc_pool[i]) probes.push_back(env.recirc_pool[i]);
    check_recirculations(probes, 60);

    // MAX_UPDATE_SLOTS is the most of the LAST_UPDATE_SLOTS values since it was cleared
    clear_counter(RegMaxUpdateSlots, "MAX_UPDATE_SLOTS");
    for (int i = 0; i < 64; i++) members.push_back(1000 + i);
    commands.push_back(route_add(id(), 1'b0, 1, 16, 128'h0A07_0000, 11));
    commands.push_back(route_add(id(), 1'b1, 0, 100, deep_prefix(bases[0]), 12));
    commands.push_back(route_add(id(), 1'b0, 1, 0, '0, 13));
    commands.push_back(host_add(id(), 1'b0, 1, 128'h0A01_0203, 14));
    commands.push_back(ecmp_write(id(), 9, members));
    commands.push_back(acl_write(id(), acl_ports(3, 33, 500, 600)));
    commands.push_back(route_add(id(), 1'b0, 1, 40, '0, 0));
    commands.push_back(acl_delete(id(), 3));
    commands.push_back(route_delete(id(), 1'b0, 1, 16, 128'h0A07_0000));
    commands.push_back(route_delete(id(), 1'b0, 1, 16, 128'h0A07_0000));
    foreach (commands[i]) begin
      env.send(commands[i]);
      settle();
      env.read(RegLastUpdateSlots, last);
      env.read(RegMaxUpdateSlots, most);
      if (commands[i].beats[0][63:56] == OpRouteAdd && commands[i].beats[0][26:19] == 8'd40 && last != 0)
        env.fail($sformatf("LAST_UPDATE_SLOTS %0d after a malformed command", last));
      if (int'(last) > top) top = int'(last);
      if (int'(most) != top)
        env.fail($sformatf("MAX_UPDATE_SLOTS %0d after %s, the most of LAST_UPDATE_SLOTS since the clear is %0d", most,
                           commands[i].name, top));
    end
    env.write(RegLastUpdateSlots, 32'hFFFF_FFFF);
    env.expect_reg(RegLastUpdateSlots, last, "LAST_UPDATE_SLOTS after a write");

    // every write-clear counter, counting, cleared by a write of any data at any byte address of its word
    env.rsp_low_left = 300;
    for (int i = 0; i < 400; i++) look(1, 1'b0, {96'b0, 8'd10, 24'(env.next32())});
    settle();
    if (env.stall_cycles == 0) env.fail("cannot run: no request stalled behind the held responses");
    check_counters();
    clear_counter(RegLookups, "LOOKUPS");
    env.accepted = 0;
    clear_counter(RegStallCycles, "STALL_CYCLES");
    env.stall_cycles = 0;
    clear_counter(RegRecirculations, "RECIRCULATIONS");
    clear_counter(RegMaxUpdateSlots, "MAX_UPDATE_SLOTS");
    for (int s = 0; s < 8; s++) begin
      clear_counter(RegCmdCount + 12'(4 * s), $sformatf("CMD_COUNT[%0d]", s));
      env.status_count[s] = 0;
    end
    if (!backdoor_ready(1, 1'b0)) return;
    port.flip_bit(0, 2, 0);
    parity_lookups(1, 1'b0, 128'h0A01_0203, 5, 1, -1);
    settle();
    expect_count(0, 5, "after five lookups of a bad vrf entry");
    clear_counter(RegParityCount, "PARITY_COUNT[0]");
    port.flip_bit(0, 2, 0);
    env.write(RegIrqStatus, 32'hF);
    check_counters();

    // a clear under traffic: the lookups accepted after the write all count, and of those before it at most
    // the ones of the last 200 cycles
    for (int i = 0; i < 12; i++) begin
      c = route_add(id(), 1'b0, 1, 24, {96'b0, 8'd10, 8'd9, 8'(i), 8'b0}, 40 + i);
      env.send(c);
    end
    env.auto_lookups = 0;
    for (int i = 0; i < 3000; i++) look(1, 1'b0, {96'b0, 8'd10, 24'(env.next32())});
    env.wait_cycles(800);
    earlier = env.accepted;
    cpl_before = env.cpl_checked;
    env.wait_cycles(200);
    env.write(RegLookups, env.next32());
    at_write = env.accepted;
    env.write(RegCmdCount + 12'h1, env.next32());
    cpl_at_write = env.cpl_checked;
    settle();
    env.read(RegLookups, value);
    if (longint'(value) < env.accepted - at_write - 1 || longint'(value) > env.accepted - earlier)
      env.fail($sformatf("LOOKUPS %0d after a clear under traffic: %0d lookups accepted after the write, %0d in the 200 cycles before it",
                         value, env.accepted - at_write, at_write - earlier));
    env.read(RegCmdCount, value);
    if (int'(value) < env.cpl_checked - cpl_at_write - 1 || int'(value) > env.cpl_checked - cpl_before)
      env.fail($sformatf("CMD_COUNT[0] %0d after a clear under commands: %0d completions after the write, %0d in the 200 cycles before it",
                         value, env.cpl_checked - cpl_at_write, cpl_at_write - cpl_before));
    env.note($sformatf("LOOKUPS and CMD_COUNT[0] after clears under traffic: %0d of %0d lookups and %0d of %0d completions since",
                       env.accepted - at_write, env.accepted - earlier, env.cpl_checked - cpl_at_write, env.cpl_checked - cpl_before));
  endtask

  // error capture and interrupt

  task irq_levels(string when);
    logic [31:0] status;
    env.read(RegIrqStatus, status);
    for (int enable = 0; enable < 16; enable++) begin
      env.write(RegIrqEnable, 32'(enable));
      env.wait_cycles(3);
      if (env.vif.irq !== ((status[3:0] & 4'(enable)) != 4'b0))
        env.fail($sformatf("irq_o %b with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h %s", env.vif.irq, status, enable, when));
    end
  endtask

  task host_lookups(logic [127:0] key, int count, int parity, int protocol, int dst_port);
    for (int i = 0; i < count; i++) begin
      lookup_item_t item = item_at(HostVrf, 1'b0, key);
      item.req.protocol = 8'(protocol);
      item.req.dst_port = 16'(dst_port);
      item.parity = parity;
      env.lookup(item);
    end
  endtask

  task test_irq_capture();
    logic [127:0] key;
    logic [127:0] pair;
    int home0;
    int pair0;
    int pair1;
    int protocol = 17;
    int count = 6;
    logic [31:0] value;
    pnj_command c;
    start();
    add_routes('{route(HostVrf, 1'b0, 0, '0), route(HostVrf, 1'b0, 8, 128'h0A00_0000)});
    load(acl_expect(acl_write(id(), acl_ports(5, 55, 1000, 1000)), StOk));
    settle();

    // a failed command: CMD_FAILED, and irq_o under every enable mask
    c = route_add(id(), 1'b0, 0, 33, '0, 1);
    c.expect_completion(StMalformed, RsLength);
    env.send(c);
    settle();
    env.expect_reg(RegIrqStatus, 32'h2, "IRQ_STATUS after a malformed command");
    irq_levels("after a malformed command");

    // a bad word met by a command: UPDATE_PARITY, with no capture and no lookup count
    key = fresh_host_key(1'b0);
    home0 = bucket_of(0, 1'b0, key);
    expect_host_command(host_add(id(), 1'b0, HostVrf, key, 100), StOk);
    port.flip_bit(25, home0, 0);
    pnj_model_config(819, 0, 25);
    expect_host_command(host_add(id(), 1'b0, HostVrf, key, 101), StParity, 25);
    port.flip_bit(25, home0, 0);
    pnj_model_config(819, 0, -1);
    env.expect_reg(RegIrqStatus, 32'hA, "IRQ_STATUS after a command met a bad word");
    env.expect_reg(RegErrMem, 32'h0, "ERR_MEM after a command met a bad word");
    expect_count(25, 0, "after a command met a bad word");
    irq_levels("after a command met a bad word");
    env.write(RegIrqStatus, 32'hF);
    env.expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS after clearing every bit");
    env.write(RegIrqEnable, 32'h1);

    // bad buckets in both ways, read by one lookup in one cycle: memory 25 is captured ahead of 26
    pair = fresh_host_key(1'b0);
    pair0 = bucket_of(0, 1'b0, pair);
    pair1 = bucket_of(1, 1'b0, pair);
    port.flip_bit(25, pair0, 0);
    port.flip_bit(26, pair1, 0);
    host_lookups(pair, count, 1, 6, 2000);
    settle();
    expect_count(25, count, "after lookups of a key with bad buckets in both ways");
    expect_count(26, count, "after lookups of a key with bad buckets in both ways");
    expect_capture(25, pair0, "after lookups met bad buckets of both ways in one cycle");
    env.expect_reg(RegIrqStatus, 32'h1, "IRQ_STATUS after lookup parity errors");
    if (env.vif.irq !== 1'b1) env.fail("irq_o low with LOOKUP_PARITY set and enabled");

    // later errors while LOOKUP_PARITY stays set leave the capture alone
    port.flip_bit(25, pair0, 0);
    port.flip_bit(68, protocol, 0);
    host_lookups(pair, count, 1, protocol, 2000);
    settle();
    expect_count(26, 2 * count, "after more lookups of the bad way-1 bucket");
    expect_count(68, count, "after lookups of a bad protocol word");
    expect_capture(25, pair0, "after later errors in other memories");
    env.write(RegIrqStatus, 32'hE);
    env.write(RegIrqStatus, 32'h0);
    expect_capture(25, pair0, "after writes that leave LOOKUP_PARITY set");

    // clearing LOOKUP_PARITY rearms the capture, for the next error met
    port.flip_bit(26, pair1, 0);
    env.write(RegIrqStatus, 32'h1);
    env.read(RegErrMem, value);
    if (value[31]) env.fail($sformatf("ERR_MEM 0x%08h keeps VALID after LOOKUP_PARITY was cleared", value));
    env.wait_cycles(3);
    if (env.vif.irq !== 1'b0) env.fail("irq_o high after LOOKUP_PARITY was cleared");
    host_lookups(key, count, 1, protocol, 2000);
    settle();
    expect_capture(68, protocol, "after the capture was rearmed");
    expect_count(68, 2 * count, "after more lookups of the bad protocol word");
    port.flip_bit(68, protocol, 0);
    env.write(RegIrqStatus, 32'h1);

    // the action word of a rule is read only by a lookup that the rule matches
    clear_counter(RegParityCount + 12'(4 * 76), "PARITY_COUNT[76]");
    port.flip_bit(76, 5, 0);
    host_lookups(key, count, 0, 6, 2000);
    settle();
    expect_count(76, 0, "after lookups that rule 5 does not match");
    env.expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS after lookups that read no bad word");
    host_lookups(key, count, 3, 6, 1000);
    settle();
    expect_count(76, count, "after lookups that rule 5 matches");
    expect_capture(76, 5, "after lookups read the bad action word");
    port.flip_bit(76, 5, 0);
    env.write(RegIrqStatus, 32'h1);
    host_lookups(key, count, 0, 6, 1000);
    settle();
    irq_levels("after the repairs");
    check_counters();
  endtask

  // resets: one alone in mid-traffic with nothing after it, and one with the sender's valid on both input streams
  // and an APB write held through it

  task expect_reset_registers(string when);
    env.expect_reg(RegCtrl, 32'h10, {"CTRL ", when});
    env.expect_reg(RegHashSeed, 32'hFFFF, {"HASH_SEED ", when});
    env.expect_reg(RegStatus, 32'h1, {"STATUS ", when});
    env.expect_reg(RegIrqStatus, 32'h0, {"IRQ_STATUS ", when});
    env.expect_reg(RegIrqEnable, 32'h0, {"IRQ_ENABLE ", when});
    env.expect_reg(RegErrMem, 32'h0, {"ERR_MEM ", when});
    env.expect_reg(RegErrAddr, 32'h0, {"ERR_ADDR ", when});
    env.expect_reg(RegRecirculations, 32'h0, {"RECIRCULATIONS ", when});
    env.expect_reg(RegLostWords, 32'h0, {"LOST_WORDS ", when});
    env.expect_reg(RegMaxUpdateSlots, 32'h0, {"MAX_UPDATE_SLOTS ", when});
    env.expect_reg(RegLastUpdateSlots, 32'h0, {"LAST_UPDATE_SLOTS ", when});
    for (int m = 0; m < NumMem; m++) env.expect_reg(RegParityCount + 12'(4 * m), 0, $sformatf("PARITY_COUNT[%0d] %s", m, when));
    for (int a = 0; a < NumAlloc; a++) env.expect_reg(RegOccupancy + 12'(4 * a), 0, $sformatf("OCCUPANCY[%0d] %s", a, when));
  endtask

  task busy_traffic(int vrf);
    backpressure();
    env.rsp_ready_percent = 30;
    env.cpl_ready_percent = 30;
    env.auto_lookups = 1 << 30;
    for (int i = 0; i < 20; i++) env.send(route_add(id(), 1'b0, vrf, 24, {96'b0, 8'd10, 8'd3, 8'(i), 8'b0}, 200 + i));
    env.send(fresh_write(3, 20));
    env.wait_cycles(env.range(400, 1200));
  endtask

  // reset from a falling clock edge for hold cycles, with the sender's lookup and command valid through it when
  // streams is set. The APB transfer is in its access phase through the reset when held is set, and otherwise
  // starts in the first cycle after reset. late counts its wait states from the first cycle after reset on.
  task held_reset(int hold, bit streams, lookup_item_t item, pnj_command c, bit held, bit write, logic [11:0] addr,
                  logic [31:0] data, output int late, output logic [31:0] rdata);
    env.apb_lock.get(1);
    @(negedge env.vif.clk);
    env.scenarios.hit("reset_in_traffic");
    env.vif.rst_n = 1'b0;
    env.in_reset = 1'b1;
    env.state_seq_of.delete();
    env.state_command.delete();
    env.flush();
    pnj_model_reset();
    foreach (env.observers[i]) env.observers[i].restart();
    env.reset_armed = 1'b1;
    if (streams) begin
      env.valid_through_reset = 1'b1;
      env.req_item = item;
      env.req_item.req.tag = env.next_tag++;
      env.req_active = 1'b1;
      env.vif.req_valid = 1'b1;
      env.vif.req = env.req_item.req;
      env.cmd_current = c;
      env.cmd_active = 1'b1;
      env.cmd_beat = 0;
      env.cmd_valid = 1'b1;
      env.vif.cmd_tvalid = 1'b1;
      env.vif.cmd_tdata = c.beats[0];
      env.vif.cmd_tlast = c.last[0];
    end
    env.vif.apb_psel = held;
    env.vif.apb_penable = 1'b0;
    env.vif.apb_pwrite = write;
    env.vif.apb_paddr = addr;
    env.vif.apb_pwdata = data;
    @(posedge env.vif.clk);
    env.vif.apb_penable <= held;
    repeat (hold - 1) @(posedge env.vif.clk);
    env.vif.rst_n <= 1'b1;
    @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    if (env.vif.apb_pready !== 1'b0) env.fail("apb_pready_o high before the internal reset ended");
    @(posedge env.vif.clk);
    env.in_reset = 1'b0;
    env.valid_through_reset = 1'b0;

    // first cycle after reset
    if (!held) begin
      env.vif.apb_psel <= 1'b1;
      @(posedge env.vif.clk);
      env.vif.apb_penable <= 1'b1;
    end
    @(negedge env.vif.clk);
    late = 0;
    while (env.vif.apb_pready !== 1'b1 && late < 100) begin
      @(negedge env.vif.clk);
      late++;
    end
    rdata = env.vif.apb_prdata;
    if (env.vif.apb_pslverr !== 1'b0) env.fail($sformatf("APB access of 0x%03h after reset with pslverr", addr));
    @(posedge env.vif.clk);
    env.vif.apb_psel <= 1'b0;
    env.vif.apb_penable <= 1'b0;
    env.apb_lock.put(1);
  endtask

  // APB transfers in their access phase through a reset: they wait while the internal reset is asserted, and
  // complete in the second cycle after reset

  task test_apb_held_reset();
    lookup_item_t item;
    logic [31:0] data;
    int late;
    start();
    add_routes('{route(3, 1'b0, 8, 128'h0A00_0000)});
    env.add_pool(12'(3), 1'b0, 128'h0A03_0405);
    settle();
    env.auto_lookups = 1 << 30;
    env.wait_cycles(env.range(100, 400));
    held_reset(env.range(2, 12), 1'b0, item, null, 1'b1, 1'b1, RegHashSeed, 32'h0000_7A7A, late, data);
    if (late != 1)
      env.fail($sformatf("APB write held through the reset completed %0d cycles after the first cycle after reset, not 1", late));
    env.wait_sweep(SweepWords + 4096);
    env.expect_reg(RegHashSeed, 32'h7A7A, "HASH_SEED written by the transfer held through the reset");
    held_reset(env.range(2, 12), 1'b0, item, null, 1'b1, 1'b0, RegId, '0, late, data);
    if (late != 1)
      env.fail($sformatf("APB read held through the reset completed %0d cycles after the first cycle after reset, not 1", late));
    if (data !== 32'h504E_4A01) env.fail($sformatf("ID read held through the reset returned 0x%08h", data));
    env.wait_sweep(SweepWords + 4096);
    env.expect_reg(RegHashSeed, 32'hFFFF, "HASH_SEED after the second reset");
    check_counters();
  endtask

  task test_reset_first_cycle();
    logic [31:0] data;
    lookup_item_t item;
    pnj_command c;
    int vrf = 4;
    int hold;
    int late;
    logic [31:0] seed_value = 32'h0000_3C5A;
    start();
    add_routes('{route(vrf, 1'b0, 8, 128'h0A00_0000), route(vrf, 1'b1, 32, 128'h2001_0DB8 << 96)});
    ecmp_covering_routes();
    ecmp_group_routes(3);
    load(acl_expect(fresh_write(3, 5), StOk));
    load(acl_expect(acl_write(id(), acl_any(9, 9)), StOk));
    env.add_pool(12'(vrf), 1'b0, 128'h0A03_0405);
    ecmp_pool(3, 8);
    settle();

    // the reset alone: responses and completions held, bad words in swept memories, interrupt raised, and then
    // nothing presented on any port
    c = route_add(id(), 1'b0, 0, 33, '0, 1);
    c.expect_completion(StMalformed, RsLength);
    env.send(c);
    settle();
    env.write(RegIrqEnable, 32'hF);
    env.write(RegCtrl, 32'h30);
    env.write(RegHashSeed, 32'h1234);
    port.flip_bit(0, 2 * 6, 0);
    parity_lookups(6, 1'b0, 128'h0A01_0203, 4, 1, -1);
    settle();
    if (env.vif.irq !== 1'b1) env.fail("irq_o low with IRQ_STATUS set and enabled before the reset");
    busy_traffic(vrf);
    if (env.vif.rsp_valid !== 1'b1 && env.vif.cpl_tvalid !== 1'b1) env.note("no response or completion held at the reset");
    env.reset_dut(env.range(1, 20));
    env.wait_sweep(SweepWords + 4096);
    env.wait_cycles(2000);
    if (env.vif.req_ready !== 1'b1 || env.vif.cmd_tready !== 1'b1) env.fail("ports not ready after the sweep");
    expect_reset_registers("after a reset alone in mid-traffic");
    check_counters();
    env.rsp_ready_percent = 100;
    env.cpl_ready_percent = 100;
    env.long_stall_permille = 0;
    env.pool.delete();
    // the sweep rewrote the bad vrf entry
    parity_lookups(6, 1'b0, 128'h0A01_0203, 4, 0, RouteWhole);
    add_routes('{route(6, 1'b0, 8, 128'h0A00_0000), route(vrf, 1'b0, 8, 128'h0A00_0000)});
    load(acl_expect(acl_write(id(), acl_any(9, 9)), StOk));
    parity_lookups(6, 1'b0, 128'h0A01_0203, 4, 0, RouteWhole);
    settle();
    expect_count(0, 0, "after lookups of the vrf entry that was bad before the reset");
    env.expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS after lookups of swept words");
    ecmp_covering_routes();
    ecmp_group_routes(3);
    load(acl_expect(fresh_write(3, 5), StOk));
    env.add_pool(12'(vrf), 1'b0, 128'h0A03_0405);
    ecmp_pool(3, 8);
    settle();

    // lookup and command presented from the first cycle of the reset to the end of the sweep, and an APB write
    // of HASH_SEED started in the first cycle after reset
    busy_traffic(vrf);
    item = item_at(vrf, 1'b0, 128'h0A03_0405);
    c = route_delete(id(), 1'b0, vrf, 8, 128'h0A00_0000);
    c.expect_completion(StNotFound);
    c.resend = 1'b0;
    held_reset(env.range(2, 12), 1'b1, item, c, 1'b0, 1'b1, RegHashSeed, seed_value, late, data);
    if (late != 0) env.fail($sformatf("APB write in the first cycle after reset took %0d wait states", late));

    // registers written during the sweep keep their values, and the ports stay not ready until it ends
    env.expect_reg(RegStatus, 32'h0, "STATUS during the sweep, with a command held");
    env.write(RegIrqEnable, 32'h5);
    env.write(RegCtrl, 32'h22);
    env.write(RegIrqStatus, 32'hF);
    env.write(RegLookups, 32'h1);
    env.wait_sweep(SweepWords + 4096);
    env.wait_cycles(2);
    if (env.first_accept_cycle != env.sweep_cycle)
      env.fail($sformatf("lookup held through the reset accepted at cycle %0d, ports ready at %0d", env.first_accept_cycle,
                         env.sweep_cycle));
    if (env.first_beat_cycle != env.sweep_cycle)
      env.fail($sformatf("command held through the reset accepted at cycle %0d, ports ready at %0d", env.first_beat_cycle,
                         env.sweep_cycle));
    settle();
    env.expect_reg(RegHashSeed, seed_value, "HASH_SEED written in the first cycle after reset");
    env.expect_reg(RegIrqEnable, 32'h5, "IRQ_ENABLE written during the sweep");
    env.expect_reg(RegCtrl, 32'h22, "CTRL written during the sweep");
    env.expect_reg(RegIrqStatus, 32'h2, "IRQ_STATUS after the NOT_FOUND delete");

    // the new seed picks the members
    env.rsp_ready_percent = 100;
    env.cpl_ready_percent = 100;
    env.long_stall_permille = 0;
    env.cmd_gap_percent = 0;
    env.gap_percent = 0;
    env.pool.delete();
    ecmp_covering_routes();
    ecmp_group_routes(3);
    load(acl_expect(fresh_write(3, 9), StOk));
    ecmp_look(3, 16);
    settle();
    check_counters();
  endtask

  // a bad node word read in the second pass of recirculated lookups, with plain lookups of the same /64 between

  task test_lookup_parity_pass2();
    int vrf = 3;
    logic [127:0] base = 128'h2001_0DB8_0000_0077_0000_0000_0000_0000;
    logic [127:0] deep = base | (128'hAB << 56) | (128'h5 << 28);
    int found = -1;
    int count = 12;
    pnj_walker::walk_item_t node;
    lookup_item_t item;
    start();
    env.write(RegIrqEnable, 32'h1);
    add_routes('{route(vrf, 1'b1, 0, '0), route(vrf, 1'b1, 64, base), route(vrf, 1'b1, 72, deep),
                 route(vrf, 1'b1, 100, deep)});
    settle();
    if (!backdoor_ready(vrf, 1'b1)) return;
    void'(walker.walk_tables());
    foreach (walker.walk_seen[i])
      if (walker.walk_seen[i].vrf == vrf && walker.walk_seen[i].family && walker.walk_seen[i].depth == 11) found = i;
    if (found < 0) begin
      env.fail($sformatf("backdoor: no depth-11 node in vrf %0d", vrf));
      return;
    end
    node = walker.walk_seen[found];
    env.note($sformatf("depth-11 node in memory %0d word %0d", node.mem, node.addr));
    item = item_at(vrf, 1'b1, deep | 128'h123);
    if (!item.recirc || item_at(vrf, 1'b1, base | (128'hF << 60)).recirc) begin
      env.fail("cannot run: the deep address does not recirculate by the table, or the plain one does");
      return;
    end

    port.flip_bit(node.mem, node.addr, 0);
    for (int i = 0; i < count; i++) begin
      item = item_at(vrf, 1'b1, deep | 128'(env.range(0, 1 << 20)));
      item.parity = 1;
      item.route_limit = 67;
      env.lookup(item);
      look(vrf, 1'b1, base | (128'hF << 60) | 128'(env.next32()));
    end
    settle();
    expect_parity_capture(node.mem, node.addr, count);
    port.flip_bit(node.mem, node.addr, 0);
    for (int i = 0; i < 4; i++) look(vrf, 1'b1, deep | 128'(env.range(0, 1 << 20)));
    settle();
    walk_check("after the pass-2 parity errors");
  endtask

  task run_port_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "lookup_latency": test_lookup_latency();
      "worst_queueing": test_worst_queueing();
      "envelope_edges": test_envelope_edges();
      "recirc_backpressure": test_recirc_backpressure();
      "port_handshake": test_port_handshake();
      "valid_withdraw": test_valid_withdraw();
      "hash_seed_timing": test_hash_seed_timing();
      "lookup_parity_pass2": test_lookup_parity_pass2();
      "counter_rules": test_counter_rules();
      "irq_capture": test_irq_capture();
      "reset_first_cycle": test_reset_first_cycle();
      "apb_held_reset": test_apb_held_reset();
      default: known = 1'b0;
    endcase
  endtask
