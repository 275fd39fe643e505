package pnj_update_acl_pkg;
  import pnj_pkg::*;
  import pnj_acl_pkg::*;

  localparam int unsigned MaxBounds = ClassDepth - 1;
  localparam int unsigned RankWidth = ClassWidth + 1;
  // a read holds its place for 28 cycles, from the slot register to the pop of its return
  localparam int unsigned MaxInflight = 32;
  localparam int unsigned InflightWidth = $clog2(MaxInflight + 1);
  localparam int unsigned NumEdges = 2 * NumRangeFields;
  localparam int unsigned StackWidth = $clog2(NumEdges + 1);
  localparam int unsigned Ipv4Width = 32;
  localparam int unsigned MappedBits = AddrWidth - Ipv4Width;
  localparam int unsigned TableItems = ProtoDepth + DscpDepth;
  localparam int unsigned PortBoundWidth = PortWidth + BoundExtraWidth;

  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [1:0] field_t;
  typedef logic [InflightWidth-1:0] inflight_t;
  typedef logic [StackWidth-1:0] stack_ptr_t;
  typedef logic [$clog2(NumEdges)-1:0] stack_index_t;

  typedef enum logic [3:0] {
    StIdle    = 4'd0,
    StSetup   = 4'd1,
    StValid   = 4'd2,
    StScan    = 4'd3,
    StTables  = 4'd4,
    StDecide  = 4'd5,
    StMap     = 4'd6,
    StEdge    = 4'd7,
    StColumn  = 4'd8,
    StAction  = 4'd9,
    StCommit  = 4'd10,
    StRelease = 4'd11,
    StFinish  = 4'd12
  } state_e;

  // steps of one boundary edge: acquire for a write, release for a delete or a rollback
  typedef enum logic [3:0] {
    EdBegin   = 4'd0,
    EdAlloc   = 4'd1,
    EdCopy    = 4'd2,
    EdMove    = 4'd3,
    EdPlace   = 4'd4,
    EdRefRead = 4'd5,
    EdDrop    = 4'd6,
    EdUndo    = 4'd7,
    EdUndoEnd = 4'd8,
    EdNext    = 4'd9
  } edge_e;

  typedef struct packed {
    logic                     unused;
    logic [RefcountWidth-1:0] refcount;
    class_t                   class_id;
    addr_t                    value;
  } bound_t;

  typedef struct packed {
    logic                      perr;
    mem_id_t                   mem;
    ptr_t                      addr;
    logic                      rule_bit;
    logic [AddrBoundWidth-1:0] word;
  } ret_entry_t;

  typedef struct packed {
    field_t field;
    rank_t  rank;
  } edge_ref_t;

  // a class of the column stream whose copy read has been issued and whose bit write has not
  typedef struct packed {
    logic [2:0] column;
    class_t     class_id;
    logic       value;
  } column_write_t;

  localparam bound_t UnusedBound = '{unused: 1'b1, class_id: BaseClass, default: '0};

  function automatic logic is_address(input field_t field);
    return (field == field_t'(FieldSrcAddr)) || (field == field_t'(FieldDstAddr));
  endfunction

  function automatic level_t rank_level(input rank_t rank);
    level_t level = '0;
    for (int bit_index = IndexWidth - 1; bit_index >= 0; bit_index--) begin
      if (rank[bit_index]) begin
        level = level_t'(IndexWidth - bit_index);
      end
    end
    return level;
  endfunction

  function automatic mem_id_t rank_mem(input field_t field, input rank_t rank);
    return bound_mem(32'(field), 0) + mem_id_t'(rank_level(rank));
  endfunction

  function automatic ptr_t rank_addr(input rank_t rank);
    return ptr_t'(32'(rank) >> (int'(IndexWidth) - int'(rank_level(rank)) + 1));
  endfunction

  function automatic rank_t addr_rank(input mem_id_t mem, input ptr_t addr);
    level_t level = level_t'(32'(mem - MemAclBoundBase) % NumLevels);
    return rank_t'({addr, 1'b1} << (IndexWidth - 32'(level)));
  endfunction

  // a port boundary takes the low bits of a return
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bound_t unpack_bound(input field_t field,
                                          input logic [AddrBoundWidth-1:0] word);
    bound_t bound;
    if (is_address(field)) begin
      bound = bound_t'(word[AddrBoundWidth-1:0]);
    end else begin
      bound = '0;
      {bound.unused, bound.refcount, bound.class_id} = word[PortBoundWidth-1:PortWidth];
      bound.value = addr_t'(word[PortWidth-1:0]);
    end
    return bound;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [WdataWidth-1:0] pack_bound(input field_t field, input bound_t bound);
    if (is_address(field)) begin
      return WdataWidth'(bound);
    end
    return WdataWidth'({bound.unused, bound.refcount, bound.class_id, bound.value[PortWidth-1:0]});
  endfunction

  function automatic maint_op_t read_op(input mem_id_t mem, input ptr_t addr);
    maint_op_t op = '0;
    op.rd_en   = 1'b1;
    op.rd_mem  = mem;
    op.rd_addr = addr;
    return op;
  endfunction

  function automatic maint_op_t write_op(input mem_id_t mem, input ptr_t addr);
    maint_op_t op = '0;
    op.wr_en   = 1'b1;
    op.wr_mem  = mem;
    op.wr_addr = addr;
    op.wr_src  = WsrcFifo;
    return op;
  endfunction

  function automatic maint_op_t copy_read_op(input mem_id_t mem, input ptr_t addr);
    maint_op_t op = read_op(mem, addr);
    op.rd_copy = 1'b1;
    return op;
  endfunction

  function automatic maint_op_t copy_write_op(input mem_id_t mem, input ptr_t addr);
    maint_op_t op = write_op(mem, addr);
    op.wr_src = WsrcCopyLast;
    return op;
  endfunction

  function automatic maint_op_t bit_write_op(input mem_id_t mem, input ptr_t addr,
                                             input rule_t rule, input logic value);
    maint_op_t op = write_op(mem, addr);
    op.wr_src  = WsrcCopyBit;
    op.rd_addr = bit_write_field(rule, value);
    return op;
  endfunction

endpackage
