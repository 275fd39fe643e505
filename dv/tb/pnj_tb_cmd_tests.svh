  // commands that meet on one key, queued back to back while lookups of that key run

  typedef enum int {
    KeyRoute,
    KeyHost,
    KeyGroup
  } key_kind_t;

  typedef struct {
    key_kind_t kind;
    int vrf;
    bit family;
    int len;
    logic [127:0] prefix;
    int group;
  } train_key_t;

  localparam int TrainVrf = 21;

  int train_groups[$];
  int train_members = 9;

  function train_key_t route_key(int vrf, bit family, int len, logic [127:0] prefix);
    train_key_t k;
    k.kind = KeyRoute;
    k.vrf = vrf;
    k.family = family;
    k.len = len;
    k.prefix = prefix_mask(prefix, len, family);
    k.group = 0;
    return k;
  endfunction

  function train_key_t host_key_of(int vrf, bit family, logic [127:0] addr);
    train_key_t k = route_key(vrf, family, family ? 128 : 32, addr);
    k.kind = KeyHost;
    return k;
  endfunction

  function train_key_t group_key(int group);
    train_key_t k;
    k.kind = KeyGroup;
    k.vrf = 0;
    k.family = 1'b0;
    k.len = 0;
    k.prefix = '0;
    k.group = group;
    return k;
  endfunction

  // a next hop, or one of the case's groups now and then
  function int train_result();
    if (train_groups.size() > 0 && env.range(0, 2) == 0) return ecmp_result(train_groups[env.range(0, train_groups.size() - 1)]);
    return random_result();
  endfunction

  function pnj_command train_command(train_key_t k);
    bit add = env.range(0, 1) == 1;
    case (k.kind)
      KeyRoute:
        return add ? route_add(id(), k.family, k.vrf, k.len, k.prefix, train_result())
                   : route_delete(id(), k.family, k.vrf, k.len, k.prefix);
      KeyHost:
        return add ? host_add(id(), k.family, k.vrf, k.prefix, train_result()) : host_delete(id(), k.family, k.vrf, k.prefix);
      default:
        return fresh_write(k.group, env.range(0, 3) == 0 ? 0 : env.range(1, train_members));
    endcase
  endfunction

  // addresses at both ends of each key, just outside them and inside
  function void train_pool(train_key_t keys[$]);
    env.pool.delete();
    foreach (keys[i]) begin
      train_key_t k = keys[i];
      logic [127:0] first;
      logic [127:0] last;
      if (k.kind == KeyGroup) continue;
      first = prefix_mask(k.prefix, k.len, k.family);
      last = prefix_last(k.prefix, k.len, k.family);
      env.add_pool(12'(k.vrf), k.family, first);
      env.add_pool(12'(k.vrf), k.family, last);
      env.add_pool(12'(k.vrf), k.family, first | (env.random128() & ~prefix_mask('1, k.len, k.family)));
      if (k.family ? first != 0 : first[31:0] != 0) env.add_pool(12'(k.vrf), k.family, first - 1);
      if (k.family ? last != '1 : last[31:0] != 32'hFFFF_FFFF) env.add_pool(12'(k.vrf), k.family, last + 1);
    end
  endfunction

  // one train of commands over the keys, sent together, with lookups of the keys until every one has completed
  task train(train_key_t keys[$], int length);
    train_pool(keys);
    env.auto_lookups = 1 << 30;
    env.wait_cycles(env.range(0, 40));
    for (int i = 0; i < length; i++) begin
      env.send(train_command(keys[env.range(0, keys.size() - 1)]));
      if (env.range(0, 3) == 0) env.wait_cycles(env.range(1, 60));
    end
    while ((env.cmd_queue.size() > 0 || env.cmd_active || env.sent.size() > 0) && !env.abort) env.wait_cycles(1);
    env.wait_cycles(env.range(0, 80));
    env.auto_lookups = 0;
  endtask

  task ordered_setup();
    if (pnj_model_order_selftest() != 0) env.fail({"model against the leading-part rule: ", pnj_model_message()});
    env.ordered_lookups = 1'b1;
  endtask

  task train_setup();
    start();
    backpressure();
    ordered_setup();
  endtask

  task train_report();
    settle();
    env.note($sformatf("%0d answers judged against the leading parts of the commands in flight, %0d with commands in flight",
                       env.ordered_judged, ordered_in_flight()));
    walk_check("after the trains");
    check_counters();
  endtask

  function longint ordered_in_flight();
    return longint'(env.scenarios.count("ordered_in_flight"));
  endfunction

  // one prefix of every kind of length, added, replaced and deleted in trains

  task test_cmd_prefix_train();
    int lengths4[] = '{0, 1, 7, 8, 9, 14, 20, 24, 31, 32};
    int lengths6[] = '{0, 8, 48, 64, 67, 68, 73, 100, 126, 127};
    train_setup();
    for (int round = 0; round < plusarg_int("rounds", 24) && !env.abort; round++) begin
      bit family = 1'(round % 2);
      int len = family ? lengths6[env.range(0, lengths6.size() - 1)] : lengths4[env.range(0, lengths4.size() - 1)];
      logic [127:0] prefix = random_prefix(family, len);
      train_key_t keys[$];
      keys.push_back(route_key(TrainVrf, family, len, prefix));

      // a covering route half the time, so that a delete falls back to it
      if (len > 0 && env.range(0, 1) == 1) begin
        int outer = env.range(0, len - 1);
        env.send(route_add(id(), family, TrainVrf, outer, prefix_mask(prefix, outer, family), random_result()));
      end
      train(keys, env.range(3, 7));
    end
    train_report();
  endtask

  // a prefix and the route that covers it, changed together

  task test_cmd_covering_train();
    train_setup();
    for (int round = 0; round < plusarg_int("rounds", 24) && !env.abort; round++) begin
      bit family = 1'(round % 2);
      int top = family ? 127 : 32;
      int inner = env.range(1, top);
      int outer;
      logic [127:0] prefix = random_prefix(family, inner);
      train_key_t keys[$];
      // in the same stride, in the next stage, or far above
      case (env.range(0, 3))
        0: outer = inner > 1 ? inner - env.range(1, inner > 5 ? 5 : inner - 1) : 0;
        1: outer = inner > 6 ? inner - 6 : 0;
        2: outer = 0;
        default: outer = env.range(0, inner - 1);
      endcase
      keys.push_back(route_key(TrainVrf, family, inner, prefix));
      keys.push_back(route_key(TrainVrf, family, outer, prefix));
      // a third level now and then
      if (inner < top && env.range(0, 2) == 0)
        keys.push_back(route_key(TrainVrf, family, env.range(inner + 1, top), prefix | (env.random128() &
                                                                                       ~prefix_mask('1, inner, family))));
      train(keys, env.range(3, 8));
    end
    train_report();
  endtask

  // a host route, a trie /32 or /127 for its address and a covering route, with results in groups rewritten meanwhile

  task test_cmd_host_trie_train();
    train_setup();
    // group 42 is never written before its first train
    train_groups = '{40, 41, 42};
    for (int i = 0; i < 2; i++) begin
      pnj_command c = fresh_write(train_groups[i], env.range(1, 9));
      c.expect_completion(StOk);
      env.send(c);
    end
    for (int round = 0; round < plusarg_int("rounds", 24) && !env.abort; round++) begin
      bit family = 1'(round % 2);
      logic [127:0] addr = random_prefix(family, 128);
      train_key_t keys[$];
      keys.push_back(host_key_of(TrainVrf, family, addr));
      keys.push_back(route_key(TrainVrf, family, family ? 127 : 32, addr));
      keys.push_back(route_key(TrainVrf, family, family ? env.range(48, 126) : env.range(16, 31), addr));
      keys.push_back(group_key(train_groups[env.range(0, train_groups.size() - 1)]));
      train(keys, env.range(3, 8));
    end
    train_groups.delete();
    train_report();
  endtask

  // group writes that fail NO_MEMORY in trains with writes and routes of the same groups

  task test_cmd_no_memory_train();
    train_key_t keys[$];
    int occupancy[NumAlloc];
    int filled = 0;
    int wide_groups;
    int spare;
    logic [31:0] value;
    train_setup();
    pnj_model_config(819, 1, -1);

    // 64-member groups until the member memory refuses one
    while (filled < 40 && env.no_memory_count == 0 && !env.abort) begin
      env.run(fresh_write(filled, 64));
      filled++;
    end
    if (env.no_memory_count == 0) begin
      env.fail($sformatf("no NO_MEMORY after %0d writes of 64 members", filled));
      return;
    end
    env.note($sformatf("first NO_MEMORY at the write of group %0d", filled - 1));
    wide_groups = filled;
    // small groups take what is left, so that a rewrite of 64 members has to wait for a release
    while (filled < 80 && env.no_memory_count < 2 && !env.abort) begin
      env.run(fresh_write(filled, 8));
      filled++;
    end
    env.note($sformatf("%0d groups written, member memory full", filled));
    for (int g = 0; g < filled; g++) begin
      train_groups.push_back(g);
      env.send(route_add(id(), 1'b0, TrainVrf, 16, {96'b0, 8'd10, 8'(g), 16'd0}, ecmp_result(g)));
    end
    settle();

    train_members = 64;
    spare = 100;
    for (int round = 0; round < plusarg_int("rounds", 16) && !env.abort; round++) begin
      int a = env.range(0, wide_groups - 1);
      int b = env.range(0, filled - 1);
      int failures = env.no_memory_count;

      // spare groups of 8 take the words that the last train released
      while (env.no_memory_count == failures && spare < 1024 && !env.abort) begin
        env.run(fresh_write(spare, 8));
        spare++;
      end
      keys.delete();
      keys.push_back(group_key(a));
      keys.push_back(group_key(b));
      keys.push_back(route_key(TrainVrf, 1'b0, 16, {96'b0, 8'd10, 8'(a), 16'd0}));
      keys.push_back(route_key(TrainVrf, 1'b0, 24, {96'b0, 8'd10, 8'(b), 8'(round), 8'd0}));
      train(keys, env.range(3, 8));
    end
    train_members = 9;

    // every group emptied: no member word may stay in use
    for (int g = 0; g < filled; g++) env.send(fresh_write(g, 0));
    for (int g = 100; g < spare; g++) env.send(fresh_write(g, 0));
    settle();
    for (int g = 0; g < filled; g++) look(TrainVrf, 1'b0, {96'b0, 8'd10, 8'(g), 16'(env.next32())});
    settle();
    read_occupancy(occupancy);
    if (occupancy[22] != 0) env.fail($sformatf("OCCUPANCY[22] %0d with every group empty", occupancy[22]));
    env.read(RegLostWords, value);
    if (value != 0) env.fail($sformatf("LOST_WORDS %0d without a parity error", value));
    env.note($sformatf("%0d group writes failed NO_MEMORY", env.no_memory_count));
    train_groups.delete();
    train_report();
  endtask

  // acl rules that share, split and merge the classes of one field

  function acl_rule_t acl_shape(int field, int shape, int rule, int action);
    acl_rule_t r = acl_any(rule, action);
    case (field)
      // addresses, ipv4 rules and their mapped ipv6 twins, which have the same boundaries
      0, 1: begin
        int lengths[] = '{8, 16, 16, 9, 24, 8, 32, 12};
        logic [31:0] values[] = '{32'h0A00_0000, 32'h0A00_0000, 32'h0AFF_0000, 32'h0A80_0000, 32'h0A80_0000,
                                  32'h0B00_0000, 32'h0AFF_FFFF, 32'h0A00_0000};
        int len = lengths[shape % 8];
        bit v6 = shape >= 8;
        logic [127:0] value = v6 ? {80'b0, 16'hFFFF, values[shape % 8]} : {96'b0, values[shape % 8]};
        r.family = v6;
        if (field == 0) begin
          r.src_len = v6 ? 96 + len : len;
          r.src = prefix_mask(value, r.src_len, v6);
        end else begin
          r.dst_len = v6 ? 96 + len : len;
          r.dst = prefix_mask(value, r.dst_len, v6);
        end
      end
      // ports, with ranges that meet, touch end to end, nest and repeat
      default: begin
        int lo[] = '{1000, 1000, 1500, 2001, 1000, 0, 2000, 1499, 1500, 3000, 65535, 1000};
        int hi[] = '{2000, 1499, 2000, 2500, 1000, 999, 2000, 1499, 1500, 65535, 65535, 2000};
        if (field == 2) begin
          r.src_port_lo = lo[shape % 12];
          r.src_port_hi = hi[shape % 12];
        end else begin
          r.dst_port_lo = lo[shape % 12];
          r.dst_port_hi = hi[shape % 12];
        end
      end
    endcase
    return r;
  endfunction

  task test_cmd_acl_class_train();
    int indices[] = '{0, 1, 5, 6, 100, 101, 512, 1023};
    acl_rule_t shapes[$];
    acl_rule_t written[int];
    acl_rule_t probes[$];
    acl_start();
    backpressure();
    ordered_setup();
    for (int field = 0; field < 4 && !env.abort; field++) begin
      int count = field < 2 ? 16 : 12;
      shapes.delete();
      for (int s = 0; s < count; s++) shapes.push_back(acl_shape(field, s, 0, 0));
      for (int round = 0; round < plusarg_int("rounds", 3) && !env.abort; round++) begin
        int length = env.range(2, 4);
        for (int i = 0; i < length; i++) begin
          int index = indices[env.range(0, indices.size() - 1)];
          // a write to a valid index completes IN_USE and a delete of a free one NOT_FOUND, now and then
          if (written.exists(index) ? env.range(0, 3) != 0 : env.range(0, 5) == 0) begin
            env.send(acl_delete(id(), index));
            written.delete(index);
          end else begin
            acl_rule_t r = shapes[env.range(0, shapes.size() - 1)];
            r.rule = index;
            r.action = env.range(1, 255);
            env.send(acl_write(id(), r));
            if (!written.exists(index)) written[index] = r;
          end
        end
        // a write to a valid index and a delete of a free one behind them
        foreach (written[index]) begin
          acl_rule_t r = shapes[env.range(0, shapes.size() - 1)];
          r.rule = index;
          env.send(acl_expect(acl_write(id(), r), StInUse));
          break;
        end
        foreach (indices[i]) if (!written.exists(indices[i])) begin
          env.send(acl_expect(acl_delete(id(), indices[i]), StNotFound));
          break;
        end
        probes = shapes;
        acl_traffic(probes);
        settle();
        acl_probes(shapes, 120);
        settle();
      end

      // every rule deleted, then the field is empty again
      foreach (written[index]) env.send(acl_delete(id(), index));
      written.delete();
      probes = shapes;
      acl_traffic(probes);
      settle();
      foreach (indices[i]) expect_column_clear(indices[i], $sformatf("after the deletes of field %0d", field));
      acl_probes(shapes, 60);
      settle();
    end
    env.note($sformatf("%0d answers judged against the leading parts of the commands in flight, %0d with commands in flight",
                       env.ordered_judged, ordered_in_flight()));
    check_counters();
  endtask

  // commands that fail, each next to the entry it names: every table as it was

  function pnj_command cut(pnj_command c, int beats, string name);
    pnj_command r = new();
    for (int i = 0; i < beats; i++) r.add(i < c.beats.size() ? c.beats[i] : 64'h0F0F_0000_0000_0000 | 64'(i));
    r.close();
    r.name = name;
    return r;
  endfunction

  task expect_occupancy(int ahead[NumAlloc], string when);
    int after[NumAlloc];
    read_occupancy(after);
    for (int a = 0; a < NumAlloc; a++)
      if (ahead[a] != after[a])
        env.fail($sformatf("OCCUPANCY[%0d] %0d before %s, %0d after", a, ahead[a], when, after[a]));
  endtask

  task test_cmd_failed_unchanged();
    logic [127:0] p4 = 128'h0A14_1E00;
    logic [127:0] p6 = {64'h2001_0DB8_0014_1E00, 64'h0};
    logic [127:0] h4 = 128'hC633_6407;
    logic [127:0] h6 = {64'h2001_0DB8_0000_0001, 64'h0000_0000_0000_0042};
    pnj_command good[$];
    pnj_command bad[$];
    pnj_command c;
    acl_rule_t rule;
    acl_rule_t free_rule;
    int members[$];
    int occupancy[NumAlloc];
    logic [31:0] value;
    int failed;
    start();
    backpressure();
    ordered_setup();

    // one entry of every table
    good.push_back(route_add(id(), 1'b0, TrainVrf, 24, p4, 100));
    good.push_back(route_add(id(), 1'b0, TrainVrf, 16, prefix_mask(p4, 16, 1'b0), 101));
    good.push_back(route_add(id(), 1'b1, TrainVrf, 56, p6, 102));
    good.push_back(route_add(id(), 1'b1, TrainVrf, 0, '0, 103));
    good.push_back(host_add(id(), 1'b0, TrainVrf, h4, ecmp_result(33)));
    good.push_back(host_add(id(), 1'b1, TrainVrf, h6, 104));
    members = '{7001, 7002, 7003, 7004, 7005};
    good.push_back(ecmp_write(id(), 33, members));
    rule = acl_prefixes(9, 55, 1'b0, h4, 32, p4, 24);
    rule.dst_port_lo = 400;
    rule.dst_port_hi = 500;
    good.push_back(acl_write(id(), rule));
    foreach (good[i]) begin
      good[i].expect_completion(StOk);
      env.send(good[i]);
    end
    settle();
    read_occupancy(occupancy);
    env.write(RegIrqStatus, 32'hF);

    // malformed commands that name the entries above, or would add one
    c = route_delete(id(), 1'b0, TrainVrf, 24, p4);
    c.beats[0][15] = 1'b1;
    bad.push_back(c);
    bad.push_back(cut(route_delete(id(), 1'b0, TrainVrf, 24, p4), 1, "ipv4 route delete, TLAST on the header"));
    bad.push_back(cut(route_delete(id(), 1'b1, TrainVrf, 56, p6), 2, "ipv6 route delete, TLAST on beat 1"));
    bad.push_back(cut(route_add(id(), 1'b1, TrainVrf, 56, p6, 900), 4, "ipv6 route add, TLAST on beat 3"));
    c = route_add(id(), 1'b0, TrainVrf, 24, p4, 901);
    c.beats[1][32] = 1'b1;
    bad.push_back(c);
    bad.push_back(route_add(id(), 1'b0, TrainVrf, 24, p4 | 128'h1, 903));
    c = route_add(id(), 1'b0, TrainVrf, 24, p4, 902);
    c.beats[0][63:56] = 8'h09;
    bad.push_back(c);
    c = route_delete(id(), 1'b0, TrainVrf, 0, '0);
    c.beats[0][39] = 1'b1;
    c.beats[0][26:19] = 8'd128;
    bad.push_back(cut(c, 3, "ipv6 route delete /128"));
    c = route_add(id(), 1'b1, TrainVrf, 127, h6, 906);
    c.beats[0][26:19] = 8'd128;
    c.name = "ipv6 route add /128 of a host address";
    bad.push_back(c);
    c = host_delete(id(), 1'b0, TrainVrf, h4);
    c.beats[0][26:19] = 8'd24;
    bad.push_back(c);
    c = host_add(id(), 1'b1, TrainVrf, h6, 32'h4400);
    bad.push_back(c);
    bad.push_back(cut(host_delete(id(), 1'b1, TrainVrf, h6), 2, "ipv6 host delete, TLAST on beat 1"));
    c = acl_delete(id(), 9);
    c.beats[0][0] = 1'b1;
    bad.push_back(c);
    bad.push_back(cut(acl_delete(id(), 9), 2, "acl delete, TLAST on beat 1"));
    free_rule = acl_ports(10, 66, 450, 449);
    bad.push_back(acl_write(id(), free_rule));
    free_rule = acl_ports(10, 66, 450, 460);
    bad.push_back(cut(acl_write(id(), free_rule), 6, "acl write to a free index, TLAST on beat 5"));
    c = acl_write(id(), free_rule);
    c.beats[4][40] = 1'b1;
    c.beats[0][21] = 1'b0;
    bad.push_back(c);
    members = '{1, 2, 3, 4, 5, 6};
    c = ecmp_write(id(), 33, members);
    c.beats[2][47:32] = 16'h0001;
    bad.push_back(c);
    c = ecmp_write(id(), 33, members);
    c.beats[1][63:62] = 2'b01;
    bad.push_back(c);
    bad.push_back(cut(ecmp_write(id(), 33, members), 2, "ecmp write of 6, TLAST on beat 1"));
    members.delete();
    bad.push_back(cut(ecmp_write(id(), 33, members), 2, "ecmp write of 0, TLAST on beat 1"));
    c = ecmp_write(id(), 33, members);
    c.beats[0][29:23] = 7'd65;
    bad.push_back(cut(c, 18, "ecmp write of 65"));

    // commands the decoder takes that change nothing
    bad.push_back(route_delete(id(), 1'b0, TrainVrf, 25, p4));
    bad.push_back(route_delete(id(), 1'b0, TrainVrf, 23, p4));
    bad.push_back(route_delete(id(), 1'b0, TrainVrf, 24, p4 ^ 128'h100));
    bad.push_back(route_delete(id(), 1'b1, TrainVrf, 56, p6 ^ (128'h1 << 72)));
    bad.push_back(route_delete(id(), 1'b0, TrainVrf, 0, '0));
    bad.push_back(route_delete(id(), 1'b1, TrainVrf + 1, 0, '0));
    bad.push_back(host_delete(id(), 1'b0, TrainVrf, h4 ^ 128'h1));
    bad.push_back(host_delete(id(), 1'b1, TrainVrf + 1, h6));
    bad.push_back(host_delete(id(), 1'b0, TrainVrf, p4));
    bad.push_back(acl_delete(id(), 10));
    bad.push_back(acl_write(id(), acl_ports(9, 77, 0, 65535)));

    // each alone with the lookups, then the whole list back to back
    foreach (bad[i]) begin
      if (bad[i].name == "") bad[i].name = $sformatf("failing command %0d", i);
      env.send(bad[i]);
      look_around(TrainVrf, 1'b0, 24, p4);
      look_around(TrainVrf, 1'b1, 56, p6);
      look(TrainVrf, 1'b0, h4);
      look(TrainVrf, 1'b1, h6);
      env.lookup(acl_probe(rule));
      env.lookup(acl_probe(free_rule));
      settle();
      if (int'(env.last_completion[35:32]) == StMalformed) begin
        env.read(RegLastUpdateSlots, value);
        if (value != 0) env.fail($sformatf("%s: LAST_UPDATE_SLOTS %0d for a malformed command", bad[i].name, value));
      end
    end
    expect_occupancy(occupancy, "the failing commands one at a time");
    for (int round = 0; round < 2; round++) begin
      env.cpl_ready_percent = round == 0 ? 30 : 100;
      foreach (bad[i]) begin
        pnj_command again = new();
        again.beats = bad[i].beats;
        again.last = bad[i].last;
        again.name = {bad[i].name, ", again"};
        env.send(again);
        look(TrainVrf, 1'b0, p4 | 128'(env.range(0, 255)));
        look(TrainVrf, 1'b0, h4);
        look(TrainVrf, 1'b1, h6);
      end
      settle();
    end
    expect_occupancy(occupancy, "the failing commands back to back");
    failed = env.status_count[StMalformed] + env.status_count[StNotFound] + env.status_count[StInUse];
    if (failed != 3 * bad.size())
      env.fail($sformatf("%0d failed completions for %0d failing commands", failed, 3 * bad.size()));
    env.expect_reg(RegIrqStatus, 32'h2, "IRQ_STATUS after the failing commands");

    // the completion held back: the engine stays busy until it is taken
    env.cpl_ready_percent = 0;
    env.send(acl_delete(id(), 11));
    while (env.vif.cpl_tvalid !== 1'b1 && !env.abort) env.wait_cycles(1);
    env.wait_cycles(100);
    env.expect_reg(RegStatus, 32'h3, "STATUS with a completion held");
    env.cpl_ready_percent = 100;
    settle();
    env.expect_reg(RegStatus, 32'h1, "STATUS once the completion is taken");

    // busy from the first beat taken, for a good command and for one dropped to its TLAST
    c = route_add(id(), 1'b0, TrainVrf, 28, p4, 105);
    for (int k = 0; k < 2; k++) begin
      env.cmd_pause = 1'b1;
      env.send(k == 0 ? c : malformed('{{8'h0C, 16'h0C0C, 40'h0}, 64'h1, 64'h2}, RsOpcode, "opcode 0x0c, 3 beats"));
      while (!(env.cmd_active && env.cmd_beat == 1) && !env.abort) env.wait_cycles(1);
      env.wait_cycles(100);
      env.expect_reg(RegStatus, 32'h3, "STATUS with a command cut after its first beat");
      env.cmd_pause = 1'b0;
      settle();
      env.expect_reg(RegStatus, 32'h1, "STATUS once the command has completed");
    end
    c = route_delete(id(), 1'b0, TrainVrf, 28, p4);
    c.expect_completion(StOk);
    env.send(c);

    // the same lookups and the tables as before
    look_around(TrainVrf, 1'b0, 24, p4);
    look_around(TrainVrf, 1'b0, 16, p4);
    look_around(TrainVrf, 1'b1, 56, p6);
    look(TrainVrf, 1'b0, h4);
    look(TrainVrf, 1'b1, h6);
    for (int i = 0; i < 40; i++) begin
      env.lookup(acl_probe(rule));
      env.lookup(acl_probe(free_rule));
    end
    settle();
    expect_column_clear(10, "after the failed writes");
    walk_check("after the failing commands");
    check_counters();
  endtask

  // recirculated ipv6 lookups below depth-10 nodes while host and route commands of the same addresses run
  // back to back: the host table is read at admission and the deep stages in the second pass

  localparam int RecircVrf = 23;

  function train_key_t deep_key(logic [127:0] addr);
    int lengths[] = '{68, 72, 80, 100, 120, 127};
    case (env.range(0, 3))
      0: return host_key_of(RecircVrf, 1'b1, addr);
      1, 2: return route_key(RecircVrf, 1'b1, lengths[env.range(0, lengths.size() - 1)], addr);
      default: return route_key(RecircVrf, 1'b1, env.range(40, 67), addr);
    endcase
  endfunction

  task test_cmd_recirc_train();
    logic [127:0] steady = random_prefix(1'b1, 68);
    logic [127:0] moving = random_prefix(1'b1, 68);
    logic [127:0] probe;
    pnj_command c;
    train_setup();

    // steady keeps a route past bit 67 throughout, moving has one only while a train adds it
    c = route_add(id(), 1'b1, RecircVrf, 48, prefix_mask(steady, 48, 1'b1), random_result());
    c.expect_completion(StOk);
    env.send(c);
    c = route_add(id(), 1'b1, RecircVrf, 110, prefix_mask(steady | (env.random128() >> 68), 110, 1'b1), random_result());
    c.expect_completion(StOk);
    env.send(c);
    c = route_add(id(), 1'b1, RecircVrf, 56, prefix_mask(moving, 56, 1'b1), random_result());
    c.expect_completion(StOk);
    env.send(c);
    settle();
    probe = steady | (env.random128() >> 68);
    if (pnj_model_recirculates(RecircVrf, longint'(probe[127:64]), longint'(probe[63:0])) == 0)
      env.fail($sformatf("%h does not recirculate below the steady /110", probe));

    for (int round = 0; round < plusarg_int("rounds", 24) && !env.abort; round++) begin
      logic [127:0] addr = (round % 3 == 2 ? moving : steady) | (env.random128() >> 68);
      train_key_t keys[$];

      // a host key and the routes of one address, so that its lookups meet both kinds of change
      keys.push_back(host_key_of(RecircVrf, 1'b1, addr));
      keys.push_back(route_key(RecircVrf, 1'b1, env.range(68, 127), addr));
      for (int i = env.range(0, 2); i > 0; i--) keys.push_back(deep_key(addr));
      train(keys, env.range(3, 8));
    end
    env.pool.delete();
    train_report();
  endtask

  task run_cmd_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "cmd_prefix_train": test_cmd_prefix_train();
      "cmd_covering_train": test_cmd_covering_train();
      "cmd_host_trie_train": test_cmd_host_trie_train();
      "cmd_acl_class_train": test_cmd_acl_class_train();
      "cmd_failed_unchanged": test_cmd_failed_unchanged();
      "cmd_no_memory_train": test_cmd_no_memory_train();
      "cmd_recirc_train": test_cmd_recirc_train();
      default: known = 1'b0;
    endcase
  endtask
