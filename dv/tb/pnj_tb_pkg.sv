package pnj_tb_pkg;

  // reference model
  import "DPI-C" function void pnj_model_select(int which);
  import "DPI-C" function void pnj_model_reset();
  import "DPI-C" function void pnj_model_config(int host_full_threshold, int allow_no_memory, int parity_mem);
  import "DPI-C" function string pnj_model_message();
  import "DPI-C" function int pnj_model_cmd_beat(longint data, int last);
  import "DPI-C" function void pnj_model_cmd_expect(int index, output int opcode, output int cmd_id,
                                                    output int status, output int detail, output int alt);
  import "DPI-C" function int pnj_model_cmd_complete(int index, int opcode, int cmd_id, int status, int detail);
  import "DPI-C" function void pnj_model_retire(int first_kept);
  import "DPI-C" function int pnj_model_cmd_count();
  import "DPI-C" function int pnj_model_lookup_check(
      int vrf, int family, longint src_hi, longint src_lo, longint dst_hi, longint dst_lo, int protocol,
      int src_port, int dst_port, int dscp, int seed, int first_optional, int route_limit, int route_hit,
      int next_hop, int match_len, int acl_hit, int acl_rule, int acl_action);
  import "DPI-C" function int pnj_model_lookup_check_ordered(
      int vrf, int family, longint src_hi, longint src_lo, longint dst_hi, longint dst_lo, int protocol,
      int src_port, int dst_port, int dscp, int seed, int first_optional, int route_limit, int route_hit,
      int next_hop, int match_len, int acl_hit, int acl_rule, int acl_action);
  import "DPI-C" function void pnj_model_lookup(
      int vrf, int family, longint src_hi, longint src_lo, longint dst_hi, longint dst_lo, int protocol,
      int src_port, int dst_port, int dscp, int seed, output int route_hit, output int next_hop,
      output int match_len, output int acl_hit, output int acl_rule, output int acl_action);
  import "DPI-C" function int pnj_model_hash(int seed, int family, longint src_hi, longint src_lo, longint dst_hi,
                                             longint dst_lo, int protocol, int src_port, int dst_port);
  import "DPI-C" function int pnj_model_recirculates(int vrf, longint dst_hi, longint dst_lo);
  import "DPI-C" function int pnj_model_route_find(int vrf, int family, int len, longint hi, longint lo);
  import "DPI-C" function int pnj_model_route_count(int vrf, int family);
  import "DPI-C" function int pnj_model_routes_under(int vrf, int family, int offset, longint hi, longint lo);
  import "DPI-C" function int pnj_model_host_bucket(int way, int buckets, int vrf, int family, longint hi, longint lo);
  import "DPI-C" function longint pnj_model_host_find(int buckets, int vrf, int family, int bucket0, int bucket1,
                                                      longint start, output longint hi, output longint lo);
  import "DPI-C" function int pnj_model_host_count();
  import "DPI-C" function int pnj_model_selftest();
  import "DPI-C" function int pnj_model_acl_selftest();
  import "DPI-C" function int pnj_model_order_selftest();
  import "DPI-C" function real pnj_model_cpu_seconds();

  // table generator
  import "DPI-C" function int pnj_gen_case(int kind, int target, int seed, int option);
  import "DPI-C" function int pnj_gen_case_number(string name);
  import "DPI-C" function string pnj_gen_case_name(int kind);
  import "DPI-C" function void pnj_gen_prefix(int index, output int vrf, output int family, output int len,
                                              output longint hi, output longint lo, output int result);
  import "DPI-C" function void pnj_gen_lookup(int index, output int vrf, output int family, output longint hi,
                                              output longint lo);

  // opcodes, status codes and reasons
  localparam logic [7:0] OpRouteAdd = 8'h01;
  localparam logic [7:0] OpRouteDelete = 8'h02;
  localparam logic [7:0] OpHostAdd = 8'h03;
  localparam logic [7:0] OpHostDelete = 8'h04;
  localparam logic [7:0] OpAclWrite = 8'h05;
  localparam logic [7:0] OpAclDelete = 8'h06;
  localparam logic [7:0] OpEcmpWrite = 8'h07;

  localparam int StOk = 0;
  localparam int StMalformed = 1;
  localparam int StNotFound = 2;
  localparam int StNoMemory = 3;
  localparam int StTableFull = 4;
  localparam int StInUse = 5;
  localparam int StParity = 6;
  localparam int StUnsupported = 7;

  localparam int RsOpcode = 1;
  localparam int RsBeats = 2;
  localparam int RsLength = 3;
  localparam int RsHostBits = 4;
  localparam int RsReserved = 5;
  localparam int RsCount = 6;
  localparam int RsPortRange = 7;
  localparam int RsIndex = 8;

  // registers
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegHashSeed = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegErrMem = 12'h018;
  localparam logic [11:0] RegErrAddr = 12'h01C;
  localparam logic [11:0] RegLookups = 12'h020;
  localparam logic [11:0] RegStallCycles = 12'h024;
  localparam logic [11:0] RegRecirculations = 12'h028;
  localparam logic [11:0] RegLostWords = 12'h02C;
  localparam logic [11:0] RegMaxUpdateSlots = 12'h030;
  localparam logic [11:0] RegLastUpdateSlots = 12'h034;
  localparam logic [11:0] RegCmdCount = 12'h040;
  localparam logic [11:0] RegParityCount = 12'h100;
  localparam logic [11:0] RegOccupancy = 12'h400;

  localparam int NumMem = 78;
  localparam int NumAlloc = 23;
  localparam int MaxBlock = 64;
  localparam int WideWordWidth = 251;
  localparam int SweepWords = 8192;

  localparam int RouteWhole = 129;

  typedef struct packed {
    logic [15:0] tag;
    logic [11:0] vrf;
    logic family;
    logic [127:0] src;
    logic [127:0] dst;
    logic [7:0] protocol;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [5:0] dscp;
  } request_t;

  typedef struct packed {
    logic [15:0] tag;
    logic route_hit;
    logic [13:0] next_hop;
    logic [7:0] match_len;
    logic acl_hit;
    logic [9:0] acl_rule;
    logic [7:0] acl_action;
    logic parity_error;
  } response_t;

  // parity: 0 must be clear, 1 must be set, 2 either way, 3 set with an acl miss, 4 set with the answer given
  typedef struct {
    request_t req;
    int route_limit;
    int parity;
    bit recirc;
    response_t answer;
  } lookup_item_t;

  typedef struct {
    lookup_item_t item;
    longint accept_cycle;
    int first_optional;
    int seed;
  } lookup_record_t;

  typedef struct {
    logic [11:0] vrf;
    logic family;
    logic [127:0] addr;
  } address_t;

  typedef struct {
    int rule;
    int action;
    bit family;
    bit proto_any;
    int protocol;
    bit dscp_any;
    int dscp;
    int src_port_lo;
    int src_port_hi;
    int dst_port_lo;
    int dst_port_hi;
    int src_len;
    int dst_len;
    logic [127:0] src;
    logic [127:0] dst;
  } acl_rule_t;

  function automatic logic [127:0] prefix_mask(logic [127:0] value, int len, bit family);
    int width = family ? 128 : 32;
    logic [127:0] keep = '0;
    for (int i = 0; i < len && i < width; i++) keep[width-1-i] = 1'b1;
    return value & keep;
  endfunction

  function automatic logic [127:0] prefix_last(logic [127:0] value, int len, bit family);
    int width = family ? 128 : 32;
    logic [127:0] result = prefix_mask(value, len, family);
    for (int i = len; i < width; i++) result[width-1-i] = 1'b1;
    return result;
  endfunction

  class pnj_command;
    logic [63:0] beats[$];
    bit last[$];
    string name;
    int expect_status = -1;
    int expect_detail = -1;
    bit resend = 1'b1;

    // the driver holds TVALID low for hold_cycles after beat hold_beat is taken
    int hold_beat = -1;
    int hold_cycles;
    bit early_fault;

    function void add(logic [63:0] beat);
      beats.push_back(beat);
      last.push_back(1'b0);
    endfunction

    function void close();
      if (last.size() > 0) last[last.size()-1] = 1'b1;
    endfunction

    function void expect_completion(int status, int detail = 0);
      expect_status = status;
      expect_detail = detail;
    endfunction
  endclass

  // command builders

  function automatic pnj_command route_command(logic [7:0] opcode, logic [15:0] id, bit family, int vrf, int len,
                                               logic [127:0] prefix, int result);
    pnj_command c = new();
    string kind;
    c.add({opcode, id, family, vrf[11:0], len[7:0], 4'b0, result[14:0]});
    if (family) begin
      c.add(prefix[127:64]);
      c.add(prefix[63:0]);
    end else begin
      c.add({32'b0, prefix[31:0]});
    end
    c.close();
    case (opcode)
      OpRouteAdd: kind = "route add";
      OpRouteDelete: kind = "route delete";
      OpHostAdd: kind = "host add";
      default: kind = "host delete";
    endcase
    c.name = $sformatf("%s %s vrf %0d /%0d %h result 0x%0h", kind, family ? "ipv6" : "ipv4", vrf, len,
                       family ? prefix : {96'b0, prefix[31:0]}, result);
    return c;
  endfunction

  function automatic pnj_command route_add(logic [15:0] id, bit family, int vrf, int len, logic [127:0] prefix,
                                           int result);
    return route_command(OpRouteAdd, id, family, vrf, len, prefix, result);
  endfunction

  function automatic pnj_command route_delete(logic [15:0] id, bit family, int vrf, int len, logic [127:0] prefix);
    return route_command(OpRouteDelete, id, family, vrf, len, prefix, 0);
  endfunction

  function automatic pnj_command host_add(logic [15:0] id, bit family, int vrf, logic [127:0] addr, int result);
    return route_command(OpHostAdd, id, family, vrf, family ? 128 : 32, addr, result);
  endfunction

  function automatic pnj_command host_delete(logic [15:0] id, bit family, int vrf, logic [127:0] addr);
    return route_command(OpHostDelete, id, family, vrf, family ? 128 : 32, addr, 0);
  endfunction

  function automatic int ecmp_result(int group);
    return 32'h4000 | (group & 32'h3FF);
  endfunction

  function automatic pnj_command acl_write(logic [15:0] id, acl_rule_t r);
    pnj_command c = new();
    c.add({OpAclWrite, id, r.rule[9:0], r.action[7:0], r.family, r.proto_any, r.protocol[7:0], r.dscp_any,
           r.dscp[5:0], 5'b0});
    c.add({r.src_port_lo[15:0], r.src_port_hi[15:0], r.dst_port_lo[15:0], r.dst_port_hi[15:0]});
    c.add({48'b0, r.src_len[7:0], r.dst_len[7:0]});
    c.add(r.family ? r.src[127:64] : 64'b0);
    c.add(r.family ? r.src[63:0] : {32'b0, r.src[31:0]});
    c.add(r.family ? r.dst[127:64] : 64'b0);
    c.add(r.family ? r.dst[63:0] : {32'b0, r.dst[31:0]});
    c.close();
    c.name = $sformatf("acl write rule %0d", r.rule);
    return c;
  endfunction

  function automatic pnj_command acl_delete(logic [15:0] id, int rule);
    pnj_command c = new();
    c.add({OpAclDelete, id, rule[9:0], 30'b0});
    c.close();
    c.name = $sformatf("acl delete rule %0d", rule);
    return c;
  endfunction

  function automatic pnj_command ecmp_write(logic [15:0] id, int group, int members[$]);
    pnj_command c = new();
    int count = members.size();
    logic [63:0] beat;
    c.add({OpEcmpWrite, id, group[9:0], count[6:0], 23'b0});
    for (int i = 0; i < count; i += 4) begin
      beat = '0;
      for (int j = 0; j < 4 && i + j < count; j++) beat[16*j+:16] = {2'b0, members[i+j][13:0]};
      c.add(beat);
    end
    c.close();
    c.name = $sformatf("ecmp write group %0d count %0d", group, count);
    return c;
  endfunction

  function automatic acl_rule_t acl_any(int rule, int action);
    acl_rule_t r;
    r.rule = rule;
    r.action = action;
    r.family = 1'b1;
    r.proto_any = 1'b1;
    r.protocol = 0;
    r.dscp_any = 1'b1;
    r.dscp = 0;
    r.src_port_lo = 0;
    r.src_port_hi = 16'hFFFF;
    r.dst_port_lo = 0;
    r.dst_port_hi = 16'hFFFF;
    r.src_len = 0;
    r.dst_len = 0;
    r.src = '0;
    r.dst = '0;
    return r;
  endfunction

  typedef struct {
    int index;
    longint first_cycle;
    pnj_command command;
    bit gapped;
  } sent_t;

  typedef struct {
    logic [63:0] data;
    logic last;
  } completion_t;

  `include "pnj_tb_cover.svh"

  class pnj_env;
    virtual pnj_tb_if vif;
    longint cycle;
    int errors;
    string first_error;
    bit abort;
    int watchdog_cycles = 20000;
    int command_watchdog_cycles = 200000;

    // lookup driver
    lookup_item_t lookup_queue[$];
    address_t pool[$];
    int auto_lookups;
    bit auto_recirc;
    bit ipv4_upper_garbage = 1'b1;
    real rate = 1.0;
    real burst = 1.0;
    real tokens;
    int gap_percent;
    bit req_active;
    lookup_item_t req_item;
    logic [15:0] next_tag = '0;

    // recirculation pattern, one flag per request in turn, from the recirculating and plain pools
    bit pattern[$];
    int pattern_position;
    address_t recirc_pool[$];

    // lookup monitor and scoreboard
    lookup_record_t outstanding[$];
    int seed_now = 32'hFFFF;
    longint accepted;
    longint responded;
    longint recirc_accepted;
    longint rsp_first_valid = -1;
    longint last_progress;
    int latency_max;
    int latency_max_recirc;
    longint latency_sum;
    longint latency_count;
    longint parity_responses;
    int max_outstanding;
    longint rsp_idle_cycles;
    bit trace_commands;
    bit keep_latency;
    int latency_log[$];

    // sender freedoms of the lookup and command ports: any tag, and valid lowered while ready is low
    bit random_tags;
    int withdraw_percent;
    int cmd_withdraw_percent;
    longint withdrawn;
    longint cmd_withdrawn;
    bit cmd_pause;

    // requests inside the rate envelope, at most 0.776 n + 3 in any n cycles, in thousandths of a request
    bit envelope_pacing;
    bit envelope_hold;
    longint envelope_level;
    longint envelope_low;
    int burst_position;
    bit recirc_by_envelope;
    bit recirc_history[$];
    longint envelope_requests;
    longint envelope_recirc;

    // requests on given cycles, one flag a cycle, while the plan lasts
    bit req_plan[$];

    // held through a reset by the sender
    bit valid_through_reset;

    // answers judged against the leading parts of the commands in flight as well
    bit ordered_lookups = 1'b1;
    longint ordered_judged;
    real ordered_cpu;

    // response backpressure
    int rsp_ready_percent = 100;
    int long_stall_permille;
    int rsp_low_left;

    // command driver
    pnj_command cmd_queue[$];
    pnj_command cmd_current;
    bit cmd_active;
    bit cmd_valid;
    int cmd_beat;
    int cmd_gap_percent;
    int cmd_hold_left;
    bit cmd_gapped;
    int last_beats_taken;
    longint cpl_delay_min = -1;
    longint cmd_first_cycle;
    sent_t sent[$];
    completion_t completions[$];
    int cpl_transferred;
    int cpl_checked;
    int cpl_ready_percent = 100;

    int status_count[8];
    longint last_completion_cycle;
    logic [63:0] last_completion;

    // counters kept by the testbench
    longint stall_cycles;
    bit sweep_seen;
    longint sweep_cycle;
    bit in_reset;
    bit reset_armed;
    longint reset_release_cycle = -1;

    // reset in mid-traffic, and the table contents it must rebuild, one command per key in completion order
    bit mid_reset_on = 1'b1;
    bit mid_reset_armed;
    bit mid_reset_due;
    bit mid_reset_fired;
    bit restoring;
    longint mid_reset_cycle = -1;
    int mid_reset_hold;
    int reload_completions;
    semaphore apb_lock = new(1);
    int state_seq;
    int state_seq_of[string];
    pnj_command state_command[int];

    longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;
    longint first_accept_cycle = -1;
    longint first_beat_cycle = -1;
    int no_memory_count;
    int no_memory_detail = -1;

    // scenario counts, observers and the commands still visible to some lookup
    pnj_cover scenarios = new();
    pnj_observer observers[$];
    history_t history[$];
    int history_base;
    int presented_count;

    function new(virtual pnj_tb_if vif, int seed);
      this.vif = vif;
      rng_state ^= longint'(seed) * 64'hBF58_476D_1CE4_E5B9;
      void'(next32());
      begin
        pnj_acl_observer acl = new(this);
        observers.push_back(acl);
      end
    endfunction

    // own generator, so that both simulators draw the same stimulus for a seed
    function int unsigned next32();
      rng_state ^= rng_state >> 12;
      rng_state ^= rng_state << 25;
      rng_state ^= rng_state >> 27;
      return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next32() % (32'(hi - lo) + 1));
    endfunction

    function logic [127:0] random128();
      return {next32(), next32(), next32(), next32()};
    endfunction

    function void fail(string text);
      errors++;
      if (errors == 1) first_error = text;
      if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
    endfunction

    function void note(string text);
      $display("cycle %0d: %s", cycle, text);
    endfunction

    function bit idle();
      return outstanding.size() == 0 && lookup_queue.size() == 0 && auto_lookups == 0 && !req_active &&
             cmd_queue.size() == 0 && !cmd_active && sent.size() == 0 && !restoring;
    endfunction

    function void send(pnj_command c);
      cmd_queue.push_back(c);
    endfunction

    function void lookup(lookup_item_t item);
      lookup_queue.push_back(item);
    endfunction

    function lookup_item_t make_item(logic [11:0] vrf, bit family, logic [127:0] dst);
      lookup_item_t item;
      item.req.tag = '0;
      item.req.vrf = vrf;
      item.req.family = family;
      item.req.dst = dst;
      item.req.src = random128();
      item.req.protocol = range(0, 3) == 0 ? 8'd6 : 8'(next32());
      item.req.src_port = 16'(next32());
      item.req.dst_port = range(0, 3) == 0 ? 16'd443 : 16'(next32());
      item.req.dscp = 6'(next32());
      if (!family) begin
        item.req.dst[127:32] = ipv4_upper_garbage && range(0, 1) ? random128() : '0;
        item.req.src[127:32] = ipv4_upper_garbage && range(0, 1) ? random128() : '0;
      end
      item.route_limit = RouteWhole;
      item.parity = 0;
      item.answer = '0;
      item.recirc = family && pnj_model_recirculates(int'(vrf), longint'(dst[127:64]), longint'(dst[63:0])) != 0;
      return item;
    endfunction

    function void add_pool(logic [11:0] vrf, bit family, logic [127:0] addr);
      address_t a;
      a.vrf = vrf;
      a.family = family;
      a.addr = addr;
      pool.push_back(a);
    endfunction

    // next auto lookup, following the recirculation pattern when one is set
    function lookup_item_t auto_item();
      address_t a;
      bit want_recirc = 1'b0;
      if (pattern.size() > 0) begin
        want_recirc = pattern[pattern_position];
        pattern_position = (pattern_position + 1) % pattern.size();
      end
      if (want_recirc && recirc_pool.size() > 0) a = recirc_pool[range(0, recirc_pool.size() - 1)];
      else a = pool[range(0, pool.size() - 1)];
      return make_item(a.vrf, a.family, a.addr);
    endfunction

    function void flush();
      lookup_queue.delete();
      outstanding.delete();
      cmd_queue.delete();
      sent.delete();
      completions.delete();
      auto_lookups = 0;
      req_plan.delete();
      req_active = 1'b0;
      cmd_active = 1'b0;
      cmd_valid = 1'b0;
      cmd_hold_left = 0;
      last_beats_taken = 0;
      cmd_gapped = 1'b0;
      cpl_transferred = 0;
      cpl_checked = 0;
      rsp_first_valid = -1;
      stall_cycles = 0;
      sweep_seen = 1'b0;
      accepted = 0;
      responded = 0;
      recirc_accepted = 0;
      seed_now = 32'hFFFF;
      reload_completions = 0;
      foreach (status_count[i]) status_count[i] = 0;
      first_accept_cycle = -1;
      first_beat_cycle = -1;
      no_memory_count = 0;
      no_memory_detail = -1;
      history.delete();
      history_base = 0;
      presented_count = 0;
      scenarios.last_answer.delete();
      scenarios.last_hash.delete();
    endfunction

    // commands in flight for a lookup: first beat before its response, completion not presented at its acceptance
    function void commands_in_flight(lookup_record_t record, output int list[$]);
      for (int i = history.size() - 1; i >= 0; i--) begin
        if (history[i].presented_cycle >= 0 && history[i].presented_cycle <= record.accept_cycle) break;
        if (history[i].first_cycle < cycle) list.push_front(history_base + i);
      end
    endfunction

    function pnj_command command_at(int index);
      return history[index-history_base].command;
    endfunction

    function void cover_response(lookup_record_t record, response_t r);
      string key;
      int hash;
      if (record.item.recirc) scenarios.hit("recirculated_lookup");
      if (record.item.recirc && scenarios.claimed("recirc_in_update")) begin
        int list[$];
        commands_in_flight(record, list);
        foreach (list[i]) begin
          pnj_command c = command_at(list[i]);
          logic [63:0] head = c.beats[0];
          if ((head[63:56] == OpRouteAdd || head[63:56] == OpRouteDelete) && head[39] && head[38:27] == record.item.req.vrf &&
              c.beats.size() == 3 && int'(head[26:19]) > 67 &&
              c.beats[1] == record.item.req.dst[127:64] && c.beats[2][63:60] == record.item.req.dst[63:60]) begin
            scenarios.hit("recirc_in_update");
            break;
          end
        end
      end
      // a changed answer for one address and one hash means a commit came between the two lookups
      if (scenarios.claimed("commit_between_lookups") && !r.parity_error) begin
        key = $sformatf("%0d/%0d/%0h", record.item.req.vrf, record.item.req.family,
                        record.item.req.family ? record.item.req.dst : {96'b0, record.item.req.dst[31:0]});
        hash = pnj_model_hash(record.seed, int'(record.item.req.family), longint'(record.item.req.src[127:64]),
                              longint'(record.item.req.src[63:0]), longint'(record.item.req.dst[127:64]),
                              longint'(record.item.req.dst[63:0]), int'(record.item.req.protocol),
                              int'(record.item.req.src_port), int'(record.item.req.dst_port));
        if (scenarios.last_answer.exists(key)) begin
          response_t earlier = scenarios.last_answer[key];
          if (earlier.route_hit != r.route_hit || earlier.match_len != r.match_len ||
              (earlier.next_hop != r.next_hop && scenarios.last_hash[key] == hash))
            scenarios.hit("commit_between_lookups");
        end
        scenarios.last_answer[key] = r;
        scenarios.last_hash[key] = hash;
      end
      foreach (observers[i]) observers[i].response(record, r, cycle);
    endfunction

    // a recirculated lookup with a host command of its own key and a route command past bit 67 on its first 68 bits,
    // both in flight
    function void cover_recirc_pair(lookup_record_t record, int list[$]);
      bit host = 1'b0;
      bit deep = 1'b0;
      foreach (list[i]) begin
        pnj_command c = command_at(list[i]);
        logic [63:0] head = c.beats[0];
        if (!head[39] || head[38:27] != record.item.req.vrf || c.beats.size() != 3) continue;
        if ((head[63:56] == OpHostAdd || head[63:56] == OpHostDelete) && {c.beats[1], c.beats[2]} == record.item.req.dst)
          host = 1'b1;
        if ((head[63:56] == OpRouteAdd || head[63:56] == OpRouteDelete) && int'(head[26:19]) > 67 &&
            c.beats[1] == record.item.req.dst[127:64] && c.beats[2][63:60] == record.item.req.dst[63:60])
          deep = 1'b1;
      end
      if (host && deep) scenarios.hit("recirc_host_route_in_flight");
    endfunction

    // a route delete that leaves no route at or below some node offset on its path removes that node
    function void cover_delete(pnj_command c, int index);
      logic [63:0] head = c.beats[0];
      int len = int'(head[26:19]);
      logic [127:0] prefix;
      int opcode;
      int id;
      int status;
      int detail;
      int alt;
      if (!scenarios.claimed("delete_removes_node") || head[63:56] != OpRouteDelete || c.beats.size() < 2) return;
      pnj_model_cmd_expect(index, opcode, id, status, detail, alt);
      if (status != StOk) return;
      prefix = head[39] ? (c.beats.size() > 2 ? {c.beats[1], c.beats[2]} : '0) : {96'b0, c.beats[1][31:0]};
      if (pnj_model_route_find(int'(head[38:27]), int'(head[39]), len, longint'(prefix[127:64]), longint'(prefix[63:0])) >= 0)
        return;
      for (int offset = 8; offset <= len; offset += 6)
        if (pnj_model_routes_under(int'(head[38:27]), int'(head[39]), offset, longint'(prefix[127:64]),
                                   longint'(prefix[63:0])) == 0) begin
          scenarios.hit("delete_removes_node");
          return;
        end
    endfunction

    // completions

    function void check_completions();
      while (completions.size() > 0 && sent.size() > 0) begin
        completion_t c = completions.pop_front();
        sent_t s = sent.pop_front();
        int status = int'(c.data[35:32]);
        int detail = int'(c.data[47:40]);
        int opcode = int'(c.data[15:8]);
        int id = int'(c.data[31:16]);
        if (c.data[63:48] != 0 || c.data[39:36] != 0 || c.data[7:0] != 0)
          fail($sformatf("completion %h has reserved bits set", c.data));
        if (c.last !== 1'b1) fail($sformatf("completion %h without TLAST", c.data));
        if (status == StUnsupported)
          fail($sformatf("%s: completed UNSUPPORTED (unit not built)", s.command.name));
        if (!pnj_model_cmd_complete(s.index, opcode, id, status, detail))
          fail($sformatf("%s: %s", s.command.name, pnj_model_message()));
        if (s.command.expect_status >= 0 &&
            (status != s.command.expect_status || detail != s.command.expect_detail))
          fail($sformatf("%s: test expects status %0d detail %0d, seen %0d detail %0d", s.command.name,
                         s.command.expect_status, s.command.expect_detail, status, detail));
        if (status == StNoMemory) begin
          no_memory_count++;
          if (no_memory_detail < 0) no_memory_detail = detail;
        end
        status_count[status]++;
        scenarios.hit({"status_", status_name(status)});
        if (status == StMalformed) scenarios.hit($sformatf("malformed_reason_%0d", detail));
        if (status == StMalformed && s.command.early_fault && s.gapped) scenarios.hit("malformed_early_fault_gap");
        if (status == StParity) scenarios.hit({"update_parity_", memory_class(detail)});
        record_state(s.command, status);
        if (cpl_checked - history_base >= 0 && cpl_checked - history_base < history.size()) begin
          history[cpl_checked-history_base].status = status;
          history[cpl_checked-history_base].detail = detail;
          foreach (observers[i]) observers[i].completion(history[cpl_checked-history_base], cpl_checked);
        end
        cpl_checked++;
        if (trace_commands)
          note($sformatf("command %0d completed %0d: %s (first beat at cycle %0d)", s.index, status, s.command.name,
                         s.first_cycle));
      end
    endfunction

    function string state_key(pnj_command c);
      logic [63:0] head = c.beats[0];
      case (head[63:56])
        OpRouteAdd, OpRouteDelete:
          return $sformatf("route %0d %0d %0d %h %h", head[39], head[38:27], head[26:19], c.beats[1],
                           c.beats.size() > 2 ? c.beats[2] : 64'b0);
        OpHostAdd, OpHostDelete:
          return $sformatf("host %0d %0d %h %h", head[39], head[38:27], c.beats[1],
                           c.beats.size() > 2 ? c.beats[2] : 64'b0);
        OpAclWrite, OpAclDelete: return $sformatf("acl %0d", head[39:30]);
        OpEcmpWrite: return $sformatf("ecmp %0d", head[39:30]);
        default: return "";
      endcase
    endfunction

    function void record_state(pnj_command c, int status);
      string key = state_key(c);
      logic [7:0] opcode = c.beats[0][63:56];
      if (status != StOk || key == "") return;
      if (state_seq_of.exists(key)) begin
        state_command.delete(state_seq_of[key]);
        state_seq_of.delete(key);
      end
      if (opcode == OpRouteDelete || opcode == OpHostDelete || opcode == OpAclDelete) return;
      state_seq_of[key] = state_seq;
      state_command[state_seq] = c;
      state_seq++;
    endfunction

    // scoreboard

    function void check_response(response_t r);
      lookup_record_t rec;
      int latency;
      if (outstanding.size() == 0) begin
        fail($sformatf("response tag %h with no request outstanding", r.tag));
        return;
      end
      rec = outstanding.pop_front();
      responded++;
      last_progress = cycle;
      latency = int'(rsp_first_valid - rec.accept_cycle);
      if (keep_latency) latency_log.push_back(latency);
      if (rec.item.recirc) begin
        if (latency > latency_max_recirc) latency_max_recirc = latency;
      end else begin
        if (latency > latency_max) latency_max = latency;
        latency_sum += latency;
        latency_count++;
      end
      if (r.tag !== rec.item.req.tag) begin
        fail($sformatf("response out of order: tag %h, expected %h", r.tag, rec.item.req.tag));
        return;
      end
      if (r.parity_error) parity_responses++;
      if (rec.item.parity == 0 && r.parity_error) begin
        fail($sformatf("tag %h: parity_error set on a lookup that read no bad word", r.tag));
        return;
      end
      if ((rec.item.parity == 1 || rec.item.parity == 3 || rec.item.parity == 4) && !r.parity_error) begin
        fail($sformatf("tag %h: parity_error clear on a lookup that read a bad word", r.tag));
        return;
      end
      if (rec.item.parity == 2 && r.parity_error) return;
      if (rec.item.parity == 4) begin
        response_t want = rec.item.answer;
        if ({r.route_hit, r.next_hop, r.match_len, r.acl_hit, r.acl_rule, r.acl_action} !==
            {want.route_hit, want.next_hop, want.match_len, want.acl_hit, want.acl_rule, want.acl_action})
          fail($sformatf("tag %h vrf %0d %s dst %h after a bad word: route_hit %0d next_hop %0d match_len %0d acl %0d/%0d/%0d, expected %0d %0d %0d acl %0d/%0d/%0d",
                         r.tag, rec.item.req.vrf, rec.item.req.family ? "ipv6" : "ipv4",
                         rec.item.req.family ? rec.item.req.dst : {96'b0, rec.item.req.dst[31:0]}, r.route_hit,
                         r.next_hop, r.match_len, r.acl_hit, r.acl_rule, r.acl_action, want.route_hit, want.next_hop,
                         want.match_len, want.acl_hit, want.acl_rule, want.acl_action));
        return;
      end
      // a bad acl word met: only the acl miss is known
      if (rec.item.parity == 3) begin
        if (r.acl_hit || r.acl_rule != 0 || r.acl_action != 0)
          fail($sformatf("tag %h: acl rule %0d action %0d after a bad acl word", r.tag, r.acl_rule, r.acl_action));
        return;
      end
      if (!r.route_hit && (r.next_hop != 0 || r.match_len != 0))
        fail($sformatf("tag %h: route miss with next_hop %0d match_len %0d", r.tag, r.next_hop, r.match_len));
      if (!r.acl_hit && (r.acl_rule != 0 || r.acl_action != 0))
        fail($sformatf("tag %h: acl miss with rule %0d action %0d", r.tag, r.acl_rule, r.acl_action));
      if (!pnj_model_lookup_check(
              int'(rec.item.req.vrf), int'(rec.item.req.family), longint'(rec.item.req.src[127:64]),
              longint'(rec.item.req.src[63:0]), longint'(rec.item.req.dst[127:64]), longint'(rec.item.req.dst[63:0]),
              int'(rec.item.req.protocol), int'(rec.item.req.src_port), int'(rec.item.req.dst_port),
              int'(rec.item.req.dscp), rec.seed, rec.first_optional, rec.item.route_limit, int'(r.route_hit),
              int'(r.next_hop), int'(r.match_len), int'(r.acl_hit), int'(r.acl_rule), int'(r.acl_action)))
        fail($sformatf("tag %h vrf %0d %s dst %h accepted at cycle %0d after %0d completions: %s", r.tag,
                       rec.item.req.vrf, rec.item.req.family ? "ipv6" : "ipv4",
                       rec.item.req.family ? rec.item.req.dst : {96'b0, rec.item.req.dst[31:0]}, rec.accept_cycle,
                       rec.first_optional, pnj_model_message()));
      else begin
        if (ordered_lookups) begin
          real started = pnj_model_cpu_seconds();
          check_ordered(rec, r);
          ordered_cpu += pnj_model_cpu_seconds() - started;
        end
        cover_response(rec, r);
      end
    endfunction

    function void check_ordered(lookup_record_t rec, response_t r);
      int verdict;
      if (rec.item.parity != 0 || r.parity_error) return;
      verdict = pnj_model_lookup_check_ordered(
          int'(rec.item.req.vrf), int'(rec.item.req.family), longint'(rec.item.req.src[127:64]),
          longint'(rec.item.req.src[63:0]), longint'(rec.item.req.dst[127:64]), longint'(rec.item.req.dst[63:0]),
          int'(rec.item.req.protocol), int'(rec.item.req.src_port), int'(rec.item.req.dst_port),
          int'(rec.item.req.dscp), rec.seed, rec.first_optional, rec.item.route_limit, int'(r.route_hit),
          int'(r.next_hop), int'(r.match_len), int'(r.acl_hit), int'(r.acl_rule), int'(r.acl_action));
      if (verdict == 1) begin
        int list[$];
        ordered_judged++;
        commands_in_flight(rec, list);
        if (list.size() > 0) scenarios.hit("ordered_in_flight");
        if (list.size() > 0 && rec.item.recirc) scenarios.hit("recirc_ordered_in_flight");
        if (rec.item.recirc && scenarios.claimed("recirc_host_route_in_flight")) cover_recirc_pair(rec, list);
      end
      if (verdict == 0)
        fail($sformatf("tag %h vrf %0d %s dst %h%s accepted at cycle %0d after %0d completions: %s", r.tag,
                       rec.item.req.vrf, rec.item.req.family ? "ipv6" : "ipv4",
                       rec.item.req.family ? rec.item.req.dst : {96'b0, rec.item.req.dst[31:0]},
                       rec.item.recirc ? " (recirculated)" : "", rec.accept_cycle, rec.first_optional,
                       pnj_model_message()));
    endfunction

    // one clock edge: monitors on the values before the edge, then the drivers

    function void tick();
      bit rsp_fire;
      bit cpl_fire;
      bit req_fire;
      bit cmd_fire;
      int presented;
      int next_seed = -1;

      cycle++;

      if (vif.rst_n !== 1'b1) begin
        if (reset_armed && (vif.req_ready !== 1'b0 || vif.cmd_tready !== 1'b0 || vif.rsp_valid !== 1'b0 ||
                            vif.cpl_tvalid !== 1'b0 || vif.apb_pready !== 1'b0 || vif.irq !== 1'b0))
          fail("an output is not low during reset");
        drive_idle();
        return;
      end
      if (reset_release_cycle >= 0 && cycle - reset_release_cycle <= 2 && vif.apb_pready !== 1'b0)
        fail("apb_pready high before the internal reset ended");

      rsp_fire = vif.rsp_valid === 1'b1 && vif.rsp_ready === 1'b1;
      cpl_fire = vif.cpl_tvalid === 1'b1 && vif.cpl_tready === 1'b1;
      req_fire = vif.req_valid === 1'b1 && vif.req_ready === 1'b1;
      cmd_fire = vif.cmd_tvalid === 1'b1 && vif.cmd_tready === 1'b1;

      if (!sweep_seen && (vif.req_ready === 1'b1 || vif.cmd_tready === 1'b1)) begin
        sweep_seen = 1'b1;
        sweep_cycle = cycle;
      end
      if (sweep_seen && vif.req_valid === 1'b1 && vif.req_ready !== 1'b1) begin
        stall_cycles++;
        scenarios.hit("req_stall");
      end
      if (vif.rsp_valid === 1'b1 && vif.rsp_ready !== 1'b1) scenarios.hit("rsp_backpressure");
      if (vif.rsp_valid !== 1'b1) rsp_idle_cycles++;
      if (vif.cpl_tvalid === 1'b1 && vif.cpl_tready !== 1'b1) scenarios.hit("cpl_backpressure");

      // responses
      if (vif.rsp_valid === 1'b1 && rsp_first_valid < 0) rsp_first_valid = cycle;
      if (rsp_fire) begin
        check_response(response_t'(vif.rsp));
        rsp_first_valid = -1;
      end

      // completions; a completion is presented from its first valid cycle
      presented = cpl_transferred + (vif.cpl_tvalid === 1'b1 ? 1 : 0);
      if (presented > presented_count) begin
        if (presented > last_beats_taken)
          fail($sformatf("completion %h presented before the cycle after the last beat of its command (%s)",
                         vif.cpl_tdata, cmd_active ? cmd_current.name : "no command being sent"));
        if (presented_count - history_base >= 0 && presented_count - history_base < history.size()) begin
          history[presented_count-history_base].presented_cycle = cycle;
          if (cpl_delay_min < 0 || cycle - history[presented_count-history_base].last_cycle < cpl_delay_min)
            cpl_delay_min = cycle - history[presented_count-history_base].last_cycle;
        end
        presented_count = presented;
      end
      if (cpl_fire) begin
        completion_t c;
        c.data = vif.cpl_tdata;
        c.last = vif.cpl_tlast;
        completions.push_back(c);
        cpl_transferred++;
        last_completion_cycle = cycle;
        last_completion = vif.cpl_tdata;
        if (sent.size() == 0 && !cmd_active) fail($sformatf("completion %h with no command outstanding", c.data));
      end

      // requests
      if (req_fire) begin
        lookup_record_t rec;
        rec.item = req_item;
        rec.accept_cycle = cycle;
        rec.first_optional = presented;
        rec.seed = seed_now;
        outstanding.push_back(rec);
        if (first_accept_cycle < 0) first_accept_cycle = cycle;
        accepted++;
        if (req_item.recirc) recirc_accepted++;
        req_active = 1'b0;
        if (outstanding.size() == 1) last_progress = cycle;
        if (outstanding.size() == 151) scenarios.hit("lookups_outstanding_full");
        if (outstanding.size() > max_outstanding) begin
          max_outstanding = outstanding.size();
          if (max_outstanding == 153) fail("more than 152 lookups accepted and not yet answered");
        end
      end

      // command beats
      if (cmd_active && cmd_beat > 0 && vif.cmd_tvalid !== 1'b1) cmd_gapped = 1'b1;
      if (cmd_fire) begin
        int index;
        if (cmd_beat == 0) cmd_first_cycle = cycle;
        if (cmd_beat == cmd_current.hold_beat) cmd_hold_left = cmd_current.hold_cycles;
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        index = pnj_model_cmd_beat(longint'(vif.cmd_tdata), int'(vif.cmd_tlast));
        if ((vif.cmd_tlast === 1'b1) != cmd_current.last[cmd_beat]) fail("command driver lost its framing");
        cmd_valid = 1'b0;
        cmd_beat++;
        if (vif.cmd_tlast === 1'b1) begin
          sent_t s;
          history_t h;
          s.index = index;
          s.first_cycle = cmd_first_cycle;
          s.command = cmd_current;
          s.gapped = cmd_gapped;
          sent.push_back(s);
          last_beats_taken++;
          h.command = cmd_current;
          h.first_cycle = cmd_first_cycle;
          h.last_cycle = cycle;
          h.presented_cycle = -1;
          h.status = -1;
          h.detail = 0;
          history.push_back(h);
          cover_delete(cmd_current, index);
          cmd_active = 1'b0;
          if (sent.size() == 1) last_completion_cycle = cycle;
        end
      end
      if (cpl_fire || cmd_fire) check_completions();

      // hash seed writes apply to requests accepted from the next cycle
      if (vif.apb_psel === 1'b1 && vif.apb_penable === 1'b1 && vif.apb_pready === 1'b1 && vif.apb_pwrite === 1'b1 &&
          vif.apb_paddr[11:2] == RegHashSeed[11:2])
        next_seed = int'(vif.apb_pwdata[15:0]);
      if (next_seed >= 0) seed_now = next_seed;

      // watchdogs
      if (outstanding.size() > 0 && cycle - last_progress > watchdog_cycles) begin
        fail($sformatf("no response for %0d cycles with %0d lookups outstanding", watchdog_cycles,
                       outstanding.size()));
        abort = 1'b1;
      end
      if (sent.size() > 0 && cycle - last_completion_cycle > command_watchdog_cycles) begin
        fail($sformatf("no completion for %0d cycles: %s", command_watchdog_cycles, sent[0].command.name));
        abort = 1'b1;
      end

      if ((cycle & 255) == 0) retire();
      drive();
    endfunction

    function void retire();
      int first_kept = cpl_checked;
      longint oldest = outstanding.size() > 0 ? outstanding[0].accept_cycle : cycle;
      while (history.size() > 64 && history[0].presented_cycle >= 0 && history[0].presented_cycle < oldest) begin
        void'(history.pop_front());
        history_base++;
      end
      foreach (outstanding[i])
        if (outstanding[i].first_optional < first_kept) first_kept = outstanding[i].first_optional;
      pnj_model_retire(first_kept);
    endfunction

    function void drive_idle();
      if (!valid_through_reset) begin
        vif.req_valid <= 1'b0;
        vif.cmd_tvalid <= 1'b0;
      end
      vif.rsp_ready <= 1'b0;
      vif.cpl_tready <= 1'b0;
    endfunction

    function logic [15:0] new_tag();
      if (!random_tags) return next_tag++;
      case (range(0, 4))
        0: return req_item.req.tag;
        1: return range(0, 1) ? 16'hFFFF : 16'h0000;
        2: return next_tag++;
        default: return 16'(next32());
      endcase
    endfunction

    // recirculation at the start of a burst, as far as the envelope's three limits allow
    function bit envelope_wants_recirc();
      int last16 = 0;
      int last128 = 0;
      if (burst_position >= 4) return 1'b0;
      foreach (recirc_history[i]) begin
        if (i >= recirc_history.size() - 15) last16 += recirc_history[i];
        last128 += recirc_history[i];
      end
      return last16 < 4 && last128 < 18 && 100 * (envelope_recirc + 1) <= 14 * (envelope_requests + 1);
    endfunction

    function void envelope_note(bit recirc);
      recirc_history.push_back(recirc);
      if (recirc_history.size() > 127) void'(recirc_history.pop_front());
      envelope_requests++;
      if (recirc) envelope_recirc++;
    endfunction

    function void drive();
      bit withdraw_req;
      bit withdraw_cmd;
      bit pace;
      bit picked;
      logic [15:0] tag;

      // lookups
      tokens += rate;
      if (tokens > burst) tokens = burst;
      withdraw_req = req_active && sweep_seen && withdraw_percent > 0 && vif.req_ready !== 1'b1 &&
                     range(0, 99) < withdraw_percent;
      if (withdraw_req) begin
        lookup_queue.push_front(req_item);
        req_active = 1'b0;
        withdrawn++;
      end
      if (req_plan.size() > 0) pace = req_plan.pop_front();
      else if (envelope_pacing) pace = !envelope_hold && envelope_level + 224 - envelope_low <= 3000;
      else pace = tokens >= 1.0;
      if (!req_active && !in_reset && !withdraw_req) begin
        if (lookup_queue.size() == 0 && auto_lookups > 0 && pool.size() > 0 && cpl_checked >= reload_completions &&
            (pace || !envelope_pacing)) begin
          if (recirc_by_envelope) begin
            bit want = envelope_wants_recirc() && recirc_pool.size() > 0;
            address_t a = want ? recirc_pool[range(0, recirc_pool.size() - 1)] : pool[range(0, pool.size() - 1)];
            lookup_queue.push_back(make_item(a.vrf, a.family, a.addr));
            envelope_note(lookup_queue[$].recirc);
          end else begin
            lookup_queue.push_back(auto_item());
          end
          auto_lookups--;
        end
        if (lookup_queue.size() > 0 && pace && (gap_percent == 0 || range(0, 99) >= gap_percent)) begin
          tag = new_tag();
          req_item = lookup_queue.pop_front();
          req_item.req.tag = tag;
          req_active = 1'b1;
          picked = 1'b1;
          tokens -= 1.0;
        end
      end
      if (envelope_pacing) begin
        envelope_level += picked ? 224 : -776;
        if (envelope_level < envelope_low) envelope_low = envelope_level;
        burst_position = picked ? burst_position + 1 : 0;
      end
      vif.req_valid <= req_active;
      if (req_active) vif.req <= req_item.req;

      // response backpressure
      if (rsp_low_left > 0) begin
        rsp_low_left--;
        vif.rsp_ready <= 1'b0;
      end else if (long_stall_permille > 0 && range(0, 999) < long_stall_permille) begin
        rsp_low_left = range(50, 600);
        vif.rsp_ready <= 1'b0;
      end else begin
        vif.rsp_ready <= rsp_ready_percent >= 100 || range(0, 99) < rsp_ready_percent;
      end

      // commands
      if (!cmd_active && cmd_queue.size() > 0 && !in_reset) begin
        cmd_current = cmd_queue.pop_front();
        cmd_active = 1'b1;
        cmd_beat = 0;
        cmd_gapped = 1'b0;
      end
      withdraw_cmd = cmd_valid && sweep_seen && cmd_withdraw_percent > 0 && vif.cmd_tready !== 1'b1 && !in_reset &&
                     range(0, 99) < cmd_withdraw_percent;
      if (withdraw_cmd) begin
        cmd_valid = 1'b0;
        cmd_withdrawn++;
      end
      if (cmd_hold_left > 0) cmd_hold_left--;
      else if (cmd_active && !cmd_valid && !withdraw_cmd && !(cmd_pause && cmd_beat > 0) &&
               (cmd_gap_percent == 0 || range(0, 99) >= cmd_gap_percent))
        cmd_valid = 1'b1;
      vif.cmd_tvalid <= cmd_valid;
      if (cmd_valid) begin
        vif.cmd_tdata <= cmd_current.beats[cmd_beat];
        vif.cmd_tlast <= cmd_current.last[cmd_beat];
      end
      vif.cpl_tready <= cpl_ready_percent >= 100 || range(0, 99) < cpl_ready_percent;
    endfunction

    // apb, with a lock that a reset in mid-traffic holds so that the case's accesses never come between its own

    task apb_transfer(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                      output bit slverr, output int waits);
      apb_lock.get(1);
      apb_access(write, addr, wdata, rdata, slverr, waits);
      apb_lock.put(1);
    endtask

    task apb_access(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                    output bit slverr, output int waits);
      vif.apb_psel <= 1'b1;
      vif.apb_penable <= 1'b0;
      vif.apb_pwrite <= write;
      vif.apb_paddr <= addr;
      vif.apb_pwdata <= wdata;
      @(posedge vif.clk);
      vif.apb_penable <= 1'b1;
      waits = -1;
      do begin
        @(posedge vif.clk);
        waits++;
      end while (vif.apb_pready !== 1'b1);
      rdata = vif.apb_prdata;
      slverr = vif.apb_pslverr;
      vif.apb_psel <= 1'b0;
      vif.apb_penable <= 1'b0;
    endtask

    task read(logic [11:0] addr, output logic [31:0] data);
      bit slverr;
      int waits;
      apb_transfer(1'b0, addr, '0, data, slverr, waits);
      if (slverr) fail($sformatf("apb read of 0x%03h answered with pslverr", addr));
    endtask

    task write(logic [11:0] addr, logic [31:0] data);
      logic [31:0] unused;
      bit slverr;
      int waits;
      apb_transfer(1'b1, addr, data, unused, slverr, waits);
      if (slverr) fail($sformatf("apb write of 0x%03h answered with pslverr", addr));
    endtask

    task expect_reg(logic [11:0] addr, logic [31:0] expected, string name);
      logic [31:0] data;
      read(addr, data);
      if (data !== expected) fail($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", name, addr, data, expected));
    endtask

    // reset

    // asserted between clock edges so that no monitor runs on a half-flushed state
    task reset_dut(int hold, bit keep_case = 1'b0);
      bit asynchronous = vif.rst_n === 1'b1;
      @(negedge vif.clk);
      if (asynchronous) begin
        if (outstanding.size() > 0 || req_active) scenarios.hit("reset_in_traffic");
        if (cmd_active) scenarios.hit({"reset_during_", opcode_name(cmd_current.beats[0][63:56])});
        foreach (sent[i]) scenarios.hit({"reset_during_", opcode_name(sent[i].command.beats[0][63:56])});
      end
      vif.rst_n = 1'b0;
      in_reset = 1'b1;
      if (keep_case) keep_commands();
      state_seq_of.delete();
      state_command.delete();
      flush();
      pnj_model_reset();
      vif.apb_psel <= 1'b0;
      vif.apb_penable <= 1'b0;
      // outputs are checked from the first edge after an asynchronous assertion, and
      // otherwise from the second, once the first edge has reset the flops
      if (!asynchronous) @(negedge vif.clk);
      reset_armed = 1'b1;
      repeat (hold) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      reset_release_cycle = cycle + 1;
      repeat (2) @(posedge vif.clk);
      in_reset = 1'b0;
    endtask

    // what the case still expects after a reset in mid-traffic: the table contents as completed, then every
    // command not seen to complete, then the lookups not yet presented
    pnj_command kept_commands[$];
    lookup_item_t kept_lookups[$];
    int kept_auto_lookups;

    function pnj_command reload(pnj_command c);
      pnj_command r = new();
      r.beats = c.beats;
      r.last = c.last;
      r.name = {"reload of ", c.name};
      return r;
    endfunction

    int state_commands;

    function void keep_commands();
      state_commands = state_command.num();
      kept_commands.delete();
      foreach (state_command[seq]) kept_commands.push_back(reload(state_command[seq]));
      foreach (sent[i]) if (sent[i].command.resend) kept_commands.push_back(sent[i].command);
      if (cmd_active && cmd_current.resend) kept_commands.push_back(cmd_current);
      foreach (cmd_queue[i]) if (cmd_queue[i].resend) kept_commands.push_back(cmd_queue[i]);
      kept_lookups = lookup_queue;
      kept_auto_lookups = auto_lookups;
    endfunction

    function void arm_mid_reset(longint at, int hold);
      mid_reset_armed = 1'b1;
      mid_reset_due = 1'b0;
      mid_reset_fired = 1'b0;
      mid_reset_cycle = at;
      mid_reset_hold = hold;
    endfunction

    // reset at the planned cycle with a register read in its access phase, then a lookup, a command and a
    // register read in the first cycle after reset, and the case's own traffic behind them
    task mid_reset();
      logic [31:0] data;
      bit slverr;
      int waits;
      pnj_command probe;
      logic [63:0] head;
      lookup_item_t item;
      int waited = 0;
      while (!abort && !mid_reset_due && cycle < mid_reset_cycle) @(posedge vif.clk);
      if (abort) return;

      // lookups and a command of its own where the case has none in flight, and that command is not sent again
      if (outstanding.size() == 0 && !req_active)
        for (int i = 0; i < 8; i++)
          lookup(pool.size() > 0 ? auto_item() : make_item(12'(range(0, 4095)), 1'(range(0, 1)), random128()));
      if (sent.size() == 0 && !cmd_active && cmd_queue.size() == 0) begin
        pnj_command filler = new();
        filler.add({OpRouteDelete, 16'hFFFE, 1'b0, 12'd4095, 8'd24, 4'b0, 15'b0});
        filler.add({32'b0, 8'd198, 8'd18, 8'(range(0, 255)), 8'd0});
        filler.close();
        filler.name = "route delete cut off by the reset";
        filler.resend = 1'b0;
        cmd_queue.push_back(filler);
      end
      while (!abort && waited < 2000 && (outstanding.size() == 0 || !(sent.size() > 0 || (cmd_active && cmd_beat > 0))))
      begin
        @(posedge vif.clk);
        waited++;
      end
      apb_lock.get(1);
      mid_reset_fired = 1'b1;
      restoring = 1'b1;
      note($sformatf("reset in mid-traffic: %0d lookups and %0d commands outstanding, held %0d cycles",
                     outstanding.size(), sent.size() + (cmd_active ? 1 : 0), mid_reset_hold));
      vif.apb_psel <= 1'b1;
      vif.apb_penable <= 1'b0;
      vif.apb_pwrite <= 1'b0;
      vif.apb_paddr <= RegLookups;
      @(posedge vif.clk);
      vif.apb_penable <= 1'b1;
      reset_dut(mid_reset_hold, 1'b1);

      // a delete of a route held before the reset must find nothing
      probe = null;
      for (int i = 0; i < state_commands; i++)
        if (kept_commands[i].beats[0][63:56] == OpRouteAdd && probe == null) begin
          probe = new();
          probe.beats = kept_commands[i].beats;
          probe.last = kept_commands[i].last;
          probe.beats[0][63:56] = OpRouteDelete;
          probe.beats[0][14:0] = '0;
        end
      if (probe == null) begin
        probe = new();
        probe.add({OpRouteDelete, 16'hFFFF, 1'b0, 12'd0, 8'd24, 4'b0, 15'b0});
        probe.add({32'b0, 8'd192, 8'd0, 8'd2, 8'd0});
        probe.close();
      end
      head = probe.beats[0];
      probe.name = $sformatf("route delete after reset, vrf %0d /%0d", head[38:27], head[26:19]);
      probe.expect_completion(StNotFound);
      item = pool.size() > 0 ? auto_item() : make_item(12'(range(0, 4095)), 1'(range(0, 1)), random128());

      cmd_queue = {kept_commands, cmd_queue};
      // no new auto lookups until the tables are back, to keep the case near its own length
      reload_completions = 1 + state_commands;
      lookup_queue = {kept_lookups, lookup_queue};
      if (auto_lookups < kept_auto_lookups) auto_lookups = kept_auto_lookups;
      cmd_current = probe;
      cmd_active = 1'b1;
      cmd_beat = 0;
      cmd_valid = 1'b1;
      vif.cmd_tvalid <= 1'b1;
      vif.cmd_tdata <= probe.beats[0];
      vif.cmd_tlast <= probe.last[0];
      req_item = item;
      req_item.req.tag = next_tag++;
      req_active = 1'b1;
      vif.req_valid <= 1'b1;
      vif.req <= req_item.req;
      foreach (observers[i]) observers[i].restart();
      restoring = 1'b0;

      apb_access(1'b0, RegId, '0, data, slverr, waits);
      if (data !== 32'h504E_4A01 || slverr || waits != 0)
        fail($sformatf("ID in the first cycle after reset: 0x%08h, pslverr %0d, %0d wait states", data, slverr, waits));
      apb_lock.put(1);
      while (!sweep_seen && !abort) @(posedge vif.clk);
      @(posedge vif.clk);
      if (first_accept_cycle != sweep_cycle)
        fail($sformatf("lookup held through the sweep accepted at cycle %0d, ports ready at %0d", first_accept_cycle,
                       sweep_cycle));
      if (first_beat_cycle != sweep_cycle)
        fail($sformatf("command held through the sweep accepted at cycle %0d, ports ready at %0d", first_beat_cycle,
                       sweep_cycle));
      note($sformatf("sweep done, %0d commands to send again", kept_commands.size()));
    endtask

    task wait_cycles(int n);
      repeat (n) @(posedge vif.clk);
    endtask

    task wait_sweep(int limit);
      int waited = 0;
      while (!sweep_seen && waited < limit && !abort) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!sweep_seen) begin
        fail($sformatf("ports not ready %0d cycles after reset", limit));
        abort = 1'b1;
      end
    endtask

    task wait_idle(int limit = 2000000);
      longint start = cycle;
      while (!idle() && !abort && cycle - start < limit) @(posedge vif.clk);
      if (!idle() && !abort) begin
        fail($sformatf("not idle after %0d cycles: %0d lookups and %0d commands outstanding", limit,
                       outstanding.size(), sent.size() + cmd_queue.size()));
        abort = 1'b1;
      end
    endtask

    // sends a command and waits for its completion
    task run(pnj_command c);
      send(c);
      wait_idle();
    endtask
  endclass

  // reset in mid-traffic at a cycle of the case's traffic window
  class pnj_reset_plan;
    pnj_env env;
    int span;
    longint at;
    int hold;

    function new(pnj_env env, int span);
      this.env = env;
      this.span = span;
    endfunction

    // drawn from the case's own generator, so that both simulators reset at the same cycle
    function void post_randomize();
      at = env.cycle + longint'(env.range(span / 8, span));
      hold = env.range(1, 20);
    endfunction
  endclass

  virtual class pnj_backdoor_port;
    pure virtual function bit read_word(int mem_id, int addr, output logic [1023:0] word);
    pure virtual function void flip_bit(int mem_id, int addr, int bit_index);
    pure virtual function int alloc_value(int index, int item);
    pure virtual function int refusal_value(int item);
    pure virtual function void clear_refusals();
  endclass

  `include "pnj_tb_walker.svh"
  `include "pnj_tb_tests.svh"

endpackage
