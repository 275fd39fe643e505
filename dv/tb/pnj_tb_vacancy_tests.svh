  // vacant positions of depth-10 nodes of vrf 9. Each node is a /62 over wide depth-11 children of a /70, a /71
  // and a /72, or over depth-11 tails of a /70. A child emptied by deletes run in place in a full S1 leaves its
  // position vacant, and the adds, deletes, trims and cleanups that reach it follow.

  typedef struct {
    logic [127:0] node;
    int positions[$];
    bit wide[$];
    int first[$];
    route_t routes[$];
  } vacancy_node_t;

  vacancy_node_t vacancy_nodes[$];

  function void vacancy_shuffle(inout int items[$]);
    for (int i = items.size() - 1; i > 0; i--) begin
      int j = env.range(0, i);
      int swap = items[i];
      items[i] = items[j];
      items[j] = swap;
    end
  endfunction

  // a new /62 of count children at random positions, wide_count of them wide
  function void vacancy_add_node(int count, int wide_count);
    vacancy_node_t n;
    int order[$];
    int kinds[$];
    bit fresh;
    do begin
      n.node = random_prefix(1'b1, 62);
      fresh = 1'b1;
      foreach (vacancy_nodes[i]) if (vacancy_nodes[i].node == n.node) fresh = 1'b0;
    end while (!fresh);
    for (int p = 0; p < 64; p++) order.push_back(p);
    vacancy_shuffle(order);
    while (order.size() > count) void'(order.pop_back());
    order.sort();
    for (int k = 0; k < count; k++) kinds.push_back(k < wide_count ? 1 : 0);
    vacancy_shuffle(kinds);
    foreach (order[k]) begin
      logic [127:0] child = n.node | (128'(order[k]) << 60);
      n.positions.push_back(order[k]);
      n.wide.push_back(kinds[k] != 0);
      n.first.push_back(n.routes.size());
      for (int len = 70; len <= (kinds[k] != 0 ? 72 : 70); len++)
        n.routes.push_back(route(DeepVrf, 1'b1, len, child | (env.random128() & ~prefix_mask('1, 68, 1'b1))));
    end
    vacancy_nodes.push_back(n);
  endfunction

  function logic [127:0] vacancy_child(int i, int k);
    return vacancy_nodes[i].node | (128'(vacancy_nodes[i].positions[k]) << 60);
  endfunction

  function int vacancy_end(int i, int k);
    return vacancy_nodes[i].first[k] + (vacancy_nodes[i].wide[k] ? 3 : 1);
  endfunction

  function string vacancy_name(int i, int k);
    return $sformatf("position %0d of the /62 %h", vacancy_nodes[i].positions[k], vacancy_nodes[i].node);
  endfunction

  // the child of node i of the given kind and rank among them, counted from 0
  function int vacancy_pick(int i, bit wide, int rank);
    for (int k = 0; k < vacancy_nodes[i].positions.size(); k++)
      if (vacancy_nodes[i].wide[k] == wide && rank-- == 0) return k;
    return -1;
  endfunction

  task vacancy_setup();
    churn_setup(0);
    fill_plan.delete();
    fill_held.delete();
    fill_failures = 0;
    fill_retry_failures = 0;
    vacancy_nodes.delete();
  endtask

  task vacancy_load();
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    foreach (vacancy_nodes[i])
      for (int r = 0; r < vacancy_nodes[i].routes.size(); r++)
        place_add(DeepVrf, 1'b1, vacancy_nodes[i].routes[r].len, vacancy_nodes[i].routes[r].prefix);
    quiet();
    place_walk("with the depth-10 nodes");
  endtask

  // every node a wide depth-10 word over its children in the S1 arrays of their kinds, and nothing in place
  function bit vacancy_shape();
    int wide = 0;
    int tails = 0;
    foreach (vacancy_nodes[i])
      for (int k = 0; k < vacancy_nodes[i].wide.size(); k++)
        if (vacancy_nodes[i].wide[k]) wide++;
        else tails++;
    if (deep_count(10, 1'b1) == vacancy_nodes.size() && deep_count(11, 1'b1) == wide && deep_count(11, 1'b0) == tails &&
        walker.walk_in_place == 0)
      return 1'b1;
    env.fail($sformatf("cannot run: vrf %0d holds %0d wide depth-10, %0d wide and %0d compact depth-11 words, %0d in place; %0d, %0d, %0d and 0 expected",
                       DeepVrf, deep_count(10, 1'b1), deep_count(11, 1'b1), deep_count(11, 1'b0),
                       walker.walk_in_place, vacancy_nodes.size(), wide, tails));
    return 1'b0;
  endfunction

  // compact S1 filled until it cannot serve one word, after any fill before it
  task vacancy_compact_fill(string name, output bit full);
    env.no_memory_count = 0;
    env.no_memory_detail = -1;
    fill_plan.delete();
    fill_held.delete();
    form_fill(11, name, full);
  endtask

  // state of a position in the last walk: -1 not vacant, 0 vacant in the wide array, 1 in the compact array
  function int vacancy_state(int i, int k);
    int v = walker.vacancy_at(DeepVrf, 1'b1, 10, vacancy_child(i, k));
    if (v < 0) return -1;
    return walker.walk_vacancies[v].compact ? 1 : 0;
  endfunction

  function string vacancy_state_name(int state);
    if (state < 0) return "not vacant";
    return state == 1 ? "vacant in the compact array" : "vacant in the wide array";
  endfunction

  function bit vacancy_expect(int i, int k, int state, string when);
    int seen = vacancy_state(i, k);
    if (seen == state) return 1'b1;
    env.fail($sformatf("%s: %s is %s, %s expected", when, vacancy_name(i, k), vacancy_state_name(seen),
                       vacancy_state_name(state)));
    return 1'b0;
  endfunction

  // vacant positions of node i in the last walk, of one kind or (kind -1) of both
  function int vacancy_count(int i, int kind);
    int count = 0;
    foreach (walker.walk_vacancies[v])
      if (walker.walk_vacancies[v].vrf == DeepVrf && walker.walk_vacancies[v].family &&
          walker.walk_vacancies[v].depth == 10 && prefix_mask(walker.walk_vacancies[v].path, 62, 1'b1) == vacancy_nodes[i].node &&
          (kind < 0 || int'(walker.walk_vacancies[v].compact) == kind))
        count++;
    return count;
  endfunction

  // words of the wide (compact 0) or compact array of node i in the last walk, vacant words included
  function int vacancy_array(int i, bit compact);
    int mem = compact ? walker.compact_mem(1) : walker.wide_mem(1);
    int words = vacancy_count(i, int'(compact));
    foreach (walker.walk_seen[s])
      if (walker.walk_seen[s].vrf == DeepVrf && walker.walk_seen[s].family && walker.walk_seen[s].depth == 11 &&
          walker.walk_seen[s].mem == mem && prefix_mask(walker.walk_seen[s].path, 62, 1'b1) == vacancy_nodes[i].node)
        words++;
    return words;
  endfunction

  // the depth-10 word of node i in the last walk
  function bit vacancy_node_word(int i, output logic [1023:0] word);
    int s = form_seen(DeepVrf, 1'b1, 10, vacancy_nodes[i].node);
    word = '0;
    if (s < 0) return 1'b0;
    return port.read_word(walker.walk_seen[s].mem, walker.walk_seen[s].addr, word);
  endfunction

  // a block of the given words can be served in the memory of occupancy index
  function bit vacancy_room(int index, int words);
    if (walker.port.alloc_value(index, 0) >= words || walker.port.alloc_value(index, 7) > 0) return 1'b1;
    for (int k = words - 1; k < MaxBlock; k++) if (walker.port.alloc_value(index, 10 + k) > 0) return 1'b1;
    return 1'b0;
  endfunction

  // every route of child k of node i deleted, each to complete OK
  task vacancy_empty(int i, int k, output bit ok);
    logic [127:0] child = vacancy_child(i, k);
    int status;
    ok = 1'b1;
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    for (int r = vacancy_nodes[i].first[k]; r < vacancy_end(i, k); r++) begin
      route_t gone = vacancy_nodes[i].routes[r];
      place_step(route_delete(id(), 1'b1, DeepVrf, gone.len, gone.prefix), StOk, "", status);
      if (status != StOk) ok = 1'b0;
      look_around(DeepVrf, 1'b1, gone.len, gone.prefix);
    end
    if (pnj_model_routes_under(DeepVrf, 1, 68, longint'(child[127:64]), longint'(child[63:0])) != 0) ok = 1'b0;
    if (ok) env.scenarios.hit("depth11_emptied");
  endtask

  // the routes of child k added back in order. An add that must succeed fails the case unless it completes OK,
  // and any other add may complete NO_MEMORY, which ends the refill.
  task vacancy_refill(int i, int k, bit must, output int added);
    int status;
    added = 0;
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    for (int r = vacancy_nodes[i].first[k]; r < vacancy_end(i, k); r++) begin
      route_t back = vacancy_nodes[i].routes[r];
      issue(route_add(id(), 1'b1, DeepVrf, back.len, back.prefix, random_result()), status);
      quiet();
      look_around(DeepVrf, 1'b1, back.len, back.prefix);
      if (status == StOk) begin
        place_pool(DeepVrf, 1'b1, back.len, back.prefix);
        added++;
      end else begin
        if (must || status != StNoMemory)
          env.fail($sformatf("add of %s at %s completed %s, detail %0d", route_name(back), vacancy_name(i, k),
                             status_name(status), int'(env.last_completion[47:40])));
        break;
      end
    end
  endtask

  // an add back at a vacant position, then the walk: the position keeps its state when the first add is
  // refused, and is otherwise an ordinary child, which is a wide word of wide S1 or a tail of compact S1 once
  // every route of the child is back
  task vacancy_add_back(int i, int k, bit must, string scenario, output int added);
    int earlier = vacancy_state(i, k);
    int routes = vacancy_end(i, k) - vacancy_nodes[i].first[k];
    string when = $sformatf("after the adds at %s", vacancy_name(i, k));
    bit ok;
    vacancy_refill(i, k, must, added);
    place_walk(when);
    env.note($sformatf("%s: %0d of %0d adds completed OK", when, added, routes));
    if (added == 0) ok = vacancy_expect(i, k, earlier, when);
    else ok = vacancy_expect(i, k, -1, when);
    if (ok && added == routes) begin
      int s = vacancy_word(i, k);
      bit wide = vacancy_nodes[i].wide[k];
      int format = wide ? pnj_walker::FmtWide : pnj_walker::FmtTail;
      int mem = wide ? walker.wide_mem(1) : walker.compact_mem(1);
      if (s >= 0 && walker.walk_seen[s].format == format && walker.walk_seen[s].mem == mem && !walker.walk_seen[s].compact_form)
        env.scenarios.hit(wide ? "add_vacant_wide_node" : "add_vacant_tail");
      else
        env.fail($sformatf("%s: the child is %s, a %s word of memory %0d expected", when,
                           s < 0 ? "not reached" : $sformatf("a %s in memory %0d", form_word_name(walker.walk_seen[s].format,
                                                                                                 walker.walk_seen[s].compact_form),
                                                             walker.walk_seen[s].mem),
                           form_format_name(format), mem));
    end
    if (ok) env.scenarios.hit(scenario);
  endtask

  function int vacancy_word(int i, int k);
    return form_seen(DeepVrf, 1'b1, 11, vacancy_child(i, k));
  endfunction

  // one lookup every 80 cycles on an idle block below the given /68s, each judged at the given latency
  task vacancy_latency(string name, string where, logic [127:0] below[$], int latency);
    lookup_item_t items[$];
    bit plan[$];
    int expected[$];
    int most = 0;
    logic [31:0] value;
    env.auto_lookups = 0;
    settle();
    deep_engine_idle();
    env.write(RegRecirculations, 0);
    env.rate = 0.0;
    for (int i = 0; i < 32; i++) begin
      items.push_back(deep_item(below));
      expected.push_back(latency);
      if (items[$].recirc) begin
        env.fail($sformatf("cannot run: an address below %s recirculates by the table", where));
        return;
      end
    end
    for (int t = 0; t < 80 * 32; t++) plan.push_back(t % 80 == 0);
    env.latency_log.delete();
    env.keep_latency = 1'b1;
    foreach (items[i]) env.lookup(items[i]);
    env.req_plan = plan;
    settle();
    env.keep_latency = 1'b0;
    foreach (env.latency_log[i]) if (env.latency_log[i] > most) most = env.latency_log[i];
    figure({name, "_latency"}, $sformatf("%0d", most), $sformatf("%0d", latency));
    expect_latencies({"lookups below ", where}, expected);
    env.read(RegRecirculations, value);
    env.note($sformatf("%0d of the 32 lookups below %s recirculated", value, where));
    if (int'(value) != (latency > 34 ? 32 : 0))
      env.fail($sformatf("RECIRCULATIONS reads %0d after the 32 lookups below %s, %0d expected", value, where,
                         latency > 34 ? 32 : 0));
  endtask

  // compact S1 words freed from the top of the largest array of the fill, a tail at a time, until it can
  // serve a block of the given words
  task vacancy_compact_room(int words);
    int index = walker.alloc_index(CompactS1);
    int sizes[int];
    int by_slot[int];
    int largest = -1;
    int order[$];
    int deleted = 0;
    int status;
    foreach (fill_held[h]) begin
      int g = fill_held[h].group;
      if (fill_held[h].key.vrf != FormFillVrf) continue;
      sizes[g] = sizes.exists(g) ? sizes[g] + 1 : 1;
      if (largest < 0 || sizes[g] > sizes[largest]) largest = g;
    end
    foreach (fill_held[h]) if (fill_held[h].key.vrf == FormFillVrf && fill_held[h].group == largest) by_slot[fill_held[h].slot] = h;
    foreach (by_slot[slot]) order.push_front(by_slot[slot]);
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    foreach (order[n]) begin
      route_t r = fill_held[order[n]].key;
      if (vacancy_room(index, words) || env.abort) break;
      issue(route_delete(id(), 1'b1, r.vrf, r.len, r.prefix), status);
      quiet();
      if (status != StOk)
        env.fail($sformatf("delete of %s from the top of its array completed %s", route_name(r), status_name(status)));
      deleted++;
    end
    env.note($sformatf("%0d tails deleted from the top of an array of %0d; compact S1 %s", deleted, order.size(),
                       free_space(index)));
    if (!vacancy_room(index, words))
      env.fail($sformatf("cannot run: compact S1 cannot serve %0d words: %s", words, free_space(index)));
  endtask

  // wide S1 words freed by emptying the top children of node i, down to child floor, until a copy of its
  // wide array with one more word can be served
  task vacancy_wide_room(int i, int floor);
    int index = walker.alloc_index(WideS1);
    int emptied = 0;
    int words;
    bit ok;
    place_walk("before the wide children are emptied");
    words = vacancy_array(i, 1'b0);
    for (int k = vacancy_nodes[i].positions.size() - 1; k > floor && !env.abort; k--) begin
      if (!vacancy_nodes[i].wide[k]) continue;
      if (vacancy_room(index, words - emptied + 1)) break;
      vacancy_empty(i, k, ok);
      emptied++;
    end
    place_walk("with the top wide children emptied");
    words = vacancy_array(i, 1'b0);
    env.note($sformatf("%0d top children emptied, the wide array of %0d words; wide S1 %s", emptied, words,
                       free_space(index)));
    if (!vacancy_room(index, words + 1))
      env.fail($sformatf("cannot run: wide S1 cannot serve %0d words: %s", words + 1, free_space(index)));
  endtask

  // every route of the nodes looked up around, and random addresses below each node
  function void vacancy_look();
    foreach (vacancy_nodes[i]) begin
      for (int r = 0; r < vacancy_nodes[i].routes.size(); r++)
        look_around(DeepVrf, 1'b1, vacancy_nodes[i].routes[r].len, vacancy_nodes[i].routes[r].prefix);
      for (int n = 0; n < 8; n++) look(DeepVrf, 1'b1, vacancy_nodes[i].node | (env.random128() & ~prefix_mask('1, 62, 1'b1)));
    end
  endfunction

  // two /62s of 30 depth-11 tails, compact S1 filled, and the tails of the 6th, 13th, 20th and 27th child of
  // each deleted: their positions are left vacant, and lookups below them neither recirculate nor stall
  task test_delete_depth11_compact_recirc();
    logic [127:0] emptied[$];
    int index = walker.alloc_index(CompactS1);
    int words;
    int after;
    bit full;
    bit ok;
    int vacant = 0;
    vacancy_setup();
    for (int k = 0; k < 2; k++) vacancy_add_node(DeepPicked, 0);
    vacancy_load();
    if (!vacancy_shape()) return;
    vacancy_compact_fill("delete_depth11_compact_recirc", full);
    if (!full) return;

    occupancy_of(index, words);
    walker.port.clear_refusals();
    for (int i = 0; i < 2; i++)
      for (int k = 5; k < DeepPicked; k += 7) begin
        vacancy_empty(i, k, ok);
        emptied.push_back(vacancy_child(i, k));
      end
    quiet();
    occupancy_of(index, after);
    env.note($sformatf("deletes: %0d allocations refused, %0d in compact S1; compact S1 %s", walker.port.refusal_value(-1),
                       walker.port.refusal_value(-100 - index), free_space(index)));
    if (after != words)
      env.fail($sformatf("OCCUPANCY[%0d] went from %0d to %0d over the deletes run in place, expected no change", index,
                         words, after));
    place_walk("after the deletes");
    for (int i = 0; i < 2; i++)
      for (int k = 5; k < DeepPicked; k += 7) if (vacancy_expect(i, k, 1, "after the deletes")) vacant++;
    if (vacancy_count(0, -1) + vacancy_count(1, -1) != vacant)
      env.fail($sformatf("%0d vacant positions in the two /62s, %0d expected", vacancy_count(0, -1) + vacancy_count(1, -1),
                         vacant));
    env.note($sformatf("after the deletes: %0d compact depth-11 words in vrf %0d, %0d vacant positions", deep_count(11, 1'b0),
                       DeepVrf, vacant));

    deep_lookups("delete_depth11_compact_recirc", "the emptied depth-11 tails", emptied);
    check_counters();
  endtask

  // a /62 of 30 wide children and a /62 of 8 tails. Wide S1 is filled and two wide children are emptied, then
  // compact S1 is filled and two tails are emptied. One position of each kind is added back with S1 full, and
  // the other once room has been made in both memories.
  task test_vacancy_add_back();
    int wide_first;
    int wide_second;
    int tail_first;
    int tail_second;
    int added;
    int first_added;
    bit full;
    bit ok;
    vacancy_setup();
    vacancy_add_node(DeepPicked, DeepPicked);
    vacancy_add_node(8, 0);
    wide_first = 1;
    wide_second = 3;
    tail_first = 2;
    tail_second = 5;
    vacancy_load();
    if (!vacancy_shape()) return;
    deep_wide_fill("vacancy_add_back");
    if (env.abort) return;
    vacancy_empty(0, wide_first, ok);
    vacancy_empty(0, wide_second, ok);
    vacancy_compact_fill("vacancy_add_back", full);
    if (!full) return;
    vacancy_empty(1, tail_first, ok);
    vacancy_empty(1, tail_second, ok);
    place_walk("with vacant positions of both kinds");
    ok = vacancy_expect(0, wide_first, 0, "with S1 full");
    ok &= vacancy_expect(0, wide_second, 0, "with S1 full");
    ok &= vacancy_expect(1, tail_first, 1, "with S1 full");
    ok &= vacancy_expect(1, tail_second, 1, "with S1 full");
    if (!ok) return;

    // with S1 full: the tail must go back in place, and the wide child may be refused
    vacancy_add_back(1, tail_first, 1'b1, "add_vacant_compact_full", added);
    vacancy_add_back(0, wide_first, 1'b0, "add_vacant_wide_full", first_added);
    vacancy_look();

    // room in both memories, then the other two positions and the rest of the first wide child. Wide S1
    // goes first, so that the top children emptied there cannot move into compact S1.
    vacancy_wide_room(0, wide_second);
    vacancy_compact_room(vacancy_array(1, 1'b1) + 1);
    vacancy_add_back(1, tail_second, 1'b1, "add_vacant_compact_room", added);
    vacancy_add_back(0, wide_second, 1'b1, "add_vacant_wide_room", added);
    if (first_added < 3) vacancy_add_back(0, wide_first, 1'b1, "add_vacant_wide_room", added);
    vacancy_look();
    env.auto_lookups = 0;
    walk_check("after the adds");
    if (vacancy_count(0, -1) + vacancy_count(1, -1) != 0)
      env.fail($sformatf("%0d vacant positions left after every child was added back",
                         vacancy_count(0, -1) + vacancy_count(1, -1)));
    check_counters();
  endtask

  // a /62 of 30 wide children whose 28th and 29th are emptied with wide S1 full, below the 30th. Emptying the
  // 30th then trims it with the two vacant words below it.
  task test_vacancy_trim();
    int index = walker.alloc_index(WideS1);
    logic [1023:0] word;
    int base;
    int words;
    int after;
    int length;
    bit ok;
    vacancy_setup();
    vacancy_add_node(DeepPicked, DeepPicked);
    vacancy_load();
    if (!vacancy_shape()) return;
    deep_wide_fill("vacancy_trim");
    if (env.abort) return;
    vacancy_empty(0, DeepPicked - 3, ok);
    vacancy_empty(0, DeepPicked - 2, ok);
    place_walk("with two vacant positions below the top child");
    ok = vacancy_expect(0, DeepPicked - 3, 0, "below the top child");
    ok &= vacancy_expect(0, DeepPicked - 2, 0, "below the top child");
    length = vacancy_array(0, 1'b0);
    if (!ok || length != DeepPicked || !vacancy_node_word(0, word)) begin
      env.fail($sformatf("cannot run: the wide array of the /62 holds %0d words, %0d expected", length, DeepPicked));
      return;
    end
    base = int'(word[57:39]);
    occupancy_of(index, words);

    vacancy_empty(0, DeepPicked - 1, ok);
    quiet();
    occupancy_of(index, after);
    place_walk("after the top child is emptied");
    length = vacancy_array(0, 1'b0);
    if (!vacancy_node_word(0, word)) env.fail("the walk does not reach the /62 after the trim");
    else if (vacancy_count(0, -1) != 0 || length != DeepPicked - 3 || int'(word[57:39]) != base || after != words - 3)
      env.fail($sformatf("after the trim: %0d vacant positions, a wide array of %0d words at %0d, OCCUPANCY[%0d] %0d; 0, %0d, %0d and %0d expected",
                         vacancy_count(0, -1), length, int'(word[57:39]), index, after, DeepPicked - 3, base,
                         words - 3));
    else env.scenarios.hit("trim_vacant_words");
    vacancy_look();
    env.auto_lookups = 0;
    walk_check("after the trim");
    check_counters();
  endtask

  // a /62 of 30 wide children and 4 tails. With wide S1 full the 6th wide child is emptied and leaves its
  // position vacant. With compact S1 full as well the 2nd tail is emptied, and it keeps its word as the empty
  // leaf, because the node already holds vacant positions of the wide array.
  task test_vacancy_conflict();
    int wide;
    int tail;
    int s;
    bit full;
    bit ok;
    logic [1023:0] word;
    logic [127:0] below[$];
    vacancy_setup();
    vacancy_add_node(DeepPicked + 4, DeepPicked);
    wide = vacancy_pick(0, 1'b1, 5);
    tail = vacancy_pick(0, 1'b0, 1);
    vacancy_load();
    if (!vacancy_shape()) return;
    deep_wide_fill("vacancy_conflict");
    if (env.abort) return;
    vacancy_empty(0, wide, ok);
    place_walk("with the wide vacant position");
    if (!vacancy_expect(0, wide, 0, "with wide S1 full")) return;
    vacancy_compact_fill("vacancy_conflict", full);
    if (!full) return;
    vacancy_empty(0, tail, ok);
    place_walk("after the tail is emptied");
    ok = vacancy_expect(0, wide, 0, "after the tail is emptied");
    ok &= vacancy_expect(0, tail, -1, "after the tail is emptied");
    s = vacancy_word(0, tail);
    if (s < 0 || walker.walk_seen[s].mem != walker.compact_mem(1) ||
        !port.read_word(walker.walk_seen[s].mem, walker.walk_seen[s].addr, word) || word[48:0] != '0)
      env.fail("after the tail is emptied: its word is not the empty leaf in the compact array of the /62");
    else if (ok) env.scenarios.hit("vacancy_conflict_kept");
    vacancy_look();

    below.push_back(vacancy_child(0, wide));
    vacancy_latency("vacancy_conflict_wide", "the wide vacant position", below, 34);
    below.delete();
    below.push_back(vacancy_child(0, tail));
    vacancy_latency("vacancy_conflict_leaf", "the empty leaf", below, 55);
    check_counters();
  endtask

  // a /62 of 12 tails whose 4th and 7th are emptied with compact S1 full. Once the fill has made room, the
  // 10th is deleted, and after the cleanups no vacant word is left: OCCUPANCY of compact S1 is what the
  // walker finds without vacant words, and the compact array of the /62 holds its 9 tails alone.
  task test_vacancy_cleanup();
    int index = walker.alloc_index(CompactS1);
    int need;
    int words;
    bit full;
    bit ok;
    vacancy_setup();
    vacancy_add_node(12, 0);
    vacancy_load();
    if (!vacancy_shape()) return;
    vacancy_compact_fill("vacancy_cleanup", full);
    if (!full) return;
    vacancy_empty(0, 3, ok);
    vacancy_empty(0, 6, ok);
    place_walk("with two vacant positions");
    ok = vacancy_expect(0, 3, 1, "with compact S1 full");
    ok &= vacancy_expect(0, 6, 1, "with compact S1 full");
    if (!ok) return;

    vacancy_compact_room(vacancy_array(0, 1'b1) + 1);
    vacancy_empty(0, 9, ok);
    env.auto_lookups = 0;
    settle();
    deep_engine_idle();
    walk_check("after the delete and its cleanups");
    need = walker.walk_words[CompactS1] - walker.vacancy_total(1'b1);
    occupancy_of(index, words);
    env.note($sformatf("after the cleanups: %0d vacant positions in the /62, a compact array of %0d words, OCCUPANCY[%0d] %0d, %0d without vacant words",
                       vacancy_count(0, -1), vacancy_array(0, 1'b1), index, words, need));
    if (vacancy_count(0, -1) != 0 || vacancy_array(0, 1'b1) != 9 || words != need)
      env.fail($sformatf("after the cleanups: %0d vacant positions, a compact array of %0d words and OCCUPANCY[%0d] %0d; 0, 9 and %0d expected",
                         vacancy_count(0, -1), vacancy_array(0, 1'b1), index, words, need));
    else env.scenarios.hit("vacancy_cleaned");
    vacancy_look();
    check_counters();
  endtask
