`include "pnj_assert.svh"

module pnj_update_acl_stream
  import pnj_pkg::*;
  import pnj_acl_pkg::*;
  import pnj_update_acl_pkg::*;
#(
    parameter int unsigned Requester = ReqAcl
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  mret_t                       ret_i,
    input  state_e                      state_i,
    input  edge_e                       edge_i,
    input  acl_cmd_t                    cmd_i,
    input  field_t                      field_i,
    input  logic       [           2:0] column_i,
    input  logic                        clear_i,
    input  rank_t                       item_i,
    input  logic                        items_left_i,
    input  logic                        stream_fail_i,
    input  logic                        move_up_i,
    input  class_t                      edge_class_i,
    input  bound_t                      edge_word_i,
    input  rank_t                       edge_rank_i,
    input  logic                        column_ready_i,
    input  class_t                      column_class_i,
    input  logic                        query_inside_i,
    input  logic                        cmp_valid_i,
    input  logic                        bit_valid_i,
    output logic                        ret_mine_o,
    output logic                        head_valid_o,
    output ret_entry_t                  head_o,
    output logic                        head_bound_o,
    output bound_t                      head_word_o,
    output rank_t                       head_rank_o,
    output logic                        pop_o,
    output logic                        issue_o,
    output logic                        idle_o,
    output logic                        final_load_o,
    output inflight_t                   inflight_o,
    output logic                        req_valid_o,
    input  logic                        req_ready_i,
    output maint_op_t                   req_op_o,
    output logic       [WdataWidth-1:0] req_wdata_o
);

  localparam int unsigned EntryWidth = $bits(ret_entry_t);
  localparam int unsigned EntryLowWidth = EntryWidth / 2;
  localparam int unsigned EntryHighWidth = EntryWidth - EntryLowWidth;

  ret_entry_t                         ret_entry;
  logic          [EntryHighWidth-1:0] head_high;
  logic          [ EntryLowWidth-1:0] head_low;
  rank_t                              move_target;
  inflight_t                          inflight_q;

  logic                               out_valid_q;
  maint_op_t                          out_op_q;
  logic          [    WdataWidth-1:0] out_wdata_q;
  logic                               out_free;
  logic                               load;
  logic                               load_read;
  maint_op_t                          load_op;
  logic          [    WdataWidth-1:0] load_wdata;
  logic                               pop_load;
  logic                               unused_ret;

  // column stream
  logic                               column_value;
  logic                               held_valid_q;
  column_write_t                      held_q;
  logic                               owed_valid_q;
  column_write_t                      owed_q;
  logic                               read_last_q;
  logic                               column_read;
  logic                               owed_write;
  logic                               held_write;
  logic                               column_stop;

  // returns are kept in order; reads are issued only while their return has room
  assign ret_mine_o = ret_i.valid && (mtag_requester(ret_i.mtag) == RequesterWidth'(Requester));
  assign ret_entry = '{
          perr: ret_i.perr,
          mem: ret_i.mem,
          addr: ret_i.addr,
          rule_bit: ret_i.data[cmd_i.rule],
          word: ret_i.data[AddrBoundWidth-1:0]
      };
  assign unused_ret = ^{ret_i.walk, ret_i.pass2, ret_i.fmt, ret_i.mtag, cmd_i};

  /* verilator lint_off PINCONNECTEMPTY */
  // The returns wait in two fifos popped together, because synthesis keeps no array over 4096 bits
  // in flops.
  pnj_fifo #(
      .Depth        (MaxInflight),
      .T            (logic [EntryHighWidth-1:0]),
      .CreditChecked(1'b1)
  ) u_returns_high (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ret_mine_o),
      .push_ready_o(),
      .push_data_i (ret_entry[EntryWidth-1:EntryLowWidth]),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (pop_o),
      .pop_data_o  (head_high),
      .count_o     ()
  );

  pnj_fifo #(
      .Depth        (MaxInflight),
      .T            (logic [EntryLowWidth-1:0]),
      .CreditChecked(1'b1)
  ) u_returns_low (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ret_mine_o),
      .push_ready_o(),
      .push_data_i (ret_entry[EntryLowWidth-1:0]),
      .pop_valid_o (),
      .pop_ready_i (pop_o),
      .pop_data_o  (head_low),
      .count_o     ()
  );

  assign head_o = {head_high, head_low};

  /* verilator lint_on PINCONNECTEMPTY */

  assign head_bound_o = (head_o.mem >= MemAclBoundBase) && (head_o.mem < MemAclProto);
  assign head_word_o = unpack_bound(field_i, head_o.word);
  assign head_rank_o = addr_rank(head_o.mem, head_o.addr);
  assign move_target = move_up_i ? head_rank_o + 1'b1 : head_rank_o - 1'b1;

  // the rule's bit in the class about to be read
  always_comb begin
    column_value = query_inside_i;
    if (column_i == 3'(FieldProto)) begin
      column_value = cmd_i.proto_any || (column_class_i == class_t'(cmd_i.protocol));
    end else if (column_i == 3'(FieldDscp)) begin
      column_value = cmd_i.dscp_any || (column_class_i == class_t'(cmd_i.dscp));
    end
    if (clear_i) begin
      column_value = 1'b0;
    end
  end

  // slot generation: a pop that produces a slot comes first, then the next read of the stream
  assign out_free = !out_valid_q || req_ready_i;
  assign idle_o = !out_valid_q && (inflight_q == '0) && (!items_left_i || stream_fail_i)
      && !cmp_valid_i && !bit_valid_i && !held_valid_q && !owed_valid_q;
  assign column_stop = (state_i != StColumn) || (stream_fail_i && !clear_i);

  always_comb begin
    pop_o = 1'b0;
    pop_load = 1'b0;
    load_read = 1'b0;
    load_op = '0;
    load_wdata = '0;
    issue_o = 1'b0;

    // returns
    if (head_valid_o) begin
      if (stream_fail_i || head_o.perr) begin
        pop_o = 1'b1;
      end else begin
        case (state_i)
          StValid, StTables: pop_o = 1'b1;
          StScan: begin
            if (head_bound_o) begin
              pop_o = out_free;
              pop_load = out_free;
              load_read = 1'b1;
              load_op = read_op(vector_mem(32'(field_i)), ptr_t'(head_word_o.class_id));
            end else begin
              pop_o = 1'b1;
            end
          end
          StEdge, StRelease: begin
            case (edge_i)
              EdCopy: begin
                pop_o = out_free;
                pop_load = out_free;
                load_op = copy_write_op(vector_mem(32'(field_i)), ptr_t'(edge_class_i));
              end
              EdMove, EdUndo: begin
                pop_o = out_free;
                pop_load = out_free;
                load_op = write_op(rank_mem(field_i, move_target), rank_addr(move_target));
                load_wdata = WdataWidth'(head_o.word);
              end
              default: pop_o = 1'b1;
            endcase
          end
          default: pop_o = 1'b1;
        endcase
      end
    end

    // next read or write of the stream
    column_read = 1'b0;
    owed_write  = 1'b0;
    held_write  = 1'b0;
    if (!pop_load && out_free && items_left_i && !stream_fail_i && state_i != StColumn) begin
      case (state_i)
        StValid: begin
          issue_o   = (inflight_q < inflight_t'(MaxInflight));
          load_read = 1'b1;
          load_op   = read_op(MemAclValid, ptr_t'(cmd_i.rule));
        end
        StScan: begin
          // base class vector, then the ranks in order
          issue_o   = (inflight_q < inflight_t'(MaxInflight - 1));
          load_read = 1'b1;
          if (item_i == '0) begin
            load_op = read_op(vector_mem(32'(field_i)), ptr_t'(BaseClass));
          end else begin
            load_op = read_op(rank_mem(field_i, item_i), rank_addr(item_i));
          end
        end
        StTables: begin
          issue_o   = (inflight_q < inflight_t'(MaxInflight));
          load_read = 1'b1;
          if (item_i < rank_t'(ProtoDepth)) begin
            load_op = read_op(vector_mem(FieldProto), ptr_t'(item_i));
          end else begin
            load_op = read_op(vector_mem(FieldDscp), ptr_t'(rank_t'(item_i - rank_t'(ProtoDepth))));
          end
        end
        StMap: begin
          issue_o = 1'b1;
          if (item_i < rank_t'(ProtoDepth)) begin
            load_op = write_op(MemAclProto, ptr_t'(item_i));
            load_wdata = WdataWidth'(item_i);
          end else begin
            load_op = write_op(MemAclDscp, ptr_t'(rank_t'(item_i - rank_t'(ProtoDepth))));
            load_wdata = WdataWidth'(item_i - rank_t'(ProtoDepth));
          end
        end
        StEdge, StRelease: begin
          issue_o   = (inflight_q < inflight_t'(MaxInflight));
          load_read = 1'b1;
          if (edge_i == EdCopy) begin
            load_op = copy_read_op(vector_mem(32'(field_i)), ptr_t'(edge_word_i.class_id));
          end else begin
            load_op = read_op(rank_mem(field_i, item_i), rank_addr(item_i));
          end
        end
        default: ;
      endcase
    end

    // The bit write of a class follows the copy read of the next class, so that no copy read is
    // directly ahead of its own write. The last write goes after the one before it, or alone once
    // its read has returned.
    if (!pop_load && out_free && !column_stop) begin
      if (owed_valid_q) begin
        owed_write = 1'b1;
        load_op = bit_write_op(vector_mem(32'(owed_q.column)), ptr_t'(owed_q.class_id), cmd_i.rule,
                               owed_q.value);
      end else if (items_left_i) begin
        column_read = column_ready_i && (inflight_q < inflight_t'(MaxInflight));
        issue_o = column_read;
        load_read = 1'b1;
        load_op = copy_read_op(vector_mem(32'(column_i)), ptr_t'(column_class_i));
      end else if (held_valid_q && (!read_last_q || inflight_q == '0)) begin
        held_write = 1'b1;
        load_op = bit_write_op(vector_mem(32'(held_q.column)), ptr_t'(held_q.class_id), cmd_i.rule,
                               held_q.value);
      end
    end
    load = pop_load || issue_o || owed_write || held_write;
  end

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
    case (state_i)
      StAction: begin
        step_write = 1'b1;
        edge_write_op = write_op(MemAclAction, ptr_t'(cmd_i.rule));
        edge_write_data = WdataWidth'(cmd_i.action);
      end
      StCommit: begin
        step_write = 1'b1;
        edge_write_op = write_op(MemAclValid, ptr_t'(cmd_i.rule));
        edge_write_data = WdataWidth'(!cmd_i.remove);
      end
      StEdge, StRelease: begin
        edge_write = (edge_i == EdPlace) || (edge_i == EdUndoEnd);
        edge_write_op = write_op(rank_mem(field_i, edge_rank_i), rank_addr(edge_rank_i));
        edge_write_data = pack_bound(field_i, edge_word_i);
      end
      default: ;
    endcase
  end

  assign final_load_o = out_free && !load && idle_o && (edge_write || step_write);

  // slot output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      inflight_q  <= '0;
    end else begin
      if (out_free) begin
        out_valid_q <= load || final_load_o;
      end
      inflight_q <= inflight_q + inflight_t'(load && load_read) - inflight_t'(pop_o);
    end
  end

  // column writes owed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      owed_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else if (column_stop) begin
      held_valid_q <= 1'b0;
      owed_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      if (column_read) begin
        held_valid_q <= 1'b1;
        owed_valid_q <= held_valid_q;
      end else if (owed_write) begin
        owed_valid_q <= 1'b0;
      end else if (held_write) begin
        held_valid_q <= 1'b0;
      end
      if (load || final_load_o) begin
        read_last_q <= column_read;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (column_read) begin
      held_q <= '{column: column_i, class_id: column_class_i, value: column_value};
      owed_q <= held_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_op_q <= load_op;
      out_wdata_q <= load_wdata;
    end else if (final_load_o) begin
      out_op_q <= edge_write_op;
      out_wdata_q <= edge_write_data;
    end
  end

  assign inflight_o  = inflight_q;
  assign req_valid_o = out_valid_q;
  assign req_op_o    = out_op_q;
  assign req_wdata_o = out_wdata_q;

  // requester handshake
  `PNJ_ASSERT(req_hold_a, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_op_o)
                          && $stable(req_wdata_o))
  `PNJ_ASSERT(one_access_a, req_valid_o |-> req_op_o.rd_en != req_op_o.wr_en)
  `PNJ_ASSERT(
      fifo_source_a,
      req_valid_o && req_op_o.wr_en && req_op_o.wr_src != WsrcFifo |-> req_op_o.wr_mem >= MemAclVectorBase && req_op_o.wr_mem < MemAclAction)
  `PNJ_ASSERT(
      acl_memory_a,
      req_valid_o |-> (req_op_o.rd_en ? req_op_o.rd_mem : req_op_o.wr_mem) >= MemAclBoundBase)
  `PNJ_ASSERT(inflight_bound_a, inflight_q <= inflight_t'(MaxInflight))
  `PNJ_ASSERT(owed_after_held_a, owed_valid_q |-> held_valid_q)

endmodule
