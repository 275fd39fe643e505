`include "pnj_assert.svh"

module pnj_update_host
  import pnj_pkg::*;
  import pnj_host_pkg::*;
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

  // reads: the two home buckets and the stash, then one per search candidate
  localparam int unsigned NumProbes = 3;
  localparam int unsigned ProbeStash = 2;
  localparam int unsigned FirstLevel = 4;
  localparam int unsigned Levels = 4;
  localparam int unsigned NumCandidates = FirstLevel * (2 ** Levels - 1);
  localparam int unsigned NumParents = NumCandidates / 2 - FirstLevel / 2;
  localparam int unsigned NumReads = NumProbes + NumCandidates;
  localparam int unsigned CandWidth = $clog2(NumCandidates + 1);
  localparam int unsigned ReadWidth = $clog2(NumReads + 1);

  // stored words: the two homes, the candidates that have children, and the target, which is the
  // free bucket of a path or the stash entry
  localparam int unsigned WordFirst = NumWays;
  localparam int unsigned WordTarget = NumWays + NumParents;
  localparam int unsigned NumWords = WordTarget + 1;
  localparam int unsigned WordWidth = $clog2(NumWords);

  localparam int unsigned MaxWrites = Levels + 1;
  localparam int unsigned StepWidth = $clog2(MaxWrites + 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CandWidth-1:0] cand_t;
  typedef logic [ReadWidth-1:0] read_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [StepWidth-1:0] step_t;
  typedef logic [StashIndexWidth-1:0] stash_index_t;

  localparam word_t Target = word_t'(WordTarget);

  typedef enum logic [3:0] {
    StIdle   = 4'd0,
    StHash   = 4'd1,
    StHome   = 4'd2,
    StProbe  = 4'd3,
    StDecide = 4'd4,
    StSearch = 4'd5,
    StPlan   = 4'd6,
    StTrace  = 4'd7,
    StWrite  = 4'd8
  } state_e;

  typedef struct packed {
    logic  way;
    ptr_t  addr;
    word_t word;
  } write_t;

  // Candidate c of the first level is the other bucket of entry c[0] of home c[1]. Past it the
  // children of candidate p are 4 + 2p and 5 + 2p, one per entry of p's bucket, in the other way.
  function automatic cand_t parent_of(input cand_t cand);
    return (cand - cand_t'(FirstLevel)) >> 1;
  endfunction

  // numbers past the last candidate read as way 0, so that no select runs off the end
  function automatic logic [2**CandWidth-1:0] cand_ways();
    logic [2**CandWidth-1:0] ways;
    ways = '0;
    for (int unsigned c = 0; c < NumCandidates; c++) begin
      if (c < FirstLevel) begin
        ways[c] = !c[1];
      end else begin
        ways[c] = !ways[(c-FirstLevel)/2];
      end
    end
    return ways;
  endfunction

  localparam logic [2**CandWidth-1:0] CandWays = cand_ways();

  state_e                                               state_q;
  logic                                                 done_q;
  status_e                                              status_q;
  logic          [              7:0]                    detail_q;
  logic                                                 delete_q;
  result_t                                              result_q;
  key_t                                                 key_q;
  host_entry_t                                          new_entry;

  // hashes
  key_t                                                 crc_key;
  crc_t          [      NumWays-1:0]                    crc;
  index_t        [      NumWays-1:0]                    home_q;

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

  // search generator, then a hash stage and a bucket stage in front of the slot register
  cand_t                                                gen_q;
  cand_t                                                gen_parent;
  word_t                                                gen_word;
  host_entry_t                                          gen_entry;
  logic                                                 gen_parent_ready;
  logic                                                 gen_skip;
  logic                                                 gen_advance;
  logic                                                 gen_feed;
  logic                                                 hash_valid_q;
  cand_t                                                hash_cand_q;
  crc_t          [      NumWays-1:0]                    hash_crc_q;
  logic                                                 hash_accept;
  logic                                                 bucket_valid_q;
  cand_t                                                bucket_cand_q;
  index_t                                               bucket_q;
  logic                                                 bucket_way;
  logic                                                 bucket_seen;
  logic                                                 bucket_take;
  logic                                                 bucket_issue;
  logic                                                 bucket_accept;
  index_t        [NumCandidates-1:0]                    cand_bucket_q;
  logic          [NumCandidates-1:0]                    cand_decided_q;
  logic          [NumCandidates-1:0]                    cand_read_q;
  logic          [NumCandidates-1:0]                    cand_returned_q;
  logic                                                 found_q;
  cand_t                                                found_cand_q;
  logic                                                 found_slot_q;
  logic                                                 search_stop;
  logic                                                 search_over;

  // path from the free bucket back to the home, one hop a cycle
  cand_t                                                trace_cand_q;
  word_t                                                trace_word_q;
  logic                                                 trace_slot_q;
  cand_t                                                trace_parent;
  logic                                                 trace_home;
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
  write_t                                               step_write;

  // slot output register
  logic                                                 out_valid_q;
  logic                                                 out_read_q;
  read_t                                                out_index_q;
  maint_op_t                                            out_op_q;
  host_bucket_t                                         out_wdata_q;
  logic                                                 out_free;
  logic                                                 out_fire;
  logic                                                 out_load;
  logic                                                 load_read;
  read_t                                                load_index;
  logic                                                 load_way;
  ptr_t                                                 load_addr;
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
        bucket = cand_bucket_q[c];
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
  assign host_ready_o = (state_q == StIdle) && !done_q;
  assign unused_cmd = ^{host_i.cmd_id, host_i.length};
  assign new_entry = '{
          valid: 1'b1,
          family: key_q.family,
          vrf: key_q.vrf,
          addr: key_q.addr,
          result: result_q
      };

  // hashes of the command key, then of the entry behind each candidate
  assign gen_parent = parent_of(gen_q);
  assign gen_word = (gen_q < cand_t'(FirstLevel)) ? word_t'(gen_q[1])
      : word_t'(WordFirst) + word_t'(gen_parent);

  always_comb begin
    gen_entry = '0;
    for (int unsigned w = 0; w < WordTarget; w++) begin
      if (gen_word == word_t'(w)) begin
        gen_entry = words_q[w][gen_q[0]];
      end
    end
  end

  assign crc_key = (state_q == StHash) ? key_q : entry_key(gen_entry);

  pnj_crc16 #(
      .DataWidth(HashDataWidth),
      .Poly     (Way0Poly)
  ) u_crc_way0 (
      .seed_i(HashSeed),
      .data_i(hash_data(crc_key)),
      .crc_o (crc[0])
  );

  pnj_crc16 #(
      .DataWidth(HashDataWidth),
      .Poly     (Way1Poly)
  ) u_crc_way1 (
      .seed_i(HashSeed),
      .data_i(hash_data(crc_key)),
      .crc_o (crc[1])
  );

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

  // search: a candidate waits for its parent's word, and the children of a skipped bucket are
  // skipped with it
  always_comb begin
    gen_parent_ready = 1'b1;
    gen_skip = 1'b0;
    if (gen_q >= cand_t'(FirstLevel)) begin
      gen_parent_ready = cand_decided_q[gen_parent]
          && (!cand_read_q[gen_parent] || cand_returned_q[gen_parent]);
      gen_skip = !cand_read_q[gen_parent];
    end
  end

  assign search_stop = found_q || perr_q;
  assign bucket_way  = CandWays[bucket_cand_q];

  // a bucket already read, or on its way to be read, is not read again
  always_comb begin
    bucket_seen = (bucket_q == home_q[bucket_way]);
    for (int unsigned c = 0; c < NumCandidates; c++) begin
      if (cand_read_q[c] && CandWays[c] == bucket_way && cand_bucket_q[c] == bucket_q) begin
        bucket_seen = 1'b1;
      end
    end
  end

  assign bucket_take = bucket_valid_q && !search_stop && (bucket_seen || out_free);
  assign bucket_issue = bucket_take && !bucket_seen;
  assign bucket_accept = !bucket_valid_q || bucket_take;
  assign hash_accept = !hash_valid_q || bucket_accept;
  assign gen_advance = (state_q == StSearch) && !search_stop && (gen_q < cand_t'(NumCandidates))
      && gen_parent_ready && (gen_skip || hash_accept);
  assign gen_feed = gen_advance && !gen_skip;
  assign search_over = (search_stop || gen_q == cand_t'(NumCandidates)) && !hash_valid_q
      && !bucket_valid_q && !out_valid_q && (pending_q == '0);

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
  assign trace_source = trace_home ? word_t'(trace_cand_q[1])
      : word_t'(WordFirst) + word_t'(trace_parent);
  assign trace_entry = trace_cand_q[0];
  assign trace_source_word = word_of(trace_source);

  // slot output register
  assign out_free = !out_valid_q || req_ready_i;
  assign out_fire = out_valid_q && req_ready_i;

  always_comb begin
    step_write = plan_q[0];
    for (int unsigned k = 1; k < MaxWrites; k++) begin
      if (step_q == step_t'(k)) begin
        step_write = plan_q[k];
      end
    end
  end

  always_comb begin
    out_load   = 1'b0;
    load_read  = 1'b1;
    load_index = '0;
    load_way   = 1'b0;
    load_addr  = '0;
    case (state_q)
      StProbe: begin
        out_load   = out_free && (probe_q < read_t'(NumProbes));
        load_index = probe_q;
        load_way   = (probe_q == read_t'(1));
        load_addr  = (probe_q == read_t'(ProbeStash)) ? StashBase : ptr_t'(home_q[load_way]);
      end
      StSearch: begin
        out_load   = bucket_issue;
        load_index = read_t'(bucket_cand_q) + read_t'(NumProbes);
        load_way   = bucket_way;
        load_addr  = ptr_t'(bucket_q);
      end
      StWrite: begin
        out_load  = out_free && (step_q < plan_count_q);
        load_read = 1'b0;
        load_way  = step_write.way;
        load_addr = step_write.addr;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_read_q <= load_read;
      out_index_q <= load_index;
      out_op_q <= '0;
      if (load_read) begin
        out_op_q.rd_en   <= 1'b1;
        out_op_q.rd_mem  <= way_mem(load_way);
        out_op_q.rd_addr <= load_addr;
      end else begin
        out_op_q.wr_en   <= 1'b1;
        out_op_q.wr_mem  <= way_mem(load_way);
        out_op_q.wr_addr <= load_addr;
        out_op_q.wr_src  <= WsrcFifo;
      end
    end
    if (out_load && !load_read) begin
      out_wdata_q <= word_of(step_write.word);
    end
  end

  assign req_valid_o = out_valid_q;
  assign req_op_o = out_op_q;
  assign req_key_o = key_q;
  assign req_wdata_o = WdataWidth'(out_wdata_q);

  always_comb begin
    pending_set = '0;
    pending_set[out_index_q] = out_fire && out_read_q;
  end

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      done_q <= 1'b0;
      pending_q <= '0;
      perr_q <= 1'b0;
      probe_q <= '0;
      gen_q <= '0;
      hash_valid_q <= 1'b0;
      bucket_valid_q <= 1'b0;
      cand_decided_q <= '0;
      cand_read_q <= '0;
      cand_returned_q <= '0;
      found_q <= 1'b0;
      plan_count_q <= '0;
      step_q <= '0;
    end else begin
      done_q <= 1'b0;
      pending_q <= (pending_q | pending_set) & ~pending_clear;
      if (ret_mine && ret.perr) begin
        perr_q <= 1'b1;
      end
      if (ret_mine && ret_read >= read_t'(NumProbes)) begin
        cand_returned_q[ret_cand] <= 1'b1;
      end
      if (ret_found) begin
        found_q <= 1'b1;
      end

      // search pipeline, emptied once a path is found or a read is bad
      if (gen_advance) begin
        gen_q <= gen_q + cand_t'(1);
      end
      if (gen_advance && gen_skip) begin
        cand_decided_q[gen_q] <= 1'b1;
      end
      if (search_stop) begin
        hash_valid_q   <= 1'b0;
        bucket_valid_q <= 1'b0;
      end else begin
        if (hash_accept) begin
          hash_valid_q <= gen_feed;
        end
        if (bucket_accept) begin
          bucket_valid_q <= hash_valid_q;
        end
      end
      if (bucket_take) begin
        cand_decided_q[bucket_cand_q] <= 1'b1;
        cand_read_q[bucket_cand_q] <= !bucket_seen;
      end

      case (state_q)
        StIdle: begin
          if (host_valid_i && host_ready_o) begin
            state_q <= StHash;
            perr_q <= 1'b0;
            probe_q <= '0;
            gen_q <= '0;
            cand_decided_q <= '0;
            cand_read_q <= '0;
            cand_returned_q <= '0;
            found_q <= 1'b0;
            plan_count_q <= '0;
            step_q <= '0;
          end
        end
        StHash: begin
          state_q <= StHome;
        end
        StHome: begin
          state_q <= StProbe;
        end
        StProbe: begin
          if (out_load) begin
            probe_q <= probe_q + read_t'(1);
          end
          if (probe_q == read_t'(NumProbes) && !out_valid_q && pending_q == '0) begin
            state_q <= StDecide;
          end
        end
        StDecide: begin
          if (perr_q) begin
            state_q <= StIdle;
            done_q  <= 1'b1;
          end else if (home_hit || stash_hit || (home_free && !delete_q)) begin
            state_q <= StWrite;
            plan_count_q <= step_t'(1);
          end else if (delete_q) begin
            state_q <= StIdle;
            done_q  <= 1'b1;
          end else begin
            state_q <= StSearch;
          end
        end
        StSearch: begin
          if (search_over) begin
            state_q <= StPlan;
          end
        end
        StPlan: begin
          if (perr_q || (!found_q && !stash_free)) begin
            state_q <= StIdle;
            done_q  <= 1'b1;
          end else if (found_q) begin
            state_q <= StTrace;
          end else begin
            state_q <= StWrite;
            plan_count_q <= step_t'(1);
          end
        end
        StTrace: begin
          plan_count_q <= plan_count_q + (trace_home ? step_t'(2) : step_t'(1));
          if (trace_home) begin
            state_q <= StWrite;
          end
        end
        StWrite: begin
          if (out_load) begin
            step_q <= step_q + step_t'(1);
          end
          if (out_fire && step_q == plan_count_q) begin
            state_q <= StIdle;
            done_q  <= 1'b1;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // data
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && host_valid_i && host_ready_o) begin
      delete_q <= (host_i.opcode == OpHostDelete);
      result_q <= host_i.result;
      key_q <= host_key(host_i.vrf, host_i.family, host_i.prefix);
    end
    if (state_q == StHash || gen_feed) begin
      hash_crc_q <= crc;
    end
    if (state_q == StHome) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        home_q[w] <= index_t'(bucket_index(hash_crc_q[w], Buckets));
      end
    end
    if (gen_feed) begin
      hash_cand_q <= gen_q;
    end
    if (bucket_accept && hash_valid_q) begin
      bucket_cand_q <= hash_cand_q;
      bucket_q <= index_t'(bucket_index(hash_crc_q[CandWays[hash_cand_q]], Buckets));
    end
    if (bucket_issue) begin
      cand_bucket_q[bucket_cand_q] <= bucket_q;
    end
    if (ret_mine && ret.perr && !perr_q) begin
      perr_mem_q <= ret.mem;
    end

    // words from the returns
    if (ret_mine) begin
      if (ret_read < read_t'(ProbeStash)) begin
        words_q[word_t'(ret_read[0])] <= ret_word;
        for (int unsigned s = 0; s < BucketEntries; s++) begin
          home_match_q[ret_read[0]][s] <= ret_word[s].valid && (entry_key(ret_word[s]) == key_q);
        end
      end else if (ret_read == read_t'(ProbeStash)) begin
        stash_valid_q <= ret_stash.valid;
        stash_match_q <= ret_stash.match;
      end else if (ret_cand < cand_t'(NumParents)) begin
        words_q[word_t'(WordFirst)+word_t'(ret_cand)] <= ret_word;
      end
    end
    if (ret_found) begin
      found_cand_q <= ret_cand;
      found_slot_q <= !ret_free[0];
      words_q[Target] <= ret_word;
    end

    // the single write of a replace, a delete or an insert into a home or the stash
    if (state_q == StDecide) begin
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
    if (state_q == StPlan && !found_q) begin
      words_q[Target] <= {HostEntryWidth'(0), new_entry};
      plan_q[0] <= '{way: 1'b0, addr: StashBase + ptr_t'(stash_free_index), word: Target};
    end
    if (state_q == StPlan) begin
      trace_cand_q <= found_cand_q;
      trace_word_q <= Target;
      trace_slot_q <= found_slot_q;
    end

    // moves from the free end of the path back to the home bucket, which is the commit
    if (state_q == StTrace) begin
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
    if (state_q == StDecide) begin
      status_q <= perr_q ? StatusParity : (!home_hit && !stash_hit && delete_q) ? StatusNotFound
          : StatusOk;
    end
    if (state_q == StPlan) begin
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
  `PNJ_ASSERT(one_access_a, req_valid_o |-> req_op_o.rd_en != req_op_o.wr_en)
  `PNJ_ASSERT(reads_bounded_a, gen_q <= cand_t'(NumCandidates))
  `PNJ_ASSERT(writes_bounded_a, plan_count_q <= step_t'(MaxWrites))
  `PNJ_ASSERT(search_ordered_a, hash_valid_q && bucket_valid_q |-> hash_cand_q > bucket_cand_q)

endmodule
