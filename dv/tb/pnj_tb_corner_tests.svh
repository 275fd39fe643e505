  // parity errors met by host commands

  task expect_host_command(pnj_command c, int status, int detail = 0);
    c.expect_completion(status, detail);
    env.send(c);
    settle();
  endtask

  // a key of its own pair of buckets, away from the buckets of the keys taken before
  function logic [127:0] fresh_host_key(bit family);
    logic [127:0] key;
    int b0;
    int b1;
    do begin
      key = host_key(family, -1, -1);
      b0 = bucket_of(0, family, key);
      b1 = bucket_of(1, family, key);
    end while ((listed(used_buckets[0], b0) || listed(used_buckets[1], b1)) && !env.abort);
    used_buckets[0].push_back(b0);
    used_buckets[1].push_back(b1);
    return key;
  endfunction

  task test_host_update_parity();
    bit family = 1'(seed % 2);
    int stash_base = host_buckets();
    logic [127:0] route_addr = family ? 128'h2001_0DB8_FFFF_0000_0000_0000_0000_0001 : 128'h0A7F_0001;
    logic [127:0] key;
    logic [127:0] other;
    logic [127:0] newcomer;
    logic [127:0] fill[$];
    logic [31:0] value;
    int home0;
    int home1;
    int candidate;
    start();
    if (!reduced) begin
      env.fail("the host keys are searched for the 256 buckets of the reduced configuration");
      return;
    end
    add_routes('{route(HostVrf, 1'b0, 8, 128'h0A00_0000), route(HostVrf, 1'b1, 32, 128'h2001_0DB8 << 96)});
    settle();

    // bad home bucket in way 0: add, replace and delete all refused
    key = fresh_host_key(family);
    home0 = bucket_of(0, family, key);
    expect_host_command(host_add(id(), family, HostVrf, key, 100), StOk);
    port.flip_bit(25, home0, 0);
    pnj_model_config(819, 0, 25);
    parity_lookups(HostVrf, family, key, 4, 2, RouteWhole);
    expect_host_command(host_add(id(), family, HostVrf, key, 101), StParity, 25);
    expect_host_command(host_delete(id(), family, HostVrf, key), StParity, 25);
    other = host_key(family, home0, -1);
    expect_host_command(host_add(id(), family, HostVrf, other, 102), StParity, 25);
    port.flip_bit(25, home0, 0);
    pnj_model_config(819, 0, -1);
    look(HostVrf, family, key);
    look(HostVrf, family, other);
    expect_host_command(host_delete(id(), family, HostVrf, key), StOk);
    expect_host_command(host_delete(id(), family, HostVrf, other), StNotFound);
    look(HostVrf, family, key);

    // bad home bucket in way 1
    key = fresh_host_key(family);
    home1 = bucket_of(1, family, key);
    port.flip_bit(26, home1, 0);
    pnj_model_config(819, 0, 26);
    expect_host_command(host_add(id(), family, HostVrf, key, 110), StParity, 26);
    expect_host_command(host_delete(id(), family, HostVrf, key), StParity, 26);
    port.flip_bit(26, home1, 0);
    pnj_model_config(819, 0, -1);
    expect_host_command(host_add(id(), family, HostVrf, key, 111), StOk);
    look(HostVrf, family, key);
    settle();
    env.write(RegIrqStatus, 32'hF);
    env.write(RegParityCount + 12'(4 * 25), 0);
    env.write(RegParityCount + 12'(4 * 26), 0);

    // bad stash entry: every host command and every lookup meets it
    port.flip_bit(25, stash_base + 3, 0);
    pnj_model_config(819, 0, 25);
    expect_host_command(host_add(id(), family, HostVrf, fresh_host_key(family), 120), StParity, 25);
    parity_lookups(HostVrf, family, route_addr, 10, 1, RouteWhole);
    parity_lookups(HostVrf, family, key, 10, 1, RouteWhole);
    settle();
    env.read(RegParityCount + 12'(4 * 25), value);
    if (value != 20) env.fail($sformatf("PARITY_COUNT[25] reads %0d after 20 lookups met a bad stash entry", value));
    else env.scenarios.hit("lookup_parity_host");
    env.expect_reg(RegErrMem, 32'h8000_0000 | 32'd25, "ERR_MEM");
    env.expect_reg(RegErrAddr, 32'(stash_base + 3), "ERR_ADDR");
    port.flip_bit(25, stash_base + 3, 0);
    pnj_model_config(819, 0, -1);
    env.write(RegIrqStatus, 32'hF);
    look(HostVrf, family, key);
    look(HostVrf, family, route_addr);

    // bad bucket on the first level of the search: both homes of the newcomer full
    newcomer = fresh_host_key(family);
    home0 = bucket_of(0, family, newcomer);
    home1 = bucket_of(1, family, newcomer);
    for (int i = 0; i < 2; i++) begin
      logic [127:0] k;
      do k = host_key(family, home0, -1);
      while ((bucket_of(1, family, k) == home1 || listed(used_buckets[1], bucket_of(1, family, k))) && !env.abort);
      fill.push_back(k);
    end
    for (int i = 0; i < 2; i++) fill.push_back(host_key(family, home0, home1));
    foreach (fill[i]) expect_host_command(host_add(id(), family, HostVrf, fill[i], 130 + i), StOk);
    candidate = bucket_of(1, family, fill[0]);
    port.flip_bit(26, candidate, 0);
    pnj_model_config(819, 0, 26);
    expect_host_command(host_add(id(), family, HostVrf, newcomer, 140), StParity, 26);
    port.flip_bit(26, candidate, 0);
    pnj_model_config(819, 0, -1);
    foreach (fill[i]) look(HostVrf, family, fill[i]);
    look(HostVrf, family, newcomer);
    settle();

    // repaired, the same add moves one key and goes in
    expect_host_command(host_add(id(), family, HostVrf, newcomer, 141), StOk);
    foreach (fill[i]) look(HostVrf, family, fill[i]);
    look(HostVrf, family, newcomer);
    settle();
    env.expect_reg(RegIrqStatus, 32'hA, "IRQ_STATUS");
    check_counters();
  endtask

  // one lookup meeting a bad bucket of way 0 and a bad stash entry: the bucket counts, the stash does not

  function lookup_item_t known_answer(bit family, logic [127:0] key, int next_hop, int len);
    lookup_item_t item = item_at(HostVrf, family, key);
    item.parity = 4;
    item.answer.route_hit = 1'b1;
    item.answer.next_hop = 14'(next_hop);
    item.answer.match_len = 8'(len);
    return item;
  endfunction

  task host_parity_round(bit family, logic [127:0] keys[$], int hits[$], int each);
    int trie_hop = family ? 501 : 500;
    int trie_len = family ? 32 : 8;
    foreach (keys[i])
      for (int k = 0; k < each; k++)
        env.lookup(hits[i] >= 0 ? known_answer(family, keys[i], hits[i], family ? 128 : 32)
                                : known_answer(family, keys[i], trie_hop, trie_len));
    settle();
  endtask

  task expect_stash_key(int entry, bit family, logic [127:0] key);
    logic [1023:0] word;
    logic [127:0] held;
    void'(port.read_word(25, host_buckets() + entry, word));
    held = family ? key : {96'b0, key[31:0]};
    if (!word[156] || word[142:15] != held)
      env.fail($sformatf("backdoor: stash entry %0d holds valid %0d address %h, expected %h", entry, word[156],
                         word[142:15], held));
  endtask

  task test_host_parity_way0_stash();
    bit family = 1'(seed % 2);
    int stash_base = host_buckets();
    int each = 3;
    logic [127:0] keys[$];
    int hits[$];
    int a0;
    int a1;
    logic [31:0] value;
    pnj_command c;
    start();
    if (!reduced) begin
      env.fail("the host keys are searched for the 256 buckets of the reduced configuration");
      return;
    end
    env.write(RegIrqEnable, 32'h1);
    c = route_add(id(), 1'b0, HostVrf, 8, 128'h0A00_0000, 500);
    c.expect_completion(StOk);
    env.send(c);
    c = route_add(id(), 1'b1, HostVrf, 32, 128'h2001_0DB8 << 96, 501);
    c.expect_completion(StOk);
    env.send(c);

    // two keys in each way of one bucket pair and two in stash entries 0 and 1, and a key of the pair not held
    keys.push_back(host_key(family, -1, -1));
    a0 = bucket_of(0, family, keys[0]);
    a1 = bucket_of(1, family, keys[0]);
    for (int i = 1; i < 7; i++) keys.push_back(host_key(family, a0, a1));
    for (int i = 0; i < 6; i++) begin
      c = host_add(id(), family, HostVrf, keys[i], host_result(i));
      c.expect_completion(StOk);
      env.send(c);
      hits.push_back(host_result(i));
    end
    hits.push_back(-1);
    settle();
    expect_stash_key(0, family, keys[4]);
    expect_stash_key(1, family, keys[5]);
    foreach (keys[i]) look(HostVrf, family, keys[i]);
    settle();
    if (!backdoor_ready(HostVrf, family)) return;

    // bad home bucket in way 0 and bad stash entry 1: one count each, at the bucket
    port.flip_bit(25, a0, 0);
    port.flip_bit(25, stash_base + 1, 0);
    host_parity_round(family, keys, '{-1, -1, hits[2], hits[3], hits[4], -1, -1}, each);
    expect_count(26, 0, "after lookups with way 1 good");
    expect_parity_capture(25, a0, each * keys.size());

    // the home bucket in way 1 and stash entry 3 bad as well: one count in each way
    port.flip_bit(26, a1, 0);
    port.flip_bit(25, stash_base + 3, 0);
    host_parity_round(family, keys, '{-1, -1, -1, -1, hits[4], -1, -1}, each);
    expect_count(26, each * keys.size(), "after lookups of a bad bucket in each way");
    clear_counter(RegParityCount + 12'(4 * 26), "PARITY_COUNT[26]");
    expect_parity_capture(25, a0, each * keys.size());

    // both homes repaired: the stash counts, at its lowest bad entry
    port.flip_bit(25, a0, 0);
    port.flip_bit(26, a1, 0);
    host_parity_round(family, keys, '{hits[0], hits[1], hits[2], hits[3], hits[4], -1, -1}, each);
    expect_count(26, 0, "after the buckets were repaired");
    expect_parity_capture(25, stash_base + 1, each * keys.size());

    // every word good again
    port.flip_bit(25, stash_base + 1, 0);
    port.flip_bit(25, stash_base + 3, 0);
    foreach (keys[i]) for (int k = 0; k < each; k++) look(HostVrf, family, keys[i]);
    settle();
    env.expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS after the repairs");
    expect_count(25, 0, "after the repairs");
    env.read(RegErrMem, value);
    if (value[31]) env.fail($sformatf("ERR_MEM 0x%08h valid after lookups that read no bad word", value));
    check_counters();
  endtask

  // free-list links with bad parity in the member RAM

  task test_alloc_link_parity();
    int groups = 16;
    bit used[int];
    logic [1023:0] word;
    logic [31:0] lost;
    logic [31:0] irq;
    start();
    backpressure();
    ecmp_covering_routes();
    for (int g = 0; g < groups; g++) ecmp_group_routes(g);
    for (int g = 0; g < groups; g++) load(fresh_write(g, 8));
    settle();

    // the even groups emptied, so their blocks sit on one list with a group between each two
    for (int g = 0; g < groups; g += 2) load(fresh_write(g, 0));
    settle();
    for (int g = 0; g < groups; g++) ecmp_look(g, 4);
    settle();

    // every member word that no group holds gets bad parity, free-list links included
    for (int g = 0; g < groups; g++) begin
      void'(port.read_word(23, g, word));
      if (word[22]) for (int m = 0; m < int'(word[21:15]); m++) used[(int'(word[14:0]) + m) >> 1] = 1'b1;
    end
    for (int w = 0; w < alloc_depth(22); w++) if (!used.exists(w)) port.flip_bit(24, w, 0);
    pnj_model_config(819, 1, 24);
    env.write(RegIrqStatus, 32'hF);

    for (int g = 0; g < groups; g += 2) load(fresh_write(g, 8));
    for (int g = 1; g < groups; g += 2) load(fresh_write(g, 8));
    for (int g = 0; g < groups; g += 4) load(fresh_write(g, 2));
    settle();
    for (int g = 0; g < groups; g++) ecmp_look(g, 4);
    settle();
    env.read(RegLostWords, lost);
    env.read(RegIrqStatus, irq);
    env.note($sformatf("LOST_WORDS %0d, IRQ_STATUS 0x%0h", lost, irq));
    if (lost == 0) env.fail("LOST_WORDS is 0 after allocations from lists whose links read back with bad parity");
    else env.scenarios.hit("lost_words");
    if (!irq[2] || !irq[3]) env.fail($sformatf("IRQ_STATUS 0x%0h lacks LOST_WORDS or UPDATE_PARITY", irq));

    // the lost words stay lost, and writes go on from other sources
    for (int g = 0; g < groups; g++) load(fresh_write(g, 1 + g % 5));
    settle();
    for (int g = 0; g < groups; g++) ecmp_look(g, 4);
    settle();
    check_counters();
  endtask

  // commands that wait for their slots behind lookups, with no share for maintenance

  task starved_commands(int vrf);
    acl_rule_t rule = acl_any(7, 77);
    pnj_command c;
    c = route_add(id(), 1'b0, vrf, 24, 128'h0A02_0300, 500);
    c.expect_completion(StOk);
    env.send(c);
    c = route_add(id(), 1'b1, vrf, 100, 128'h2001_0DB8_0000_0001_0000_0000_1000_0000, 501);
    c.expect_completion(StOk);
    env.send(c);
    c = host_add(id(), 1'b0, vrf, 128'h0A02_0304, 502);
    c.expect_completion(StOk);
    env.send(c);
    env.send(fresh_write(9, 5));
    rule.dst_port_lo = 1000;
    rule.dst_port_hi = 2000;
    c = acl_write(id(), rule);
    c.expect_completion(StOk);
    env.send(c);
    c = route_delete(id(), 1'b0, vrf, 24, 128'h0A02_0300);
    c.expect_completion(StOk);
    env.send(c);
    c = host_delete(id(), 1'b0, vrf, 128'h0A02_0304);
    c.expect_completion(StOk);
    env.send(c);
    c = acl_delete(id(), 7);
    c.expect_completion(StOk);
    env.send(c);
  endtask

  task test_maint_starved();
    int vrf = 5;
    start();
    add_routes('{route(vrf, 1'b0, 8, 128'h0A00_0000), route(vrf, 1'b1, 64, 128'h2001_0DB8_0000_0001 << 64),
                 route(vrf, 1'b1, 90, 128'h2001_0DB8_0000_0001_0000_0000_0000_0000)});
    ecmp_covering_routes();
    ecmp_group_routes(9);
    load(fresh_write(9, 3));
    settle();
    env.add_pool(12'(vrf), 1'b0, 128'h0A02_0304);
    env.add_pool(12'(vrf), 1'b0, 128'h0A02_0399);
    env.add_pool(12'(vrf), 1'b1, 128'h2001_0DB8_0000_0001_0000_0000_1000_0001);
    env.add_pool(12'(vrf), 1'b1, 128'h2001_0DB8_0000_0001_0000_0000_0000_0001);
    ecmp_pool(9, 4);

    // no share: maintenance runs only in the gaps once the lookups stop
    env.write(RegCtrl, 32'h0);
    env.auto_lookups = 3000;
    env.wait_cycles(20);
    starved_commands(vrf);
    settle();

    // a share of one: a maintenance slot is forced ahead of every waiting lookup
    env.write(RegCtrl, 32'h1);
    env.auto_lookups = 3000;
    env.wait_cycles(20);
    starved_commands(vrf);
    settle();
    env.write(RegCtrl, 32'h10);
    check_counters();
  endtask

  // parity errors met by lookups in the acl tables

  task acl_parity_lookups(int protocol, int dscp, int count, int parity);
    for (int i = 0; i < count; i++) begin
      lookup_item_t item = item_at(3, 1'(i % 2), i % 2 ? 128'h2001_0DB8_0000_0000_0000_0000_0000_0101 : 128'h0A00_0101);
      item.req.protocol = 8'(protocol);
      item.req.dscp = 6'(dscp);
      item.parity = parity;
      env.lookup(item);
    end
  endtask

  task flip_and_count(int mem, int addr, int protocol, int dscp, int parity);
    int count = 12;
    port.flip_bit(mem, addr, 0);
    acl_parity_lookups(protocol, dscp, count, parity);
    settle();
    expect_parity_capture(mem, addr, count);
    port.flip_bit(mem, addr, 0);
    acl_parity_lookups(protocol, dscp, 4, 0);
    settle();
  endtask

  task test_lookup_parity_acl();
    logic [1023:0] word;
    int protocol = 17;
    int dscp = 46;
    acl_rule_t rule = acl_any(0, 9);
    start();
    env.write(RegIrqEnable, 32'h1);
    add_routes('{route(3, 1'b0, 8, 128'h0A00_0000), route(3, 1'b1, 32, 128'h2001_0DB8 << 96)});
    settle();

    // no rule yet, so the acl answer is a miss either way and the whole answer is checked
    flip_and_count(68, protocol, protocol, dscp, 1);
    flip_and_count(69, dscp, protocol, dscp, 1);
    void'(port.read_word(68, protocol, word));
    flip_and_count(74, int'(word[8:0]), protocol, dscp, 1);
    void'(port.read_word(69, dscp, word));
    flip_and_count(75, int'(word[8:0]), protocol, dscp, 1);

    // a rule that every lookup matches, and its action word bad
    load(acl_write(id(), rule));
    settle();
    acl_parity_lookups(protocol, dscp, 4, 0);
    settle();
    flip_and_count(76, 0, protocol, dscp, 2);
    void'(port.read_word(68, protocol, word));
    flip_and_count(74, int'(word[8:0]), protocol, dscp, 2);
    check_counters();
  endtask

  // acl parity errors met after the check: in the column pass of a write, and in a release of a delete

  task test_acl_parity_late();
    acl_rule_t rules[$];
    acl_rule_t r;
    int count = 20;
    int mem;
    int addr;
    int vector_class;
    logic [1023:0] flipped;
    logic [1023:0] word;
    longint limit;
    bit done;
    int upper = -1;
    acl_start();
    env.write(RegIrqEnable, 32'h0);
    for (int k = 0; k < count; k++) begin
      rules.push_back(acl_ports(100 + k, k + 1, 1000 + 20 * k, 1009 + 20 * k));
      load(acl_expect(acl_write(id(), rules[$]), StOk));
    end
    settle();
    acl_probes(rules, 100);
    settle();
    env.write(RegIrqStatus, 32'hF);

    // a rule below every rank: once the shift has begun, the class vector of rank 21, which no step before the
    // column pass writes again, goes bad
    r = acl_ports(10, 200, 10, 19);
    vector_class = int'(rank_word(3, 21) >> 16) & 511;
    mem = 73;
    addr = vector_class;
    pnj_model_config(819, 0, mem);
    env.send(acl_expect(acl_write(id(), r), StParity, mem));
    while (env.sent.size() == 0 && !env.abort) env.wait_cycles(1);
    done = 1'b0;
    word = rank_word(3, 2 * count + 1);
    limit = env.cycle + 400000;
    while (!done && env.cycle < limit && !env.abort && (env.sent.size() > 0 || env.cmd_active)) begin
      if (rank_word(3, 2 * count + 1) != word) begin
        parity_window();
        port.flip_bit(mem, addr, 0);
        void'(port.read_word(mem, addr, flipped));
        done = 1'b1;
      end else begin
        env.wait_cycles(1);
      end
    end
    if (!done) env.fail("cannot run: the top rank of the destination port field never moved");
    acl_parity_traffic(rules);
    settle();
    if (done) repair(mem, addr, flipped);
    pnj_model_config(819, 0, -1);
    expect_irq_bits(32'hA, 32'h0, "after a parity error in the column pass");
    expect_column_clear(10, "after its write failed in the column pass");
    acl_probes(rules, 200);
    settle();
    rules.push_back(r);
    env.send(acl_expect(acl_write(id(), r), StOk));
    acl_traffic(rules);
    settle();

    // a delete past its commit: whichever edge of rule 101 goes first, rank 5 holds the boundary that the second
    // release reads once rank 6 has moved
    rank_place(3, 5, mem, addr);
    pnj_model_config(819, 0, mem);
    env.send(acl_expect(acl_delete(id(), 101), StOk));
    while (env.sent.size() == 0 && !env.abort) env.wait_cycles(1);
    flip_when_moving(3, 6, rank_word(3, 6), 5, 2 * count + 2, mem, addr, flipped, done);
    acl_parity_traffic(rules);
    settle();
    if (done) repair(mem, addr, flipped);
    expect_irq_bits(32'h8, 32'h2, "after a parity error in a release");
    acl_probes(rules, 200);
    settle();
    pnj_model_config(819, 0, -1);
    r = acl_ports(11, 201, 5, 6);
    rules.push_back(r);
    env.send(acl_expect(acl_write(id(), r), StOk));
    acl_traffic(rules);
    settle();
    acl_probes(rules, 200);
    settle();

    // a class vector gone bad once a delete has passed its check: protocol class 200 goes bad as the release of
    // rule 102's upper edge (1,050) begins, before the column clear reaches it. The clear goes on past the bad
    // word and clears the rule's bit there too.
    for (int rank = 1; rank < 512 && upper < 0; rank++) if (rank_word(3, rank)[15:0] == 16'd1050) upper = rank;
    if (upper < 0) env.fail("cannot run: no boundary at 1,050 in the destination port field");
    word = rank_word(3, upper);
    env.send(acl_expect(acl_delete(id(), 102), StOk));
    while (env.sent.size() == 0 && !env.abort) env.wait_cycles(1);
    done = 1'b0;
    limit = env.cycle + 400000;
    while (upper > 0 && !done && env.cycle < limit && !env.abort && (env.sent.size() > 0 || env.cmd_active)) begin
      if (rank_word(3, upper) != word) begin
        parity_window();
        port.flip_bit(74, 200, 0);
        done = 1'b1;
        env.note("bit 0 of protocol class 200 (memory 74 word 200) flipped in the release of rule 102");
      end else begin
        env.wait_cycles(1);
      end
    end
    if (upper > 0 && !done) env.fail("cannot run: the release of rule 102 never moved a rank");
    acl_parity_traffic(rules);
    settle();
    expect_irq_bits(32'h8, 32'h2, "after a parity error in a column clear");
    if (done) begin
      void'(port.read_word(74, 200, word));
      if (word[102]) env.fail("rule 102 keeps its bit in the bad protocol class 200");
      port.flip_bit(74, 200, 0);
    end
    expect_column_clear(102, "after a parity error in its column clear");
    acl_probes(rules, 200);
    settle();
  endtask

  // parity errors met by a route update: a result word it copies, the root word and the vrf entry

  task test_update_parity_walk();
    int vrf = 9;
    int root;
    int result_index;
    logic [1023:0] word;
    pnj_command c;
    start();
    add_routes('{route(vrf, 1'b0, 7, 128'h0A00_0000), route(vrf, 1'b0, 8, 128'h0A00_0000), route(vrf, 1'b0, 16, 128'h0A01_0000),
                 route(vrf, 1'b0, 24, 128'h0A01_0200)});
    settle();
    if (!backdoor_ready(vrf, 1'b0)) return;

    root = vrf_entry_root(vrf, 1'b0);
    if (root < 0) begin
      env.fail($sformatf("backdoor: no root word for vrf %0d", vrf));
      return;
    end
    // the /7 result sits in the result array of root chunk 2, which an add of another /7 copies
    void'(port.read_word(1, root, word));
    result_index = int'(word[20*2+:20]) + walker.popcount_range({1'b0, word[486:232]}, 128, 132);
    port.flip_bit(22, result_index >> 1, 29);
    pnj_model_config(819, 0, 22);
    c = route_add(id(), 1'b0, vrf, 7, 128'h1400_0000, 302);
    c.expect_completion(StParity, 22);
    env.send(c);
    settle();
    port.flip_bit(22, result_index >> 1, 29);
    pnj_model_config(819, 0, -1);
    env.expect_reg(RegIrqStatus, 32'hA, "IRQ_STATUS");
    add_routes('{route(vrf, 1'b0, 20, 128'h0A01_1000), route(vrf, 1'b0, 7, 128'h1400_0000)});
    look_around(vrf, 1'b0, 20, 128'h0A01_1000);
    look_around(vrf, 1'b0, 7, 128'h1400_0000);
    look_around(vrf, 1'b0, 7, 128'h0A00_0000);
    walk_check("after the result parity error");

    // the root word and the vrf entry
    root = vrf_entry_root(vrf, 1'b0);
    port.flip_bit(1, root, 3);
    pnj_model_config(819, 0, 1);
    c = route_add(id(), 1'b0, vrf, 20, 128'h0A03_1000, 301);
    c.expect_completion(StParity, 1);
    env.send(c);
    settle();
    port.flip_bit(1, root, 3);

    port.flip_bit(0, 2 * vrf, 0);
    pnj_model_config(819, 0, 0);
    c = route_add(id(), 1'b0, vrf, 20, 128'h0A02_1000, 303);
    c.expect_completion(StParity, 0);
    env.send(c);
    c = route_delete(id(), 1'b0, vrf, 16, 128'h0A01_0000);
    c.expect_completion(StParity, 0);
    env.send(c);
    settle();
    port.flip_bit(0, 2 * vrf, 0);
    pnj_model_config(819, 0, -1);
    look_around(vrf, 1'b0, 16, 128'h0A01_0000);
    settle();
    check_counters();
  endtask

  // parity errors met by lookups in the node RAMs of S1: a wide node and a compact one

  task test_lookup_parity_node();
    int vrf = 3;
    int found[2] = '{-1, -1};
    start();
    env.write(RegIrqEnable, 32'h1);
    add_routes('{route(vrf, 1'b0, 0, '0), route(vrf, 1'b0, 8, 128'h0A00_0000), route(vrf, 1'b0, 16, 128'h0B01_0000)});
    for (int i = 0; i < 24; i++) add_routes('{route(vrf, 1'b0, 16, 128'h0A00_0000 | (128'(i) << 16))});
    settle();
    void'(walker.walk_tables());
    foreach (walker.walk_seen[i]) begin
      pnj_walker::walk_item_t item = walker.walk_seen[i];
      if (item.vrf == vrf && !item.family && item.depth == 1 && item.path[31:24] == 8'h0A) found[0] = i;
      if (item.vrf == vrf && !item.family && item.depth == 1 && item.path[31:24] == 8'h0B) found[1] = i;
    end
    foreach (found[k]) begin
      pnj_walker::walk_item_t item;
      logic [127:0] addr = k == 0 ? 128'h0A03_0405 : 128'h0B01_0203;
      if (found[k] < 0) begin
        env.fail($sformatf("backdoor: no depth-1 node under %0d.0.0.0/8 in vrf %0d", k == 0 ? 10 : 11, vrf));
        continue;
      end
      item = walker.walk_seen[found[k]];
      env.note($sformatf("depth-1 node of %0d.0.0.0/8 in memory %0d word %0d", k == 0 ? 10 : 11, item.mem, item.addr));
      port.flip_bit(item.mem, item.addr, 0);
      parity_lookups(vrf, 1'b0, addr, 12, 1, 8);
      settle();
      expect_parity_capture(item.mem, item.addr, 12);
      port.flip_bit(item.mem, item.addr, 0);
      parity_lookups(vrf, 1'b0, addr, 4, 0, RouteWhole);
      settle();
    end
    walk_check("after the node parity errors");
  endtask

  task run_corner_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "host_update_parity": test_host_update_parity();
      "host_parity_way0_stash": test_host_parity_way0_stash();
      "alloc_link_parity": test_alloc_link_parity();
      "maint_starved": test_maint_starved();
      "lookup_parity_node": test_lookup_parity_node();
      "update_parity_walk": test_update_parity_walk();
      "lookup_parity_acl": test_lookup_parity_acl();
      default: known = 1'b0;
    endcase
  endtask
