// each acl module takes only the names it needs
/* verilator lint_off UNUSEDPARAM */
package pnj_acl_pkg;

  import pnj_pkg::*;

  // fields
  localparam int unsigned NumFields = 6;
  localparam int unsigned NumRangeFields = 4;
  localparam int unsigned FieldSrcAddr = 0;
  localparam int unsigned FieldDstAddr = 1;
  localparam int unsigned FieldSrcPort = 2;
  localparam int unsigned FieldDstPort = 3;
  localparam int unsigned FieldProto = 4;
  localparam int unsigned FieldDscp = 5;

  // boundary search tree
  localparam int unsigned NumLevels = AclLevels;
  localparam int unsigned LevelWidth = 4;
  localparam int unsigned IndexWidth = NumLevels - 1;
  localparam int unsigned ClassWidth = 9;
  localparam int unsigned RefcountWidth = 11;
  localparam int unsigned BoundExtraWidth = 1 + RefcountWidth + ClassWidth;
  localparam int unsigned AddrBoundWidth = AddrWidth + BoundExtraWidth;
  localparam logic [ClassWidth-1:0] BaseClass = '0;

  // tables, vectors and actions
  localparam int unsigned ProtoDepth = 1 << ProtoWidth;
  localparam int unsigned DscpDepth = 1 << DscpWidth;
  localparam int unsigned ClassDepth = 1 << ClassWidth;
  localparam int unsigned VectorWidth = NumAclRules;
  localparam int unsigned ActionDepth = NumAclRules;
  localparam int unsigned AclAddrWidth = AclRuleWidth;

  localparam int unsigned NumAclMem = int'(MemAclValid) - int'(MemAclBoundBase) + 1;
  localparam int unsigned NumBoundMem = NumRangeFields * NumLevels;
  localparam int unsigned NumClassifierMem = NumBoundMem + 2;
  localparam int unsigned NumMatcherMem = NumAclMem - NumClassifierMem;

  // sweep and timing
  localparam int unsigned SweepCycles = ActionDepth;
  localparam int unsigned SweepWidth = $clog2(SweepCycles);
  localparam int unsigned SearchCycles = 2 * NumLevels;

  localparam int unsigned WdataDepth = 4;

  typedef logic [ClassWidth-1:0] class_t;
  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [AclRuleWidth-1:0] rule_t;
  typedef logic [AclActionWidth-1:0] action_t;
  typedef logic [AclAddrWidth-1:0] acl_addr_t;
  typedef logic [SweepWidth-1:0] sweep_index_t;
  typedef logic [VectorWidth-1:0] vector_t;

  // first word with bad parity that a lookup read
  typedef struct packed {
    logic      valid;
    mem_id_t   mem;
    acl_addr_t addr;
  } acl_fault_t;

  function automatic mem_id_t bound_mem(input int unsigned field, input int unsigned level);
    return mem_id_t'(int'(MemAclBoundBase) + NumLevels * field + level);
  endfunction

  function automatic mem_id_t vector_mem(input int unsigned field);
    return mem_id_t'(int'(MemAclVectorBase) + field);
  endfunction

  function automatic int unsigned vector_depth(input int unsigned field);
    case (field)
      FieldProto: return ProtoDepth;
      FieldDscp: return DscpDepth;
      default: return ClassDepth;
    endcase
  endfunction

  // a bit write names the rule's bit and its new value in the read address
  function automatic ptr_t bit_write_field(input rule_t rule, input logic value);
    return ptr_t'({value, rule});
  endfunction

  // each takes its own bits of the read address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rule_t bit_write_rule(input ptr_t field);
    return rule_t'(field);
  endfunction

  function automatic logic bit_write_value(input ptr_t field);
    return field[AclRuleWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // bit of wdata_pop_o and of the push decode for a memory id
  function automatic int unsigned acl_mem_index(input mem_id_t mem);
    return int'(mem) - int'(MemAclBoundBase);
  endfunction

endpackage
