  // scenarios a case sets out to reach, counted by the testbench
  typedef class pnj_env;

  typedef struct {
    pnj_command command;
    longint first_cycle;
    longint last_cycle;
    longint presented_cycle;
    int status;
    int detail;
  } history_t;

  virtual class pnj_observer;
    pure virtual function void response(lookup_record_t record, response_t rsp, longint cycle);
    pure virtual function void completion(history_t entry, int index);

    // tables emptied by a reset in mid-traffic
    virtual function void restart();
    endfunction
  endclass

  function automatic string status_name(int status);
    string names[7] = '{"OK", "MALFORMED", "NOT_FOUND", "NO_MEMORY", "TABLE_FULL", "IN_USE", "PARITY"};
    return status >= 0 && status < 7 ? names[status] : "UNKNOWN";
  endfunction

  function automatic string opcode_name(logic [7:0] opcode);
    case (opcode)
      8'h01: return "route_add";
      8'h02: return "route_delete";
      8'h03: return "host_add";
      8'h04: return "host_delete";
      8'h05: return "acl_write";
      8'h06: return "acl_delete";
      8'h07: return "ecmp_write";
      default: return "bad_opcode";
    endcase
  endfunction

  function automatic string memory_class(int mem);
    if (mem == 0) return "vrf";
    if (mem == 1) return "root";
    if (mem >= 2 && mem <= 11) return "wide_node";
    if (mem >= 12 && mem <= 21) return "compact_node";
    if (mem == 22) return "result";
    if (mem == 23 || mem == 24) return "ecmp";
    if (mem == 25 || mem == 26) return "host";
    return "acl";
  endfunction

  class pnj_cover;
    int unsigned counts[string];
    string claims[$];
    response_t last_answer[string];
    int last_hash[string];

    function void hit(string name);
      if (counts.exists(name)) counts[name]++;
      else counts[name] = 1;
    endfunction

    function int unsigned count(string name);
      return counts.exists(name) ? counts[name] : 0;
    endfunction

    function bit claimed(string name);
      foreach (claims[i]) if (claims[i] == name) return 1'b1;
      return 1'b0;
    endfunction

    function void claim(string name);
      if (!claimed(name)) claims.push_back(name);
    endfunction

    // what the cases of the top-level testbench set out to reach
    function void claim_case(string name);
      string list[$];
      string kinds[3] = '{"compact", "wide", "result"};
      int sizes[2] = '{8, 64};
      string moves[4] = '{"insert_first", "insert_last", "remove_first", "remove_last"};
      case (name)
        "malformed_commands":
          for (int reason = 1; reason <= 8; reason++) list.push_back($sformatf("malformed_reason_%0d", reason));
        "default_delete_traffic", "add_delete_back_to_back", "host_and_trie_32": list = '{"commit_between_lookups"};
        "last_prefix_shrink", "root_chunk_full": list = '{"delete_removes_node"};
        "recirc_subtree_update": list = '{"recirculated_lookup", "recirc_in_update"};
        "route_delete_twice": list = '{"status_NOT_FOUND", "recirculated_lookup", "delete_removes_node"};
        "exhaustion_mid_insert", "alloc_fill": list = '{"status_NO_MEMORY"};
        "response_stall", "response_backpressure":
          list = '{"rsp_backpressure", "req_stall", "lookups_outstanding_full"};
        "register_counters": list = '{"req_stall", "rsp_backpressure", "cpl_backpressure"};
        "lookup_parity_inject": list = '{"lookup_parity_vrf", "lookup_parity_root", "lookup_parity_result"};
        "update_parity_copy": list = '{"status_PARITY"};
        "acl_rules": list = '{"status_IN_USE"};
        "acl_parity_rollback": list = '{"status_PARITY", "acl_parity_in_undo"};
        "latency", "rate_share", "rate_burst", "rate_share_full", "rate_burst_full": list = '{"recirculated_lookup"};
        "reset_mid_traffic", "reset_first_cycle", "apb_held_reset": list = '{"reset_in_traffic"};
        "envelope_edges", "lookup_latency", "worst_queueing": list = '{"recirculated_lookup"};
        "recirc_backpressure":
          list = '{"recirculated_lookup", "rsp_backpressure", "req_stall", "lookups_outstanding_full"};
        "port_handshake", "valid_withdraw": list = '{"rsp_backpressure", "cpl_backpressure", "req_stall"};
        "lookup_parity_pass2": list = '{"recirculated_lookup"};
        "hash_seed_timing": list = '{"rsp_backpressure", "lookups_outstanding_full"};
        "ecmp_rewrite_inflight": list = '{"ecmp_inflight_old", "ecmp_inflight_new", "ecmp_mix_visible"};
        "ecmp_route_before_group": list = '{"ecmp_unwritten_miss", "ecmp_hit_after_write"};
        "ecmp_member_exhaustion": list = '{"status_NO_MEMORY", "ecmp_write_after_no_memory"};
        "ecmp_group_sizes":
          list = '{"ecmp_count_1", "ecmp_count_64", "ecmp_member_first", "ecmp_member_last", "ecmp_every_member_of_64"};
        "ecmp_empty_traffic": list = '{"ecmp_inflight_old", "ecmp_inflight_empty", "ecmp_empty_miss"};
        "ecmp_write_slots": list = '{"ecmp_count_64"};
        "host_chain_move": list = '{"host_two_move_chain", "host_lookup_during_move", "host_hit_way0", "host_hit_way1"};
        "host_stash_delete": list = '{"host_hit_stash", "host_stash_delete"};
        "host_table_full": list = '{"host_hit_stash", "status_TABLE_FULL"};
        "host_reset_mid_move": list = '{"host_two_move_chain", "reset_during_host_add"};
        "reset_random_point":
          list = '{"reset_in_traffic", "reset_during_route_add", "reset_during_route_delete", "reset_during_host_add",
                   "reset_during_host_delete"};
        "host_update_parity": list = '{"status_PARITY", "update_parity_host", "lookup_parity_host"};
        "alloc_link_parity": list = '{"lost_words"};
        "lost_words_close": list = '{"lost_words_two_cycles", "lost_words_one_memory_twice", "lost_words_large_refill"};
        "alloc_refill_release":
          list = '{"ordered_in_flight", "recirculated_lookup", "alloc_twice_one_memory", "release_meets_allocation"};
        "root_chunk_switch":
          list = '{"root_chunk_switch", "root_neighbour_switch", "lookup_parity_root", "status_PARITY",
                   "update_parity_root"};
        "lookup_parity_node": list = '{"lookup_parity_wide_node", "lookup_parity_compact_node"};
        "update_parity_walk": list = '{"update_parity_vrf", "update_parity_root", "update_parity_result"};
        "lookup_parity_acl": list = '{"lookup_parity_acl"};
        "acl_parity_late": list = '{"status_PARITY", "update_parity_acl"};
        "cmd_prefix_train", "cmd_covering_train", "cmd_host_trie_train":
          list = '{"ordered_in_flight", "commit_between_lookups", "status_NOT_FOUND"};
        "cmd_no_memory_train": list = '{"ordered_in_flight", "status_NO_MEMORY"};
        "cmd_recirc_train":
          list = '{"ordered_in_flight", "recirculated_lookup", "recirc_in_update", "recirc_ordered_in_flight",
                   "recirc_host_route_in_flight"};
        "malformed_beat_gaps": list = '{"malformed_early_fault_gap"};
        "host_parity_way0_stash": list = '{"lookup_parity_host"};
        "cmd_acl_class_train": list = '{"ordered_in_flight", "status_IN_USE", "status_NOT_FOUND"};
        "cmd_failed_unchanged": begin
          for (int reason = 1; reason <= 8; reason++) list.push_back($sformatf("malformed_reason_%0d", reason));
          list.push_back("status_NOT_FOUND");
          list.push_back("status_IN_USE");
          list.push_back("cpl_backpressure");
        end
        "reset_random_point_tables":
          list = '{"reset_in_traffic", "reset_during_ecmp_write", "reset_during_acl_write", "reset_during_acl_delete"};
        "fill_delete_root": list = '{"status_NO_MEMORY", "ordered_in_flight", "full_delete_root"};
        "fill_delete_wide":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "full_delete_wide_node", "walk_compact_form"};
        "fill_delete_compact":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "full_delete_compact_node", "in_place_words"};
        "fill_delete_result": list = '{"status_NO_MEMORY", "ordered_in_flight", "full_delete_result", "reserve_drawn_result"};
        "fill_delete_member": list = '{"status_NO_MEMORY", "ordered_in_flight", "full_empty_ecmp"};
        "slots_large_list":
          list = '{"large_list_split_ecmp", "large_head_pop_ecmp", "large_list_release_ecmp", "large_list_split_route",
                   "large_head_pop_route", "large_list_release_route"};
        "alloc_churn", "alloc_churn_16":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "churn_add_ipv4", "churn_add_ipv6", "churn_delete"};
        "alloc_churn_wide", "alloc_churn_wide_16":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "churn_add_ipv4", "churn_delete"};
        "delete_full": list = '{"status_NO_MEMORY", "ordered_in_flight", "churn_add_ipv4", "churn_add_ipv6", "churn_delete"};
        "delete_in_place_words":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "in_place_empty_leaf", "in_place_ipv6", "in_place_wide_kept",
                   "in_place_not_found", "walk_empty_leaf", "in_place_compact_form_leaf", "add_into_empty_leaf",
                   "add_below_empty_leaf", "add_chain_below_empty_leaf", "sibling_empty_leaf", "status_PARITY",
                   "in_place_parity_unchanged"};
        "delete_move_back":
          list = '{"status_NO_MEMORY", "status_PARITY", "ordered_in_flight", "move_back_root_chunk",
                   "move_back_root_chunk_ipv6", "move_back_wide_node", "move_back_wide_node_pass2", "lookup_during_move",
                   "update_parity_result", "move_parity_unchanged", "delete_after_parity"};
        "delete_trim_end":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "walk_empty_leaf", "trim_end_empty_run",
                   "trim_end_whole_array"};
        "delete_depth11_recirc":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "churn_add_ipv4", "delete_removes_node", "depth11_emptied"};
        "delete_depth11_compact_recirc":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "delete_removes_node", "depth11_emptied",
                   "walk_vacant_compact"};
        "vacancy_add_back":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "depth11_emptied", "walk_vacant_wide", "walk_vacant_compact",
                   "add_vacant_compact_full", "add_vacant_wide_full", "add_vacant_compact_room", "add_vacant_wide_room",
                   "add_vacant_tail", "add_vacant_wide_node"};
        "vacancy_trim":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "depth11_emptied", "walk_vacant_wide", "trim_vacant_words"};
        "vacancy_cleanup":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "depth11_emptied", "walk_vacant_compact", "vacancy_cleaned"};
        "vacancy_conflict":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "depth11_emptied", "walk_vacant_wide", "walk_empty_leaf",
                   "vacancy_conflict_kept"};
        "delete_tail_collapse_recirc":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "delete_removes_node", "depth10_tail_refused"};
        "delete_refused_s10_recirc":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "delete_removes_node", "depth10_chain_refused"};
        "delete_compact_form_depth1_11", "delete_compact_form_depth5", "delete_compact_form_depth10":
          list = '{"status_NO_MEMORY", "ordered_in_flight", "walk_compact_form", "in_place_compact_form_tail",
                   "in_place_compact_form_leaf", "in_place_compact_form_chain", "compact_form_kept_child",
                   "add_compact_form_stays", "add_compact_form_wide"};
        "slots_release_count":
          list = '{"ecmp_count_64", "ordered_in_flight", "maintenance_slot_seen", "write_behind_completion"};
        "copy_back_to_back":
          list = '{"copy_back_to_back", "copy_edge_lookup", "copy_edge_in_update", "ordered_in_flight",
                   "commit_between_lookups", "copy_insert_first", "copy_insert_last", "copy_remove_first",
                   "copy_remove_last", "recirculated_lookup"};
        "copy_two_stages":
          list = '{"copy_back_to_back", "copy_both_arrays_s1", "copy_both_arrays_s2", "copy_s1_after_s2",
                   "copy_s2_after_s1", "copy_result_after_s1", "copy_result_after_s2", "copy_s1_after_result",
                   "copy_s2_after_result", "copy_edge_in_update", "ordered_in_flight", "recirculated_lookup"};
        "copy_array_ends": begin
          foreach (kinds[k])
            foreach (sizes[n]) foreach (moves[m]) list.push_back($sformatf("copy_%s_%0d_%s", kinds[k], sizes[n], moves[m]));
          list.push_back("copy_single_compact_even");
          list.push_back("copy_single_compact_odd");
          list.push_back("copy_single_result_even");
          list.push_back("copy_single_result_odd");
          for (int lead = 0; lead < 4; lead++) begin
            list.push_back($sformatf("copy_order_lead%0d_insert", lead));
            list.push_back($sformatf("copy_order_lead%0d_remove", lead));
          end
        end
        "ready_no_valid_path":
          list = '{"ready_probe_req_low", "ready_probe_req_high", "ready_probe_cmd_low", "ready_probe_cmd_high",
                   "req_stall", "cpl_backpressure"};
        "apb_traffic":
          list = '{"busy_read_set", "busy_read_clear", "apb_write_in_traffic", "apb_unmapped_in_traffic",
                   "irq_read_enabled", "recirculated_lookup", "status_MALFORMED"};
        "key_aliasing": list = '{"status_NOT_FOUND"};
        "cmd_kinds_train":
          list = '{"ordered_in_flight", "commit_between_lookups", "kinds_in_flight", "acl_tie_flip", "status_IN_USE",
                   "status_NOT_FOUND", "status_MALFORMED"};
        "ecmp_limit_train":
          list = '{"ordered_in_flight", "ecmp_inflight_old", "ecmp_inflight_new", "ecmp_inflight_empty",
                   "ecmp_count_1", "ecmp_count_64", "ecmp_member_first", "ecmp_member_last"};
        "reset_in_sweep": list = '{"reset_in_sweep", "reset_at_sweep_end", "status_NOT_FOUND"};
        "ecmp_member_parity": list = '{"lookup_parity_ecmp"};
        "field_limits_acl": list = '{"acl_match_lowest_rule", "acl_match_highest_rule", "acl_action_0", "status_OK"};
        "cmd_order_window":
          list = '{"ordered_in_flight", "recirc_ordered_in_flight", "kinds_in_flight", "commit_between_lookups"};
        "parity_acl_fields": list = '{"lookup_parity_acl"};
        "copy_parity":
          list = '{"status_PARITY", "update_parity_compact_node", "update_parity_wide_node", "update_parity_result",
                   "lookup_parity_compact_node", "lookup_parity_wide_node", "lookup_parity_result",
                   "copy_parity_retry"};
        default: ;
      endcase
      foreach (list[i]) claim(list[i]);
    endfunction

    // prints every count and returns the claims never reached
    function void report(output string missing[$]);
      string names[$];
      foreach (counts[name]) names.push_back(name);
      foreach (claims[i]) if (!counts.exists(claims[i])) names.push_back(claims[i]);
      names.sort();
      foreach (names[i])
        $display("COVER %s %0d%s", names[i], count(names[i]), claimed(names[i]) ? " claimed" : "");
      foreach (claims[i]) if (count(claims[i]) == 0) missing.push_back(claims[i]);
    endfunction
  endclass

  // the ecmp hash written again from the interface specification, to check the model's
  function automatic int ecmp_crc(int seed, request_t req);
    logic [15:0] crc = seed[15:0];
    logic [295:0] stream = {req.family ? req.dst : {96'b0, req.dst[31:0]}, req.family ? req.src : {96'b0, req.src[31:0]},
                            req.protocol, req.src_port, req.dst_port};
    for (int i = 295; i >= 0; i--) begin
      bit feedback = crc[15] ^ stream[i];
      crc = crc << 1;
      if (feedback) crc ^= 16'h1021;
    end
    return int'(crc);
  endfunction

  class pnj_ecmp_version;
    int index;
    int count;
    int members[$];
  endclass

  // ecmp answers of the groups behind the test routes 8.0.0.0/6 (ipv4) and 2001:db8:g::/48 (ipv6)
  class pnj_ecmp_observer extends pnj_observer;
    pnj_env env;
    int vrf;
    pnj_ecmp_version written[int][$];
    bit [63:0] seen_of_64[int];

    function new(pnj_env env, int vrf);
      this.env = env;
      this.vrf = vrf;
    endfunction

    static function int group_of_request(request_t req);
      if (!req.family && req.dst[31:26] == 6'b000010) return int'(req.dst[25:16]);
      if (req.family && req.dst[127:96] == 32'h2001_0DB8 && req.dst[95:90] == 6'b0) return int'(req.dst[89:80]);
      return -1;
    endfunction

    static function void decode(pnj_command c, output int group, output int count, output int members[$]);
      group = int'(c.beats[0][39:30]);
      count = int'(c.beats[0][29:23]);
      members.delete();
      for (int i = 0; i < count && 1 + i / 4 < c.beats.size(); i++) members.push_back(int'(c.beats[1+i/4][16*(i%4)+:14]));
    endfunction

    virtual function void completion(history_t entry, int index);
      int group;
      pnj_ecmp_version version = new();
      if (entry.command.beats[0][63:56] != OpEcmpWrite || entry.status != StOk) return;
      decode(entry.command, group, version.count, version.members);
      version.index = index;
      written[group].push_back(version);
    endfunction

    virtual function void restart();
      written.delete();
    endfunction

    // members written last before command index, count -1 when never written
    function void version_before(int group, int index, output int count, output int members[$]);
      count = -1;
      members.delete();
      if (!written.exists(group)) return;
      for (int i = written[group].size() - 1; i >= 0; i--)
        if (written[group][i].index < index) begin
          count = written[group][i].count;
          members = written[group][i].members;
          return;
        end
    endfunction

    static function int choose(int hash, int count);
      return int'((longint'(hash) * longint'(count)) >> 16);
    endfunction

    virtual function void response(lookup_record_t record, response_t rsp, longint cycle);
      request_t req = record.item.req;
      int group = group_of_request(req);
      int list[$];
      int writes[$];
      int hash;
      int count;
      int members[$];
      if (group < 0 || int'(req.vrf) != vrf || rsp.parity_error) return;
      hash = pnj_model_hash(record.seed, int'(req.family), longint'(req.src[127:64]), longint'(req.src[63:0]),
                            longint'(req.dst[127:64]), longint'(req.dst[63:0]), int'(req.protocol),
                            int'(req.src_port), int'(req.dst_port));
      if (ecmp_crc(record.seed, req) != hash)
        env.fail($sformatf("tag %h: model hash 0x%04h, the testbench computes 0x%04h", rsp.tag, hash, ecmp_crc(record.seed, req)));
      env.commands_in_flight(record, list);
      foreach (list[i]) begin
        pnj_command c = env.command_at(list[i]);
        if (c.beats[0][63:56] == OpEcmpWrite && int'(c.beats[0][39:30]) == group) writes.push_back(list[i]);
      end

      // settled group
      if (writes.size() == 0) begin
        version_before(group, 1 << 30, count, members);
        if (count <= 0) begin
          if (!rsp.route_hit) env.scenarios.hit(count < 0 ? "ecmp_unwritten_miss" : "ecmp_empty_miss");
          return;
        end
        if (!rsp.route_hit || int'(rsp.next_hop) != members[choose(hash, count)]) return;
        env.scenarios.hit("ecmp_hit_after_write");
        if (count == 1) env.scenarios.hit("ecmp_count_1");
        if (count == 64) env.scenarios.hit("ecmp_count_64");
        if (count > 1 && choose(hash, count) == 0) env.scenarios.hit("ecmp_member_first");
        if (count > 1 && choose(hash, count) == count - 1) env.scenarios.hit("ecmp_member_last");
        if (count == 64) begin
          bit [63:0] seen = seen_of_64.exists(group) ? seen_of_64[group] : '0;
          bit full = &seen;
          seen[choose(hash, count)] = 1'b1;
          seen_of_64[group] = seen;
          if (!full && &seen) env.scenarios.hit("ecmp_every_member_of_64");
        end
        return;
      end

      // rewrites in flight: the members before the first or those of one of them, and for a single one whether a
      // mix of the old and new group words would have shown
      begin
        int old_count;
        int old_members[$];
        int old_answer;
        int answers[$];
        int counts[$];
        int seen_answer = rsp.route_hit ? int'(rsp.next_hop) : -1;
        int found = 0;
        int matched = -1;
        version_before(group, writes[0], old_count, old_members);
        old_answer = old_count > 0 ? old_members[choose(hash, old_count)] : -1;
        foreach (writes[i]) begin
          int dummy;
          int new_count;
          int new_members[$];
          decode(env.command_at(writes[i]), dummy, new_count, new_members);
          answers.push_back(new_count > 0 ? new_members[choose(hash, new_count)] : -1);
          counts.push_back(new_count);
          if (seen_answer == answers[i]) begin
            found++;
            matched = i;
          end
        end
        if (seen_answer == old_answer && found == 0) env.scenarios.hit("ecmp_inflight_old");
        if (seen_answer != old_answer && found == 1)
          env.scenarios.hit(counts[matched] == 0 ? "ecmp_inflight_empty" : "ecmp_inflight_new");
        if (writes.size() == 1 && old_count > 0 && counts[0] > 0 && old_answer != answers[0]) begin
          int new_members[$];
          int new_count;
          int dummy;
          int old_base_new_count;
          int new_base_old_count;
          decode(env.command_at(writes[0]), dummy, new_count, new_members);
          old_base_new_count = choose(hash, new_count) < old_count ? old_members[choose(hash, new_count)] : -2;
          new_base_old_count = choose(hash, old_count) < new_count ? new_members[choose(hash, old_count)] : -2;
          if (old_base_new_count != old_answer && old_base_new_count != answers[0] &&
              new_base_old_count != old_answer && new_base_old_count != answers[0])
            env.scenarios.hit("ecmp_mix_visible");
        end
      end
    endfunction
  endclass

  // where each host key of a test sits, by the placement rules of the host table
  class pnj_host_observer extends pnj_observer;
    pnj_env env;
    string place[string];
    string chain_keys[string];
    pnj_command moving;

    function new(pnj_env env);
      this.env = env;
    endfunction

    static function string key_of(int vrf, bit family, logic [127:0] addr);
      return $sformatf("%0d/%0d/%0h", vrf, family, family ? addr : {96'b0, addr[31:0]});
    endfunction

    virtual function void completion(history_t entry, int index);
    endfunction

    virtual function void response(lookup_record_t record, response_t rsp, longint cycle);
      request_t req = record.item.req;
      string key = key_of(int'(req.vrf), req.family, req.dst);
      int list[$];
      bit host_in_flight = 1'b0;
      bit move_in_flight = 1'b0;
      if (rsp.parity_error) return;
      env.commands_in_flight(record, list);
      foreach (list[i]) begin
        pnj_command c = env.command_at(list[i]);
        if (c.beats[0][63:56] == OpHostAdd || c.beats[0][63:56] == OpHostDelete) host_in_flight = 1'b1;
        if (moving != null && c == moving) move_in_flight = 1'b1;
      end
      if (move_in_flight && chain_keys.exists(key)) env.scenarios.hit("host_lookup_during_move");
      if (!host_in_flight && place.exists(key) && rsp.route_hit && int'(rsp.match_len) == (req.family ? 128 : 32))
        env.scenarios.hit({"host_hit_", place[key]});
    endfunction
  endclass

  // acl answers against the port ranges of the rules written, and the rule index at both ends of the table
  class pnj_acl_observer extends pnj_observer;
    pnj_env env;
    logic [63:0] ports[int];

    function new(pnj_env env);
      this.env = env;
    endfunction

    virtual function void completion(history_t entry, int index);
      logic [63:0] head = entry.command.beats[0];
      if (entry.status != StOk) return;
      if (head[63:56] == OpAclWrite && entry.command.beats.size() > 1) ports[int'(head[39:30])] = entry.command.beats[1];
      if (head[63:56] == OpAclDelete) ports.delete(int'(head[39:30]));
    endfunction

    virtual function void response(lookup_record_t record, response_t rsp, longint cycle);
      request_t req = record.item.req;
      int list[$];
      logic [63:0] range;
      if (rsp.parity_error || !rsp.acl_hit) return;
      if (rsp.acl_action == 0) env.scenarios.hit("acl_action_0");
      if (rsp.acl_rule == 0) env.scenarios.hit("acl_match_lowest_rule");
      if (rsp.acl_rule == 1023) env.scenarios.hit("acl_match_highest_rule");
      env.commands_in_flight(record, list);
      foreach (list[i]) begin
        logic [7:0] opcode = env.command_at(list[i]).beats[0][63:56];
        if (opcode == OpAclWrite || opcode == OpAclDelete) return;
      end
      if (!ports.exists(int'(rsp.acl_rule))) return;
      range = ports[int'(rsp.acl_rule)];
      if ((req.src_port == range[63:48] && range[63:48] != range[47:32]) ||
          (req.dst_port == range[31:16] && range[31:16] != range[15:0]))
        env.scenarios.hit("acl_port_at_lo");
      if ((req.src_port == range[47:32] && range[63:48] != range[47:32]) ||
          (req.dst_port == range[15:0] && range[31:16] != range[15:0]))
        env.scenarios.hit("acl_port_at_hi");
    endfunction
  endclass

  // route updates of the copy cases, named "[stage] ...", and lookups one bit past a prefix edge
  class pnj_copy_observer extends pnj_observer;
    pnj_env env;
    bit edges[string];
    string last_stage;
    longint last_presented = -1;

    function new(pnj_env env);
      this.env = env;
    endfunction

    static function string key_of(int vrf, bit family, logic [127:0] addr);
      return $sformatf("%0d/%0d/%0h", vrf, family, family ? addr : {96'b0, addr[31:0]});
    endfunction

    static function string stage_of(string name);
      if (name.len() < 3 || name[0] != "[") return "";
      for (int i = 1; i < name.len(); i++) if (name[i] == "]") return name.substr(1, i - 1);
      return "";
    endfunction

    function void add_edge(int vrf, bit family, logic [127:0] addr);
      edges[key_of(vrf, family, addr)] = 1'b1;
    endfunction

    // an update that starts within a few cycles of the completion before it is back to back with it
    virtual function void completion(history_t entry, int index);
      string stage = stage_of(entry.command.name);
      if (entry.status != StOk || stage == "") begin
        last_stage = "";
        last_presented = -1;
        return;
      end
      if (last_presented >= 0 && entry.first_cycle <= last_presented + 8) begin
        env.scenarios.hit("copy_back_to_back");
        if (stage != last_stage) env.scenarios.hit($sformatf("copy_%s_after_%s", stage, last_stage));
      end
      last_stage = stage;
      last_presented = entry.presented_cycle;
    endfunction

    virtual function void restart();
      last_stage = "";
      last_presented = -1;
    endfunction

    virtual function void response(lookup_record_t record, response_t rsp, longint cycle);
      request_t req = record.item.req;
      int list[$];
      if (rsp.parity_error || !edges.exists(key_of(int'(req.vrf), req.family, req.dst))) return;
      env.scenarios.hit("copy_edge_lookup");
      env.commands_in_flight(record, list);
      foreach (list[i])
        if (stage_of(env.command_at(list[i]).name) != "") begin
          env.scenarios.hit("copy_edge_in_update");
          break;
        end
    endfunction
  endclass

  // lookups of one address while acl and route, host or ecmp commands are in flight together, and the answer
  // moving between two acl rules of the same fields
  class pnj_kinds_observer extends pnj_observer;
    pnj_env env;
    int low = -1;
    int high = -1;
    int last_rule = -1;

    function new(pnj_env env);
      this.env = env;
    endfunction

    virtual function void completion(history_t entry, int index);
    endfunction

    virtual function void restart();
      last_rule = -1;
    endfunction

    virtual function void response(lookup_record_t record, response_t rsp, longint cycle);
      int list[$];
      bit acl = 1'b0;
      bit other = 1'b0;
      if (rsp.parity_error) return;
      env.commands_in_flight(record, list);
      foreach (list[i]) begin
        logic [7:0] opcode = env.command_at(list[i]).beats[0][63:56];
        if (opcode == OpAclWrite || opcode == OpAclDelete) acl = 1'b1;
        if (opcode inside {OpRouteAdd, OpRouteDelete, OpHostAdd, OpHostDelete, OpEcmpWrite}) other = 1'b1;
      end
      if (acl && other) env.scenarios.hit("kinds_in_flight");
      if (!rsp.acl_hit || (int'(rsp.acl_rule) != low && int'(rsp.acl_rule) != high)) return;
      if (last_rule >= 0 && last_rule != int'(rsp.acl_rule)) env.scenarios.hit("acl_tie_flip");
      last_rule = int'(rsp.acl_rule);
    endfunction
  endclass
