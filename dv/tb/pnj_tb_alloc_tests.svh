  // route deletes in full memories, and updates whose splits and releases use the large list

  // group is the array a route adds to, slot its place there, part 0 for a route of the first part
  typedef struct {
    route_t key;
    int result;
    bit big;
    int group;
    int slot;
    bit part;
  } held_route_t;

  held_route_t fill_plan[$];
  held_route_t fill_held[$];
  int fill_failures;
  int fill_retry_failures;

  localparam int LargeItem = 10 + MaxBlock;

  function held_route_t held(int vrf, bit family, int len, logic [127:0] prefix, bit big, int group, int slot,
                             bit part);
    held_route_t h;
    h.key = route(vrf, family, len, prefix);
    h.result = random_result();
    h.big = big;
    h.group = group;
    h.slot = slot;
    h.part = part;
    return h;
  endfunction

  // the held routes of the first part, big and medium ones each by slot and then group so that their
  // arrays take turns, and the rest
  function void split_held(output held_route_t big[$], output held_route_t shorter[$], output held_route_t rest[$]);
    held_route_t big_by_slot[longint];
    held_route_t short_by_slot[longint];
    big.delete();
    shorter.delete();
    rest.delete();
    foreach (fill_held[i]) begin
      longint key = (longint'(fill_held[i].slot) << 32) | longint'(fill_held[i].group);
      if (fill_held[i].part != 1'b0) rest.push_back(fill_held[i]);
      else if (fill_held[i].big) big_by_slot[key] = fill_held[i];
      else short_by_slot[key] = fill_held[i];
    end
    foreach (big_by_slot[key]) big.push_back(big_by_slot[key]);
    foreach (short_by_slot[key]) shorter.push_back(short_by_slot[key]);
  endfunction

  function logic [127:0] ipv4(int a, int b, int c, int d);
    return {96'b0, 8'(a), 8'(b), 8'(c), 8'(d)};
  endfunction

  // the root prefix of heap index h
  function void heap_route(int h, bit family, output int len, output logic [127:0] prefix);
    len = $clog2(h + 1) - 1;
    prefix = 128'(h - (1 << len)) << ((family ? 128 : 32) - len);
  endfunction

  function int alloc_of(int mem);
    return walker.alloc_index(mem);
  endfunction

  task wait_commands();
    while ((env.cmd_queue.size() > 0 || env.cmd_active || env.sent.size() > 0) && !env.abort) env.wait_cycles(1);
  endtask

  // sends one command and returns its status, with the lookups of the case running
  task issue(pnj_command c, output int status);
    env.send(c);
    wait_commands();
    status = int'(env.last_completion[35:32]);
  endtask

  function void pool_route(route_t r);
    logic [127:0] address = prefix_mask(r.prefix, r.len, r.family) | (env.random128() & ~prefix_mask('1, r.len, r.family));
    if (!r.family) address[127:32] = '0;
    env.add_pool(12'(r.vrf), r.family, address);
    env.add_pool(12'(r.vrf), r.family, prefix_mask(r.prefix, r.len, r.family));
  endfunction

  task fill_setup();
    start();
    pnj_model_config(819, 1, -1);
    env.rate = 0.2;
    env.rsp_ready_percent = 90;
    env.cpl_ready_percent = 80;
    walker.port.clear_refusals();
    fill_plan.delete();
    fill_held.delete();
    fill_failures = 0;
    fill_retry_failures = 0;
  endtask

  // the plan's adds in order until the first NO_MEMORY, which must name the memory the plan fills
  task fill_to_no_memory(int target, string name);
    int sent = 0;
    env.rate = 0.1;
    env.auto_lookups = 1 << 30;
    foreach (fill_plan[i]) begin
      if (env.no_memory_count > 0 || env.abort) break;
      load(route_add(id(), fill_plan[i].key.family, fill_plan[i].key.vrf, fill_plan[i].key.len, fill_plan[i].key.prefix,
                     fill_plan[i].result));
      pool_route(fill_plan[i].key);
      sent++;
    end
    env.auto_lookups = 0;
    settle();
    if (env.no_memory_count == 0) begin
      env.fail($sformatf("%s: no NO_MEMORY after all %0d adds of the plan", name, sent));
      env.abort = 1'b1;
      return;
    end
    if (env.no_memory_detail != target)
      env.fail($sformatf("%s: the first NO_MEMORY names memory %0d, the plan fills memory %0d", name,
                         env.no_memory_detail, target));
    memory_table($sformatf("%s_first_no_memory", name), sent, 1'b1);
    foreach (fill_plan[i]) begin
      route_t r = fill_plan[i].key;
      if (pnj_model_route_find(r.vrf, int'(r.family), r.len, longint'(r.prefix[127:64]), longint'(r.prefix[63:0])) >= 0)
        fill_held.push_back(fill_plan[i]);
    end
    env.note($sformatf("%s: %0d adds sent, %0d routes held, %0d completed NO_MEMORY", name, sent, fill_held.size(),
                       env.no_memory_count));
    walk_check($sformatf("%s at the first NO_MEMORY", name));
  endtask

  // deletes in the order given, one at a time under lookups. A delete that fails is added back, so
  // that the model keeps the route the block still holds, and tried again once the others are gone.
  task delete_in_order(held_route_t order[$], int first_count, int target, string name);
    held_route_t retry[$];
    int index = alloc_of(target);
    int status;
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    foreach (order[i]) begin
      route_t r = order[i].key;
      if (env.abort) break;
      issue(route_delete(id(), r.family, r.vrf, r.len, r.prefix), status);
      if (status == StOk) begin
        if (i < first_count) env.scenarios.hit({"full_delete_", memory_class(target)});
        if (index >= 0 && walker.port.alloc_value(index, 0) < walker.port.alloc_value(index, 5))
          env.scenarios.hit({"reserve_drawn_", memory_class(target)});
      end else begin
        fill_failures++;
        env.note($sformatf("%s: delete %0d of %0d completed %s, detail %0d: %s", name, i, order.size(),
                           status_name(status), int'(env.last_completion[47:40]), free_space(index)));
        retry.push_back(order[i]);
        issue(route_add(id(), r.family, r.vrf, r.len, r.prefix, order[i].result), status);
      end
      if (i % 4 == 0) look_around(r.vrf, r.family, r.len, r.prefix);
      if (i == first_count - 1) begin
        env.note($sformatf("%s: every other route deleted, %s", name, free_space(index)));
        env.auto_lookups = 0;
        walk_check($sformatf("%s with every other route deleted", name));
        env.auto_lookups = 1 << 30;
      end
    end
    foreach (retry[i]) begin
      route_t r = retry[i].key;
      issue(route_delete(id(), r.family, r.vrf, r.len, r.prefix), status);
      if (status != StOk) fill_retry_failures++;
    end
    env.auto_lookups = 0;
    settle();
    env.note($sformatf("%s: %0d deletes, %0d failed and %0d failed again when tried last", name, order.size(),
                       fill_failures, fill_retry_failures));
    if (fill_failures > 0)
      env.fail($sformatf("%s: %0d route deletes did not complete OK in the full memory", name, fill_failures));
  endtask

  // first part and rest joined into one list, so that every other entry of it is the first part
  function void every_other(held_route_t first[$], held_route_t rest[$], output held_route_t order[$],
                            output int first_count);
    order = {first, rest};
    first_count = first.size();
    env.note($sformatf("delete order: %0d routes of the first part, every other one of the list, then %0d", first.size(),
                       rest.size()));
  endfunction

  // big and medium routes of the first part taken in turn
  function void alternate(held_route_t big[$], held_route_t shorter[$], output held_route_t first[$]);
    int b = 0;
    int m = 0;
    first.delete();
    while (b < big.size() || m < shorter.size()) begin
      if (b < big.size()) first.push_back(big[b++]);
      if (m < shorter.size()) first.push_back(shorter[m++]);
    end
  endfunction

  // every allocatable memory empty: OCCUPANCY 0 and its free words at its depth
  task check_all_free(string when);
    int words[NumAlloc];
    walk_check(when);
    read_occupancy(words);
    for (int a = 0; a < NumAlloc; a++) begin
      int free = walker.port.alloc_value(a, 1);
      if (words[a] != 0) env.fail($sformatf("%s: OCCUPANCY[%0d] %0d with every route deleted", when, a, words[a]));
      if (free != alloc_depth(a) || walker.port.alloc_value(a, 9) != 0)
        env.fail($sformatf("%s: memory index %0d has %0d free words of its %0d: %s", when, a, free, alloc_depth(a),
                           free_space(a)));
    end
    env.expect_reg(RegLostWords, 32'h0, "LOST_WORDS");
    env.note($sformatf("%s: every memory back at its depth", when));
  endtask

  task fill_report(string name);
    env.note($sformatf("%s: %0d ordered answers, %0d with commands in flight", name, env.ordered_judged,
                       env.scenarios.count("ordered_in_flight")));
    check_counters();
  endtask

  // root pool: a root word for each vrf and family, holding two prefixes

  task test_fill_delete_root();
    held_route_t big[$];
    held_route_t first[$];
    held_route_t rest[$];
    held_route_t order[$];
    int first_count;
    fill_setup();
    for (int i = 0; i < 80; i++) begin
      int len;
      logic [127:0] prefix;
      heap_route(8 + i % 8, 1'(i % 2), len, prefix);
      fill_plan.push_back(held(100 + i / 2, 1'(i % 2), len, prefix, 1'b0, i, 0, 1'b0));
      heap_route(100 + i % 20, 1'(i % 2), len, prefix);
      fill_plan.push_back(held(100 + i / 2, 1'(i % 2), len, prefix, 1'b0, i, 1, 1'b1));
    end
    fill_to_no_memory(1, "root");
    split_held(big, first, rest);
    every_other(first, rest, order, first_count);
    delete_in_order(order, first_count, 1, "root");
    check_all_free("root pool emptied");
    fill_report("root");
  endtask

  // wide S1: wide depth-1 nodes of two /16 children, 64 and 58 to a root chunk in turn. The first part
  // deletes both routes of every other node. The first leaves the node wide when the memory is full, and
  // the second takes the node out of its chunk's wide array, which needs an array one word shorter.

  task test_fill_delete_wide();
    held_route_t big[$];
    held_route_t shorter[$];
    held_route_t first[$];
    held_route_t rest[$];
    held_route_t order[$];
    int first_count;
    fill_setup();
    for (int chunk = 0; chunk < 8; chunk++) begin
      int vrf = 2 + chunk / 4;
      bit is_big = chunk % 2 == 0;
      for (int k = 0; k < (is_big ? 64 : 58); k++) begin
        int p = 64 * (chunk % 4) + k;
        fill_plan.push_back(held(vrf, 1'b0, 16, ipv4(p, 8'h00, 0, 0), is_big, chunk, 2 * k, k % 2 == 1));
        fill_plan.push_back(held(vrf, 1'b0, 16, ipv4(p, 8'hC4, 0, 0), is_big, chunk, 2 * k + 1, k % 2 == 1));
      end
    end
    fill_to_no_memory(2, "wide");

    split_held(big, shorter, rest);
    alternate(big, shorter, first);
    every_other(first, rest, order, first_count);
    delete_in_order(order, first_count, 2, "wide");
    check_all_free("wide S1 emptied");
    fill_report("wide");
  endtask

  // compact S2: tails below wide depth-1 nodes, 64 and 58 to a node in turn

  task test_fill_delete_compact();
    held_route_t big[$];
    held_route_t shorter[$];
    held_route_t first[$];
    held_route_t rest[$];
    held_route_t order[$];
    int first_count;
    fill_setup();
    for (int p = 0; p < 48; p++)
      for (int q = 0; q < (p % 2 == 0 ? 64 : 58); q++)
        fill_plan.push_back(held(8, 1'b0, 16, ipv4(p, q << 2, 0, 0), p % 2 == 0, p, q, q % 2 == 0));
    fill_to_no_memory(13, "compact");

    // odd children of each node, big and medium nodes in turn
    split_held(big, shorter, rest);
    alternate(big, shorter, first);
    every_other(first, rest, order, first_count);
    delete_in_order(order, first_count, 13, "compact");
    check_all_free("compact S2 emptied");
    fill_report("compact");
  endtask

  // result RAM: root prefixes, every root chunk holding 64 results (63 in chunks 0 and 3) or 58 in turn

  task test_fill_delete_result();
    held_route_t big[$];
    held_route_t shorter[$];
    held_route_t first[$];
    held_route_t rest[$];
    held_route_t order[$];
    int first_count;
    int len;
    logic [127:0] prefix;
    fill_setup();
    for (int root = 0; root < 48; root++)
      for (int chunk = 0; chunk < 4; chunk++) begin
        bit is_big = (root + chunk) % 2 == 0;
        for (int j = 0; j < 64; j++) begin
          int h = 64 * chunk + 1 + j;
          if (h < 2 || h > 255 || (!is_big && j >= 59)) continue;
          heap_route(h, 1'(root % 2), len, prefix);
          fill_plan.push_back(held(400 + root / 2, 1'(root % 2), len, prefix, is_big, 4 * root + chunk, j, j % 2 == 0));
        end
      end
    fill_to_no_memory(22, "result");

    // every other prefix of each root chunk, big and medium chunks in turn
    split_held(big, shorter, rest);
    alternate(big, shorter, first);
    every_other(first, rest, order, first_count);
    delete_in_order(order, first_count, 22, "result");
    check_all_free("result RAM emptied");
    fill_report("result");
  endtask

  // member RAM: groups of 64 and of 6 members until the first NO_MEMORY, then every group emptied

  task test_fill_delete_member();
    int written[$];
    int order[$];
    int big[$];
    int lesser[$];
    int status;
    int first_count;
    pnj_ecmp_observer observer;
    fill_setup();
    observer = ecmp_observer();
    ecmp_covering_routes();
    env.auto_lookups = 1 << 30;
    for (int g = 0; g < 80 && env.no_memory_count == 0 && !env.abort; g++) begin
      ecmp_group_routes(g);
      ecmp_pool(g, 4);
      issue(fresh_write(g, g % 2 == 0 ? 64 : 6), status);
      if (status == StOk) written.push_back(g);
    end
    env.auto_lookups = 0;
    settle();
    if (env.no_memory_count == 0 || env.no_memory_detail != 24) begin
      env.fail($sformatf("member: the first NO_MEMORY names memory %0d after %0d group writes", env.no_memory_detail,
                         written.size()));
      return;
    end
    memory_table("member_first_no_memory", written.size() + 1, 1'b1);
    walk_check("member at the first NO_MEMORY");

    foreach (written[i]) if (written[i] % 2 == 0) big.push_back(written[i]);
    else lesser.push_back(written[i]);
    while (big.size() > 0 || lesser.size() > 0) begin
      if (big.size() > 0) order.push_back(big.pop_front());
      if (lesser.size() > 0) order.push_back(lesser.pop_front());
    end
    first_count = (order.size() + 1) / 2;
    for (int i = 0; i < order.size(); i += 2) big.push_back(order[i]);
    for (int i = 1; i < order.size(); i += 2) big.push_back(order[i]);
    env.note($sformatf("member: %0d groups emptied, every other one of the list first", big.size()));
    env.auto_lookups = 1 << 30;
    foreach (big[i]) begin
      pnj_command c = fresh_write(big[i], 0);
      issue(c, status);
      if (status != StOk) begin
        fill_failures++;
        env.fail($sformatf("%s completed %s in the full member RAM", c.name, status_name(status)));
      end else if (i < first_count) begin
        env.scenarios.hit("full_empty_ecmp");
      end
      ecmp_look(big[i], 4);
    end
    env.auto_lookups = 0;
    settle();

    // the group routes and the covering routes go as well
    for (int g = 0; g < 80; g++) begin
      if (pnj_model_route_find(EcmpVrf, 0, 16, 0, longint'(ecmp_prefix(1'b0, g))) < 0) continue;
      issue(route_delete(id(), 1'b0, EcmpVrf, 16, ecmp_prefix(1'b0, g)), status);
      issue(route_delete(id(), 1'b1, EcmpVrf, 48, ecmp_prefix(1'b1, g)), status);
    end
    issue(route_delete(id(), 1'b0, EcmpVrf, 6, 128'h0800_0000), status);
    issue(route_delete(id(), 1'b1, EcmpVrf, 32, 128'h2001_0DB8 << 96), status);
    settle();
    check_all_free("member RAM emptied");
    fill_report("member");
  endtask

  // churn of random route adds and deletes, with commands back to back. Each command's completion is
  // taken from the history in order, so a delete is only drawn from routes whose add has completed OK.

  localparam int ChurnVrf = 3;

  typedef struct {
    route_t key;
    int result;
    int root;
    logic [127:0] address;
  } churn_route_t;

  typedef struct {
    churn_route_t route;
    bit add;
  } churn_step_t;

  logic [7:0] churn_roots[$];
  churn_route_t churn_held[$];
  bit churn_taken[string];
  churn_step_t churn_pending[$];
  churn_route_t churn_retry[$];
  int churn_base;
  int churn_done;
  int churn_sent;
  int churn_no_memory;
  int churn_first_memory;
  int churn_first_commands;
  int churn_adds_ok;
  int churn_deletes_ok;
  int churn_delete_failures;
  bit churn_look_deletes;
  int churn_index = 12;

  function void churn_pool(churn_route_t r);
    env.add_pool(12'(r.key.vrf), r.key.family, r.key.prefix);
    env.add_pool(12'(r.key.vrf), r.key.family, r.address);
  endfunction

  // the newest entries first, so that a /14 at the start of its /8 leaves the /8's own entry
  function void churn_unpool(churn_route_t r);
    bit base_found = 1'b0;
    bit address_found = 1'b0;
    for (int i = env.pool.size() - 1; i >= 0 && !(base_found && address_found); i--) begin
      if (env.pool[i].family != r.key.family) continue;
      if (!address_found && env.pool[i].addr == r.address) begin
        address_found = 1'b1;
        env.pool.delete(i);
      end else if (!base_found && env.pool[i].addr == r.key.prefix) begin
        base_found = 1'b1;
        env.pool.delete(i);
      end
    end
  endfunction

  // an ipv6 /127 at a random address or an ipv4 /14 below one of the /8s, in equal parts, or for wide
  // an ipv4 /14 anywhere in one of four vrfs, never one held
  function churn_route_t churn_draw(bit wide = 1'b0);
    churn_route_t r;
    do begin
      if (wide) begin
        r.root = -1;
        r.key = route(ChurnVrf + env.range(0, 3), 1'b0, 14, random_prefix(1'b0, 14));
      end else if (env.range(0, 1) == 0) begin
        r.root = -1;
        r.key = route(ChurnVrf, 1'b1, 127, random_prefix(1'b1, 127));
      end else begin
        r.root = env.range(0, churn_roots.size() - 1);
        r.key = route(ChurnVrf, 1'b0, 14, {96'b0, churn_roots[r.root], 6'(env.next32()), 18'b0});
      end
    end while (churn_taken.exists(route_name(r.key)));
    r.result = random_result();
    r.address = r.key.prefix | (env.random128() & ~prefix_mask('1, r.key.len, r.key.family));
    if (!r.key.family) r.address[127:32] = '0;
    return r;
  endfunction

  function void churn_send_add(churn_route_t r);
    churn_step_t s;
    s.route = r;
    s.add = 1'b1;
    churn_taken[route_name(r.key)] = 1'b1;
    churn_pending.push_back(s);
    env.send(route_add(id(), r.key.family, r.key.vrf, r.key.len, r.key.prefix, r.result));
    churn_sent++;
  endfunction

  function void churn_send_delete(int k);
    churn_step_t s;
    s.route = churn_held[k];
    s.add = 1'b0;
    churn_held.delete(k);
    churn_unpool(s.route);
    churn_pending.push_back(s);
    env.send(route_delete(id(), s.route.key.family, s.route.key.vrf, s.route.key.len, s.route.key.prefix));
    churn_sent++;
  endfunction

  // completions of the churn, in command order
  function void churn_collect();
    while (churn_pending.size() > 0 && churn_done < env.cpl_checked - churn_base) begin
      history_t h = env.history[churn_base + churn_done - env.history_base];
      churn_step_t s = churn_pending.pop_front();
      route_t r = s.route.key;
      churn_done++;
      if (s.add && h.status == StOk) begin
        churn_adds_ok++;
        churn_held.push_back(s.route);
        churn_pool(s.route);
        env.scenarios.hit(r.family ? "churn_add_ipv6" : "churn_add_ipv4");
      end else if (s.add) begin
        churn_taken.delete(route_name(r));
        if (h.status == StNoMemory && churn_no_memory++ == 0) begin
          churn_first_memory = h.detail;
          churn_first_commands = churn_done;
        end
      end else if (h.status == StOk) begin
        churn_deletes_ok++;
        churn_taken.delete(route_name(r));
        env.scenarios.hit("churn_delete");
        if (churn_look_deletes) look_around(r.vrf, r.family, r.len, r.prefix);
      end else begin
        // the model took the delete, so the route goes back in to match the block
        churn_delete_failures++;
        env.note($sformatf("delete of %s completed %s, detail %0d: %s", route_name(r), status_name(h.status),
                           h.detail, free_space(churn_index)));
        churn_retry.push_back(s.route);
      end
    end
  endfunction

  task churn_setup(int roots);
    start();
    pnj_model_config(819, 1, -1);
    walker.port.clear_refusals();
    churn_roots.delete();
    churn_held.delete();
    churn_taken.delete();
    churn_pending.delete();
    churn_retry.delete();
    churn_sent = 0;
    churn_done = 0;
    churn_no_memory = 0;
    churn_first_memory = -1;
    churn_first_commands = 0;
    churn_adds_ok = 0;
    churn_deletes_ok = 0;
    churn_delete_failures = 0;
    churn_look_deletes = 1'b0;
    while (churn_roots.size() < roots) begin
      logic [7:0] root = 8'(env.next32());
      bit fresh = 1'b1;
      foreach (churn_roots[i]) if (churn_roots[i] == root) fresh = 1'b0;
      if (fresh) churn_roots.push_back(root);
    end
    foreach (churn_roots[i]) begin
      pnj_command c = route_add(id(), 1'b0, ChurnVrf, 8, {96'b0, churn_roots[i], 24'b0}, random_result());
      c.expect_completion(StOk);
      load(c);
      pool_route(route(ChurnVrf, 1'b0, 8, {96'b0, churn_roots[i], 24'b0}));
    end
    settle();
    churn_base = env.cpl_checked;
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
  endtask

  // keeps one command queued behind the one on the port, retries first
  task churn_next(output bit ready);
    env.wait_cycles(1);
    churn_collect();
    ready = env.cmd_queue.size() == 0 && !env.abort;
    if (ready && churn_retry.size() > 0) begin
      churn_send_add(churn_retry.pop_front());
      ready = 1'b0;
    end
  endtask

  task churn_drain();
    while ((churn_pending.size() > 0 || churn_retry.size() > 0) && !env.abort) begin
      env.wait_cycles(1);
      churn_collect();
      if (churn_retry.size() > 0 && env.cmd_queue.size() == 0) churn_send_add(churn_retry.pop_front());
    end
    env.auto_lookups = 0;
    settle();
  endtask

  function int occupancy_percent(int words, int index);
    return int'(1000.0 * real'(words) / real'(alloc_depth(index)));
  endfunction

  task churn_deletes_judged(string name);
    env.note($sformatf("%s: %0d commands, %0d adds OK, %0d NO_MEMORY, %0d deletes OK, %0d deletes failed, %0d routes held",
                       name, churn_sent, churn_adds_ok, churn_no_memory, churn_deletes_ok, churn_delete_failures,
                       churn_held.size()));
    if (churn_delete_failures > 0)
      env.fail($sformatf("%s: %0d route deletes did not complete OK", name, churn_delete_failures));
  endtask

  // runs of adds alone to 70% of one memory, then adds and deletes to the first NO_MEMORY, which must
  // name that memory and find it at 85% of its depth or more
  task churn_runs(string name, string memory_name, int memory, int roots, bit wide);
    int runs = plusarg_int("runs", 4);
    churn_index = walker.alloc_index(memory);
    for (int run = 0; run < runs && !env.abort; run++) begin
      string label = $sformatf("run %0d", run);
      bit churning = 1'b0;
      bit ready;
      int index;
      logic [31:0] value;
      churn_setup(roots);

      while (churn_no_memory == 0 && !env.abort) begin
        churn_next(ready);
        if (!ready || churn_no_memory > 0) continue;
        if (!churning) begin
          env.read(RegOccupancy + 12'(4 * churn_index), value);
          if (10 * int'(value) >= 7 * alloc_depth(churn_index)) begin
            churning = 1'b1;
            env.note($sformatf("%s: %s at %0d words after %0d commands, deletes start", label, memory_name, value,
                               churn_sent));
          end
        end
        if (churning && churn_held.size() > 0 && env.range(0, 99) < 32)
          churn_send_delete(env.range(0, churn_held.size() - 1));
        else churn_send_add(churn_draw(wide));
      end
      if (env.abort) break;

      // occupancy as the first NO_MEMORY completes, before the commands behind it change it
      index = walker.alloc_index(churn_first_memory);
      if (index < 0) begin
        env.fail($sformatf("%s: NO_MEMORY names memory %0d, which is not allocatable", label, churn_first_memory));
        break;
      end
      env.read(RegOccupancy + 12'(4 * index), value);
      figure($sformatf("%s_%0d", name, run), $sformatf("memory %0d at %0d of %0d words (%0.1f%%) after %0d commands",
                                                       churn_first_memory, value, alloc_depth(index),
                                                       0.1 * real'(occupancy_percent(int'(value), index)),
                                                       churn_first_commands), "85");
      env.note($sformatf("%s: first refusal of %0d words, with %s", label, walker.port.refusal_value(-3),
                         free_space(-1)));
      if (20 * int'(value) < 17 * alloc_depth(index))
        env.fail($sformatf("%s: first NO_MEMORY at %0.1f%% occupancy of memory %0d", label,
                           0.1 * real'(occupancy_percent(int'(value), index)), churn_first_memory));
      if (churn_first_memory != memory)
        env.fail($sformatf("%s: first NO_MEMORY names memory %0d, the churn fills memory %0d", label,
                           churn_first_memory, memory));
      churn_drain();
      churn_deletes_judged(label);
      walk_check($sformatf("after %s", label));
    end
    check_counters();
  endtask

  task test_alloc_churn();
    churn_runs("alloc_churn", "compact S2", 13, 24, 1'b0);
  endtask

  // ipv4 /14s at random /8s of vrfs 3 to 6. A /8 with one /14 is a tail in compact S1, and one with two
  // or more a wide node in S1 over a compact S2 array of tails, so the wide arrays of the 16 root chunks
  // grow and shrink as /8s pass between one /14 and two.
  task test_alloc_churn_wide();
    churn_runs("alloc_churn_wide", "wide S1", 2, 0, 1'b1);
  endtask

  // the /8s with the most /14s held, largest first
  function void churn_largest(output int first, output int second);
    int counts[$];
    first = -1;
    second = -1;
    foreach (churn_roots[i]) counts.push_back(0);
    foreach (churn_held[i]) if (churn_held[i].root >= 0) counts[churn_held[i].root]++;
    foreach (counts[i]) begin
      if (first < 0 || counts[i] > counts[first]) begin
        second = first;
        first = i;
      end else if (second < 0 || counts[i] > counts[second]) begin
        second = i;
      end
    end
  endfunction

  task test_delete_full();
    int deletes = plusarg_int("deletes", 150);
    int sent = 0;
    bit ready;
    bit delete_next = 1'b1;
    int index;
    logic [31:0] value;
    churn_setup(10);

    // adds alone to the sixth NO_MEMORY
    while (churn_no_memory < 6 && !env.abort) begin
      churn_next(ready);
      if (ready && churn_no_memory < 6) churn_send_add(churn_draw());
    end
    index = walker.alloc_index(churn_first_memory);
    if (index >= 0) begin
      env.read(RegOccupancy + 12'(4 * index), value);
      figure("delete_full_sixth_no_memory", $sformatf("memory %0d at %0d of %0d words (%0.1f%%) after %0d commands",
                                                      churn_first_memory, value, alloc_depth(index),
                                                      0.1 * real'(occupancy_percent(int'(value), index)), churn_done),
             "none");
    end

    // a /14 of the largest and of the second largest /8 in turn, each delete followed by an add
    churn_look_deletes = 1'b1;
    while (sent < deletes && !env.abort) begin
      churn_next(ready);
      if (!ready) continue;
      if (delete_next) begin
        int first;
        int second;
        int root;
        int choices[$];
        churn_largest(first, second);
        root = sent % 2 == 0 ? first : second;
        foreach (churn_held[i]) if (churn_held[i].root == root) choices.push_back(i);
        if (choices.size() == 0) begin
          env.fail($sformatf("no /14 held below the /8 of rank %0d", sent % 2));
          break;
        end
        churn_send_delete(choices[env.range(0, choices.size() - 1)]);
        sent++;
      end else begin
        churn_send_add(churn_draw());
      end
      delete_next = !delete_next;
    end
    if (!delete_next && !env.abort) begin
      while (env.cmd_queue.size() > 0 && !env.abort) env.wait_cycles(1);
      churn_send_add(churn_draw());
    end
    churn_drain();
    figure("delete_full_deletes_ok", $sformatf("%0d of %0d", churn_deletes_ok, deletes), $sformatf("%0d", deletes));
    churn_deletes_judged("delete_full");
    walk_check("after the deletes in the full memory");
    check_counters();
  endtask

  `include "pnj_tb_large_tests.svh"
  `include "pnj_tb_delete_tests.svh"
  `include "pnj_tb_form_tests.svh"
  `include "pnj_tb_vacancy_tests.svh"
  `include "pnj_tb_refill_tests.svh"

  task run_alloc_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "fill_delete_root": test_fill_delete_root();
      "fill_delete_wide": test_fill_delete_wide();
      "fill_delete_compact": test_fill_delete_compact();
      "fill_delete_result": test_fill_delete_result();
      "fill_delete_member": test_fill_delete_member();
      "slots_large_list": test_slots_large_list();
      "alloc_churn", "alloc_churn_16": test_alloc_churn();
      "alloc_churn_wide", "alloc_churn_wide_16": test_alloc_churn_wide();
      "delete_full": test_delete_full();
      "slots_release_count": test_slots_release_count();
      "delete_in_place_words": test_delete_in_place_words();
      "delete_move_back": test_delete_move_back();
      "delete_trim_end": test_delete_trim_end();
      "delete_depth11_recirc": test_delete_depth11_recirc();
      "delete_tail_collapse_recirc": test_delete_tail_collapse_recirc();
      "delete_refused_s10_recirc": test_delete_refused_s10_recirc();
      "delete_compact_form_depth1_11": test_delete_compact_form_depth1_11();
      "delete_compact_form_depth5": test_delete_compact_form_depth5();
      "delete_compact_form_depth10": test_delete_compact_form_depth10();
      "delete_depth11_compact_recirc": test_delete_depth11_compact_recirc();
      "vacancy_add_back": test_vacancy_add_back();
      "vacancy_trim": test_vacancy_trim();
      "vacancy_conflict": test_vacancy_conflict();
      "vacancy_cleanup": test_vacancy_cleanup();
      "lost_words_close": test_lost_words_close();
      "alloc_refill_release": test_alloc_refill_release();
      "root_chunk_switch": test_root_chunk_switch();
      default: known = 1'b0;
    endcase
  endtask
