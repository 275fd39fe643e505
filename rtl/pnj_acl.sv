`include "pnj_assert.svh"

module pnj_acl
  import pnj_pkg::*;
  import pnj_acl_pkg::*;
#(
    // the acl is the same size in every configuration
    parameter bit Reduced = 1'b0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  admit_t                      admit_i,
    output logic                        acl_valid_o,
    output acl_result_t                 acl_o,
    input  wdata_push_t                 wdata_i,
    output logic        [NumAclMem-1:0] wdata_pop_o,
    output mret_t                       ret_o,
    output perr_event_t                 perr_o,
    output logic                        sweep_done_o
);

  localparam int unsigned Ipv4Width = 32;
  localparam logic [AddrWidth-Ipv4Width-1:0] Ipv4Mapped = (AddrWidth - Ipv4Width)'(16'hffff);

  logic unused_inputs;

  assign unused_inputs = ^{Reduced, admit_i.seq, admit_i.hash};

  // sweep after reset
  logic         sweeping_q;
  sweep_index_t sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweeping_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == sweep_index_t'(SweepCycles - 1)) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign sweep_done_o = !sweeping_q;

  // input register, addresses as 128-bit values with ipv4 in ::ffff:0:0/96
  slot_kind_e                  kind_q;
  maint_op_t                   op_q;
  addr_t                       src_value_q;
  addr_t                       dst_value_q;
  logic       [ PortWidth-1:0] src_port_q;
  logic       [ PortWidth-1:0] dst_port_q;
  logic       [ProtoWidth-1:0] protocol_q;
  logic       [ DscpWidth-1:0] dscp_q;
  logic                        ipv6;

  assign ipv6 = (admit_i.req.family == FamIpv6);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= SlotIdle;
    end else begin
      kind_q <= admit_i.kind;
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit_i.kind != SlotIdle) begin
      op_q <= admit_i.op;
      src_value_q <= ipv6 ? admit_i.req.src_addr : {Ipv4Mapped, admit_i.req.src_addr[Ipv4Width-1:0]};
      dst_value_q <= ipv6 ? admit_i.req.dst_addr : {Ipv4Mapped, admit_i.req.dst_addr[Ipv4Width-1:0]};
      src_port_q <= admit_i.req.src_port;
      dst_port_q <= admit_i.req.dst_port;
      protocol_q <= admit_i.req.protocol;
      dscp_q <= admit_i.req.dscp;
    end
  end

  // classifier
  logic       [NumClassifierMem-1:0] classifier_pop;
  slot_kind_e                        classified_kind;
  maint_op_t                         classified_op;
  slot_kind_e                        next_kind;
  maint_op_t                         next_op;
  class_t     [       NumFields-1:0] classified_class;
  acl_fault_t                        classified_fault;
  logic                              classified_ret_valid;
  logic                              classified_ret_perr;
  logic       [  AddrBoundWidth-1:0] classified_ret_word;

  pnj_acl_classifier u_classifier (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kind_i       (kind_q),
      .op_i         (op_q),
      .src_value_i  (src_value_q),
      .dst_value_i  (dst_value_q),
      .src_port_i   (src_port_q),
      .dst_port_i   (dst_port_q),
      .protocol_i   (protocol_q),
      .dscp_i       (dscp_q),
      .wdata_i      (wdata_i),
      .pop_o        (classifier_pop),
      .sweep_i      (sweeping_q),
      .sweep_index_i(sweep_index_q),
      .kind_o       (classified_kind),
      .op_o         (classified_op),
      .next_kind_o  (next_kind),
      .next_op_o    (next_op),
      .class_o      (classified_class),
      .fault_o      (classified_fault),
      .ret_valid_o  (classified_ret_valid),
      .ret_perr_o   (classified_ret_perr),
      .ret_word_o   (classified_ret_word)
  );

  // matcher
  logic       [NumMatcherMem-1:0] matcher_pop;
  slot_kind_e                     matched_kind;
  // the return takes the read fields of the op
  /* verilator lint_off UNUSEDSIGNAL */
  maint_op_t                      matched_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           matched_hit;
  rule_t                          matched_rule;
  action_t                        matched_action;
  acl_fault_t                     matched_fault;
  logic                           matched_ret_perr;
  logic       [ RetDataWidth-1:0] matched_ret_data;

  pnj_acl_matcher u_matcher (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kind_i       (classified_kind),
      .op_i         (classified_op),
      .next_kind_i  (next_kind),
      .next_op_i    (next_op),
      .class_i      (classified_class),
      .fault_i      (classified_fault),
      .ret_perr_i   (classified_ret_perr),
      .ret_word_i   (classified_ret_word),
      .wdata_i      (wdata_i),
      .pop_o        (matcher_pop),
      .sweep_i      (sweeping_q),
      .sweep_index_i(sweep_index_q),
      .kind_o       (matched_kind),
      .op_o         (matched_op),
      .hit_o        (matched_hit),
      .rule_o       (matched_rule),
      .action_o     (matched_action),
      .fault_o      (matched_fault),
      .ret_perr_o   (matched_ret_perr),
      .ret_data_o   (matched_ret_data)
  );

  // output registers
  logic                        matched_read;
  acl_result_t                 acl_d;
  mret_t                       ret_d;
  perr_event_t                 perr_d;
  logic                        acl_valid_q;
  acl_result_t                 acl_q;
  logic                        ret_valid_q;
  mret_t                       ret_q;
  logic                        perr_valid_q;
  perr_event_t                 perr_q;
  logic        [NumAclMem-1:0] wdata_pop_q;

  assign matched_read = (matched_kind == SlotMaint) && matched_op.rd_en
      && (matched_op.rd_mem >= MemAclBoundBase) && (matched_op.rd_mem <= MemAclValid);

  always_comb begin
    acl_d = '0;
    if (matched_hit) begin
      acl_d.hit = 1'b1;
      acl_d.rule = matched_rule;
      acl_d.action = matched_action;
    end
    acl_d.perr = (matched_kind == SlotLookup) && matched_fault.valid;

    ret_d = '0;
    ret_d.valid = matched_read;
    ret_d.mtag = matched_op.mtag;
    ret_d.mem = matched_op.rd_mem;
    ret_d.addr = matched_op.rd_addr;
    ret_d.fmt = FmtNone;
    ret_d.perr = matched_ret_perr;
    ret_d.data = matched_ret_data;

    perr_d = '0;
    perr_d.valid = acl_d.perr;
    perr_d.mem = matched_fault.mem;
    perr_d.addr = ptr_t'(matched_fault.addr);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acl_valid_q  <= 1'b0;
      ret_valid_q  <= 1'b0;
      perr_valid_q <= 1'b0;
      wdata_pop_q  <= '0;
    end else begin
      acl_valid_q  <= (matched_kind != SlotIdle);
      ret_valid_q  <= ret_d.valid;
      perr_valid_q <= perr_d.valid;
      wdata_pop_q  <= {matcher_pop, classifier_pop};
    end
  end

  always_ff @(posedge clk_i) begin
    if (matched_kind != SlotIdle) begin
      acl_q <= acl_d;
    end
    if (ret_d.valid) begin
      ret_q <= ret_d;
    end
    if (perr_d.valid) begin
      perr_q <= perr_d;
    end
  end

  assign acl_valid_o = acl_valid_q;
  assign acl_o = acl_q;
  assign wdata_pop_o = wdata_pop_q;

  always_comb begin
    ret_o = ret_q;
    ret_o.valid = ret_valid_q;
    perr_o = perr_q;
    perr_o.valid = perr_valid_q;
  end

  // slot rules
  logic admit_read;
  logic admit_write;
  logic admit_push;
  logic admit_vector;
  logic push_vector;

  assign admit_read = (admit_i.kind == SlotMaint) && admit_i.op.rd_en
      && (admit_i.op.rd_mem >= MemAclBoundBase) && (admit_i.op.rd_mem <= MemAclValid);
  assign admit_write = (admit_i.kind == SlotMaint) && admit_i.op.wr_en
      && (admit_i.op.wr_mem >= MemAclBoundBase) && (admit_i.op.wr_mem <= MemAclValid);
  assign admit_push = wdata_i.valid && (wdata_i.mem >= MemAclBoundBase)
      && (wdata_i.mem <= MemAclValid);
  assign admit_vector = (admit_i.op.wr_mem >= MemAclVectorBase) && (admit_i.op.wr_mem < MemAclAction);
  assign push_vector = (wdata_i.mem >= MemAclVectorBase) && (wdata_i.mem < MemAclAction);

  `PNJ_ASSERT(idle_while_sweeping_a, sweeping_q |-> admit_i.kind == SlotIdle)
  `PNJ_ASSERT(no_push_while_sweeping_a, sweeping_q |-> !admit_push)
  `PNJ_ASSERT(fifo_source_a, admit_write && !admit_vector |-> admit_i.op.wr_src == WsrcFifo)
  `PNJ_ASSERT(bit_write_alone_a,
              admit_write && admit_i.op.wr_src == WsrcCopyBit |-> admit_vector && !admit_i.op.rd_en)
  `PNJ_ASSERT(no_vector_push_a, admit_push |-> !push_vector)
  `PNJ_ASSERT(walk_alone_a,
              admit_i.kind == SlotMaint && admit_i.op.walk |-> !admit_read && !admit_write)
  `PNJ_ASSERT(read_write_apart_a,
              admit_read && admit_write |-> admit_i.op.rd_mem != admit_i.op.wr_mem)
  `PNJ_ASSERT(return_matches_a,
              classified_ret_valid |-> classified_kind == SlotMaint && classified_op.rd_en)

endmodule
