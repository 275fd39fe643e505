// the bench keeps whole records and reads only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
package acl_tb_pkg;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  // memories, as the interface specification numbers them
  localparam int unsigned NumRanges = 4;
  localparam int unsigned NumLevels = 9;
  localparam int unsigned FirstMem = 32;
  localparam int unsigned ProtoMem = 68;
  localparam int unsigned DscpMem = 69;
  localparam int unsigned VectorMem = 70;
  localparam int unsigned ActionMem = 76;
  localparam int unsigned ValidMem = 77;
  localparam int unsigned NumMems = ValidMem - FirstMem + 1;
  localparam int unsigned MaxDepth = 1024;
  localparam int unsigned Latency = 23;
  localparam int unsigned Ring = 64;

  // rules and classes
  localparam int unsigned NumRules = 1024;
  localparam int unsigned MaxBounds = 511;
  localparam int unsigned NumClasses = 512;
  localparam int unsigned ClassBits = 9;
  localparam int unsigned RefBits = 11;

  typedef logic [127:0] value_t;
  typedef logic [1023:0] word_t;
  typedef logic [1024:0] stored_t;

  typedef struct {
    bit     present;
    bit     valid;
    bit     ipv6;
    value_t low[NumRanges];
    value_t high[NumRanges];
    bit     proto_any;
    int     protocol;
    bit     dscp_any;
    int     dscp;
    int     action;
  } rule_t;

  // one lookup's values, addresses already mapped into 128 bits
  typedef struct {
    value_t value[NumRanges];
    int     protocol;
    int     dscp;
  } probe_t;

  typedef struct {
    bit          hit;
    int          rule;
    int          action;
    bit          perr;
    perr_event_t fault;
  } answer_t;

  typedef struct {
    longint unsigned due;
    bit              slot;
    acl_result_t     acl;
    bit              ret_valid;
    mret_t           ret;
    bit              perr_valid;
    perr_event_t     perr;
  } expect_t;

  typedef struct {
    maint_op_t op;
    bit        has_data;
    int        data_mem;
    word_t     data;
    bit        pushed;
    bit        load;
  } pending_t;

  typedef struct {
    int unsigned mem;
    int unsigned addr;
    int unsigned position;
  } flip_t;

  // a word of a class vector held by a copy read, as the model sees it
  typedef struct {
    bit          valid;
    int unsigned addr;
    word_t       word;
    bit          bad;
  } copy_t;


  // The model of the unit's memories, the rule sets that fill them and the expected outputs.
  // Lookups are checked against the memories as the admitted slots left them, and, once a rule
  // set is loaded with good parity everywhere, against a first-match scan of its rules.
  class acl_bench;
    random_stream rng;
    int unsigned seed;
    longint unsigned cycle;
    int unsigned errors;
    string stage;

    // what the memories hold, as the slots admitted so far left them
    word_t model_word[NumMems][MaxDepth];
    bit model_bad[NumMems][MaxDepth];
    int unsigned bad_words;

    // what the current rule set needs them to hold
    word_t target_word[NumMems][MaxDepth];
    rule_t rules[NumRules];
    value_t bound_value[NumRanges][MaxBounds+1];
    int unsigned bound_count[NumRanges];
    int unsigned rank_class[NumRanges][MaxBounds+1];
    int unsigned proto_class[256];
    int unsigned dscp_class[64];
    bit table_loaded;
    bit vectors_edited;
    int unsigned load_writes;

    // rule set pools and boundary edges
    value_t prefix_pool[$];
    int unsigned variety;
    int unsigned port_pool[$];
    int unsigned edge_count[logic [129:0]];
    int unsigned distinct[NumRanges];

    // slots and write data
    pending_t pending[$];
    int unsigned credits[NumMems];
    int unsigned outstanding[NumMems];
    expect_t expectations[Ring];
    int unsigned next_mtag;
    int follow_rule;

    // the last two copy reads of each class vector, newest first, and the copy read admitted in the
    // cycle before, which no write of its word may follow at once
    copy_t copies[6][2];
    longint unsigned ahead_cycle;
    int unsigned ahead_mem;
    int unsigned ahead_addr;

    // backdoor requests
    flip_t flips[$];
    bit scribble_request;
    bit vector_request;
    int unsigned scribble_epoch;

    // counts
    int unsigned lookups;
    int unsigned hits;
    int unsigned scan_checks;
    int unsigned perr_lookups;
    int unsigned reads;
    int unsigned bad_reads;
    int unsigned writes;
    int unsigned resets;
    int unsigned first_cycle_lookups;
    int unsigned noise_slots;
    int unsigned copy_writes;
    int unsigned bit_writes;
    int unsigned bad_copies;
    int unsigned held_writes;
    int unsigned fault_kinds[4];
    int unsigned hit_ranges[4];
    int unsigned behind_write;

    function new(int unsigned seed_value);
      seed = seed_value;
      rng = new(mixed_seed(seed));
      cycle = 0;
      errors = 0;
      stage = "start";
      next_mtag = 0;
      follow_rule = -1;
      scribble_epoch = 0;
      scribble_request = 1'b0;
      lookups = 0;
      hits = 0;
      scan_checks = 0;
      perr_lookups = 0;
      reads = 0;
      bad_reads = 0;
      writes = 0;
      resets = 0;
      first_cycle_lookups = 0;
      noise_slots = 0;
      copy_writes = 0;
      bit_writes = 0;
      bad_copies = 0;
      held_writes = 0;
      behind_write = 0;
      vector_request = 1'b0;
      for (int i = 0; i < 4; i++) begin
        fault_kinds[i] = 0;
        hit_ranges[i]  = 0;
      end
      reset_model();
    endfunction

    function word_t rand1024();
      word_t word;
      for (int i = 0; i < 32; i++) word[32*i+:32] = rng.rand32();
      return word;
    endfunction

    // memory geometry
    function bit is_bound(int unsigned mem);
      return mem >= FirstMem && mem < ProtoMem;
    endfunction

    function int unsigned bound_field(int unsigned mem);
      return (mem - FirstMem) / NumLevels;
    endfunction

    function int unsigned bound_level(int unsigned mem);
      return (mem - FirstMem) % NumLevels;
    endfunction

    function int unsigned value_width(int unsigned field);
      return field < 2 ? 128 : 16;
    endfunction

    function int unsigned mem_width(int unsigned mem);
      if (is_bound(mem)) return value_width(bound_field(mem)) + 1 + RefBits + ClassBits;
      if (mem == ProtoMem || mem == DscpMem) return ClassBits;
      if (mem >= VectorMem && mem < ActionMem) return 1024;
      if (mem == ActionMem) return 8;
      return 1;
    endfunction

    function int unsigned mem_depth(int unsigned mem);
      if (is_bound(mem)) return 1 << bound_level(mem);
      if (mem == ProtoMem) return 256;
      if (mem == DscpMem) return 64;
      if (mem == VectorMem + 4) return 256;
      if (mem == VectorMem + 5) return 64;
      if (mem >= VectorMem && mem < ActionMem) return NumClasses;
      return NumRules;
    endfunction

    // the protocol, dscp and action tables are written by maintenance slots but never read
    function bit readable(int unsigned mem);
      return mem != ProtoMem && mem != DscpMem && mem != ActionMem;
    endfunction

    function int unsigned random_readable();
      int unsigned mem;
      do mem = rng.pick(FirstMem, ValidMem); while (!readable(mem));
      return mem;
    endfunction

    function bit is_vector(int unsigned mem);
      return mem >= VectorMem && mem < ActionMem;
    endfunction

    // write-data fifo depths, as the architecture gives them; a class vector has none
    function int unsigned credit_depth(int unsigned mem);
      if (is_bound(mem) && bound_level(mem) == NumLevels - 1) return 12;
      if (is_bound(mem) && bound_level(mem) == NumLevels - 2) return 6;
      if (mem == ProtoMem || mem == DscpMem) return 32;
      if (is_vector(mem)) return 0;
      return 4;
    endfunction

    function int unsigned level_mem(int unsigned field, int unsigned level);
      return FirstMem + NumLevels * field + level;
    endfunction

    function value_t field_top(int unsigned field);
      return field < 2 ? '1 : value_t'(16'hffff);
    endfunction

    // boundary word: unused, reference count, class, value
    function word_t bound_word(int unsigned field, bit unused, int unsigned refs,
                               int unsigned class_id, value_t value);
      int unsigned width = value_width(field);
      word_t word = '0;
      if (width == 128) word[127:0] = value;
      else word[15:0] = value[15:0];
      word[width+:ClassBits] = ClassBits'(class_id);
      word[width+ClassBits+:RefBits] = RefBits'(refs);
      word[width+ClassBits+RefBits] = unused;
      return word;
    endfunction

    function void fail(string what);
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d (%s): %s", cycle, stage, what);
    endfunction

    // backdoor: random array contents and flipped bits, for every ram of the unit
    function stored_t scribble_word(int unsigned mem, int unsigned addr);
      stored_t word;
      longint unsigned state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 32)
          ^ (longint'(scribble_epoch) << 20) ^ (longint'(mem) << 12) ^ longint'(addr);
      for (int i = 0; i < 17; i++) begin
        state += 64'h9E37_79B9_7F4A_7C15;
        word[64*i+:64] = (state ^ (state >> 31)) * 64'hBF58_476D_1CE4_E5B9;
      end
      return word;
    endfunction

    // model of the memories
    function void model_clear();
      for (int unsigned m = 0; m < NumMems; m++) begin
        for (int unsigned a = 0; a < MaxDepth; a++) begin
          model_word[m][a] = '0;
          model_bad[m][a]  = 1'b0;
        end
      end
      for (int unsigned field = 0; field < NumRanges; field++) begin
        for (int unsigned level = 0; level < NumLevels; level++) begin
          for (int unsigned a = 0; a < (1 << level); a++) begin
            model_word[level_mem(field, level)-FirstMem][a] = bound_word(field, 1'b1, 0, 0, '0);
          end
        end
      end
      bad_words = 0;
    endfunction

    function void model_write(int unsigned mem, int unsigned addr, word_t data, bit bad = 1'b0);
      int unsigned width = mem_width(mem);
      word_t mask = (width == 1024) ? '1 : ((word_t'(1) << width) - 1'b1);
      if (model_bad[mem-FirstMem][addr]) bad_words--;
      model_word[mem-FirstMem][addr] = data & mask;
      model_bad[mem-FirstMem][addr]  = bad;
      if (bad) bad_words++;
    endfunction

    // a bit flip in the stored word, the parity bit at position width included
    function void model_flip(int unsigned mem, int unsigned addr, int unsigned position);
      if (position < mem_width(mem)) begin
        model_word[mem-FirstMem][addr][position] = !model_word[mem-FirstMem][addr][position];
      end
      model_bad[mem-FirstMem][addr] = !model_bad[mem-FirstMem][addr];
      if (model_bad[mem-FirstMem][addr]) bad_words++;
      else bad_words--;
    endfunction

    // answer of the tables as the model holds them: the level tree of each range field, the
    // direct tables, the vectors, the valid bits and the action, with the lowest bad memory
    function answer_t model_answer(probe_t probe);
      answer_t answer;
      int unsigned class_id[6];
      int unsigned index;
      int unsigned mem;
      int unsigned width;
      word_t word;
      value_t boundary;
      bit right;
      word_t match;

      answer = '{hit: 1'b0, rule: 0, action: 0, perr: 1'b0, fault: '0};
      for (int unsigned field = 0; field < NumRanges; field++) begin
        width = value_width(field);
        index = 0;
        class_id[field] = 0;
        for (int unsigned level = 0; level < NumLevels; level++) begin
          mem  = level_mem(field, level);
          word = model_word[mem-FirstMem][index];
          if (model_bad[mem-FirstMem][index]) note_fault(answer, mem, index);
          boundary = (width == 128) ? word[127:0] : value_t'(word[15:0]);
          right = !word[width+ClassBits+RefBits] && (probe.value[field] >= boundary);
          if (right) class_id[field] = int'(word[width+:ClassBits]);
          index = 2 * index + int'(right);
        end
      end
      word = model_word[ProtoMem-FirstMem][probe.protocol];
      if (model_bad[ProtoMem-FirstMem][probe.protocol])
        note_fault(answer, ProtoMem, probe.protocol);
      class_id[4] = int'(word[ClassBits-1:0]);
      word = model_word[DscpMem-FirstMem][probe.dscp];
      if (model_bad[DscpMem-FirstMem][probe.dscp]) note_fault(answer, DscpMem, probe.dscp);
      class_id[5] = int'(word[ClassBits-1:0]);

      match = '0;
      for (int unsigned r = 0; r < NumRules; r++) match[r] = model_word[ValidMem-FirstMem][r][0];
      for (int unsigned field = 0; field < 6; field++) begin
        mem   = VectorMem + field;
        index = class_id[field] % mem_depth(mem);
        if (model_bad[mem-FirstMem][index]) note_fault(answer, mem, index);
        match &= model_word[mem-FirstMem][index];
      end
      for (int r = NumRules - 1; r >= 0; r--) begin
        if (match[r]) begin
          answer.hit  = 1'b1;
          answer.rule = r;
        end
      end
      if (answer.hit && !answer.perr) begin
        if (model_bad[ActionMem-FirstMem][answer.rule]) note_fault(answer, ActionMem, answer.rule);
        answer.action = int'(model_word[ActionMem-FirstMem][answer.rule][7:0]);
      end
      if (answer.perr) begin
        answer.hit = 1'b0;
        answer.rule = 0;
        answer.action = 0;
      end
      return answer;
    endfunction

    function void note_fault(inout answer_t answer, input int unsigned mem,
                             input int unsigned addr);
      if (!answer.perr || mem < answer.fault.mem) begin
        answer.perr = 1'b1;
        answer.fault.valid = 1'b1;
        answer.fault.mem = mem_id_t'(mem);
        answer.fault.addr = ptr_t'(addr);
      end
    endfunction

    // the rule set scanned in index order for the first valid rule that matches
    function answer_t scan_answer(probe_t probe);
      answer_t answer = '{hit: 1'b0, rule: 0, action: 0, perr: 1'b0, fault: '0};
      bit match;
      for (int r = 0; r < NumRules; r++) begin
        if (rules[r].valid) begin
          match = 1'b1;
          for (int unsigned field = 0; field < NumRanges; field++) begin
            if (probe.value[field] < rules[r].low[field] || probe.value[field] > rules[r].high[field]) begin
              match = 1'b0;
            end
          end
          if (!rules[r].proto_any && rules[r].protocol != probe.protocol) match = 1'b0;
          if (!rules[r].dscp_any && rules[r].dscp != probe.dscp) match = 1'b0;
          if (match) begin
            answer.hit = 1'b1;
            answer.rule = r;
            answer.action = rules[r].action;
            return answer;
          end
        end
      end
      return answer;
    endfunction

    function value_t prefix_mask(int unsigned length);
      if (length == 0) return '0;
      return ~((value_t'(1) << (128 - length)) - 1'b1);
    endfunction

    function void make_pools();
      value_t base;
      prefix_pool.delete();
      port_pool.delete();
      for (int i = 0; i < 48; i++) begin
        base = rng.rand128();
        if (rng.chance(50)) base[127:32] = 96'h0000_0000_0000_0000_0000_ffff;
        prefix_pool.push_back(base);
      end
      prefix_pool.push_back({96'h0000_0000_0000_0000_0000_ffff, 32'h0a00_0000});
      prefix_pool.push_back('0);
      prefix_pool.push_back('1);
      for (int i = 0; i < 60; i++) port_pool.push_back(rng.rand32() % 65536);
      port_pool.push_back(0);
      port_pool.push_back(1);
      port_pool.push_back(1023);
      port_pool.push_back(1024);
      port_pool.push_back(65534);
      port_pool.push_back(65535);
    endfunction

    // an address range: an ipv4 rule prefix sits in ::ffff:0:0/96 as 96 + its length
    // Most ranges take one of a few lengths, so that a full rule set stays within the boundary
    // limit; the others, variety percent of them, take any length and random low bits.
    function void address_range(bit ipv6, output value_t low, output value_t high);
      value_t base = prefix_pool[rng.rand32()%prefix_pool.size()];
      int unsigned length;
      bit free = rng.chance(variety);
      if (!ipv6) begin
        base[127:32] = 96'h0000_0000_0000_0000_0000_ffff;
        if (free) length = 96 + (rng.chance(10) ? 0 : rng.pick(1, 32));
        else length = 96 + 4 * rng.pick(2, 8);
        if (free && rng.chance(50)) base[31:0] = rng.rand32();
      end else begin
        case (rng.rand32() % 8)
          0: length = 0;
          1: length = 96;
          2: length = 128;
          default: length = free ? rng.pick(1, 127) : 16 * rng.pick(1, 7);
        endcase
        if (free && rng.chance(40)) base[63:0] = {rng.rand32(), rng.rand32()};
      end
      low  = base & prefix_mask(length);
      high = low | ~prefix_mask(length);
    endfunction

    function void port_range(output value_t low, output value_t high);
      int unsigned a = port_pool[rng.rand32()%port_pool.size()];
      int unsigned b = port_pool[rng.rand32()%port_pool.size()];
      case (rng.rand32() % 6)
        0: begin
          low  = 0;
          high = 65535;
        end
        1: begin
          low  = value_t'(a);
          high = value_t'(a);
        end
        2: begin
          low  = 0;
          high = value_t'(a);
        end
        3: begin
          low  = value_t'(a);
          high = 65535;
        end
        default: begin
          low  = value_t'((a < b) ? a : b);
          high = value_t'((a < b) ? b : a);
        end
      endcase
    endfunction

    // edges where class intervals start: a range's low end and the value after its high end
    function bit rule_fits(rule_t rule, bit insert);
      logic [129:0] key;
      int unsigned added[NumRanges];
      for (int unsigned field = 0; field < NumRanges; field++) begin
        added[field] = 0;
        if (rule.low[field] != '0) begin
          key = {2'(field), rule.low[field]};
          if (!edge_count.exists(key)) added[field]++;
          if (insert) edge_count[key] = edge_count.exists(key) ? edge_count[key] + 1 : 1;
        end
        if (rule.high[field] != field_top(field)) begin
          key = {2'(field), rule.high[field] + 1'b1};
          if (!edge_count.exists(key)) added[field]++;
          if (insert) edge_count[key] = edge_count.exists(key) ? edge_count[key] + 1 : 1;
        end
        if (distinct[field] + added[field] > MaxBounds) return 1'b0;
      end
      if (insert) begin
        for (int unsigned field = 0; field < NumRanges; field++) distinct[field] += added[field];
      end
      return 1'b1;
    endfunction

    function void make_rules(int unsigned count);
      rule_t rule;
      int unsigned placed = 0;
      int unsigned tries = 0;
      int unsigned slot;
      edge_count.delete();
      for (int unsigned field = 0; field < NumRanges; field++) distinct[field] = 0;
      for (int r = 0; r < NumRules; r++) rules[r].present = 1'b0;
      for (int r = 0; r < NumRules; r++) rules[r].valid = 1'b0;
      make_pools();
      variety = (count > 600) ? 3 : 40;
      while (placed < count && tries < 4 * NumRules) begin
        tries++;
        rule.present = 1'b1;
        rule.valid = rng.chance(93);
        rule.ipv6 = rng.chance(40);
        address_range(rule.ipv6, rule.low[0], rule.high[0]);
        address_range(rule.ipv6, rule.low[1], rule.high[1]);
        port_range(rule.low[2], rule.high[2]);
        port_range(rule.low[3], rule.high[3]);
        rule.proto_any = rng.chance(40);
        rule.protocol = rng.chance(50) ? (rng.chance(50) ? 6 : 17) : int'(rng.rand32() % 256);
        rule.dscp_any = rng.chance(60);
        rule.dscp = int'(rng.rand32() % 64);
        rule.action = int'(rng.rand32() % 256);
        if (rule_fits(rule, 1'b0)) begin
          void'(rule_fits(rule, 1'b1));
          if (count >= NumRules) begin
            rules[placed] = rule;
          end else begin
            do slot = rng.pick(0, NumRules - 1); while (rules[slot].present);
            rules[slot] = rule;
          end
          placed++;
        end
      end
    endfunction

    function int unsigned ctz9(int unsigned rank);
      for (int unsigned bit_index = 0; bit_index < NumLevels; bit_index++) begin
        if (rank[bit_index]) return bit_index;
      end
      return NumLevels;
    endfunction

    // the words the rule set needs: boundaries at their tree places, classes, vectors,
    // actions and valid bits
    function void build_target(bit dense_tables);
      bit named_proto[256];
      bit named_dscp[64];
      int unsigned class_of_rank[MaxBounds+1];
      int unsigned shuffled[NumClasses];
      int unsigned refs;
      int unsigned rank;
      int unsigned level;
      int unsigned swap;
      int unsigned held;
      logic [129:0] key;
      value_t start;
      word_t vector;

      for (int unsigned m = 0; m < NumMems; m++) begin
        for (int unsigned a = 0; a < MaxDepth; a++) target_word[m][a] = '0;
      end

      // boundaries, sorted by the key order of the edge map
      for (int unsigned field = 0; field < NumRanges; field++) bound_count[field] = 0;
      foreach (edge_count[k]) begin
        key = k;
        bound_count[key[129:128]]++;
        bound_value[key[129:128]][bound_count[key[129:128]]] = key[127:0];
      end

      for (int unsigned field = 0; field < NumRanges; field++) begin
        for (int unsigned c = 0; c < NumClasses; c++) shuffled[c] = c;
        for (int unsigned c = NumClasses - 1; c > 1; c--) begin
          swap = rng.pick(1, c);
          held = shuffled[c];
          shuffled[c] = shuffled[swap];
          shuffled[swap] = held;
        end
        class_of_rank[0] = 0;
        for (rank = 1; rank <= MaxBounds; rank++) begin
          class_of_rank[rank] = shuffled[rank];
          rank_class[field][rank] = shuffled[rank];
          level = 8 - ctz9(rank);
          if (rank <= bound_count[field]) begin
            key = {2'(field), bound_value[field][rank]};
            refs = edge_count[key];
            target_word[level_mem(field, level)-FirstMem][rank>>(ctz9(rank)+1)] =
                bound_word(field, 1'b0, refs, class_of_rank[rank], bound_value[field][rank]);
          end else begin
            target_word[level_mem(field, level)-FirstMem][rank>>(ctz9(rank)+1)] =
                bound_word(field, 1'b1, 0, 0, '0);
          end
        end
        for (rank = 0; rank <= bound_count[field]; rank++) begin
          start  = (rank == 0) ? '0 : bound_value[field][rank];
          vector = '0;
          for (int r = 0; r < NumRules; r++) begin
            vector[r] = rules[r].present && start >= rules[r].low[field]
                && start <= rules[r].high[field];
          end
          target_word[VectorMem+field-FirstMem][class_of_rank[rank]] = vector;
        end
      end

      // protocol and dscp: every value its own class, or one class per value that a rule names
      for (int unsigned p = 0; p < 256; p++) proto_class[p] = 0;
      for (int unsigned d = 0; d < 64; d++) dscp_class[d] = 0;
      if (dense_tables) begin
        for (int unsigned p = 0; p < 256; p++) proto_class[p] = p;
        for (int unsigned d = 0; d < 64; d++) dscp_class[d] = d;
        for (int unsigned p = 255; p > 0; p--) begin
          swap = rng.pick(0, p);
          held = proto_class[p];
          proto_class[p] = proto_class[swap];
          proto_class[swap] = held;
        end
        for (int unsigned d = 63; d > 0; d--) begin
          swap = rng.pick(0, d);
          held = dscp_class[d];
          dscp_class[d] = dscp_class[swap];
          dscp_class[swap] = held;
        end
      end else begin
        // when every value is named, the last one takes the base class, which no value shares
        for (int unsigned p = 0; p < 256; p++) named_proto[p] = 1'b0;
        for (int unsigned d = 0; d < 64; d++) named_dscp[d] = 1'b0;
        held = 0;
        for (int r = 0; r < NumRules; r++) begin
          if (rules[r].present && !rules[r].proto_any && !named_proto[rules[r].protocol]) begin
            held++;
            named_proto[rules[r].protocol] = 1'b1;
            proto_class[rules[r].protocol] = held % 256;
          end
        end
        held = 0;
        for (int r = 0; r < NumRules; r++) begin
          if (rules[r].present && !rules[r].dscp_any && !named_dscp[rules[r].dscp]) begin
            held++;
            named_dscp[rules[r].dscp] = 1'b1;
            dscp_class[rules[r].dscp] = held % 64;
          end
        end
      end
      for (int unsigned p = 0; p < 256; p++) begin
        target_word[ProtoMem-FirstMem][p] = word_t'(proto_class[p]);
        for (int r = 0; r < NumRules; r++) begin
          if (rules[r].present && (rules[r].proto_any || rules[r].protocol == int'(p))) begin
            target_word[VectorMem+4-FirstMem][proto_class[p]][r] = 1'b1;
          end
        end
      end
      for (int unsigned d = 0; d < 64; d++) begin
        target_word[DscpMem-FirstMem][d] = word_t'(dscp_class[d]);
        for (int r = 0; r < NumRules; r++) begin
          if (rules[r].present && (rules[r].dscp_any || rules[r].dscp == int'(d))) begin
            target_word[VectorMem+5-FirstMem][dscp_class[d]][r] = 1'b1;
          end
        end
      end

      for (int r = 0; r < NumRules; r++) begin
        target_word[ActionMem-FirstMem][r] = rules[r].present ? word_t'(rules[r].action) : '0;
        target_word[ValidMem-FirstMem][r]  = word_t'(rules[r].valid);
      end
    endfunction

    // maintenance slots
    function mtag_t new_mtag();
      next_mtag++;
      return mtag_t'(next_mtag);
    endfunction

    function lookup_req_t random_request();
      logic [351:0] bits;
      for (int i = 0; i < 11; i++) bits[32*i+:32] = rng.rand32();
      return bits[$bits(lookup_req_t)-1:0];
    endfunction

    function maint_op_t random_bits_op();
      logic [95:0] bits = {rng.rand32(), rng.rand32(), rng.rand32()};
      return bits[$bits(maint_op_t)-1:0];
    endfunction

    function maint_op_t random_op();
      maint_op_t op;
      op = random_bits_op();
      op.mtag = new_mtag();
      op.walk = 1'b0;
      op.rd_en = 1'b0;
      op.rd_copy = 1'b0;
      op.wr_en = 1'b0;
      return op;
    endfunction

    function void random_read(inout maint_op_t op, input int unsigned avoid);
      int unsigned mem;
      do begin
        mem = random_readable();
      end while (mem == avoid);
      op.rd_en   = 1'b1;
      op.rd_mem  = mem_id_t'(mem);
      op.rd_addr = ptr_t'(rng.rand32() % mem_depth(mem));
    endfunction

    function void queue_write(int unsigned mem, int unsigned addr, word_t data, bit load,
                              bit with_read);
      pending_t entry;
      entry.op = random_op();
      entry.op.wr_en = 1'b1;
      entry.op.wr_mem = mem_id_t'(mem);
      entry.op.wr_addr = ptr_t'(addr);
      entry.op.wr_src = WsrcFifo;
      if (with_read) random_read(entry.op, mem);
      entry.has_data = 1'b1;
      entry.data_mem = mem;
      entry.data = data;
      entry.pushed = 1'b0;
      entry.load = load;
      pending.push_back(entry);
      if (load) load_writes++;
    endfunction

    function void queue_read(int unsigned mem, int unsigned addr, bit copy = 1'b0);
      pending_t entry;
      entry.op = random_op();
      entry.op.rd_en = 1'b1;
      entry.op.rd_copy = copy;
      entry.op.rd_mem = mem_id_t'(mem);
      entry.op.rd_addr = ptr_t'(addr);
      entry.has_data = 1'b0;
      entry.pushed = 1'b0;
      entry.load = 1'b0;
      pending.push_back(entry);
    endfunction

    // a class-vector write from the copy words, with no write data; a bit write names its rule and
    // value in the read address, bits 9:0 and 10
    function void queue_copy_write(int unsigned mem, int unsigned addr, bit bit_write,
                                   int unsigned rule, bit value);
      pending_t entry;
      entry.op = random_op();
      entry.op.wr_en = 1'b1;
      entry.op.wr_mem = mem_id_t'(mem);
      entry.op.wr_addr = ptr_t'(addr);
      entry.op.wr_src = bit_write ? WsrcCopyBit : WsrcCopyLast;
      if (bit_write) entry.op.rd_addr = ptr_t'({value, 10'(rule)});
      else if (rng.chance(30)) random_read(entry.op, mem);
      entry.has_data = 1'b0;
      entry.pushed = 1'b0;
      entry.load = 1'b0;
      pending.push_back(entry);
    endfunction

    // a class vector word copied into another class and given a bit, both read back
    function void queue_copy_of(int unsigned mem, int unsigned addr);
      int unsigned other;
      vectors_edited = 1'b1;
      do other = rng.rand32() % mem_depth(mem); while (other == addr);
      queue_read(mem, addr, 1'b1);
      queue_copy_write(mem, other, 1'b0, 0, 1'b0);
      queue_read(mem, other);
      queue_read(mem, addr, 1'b1);
      queue_copy_write(mem, addr, 1'b1, rng.rand32() % NumRules, rng.chance(50));
      queue_read(mem, addr);
    endfunction

    // Edits of class vectors through copy reads and copy writes: a class copied into another, or a
    // run of classes whose bit writes each follow the copy read of the next class, as the updater's
    // column does. Plain reads of the written classes follow.
    function void queue_vector_edits(int unsigned count);
      int unsigned mem;
      int unsigned depth;
      int unsigned run[$];
      int unsigned pick_class;
      bit taken;
      vectors_edited = 1'b1;
      for (int unsigned edit = 0; edit < count; edit++) begin
        mem = VectorMem + rng.pick(0, 5);
        depth = mem_depth(mem);
        run.delete();
        if (rng.chance(30)) begin
          run.push_back(rng.rand32() % depth);
          do pick_class = rng.rand32() % depth; while (pick_class == run[0]);
          queue_read(mem, run[0], 1'b1);
          queue_copy_write(mem, pick_class, 1'b0, 0, 1'b0);
          queue_read(mem, pick_class);
        end else begin
          for (int unsigned k = rng.pick(1, 6); k > 0; k--) begin
            do begin
              pick_class = rng.rand32() % depth;
              taken = 1'b0;
              foreach (run[i]) if (run[i] == pick_class) taken = 1'b1;
            end while (taken);
            run.push_back(pick_class);
          end
          foreach (run[i]) begin
            queue_read(mem, run[i], 1'b1);
            if (i > 0) queue_copy_write(mem, run[i-1], 1'b1, rng.rand32() % NumRules, rng.chance(50));
          end
          queue_copy_write(mem, run[run.size()-1], 1'b1, rng.rand32() % NumRules, rng.chance(50));
          foreach (run[i]) queue_read(mem, run[i]);
        end
      end
    endfunction

    // every word whose model differs from the target, or is bad, in a random order
    function void queue_load(int unsigned read_percent);
      int unsigned list_mem [$];
      int unsigned list_addr[$];
      int unsigned j;
      int unsigned held;
      for (int unsigned mem = FirstMem; mem <= ValidMem; mem++) begin
        if (is_vector(mem)) continue;
        for (int unsigned a = 0; a < mem_depth(mem); a++) begin
          if (model_word[mem-FirstMem][a] != target_word[mem-FirstMem][a]
              || model_bad[mem-FirstMem][a]) begin
            list_mem.push_back(mem);
            list_addr.push_back(a);
          end
        end
      end
      for (int i = list_mem.size() - 1; i > 0; i--) begin
        j = rng.rand32() % (i + 1);
        held = list_mem[i];
        list_mem[i] = list_mem[j];
        list_mem[j] = held;
        held = list_addr[i];
        list_addr[i] = list_addr[j];
        list_addr[j] = held;
      end
      foreach (list_mem[i]) begin
        queue_write(list_mem[i], list_addr[i], target_word[list_mem[i]-FirstMem][list_addr[i]],
                    1'b1, rng.chance(read_percent));
      end
    endfunction

    // The class vectors take no write data, so the bench loads them through the backdoor, with no
    // slot in the pipeline. The model follows at once.
    function void plan_vector_load();
      for (int unsigned mem = VectorMem; mem < ActionMem; mem++) begin
        for (int unsigned a = 0; a < mem_depth(mem); a++) model_write(mem, a, target_word[mem-FirstMem][a]);
      end
      vector_request = 1'b1;
      vectors_edited = 1'b0;
    endfunction

    // lookups: values at and around the boundaries, the ends of the fields and the rules' ranges
    function value_t probe_value(int unsigned field);
      value_t value;
      int unsigned count = bound_count[field];
      int r;
      case (rng.rand32() % 8)
        0, 1, 2: begin
          if (count == 0) return rng.rand128() & field_top(field);
          value = bound_value[field][rng.pick(1, count)];
          case (rng.rand32() % 3)
            0: value = value - 1'b1;
            1: value = value + 1'b1;
            default: ;
          endcase
        end
        3: value = rng.chance(50) ? '0 : field_top(field);
        4, 5: begin
          r = int'(rng.rand32() % NumRules);
          if (!rules[r].present) return rng.rand128() & field_top(field);
          value = rng.chance(50) ? rules[r].low[field] : rules[r].high[field];
          if (rng.chance(30))
            value = rules[r].low[field] | (rng.rand128() & (rules[r].high[field] ^ rules[r].low[field]));
        end
        6: value = {96'h0000_0000_0000_0000_0000_ffff, rng.rand32()};
        default: value = rng.rand128();
      endcase
      return value & field_top(field);
    endfunction

    function probe_t random_probe();
      probe_t probe;
      for (int unsigned field = 0; field < NumRanges; field++)
      probe.value[field] = probe_value(field);
      probe.protocol = rng.chance(60) ? (rng.chance(50) ? 6 : 17) : int'(rng.rand32() % 256);
      probe.dscp = int'(rng.rand32() % 64);
      return probe;
    endfunction

    // a probe inside every range of one rule
    function probe_t rule_probe(int r);
      probe_t probe = random_probe();
      if (!rules[r].present) return probe;
      for (int unsigned field = 0; field < NumRanges; field++) begin
        probe.value[field] = rules[r].low[field] | (rng.rand128() & (rules[r].high[field] ^ rules[r].low[field]));
      end
      if (!rules[r].proto_any) probe.protocol = rules[r].protocol;
      if (!rules[r].dscp_any) probe.dscp = rules[r].dscp;
      return probe;
    endfunction

    // a request for the probe: ipv4 when both addresses lie in ::ffff:0:0/96, with the ignored
    // upper bits random
    function lookup_req_t probe_request(probe_t probe);
      lookup_req_t req;
      bit mapped;
      req = random_request();
      mapped = probe.value[0][127:32] == 96'h0000_0000_0000_0000_0000_ffff
          && probe.value[1][127:32] == 96'h0000_0000_0000_0000_0000_ffff;
      if (mapped && rng.chance(70)) begin
        req.family = FamIpv4;
        req.src_addr[31:0] = probe.value[0][31:0];
        req.dst_addr[31:0] = probe.value[1][31:0];
      end else begin
        req.family   = FamIpv6;
        req.src_addr = probe.value[0];
        req.dst_addr = probe.value[1];
      end
      req.src_port = probe.value[2][15:0];
      req.dst_port = probe.value[3][15:0];
      req.protocol = 8'(probe.protocol);
      req.dscp = 6'(probe.dscp);
      return req;
    endfunction

    // the probe the unit must see for a request, mapped independently of probe_request
    function probe_t request_probe(lookup_req_t req);
      probe_t probe;
      if (req.family == FamIpv4) begin
        probe.value[0] = {96'h0000_0000_0000_0000_0000_ffff, req.src_addr[31:0]};
        probe.value[1] = {96'h0000_0000_0000_0000_0000_ffff, req.dst_addr[31:0]};
      end else begin
        probe.value[0] = req.src_addr;
        probe.value[1] = req.dst_addr;
      end
      probe.value[2] = value_t'(req.src_port);
      probe.value[3] = value_t'(req.dst_port);
      probe.protocol = int'(req.protocol);
      probe.dscp = int'(req.dscp);
      return probe;
    endfunction

    // expectations by due cycle
    function void clear_expectations();
      for (int i = 0; i < Ring; i++) expectations[i].due = 0;
    endfunction

    function expect_t blank_expect();
      expect_t entry;
      entry.due = cycle + longint'(Latency);
      entry.slot = 1'b1;
      entry.acl = '0;
      entry.ret_valid = 1'b0;
      entry.ret = '0;
      entry.perr_valid = 1'b0;
      entry.perr = '0;
      return entry;
    endfunction

    function void expect_lookup(lookup_req_t req);
      expect_t entry = blank_expect();
      probe_t  probe = request_probe(req);
      answer_t answer = model_answer(probe);
      answer_t scanned;
      if (table_loaded && load_writes == 0 && bad_words == 0 && !vectors_edited) begin
        scanned = scan_answer(probe);
        scan_checks++;
        if (scanned.hit != answer.hit || scanned.rule != answer.rule
            || scanned.action != answer.action) begin
          fail($sformatf(
               "tables give hit %0d rule %0d, the rule scan hit %0d rule %0d",
               answer.hit,
               answer.rule,
               scanned.hit,
               scanned.rule
               ));
        end
        answer = scanned;
      end
      entry.acl.hit = answer.hit;
      entry.acl.rule = AclRuleWidth'(answer.rule);
      entry.acl.action = AclActionWidth'(answer.action);
      entry.acl.perr = answer.perr;
      entry.perr_valid = answer.perr;
      entry.perr = answer.fault;
      lookups++;
      if (answer.hit) hits++;
      if (answer.perr) begin
        perr_lookups++;
        if (is_bound(int'(answer.fault.mem))) fault_kinds[0]++;
        else if (int'(answer.fault.mem) < VectorMem) fault_kinds[1]++;
        else if (int'(answer.fault.mem) < ActionMem) fault_kinds[2]++;
        else fault_kinds[3]++;
      end
      if (answer.hit) begin
        if (answer.rule < 64) hit_ranges[0]++;
        else if (answer.rule < 512) hit_ranges[1]++;
        else if (answer.rule < 960) hit_ranges[2]++;
        else hit_ranges[3]++;
      end
      expectations[int'(entry.due%longint'(Ring))] = entry;
    endfunction

    // a maintenance slot acts on the model in admission order: its read, then its write
    function void expect_maint(maint_op_t op, word_t data);
      expect_t entry = blank_expect();
      int unsigned mem = int'(op.rd_mem);
      int unsigned field;
      int unsigned take;
      if (op.rd_en && mem >= FirstMem && mem <= ValidMem) begin
        entry.ret_valid = 1'b1;
        entry.ret.valid = 1'b1;
        entry.ret.mtag  = op.mtag;
        entry.ret.mem   = op.rd_mem;
        entry.ret.addr  = op.rd_addr;
        entry.ret.fmt   = FmtNone;
        entry.ret.perr  = model_bad[mem-FirstMem][int'(op.rd_addr)];
        entry.ret.data  = model_word[mem-FirstMem][int'(op.rd_addr)];
        reads++;
        if (entry.ret.perr) bad_reads++;
        if (op.rd_copy && is_vector(mem)) begin
          field = mem - VectorMem;
          copies[field][1] = copies[field][0];
          copies[field][0] = '{valid: 1'b1, addr: int'(op.rd_addr), word: entry.ret.data,
                               bad: entry.ret.perr};
        end
      end
      mem = int'(op.wr_mem);
      if (op.wr_en && is_vector(mem)) begin
        // the newest copy word, or for a bit write the newest of the written class
        field = mem - VectorMem;
        take = (op.wr_src == WsrcCopyBit && copies[field][0].addr != int'(op.wr_addr)) ? 1 : 0;
        if (!copies[field][take].valid
            || (op.wr_src == WsrcCopyBit && copies[field][take].addr != int'(op.wr_addr))) begin
          fail($sformatf("bench: write of mem %0d class %0d has no copy word", mem, op.wr_addr));
        end
        data = copies[field][take].word;
        if (op.wr_src == WsrcCopyBit) begin
          data[op.rd_addr[9:0]] = op.rd_addr[10];
          bit_writes++;
        end else begin
          copy_writes++;
        end
        if (copies[field][take].bad) bad_copies++;
        model_write(mem, int'(op.wr_addr), data, copies[field][take].bad);
        writes++;
      end else if (op.wr_en && mem >= FirstMem && mem <= ValidMem) begin
        model_write(mem, int'(op.wr_addr), data);
        outstanding[mem-FirstMem]++;
        writes++;
      end
      expectations[int'(entry.due%longint'(Ring))] = entry;
    endfunction

    // a probe whose lookup reads the word, where the rule set reaches it
    function bit word_probe(int unsigned mem, int unsigned addr, output probe_t probe);
      int unsigned field;
      int unsigned level;
      int unsigned low;
      int unsigned high;
      int unsigned rank;
      int unsigned found [$];
      probe = random_probe();
      if (is_bound(mem)) begin
        field = bound_field(mem);
        level = bound_level(mem);
        low   = addr << (NumLevels - level);
        high  = ((addr + 1) << (NumLevels - level)) - 1;
        if (low > bound_count[field]) return 1'b0;
        rank = rng.pick(low, (high < bound_count[field]) ? high : bound_count[field]);
        probe.value[field] = (rank == 0) ? '0 : bound_value[field][rank];
        return 1'b1;
      end
      if (mem == ProtoMem) begin
        probe.protocol = int'(addr);
        return 1'b1;
      end
      if (mem == DscpMem) begin
        probe.dscp = int'(addr);
        return 1'b1;
      end
      if (mem == ActionMem) begin
        probe = rule_probe(int'(addr));
        return rules[addr].present;
      end
      field = mem - VectorMem;
      if (field < NumRanges) begin
        for (rank = 0; rank <= bound_count[field]; rank++) begin
          if ((rank == 0 ? 0 : rank_class[field][rank]) == addr) found.push_back(rank);
        end
        if (found.size() == 0) return 1'b0;
        rank = found[0];
        probe.value[field] = (rank == 0) ? '0 : bound_value[field][rank];
      end else if (field == 4) begin
        for (int unsigned p = 0; p < 256; p++) if (proto_class[p] == addr) found.push_back(p);
        if (found.size() == 0) return 1'b0;
        probe.protocol = int'(found[rng.rand32()%found.size()]);
      end else begin
        for (int unsigned d = 0; d < 64; d++) if (dscp_class[d] == addr) found.push_back(d);
        if (found.size() == 0) return 1'b0;
        probe.dscp = int'(found[rng.rand32()%found.size()]);
      end
      return 1'b1;
    endfunction


    // state after a reset: the memories as the sweep leaves them, no rules, no slots
    function void reset_model();
      pending.delete();
      load_writes = 0;
      for (int unsigned m = 0; m < NumMems; m++) begin
        credits[m] = credit_depth(m + FirstMem);
        outstanding[m] = 0;
      end
      for (int unsigned field = 0; field < 6; field++) begin
        copies[field][0].valid = 1'b0;
        copies[field][1].valid = 1'b0;
      end
      ahead_cycle = 0;
      clear_expectations();
      model_clear();
      for (int r = 0; r < NumRules; r++) begin
        rules[r].present = 1'b0;
        rules[r].valid   = 1'b0;
      end
      for (int unsigned field = 0; field < NumRanges; field++) bound_count[field] = 0;
      edge_count.delete();
      table_loaded = 1'b1;
      vectors_edited = 1'b0;
      follow_rule  = -1;
    endfunction

    // inputs of one cycle: a write-data push and an admitted slot
    function void plan_cycle(input int unsigned lookup_percent, input int unsigned maint_percent,
                             input int unsigned noise_percent, output admit_t admit,
                             output wdata_push_t wdata);
      int unsigned draw;
      pending_t head;
      maint_op_t op;
      bit after_copy = (cycle == ahead_cycle + 1);
      int unsigned copy_mem = ahead_mem;
      int unsigned copy_addr = ahead_addr;
      bit held = 1'b0;

      wdata = '0;
      admit = idle_admit();

      // no copy write goes right behind the copy read whose word it takes
      if (pending.size() != 0 && after_copy && pending[0].op.wr_en
          && int'(pending[0].op.wr_mem) == copy_mem
          && (pending[0].op.wr_src == WsrcCopyLast
              || (pending[0].op.wr_src == WsrcCopyBit && int'(pending[0].op.wr_addr) == copy_addr))) begin
        held = 1'b1;
      end

      // write data goes out in slot order, ahead of its slot or in the same cycle
      foreach (pending[i]) begin
        if (pending[i].has_data && !pending[i].pushed) begin
          if (credits[pending[i].data_mem-FirstMem] > 0 && rng.chance(80)) begin
            wdata.valid = 1'b1;
            wdata.mem   = mem_id_t'(pending[i].data_mem);
            wdata.data  = pending[i].data;
            credits[pending[i].data_mem-FirstMem]--;
            pending[i].pushed = 1'b1;
          end
          break;
        end
      end
      if (!wdata.valid && rng.chance(noise_percent)) begin
        // data for another unit's memory
        wdata.valid = 1'b1;
        wdata.mem   = mem_id_t'(rng.pick(0, FirstMem - 1));
        wdata.data  = rand1024();
      end

      draw = rng.rand32() % 100;
      if (draw < lookup_percent) begin
        plan_lookup(random_probe(), admit);
      end else if (draw < lookup_percent + maint_percent && pending.size() != 0
                   && (!pending[0].has_data || pending[0].pushed) && held) begin
        held_writes++;
      end else if (draw < lookup_percent + maint_percent && pending.size() != 0
                   && (!pending[0].has_data || pending[0].pushed)) begin
        head = pending.pop_front();
        admit.kind = SlotMaint;
        admit.op = head.op;
        if (head.op.rd_en && head.op.rd_copy && is_vector(int'(head.op.rd_mem))) begin
          ahead_cycle = cycle;
          ahead_mem  = int'(head.op.rd_mem);
          ahead_addr = int'(head.op.rd_addr);
        end
        admit.req.dst_addr = rng.rand128();
        expect_maint(head.op, head.data);
        if (head.load) load_writes--;
        if (head.op.wr_en && head.op.wr_mem == mem_id_t'(ValidMem) && head.data[0] && rng.chance(
                50
            )) begin
          follow_rule = int'(head.op.wr_addr);
        end
      end else if (draw >= 100 - noise_percent) begin
        // slots that name no memory of the unit
        op = random_op();
        case (rng.rand32() % 3)
          0: op.walk = 1'b1;
          1: begin
            op.rd_en  = 1'b1;
            op.rd_mem = mem_id_t'(rng.pick(0, FirstMem - 1));
          end
          default: begin
            op.wr_en  = 1'b1;
            op.wr_mem = mem_id_t'(rng.pick(0, FirstMem - 1));
          end
        endcase
        admit.kind = SlotMaint;
        admit.op   = op;
        expect_maint(op, '0);
        noise_slots++;
      end
    endfunction

    // a lookup right behind the write of a valid bit that it depends on
    function bit plan_follow(output admit_t admit);
      admit = idle_admit();
      if (follow_rule < 0) return 1'b0;
      plan_lookup(rule_probe(follow_rule), admit);
      follow_rule = -1;
      behind_write++;
      return 1'b1;
    endfunction

    function admit_t idle_admit();
      admit_t admit = '0;
      admit.kind = SlotIdle;
      admit.seq  = seq_t'(rng.rand32());
      admit.req  = random_request();
      admit.hash = hash_t'(rng.rand32());
      admit.op   = random_bits_op();
      return admit;
    endfunction

    function void plan_lookup(input probe_t probe, inout admit_t admit);
      admit.kind = SlotLookup;
      admit.req  = probe_request(probe);
      expect_lookup(admit.req);
    endfunction

    // outputs of the cycle that has just begun
    function void check(input logic acl_valid, input acl_result_t acl, input mret_t ret,
                        input perr_event_t perr, input logic [NumMems-1:0] pops,
                        input logic sweep_done);
      expect_t entry = expectations[int'(cycle%longint'(Ring))];
      bit due = (entry.due == cycle) && entry.slot;
      if (acl_valid !== due) begin
        fail($sformatf("acl_valid_o %b, expected %b", acl_valid, due));
      end else if (due && acl !== entry.acl) begin
        fail($sformatf(
             "acl_o hit %b rule %0d action %0d perr %b, expected hit %b rule %0d action %0d perr %b",
             acl.hit,
             acl.rule,
             acl.action,
             acl.perr,
             entry.acl.hit,
             entry.acl.rule,
             entry.acl.action,
             entry.acl.perr
             ));
      end
      if (ret.valid !== (due && entry.ret_valid)) begin
        fail($sformatf("ret_o valid %b, expected %b", ret.valid, due && entry.ret_valid));
      end else if (due && entry.ret_valid && ret !== entry.ret) begin
        fail($sformatf(
             "return of mem %0d addr %0d: mtag %0d perr %b data %h, expected mtag %0d perr %b data %h",
             ret.mem,
             ret.addr,
             ret.mtag,
             ret.perr,
             ret.data[159:0],
             entry.ret.mtag,
             entry.ret.perr,
             entry.ret.data[159:0]
             ));
      end
      if (perr.valid !== (due && entry.perr_valid)) begin
        fail($sformatf("perr_o valid %b, expected %b", perr.valid, due && entry.perr_valid));
      end else if (due && entry.perr_valid && perr !== entry.perr) begin
        fail($sformatf(
             "perr_o mem %0d addr %0d, expected mem %0d addr %0d",
             perr.mem,
             perr.addr,
             entry.perr.mem,
             entry.perr.addr
             ));
      end
      if (due) expectations[int'(cycle%longint'(Ring))].slot = 1'b0;

      for (int unsigned m = 0; m < NumMems; m++) begin
        if (pops[m] === 1'b1) begin
          if (outstanding[m] == 0)
            fail($sformatf("write data of mem %0d popped with no write", m + FirstMem));
          else outstanding[m]--;
          if (credits[m] >= credit_depth(m + FirstMem))
            fail($sformatf("mem %0d returned a credit it did not hold", m + FirstMem));
          else credits[m]++;
        end else if (pops[m] !== 1'b0) begin
          fail($sformatf("wdata_pop_o[%0d] is %b", m, pops[m]));
        end
      end
      if (sweep_done !== 1'b1) fail("sweep_done_o fell");
    endfunction

    // every write popped its data and every credit came back
    function void check_drained();
      for (int unsigned m = 0; m < NumMems; m++) begin
        if (outstanding[m] != 0 || credits[m] != credit_depth(m + FirstMem)) begin
          fail($sformatf(
               "mem %0d: %0d writes without a pop, %0d credits",
               m + FirstMem,
               outstanding[m],
               credits[m]
               ));
        end
      end
    endfunction

    // a few words of random memories get a flipped bit, each a valid rule's action when it can
    function void plan_flips(output flip_t flipped[$]);
      flip_t flip;
      int unsigned mem;
      flipped.delete();
      for (int unsigned count = rng.pick(1, 3); count > 0; count--) begin
        case (rng.rand32() % 5)
          0: mem = level_mem(rng.pick(0, NumRanges - 1), rng.pick(0, NumLevels - 1));
          1: mem = rng.chance(50) ? ProtoMem : DscpMem;
          2: mem = VectorMem + rng.pick(0, 5);
          default: mem = ActionMem;
        endcase
        flip.mem = mem;
        flip.addr = rng.rand32() % mem_depth(mem);
        flip.position = rng.rand32() % (mem_width(mem) + 1);
        if (mem == ActionMem) begin
          for (int tries = 0; tries < 20 && !rules[flip.addr].valid; tries++) begin
            flip.addr = rng.rand32() % NumRules;
          end
        end
        // one flip a word, since two would leave its parity good
        if (model_bad[flip.mem-FirstMem][flip.addr]) continue;
        flips.push_back(flip);
        flipped.push_back(flip);
        model_flip(flip.mem, flip.addr, flip.position);
      end
    endfunction

    // bad parity in the first level of one range field and in one deeper word of the same field,
    // with the data left as it was, so that a lookup keeps its path through both
    function void plan_stacked_flips(output flip_t flipped[$]);
      int unsigned field;
      flip_t flip;
      flipped.delete();
      field = rng.pick(0, NumRanges - 1);
      flip.mem = level_mem(field, 0);
      flip.addr = 0;
      flip.position = mem_width(flip.mem);
      flipped.push_back(flip);
      flip.mem = level_mem(field, rng.pick(1, NumLevels - 1));
      flip.addr = rng.rand32() % mem_depth(flip.mem);
      flip.position = mem_width(flip.mem);
      flipped.push_back(flip);
      foreach (flipped[i]) begin
        if (model_bad[flipped[i].mem-FirstMem][flipped[i].addr]) continue;
        flips.push_back(flipped[i]);
        model_flip(flipped[i].mem, flipped[i].addr, flipped[i].position);
      end
    endfunction

    function void describe();
      int unsigned present = 0;
      int unsigned valid = 0;
      for (int r = 0; r < NumRules; r++) begin
        present += rules[r].present;
        valid += rules[r].valid;
      end
      $display("%s: %0d rules, %0d valid, boundaries %0d %0d %0d %0d", stage, present, valid,
               bound_count[0], bound_count[1], bound_count[2], bound_count[3]);
    endfunction

    function void report();
      $display("lookups %0d, hits %0d, checked against the rule scan %0d, parity misses %0d",
               lookups, hits, scan_checks, perr_lookups);
      $display("bad words first met in levels %0d, tables %0d, vectors %0d, actions %0d",
               fault_kinds[0], fault_kinds[1], fault_kinds[2], fault_kinds[3]);
      $display("hits by rule index: under 64 %0d, under 512 %0d, under 960 %0d, above %0d",
               hit_ranges[0], hit_ranges[1], hit_ranges[2], hit_ranges[3]);
      $display("reads %0d (bad %0d), writes %0d, resets %0d, other units' slots %0d", reads,
               bad_reads, writes, resets, noise_slots);
      $display("class-vector copy writes %0d, bit writes %0d, of bad words %0d, held behind their read %0d",
               copy_writes, bit_writes, bad_copies, held_writes);
      $display("lookups in the first cycle after a sweep %0d, right behind a valid bit write %0d",
               first_cycle_lookups, behind_write);
      if (hits == 0 || scan_checks == 0 || perr_lookups == 0 || bad_reads == 0 || behind_write == 0) begin
        fail("hits, scan checks, parity misses, bad reads or lookups behind writes never seen");
      end
      if (copy_writes == 0 || bit_writes == 0 || bad_copies == 0 || held_writes == 0) begin
        fail("copy writes, bit writes, copies of bad words or writes held behind their read never seen");
      end
      for (int i = 0; i < 4; i++) begin
        if (fault_kinds[i] == 0) fail($sformatf("no parity miss of kind %0d", i));
        if (hit_ranges[i] == 0) fail($sformatf("no hit in rule range %0d", i));
      end
    endfunction

  endclass

endpackage
