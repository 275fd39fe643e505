`include "pnj_assert.svh"

module pnj_update_host
  import pnj_pkg::*;
  import pnj_host_pkg::*;
  import pnj_update_host_pkg::*;
#(
    parameter bit Reduced = 1'b0,
    parameter int unsigned Requester = ReqHost
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        host_valid_i,
    output logic                        host_ready_o,
    input  route_cmd_t                  host_i,
    output logic                        host_done_o,
    output status_e                     host_status_o,
    output logic       [           7:0] host_detail_o,
    output logic                        req_valid_o,
    input  logic                        req_ready_i,
    output maint_op_t                   req_op_o,
    output key_t                        req_key_o,
    output logic       [WdataWidth-1:0] req_wdata_o,
    input  mtag_t                       issued_mtag_i,
    input  mret_t      [    NumRet-1:0] ret_i
);

  localparam int unsigned Buckets = host_buckets(Reduced);
  localparam int unsigned IndexWidth = $clog2(Buckets);
  localparam ptr_t StashBase = ptr_t'(Buckets);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [StashIndexWidth-1:0] stash_index_t;

  localparam int unsigned NumStates = int'(StWrite) + 1;

  state_e                                               state_q;
  state_e                                               state_d;
  // one flag per state, though the data registers test only some of them
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [    NumStates-1:0]                    at_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 done_q;
  status_e                                              status_q;
  logic          [              7:0]                    detail_q;
  logic                                                 delete_q;
  result_t                                              result_q;
  key_t                                                 key_q;
  host_entry_t                                          new_entry;

  // hashes: the command key in both ways, and both entries of every word returned in the
  // polynomial of the way their other buckets are in
  crc_t          [      NumWays-1:0]                    key_crc;
  key_t          [BucketEntries-1:0]                    crc_key;
  crc_t          [BucketEntries-1:0][      NumWays-1:0] crc;
  crc_t          [      NumWays-1:0]                    key_crc_q;
  index_t        [      NumWays-1:0]                    home_q;
  logic                                                 ret_way;

  // reads in flight and their returns
  logic          [     NumReads-1:0]                    pending_q;
  logic          [     NumReads-1:0]                    pending_set;
  logic          [     NumReads-1:0]                    pending_clear;
  mret_t                                                ret;
  logic                                                 ret_mine;
  read_t                                                ret_read;
  cand_t                                                ret_cand;
  host_bucket_t                                         ret_word;
  stash_status_t                                        ret_stash;
  logic          [BucketEntries-1:0]                    ret_free;
  logic                                                 ret_found;
  logic                                                 perr_q;
  mem_id_t                                              perr_mem_q;

  // stored words and what the probe found
  host_bucket_t  [     NumWords-1:0]                    words_q;
  logic          [      NumWays-1:0][BucketEntries-1:0] home_match_q;
  logic          [ StashEntries-1:0]                    stash_valid_q;
  logic          [ StashEntries-1:0]                    stash_match_q;

  // search and its results
  crc_t          [NumCandidates-1:0]                    cand_crc_q;
  index_t        [NumCandidates-1:0]                    cand_bucket;
  logic                                                 search_issue;
  cand_t                                                search_cand;
  logic                                                 search_way;
  index_t                                               search_bucket;
  logic                                                 found_q;
  cand_t                                                found_cand_q;
  logic                                                 found_slot_q;
  logic                                                 search_stop;
  logic                                                 search_over;

  // path: its buckets above the free one are read again, then it is traced from the free end back
  // to the home, one hop a cycle
  cand_t                                                path_cand         [Levels];
  cand_t         [       Levels-2:0]                    path_cand_q;
  level_t                                               path_reads_q;
  level_t                                               reread_q;
  cand_t                                                reread_cand;
  cand_t                                                trace_cand_q;
  word_t                                                trace_word_q;
  logic                                                 trace_slot_q;
  cand_t                                                trace_parent;
  logic                                                 trace_home;
  level_t                                               trace_level;
  word_t                                                trace_source;
  host_bucket_t                                         trace_source_word;
  logic                                                 trace_entry;

  // decision
  logic                                                 home_hit;
  logic                                                 home_hit_way;
  logic                                                 home_hit_slot;
  logic                                                 home_free;
  logic                                                 home_free_way;
  logic                                                 home_free_slot;
  logic                                                 stash_hit;
  stash_index_t                                         stash_hit_index;
  logic                                                 stash_free;
  stash_index_t                                         stash_free_index;

  // writes, the commit last
  write_t        [    MaxWrites-1:0]                    plan_q;
  step_t                                                plan_count_q;
  step_t                                                step_q;

  // slot output register
  logic                                                 out_valid;
  logic                                                 out_free;
  logic                                                 out_fire;
  logic                                                 out_load;
  read_t                                                probe_q;

  mem_id_t                                              expected_mem;
  ptr_t                                                 expected_addr;
  logic                                                 unused_ret;
  logic                                                 unused_cmd;

  function automatic index_t bucket_of(input cand_t cand);
    index_t bucket;
    bucket = '0;
    for (int unsigned c = 0; c < NumCandidates; c++) begin
      if (cand == cand_t'(c)) begin
        bucket = cand_bucket[c];
      end
    end
    return bucket;
  endfunction

  function automatic host_bucket_t word_of(input word_t word);
    host_bucket_t value;
    value = '0;
    for (int unsigned w = 0; w < NumWords; w++) begin
      if (word == word_t'(w)) begin
        value = words_q[w];
      end
    end
    return value;
  endfunction

  // command
  assign host_ready_o = at_q[StIdle] && !done_q;
  assign unused_cmd = ^{host_i.cmd_id, host_i.length};
  assign new_entry = '{
          valid: 1'b1,
          family: key_q.family,
          vrf: key_q.vrf,
          addr: key_q.addr,
          result: result_q
      };

  // hashes

  assign ret_way = (ret_read < read_t'(NumProbes)) ? ret_read[0] : CandWays[ret_cand];

  // The command key is hashed apart from the returned entries to keep a select with a large
  // fanout out of the entry hashes, whose way select and store are already long.
  pnj_crc16 #(
      .DataWidth(HashDataWidth),
      .Poly     (Way0Poly)
  ) u_key_crc_way0 (
      .seed_i(HashSeed),
      .data_i(hash_data(key_q)),
      .crc_o (key_crc[0])
  );

  pnj_crc16 #(
      .DataWidth(HashDataWidth),
      .Poly     (Way1Poly)
  ) u_key_crc_way1 (
      .seed_i(HashSeed),
      .data_i(hash_data(key_q)),
      .crc_o (key_crc[1])
  );

  for (genvar e = 0; e < BucketEntries; e++) begin : gen_entry_crc
    assign crc_key[e] = entry_key(ret_word[e]);

    pnj_crc16 #(
        .DataWidth(HashDataWidth),
        .Poly     (Way0Poly)
    ) u_crc_way0 (
        .seed_i(HashSeed),
        .data_i(hash_data(crc_key[e])),
        .crc_o (crc[e][0])
    );

    pnj_crc16 #(
        .DataWidth(HashDataWidth),
        .Poly     (Way1Poly)
    ) u_crc_way1 (
        .seed_i(HashSeed),
        .data_i(hash_data(crc_key[e])),
        .crc_o (crc[e][1])
    );
  end

  // returns, in the order of the reads
  assign ret = ret_i[RetHost];
  assign ret_mine = ret.valid
      && (ret.mtag[MtagWidth-1-:RequesterWidth] == RequesterWidth'(Requester));
  assign ret_word = host_bucket_t'(ret.data[HostBucketWidth-1:0]);
  assign ret_stash = stash_status_t'(ret.data[$bits(stash_status_t)-1:0]);
  assign ret_cand = cand_t'(ret_read - read_t'(NumProbes));
  assign ret_found = ret_mine && (ret_read >= read_t'(NumProbes)) && !ret.perr && (|ret_free)
      && !found_q;
  // returns are matched to their reads by order, so the tags of the slots are not kept
  assign unused_ret = ^{ret.data[RetDataWidth-1:HostBucketWidth], ret.walk, ret.pass2, ret.fmt,
                        ret.mtag, ret_stash.bad, ret_stash.entry, issued_mtag_i, ret_i};

  // ancestors of the free bucket, nearest first
  assign path_cand[0] = found_cand_q;
  for (genvar l = 1; l < Levels; l++) begin : gen_path
    assign path_cand[l] = parent_of(path_cand[l-1]);
  end

  always_comb begin
    ret_read = '0;
    for (int r = NumReads - 1; r >= 0; r--) begin
      if (pending_q[r]) begin
        ret_read = read_t'(r);
      end
    end
    for (int unsigned s = 0; s < BucketEntries; s++) begin
      ret_free[s] = !ret_word[s].valid;
    end
    pending_clear = '0;
    pending_clear[ret_read] = ret_mine;
  end

  always_comb begin
    if (ret_read == read_t'(ProbeStash)) begin
      expected_mem  = way_mem(0);
      expected_addr = StashBase;
    end else if (ret_read < read_t'(NumProbes)) begin
      expected_mem  = way_mem(ret_read[0]);
      expected_addr = ptr_t'(home_q[ret_read[0]]);
    end else begin
      expected_mem  = way_mem(CandWays[ret_cand]);
      expected_addr = ptr_t'(bucket_of(ret_cand));
    end
  end

  // search: a candidate pipeline in front of the slot register
  assign search_stop = found_q || perr_q;

  pnj_update_host_search #(
      .Reduced(Reduced)
  ) u_search (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (at_q[StIdle] && host_valid_i && host_ready_o),
      .searching_i    (at_q[StSearch]),
      .stop_i         (search_stop),
      .out_free_i     (out_free),
      .out_idle_i     (!out_valid && pending_q == '0),
      .home_i         (home_q),
      .cand_crc_i     (cand_crc_q),
      .returned_i     (ret_mine && ret_read >= read_t'(NumProbes)),
      .returned_cand_i(ret_cand),
      .issue_o        (search_issue),
      .cand_o         (search_cand),
      .way_o          (search_way),
      .bucket_o       (search_bucket),
      .cand_bucket_o  (cand_bucket),
      .over_o         (search_over)
  );

  // the first free home entry, way 0 first
  always_comb begin
    home_hit = 1'b0;
    home_hit_way = 1'b0;
    home_hit_slot = 1'b0;
    home_free = 1'b0;
    home_free_way = 1'b0;
    home_free_slot = 1'b0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      for (int s = BucketEntries - 1; s >= 0; s--) begin
        if (home_match_q[w][s]) begin
          home_hit = 1'b1;
          home_hit_way = w[0];
          home_hit_slot = s[0];
        end
        if (!words_q[w][s].valid) begin
          home_free = 1'b1;
          home_free_way = w[0];
          home_free_slot = s[0];
        end
      end
    end
    stash_hit = 1'b0;
    stash_hit_index = '0;
    stash_free = 1'b0;
    stash_free_index = '0;
    for (int i = StashEntries - 1; i >= 0; i--) begin
      if (stash_match_q[i]) begin
        stash_hit = 1'b1;
        stash_hit_index = stash_index_t'(i);
      end
      if (!stash_valid_q[i]) begin
        stash_free = 1'b1;
        stash_free_index = stash_index_t'(i);
      end
    end
  end

  // one hop of the path: the entry of the parent's bucket that leads here moves into the free
  // entry, and a hop out of a home brings in the new key
  assign trace_parent = parent_of(trace_cand_q);
  assign trace_home = (trace_cand_q < cand_t'(FirstLevel));
  assign trace_level = level_of(trace_cand_q);
  assign trace_source = trace_home ? word_t'(trace_cand_q[1])
      : word_t'(WordPath) + word_t'(trace_level) - word_t'(1);
  assign trace_entry = trace_cand_q[0];
  assign trace_source_word = word_of(trace_source);

  // the buckets of the path are read again from the top, in the order of their first reads
  always_comb begin
    reread_cand = path_cand_q[0];
    for (int unsigned l = 1; l < Levels - 1; l++) begin
      if (reread_q == level_t'(l)) begin
        reread_cand = path_cand_q[l];
      end
    end
  end

  pnj_update_host_slot #(
      .Reduced(Reduced)
  ) u_slot (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .state_i        (state_q),
      .probe_i        (probe_q),
      .home_i         (home_q),
      .reread_i       (reread_q),
      .path_reads_i   (path_reads_q),
      .reread_cand_i  (reread_cand),
      .reread_addr_i  (ptr_t'(bucket_of(reread_cand))),
      .search_issue_i (search_issue),
      .search_cand_i  (search_cand),
      .search_way_i   (search_way),
      .search_bucket_i(search_bucket),
      .step_i         (step_q),
      .plan_count_i   (plan_count_q),
      .plan_i         (plan_q),
      .words_i        (words_q),
      .out_free_o     (out_free),
      .out_fire_o     (out_fire),
      .out_load_o     (out_load),
      .out_valid_o    (out_valid),
      .pending_set_o  (pending_set),
      .req_valid_o    (req_valid_o),
      .req_ready_i    (req_ready_i),
      .req_op_o       (req_op_o),
      .req_wdata_o    (req_wdata_o)
  );

  assign req_key_o = key_q;

  // next state
  always_comb begin
    state_d = state_q;
    case (state_q)
      StIdle: begin
        if (host_valid_i && host_ready_o) state_d = StHash;
      end
      StHash:  state_d = StHome;
      StHome:  state_d = StProbe;
      StProbe: begin
        if (probe_q == read_t'(NumProbes) && !out_valid && pending_q == '0) state_d = StDecide;
      end
      StDecide: begin
        if (perr_q) state_d = StIdle;
        else if (home_hit || stash_hit || (home_free && !delete_q)) state_d = StWrite;
        else if (delete_q) state_d = StIdle;
        else state_d = StSearch;
      end
      StSearch: begin
        if (search_over) state_d = StPlan;
      end
      StPlan: begin
        if (perr_q || (!found_q && !stash_free)) state_d = StIdle;
        else if (found_q) state_d = StPath;
        else state_d = StWrite;
      end
      StPath:  state_d = StReread;
      StReread: begin
        if (reread_q == path_reads_q && !out_valid && pending_q == '0) begin
          state_d = perr_q ? StIdle : StTrace;
        end
      end
      StTrace: begin
        if (trace_home) state_d = StWrite;
      end
      StWrite: begin
        if (out_fire && step_q == plan_count_q) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  // The data registers test a one-hot copy of the state. The decode of the encoded state would
  // otherwise sit in front of the selects of every stored word, which load it heavily.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      at_q <= NumStates'(1) << StIdle;
      done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      for (int unsigned st = 0; st < NumStates; st++) begin
        at_q[st] <= (state_d == state_e'(st));
      end
      done_q <= (state_q != StIdle) && (state_d == StIdle);
    end
  end

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      perr_q <= 1'b0;
      probe_q <= '0;
      found_q <= 1'b0;
      plan_count_q <= '0;
      step_q <= '0;
    end else begin
      pending_q <= (pending_q | pending_set) & ~pending_clear;
      if (ret_mine && ret.perr) begin
        perr_q <= 1'b1;
      end
      if (ret_found) begin
        found_q <= 1'b1;
      end

      case (state_q)
        StIdle: begin
          if (host_valid_i && host_ready_o) begin
            perr_q <= 1'b0;
            probe_q <= '0;
            found_q <= 1'b0;
            plan_count_q <= '0;
            step_q <= '0;
          end
        end
        StProbe: begin
          if (out_load) begin
            probe_q <= probe_q + read_t'(1);
          end
        end
        StDecide, StPlan: begin
          if (state_d == StWrite) begin
            plan_count_q <= step_t'(1);
          end
        end
        StPath: begin
          reread_q <= '0;
        end
        StReread: begin
          if (out_load) begin
            reread_q <= reread_q + level_t'(1);
          end
        end
        StTrace: begin
          plan_count_q <= plan_count_q + (trace_home ? step_t'(2) : step_t'(1));
        end
        StWrite: begin
          if (out_load) begin
            step_q <= step_q + step_t'(1);
          end
        end
        default: ;
      endcase
    end
  end

  // data
  always_ff @(posedge clk_i) begin
    if (at_q[StIdle] && host_valid_i && host_ready_o) begin
      delete_q <= (host_i.opcode == OpHostDelete);
      result_q <= host_i.result;
      key_q <= host_key(host_i.vrf, host_i.family, host_i.prefix);
    end
    if (at_q[StHash]) begin
      key_crc_q <= key_crc;
    end
    if (at_q[StHome]) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        home_q[w] <= index_t'(bucket_index(key_crc_q[w], Buckets));
      end
    end
    if (ret_mine && ret.perr && !perr_q) begin
      perr_mem_q <= ret.mem;
    end

    // words from the returns, and the hashes of the entries whose other buckets are the children
    if (ret_mine) begin
      if (ret_read < read_t'(ProbeStash)) begin
        words_q[word_t'(ret_read[0])] <= ret_word;
        for (int unsigned s = 0; s < BucketEntries; s++) begin
          home_match_q[ret_read[0]][s] <= ret_word[s].valid && (entry_key(ret_word[s]) == key_q);
          cand_crc_q[2*ret_read[0]+s]  <= crc[s][!ret_way];
        end
      end else if (ret_read == read_t'(ProbeStash)) begin
        stash_valid_q <= ret_stash.valid;
        stash_match_q <= ret_stash.match;
      end else if (at_q[StReread]) begin
        words_q[word_t'(WordPath)+word_t'(level_of(ret_cand))] <= ret_word;
      end else if (ret_cand < cand_t'(NumParents)) begin
        for (int unsigned s = 0; s < BucketEntries; s++) begin
          cand_crc_q[cand_t'(FirstLevel)+2*ret_cand+cand_t'(s)] <= crc[s][!ret_way];
        end
      end
    end
    if (ret_found) begin
      found_cand_q <= ret_cand;
      found_slot_q <= !ret_free[0];
      words_q[Target] <= ret_word;
    end

    // the single write of a replace, a delete or an insert into a home or the stash
    if (at_q[StDecide]) begin
      if (home_hit) begin
        words_q[word_t'(home_hit_way)][home_hit_slot] <= delete_q ? '0 : new_entry;
        plan_q[0] <= '{
            way: home_hit_way,
            addr: ptr_t'(home_q[home_hit_way]),
            word: word_t'(home_hit_way)
        };
      end else if (stash_hit) begin
        words_q[Target] <= {HostEntryWidth'(0), delete_q ? HostEntryWidth'(0) : new_entry};
        plan_q[0] <= '{way: 1'b0, addr: StashBase + ptr_t'(stash_hit_index), word: Target};
      end else if (home_free && !delete_q) begin
        words_q[word_t'(home_free_way)][home_free_slot] <= new_entry;
        plan_q[0] <= '{
            way: home_free_way,
            addr: ptr_t'(home_q[home_free_way]),
            word: word_t'(home_free_way)
        };
      end
    end

    // no path: the new key goes into the stash
    if (at_q[StPlan] && !found_q) begin
      words_q[Target] <= {HostEntryWidth'(0), new_entry};
      plan_q[0] <= '{way: 1'b0, addr: StashBase + ptr_t'(stash_free_index), word: Target};
    end
    if (at_q[StPlan]) begin
      for (int unsigned l = 0; l < Levels - 1; l++) begin
        path_cand_q[l] <= path_cand[level_of(found_cand_q)-level_t'(l)];
      end
      path_reads_q <= level_of(found_cand_q);
      trace_cand_q <= found_cand_q;
      trace_word_q <= Target;
      trace_slot_q <= found_slot_q;
    end

    // moves from the free end of the path back to the home bucket, which is the commit
    if (at_q[StTrace]) begin
      words_q[trace_word_q][trace_slot_q] <= trace_source_word[trace_entry];
      plan_q[plan_count_q] <= '{
          way: CandWays[trace_cand_q],
          addr: ptr_t'(bucket_of(trace_cand_q)),
          word: trace_word_q
      };
      if (trace_home) begin
        words_q[trace_source][trace_entry] <= new_entry;
        plan_q[plan_count_q+step_t'(1)] <= '{
            way: trace_cand_q[1],
            addr: ptr_t'(home_q[trace_cand_q[1]]),
            word: trace_source
        };
      end
      trace_cand_q <= trace_parent;
      trace_word_q <= trace_source;
      trace_slot_q <= trace_entry;
    end

    // completion
    if (at_q[StDecide]) begin
      status_q <= perr_q ? StatusParity : (!home_hit && !stash_hit && delete_q) ? StatusNotFound
          : StatusOk;
    end
    if (at_q[StReread]) begin
      status_q <= perr_q ? StatusParity : StatusOk;
    end
    if (at_q[StPlan]) begin
      status_q <= perr_q ? StatusParity : (!found_q && !stash_free) ? StatusTableFull : StatusOk;
    end
    detail_q <= (perr_q) ? 8'(perr_mem_q) : '0;
  end

  assign host_done_o   = done_q;
  assign host_status_o = status_q;
  assign host_detail_o = detail_q;

  // handshakes
  `PNJ_ASSERT(req_hold_a, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_op_o)
                          && $stable(req_wdata_o) && $stable(req_key_o))
  `PNJ_ASSUME_NEVER(cmd_while_busy_a, host_valid_i && state_q != StIdle)

  // returns come back in the order of the reads, from the bucket each read named
  `PNJ_ASSUME_NEVER(ret_unexpected_a, ret_mine && pending_q == '0)
  `PNJ_ASSUME_NEVER(ret_elsewhere_a,
                    ret_mine && (ret.mem != expected_mem || ret.addr != expected_addr))

  // writes start once every read has returned good
  `PNJ_ASSERT(write_after_reads_a, req_valid_o && req_op_o.wr_en |-> pending_q == '0 && !perr_q)

  `PNJ_ASSERT(writes_bounded_a, plan_count_q <= step_t'(MaxWrites))

endmodule
