  // array copies in the trie and result stages

  pnj_copy_observer copy_watch;

  // a node array copy of n new words takes exactly n + 2 slots
  localparam int CopySpare = 2;

  // slot table items beside the copies: the walk of one pass or two, an allocation and a release
  // at most, the large-list items included
  localparam int WalkSlots = 2;
  localparam int AllocSlots = 6;
  localparam int ReleaseSlots = 13;

  function int copy_slots(int words);
    return words == 0 ? 0 : words + CopySpare;
  endfunction

  function void copy_watch_on();
    if (copy_watch != null) return;
    copy_watch = new(env);
    env.observers.push_back(copy_watch);
  endfunction

  function pnj_command staged(string stage, pnj_command c);
    c.name = $sformatf("[%s] %s", stage, c.name);
    c.expect_completion(StOk);
    return c;
  endfunction

  // one /16 below root position p makes a tail child, two make a wide one
  function logic [127:0] tail_prefix(int position, int second = 0);
    return {96'b0, 8'(position), second != 0 ? 8'h84 : 8'h04, 16'b0};
  endfunction

  // a /7 of root chunk 2 has heap index 128 + value, for values 1 to 64
  function logic [127:0] chunk2_prefix(int value);
    return {96'b0, 7'(value), 25'b0};
  endfunction

  // a /16 below depth-1 position c of a node at root position p
  function logic [127:0] node_child_prefix(int position, int child, int low = 0);
    return {96'b0, 8'(position), 6'(child), 2'(low), 16'b0};
  endfunction

  // arrays of one root chunk, from the root word
  typedef struct {
    int compact_base;
    int compact_count;
    int wide_base;
    int wide_count;
    int result_base;
    int result_count;
  } arrays_t;

  function bit chunk_arrays(int vrf, bit family, int chunk, output arrays_t a);
    logic [1023:0] word;
    logic [255:0] child_map;
    logic [255:0] compact_map;
    logic [255:0] internal_map;
    int root = vrf_entry_root(vrf, family);
    a = '{default: 0};
    if (root < 0 || !port.read_word(1, root, word)) return 1'b0;
    child_map = word[998:743];
    compact_map = word[742:487];
    internal_map = {1'b0, word[486:232]};
    a.compact_base = int'(word[80+19*chunk+:19]);
    a.wide_base = int'(word[156+19*chunk+:19]);
    a.result_base = int'(word[20*chunk+:20]);
    a.compact_count = walker.popcount_range(child_map & compact_map, 64 * chunk, 64 * chunk + 64);
    a.wide_count = walker.popcount_range(child_map & ~compact_map, 64 * chunk, 64 * chunk + 64);
    a.result_count = walker.popcount_range(internal_map, 64 * chunk, 64 * chunk + 64);
    return 1'b1;
  endfunction

  // arrays of the wide depth-1 node at root position p, and the node's own place
  function bit node_arrays(int vrf, bit family, int position, output arrays_t a, output int mem, output int addr);
    logic [1023:0] word;
    arrays_t root;
    logic [255:0] child_map;
    logic [255:0] compact_map;
    int chunk = position >> 6;
    a = '{default: 0};
    mem = -1;
    addr = -1;
    if (!chunk_arrays(vrf, family, chunk, root) || !port.read_word(1, vrf_entry_root(vrf, family), word)) return 1'b0;
    child_map = word[998:743];
    compact_map = word[742:487];
    if (!child_map[position] || compact_map[position]) return 1'b0;
    mem = 2;
    addr = root.wide_base + walker.popcount_range(child_map & ~compact_map, 64 * chunk, position);
    if (!port.read_word(mem, addr, word) || word[pnj_walker::CompactFormBit]) return 1'b0;
    a.compact_base = int'(word[38:20]);
    a.wide_base = int'(word[57:39]);
    a.result_base = int'(word[19:0]);
    a.compact_count = walker.popcount_range({192'b0, word[248:185] & word[184:121]}, 0, 64);
    a.wide_count = walker.popcount_range({192'b0, word[248:185] & ~word[184:121]}, 0, 64);
    a.result_count = walker.popcount_range({193'b0, word[120:58]}, 0, 64);
    return 1'b1;
  endfunction

  function int result_words(int results);
    return (results + 1) / 2;
  endfunction

  // lookups of a prefix, with its two edges one bit outside also kept as edge lookups
  function void look_edges(int vrf, bit family, int len, logic [127:0] prefix);
    logic [127:0] first = prefix_mask(prefix, len, family);
    logic [127:0] last = prefix_last(prefix, len, family);
    look_around(vrf, family, len, prefix);
    if (copy_watch == null) return;
    if (family ? first != 0 : first[31:0] != 0) copy_watch.add_edge(vrf, family, first - 1);
    if (family ? last != '1 : last[31:0] != 32'hFFFF_FFFF) copy_watch.add_edge(vrf, family, last + 1);
  endfunction

  function void pool_prefix(int vrf, bit family, int len, logic [127:0] prefix);
    logic [127:0] first = prefix_mask(prefix, len, family);
    logic [127:0] last = prefix_last(prefix, len, family);
    env.add_pool(12'(vrf), family, first);
    env.add_pool(12'(vrf), family, last);
    env.add_pool(12'(vrf), family, first | (env.random128() & ~prefix_mask('1, len, family) & {96'b0, 32'hFFFF_FFFF}));
    if (first[31:0] != 0) begin
      env.add_pool(12'(vrf), family, first - 1);
      if (copy_watch != null) copy_watch.add_edge(vrf, family, first - 1);
    end
    if (last[31:0] != 32'hFFFF_FFFF) begin
      env.add_pool(12'(vrf), family, last + 1);
      if (copy_watch != null) copy_watch.add_edge(vrf, family, last + 1);
    end
  endfunction

  // one command with lookups of the pool running until it completes, then an idle block
  task run_amid_lookups(pnj_command c);
    env.auto_lookups = 1 << 30;
    env.send(c);
    while ((env.cmd_queue.size() > 0 || env.cmd_active || env.sent.size() > 0) && !env.abort) env.wait_cycles(1);
    env.auto_lookups = 0;
    settle();
  endtask

  // LAST_UPDATE_SLOTS of the command just run, against the slot table: a walk slot, each node
  // array copy, other reads and FIFO writes (between fifo_least and fifo_most), the commit, and the
  // allocator's slots for the new blocks and the releases of the old ones
  task check_update_slots(string what, int copies[$], int fifo_least, int fifo_most, int allocations, int releases);
    logic [31:0] slots;
    int floor = 2 + fifo_least;
    int bound = WalkSlots + fifo_most + 1 + AllocSlots * allocations + ReleaseSlots * releases;
    foreach (copies[i]) begin
      floor += copy_slots(copies[i]);
      bound += copy_slots(copies[i]);
    end
    env.read(RegLastUpdateSlots, slots);
    env.note($sformatf("slots of %s: %0d, at least %0d and at most %0d by the slot table", what, slots, floor, bound));
    if (int'(slots) > bound) env.fail($sformatf("%s took %0d slots, over the %0d of the slot table", what, slots, bound));
    if (int'(slots) < floor)
      env.fail($sformatf("%s took %0d slots, fewer than the %0d of its walk, copies, reads, FIFO writes and commit", what,
                         slots, floor));
  endtask

  task check_most_slots(string name);
    logic [31:0] most;
    env.read(RegMaxUpdateSlots, most);
    figure($sformatf("max_update_slots_%s", name), $sformatf("%0d", most), "128");
    if (most > 128) env.fail($sformatf("MAX_UPDATE_SLOTS %0d over 128", most));
  endtask

  // deep ipv6 routes, whose lookups recirculate through S1 and S2 while copies run there
  task add_recirculating(int vrf);
    route_t deep[$];
    for (int i = 0; i < 2; i++) deep.push_back(route(vrf, 1'b1, 100, random_prefix(1'b1, 100)));
    add_routes(deep);
    foreach (deep[i])
      for (int k = 0; k < 8; k++) env.add_pool(12'(vrf), 1'b1, deep[i].prefix | (env.random128() & ~prefix_mask('1, 100, 1'b1)));
  endtask

  // 1. copies in one stage back to back

  task test_copy_back_to_back();
    int vrf = 21;
    int nodes[2] = '{10, 11};
    bit present[2][64];
    int trains = plusarg_int("trains", 4);
    int ops = plusarg_int("ops", 12);
    start();
    copy_watch_on();

    // two wide depth-1 nodes whose compact child arrays sit in compact S2
    foreach (nodes[k]) begin
      route_t routes[$];
      routes.push_back(route(vrf, 1'b0, 8, {96'b0, 8'(nodes[k]), 24'b0}));
      routes.push_back(route(vrf, 1'b0, 9, {96'b0, 8'(nodes[k]), 24'b0}));
      for (int c = 8; c <= 46; c += 2) begin
        routes.push_back(route(vrf, 1'b0, 16, node_child_prefix(nodes[k], c)));
        present[k][c] = 1'b1;
      end
      add_routes(routes);
      for (int c = 0; c < 64; c++) pool_prefix(vrf, 1'b0, 16, node_child_prefix(nodes[k], c));
    end
    add_recirculating(vrf);
    walk_check("with two nodes of 20 compact children");
    env.write(RegMaxUpdateSlots, 0);

    env.rate = 0.7;
    env.auto_lookups = 1 << 30;
    open_reset_window(8000);
    for (int train = 0; train < trains && !env.abort; train++) begin
      // a train goes out whole, so each update starts as the one before it completes
      for (int op = 0; op < ops; op++) begin
        int k = env.range(0, 1);
        int lowest = 64;
        int highest = -1;
        int held = 0;
        int child;
        bit add;
        pnj_command c;
        for (int p = 0; p < 64; p++)
          if (present[k][p]) begin
            if (lowest == 64) lowest = p;
            highest = p;
            held++;
          end
        add = held < 8 || (held < 40 && env.range(0, 1) == 1);
        case (env.range(0, 3))
          0: child = add ? lowest - 1 : lowest;
          1: child = add ? highest + 1 : highest;
          default: child = env.range(0, 63);
        endcase
        if (child < 0 || child > 63 || present[k][child] == add) begin
          do child = env.range(0, 63); while (present[k][child] == add);
        end
        if (add && child < lowest) env.scenarios.hit("copy_insert_first");
        if (add && child > highest) env.scenarios.hit("copy_insert_last");
        if (!add && child == lowest) env.scenarios.hit("copy_remove_first");
        if (!add && child == highest) env.scenarios.hit("copy_remove_last");
        c = add ? route_add(id(), 1'b0, vrf, 16, node_child_prefix(nodes[k], child), random_result())
                : route_delete(id(), 1'b0, vrf, 16, node_child_prefix(nodes[k], child));
        env.send(staged("s2", c));
        present[k][child] = add;
        look_edges(vrf, 1'b0, 16, node_child_prefix(nodes[k], child));
        if (child > 0) look_edges(vrf, 1'b0, 16, node_child_prefix(nodes[k], child - 1));
        if (child < 63) look_edges(vrf, 1'b0, 16, node_child_prefix(nodes[k], child + 1));
      end
      while ((env.cmd_queue.size() > 0 || env.cmd_active || env.sent.size() > 0) && !env.abort) env.wait_cycles(1);
      env.wait_cycles(env.range(50, 400));
    end
    close_reset_window();
    env.auto_lookups = 0;
    foreach (nodes[k]) for (int c = 0; c < 64; c++) look_edges(vrf, 1'b0, 16, node_child_prefix(nodes[k], c));
    walk_check("after the trains");
    check_most_slots("copy_back_to_back");
    check_counters();
  endtask

  // 2. copies in two stages, and two arrays of one stage in one update

  task test_copy_two_stages();
    int vrf = 22;
    int node = 12;
    route_t routes[$];
    string order[$];
    arrays_t prior;
    arrays_t later;
    int mem;
    int addr;
    bit s1_held[64];
    bit s2_held[64];
    bit result_held[64];
    start();
    copy_watch_on();

    // root chunk 0 with 8 tail and 4 wide children (S1), a depth-1 node at 12 with 8 tail and
    // 4 wide children (S2), and six /7s in root chunk 2 (result RAM)
    for (int p = 20; p < 28; p++) routes.push_back(route(vrf, 1'b0, 16, tail_prefix(p)));
    for (int p = 30; p < 34; p++) begin
      routes.push_back(route(vrf, 1'b0, 16, tail_prefix(p)));
      routes.push_back(route(vrf, 1'b0, 16, tail_prefix(p, 1)));
    end
    routes.push_back(route(vrf, 1'b0, 8, {96'b0, 8'(node), 24'b0}));
    routes.push_back(route(vrf, 1'b0, 9, {96'b0, 8'(node), 24'b0}));
    for (int c = 10; c < 18; c++) routes.push_back(route(vrf, 1'b0, 16, node_child_prefix(node, c)));
    for (int c = 20; c < 24; c++) begin
      routes.push_back(route(vrf, 1'b0, 14, node_child_prefix(node, c)));
      routes.push_back(route(vrf, 1'b0, 15, node_child_prefix(node, c)));
      routes.push_back(route(vrf, 1'b0, 15, node_child_prefix(node, c, 2)));
    end
    for (int v = 1; v <= 6; v++) routes.push_back(route(vrf, 1'b0, 7, chunk2_prefix(v)));
    add_routes(routes);
    foreach (routes[i]) pool_prefix(vrf, 1'b0, routes[i].len, routes[i].prefix);
    for (int p = 34; p < 42; p++) pool_prefix(vrf, 1'b0, 16, tail_prefix(p));
    for (int c = 24; c < 32; c++) pool_prefix(vrf, 1'b0, 16, node_child_prefix(node, c));
    for (int v = 7; v <= 12; v++) pool_prefix(vrf, 1'b0, 7, chunk2_prefix(v));
    add_recirculating(vrf);
    walk_check("with the arrays of S1, S2 and the result RAM");
    env.write(RegMaxUpdateSlots, 0);

    // a child that moves between the compact and wide arrays of its parent copies both
    for (int round = 0; round < 2; round++) begin
      if (!chunk_arrays(vrf, 1'b0, 0, prior)) env.fail("backdoor: no root word for the case's vrf");
      run_amid_lookups(staged("s1", route_add(id(), 1'b0, vrf, 8, {96'b0, 8'd20 + 8'(round), 24'b0}, random_result())));
      run_amid_lookups(staged("s1", route_add(id(), 1'b0, vrf, 9, {96'b0, 8'd20 + 8'(round), 24'b0}, random_result())));
      void'(chunk_arrays(vrf, 1'b0, 0, later));
      if (later.compact_count != prior.compact_count - 1 || later.wide_count != prior.wide_count + 1)
        env.fail($sformatf("root chunk 0 holds %0d compact and %0d wide children, expected %0d and %0d", later.compact_count,
                           later.wide_count, prior.compact_count - 1, prior.wide_count + 1));
      else env.scenarios.hit("copy_both_arrays_s1");
      check_update_slots("a chain of root chunk 0 turned wide", '{later.compact_count, later.wide_count}, 1, 4, 3, 2);
      run_amid_lookups(staged("s1", route_delete(id(), 1'b0, vrf, 9, {96'b0, 8'd20 + 8'(round), 24'b0})));
      void'(chunk_arrays(vrf, 1'b0, 0, later));
      if (later.compact_count != prior.compact_count || later.wide_count != prior.wide_count)
        env.fail($sformatf("root chunk 0 holds %0d compact and %0d wide children after the delete, expected %0d and %0d",
                           later.compact_count, later.wide_count, prior.compact_count, prior.wide_count));
      else env.scenarios.hit("copy_both_arrays_s1");
      check_update_slots("a wide child of root chunk 0 turned chain", '{later.compact_count, later.wide_count}, 0, 3, 2, 3);

      if (!node_arrays(vrf, 1'b0, node, prior, mem, addr)) env.fail("backdoor: the node at 12.0.0.0/8 is not wide");
      run_amid_lookups(staged("s2", route_add(id(), 1'b0, vrf, 14, node_child_prefix(node, 10 + round), random_result())));
      run_amid_lookups(staged("s2", route_add(id(), 1'b0, vrf, 15, node_child_prefix(node, 10 + round), random_result())));
      void'(node_arrays(vrf, 1'b0, node, later, mem, addr));
      if (later.compact_count != prior.compact_count - 1 || later.wide_count != prior.wide_count + 1)
        env.fail($sformatf("node 12.0.0.0/8 holds %0d compact and %0d wide children, expected %0d and %0d",
                           later.compact_count, later.wide_count, prior.compact_count - 1, prior.wide_count + 1));
      else env.scenarios.hit("copy_both_arrays_s2");
      check_update_slots("a leaf below 12.0.0.0/8 turned wide", '{later.compact_count, later.wide_count}, 2, 2, 3, 2);
      run_amid_lookups(staged("s2", route_delete(id(), 1'b0, vrf, 15, node_child_prefix(node, 10 + round))));
      void'(node_arrays(vrf, 1'b0, node, later, mem, addr));
      if (later.compact_count != prior.compact_count || later.wide_count != prior.wide_count)
        env.fail($sformatf("node 12.0.0.0/8 holds %0d compact and %0d wide children after the delete, expected %0d and %0d",
                           later.compact_count, later.wide_count, prior.compact_count, prior.wide_count));
      else env.scenarios.hit("copy_both_arrays_s2");
      check_update_slots("a wide child below 12.0.0.0/8 turned leaf", '{later.compact_count, later.wide_count}, 0, 0, 2, 3);
      run_amid_lookups(staged("s2", route_delete(id(), 1'b0, vrf, 14, node_child_prefix(node, 10 + round))));
    end
    walk_check("after the moves between arrays");

    // trains that switch between S1, S2 and the result RAM at every update, each update adding an
    // entry that its array lacks or removing one that it holds
    env.rate = 0.6;
    env.auto_lookups = 1 << 30;
    for (int train = 0; train < plusarg_int("trains", 6) && !env.abort; train++) begin
      order = '{"s1", "s2", "result", "s1", "result", "s2", "s1"};
      if (train % 2 == 1) order.reverse();
      foreach (order[i]) begin
        pnj_command c;
        int entry;
        if (order[i] == "s1") begin
          entry = env.range(34, 41);
          c = s1_held[entry] ? route_delete(id(), 1'b0, vrf, 16, tail_prefix(entry))
                             : route_add(id(), 1'b0, vrf, 16, tail_prefix(entry), random_result());
          s1_held[entry] = !s1_held[entry];
        end else if (order[i] == "s2") begin
          entry = env.range(24, 31);
          c = s2_held[entry] ? route_delete(id(), 1'b0, vrf, 16, node_child_prefix(node, entry))
                             : route_add(id(), 1'b0, vrf, 16, node_child_prefix(node, entry), random_result());
          s2_held[entry] = !s2_held[entry];
        end else begin
          entry = env.range(7, 12);
          c = result_held[entry] ? route_delete(id(), 1'b0, vrf, 7, chunk2_prefix(entry))
                                 : route_add(id(), 1'b0, vrf, 7, chunk2_prefix(entry), random_result());
          result_held[entry] = !result_held[entry];
        end
        env.send(staged(order[i], c));
      end
      while ((env.cmd_queue.size() > 0 || env.cmd_active || env.sent.size() > 0) && !env.abort) env.wait_cycles(1);
      env.wait_cycles(env.range(50, 300));
    end
    env.auto_lookups = 0;
    foreach (routes[i]) look_edges(vrf, 1'b0, routes[i].len, routes[i].prefix);
    walk_check("after the trains");
    check_most_slots("copy_two_stages");
    check_counters();
  endtask

  // 3. inserts and removes at both ends of arrays of 8 and 64 entries

  typedef struct {
    string kind;
    int vrf;
    int size;
    int chunk;
    int lowest;
    int highest;
  } copy_array_t;

  function int entries_of(string kind, arrays_t a);
    if (kind == "compact") return a.compact_count;
    if (kind == "wide") return a.wide_count;
    return a.result_count;
  endfunction

  function int words_of(string kind, arrays_t a);
    return kind == "result" ? result_words(a.result_count) : entries_of(kind, a);
  endfunction

  function int base_of(string kind, arrays_t a);
    if (kind == "compact") return a.compact_base;
    if (kind == "wide") return a.wide_base;
    return a.result_base >> 1;
  endfunction

  function route_t entry_route(copy_array_t array, int entry, int second = 0);
    if (array.kind == "result") return route(array.vrf, 1'b0, 7, chunk2_prefix(entry));
    return route(array.vrf, 1'b0, 16, tail_prefix(entry, second));
  endfunction

  // entries of the array below the entry's own place, from the root word
  function int rank_of(copy_array_t array, int entry);
    logic [1023:0] word;
    logic [255:0] child_map;
    logic [255:0] compact_map;
    int chunk = array.chunk;
    if (!port.read_word(1, vrf_entry_root(array.vrf, 1'b0), word)) return -1;
    child_map = word[998:743];
    compact_map = word[742:487];
    if (array.kind == "result") return walker.popcount_range({1'b0, word[486:232]}, 64 * chunk, 128 + entry - 1);
    if (array.kind == "wide") return walker.popcount_range(child_map & ~compact_map, 64 * chunk, entry);
    return walker.popcount_range(child_map & compact_map, 64 * chunk, entry);
  endfunction

  task array_look(copy_array_t array, int entry);
    route_t r = entry_route(array, entry);
    look_edges(r.vrf, r.family, r.len, r.prefix);
    if (array.kind == "wide") begin
      r = entry_route(array, entry, 1);
      look_edges(r.vrf, r.family, r.len, r.prefix);
    end
  endtask

  // an entry in or out, and the arrays and slots that it leaves
  task array_move(copy_array_t array, int entry, bit add, string move);
    arrays_t prior;
    arrays_t later;
    route_t r = entry_route(array, entry);
    route_t second = entry_route(array, entry, 1);
    int grow = add ? 1 : -1;
    int old_words;
    int rank = rank_of(array, entry);
    int lead = add ? rank + 1 : rank;
    string memory = "compact";
    string bank = "even";
    string what = $sformatf("%s at rank %0d of %s entry %0d in vrf %0d", add ? "insert" : "remove", rank, array.kind,
                            entry, array.vrf);
    if (array.kind == "result") memory = "result";
    if (!chunk_arrays(array.vrf, 1'b0, array.chunk, prior)) begin
      env.fail($sformatf("backdoor: no root word for vrf %0d", array.vrf));
      return;
    end
    old_words = words_of(array.kind, prior);

    // the copy order of a node array depends on the new words ahead of the first shifted one, modulo 4
    if (array.kind != "result") env.scenarios.hit($sformatf("copy_order_lead%0d_%s", lead % 4, add ? "insert" : "remove"));

    if (array.kind != "wide") begin
      int words;
      int no_copies[$];
      run_amid_lookups(add ? route_add(id(), 1'b0, r.vrf, r.len, r.prefix, random_result())
                           : route_delete(id(), 1'b0, r.vrf, r.len, r.prefix));
      void'(chunk_arrays(array.vrf, 1'b0, array.chunk, later));
      words = words_of(array.kind, later);
      // the old result array is read back and the new one written from the FIFO, a node array copied
      if (array.kind == "result")
        check_update_slots(what, no_copies, old_words + words, old_words + words, int'(words > 0), int'(old_words > 0));
      else check_update_slots(what, '{words}, 0, 0, int'(words > 0), int'(old_words > 0));
    end else if (add) begin
      // a tail first, then a second /16 turns it wide and moves it to the wide array
      run_amid_lookups(route_add(id(), 1'b0, r.vrf, r.len, r.prefix, random_result()));
      run_amid_lookups(route_add(id(), 1'b0, second.vrf, second.len, second.prefix, random_result()));
      void'(chunk_arrays(array.vrf, 1'b0, array.chunk, later));
      check_update_slots(what, '{later.compact_count, later.wide_count}, 2, 4, 3, 2);
    end else begin
      // the tail left behind goes into the compact array, or alone from the FIFO when there was none
      run_amid_lookups(route_delete(id(), 1'b0, second.vrf, second.len, second.prefix));
      void'(chunk_arrays(array.vrf, 1'b0, array.chunk, later));
      if (prior.compact_count == 0) check_update_slots(what, '{later.wide_count}, 1, 1, 2, 3);
      else check_update_slots(what, '{later.compact_count, later.wide_count}, 0, 0, 2, 3);
      run_amid_lookups(route_delete(id(), 1'b0, r.vrf, r.len, r.prefix));
    end

    if (entries_of(array.kind, later) != entries_of(array.kind, prior) + grow)
      env.fail($sformatf("%s leaves %0d entries, expected %0d", what, entries_of(array.kind, later),
                         entries_of(array.kind, prior) + grow));
    else env.scenarios.hit($sformatf("copy_%s_%0d_%s", array.kind, array.size, move));
    if (base_of(array.kind, prior) % 2 == 1) bank = "odd";
    if (add && old_words == 1) env.scenarios.hit($sformatf("copy_single_%s_%s", memory, bank));
    array_look(array, entry);
    if (entry > 0) array_look(array, entry - 1);
    array_look(array, entry + 1);
  endtask

  task array_build(copy_array_t array);
    route_t routes[$];
    for (int e = array.lowest; e <= array.highest; e++) begin
      routes.push_back(entry_route(array, e));
      if (array.kind == "wide") routes.push_back(entry_route(array, e, 1));
    end
    add_routes(routes);
    foreach (routes[i]) pool_prefix(array.vrf, 1'b0, routes[i].len, routes[i].prefix);
    if (array.lowest > 0) pool_prefix(array.vrf, 1'b0, entry_route(array, array.lowest - 1).len,
                                      entry_route(array, array.lowest - 1).prefix);
    pool_prefix(array.vrf, 1'b0, entry_route(array, array.highest + 1).len, entry_route(array, array.highest + 1).prefix);
    settle();
  endtask

  task array_ends(copy_array_t array);
    arrays_t a;
    env.pool.delete();
    array_build(array);
    if (!chunk_arrays(array.vrf, 1'b0, array.chunk, a) || entries_of(array.kind, a) != array.size) begin
      env.fail($sformatf("vrf %0d: the %s array holds %0d entries, %0d were added", array.vrf, array.kind,
                         entries_of(array.kind, a), array.size));
      return;
    end
    env.note($sformatf("vrf %0d: %s array of %0d entries at word %0d", array.vrf, array.kind, array.size,
                       base_of(array.kind, a)));
    if (array.size < 64) begin
      array_move(array, array.lowest - 1, 1'b1, "insert_first");
      array_move(array, array.lowest - 1, 1'b0, "remove_first");
      array_move(array, array.highest + 1, 1'b1, "insert_last");
      array_move(array, array.highest + 1, 1'b0, "remove_last");
    end
    if (array.size < 64 && array.kind != "result")
      for (int step = 1; step <= 2; step++) begin
        array_move(array, array.lowest + step, 1'b0, "remove_middle");
        array_move(array, array.lowest + step, 1'b1, "insert_middle");
      end
    array_move(array, array.lowest, 1'b0, "remove_first");
    array_move(array, array.lowest, 1'b1, "insert_first");
    array_move(array, array.highest, 1'b0, "remove_last");
    array_move(array, array.highest, 1'b1, "insert_last");
  endtask

  task test_copy_array_ends();
    copy_array_t arrays[$];
    copy_array_t array;
    start();
    copy_watch_on();
    env.rate = 0.6;
    env.write(RegMaxUpdateSlots, 0);

    // one-entry arrays first, while the single words of the fresh memories alternate in bank
    for (int i = 0; i < 4; i++) begin
      array = '{kind: "compact", vrf: 37 + i, size: 1, chunk: 1, lowest: 80, highest: 80};
      array_build(array);
      array_move(array, 79, 1'b1, "insert_first");
      array_move(array, 79, 1'b0, "remove_first");
      array = '{kind: "result", vrf: 37 + i, size: 1, chunk: 2, lowest: 5, highest: 5};
      array_build(array);
      array_move(array, 4, 1'b1, "insert_first");
      array_move(array, 4, 1'b0, "remove_first");
      array_move(array, 6, 1'b1, "insert_last");
      array_move(array, 6, 1'b0, "remove_last");
    end
    walk_check("after the one-entry arrays");

    arrays.push_back('{kind: "compact", vrf: 31, size: 8, chunk: 1, lowest: 66, highest: 73});
    arrays.push_back('{kind: "wide", vrf: 33, size: 8, chunk: 1, lowest: 66, highest: 73});
    arrays.push_back('{kind: "result", vrf: 35, size: 8, chunk: 2, lowest: 3, highest: 10});
    arrays.push_back('{kind: "compact", vrf: 32, size: 64, chunk: 1, lowest: 64, highest: 127});
    arrays.push_back('{kind: "wide", vrf: 34, size: 64, chunk: 1, lowest: 64, highest: 127});
    arrays.push_back('{kind: "result", vrf: 36, size: 64, chunk: 2, lowest: 1, highest: 64});
    foreach (arrays[i]) begin
      if (env.abort) break;
      array_ends(arrays[i]);
      walk_check($sformatf("after the ends of the %s array of %0d entries", arrays[i].kind, arrays[i].size));
    end
    check_most_slots("copy_array_ends");
    check_counters();
  endtask

  // 4. a copied word with bad parity

  // the root word of a vrf and every word of its three chunk arrays, as stored, by memory and address
  function void snapshot_tables(int vrf, output logic [1023:0] words[string]);
    int root = vrf_entry_root(vrf, 1'b0);
    logic [1023:0] word;
    arrays_t a;
    words.delete();
    if (root < 0) return;
    void'(port.read_word(1, root, word));
    words[$sformatf("root word %0d", root)] = word;
    for (int chunk = 0; chunk < 4; chunk++) begin
      void'(chunk_arrays(vrf, 1'b0, chunk, a));
      for (int i = 0; i < a.compact_count; i++) begin
        void'(port.read_word(12, a.compact_base + i, word));
        words[$sformatf("compact S1 word %0d", a.compact_base + i)] = word;
      end
      for (int i = 0; i < a.wide_count; i++) begin
        void'(port.read_word(2, a.wide_base + i, word));
        words[$sformatf("wide S1 word %0d", a.wide_base + i)] = word;
      end
      for (int i = 0; i < result_words(a.result_count); i++) begin
        void'(port.read_word(22, (a.result_base >> 1) + i, word));
        words[$sformatf("result word %0d", (a.result_base >> 1) + i)] = word;
      end
    end
  endfunction

  task copy_parity_case(string kind, int vrf, int mem, int chunk, int bad_entry, route_t update, bit add,
                        route_t bad_routes[$], int bad_limit);
    arrays_t a;
    int bad_word;
    int stored;
    int prior[NumAlloc];
    int later[NumAlloc];
    int looks = 12;
    int masked = kind == "result" ? 7 : 8;
    logic [1023:0] prior_words[string];
    logic [1023:0] later_words[string];
    address_t kept[$] = env.pool;
    pnj_command c;

    if (!chunk_arrays(vrf, 1'b0, chunk, a)) begin
      env.fail($sformatf("backdoor: no root word for vrf %0d", vrf));
      return;
    end
    bad_word = base_of(kind, a) + (kind == "result" ? bad_entry / 2 : bad_entry);
    stored = walker.stored_width(mem);
    env.note($sformatf("%s array of vrf %0d at word %0d, word %0d made bad", kind, vrf, base_of(kind, a), bad_word));
    settle();
    read_occupancy(prior);

    // no lookup of the pool reads the bad word, so that each one that does is counted
    env.pool.delete();
    foreach (kept[i]) begin
      bit reads_bad = 1'b0;
      foreach (bad_routes[j])
        if (prefix_mask(kept[i].addr, masked, 1'b0) == prefix_mask(bad_routes[j].prefix, masked, 1'b0)) reads_bad = 1'b1;
      if (!reads_bad) env.pool.push_back(kept[i]);
    end

    // the update copies the bad word and fails, with lookups of the good entries around it
    port.flip_bit(mem, bad_word, stored - 1);
    snapshot_tables(vrf, prior_words);
    pnj_model_config(819, 0, mem);
    c = add ? route_add(id(), 1'b0, update.vrf, update.len, update.prefix, random_result())
            : route_delete(id(), 1'b0, update.vrf, update.len, update.prefix);
    c.expect_completion(StParity, mem);
    run_amid_lookups(c);
    pnj_model_config(819, 0, -1);
    read_occupancy(later);
    foreach (prior[i])
      if (prior[i] != later[i]) env.fail($sformatf("OCCUPANCY[%0d] %0d before the failed update, %0d after", i, prior[i], later[i]));
    snapshot_tables(vrf, later_words);
    foreach (prior_words[key])
      if (!later_words.exists(key) || later_words[key] !== prior_words[key])
        env.fail($sformatf("%s changed by the failed update", key));
    if (later_words.num() != prior_words.num())
      env.fail($sformatf("%0d words reachable before the failed update, %0d after", prior_words.num(), later_words.num()));
    env.note($sformatf("root word and %0d array words of vrf %0d compared across the failed update", prior_words.num() - 1,
                       vrf));
    env.expect_reg(RegIrqStatus, 32'hA, "IRQ_STATUS after the failed update");
    env.write(RegIrqStatus, 32'hA);
    look_edges(update.vrf, 1'b0, update.len, update.prefix);

    // lookups that read the bad word
    foreach (bad_routes[i]) parity_lookups(vrf, 1'b0, bad_routes[i].prefix | 128'h0000_0101, looks, 1, bad_limit);
    settle();
    expect_parity_capture(mem, bad_word, looks * bad_routes.size());

    // rewritten, the word is copied by the same update
    port.flip_bit(mem, bad_word, stored - 1);
    walk_check($sformatf("with the %s word rewritten", kind));
    c = add ? route_add(id(), 1'b0, update.vrf, update.len, update.prefix, random_result())
            : route_delete(id(), 1'b0, update.vrf, update.len, update.prefix);
    c.expect_completion(StOk);
    run_amid_lookups(c);
    env.scenarios.hit("copy_parity_retry");
    foreach (bad_routes[i]) look_edges(vrf, 1'b0, bad_routes[i].len, bad_routes[i].prefix);
    look_edges(update.vrf, 1'b0, update.len, update.prefix);
    walk_check($sformatf("after the %s retry", kind));
    env.pool = kept;
  endtask

  task test_copy_parity();
    int vrf = 41;
    copy_array_t compact = '{kind: "compact", vrf: vrf, size: 8, chunk: 1, lowest: 66, highest: 73};
    copy_array_t wide = '{kind: "wide", vrf: vrf, size: 8, chunk: 3, lowest: 200, highest: 207};
    copy_array_t results = '{kind: "result", vrf: vrf, size: 8, chunk: 2, lowest: 3, highest: 10};
    start();
    copy_watch_on();
    env.rate = 0.5;
    env.write(RegIrqEnable, 32'h1);
    array_build(compact);
    array_build(wide);
    array_build(results);
    walk_check("with the three arrays");
    if (!backdoor_ready(vrf, 1'b0)) return;

    // a tail child at rank 4 of 8, met by an insert at the last rank
    copy_parity_case("compact", vrf, 12, 1, 4, entry_route(compact, 74), 1'b1, '{entry_route(compact, 70)}, 8);

    // a wide child at rank 3 of 8, met when the child at rank 6 turns back into a tail
    copy_parity_case("wide", vrf, 2, 3, 3, entry_route(wide, 206, 1), 1'b0,
                     '{entry_route(wide, 203), entry_route(wide, 203, 1)}, 8);

    // the result word of ranks 4 and 5, met by an insert at rank 0
    copy_parity_case("result", vrf, 22, 2, 4, entry_route(results, 2), 1'b1,
                     '{entry_route(results, 7), entry_route(results, 8)}, -1);
    check_counters();
  endtask

  task run_copy_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "copy_back_to_back": test_copy_back_to_back();
      "copy_two_stages": test_copy_two_stages();
      "copy_array_ends": test_copy_array_ends();
      "copy_parity": test_copy_parity();
      default: known = 1'b0;
    endcase
  endtask
