// every module of the updater takes only the names it needs
/* verilator lint_off UNUSEDPARAM */
package pnj_update_trie_pkg;

  import pnj_pkg::*;

  // depths of the trie, root included
  localparam int unsigned NumDepth = 21;
  localparam int unsigned DepthWidth = 5;
  localparam int unsigned LastDepthIpv4 = 5;
  localparam int unsigned LastDepthIpv6 = 20;
  localparam int unsigned StagesPerPass = 10;

  // a tail one level up gains a stride, so a child tail rises only while this leaves room
  localparam int unsigned RaiseLenMax = TailBits - Stride;

  // positions and entries of one 64-bit chunk
  localparam int unsigned ChunkSize = 64;
  localparam int unsigned ChunkWidth = 6;
  localparam int unsigned RankWidth = 7;
  localparam int unsigned MaxResults = 64;

  // level arrays: compact children, wide children, results
  localparam int unsigned NumArr = 3;
  localparam int unsigned ArrCompact = 0;
  localparam int unsigned ArrWide = 1;
  localparam int unsigned ArrResult = 2;

  // block entries: three arrays per depth, then the root block under the vrf entry
  localparam int unsigned NumEntry = NumDepth * NumArr + 1;
  localparam int unsigned EntryWidth = 6;
  localparam int unsigned RootEntry = NumEntry - 1;

  localparam int unsigned OutstandingWidth = 8;

  typedef logic [DepthWidth-1:0] depth_t;
  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [CompactWordWidth-1:0] compact_word_t;
  typedef logic [WideWordWidth-1:0] node_word_t;

  // A trimmed array keeps its block and base, and gives back the words past its new end. A split
  // array keeps only the word at its rank and gives back the runs below and above it.
  typedef enum logic [2:0] {
    OpNone  = 3'd0,
    OpKeep  = 3'd1,
    OpDrop  = 3'd2,
    OpCopy  = 3'd3,
    OpFresh = 3'd4,
    OpTrim  = 3'd5,
    OpSplit = 3'd6
  } op_kind_e;

  typedef enum logic [1:0] {
    EditNone   = 2'd0,
    EditInsert = 2'd1,
    EditRemove = 2'd2
  } edit_e;

  // where the data of fresh words and of an inserted word comes from
  typedef enum logic [1:0] {
    SrcChild   = 2'd0,
    SrcSibling = 2'd1,
    SrcPair    = 2'd2,
    SrcResults = 2'd3
  } src_e;

  // one array of a level: the old block, and how the new one is made
  typedef struct packed {
    op_kind_e kind;
    logic     old_real;
    ptr_t     old_base;
    rank_t    old_n;
    rank_t    new_n;
    edit_e    edit;
    rank_t    rank;
    src_e     src;
  } arr_op_t;

  typedef enum logic [2:0] {
    KindNone  = 3'd0,
    KindTail  = 3'd1,
    KindLeaf  = 3'd2,
    KindChain = 3'd3,
    KindWide  = 3'd4,
    KindRoot  = 3'd5
  } kind_e;

  typedef struct packed {
    kind_e                kind;
    logic [1:0]           chunk;
    arr_op_t [NumArr-1:0] ops;
  } level_t;

  typedef enum logic [1:0] {
    CommitLevel  = 2'd0,
    CommitVrf    = 2'd1,
    CommitResult = 2'd2
  } commit_e;

  typedef struct packed {
    commit_e                    kind;
    depth_t                     depth;
    ptr_t                       addr;
    logic [ResultWordWidth-1:0] result_word;
    vrf_entry_t                 vrf;
  } commit_t;

  // Edit that one step applies to the node at its depth. A child that keeps its slot is written
  // in place when its raised tail is not taken in.
  typedef struct packed {
    depth_t        depth;
    logic          child;
    logic [7:0]    pos;
    node_fmt_e     old_fmt;
    node_fmt_e     new_fmt;
    logic          raise;
    logic          stay;
    compact_word_t raise_word;
  } step_t;

  // One chunk of a node, with compact words seen as nodes of one or two entries. The format is
  // that of the slot, and form marks a compact word held in a wide slot.
  typedef struct packed {
    logic [ChunkSize-1:0] child;
    logic [ChunkSize-1:0] compact;
    logic [ChunkSize-1:0] internal;
    ptr_t                 cbase;
    ptr_t                 wbase;
    ptr_t                 rbase;
    node_fmt_e            fmt;
    logic                 form;
    logic [1:0]           chunk;
    logic                 others_empty;
    result_t              result0;
    result_t              result1;
  } view_t;

  // the chunk after the edit
  typedef struct packed {
    logic [ChunkSize-1:0]  child;
    logic [ChunkSize-1:0]  compact;
    logic [ChunkSize-1:0]  internal;
    rank_t                 count_c;
    rank_t                 count_w;
    rank_t                 count_r;
    rank_t                 rank_c;
    rank_t                 rank_w;
    rank_t                 rank_r;
    rank_t                 new_count_c;
    rank_t                 new_count_w;
    rank_t                 new_count_r;
    rank_t                 first_rank;
    logic [ChunkWidth-1:0] first_child;
    logic [ChunkWidth-1:0] first_bit;
    logic [ChunkWidth-1:0] second_bit;
  } counts_t;

  // the child positions cut from the end of one array of a wide node or root chunk, and the
  // words of the array that stay
  typedef struct packed {
    logic                 active;
    logic                 wide;
    rank_t                keep;
    logic [ChunkSize-1:0] cut;
  } trim_t;

  typedef enum logic [1:0] {
    PlanOk       = 2'd0,
    PlanNotFound = 2'd1
  } plan_status_e;

  typedef enum logic [4:0] {
    PlanIdle,
    PlanSetup,
    PlanClassify,
    PlanDefaultRead,
    PlanDefaultWait,
    PlanSpine,
    PlanPair,
    PlanPairTop,
    PlanLoad,
    PlanCount,
    PlanDecide,
    PlanRead,
    PlanReadWait,
    PlanTrim,
    PlanTrimWait,
    PlanEdit,
    PlanFinal,
    PlanReplace,
    PlanDone
  } plan_state_e;

  // depth as an index of the per-depth arrays; depths past the last never occur
  function automatic depth_t depth_index(input depth_t depth);
    return (32'(depth) < NumDepth) ? depth : depth_t'(NumDepth - 1);
  endfunction

  // key bits, msb-aligned, from the offset of a depth
  function automatic logic [LenWidth-1:0] depth_offset(input depth_t depth);
    return (depth == '0) ? '0 : LenWidth'(32'(RootStride) + 32'(Stride) * (32'(depth) - 1));
  endfunction

  function automatic logic [TailBits-1:0] key_tail(input addr_t key, input depth_t depth);
    logic [AddrWidth+TailBits-1:0] padded;
    padded = {key, {TailBits{1'b0}}};
    return padded[AddrWidth+TailBits-1-32'(depth_offset(depth_index(depth)))-:TailBits];
  endfunction

  function automatic logic [ChunkWidth-1:0] key_chunk(input addr_t key, input depth_t depth);
    logic [AddrWidth+TailBits-1:0] padded;
    padded = {key, {TailBits{1'b0}}};
    return padded[AddrWidth+TailBits-1-32'(depth_offset(depth_index(depth)))-:ChunkWidth];
  endfunction

  // position of the child below a depth: the root takes eight bits
  function automatic logic [7:0] key_position(input addr_t key, input depth_t depth);
    return (depth == '0) ? key[AddrWidth-1-:RootStride] : {2'b00, key_chunk(key, depth)};
  endfunction

  function automatic logic [3:0] depth_stage(input depth_t depth);
    return (32'(depth) > StagesPerPass) ? 4'(32'(depth) - StagesPerPass) : 4'(depth);
  endfunction

  // memory of an array of depth d: its entries live in the stage below
  function automatic mem_id_t arr_mem(input depth_t depth, input int unsigned arr);
    if (arr == ArrResult) return MemResult;
    if (arr == ArrCompact) return compact_mem(32'(depth_stage(depth + 1'b1)));
    return wide_mem(32'(depth_stage(depth + 1'b1)));
  endfunction

  function automatic alloc_id_t arr_alloc(input depth_t depth, input int unsigned arr);
    if (arr == ArrResult) return alloc_id_t'(AllocResult);
    if (arr == ArrCompact)
      return alloc_id_t'(32'(AllocCompactBase) + 32'(depth_stage(depth + 1'b1)) - 1);
    return alloc_id_t'(32'(AllocWideBase) + 32'(depth_stage(depth + 1'b1)) - 1);
  endfunction

  // memory words taken by an array of n entries; results sit two to a word
  function automatic rank_t arr_words(input int unsigned arr, input rank_t n);
    return (arr == ArrResult) ? rank_t'((8'(n) + 8'd1) >> 1) : n;
  endfunction

  // Order of an array copy: slot index reads the source of the new word returned, and slot
  // index + 2 writes it. Lead counts the new words ahead of the first shifted one, and a lead of
  // 3 modulo 4 runs the copy downward.
  function automatic rank_t copy_order(input rank_t index, input rank_t words, input rank_t lead);
    rank_t position;
    position = (lead[1:0] == 2'd3) ? words - 1'b1 - index : index;
    if (position >= lead) return position;
    if (!lead[0]) return {position[RankWidth-1:1], position[0] ^ (position[1] == lead[1])};
    return {position[RankWidth-1:2], position[0], position[1]};
  endfunction

  function automatic mem_id_t node_mem(input depth_t depth, input node_fmt_e fmt);
    if (depth == '0) return MemRoot;
    return (fmt == FmtWide) ? wide_mem(
        32'(depth_stage(depth))
    ) : compact_mem(
        32'(depth_stage(depth))
    );
  endfunction

  // deepest depth whose offset a prefix length reaches
  function automatic depth_t len_depth(input len_t len);
    depth_t depth;
    depth = '0;
    for (int unsigned d = 1; d < NumDepth; d++) begin
      if (len >= depth_offset(depth_t'(d))) depth = depth_t'(d);
    end
    return depth;
  endfunction

  function automatic arr_op_t fresh_op(input rank_t count, input src_e src, input rank_t rank);
    arr_op_t op;
    op = '0;
    op.kind = OpFresh;
    op.new_n = count;
    op.src = src;
    op.rank = rank;
    return op;
  endfunction

  function automatic level_t new_level(input kind_e kind, input arr_op_t compact_op);
    level_t level;
    level = '0;
    level.kind = kind;
    level.ops[ArrCompact] = compact_op;
    return level;
  endfunction

  // next step one level up, or a result edit at a depth
  function automatic step_t step_up(input addr_t key, input depth_t depth, input node_fmt_e old_fmt,
                                    input node_fmt_e new_fmt, input logic raise, input logic stay,
                                    input compact_word_t raise_word);
    step_t step;
    step.depth = depth;
    step.child = 1'b1;
    step.pos = key_position(key, depth);
    step.old_fmt = old_fmt;
    step.new_fmt = new_fmt;
    step.raise = raise;
    step.stay = stay;
    step.raise_word = raise_word;
    return step;
  endfunction

  function automatic step_t result_step(input depth_t depth);
    step_t step;
    step = '0;
    step.depth = depth;
    return step;
  endfunction

  function automatic logic [ChunkWidth:0] popcount64(input logic [ChunkSize-1:0] bits);
    logic [ChunkWidth:0] count;
    count = '0;
    for (int unsigned i = 0; i < ChunkSize; i++) begin
      count = count + (ChunkWidth + 1)'(bits[i]);
    end
    return count;
  endfunction

  // compact word held in a wide slot
  function automatic logic is_form(input node_word_t word);
    return word[WideWordWidth-1];
  endfunction

  function automatic node_word_t form_word(input compact_word_t word);
    return {1'b1, (WideWordWidth - CompactWordWidth - 1)'(0), word};
  endfunction

  // a word of a wide slot that holds nothing: a bare wide node, or the empty leaf as a form
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic wide_empty(input node_word_t word);
    wide_node_t wide;
    wide = wide_node_t'(word);
    return is_form(
        word
    ) ? (word[CompactWordWidth-1:0] == '0) : (wide.child_map == '0) && (wide.internal_map == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ChunkSize-1:0] below_mask(input logic [ChunkWidth-1:0] position);
    return (64'd1 << position) - 64'd1;
  endfunction

  // lowest set bit; the caller checks that one is set
  function automatic logic [ChunkWidth-1:0] lowest_bit(input logic [ChunkSize-1:0] bits);
    logic [ChunkWidth-1:0] index;
    index = '0;
    for (int i = ChunkSize - 1; i >= 0; i--) begin
      if (bits[i]) index = ChunkWidth'(i);
    end
    return index;
  endfunction

  function automatic logic [ChunkSize-1:0] without_lowest(input logic [ChunkSize-1:0] bits);
    return bits & (bits - 64'd1);
  endfunction

  // highest set bit; the caller checks that one is set
  function automatic logic [ChunkWidth-1:0] highest_bit(input logic [ChunkSize-1:0] bits);
    logic [ChunkWidth-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < ChunkSize; i++) begin
      if (bits[i]) index = ChunkWidth'(i);
    end
    return index;
  endfunction

  // stride-6 heap index back to its length and value
  function automatic logic [2:0] heap_len(input heap_t heap);
    logic [2:0] len;
    len = '0;
    for (int unsigned i = 1; i < Stride; i++) begin
      if (heap[i]) len = 3'(i);
    end
    return len;
  endfunction

  function automatic compact_word_t make_tail(
      input logic [4:0] len, input logic [TailBits-1:0] bits, input result_t result);
    compact_tail_t tail;
    tail = '0;
    tail.kind = CompactTail;
    tail.tail_len = len;
    tail.tail_bits = bits & ~({TailBits{1'b1}} >> len);
    tail.result = result;
    return compact_word_t'(tail);
  endfunction

  // tail of a prefix inside the node's own stride
  function automatic compact_word_t make_inner_tail(input heap_t heap, input result_t result);
    logic [2:0] len;
    heap_t value;
    logic [TailBits-1:0] bits;
    len   = heap_len(heap);
    value = heap & ~(heap_t'(1) << len);
    bits  = TailBits'(value) << (TailBits - 32'(len));
    return make_tail(5'(len), bits, result);
  endfunction

  function automatic compact_word_t make_chain(input logic [ChunkWidth-1:0] child_pos,
                                               input logic child_compact, input ptr_t child_ptr,
                                               input heap_t pos, input result_t result);
    compact_chain_t chain;
    chain.kind = CompactChain;
    chain.child_pos = child_pos;
    chain.child_compact = child_compact;
    chain.child_ptr = child_ptr;
    chain.pos = pos;
    chain.result = (pos == '0) ? '0 : result;
    return compact_word_t'(chain);
  endfunction

  function automatic compact_word_t make_leaf(input heap_t pos0, input result_t result0,
                                              input heap_t pos1, input result_t result1);
    compact_leaf_t leaf;
    leaf = '0;
    leaf.kind = CompactLeaf;
    leaf.pos0 = pos0;
    leaf.result0 = result0;
    leaf.pos1 = pos1;
    leaf.result1 = result1;
    return compact_word_t'(leaf);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
