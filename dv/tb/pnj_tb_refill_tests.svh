  // lost words reported by several memories close together, allocations that meet refills and releases
  // of their own memory, and the root stage under chunk switches and root-word parity errors

  typedef struct {
    longint cycle;
    int index;
    int words;
  } loss_t;

  typedef struct {
    longint cycle;
    int value;
  } poll_t;

  typedef struct {
    longint cycle;
    int index;
    int change;
    int command;
    bit ecmp;
  } free_change_t;

  loss_t losses[$];
  poll_t lost_polls[$];
  int loss_index[$];
  bit loss_watch_on;
  longint irq_rise;
  int lost_total;
  int lost_by_index[int];

  free_change_t free_changes[$];
  bit free_watch_on;

  // stored width less one, from the macro map
  function int parity_bit(int mem);
    if (mem == 1) return 1000;
    if (mem >= 2 && mem <= 11) return WideWordWidth + 1;
    if (mem >= 12 && mem <= 21) return 50;
    if (mem == 22) return 31;
    if (mem == 24) return 29;
    return 0;
  endfunction

  // every word that the walk did not reach is left with bad parity, free-list links included. Words of
  // the gap were never written and start with either parity.
  function int poison_free_words(int mem);
    int index = walker.alloc_index(mem);
    int count = 0;
    logic [1023:0] word;
    for (int addr = 0; addr < alloc_depth(index); addr++) begin
      longint key = (longint'(mem) << 32) | longint'(addr);
      if (walker.walk_claimed.exists(key) || !port.read_word(mem, addr, word)) continue;
      port.flip_bit(mem, addr, parity_bit(mem));
      if (port.read_word(mem, addr, word)) begin
        env.fail($sformatf("backdoor: word %0d of memory %0d keeps good parity after the flip of bit %0d", addr, mem,
                           parity_bit(mem)));
        return count;
      end
      count++;
    end
    return count;
  endfunction

  // words neither in use nor free, per memory index, from the allocator's own counts
  function int words_lost(int index);
    return alloc_depth(index) - walker.port.alloc_value(index, 2) - walker.port.alloc_value(index, 1);
  endfunction

  task watch_losses();
    int seen[$];
    seen.delete();
    foreach (loss_index[i]) seen.push_back(words_lost(loss_index[i]));
    while (loss_watch_on && !env.abort) begin
      env.wait_cycles(1);
      if (irq_rise < 0 && env.vif.irq === 1'b1) irq_rise = env.cycle;
      foreach (loss_index[i]) begin
        int now = words_lost(loss_index[i]);
        loss_t loss;
        if (now == seen[i]) continue;
        loss.cycle = env.cycle;
        loss.index = loss_index[i];
        loss.words = now - seen[i];
        losses.push_back(loss);
        env.note($sformatf("memory index %0d lost %0d words", loss.index, loss.words));
        seen[i] = now;
      end
    end
  endtask

  task poll_lost_words();
    logic [31:0] value;
    while (loss_watch_on && !env.abort) begin
      poll_t poll;
      env.read(RegLostWords, value);
      poll.cycle = env.cycle;
      poll.value = int'(value);
      lost_polls.push_back(poll);
    end
  endtask

  task start_loss_watch();
    losses.delete();
    lost_polls.delete();
    irq_rise = -1;
    loss_watch_on = 1'b1;
    fork
      watch_losses();
      poll_lost_words();
    join_none
  endtask

  task stop_loss_watch();
    settle();
    loss_watch_on = 1'b0;
    env.wait_cycles(8);
  endtask

  // losses of one step against the words each memory index was expected to lose, or as seen for the
  // indices in taken, and LOST_WORDS and its interrupt against their sum
  task check_losses(int expected[int], bit taken[int], string when);
    int seen[int];
    int step = 0;
    int closest = -1;
    int previous = lost_total;
    longint first = -1;
    longint last = -1;
    logic [31:0] value;
    bit transient[$];
    loss_t kept[$];
    foreach (expected[index]) step += expected[index];

    // a word counted between an allocation's two counts for a cycle or two is no loss
    foreach (losses[i]) transient.push_back(1'b0);
    foreach (losses[i])
      for (int j = i + 1; j < losses.size() && losses[j].cycle - losses[i].cycle <= 3; j++)
        if (!transient[i] && !transient[j] && losses[j].index == losses[i].index && losses[j].words == -losses[i].words) begin
          transient[i] = 1'b1;
          transient[j] = 1'b1;
        end
    foreach (losses[i]) if (!transient[i]) kept.push_back(losses[i]);
    losses = kept;
    foreach (losses[i]) begin
      if (!seen.exists(losses[i].index)) seen[losses[i].index] = 0;
      seen[losses[i].index] += losses[i].words;
      if (first < 0) first = losses[i].cycle;
      last = losses[i].cycle;
      for (int j = 0; j < i; j++)
        if (losses[j].index != losses[i].index && (closest < 0 || losses[i].cycle - losses[j].cycle < closest))
          closest = int'(losses[i].cycle - losses[j].cycle);
    end
    foreach (taken[index]) begin
      expected[index] = seen.exists(index) ? seen[index] : 0;
      step += expected[index];
      env.note($sformatf("%s: memory index %0d lost %0d words", when, index, expected[index]));
    end
    foreach (expected[index])
      if (!seen.exists(index) || seen[index] != expected[index])
        env.fail($sformatf("%s: memory index %0d lost %0d words, %0d expected from its list", when, index,
                           seen.exists(index) ? seen[index] : 0, expected[index]));
    foreach (seen[index])
      if (!expected.exists(index)) env.fail($sformatf("%s: memory index %0d lost %0d words, none expected", when, index,
                                                      seen[index]));
    lost_total += step;
    foreach (expected[index]) begin
      if (!lost_by_index.exists(index)) lost_by_index[index] = 0;
      lost_by_index[index] += expected[index];
    end
    env.note($sformatf("%s: %0d loss reports from cycle %0d to %0d, %0d words, closest reports of two memories %0d cycles apart",
                       when, losses.size(), first, last, step, closest));
    if (closest >= 0 && closest <= 1) env.scenarios.hit("lost_words_adjacent");
    if (closest >= 0 && closest <= 2) env.scenarios.hit("lost_words_two_cycles");
    env.expect_reg(RegLostWords, 32'(lost_total), {"LOST_WORDS ", when});

    // polled while the reports came in: never falling, never past the sum, and at the sum from 20 cycles after the last loss
    foreach (lost_polls[i]) begin
      if (lost_polls[i].value > lost_total || lost_polls[i].value < previous)
        env.fail($sformatf("%s: LOST_WORDS read %0d at cycle %0d, between %0d and %0d expected", when,
                           lost_polls[i].value, lost_polls[i].cycle, previous, lost_total));
      else if (last >= 0 && lost_polls[i].cycle > last + 20 && lost_polls[i].value != lost_total)
        env.fail($sformatf("%s: LOST_WORDS read %0d at cycle %0d, %0d cycles after the last loss, expected %0d", when,
                           lost_polls[i].value, lost_polls[i].cycle, lost_polls[i].cycle - last, lost_total));
      previous = lost_polls[i].value;
    end
    env.note($sformatf("%s: LOST_WORDS polled %0d times", when, lost_polls.size()));

    env.read(RegIrqStatus, value);
    if (!value[2]) env.fail($sformatf("%s: IRQ_STATUS 0x%0h lacks LOST_WORDS", when, value));
    if (env.vif.irq !== 1'b1) env.fail($sformatf("%s: irq_o low with LOST_WORDS set and enabled", when));
    if (first >= 0 && (irq_rise < 0 || irq_rise > first + 16))
      env.fail($sformatf("%s: irq_o rose at cycle %0d, first loss at cycle %0d", when, irq_rise, first));
    env.write(RegIrqStatus, 32'h4);
    env.read(RegIrqStatus, value);
    if (value[2]) env.fail($sformatf("%s: IRQ_STATUS 0x%0h keeps LOST_WORDS after its clear", when, value));
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) env.fail($sformatf("%s: irq_o high with only LOST_WORDS enabled and clear", when));
  endtask

  // OCCUPANCY, free words and the words each memory was expected to lose against its depth
  task check_lost_sum(string when);
    int words[NumAlloc];
    read_occupancy(words);
    for (int a = 0; a < NumAlloc; a++) begin
      int lost = lost_by_index.exists(a) ? lost_by_index[a] : 0;
      if (words[a] + walker.port.alloc_value(a, 1) + lost != alloc_depth(a))
        env.fail($sformatf("%s: memory index %0d has OCCUPANCY %0d and %0d free words, %0d lost expected, against a depth of %0d",
                           when, a, words[a], walker.port.alloc_value(a, 1), lost, alloc_depth(a)));
    end
  endtask

  // a vrf whose root chunk 0 holds wide octets 10 down to 10 - wide + 1, each over 10.0/16 and 10.64/16,
  // and tails at octets 11 up to 11 + tails - 1
  function void lost_words_target(int vrf, int wide, int tails, output route_t routes[$]);
    routes.delete();
    for (int w = 0; w < wide; w++) begin
      routes.push_back(route(vrf, 1'b0, 16, ipv4(10 - w, 0, 0, 0)));
      routes.push_back(route(vrf, 1'b0, 16, ipv4(10 - w, 64, 0, 0)));
    end
    for (int t = 0; t < tails; t++) routes.push_back(route(vrf, 1'b0, 16, ipv4(11 + t, 0, 0, 0)));
  endfunction

  task test_lost_words_close();
    int target = 20;
    int wide = plusarg_int("wide", 1);
    int tails = plusarg_int("tails", 3);
    int trie_mems[3] = '{2, 12, 13};
    int sizes[3];
    int expected[int];
    bit none[int];
    bit taken[int];
    int count;
    int poisoned;
    logic [127:0] deep;
    route_t routes[$];
    route_t spares[$];
    route_t drops[$];
    pnj_command c;
    start();
    lost_total = 0;
    lost_by_index.delete();
    sizes = '{wide + 1, tails - 1, 2};
    if (tails < 3 || wide < 1) begin
      env.fail($sformatf("the case needs 3 tails or more and a wide octet, not %0d and %0d", tails, wide));
      return;
    end

    // helper vrfs leave blocks on the lists that the add of 11.64.0.0/16 to vrf 20 takes: vrfs 30 to 39
    // blocks of tails - 1 words in compact S1, vrfs 40 to 49 blocks of wide + 1 words in wide S1 and of
    // two in compact S2. Every second helper frees its block, so that no two freed blocks touch.
    lost_words_target(target, wide, tails, routes);
    for (int t = 0; t < tails - 1; t++)
      for (int v = 30; v < 40; v++) routes.push_back(route(v, 1'b0, 16, ipv4(20 + t, 0, 0, 0)));
    for (int w = 0; w <= wide; w++)
      for (int half = 0; half < 2; half++)
        for (int v = 40; v < 50; v++) routes.push_back(route(v, 1'b0, 16, ipv4(20 + w, 64 * half, 0, 0)));
    add_routes(routes);
    for (int v = 32; v < 40; v += 2) drops.push_back(route(v, 1'b0, 16, ipv4(20 + tails - 2, 0, 0, 0)));
    for (int v = 41; v < 49; v += 2) drops.push_back(route(v, 1'b0, 16, ipv4(20 + wide, 64, 0, 0)));
    delete_routes(drops);

    // member RAM: 10 blocks of four words and 10 of three, every second one freed but the ninth. The
    // routes of groups 30 and 31 go in now, because once the trie memories' free words are bad every
    // later allocation there can lose words.
    ecmp_covering_routes();
    ecmp_group_routes(30);
    ecmp_group_routes(31);
    for (int g = 0; g < 20; g++) load(fresh_write(g, g < 10 ? 8 : 6));
    for (int g = 1; g < 18; g += 2) if (g != 9) load(fresh_write(g, 0));

    // vrf 60 gets an IPv6 root word, and lone /127s of vrf 61, added and deleted, leave single words on
    // the lists of every compact RAM
    add_routes('{route(60, 1'b1, 16, {16'h0100, 112'b0})});
    for (int i = 0; i < 8; i++) spares.push_back(route(61, 1'b1, 127, env.random128()));
    add_routes(spares);
    delete_routes(spares);
    walk_check("with the helper lists built");
    if (!backdoor_ready(target, 1'b0)) return;

    // the add makes octet 11 wide: the root chunk's arrays take a block from the lists of wide S1 and
    // compact S1, and the octet's own children one from compact S2. Each list holds three blocks or
    // more, so each refill reads a bad link and drops every block but the new head.
    foreach (trie_mems[i]) begin
      int index = walker.alloc_index(trie_mems[i]);
      count = walker.port.alloc_value(index, 9 + sizes[i]);
      env.note($sformatf("memory %0d: %0d blocks on its size-%0d list, %s", trie_mems[i], count, sizes[i],
                         free_space(index)));
      if (count < 3) begin
        env.fail($sformatf("memory %0d holds %0d blocks on its size-%0d list, the case needs 3 or more", trie_mems[i],
                           count, sizes[i]));
        return;
      end
      expected[index] = sizes[i] * (count - 2);
    end
    foreach (trie_mems[i]) begin
      poisoned = poison_free_words(trie_mems[i]);
      env.note($sformatf("memory %0d: %0d free words given bad parity", trie_mems[i], poisoned));
    end
    env.write(RegIrqStatus, 32'hF);
    env.write(RegIrqEnable, 32'h4);
    env.expect_reg(RegLostWords, 32'h0, "LOST_WORDS before the first loss");
    loss_index = '{walker.alloc_index(2), walker.alloc_index(12), walker.alloc_index(13), walker.alloc_index(24)};
    start_loss_watch();
    c = route_add(id(), 1'b0, target, 16, ipv4(11, 64, 0, 0), random_result());
    c.expect_completion(StOk);
    env.send(c);
    stop_loss_watch();
    check_losses(expected, none, "three memories in one route add");
    lost_words_target(target, wide, tails, routes);
    routes.push_back(route(target, 1'b0, 16, ipv4(11, 64, 0, 0)));
    foreach (routes[i]) look_around(target, 1'b0, 16, routes[i].prefix);
    settle();

    // two ECMP writes back to back pop the lists of four and three words of the member RAM
    expected.delete();
    walk_check("before the member RAM's losses");
    for (int size = 3; size <= 4; size++) begin
      count = walker.port.alloc_value(22, 9 + size);
      env.note($sformatf("member RAM: %0d blocks on its size-%0d list", count, size));
      if (count < 3) begin
        env.fail($sformatf("member RAM holds %0d blocks on its size-%0d list, the case needs 3 or more", count, size));
        return;
      end
      if (!expected.exists(22)) expected[22] = 0;
      expected[22] += size * (count - 2);
    end
    poisoned = poison_free_words(24);
    env.note($sformatf("memory 24: %0d free words given bad parity", poisoned));
    start_loss_watch();
    c = fresh_write(30, 8);
    c.expect_completion(StOk);
    env.send(c);
    c = fresh_write(31, 6);
    c.expect_completion(StOk);
    env.send(c);
    stop_loss_watch();
    check_losses(expected, none, "the member RAM twice");
    if (losses.size() == 2 && losses[0].index == 22 && losses[1].index == 22)
      env.scenarios.hit("lost_words_one_memory_twice");
    ecmp_look(30, 8);
    ecmp_look(31, 8);

    // a /127 in the empty root chunk 1 of vrf 60 takes single words all down its path, two in each of
    // compact S1 to S7 (passes 1 and 2) and one in each of S8 to S10. The single list keeps three words
    // in registers, so after a pop the refill reads the link of the second and drops the words behind
    // it. The lists of S8 to S10 are popped once, so their losses are known from their counts, and the
    // losses of S1 to S7 are taken as the allocator counted them.
    expected.delete();
    walk_check("before the single lists' losses");
    for (int mem = 12; mem <= 21; mem++) begin
      int index = walker.alloc_index(mem);
      count = walker.port.alloc_value(index, 10);
      env.note($sformatf("memory %0d: %0d single words listed", mem, count));
      if (mem < 19) taken[index] = 1'b1;
      else if (count < 4) begin
        env.fail($sformatf("memory %0d holds %0d single words on its list, the case needs 4 or more", mem, count));
        return;
      end else begin
        expected[index] = count - 3;
      end
      poisoned = poison_free_words(mem);
      env.note($sformatf("memory %0d: %0d free words given bad parity", mem, poisoned));
    end
    loss_index.delete();
    for (int mem = 12; mem <= 21; mem++) loss_index.push_back(walker.alloc_index(mem));
    loss_index.push_back(walker.alloc_index(2));
    loss_index.push_back(walker.alloc_index(24));
    deep = prefix_mask({8'h41, 120'(env.random128())}, 127, 1'b1);
    start_loss_watch();
    c = route_add(id(), 1'b1, 60, 127, deep, random_result());
    c.expect_completion(StOk);
    env.send(c);
    stop_loss_watch();
    check_losses(expected, taken, "single words down a /127");
    look_around(60, 1'b1, 127, deep);
    look_around(60, 1'b1, 16, {16'h0100, 112'b0});

    // three runs of 96 free words on the large list of the member RAM, each three 64-member groups freed
    // side by side, then two 64-member writes that split the head down to 32 words, which leaves the
    // list. The refill then reads the length and the link of the block behind the new head, both bad,
    // and must drop it once.
    expected.delete();
    for (int g = 40; g < 52; g++) load(fresh_write(g, 64));
    for (int g = 40; g < 52; g++) if (g % 4 != 3) load(fresh_write(g, 0));
    walk_check("with three large free runs in the member RAM");
    count = walker.port.alloc_value(22, LargeItem);
    env.note($sformatf("member RAM: %s", free_space(22)));
    if (count != 3 || walker.port.alloc_value(22, 7) != 288 || walker.port.alloc_value(22, 8) != 96) begin
      env.fail($sformatf("member RAM: %0d blocks and %0d words on the large list, head %0d, the case needs 3, 288 and 96",
                         count, walker.port.alloc_value(22, 7), walker.port.alloc_value(22, 8)));
      return;
    end
    for (int size = 32; size <= MaxBlock; size++)
      if (walker.port.alloc_value(22, 9 + size) != 0) begin
        env.fail($sformatf("member RAM: a listed block of %0d words would serve the write ahead of the large head", size));
        return;
      end
    expected[22] = 96;
    poisoned = poison_free_words(24);
    env.note($sformatf("memory 24: %0d free words given bad parity", poisoned));
    start_loss_watch();
    for (int g = 52; g < 54; g++) begin
      c = fresh_write(g, 64);
      c.expect_completion(StOk);
      env.send(c);
    end
    stop_loss_watch();
    env.note($sformatf("member RAM: %s", free_space(22)));
    check_losses(expected, none, "two bad reads of one large-list refill");
    if (losses.size() == 1) env.scenarios.hit("lost_words_large_refill");
    walk_check("after the losses");
    check_lost_sum("after the losses");
    check_counters();
  endtask

  // free words of every allocator, every cycle: a fall is an allocation, a rise a release

  task watch_free_words();
    int seen[NumAlloc];
    for (int a = 0; a < NumAlloc; a++) seen[a] = walker.port.alloc_value(a, 1);
    while (free_watch_on && !env.abort) begin
      env.wait_cycles(1);
      for (int a = 0; a < NumAlloc; a++) begin
        int now = walker.port.alloc_value(a, 1);
        free_change_t change;
        if (now == seen[a]) continue;
        change.cycle = env.cycle;
        change.index = a;
        change.change = now - seen[a];
        change.command = env.sent.size() > 0 ? env.sent[0].index : -1;
        change.ecmp = env.sent.size() > 0 && env.sent[0].command.beats[0][63:56] == OpEcmpWrite;
        free_changes.push_back(change);
        if ($test$plusargs("trace_free"))
          env.note($sformatf("memory index %0d: %0d free words (%0d), command %0d", a, now, change.change, change.command));
        seen[a] = now;
      end
    end
  endtask

  task test_alloc_refill_release();
    int vrf = 7;
    int tail_vrf = 9;
    logic [7:0] chain_position = 8'h41;
    int rounds = plusarg_int("rounds", 12);
    int twice = 0;
    int meets = 0;
    int closest_twice = -1;
    int closest_meet = -1;
    int overtakes = 0;
    route_t routes[$];
    route_t spares[$];
    route_t deep[$];
    route_t tails[$];
    logic [31:0] most;
    pnj_command c;
    start();
    env.rsp_ready_percent = 90;

    // root chunk 1 with a wide child at every even position of 64 to 95 and a tail at every odd one, and
    // a chain from 0x41 to a /127
    for (int p = 64; p < 96; p++) begin
      if (p[0] == 1'b0) begin
        routes.push_back(route(vrf, 1'b1, 16, {8'(p), 8'h00, 112'b0}));
        routes.push_back(route(vrf, 1'b1, 16, {8'(p), 8'hC4, 112'b0}));
      end else if (8'(p) != chain_position) begin
        routes.push_back(route(vrf, 1'b1, 16, {8'(p), 8'h5C, 112'b0}));
      end
    end
    routes.push_back(route(vrf, 1'b1, 8, {chain_position, 120'b0}));
    routes.push_back(route(vrf, 1'b1, 127, {chain_position, 6'b000000, 114'(env.random128())}));
    add_routes(routes);

    // lone /127s added and deleted leave single words on the lists of every compact RAM
    for (int i = 0; i < 8; i++) spares.push_back(route(8, 1'b1, 127, env.random128()));
    add_routes(spares);
    delete_routes(spares);
    ecmp_covering_routes();
    ecmp_group_routes(5);
    ecmp_group_routes(6);
    load(fresh_write(5, 40));
    load(fresh_write(6, 40));
    walk_check("with the chain below root chunk 1");

    // plain lookups, and the /127s at their starts only. Completions are taken at once, so that a release
    // seen while a command runs is one deferred from the command ahead.
    foreach (routes[i]) if (routes[i].len < 127) pool_route(routes[i]);
    env.add_pool(12'(vrf), 1'b1, routes[$].prefix);
    ecmp_pool(5, 4);
    ecmp_pool(6, 4);
    env.rate = 0.6;
    env.cpl_ready_percent = 100;
    env.write(RegMaxUpdateSlots, 0);
    free_changes.delete();
    free_watch_on = 1'b1;
    fork
      watch_free_words();
    join_none
    env.auto_lookups = 1 << 30;

    // each /127 parting at the depth-1 chunk grows the compact array of S2 and takes single words in S2
    // to S10 and again in S1 to S7 on the second pass, while the delete of an older one releases as many.
    // IPv4 tails of root chunk 0 in another vrf grow and shrink its array in compact S1 between them.
    for (int r = 0; r < rounds && !env.abort; r++) begin
      route_t fresh = route(vrf, 1'b1, 127, {chain_position, 6'(env.range(1, 63)), 114'(env.random128())});
      route_t tail = route(tail_vrf, 1'b0, 16, ipv4(r + 1, 8'(env.range(0, 255)), 0, 0));
      c = route_add(id(), 1'b1, vrf, 127, fresh.prefix, random_result());
      c.expect_completion(StOk);
      load(c);
      env.add_pool(12'(vrf), 1'b1, fresh.prefix);
      deep.push_back(fresh);
      c = route_add(id(), 1'b0, tail_vrf, 16, tail.prefix, random_result());
      c.expect_completion(StOk);
      load(c);
      pool_route(tail);
      tails.push_back(tail);
      if (deep.size() > 3) begin
        route_t old = deep.pop_front();
        c = route_delete(id(), 1'b1, vrf, 127, old.prefix);
        c.expect_completion(StOk);
        load(c);
      end
      load(fresh_write(5 + r % 2, env.range(16, 64)));
      load(fresh_write(6 - r % 2, env.range(16, 64)));
      if (r % 3 == 2) begin
        int pick = env.range(0, tails.size() - 1);
        route_t old = tails[pick];
        tails.delete(pick);
        c = route_delete(id(), 1'b0, tail_vrf, 16, old.prefix);
        c.expect_completion(StOk);
        load(c);
      end
    end
    env.auto_lookups = 0;
    settle();
    free_watch_on = 1'b0;
    env.wait_cycles(2);

    // two allocations in one memory by one command, the second waiting for the refill of the first, and
    // a release deferred from the command ahead and an allocation in one memory while a command runs.
    // A route update starts only once the deferred releases are done, so none of its allocations may
    // have a release of its memory still to come.
    foreach (free_changes[k]) begin
      if (free_changes[k].command < 0 || free_changes[k].change >= 0) continue;
      for (int j = k + 1; j < free_changes.size() && free_changes[j].command == free_changes[k].command; j++)
        if (free_changes[j].index == free_changes[k].index && free_changes[j].change > 0) begin
          if (free_changes[k].ecmp) overtakes++;
          else env.fail($sformatf("memory index %0d: a route update allocated at cycle %0d with a release there at cycle %0d still to come",
                                  free_changes[k].index, free_changes[k].cycle, free_changes[j].cycle));
          break;
        end
      for (int j = k - 1; j >= 0 && free_changes[j].command == free_changes[k].command; j--) begin
        int gap = int'(free_changes[k].cycle - free_changes[j].cycle);
        if (free_changes[j].index != free_changes[k].index) continue;
        if (free_changes[j].change < 0) begin
          twice++;
          if (closest_twice < 0 || gap < closest_twice) closest_twice = gap;
        end else begin
          meets++;
          if (closest_meet < 0 || gap < closest_meet) closest_meet = gap;
        end
      end
    end
    env.note($sformatf("%0d changes of free words, %0d pairs of allocations in one memory by one command (closest %0d cycles apart), %0d allocations after a release there from the command ahead (closest %0d cycles after it), %0d ECMP allocations with such a release still to come",
                       free_changes.size(), twice, closest_twice, meets, closest_meet, overtakes));
    repeat (twice) env.scenarios.hit("alloc_twice_one_memory");
    repeat (meets) env.scenarios.hit("release_meets_allocation");

    env.read(RegMaxUpdateSlots, most);
    env.note($sformatf("%0d rounds: MAX_UPDATE_SLOTS %0d", rounds, most));
    if (most > 128) env.fail($sformatf("MAX_UPDATE_SLOTS %0d over the 128 of the interface", most));
    foreach (deep[i]) look_around(vrf, 1'b1, 127, deep[i].prefix);
    foreach (tails[i]) look_around(tail_vrf, 1'b0, 16, tails[i].prefix);
    walk_check("after the rounds");
    check_lost_sum("after the rounds");
    check_counters();
  endtask


  // the root stage: back-to-back lookups whose chunks differ, in one root word and its neighbours, and
  // bad parity on the chunk a lookup reads and on one it does not

  int root_vrfs[3] = '{50, 51, 52};
  int root_words[3];
  bit root_watch_on;

  // addresses of chunk c: a /7, a /6 and a /5 of the root, a /8, a /16 tail, a wide child and the default
  function logic [127:0] root_probe(int chunk, int kind);
    logic [31:0] low = env.next32();
    int base = 64 * chunk;
    case (kind % 8)
      0: return ipv4(base + 8 + int'(low[24]), low[23:16], low[15:8], low[7:0]);
      1: return ipv4(base + 16 + int'(low[25:24]), low[23:16], low[15:8], low[7:0]);
      2: return ipv4(base + 32 + int'(low[26:24]), low[23:16], low[15:8], low[7:0]);
      3: return ipv4(base + 40, low[23:16], low[15:8], low[7:0]);
      4: return ipv4(base + 41, 16 * chunk, low[15:8], low[7:0]);
      5: return ipv4(base + 42, 0, low[15:8], low[7:0]);
      6: return ipv4(base + 42, 128, low[15:8], low[7:0]);
      default: return ipv4(base + 60, low[23:16], low[15:8], low[7:0]);
    endcase
  endfunction

  function void root_routes(int vrf, output route_t routes[$]);
    routes.delete();
    routes.push_back(route(vrf, 1'b0, 0, '0));
    for (int chunk = 0; chunk < 4; chunk++) begin
      int base = 64 * chunk;
      routes.push_back(route(vrf, 1'b0, 7, ipv4(base + 8, 0, 0, 0)));
      routes.push_back(route(vrf, 1'b0, 6, ipv4(base + 16, 0, 0, 0)));
      routes.push_back(route(vrf, 1'b0, 5, ipv4(base + 32, 0, 0, 0)));
      routes.push_back(route(vrf, 1'b0, 8, ipv4(base + 40, 0, 0, 0)));
      routes.push_back(route(vrf, 1'b0, 16, ipv4(base + 41, 16 * chunk, 0, 0)));
      routes.push_back(route(vrf, 1'b0, 16, ipv4(base + 42, 0, 0, 0)));
      routes.push_back(route(vrf, 1'b0, 16, ipv4(base + 42, 128, 0, 0)));
    end
  endfunction

  // accepted requests back to back: the same root word with another chunk, or a neighbouring root word
  task watch_root_switches();
    longint last_accept = -10;
    int last_slot = -1;
    int last_chunk = -1;
    while (root_watch_on && !env.abort) begin
      env.wait_cycles(1);
      if (env.vif.req_valid === 1'b1 && env.vif.req_ready === 1'b1) begin
        request_t req = request_t'(env.vif.req);
        int slot = -1;
        int chunk = int'(req.dst[31:30]);
        foreach (root_vrfs[i]) if (req.vrf == 12'(root_vrfs[i]) && !req.family) slot = i;
        if (slot >= 0 && last_slot >= 0 && last_accept == env.cycle - 1) begin
          if (slot == last_slot && chunk != last_chunk) env.scenarios.hit("root_chunk_switch");
          if (slot != last_slot && (root_words[slot] - root_words[last_slot] == 1 ||
                                    root_words[last_slot] - root_words[slot] == 1))
            env.scenarios.hit("root_neighbour_switch");
        end
        last_accept = env.cycle;
        last_slot = slot;
        last_chunk = chunk;
      end
    end
  endtask

  // lookups that turn the chunk on every request, in runs of one root word, across the three words and
  // at random. The vrf of bad_slot reads a bad root word, only in the chunks of bad_mask.
  task root_bursts(int count, int bad_slot, int bad_mask, output int flagged);
    int bad_chunks[$];
    flagged = 0;
    for (int chunk = 0; chunk < 4; chunk++) if (bad_mask[chunk]) bad_chunks.push_back(chunk);
    for (int i = 0; i < count; i++) begin
      int slot;
      int chunk;
      lookup_item_t item;
      case ((i / 48) % 3)
        0: begin
          slot = (i / 8) % 3;
          chunk = i % 4;
        end
        1: begin
          slot = i % 3;
          chunk = (i / 3) % 4;
        end
        default: begin
          slot = env.range(0, 2);
          chunk = env.range(0, 3);
        end
      endcase
      if (slot == bad_slot) chunk = bad_chunks[i % bad_chunks.size()];
      item = item_at(root_vrfs[slot], 1'b0, root_probe(chunk, env.range(0, 7)));
      if (slot == bad_slot) begin
        item.parity = 1;
        item.route_limit = 1;
        flagged++;
      end
      env.lookup(item);
    end
    settle();
  endtask

  function void check_root_parity(string when);
    logic [1023:0] word;
    foreach (root_words[i])
      if (!port.read_word(1, root_words[i], word))
        env.fail($sformatf("%s: root word %0d of vrf %0d reads back with bad parity", when, root_words[i], root_vrfs[i]));
  endfunction

  task test_root_chunk_switch();
    route_t routes[$];
    route_t extra[$];
    int flagged;
    int bad = 1;
    int flip_bits[$];
    int flip_masks[$];
    string flip_names[$];
    int written_bits[2];
    logic [31:0] value;
    pnj_command c;
    start();
    foreach (root_vrfs[i]) begin
      root_routes(root_vrfs[i], routes);
      add_routes(routes);
    end
    walk_check("with four chunks in each root word");
    if (!backdoor_ready(root_vrfs[bad], 1'b0)) return;
    foreach (root_vrfs[i]) begin
      root_words[i] = vrf_entry_root(root_vrfs[i], 1'b0);
      if (root_words[i] < 0) begin
        env.fail($sformatf("backdoor: no root word for vrf %0d", root_vrfs[i]));
        return;
      end
    end
    env.note($sformatf("root words %0d, %0d and %0d", root_words[0], root_words[1], root_words[2]));
    root_watch_on = 1'b1;
    fork
      watch_root_switches();
    join_none

    // every chunk of every root word, back to back
    root_bursts(480, -1, 0, flagged);

    // one bit of the root word bad, in the chunk that the lookups read, in one that they do not read, or
    // the parity bit alone: the word is empty for every lookup of its vrf
    env.write(RegIrqEnable, 32'h1);
    env.write(RegIrqStatus, 32'hF);
    flip_bits = '{20 * 1 + 3, 743 + 64 * 3 + 42, 743 + 40, 80 + 19 * 2, 156 + 19 * 2 + 5, parity_bit(1)};
    flip_masks = '{4'b1111, 4'b0001, 4'b0001, 4'b0100, 4'b0010, 4'b1111};
    flip_names = '{"result base of chunk 1", "child map of chunk 3", "child map of chunk 0", "compact base of chunk 2",
                   "wide base of chunk 2", "parity bit"};
    foreach (flip_bits[f]) begin
      port.flip_bit(1, root_words[bad], flip_bits[f]);
      root_bursts(240, bad, flip_masks[f], flagged);
      env.note($sformatf("%s bad, lookups in chunks %b: %0d lookups flagged", flip_names[f], 4'(flip_masks[f]), flagged));
      expect_parity_capture(1, root_words[bad], flagged);
      port.flip_bit(1, root_words[bad], flip_bits[f]);
    end
    root_bursts(240, -1, 0, flagged);

    // root-word writes under lookups of every chunk of the three words, each word's parity read back
    // once the write has landed
    foreach (root_vrfs[i])
      for (int chunk = 0; chunk < 4; chunk++) for (int kind = 0; kind < 8; kind++)
        env.add_pool(12'(root_vrfs[i]), 1'b0, root_probe(chunk, kind));
    extra = '{route(root_vrfs[bad], 1'b0, 7, ipv4(148, 0, 0, 0)), route(root_vrfs[bad], 1'b0, 8, ipv4(242, 0, 0, 0)),
              route(root_vrfs[bad], 1'b0, 3, ipv4(96, 0, 0, 0)), route(root_vrfs[bad], 1'b0, 16, ipv4(114, 7, 0, 0)),
              route(root_vrfs[0], 1'b0, 8, ipv4(115, 0, 0, 0)), route(root_vrfs[2], 1'b0, 6, ipv4(172, 0, 0, 0))};
    foreach (extra[i]) begin
      env.add_pool(12'(extra[i].vrf), 1'b0, extra[i].prefix);
      env.add_pool(12'(extra[i].vrf), 1'b0, prefix_last(extra[i].prefix, extra[i].len, 1'b0));
    end
    env.auto_lookups = 1 << 30;
    for (int pass = 0; pass < 2; pass++)
      foreach (extra[i]) begin
        c = pass == 0 ? route_add(id(), 1'b0, extra[i].vrf, extra[i].len, extra[i].prefix, random_result())
                      : route_delete(id(), 1'b0, extra[i].vrf, extra[i].len, extra[i].prefix);
        c.expect_completion(StOk);
        env.send(c);
        wait_commands();
        env.wait_cycles(40);
        check_root_parity(pass == 0 ? "after an add" : "after a delete");
      end
    env.auto_lookups = 0;
    settle();

    // a written root word given a bad bit in the chunk that its write changed, then in another: lookups
    // of both chunks are flagged, and a route add that walks the word completes PARITY and leaves it bad
    c = route_add(id(), 1'b0, root_vrfs[bad], 8, ipv4(114, 0, 0, 0), random_result());
    c.expect_completion(StOk);
    env.run(c);
    check_root_parity("after the add in chunk 1");
    written_bits = '{743 + 114, 20 * 3 + 7};
    foreach (written_bits[i]) begin
      env.write(RegIrqStatus, 32'hF);
      port.flip_bit(1, root_words[bad], written_bits[i]);
      root_bursts(120, bad, 4'b1010, flagged);
      expect_parity_capture(1, root_words[bad], flagged);
      pnj_model_config(819, 0, 1);
      c = route_add(id(), 1'b0, root_vrfs[bad], 16, ipv4(178, 1, 0, 0), random_result());
      c.expect_completion(StParity, 1);
      env.send(c);
      settle();
      pnj_model_config(819, 0, -1);
      env.read(RegIrqStatus, value);
      if (value[3:1] != 3'b101) env.fail($sformatf("IRQ_STATUS 0x%0h after an add that walked a bad root word", value));
      env.write(RegIrqStatus, 32'hF);
      root_bursts(120, bad, 4'b0101, flagged);
      expect_parity_capture(1, root_words[bad], flagged);
      port.flip_bit(1, root_words[bad], written_bits[i]);
    end
    c = route_add(id(), 1'b0, root_vrfs[bad], 16, ipv4(178, 1, 0, 0), random_result());
    c.expect_completion(StOk);
    env.run(c);
    check_root_parity("after the add in chunk 2");
    root_bursts(480, -1, 0, flagged);
    root_watch_on = 1'b0;
    env.wait_cycles(2);
    walk_check("after the root parity errors");
    check_counters();
  endtask
