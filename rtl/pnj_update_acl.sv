`include "pnj_assert.svh"

module pnj_update_acl
  import pnj_pkg::*;
  import pnj_acl_pkg::*;
#(
    parameter int unsigned Requester = ReqAcl
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       acl_valid_i,
    output logic                       acl_ready_o,
    input  acl_cmd_t                   acl_i,
    output logic                       acl_done_o,
    output status_e                    acl_status_o,
    output logic      [           7:0] acl_detail_o,
    output logic                       update_parity_o,
    output logic                       req_valid_o,
    input  logic                       req_ready_i,
    output maint_op_t                  req_op_o,
    output key_t                       req_key_o,
    output logic      [WdataWidth-1:0] req_wdata_o,
    input  mtag_t                      issued_mtag_i,
    input  mret_t     [    NumRet-1:0] ret_i
);

  localparam int unsigned MaxBounds = ClassDepth - 1;
  localparam int unsigned RankWidth = ClassWidth + 1;
  localparam int unsigned MaxInflight = 8;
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
    logic                  perr;
    mem_id_t               mem;
    ptr_t                  addr;
    logic [WdataWidth-1:0] data;
  } ret_entry_t;

  typedef struct packed {
    field_t field;
    rank_t  rank;
  } edge_ref_t;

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

  // a boundary word takes the low bits of a return
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bound_t unpack_bound(input field_t field, input logic [WdataWidth-1:0] word);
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

  // command
  state_e                            state_q;
  acl_cmd_t                          cmd_q;
  logic                              done_q;
  status_e                           status_q;
  logic       [                 7:0] detail_q;
  logic                              update_parity_q;
  logic                              mapped_q;
  logic                              checked_q;
  logic                              rollback_q;
  logic                              late_perr_q;
  logic                              setup_q;

  // rule ranges per field
  addr_t      [  NumRangeFields-1:0] lo_q;
  addr_t      [  NumRangeFields-1:0] hi_q;
  addr_t      [  NumRangeFields-1:0] next_q;
  logic       [  NumRangeFields-1:0] has_lo_q;
  logic       [  NumRangeFields-1:0] has_next_q;

  // boundaries per field and what the scan found
  rank_t      [  NumRangeFields-1:0] count_q;
  rank_t      [  NumRangeFields-1:0] pos_lo_q;
  rank_t      [  NumRangeFields-1:0] pos_next_q;
  logic       [  NumRangeFields-1:0] eq_lo_q;
  logic       [  NumRangeFields-1:0] eq_next_q;
  class_t     [  NumRangeFields-1:0] split_lo_q;
  class_t     [  NumRangeFields-1:0] split_next_q;
  logic       [  NumRangeFields-1:0] new_lo;
  logic       [  NumRangeFields-1:0] new_next;
  logic       [  NumRangeFields-1:0] too_many;

  // stream counters
  field_t                            field_q;
  logic       [                 2:0] column_q;
  rank_t                             item_q;
  rank_t                             item_last_q;
  logic                              items_left_q;
  inflight_t                         inflight_q;
  logic                              stream_fail_q;
  logic                              perr_q;
  mem_id_t                           perr_mem_q;

  // delete scan: the rule's bit in each class, base class first
  logic                              prev_bit_q;
  rank_t                             vector_pop_q;

  // scan compare, one cycle behind the pop
  logic                              cmp_valid_q;
  rank_t                             cmp_rank_q;
  class_t                            cmp_class_q;
  logic                              cmp_below_lo_q;
  logic                              cmp_eq_lo_q;
  logic                              cmp_below_next_q;
  logic                              cmp_eq_next_q;
  logic                              bit_valid_q;
  logic                              bit_q;
  rank_t                             bit_rank_q;

  // edges done, for the delete's releases and a write's rollback
  edge_ref_t  [        NumEdges-1:0] stack_q;
  stack_ptr_t                        stack_ptr_q;

  // current edge
  edge_e                             edge_q;
  logic       [$clog2(NumEdges)-1:0] edge_index_q;
  field_t                            edge_field;
  logic                              edge_is_lo;
  logic                              edge_present;
  rank_t                             edge_rank_q;
  bound_t                            edge_word_q;
  class_t                            edge_class_q;
  logic                              edge_alloc_q;

  // boundary move: reads run from first to last, each word is written one rank away
  logic                              move_up_q;
  logic                              move_fail_q;
  rank_t                             move_fail_rank_q;

  // returns
  mret_t                             ret;
  logic                              ret_mine;
  ret_entry_t                        ret_entry;
  logic                              head_valid;
  ret_entry_t                        head;
  logic                              pop;
  logic                              head_bound;
  bound_t                            head_word;
  rank_t                             head_rank;

  // slot output register
  logic                              out_valid_q;
  maint_op_t                         out_op_q;
  logic       [      WdataWidth-1:0] out_wdata_q;
  logic                              out_free;
  logic                              load;
  logic                              load_read;
  maint_op_t                         load_op;
  logic       [      WdataWidth-1:0] load_wdata;
  logic                              issue;
  logic                              pop_load;
  logic                              skip;
  rank_t                             move_target;
  logic                              idle;
  logic                              columns_done_q;
  logic                              stack_push;
  edge_ref_t                         stack_entry;

  // classes
  logic                              alloc;
  logic                              alloc_valid;
  class_t                            alloc_class;
  logic                              free_class;
  field_t                            free_field;
  class_t                            free_class_id;
  logic                              inside_write;
  field_t                            inside_field;
  class_t                            inside_class;
  logic                              inside_bit;
  logic                              used;
  logic                              query_inside;
  class_t                            column_class;
  logic                              column_bit;
  logic                              unused_ret;

  assign acl_ready_o = (state_q == StIdle) && !done_q;

  // returns are kept in order; reads are issued only while their return has room
  assign ret = ret_i[RetAcl];
  assign ret_mine = ret.valid && (mtag_requester(ret.mtag) == RequesterWidth'(Requester));
  assign ret_entry = '{perr: ret.perr, mem: ret.mem, addr: ret.addr, data: ret.data};
  assign unused_ret = ^{ret.walk, ret.pass2, ret.fmt, ret.mtag, issued_mtag_i, ret_i};

  /* verilator lint_off PINCONNECTEMPTY */
  pnj_fifo #(
      .Depth        (MaxInflight),
      .T            (ret_entry_t),
      .CreditChecked(1'b1)
  ) u_returns (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ret_mine),
      .push_ready_o(),
      .push_data_i (ret_entry),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_bound  = (head.mem >= MemAclBoundBase) && (head.mem < MemAclProto);
  assign head_word   = unpack_bound(field_q, head.data);
  assign head_rank   = addr_rank(head.mem, head.addr);
  assign move_target = move_up_q ? head_rank + 1'b1 : head_rank - 1'b1;

  pnj_update_acl_classes u_classes (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc),
      .alloc_field_i (field_q),
      .alloc_valid_o (alloc_valid),
      .alloc_class_o (alloc_class),
      .free_i        (free_class),
      .free_field_i  (free_field),
      .free_class_i  (free_class_id),
      .inside_write_i(inside_write),
      .inside_field_i(inside_field),
      .inside_class_i(inside_class),
      .inside_i      (inside_bit),
      .used_field_i  (field_q),
      .used_class_i  (class_t'(item_q)),
      .used_o        (used),
      .query_field_i (field_q),
      .query_class_i (column_class),
      .query_inside_o(query_inside)
  );

  // table full: a new boundary is an edge with no equal boundary
  always_comb begin
    for (int unsigned field = 0; field < NumRangeFields; field++) begin
      new_lo[field] = has_lo_q[field] && !eq_lo_q[field];
      new_next[field] = has_next_q[field] && !eq_next_q[field];
      too_many[field] = (count_q[field] + rank_t'(new_lo[field]) + rank_t'(new_next[field]))
          > rank_t'(MaxBounds);
    end
  end

  // edge list: per field the edge past the range, then its low end
  assign edge_field   = field_t'(edge_index_q >> 1);
  assign edge_is_lo   = edge_index_q[0];
  assign edge_present = edge_is_lo ? has_lo_q[edge_field] : has_next_q[edge_field];

  // column bit of the class just returned
  assign column_class = class_t'(head.addr);

  always_comb begin
    case (column_q)
      3'(FieldProto): column_bit = cmd_q.proto_any || (column_class == class_t'(cmd_q.protocol));
      3'(FieldDscp): column_bit = cmd_q.dscp_any || (column_class == class_t'(cmd_q.dscp));
      default: column_bit = query_inside;
    endcase
  end

  // slot generation: a pop that produces a slot comes first, then the next read of the stream
  assign out_free = !out_valid_q || req_ready_i;
  assign idle = !out_valid_q && (inflight_q == '0) && (!items_left_q || stream_fail_q)
      && !cmp_valid_q && !bit_valid_q;

  always_comb begin
    pop = 1'b0;
    pop_load = 1'b0;
    load_read = 1'b0;
    load_op = '0;
    load_wdata = '0;
    issue = 1'b0;

    // returns
    if (head_valid) begin
      if (stream_fail_q || head.perr) begin
        pop = 1'b1;
      end else begin
        case (state_q)
          StValid, StTables: pop = 1'b1;
          StScan: begin
            if (head_bound) begin
              pop = out_free;
              pop_load = out_free;
              load_read = 1'b1;
              load_op = read_op(vector_mem(32'(field_q)), ptr_t'(head_word.class_id));
            end else begin
              pop = 1'b1;
            end
          end
          StEdge, StRelease: begin
            case (edge_q)
              EdCopy: begin
                pop = out_free;
                pop_load = out_free;
                load_op = write_op(vector_mem(32'(field_q)), ptr_t'(edge_class_q));
                load_wdata = head.data;
              end
              EdMove, EdUndo: begin
                pop = out_free;
                pop_load = out_free;
                load_op = write_op(rank_mem(field_q, move_target), rank_addr(move_target));
                load_wdata = head.data;
              end
              default: pop = 1'b1;
            endcase
          end
          StColumn: begin
            pop = out_free;
            pop_load = out_free;
            load_op = write_op(head.mem, head.addr);
            load_wdata = head.data;
            load_wdata[cmd_q.rule] = column_bit;
          end
          default: pop = 1'b1;
        endcase
      end
    end

    // next read or write of the stream
    if (!pop_load && out_free && items_left_q && !stream_fail_q) begin
      case (state_q)
        StValid: begin
          issue = (inflight_q < inflight_t'(MaxInflight));
          load_read = 1'b1;
          load_op = read_op(MemAclValid, ptr_t'(cmd_q.rule));
        end
        StScan: begin
          // base class vector, then the ranks in order
          issue = (inflight_q < inflight_t'(MaxInflight - 1));
          load_read = 1'b1;
          if (item_q == '0) begin
            load_op = read_op(vector_mem(32'(field_q)), ptr_t'(BaseClass));
          end else begin
            load_op = read_op(rank_mem(field_q, item_q), rank_addr(item_q));
          end
        end
        StTables: begin
          issue = (inflight_q < inflight_t'(MaxInflight));
          load_read = 1'b1;
          if (item_q < rank_t'(ProtoDepth)) begin
            load_op = read_op(vector_mem(FieldProto), ptr_t'(item_q));
          end else begin
            load_op = read_op(vector_mem(FieldDscp), ptr_t'(rank_t'(item_q - rank_t'(ProtoDepth))));
          end
        end
        StMap: begin
          issue = 1'b1;
          if (item_q < rank_t'(ProtoDepth)) begin
            load_op = write_op(MemAclProto, ptr_t'(item_q));
            load_wdata = WdataWidth'(item_q);
          end else begin
            load_op = write_op(MemAclDscp, ptr_t'(rank_t'(item_q - rank_t'(ProtoDepth))));
            load_wdata = WdataWidth'(item_q - rank_t'(ProtoDepth));
          end
        end
        StEdge, StRelease: begin
          issue = (inflight_q < inflight_t'(MaxInflight));
          load_read = 1'b1;
          if (edge_q == EdCopy) begin
            load_op = read_op(vector_mem(32'(field_q)), ptr_t'(edge_word_q.class_id));
          end else begin
            load_op = read_op(rank_mem(field_q, item_q), rank_addr(item_q));
          end
        end
        StColumn: begin
          // range fields skip the classes not in use
          issue = (inflight_q < inflight_t'(MaxInflight))
              && (column_q >= 3'(NumRangeFields) || used);
          load_read = 1'b1;
          load_op = read_op(vector_mem(32'(column_q)), ptr_t'(item_q));
        end
        default: ;
      endcase
    end
    load = pop_load || issue;
  end

  assign skip = (state_q == StColumn) && items_left_q && !stream_fail_q
      && (column_q < 3'(NumRangeFields)) && !used;

  // one edge word written outside the streams: the placed boundary, a count change or the clear
  // at the top after a release
  logic                       edge_write;
  maint_op_t                  edge_write_op;
  logic      [WdataWidth-1:0] edge_write_data;
  logic                       step_write;

  always_comb begin
    edge_write = 1'b0;
    edge_write_op = '0;
    edge_write_data = '0;
    step_write = 1'b0;
    case (state_q)
      StAction: begin
        step_write = 1'b1;
        edge_write_op = write_op(MemAclAction, ptr_t'(cmd_q.rule));
        edge_write_data = WdataWidth'(cmd_q.action);
      end
      StCommit: begin
        step_write = 1'b1;
        edge_write_op = write_op(MemAclValid, ptr_t'(cmd_q.rule));
        edge_write_data = WdataWidth'(!cmd_q.remove);
      end
      StEdge, StRelease: begin
        edge_write = (edge_q == EdPlace) || (edge_q == EdUndoEnd);
        edge_write_op = write_op(rank_mem(field_q, edge_rank_q), rank_addr(edge_rank_q));
        edge_write_data = pack_bound(field_q, edge_word_q);
      end
      default: ;
    endcase
  end

  logic final_load;

  assign final_load = out_free && !load && idle && (edge_write || step_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= load || final_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_op_q <= load_op;
      out_wdata_q <= load_wdata;
    end else if (final_load) begin
      out_op_q <= edge_write_op;
      out_wdata_q <= edge_write_data;
    end
  end

  assign req_valid_o = out_valid_q;
  assign req_op_o = out_op_q;
  assign req_key_o = '0;
  assign req_wdata_o = out_wdata_q;

  // class updates
  always_comb begin
    alloc = (state_q == StEdge) && (edge_q == EdAlloc);
    free_class = 1'b0;
    free_field = field_q;
    free_class_id = edge_word_q.class_id;
    inside_write = 1'b0;
    inside_field = field_q;
    inside_class = cmp_class_q;
    inside_bit = !cmp_below_lo_q && (cmp_below_next_q || !has_next_q[field_q]);
    if (state_q == StScan && cmp_valid_q && !cmd_q.remove) begin
      inside_write = 1'b1;
    end else if (state_q == StScan && !cmd_q.remove) begin
      inside_write = (item_q == '0) && items_left_q;
      inside_class = BaseClass;
      inside_bit   = !has_lo_q[field_q];
    end else if (alloc_valid) begin
      inside_write = 1'b1;
      inside_class = alloc_class;
      inside_bit   = edge_is_lo;
    end
    if (state_q == StEdge && edge_q == EdDrop && edge_alloc_q && idle) begin
      free_class = 1'b1;
      free_class_id = edge_class_q;
    end else if (state_q == StRelease && edge_q == EdUndoEnd && !move_fail_q && final_load
                 && edge_word_q.unused) begin
      free_class = 1'b1;
      free_class_id = edge_class_q;
    end
  end

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      done_q <= 1'b0;
      status_q <= StatusOk;
      detail_q <= '0;
      update_parity_q <= 1'b0;
      mapped_q <= 1'b0;
      checked_q <= 1'b0;
      columns_done_q <= 1'b0;
      rollback_q <= 1'b0;
      late_perr_q <= 1'b0;
      setup_q <= 1'b0;
      count_q <= '0;
      field_q <= '0;
      column_q <= '0;
      item_q <= '0;
      item_last_q <= '0;
      items_left_q <= 1'b0;
      inflight_q <= '0;
      stream_fail_q <= 1'b0;
      perr_q <= 1'b0;
      perr_mem_q <= '0;
      cmp_valid_q <= 1'b0;
      bit_valid_q <= 1'b0;
      stack_ptr_q <= '0;
      edge_q <= EdBegin;
      edge_index_q <= '0;
      edge_alloc_q <= 1'b0;
      move_up_q <= 1'b0;
      move_fail_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      update_parity_q <= 1'b0;
      inflight_q <= inflight_q + inflight_t'(load && load_read) - inflight_t'(pop);

      // stream issue
      if (issue || skip) begin
        if (item_q == item_last_q) begin
          items_left_q <= 1'b0;
        end
        item_q <= move_up_q ? item_q - 1'b1 : item_q + 1'b1;
      end

      // a bad return ends the stream; later returns of it are dropped
      if (pop && head.perr && !stream_fail_q) begin
        stream_fail_q <= 1'b1;
        move_fail_rank_q <= head_rank;
        if (!perr_q) begin
          perr_q <= 1'b1;
          perr_mem_q <= head.mem;
        end
      end

      cmp_valid_q <= (state_q == StScan) && pop && head_bound && !head.perr && !stream_fail_q;
      bit_valid_q <= (state_q == StScan) && pop && !head_bound && !head.perr && !stream_fail_q
          && cmd_q.remove;
      if (state_q == StScan && pop && !head_bound) begin
        vector_pop_q <= vector_pop_q + 1'b1;
      end

      // delete: the rule's edges are where its bit turns on and off along the ranks
      if (bit_valid_q) begin
        prev_bit_q <= bit_q;
      end
      if (stack_push) begin
        stack_ptr_q <= stack_ptr_q + 1'b1;
      end

      case (state_q)
        StIdle: begin
          if (acl_valid_i && acl_ready_o) begin
            state_q <= acl_i.remove ? StValid : StSetup;
            setup_q <= 1'b0;
            items_left_q <= 1'b1;
            item_q <= '0;
            item_last_q <= '0;
            move_up_q <= 1'b0;
            stream_fail_q <= 1'b0;
            perr_q <= 1'b0;
            checked_q <= 1'b0;
            columns_done_q <= 1'b0;
            rollback_q <= 1'b0;
            late_perr_q <= 1'b0;
            stack_ptr_q <= '0;
          end
        end

        StSetup: begin
          setup_q <= 1'b1;
          if (setup_q) begin
            state_q <= StValid;
          end
        end

        StValid: begin
          if (pop) begin
            if (cmd_q.remove != head.data[0]) begin
              status_q <= cmd_q.remove ? StatusNotFound : StatusInUse;
              detail_q <= '0;
              state_q  <= StFinish;
            end else begin
              state_q <= StScan;
              field_q <= '0;
              item_q <= '0;
              item_last_q <= count_q[0];
              items_left_q <= 1'b1;
              prev_bit_q <= 1'b0;
              vector_pop_q <= '0;
            end
          end
        end

        StScan: begin
          if (idle) begin
            if (stream_fail_q || field_q == field_t'(NumRangeFields - 1)) begin
              state_q <= cmd_q.remove || stream_fail_q ? StDecide : StTables;
              item_q <= '0;
              item_last_q <= rank_t'(TableItems - 1);
              items_left_q <= !stream_fail_q && !cmd_q.remove;
            end else begin
              field_q <= field_q + 1'b1;
              item_q <= '0;
              item_last_q <= count_q[field_q+1'b1];
              items_left_q <= 1'b1;
              prev_bit_q <= 1'b0;
              vector_pop_q <= '0;
            end
          end
        end

        StTables: begin
          if (idle) begin
            state_q <= StDecide;
          end
        end

        StDecide: begin
          state_q  <= StFinish;
          detail_q <= '0;
          if (perr_q) begin
            status_q <= StatusParity;
            detail_q <= 8'(perr_mem_q);
          end else if (cmd_q.remove) begin
            checked_q <= 1'b1;
            status_q  <= StatusOk;
            state_q   <= StCommit;
          end else if (too_many != '0) begin
            status_q <= StatusTableFull;
          end else begin
            checked_q <= 1'b1;
            status_q <= StatusOk;
            state_q <= mapped_q ? StEdge : StMap;
            item_q <= '0;
            item_last_q <= rank_t'(TableItems - 1);
            items_left_q <= !mapped_q;
            edge_q <= EdBegin;
            edge_index_q <= '0;
          end
        end

        StMap: begin
          if (idle) begin
            mapped_q <= 1'b1;
            state_q  <= StEdge;
          end
        end

        StEdge: begin
          field_q <= edge_field;
          case (edge_q)
            EdBegin: begin
              edge_alloc_q <= 1'b0;
              move_up_q <= 1'b0;
              move_fail_q <= 1'b0;
              stream_fail_q <= 1'b0;
              if (!edge_present) begin
                edge_q <= EdNext;
              end else if (edge_is_lo ? eq_lo_q[edge_field] : eq_next_q[edge_field]) begin
                edge_rank_q <= (edge_is_lo ? pos_lo_q[edge_field] : pos_next_q[edge_field]) + 1'b1;
                item_q <= (edge_is_lo ? pos_lo_q[edge_field] : pos_next_q[edge_field]) + 1'b1;
                item_last_q <= (edge_is_lo ? pos_lo_q[edge_field] : pos_next_q[edge_field]) + 1'b1;
                items_left_q <= 1'b1;
                edge_q <= EdRefRead;
              end else begin
                edge_rank_q <= (edge_is_lo ? pos_lo_q[edge_field] : pos_next_q[edge_field]) + 1'b1;
                edge_word_q <= '{
                    unused: 1'b0,
                    refcount: RefcountWidth'(1),
                    class_id: edge_is_lo ? split_lo_q[edge_field] : split_next_q[edge_field],
                    value: edge_is_lo ? lo_q[edge_field] : next_q[edge_field]
                };
                edge_q <= EdAlloc;
              end
            end

            EdAlloc: begin
              if (alloc_valid) begin
                edge_alloc_q <= 1'b1;
                edge_class_q <= alloc_class;
                item_q <= '0;
                item_last_q <= '0;
                items_left_q <= 1'b1;
                edge_q <= EdCopy;
              end
            end

            EdCopy: begin
              if (idle) begin
                if (stream_fail_q) begin
                  edge_q <= EdDrop;
                end else begin
                  edge_word_q.class_id <= edge_class_q;
                  move_up_q <= 1'b1;
                  item_q <= count_q[edge_field];
                  item_last_q <= edge_rank_q;
                  items_left_q <= count_q[edge_field] >= edge_rank_q;
                  edge_q <= EdMove;
                end
              end
            end

            EdMove: begin
              if (idle) begin
                if (stream_fail_q) begin
                  // move back down what was moved up, then clear the rank above the old top
                  move_up_q <= 1'b0;
                  move_fail_q <= 1'b1;
                  stream_fail_q <= 1'b0;
                  item_q <= move_fail_rank_q + rank_t'(2);
                  item_last_q <= count_q[edge_field] + 1'b1;
                  items_left_q <= (move_fail_rank_q + rank_t'(2)) <= (count_q[edge_field] + 1'b1);
                  edge_rank_q <= count_q[edge_field] + 1'b1;
                  edge_word_q <= UnusedBound;
                  edge_q <= EdUndo;
                end else begin
                  edge_q <= EdPlace;
                end
              end
            end

            EdPlace: begin
              if (final_load) begin
                count_q[edge_field] <= count_q[edge_field] + rank_t'(edge_alloc_q);
                edge_q <= EdNext;
              end
            end

            EdRefRead: begin
              if (head_valid && pop) begin
                edge_word_q <= head_word;
                edge_word_q.refcount <= head_word.refcount + 1'b1;
                edge_q <= head.perr ? EdDrop : EdPlace;
              end
            end

            EdDrop: begin
              // the failed edge's class goes back before the edges done so far are undone
              if (idle) begin
                rollback_q <= 1'b1;
                state_q <= StRelease;
                edge_q <= EdBegin;
              end
            end

            EdUndo: begin
              if (idle) begin
                edge_q <= EdUndoEnd;
              end
            end

            EdUndoEnd: begin
              if (final_load) begin
                edge_q <= EdDrop;
              end
            end

            default: begin
              if (32'(edge_index_q) == NumEdges - 1) begin
                state_q <= StColumn;
                column_q <= '0;
                field_q <= '0;
                item_q <= '0;
                item_last_q <= rank_t'(ClassDepth - 1);
                items_left_q <= 1'b1;
                move_up_q <= 1'b0;
                stream_fail_q <= 1'b0;
              end else begin
                edge_index_q <= edge_index_q + 1'b1;
                edge_q <= EdBegin;
              end
            end
          endcase
        end

        StColumn: begin
          if (idle) begin
            if (stream_fail_q) begin
              rollback_q <= 1'b1;
              state_q <= StRelease;
              edge_q <= EdBegin;
            end else if (column_q == 3'(NumFields - 1)) begin
              columns_done_q <= 1'b1;
              state_q <= StAction;
            end else begin
              column_q <= column_q + 1'b1;
              field_q <= field_t'(column_q + 1'b1);
              item_q <= '0;
              item_last_q <= rank_t'(vector_depth(32'(column_q) + 1) - 1);
              items_left_q <= 1'b1;
            end
          end
        end

        StAction: begin
          if (final_load) begin
            state_q <= StCommit;
          end
        end

        StCommit: begin
          if (final_load) begin
            state_q <= cmd_q.remove ? StRelease : StFinish;
            edge_q  <= EdBegin;
          end
        end

        StRelease: begin
          case (edge_q)
            EdBegin: begin
              move_up_q <= 1'b0;
              move_fail_q <= 1'b0;
              stream_fail_q <= 1'b0;
              if (stack_ptr_q == '0 || late_perr_q) begin
                state_q <= StFinish;
                if (rollback_q) begin
                  status_q <= StatusParity;
                  detail_q <= 8'(perr_mem_q);
                end else begin
                  update_parity_q <= late_perr_q;
                end
              end else begin
                field_q <= stack_q[stack_ptr_q-1'b1].field;
                edge_rank_q <= stack_q[stack_ptr_q-1'b1].rank;
                item_q <= stack_q[stack_ptr_q-1'b1].rank;
                item_last_q <= stack_q[stack_ptr_q-1'b1].rank;
                items_left_q <= 1'b1;
                stack_ptr_q <= stack_ptr_q - 1'b1;
                edge_q <= EdRefRead;
              end
            end

            EdRefRead: begin
              if (head_valid && pop) begin
                edge_word_q  <= head_word;
                edge_class_q <= head_word.class_id;
                if (head.perr) begin
                  late_perr_q <= 1'b1;
                  edge_q <= EdBegin;
                end else if (head_word.refcount > RefcountWidth'(1)) begin
                  edge_word_q.refcount <= head_word.refcount - 1'b1;
                  edge_q <= EdUndoEnd;
                end else begin
                  // remove the boundary: ranks above move down by one
                  item_q <= edge_rank_q + 1'b1;
                  item_last_q <= count_q[field_q];
                  items_left_q <= edge_rank_q < count_q[field_q];
                  edge_q <= EdMove;
                end
              end
            end

            EdMove: begin
              if (idle) begin
                if (stream_fail_q) begin
                  // move back up what was moved down, then put the boundary back
                  late_perr_q <= 1'b1;
                  move_up_q <= 1'b1;
                  move_fail_q <= 1'b1;
                  stream_fail_q <= 1'b0;
                  item_q <= move_fail_rank_q - rank_t'(2);
                  item_last_q <= edge_rank_q;
                  items_left_q <= (move_fail_rank_q - rank_t'(2)) >= edge_rank_q
                      && move_fail_rank_q >= edge_rank_q + rank_t'(2);
                  edge_q <= EdUndo;
                end else begin
                  edge_class_q <= edge_word_q.class_id;
                  edge_word_q <= UnusedBound;
                  edge_rank_q <= count_q[field_q];
                  edge_q <= EdUndoEnd;
                end
              end
            end

            EdUndo: begin
              if (idle) begin
                edge_q <= EdUndoEnd;
              end
            end

            EdUndoEnd: begin
              if (final_load) begin
                if (edge_word_q.unused && !move_fail_q) begin
                  count_q[field_q] <= count_q[field_q] - 1'b1;
                end
                edge_q <= EdBegin;
              end
            end

            default: edge_q <= EdBegin;
          endcase
        end

        StFinish: begin
          if (idle && !final_load) begin
            done_q  <= 1'b1;
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // command and ranges
  always_ff @(posedge clk_i) begin
    if (acl_valid_i && acl_ready_o) begin
      cmd_q <= acl_i;
    end

    if (state_q == StSetup && !setup_q) begin
      for (int unsigned field = 0; field < NumRangeFields; field++) begin
        addr_t value;
        len_t  length;
        addr_t host_mask;
        if (field == FieldSrcAddr || field == FieldDstAddr) begin
          value  = (field == FieldSrcAddr) ? cmd_q.src_prefix : cmd_q.dst_prefix;
          length = (field == FieldSrcAddr) ? cmd_q.src_len : cmd_q.dst_len;
          if (cmd_q.family == FamIpv4) begin
            value  = {MappedBits'(16'hffff), value[Ipv4Width-1:0]};
            length = length + len_t'(MappedBits);
          end
          host_mask = (length >= len_t'(AddrWidth)) ? '0 : ('1 >> length);
          lo_q[field] <= value & ~host_mask;
          hi_q[field] <= value | host_mask;
        end else begin
          lo_q[field] <= (field == FieldSrcPort) ? addr_t'(cmd_q.src_port_lo)
              : addr_t'(cmd_q.dst_port_lo);
          hi_q[field] <= (field == FieldSrcPort) ? addr_t'(cmd_q.src_port_hi)
              : addr_t'(cmd_q.dst_port_hi);
        end
      end
    end

    if (state_q == StSetup && setup_q) begin
      for (int unsigned field = 0; field < NumRangeFields; field++) begin
        next_q[field]   <= hi_q[field] + 1'b1;
        has_lo_q[field] <= (lo_q[field] != '0);
        if (field == FieldSrcAddr || field == FieldDstAddr) begin
          has_next_q[field] <= (hi_q[field] != '1);
        end else begin
          has_next_q[field] <= (hi_q[field][PortWidth-1:0] != '1);
        end
      end
    end

    // scan: the compare is registered, then applied
    if (state_q == StValid && pop) begin
      for (int unsigned field = 0; field < NumRangeFields; field++) begin
        pos_lo_q[field] <= '0;
        pos_next_q[field] <= '0;
        eq_lo_q[field] <= 1'b0;
        eq_next_q[field] <= 1'b0;
        split_lo_q[field] <= BaseClass;
        split_next_q[field] <= BaseClass;
      end
    end

    if (state_q == StScan && pop && head_bound) begin
      cmp_rank_q <= head_rank;
      cmp_class_q <= head_word.class_id;
      cmp_below_lo_q <= head_word.value < lo_q[field_q];
      cmp_eq_lo_q <= head_word.value == lo_q[field_q];
      cmp_below_next_q <= head_word.value < next_q[field_q];
      cmp_eq_next_q <= head_word.value == next_q[field_q];
    end

    if (cmp_valid_q) begin
      if (cmp_below_lo_q) begin
        pos_lo_q[field_q]   <= cmp_rank_q;
        split_lo_q[field_q] <= cmp_class_q;
      end
      if (cmp_eq_lo_q) begin
        eq_lo_q[field_q] <= 1'b1;
      end
      if (cmp_below_next_q) begin
        pos_next_q[field_q]   <= cmp_rank_q;
        split_next_q[field_q] <= cmp_class_q;
      end
      if (cmp_eq_next_q) begin
        eq_next_q[field_q] <= 1'b1;
      end
    end

    if (state_q == StScan && pop && !head_bound) begin
      bit_q <= head.data[cmd_q.rule];
      bit_rank_q <= vector_pop_q;
    end
  end

  // edges done: a write's placed boundaries, or a delete's edges as its scan finds them
  always_comb begin
    stack_push  = 1'b0;
    stack_entry = '{field: edge_field, rank: edge_rank_q};
    if (state_q == StEdge && edge_q == EdPlace && final_load) begin
      stack_push = 1'b1;
    end else if (bit_valid_q && ((bit_q && !prev_bit_q && bit_rank_q != '0)
                                 || (!bit_q && prev_bit_q))) begin
      stack_push  = 1'b1;
      stack_entry = '{field: field_q, rank: bit_rank_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (stack_push) begin
      stack_q[stack_ptr_q] <= stack_entry;
    end
  end

  assign acl_done_o = done_q;
  assign acl_status_o = status_q;
  assign acl_detail_o = detail_q;
  assign update_parity_o = update_parity_q;

  // requester handshake
  `PNJ_ASSERT(req_hold_a, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_op_o)
                          && $stable(req_wdata_o))
  `PNJ_ASSERT(one_access_a, req_valid_o |-> req_op_o.rd_en != req_op_o.wr_en)
  `PNJ_ASSERT(fifo_source_a, req_valid_o && req_op_o.wr_en |-> req_op_o.wr_src == WsrcFifo)
  `PNJ_ASSERT(
      acl_memory_a,
      req_valid_o |-> (req_op_o.rd_en ? req_op_o.rd_mem : req_op_o.wr_mem) >= MemAclBoundBase)
  `PNJ_ASSERT(done_idle_a, acl_done_o |-> !req_valid_o && inflight_q == '0)
  `PNJ_ASSERT(command_held_a, acl_valid_i && !acl_ready_o |=> acl_valid_i && $stable(acl_i))
  `PNJ_ASSUME_NEVER(ret_unexpected_a, ret_mine && inflight_q == '0)
  `PNJ_ASSERT(inflight_bound_a, inflight_q <= inflight_t'(MaxInflight))

  // ordering: nothing is written before the check passes, and the valid bit goes last
  `PNJ_ASSERT(write_after_check_a, req_valid_o && req_op_o.wr_en |-> checked_q)
  `PNJ_ASSERT(
      valid_last_a,
      req_valid_o && req_op_o.wr_en && req_op_o.wr_mem == MemAclValid && !cmd_q.remove |-> columns_done_q)
  `PNJ_ASSERT(valid_alone_a,
              req_valid_o && req_op_o.wr_en && req_op_o.wr_mem == MemAclValid |-> inflight_q == '0)
  `PNJ_ASSERT(one_push_a, stack_push |-> stack_ptr_q < stack_ptr_t'(NumEdges))
  `PNJ_ASSERT(table_room_a, state_q == StEdge |-> count_q[edge_field] <= rank_t'(MaxBounds))

endmodule
