package pnj_pkg;

  // request fields
  localparam int unsigned TagWidth = 16;
  localparam int unsigned VrfWidth = 12;
  localparam int unsigned AddrWidth = 128;
  localparam int unsigned ProtoWidth = 8;
  localparam int unsigned PortWidth = 16;
  localparam int unsigned DscpWidth = 6;
  localparam int unsigned NumVrf = 1 << VrfWidth;

  // results
  localparam int unsigned NextHopWidth = 14;
  localparam int unsigned GroupWidth = 10;
  localparam int unsigned ResultWidth = 1 + NextHopWidth;
  localparam int unsigned LenWidth = 8;
  localparam int unsigned AclRuleWidth = 10;
  localparam int unsigned AclActionWidth = 8;
  localparam int unsigned NumAclRules = 1 << AclRuleWidth;
  localparam int unsigned HashWidth = 16;

  // sequencing
  localparam int unsigned SeqWidth = 7;
  localparam int unsigned ReorderDepth = 1 << SeqWidth;
  localparam int unsigned MtagWidth = 11;

  // maintenance requesters of the slot issuer; a tag carries its requester in the top bits
  localparam int unsigned RequesterWidth = 3;
  localparam int unsigned ReqTrie = 0;
  localparam int unsigned ReqEcmp = 1;
  localparam int unsigned ReqAlloc = 2;
  localparam int unsigned ReqHost = 3;
  localparam int unsigned ReqAcl = 4;
  localparam int unsigned NumRequesters = 5;

  // trie geometry
  localparam int unsigned RootStride = 8;
  localparam int unsigned Stride = 6;
  localparam int unsigned NumStages = 10;
  localparam int unsigned Pass2Offset = 68;
  localparam int unsigned TailBits = 24;
  localparam int unsigned PtrWidth = 19;
  localparam int unsigned RootPtrWidth = 14;
  localparam int unsigned ResultPtrWidth = 20;
  localparam int unsigned MemberPtrWidth = 15;
  localparam int unsigned SizeWidth = 7;
  localparam int unsigned MaxBlock = 64;

  // memory word widths, free mark excluded, parity excluded
  localparam int unsigned RootWordWidth = 999;
  localparam int unsigned WideWordWidth = 251;
  localparam int unsigned CompactWordWidth = 49;
  localparam int unsigned ResultWordWidth = 2 * ResultWidth;
  localparam int unsigned MemberWordWidth = 2 * NextHopWidth;
  localparam int unsigned VrfWordWidth = 32;
  localparam int unsigned GroupWordWidth = 23;
  localparam int unsigned WdataWidth = 1024;
  localparam int unsigned RetDataWidth = 1024;

  // memory identifiers
  localparam int unsigned MemIdWidth = 7;
  typedef logic [MemIdWidth-1:0] mem_id_t;

  localparam mem_id_t MemVrf = 7'd0;
  localparam mem_id_t MemRoot = 7'd1;
  localparam mem_id_t MemWideBase = 7'd2;
  localparam mem_id_t MemCompactBase = 7'd12;
  localparam mem_id_t MemResult = 7'd22;
  localparam mem_id_t MemGroup = 7'd23;
  localparam mem_id_t MemMember = 7'd24;
  localparam mem_id_t MemHostBase = 7'd25;
  localparam mem_id_t MemAclBoundBase = 7'd32;
  localparam mem_id_t MemAclProto = 7'd68;
  localparam mem_id_t MemAclDscp = 7'd69;
  localparam mem_id_t MemAclVectorBase = 7'd70;
  localparam mem_id_t MemAclAction = 7'd76;
  localparam mem_id_t MemAclValid = 7'd77;
  localparam mem_id_t MemNone = 7'd127;
  localparam int unsigned NumMem = 78;

  // ACL write-data fifos that take a write every slot or every second slot of an updater stream
  // are deeper than the others, each by its credit loop
  localparam int unsigned AclLevels = 9;
  localparam int unsigned AclLastLevelFifoDepth = 12;
  localparam int unsigned AclNextLevelFifoDepth = 6;
  localparam int unsigned AclTableFifoDepth = 32;

  function automatic int unsigned acl_level_fifo_depth(input int unsigned level,
                                                       input int unsigned depth);
    if (level == AclLevels - 1) return AclLastLevelFifoDepth;
    if (level == AclLevels - 2) return AclNextLevelFifoDepth;
    return depth;
  endfunction

  function automatic int unsigned acl_fifo_depth(input int unsigned mem, input int unsigned depth);
    if (mem >= 32'(MemAclBoundBase) && mem < 32'(MemAclProto)) begin
      return acl_level_fifo_depth((mem - 32'(MemAclBoundBase)) % AclLevels, depth);
    end
    if (mem == 32'(MemAclProto) || mem == 32'(MemAclDscp)) return AclTableFifoDepth;
    return depth;
  endfunction

  // return register sources, in the order of the return array
  localparam int unsigned RetVrf = 0;
  localparam int unsigned RetRoot = 1;
  localparam int unsigned RetStageBase = 2;
  localparam int unsigned RetResult = 12;
  localparam int unsigned RetNexthop = 13;
  localparam int unsigned RetHost = 14;
  localparam int unsigned RetAcl = 15;
  localparam int unsigned NumRet = 16;

  // allocatable memories, in allocator order
  localparam int unsigned AllocRoot = 0;
  localparam int unsigned AllocWideBase = 1;
  localparam int unsigned AllocCompactBase = 11;
  localparam int unsigned AllocResult = 21;
  localparam int unsigned AllocMember = 22;
  localparam int unsigned NumAlloc = 23;
  localparam int unsigned AllocIdWidth = 5;
  typedef logic [AllocIdWidth-1:0] alloc_id_t;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [VrfWidth-1:0] vrf_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [MtagWidth-1:0] mtag_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [RootPtrWidth-1:0] root_ptr_t;
  typedef logic [ResultPtrWidth-1:0] rptr_t;
  typedef logic [MemberPtrWidth-1:0] member_ptr_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [HashWidth-1:0] hash_t;
  typedef logic [SizeWidth-1:0] size_t;

  typedef enum logic {
    FamIpv4 = 1'b0,
    FamIpv6 = 1'b1
  } family_e;

  // route result: ecmp flag, then next-hop index or group id
  typedef struct packed {
    logic ecmp;
    logic [NextHopWidth-1:0] value;
  } result_t;

  // ports
  typedef struct packed {
    tag_t tag;
    vrf_t vrf;
    family_e family;
    addr_t src_addr;
    addr_t dst_addr;
    logic [ProtoWidth-1:0] protocol;
    logic [PortWidth-1:0] src_port;
    logic [PortWidth-1:0] dst_port;
    logic [DscpWidth-1:0] dscp;
  } lookup_req_t;

  typedef struct packed {
    tag_t tag;
    logic route_hit;
    logic [NextHopWidth-1:0] next_hop;
    len_t match_len;
    logic acl_hit;
    logic [AclRuleWidth-1:0] acl_rule;
    logic [AclActionWidth-1:0] acl_action;
    logic parity_error;
  } lookup_rsp_t;

  // command opcodes, header beat bits 63:56
  typedef enum logic [7:0] {
    OpRouteAdd = 8'h01,
    OpRouteDelete = 8'h02,
    OpHostAdd = 8'h03,
    OpHostDelete = 8'h04,
    OpAclWrite = 8'h05,
    OpAclDelete = 8'h06,
    OpEcmpWrite = 8'h07
  } opcode_e;

  typedef enum logic [3:0] {
    StatusOk = 4'd0,
    StatusMalformed = 4'd1,
    StatusNotFound = 4'd2,
    StatusNoMemory = 4'd3,
    StatusTableFull = 4'd4,
    StatusInUse = 4'd5,
    StatusParity = 4'd6,
    StatusUnsupported = 4'd7
  } status_e;
  localparam int unsigned NumStatus = 8;

  typedef enum logic [7:0] {
    ReasonNone = 8'd0,
    ReasonOpcode = 8'd1,
    ReasonBeats = 8'd2,
    ReasonLength = 8'd3,
    ReasonHostBits = 8'd4,
    ReasonReserved = 8'd5,
    ReasonCount = 8'd6,
    ReasonPortRange = 8'd7,
    ReasonIndex = 8'd8
  } reason_e;

  // header beat of every command
  typedef struct packed {
    opcode_e opcode;
    logic [15:0] cmd_id;
    logic [39:0] body;
  } cmd_header_t;

  // header body of route and host commands
  typedef struct packed {
    family_e family;
    vrf_t vrf;
    len_t length;
    logic [3:0] reserved;
    result_t result;
  } route_body_t;

  // header body of an ACL rule write
  // acl rule write, or delete when remove is set (only rule is then meaningful)
  typedef struct packed {
    logic remove;
    logic [AclRuleWidth-1:0] rule;
    logic [AclActionWidth-1:0] action;
    family_e family;
    logic proto_any;
    logic [ProtoWidth-1:0] protocol;
    logic dscp_any;
    logic [DscpWidth-1:0] dscp;
    logic [4:0] reserved;
  } acl_body_t;

  // header body of an ECMP group write
  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic [6:0] count;
    logic [22:0] reserved;
  } ecmp_body_t;

  // completion beat
  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0] detail;
    logic [3:0] reserved_status;
    status_e status;
    logic [15:0] cmd_id;
    opcode_e opcode;
    logic [7:0] reserved_low;
  } completion_t;

  // trie nodes
  typedef enum logic [1:0] {
    FmtNone = 2'd0,
    FmtWide = 2'd1,
    FmtCompact = 2'd2
  } node_fmt_e;

  typedef struct packed {
    node_fmt_e fmt;
    ptr_t ptr;
  } node_ref_t;

  typedef struct packed {
    logic [255:0] child_map;
    logic [255:0] compact_map;
    logic [254:0] internal_map;
    ptr_t [3:0] wide_base;
    ptr_t [3:0] compact_base;
    rptr_t [3:0] result_base;
  } root_node_t;

  // with compact_form set the low bits hold a compact word and the rest are 0
  typedef struct packed {
    logic compact_form;
    logic vacant_compact;
    logic [63:0] child_map;
    logic [63:0] compact_map;
    logic [62:0] internal_map;
    ptr_t wide_base;
    ptr_t compact_base;
    rptr_t result_base;
  } wide_node_t;

  typedef enum logic [1:0] {
    CompactLeaf = 2'd0,
    CompactChain = 2'd1,
    CompactTail = 2'd2
  } compact_kind_e;

  // internal position: heap index, 1 for the node's own length, 0 for none
  typedef logic [Stride-1:0] heap_t;

  typedef struct packed {
    compact_kind_e kind;
    heap_t pos0;
    result_t result0;
    heap_t pos1;
    result_t result1;
    logic [4:0] pad;
  } compact_leaf_t;

  typedef struct packed {
    compact_kind_e kind;
    logic [Stride-1:0] child_pos;
    logic child_compact;
    ptr_t child_ptr;
    heap_t pos;
    result_t result;
  } compact_chain_t;

  typedef struct packed {
    compact_kind_e kind;
    logic [4:0] tail_len;
    logic [TailBits-1:0] tail_bits;
    result_t result;
    logic [2:0] pad;
  } compact_tail_t;

  typedef struct packed {
    logic root_valid;
    root_ptr_t root_ptr;
    logic default_valid;
    result_t default_result;
    logic pad;
  } vrf_entry_t;

  typedef struct packed {
    logic valid;
    logic [6:0] count;
    member_ptr_t base;
  } group_entry_t;

  // best match carried down the pipeline
  typedef struct packed {
    logic valid;
    len_t len;
    logic is_inline;
    rptr_t value;
  } best_t;

  // maintenance operations
  typedef enum logic [1:0] {
    WsrcFifo = 2'd0,
    WsrcCopyLast = 2'd1,
    WsrcCopyPrev = 2'd2,
    WsrcCopyBit = 2'd3
  } wsrc_e;

  typedef struct packed {
    mtag_t mtag;
    logic walk;
    logic rd_en;
    logic rd_copy;
    mem_id_t rd_mem;
    ptr_t rd_addr;
    logic wr_en;
    mem_id_t wr_mem;
    ptr_t wr_addr;
    wsrc_e wr_src;
  } maint_op_t;

  // walk and lookup key
  typedef struct packed {
    vrf_t vrf;
    family_e family;
    addr_t addr;
  } key_t;

  typedef enum logic [1:0] {
    SlotIdle = 2'd0,
    SlotLookup = 2'd1,
    SlotMaint = 2'd2
  } slot_kind_e;

  // slot as it moves from the VRF table through the result stage
  typedef struct packed {
    slot_kind_e kind;
    seq_t seq;
    logic pass2;
    key_t key;
    node_ref_t next;
    best_t best;
    logic perr;
    maint_op_t op;
  } slot_t;

  // admission side channel for host, ACL and reorder
  typedef struct packed {
    slot_kind_e kind;
    seq_t seq;
    lookup_req_t req;
    hash_t hash;
    maint_op_t op;
  } admit_t;

  // memory return register
  typedef struct packed {
    logic valid;
    mtag_t mtag;
    mem_id_t mem;
    ptr_t addr;
    logic walk;
    logic pass2;
    node_fmt_e fmt;
    logic perr;
    logic [RetDataWidth-1:0] data;
  } mret_t;

  // write-data bus from the update engine to every write-data fifo
  typedef struct packed {
    logic valid;
    mem_id_t mem;
    logic [WdataWidth-1:0] data;
  } wdata_push_t;

  // trie result into the reorder buffer
  typedef struct packed {
    logic hit;
    len_t len;
    result_t result;
    logic perr;
  } trie_result_t;

  // parity error met by a lookup, for counting and first-error capture
  typedef struct packed {
    logic valid;
    mem_id_t mem;
    ptr_t addr;
  } perr_event_t;

  // maintenance slot leaving the next-hop resolver
  typedef struct packed {
    logic valid;
    mtag_t mtag;
  } retire_t;

  // decoded command
  typedef struct packed {
    opcode_e opcode;
    logic [15:0] cmd_id;
    family_e family;
    vrf_t vrf;
    len_t length;
    result_t result;
    addr_t prefix;
  } route_cmd_t;

  // acl rule write, or delete when remove is set (only rule is then meaningful)
  typedef struct packed {
    logic remove;
    logic [AclRuleWidth-1:0] rule;
    logic [AclActionWidth-1:0] action;
    family_e family;
    logic proto_any;
    logic [ProtoWidth-1:0] protocol;
    logic dscp_any;
    logic [DscpWidth-1:0] dscp;
    logic [PortWidth-1:0] src_port_lo;
    logic [PortWidth-1:0] src_port_hi;
    logic [PortWidth-1:0] dst_port_lo;
    logic [PortWidth-1:0] dst_port_hi;
    len_t src_len;
    len_t dst_len;
    addr_t src_prefix;
    addr_t dst_prefix;
  } acl_cmd_t;

  // ecmp group write; members past count are 0
  localparam int unsigned MaxMembers = 64;
  localparam int unsigned MemberCountWidth = 7;

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic [MemberCountWidth-1:0] count;
    logic [MaxMembers-1:0][NextHopWidth-1:0] members;
  } ecmp_cmd_t;

  // the count below the requester is not looked at
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RequesterWidth-1:0] mtag_requester(input mtag_t mtag);
    return mtag[MtagWidth-1-:RequesterWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // allocator requests
  typedef struct packed {
    alloc_id_t mem;
    size_t size;
    logic route_delete;
  } alloc_req_t;

  typedef struct packed {
    logic ok;
    logic drawn;
    ptr_t addr;
  } alloc_rsp_t;

  typedef struct packed {
    alloc_id_t mem;
    ptr_t addr;
    size_t size;
  } free_req_t;

  typedef struct packed {
    logic hit;
    result_t result;
    logic perr;
  } host_result_t;

  typedef struct packed {
    logic hit;
    logic [AclRuleWidth-1:0] rule;
    logic [AclActionWidth-1:0] action;
    logic perr;
  } acl_result_t;

  // reorder buffer retirement into the next-hop resolver
  typedef struct packed {
    slot_kind_e kind;
    tag_t tag;
    family_e family;
    hash_t hash;
    trie_result_t trie;
    host_result_t host;
    acl_result_t acl;
    maint_op_t op;
  } reorder_out_t;

  // memory depths in words; reduced selects the test configuration
  localparam int unsigned VrfDepth = 2 * NumVrf;
  localparam int unsigned GroupDepth = 1 << GroupWidth;

  function automatic int unsigned alloc_depth(input int unsigned alloc, input bit reduced);
    if (alloc == AllocRoot) begin
      return reduced ? 64 : 9728;
    end else if (alloc < AllocCompactBase) begin
      if (reduced) return 512;
      case (alloc - AllocWideBase)
        0: return 29184;
        1: return 22016;
        2: return 9728;
        default: return 512;
      endcase
    end else if (alloc < AllocResult) begin
      if (reduced) return 2048;
      case (alloc - AllocCompactBase)
        0, 2: return 331776;
        1: return 110592;
        3: return 61440;
        4: return 16384;
        5, 6: return 12288;
        default: return 4096;
      endcase
    end else if (alloc == AllocResult) begin
      return reduced ? 4096 : 20480;
    end else begin
      return reduced ? 512 : 10240;
    end
  endfunction

  function automatic int unsigned host_buckets(input bit reduced);
    return reduced ? 256 : 5120;
  endfunction

  // stage offsets
  function automatic int unsigned stage_offset(input int unsigned depth);
    return (depth == 0) ? 0 : RootStride + Stride * (depth - 1);
  endfunction

  function automatic mem_id_t wide_mem(input int unsigned stage);
    return mem_id_t'(32'(MemWideBase) + stage - 1);
  endfunction

  function automatic mem_id_t compact_mem(input int unsigned stage);
    return mem_id_t'(32'(MemCompactBase) + stage - 1);
  endfunction

  // stride-6 heap index of a prefix of length len within the stride
  function automatic heap_t heap_index(input logic [2:0] len, input logic [Stride-1:0] chunk);
    return heap_t'((7'd1 << len) | (7'(chunk) >> (3'd6 - len)));
  endfunction

endpackage
