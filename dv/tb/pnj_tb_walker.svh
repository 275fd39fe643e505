class pnj_walker;
  pnj_env env;
  pnj_backdoor_port port;

  function new(pnj_env env, pnj_backdoor_port port);
    this.env = env;
    this.port = port;
  endfunction

  localparam int FmtWide = 0;
  localparam int FmtLeaf = 1;
  localparam int FmtChain = 2;
  localparam int FmtTail = 3;
  localparam int FmtRoot = 4;

  // a wide word with this bit set holds a compact word in bits 48:0
  localparam int CompactFormBit = WideWordWidth - 1;

  // vacant positions keep their words in the compact array when set
  localparam int VacantCompactBit = WideWordWidth - 2;

  typedef struct {
    int vrf;
    bit family;
    int depth;
    int mem;
    int addr;
    logic [127:0] path;
    int parent;
    int format;
    bit compact_form;
  } walk_item_t;

  typedef struct {
    int parent;
    int depth;
    int format;
    int own;
    int children;
    int total;
    int length_sum;
    bit in_place;
  } walk_node_t;

  // a vacant position: the node's depth, position and word, and the word the position keeps
  typedef struct {
    int vrf;
    bit family;
    int depth;
    int position;
    logic [127:0] path;
    int node_mem;
    int node_addr;
    bit compact;
    int mem;
    int addr;
  } walk_vacancy_t;

  int walk_words[NumMem];
  int walk_prefixes[2];
  int walk_nodes;
  int walk_wide_for_compact;
  int walk_in_place;
  int walk_empty_leaves;
  int walk_short_leaves;
  int walk_bare_chains;
  int walk_compact_forms;
  int walk_compact_form_kinds[4];
  int walk_vacant_nodes;
  int walk_errors;
  bit walk_claimed[longint];
  walk_item_t walk_queue[$];
  walk_item_t walk_seen[$];
  walk_node_t walk_tree[$];
  walk_vacancy_t walk_vacancies[$];
  logic [1023:0] walk_bad_words[$];

  function int stage_of(int depth);
    return depth <= 10 ? depth : depth - 10;
  endfunction

  function int wide_mem(int stage);
    return 1 + stage;
  endfunction

  function int compact_mem(int stage);
    return 11 + stage;
  endfunction

  function int offset_of(int depth);
    return depth == 0 ? 0 : 8 + 6 * (depth - 1);
  endfunction

  function int alloc_index(int mem);
    if (mem >= 1 && mem <= 22) return mem - 1;
    if (mem == 24) return 22;
    return -1;
  endfunction

  function int stored_width(int mem);
    if (mem == 1) return 1001;
    if (mem >= 2 && mem <= 11) return WideWordWidth + 2;
    if (mem >= 12 && mem <= 21) return 51;
    if (mem == 22 || mem == 24) return 32;
    return 0;
  endfunction

  function void walk_fail(string text);
    walk_errors++;
    env.fail({"walker: ", text});
  endfunction

  function bit walk_read(int mem, int addr, output logic [1023:0] word);
    if (!port.read_word(mem, addr, word)) begin
      walk_fail($sformatf("word %0d of memory %0d reads back with bad parity", addr, mem));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void claim(int mem, int addr, string what);
    longint key = (longint'(mem) << 32) | longint'(addr);
    if (walk_claimed.exists(key)) walk_fail($sformatf("word %0d of memory %0d reached twice (%s)", addr, mem, what));
    else begin
      walk_claimed[key] = 1'b1;
      walk_words[mem]++;
    end
  endfunction

  function void claim_range(int mem, int first, int count, string what);
    for (int i = 0; i < count; i++) claim(mem, first + i, what);
  endfunction

  // results are two to a word and arrays start at an even index
  function void claim_results(int base, int count, string what);
    if (count == 0) return;
    if (base[0]) walk_fail($sformatf("result array of %s starts at odd index %0d", what, base));
    for (int word = base >> 1; word <= (base + count - 1) >> 1; word++) claim(22, word, what);
  endfunction

  function int read_result(int index);
    logic [1023:0] word;
    if (!walk_read(22, index >> 1, word)) return -1;
    return index[0] ? int'(word[29:15]) : int'(word[14:0]);
  endfunction

  function int popcount_range(logic [255:0] bits, int from, int to);
    int n = 0;
    for (int i = from; i < to; i++) n += int'(bits[i]);
    return n;
  endfunction

  function void found_prefix(int vrf, bit family, int len, logic [127:0] value, int result, int node);
    int expected = pnj_model_route_find(vrf, family, len, longint'(value[127:64]), longint'(value[63:0]));
    walk_prefixes[family]++;
    if (node >= 0) begin
      walk_tree[node].own++;
      walk_tree[node].total++;
      walk_tree[node].length_sum += len;
    end
    if (expected != result)
      walk_fail($sformatf("vrf %0d %s /%0d %h holds result 0x%0h, model has %0s", vrf, family ? "ipv6" : "ipv4", len,
                          family ? value : {96'b0, value[31:0]}, result,
                          expected < 0 ? "no such route" : $sformatf("0x%0h", expected)));
  endfunction

  function logic [127:0] place(logic [127:0] path, bit family, int offset, int bits, int value);
    int width = family ? 128 : 32;
    logic [127:0] field = 128'(value);
    if (bits == 0) return path;
    return path | (field << (width - offset - bits));
  endfunction

  function void heap_prefix(int heap, output int len, output int value);
    len = $clog2(heap + 1) - 1;
    value = heap - (1 << len);
  endfunction

  function int new_node(int parent, int depth, int format);
    walk_node_t n;
    n.parent = parent;
    n.depth = depth;
    n.format = format;
    n.own = 0;
    n.children = 0;
    n.total = 0;
    n.length_sum = 0;
    n.in_place = 1'b0;
    walk_tree.push_back(n);
    if (parent >= 0) walk_tree[parent].children++;
    walk_nodes++;
    return walk_tree.size() - 1;
  endfunction

  function void enqueue(int vrf, bit family, int depth, int mem, int addr, logic [127:0] path, int parent);
    walk_item_t item;
    item.vrf = vrf;
    item.family = family;
    item.depth = depth;
    item.mem = mem;
    item.addr = addr;
    item.path = path;
    item.parent = parent;
    item.format = -1;
    item.compact_form = 1'b0;
    walk_queue.push_back(item);
  endfunction

  function void walk_root(int vrf, bit family, int addr);
    logic [1023:0] word;
    logic [255:0] child_map;
    logic [255:0] compact_map;
    logic [255:0] internal_map;
    int node;
    int len;
    int value;
    string what = $sformatf("root of vrf %0d %s", vrf, family ? "ipv6" : "ipv4");

    if (!walk_read(1, addr, word)) return;
    node = new_node(-1, 0, FmtRoot);
    child_map = word[998:743];
    compact_map = word[742:487];
    internal_map = {1'b0, word[486:232]};

    for (int c = 0; c < 4; c++) begin
      int wide_base = int'(word[156+19*c+:19]);
      int compact_base = int'(word[80+19*c+:19]);
      int result_base = int'(word[20*c+:20]);
      int wide_count = popcount_range(child_map & ~compact_map, 64 * c, 64 * c + 64);
      int compact_count = popcount_range(child_map & compact_map, 64 * c, 64 * c + 64);
      claim_range(wide_mem(1), wide_base, wide_count, what);
      claim_range(compact_mem(1), compact_base, compact_count, what);
      claim_results(result_base, popcount_range(internal_map, 64 * c, 64 * c + 64), what);
    end

    if (internal_map[0]) walk_fail({what, ": heap index 1 set in the root"});
    if ((compact_map & ~child_map) != '0) walk_fail({what, ": compact_map bit without a child, a vacant position in the root"});
    for (int h = 2; h < 256; h++) begin
      if (internal_map[h-1]) begin
        int c = (h - 1) >> 6;
        int index = int'(word[20*c+:20]) + popcount_range(internal_map, 64 * c, h - 1);
        heap_prefix(h, len, value);
        found_prefix(vrf, family, len, place('0, family, 0, len, value), read_result(index), node);
      end
    end
    for (int p = 0; p < 256; p++) begin
      if (child_map[p]) begin
        int c = p >> 6;
        int mem;
        int child;
        if (compact_map[p]) begin
          mem = compact_mem(1);
          child = int'(word[80+19*c+:19]) + popcount_range(child_map & compact_map, 64 * c, p);
        end else begin
          mem = wide_mem(1);
          child = int'(word[156+19*c+:19]) + popcount_range(child_map & ~compact_map, 64 * c, p);
        end
        enqueue(vrf, family, 1, mem, child, place('0, family, 0, 8, p), node);
      end
    end
  endfunction

  function void walk_node(walk_item_t item);
    logic [1023:0] word;
    int offset = offset_of(item.depth);
    int stage = stage_of(item.depth);
    int next = stage == 10 ? 1 : stage + 1;
    bit leaf_depth = item.family ? item.depth >= 20 : item.depth >= 5;
    bit is_compact = item.mem >= 12;
    bit compact_form = 1'b0;
    int seen;
    int node;
    int len;
    int value;
    string what = $sformatf("depth %0d node %0d of memory %0d", item.depth, item.addr, item.mem);

    if (!walk_read(item.mem, item.addr, word)) return;
    walk_seen.push_back(item);
    seen = walk_seen.size() - 1;

    // compact form: decoded below as the compact word it holds
    if (!is_compact && word[CompactFormBit]) begin
      compact_form = 1'b1;
      walk_compact_forms++;
      walk_seen[seen].compact_form = 1'b1;
      if (word[CompactFormBit-1:49] != '0)
        walk_fail($sformatf("%s: compact form with bits %0d:49 not 0", what, CompactFormBit - 1));
    end

    if (!is_compact && !compact_form) begin
      logic [63:0] child_map = word[248:185];
      logic [63:0] compact_map = word[184:121];
      logic [63:0] internal_map = {1'b0, word[120:58]};
      logic [63:0] vacant = compact_map & ~child_map;
      bit vacant_compact = word[VacantCompactBit];
      logic [63:0] compact_words = (child_map & compact_map) | (vacant_compact ? vacant : '0);
      logic [63:0] wide_words = (child_map & ~compact_map) | (vacant_compact ? '0 : vacant);
      int wide_base = int'(word[57:39]);
      int compact_base = int'(word[38:20]);
      int result_base = int'(word[19:0]);
      node = new_node(item.parent, item.depth, FmtWide);
      walk_seen[seen].format = FmtWide;
      if (leaf_depth && (child_map | compact_map) != 0) walk_fail({what, ": children or vacant positions below the last depth"});
      if (vacant_compact && vacant == 0) walk_fail({what, ": vacant_compact set with no vacant position"});
      claim_range(wide_mem(next), wide_base, popcount_range(256'(wide_words), 0, 64), what);
      claim_range(compact_mem(next), compact_base, popcount_range(256'(compact_words), 0, 64), what);
      claim_results(result_base, popcount_range(256'(internal_map), 0, 64), what);
      for (int h = 1; h < 64; h++) begin
        if (internal_map[h-1]) begin
          heap_prefix(h, len, value);
          found_prefix(item.vrf, item.family, offset + len, place(item.path, item.family, offset, len, value),
                       read_result(result_base + popcount_range(256'(internal_map), 0, h - 1)), node);
        end
      end
      if (leaf_depth) return;

      // a vacant position keeps its word, which is counted but never read
      if (vacant != 0) walk_vacant_nodes++;
      for (int p = 0; p < 64; p++) begin
        if (vacant[p]) begin
          walk_vacancy_t v;
          v.vrf = item.vrf;
          v.family = item.family;
          v.depth = item.depth;
          v.position = p;
          v.path = place(item.path, item.family, offset, 6, p);
          v.node_mem = item.mem;
          v.node_addr = item.addr;
          v.compact = vacant_compact;
          v.mem = vacant_compact ? compact_mem(next) : wide_mem(next);
          v.addr = vacant_compact ? compact_base + popcount_range(256'(compact_words), 0, p)
                                  : wide_base + popcount_range(256'(wide_words), 0, p);
          walk_vacancies.push_back(v);
        end else if (child_map[p]) begin
          if (compact_map[p])
            enqueue(item.vrf, item.family, item.depth + 1, compact_mem(next),
                    compact_base + popcount_range(256'(compact_words), 0, p),
                    place(item.path, item.family, offset, 6, p), node);
          else
            enqueue(item.vrf, item.family, item.depth + 1, wide_mem(next),
                    wide_base + popcount_range(256'(wide_words), 0, p),
                    place(item.path, item.family, offset, 6, p), node);
        end
      end
      return;
    end

    if (compact_form) walk_compact_form_kinds[word[48:47]]++;
    case (word[48:47])
      2'd0: begin
        node = new_node(item.parent, item.depth, FmtLeaf);
        walk_seen[seen].format = FmtLeaf;
        if (word[46:41] != 0) begin
          heap_prefix(int'(word[46:41]), len, value);
          found_prefix(item.vrf, item.family, offset + len, place(item.path, item.family, offset, len, value),
                       int'(word[40:26]), node);
        end
        if (word[25:20] != 0) begin
          heap_prefix(int'(word[25:20]), len, value);
          found_prefix(item.vrf, item.family, offset + len, place(item.path, item.family, offset, len, value),
                       int'(word[19:5]), node);
        end
      end
      2'd1: begin
        int child_mem = word[40] ? compact_mem(next) : wide_mem(next);
        node = new_node(item.parent, item.depth, FmtChain);
        walk_seen[seen].format = FmtChain;
        if (leaf_depth) walk_fail({what, ": chain at the last depth"});
        if (word[20:15] != 0) begin
          heap_prefix(int'(word[20:15]), len, value);
          found_prefix(item.vrf, item.family, offset + len, place(item.path, item.family, offset, len, value),
                       int'(word[14:0]), node);
        end
        claim(child_mem, int'(word[39:21]), what);
        if (!leaf_depth)
          enqueue(item.vrf, item.family, item.depth + 1, child_mem, int'(word[39:21]),
                  place(item.path, item.family, offset, 6, int'(word[46:41])), node);
      end
      2'd2: begin
        int tail_len = int'(word[46:42]);
        logic [23:0] bits = word[41:18];
        node = new_node(item.parent, item.depth, FmtTail);
        walk_seen[seen].format = FmtTail;
        if (tail_len > 24) walk_fail({what, ": tail longer than 24 bits"});
        else
          found_prefix(item.vrf, item.family, offset + tail_len,
                       place(item.path, item.family, offset, tail_len, tail_len == 0 ? 0 : int'(bits >> (24 - tail_len))),
                       int'(word[17:3]), node);
      end
      default: walk_fail({what, ": compact word of unknown kind"});
    endcase
  endfunction

  // canonical shape, bottom up over the nodes in walk order. A route delete run in place may leave a
  // wide node, a leaf with fewer than two prefixes or a chain without a prefix of its own, and every
  // node above such a word is taken as it stands.
  function void check_shapes();
    for (int i = walk_tree.size() - 1; i >= 0; i--) begin
      walk_node_t n = walk_tree[i];
      int expected;
      bit lenient;
      if (n.parent >= 0) begin
        walk_tree[n.parent].total += n.total;
        walk_tree[n.parent].length_sum += n.length_sum;
      end
      if (n.format == FmtRoot) continue;
      if (n.total == 0) expected = -1;
      else if (n.total == 1 && n.length_sum - offset_of(n.depth) <= 24) expected = FmtTail;
      else if (n.children == 0 && n.own == 2) expected = FmtLeaf;
      else if (n.children == 1 && n.own <= 1) expected = FmtChain;
      else expected = FmtWide;
      if (n.format == expected) continue;
      lenient = n.in_place || n.format == FmtWide || (n.format == FmtLeaf && n.own < 2) ||
                (n.format == FmtChain && n.own == 0);
      if (!lenient) begin
        if (expected < 0) walk_fail($sformatf("depth %0d node holds no prefix", n.depth));
        else
          walk_fail($sformatf("depth %0d node of format %0d, canonical format %0d (%0d prefixes, %0d own, %0d children)",
                              n.depth, n.format, expected, n.total, n.own, n.children));
        continue;
      end
      walk_in_place++;
      if (n.format == FmtWide) walk_wide_for_compact++;
      if (n.format == FmtLeaf && n.own == 0) walk_empty_leaves++;
      if (n.format == FmtLeaf && n.own == 1) walk_short_leaves++;
      if (n.format == FmtChain && n.own == 0) walk_bare_chains++;
      if (n.parent >= 0) walk_tree[n.parent].in_place = 1'b1;
    end
  endfunction

  // walks every table and returns the error count
  function int walk_tables();
    logic [1023:0] word;
    int readable = 0;
    walk_errors = 0;
    walk_nodes = 0;
    walk_wide_for_compact = 0;
    walk_in_place = 0;
    walk_empty_leaves = 0;
    walk_short_leaves = 0;
    walk_bare_chains = 0;
    walk_compact_forms = 0;
    walk_compact_form_kinds = '{0, 0, 0, 0};
    walk_vacant_nodes = 0;
    walk_vacancies.delete();
    walk_prefixes = '{0, 0};
    foreach (walk_words[i]) walk_words[i] = 0;
    walk_claimed.delete();
    walk_queue.delete();
    walk_seen.delete();
    walk_tree.delete();

    for (int entry = 0; entry < 2 * 4096; entry++) begin
      int vrf = entry >> 1;
      bit family = entry[0];
      if (!port.read_word(0, entry, word)) begin
        if (entry == 2 * 4096 - 1 && readable == 0) begin
          walk_fail("cannot run: every VRF entry reads back with bad parity through the backdoor");
          return walk_errors;
        end
        continue;
      end
      readable++;
      if (word[16]) found_prefix(vrf, family, 0, '0, int'(word[15:1]), -1);
      if (word[31]) begin
        claim(1, int'(word[30:17]), $sformatf("vrf %0d", vrf));
        walk_root(vrf, family, int'(word[30:17]));
      end
      while (walk_queue.size() > 0) walk_node(walk_queue.pop_front());
    end
    if (readable != 2 * 4096) walk_fail($sformatf("%0d VRF entries read back with bad parity", 2 * 4096 - readable));

    // ecmp member blocks
    for (int group = 0; group < 1024; group++) begin
      if (port.read_word(23, group, word) && word[22]) begin
        int count = int'(word[21:15]);
        int base = int'(word[14:0]);
        if (base[0]) walk_fail($sformatf("member block of group %0d starts at odd index", group));
        for (int w = base >> 1; w <= (base + count - 1) >> 1; w++) claim(24, w, $sformatf("group %0d", group));
      end
    end

    check_shapes();
    for (int family = 0; family < 2; family++)
      if (walk_prefixes[family] != pnj_model_route_count(-1, family))
        walk_fail($sformatf("%s: %0d routes in the tables, %0d in the model", family ? "ipv6" : "ipv4",
                            walk_prefixes[family], pnj_model_route_count(-1, family)));
    return walk_errors;
  endfunction

  // reachable words against OCCUPANCY; the block must have been idle for 200 cycles
  task check_occupancy();
    logic [31:0] value;
    for (int mem = 1; mem <= 24; mem++) begin
      int index = alloc_index(mem);
      if (index < 0) continue;
      env.read(RegOccupancy + 12'(4 * index), value);
      if (int'(value) != walk_words[mem])
        walk_fail($sformatf("OCCUPANCY[%0d] (memory %0d) reads %0d, %0d words reachable", index, mem, value,
                            walk_words[mem]));
    end
  endtask

  function int vacancy_total(bit compact);
    int total = 0;
    foreach (walk_vacancies[i]) if (walk_vacancies[i].compact == compact) total++;
    return total;
  endfunction

  // index in walk_vacancies of the vacant position on a prefix's path below the node at depth, or -1
  function int vacancy_at(int vrf, bit family, int depth, logic [127:0] prefix);
    foreach (walk_vacancies[i])
      if (walk_vacancies[i].vrf == vrf && walk_vacancies[i].family == family && walk_vacancies[i].depth == depth &&
          walk_vacancies[i].path == prefix_mask(prefix, offset_of(depth) + 6, family))
        return i;
    return -1;
  endfunction

  function real trie_bits();
    real bits = 0;
    for (int mem = 1; mem <= 22; mem++) bits += real'(walk_words[mem]) * real'(stored_width(mem));
    return bits;
  endfunction
endclass
