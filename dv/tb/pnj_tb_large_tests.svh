  // large list of the allocator seen through the backdoor: words and blocks of each watched memory, every cycle

  typedef struct {
    longint cycle;
    int words;
    int blocks;
  } large_change_t;

  int watch_index[$];
  int watch_down[$];
  int watch_up[$];
  int watch_pop[$];
  string watch_log[$];
  bit watch_on;

  task watch_large();
    int words[$];
    int count[$];
    large_change_t changes[$][$];
    watch_log.delete();
    foreach (watch_index[i]) begin
      large_change_t none[$];
      words.push_back(walker.port.alloc_value(watch_index[i], 7));
      count.push_back(walker.port.alloc_value(watch_index[i], LargeItem));
      changes.push_back(none);
    end
    while (watch_on && !env.abort) begin
      env.wait_cycles(1);
      foreach (watch_index[i]) begin
        int w = walker.port.alloc_value(watch_index[i], 7);
        int c = walker.port.alloc_value(watch_index[i], LargeItem);
        large_change_t change;
        if (w == words[i] && c == count[i]) continue;
        watch_log.push_back($sformatf("cycle %0d, memory index %0d: %0d words in %0d blocks to %0d in %0d, head %0d",
                                      env.cycle, watch_index[i], words[i], count[i], w, c,
                                      walker.port.alloc_value(watch_index[i], 8)));
        change.cycle = env.cycle;
        change.words = w - words[i];
        change.blocks = c - count[i];
        changes[i].push_back(change);
        words[i] = w;
        count[i] = c;
      end
    end

    // a block taken off the list and a block put back within a few cycles are one release that merged
    watch_down.delete();
    watch_up.delete();
    watch_pop.delete();
    foreach (changes[i]) begin
      int down = 0;
      int up = 0;
      int pop = 0;
      for (int k = 0; k < changes[i].size(); k++) begin
        bit merged = 1'b0;
        if (changes[i][k].words > 0) begin
          up++;
          continue;
        end
        for (int j = k + 1; j < changes[i].size() && changes[i][j].cycle - changes[i][k].cycle <= 8; j++)
          if (changes[i][j].words > 0) merged = 1'b1;
        if (merged) continue;
        down++;
        if (changes[i][k].blocks < 0) pop++;
      end
      watch_down.push_back(down);
      watch_up.push_back(up);
      watch_pop.push_back(pop);
    end
  endtask

  // limits of the interface
  localparam int RouteSlotBound = 128;
  localparam int EcmpSlotBound = 46;

  // commands sent back to back with their large lists watched until the releases of the last are done. A
  // release runs once its commit has retired, in the next command, so the train shows it counted there.
  task watched_train(pnj_command train[$], int indexes[$], output int slots, input int window = 3000);
    logic [31:0] value;
    int status;
    watch_index = indexes;
    watch_on = 1'b1;
    fork
      watch_large();
    join_none
    env.write(RegMaxUpdateSlots, 0);
    foreach (train[i]) env.send(train[i]);
    wait_commands();
    env.wait_cycles(window);
    watch_on = 1'b0;
    env.wait_cycles(2);
    env.read(RegMaxUpdateSlots, value);
    slots = int'(value);
    foreach (train[i])
      foreach (env.history[h])
        if (env.history[h].command == train[i])
          env.note($sformatf("  %s: first beat at cycle %0d, completion at %0d", train[i].name, env.history[h].first_cycle,
                             env.history[h].presented_cycle));
    foreach (watch_log[i]) env.note({"  ", watch_log[i]});
  endtask

  // member RAM: groups of 64 members take 32 words each from the bottom, in write order. Group 0 is rewritten
  // from the large head, which leaves 64 words, group 10 from those with its old block between two large free
  // blocks, and group 4 behind it while that old block is released.
  task ecmp_large_list();
    int status;
    int slots;
    int empties[] = '{7, 8, 9, 11, 12, 13, 1, 2, 3};
    pnj_command train[$];
    pnj_ecmp_observer observer = ecmp_observer();
    ecmp_covering_routes();
    for (int g = 0; g < 15; g++) begin
      pnj_command c = fresh_write(g, 64);
      ecmp_group_routes(g);
      ecmp_pool(g, 4);
      c.expect_completion(StOk);
      issue(c, status);
    end
    settle();
    env.note({"member RAM with 15 groups of 64: ", free_space(22)});
    foreach (empties[i]) begin
      pnj_command c = fresh_write(empties[i], 0);
      c.expect_completion(StOk);
      issue(c, status);
    end
    settle();
    env.note({"member RAM with three large free blocks: ", free_space(22)});
    if (walker.port.alloc_value(22, LargeItem) != 3 || walker.port.alloc_value(22, 8) != 96)
      env.fail($sformatf("member RAM: %0d blocks on the large list with a head of %0d words, the case builds three with a head of 96",
                         walker.port.alloc_value(22, LargeItem), walker.port.alloc_value(22, 8)));

    train.push_back(fresh_write(0, 64));
    train.push_back(fresh_write(10, 64));
    train.push_back(fresh_write(4, 64));
    foreach (train[i]) train[i].expect_completion(StOk);
    env.rate = 0.9;
    env.auto_lookups = 1 << 30;
    watched_train(train, '{22}, slots);
    env.auto_lookups = 0;
    env.rate = 0.2;
    settle();
    env.note({"member RAM after the rewrites: ", free_space(22)});
    if (watch_down[0] > 0) env.scenarios.hit("large_list_split_ecmp");
    if (watch_pop[0] > 0) env.scenarios.hit("large_head_pop_ecmp");
    if (watch_up[0] > 0) env.scenarios.hit("large_list_release_ecmp");
    figure("max_update_slots_ecmp_64_large_list", $sformatf("%0d", slots), $sformatf("%0d", EcmpSlotBound));
    env.note($sformatf("64-member rewrites on the large list: at most %0d slots, %0d splits (%0d pops) and %0d releases on the large list",
                       slots, watch_down[0], watch_pop[0], watch_up[0]));
    if (slots > EcmpSlotBound)
      env.fail($sformatf("a 64-member ECMP write on the large list used %0d maintenance slots, over %0d", slots,
                         EcmpSlotBound));
    ecmp_look(0, 20);
    ecmp_look(4, 20);
    ecmp_look(10, 20);
    settle();
  endtask

  // helper routes: a /8 tail in compact S1 (vrf 20), and a wide depth-1 node of two /16s (vrf 22) that takes a
  // word of its root chunk's wide array in wide S1 and a two-word child array in compact S2
  function route_t compact_s1_route(int p);
    return route(20, 1'b0, 8, ipv4(p, 0, 0, 0));
  endfunction

  task wide_s1_routes(int first, int last, output route_t routes[$]);
    routes.delete();
    for (int p = first; p <= last; p++) begin
      routes.push_back(route(22, 1'b0, 16, ipv4(p, 8'h00, 0, 0)));
      routes.push_back(route(22, 1'b0, 16, ipv4(p, 8'hC4, 0, 0)));
    end
  endtask

  task delete_routes(route_t routes[$]);
    foreach (routes[i]) begin
      pnj_command c = route_delete(id(), routes[i].family, routes[i].vrf, routes[i].len, routes[i].prefix);
      c.expect_completion(StOk);
      load(c);
    end
  endtask

  // a block on the large list, and no size-list block from the request up that an array would take first
  function string large_list_ready(int index, int request);
    if (walker.port.alloc_value(index, LargeItem) == 0) return "no block on the large list";
    for (int k = request; k <= MaxBlock; k++)
      if (walker.port.alloc_value(index, 9 + k) > 0) return $sformatf("a listed block of %0d words", k);
    return "";
  endfunction

  // the shape of slots_worst_shape: root chunk 1 with 32 wide and 31 tail children and a chain at 0x41 that
  // holds an ipv6 /127, and the second /127 that turns the chain wide
  task worst_shape_routes(int vrf, output route_t routes[$], output logic [127:0] second);
    logic [7:0] chain_position = 8'h41;
    logic [127:0] first;
    routes.delete();
    for (int p = 64; p < 128; p++) begin
      if (p[0] == 1'b0) begin
        routes.push_back(route(vrf, 1'b1, 16, {8'(p), 8'h00, 112'b0}));
        routes.push_back(route(vrf, 1'b1, 16, {8'(p), 8'hC4, 112'b0}));
      end else if (8'(p) != chain_position) begin
        routes.push_back(route(vrf, 1'b1, 16, {8'(p), 8'h5C, 112'b0}));
      end
    end
    routes.push_back(route(vrf, 1'b1, 8, {chain_position, 120'b0}));
    first = {chain_position, 6'b000000, 114'(env.random128())};
    routes.push_back(route(vrf, 1'b1, 127, first));
    second = prefix_mask({chain_position, 6'b111111, 114'(env.random128())}, 127, 1'b1);
  endtask

  // two copies of the worst shape in vrfs 7 and 8, added and deleted in pairs back to back, so that the
  // releases of the first of a pair run in the second
  task route_large_list();
    route_t routes[2][$];
    logic [127:0] second[2];
    int slots;
    int most = 0;
    int most_splits = -1;
    int best_rep = -1;
    int indexes[] = '{1, 11, 12};
    int requests[] = '{33, 31, 2};
    int rounds = plusarg_int("reps", 8);
    start();
    pnj_model_config(819, 0, -1);
    env.rate = 0.2;
    env.rsp_ready_percent = 90;

    // the helper sizes are exact. A released array of the worst shape is a size-list block, which the next
    // array takes before the large list, and only a few layouts come back after a round with the large head
    // still first for every array. Compact S1 ends with a 66-word block below root chunk 2's array and a
    // 2-word block and the worst shape's two arrays above it, and the two sides trade places in every round.
    // Wide S1 keeps 96 free words above the worst shape's arrays, and compact S2 the 70 words of the deleted
    // wide nodes.
    begin
      route_t helpers[$];

      // compact S1 tails of root chunks 2 and 0
      for (int p = 128; p < 192; p++) helpers.push_back(compact_s1_route(p));
      for (int p = 0; p < 8; p++) helpers.push_back(compact_s1_route(p));
      add_routes(helpers);

      // both worst shapes
      for (int k = 0; k < 2; k++) begin
        route_t shape[$];
        worst_shape_routes(7 + k, shape, second[k]);
        routes[k] = shape;
        add_routes(shape);
        foreach (shape[i]) pool_route(shape[i]);
        pool_route(route(7 + k, 1'b1, 127, second[k]));
      end

      // chunk 0 to 36 tails, chunk 2 down to 62
      helpers.delete();
      for (int p = 8; p < 32; p++) helpers.push_back(compact_s1_route(p));
      add_routes(helpers);
      helpers = '{compact_s1_route(191), compact_s1_route(190)};
      delete_routes(helpers);
      helpers.delete();
      for (int p = 32; p < 36; p++) helpers.push_back(compact_s1_route(p));
      add_routes(helpers);

      // wide nodes: 35 in root chunk 0 and 31 in chunk 1, then chunk 0 deleted newest first
      wide_s1_routes(0, 34, helpers);
      add_routes(helpers);
      wide_s1_routes(64, 94, helpers);
      add_routes(helpers);
      for (int p = 34; p >= 0; p--) begin
        wide_s1_routes(p, p, helpers);
        delete_routes(helpers);
      end
    end
    settle();
    foreach (indexes[i]) env.note($sformatf("helpers: memory index %0d, %s", indexes[i], free_space(indexes[i])));
    walk_check("with the worst shapes beside the helpers");

    for (int rep = 0; rep < rounds && !env.abort; rep++) begin
      int splits = 0;
      int pops = 0;
      int releases = 0;
      pnj_command train[$];
      foreach (indexes[i]) begin
        string missing = large_list_ready(indexes[i], requests[i]);
        env.note($sformatf("before the adds of round %0d: memory index %0d, %s", rep, indexes[i], free_space(indexes[i])));
        if (missing != "")
          env.fail($sformatf("before the adds of round %0d, memory index %0d has %s for the worst shape's %0d-word array",
                             rep, indexes[i], missing, requests[i]));
      end
      for (int k = 0; k < 2; k++) begin
        train.push_back(route_add(id(), 1'b1, 7 + k, 127, second[k], random_result()));
        train[k].expect_completion(StOk);
      end
      env.rate = 0.9;
      env.auto_lookups = 1 << 30;
      watched_train(train, indexes, slots);
      foreach (indexes[i]) begin
        if (watch_down[i] > 0) splits++;
        if (watch_pop[i] > 0) pops++;
        if (watch_up[i] > 0) releases++;
      end
      if (splits > 0) env.scenarios.hit("large_list_split_route");
      if (pops > 0) env.scenarios.hit("large_head_pop_route");
      if (releases > 0) env.scenarios.hit("large_list_release_route");
      env.note($sformatf("worst shape adds of round %0d: at most %0d slots, splits on the large list in %0d of the three memories, pops in %0d, releases onto it in %0d",
                         rep, slots, splits, pops, releases));
      if (slots > most || (slots == most && splits > most_splits)) begin
        most = slots;
        most_splits = splits;
        best_rep = rep;
      end
      if (slots > RouteSlotBound)
        env.fail($sformatf("a worst shape add of round %0d used %0d maintenance slots with splits on the large list in %0d memories, over %0d",
                           rep, slots, splits, RouteSlotBound));

      train.delete();
      for (int k = 0; k < 2; k++) begin
        train.push_back(route_delete(id(), 1'b1, 7 + k, 127, second[k]));
        train[k].expect_completion(StOk);
      end
      watched_train(train, indexes, slots);
      env.auto_lookups = 0;
      env.rate = 0.2;
      splits = 0;
      pops = 0;
      releases = 0;
      foreach (indexes[i]) begin
        if (watch_down[i] > 0) splits++;
        if (watch_pop[i] > 0) pops++;
        if (watch_up[i] > 0) releases++;
      end
      if (splits > 0) env.scenarios.hit("large_list_split_route");
      if (pops > 0) env.scenarios.hit("large_head_pop_route");
      if (releases > 0) env.scenarios.hit("large_list_release_route");
      env.note($sformatf("worst shape deletes of round %0d: at most %0d slots, splits on the large list in %0d of the three memories, pops in %0d, releases onto it in %0d",
                         rep, slots, splits, pops, releases));
      if (slots > most) begin
        most = slots;
        most_splits = splits;
        best_rep = rep;
      end
      if (slots > RouteSlotBound)
        env.fail($sformatf("a worst shape delete of round %0d used %0d maintenance slots, over %0d", rep, slots,
                           RouteSlotBound));
      for (int k = 0; k < 2; k++) begin
        route_t shape[$] = routes[k];
        foreach (shape[i]) if (i % 8 == rep % 8) look_around(7 + k, 1'b1, shape[i].len, shape[i].prefix);
        look_around(7 + k, 1'b1, 127, second[k]);
      end

      // halfway, two wide nodes alone in their root chunks take 4 of the 70 words in compact S2, so that the
      // two-word arrays pop its head in the later rounds as the other two memories do
      if (rep == rounds / 2 - 1) begin
        route_t helpers[$];
        wide_s1_routes(128, 128, helpers);
        add_routes(helpers);
        wide_s1_routes(192, 192, helpers);
        add_routes(helpers);
        settle();
      end
    end
    figure("max_update_slots_worst_shape_large_list", $sformatf("%0d", most), $sformatf("%0d", RouteSlotBound));
    env.note($sformatf("most slots of a worst shape update: %0d in round %0d, with splits on the large list in %0d memories",
                       most, best_rep, most_splits));
    walk_check("after the worst shape rounds");
  endtask

  task test_slots_large_list();
    start();
    pnj_model_config(819, 0, -1);
    env.rsp_ready_percent = 90;
    ecmp_large_list();
    route_large_list();
    check_counters();
  endtask

  // ipv4 lookups in every cycle with rsp_ready_i high: nothing recirculates, so no idle slot is owed, and
  // once the first maintenance slot has held a request back the input fifo never empties. Every cycle
  // without a response is then one maintenance slot.

  localparam int SlotTail = 400;

  task slot_step(pnj_command train[$], output int seen, output int last);
    longint idle = env.rsp_idle_cycles;
    logic [31:0] value;
    foreach (train[i]) begin
      train[i].expect_completion(StOk);
      env.send(train[i]);
    end
    wait_commands();
    env.wait_cycles(SlotTail);
    seen = int'(env.rsp_idle_cycles - idle);
    if (seen > 0) env.scenarios.hit("maintenance_slot_seen");
    env.read(RegLastUpdateSlots, value);
    last = int'(value);
  endtask

  function longint history_cycle(pnj_command c, bit presented);
    foreach (env.history[h])
      if (env.history[h].command == c) return presented ? env.history[h].presented_cycle : env.history[h].first_cycle;
    return -1;
  endfunction

  // a rewrite releases its old block after its commit, so the release runs in the command behind it when
  // that one starts at once, and in none when the engine is idle
  task test_slots_release_count();
    int members[$];
    int others[$];
    longint idle;
    int quiet;
    int first_seen;
    int first;
    int rewrite_seen;
    int rewrite;
    int freed;
    int train_seen;
    int behind;
    int later_seen;
    int later;
    longint distance;
    pnj_command train[$];
    pnj_ecmp_observer observer;
    start();
    env.write(RegCtrl, 32'h10);
    observer = ecmp_observer();
    ecmp_covering_routes();
    ecmp_group_routes(100);
    ecmp_group_routes(101);
    for (int i = 0; i < 16; i++) begin
      env.add_pool(EcmpVrf, 1'b0, ecmp_address(1'b0, 100));
      env.add_pool(EcmpVrf, 1'b0, ecmp_address(1'b0, 101));
    end
    settle();
    fresh_members(64, members);
    fresh_members(64, others);

    // no command, no cycle without a response
    env.rate = 1.0;
    env.auto_lookups = 1 << 30;
    env.wait_cycles(SlotTail);
    idle = env.rsp_idle_cycles;
    env.wait_cycles(2000);
    quiet = int'(env.rsp_idle_cycles - idle);
    env.note($sformatf("%0d cycles without a response in 2000 with no command", quiet));
    if (quiet != 0) env.fail($sformatf("%0d cycles without a response while lookups ran in every cycle with no command", quiet));

    // first write alone: its slots are all it shows
    slot_step('{ecmp_write(id(), 100, members)}, first_seen, first);
    env.note($sformatf("first write of group 100: LAST_UPDATE_SLOTS %0d, %0d slots seen", first, first_seen));
    if (first_seen != first)
      env.fail($sformatf("the first write of group 100 counts %0d slots and shows %0d", first, first_seen));

    // rewrite alone: its old block is released once it has completed, counted in no command
    slot_step('{ecmp_write(id(), 100, members)}, rewrite_seen, rewrite);
    freed = rewrite_seen - rewrite;
    env.note($sformatf("rewrite of group 100: LAST_UPDATE_SLOTS %0d, %0d slots seen, %0d of them counted in no command",
                       rewrite, rewrite_seen, freed));
    if (freed <= 0)
      env.fail($sformatf("the rewrite of group 100 counts %0d slots and shows %0d, with none left for its release",
                         rewrite, rewrite_seen));

    // rewrite and the first write of group 101 behind it, whose count must take the release
    train = '{ecmp_write(id(), 100, members), ecmp_write(id(), 101, others)};
    slot_step(train, train_seen, behind);
    distance = history_cycle(train[1], 1'b0) - history_cycle(train[0], 1'b1);
    env.note($sformatf("header of the write of group 101 accepted %0d cycles after the rewrite's completion was presented",
                       distance));
    if (distance >= 1 && distance <= 4) env.scenarios.hit("write_behind_completion");
    env.note($sformatf("rewrite and write of group 101: %0d slots seen, LAST_UPDATE_SLOTS %0d for group 101", train_seen,
                       behind));
    figure("slots_seen_rewrite_and_write", $sformatf("%0d", train_seen), $sformatf("%0d", rewrite + behind));
    figure("last_update_slots_write_behind_rewrite", $sformatf("%0d", behind), $sformatf("%0d", train_seen - rewrite));
    if (rewrite + behind != train_seen)
      env.fail($sformatf("LAST_UPDATE_SLOTS %0d of the rewrite and %0d of the write of group 101 behind it count %0d slots, %0d seen",
                         rewrite, behind, rewrite + behind, train_seen));
    if (behind <= first)
      env.fail($sformatf("the write of group 101 behind the rewrite counts %0d slots, no more than the %0d of a first write alone",
                         behind, first));

    // the rewrite from a freed block again alone, to show its own slots match the count taken for it
    slot_step('{ecmp_write(id(), 100, members)}, later_seen, later);
    env.note($sformatf("rewrite of group 100 from a freed block: LAST_UPDATE_SLOTS %0d, %0d slots seen", later, later_seen));
    if (later != rewrite)
      env.fail($sformatf("a rewrite of group 100 from a freed block counts %0d slots, the one alone %0d", later, rewrite));

    env.auto_lookups = 0;
    settle();
    ecmp_look(100, 50);
    ecmp_look(101, 50);
    settle();
    check_counters();
  endtask
