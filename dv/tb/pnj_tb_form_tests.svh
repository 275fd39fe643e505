  // route deletes run in place that leave a node of a wide slot as a compact form, with the compact RAM
  // of its stage full, then adds into the compact forms

  localparam int FormVrf = 9;
  localparam int FormRootVrf = 7;
  localparam int FormFillVrf = 10;
  localparam int FormFillArrays = 34;
  localparam int FormBaseVrfs = 8;

  // kind is tail, leaf, chain_high, chain_low or leaf_last, a depth-20 node of three prefixes. The node's word is
  // addr of memory mem, and a chain's kept child is at kept_addr of kept_mem.
  typedef struct {
    string kind;
    int vrf;
    bit family;
    int depth;
    logic [127:0] node;
    route_t own[$];
    route_t kept[$];
    route_t gone;
    bit gone_held;
    route_t other[$];
    int format;
    int child_words;
    int result_words;
    int mem;
    int addr;
    int kept_mem;
    int kept_addr;
  } form_node_t;

  form_node_t form_nodes[$];

  function string form_format_name(int format);
    case (format)
      pnj_walker::FmtWide: return "wide";
      pnj_walker::FmtLeaf: return "leaf";
      pnj_walker::FmtChain: return "chain";
      pnj_walker::FmtTail: return "tail";
      default: return "none";
    endcase
  endfunction

  function string form_word_name(int format, bit compact_form);
    string name = form_format_name(format);
    if (compact_form) return {name, " compact form"};
    return {name, " word"};
  endfunction

  function string form_name(int i);
    string prefix = $sformatf("%h", form_nodes[i].node);
    if (!form_nodes[i].family) prefix = $sformatf("%h", form_nodes[i].node[31:0]);
    return $sformatf("%s node %s/%0d of vrf %0d %s", form_nodes[i].kind, prefix, walker.offset_of(form_nodes[i].depth),
                     form_nodes[i].vrf, form_nodes[i].family ? "ipv6" : "ipv4");
  endfunction

  function logic [127:0] form_put(logic [127:0] prefix, bit family, int offset, int bits, int value);
    return walker.place(prefix, family, offset, bits, value);
  endfunction

  function logic [127:0] form_below(logic [127:0] prefix, bit family, int len);
    logic [127:0] address = prefix_mask(prefix, len, family) | (env.random128() & ~prefix_mask('1, len, family));
    if (!family) address[127:32] = '0;
    return address;
  endfunction

  // own prefix of the node, bits long past its offset
  function route_t form_own(form_node_t n, int bits);
    int offset = walker.offset_of(n.depth);
    return route(n.vrf, n.family, offset + bits, form_put(n.node, n.family, offset, bits, env.range(0, (1 << bits) - 1)));
  endfunction

  // route of length len below child position p of the node
  function route_t form_child(form_node_t n, int p, int len);
    int offset = walker.offset_of(n.depth);
    return route(n.vrf, n.family, len, form_below(form_put(n.node, n.family, offset, 6, p), n.family, offset + 6));
  endfunction

  // the node's routes and its delete: the tail keeps the lower of two children, the leaf its two prefixes,
  // and each chain one child of a two-word block with its own prefix
  function form_node_t form_build(string kind, int vrf, bit family, int depth, logic [127:0] node);
    form_node_t n;
    int offset = walker.offset_of(depth);
    int low = env.range(0, 62);
    int high = env.range(low + 1, 63);
    n.kind = kind;
    n.vrf = vrf;
    n.family = family;
    n.depth = depth;
    n.node = prefix_mask(node, offset, family);
    n.gone_held = 1'b1;
    n.mem = -1;
    n.addr = -1;
    n.kept_mem = -1;
    n.kept_addr = -1;
    case (kind)
      "tail": begin
        n.kept.push_back(form_child(n, low, offset + 12));
        n.gone = form_child(n, high, offset + 17);
        n.format = pnj_walker::FmtTail;
        n.child_words = 2;
        n.result_words = 0;
      end
      "leaf": begin
        n.own.push_back(form_own(n, 1));
        n.own.push_back(form_own(n, 2));
        n.gone = form_child(n, low, offset + 12);
        n.format = pnj_walker::FmtLeaf;
        n.child_words = 1;
        n.result_words = 1;
      end
      "chain_high": begin
        n.own.push_back(form_own(n, 1));
        n.kept.push_back(form_child(n, low, offset + 12));
        n.gone = form_child(n, high, offset + 17);
        n.format = pnj_walker::FmtChain;
        n.child_words = 1;
        n.result_words = 1;
      end
      "chain_low": begin
        n.own.push_back(form_own(n, 1));
        n.gone = form_child(n, low, offset + 17);
        n.kept.push_back(form_child(n, high, offset + 12));
        n.format = pnj_walker::FmtChain;
        n.child_words = 1;
        n.result_words = 1;
      end
      default: begin
        n.own.push_back(form_own(n, 1));
        n.own.push_back(form_own(n, 2));
        n.gone = form_own(n, 3);
        n.format = pnj_walker::FmtLeaf;
        n.child_words = 0;
        n.result_words = 2;
      end
    endcase
    return n;
  endfunction

  function bit form_same(route_t a, route_t b);
    return a.vrf == b.vrf && a.family == b.family && a.len == b.len && a.prefix == b.prefix;
  endfunction

  function void form_routes(form_node_t n, output route_t routes[$]);
    routes = {n.other, n.own, n.kept};
    if (n.gone_held) routes.push_back(n.gone);
  endfunction

  // four nodes of one wide parent at depth - 1, one of each kind, at positions from first_position on
  function void form_set(int vrf, bit family, int depth, logic [127:0] parent, int first_position);
    string kinds[4] = '{"tail", "leaf", "chain_high", "chain_low"};
    int positions[$];
    for (int p = 0; p < 64; p++) positions.push_back(p);
    for (int i = 63; i > 0; i--) begin
      int j = env.range(0, i);
      int swap = positions[i];
      positions[i] = positions[j];
      positions[j] = swap;
    end
    foreach (kinds[k])
      form_nodes.push_back(form_build(kinds[k], vrf, family, depth,
                                      form_put(parent, family, walker.offset_of(depth - 1), depth == 1 ? 8 : 6,
                                               first_position + positions[k])));
  endfunction

  // a node below a chain parent, which holds a prefix of its own
  function void form_under_chain(string kind, int vrf, bit family, int depth, logic [127:0] node);
    int parent_offset = walker.offset_of(depth - 1);
    form_node_t n = form_build(kind, vrf, family, depth, node);
    n.other.push_back(route(vrf, family, parent_offset + 2, form_put(prefix_mask(node, parent_offset, family), family,
                                                                    parent_offset, 2, env.range(0, 3))));
    form_nodes.push_back(n);
  endfunction

  task form_load();
    foreach (form_nodes[i]) begin
      route_t routes[$];
      form_routes(form_nodes[i], routes);
      foreach (routes[k]) place_add(routes[k].vrf, routes[k].family, routes[k].len, routes[k].prefix);
    end
    quiet();
  endtask

  // node of the last walk by its place in the trie, -1 when the walk did not reach it
  function int form_seen(int vrf, bit family, int depth, logic [127:0] prefix);
    logic [127:0] path = prefix_mask(prefix, walker.offset_of(depth), family);
    foreach (walker.walk_seen[k])
      if (walker.walk_seen[k].vrf == vrf && walker.walk_seen[k].family == family && walker.walk_seen[k].depth == depth &&
          walker.walk_seen[k].path == path)
        return k;
    return -1;
  endfunction

  // every node a wide word of its stage's wide RAM before the fill, with its kept child's word
  function bit form_slots();
    foreach (form_nodes[i]) begin
      int stage = walker.stage_of(form_nodes[i].depth);
      int k = form_seen(form_nodes[i].vrf, form_nodes[i].family, form_nodes[i].depth, form_nodes[i].node);
      if (k < 0 || walker.walk_seen[k].format != pnj_walker::FmtWide ||
          walker.walk_seen[k].mem != walker.wide_mem(stage)) begin
        env.fail($sformatf("cannot run: the %s is not a wide word of wide S%0d", form_name(i), stage));
        return 1'b0;
      end
      form_nodes[i].mem = walker.walk_seen[k].mem;
      form_nodes[i].addr = walker.walk_seen[k].addr;
      if (form_nodes[i].format == pnj_walker::FmtChain) begin
        k = form_seen(form_nodes[i].vrf, form_nodes[i].family, form_nodes[i].depth + 1, form_nodes[i].kept[0].prefix);
        if (k < 0) begin
          env.fail($sformatf("cannot run: the walk does not reach the kept child of the %s", form_name(i)));
          return 1'b0;
        end
        form_nodes[i].kept_mem = walker.walk_seen[k].mem;
        form_nodes[i].kept_addr = walker.walk_seen[k].addr;
      end
    end
    return 1'b1;
  endfunction

  // the node's word after a step: still its own wide slot, with the format and form expected
  function bit form_check(int i, int format, bit compact_form, string when);
    int k = form_seen(form_nodes[i].vrf, form_nodes[i].family, form_nodes[i].depth, form_nodes[i].node);
    if (k < 0) begin
      env.fail($sformatf("%s: the walk does not reach the %s", when, form_name(i)));
      return 1'b0;
    end
    if (walker.walk_seen[k].mem != form_nodes[i].mem || walker.walk_seen[k].addr != form_nodes[i].addr) begin
      env.fail($sformatf("%s: the %s moved from word %0d of memory %0d to word %0d of memory %0d", when, form_name(i),
                         form_nodes[i].addr, form_nodes[i].mem, walker.walk_seen[k].addr, walker.walk_seen[k].mem));
      return 1'b0;
    end
    if (walker.walk_seen[k].format != format || walker.walk_seen[k].compact_form != compact_form) begin
      env.fail($sformatf("%s: the %s is a %s, a %s expected", when, form_name(i),
                         form_word_name(walker.walk_seen[k].format, walker.walk_seen[k].compact_form),
                         form_word_name(format, compact_form)));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task form_idle();
    deep_engine_idle();
    env.wait_cycles(200);
  endtask

  function bit form_delta(int i, string memory, int index, int ahead[NumAlloc], int after[NumAlloc], int change,
                          string when);
    if (after[index] - ahead[index] == change) return 1'b1;
    env.fail($sformatf("%s below the %s: OCCUPANCY[%0d] (%s) went from %0d to %0d, a change of %0d expected", when,
                       form_name(i), index, memory, ahead[index], after[index], change));
    return 1'b0;
  endfunction

  // the delete leaves the node as a compact form in its own word, releases the words below it that it no longer
  // needs and its result array, and takes nothing from its stage's full compact RAM
  task form_delete(int i);
    int ahead[NumAlloc];
    int after[NumAlloc];
    int status;
    bit ok;
    form_node_t n = form_nodes[i];
    int stage = walker.stage_of(n.depth);
    int wide = walker.alloc_index(walker.wide_mem(stage));
    int compact = walker.alloc_index(walker.compact_mem(stage));
    int next = n.depth < 20 ? walker.alloc_index(walker.compact_mem(walker.stage_of(n.depth + 1))) : -1;
    string when = $sformatf("delete of /%0d", n.gone.len);

    read_occupancy(ahead);
    place_step(route_delete(id(), n.family, n.vrf, n.gone.len, n.gone.prefix), StOk, "", status);
    if (status == StOk) form_nodes[i].gone_held = 1'b0;
    form_idle();
    read_occupancy(after);
    place_walk($sformatf("after the delete below the %s", form_name(i)));
    ok = status == StOk;
    ok &= form_check(i, n.format, 1'b1, when);
    ok &= form_delta(i, "wide RAM of its stage", wide, ahead, after, 0, when);
    ok &= form_delta(i, "compact RAM of its stage", compact, ahead, after, 0, when);
    if (next >= 0) ok &= form_delta(i, "compact RAM of its children", next, ahead, after, -n.child_words, when);
    ok &= form_delta(i, "result RAM", ResultIndex, ahead, after, -n.result_words, when);
    if (n.format == pnj_walker::FmtChain) begin
      int k = form_seen(n.vrf, n.family, n.depth + 1, n.kept[0].prefix);
      if (k < 0 || walker.walk_seen[k].mem != n.kept_mem || walker.walk_seen[k].addr != n.kept_addr)
        env.fail($sformatf("%s: the kept child of the %s left word %0d of memory %0d", when, form_name(i), n.kept_addr,
                           n.kept_mem));
      else if (ok) env.scenarios.hit("compact_form_kept_child");
    end
    if (ok) env.scenarios.hit({"in_place_compact_form_", form_format_name(n.format)});
  endtask

  // an add into the compact form, which rewrites the node's own word whatever its new format
  task form_add(int i, route_t r, int format, bit compact_form, string scenario);
    int ahead[NumAlloc];
    int after[NumAlloc];
    int status;
    bit ok;
    route_t routes[$];
    int stage = walker.stage_of(form_nodes[i].depth);
    int wide = walker.alloc_index(walker.wide_mem(stage));
    int compact = walker.alloc_index(walker.compact_mem(stage));
    string when = $sformatf("add of /%0d", r.len);

    read_occupancy(ahead);
    place_step(route_add(id(), r.family, r.vrf, r.len, r.prefix, random_result()), StOk, "", status);
    if (status == StOk) begin
      bit known = 1'b0;
      place_pool(r.vrf, r.family, r.len, r.prefix);
      form_routes(form_nodes[i], routes);
      foreach (routes[k]) if (form_same(routes[k], r)) known = 1'b1;
      if (form_same(r, form_nodes[i].gone)) form_nodes[i].gone_held = 1'b1;
      else if (!known) form_nodes[i].other.push_back(r);
    end
    form_idle();
    read_occupancy(after);
    place_walk($sformatf("after the add into the %s", form_name(i)));
    ok = status == StOk;
    ok &= form_check(i, format, compact_form, when);
    ok &= form_delta(i, "wide RAM of its stage", wide, ahead, after, 0, when);
    ok &= form_delta(i, "compact RAM of its stage", compact, ahead, after, 0, when);
    if (ok) env.scenarios.hit(scenario);
    form_look(i);
  endtask

  // result replaced, then adds that keep the node compact and that make it wide
  task form_adds(int i);
    form_node_t n = form_nodes[i];
    case (n.kind)
      "tail": begin
        form_add(i, n.kept[0], pnj_walker::FmtTail, 1'b1, "add_compact_form_stays");
        form_add(i, form_own(n, 1), pnj_walker::FmtChain, 1'b1, "add_compact_form_stays");
        form_add(i, form_own(n, 2), pnj_walker::FmtWide, 1'b0, "add_compact_form_wide");
      end
      "chain_high": begin
        form_add(i, n.own[0], pnj_walker::FmtChain, 1'b1, "add_compact_form_stays");
        form_add(i, form_own(n, 2), pnj_walker::FmtWide, 1'b0, "add_compact_form_wide");
      end
      default: begin
        form_add(i, n.own[0], n.format, 1'b1, "add_compact_form_stays");
        form_add(i, n.gone, pnj_walker::FmtWide, 1'b0, "add_compact_form_wide");
      end
    endcase
  endtask

  // every route of the node at both edges, one bit past them and inside, the deleted one included, and
  // random addresses below the node
  function void form_look(int i);
    route_t routes[$];
    form_node_t n = form_nodes[i];
    int offset = walker.offset_of(n.depth);
    form_routes(n, routes);
    if (!n.gone_held) routes.push_back(n.gone);
    foreach (routes[k]) look_around(routes[k].vrf, routes[k].family, routes[k].len, routes[k].prefix);
    for (int k = 0; k < 4; k++) look(n.vrf, n.family, form_below(n.node, n.family, offset));
  endfunction

  // addresses below the deleted route's child and below the kept children, for the latency measure
  function void form_below_nodes(output address_t below[$]);
    below.delete();
    foreach (form_nodes[i]) begin
      form_node_t n = form_nodes[i];
      int offset = walker.offset_of(n.depth);
      route_t regions[$] = {n.gone, n.kept};
      foreach (regions[r])
        for (int k = 0; k < 4; k++) begin
          address_t a;
          a.vrf = 12'(n.vrf);
          a.family = n.family;
          a.addr = form_below(regions[r].prefix, n.family,
                              regions[r].len < offset + 6 ? regions[r].len : offset + 6);
          below.push_back(a);
        end
    end
  endfunction

  // lookups below the nodes: one every 80 cycles on an idle block, each taking 34 cycles, or 55 when the table
  // makes it recirculate, then 776 in every 1,000 cycles for 20,000 cycles, one in eight of them recirculating
  // by the table when there are such addresses, which must leave STALL_CYCLES unchanged
  task form_latency(string name);
    address_t below[$];
    address_t plain[$];
    address_t looping[$];
    lookup_item_t items[$];
    bit plan[$];
    int expected[$];
    int most = 0;
    int left;
    int requests = 0;
    int by_table = 0;
    int ready_percent = env.rsp_ready_percent;
    logic [31:0] value;
    logic [31:0] stalls_before;
    logic [31:0] stalls_after;
    longint counted;

    form_below_nodes(below);
    foreach (below[i])
      if (pnj_model_recirculates(int'(below[i].vrf), longint'(below[i].addr[127:64]), longint'(below[i].addr[63:0])) != 0 &&
          below[i].family)
        looping.push_back(below[i]);
      else plain.push_back(below[i]);
    if (plain.size() == 0) begin
      env.fail("cannot run: every address below the nodes recirculates by the table");
      return;
    end

    // one lookup every 80 cycles on an idle block
    env.auto_lookups = 0;
    settle();
    deep_engine_idle();
    env.rsp_ready_percent = 100;
    env.write(RegRecirculations, 0);
    env.rate = 0.0;
    for (int i = 0; i < 32; i++) begin
      address_t a = below[env.range(0, below.size() - 1)];
      items.push_back(item_at(int'(a.vrf), a.family, a.addr));
      expected.push_back(items[$].recirc ? 55 : 34);
    end
    for (int t = 0; t < 80 * 32; t++) plan.push_back(t % 80 == 0);
    env.latency_log.delete();
    env.keep_latency = 1'b1;
    foreach (items[i]) env.lookup(items[i]);
    env.req_plan = plan;
    settle();
    env.keep_latency = 1'b0;
    foreach (env.latency_log[i])
      if (i < items.size() && !items[i].recirc && env.latency_log[i] > most) most = env.latency_log[i];
    foreach (items[i]) if (items[i].recirc) by_table++;
    figure({name, "_latency"}, $sformatf("%0d", most), "34");
    expect_latencies("lookups below the compact forms", expected);
    env.read(RegRecirculations, value);
    env.note($sformatf("%0d of the 32 lookups recirculated, %0d by the table", value, by_table));

    // 776 lookups in every 1,000 cycles, evenly, for 20,000 cycles
    items.delete();
    plan.delete();
    for (int t = 0; t < 20000; t++) begin
      plan.push_back((776 * (t + 1)) / 1000 != (776 * t) / 1000);
      if (plan[$]) begin
        address_t a;
        if (looping.size() > 0 && requests % 8 == 7) a = looping[env.range(0, looping.size() - 1)];
        else a = plain[env.range(0, plain.size() - 1)];
        items.push_back(item_at(int'(a.vrf), a.family, a.addr));
        requests++;
      end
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
    env.rsp_ready_percent = ready_percent;
    env.read(RegStallCycles, stalls_after);
    counted = env.stall_cycles - counted;
    figure({name, "_stall_cycles"}, $sformatf("%0d", stalls_after - stalls_before), "0");
    env.read(RegRecirculations, value);
    env.note($sformatf("%0d lookups offered, %0d recirculated, %0d left unoffered, latency at most %0d", items.size() - left,
                       value, left, env.latency_max));
    if (stalls_after - stalls_before != 0 || counted != 0)
      env.fail($sformatf("%0d request stall cycles at 77.6%% of cycles below the compact forms (testbench count %0d)",
                         stalls_after - stalls_before, counted));
  endtask

  // a request of one word finds nothing in the memory of occupancy index
  function bit form_no_room(int index);
    int listed = walker.port.alloc_value(index, 7);
    for (int k = 0; k <= MaxBlock; k++) listed += walker.port.alloc_value(index, 10 + k);
    return walker.port.alloc_value(index, 0) == 0 && listed == 0;
  endfunction

  // the compact RAM of the stage of depth filled with depth tails. A block at depth - 2 of vrf 10 holds wide
  // nodes at depth - 1 over arrays of tails, grown in turn to the first NO_MEMORY. The block's other positions,
  // and 64 positions of a block in each of vrfs 11 to 18, hold tails at depth - 1. A route below one of them makes
  // it a chain over one new word, so those adds take the last single words until three in a row are refused.
  task form_fill(int depth, string name, output bit full);
    route_t bases[$];
    int mem = walker.compact_mem(walker.stage_of(depth));
    int index = walker.alloc_index(mem);
    int block_offset = walker.offset_of(depth - 2);
    int parent_offset = walker.offset_of(depth - 1);
    int offset = walker.offset_of(depth);
    logic [127:0] block = random_prefix(1'b1, block_offset);
    int singles = 0;
    int refused = 0;
    int status;
    full = 1'b0;

    // depth - 1 tails for the single words, in place before the fill
    for (int q = FormFillArrays; q < 64; q++)
      bases.push_back(route(FormFillVrf, 1'b1, parent_offset, form_put(block, 1'b1, block_offset, 6, q)));
    for (int vrf = FormFillVrf + 1; vrf <= FormFillVrf + FormBaseVrfs; vrf++) begin
      logic [127:0] other = random_prefix(1'b1, block_offset);
      for (int q = 0; q < 64; q++) bases.push_back(route(vrf, 1'b1, parent_offset, form_put(other, 1'b1, block_offset, 6, q)));
    end
    env.rate = 0.1;
    env.auto_lookups = 1 << 30;
    foreach (bases[i]) place_add(bases[i].vrf, 1'b1, bases[i].len, bases[i].prefix);
    quiet();

    // arrays of tails, one word added to each in turn
    for (int slot = 0; slot < 64; slot++)
      for (int g = 0; g < FormFillArrays; g++) begin
        logic [127:0] prefix = form_put(form_put(block, 1'b1, block_offset, 6, g), 1'b1, parent_offset, 6, slot);
        prefix = form_put(prefix, 1'b1, offset, 2, env.range(0, 3));
        fill_plan.push_back(held(FormFillVrf, 1'b1, offset + 2, prefix, 1'b1, g, slot, 1'b0));
      end
    fill_to_no_memory(mem, name);
    if (env.abort) return;

    // the last single words
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    foreach (bases[i]) begin
      logic [127:0] prefix = form_put(bases[i].prefix, 1'b1, parent_offset, 6, env.range(0, 63));
      if (refused >= 3 || env.abort) break;
      prefix = form_put(prefix, 1'b1, offset, 2, env.range(0, 3));
      issue(route_add(id(), 1'b1, bases[i].vrf, offset + 2, prefix, random_result()), status);
      if (status == StOk) begin
        place_pool(bases[i].vrf, 1'b1, offset + 2, prefix);
        singles++;
        refused = 0;
      end else if (status == StNoMemory && int'(env.last_completion[47:40]) == mem) begin
        refused++;
      end
    end
    env.auto_lookups = 0;
    settle();
    figure({name, "_singles"}, $sformatf("%0d", singles), "none");
    env.note($sformatf("memory %0d topped up with %0d single words, %0d refused at the end: %s", mem, singles, refused,
                       free_space(index)));
    if (!form_no_room(index)) begin
      env.fail($sformatf("cannot run: memory %0d can still serve one word: %s", mem, free_space(index)));
      return;
    end
    walk_check($sformatf("with memory %0d full", mem));
    full = 1'b1;
  endtask

  // the nodes loaded, the fill, the deletes, the lookups and the adds
  task form_run(string name, int depth);
    bit full;
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    form_load();
    place_walk("with the nodes");
    if (walker.walk_in_place != 0) begin
      env.fail($sformatf("cannot run: %0d words of the loaded tables are not in canonical shape", walker.walk_in_place));
      return;
    end
    if (!form_slots()) return;
    form_fill(depth, name, full);
    if (!full) return;
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    walker.port.clear_refusals();
    foreach (form_nodes[i]) begin
      if (env.abort) return;
      form_delete(i);
    end
    env.note($sformatf("deletes: %0d allocations refused", walker.port.refusal_value(-1)));
    foreach (form_nodes[i]) form_look(i);
    for (int k = 0; k < 16; k++) begin
      look(FormVrf, 1'b1, random_prefix(1'b1, 128));
      look(FormRootVrf, 1'b0, random_prefix(1'b0, 32));
    end
    form_latency(name);
    env.rate = 0.2;
    env.auto_lookups = 1 << 30;
    foreach (form_nodes[i]) begin
      if (env.abort) return;
      form_adds(i);
    end
    foreach (form_nodes[i]) form_look(i);
    env.auto_lookups = 0;
    walk_check("after the adds");
    check_counters();
  endtask

  // depth 10: four nodes of a wide depth-9 parent, a tail below a depth-9 chain and a depth-20 leaf, with
  // compact S10 full
  task test_delete_compact_form_depth10();
    logic [127:0] parent;
    logic [127:0] chain_parent;
    fill_setup();
    form_nodes.delete();
    parent = random_prefix(1'b1, 56);
    do chain_parent = random_prefix(1'b1, 56); while (chain_parent == parent);
    form_set(FormVrf, 1'b1, 10, parent, 0);
    form_under_chain("tail", FormVrf, 1'b1, 10, form_put(chain_parent, 1'b1, 56, 6, env.range(0, 63)));
    form_under_chain("leaf_last", FormVrf, 1'b1, 20, random_prefix(1'b1, 122));
    form_run("delete_compact_form_depth10", 10);
  endtask

  // depth 1 and depth 11 with compact S1 full: four ipv4 nodes in root chunk 1 beside two compact children, an
  // ipv6 depth-1 tail, and four nodes of a wide depth-10 parent
  task test_delete_compact_form_depth1_11();
    int positions[$];
    fill_setup();
    form_nodes.delete();
    form_set(FormRootVrf, 1'b0, 1, '0, 64);
    foreach (form_nodes[i]) positions.push_back(int'(form_nodes[i].node[31:24]));
    for (int k = 0; k < 2; k++) begin
      int p;
      do p = env.range(64, 127); while (p inside {positions});
      positions.push_back(p);
      form_nodes[k].other.push_back(route(FormRootVrf, 1'b0, 16, ipv4(p, env.range(0, 255), 0, 0)));
    end
    form_nodes.push_back(form_build("tail", FormRootVrf, 1'b1, 1, {8'(env.range(32, 63)), 120'b0}));
    form_set(FormVrf, 1'b1, 11, random_prefix(1'b1, 62), 0);
    form_run("delete_compact_form_depth1_11", 11);
  endtask

  // depth 5 with compact S5 full: four nodes of a wide depth-4 parent and a tail below a depth-4 chain
  task test_delete_compact_form_depth5();
    logic [127:0] parent;
    logic [127:0] chain_parent;
    fill_setup();
    form_nodes.delete();
    parent = random_prefix(1'b1, 26);
    do chain_parent = random_prefix(1'b1, 26); while (chain_parent == parent);
    form_set(FormVrf, 1'b1, 5, parent, 0);
    form_under_chain("tail", FormVrf, 1'b1, 5, form_put(chain_parent, 1'b1, 26, 6, env.range(0, 63)));
    form_run("delete_compact_form_depth5", 5);
  endtask
