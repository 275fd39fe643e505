`include "pnj_assert.svh"

module pnj_acl_classifier
  import pnj_pkg::*;
  import pnj_acl_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  slot_kind_e                          kind_i,
    input  maint_op_t                           op_i,
    input  addr_t                               src_value_i,
    input  addr_t                               dst_value_i,
    input  logic         [       PortWidth-1:0] src_port_i,
    input  logic         [       PortWidth-1:0] dst_port_i,
    input  logic         [      ProtoWidth-1:0] protocol_i,
    input  logic         [       DscpWidth-1:0] dscp_i,
    input  wdata_push_t                         wdata_i,
    output logic         [NumClassifierMem-1:0] pop_o,
    input  logic                                sweep_i,
    input  sweep_index_t                        sweep_index_i,
    output slot_kind_e                          kind_o,
    output maint_op_t                           op_o,
    output slot_kind_e                          next_kind_o,
    output maint_op_t                           next_op_o,
    output class_t       [       NumFields-1:0] class_o,
    output acl_fault_t                          fault_o,
    output logic                                ret_valid_o,
    output logic                                ret_perr_o,
    output logic         [  AddrBoundWidth-1:0] ret_word_o
);

  // the tables are read one cycle before the searches finish, so all six classes leave together
  localparam int unsigned TableStage = SearchCycles - 1;
  localparam int unsigned PopProto = NumBoundMem;
  localparam int unsigned PopDscp = NumBoundMem + 1;

  typedef struct packed {
    maint_op_t             op;
    logic [ProtoWidth-1:0] protocol;
    logic [DscpWidth-1:0]  dscp;
  } carry_t;

  // slot delay line
  slot_kind_e kind_q [1:SearchCycles];
  carry_t     carry_q[1:SearchCycles];
  carry_t     carry;

  assign carry = '{op: op_i, protocol: protocol_i, dscp: dscp_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= SearchCycles; stage++) begin
        kind_q[stage] <= SlotIdle;
      end
    end else begin
      kind_q[1] <= kind_i;
      for (int unsigned stage = 2; stage <= SearchCycles; stage++) begin
        kind_q[stage] <= kind_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (kind_i != SlotIdle) begin
      carry_q[1] <= carry;
    end
    for (int unsigned stage = 2; stage <= SearchCycles; stage++) begin
      if (kind_q[stage-1] != SlotIdle) begin
        carry_q[stage] <= carry_q[stage-1];
      end
    end
  end

  // range fields
  logic   [NumRangeFields-1:0] search_fault;
  level_t                      search_fault_level[NumRangeFields];
  index_t                      search_fault_index[NumRangeFields];
  logic   [NumRangeFields-1:0] search_ret_valid;
  logic   [NumRangeFields-1:0] search_ret_perr;
  logic   [AddrBoundWidth-1:0] search_ret_word   [NumRangeFields];

  for (genvar field = 0; field < NumRangeFields; field++) begin : gen_field
    localparam bit IsAddress = (field == FieldSrcAddr) || (field == FieldDstAddr);
    localparam int unsigned ValueWidth = IsAddress ? AddrWidth : PortWidth;
    localparam int unsigned WordWidth = ValueWidth + BoundExtraWidth;
    localparam mem_id_t FirstMem = bound_mem(field, 0);
    localparam mem_id_t LastMem = bound_mem(field, NumLevels - 1);

    logic [ValueWidth-1:0] value;
    logic                  read;
    logic                  write;
    logic [ NumLevels-1:0] push;
    logic [ WordWidth-1:0] ret_word;

    if (field == FieldSrcAddr) begin : gen_src_addr
      assign value = ValueWidth'(src_value_i);
    end else if (field == FieldDstAddr) begin : gen_dst_addr
      assign value = ValueWidth'(dst_value_i);
    end else if (field == FieldSrcPort) begin : gen_src_port
      assign value = ValueWidth'(src_port_i);
    end else begin : gen_dst_port
      assign value = ValueWidth'(dst_port_i);
    end

    assign read = (kind_i == SlotMaint) && op_i.rd_en && (op_i.rd_mem >= FirstMem)
        && (op_i.rd_mem <= LastMem);
    assign write = (kind_i == SlotMaint) && op_i.wr_en && (op_i.wr_mem >= FirstMem)
        && (op_i.wr_mem <= LastMem);

    for (genvar level = 0; level < NumLevels; level++) begin : gen_push
      assign push[level] = wdata_i.valid && (wdata_i.mem == bound_mem(field, level));
    end

    pnj_acl_search #(
        .ValueWidth(ValueWidth)
    ) u_search (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .lookup_i     (kind_i == SlotLookup),
        .value_i      (value),
        .read_i       (read),
        .read_level_i (level_t'(op_i.rd_mem - FirstMem)),
        .read_index_i (index_t'(op_i.rd_addr)),
        .write_i      (write),
        .write_level_i(level_t'(op_i.wr_mem - FirstMem)),
        .write_index_i(index_t'(op_i.wr_addr)),
        .push_i       (push),
        .push_word_i  (wdata_i.data[WordWidth-1:0]),
        .pop_o        (pop_o[NumLevels*field+:NumLevels]),
        .sweep_i      (sweep_i),
        .sweep_index_i(sweep_index_i),
        .class_o      (class_o[field]),
        .fault_o      (search_fault[field]),
        .fault_level_o(search_fault_level[field]),
        .fault_index_o(search_fault_index[field]),
        .ret_valid_o  (search_ret_valid[field]),
        .ret_perr_o   (search_ret_perr[field]),
        .ret_word_o   (ret_word)
    );

    assign search_ret_word[field] = AddrBoundWidth'(ret_word);

    // level l holds 2^l words
    `PNJ_ASSERT(read_in_range_a, read |-> (op_i.rd_addr >> (op_i.rd_mem - FirstMem)) == '0)
    `PNJ_ASSERT(write_in_range_a, write |-> (op_i.wr_addr >> (op_i.wr_mem - FirstMem)) == '0)
  end

  // protocol and dscp tables
  slot_kind_e table_kind;
  carry_t     table_carry;
  logic       table_lookup;

  assign table_kind   = kind_q[TableStage];
  assign table_carry  = carry_q[TableStage];
  assign table_lookup = (table_kind == SlotLookup);

  class_t [1:0] table_class;
  logic   [1:0] table_perr;

  for (genvar field = FieldProto; field <= FieldDscp; field++) begin : gen_table
    localparam int unsigned Depth = (field == FieldProto) ? ProtoDepth : DscpDepth;
    localparam int unsigned TableAddrWidth = $clog2(Depth);
    localparam mem_id_t Mem = (field == FieldProto) ? MemAclProto : MemAclDscp;
    localparam int unsigned Pop = (field == FieldProto) ? PopProto : PopDscp;

    typedef logic [TableAddrWidth-1:0] table_addr_t;

    logic        push;
    logic        fifo_valid;
    class_t      fifo_word;
    logic        write_here;
    logic        ram_req;
    logic        ram_we;
    table_addr_t ram_addr;
    class_t      ram_rdata;
    logic        ram_rperr;
    table_addr_t lookup_addr;

    assign push = wdata_i.valid && (wdata_i.mem == Mem);
    assign write_here = (table_kind == SlotMaint) && table_carry.op.wr_en
        && (table_carry.op.wr_mem == Mem);

    if (field == FieldProto) begin : gen_proto
      assign lookup_addr = table_addr_t'(table_carry.protocol);
    end else begin : gen_dscp
      assign lookup_addr = table_addr_t'(table_carry.dscp);
    end

    pnj_acl_wdata #(
        .Width    ($bits(class_t)),
        .Depth    (AclTableFifoDepth),
        .SweepWord(BaseClass)
    ) u_wdata_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (push),
        .push_word_i(wdata_i.data[ClassWidth-1:0]),
        .pop_i      (write_here),
        .valid_o    (fifo_valid),
        .word_o     (fifo_word)
    );

    assign pop_o[Pop] = write_here;

    always_comb begin
      ram_req = sweep_i || table_lookup || write_here;
      ram_we  = sweep_i || write_here;
      if (sweep_i) begin
        ram_addr = table_addr_t'(sweep_index_i);
      end else if (write_here) begin
        ram_addr = table_addr_t'(table_carry.op.wr_addr);
      end else begin
        ram_addr = lookup_addr;
      end
    end

    pnj_ram_sp #(
        .Depth(Depth),
        .Width(ClassWidth)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (ram_req),
        .we_i     (ram_we),
        .addr_i   (ram_addr),
        .wdata_i  (fifo_word),
        .wpoison_i(1'b0),
        .rdata_o  (ram_rdata),
        .rperr_o  (ram_rperr)
    );

    assign table_class[field-FieldProto] = ram_rdata;
    assign table_perr[field-FieldProto]  = ram_rperr;

    // the tables are written by maintenance slots but never read by them
    `PNJ_ASSERT(no_read_a,
                !(table_kind == SlotMaint && table_carry.op.rd_en && table_carry.op.rd_mem == Mem))
    `PNJ_ASSERT(sweep_alone_a, sweep_i |-> table_kind == SlotIdle)
    `PNJ_ASSERT(wdata_present_a, write_here |-> fifo_valid)
    `PNJ_ASSERT(write_in_range_a, write_here |-> 32'(table_carry.op.wr_addr) < Depth)
  end

  // output
  logic out_lookup;

  assign out_lookup = (kind_q[SearchCycles] == SlotLookup);
  assign kind_o = kind_q[SearchCycles];
  assign op_o = carry_q[SearchCycles].op;
  assign next_kind_o = kind_q[SearchCycles-1];
  assign next_op_o = carry_q[SearchCycles-1].op;
  assign class_o[FieldProto] = table_class[0];
  assign class_o[FieldDscp] = table_class[1];

  // the lowest memory id among the bad words wins
  always_comb begin
    fault_o = '0;
    if (out_lookup && table_perr[1]) begin
      fault_o = '{valid: 1'b1, mem: MemAclDscp, addr: acl_addr_t'(carry_q[SearchCycles].dscp)};
    end
    if (out_lookup && table_perr[0]) begin
      fault_o = '{
          valid: 1'b1,
          mem: MemAclProto,
          addr: acl_addr_t'(carry_q[SearchCycles].protocol)
      };
    end
    for (int field = NumRangeFields - 1; field >= 0; field--) begin
      if (search_fault[field]) begin
        fault_o.valid = 1'b1;
        fault_o.mem   = bound_mem(field, 0) + mem_id_t'(search_fault_level[field]);
        fault_o.addr  = acl_addr_t'(search_fault_index[field]);
      end
    end
  end

  always_comb begin
    ret_valid_o = 1'b0;
    ret_perr_o  = 1'b0;
    ret_word_o  = '0;
    for (int field = 0; field < NumRangeFields; field++) begin
      if (search_ret_valid[field]) begin
        ret_valid_o = 1'b1;
        ret_perr_o  = search_ret_perr[field];
        ret_word_o  = search_ret_word[field];
      end
    end
  end

  `PNJ_ASSERT(one_return_a, $onehot0(search_ret_valid))
  `PNJ_ASSERT(search_in_step_a, search_ret_valid != '0 |-> kind_q[SearchCycles] == SlotMaint)

endmodule
