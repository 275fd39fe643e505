  // acl rules and probes

  function acl_rule_t acl_ports(int rule, int action, int lo, int hi);
    acl_rule_t r = acl_any(rule, action);
    r.dst_port_lo = lo;
    r.dst_port_hi = hi;
    return r;
  endfunction

  function acl_rule_t acl_prefixes(int rule, int action, bit family, logic [127:0] src, int src_len, logic [127:0] dst,
                                   int dst_len);
    acl_rule_t r = acl_any(rule, action);
    r.family = family;
    r.src_len = src_len;
    r.dst_len = dst_len;
    r.src = prefix_mask(src, src_len, family);
    r.dst = prefix_mask(dst, dst_len, family);
    return r;
  endfunction

  function pnj_command acl_expect(pnj_command c, int status, int detail = 0);
    c.expect_completion(status, detail);
    return c;
  endfunction

  function logic [127:0] mapped(logic [31:0] addr);
    return {80'b0, 16'hFFFF, addr};
  endfunction

  function bit is_mapped(logic [127:0] addr);
    return addr[127:32] == {80'b0, 16'hFFFF};
  endfunction

  // an ipv4 request carries random upper address bits half the time, which the block must ignore
  function lookup_item_t acl_item(bit family, logic [127:0] src, logic [127:0] dst, int protocol, int src_port,
                                  int dst_port, int dscp);
    lookup_item_t item = item_at(0, family, family ? dst : {96'b0, dst[31:0]});
    item.req.src = family ? src : {96'b0, src[31:0]};
    item.req.dst = family ? dst : {96'b0, dst[31:0]};
    if (!family && env.range(0, 1)) begin
      item.req.src[127:32] = 96'(env.random128());
      item.req.dst[127:32] = 96'(env.random128());
    end
    item.req.protocol = 8'(protocol);
    item.req.src_port = 16'(src_port);
    item.req.dst_port = 16'(dst_port);
    item.req.dscp = 6'(dscp);
    return item;
  endfunction

  function logic [127:0] acl_pick_address(logic [127:0] prefix, int len, bit family);
    logic [127:0] first = prefix_mask(prefix, len, family);
    logic [127:0] last = prefix_last(prefix, len, family);
    logic [127:0] value;
    case (env.range(0, 6))
      0: value = first;
      1: value = last;
      2: value = first - 1;
      3: value = last + 1;
      default: value = first | (env.random128() & ~prefix_mask('1, len, family));
    endcase
    if (!family) value[127:32] = '0;
    return value;
  endfunction

  function int acl_pick_port(int lo, int hi);
    case (env.range(0, 6))
      0: return lo;
      1: return hi;
      2: return (lo - 1) & 16'hFFFF;
      3: return (hi + 1) & 16'hFFFF;
      default: return env.range(lo, hi);
    endcase
  endfunction

  // a request at or just past the edges of every field of a rule, in either family where the rule allows it
  function lookup_item_t acl_probe(acl_rule_t r);
    logic [127:0] src = acl_pick_address(r.src, r.src_len, r.family);
    logic [127:0] dst = acl_pick_address(r.dst, r.dst_len, r.family);
    bit family = r.family;
    int protocol = r.proto_any || env.range(0, 4) == 0 ? env.range(0, 255) : r.protocol;
    int dscp = r.dscp_any || env.range(0, 4) == 0 ? env.range(0, 63) : r.dscp;
    if (!r.family && env.range(0, 2) == 0) begin
      src = mapped(src[31:0]);
      dst = mapped(dst[31:0]);
      family = 1'b1;
    end else if (r.family && is_mapped(src) && is_mapped(dst) && env.range(0, 1)) begin
      family = 1'b0;
    end
    return acl_item(family, src, dst, protocol, acl_pick_port(r.src_port_lo, r.src_port_hi),
                    acl_pick_port(r.dst_port_lo, r.dst_port_hi), dscp);
  endfunction

  function void acl_probes(acl_rule_t rules[$], int count);
    for (int i = 0; i < count && rules.size() > 0; i++) env.lookup(acl_probe(rules[env.range(0, rules.size() - 1)]));
  endfunction

  // probes of the rules until every command sent so far has completed
  task acl_traffic(acl_rule_t rules[$]);
    while ((env.cmd_queue.size() > 0 || env.cmd_active || env.sent.size() > 0) && !env.abort) begin
      if (env.lookup_queue.size() < 8 && rules.size() > 0) env.lookup(acl_probe(rules[env.range(0, rules.size() - 1)]));
      env.wait_cycles(1);
    end
  endtask

  // lookups leave room for maintenance slots, so that a long rule write ends in reasonable time
  task acl_start();
    start();
    env.rate = 0.6;
    env.burst = 1.0;
    if (pnj_model_acl_selftest() != 0) env.fail({"model against the acl rules: ", pnj_model_message()});
  endtask

  function acl_rule_t acl_random_rule(int rule);
    acl_rule_t r = acl_any(rule, env.range(0, 255));
    r.family = 1'(env.range(0, 1));
    r.src_len = r.family ? env.range(0, 128) : env.range(0, 32);
    r.dst_len = r.family ? env.range(0, 128) : env.range(0, 32);
    r.src = prefix_mask(r.family ? env.random128() : {96'b0, 8'd10, 24'(env.next32())}, r.src_len, r.family);
    r.dst = prefix_mask(r.family ? env.random128() : {96'b0, 8'd10, 24'(env.next32())}, r.dst_len, r.family);
    r.src_port_lo = env.range(0, 65535);
    r.src_port_hi = env.range(r.src_port_lo, 65535);
    r.dst_port_lo = env.range(0, 3) == 0 ? 443 : env.range(0, 65535);
    r.dst_port_hi = env.range(r.dst_port_lo, env.range(0, 1) ? r.dst_port_lo + 100 : 65535);
    if (r.dst_port_hi > 65535) r.dst_port_hi = 65535;
    r.proto_any = 1'(env.range(0, 1));
    r.protocol = env.range(0, 1) ? 6 : 17;
    r.dscp_any = 1'(env.range(0, 3) != 0);
    r.dscp = env.range(0, 63);
    return r;
  endfunction

  task expect_irq_bits(logic [31:0] bits, logic [31:0] absent, string when);
    logic [31:0] value;
    env.read(RegIrqStatus, value);
    if ((value & bits) != bits || (value & absent) != 0)
      env.fail($sformatf("IRQ_STATUS 0x%0h %s, bits 0x%0h set and 0x%0h clear expected", value, when, bits, absent));
    env.write(RegIrqStatus, 32'hF);
  endtask

  // the testbench generator, so that both simulators see the same order
  function void shuffle(ref int values[$]);
    for (int i = values.size() - 1; i > 0; i--) begin
      int j = env.range(0, i);
      int held = values[i];
      values[i] = values[j];
      values[j] = held;
    end
  endfunction

  // rule that splits a port class under traffic

  task test_acl_port_class_split();
    acl_rule_t rules[$];
    acl_start();
    backpressure();

    rules.push_back(acl_ports(100, 1, 1000, 2000));
    env.send(acl_expect(acl_write(id(), rules[0]), StOk));
    acl_traffic(rules);

    // each new range cuts the class of an earlier one, above and below it in priority
    rules.push_back(acl_ports(50, 2, 1500, 1600));
    rules.push_back(acl_ports(150, 3, 1200, 1300));
    rules.push_back(acl_ports(10, 4, 1600, 1600));
    rules.push_back(acl_ports(200, 5, 1999, 2500));
    rules.push_back(acl_ports(20, 6, 0, 1000));
    rules[$].src_port_lo = 1024;
    rules[$].src_port_hi = 1024;
    for (int i = 1; i < rules.size(); i++) begin
      env.send(acl_expect(acl_write(id(), rules[i]), StOk));
      acl_traffic(rules);
    end

    // merge classes back, then split them again
    env.send(acl_expect(acl_delete(id(), 50), StOk));
    acl_traffic(rules);
    env.send(acl_expect(acl_delete(id(), 10), StOk));
    env.send(acl_expect(acl_write(id(), acl_ports(50, 7, 1550, 1650)), StOk));
    rules.push_back(acl_ports(50, 7, 1550, 1650));
    acl_traffic(rules);

    settle();
    acl_probes(rules, 400);
    settle();
    check_counters();
  endtask

  // write to a valid index

  task test_acl_in_use();
    acl_rule_t rules[$];
    acl_rule_t other;
    acl_start();
    backpressure();

    rules.push_back(acl_ports(5, 10, 100, 200));
    env.send(acl_expect(acl_write(id(), rules[0]), StOk));
    other = acl_ports(5, 20, 150, 300);
    env.send(acl_expect(acl_write(id(), other), StInUse));
    rules.push_back(other);
    acl_traffic(rules);

    other = acl_prefixes(5, 30, 1'b0, 128'h0A00_0000, 8, '0, 0);
    env.send(acl_expect(acl_write(id(), other), StInUse));
    rules.push_back(other);
    rules.push_back(acl_ports(1023, 40, 0, 65535));
    env.send(acl_expect(acl_write(id(), rules[$]), StOk));
    env.send(acl_expect(acl_write(id(), acl_ports(1023, 41, 7, 7)), StInUse));
    acl_traffic(rules);

    settle();
    acl_probes(rules, 300);
    settle();
    expect_irq_bits(32'h2, 32'h0, "after IN_USE");
    check_counters();
    if (env.status_count[StInUse] != 3) env.fail($sformatf("%0d IN_USE completions, 3 expected", env.status_count[StInUse]));
  endtask

  // delete and rewrite of one index

  task test_acl_delete_rewrite();
    int indices[] = '{0, 7, 512, 1023};
    acl_rule_t rules[$];
    acl_start();
    backpressure();
    foreach (indices[i]) begin
      acl_rule_t first = acl_random_rule(indices[i]);
      acl_rule_t second = acl_random_rule(indices[i]);
      acl_rule_t third = acl_random_rule(indices[i]);
      rules.push_back(first);
      rules.push_back(second);
      rules.push_back(third);

      env.send(acl_expect(acl_write(id(), first), StOk));
      acl_traffic(rules);
      env.send(acl_expect(acl_delete(id(), indices[i]), StOk));
      acl_traffic(rules);
      settle();
      expect_column_clear(indices[i], "after its delete");
      env.send(acl_expect(acl_delete(id(), indices[i]), StNotFound));
      env.send(acl_expect(acl_write(id(), second), StOk));
      acl_traffic(rules);

      // delete and rewrite back to back, both in flight for the same lookups
      env.send(acl_expect(acl_delete(id(), indices[i]), StOk));
      env.send(acl_expect(acl_write(id(), third), StOk));
      acl_traffic(rules);
    end
    settle();
    acl_probes(rules, 400);
    settle();

    // the last deletes leave no rule, and no bit of any rule in a class vector
    foreach (indices[i]) env.send(acl_expect(acl_delete(id(), indices[i]), StOk));
    acl_traffic(rules);
    settle();
    foreach (indices[i]) expect_column_clear(indices[i], "after the last deletes");
    acl_probes(rules, 200);
    settle();
    check_counters();
  endtask

  // boundary limit of a port and an address field

  // rule k uses ports k and k + 1 as boundaries, and 2001:db8::k and 2001:db8::k+1 in the source field
  function acl_rule_t acl_narrow(int rule, int value, int port_offset);
    acl_rule_t r = acl_prefixes(rule, rule & 255, 1'b1, (128'h2001_0DB8 << 96) | 128'(value), 128, '0, 0);
    r.dst_port_lo = value + port_offset;
    r.dst_port_hi = value + port_offset;
    return r;
  endfunction

  task test_acl_table_full();
    acl_rule_t rules[$];
    acl_rule_t r;
    longint started;
    acl_start();

    // 255 rules give 510 boundaries in the source address and destination port fields
    started = env.cycle;
    for (int k = 0; k < 255 && !env.abort; k++) begin
      rules.push_back(acl_narrow(k, 2 * k + 1, 0));
      load(acl_expect(acl_write(id(), rules[$]), StOk));
    end
    settle();
    env.note($sformatf("255 rules loaded in %0d cycles", env.cycle - started));
    acl_probes(rules, 300);
    settle();

    // two new port boundaries are one too many, one fits
    r = acl_ports(300, 1, 600, 600);
    env.send(acl_expect(acl_write(id(), r), StTableFull));
    rules.push_back(r);
    acl_traffic(rules);
    r = acl_ports(301, 2, 510, 510);
    env.send(acl_expect(acl_write(id(), r), StOk));
    rules.push_back(r);
    acl_traffic(rules);
    r = acl_ports(302, 3, 700, 65535);
    env.send(acl_expect(acl_write(id(), r), StTableFull));
    rules.push_back(r);
    r = acl_ports(303, 4, 0, 65535);
    env.send(acl_expect(acl_write(id(), r), StOk));
    rules.push_back(r);
    acl_traffic(rules);

    // the same in the source address field
    r = acl_prefixes(304, 5, 1'b1, (128'h2001_0DB8 << 96) | 128'h400, 128, '0, 0);
    env.send(acl_expect(acl_write(id(), r), StTableFull));
    rules.push_back(r);
    r = acl_prefixes(305, 6, 1'b1, (128'h2001_0DB8 << 96) | 128'd510, 127, '0, 0);
    env.send(acl_expect(acl_write(id(), r), StOk));
    rules.push_back(r);
    r = acl_prefixes(306, 7, 1'b0, 128'h0A00_0000, 8, '0, 0);
    env.send(acl_expect(acl_write(id(), r), StTableFull));
    rules.push_back(r);
    acl_traffic(rules);

    // a delete makes room again
    env.send(acl_expect(acl_delete(id(), 0), StOk));
    env.send(acl_expect(acl_write(id(), acl_ports(300, 1, 600, 600)), StOk));
    rules.push_back(acl_ports(300, 1, 600, 600));
    acl_traffic(rules);

    settle();
    acl_probes(rules, 600);
    settle();
    expect_irq_bits(32'h2, 32'h0, "after TABLE_FULL");
    check_counters();
  endtask

  // parity error in the middle of a boundary shift and of a delete

  // a port boundary of rank r (1 to 511) lies in level 8 - ctz(r) at index r >> (ctz(r) + 1)
  function void rank_place(int field, int rank, output int mem, output int addr);
    int zeros = 0;
    while (((rank >> zeros) & 1) == 0 && zeros < 8) zeros++;
    mem = 32 + 9 * field + 8 - zeros;
    addr = rank >> (zeros + 1);
  endfunction

  function logic [1023:0] rank_word(int field, int rank);
    int mem;
    int addr;
    logic [1023:0] word;
    rank_place(field, rank, mem, addr);
    void'(port.read_word(mem, addr, word));
    return word;
  endfunction

  // bits of the rule in every class in use, read through the backdoor
  function int acl_column_bits(int rule);
    int bits = 0;
    logic [1023:0] word;
    for (int field = 0; field < 6; field++) begin
      int classes[$];
      if (field < 4) begin
        int top = field < 2 ? 128 : 16;
        classes.push_back(0);
        for (int rank = 1; rank < 512; rank++) begin
          logic [1023:0] bound = rank_word(field, rank);
          if (bound[top+20]) break;
          classes.push_back(int'(bound[top+:9]));
        end
      end else begin
        for (int value = 0; value < (field == 4 ? 256 : 64); value++) classes.push_back(value);
      end
      foreach (classes[i]) begin
        void'(port.read_word(70 + field, classes[i], word));
        bits += word[rule];
      end
    end
    return bits;
  endfunction

  task expect_column_clear(int rule, string when);
    int bits = acl_column_bits(rule);
    if (bits != 0) env.fail($sformatf("rule %0d has its bit set in %0d classes in use %s", rule, bits, when));
  endtask

  // every lookup from now until the repair may read the bad word
  function void parity_window();
    foreach (env.outstanding[i]) env.outstanding[i].item.parity = 2;
    foreach (env.lookup_queue[i]) env.lookup_queue[i].parity = 2;
    env.req_item.parity = 2;
  endfunction

  task acl_parity_traffic(acl_rule_t rules[$]);
    while ((env.cmd_queue.size() > 0 || env.cmd_active || env.sent.size() > 0) && !env.abort) begin
      if (env.lookup_queue.size() < 8) begin
        lookup_item_t item = acl_probe(rules[env.range(0, rules.size() - 1)]);
        item.parity = 2;
        env.lookup(item);
      end
      env.wait_cycles(1);
    end
  endtask

  // flip a value bit of a rank as soon as the watched rank changes, while the guard rank, which the move of the
  // flipped rank would write in either shift order, still holds its old word
  task flip_when_moving(int field, int watch_rank, logic [1023:0] watch_before, int flip_rank, int guard_rank,
                        output int mem, output int addr, output logic [1023:0] flipped, output bit done);
    logic [1023:0] guard_before = rank_word(field, guard_rank);
    longint limit = env.cycle + 400000;
    done = 1'b0;
    rank_place(field, flip_rank, mem, addr);
    while (env.cycle < limit && !env.abort && (env.sent.size() > 0 || env.cmd_active)) begin
      if (rank_word(field, watch_rank) != watch_before) begin
        if (rank_word(field, guard_rank) != guard_before) begin
          env.fail($sformatf("cannot run: rank %0d had moved when rank %0d was seen to move", guard_rank, watch_rank));
          return;
        end
        parity_window();
        port.flip_bit(mem, addr, 0);
        void'(port.read_word(mem, addr, flipped));
        done = 1'b1;
        env.note($sformatf("bit 0 of rank %0d (memory %0d word %0d) flipped", flip_rank, mem, addr));
        return;
      end
      env.wait_cycles(1);
    end
    env.fail($sformatf("cannot run: rank %0d of field %0d never moved", watch_rank, field));
  endtask

  // the word is put back only if the block has not rewritten it
  task repair(int mem, int addr, logic [1023:0] flipped);
    logic [1023:0] word;
    void'(port.read_word(mem, addr, word));
    if (word == flipped) port.flip_bit(mem, addr, 0);
    else env.note($sformatf("memory %0d word %0d was rewritten by the block", mem, addr));
  endtask

  task test_acl_parity_shift();
    acl_rule_t rules[$];
    acl_rule_t r;
    int count = 60;
    int mem;
    int addr;
    logic [1023:0] flipped;
    bit done;
    pnj_command c;
    acl_start();
    env.write(RegIrqEnable, 32'h0);

    // ranks 1 to 120 of the destination port field
    for (int k = 0; k < count; k++) begin
      rules.push_back(acl_ports(100 + k, k + 1, 1000 + 20 * k, 1009 + 20 * k));
      load(acl_expect(acl_write(id(), rules[$]), StOk));
    end
    settle();
    acl_probes(rules, 200);
    settle();
    env.write(RegIrqStatus, 32'hF);

    // insert below every rank: the shift runs from the top down, and rank 60 is read after the check
    r = acl_ports(10, 200, 10, 19);
    rules.push_back(r);
    rank_place(3, count, mem, addr);
    pnj_model_config(819, 0, mem);
    env.send(acl_expect(acl_write(id(), r), StParity, mem));
    while (env.sent.size() == 0 && !env.abort) env.wait_cycles(1);
    flip_when_moving(3, 2 * count + 1, rank_word(3, 2 * count + 1), count, count + 2, mem, addr, flipped, done);
    acl_parity_traffic(rules);
    settle();
    if (done) repair(mem, addr, flipped);
    pnj_model_config(819, 0, -1);
    expect_irq_bits(32'hA, 32'h0, "after a parity error in a boundary shift");
    acl_probes(rules, 300);
    settle();
    env.send(acl_expect(acl_write(id(), r), StOk));
    acl_traffic(rules);
    env.send(acl_expect(acl_delete(id(), 10), StOk));
    acl_traffic(rules);

    // a bad word found by the check of a delete: nothing changes. The writes of the last command can land some
    // cycles after its completion, so the flip waits for the block to go idle.
    settle();
    rank_place(3, 2 * count, mem, addr);
    port.flip_bit(mem, addr, 0);
    void'(port.read_word(mem, addr, flipped));
    parity_window();
    pnj_model_config(819, 0, mem);
    env.send(acl_expect(acl_delete(id(), 100), StParity, mem));
    acl_parity_traffic(rules);
    settle();
    repair(mem, addr, flipped);
    pnj_model_config(819, 0, -1);
    expect_irq_bits(32'hA, 32'h0, "after a parity error in the check of a delete");
    acl_probes(rules, 300);
    settle();

    // a bad word met after the commit of a delete: OK, the rule is gone and no other answer changes. Rule 101
    // holds ranks 3 and 4, and rank 4 is the first to move whichever edge is released first.
    rank_place(3, 100, mem, addr);
    pnj_model_config(819, 0, mem);
    c = acl_expect(acl_delete(id(), 101), StOk);
    env.send(c);
    while (env.sent.size() == 0 && !env.abort) env.wait_cycles(1);
    flip_when_moving(3, 4, rank_word(3, 4), 100, 98, mem, addr, flipped, done);
    acl_parity_traffic(rules);
    settle();
    if (done) repair(mem, addr, flipped);
    expect_irq_bits(32'h8, 32'h2, "after a parity error past the commit of a delete");
    acl_probes(rules, 300);
    settle();
    pnj_model_config(819, 0, -1);

    // the field still takes new rules
    r = acl_ports(11, 201, 5, 6);
    rules.push_back(r);
    env.send(acl_expect(acl_write(id(), r), StOk));
    acl_traffic(rules);
    settle();
    acl_probes(rules, 300);
    settle();
  endtask

  // a second bad word met while a failed write moves its boundaries back

  // the words of a field's ranks in use, in rank order
  function void rank_words(int field, output logic [1023:0] words[$]);
    int top = field < 2 ? 128 : 16;
    words.delete();
    for (int rank = 1; rank < 512; rank++) begin
      logic [1023:0] word = rank_word(field, rank);
      if (word[top+20]) break;
      words.push_back(word);
    end
  endfunction

  task test_acl_parity_rollback();
    acl_rule_t rules[$];
    acl_rule_t r;
    int count = 60;
    int first_mem;
    int first_addr;
    int second_mem;
    int second_addr;
    logic [1023:0] first_flipped;
    logic [1023:0] second_flipped;
    logic [1023:0] loaded[$];
    logic [1023:0] kept[$];
    bit done;
    bit second = 1'b0;
    bit restored = 1'b0;
    int pairs = 0;
    longint limit;
    acl_start();
    env.write(RegIrqEnable, 32'h0);

    // ranks 1 to 120 of the destination port field
    for (int k = 0; k < count; k++) begin
      rules.push_back(acl_ports(100 + k, k + 1, 1000 + 20 * k, 1009 + 20 * k));
      load(acl_expect(acl_write(id(), rules[$]), StOk));
    end
    settle();
    acl_probes(rules, 200);
    settle();
    env.write(RegIrqStatus, 32'hF);
    loaded.push_back('0);
    for (int rank = 1; rank <= 2 * count; rank++) loaded.push_back(rank_word(3, rank));

    // an insert below every rank meets rank 60 bad on the way up, then rank 100 bad on the way back
    r = acl_ports(10, 200, 10, 19);
    rules.push_back(r);
    rank_place(3, count, first_mem, first_addr);
    rank_place(3, 100, second_mem, second_addr);
    pnj_model_config(819, 0, first_mem);
    env.send(acl_expect(acl_write(id(), r), StParity, first_mem));
    while (env.sent.size() == 0 && !env.abort) env.wait_cycles(1);
    flip_when_moving(3, 2 * count + 1, rank_word(3, 2 * count + 1), count, count + 2, first_mem, first_addr,
                     first_flipped, done);

    // rank 62 takes rank 61's word on the way up and its own back on the way down
    limit = env.cycle + 400000;
    while (done && !second && env.cycle < limit && !env.abort && (env.sent.size() > 0 || env.cmd_active)) begin
      logic [1023:0] word = rank_word(3, 62);
      if (!restored && word == loaded[61]) restored = 1'b1;
      else if (restored && word == loaded[62]) begin
        if (rank_word(3, 100) != loaded[99] || rank_word(3, 99) != loaded[98]) begin
          env.fail("cannot run: ranks 99 and 100 had moved back when rank 62 was seen to move back");
          break;
        end
        parity_window();
        port.flip_bit(second_mem, second_addr, 0);
        void'(port.read_word(second_mem, second_addr, second_flipped));
        second = 1'b1;
        env.scenarios.hit("acl_parity_in_undo");
        env.note($sformatf("bit 0 of rank 100 (memory %0d word %0d) flipped while the boundaries move back",
                           second_mem, second_addr));
      end
      env.wait_cycles(1);
    end
    if (done && !second) env.fail("cannot run: the boundaries were never seen to move back");
    acl_parity_traffic(rules);
    settle();
    expect_irq_bits(32'hA, 32'h0, "after a second parity error in an undo");

    // the field holds its own boundaries in order, one of them in two ranks, and nothing of rule 10
    if (done) repair(first_mem, first_addr, first_flipped);
    if (second) repair(second_mem, second_addr, second_flipped);
    rank_words(3, kept);
    for (int i = 1; i < kept.size(); i++) begin
      if (kept[i][15:0] < kept[i-1][15:0])
        env.fail($sformatf("port ranks %0d and %0d out of order after the undo", i, i + 1));
      if (kept[i] == kept[i-1]) pairs++;
    end
    if (kept.size() != 2 * count + 1 || pairs != 1)
      env.fail($sformatf("%0d port ranks in use and %0d repeated after the undo, %0d and 1 expected", kept.size(),
                         pairs, 2 * count + 1));
    for (int rank = 1; rank <= 2 * count; rank++) begin
      bit found = 1'b0;
      foreach (kept[i]) if (kept[i][15:0] == loaded[rank][15:0]) found = 1'b1;
      if (!found) env.fail($sformatf("boundary %0d of rank %0d is gone after the undo", loaded[rank][15:0], rank));
    end
    foreach (kept[i])
      if (kept[i][15:0] == 10 || kept[i][15:0] == 20) env.fail("a boundary of the failed write stayed in place");
    expect_column_clear(10, "after its failed write");
    pnj_model_config(819, 0, -1);
    acl_probes(rules, 300);
    settle();

    // the rule is written again across the repeated rank, and its neighbours come and go
    env.send(acl_expect(acl_write(id(), r), StOk));
    acl_traffic(rules);
    for (int k = 47; k <= 50; k++) begin
      env.send(acl_expect(acl_delete(id(), 100 + k), StOk));
      acl_traffic(rules);
    end
    settle();
    acl_probes(rules, 300);
    settle();
    for (int k = 47; k <= 50; k++) begin
      env.send(acl_expect(acl_write(id(), rules[k]), StOk));
      acl_traffic(rules);
    end
    r = acl_ports(5, 201, 1965, 1975);
    rules.push_back(r);
    env.send(acl_expect(acl_write(id(), r), StOk));
    acl_traffic(rules);
    settle();
    acl_probes(rules, 400);
    settle();
    check_counters();
  endtask

  // ipv4 rules against mapped ipv6 requests, and the reverse

  task test_acl_mapped();
    acl_rule_t rules[$];
    lookup_item_t item;
    acl_start();
    backpressure();

    rules.push_back(acl_prefixes(3, 1, 1'b1, '0, 96, '0, 0));
    rules.push_back(acl_prefixes(5, 2, 1'b1, 128'h2001_0DB8 << 96, 32, '0, 0));
    rules.push_back(acl_prefixes(20, 3, 1'b0, 128'h0A01_0000, 16, '0, 0));
    rules.push_back(acl_prefixes(21, 4, 1'b0, '0, 0, 128'hC000_0200, 24));
    rules[$].proto_any = 1'b0;
    rules[$].protocol = 6;
    rules.push_back(acl_prefixes(30, 5, 1'b1, mapped(0), 96, mapped(32'hC633_6400), 120));
    rules.push_back(acl_prefixes(31, 6, 1'b0, '0, 0, '0, 0));
    rules.push_back(acl_prefixes(32, 7, 1'b1, mapped(32'h0A01_0200), 120, '0, 0));
    rules.push_back(acl_prefixes(40, 8, 1'b1, '0, 0, '0, 0));
    foreach (rules[i]) env.send(acl_expect(acl_write(id(), rules[i]), StOk));
    acl_traffic(rules);
    settle();

    // each ipv4 probe also as a mapped and as a compatible ipv6 request
    for (int i = 0; i < 300; i++) begin
      item = acl_probe(rules[env.range(0, rules.size() - 1)]);
      env.lookup(item);
      if (!item.req.family) begin
        env.lookup(acl_item(1'b1, mapped(item.req.src[31:0]), mapped(item.req.dst[31:0]), item.req.protocol,
                            item.req.src_port, item.req.dst_port, item.req.dscp));
        env.lookup(acl_item(1'b1, {96'b0, item.req.src[31:0]}, {96'b0, item.req.dst[31:0]}, item.req.protocol,
                            item.req.src_port, item.req.dst_port, item.req.dscp));
      end else if (is_mapped(item.req.src) && is_mapped(item.req.dst)) begin
        env.lookup(acl_item(1'b0, item.req.src, item.req.dst, item.req.protocol, item.req.src_port, item.req.dst_port,
                            item.req.dscp));
      end
    end
    settle();

    // without the catch-all ipv4 rule, ipv4 requests fall through to the ipv6 /0
    env.send(acl_expect(acl_delete(id(), 31), StOk));
    env.send(acl_expect(acl_delete(id(), 20), StOk));
    acl_traffic(rules);
    settle();
    acl_probes(rules, 400);
    settle();
    check_counters();
  endtask

  // overlapping rules, lowest index answers

  task test_acl_overlap();
    int indices[$] = '{1023, 700, 512, 511, 300, 64, 63, 1, 0};
    acl_rule_t pair[$];
    acl_rule_t rules[$];
    acl_rule_t misses[$];
    acl_rule_t packet;
    acl_start();
    backpressure();

    // a packet every rule covers, by prefixes and ranges of every size
    packet = acl_prefixes(0, 0, 1'b0, 128'h0A09_0807, 32, 128'hC000_0237, 32);
    packet.proto_any = 1'b0;
    packet.protocol = 6;
    packet.dscp_any = 1'b0;
    packet.dscp = 10;
    packet.src_port_lo = 40000;
    packet.src_port_hi = 40000;
    packet.dst_port_lo = 443;
    packet.dst_port_hi = 443;
    shuffle(indices);
    foreach (indices[i]) begin
      acl_rule_t r = acl_any(indices[i], i + 1);
      r.family = 1'(env.range(0, 1));
      r.src_len = r.family ? env.range(96, 128) : env.range(0, 32);
      r.dst_len = r.family ? env.range(96, 128) : env.range(0, 32);
      r.src = prefix_mask(r.family ? mapped(32'h0A09_0807) : 128'h0A09_0807, r.src_len, r.family);
      r.dst = prefix_mask(r.family ? mapped(32'hC000_0237) : 128'hC000_0237, r.dst_len, r.family);
      r.src_port_lo = env.range(0, 40000);
      r.src_port_hi = env.range(40000, 65535);
      r.dst_port_lo = env.range(0, 443);
      r.dst_port_hi = env.range(443, 1000);
      r.proto_any = 1'(env.range(0, 1));
      r.protocol = 6;
      r.dscp_any = 1'(env.range(0, 1));
      r.dscp = 10;
      rules.push_back(r);

      // a lower index that just misses the packet on one field
      if (indices[i] > 0) begin
        acl_rule_t near = r;
        near.rule = indices[i] - 1 - env.range(0, indices[i] > 1 ? 1 : 0);
        near.action = 200 + i;
        near.dst_port_lo = 444;
        near.dst_port_hi = 444;
        misses.push_back(near);
      end
    end

    open_reset_window(50000);
    foreach (rules[i]) begin
      env.send(acl_expect(acl_write(id(), rules[i]), StOk));
      pair = '{packet, rules[i]};
      acl_traffic(pair);
    end
    close_reset_window();
    foreach (misses[i]) begin
      env.send(acl_write(id(), misses[i]));
      pair = '{packet, misses[i]};
      acl_traffic(pair);
    end

    // take the winners away one by one
    rules.sort() with (item.rule);
    foreach (rules[i]) begin
      env.send(acl_expect(acl_delete(id(), rules[i].rule), StOk));
      pair = '{packet, rules[i]};
      acl_traffic(pair);
      for (int k = 0; k < 20; k++) env.lookup(acl_probe(packet));
    end
    settle();
    check_counters();
  endtask

  // 1,024 random rules against the linear scan of the model

  task test_acl_random_scan();
    int order[$];
    acl_rule_t rules[$];
    logic [127:0] sources[$];
    logic [127:0] destinations[$];
    int lengths[$];
    int edges[$];
    int count = plusarg_int("count", 1024);
    longint started;
    acl_start();
    backpressure();

    // few shared prefixes and port edges keep the classes, and so the slots of every write, few
    for (int i = 0; i < 16; i++) begin
      sources.push_back(env.random128());
      destinations.push_back(env.random128());
      lengths.push_back(env.range(0, 128));
    end
    for (int i = 0; i < 32; i++) edges.push_back(env.range(0, 65535));
    edges.sort();

    for (int i = 0; i < 1024; i++) order.push_back(i);
    shuffle(order);
    open_reset_window(60000);
    started = env.cycle;
    for (int i = 0; i < count && !env.abort; i++) begin
      acl_rule_t r = acl_any(order[i], env.range(0, 255));
      int a = env.range(0, sources.size() - 1);
      int b = env.range(0, destinations.size() - 1);
      int lo;
      r.family = 1'(env.range(0, 3) != 0);
      if (r.family) begin
        r.src_len = lengths[a];
        r.dst_len = lengths[b];
        r.src = prefix_mask(sources[a], r.src_len, 1'b1);
        r.dst = prefix_mask(destinations[b], r.dst_len, 1'b1);
      end else begin
        r.src_len = lengths[a] / 4;
        r.dst_len = lengths[b] / 4;
        r.src = prefix_mask({96'b0, sources[a][31:0]}, r.src_len, 1'b0);
        r.dst = prefix_mask({96'b0, destinations[b][31:0]}, r.dst_len, 1'b0);
      end
      lo = env.range(0, edges.size() - 1);
      r.src_port_lo = env.range(0, 3) == 0 ? 0 : edges[lo];
      r.src_port_hi = env.range(0, 3) == 0 ? 65535 : edges[env.range(lo, edges.size() - 1)];
      lo = env.range(0, edges.size() - 1);
      r.dst_port_lo = edges[lo];
      r.dst_port_hi = edges[env.range(lo, edges.size() - 1)];
      r.proto_any = 1'(env.range(0, 2) != 0);
      r.protocol = env.range(0, 1) ? 6 : 17;
      r.dscp_any = 1'(env.range(0, 3) != 0);
      r.dscp = env.range(0, 63);
      rules.push_back(r);
      load(acl_write(id(), r));
      if (i % 8 == 0) acl_probes(rules, 4);
      // a reload of more rules would take longer than the rest of the case
      if (i == 16) close_reset_window(1'b0);
      if (i % 128 == 127) begin
        logic [31:0] slots;
        env.read(RegLastUpdateSlots, slots);
        env.note($sformatf("%0d rules sent, %0d slots in the last command", i + 1, slots));
      end
    end
    close_reset_window();
    settle();
    env.note($sformatf("%0d rules loaded in %0d cycles", count, env.cycle - started));
    acl_probes(rules, plusarg_int("lookups", 6000));
    settle();

    // deletes and rewrites under traffic
    for (int i = 0; i < plusarg_int("updates", 100) && !env.abort; i++) begin
      int k = env.range(0, rules.size() - 1);
      env.send(acl_delete(id(), rules[k].rule));
      if (env.range(0, 1)) begin
        rules[k].action = env.range(0, 255);
        rules[k].dst_port_lo = 0;
        env.send(acl_write(id(), rules[k]));
      end
      acl_traffic(rules);
    end
    settle();
    acl_probes(rules, 2000);
    settle();
    check_counters();
    if (env.status_count[StTableFull] != 0)
      env.fail($sformatf("%0d writes completed TABLE_FULL, the rule set was meant to fit", env.status_count[StTableFull]));
  endtask

  // acl commands at the target lookup rate

  task test_acl_rate();
    acl_rule_t rules[$];
    logic [31:0] stalls;
    longint stop;
    int cycles = plusarg_int("cycles", 60000);
    acl_start();
    for (int i = 0; i < 64; i++) rules.push_back(acl_random_rule(env.range(0, 127)));
    env.write(RegStallCycles, 0);
    env.stall_cycles = 0;
    env.rate = 0.776;
    env.burst = 3.0;
    env.tokens = 0;

    stop = env.cycle + cycles;
    open_reset_window(cycles);
    while (env.cycle < stop && !env.abort) begin
      if (env.cmd_queue.size() == 0 && !env.cmd_active) begin
        acl_rule_t r = rules[env.range(0, rules.size() - 1)];
        env.send(env.range(0, 2) == 0 ? acl_delete(id(), r.rule) : acl_write(id(), r));
      end
      if (env.lookup_queue.size() < 16) env.lookup(acl_probe(rules[env.range(0, rules.size() - 1)]));
      env.wait_cycles(1);
    end
    close_reset_window();
    settle();

    env.read(RegStallCycles, stalls);
    env.note($sformatf("%0d acl commands completed in %0d cycles at 77.6%% lookup load", env.cpl_checked, cycles));
    if (stalls != 0 || env.stall_cycles != 0)
      env.fail($sformatf("%0d request stall cycles under acl commands (testbench count %0d)", stalls, env.stall_cycles));
    if (env.status_count[StOk] == 0) env.fail("no acl command completed OK during the run");
  endtask

  // reset in the middle of a command, and a command in the first cycle after reset

  task test_acl_reset();
    acl_rule_t r;
    acl_rule_t rules[$];
    logic [31:0] data;
    bit slverr;
    int waits;
    acl_start();

    for (int round = 0; round < 3; round++) begin
      r = acl_ports(env.range(0, 1023), round + 1, 100, 200);
      rules.delete();
      rules.push_back(r);
      env.send(acl_write(id(), r));
      if (round == 0) begin
        while (!(env.cmd_active && env.cmd_beat >= 3) && !env.abort) env.wait_cycles(1);
        env.note("reset after three beats of an acl write");
      end else begin
        while (env.sent.size() == 0 && !env.abort) env.wait_cycles(1);
        env.wait_cycles(round == 1 ? 2 : env.range(10, 400));
        env.note("reset while an acl write runs");
      end
      acl_probes(rules, 20);
      env.wait_cycles(5);
      env.reset_dut(env.range(1, 20));

      // the write is forgotten, and a new one waits through the sweep
      rules.push_back(acl_ports(env.range(0, 1023), 50 + round, 150, 250));
      env.send(acl_expect(acl_write(id(), rules[$]), StOk));
      env.apb_transfer(1'b0, RegId, '0, data, slverr, waits);
      if (data !== 32'h504E_4A01 || slverr || waits != 0)
        env.fail($sformatf("ID in the first cycle after reset: 0x%08h, pslverr %0d, %0d wait states", data, slverr, waits));
      env.wait_sweep(SweepWords + 4096);
      acl_traffic(rules);
      if (env.first_beat_cycle != env.sweep_cycle)
        env.fail($sformatf("acl write held through the sweep accepted at cycle %0d, ports ready at %0d",
                           env.first_beat_cycle, env.sweep_cycle));
      settle();
      acl_probes(rules, 100);
      settle();
      check_counters();
    end
  endtask

  // most slots of an acl write and delete

  task test_acl_update_slots();
    acl_rule_t r;
    logic [31:0] write_slots;
    logic [31:0] delete_slots;
    logic [31:0] most;
    logic [31:0] lookups_before;
    logic [31:0] write_lookups;
    logic [31:0] delete_lookups;
    acl_rule_t rules[$];
    int count = plusarg_int("count", 254);
    longint started;
    longint write_cycles;
    longint delete_cycles;
    acl_start();

    // 508 boundaries in each address and port field
    started = env.cycle;
    for (int k = 0; k < count && !env.abort; k++) begin
      r = acl_prefixes(k, k & 255, 1'b1, (128'h2001_0DB8 << 96) | 128'(2 * k + 1), 128,
                       (128'h2001_0DB9 << 96) | 128'(2 * k + 1), 128);
      r.src_port_lo = 1001 + 2 * k;
      r.src_port_hi = 1001 + 2 * k;
      r.dst_port_lo = 1001 + 2 * k;
      r.dst_port_hi = 1001 + 2 * k;
      rules.push_back(r);
      load(acl_expect(acl_write(id(), r), StOk));
    end
    settle();
    env.note($sformatf("%0d rules loaded in %0d cycles", count, env.cycle - started));

    // two new boundaries below every rank of all four fields
    r = acl_prefixes(1023, 9, 1'b1, 128'h2001_0DB7 << 96, 128, 128'h2001_0DB7 << 96, 128);
    r.src_port_lo = 10;
    r.src_port_hi = 10;
    r.dst_port_lo = 10;
    r.dst_port_hi = 10;
    rules.push_back(r);
    env.write(RegMaxUpdateSlots, 0);
    env.read(RegLookups, lookups_before);
    started = env.cycle;
    env.send(acl_expect(acl_write(id(), r), StOk));
    acl_traffic(rules);
    write_cycles = env.cycle - started;
    env.read(RegLookups, write_lookups);
    write_lookups -= lookups_before;
    settle();
    env.read(RegLastUpdateSlots, write_slots);
    env.read(RegLookups, lookups_before);
    started = env.cycle;
    env.send(acl_expect(acl_delete(id(), 1023), StOk));
    acl_traffic(rules);
    delete_cycles = env.cycle - started;
    env.read(RegLookups, delete_lookups);
    delete_lookups -= lookups_before;
    settle();
    env.read(RegLastUpdateSlots, delete_slots);
    env.read(RegMaxUpdateSlots, most);

    env.note($sformatf("acl write %0d slots, delete %0d slots, MAX_UPDATE_SLOTS %0d, %0d boundaries per field",
                       write_slots, delete_slots, most, 2 * count + 2));
    env.note($sformatf("acl write %0d cycles, delete %0d cycles, from the first beat to the completion", write_cycles,
                       delete_cycles));
    env.note($sformatf("acl write %0d lookups accepted in those cycles, delete %0d", write_lookups, delete_lookups));
    // this write is not the first after reset, which also fills the protocol and dscp tables
    if (write_slots == 0 || write_slots > 17311)
      env.fail($sformatf("acl write took %0d slots, derived worst case 17,311", write_slots));
    if (delete_slots == 0 || delete_slots > 17294)
      env.fail($sformatf("acl delete took %0d slots, derived worst case 17,294", delete_slots));
    if (most != (write_slots > delete_slots ? write_slots : delete_slots))
      env.fail($sformatf("MAX_UPDATE_SLOTS %0d after a write of %0d and a delete of %0d slots", most, write_slots,
                         delete_slots));
    acl_probes(rules, 200);
    settle();
    check_counters();
  endtask

  task run_acl_test(string name);
    case (name)
      "acl_port_class_split": test_acl_port_class_split();
      "acl_in_use": test_acl_in_use();
      "acl_delete_rewrite": test_acl_delete_rewrite();
      "acl_table_full": test_acl_table_full();
      "acl_parity_shift": test_acl_parity_shift();
      "acl_parity_rollback": test_acl_parity_rollback();
      "acl_mapped": test_acl_mapped();
      "acl_overlap": test_acl_overlap();
      "acl_random_scan": test_acl_random_scan();
      "acl_rate": test_acl_rate();
      "acl_reset": test_acl_reset();
      "acl_update_slots": test_acl_update_slots();
      "acl_parity_late": test_acl_parity_late();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
