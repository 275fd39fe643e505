module alloc_proof
  import pnj_pkg::*;
#(
    localparam int unsigned Depth = alloc_depth(AllocWideBase, 1'b1),
    localparam int unsigned WordWidth = $clog2(Depth),
    localparam int unsigned FreeTagWidth = SizeWidth + PtrWidth
) (
    input logic                  clk_i,
    input logic                  start_i,
    input logic                  ask_i,
    input size_t                 ask_size_i,
    input logic                  free_i,
    input logic  [WordWidth-1:0] free_addr_i,
    input logic                  commit_i,
    input logic                  abort_i,
    input logic  [          1:0] grant_i,
    input logic  [WordWidth-1:0] build_addr_i,
    input logic                  rider_i,
    input logic                  ride_i,
    input logic                  leave_i,
    input logic                  parity_i
);

  localparam int unsigned Mem = AllocWideBase;
  localparam int unsigned Source = RetStageBase;
  localparam int unsigned FreeBit = WideWordWidth;
  localparam int unsigned LogDepth = 4;
  localparam int unsigned DeferDepth = 4;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned AnswerBound = 24;
  localparam int unsigned ScriptBlocks = 13;
  localparam mem_id_t MemOwn = MemWideBase;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [Depth-1:0] words_t;
  typedef logic [FreeTagWidth-1:0] free_tag_t;
  typedef logic [7:0] count_t;

  typedef enum logic [2:0] {
    WordFree,
    WordTaken,
    WordLive,
    WordFreed,
    WordDeferred,
    WordRetired,
    WordReleasing
  } word_state_e;

  typedef enum logic [1:0] {
    AccessRead,
    AccessWrite,
    AccessBuild,
    AccessCommit
  } access_e;

  typedef struct packed {
    access_e   kind;
    word_t     addr;
    logic      mark;
    free_tag_t tag;
    count_t    count;
  } access_t;

  typedef enum logic [2:0] {
    StepStart,
    StepAsk,
    StepFree,
    StepCommit,
    StepIdle,
    StepUnlink,
    StepDone
  } step_e;

  typedef struct packed {
    step_e      kind;
    logic [3:0] value;
  } step_t;

  logic                               rst_ni;
  logic                               alloc_ready;
  alloc_req_t                         alloc_req;
  logic                               alloc_rsp_valid;
  alloc_rsp_t                         alloc_rsp;
  logic                               free_ready;
  free_req_t                          free_req;
  mtag_t                              commit_mtag;
  logic                               busy;
  logic                               req_valid;
  logic                               req_ready;
  maint_op_t                          req_op;
  key_t                               req_key;
  logic        [WdataWidth-1:0]       req_wdata;
  logic        [           1:0]       rider_valid;
  mem_id_t     [           1:0]       rider_mem;
  ptr_t        [           1:0]       rider_addr;
  logic        [           1:0]       rider_take;
  mret_t       [    NumRet-1:0]       ret;
  retire_t                            retire;
  logic        [  NumAlloc-1:0][31:0] occupancy;
  logic                               lost_valid;
  logic        [          15:0]       lost_words;

  logic        [           1:0]       cycle_q = '0;
  logic        [           5:0]       step_q;
  logic        [           3:0]       script_block_q;
  word_t                              script_addr_q    [ScriptBlocks];
  logic                               open_q;
  logic                               failed_q;
  logic                               asking_q;
  size_t                              ask_size_q;
  logic                               waiting_q;
  logic                               freeing_q;
  word_t                              free_addr_q;
  size_t                              free_size_q;
  count_t                             commit_count_q;
  count_t                             deferred_count_q;
  word_state_e                        state_q          [       Depth];
  words_t                             first_q;
  size_t                              size_q           [       Depth];
  words_t                             written_q;
  words_t                             ram_mark_q;
  free_tag_t                          ram_tag_q        [       Depth];
  access_t                            queue_q          [  QueueDepth];
  logic        [           2:0]       queue_count_q;
  logic                               ret_valid_q;
  word_t                              ret_addr_q;
  logic                               ret_mark_q;
  free_tag_t                          ret_tag_q;
  logic                               ret_perr_q;
  logic                               retire_valid_q;
  count_t                             retire_count_q;
  logic        [           7:0]       answer_age_q;
  logic                               asked_q;

  step_t                              step;
  logic                               scripted;
  logic                               idle;
  logic                               quiet;
  logic                               step_ready;
  logic                               step_fire;
  logic                               start;
  logic                               ask;
  size_t                              ask_size;
  logic                               accept;
  logic                               free_pick;
  word_t                              free_addr;
  logic                               free_push;
  logic                               unwritten;
  word_t                              unwritten_word;
  logic                               room;
  logic                               commit;
  logic                               abort;
  logic        [           1:0]       grant;
  word_t                              build_word;
  logic                               rider;
  logic                               ride;
  logic                               leave;
  logic                               parity;
  logic                               issue;
  logic                               build;
  logic                               take;
  logic                               push;
  access_t                            pushed;
  access_t                            head;
  logic        [           2:0]       reads_in_flight;
  logic                               stall;
  logic                               given;
  words_t                             given_words;
  logic                               given_outside;
  words_t                             freed_words;
  words_t                             released_words;
  logic                               released_outside;
  words_t                             listed_words;
  logic                               listed_outside;
  words_t                             replaced_words;
  logic                               replaced_outside;
  words_t                             lowered_words;
  words_t                             grown_words;
  logic                               grown_outside;
  words_t                             own_words;
  words_t                             free_words;

  pnj_alloc #(
      .Reduced   (1'b1),
      .LogDepth  (LogDepth),
      .DeferDepth(DeferDepth)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (asking_q),
      .alloc_ready_o    (alloc_ready),
      .alloc_i          (alloc_req),
      .alloc_rsp_valid_o(alloc_rsp_valid),
      .alloc_rsp_o      (alloc_rsp),
      .free_valid_i     (freeing_q),
      .free_ready_o     (free_ready),
      .free_i           (free_req),
      .cmd_start_i      (start),
      .cmd_commit_i     (commit),
      .commit_mtag_i    (commit_mtag),
      .cmd_abort_i      (abort),
      .busy_o           (busy),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready),
      .req_op_o         (req_op),
      .req_key_o        (req_key),
      .req_wdata_o      (req_wdata),
      .issued_mtag_i    ({RequesterWidth'(ReqAlloc), count_t'(0)}),
      .ride_i           (ride),
      .rider_valid_o    (rider_valid),
      .rider_mem_o      (rider_mem),
      .rider_addr_o     (rider_addr),
      .rider_take_i     (rider_take),
      .ret_i            (ret),
      .mretire_i        (retire),
      .occupancy_o      (occupancy),
      .lost_valid_o     (lost_valid),
      .lost_words_o     (lost_words)
  );

  // words addr to addr + size - 1, and whether any of them lies past the memory
  function automatic words_t block(input ptr_t addr, input ptr_t size);
    logic [WordWidth:0] low;
    logic [WordWidth:0] high;
    words_t words;
    low = (addr >= ptr_t'(Depth)) ? (WordWidth + 1)'(Depth) : addr[WordWidth:0];
    high = (size >= ptr_t'(Depth) - ptr_t'(low)) ? (WordWidth + 1)'(Depth)
                                                  : low + size[WordWidth:0];
    for (int w = 0; w < Depth; w++) begin
      words[w] = ((WordWidth + 1)'(w) >= low) && ((WordWidth + 1)'(w) < high);
    end
    return words;
  endfunction

  function automatic logic outside(input ptr_t addr, input ptr_t size);
    return (addr >= ptr_t'(Depth)) || (size > ptr_t'(Depth) - addr);
  endfunction

  // reset in the first cycle only
  assign rst_ni = cycle_q != '0;
  always_ff @(posedge clk_i) begin
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  // a fixed start: [0,1], [4,5] and [8,9] on the two-word list, so that a pop needs a refill,
  // [21,23] on the three-word list (a pair and the lead word below it, so its head is odd), word
  // 31 on the single list and [12,17] on the large list (first on the four-word list, then merged
  // with [16,17]), all between live blocks. With RELEASE it goes on to free [2,3] and [10,11],
  // which merge with list blocks on both sides, and stops once the first release unlinks.
`ifdef RELEASE
  localparam bit Release = 1'b1;
`else
  localparam bit Release = 1'b0;
`endif

  function automatic step_t script(input logic [5:0] index);
    case (index)
      6'd0: return '{StepStart, 4'd0};
      6'd1: return '{StepAsk, 4'd2};
      6'd2: return '{StepAsk, 4'd2};
      6'd3: return '{StepAsk, 4'd2};
      6'd4: return '{StepAsk, 4'd2};
      6'd5: return '{StepCommit, 4'd0};
      6'd6: return '{StepStart, 4'd0};
      6'd7: return '{StepAsk, 4'd2};
      6'd8: return '{StepAsk, 4'd2};
      6'd9: return '{StepAsk, 4'd4};
      6'd10: return '{StepAsk, 4'd2};
      6'd11: return '{StepCommit, 4'd0};
      6'd12: return '{StepStart, 4'd0};
      6'd13: return '{StepAsk, 4'd3};
      6'd14: return '{StepAsk, 4'd2};
      6'd15: return '{StepAsk, 4'd2};
      6'd16: return '{StepAsk, 4'd1};
      6'd17: return '{StepCommit, 4'd0};
      6'd18: return '{StepStart, 4'd0};
      6'd19: return '{StepAsk, 4'd1};
      6'd20: return '{StepFree, 4'd0};
      6'd21: return '{StepFree, 4'd2};
      6'd22: return '{StepFree, 4'd4};
      6'd23: return '{StepCommit, 4'd0};
      6'd24: return '{StepStart, 4'd0};
      6'd25: return '{StepFree, 4'd6};
      6'd26: return '{StepFree, 4'd9};
      6'd27: return '{StepFree, 4'd11};
      6'd28: return '{StepCommit, 4'd0};
      6'd29: return '{StepStart, 4'd0};
      6'd30: return '{StepFree, 4'd7};
      6'd31: return '{StepCommit, 4'd0};
      6'd32: return '{Release ? StepStart : StepIdle, 4'd0};
      6'd33: return '{Release ? StepFree : StepDone, 4'd1};
      6'd34: return '{StepFree, 4'd5};
      6'd35: return '{StepCommit, 4'd0};
      6'd36: return '{StepUnlink, 4'd0};
      default: return '{StepDone, 4'd0};
    endcase
  endfunction

  assign step = script(step_q);
  assign scripted = step.kind != StepDone;
  assign idle = !open_q && !busy;
  assign quiet = open_q && !asking_q && !waiting_q && !freeing_q;

  always_comb begin
    case (step.kind)
      StepStart, StepIdle: step_ready = idle;
      StepAsk, StepFree: step_ready = quiet;
      StepCommit: step_ready = quiet && !unwritten && room;
      StepUnlink: step_ready = dut.rel_unlink_valid;
      default: step_ready = 1'b0;
    endcase
  end

  assign step_fire = rst_ni && step_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q <= '0;
      script_block_q <= '0;
    end else begin
      if (step_fire) step_q <= step_q + 1'b1;
      if (scripted && alloc_rsp_valid) begin
        script_addr_q[script_block_q] <= word_t'(alloc_rsp.addr);
        script_block_q <= script_block_q + 1'b1;
      end
    end
  end

  // the updater: one command at a time, started while the allocator is idle, frees and
  // requests one at a time, and every word it was given written before its commit
  always_comb begin
    unwritten = 1'b0;
    unwritten_word = '0;
    for (int w = Depth - 1; w >= 0; w--) begin
      if (state_q[w] == WordTaken && !written_q[w]) begin
        unwritten = 1'b1;
        unwritten_word = word_t'(w);
      end
    end
  end

  assign room = queue_count_q != 3'(QueueDepth);

  always_comb begin
    if (scripted) begin
      start = step_fire && step.kind == StepStart;
      ask = step_fire && step.kind == StepAsk;
      ask_size = size_t'(step.value);
      free_pick = step_fire && step.kind == StepFree;
      free_addr = script_addr_q[step.value];
      commit = step_fire && step.kind == StepCommit;
      abort = 1'b0;
`ifdef ANSWER
    end else begin
      // one command with one request of any size, then only the slot issuer and memory free
      start = rst_ni && idle && !asked_q;
      commit = 1'b0;
      abort = 1'b0;
      ask = rst_ni && quiet && !asked_q && (ask_size_i != '0) && (ask_size_i <= size_t'(MaxBlock));
      ask_size = ask_size_i;
      free_pick = 1'b0;
      free_addr = free_addr_i;
    end
`else
    end else begin
      start = rst_ni && start_i && idle;
      commit = rst_ni && commit_i && quiet && !failed_q && !unwritten && room;
      abort = rst_ni && abort_i && !commit_i && quiet;
      ask = rst_ni && ask_i && !commit_i && !abort_i && quiet && !failed_q &&
            (ask_size_i != '0) && (ask_size_i <= size_t'(MaxBlock));
      ask_size = ask_size_i;
      free_pick = rst_ni && free_i && !ask_i && !commit_i && !abort_i && quiet && !failed_q &&
                  first_q[free_addr_i] && (state_q[free_addr_i] == WordLive);
      free_addr = free_addr_i;
    end
`endif
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) asked_q <= 1'b0;
    else if (ask && !scripted) asked_q <= 1'b1;
  end

  assign accept = asking_q && alloc_ready;
  assign free_push = freeing_q && free_ready;

  assign alloc_req.mem = alloc_id_t'(Mem);
  assign alloc_req.size = ask_size_q;
  assign alloc_req.route_delete = 1'b0;
  assign free_req.mem = alloc_id_t'(Mem);
  assign free_req.addr = ptr_t'(free_addr_q);
  assign free_req.size = free_size_q;
  assign commit_mtag = {RequesterWidth'(ReqTrie), commit_count_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      failed_q <= 1'b0;
      asking_q <= 1'b0;
      ask_size_q <= '0;
      waiting_q <= 1'b0;
      freeing_q <= 1'b0;
      free_addr_q <= '0;
      free_size_q <= '0;
      commit_count_q <= '0;
      deferred_count_q <= '0;
    end else begin
      if (start) open_q <= 1'b1;
      if (commit || abort) begin
        open_q   <= 1'b0;
        failed_q <= 1'b0;
      end
      if (commit) commit_count_q <= commit_count_q + 1'b1;
      if (commit) deferred_count_q <= commit_count_q;
      if (ask) begin
        asking_q   <= 1'b1;
        ask_size_q <= ask_size;
      end
      if (accept) begin
        asking_q  <= 1'b0;
        waiting_q <= 1'b1;
      end
      if (alloc_rsp_valid) begin
        waiting_q <= 1'b0;
        if (!alloc_rsp.ok) failed_q <= 1'b1;
      end
      if (free_pick) begin
        freeing_q   <= 1'b1;
        free_addr_q <= free_addr;
        free_size_q <= size_q[free_addr];
      end
      if (free_push) freeing_q <= 1'b0;
    end
  end

  // timing of the slot issuer and the memory: fixed during the script, free after it
  always_comb begin
    if (scripted) begin
      grant = req_valid ? 2'd1 : unwritten ? 2'd2 : 2'd3;
      build_word = unwritten_word;
      rider = 1'b0;
      ride = 1'b0;
      leave = queue_count_q != '0;
      parity = 1'b0;
    end else begin
      grant = grant_i;
      build_word = build_addr_i;
      rider = rider_i;
      ride = ride_i && open_q;
      leave = leave_i && (queue_count_q != '0);
      parity = parity_i;
    end
  end

  // the slot issuer: one slot a cycle, to the allocator, to a build write, to a read riding
  // in a carrier slot, or to the commit
  assign issue = !commit && (grant == 2'd1) && room && req_valid;
  assign req_ready = !commit && (grant == 2'd1) && room;
  assign build = !commit && (grant == 2'd2) && room && (state_q[build_word] == WordTaken) &&
                 !written_q[build_word];
  assign take = !commit && (grant == 2'd3) && room && ride && rider_valid[rider];
  assign rider_take = take ? (rider ? 2'b10 : 2'b01) : 2'b00;
  assign push = commit || issue || build || take;

  always_comb begin
    pushed = '0;
    if (commit) begin
      pushed.kind  = AccessCommit;
      pushed.count = commit_count_q;
    end else if (issue && req_op.rd_en) begin
      pushed.kind = AccessRead;
      pushed.addr = word_t'(req_op.rd_addr);
    end else if (issue) begin
      pushed.kind = AccessWrite;
      pushed.addr = word_t'(req_op.wr_addr);
      pushed.mark = req_wdata[FreeBit];
      pushed.tag  = req_wdata[FreeTagWidth-1:0];
    end else if (build) begin
      pushed.kind = AccessBuild;
      pushed.addr = build_word;
    end else if (take) begin
      pushed.kind = AccessRead;
      pushed.addr = word_t'(rider_addr[rider]);
    end
  end

  // the memory: slots reach it in issue order after any number of cycles
  assign head = queue_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      ret_valid_q <= 1'b0;
      retire_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= leave && (head.kind == AccessRead);
      retire_valid_q <= leave && (head.kind == AccessCommit);
      queue_count_q <= queue_count_q + 3'(push) - 3'(leave);
      for (int i = 0; i < QueueDepth; i++) begin
        if (leave) begin
          if (i < QueueDepth - 1) queue_q[i] <= queue_q[i+1];
          if (push && (3'(i) == queue_count_q - 1'b1)) queue_q[i] <= pushed;
        end else if (push && (3'(i) == queue_count_q)) begin
          queue_q[i] <= pushed;
        end
      end
    end
  end

  // words start with any value, as every word is written before a read that counts on it
  always_ff @(posedge clk_i) begin
    ret_addr_q <= head.addr;
    ret_mark_q <= ram_mark_q[head.addr];
    ret_tag_q <= ram_tag_q[head.addr];
    ret_perr_q <= parity;
    retire_count_q <= head.count;
    if (leave && (head.kind == AccessWrite || head.kind == AccessBuild)) begin
      ram_mark_q[head.addr] <= head.mark;
      ram_tag_q[head.addr]  <= head.tag;
    end
  end

  always_comb begin
    ret = '0;
    ret[Source].valid = ret_valid_q;
    ret[Source].mtag = {RequesterWidth'(ReqAlloc), count_t'(0)};
    ret[Source].mem = MemOwn;
    ret[Source].addr = ptr_t'(ret_addr_q);
    ret[Source].perr = ret_perr_q;
    ret[Source].data[FreeBit] = ret_mark_q;
    ret[Source].data[FreeTagWidth-1:0] = ret_tag_q;
    retire.valid = retire_valid_q;
    retire.mtag = {RequesterWidth'(ReqTrie), retire_count_q};
  end

  // shadow of every word
  assign given = alloc_rsp_valid && alloc_rsp.ok;
  assign given_words = block(alloc_rsp.addr, ptr_t'(ask_size_q));
  assign given_outside = outside(alloc_rsp.addr, ptr_t'(ask_size_q));
  assign freed_words = block(ptr_t'(free_addr_q), ptr_t'(free_size_q));
  assign released_words = block(dut.rel_start_addr, ptr_t'(dut.rel_start_size));
  assign released_outside = outside(dut.rel_start_addr, ptr_t'(dut.rel_start_size));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < Depth; w++) begin
        state_q[w] <= WordFree;
      end
      first_q   <= '0;
      written_q <= '0;
    end else begin
      for (int w = 0; w < Depth; w++) begin
        if (dut.rel_idle && state_q[w] == WordReleasing) state_q[w] <= WordFree;
        if (given && given_words[w]) begin
          state_q[w] <= WordTaken;
          written_q[w] <= 1'b0;
          first_q[w] <= ptr_t'(w) == alloc_rsp.addr;
          size_q[w] <= ask_size_q;
        end
        if (build && (32'(build_word) == w)) written_q[w] <= 1'b1;
        if (free_push && freed_words[w]) state_q[w] <= WordFreed;
        if (commit && state_q[w] == WordTaken) state_q[w] <= WordLive;
        if (commit && state_q[w] == WordFreed) state_q[w] <= WordDeferred;
        if (abort && state_q[w] == WordTaken) state_q[w] <= WordFree;
        if (abort && state_q[w] == WordFreed) state_q[w] <= WordLive;
        if (retire_valid_q && (retire_count_q == deferred_count_q) &&
            (state_q[w] == WordDeferred)) begin
          state_q[w] <= WordRetired;
        end
        if (dut.rel_start && released_words[w]) state_q[w] <= WordReleasing;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < Depth; w++) begin
      own_words[w]  = (state_q[w] == WordFree) || (state_q[w] == WordReleasing);
      free_words[w] = state_q[w] == WordFree;
    end
  end

  // list changes and bump pointer returns of the memory
  assign listed_words = block(dut.gen_class[Mem].push_addr, dut.gen_class[Mem].push_size);
  assign listed_outside = outside(dut.gen_class[Mem].push_addr, dut.gen_class[Mem].push_size);
  assign replaced_words = block(dut.gen_class[Mem].replace_addr, dut.gen_class[Mem].replace_size);
  assign replaced_outside = outside(
      dut.gen_class[Mem].replace_addr, dut.gen_class[Mem].replace_size
  );
  assign grown_words = block(dut.gen_class[Mem].grow_addr, dut.gen_class[Mem].grow_size);
  assign grown_outside = outside(dut.gen_class[Mem].grow_addr, dut.gen_class[Mem].grow_size);
  assign lowered_words = block(
      dut.gen_class[Mem].u_class.bottom_i, dut.bottom[Mem] - dut.gen_class[Mem].u_class.bottom_i
  );

  // cycles the answer bound leaves out: a slot waiting for the slot issuer, a read in flight
  // and a refill of another memory
  always_comb begin
    reads_in_flight = 3'(ret_valid_q);
    for (int i = 0; i < QueueDepth; i++) begin
      if (3'(i) < queue_count_q && queue_q[i].kind == AccessRead) begin
        reads_in_flight = reads_in_flight + 1'b1;
      end
    end
  end

  assign stall = (req_valid && !req_ready) || (reads_in_flight != '0) ||
                 dut.refill_busy[AllocRoot] || dut.refill_grant[AllocRoot];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || accept) begin
      answer_age_q <= '0;
    end else if (waiting_q && !stall && (answer_age_q != '1)) begin
      answer_age_q <= answer_age_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // handed out only while free, and answered only when asked
      if (alloc_rsp_valid) assert (waiting_q);
      if (given) begin
        assert (!given_outside);
        assert ((given_words & ~free_words) == '0);
      end

      // tag writes land only on words the allocator owns
      if (issue && req_op.rd_en) begin
        assert (req_op.rd_mem == MemOwn);
        assert (req_op.rd_addr < ptr_t'(Depth));
      end
      if (issue && !req_op.rd_en) begin
        assert (req_op.wr_en && req_op.wr_mem == MemOwn);
        assert (req_op.wr_addr < ptr_t'(Depth));
        assert (own_words[word_t'(req_op.wr_addr)]);
      end
      if (take) begin
        assert (rider_mem[rider] == MemOwn);
        assert (rider_addr[rider] < ptr_t'(Depth));
      end

      // a release starts on a whole block freed by a command whose commit slot has retired
      if (dut.rel_start) begin
        assert (dut.rel_start_mem == alloc_id_t'(Mem));
        assert (!released_outside);
        assert (first_q[word_t'(dut.rel_start_addr)]);
        assert (size_q[word_t'(dut.rel_start_addr)] == dut.rel_start_size);
        for (int w = 0; w < Depth; w++) begin
          if (released_words[w]) assert (state_q[w] == WordRetired);
        end
      end

      // words go back on a list or to a bump region only while the allocator owns them
      if (dut.gen_class[Mem].push_valid) begin
        assert (!listed_outside);
        assert ((listed_words & ~own_words) == '0);
      end
      if (dut.gen_class[Mem].replace_valid) begin
        assert (!replaced_outside);
        assert ((replaced_words & ~own_words) == '0);
      end
      if (dut.gen_class[Mem].grow_valid) begin
        assert (!grown_outside);
        assert ((grown_words & ~own_words) == '0);
      end
      if (dut.gen_class[Mem].u_class.bottom_valid_i) begin
        assert (dut.gen_class[Mem].u_class.bottom_i <= dut.bottom[Mem]);
        assert ((lowered_words & ~own_words) == '0);
      end
      if (dut.gen_class[Mem].u_class.top_raise_i) begin
        assert (dut.top[Mem] < ptr_t'(Depth));
        assert (own_words[word_t'(dut.top[Mem])]);
      end

      // answered within the bound, not counting cycles spent waiting on the slot issuer or
      // the memory
      assert (answer_age_q <= 8'(AnswerBound));
    end
  end

endmodule
