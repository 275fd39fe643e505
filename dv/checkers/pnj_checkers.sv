// lookups leave the scheduler in acceptance order, with sequence numbers in issue order and no
// more slots out than the reorder buffer holds
module pnj_sched_checker
  import pnj_pkg::*;
#(
    parameter int unsigned InputDepth = 16
) (
    input logic   clk_i,
    input logic   rst_ni,
    input logic   lookup_accept_o,
    input tag_t   req_tag_i,
    input admit_t admit_o,
    input logic   credit_i
);

  localparam int unsigned QueueDepth = 32;
  localparam int unsigned FlightWidth = $clog2(ReorderDepth + 1) + 1;

  tag_t                   tags_q       [QueueDepth];
  logic [            4:0] write_q;
  logic [            4:0] read_q;
  logic [            5:0] count_q;
  seq_t                   seq_q;
  logic [FlightWidth-1:0] flight_q;
  logic                   lookup_admit;
  logic                   admit_any;

  assign lookup_admit = admit_o.kind == SlotLookup;
  assign admit_any = admit_o.kind != SlotIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q <= '0;
      count_q <= '0;
      seq_q <= '0;
      flight_q <= '0;
    end else begin
      if (lookup_accept_o) begin
        tags_q[write_q] <= req_tag_i;
        write_q <= write_q + 1'b1;
      end
      if (lookup_admit) read_q <= read_q + 1'b1;
      count_q <= count_q + 6'(lookup_accept_o) - 6'(lookup_admit);
      if (admit_any) seq_q <= seq_q + 1'b1;
      flight_q <= flight_q + FlightWidth'(admit_any) - FlightWidth'(credit_i);
    end
  end

  admit_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_admit |-> count_q != '0 && admit_o.req.tag == tags_q[read_q])
  else $error("lookup admitted out of acceptance order");

  admit_seq_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_any |-> admit_o.seq == seq_q)
  else $error("slot admitted with sequence number %0d, expected %0d", admit_o.seq, seq_q);

  queue_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_accept_o |-> count_q <= 6'(InputDepth))
  else $error("more lookups waiting than the input fifo holds");

  credit_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_any |=> flight_q <= FlightWidth'(ReorderDepth))
  else $error("more slots out than reorder entries");

endmodule

// the reorder buffer holds each sequence number once and retires in admission order
module pnj_reorder_checker
  import pnj_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input admit_t       admit_i,
    input logic         entry_valid_i,
    input seq_t         entry_seq_i,
    input logic         retire_valid_o,
    input reorder_out_t retire_o
);

  logic       [ReorderDepth-1:0] outstanding_q;
  logic       [ReorderDepth-1:0] entered_q;
  slot_kind_e                    kind_q        [ReorderDepth];
  tag_t                          tag_q         [ReorderDepth];
  seq_t                          admit_seq_q;
  seq_t                          retire_seq_q;
  logic                          admit;

  assign admit = admit_i.kind != SlotIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      entered_q <= '0;
      admit_seq_q <= '0;
      retire_seq_q <= '0;
    end else begin
      if (admit) begin
        outstanding_q[admit_i.seq] <= 1'b1;
        kind_q[admit_i.seq] <= admit_i.kind;
        tag_q[admit_i.seq] <= admit_i.req.tag;
        admit_seq_q <= admit_seq_q + 1'b1;
      end
      if (entry_valid_i) entered_q[entry_seq_i] <= 1'b1;
      if (retire_valid_o) begin
        outstanding_q[retire_seq_q] <= 1'b0;
        entered_q[retire_seq_q] <= 1'b0;
        retire_seq_q <= retire_seq_q + 1'b1;
      end
    end
  end

  admit_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> admit_i.seq == admit_seq_q && !outstanding_q[admit_i.seq])
  else $error("sequence number %0d admitted while its entry is held", admit_i.seq);

  entry_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i |-> outstanding_q[entry_seq_i] && !entered_q[entry_seq_i])
  else $error("trie result for sequence number %0d not held once", entry_seq_i);

  retire_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid_o |-> outstanding_q[retire_seq_q] && entered_q[retire_seq_q]
          && retire_o.kind == kind_q[retire_seq_q] && retire_o.tag == tag_q[retire_seq_q])
  else $error("retirement out of admission order at sequence number %0d", retire_seq_q);

endmodule

// every accepted lookup is answered once, in acceptance order, and within RspBound cycles when
// rsp_ready_i stays high and MAINT_SHARE stays inside the no-stall envelope (0, or 16 and above)
// from its acceptance. A share of 1 to 15 lets maintenance take every slot while it waits, so the
// interface gives no bound there. The bound covers 152 lookups outstanding drained at one a cycle,
// a recirculated lookup's two passes and the input queue.
module pnj_response_checker
  import pnj_pkg::*;
#(
    parameter int unsigned RspBound = 512
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,
    input logic req_ready_o,
    input tag_t req_tag_i,
    input logic rsp_valid_o,
    input logic rsp_ready_i,
    input tag_t rsp_tag_o,
    input logic [7:0] maint_share_i
);

  localparam int unsigned QueueDepth = 512;
  localparam int unsigned EnvelopeShare = 16;

  typedef logic [8:0] index_t;

  tag_t          tags_q             [QueueDepth];
  logic   [31:0] accepted_at_q      [QueueDepth];
  index_t        write_q;
  index_t        read_q;
  logic   [ 9:0] count_q;
  logic   [31:0] cycle_q;
  logic   [31:0] ready_low_at_q;
  logic   [31:0] share_outside_at_q;
  logic          accept;
  logic          answer;
  logic          held_high;

  assign accept = req_valid_i && req_ready_o;
  assign answer = rsp_valid_o && rsp_ready_i;
  assign held_high = count_q != '0 && accepted_at_q[read_q] > ready_low_at_q
      && accepted_at_q[read_q] > share_outside_at_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q <= '0;
      count_q <= '0;
      cycle_q <= 32'd1;
      ready_low_at_q <= '0;
      share_outside_at_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (!rsp_ready_i) ready_low_at_q <= cycle_q;
      if (maint_share_i != '0 && maint_share_i < EnvelopeShare) share_outside_at_q <= cycle_q;
      if (accept) begin
        tags_q[write_q] <= req_tag_i;
        accepted_at_q[write_q] <= cycle_q;
        write_q <= write_q + 1'b1;
      end
      if (answer) read_q <= read_q + 1'b1;
      count_q <= count_q + 10'(accept) - 10'(answer);
    end
  end

  rsp_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer |-> count_q != '0 && rsp_tag_o == tags_q[read_q])
  else $error("response with tag %0h out of acceptance order or never requested", rsp_tag_o);

  rsp_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_high |-> cycle_q - accepted_at_q[read_q] <= RspBound)
  else $error("lookup with tag %0h not answered within %0d cycles", tags_q[read_q], RspBound);

endmodule

// a write-data fifo is never pushed full and never popped empty
module pnj_wdata_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic push,
    input logic full,
    input logic pop,
    input logic empty
);

  push_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !full)
  else $error("write-data fifo pushed while full");

  pop_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> !empty)
  else $error("write-data fifo popped while empty");

endmodule

// a deferred free leaves the queue only after the commit slot of its command has retired, in
// push order and once; an abort drops the frees since the last commit
module pnj_defer_checker
  import pnj_pkg::*;
#(
    parameter int unsigned Depth = 64
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      push_valid_i,
    input logic      push_ready_o,
    input free_req_t push_i,
    input logic      commit_i,
    input mtag_t     commit_mtag_i,
    input logic      abort_i,
    input retire_t   retire_i,
    input logic      head_valid_o,
    input free_req_t head_o,
    input logic      pop_i
);

  localparam int unsigned QueueDepth = 2 * Depth;
  localparam int unsigned IndexWidth = $clog2(QueueDepth);

  typedef logic [IndexWidth-1:0] index_t;

  free_req_t frees_q    [QueueDepth];
  logic      released_q [QueueDepth];
  logic      committed_q[QueueDepth];
  mtag_t     mtag_q     [QueueDepth];
  index_t    write_q;
  index_t    read_q;
  index_t    command_q;
  logic      push;

  assign push = push_valid_i && push_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q <= '0;
      command_q <= '0;
    end else begin
      if (push) begin
        frees_q[write_q] <= push_i;
        released_q[write_q] <= 1'b0;
        committed_q[write_q] <= 1'b0;
        write_q <= write_q + 1'b1;
      end
      if (commit_i) begin
        for (int i = 0; i < QueueDepth; i++) begin
          if (index_t'(i - command_q) < index_t'(write_q - command_q)) begin
            committed_q[i] <= 1'b1;
            mtag_q[i] <= commit_mtag_i;
          end
        end
        command_q <= write_q;
      end
      if (abort_i) write_q <= command_q;
      if (retire_i.valid) begin
        for (int i = 0; i < QueueDepth; i++) begin
          if (index_t'(i - read_q) < index_t'(command_q - read_q) && committed_q[i]
              && mtag_q[i] == retire_i.mtag) begin
            released_q[i] <= 1'b1;
          end
        end
      end
      if (pop_i) read_q <= read_q + 1'b1;
    end
  end

  release_after_retire_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i |-> head_valid_o && read_q != command_q && released_q[read_q]
          && head_o == frees_q[read_q])
  else $error("deferred free released before its commit slot retired, or out of order");

endmodule

// an allocator block is owned from its allocation until the release of the free that names it
// starts, or until its own command aborts. Frees of blocks not seen allocated are ignored.
module pnj_alloc_checker
  import pnj_pkg::*;
#(
    parameter int unsigned AnswerBound = 24
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    alloc_valid_i,
    input logic                    alloc_ready_o,
    input alloc_req_t              alloc_i,
    input logic                    alloc_rsp_valid_o,
    input alloc_rsp_t              alloc_rsp_o,
    input logic                    free_valid_i,
    input logic                    free_ready_o,
    input free_req_t               free_i,
    input logic                    cmd_start_i,
    input logic                    cmd_commit_i,
    input mtag_t                   commit_mtag_i,
    input logic                    cmd_abort_i,
    input retire_t                 mretire_i,
    input logic                    req_valid_o,
    input logic                    req_ready_i,
    input maint_op_t               req_op_o,
    input logic       [       1:0] rider_take_i,
    input mret_t      [NumRet-1:0] ret_i,
    input logic                    release_start,
    input free_req_t               release_block,
    input logic                    other_refill
);

  typedef struct {
    longint first;
    int unsigned size;
  } block_t;

  bit          owned          [longint];
  alloc_req_t  pending        [$];
  block_t      taken          [$];
  block_t      open_frees     [$];
  block_t      committed      [$];
  block_t      retired        [$];
  mtag_t       group_mtag     [$];
  int unsigned group_size     [$];
  logic        twice_q;
  longint      twice_word_q;
  logic        early_q;
  logic        foreign_q;
  longint      foreign_word_q;
  logic        waiting_q;
  int unsigned answer_age_q;
  int          reads_q;

  function automatic longint word_key(alloc_id_t mem, ptr_t addr);
    return (longint'(mem) << PtrWidth) + longint'(addr);
  endfunction

  function automatic alloc_id_t alloc_of(mem_id_t mem);
    return (mem == MemMember) ? alloc_id_t'(AllocMember) : alloc_id_t'(mem - 1'b1);
  endfunction

  function automatic void disown(block_t block);
    for (int unsigned w = 0; w < block.size; w++) owned.delete(block.first + w);
  endfunction

  // reads of the allocator in flight, from its own slots and from carrier slots
  function automatic int returns(mret_t [NumRet-1:0] rets);
    int count;
    count = 0;
    for (int s = 0; s < NumRet; s++) begin
      if (rets[s].valid && !rets[s].walk && (mtag_requester(
              rets[s].mtag
          ) == RequesterWidth'(ReqAlloc))) begin
        count++;
      end
    end
    return count;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned.delete();
      pending.delete();
      taken.delete();
      open_frees.delete();
      committed.delete();
      retired.delete();
      group_mtag.delete();
      group_size.delete();
      twice_q <= 1'b0;
      early_q <= 1'b0;
      foreign_q <= 1'b0;
      waiting_q <= 1'b0;
      answer_age_q <= 0;
      reads_q <= 0;
    end else begin
      twice_q   <= 1'b0;
      early_q   <= 1'b0;
      foreign_q <= 1'b0;
      if (cmd_start_i) taken.delete();
      if (alloc_valid_i && alloc_ready_o) pending.push_back(alloc_i);
      if (alloc_rsp_valid_o && pending.size() != 0) begin
        alloc_req_t request;
        block_t block;
        request = pending.pop_front();
        if (alloc_rsp_o.ok) begin
          block.first = word_key(request.mem, alloc_rsp_o.addr);
          block.size  = request.size;
          for (int unsigned w = 0; w < block.size; w++) begin
            if (owned.exists(block.first + w)) begin
              twice_q <= 1'b1;
              twice_word_q <= block.first + w;
            end
            owned[block.first+w] = 1'b1;
          end
          taken.push_back(block);
        end
      end
      if (free_valid_i && free_ready_o) begin
        block_t block;
        block.first = word_key(free_i.mem, free_i.addr);
        block.size  = free_i.size;
        open_frees.push_back(block);
      end
      if (cmd_commit_i && open_frees.size() != 0) begin
        group_mtag.push_back(commit_mtag_i);
        group_size.push_back(open_frees.size());
        foreach (open_frees[b]) committed.push_back(open_frees[b]);
        open_frees.delete();
      end
      if (cmd_abort_i) begin
        foreach (taken[b]) disown(taken[b]);
        taken.delete();
        open_frees.delete();
      end
      if (mretire_i.valid && group_mtag.size() != 0 && group_mtag[0] == mretire_i.mtag) begin
        for (int unsigned b = 0; b < group_size[0]; b++) retired.push_back(committed.pop_front());
        void'(group_mtag.pop_front());
        void'(group_size.pop_front());
      end

      // a release starts only on a free whose commit slot has retired
      if (release_start) begin
        int found[$];
        found = retired.find_first_index(block)
            with (block.first == word_key(release_block.mem, release_block.addr) &&
                  block.size == int'(release_block.size));
        if (found.size() == 0) begin
          early_q <= 1'b1;
        end else begin
          disown(retired[found[0]]);
          retired.delete(found[0]);
        end
      end

      // tag writes land only on words the allocator holds
      if (req_valid_o && req_ready_i && req_op_o.wr_en) begin
        longint word;
        word = word_key(alloc_of(req_op_o.wr_mem), req_op_o.wr_addr);
        if (owned.exists(word)) begin
          foreign_q <= 1'b1;
          foreign_word_q <= word;
        end
      end

      // cycles of its own that the allocator takes to answer, leaving out waits for the slot
      // issuer and for reads, and refills of other memories
      reads_q <= reads_q + int'(req_valid_o && req_ready_i && req_op_o.rd_en) +
                 int'(rider_take_i[0]) + int'(rider_take_i[1]) - returns(
          ret_i
      );
      if (alloc_valid_i && alloc_ready_o) begin
        waiting_q <= 1'b1;
        answer_age_q <= 0;
      end else if (alloc_rsp_valid_o) begin
        waiting_q <= 1'b0;
      end else if (waiting_q && !(req_valid_o && !req_ready_i) && reads_q == 0 &&
                   !other_refill) begin
        answer_age_q <= answer_age_q + 1;
      end
    end
  end

  owned_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !twice_q)
  else
    $error(
        "allocator handed out word %0d of memory %0d while it was owned",
        twice_word_q & ((64'd1 << PtrWidth) - 1),
        twice_word_q >> PtrWidth
    );

  release_retired_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !early_q)
  else $error("allocator released a block before the commit slot of its free retired");

  write_unowned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !foreign_q)
  else
    $error(
        "allocator wrote a tag into word %0d of memory %0d while it was owned",
        foreign_word_q & ((64'd1 << PtrWidth) - 1),
        foreign_word_q >> PtrWidth
    );

  answer_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !waiting_q || answer_age_q <= AnswerBound)
  else
    $error("allocator took %0d cycles of its own to answer, over %0d", answer_age_q, AnswerBound);

endmodule

// with +alloc_census, each refused allocation prints the free space of its memory as the
// allocator's own grants, releases and undos left it
module pnj_alloc_census
  import pnj_pkg::*;
#(
    parameter bit Reduced = 1'b0
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            alloc_valid_i,
    input logic                            alloc_ready_o,
    input alloc_req_t                      alloc_i,
    input logic                            alloc_rsp_valid_o,
    input alloc_rsp_t                      alloc_rsp_o,
    input logic                            free_valid_i,
    input logic                            free_ready_o,
    input free_req_t                       free_i,
    input logic                            cmd_commit_i,
    input logic                            cmd_abort_i,
    input logic                            privileged,
    input logic       [NumAlloc-1:0]       hold,
    input ptr_t       [NumAlloc-1:0]       bottom,
    input ptr_t       [NumAlloc-1:0]       top,
    input logic                            rel_start,
    input alloc_id_t                       rel_start_mem,
    input ptr_t                            rel_start_addr,
    input size_t                           rel_start_size,
    input logic                            relist_release_valid,
    input alloc_id_t                       relist_mem,
    input ptr_t                            relist_addr,
    input size_t                           relist_size,
    input logic       [NumAlloc-1:0][31:0] occupancy_o
);

  typedef struct {
    free_req_t free;
    bit        committed;
  } pending_free_t;

  bit            enabled;
  bit            taken           [longint];
  alloc_req_t    pending         [$];
  pending_free_t frees           [$];
  int unsigned   refusals;
  int unsigned   largest_granted [NumAlloc];
  int unsigned   granted         [NumAlloc][int unsigned];
  int unsigned   command_takes   [NumAlloc][$];
  int unsigned   command_frees   [NumAlloc][$];
  int unsigned   grew            [NumAlloc];
  int unsigned   shrank          [NumAlloc];
  int unsigned   added           [NumAlloc][int unsigned];
  int unsigned   other           [NumAlloc];

  initial enabled = $test$plusargs("alloc_census");

  function automatic longint word_key(int unsigned mem, int unsigned addr);
    return (longint'(mem) << PtrWidth) + longint'(addr);
  endfunction

  function automatic void give_back(int unsigned mem, int unsigned addr, int unsigned size);
    for (int unsigned w = 0; w < size; w++) taken.delete(word_key(mem, addr + w));
  endfunction

  function automatic string histogram(int unsigned counts[int unsigned]);
    string text = "";
    foreach (counts[length]) text = {text, $sformatf(" %0d:%0d", length, counts[length])};
    return text;
  endfunction

  function automatic void report(alloc_req_t request);
    int unsigned mem = int'(request.mem);
    int unsigned depth = alloc_depth(mem, Reduced);
    bit banked = (mem >= AllocWideBase) && (mem <= AllocResult);
    int unsigned runs[int unsigned];
    int unsigned run = 0;
    int unsigned run_start = 0;
    int unsigned run_count = 0;
    int unsigned run_words = 0;
    int unsigned largest = 0;
    int unsigned largest_even = 0;
    int unsigned singles = 0;
    int unsigned used = 0;
    int unsigned earlier = 0;
    int unsigned own = 0;

    // free runs below the multi-word bump pointer
    for (int unsigned w = 0; w <= int'(bottom[mem]); w++) begin
      if (w < int'(bottom[mem]) && !taken.exists(word_key(mem, w))) begin
        if (run == 0) run_start = w;
        run++;
      end else if (run != 0) begin
        runs[run] = runs.exists(run) ? runs[run] + 1 : 1;
        run_count++;
        run_words += run;
        if (run > largest) largest = run;
        if ((banked && run_start[0] ? run - 1 : run) > largest_even) largest_even = banked && run_start[0] ? run - 1 : run;
        run = 0;
      end
    end

    // single region and totals
    for (int unsigned w = int'(top[mem]); w < depth; w++) if (!taken.exists(word_key(mem, w))) singles++;
    for (int unsigned w = 0; w < depth; w++) if (taken.exists(word_key(mem, w))) used++;
    foreach (frees[i]) begin
      if (frees[i].free.mem == request.mem) begin
        if (frees[i].committed) earlier += frees[i].free.size;
        else own += frees[i].free.size;
      end
    end

    refusals++;
    $display("allocator refusal %0d: %0d words in memory %0d (%s, memory %s), %0d of %0d words in use (OCCUPANCY %0d)",
             refusals, request.size, mem, privileged ? "privileged" : "not privileged", hold[mem] ? "held" : "not held",
             used, depth, occupancy_o[mem]);
    $display("  bump gap %0d (bottom %0d, top %0d), %0d free single words above top, %0d free words in %0d runs below bottom",
             int'(top[mem]) - int'(bottom[mem]), bottom[mem], top[mem], singles, run_words, run_count);
    $display("  largest free run %0d words (%0d from an even start)", largest, largest_even);
    $display("  free runs below bottom by length (length:count):%s", histogram(runs));
    $display("  %0d words freed by committed commands and not yet released, %0d by this command", earlier, own);
    $display("  largest block handed out since reset %0d words; blocks handed out by size (size:count):%s",
             largest_granted[mem], histogram(granted[mem]));
    $display("  commands that used the memory: %0d grew a block by one word, %0d shrank one by one word, %0d other; blocks added alone by size (size:count):%s",
             grew[mem], shrank[mem], other[mem], histogram(added[mem]));
  endfunction

  // each committed command's use of a memory, by kind
  function automatic void classify();
    for (int unsigned m = 0; m < NumAlloc; m++) begin
      if (command_takes[m].size() == 1 && command_frees[m].size() == 1 &&
          command_takes[m][0] == command_frees[m][0] + 1)
        grew[m]++;
      else if (command_takes[m].size() == 1 && command_frees[m].size() == 1 &&
               command_takes[m][0] + 1 == command_frees[m][0])
        shrank[m]++;
      else if (command_takes[m].size() == 1 && command_frees[m].size() == 0)
        added[m][command_takes[m][0]] = added[m].exists(command_takes[m][0]) ? added[m][command_takes[m][0]] + 1 : 1;
      else if (command_takes[m].size() != 0 || command_frees[m].size() != 0) other[m]++;
      command_takes[m].delete();
      command_frees[m].delete();
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken.delete();
      pending.delete();
      frees.delete();
      for (int unsigned m = 0; m < NumAlloc; m++) begin
        largest_granted[m] = 0;
        granted[m].delete();
        command_takes[m].delete();
        command_frees[m].delete();
        grew[m] = 0;
        shrank[m] = 0;
        added[m].delete();
        other[m] = 0;
      end
    end else begin
      if (cmd_commit_i) begin
        foreach (frees[i]) frees[i].committed = 1'b1;
        classify();
      end
      if (cmd_abort_i) begin
        for (int i = frees.size() - 1; i >= 0; i--) if (!frees[i].committed) frees.delete(i);
        foreach (command_takes[m]) command_takes[m].delete();
        foreach (command_frees[m]) command_frees[m].delete();
      end

      if (alloc_valid_i && alloc_ready_o) pending.push_back(alloc_i);
      if (alloc_rsp_valid_o && pending.size() != 0) begin
        alloc_req_t request;
        request = pending.pop_front();
        if (alloc_rsp_o.ok) begin
          for (int unsigned w = 0; w < request.size; w++) taken[word_key(request.mem, alloc_rsp_o.addr + w)] = 1'b1;
          if (request.size > largest_granted[request.mem]) largest_granted[request.mem] = request.size;
          granted[request.mem][request.size] = granted[request.mem].exists(request.size) ?
              granted[request.mem][request.size] + 1 : 1;
          command_takes[request.mem].push_back(request.size);
        end else if (enabled) begin
          report(request);
        end
      end

      if (free_valid_i && free_ready_o) begin
        pending_free_t entry;
        entry.free = free_i;
        entry.committed = 1'b0;
        frees.push_back(entry);
        command_frees[free_i.mem].push_back(free_i.size);
      end
      if (rel_start) begin
        int found;
        found = -1;
        give_back(rel_start_mem, rel_start_addr, rel_start_size);
        foreach (frees[i]) begin
          if (found < 0 && frees[i].free.mem == rel_start_mem && frees[i].free.addr == rel_start_addr) found = i;
        end
        if (found >= 0) frees.delete(found);
      end
      if (relist_release_valid) give_back(relist_mem, relist_addr, relist_size);
    end
  end

endmodule

// the trie and ECMP updaters never request the shared allocator in one cycle, and each
// allocation answer goes to the updater whose request was taken
module pnj_alloc_share_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic trie_alloc_valid,
    input logic ecmp_alloc_valid,
    input logic alloc_ready,
    input logic alloc_rsp_valid,
    input logic trie_rsp_valid,
    input logic ecmp_rsp_valid
);

  logic ecmp_asked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecmp_asked_q <= 1'b0;
    end else if (alloc_ready && (trie_alloc_valid || ecmp_alloc_valid)) begin
      ecmp_asked_q <= ecmp_alloc_valid;
    end
  end

  one_requester_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(trie_alloc_valid && ecmp_alloc_valid))
  else $error("trie and ECMP updaters request the allocator in one cycle");

  answer_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_rsp_valid |-> (ecmp_asked_q ? ecmp_rsp_valid && !trie_rsp_valid
                                        : trie_rsp_valid && !ecmp_rsp_valid))
  else $error("allocation answer routed to the updater that did not ask");

endmodule

bind pnj_sched pnj_sched_checker #(
    .InputDepth(InputDepth)
) u_sched_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_accept_o(lookup_accept_o),
    .req_tag_i      (req_i.tag),
    .admit_o        (admit_o),
    .credit_i       (credit_i)
);

bind pnj_reorder pnj_reorder_checker u_reorder_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .admit_i       (admit_i),
    .entry_valid_i (entry_valid_i),
    .entry_seq_i   (entry_seq_i),
    .retire_valid_o(retire_valid_o),
    .retire_o      (retire_o)
);

bind pnj_lpm pnj_response_checker u_response_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_ready_o  (req_ready_o),
    .req_tag_i    (req_i.tag),
    .rsp_valid_o  (rsp_valid_o),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_tag_o    (rsp_o.tag),
    .maint_share_i(maint_share)
);

bind pnj_vrf_table pnj_wdata_checker u_wdata_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .push  (u_wdata_fifo.push_valid_i),
    .full  (!u_wdata_fifo.push_ready_o),
    .pop   (u_wdata_fifo.pop_ready_i),
    .empty (!u_wdata_fifo.pop_valid_o)
);

bind pnj_trie_root pnj_wdata_checker u_wdata_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .push  (u_fifo.push_valid_i),
    .full  (!u_fifo.push_ready_o),
    .pop   (u_fifo.pop_ready_i),
    .empty (!u_fifo.pop_valid_o)
);

bind pnj_stage_mem pnj_wdata_checker u_wdata_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .push  (u_fifo.push_valid_i),
    .full  (!u_fifo.push_ready_o),
    .pop   (u_fifo.pop_ready_i),
    .empty (!u_fifo.pop_valid_o)
);

bind pnj_result_stage pnj_wdata_checker u_wdata_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .push  (u_wdata_fifo.push_valid_i),
    .full  (!u_wdata_fifo.push_ready_o),
    .pop   (u_wdata_fifo.pop_ready_i),
    .empty (!u_wdata_fifo.pop_valid_o)
);

bind pnj_nexthop pnj_wdata_checker u_group_wdata_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .push  (u_group_wdata.push_valid_i),
    .full  (!u_group_wdata.push_ready_o),
    .pop   (u_group_wdata.pop_ready_i),
    .empty (!u_group_wdata.pop_valid_o)
);

bind pnj_nexthop pnj_wdata_checker u_member_wdata_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .push  (u_member_wdata.push_valid_i),
    .full  (!u_member_wdata.push_ready_o),
    .pop   (u_member_wdata.pop_ready_i),
    .empty (!u_member_wdata.pop_valid_o)
);

bind pnj_host_table pnj_wdata_checker u_way0_wdata_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .push  (gen_way[0].u_wdata_fifo.push_valid_i),
    .full  (!gen_way[0].u_wdata_fifo.push_ready_o),
    .pop   (gen_way[0].u_wdata_fifo.pop_ready_i),
    .empty (!gen_way[0].u_wdata_fifo.pop_valid_o)
);

bind pnj_host_table pnj_wdata_checker u_way1_wdata_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .push  (gen_way[1].u_wdata_fifo.push_valid_i),
    .full  (!gen_way[1].u_wdata_fifo.push_ready_o),
    .pop   (gen_way[1].u_wdata_fifo.pop_ready_i),
    .empty (!gen_way[1].u_wdata_fifo.pop_valid_o)
);

bind pnj_acl_wdata pnj_wdata_checker u_wdata_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .push  (push_i),
    .full  (count_q == CountWidth'(Depth) && !pop_i),
    .pop   (pop_i),
    .empty (!valid_o)
);

bind pnj_alloc_defer pnj_defer_checker #(
    .Depth(Depth)
) u_defer_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (push_valid_i),
    .push_ready_o (push_ready_o),
    .push_i       (push_i),
    .commit_i     (commit_i),
    .commit_mtag_i(commit_mtag_i),
    .abort_i      (abort_i),
    .retire_i     (retire_i),
    .head_valid_o (head_valid_o),
    .head_o       (head_o),
    .pop_i        (pop_i)
);

bind pnj_alloc pnj_alloc_checker u_alloc_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_valid_i    (alloc_valid_i),
    .alloc_ready_o    (alloc_ready_o),
    .alloc_i          (alloc_i),
    .alloc_rsp_valid_o(alloc_rsp_valid_o),
    .alloc_rsp_o      (alloc_rsp_o),
    .free_valid_i     (free_valid_i),
    .free_ready_o     (free_ready_o),
    .free_i           (free_i),
    .cmd_start_i      (cmd_start_i),
    .cmd_commit_i     (cmd_commit_i),
    .commit_mtag_i    (commit_mtag_i),
    .cmd_abort_i      (cmd_abort_i),
    .mretire_i        (mretire_i),
    .req_valid_o      (req_valid_o),
    .req_ready_i      (req_ready_i),
    .req_op_o         (req_op_o),
    .rider_take_i     (rider_take_i),
    .ret_i            (ret_i),
    .release_start    (rel_start),
    .release_block    ({rel_start_mem, rel_start_addr, rel_start_size}),
    .other_refill     (((refill_busy | refill_grant) & ~(NumAlloc'(1) << waiting_req.mem)) != '0)
);

bind pnj_alloc pnj_alloc_census #(
    .Reduced(Reduced)
) u_alloc_census (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .alloc_valid_i       (alloc_valid_i),
    .alloc_ready_o       (alloc_ready_o),
    .alloc_i             (alloc_i),
    .alloc_rsp_valid_o   (alloc_rsp_valid_o),
    .alloc_rsp_o         (alloc_rsp_o),
    .free_valid_i        (free_valid_i),
    .free_ready_o        (free_ready_o),
    .free_i              (free_i),
    .cmd_commit_i        (cmd_commit_i),
    .cmd_abort_i         (cmd_abort_i),
    .privileged          (privileged),
    .hold                (hold),
    .bottom              (bottom),
    .top                 (top),
    .rel_start           (rel_start),
    .rel_start_mem       (rel_start_mem),
    .rel_start_addr      (rel_start_addr),
    .rel_start_size      (rel_start_size),
    .relist_release_valid(relist_release_valid),
    .relist_mem          (relist_mem),
    .relist_addr         (u_relist.record.addr),
    .relist_size         (u_relist.record.size),
    .occupancy_o         (occupancy_o)
);

bind pnj_update pnj_alloc_share_checker u_alloc_share_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .trie_alloc_valid(u_update_trie.alloc_valid_o),
    .ecmp_alloc_valid(u_update_ecmp.alloc_valid_o),
    .alloc_ready     (u_alloc.alloc_ready_o),
    .alloc_rsp_valid (u_alloc.alloc_rsp_valid_o),
    .trie_rsp_valid  (u_update_trie.alloc_rsp_valid_i),
    .ecmp_rsp_valid  (u_update_ecmp.alloc_rsp_valid_i)
);
