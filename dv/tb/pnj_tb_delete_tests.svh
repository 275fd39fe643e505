  // route deletes run in place in a full compact RAM, and result arrays moved back after a drawn reserve

  localparam int PlaceVrf = 8;
  localparam int PairVrf = 9;
  localparam int CompactS2 = 13;
  localparam int CompactS2Index = 12;
  localparam int ResultIndex = 21;

  task occupancy_of(int index, output int words);
    logic [31:0] value;
    env.read(RegOccupancy + 12'(4 * index), value);
    words = int'(value);
  endtask

  // the lookups of the case keep running, so settle() would never see the block idle
  task quiet();
    wait_commands();
    env.wait_cycles(200);
  endtask

  task place_walk(string when);
    env.auto_lookups = 0;
    walk_check(when);
    env.auto_lookups = 1 << 30;
  endtask

  task place_step(pnj_command c, int expected, string scenario, output int status);
    issue(c, status);
    quiet();
    if (status != expected)
      env.fail($sformatf("%s: completed %s, expected %s", c.name, status_name(status), status_name(expected)));
    else if (scenario != "") env.scenarios.hit(scenario);
  endtask

  // a step that must take and give back no word of compact S2
  task kept_step(pnj_command c, int expected, string scenario);
    int ahead;
    int after;
    int status;
    string name = c.name;
    occupancy_of(CompactS2Index, ahead);
    issue(c, status);
    quiet();
    occupancy_of(CompactS2Index, after);
    if (status != expected)
      env.fail($sformatf("%s: completed %s, expected %s", name, status_name(status), status_name(expected)));
    else if (after != ahead)
      env.fail($sformatf("%s: OCCUPANCY[%0d] went from %0d to %0d, expected no change", name, CompactS2Index, ahead,
                         after));
    else env.scenarios.hit(scenario);
  endtask

  task kept_quiet();
    int status;
    env.wait_cycles(2000);
    issue(route_delete(id(), 1'b0, PlaceVrf, 24, ipv4(104, 0, 0, 0)), status);
    env.wait_cycles(2000);
  endtask

  task expect_words(int index, int words, string when);
    logic [31:0] value;
    env.read(RegOccupancy + 12'(4 * index), value);
    if (int'(value) != words)
      env.fail($sformatf("%s: OCCUPANCY[%0d] reads %0d, expected %0d", when, index, value, words));
  endtask

  function void place_pool(int vrf, bit family, int len, logic [127:0] prefix);
    pool_route(route(vrf, family, len, prefix));
  endfunction

  task place_add(int vrf, bit family, int len, logic [127:0] prefix);
    pnj_command c = route_add(id(), family, vrf, len, prefix, random_result());
    c.expect_completion(StOk);
    load(c);
    place_pool(vrf, family, len, prefix);
  endtask

  function logic [127:0] ipv6_slot(int q);
    return {8'h20, 6'(q), 2'b00, 112'b0};
  endfunction

  // single words of compact S2 taken one a time by pairs of /19s that make a chain in S1 over a leaf in
  // S2, until three pairs in a row are refused
  task fill_singles(output int pairs);
    int refused = 0;
    int status;
    pairs = 0;
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    for (int i = 0; i < 1024 && refused < 3 && !env.abort; i++) begin
      int vrf = PairVrf + i / 256;
      logic [127:0] low = ipv4(i % 256, 8'h04, 8'h00, 0);
      logic [127:0] high = ipv4(i % 256, 8'h04, 8'h20, 0);
      issue(route_add(id(), 1'b0, vrf, 19, low, random_result()), status);
      if (status == StOk) place_pool(vrf, 1'b0, 19, low);
      issue(route_add(id(), 1'b0, vrf, 19, high, random_result()), status);
      if (status == StOk) begin
        place_pool(vrf, 1'b0, 19, high);
        pairs++;
        refused = 0;
      end else if (status == StNoMemory && int'(env.last_completion[47:40]) == CompactS2) begin
        refused++;
      end
    end
    env.auto_lookups = 0;
    settle();
    env.note($sformatf("compact S2 topped up with %0d single words: %s", pairs, free_space(CompactS2Index)));
  endtask

  // a bad tail word met by the walk of the canonical attempt fails the delete, and there is no rerun
  task place_parity();
    logic [1023:0] word;
    int root = vrf_entry_root(PlaceVrf, 1'b0);
    int node;
    int tail;
    int words;
    int status;
    pnj_command c;
    env.auto_lookups = 0;
    settle();
    if (!backdoor_ready(PlaceVrf, 1'b0) || root < 0) begin
      env.fail("backdoor: no root word for vrf 8 ipv4");
      return;
    end

    // node 100 is the first wide child of root chunk 1, and its second compact child holds 100.8.0.0/16
    void'(port.read_word(1, root, word));
    node = int'(word[156+19+:19]);
    void'(port.read_word(2, node, word));
    if (word[pnj_walker::CompactFormBit]) begin
      env.fail($sformatf("backdoor: word %0d of wide S1 holds a compact form, not the wide node of 100.0.0.0/8", node));
      return;
    end
    tail = int'(word[38:20]) + 1;
    void'(port.read_word(CompactS2, tail, word));
    if (word[48:47] != 2'd2 || word[46:42] != 5'd2) begin
      env.fail($sformatf("backdoor: word %0d of compact S2 is not the tail of 100.8.0.0/16", tail));
      return;
    end
    occupancy_of(CompactS2Index, words);
    port.flip_bit(CompactS2, tail, 10);
    pnj_model_config(819, 1, CompactS2);
    c = route_delete(id(), 1'b0, PlaceVrf, 16, ipv4(100, 8, 0, 0));
    c.expect_completion(StParity, CompactS2);
    issue(c, status);
    settle();
    pnj_model_config(819, 1, -1);
    port.flip_bit(CompactS2, tail, 10);
    expect_words(CompactS2Index, words, "after the delete that failed PARITY");
    void'(port.read_word(CompactS2, tail, word));
    if (status == StParity && word[48:47] == 2'd2) env.scenarios.hit("in_place_parity_unchanged");
    walk_check("after the delete that failed PARITY");
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
  endtask

  // /16 routes of IPv4 node p and IPv6 node 0x20 are tails in compact S2
  task test_delete_in_place_words();
    int status;
    int pairs;
    int words;
    int wide;
    int results;
    int after_compact;
    int after_wide;
    fill_setup();

    // nodes 100, 101 and 103: tails below a wide depth-1 node, 100 with a /8 of its own
    place_add(PlaceVrf, 1'b0, 8, ipv4(100, 0, 0, 0));
    for (int q = 1; q <= 4; q++) place_add(PlaceVrf, 1'b0, 16, ipv4(100, q << 2, 0, 0));
    for (int q = 1; q <= 3; q++) place_add(PlaceVrf, 1'b0, 16, ipv4(101, q << 2, 0, 0));
    for (int q = 1; q <= 3; q++) place_add(PlaceVrf, 1'b0, 16, ipv4(103, q << 2, 0, 0));

    // node 102: a depth-2 wide node of four prefixes beside two tails
    place_add(PlaceVrf, 1'b0, 15, ipv4(102, 4, 0, 0));
    place_add(PlaceVrf, 1'b0, 16, ipv4(102, 4, 0, 0));
    place_add(PlaceVrf, 1'b0, 17, ipv4(102, 4, 0, 0));
    place_add(PlaceVrf, 1'b0, 18, ipv4(102, 4, 0, 0));
    for (int q = 2; q <= 3; q++) place_add(PlaceVrf, 1'b0, 16, ipv4(102, q << 2, 0, 0));

    // nodes 110 to 117: two tails each, whose 2-word arrays the free phase gives back
    for (int p = 110; p < 118; p++)
      for (int q = 1; q <= 2; q++) place_add(PlaceVrf, 1'b0, 16, ipv4(p, q << 2, 0, 0));

    // ipv6 tails below 0x20
    for (int q = 1; q <= 4; q++) place_add(PlaceVrf, 1'b1, 16, ipv6_slot(q));
    settle();

    for (int p = 0; p < 48; p++)
      for (int q = 0; q < (p % 2 == 0 ? 64 : 58); q++)
        fill_plan.push_back(held(PlaceVrf, 1'b0, 16, ipv4(p, q << 2, 0, 0), p % 2 == 0, p, q, q % 2 == 0));
    fill_to_no_memory(CompactS2, "in place");
    if (env.abort) return;
    fill_singles(pairs);
    walk_check("with compact S2 full");
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;

    place_parity();

    // tails emptied in place, node 103 fifth and four more after it, so that its empty leaf is not
    // among the last four keys of in-place deletes, whose words the engine may take out once there is room
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 16, ipv4(100, 4, 0, 0)), StOk, "in_place_empty_leaf");
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 16, ipv4(101, 4, 0, 0)), StOk, "in_place_empty_leaf");
    kept_step(route_delete(id(), 1'b1, PlaceVrf, 16, ipv6_slot(1)), StOk, "in_place_ipv6");
    kept_step(route_delete(id(), 1'b1, PlaceVrf, 16, ipv6_slot(2)), StOk, "in_place_ipv6");
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 16, ipv4(103, 4, 0, 0)), StOk, "in_place_empty_leaf");
    look_around(PlaceVrf, 1'b0, 16, ipv4(100, 4, 0, 0));
    look_around(PlaceVrf, 1'b0, 16, ipv4(101, 4, 0, 0));
    look_around(PlaceVrf, 1'b1, 16, ipv6_slot(1));

    // the depth-2 wide node kept wide with three results, its two-word result array rebuilt, then
    // rewritten as a leaf form with its two results inline and its result array given back
    occupancy_of(2, wide);
    occupancy_of(ResultIndex, results);
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 17, ipv4(102, 4, 0, 0)), StOk, "in_place_wide_kept");
    expect_words(2, wide, "wide S2 after the first delete from the depth-2 wide node");
    expect_words(ResultIndex, results, "result RAM after the first delete from the depth-2 wide node");
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 16, ipv4(102, 4, 0, 0)), StOk, "in_place_compact_form_leaf");
    expect_words(2, wide, "wide S2 after the second delete from the depth-2 wide node");
    expect_words(ResultIndex, results - 2, "result RAM after the second delete from the depth-2 wide node");
    look_around(PlaceVrf, 1'b0, 18, ipv4(102, 4, 0, 0));
    look_around(PlaceVrf, 1'b0, 17, ipv4(102, 4, 0, 0));
    look_around(PlaceVrf, 1'b0, 16, ipv4(102, 4, 0, 0));
    look_around(PlaceVrf, 1'b0, 15, ipv4(102, 4, 0, 0));
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 16, ipv4(100, 12, 0, 0)), StOk, "in_place_empty_leaf");
    kept_step(route_delete(id(), 1'b1, PlaceVrf, 16, ipv6_slot(3)), StOk, "in_place_ipv6");
    place_walk("after the deletes in place");

    // nothing held below the words left
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 16, ipv4(100, 4, 0, 0)), StNotFound, "in_place_not_found");
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 20, ipv4(100, 4, 16, 0)), StNotFound, "in_place_not_found");
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 17, ipv4(101, 4, 0, 0)), StNotFound, "in_place_not_found");
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 17, ipv4(102, 4, 0, 0)), StNotFound, "in_place_not_found");
    kept_step(route_delete(id(), 1'b0, PlaceVrf, 19, ipv4(102, 4, 0, 0)), StNotFound, "in_place_not_found");
    kept_step(route_delete(id(), 1'b1, PlaceVrf, 16, ipv6_slot(1)), StNotFound, "in_place_not_found");
    kept_step(route_delete(id(), 1'b1, PlaceVrf, 64, ipv6_slot(1) | (128'h1 << 64)), StNotFound,
              "in_place_not_found");

    // adds into and below the empty leaves, each rewriting the leaf's own word
    kept_step(route_add(id(), 1'b0, PlaceVrf, 16, ipv4(100, 4, 0, 0), 101), StOk, "add_into_empty_leaf");
    place_pool(PlaceVrf, 1'b0, 16, ipv4(100, 4, 0, 0));
    kept_step(route_add(id(), 1'b0, PlaceVrf, 22, ipv4(101, 4, 64, 0), 102), StOk, "add_below_empty_leaf");
    place_pool(PlaceVrf, 1'b0, 22, ipv4(101, 4, 64, 0));
    kept_step(route_add(id(), 1'b1, PlaceVrf, 30, ipv6_slot(2) | (128'h1 << 98), 103), StOk, "add_below_empty_leaf");
    place_pool(PlaceVrf, 1'b1, 30, ipv6_slot(2) | (128'h1 << 98));
    kept_step(route_add(id(), 1'b1, PlaceVrf, 64, ipv6_slot(1) | (128'h1 << 64), 104), StOk,
              "add_chain_below_empty_leaf");
    place_pool(PlaceVrf, 1'b1, 64, ipv6_slot(1) | (128'h1 << 64));
    look_around(PlaceVrf, 1'b0, 16, ipv4(100, 4, 0, 0));
    look_around(PlaceVrf, 1'b0, 22, ipv4(101, 4, 64, 0));
    look_around(PlaceVrf, 1'b1, 30, ipv6_slot(2) | (128'h1 << 98));
    look_around(PlaceVrf, 1'b1, 64, ipv6_slot(1) | (128'h1 << 64));
    place_walk("after the adds through the words left");

    // room in compact S2 from the two-tail nodes, whose deletes release their arrays there
    for (int p = 110; p < 118; p++)
      place_step(route_delete(id(), 1'b0, PlaceVrf, 16, ipv4(p, 4, 0, 0)), StOk, "", status);
    env.note($sformatf("compact S2 after the free phase: %s", free_space(CompactS2Index)));

    // node 103 down to its empty leaf and one tail, then the tail's delete finds the empty leaf beside it.
    // Words taken out between commands must have gone before the counts are read.
    kept_quiet();
    place_step(route_delete(id(), 1'b0, PlaceVrf, 16, ipv4(103, 12, 0, 0)), StOk, "", status);
    kept_quiet();
    occupancy_of(CompactS2Index, words);
    occupancy_of(1, wide);
    place_step(route_delete(id(), 1'b0, PlaceVrf, 16, ipv4(103, 8, 0, 0)), StOk, "", status);
    expect_words(CompactS2Index, words - 2, "after the delete beside the empty leaf");
    expect_words(1, wide - 1, "wide S1 after the delete beside the empty leaf");
    occupancy_of(CompactS2Index, after_compact);
    occupancy_of(1, after_wide);
    if (after_compact == words - 2 && after_wide == wide - 1) env.scenarios.hit("sibling_empty_leaf");
    look_around(PlaceVrf, 1'b0, 8, ipv4(103, 0, 0, 0));

    // the leaf form's two prefixes
    place_step(route_delete(id(), 1'b0, PlaceVrf, 15, ipv4(102, 4, 0, 0)), StOk, "", status);
    look_around(PlaceVrf, 1'b0, 15, ipv4(102, 4, 0, 0));
    place_step(route_delete(id(), 1'b0, PlaceVrf, 18, ipv4(102, 4, 0, 0)), StOk, "", status);
    look_around(PlaceVrf, 1'b0, 18, ipv4(102, 4, 0, 0));
    env.auto_lookups = 0;
    walk_check("after the free phase");
    fill_report("in place");
  endtask

  // result RAM: two wide nodes of 63 results, in pass 1 and pass 2, then root prefixes to the first
  // NO_MEMORY, then deletes that shrink the arrays of both wide nodes and of two 64-result root chunks

  localparam int MoveWideVrf = 450;

  typedef struct {
    string kind;
    int limit;
    held_route_t routes[$];
  } move_array_t;

  function logic [127:0] deep_base();
    return {32'h2001_0DB8, 32'h0000_0001, 64'b0};
  endfunction

  function void wide_routes(bit family, output held_route_t routes[$]);
    routes.delete();
    for (int h = 1; h < 64; h++) begin
      int l = $clog2(h + 1) - 1;
      int value = h - (1 << l);
      if (family)
        routes.push_back(held(MoveWideVrf, 1'b1, 68 + l, deep_base() | (128'(value) << (60 - l)), 1'b1, 0, h, 1'b0));
      else routes.push_back(held(MoveWideVrf, 1'b0, 8 + l, ipv4(7, value << (8 - l), 0, 0), 1'b1, 0, h, 1'b0));
    end
  endfunction

  // a delete alone, watching the result RAM's gap against its reserve while it runs
  task move_delete(route_t r, output int status, output bit drawn, output int looked);
    longint seen;
    drawn = 1'b0;
    looked = 0;
    env.send(route_delete(id(), r.family, r.vrf, r.len, r.prefix));
    seen = env.accepted;
    while ((env.cmd_queue.size() > 0 || env.cmd_active || env.sent.size() > 0) && !env.abort) begin
      env.wait_cycles(1);
      if (walker.port.alloc_value(ResultIndex, 0) < walker.port.alloc_value(ResultIndex, 5)) begin
        drawn = 1'b1;
        looked += int'(env.accepted - seen);
      end
      seen = env.accepted;
    end
    status = int'(env.last_completion[35:32]);
  endtask

  task test_delete_move_back();
    move_array_t arrays[$];
    move_array_t array;
    held_route_t routes[$];
    int rounds = plusarg_int("rounds", 16);
    int most[string];
    int moves = 0;
    int len;
    logic [127:0] prefix;
    fill_setup();

    wide_routes(1'b0, routes);
    foreach (routes[i]) fill_plan.push_back(routes[i]);
    wide_routes(1'b1, routes);
    foreach (routes[i]) fill_plan.push_back(routes[i]);
    for (int root = 0; root < 64; root++)
      for (int chunk = 0; chunk < 4; chunk++)
        for (int j = 0; j < 64; j++) begin
          int h = 64 * chunk + 1 + j;
          if (h < 2 || h > 255) continue;
          heap_route(h, 1'(root % 2), len, prefix);
          fill_plan.push_back(held(400 + root / 2, 1'(root % 2), len, prefix, 1'b1, 4 * root + chunk, j, 1'b1));
        end
    fill_to_no_memory(22, "move");
    if (env.abort) return;

    // both wide nodes, chunk 1 of the first ipv4 root and chunk 2 of the first ipv6 root
    for (int family = 0; family < 2; family++) begin
      routes.delete();
      foreach (fill_held[i])
        if (fill_held[i].key.vrf == MoveWideVrf && fill_held[i].key.family == 1'(family)) routes.push_back(fill_held[i]);
      array.kind = family == 0 ? "wide_node" : "wide_node_pass2";
      array.limit = 111;
      array.routes = routes;
      arrays.push_back(array);
    end
    routes.delete();
    foreach (fill_held[i]) if (fill_held[i].group == 1) routes.push_back(fill_held[i]);
    array.kind = "root_chunk";
    array.limit = 111;
    array.routes = routes;
    arrays.push_back(array);
    routes.delete();
    foreach (fill_held[i]) if (fill_held[i].group == 6) routes.push_back(fill_held[i]);
    array.kind = "root_chunk_ipv6";
    array.limit = 111;
    array.routes = routes;
    arrays.push_back(array);
    foreach (arrays[a]) begin
      if (arrays[a].routes.size() < 64 - (a < 2 ? 1 : 0))
        env.fail($sformatf("%s: %0d routes held at the first NO_MEMORY", arrays[a].kind, arrays[a].routes.size()));
      most[arrays[a].kind] = 0;
    end

    env.rate = 0.5;
    env.auto_lookups = 1 << 30;
    env.write(RegMaxUpdateSlots, 0);
    for (int round = 0; round < rounds && !env.abort; round++) begin
      foreach (arrays[a]) begin
        int k;
        held_route_t victim;
        int earlier;
        int count = arrays[a].routes.size();
        int status;
        bit drawn;
        int looked;
        logic [31:0] slots;
        if (count == 0) continue;
        occupancy_of(ResultIndex, earlier);
        k = env.range(0, count - 1);
        victim = arrays[a].routes[k];
        arrays[a].routes.delete(k);
        move_delete(victim.key, status, drawn, looked);
        quiet();
        if (status != StOk) begin
          env.fail($sformatf("%s delete %0d of round %0d completed %s, detail %0d: %s", arrays[a].kind, a, round,
                             status_name(status), int'(env.last_completion[47:40]), free_space(ResultIndex)));
          continue;
        end
        env.read(RegLastUpdateSlots, slots);
        if (int'(slots) > most[arrays[a].kind]) most[arrays[a].kind] = int'(slots);
        if (slots > 128 || int'(slots) > arrays[a].limit)
          env.fail($sformatf("%s: delete of one of %0d results counts %0d slots, over %0d", arrays[a].kind, count, slots,
                             arrays[a].limit));
        expect_words(ResultIndex, earlier - result_words(count) + result_words(count - 1),
                         $sformatf("%s after a delete from %0d results", arrays[a].kind, count));
        if (walker.port.alloc_value(ResultIndex, 0) < walker.port.alloc_value(ResultIndex, 5))
          env.fail($sformatf("%s: the gap holds less than the reserve after a delete: %s", arrays[a].kind,
                             free_space(ResultIndex)));
        if (drawn) begin
          moves++;
          env.scenarios.hit({"move_back_", arrays[a].kind});
          if (looked > 0) env.scenarios.hit("lookup_during_move");
        end
        look_around(victim.key.vrf, victim.key.family, victim.key.len, victim.key.prefix);
      end
    end
    foreach (most[kind]) figure({"delete_move_slots_", kind}, $sformatf("%0d", most[kind]), "128");
    env.note($sformatf("move: %0d deletes drew on the reserve and moved back", moves));
    move_parity(arrays[2]);
    env.auto_lookups = 0;
    walk_check("after the moves");
    fill_report("move");
  endtask

  // a bad word in the old array of a 64-result root chunk fails the delete with the tables unchanged
  task move_parity(move_array_t chunk);
    logic [1023:0] word;
    int root = vrf_entry_root(400, 1'b0);
    int bad;
    int earlier;
    int gap;
    int status;
    bit drawn;
    int looked;
    pnj_command c;
    if (env.abort || chunk.routes.size() < 2) return;
    env.auto_lookups = 0;
    settle();
    if (!backdoor_ready(400, 1'b0) || root < 0) begin
      env.fail("backdoor: no root word for vrf 400 ipv4");
      return;
    end
    void'(port.read_word(1, root, word));
    bad = int'(word[20+:20]) / 2 + 3;
    occupancy_of(ResultIndex, earlier);
    gap = walker.port.alloc_value(ResultIndex, 0);
    port.flip_bit(22, bad, 0);
    pnj_model_config(819, 1, 22);
    c = route_delete(id(), 1'b0, 400, chunk.routes[0].key.len, chunk.routes[0].key.prefix);
    c.expect_completion(StParity, 22);
    env.send(c);
    settle();
    pnj_model_config(819, 1, -1);
    port.flip_bit(22, bad, 0);
    expect_words(ResultIndex, earlier, "after the delete that failed PARITY");
    if (walker.port.alloc_value(ResultIndex, 0) != gap)
      env.fail($sformatf("the gap is %0d words after the delete that failed PARITY, %0d before",
                         walker.port.alloc_value(ResultIndex, 0), gap));
    else env.scenarios.hit("move_parity_unchanged");
    walk_check("after the delete that failed PARITY");

    env.auto_lookups = 1 << 30;
    move_delete(chunk.routes[0].key, status, drawn, looked);
    quiet();
    if (status != StOk) env.fail($sformatf("the delete after the PARITY completed %s", status_name(status)));
    else env.scenarios.hit("delete_after_parity");
    if (drawn) env.scenarios.hit("move_back_after_parity");
  endtask

  // compact S1: a root chunk of 64 tails emptied in place from below its top, then its top child's delete
  // cuts the whole array

  localparam int TrimVrf = 40;
  localparam int CompactS1 = 12;
  localparam int CompactS1Index = 11;

  function logic [127:0] trim_child(int p);
    return ipv4(p, 4, 0, 0);
  endfunction

  // a request of 63 words finds no block in compact S1
  function bit trim_no_room();
    int gap = walker.port.alloc_value(CompactS1Index, 0);
    int listed = walker.port.alloc_value(CompactS1Index, 10 + 62) + walker.port.alloc_value(CompactS1Index, 10 + 63);
    return gap < 63 && listed == 0 && walker.port.alloc_value(CompactS1Index, 7) == 0;
  endfunction

  function bit trim_root_word(output logic [1023:0] word);
    int root = vrf_entry_root(TrimVrf, 1'b0);
    if (root < 0) return 1'b0;
    return port.read_word(1, root, word);
  endfunction

  task test_delete_trim_end();
    int order[$];
    int held_count = 0;
    int words;
    int status;
    int most = 0;
    int limit = 1 + 63 + 1 + 11;
    int empty_words = 0;
    int base;
    logic [31:0] slots;
    logic [1023:0] word;
    fill_setup();

    // the chunk, its covering /2 in the root, then 40 helper chunks of tails in ten vrfs grown in turn
    fill_plan.push_back(held(TrimVrf, 1'b0, 2, ipv4(64, 0, 0, 0), 1'b0, 0, 0, 1'b0));
    for (int p = 64; p < 128; p++) fill_plan.push_back(held(TrimVrf, 1'b0, 16, trim_child(p), 1'b1, 1, p, 1'b0));
    for (int slot = 0; slot < 64; slot++)
      for (int chunk = 0; chunk < 40; chunk++)
        fill_plan.push_back(held(TrimVrf + 1 + chunk / 4, 1'b0, 16, trim_child(64 * (chunk % 4) + slot), 1'b1,
                                 2 + chunk, slot, 1'b1));
    fill_to_no_memory(CompactS1, "trim");
    if (env.abort) return;
    foreach (fill_held[i]) if (fill_held[i].key.vrf == TrimVrf) held_count++;
    if (held_count != 65) begin
      env.fail($sformatf("trim: %0d of the 65 routes of vrf %0d held at the first NO_MEMORY", held_count, TrimVrf));
      return;
    end
    if (!trim_no_room()) begin
      env.fail($sformatf("trim: compact S1 can still serve 63 words: %s", free_space(CompactS1Index)));
      return;
    end

    // traffic on the chunk's own addresses only
    env.pool.delete();
    pool_route(route(TrimVrf, 1'b0, 2, ipv4(64, 0, 0, 0)));
    for (int p = 64; p < 128; p++) pool_route(route(TrimVrf, 1'b0, 16, trim_child(p)));
    for (int p = 64; p < 127; p++) order.push_back(p);
    for (int k = order.size() - 1; k > 0; k--) begin
      int j = env.range(0, k);
      int swap = order[k];
      order[k] = order[j];
      order[j] = swap;
    end
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;

    // every child below the top, each left as an empty leaf
    foreach (order[i]) begin
      int ahead;
      if (env.abort) break;
      occupancy_of(CompactS1Index, ahead);
      issue(route_delete(id(), 1'b0, TrimVrf, 16, trim_child(order[i])), status);
      quiet();
      env.read(RegLastUpdateSlots, slots);
      if (int'(slots) > most) most = int'(slots);
      if (status != StOk)
        env.fail($sformatf("trim: delete of %0d.4.0.0/16 completed %s, detail %0d", order[i], status_name(status),
                           int'(env.last_completion[47:40])));
      else if (slots > 128) env.fail($sformatf("trim: delete of %0d.4.0.0/16 counts %0d slots", order[i], slots));
      expect_words(CompactS1Index, ahead, $sformatf("after the delete of %0d.4.0.0/16", order[i]));
      if (!trim_no_room())
        env.fail($sformatf("trim: compact S1 can serve 63 words after the delete of %0d.4.0.0/16: %s", order[i],
                           free_space(CompactS1Index)));
      look_around(TrimVrf, 1'b0, 16, trim_child(order[i]));

      // earlier children again, a few at a time
      if (i % 8 == 0)
        foreach (order[k]) if (k < i && k % 7 == i % 7) look_around(TrimVrf, 1'b0, 16, trim_child(order[k]));
    end
    figure("delete_trim_end_in_place_slots", $sformatf("%0d", most), "128");
    if (env.abort) return;

    // 63 empty leaves below the top tail, and the walker sees them
    env.auto_lookups = 0;
    settle();
    if (!trim_root_word(word)) begin
      env.fail($sformatf("backdoor: no root word for vrf %0d ipv4", TrimVrf));
      return;
    end
    base = int'(word[80 + 19 +: 19]);
    for (int k = 0; k < 63; k++) begin
      logic [1023:0] leaf;
      if (port.read_word(CompactS1, base + k, leaf) && leaf[48:0] == '0) empty_words++;
    end
    if (!port.read_word(CompactS1, base + 63, word) || word[48:47] != 2'd2 || empty_words != 63)
      env.fail($sformatf("trim: %0d of the 63 words below the top are empty leaves, the top word is of kind %0d",
                         empty_words, word[48:47]));
    else env.scenarios.hit("trim_end_empty_run");
    walk_check("with 63 empty leaves below the top child");
    if (walker.walk_empty_leaves != 63)
      env.fail($sformatf("trim: the walker finds %0d empty leaves, 63 expected", walker.walk_empty_leaves));

    // the top child takes the whole run with it
    env.auto_lookups = 1 << 30;
    occupancy_of(CompactS1Index, words);
    issue(route_delete(id(), 1'b0, TrimVrf, 16, trim_child(127)), status);
    quiet();
    env.read(RegLastUpdateSlots, slots);
    figure("delete_trim_end_slots", $sformatf("%0d", slots), "128");
    if (status != StOk)
      env.fail($sformatf("trim: delete of the top child completed %s, detail %0d", status_name(status),
                         int'(env.last_completion[47:40])));
    if (slots > 128 || int'(slots) > limit)
      env.fail($sformatf("trim: delete of the top child counts %0d slots, over %0d", slots, limit));
    expect_words(CompactS1Index, words - 64, "after the delete of the top child");
    for (int p = 64; p < 128; p++) look_around(TrimVrf, 1'b0, 16, trim_child(p));
    env.auto_lookups = 0;
    settle();
    occupancy_of(CompactS1Index, base);
    if (!trim_root_word(word) || word[743 + 64 +: 64] != '0 || word[487 + 64 +: 64] != '0 || word[80 + 19 +: 19] != '0)
      env.fail("trim: chunk 1 of the root word keeps children or a compact base after the top child's delete");
    else if (status == StOk && int'(slots) <= limit && base == words - 64) env.scenarios.hit("trim_end_whole_array");
    walk_check("after the trim");
    fill_report("trim");
  endtask

  // vrf 9: two ipv6 /62s, each a wide depth-10 node over 30 wide depth-11 nodes of a /70, a /71 and a /72.
  // Wide S1 is then filled with the /14s of alloc_churn_wide to the sixth NO_MEMORY, and four depth-11
  // nodes of each /62 are emptied. Lookups below them must neither recirculate nor stall.

  localparam int DeepVrf = 9;
  localparam int DeepPicked = 30;
  localparam int WideS1 = 2;

  // words of vrf 9 ipv6 at one depth and format in the last walk
  function int deep_count(int depth, bit wide);
    int stage = walker.stage_of(depth);
    int mem = wide ? walker.wide_mem(stage) : walker.compact_mem(stage);
    int count = 0;
    foreach (walker.walk_seen[i])
      if (walker.walk_seen[i].vrf == DeepVrf && walker.walk_seen[i].family && walker.walk_seen[i].depth == depth &&
          walker.walk_seen[i].mem == mem)
        count++;
    return count;
  endfunction

  // an ipv6 lookup of vrf 9 at a random address below one of the emptied /68s
  function lookup_item_t deep_item(logic [127:0] emptied[$]);
    logic [127:0] child = emptied[env.range(0, emptied.size() - 1)];
    return item_at(DeepVrf, 1'b1, child | (env.random128() & ~prefix_mask('1, 68, 1'b1)));
  endfunction

  task deep_engine_idle();
    logic [31:0] data;
    longint first = env.cycle;
    do env.read(RegStatus, data); while (data[1] && !env.abort && env.cycle - first < 100000);
    if (data[1]) env.fail($sformatf("STATUS.ENGINE_BUSY still set %0d cycles after the deletes", env.cycle - first));
  endtask

  // lookups of vrf 9 below the given /68s: one every 80 cycles on an idle block, each judged at 34 cycles,
  // then 776 in every 1,000 cycles for 20,000 cycles, which must leave STALL_CYCLES unchanged
  task deep_lookups(string name, string where, logic [127:0] below[$]);
    lookup_item_t items[$];
    bit plan[$];
    int expected[$];
    int most = 0;
    int left;
    logic [31:0] value;
    logic [31:0] stalls_before;
    logic [31:0] stalls_after;
    longint counted;

    // one lookup every 80 cycles on an idle block
    env.auto_lookups = 0;
    settle();
    deep_engine_idle();
    env.write(RegRecirculations, 0);
    env.rate = 0.0;
    for (int i = 0; i < 32; i++) begin
      items.push_back(deep_item(below));
      expected.push_back(34);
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
    figure({name, "_latency"}, $sformatf("%0d", most), "34");
    expect_latencies({"lookups below ", where}, expected);
    env.read(RegRecirculations, value);
    env.note($sformatf("%0d of the 32 lookups recirculated", value));

    // 776 lookups in every 1,000 cycles, evenly, for 20,000 cycles
    items.delete();
    plan.delete();
    for (int t = 0; t < 20000; t++) begin
      plan.push_back((776 * (t + 1)) / 1000 != (776 * t) / 1000);
      if (plan[$]) items.push_back(deep_item(below));
    end
    env.write(RegRecirculations, 0);
    env.latency_max = 0;
    env.latency_max_recirc = 0;
    env.read(RegStallCycles, stalls_before);
    counted = env.stall_cycles;
    foreach (items[i]) env.lookup(items[i]);
    env.req_plan = plan;
    while (env.req_plan.size() > 0 && !env.abort) env.wait_cycles(1);

    // requests that stalls pushed past the plan are not offered
    left = env.lookup_queue.size();
    env.lookup_queue.delete();
    env.tokens = 0;
    settle();
    env.read(RegStallCycles, stalls_after);
    counted = env.stall_cycles - counted;
    figure({name, "_stall_cycles"}, $sformatf("%0d", stalls_after - stalls_before), "0");
    env.read(RegRecirculations, value);
    env.note($sformatf("%0d lookups offered, %0d recirculated, %0d left unoffered, latency at most %0d",
                       items.size() - left, value, left, env.latency_max));
    if (stalls_after - stalls_before != 0 || counted != 0)
      env.fail($sformatf("%0d request stall cycles at 77.6%% of cycles below %s (testbench count %0d)",
                         stalls_after - stalls_before, where, counted));
  endtask

  // the /14s of alloc_churn_wide, one at a time, to the sixth NO_MEMORY
  task deep_wide_fill(string name);
    int index = walker.alloc_index(WideS1);
    int words;
    bit ready;
    churn_base = env.cpl_checked;
    while (churn_no_memory < 6 && !env.abort) begin
      churn_next(ready);
      if (ready && churn_pending.size() == 0 && churn_no_memory < 6) churn_send_add(churn_draw(1'b1));
    end
    if (env.abort) return;
    occupancy_of(index, words);
    figure({name, "_adds"}, $sformatf("%0d", churn_sent), "none");
    figure({name, "_wide_s1"}, $sformatf("%0d of %0d words (%0.1f%%)", words, alloc_depth(index),
                                         0.1 * real'(occupancy_percent(words, index))), "none");
    env.note($sformatf("first NO_MEMORY in memory %0d after %0d adds, %0d adds OK; wide S1 %s", churn_first_memory,
                       churn_first_commands, churn_adds_ok, free_space(index)));
  endtask

  task test_delete_depth11_recirc();
    route_t routes[$];
    logic [127:0] parents[2];
    logic [127:0] emptied[$];
    int index = walker.alloc_index(WideS1);
    int depth10;
    int depth11;
    int status;
    churn_setup(0);

    // 30 of the 64 /68s below each /62, each with a /70, a /71 and a /72, in increasing order
    for (int k = 0; k < 2; k++) begin
      int positions[$];
      do parents[k] = random_prefix(1'b1, 62); while (k == 1 && parents[1] == parents[0]);
      for (int p = 0; p < 64; p++) positions.push_back(p);
      for (int i = 63; i > 0; i--) begin
        int j = env.range(0, i);
        int swap = positions[i];
        positions[i] = positions[j];
        positions[j] = swap;
      end
      while (positions.size() > DeepPicked) void'(positions.pop_back());
      positions.sort();
      foreach (positions[i]) begin
        logic [127:0] child = parents[k] | (128'(positions[i]) << 60);
        for (int len = 70; len <= 72; len++) begin
          routes.push_back(route(DeepVrf, 1'b1, len, child | (env.random128() & ~prefix_mask('1, 68, 1'b1))));
          place_add(DeepVrf, 1'b1, len, routes[$].prefix);
        end
      end
    end
    quiet();
    place_walk("with the depth-11 nodes");
    depth10 = deep_count(10, 1'b1);
    depth11 = deep_count(11, 1'b1);
    if (depth10 != 2 || depth11 != 2 * DeepPicked) begin
      env.fail($sformatf("cannot run: vrf %0d holds %0d wide depth-10 and %0d wide depth-11 words, 2 and %0d expected",
                         DeepVrf, depth10, depth11, 2 * DeepPicked));
      return;
    end

    deep_wide_fill("delete_depth11_recirc");
    if (env.abort) return;

    // the 6th, 13th, 20th and 27th depth-11 node of each /62 emptied
    walker.port.clear_refusals();
    for (int k = 0; k < 2; k++)
      for (int n = 5; n < DeepPicked; n += 7) begin
        int first = 3 * (DeepPicked * k + n);
        logic [127:0] child = prefix_mask(routes[first].prefix, 68, 1'b1);
        bit all_ok = 1'b1;
        for (int r = first; r < first + 3; r++) begin
          place_step(route_delete(id(), 1'b1, DeepVrf, routes[r].len, routes[r].prefix), StOk, "", status);
          if (status != StOk) all_ok = 1'b0;
          look_around(DeepVrf, 1'b1, routes[r].len, routes[r].prefix);
        end
        if (all_ok && pnj_model_routes_under(DeepVrf, 1, 68, longint'(child[127:64]), longint'(child[63:0])) == 0)
          env.scenarios.hit("depth11_emptied");
        emptied.push_back(child);
      end
    env.note($sformatf("deletes: %0d allocations refused, %0d in wide S1; wide S1 %s", walker.port.refusal_value(-1),
                       walker.port.refusal_value(-100 - index), free_space(index)));
    place_walk("after the deletes");
    depth10 = deep_count(10, 1'b1);
    depth11 = deep_count(11, 1'b1);
    env.note($sformatf("after the deletes: %0d wide depth-11 words in vrf %0d, %0d in canonical shape", depth11,
                       DeepVrf, 2 * DeepPicked - emptied.size()));

    deep_lookups("delete_depth11_recirc", "the emptied depth-11 nodes", emptied);
    check_counters();
  endtask

  // compact S10 filled behind a depth-10 node of vrf 9 whose delete changes its format there. Vrf 10
  // holds a /50 whose /56s are wide depth-9 nodes over arrays of /64 tails in compact S10, grown in turn
  // to the first NO_MEMORY. The other /56s of that /50, and 64 /56s below a /50 in each of vrfs 11 to
  // 18, are depth-9 tails. A /64 below one of them makes it a chain over one new word of compact S10,
  // so those adds take the last single words until three in a row are refused.

  localparam int CompactS10 = 21;
  localparam int CompactS10Index = 20;
  localparam int TailFillVrf = 10;
  localparam int TailFillArrays = 34;
  localparam int TailSingleVrfs = 8;

  // a request of one word finds nothing in compact S10
  function bit s10_no_room();
    int listed = walker.port.alloc_value(CompactS10Index, 7);
    for (int k = 0; k <= MaxBlock; k++) listed += walker.port.alloc_value(CompactS10Index, 10 + k);
    return walker.port.alloc_value(CompactS10Index, 0) == 0 && listed == 0;
  endfunction

  // a route of length len below position p of the depth-10 node at node
  function logic [127:0] deep_route(logic [127:0] node, int p, int len);
    return prefix_mask(node | (128'(p) << 60) | (env.random128() & ~prefix_mask('1, 68, 1'b1)), len, 1'b1);
  endfunction

  task tail_fill(string name, output bit full);
    route_t bases[$];
    logic [127:0] block = random_prefix(1'b1, 50);
    int singles = 0;
    int refused = 0;
    int status;
    full = 1'b0;

    // depth-9 tails for the single words, in place before compact S10 fills
    for (int q = TailFillArrays; q < 64; q++) bases.push_back(route(TailFillVrf, 1'b1, 56, block | (128'(q) << 72)));
    for (int vrf = TailFillVrf + 1; vrf <= TailFillVrf + TailSingleVrfs; vrf++) begin
      logic [127:0] other = random_prefix(1'b1, 50);
      for (int q = 0; q < 64; q++) bases.push_back(route(vrf, 1'b1, 56, other | (128'(q) << 72)));
    end
    env.rate = 0.1;
    env.auto_lookups = 1 << 30;
    foreach (bases[i]) place_add(bases[i].vrf, 1'b1, 56, bases[i].prefix);
    quiet();

    // arrays of /64 tails, one word added to each in turn
    for (int slot = 0; slot < 64; slot++)
      for (int g = 0; g < TailFillArrays; g++) begin
        logic [127:0] prefix = block | (128'(g) << 72) | (128'(slot) << 66) | (128'(env.range(0, 3)) << 64);
        fill_plan.push_back(held(TailFillVrf, 1'b1, 64, prefix, 1'b1, g, slot, 1'b0));
      end
    fill_to_no_memory(CompactS10, name);
    if (env.abort) return;

    // the last single words
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    foreach (bases[i]) begin
      logic [127:0] prefix = bases[i].prefix | (128'(env.range(0, 255)) << 64);
      if (refused >= 3 || env.abort) break;
      issue(route_add(id(), 1'b1, bases[i].vrf, 64, prefix, random_result()), status);
      if (status == StOk) begin
        place_pool(bases[i].vrf, 1'b1, 64, prefix);
        singles++;
        refused = 0;
      end else if (status == StNoMemory && int'(env.last_completion[47:40]) == CompactS10) begin
        refused++;
      end
    end
    env.auto_lookups = 0;
    settle();
    figure({name, "_singles"}, $sformatf("%0d", singles), "none");
    env.note($sformatf("compact S10 topped up with %0d single words, %0d refused at the end: %s", singles, refused,
                       free_space(CompactS10Index)));
    if (!s10_no_room()) begin
      env.fail($sformatf("cannot run: compact S10 can still serve one word: %s", free_space(CompactS10Index)));
      return;
    end
    walk_check("with compact S10 full");
    full = 1'b1;
  endtask

  // the delete with compact S10 full, its refusals, and the words of vrf 9 that it leaves
  task tail_delete(route_t r, string scenario);
    int ahead;
    int after;
    int status;
    int refused;
    occupancy_of(CompactS10Index, ahead);
    walker.port.clear_refusals();
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    place_step(route_delete(id(), 1'b1, r.vrf, r.len, r.prefix), StOk, "", status);
    look_around(r.vrf, 1'b1, r.len, r.prefix);
    quiet();
    occupancy_of(CompactS10Index, after);
    refused = walker.port.refusal_value(-100 - CompactS10Index);
    env.note($sformatf("delete of %s: %0d allocations refused, %0d in compact S10, OCCUPANCY[%0d] %0d before and %0d after; compact S10 %s",
                       route_name(r), walker.port.refusal_value(-1), refused, CompactS10Index, ahead, after,
                       free_space(CompactS10Index)));
    if (status == StOk && refused > 0) env.scenarios.hit(scenario);
    place_walk("after the delete");
    env.note($sformatf("after the delete: vrf %0d holds %0d wide and %0d compact depth-10 words, %0d wide and %0d compact depth-11 words",
                       DeepVrf, deep_count(10, 1'b1), deep_count(10, 1'b0), deep_count(11, 1'b1),
                       deep_count(11, 1'b0)));
  endtask

  // d wide over two compact depth-11 children, and every node canonical
  function bit deep_shape();
    if (deep_count(10, 1'b1) == 1 && deep_count(11, 1'b0) == 2 && walker.walk_in_place == 0) return 1'b1;
    env.fail($sformatf("cannot run: vrf %0d holds %0d wide depth-10 and %0d compact depth-11 words, %0d in place, 1, 2 and 0 expected",
                       DeepVrf, deep_count(10, 1'b1), deep_count(11, 1'b0), walker.walk_in_place));
    return 1'b0;
  endfunction

  // d, a /62 of vrf 9, holds no prefix and has two tails, x with a /75 above y with an /80. Once the /75 is
  // deleted d is a tail of 18 bits in compact S10, which is full, and the in-place form cuts x off the top
  // of d's array and leaves d wide over y. The /60 keeps the depth-9 parent a chain. Without it the parent
  // would hold the /80 alone, 24 bits past its offset, and become that tail in place with no allocation.
  task test_delete_tail_collapse_recirc();
    logic [127:0] node;
    logic [127:0] below[$];
    route_t gone;
    route_t kept;
    int top;
    int low;
    bit full;
    fill_setup();

    node = random_prefix(1'b1, 62);
    top = env.range(1, 63);
    low = env.range(0, top - 1);
    gone = route(DeepVrf, 1'b1, 75, deep_route(node, top, 75));
    kept = route(DeepVrf, 1'b1, 80, deep_route(node, low, 80));
    below.push_back(prefix_mask(kept.prefix, 68, 1'b1));
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    place_add(DeepVrf, 1'b1, 60, prefix_mask(node, 60, 1'b1));
    place_add(DeepVrf, 1'b1, gone.len, gone.prefix);
    place_add(DeepVrf, 1'b1, kept.len, kept.prefix);
    quiet();
    place_walk("with the depth-10 node");
    if (!deep_shape()) return;
    tail_fill("delete_tail_collapse_recirc", full);
    if (!full) return;
    tail_delete(gone, "depth10_tail_refused");
    deep_lookups("delete_tail_collapse_recirc", "the last child of the depth-10 node", below);
    check_counters();
  endtask

  // d, a /62 of vrf 9, holds a /64 and has two compact children: x, a chain towards a /100, below y, a
  // tail with an /80. With the /100 deleted d is a chain in compact S10. With compact S10 full the
  // delete runs in place and leaves x as the empty leaf under the top word of d's array.
  task test_delete_refused_s10_recirc();
    logic [127:0] node;
    logic [127:0] below[$];
    route_t own;
    route_t gone;
    route_t kept;
    int low;
    int top;
    bit full;
    fill_setup();

    node = random_prefix(1'b1, 62);
    low = env.range(0, 62);
    top = env.range(low + 1, 63);
    own = route(DeepVrf, 1'b1, 64, prefix_mask(node | (env.random128() & ~prefix_mask('1, 62, 1'b1)), 64, 1'b1));
    gone = route(DeepVrf, 1'b1, 100, deep_route(node, low, 100));
    kept = route(DeepVrf, 1'b1, 80, deep_route(node, top, 80));
    below.push_back(prefix_mask(gone.prefix, 68, 1'b1));
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    place_add(DeepVrf, 1'b1, own.len, own.prefix);
    place_add(DeepVrf, 1'b1, gone.len, gone.prefix);
    place_add(DeepVrf, 1'b1, kept.len, kept.prefix);
    quiet();
    place_walk("with the depth-10 node");
    if (!deep_shape()) return;
    tail_fill("delete_refused_s10_recirc", full);
    if (!full) return;
    tail_delete(gone, "depth10_chain_refused");
    deep_lookups("delete_refused_s10_recirc", "the emptied depth-11 node", below);
    check_counters();
  endtask
