  // ecmp groups behind 8.0.0.0/6 and 2001:db8::/32 in their own vrf

  localparam int EcmpVrf = 7;
  localparam int HostVrf = 12;

  int member_version;

  function logic [127:0] ecmp_prefix(bit family, int group);
    if (family) return {32'h2001_0DB8, 6'b0, group[9:0], 80'b0};
    return {96'b0, 6'b000010, group[9:0], 16'b0};
  endfunction

  function logic [127:0] ecmp_address(bit family, int group);
    logic [127:0] low = env.random128();
    if (family) return ecmp_prefix(1'b1, group) | (low >> 48);
    return ecmp_prefix(1'b0, group) | {112'b0, low[15:0]};
  endfunction

  // members never repeat between versions, so a lookup that mixes two versions gives a next hop of neither
  function void fresh_members(int count, output int members[$]);
    members.delete();
    for (int i = 0; i < count; i++) members.push_back((member_version * 64 + i) % 16384);
    member_version++;
  endfunction

  task ecmp_covering_routes();
    add_routes('{route(EcmpVrf, 1'b0, 6, 128'h0800_0000), route(EcmpVrf, 1'b1, 32, 128'h2001_0DB8 << 96)});
  endtask

  task ecmp_group_routes(int group);
    pnj_command c = route_add(id(), 1'b0, EcmpVrf, 16, ecmp_prefix(1'b0, group), ecmp_result(group));
    c.expect_completion(StOk);
    load(c);
    c = route_add(id(), 1'b1, EcmpVrf, 48, ecmp_prefix(1'b1, group), ecmp_result(group));
    c.expect_completion(StOk);
    load(c);
  endtask

  task ecmp_pool(int group, int count);
    for (int i = 0; i < count; i++) env.add_pool(EcmpVrf, 1'(i % 2), ecmp_address(1'(i % 2), group));
  endtask

  function pnj_command fresh_write(int group, int count);
    int members[$];
    fresh_members(count, members);
    return ecmp_write(id(), group, members);
  endfunction

  task ecmp_look(int group, int count);
    for (int i = 0; i < count; i++) look(EcmpVrf, 1'(i % 2), ecmp_address(1'(i % 2), group));
  endtask

  function pnj_ecmp_observer ecmp_observer();
    pnj_ecmp_observer observer = new(env, EcmpVrf);
    env.observers.push_back(observer);
    return observer;
  endfunction

  task test_ecmp_rewrite_inflight();
    int groups[] = '{3, 4, 500, 1023};
    pnj_ecmp_observer observer;
    start();
    backpressure();
    observer = ecmp_observer();
    ecmp_covering_routes();
    foreach (groups[i]) begin
      pnj_command c = fresh_write(groups[i], env.range(1, 64));
      c.expect_completion(StOk);
      load(c);
      ecmp_group_routes(groups[i]);
      ecmp_pool(groups[i], 64);
    end
    settle();

    // rewrites under traffic, some back to back
    env.auto_lookups = 1 << 30;
    open_reset_window(8000);
    for (int round = 0; round < plusarg_int("rounds", 60) && !env.abort; round++) begin
      pnj_command c = fresh_write(groups[env.range(0, groups.size() - 1)], env.range(1, 64));
      c.expect_completion(StOk);
      env.send(c);
      env.wait_cycles(env.range(0, 3) == 0 ? 0 : env.range(20, 300));
    end
    close_reset_window();
    env.auto_lookups = 0;
    settle();
    foreach (groups[i]) ecmp_look(groups[i], 50);
    settle();
    check_counters();
  endtask

  task test_ecmp_route_before_group();
    pnj_command c;
    int members[$];
    logic [127:0] host4 = 128'hC000_0205;
    pnj_ecmp_observer observer;
    start();
    backpressure();
    observer = ecmp_observer();
    ecmp_covering_routes();

    // routes and a host route to groups never written: a miss, never the covering route
    ecmp_group_routes(900);
    c = host_add(id(), 1'b0, EcmpVrf, host4, ecmp_result(901));
    c.expect_completion(StOk);
    env.send(c);
    settle();
    ecmp_look(900, 100);
    for (int i = 0; i < 10; i++) look(EcmpVrf, 1'b0, host4);
    settle();

    // the group written under traffic, then emptied and written again
    ecmp_pool(900, 32);
    env.auto_lookups = 1 << 30;
    env.wait_cycles(100);
    c = fresh_write(900, 33);
    c.expect_completion(StOk);
    env.send(c);
    env.wait_cycles(400);
    c = fresh_write(901, 2);
    c.expect_completion(StOk);
    env.send(c);
    env.wait_cycles(400);
    env.auto_lookups = 0;
    settle();
    ecmp_look(900, 100);
    for (int i = 0; i < 10; i++) look(EcmpVrf, 1'b0, host4);
    settle();
    c = fresh_write(900, 0);
    c.expect_completion(StOk);
    env.run(c);
    ecmp_look(900, 40);
    settle();
    c = fresh_write(900, 64);
    c.expect_completion(StOk);
    env.run(c);
    ecmp_look(900, 100);
    settle();
    check_counters();
  endtask

  // churn of group writes in the member memory until writes fail, and on past the failures
  task test_ecmp_member_exhaustion();
    int groups = plusarg_int("groups", 40);
    int ahead[NumAlloc];
    int after[NumAlloc];
    int failures = 0;
    int first_failure = -1;
    pnj_ecmp_observer observer;
    start();
    pnj_model_config(819, 1, -1);
    env.rsp_ready_percent = 90;
    env.cpl_ready_percent = 70;
    observer = ecmp_observer();
    ecmp_covering_routes();
    for (int g = 0; g < groups; g++) begin
      ecmp_group_routes(g);
      ecmp_pool(g, 8);
    end
    settle();

    for (int step = 0; step < plusarg_int("steps", 200) && !env.abort; step++) begin
      int group = env.range(0, groups - 1);
      int count = env.range(0, 3) == 0 ? 0 : env.range(24, 64);
      pnj_command c = fresh_write(group, count);
      int status;
      if (count == 0) c.expect_completion(StOk);
      read_occupancy(ahead);
      env.send(c);
      env.auto_lookups = env.range(50, 200);
      settle();
      status = int'(env.last_completion[35:32]);
      if (status == StNoMemory) begin
        read_occupancy(after);
        for (int a = 0; a < NumAlloc; a++)
          if (ahead[a] != after[a])
            env.fail($sformatf("%s: OCCUPANCY[%0d] %0d before the failed write, %0d after", c.name, a, ahead[a], after[a]));
        if (first_failure < 0) begin
          first_failure = ahead[22];
          env.note($sformatf("first NO_MEMORY at %0d words of member memory in use, a write of %0d members", ahead[22],
                             count));
        end
        failures++;
        ecmp_look(group, 20);
      end else if (status == StOk && failures > 0 && count > 0) begin
        env.scenarios.hit("ecmp_write_after_no_memory");
      end
    end
    env.note($sformatf("%0d of the group writes failed NO_MEMORY", failures));
    for (int g = 0; g < groups; g++) ecmp_look(g, 4);
    settle();
    check_counters();
  endtask

  task test_ecmp_group_sizes();
    int sizes[] = '{1, 2, 63, 64, 64};
    int groups[] = '{1, 2, 63, 64, 1023};
    pnj_ecmp_observer observer;
    start();
    backpressure();
    observer = ecmp_observer();
    ecmp_covering_routes();
    foreach (groups[i]) begin
      int members[$];
      pnj_command c;
      fresh_members(sizes[i], members);
      if (i == 3) begin
        members[0] = 0;
        members[63] = 16383;
      end
      if (i == 0) members[0] = 16383;
      c = ecmp_write(id(), groups[i], members);
      c.expect_completion(StOk);
      load(c);
      ecmp_group_routes(groups[i]);
    end
    settle();
    foreach (groups[i]) ecmp_look(groups[i], plusarg_int("lookups", 1000));
    settle();
    env.write(RegHashSeed, 32'h1234);
    foreach (groups[i]) ecmp_look(groups[i], 300);
    settle();
    check_counters();
  endtask

  task test_ecmp_empty_traffic();
    pnj_ecmp_observer observer;
    pnj_command c;
    start();
    backpressure();
    observer = ecmp_observer();
    ecmp_covering_routes();
    c = fresh_write(5, 64);
    c.expect_completion(StOk);
    load(c);
    ecmp_group_routes(5);
    ecmp_pool(5, 64);
    settle();
    env.auto_lookups = 1 << 30;
    open_reset_window(15000);
    for (int round = 0; round < plusarg_int("rounds", 60) && !env.abort; round++) begin
      c = fresh_write(5, 0);
      c.expect_completion(StOk);
      env.send(c);
      env.wait_cycles(env.range(20, 300));
      c = fresh_write(5, env.range(1, 64));
      c.expect_completion(StOk);
      env.send(c);
      env.wait_cycles(env.range(20, 300));
    end
    c = fresh_write(5, 0);
    c.expect_completion(StOk);
    env.send(c);
    close_reset_window();
    env.auto_lookups = 0;
    settle();
    ecmp_look(5, 100);
    settle();
    check_counters();
  endtask

  // maintenance slots of group writes against the 46 derived for 64 members
  task test_ecmp_write_slots();
    int counts[] = '{1, 2, 3, 4, 5, 8, 31, 32, 33, 63, 64};
    logic [31:0] last;
    logic [31:0] most;
    int worst = 0;
    pnj_ecmp_observer observer;
    start();
    observer = ecmp_observer();
    ecmp_covering_routes();
    ecmp_group_routes(counts.size() - 1);
    settle();
    env.write(RegMaxUpdateSlots, 0);
    foreach (counts[i]) begin
      for (int pass = 0; pass < 2; pass++) begin
        pnj_command c = fresh_write(i, counts[i]);
        c.expect_completion(StOk);
        env.run(c);
        settle();
        env.read(RegLastUpdateSlots, last);
        env.note($sformatf("%s of a %s group: %0d slots", c.name, pass == 0 ? "new" : "written", last));
        if (last > 46) env.fail($sformatf("%s used %0d maintenance slots, over the 46 derived for 64 members", c.name, last));
        if (counts[i] == 64 && int'(last) > worst) worst = int'(last);
      end
    end
    env.read(RegMaxUpdateSlots, most);
    figure("max_update_slots_ecmp_write_64", $sformatf("%0d", worst), "46");
    if (most > 46) env.fail($sformatf("MAX_UPDATE_SLOTS %0d after the group writes, over 46", most));
    ecmp_look(counts.size() - 1, 200);
    settle();
    check_counters();
  endtask

  // host table keys chosen by their buckets

  longint host_position;

  function int host_buckets();
    return reduced ? 256 : 5120;
  endfunction

  function int bucket_of(int way, bit family, logic [127:0] addr);
    return pnj_model_host_bucket(way, host_buckets(), HostVrf, int'(family), longint'(addr[127:64]), longint'(addr[63:0]));
  endfunction

  function logic [127:0] host_key(bit family, int bucket0, int bucket1);
    longint hi;
    longint lo;
    if (host_position == 0) host_position = longint'(seed) << 32;
    host_position = pnj_model_host_find(host_buckets(), HostVrf, int'(family), bucket0, bucket1, host_position, hi, lo);
    if (host_position < 0) begin
      env.fail($sformatf("no %s key found with buckets %0d and %0d", family ? "ipv6" : "ipv4", bucket0, bucket1));
      env.abort = 1'b1;
      host_position = 1;
      return '0;
    end
    return {hi, lo};
  endfunction

  int used_buckets[2][$];

  function int free_bucket(int way);
    int b;
    do b = env.range(0, host_buckets() - 1);
    while (listed(used_buckets[way], b));
    used_buckets[way].push_back(b);
    return b;
  endfunction

  typedef struct {
    bit family;
    logic [127:0] addr[10];
    logic [127:0] newcomer;
  } host_chain_t;

  function bit listed(int list[$], int value);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // p: (P0, Q1), y: (P0, A1), s: (S0, any), r: (S0, R1), x: (A0, R1), then the newcomer (A0, A1) finds both its
  // buckets full, R1 and P0 full on the first level, S0 full and Q1 free on the second, and moves a p key to Q1
  // and a y key to P0
  function host_chain_t make_chain(bit family);
    host_chain_t chain;
    int a0;
    int a1;
    int p0;
    int s0;
    int q1;
    int r1;
    chain.family = family;
    do begin
      chain.newcomer = host_key(family, -1, -1);
      a0 = bucket_of(0, family, chain.newcomer);
      a1 = bucket_of(1, family, chain.newcomer);
    end while ((listed(used_buckets[0], a0) || listed(used_buckets[1], a1)) && !env.abort);
    used_buckets[0].push_back(a0);
    used_buckets[1].push_back(a1);
    p0 = free_bucket(0);
    s0 = free_bucket(0);
    q1 = free_bucket(1);
    r1 = free_bucket(1);
    for (int i = 0; i < 2; i++) chain.addr[i] = host_key(family, p0, q1);
    for (int i = 2; i < 4; i++) chain.addr[i] = host_key(family, p0, a1);
    for (int i = 4; i < 6; i++)
      do chain.addr[i] = host_key(family, s0, -1);
      while (listed(used_buckets[1], bucket_of(1, family, chain.addr[i])) && !env.abort);
    for (int i = 6; i < 8; i++) chain.addr[i] = host_key(family, s0, r1);
    for (int i = 8; i < 10; i++) chain.addr[i] = host_key(family, a0, r1);
    return chain;
  endfunction

  function int host_result(int index);
    return 1000 + index;
  endfunction

  task load_chain(host_chain_t chain, pnj_host_observer observer, int first_result);
    string places[] = '{"way0", "way0", "way1", "way1", "way0", "way0", "way1", "way1", "way0", "way0"};
    logic [31:0] slots;
    foreach (chain.addr[i]) begin
      pnj_command c = host_add(id(), chain.family, HostVrf, chain.addr[i], host_result(first_result + i));
      c.expect_completion(StOk);
      env.send(c);
      settle();
      env.read(RegLastUpdateSlots, slots);
      if (slots != 4) env.fail($sformatf("%s: %0d maintenance slots, a host add into a free entry takes 4", c.name, slots));
      observer.place[pnj_host_observer::key_of(HostVrf, chain.family, chain.addr[i])] = places[i];
    end
  endtask

  function void chain_pool(host_chain_t chain, pnj_host_observer observer);
    foreach (chain.addr[i]) begin
      env.add_pool(HostVrf, chain.family, chain.addr[i]);
      observer.chain_keys[pnj_host_observer::key_of(HostVrf, chain.family, chain.addr[i])] = "chain";
    end
    env.add_pool(HostVrf, chain.family, chain.newcomer);
    observer.chain_keys[pnj_host_observer::key_of(HostVrf, chain.family, chain.newcomer)] = "chain";
  endfunction

  // adds the newcomer under lookups of every key of its chain; returns the cycles from first beat to completion
  task move_chain(host_chain_t chain, pnj_host_observer observer, int result, output int cycles);
    pnj_command c = host_add(id(), chain.family, HostVrf, chain.newcomer, result);
    logic [31:0] slots;
    longint begin_cycle;
    c.expect_completion(StOk);
    observer.moving = c;
    env.auto_lookups = 1 << 30;
    env.wait_cycles(50);
    begin_cycle = env.cycle;
    env.send(c);
    while ((env.cmd_queue.size() > 0 || env.cmd_active || env.sent.size() > 0) && !env.abort) env.wait_cycles(1);
    cycles = int'(env.last_completion_cycle - begin_cycle);
    env.wait_cycles(100);
    env.auto_lookups = 0;
    settle();
    observer.moving = null;
    env.read(RegLastUpdateSlots, slots);
    env.note($sformatf("%s: %0d slots, %0d cycles", c.name, slots, cycles));
    // the search may read past the free bucket while that read returns, so only the least is known
    if (slots >= 10 && slots <= 68) env.scenarios.hit("host_two_move_chain");
    else env.fail($sformatf("%s: %0d maintenance slots, the two-move path takes at least 7 reads and 3 writes, and a host add at most 68",
                            c.name, slots));
    for (int i = 0; i < 4; i++) observer.place.delete(pnj_host_observer::key_of(HostVrf, chain.family, chain.addr[i]));
    observer.place[pnj_host_observer::key_of(HostVrf, chain.family, chain.newcomer)] = "way1";
  endtask

  function pnj_host_observer host_observer();
    pnj_host_observer observer = new(env);
    env.observers.push_back(observer);
    return observer;
  endfunction

  task look_chain(host_chain_t chain, int each);
    foreach (chain.addr[i]) for (int k = 0; k < each; k++) look(HostVrf, chain.family, chain.addr[i]);
    for (int k = 0; k < each; k++) look(HostVrf, chain.family, chain.newcomer);
  endtask

  task test_host_chain_move();
    host_chain_t chains[$];
    pnj_host_observer observer;
    int cycles;
    start();
    if (!reduced) begin
      env.fail("the chain keys are searched for the 256 buckets of the reduced configuration");
      return;
    end
    backpressure();
    observer = host_observer();
    add_routes('{route(HostVrf, 1'b0, 8, 128'h0A00_0000), route(HostVrf, 1'b1, 32, 128'h2001_0DB8 << 96)});
    settle();
    for (int i = 0; i < 4; i++) chains.push_back(make_chain(1'(i % 2)));
    foreach (chains[i]) begin
      load_chain(chains[i], observer, 20 * i);
      chain_pool(chains[i], observer);
    end
    settle();
    foreach (chains[i]) look_chain(chains[i], 3);
    settle();
    foreach (chains[i]) move_chain(chains[i], observer, 2000 + i, cycles);
    foreach (chains[i]) look_chain(chains[i], 3);
    settle();

    // the newcomers out and back, and a p key replaced
    foreach (chains[i]) begin
      pnj_command c = host_delete(id(), chains[i].family, HostVrf, chains[i].newcomer);
      c.expect_completion(StOk);
      env.send(c);
      c = host_add(id(), chains[i].family, HostVrf, chains[i].addr[0], 3000 + i);
      c.expect_completion(StOk);
      env.send(c);
      look_chain(chains[i], 1);
    end
    settle();
    foreach (chains[i]) look_chain(chains[i], 2);
    settle();
    check_counters();
  endtask

  // a key pair (A0, A1) filled, so that later keys of the pair go to the stash
  task fill_pair(bit family, int count, output logic [127:0] keys[$], input pnj_host_observer observer);
    logic [127:0] first = host_key(family, -1, -1);
    int a0 = bucket_of(0, family, first);
    int a1 = bucket_of(1, family, first);
    keys.delete();
    keys.push_back(first);
    while (keys.size() < count && !env.abort) keys.push_back(host_key(family, a0, a1));
    foreach (keys[i]) begin
      pnj_command c = host_add(id(), family, HostVrf, keys[i], host_result(i));
      c.expect_completion(i < 12 ? StOk : StTableFull);
      env.send(c);
      look(HostVrf, family, keys[i]);
      if (i < 12) observer.place[pnj_host_observer::key_of(HostVrf, family, keys[i])] = i < 2 ? "way0" : i < 4 ? "way1" : "stash";
    end
    settle();
  endtask

  task look_keys(bit family, logic [127:0] keys[$], int each);
    foreach (keys[i]) for (int k = 0; k < each; k++) look(HostVrf, family, keys[i]);
  endtask

  task test_host_stash_delete();
    logic [127:0] keys[$];
    logic [127:0] extra[$];
    pnj_host_observer observer;
    pnj_command c;
    bit family = 1'(seed % 2);
    start();
    if (!reduced) begin
      env.fail("the stash keys are searched for the 256 buckets of the reduced configuration");
      return;
    end
    backpressure();
    observer = host_observer();
    fill_pair(family, 8, keys, observer);
    look_keys(family, keys, 4);
    foreach (keys[i]) env.add_pool(HostVrf, family, keys[i]);
    settle();

    // a stash entry deleted under lookups of every key
    env.auto_lookups = 1 << 30;
    env.wait_cycles(50);
    c = host_delete(id(), family, HostVrf, keys[5]);
    c.expect_completion(StOk);
    env.send(c);
    env.wait_cycles(300);
    env.auto_lookups = 0;
    settle();
    if (int'(env.last_completion[35:32]) == StOk) env.scenarios.hit("host_stash_delete");
    observer.place.delete(pnj_host_observer::key_of(HostVrf, family, keys[5]));
    look_keys(family, keys, 3);
    c = host_delete(id(), family, HostVrf, keys[5]);
    c.expect_completion(StNotFound);
    env.send(c);
    settle();

    // back into the stash, then a bucket entry freed and taken by a new key of the pair
    c = host_add(id(), family, HostVrf, keys[5], 4005);
    c.expect_completion(StOk);
    env.send(c);
    c = host_delete(id(), family, HostVrf, keys[0]);
    c.expect_completion(StOk);
    env.send(c);
    settle();
    observer.place[pnj_host_observer::key_of(HostVrf, family, keys[5])] = "stash";
    observer.place.delete(pnj_host_observer::key_of(HostVrf, family, keys[0]));
    extra.push_back(host_key(family, bucket_of(0, family, keys[1]), bucket_of(1, family, keys[1])));
    c = host_add(id(), family, HostVrf, extra[0], 4100);
    c.expect_completion(StOk);
    env.send(c);
    settle();
    observer.place[pnj_host_observer::key_of(HostVrf, family, extra[0])] = "way0";
    look_keys(family, keys, 3);
    look_keys(family, extra, 3);
    settle();

    // every stash entry deleted
    for (int i = 4; i < 8; i++) begin
      c = host_delete(id(), family, HostVrf, keys[i]);
      c.expect_completion(StOk);
      env.send(c);
      look_keys(family, keys, 1);
    end
    settle();
    look_keys(family, keys, 2);
    settle();
    check_counters();
  endtask

  task test_host_table_full();
    logic [127:0] keys[$];
    logic [127:0] other;
    logic [31:0] slots;
    pnj_host_observer observer;
    pnj_command c;
    bit family = 1'(seed % 2);
    start();
    if (!reduced) begin
      env.fail("the stash keys are searched for the 256 buckets of the reduced configuration");
      return;
    end
    // TABLE_FULL is expected of exactly one command here, so the model takes it anywhere and the test decides
    pnj_model_config(0, 0, -1);
    backpressure();
    observer = host_observer();
    fill_pair(family, 13, keys, observer);
    env.read(RegLastUpdateSlots, slots);
    if (slots != 3) env.fail($sformatf("the refused host add used %0d slots, where its three probe reads are all", slots));
    look_keys(family, keys, 3);
    settle();

    // nothing changed by the refused add: a replace in the stash and a key elsewhere still go in
    foreach (keys[i]) env.add_pool(HostVrf, family, keys[i]);
    env.auto_lookups = 1 << 30;
    c = host_add(id(), family, HostVrf, keys[12], 4012);
    c.expect_completion(StTableFull);
    env.send(c);
    c = host_add(id(), family, HostVrf, keys[9], 4009);
    c.expect_completion(StOk);
    env.send(c);
    other = host_key(family, -1, -1);
    c = host_add(id(), family, HostVrf, other, 4200);
    c.expect_completion(StOk);
    env.send(c);
    env.wait_cycles(300);
    env.auto_lookups = 0;
    settle();
    look_keys(family, keys, 3);
    look(HostVrf, family, other);
    settle();

    // a stash entry freed makes room for exactly one more key of the pair
    c = host_delete(id(), family, HostVrf, keys[7]);
    c.expect_completion(StOk);
    env.send(c);
    c = host_add(id(), family, HostVrf, keys[12], 4312);
    c.expect_completion(StOk);
    env.send(c);
    keys.push_back(host_key(family, bucket_of(0, family, keys[0]), bucket_of(1, family, keys[0])));
    c = host_add(id(), family, HostVrf, keys[13], 4313);
    c.expect_completion(StTableFull);
    env.send(c);
    settle();
    observer.place.delete(pnj_host_observer::key_of(HostVrf, family, keys[7]));
    observer.place[pnj_host_observer::key_of(HostVrf, family, keys[12])] = "stash";
    look_keys(family, keys, 3);
    settle();
    check_counters();
  endtask

  // reset while a newcomer moves its chain, at a random cycle of the add
  task test_host_reset_mid_move();
    host_chain_t first;
    host_chain_t second;
    pnj_host_observer observer;
    logic [31:0] data;
    bit slverr;
    int waits;
    int cycles;
    start();
    if (!reduced) begin
      env.fail("the chain keys are searched for the 256 buckets of the reduced configuration");
      return;
    end
    backpressure();
    observer = host_observer();
    first = make_chain(1'b1);
    second = make_chain(1'b0);
    load_chain(first, observer, 0);
    chain_pool(first, observer);
    chain_pool(second, observer);

    // the add timed without command or completion backpressure, which the resets then also go without
    env.cpl_ready_percent = 100;
    env.cmd_gap_percent = 0;
    move_chain(first, observer, 2000, cycles);

    // the point is drawn from the first chain's add time, so rounds go on until one reset lands inside
    // the add, at most twelve
    for (int round = 0; (round < plusarg_int("rounds", 3) || env.scenarios.count("reset_during_host_add") == 0)
         && round < 12 && !env.abort; round++) begin
      load_chain(second, observer, 20);
      env.auto_lookups = 1 << 30;
      env.wait_cycles(env.range(0, 50));
      env.send(host_add(id(), 1'b0, HostVrf, second.newcomer, 2001));
      while (!env.cmd_active && env.sent.size() == 0 && !env.abort) env.wait_cycles(1);
      env.wait_cycles(env.range(1, cycles > 10 ? cycles - 5 : 5));
      env.note("reset in the middle of the move");
      env.reset_dut(env.range(1, 10));
      env.apb_transfer(1'b0, RegId, '0, data, slverr, waits);
      if (data !== 32'h504E_4A01 || slverr || waits != 0)
        env.fail($sformatf("ID in the first cycle after reset: 0x%08h, pslverr %0d, %0d wait states", data, slverr, waits));
      observer.place.delete();
      env.wait_sweep(SweepWords + 4096);
      env.expect_reg(RegStatus, 32'h1, "STATUS after the sweep");

      // every host route gone
      look_chain(first, 2);
      look_chain(second, 2);
      settle();
      check_counters();
    end

    // the same chain again
    load_chain(second, observer, 40);
    move_chain(second, observer, 2002, cycles);
    look_chain(second, 3);
    settle();
  endtask

  // reset at a random point of traffic and of a stream of commands of one kind

  task reset_stream(string kind, int count);
    for (int i = 0; i < count; i++) begin
      case (kind)
        "route_add": env.send(route_add(id(), 1'b0, 3, 24, {96'b0, 8'd172, 16'(env.next32()), 8'b0}, random_result()));
        "route_delete": env.send(route_delete(id(), 1'b0, 3, 24, {96'b0, 8'd172, 16'(i), 8'b0}));
        "host_add": env.send(host_add(id(), 1'(i % 2), HostVrf, random_prefix(1'(i % 2), 128), random_result()));
        "host_delete": env.send(host_delete(id(), 1'b0, HostVrf, {96'b0, 8'd10, 8'd1, 16'(i)}));
        "ecmp_write": env.send(fresh_write(env.range(0, 15), env.range(1, 64)));
        "acl_write": env.send(acl_write(id(), acl_any(64 + i, i)));
        default: env.send(acl_delete(id(), i));
      endcase
    end
  endtask

  task test_reset_random_point();
    string kinds[$];
    string list = plusarg_string("kinds", "route_add,route_delete,host_add,host_delete");
    int start_at = 0;
    logic [31:0] data;
    bit slverr;
    int waits;
    int occupancy[NumAlloc];
    for (int i = 0; i <= list.len(); i++)
      if (i == list.len() || list[i] == ",") begin
        kinds.push_back(list.substr(start_at, i - 1));
        start_at = i + 1;
      end

    for (int round = 0; round < plusarg_int("rounds", kinds.size()) && !env.abort; round++) begin
      string kind = kinds[round % kinds.size()];
      bit tables = 1'b0;
      foreach (kinds[i]) if (kinds[i].substr(0, 3) == "ecmp" || kinds[i].substr(0, 2) == "acl") tables = 1'b1;
      start();
      backpressure();

      // some state in every table the kinds use
      load_case("random_random_step", 100, 1'b1);
      for (int i = 0; i < 64; i++) load(route_add(id(), 1'b0, 3, 24, {96'b0, 8'd172, 16'(i), 8'b0}, random_result()));
      for (int i = 0; i < 64; i++) load(host_add(id(), 1'b0, HostVrf, {96'b0, 8'd10, 8'd1, 16'(i)}, random_result()));
      if (tables) begin
        ecmp_covering_routes();
        for (int g = 0; g < 16; g++) begin
          load(fresh_write(g, env.range(1, 64)));
          ecmp_group_routes(g);
          ecmp_pool(g, 4);
        end
        for (int r = 0; r < 32; r++) load(acl_write(id(), acl_any(r, r + 1)));
      end
      for (int i = 0; i < 64; i++) env.add_pool(HostVrf, 1'b0, {96'b0, 8'd10, 8'd1, 16'(i)});
      env.auto_lookups = 1 << 30;
      while ((env.cmd_queue.size() > 0 || env.cmd_active || env.sent.size() > 0) && !env.abort) env.wait_cycles(1);
      env.wait_cycles(env.range(0, 200));

      // the stream, then reset at a random cycle of it
      reset_stream(kind, 24);
      env.wait_cycles(env.range(1, 1500));
      env.note($sformatf("reset during %s commands", kind));
      env.reset_dut(env.range(1, 20));

      // an access in the first cycle after reset, a read or a write that the sweep keeps
      if (round % 2 == 0) begin
        env.apb_transfer(1'b0, RegId, '0, data, slverr, waits);
        if (data !== 32'h504E_4A01 || slverr || waits != 0)
          env.fail($sformatf("ID in the first cycle after reset: 0x%08h, pslverr %0d, %0d wait states", data, slverr, waits));
      end else begin
        env.apb_transfer(1'b1, RegHashSeed, 32'h5A5A, data, slverr, waits);
        if (slverr || waits != 0)
          env.fail($sformatf("HASH_SEED write in the first cycle after reset: pslverr %0d, %0d wait states", slverr, waits));
      end
      env.wait_sweep(SweepWords + 4096);
      env.expect_reg(RegStatus, 32'h1, "STATUS after the sweep");
      env.expect_reg(RegHashSeed, round % 2 == 0 ? 32'hFFFF : 32'h5A5A, "HASH_SEED after the sweep");
      env.expect_reg(RegCtrl, 32'h10, "CTRL after the sweep");
      env.expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS after the sweep");
      env.expect_reg(RegErrMem, 32'h0, "ERR_MEM after the sweep");
      env.expect_reg(RegMaxUpdateSlots, 32'h0, "MAX_UPDATE_SLOTS after the sweep");
      read_occupancy(occupancy);
      foreach (occupancy[a]) if (occupancy[a] != 0) env.fail($sformatf("OCCUPANCY[%0d] %0d after the sweep", a, occupancy[a]));
      check_counters();

      // every table empty: the model was reset with the block
      env.auto_lookups = 600;
      env.wait_idle();
      for (int i = 0; i < 64; i++) look(HostVrf, 1'b0, {96'b0, 8'd10, 8'd1, 16'(i)});
      for (int i = 0; i < 64; i++) look(3, 1'b0, {96'b0, 8'd172, 16'(i), 8'd1});
      settle();
      walk_check("after the reset");
    end
  endtask

  task run_ecmp_host(string name, output bit known);
    known = 1'b1;
    case (name)
      "ecmp_rewrite_inflight": test_ecmp_rewrite_inflight();
      "ecmp_route_before_group": test_ecmp_route_before_group();
      "ecmp_member_exhaustion": test_ecmp_member_exhaustion();
      "ecmp_group_sizes": test_ecmp_group_sizes();
      "ecmp_empty_traffic": test_ecmp_empty_traffic();
      "ecmp_write_slots": test_ecmp_write_slots();
      "host_chain_move": test_host_chain_move();
      "host_stash_delete": test_host_stash_delete();
      "host_table_full": test_host_table_full();
      "host_reset_mid_move": test_host_reset_mid_move();
      "reset_random_point", "reset_random_point_tables": test_reset_random_point();
      default: known = 1'b0;
    endcase
  endtask
