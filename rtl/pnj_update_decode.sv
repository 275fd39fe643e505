`include "pnj_assert.svh"

module pnj_update_decode
  import pnj_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              sweep_done_i,
    input  logic              hold_i,
    input  logic              cmd_tvalid_i,
    output logic              cmd_tready_o,
    input  logic       [63:0] cmd_tdata_i,
    input  logic              cmd_tlast_i,
    output logic              cpl_tvalid_o,
    input  logic              cpl_tready_i,
    output logic       [63:0] cpl_tdata_o,
    output logic              cpl_tlast_o,
    output logic              route_valid_o,
    input  logic              route_ready_i,
    output route_cmd_t        route_o,
    input  logic              route_done_i,
    input  status_e           route_status_i,
    input  logic       [ 7:0] route_detail_i,
    output logic              host_valid_o,
    input  logic              host_ready_i,
    output route_cmd_t        host_o,
    input  logic              host_done_i,
    input  status_e           host_status_i,
    input  logic       [ 7:0] host_detail_i,
    output logic              acl_valid_o,
    input  logic              acl_ready_i,
    output acl_cmd_t          acl_o,
    input  logic              acl_done_i,
    input  status_e           acl_status_i,
    input  logic       [ 7:0] acl_detail_i,
    output logic              ecmp_valid_o,
    input  logic              ecmp_ready_i,
    output ecmp_cmd_t         ecmp_o,
    input  logic              ecmp_done_i,
    input  status_e           ecmp_status_i,
    input  logic       [ 7:0] ecmp_detail_i,
    output logic              cpl_event_o,
    output status_e           cpl_event_status_o,
    output logic              busy_o
);

  localparam int unsigned BeatWidth = 6;
  localparam int unsigned HalfWidth = 64;
  localparam int unsigned Ipv4Width = 32;
  localparam int unsigned Ipv4Offset = AddrWidth - Ipv4Width;
  localparam int unsigned CountWidth = MemberCountWidth;
  localparam int unsigned MembersPerBeat = 4;
  localparam int unsigned LaneIndexWidth = $clog2(MaxMembers / MembersPerBeat);
  localparam int unsigned MemberFieldWidth = 16;
  localparam int unsigned AclDeleteSpare = $bits(route_body_t) - AclRuleWidth;
  localparam len_t Ipv4MaxLen = len_t'(Ipv4Width);
  localparam len_t Ipv6MaxLen = len_t'(AddrWidth);
  localparam len_t Ipv6RouteMaxLen = len_t'(AddrWidth - 1);

  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [2:0] {
    StHeader = 3'd0,
    StBody   = 3'd1,
    StDrop   = 3'd2,
    StIssue  = 3'd3,
    StWait   = 3'd4
  } state_e;

  // command classes; the execute states serve every class with an updater
  typedef enum logic [2:0] {
    KindRoute = 3'd0,
    KindHost = 3'd1,
    KindAclWrite = 3'd2,
    KindAclDelete = 3'd3,
    KindEcmp = 3'd4,
    KindUnknown = 3'd5
  } kind_e;

  // one flag per reason code
  typedef struct packed {
    logic opcode;
    logic beats;
    logic length;
    logic host_bits;
    logic reserved;
    logic count;
    logic port_range;
    logic index;
  } faults_t;

  // acl rule beats 1 and 2
  typedef struct packed {
    logic [PortWidth-1:0] src_lo;
    logic [PortWidth-1:0] src_hi;
    logic [PortWidth-1:0] dst_lo;
    logic [PortWidth-1:0] dst_hi;
  } acl_ports_t;

  typedef struct packed {
    logic [HalfWidth-2*LenWidth-1:0] reserved;
    len_t src_len;
    len_t dst_len;
  } acl_lengths_t;

  // prefix length counted in the 128-bit address, where an ipv4 address takes the low 32 bits
  function automatic len_t full_length(input family_e family, input len_t length);
    return (family == FamIpv4) ? length + len_t'(Ipv4Offset) : length;
  endfunction

  // host bits and reserved bits of one 64-bit half of an address beat
  function automatic logic [1:0] address_faults(input family_e family, input len_t length,
                                                input logic upper,
                                                input logic [HalfWidth-1:0] data);
    logic [AddrWidth-1:0] host_mask;
    logic [HalfWidth-1:0] half_mask;
    logic                 host;
    logic                 reserved;
    host_mask = {AddrWidth{1'b1}} >> length;
    half_mask = upper ? host_mask[AddrWidth-1:HalfWidth] : host_mask[HalfWidth-1:0];
    host = |(data & half_mask);
    reserved = (family == FamIpv4) && (upper ? |data : |data[HalfWidth-1:Ipv4Width]);
    return {host, reserved};
  endfunction

  function automatic logic group_out_of_range(input result_t result);
    return result.ecmp && (result.value[NextHopWidth-1:GroupWidth] != '0);
  endfunction

  function automatic len_t max_length(input family_e family);
    return (family == FamIpv4) ? Ipv4MaxLen : Ipv6MaxLen;
  endfunction

  state_e              state_q;
  state_e              state_d;
  kind_e               kind_q;
  beat_t               beat_q;
  beat_t               last_q;
  faults_t             faults_q;
  count_t              members_left_q;
  logic                cpl_valid_q;
  logic                cpl_event_q;

  logic         [ 7:0] opcode_q;
  logic         [15:0] cmd_id_q;
  family_e             family_q;
  vrf_t                vrf_q;
  len_t                length_q;
  result_t             result_q;
  addr_t               prefix_q;
  len_t                dst_len_q;
  logic                upper_q;
  len_t                mask_len_q;
  logic         [ 7:0] cpl_detail_q;
  status_e             cpl_status_q;
  logic         [15:0] cpl_cmd_id_q;
  opcode_e             cpl_opcode_q;
  completion_t         completion;
  route_cmd_t          command;
  acl_cmd_t            acl_q;
  logic [GroupWidth-1:0] group_q;
  count_t              member_count_q;
  logic [MaxMembers-1:0][NextHopWidth-1:0] members_q;

  cmd_header_t         header;
  route_body_t         header_route;
  // every field is read; the lint tool reports a bit past the struct as unused
  /* verilator lint_off UNUSEDSIGNAL */
  acl_body_t           header_acl;
  /* verilator lint_on UNUSEDSIGNAL */
  ecmp_body_t          header_ecmp;
  kind_e               header_kind;
  logic                header_delete;
  beat_t               header_last;

  logic                collecting;
  logic                beat;
  faults_t             fault;
  faults_t             faults;
  logic                final_fault;
  reason_e             reason;
  acl_ports_t          acl_ports;
  acl_lengths_t        acl_lengths;
  logic                next_upper;
  len_t                next_length;
  logic         [ 1:0] address_check;
  logic                exec_ready;
  logic                exec_done;
  status_e             exec_status;
  logic         [ 7:0] exec_detail;
  logic                complete;
  status_e             complete_status;
  logic         [ 7:0] complete_detail;

  // header beat
  assign header = cmd_header_t'(cmd_tdata_i);
  assign header_route = route_body_t'(header.body);
  assign header_acl = acl_body_t'(header.body);
  assign header_ecmp = ecmp_body_t'(header.body);

  always_comb begin
    header_kind   = KindUnknown;
    header_delete = 1'b0;
    header_last   = '0;
    case (header.opcode)
      OpRouteAdd, OpRouteDelete: begin
        header_kind   = KindRoute;
        header_delete = (header.opcode == OpRouteDelete);
        header_last   = (header_route.family == FamIpv6) ? beat_t'(2) : beat_t'(1);
      end
      OpHostAdd, OpHostDelete: begin
        header_kind   = KindHost;
        header_delete = (header.opcode == OpHostDelete);
        header_last   = (header_route.family == FamIpv6) ? beat_t'(2) : beat_t'(1);
      end
      OpAclWrite: begin
        header_kind = KindAclWrite;
        header_last = beat_t'(6);
      end
      OpAclDelete: begin
        header_kind = KindAclDelete;
      end
      OpEcmpWrite: begin
        header_kind = KindEcmp;
        header_last = beat_t
            '((len_t'(header_ecmp.count) + len_t'(MembersPerBeat - 1)) >> $clog2(MembersPerBeat));
      end
      default: begin
        header_kind = KindUnknown;
      end
    endcase
  end

  // body beats
  assign acl_ports   = acl_ports_t'(cmd_tdata_i);
  assign acl_lengths = acl_lengths_t'(cmd_tdata_i);

  // address half and prefix length of the next beat, registered to keep the mask shifter off
  // the path from the beat to the completion
  always_comb begin
    next_upper  = 1'b0;
    next_length = mask_len_q;
    if (state_q == StHeader) begin
      next_upper  = (header_route.family == FamIpv6);
      next_length = full_length(header_route.family, header_route.length);
    end else if (kind_q == KindAclWrite) begin
      next_upper = (beat_q == beat_t'(2)) || (beat_q == beat_t'(4));
      if (beat_q == beat_t'(2)) begin
        next_length = full_length(family_q, acl_lengths.src_len);
      end else if (beat_q == beat_t'(4)) begin
        next_length = full_length(family_q, dst_len_q);
      end
    end
  end

  assign address_check = address_faults(family_q, mask_len_q, upper_q, cmd_tdata_i);

  // checks of the current beat
  always_comb begin
    fault = '0;
    if (state_q == StHeader) begin
      fault.opcode = (header_kind == KindUnknown);
      fault.count = (header_kind == KindEcmp) && (header_ecmp.count > count_t'(MaxMembers));
      fault.beats = (header_kind != KindUnknown) && !fault.count &&
          (cmd_tlast_i != (header_last == '0));
      case (header_kind)
        KindRoute: begin
          fault.length = header_route.length >
              ((header_route.family == FamIpv4) ? Ipv4MaxLen : Ipv6RouteMaxLen);
          fault.reserved = (header_route.reserved != '0) ||
              (header_delete && (header_route.result != '0));
          fault.index = !header_delete && group_out_of_range(header_route.result);
        end
        KindHost: begin
          fault.length = header_route.length != max_length(header_route.family);
          fault.reserved = (header_route.reserved != '0) ||
              (header_delete && (header_route.result != '0));
          fault.index = !header_delete && group_out_of_range(header_route.result);
        end
        KindAclWrite: begin
          fault.reserved = (header_acl.reserved != '0);
        end
        KindAclDelete: begin
          fault.reserved = (header.body[AclDeleteSpare-1:0] != '0);
        end
        KindEcmp: begin
          fault.reserved = (header_ecmp.reserved != '0);
        end
        default: ;
      endcase
    end else begin
      fault.beats = (cmd_tlast_i != (beat_q == last_q));
      case (kind_q)
        KindRoute, KindHost: begin
          fault.host_bits = address_check[1];
          fault.reserved  = address_check[0];
        end
        KindAclWrite: begin
          if (beat_q == beat_t'(1)) begin
            fault.port_range = (acl_ports.src_lo > acl_ports.src_hi) ||
                (acl_ports.dst_lo > acl_ports.dst_hi);
          end else if (beat_q == beat_t'(2)) begin
            fault.length = (acl_lengths.src_len > max_length(family_q)) ||
                (acl_lengths.dst_len > max_length(family_q));
            fault.reserved = (acl_lengths.reserved != '0);
          end else begin
            fault.host_bits = address_check[1];
            fault.reserved  = address_check[0];
          end
        end
        KindEcmp: begin
          // a member field holds a 14-bit index; fields past the count are zero
          for (int unsigned slot = 0; slot < MembersPerBeat; slot++) begin
            if (count_t'(slot) < members_left_q) begin
              if (cmd_tdata_i[MemberFieldWidth*slot+NextHopWidth+:MemberFieldWidth-NextHopWidth]
                  != '0) begin
                fault.reserved = 1'b1;
              end
            end else if (cmd_tdata_i[MemberFieldWidth*slot+:MemberFieldWidth] != '0) begin
              fault.reserved = 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // the lowest reason code of the whole command is reported
  always_comb begin
    case (state_q)
      StHeader: faults = fault;
      StBody:   faults = faults_q | fault;
      default:  faults = faults_q;
    endcase
  end

  always_comb begin
    if (faults.opcode) reason = ReasonOpcode;
    else if (faults.beats) reason = ReasonBeats;
    else if (faults.length) reason = ReasonLength;
    else if (faults.host_bits) reason = ReasonHostBits;
    else if (faults.reserved) reason = ReasonReserved;
    else if (faults.count) reason = ReasonCount;
    else if (faults.port_range) reason = ReasonPortRange;
    else if (faults.index) reason = ReasonIndex;
    else reason = ReasonNone;
  end

  // nothing after these can lower the reason, so the rest of the command is dropped unchecked
  assign final_fault = fault.opcode || fault.beats || fault.count;

  // updater handshake; acl and ecmp updaters join here
  always_comb begin
    exec_ready  = 1'b0;
    exec_done   = 1'b0;
    exec_status = route_status_i;
    exec_detail = route_detail_i;
    case (kind_q)
      KindRoute: begin
        exec_ready = route_ready_i;
        exec_done  = route_done_i;
      end
      KindHost: begin
        exec_ready  = host_ready_i;
        exec_done   = host_done_i;
        exec_status = host_status_i;
        exec_detail = host_detail_i;
      end
      KindAclWrite, KindAclDelete: begin
        exec_ready  = acl_ready_i;
        exec_done   = acl_done_i;
        exec_status = acl_status_i;
        exec_detail = acl_detail_i;
      end
      KindEcmp: begin
        exec_ready  = ecmp_ready_i;
        exec_done   = ecmp_done_i;
        exec_status = ecmp_status_i;
        exec_detail = ecmp_detail_i;
      end
      default: ;
    endcase
  end

  assign collecting = (state_q == StHeader) || (state_q == StBody) || (state_q == StDrop);
  // a held port takes no first beat, and the beats of a command already begun
  assign cmd_tready_o = sweep_done_i && collecting && !cpl_valid_q && !(hold_i && (state_q == StHeader));
  assign beat = cmd_tvalid_i && cmd_tready_o;

  // sequencing
  always_comb begin
    state_d = state_q;
    complete = 1'b0;
    complete_status = StatusMalformed;
    complete_detail = reason;
    case (state_q)
      StHeader, StBody: begin
        if (beat && cmd_tlast_i) begin
          if (reason != ReasonNone) begin
            complete = 1'b1;
            state_d  = StHeader;
          end else begin
            state_d = StIssue;
          end
        end else if (beat) begin
          state_d = final_fault ? StDrop : StBody;
        end
      end
      StDrop: begin
        if (beat && cmd_tlast_i) begin
          complete = 1'b1;
          state_d  = StHeader;
        end
      end
      StIssue, StWait: begin
        complete_status = exec_status;
        complete_detail = exec_detail;
        if ((state_q == StWait || exec_ready) && exec_done) begin
          complete = 1'b1;
          state_d  = StHeader;
        end else if (exec_ready) begin
          state_d = StWait;
        end
      end
      default: begin
        state_d = StHeader;
      end
    endcase
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StHeader;
      kind_q <= KindUnknown;
      beat_q <= '0;
      last_q <= '0;
      faults_q <= '0;
      members_left_q <= '0;
      cpl_valid_q <= 1'b0;
      cpl_event_q <= 1'b0;
    end else begin
      state_q <= state_d;
      cpl_event_q <= complete;
      if (complete) begin
        cpl_valid_q <= 1'b1;
      end else if (cpl_tready_i) begin
        cpl_valid_q <= 1'b0;
      end
      if (beat && state_q == StHeader) begin
        kind_q <= header_kind;
        beat_q <= beat_t'(1);
        last_q <= header_last;
        members_left_q <= header_ecmp.count;
      end else if (beat && state_q == StBody) begin
        beat_q <= beat_q + beat_t'(1);
        members_left_q <= (members_left_q > count_t'(MembersPerBeat)) ?
            members_left_q - count_t'(MembersPerBeat) : '0;
      end
      if (beat && state_q == StHeader) begin
        faults_q <= fault;
      end else if (beat && state_q == StBody) begin
        faults_q <= faults;
      end
    end
  end

  // command fields; read only after the beat that writes them
  always_ff @(posedge clk_i) begin
    if (beat && state_q == StHeader) begin
      opcode_q <= header.opcode;
      cmd_id_q <= header.cmd_id;
      family_q <= (header_kind == KindAclWrite) ? header_acl.family : header_route.family;
      vrf_q <= header_route.vrf;
      group_q <= header_ecmp.group;
      member_count_q <= header_ecmp.count;
      length_q <= header_route.length;
      result_q <= header_route.result;
    end
    if (beat) begin
      upper_q <= next_upper;
      mask_len_q <= next_length;
    end
    if (beat && state_q == StBody && (kind_q == KindRoute || kind_q == KindHost)) begin
      if (upper_q) begin
        prefix_q[AddrWidth-1:HalfWidth] <= cmd_tdata_i;
      end else begin
        prefix_q[HalfWidth-1:0] <= cmd_tdata_i;
        if (family_q == FamIpv4) begin
          prefix_q[AddrWidth-1:HalfWidth] <= '0;
        end
      end
    end
    if (beat && state_q == StBody && kind_q == KindAclWrite && beat_q == beat_t'(2)) begin
      dst_len_q <= acl_lengths.dst_len;
    end
    // acl rule: header fields, then ports, lengths and the two prefixes
    if (beat && state_q == StHeader) begin
      acl_q <= '0;
      acl_q.remove <= (header.opcode == OpAclDelete);
      acl_q.rule <= header_acl.rule;
      if (header.opcode == OpAclWrite) begin
        acl_q.action <= header_acl.action;
        acl_q.family <= header_acl.family;
        acl_q.proto_any <= header_acl.proto_any;
        acl_q.protocol <= header_acl.protocol;
        acl_q.dscp_any <= header_acl.dscp_any;
        acl_q.dscp <= header_acl.dscp;
      end
    end
    if (beat && state_q == StBody && kind_q == KindAclWrite) begin
      case (beat_q)
        beat_t'(1): begin
          acl_q.src_port_lo <= acl_ports.src_lo;
          acl_q.src_port_hi <= acl_ports.src_hi;
          acl_q.dst_port_lo <= acl_ports.dst_lo;
          acl_q.dst_port_hi <= acl_ports.dst_hi;
        end
        beat_t'(2): begin
          acl_q.src_len <= acl_lengths.src_len;
          acl_q.dst_len <= acl_lengths.dst_len;
        end
        beat_t'(3): acl_q.src_prefix[AddrWidth-1:HalfWidth] <= cmd_tdata_i;
        beat_t'(4): acl_q.src_prefix[HalfWidth-1:0] <= cmd_tdata_i;
        beat_t'(5): acl_q.dst_prefix[AddrWidth-1:HalfWidth] <= cmd_tdata_i;
        beat_t'(6): acl_q.dst_prefix[HalfWidth-1:0] <= cmd_tdata_i;
        default: ;
      endcase
    end
    // ecmp members, four lanes a beat; lanes past the count arrive as 0
    if (beat && state_q == StHeader) begin
      members_q <= '0;
    end else if (beat && state_q == StBody && kind_q == KindEcmp) begin
      for (int unsigned lane = 0; lane < MembersPerBeat; lane++) begin
        members_q[MembersPerBeat * LaneIndexWidth'(beat_q - beat_t'(1)) + lane] <=
            cmd_tdata_i[MemberFieldWidth*lane+:NextHopWidth];
      end
    end
    if (complete) begin
      cpl_detail_q <= complete_detail;
      cpl_status_q <= complete_status;
      cpl_cmd_id_q <= (state_q == StHeader) ? header.cmd_id : cmd_id_q;
      cpl_opcode_q <= (state_q == StHeader) ? header.opcode : opcode_e'(opcode_q);
    end
  end

  // route and host commands share one record
  assign command.opcode = opcode_e'(opcode_q);
  assign command.cmd_id = cmd_id_q;
  assign command.family = family_q;
  assign command.vrf = vrf_q;
  assign command.length = length_q;
  assign command.result = result_q;
  assign command.prefix = prefix_q;

  assign route_valid_o = (state_q == StIssue) && (kind_q == KindRoute);
  assign route_o = command;
  assign host_valid_o = (state_q == StIssue) && (kind_q == KindHost);
  assign host_o = command;
  assign acl_valid_o = (state_q == StIssue) && (kind_q inside {KindAclWrite, KindAclDelete});
  assign acl_o = acl_q;
  assign ecmp_valid_o = (state_q == StIssue) && (kind_q == KindEcmp);
  assign ecmp_o.group = group_q;
  assign ecmp_o.count = member_count_q;
  assign ecmp_o.members = members_q;

  always_comb begin
    completion = '0;
    completion.detail = cpl_detail_q;
    completion.status = cpl_status_q;
    completion.cmd_id = cpl_cmd_id_q;
    completion.opcode = cpl_opcode_q;
  end

  assign cpl_tvalid_o = cpl_valid_q;
  assign cpl_tdata_o = completion;
  assign cpl_tlast_o = 1'b1;
  assign cpl_event_o = cpl_event_q;
  assign cpl_event_status_o = cpl_status_q;
  assign busy_o = (state_q != StHeader) || cpl_valid_q;

  // handshakes
  // A command sender may lower cmd_tvalid_i before its transfer, so no hold is asserted on it.
  `PNJ_ASSERT(cpl_hold_a, cpl_tvalid_o && !cpl_tready_i |=> cpl_tvalid_o && $stable(cpl_tdata_o))
  `PNJ_ASSERT(route_hold_a, route_valid_o && !route_ready_i |=> route_valid_o && $stable(route_o))
  `PNJ_ASSUME_NEVER(route_done_unexpected_a,
                    route_done_i && !(state_q == StWait || (state_q == StIssue && route_ready_i)))
  `PNJ_ASSERT(host_hold_a, host_valid_o && !host_ready_i |=> host_valid_o && $stable(host_o))
  `PNJ_ASSUME_NEVER(host_done_unexpected_a,
                    host_done_i && !(state_q == StWait || (state_q == StIssue && host_ready_i)))
  `PNJ_ASSUME_NEVER(done_of_other_kind_a,
                    (route_done_i && kind_q != KindRoute) || (host_done_i && kind_q != KindHost))
  `PNJ_ASSERT(acl_hold_a, acl_valid_o && !acl_ready_i |=> acl_valid_o && $stable(acl_o))
  `PNJ_ASSERT(ecmp_hold_a, ecmp_valid_o && !ecmp_ready_i |=> ecmp_valid_o && $stable(ecmp_o))
  `PNJ_ASSUME_NEVER(acl_done_unexpected_a, acl_done_i && !(kind_q inside {KindAclWrite, KindAclDelete}
                    && (state_q == StWait || (state_q == StIssue && acl_ready_i))))
  `PNJ_ASSUME_NEVER(ecmp_done_unexpected_a, ecmp_done_i && !(kind_q == KindEcmp
                    && (state_q == StWait || (state_q == StIssue && ecmp_ready_i))))
  `PNJ_ASSERT(issue_kind_a, state_q == StIssue |-> kind_q != KindUnknown)
  `PNJ_ASSERT(one_updater_a, $onehot0({route_valid_o, host_valid_o, acl_valid_o, ecmp_valid_o}))
  `PNJ_ASSUME_NEVER(beat_during_completion_a, beat && cpl_valid_q)
  `PNJ_ASSUME_NEVER(completion_overrun_a, complete && cpl_valid_q)
  `PNJ_ASSUME_NEVER(beat_before_sweep_a, beat && !sweep_done_i)
  `PNJ_ASSERT(event_with_completion_a, cpl_event_o |-> cpl_tvalid_o)
  `PNJ_ASSERT(body_beat_bound_a, state_q == StBody |-> beat_q <= last_q && beat_q != '0)

endmodule
