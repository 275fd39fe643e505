module tb;
  import pnj_pkg::*;
  import pnj_unit_pkg::*;

  localparam int unsigned RandomCommands = 4000;
  localparam int unsigned WatchdogCycles = 5000;
  localparam int unsigned MaxErrorsShown = 10;
  localparam int unsigned NumReasonCodes = 9;
  localparam int unsigned MaxCycles = 1_000_000;
  localparam int unsigned Ipv6Lengths[7] = '{0, 1, 63, 64, 65, 100, 127};
  localparam int unsigned MemberCounts[8] = '{0, 1, 3, 4, 5, 8, 63, 64};

  // command classes of the model
  localparam int KindNone = -1;
  localparam int KindRoute = 0;
  localparam int KindHost = 1;
  localparam int KindAclWrite = 2;
  localparam int KindAclDelete = 3;
  localparam int KindEcmp = 4;

  // the linter misses member uses through class handles, and the class is local to the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  class command;
    logic        [63:0] beats         [$];
    int unsigned        sent;
    bit                 issued;
    bit                 answered;
    status_e            answer_status;
    logic        [ 7:0] answer_detail;
    reason_e            intended;
    reason_e            modeled;
    bit                 intent_known;
    string              label;
    bit                 to_updater;
    bit                 to_host;
    bit                 to_side;
    bit                 to_acl;
    status_e            status;
    logic        [ 7:0] detail;
    route_cmd_t         route_cmd;
    acl_cmd_t           acl_cmd;
    ecmp_cmd_t          ecmp_cmd;

    function new(input string name, input reason_e reason);
      label = name;
      intended = reason;
      intent_known = 1'b1;
      sent = 0;
      issued = 1'b0;
      answered = 1'b0;
    endfunction
    static logic [15:0] next_id;

    // random fields
    static function logic [63:0] random64();
      return {$urandom, $urandom};
    endfunction

    static function logic [127:0] random128();
      return {$urandom, $urandom, $urandom, $urandom};
    endfunction

    // address bits past the length cleared, counted from the address MSB
    static function logic [127:0] cut_prefix(input logic [127:0] address, input bit ipv6,
                                             input int unsigned length);
      int unsigned width;
      width = ipv6 ? 128 : 32;
      if (!ipv6) address[127:32] = '0;
      for (int unsigned position = 0; position < width; position++) begin
        if (position >= length) address[width-1-position] = 1'b0;
      end
      return address;
    endfunction

    static function logic [63:0] header(input logic [7:0] opcode, input logic [39:0] body);
      logic [63:0] word;
      word = {opcode, next_id, body};
      next_id++;
      return word;
    endfunction

    // command builders: every field at its bit position of the command format
    static function command route(input string name, input reason_e meant, input logic [7:0] opcode,
                                  input bit ipv6, input int unsigned length);
      command c;
      logic [127:0] prefix;
      logic [14:0] result;
      c = new(name, meant);
      if (opcode == 8'h02 || opcode == 8'h04) result = '0;
      else if (urandom_chance(30)) result = {1'b1, 4'd0, 10'($urandom)};
      else result = {1'b0, 14'($urandom)};
      prefix = cut_prefix(random128(), ipv6, length);
      c.beats.push_back(header(opcode, {ipv6, 12'($urandom), 8'(length), 4'd0, result}));
      if (ipv6) c.beats.push_back(prefix[127:64]);
      c.beats.push_back(prefix[63:0]);
      return c;
    endfunction

    static function command acl(input string name, input reason_e meant, input bit ipv6,
                                input int unsigned src_length, input int unsigned dst_length);
      command c;
      logic [15:0] src_lo, src_hi, dst_lo, dst_hi;
      logic [39:0] body;
      logic [127:0] src_prefix, dst_prefix;
      c = new(name, meant);
      src_lo = 16'($urandom);
      src_hi = 16'($urandom_range(32'(src_lo), 65535));
      dst_lo = 16'($urandom);
      dst_hi = 16'($urandom_range(32'(dst_lo), 65535));
      src_prefix = cut_prefix(random128(), ipv6, src_length);
      dst_prefix = cut_prefix(random128(), ipv6, dst_length);
      body = {
        10'($urandom),
        8'($urandom),
        ipv6,
        1'($urandom),
        8'($urandom),
        1'($urandom),
        6'($urandom),
        5'd0
      };
      c.beats.push_back(header(8'h05, body));
      c.beats.push_back({src_lo, src_hi, dst_lo, dst_hi});
      c.beats.push_back({48'd0, 8'(src_length), 8'(dst_length)});
      c.beats.push_back(src_prefix[127:64]);
      c.beats.push_back(src_prefix[63:0]);
      c.beats.push_back(dst_prefix[127:64]);
      c.beats.push_back(dst_prefix[63:0]);
      return c;
    endfunction

    static function command acl_delete(input string name, input reason_e meant);
      command c;
      c = new(name, meant);
      c.beats.push_back(header(8'h06, {10'($urandom), 30'd0}));
      return c;
    endfunction

    static function command ecmp(input string name, input reason_e meant, input int unsigned count);
      command c;
      logic [63:0] word;
      c = new(name, meant);
      c.beats.push_back(header(8'h07, {10'($urandom), 7'(count), 23'd0}));
      word = '0;
      for (int unsigned member = 0; member < count; member++) begin
        word[16*(member%4)+:16] = {2'b00, 14'($urandom)};
        if (member % 4 == 3 || member == count - 1) begin
          c.beats.push_back(word);
          word = '0;
        end
      end
      return c;
    endfunction

    static function command raw(input string name, input reason_e meant, input logic [7:0] opcode,
                                input int unsigned length);
      command c;
      c = new(name, meant);
      c.beats.push_back(header(opcode, 40'(random64())));
      for (int unsigned index = 1; index < length; index++) c.beats.push_back(random64());
      return c;
    endfunction

    // model of the command checks, written from the command format

    static function int flag(input reason_e reason);
      return 1 << int'(reason);
    endfunction

    static function int lowest_reason(input int faults);
      for (int code = 1; code < NumReasonCodes; code++) begin
        if (((faults >> code) & 1) != 0) return code;
      end
      return 0;
    endfunction

    // faults of a 64-bit address beat: half 0 holds address bits 0..63 from the MSB
    static function int address_faults(input bit ipv6, input int unsigned length,
                                       input int unsigned half, input logic [63:0] data);
      int faults;
      faults = '0;
      if (!ipv6) begin
        if (half == 0) begin
          if (data != 0) faults |= flag(ReasonReserved);
        end else begin
          if (data[63:32] != 0) faults |= flag(ReasonReserved);
          for (int unsigned position = 0; position < 32; position++) begin
            if (position >= length && data[31-position]) faults |= flag(ReasonHostBits);
          end
        end
      end else begin
        for (int unsigned position = 0; position < 64; position++) begin
          if (64 * half + position >= length && data[63-position]) faults |= flag(ReasonHostBits);
        end
      end
      return faults;
    endfunction

    function void evaluate();
      logic [63:0] head;
      int kind;
      int expected;
      int count;
      int reason;
      int received;
      bit ipv6;
      int unsigned length;
      int unsigned src_length;
      int unsigned dst_length;
      int unsigned max_length;
      int faults;

      head = beats[0];
      received = beats.size();
      case (head[63:56])
        8'h01, 8'h02: kind = KindRoute;
        8'h03, 8'h04: kind = KindHost;
        8'h05: kind = KindAclWrite;
        8'h06: kind = KindAclDelete;
        8'h07: kind = KindEcmp;
        default: kind = KindNone;
      endcase
      ipv6 = (kind == KindAclWrite) ? head[21] : head[39];
      length = 32'(head[26:19]);
      count = int'(head[29:23]);
      max_length = ipv6 ? 128 : 32;
      src_length = (received > 2) ? 32'(beats[2][15:8]) : 0;
      dst_length = (received > 2) ? 32'(beats[2][7:0]) : 0;
      case (kind)
        KindRoute, KindHost: expected = ipv6 ? 3 : 2;
        KindAclWrite: expected = 7;
        KindEcmp: expected = 1 + (count + 3) / 4;
        default: expected = 1;
      endcase

      // every beat that arrives within the expected count is checked, and the lowest code is
      // reported; an unknown opcode or a count over 64 leaves only the header checks
      faults = '0;
      if (kind == KindNone) faults |= flag(ReasonOpcode);
      if (kind == KindEcmp && count > 64) expected = 1;
      for (int beat = 0; beat < received && beat < expected && kind != KindNone; beat++) begin
        logic [63:0] data;
        data = beats[beat];
        if (beat == 0) begin
          case (kind)
            KindRoute: begin
              if (length > (ipv6 ? 127 : 32)) faults |= flag(ReasonLength);
              if (head[18:15] != 0) faults |= flag(ReasonReserved);
              if (head[63:56] == 8'h02 && head[14:0] != 0) faults |= flag(ReasonReserved);
              if (head[63:56] == 8'h01 && head[14] && head[13:10] != 0) faults |= flag(ReasonIndex);
            end
            KindHost: begin
              if (length != max_length) faults |= flag(ReasonLength);
              if (head[18:15] != 0) faults |= flag(ReasonReserved);
              if (head[63:56] == 8'h04 && head[14:0] != 0) faults |= flag(ReasonReserved);
              if (head[63:56] == 8'h03 && head[14] && head[13:10] != 0) faults |= flag(ReasonIndex);
            end
            KindAclWrite:  if (head[4:0] != 0) faults |= flag(ReasonReserved);
            KindAclDelete: if (head[29:0] != 0) faults |= flag(ReasonReserved);
            default: begin
              if (count > 64) faults |= flag(ReasonCount);
              if (head[22:0] != 0) faults |= flag(ReasonReserved);
            end
          endcase
        end else begin
          case (kind)
            KindRoute, KindHost: begin
              faults |= address_faults(ipv6, length, ipv6 ? beat - 1 : 1, data);
            end
            KindAclWrite: begin
              if (beat == 1) begin
                if (data[63:48] > data[47:32] || data[31:16] > data[15:0]) begin
                  faults |= flag(ReasonPortRange);
                end
              end else if (beat == 2) begin
                if (data[63:16] != 0) faults |= flag(ReasonReserved);
                if (src_length > max_length || dst_length > max_length) begin
                  faults |= flag(ReasonLength);
                end
              end else begin
                faults |= address_faults(ipv6, (beat <= 4) ? src_length : dst_length,
                                         (beat % 2 == 1) ? 0 : 1, data);
              end
            end
            default: begin
              for (int slot = 0; slot < 4; slot++) begin
                logic [15:0] field;
                field = data[16*slot+:16];
                if (4 * (beat - 1) + slot < count) begin
                  if (field[15:14] != 0) faults |= flag(ReasonReserved);
                end else if (field != 0) begin
                  faults |= flag(ReasonReserved);
                end
              end
            end
          endcase
        end
      end
      if (kind != KindNone && !(kind == KindEcmp && count > 64) && received != expected) begin
        faults |= flag(ReasonBeats);
      end
      reason = lowest_reason(faults);

      to_updater = 1'b0;
      to_side = 1'b0;
      to_host = (kind == KindHost);
      to_acl = (kind == KindAclWrite || kind == KindAclDelete);
      detail = 8'(reason);
      if (reason != 0) begin
        status = StatusMalformed;
      end else if (kind == KindRoute || kind == KindHost) begin
        to_updater = 1'b1;
        status = StatusOk;
      end else begin
        to_side = (kind != KindNone);
        status = StatusOk;
      end
      route_cmd.opcode = opcode_e'(head[63:56]);
      route_cmd.cmd_id = head[55:40];
      route_cmd.family = family_e'(head[39]);
      route_cmd.vrf = head[38:27];
      route_cmd.length = head[26:19];
      route_cmd.result = head[14:0];
      if (received >= expected && (kind == KindRoute || kind == KindHost)) begin
        route_cmd.prefix = ipv6 ? {beats[1], beats[2]} : {64'd0, beats[1]};
      end else begin
        route_cmd.prefix = '0;
      end

      // acl and ecmp records as the beats give them, for a command without fault
      acl_cmd = '0;
      ecmp_cmd = '0;
      if (reason == 0 && kind == KindAclWrite) begin
        acl_cmd.rule = head[39:30];
        acl_cmd.action = head[29:22];
        acl_cmd.family = family_e'(head[21]);
        acl_cmd.proto_any = head[20];
        acl_cmd.protocol = head[19:12];
        acl_cmd.dscp_any = head[11];
        acl_cmd.dscp = head[10:5];
        acl_cmd.src_port_lo = beats[1][63:48];
        acl_cmd.src_port_hi = beats[1][47:32];
        acl_cmd.dst_port_lo = beats[1][31:16];
        acl_cmd.dst_port_hi = beats[1][15:0];
        acl_cmd.src_len = beats[2][15:8];
        acl_cmd.dst_len = beats[2][7:0];
        acl_cmd.src_prefix = {beats[3], beats[4]};
        acl_cmd.dst_prefix = {beats[5], beats[6]};
      end
      if (reason == 0 && kind == KindAclDelete) begin
        acl_cmd.remove = 1'b1;
        acl_cmd.rule = head[39:30];
      end
      if (reason == 0 && kind == KindEcmp) begin
        ecmp_cmd.group = head[39:30];
        ecmp_cmd.count = 7'(count);
        for (int member = 0; member < count; member++) begin
          ecmp_cmd.members[member] = beats[1+member/4][16*(member%4)+:14];
        end
      end
      modeled = reason_e'(reason);
    endfunction

    // a delete carries only its rule index
    function bit acl_matches(input acl_cmd_t seen);
      if (acl_cmd.remove) return seen.remove === 1'b1 && seen.rule === acl_cmd.rule;
      return seen === acl_cmd;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  logic               clk;
  // rst_n resets the unit and disables its assertions
  /* verilator lint_off SYNCASYNCNET */
  logic               rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic               sweep_done;
  logic               cmd_tvalid;
  logic               cmd_tready;
  logic        [63:0] cmd_tdata;
  logic               cmd_tlast;
  logic               cpl_tvalid;
  logic               cpl_tready;
  logic        [63:0] cpl_tdata;
  logic               cpl_tlast;
  logic               route_valid;
  logic               route_ready;
  route_cmd_t         route;
  logic               route_done;
  status_e            route_status;
  logic        [ 7:0] route_detail;
  logic               host_valid;
  logic               host_ready;
  route_cmd_t         host;
  logic               host_done;
  status_e            host_status;
  logic        [ 7:0] host_detail;
  logic               cpl_event;
  status_e            cpl_event_status;
  logic               busy;

  logic               acl_valid;
  logic               acl_ready;
  acl_cmd_t           acl;
  logic               acl_done;
  status_e            acl_status;
  logic        [ 7:0] acl_detail;
  logic               ecmp_valid;
  logic               ecmp_ready;
  ecmp_cmd_t          ecmp;
  logic               ecmp_done;
  status_e            ecmp_status;
  logic        [ 7:0] ecmp_detail;

  int unsigned        seed;
  int unsigned        cycle;
  int unsigned        idle_cycles;
  int unsigned        errors;
  string              first_error;
  command             pending                 [             $];
  command             inflight                [             $];
  command             current;
  int unsigned        next_beat;
  bit                 beat_taken;
  int unsigned        phase;
  int unsigned        generated;

  // traffic knobs, changed now and then
  int unsigned        gap_percent;
  int unsigned        cpl_ready_percent;
  int unsigned        route_ready_percent;
  int unsigned        max_answer_delay;

  // updater stub, standing in for each kind of updater in turn
  bit                 stub_busy;
  int                 stub_kind;
  int unsigned        stub_wait;
  bit                 stub_start;
  bit                 stub_finish;
  bit                 answer_now;

  // completion monitor
  bit                 cpl_seen;
  logic        [63:0] cpl_last;

  // reset schedule
  int unsigned        reset_countdown;
  int unsigned        reset_hold;
  int unsigned        sweep_countdown;
  bit                 first_cycle;

  // coverage
  int unsigned        reasons_seen            [NumReasonCodes];
  int unsigned        unsupported_seen        [             8];
  int unsigned        answered_seen;
  int unsigned        same_cycle_answers;
  int unsigned        host_answers;
  int unsigned        same_cycle_host_answers;
  int unsigned        resets_in_command;
  int unsigned        resets_in_execute;
  int unsigned        first_cycle_headers;
  int unsigned        stalled_completions;
  int unsigned        completions;
  int unsigned        side_records            [KindAclWrite:KindEcmp];
  int unsigned        side_same_cycle         [KindAclWrite:KindEcmp];
  int unsigned        side_waits              [KindAclWrite:KindEcmp];

  pnj_update_decode u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .sweep_done_i      (sweep_done),
      .cmd_tvalid_i      (cmd_tvalid),
      .cmd_tready_o      (cmd_tready),
      .cmd_tdata_i       (cmd_tdata),
      .cmd_tlast_i       (cmd_tlast),
      .cpl_tvalid_o      (cpl_tvalid),
      .cpl_tready_i      (cpl_tready),
      .cpl_tdata_o       (cpl_tdata),
      .cpl_tlast_o       (cpl_tlast),
      .route_valid_o     (route_valid),
      .route_ready_i     (route_ready),
      .route_o           (route),
      .route_done_i      (route_done),
      .route_status_i    (route_status),
      .route_detail_i    (route_detail),
      .host_valid_o      (host_valid),
      .host_ready_i      (host_ready),
      .host_o            (host),
      .host_done_i       (host_done),
      .host_status_i     (host_status),
      .host_detail_i     (host_detail),
      .acl_valid_o       (acl_valid),
      .acl_ready_i       (acl_ready),
      .acl_o             (acl),
      .acl_done_i        (acl_done),
      .acl_status_i      (acl_status),
      .acl_detail_i      (acl_detail),
      .ecmp_valid_o      (ecmp_valid),
      .ecmp_ready_i      (ecmp_ready),
      .ecmp_o            (ecmp),
      .ecmp_done_i       (ecmp_done),
      .ecmp_status_i     (ecmp_status),
      .ecmp_detail_i     (ecmp_detail),
      .cpl_event_o       (cpl_event),
      .cpl_event_status_o(cpl_event_status),
      .busy_o            (busy)
  );

  function automatic void fail(input string message);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", cycle, message);
    if (errors < MaxErrorsShown) $display("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  task automatic add(input command c);
    c.evaluate();
    if (c.intent_known && c.intended != c.modeled) begin
      fail($sformatf("%s: model gives reason %0d, case meant %0d", c.label, c.modeled, c.intended));
    end
    pending.push_back(c);
  endtask

  // every opcode and every check, one case each, then the order of checks
  task automatic add_directed();
    command c;
    for (int unsigned length = 0; length <= 32; length += 8) begin
      add(command::route("route add ipv4", ReasonNone, 8'h01, 1'b0, length));
    end
    add(command::route("route add ipv4 /1", ReasonNone, 8'h01, 1'b0, 1));
    add(command::route("route add ipv4 /31", ReasonNone, 8'h01, 1'b0, 31));
    foreach (Ipv6Lengths[i])
      add(command::route("route add ipv6", ReasonNone, 8'h01, 1'b1, Ipv6Lengths[i]));
    add(command::route("route delete ipv4", ReasonNone, 8'h02, 1'b0, 24));
    add(command::route("route delete ipv6", ReasonNone, 8'h02, 1'b1, 48));
    add(command::route("route delete ipv4 /0", ReasonNone, 8'h02, 1'b0, 0));
    add(command::route("host add ipv4", ReasonNone, 8'h03, 1'b0, 32));
    add(command::route("host add ipv6", ReasonNone, 8'h03, 1'b1, 128));
    add(command::route("host delete ipv4", ReasonNone, 8'h04, 1'b0, 32));
    add(command::route("host delete ipv6", ReasonNone, 8'h04, 1'b1, 128));
    add(command::acl("acl write ipv4", ReasonNone, 1'b0, 0, 32));
    add(command::acl("acl write ipv4", ReasonNone, 1'b0, 17, 24));
    add(command::acl("acl write ipv6", ReasonNone, 1'b1, 128, 0));
    add(command::acl("acl write ipv6", ReasonNone, 1'b1, 64, 65));
    add(command::acl_delete("acl delete", ReasonNone));
    foreach (MemberCounts[i]) add(command::ecmp("ecmp write", ReasonNone, MemberCounts[i]));

    // unknown opcodes
    add(command::raw("opcode 0x00", ReasonOpcode, 8'h00, 1));
    add(command::raw("opcode 0x08", ReasonOpcode, 8'h08, 1));
    add(command::raw("opcode 0xff", ReasonOpcode, 8'hff, 4));
    add(command::raw("opcode 0x80", ReasonOpcode, 8'h80, 9));

    // tlast early
    c = command::route("route ipv4 header only", ReasonBeats, 8'h01, 1'b0, 8);
    void'(c.beats.pop_back());
    add(c);
    c = command::route("route ipv6 two beats", ReasonBeats, 8'h01, 1'b1, 8);
    void'(c.beats.pop_back());
    add(c);
    c = command::route("host ipv6 header only", ReasonBeats, 8'h03, 1'b1, 128);
    c.beats = c.beats[0:0];
    add(c);
    c = command::acl("acl write six beats", ReasonBeats, 1'b0, 8, 8);
    void'(c.beats.pop_back());
    add(c);
    c = command::acl("acl write header only", ReasonBeats, 1'b1, 8, 8);
    c.beats = c.beats[0:0];
    add(c);
    c = command::ecmp("ecmp 9 members in two beats", ReasonBeats, 9);
    void'(c.beats.pop_back());
    add(c);

    // tlast late
    c = command::route("route ipv4 three beats", ReasonBeats, 8'h01, 1'b0, 8);
    c.beats.push_back(command::random64());
    add(c);
    c = command::route("route ipv6 twelve beats", ReasonBeats, 8'h02, 1'b1, 8);
    repeat (9) c.beats.push_back(command::random64());
    add(c);
    c = command::acl_delete("acl delete two beats", ReasonBeats);
    c.beats.push_back(64'd0);
    add(c);
    c = command::ecmp("ecmp empty group two beats", ReasonBeats, 0);
    c.beats.push_back(64'd0);
    add(c);
    c = command::ecmp("ecmp 4 members three beats", ReasonBeats, 4);
    c.beats.push_back(64'd0);
    add(c);
    c = command::acl("acl write eight beats", ReasonBeats, 1'b1, 8, 8);
    c.beats.push_back(64'd0);
    add(c);

    // lengths
    add(command::route("route ipv4 /33", ReasonLength, 8'h01, 1'b0, 33));
    add(command::route("route ipv6 /128", ReasonLength, 8'h01, 1'b1, 128));
    add(command::route("route ipv6 /255", ReasonLength, 8'h02, 1'b1, 255));
    add(command::route("route ipv4 /200", ReasonLength, 8'h02, 1'b0, 200));
    add(command::route("host ipv4 /31", ReasonLength, 8'h03, 1'b0, 31));
    add(command::route("host ipv4 /33", ReasonLength, 8'h04, 1'b0, 33));
    add(command::route("host ipv6 /127", ReasonLength, 8'h03, 1'b1, 127));
    add(command::route("host ipv6 /0", ReasonLength, 8'h04, 1'b1, 0));
    c = command::acl("acl ipv4 source /33", ReasonLength, 1'b0, 32, 8);
    c.beats[2][15:8] = 8'd33;
    add(c);
    c = command::acl("acl ipv6 destination /129", ReasonLength, 1'b1, 8, 128);
    c.beats[2][7:0] = 8'd129;
    add(c);

    // host bits
    c = command::route("route ipv4 /24 host bit", ReasonHostBits, 8'h01, 1'b0, 24);
    c.beats[1][0] = 1'b1;
    add(c);
    c = command::route("route ipv4 /0 host bit", ReasonHostBits, 8'h01, 1'b0, 0);
    c.beats[1][31] = 1'b1;
    add(c);
    c = command::route("route ipv6 /64 low half", ReasonHostBits, 8'h01, 1'b1, 64);
    c.beats[2][63] = 1'b1;
    add(c);
    c = command::route("route ipv6 /32 high half", ReasonHostBits, 8'h02, 1'b1, 32);
    c.beats[1][31] = 1'b1;
    add(c);
    c = command::route("route ipv6 /127 last bit", ReasonHostBits, 8'h01, 1'b1, 127);
    c.beats[2][0] = 1'b1;
    add(c);
    c = command::acl("acl ipv4 source host bit", ReasonHostBits, 1'b0, 20, 8);
    c.beats[4][5] = 1'b1;
    add(c);
    c = command::acl("acl ipv6 destination host bit", ReasonHostBits, 1'b1, 0, 100);
    c.beats[6][20] = 1'b1;
    add(c);
    c = command::acl("acl ipv6 source /0 host bit", ReasonHostBits, 1'b1, 0, 0);
    c.beats[3][63] = 1'b1;
    add(c);

    // reserved bits
    c = command::route("route header reserved", ReasonReserved, 8'h01, 1'b0, 8);
    c.beats[0][16] = 1'b1;
    add(c);
    c = command::route("route ipv4 upper bits", ReasonReserved, 8'h01, 1'b0, 32);
    c.beats[1][40] = 1'b1;
    add(c);
    c = command::route("route delete result", ReasonReserved, 8'h02, 1'b1, 16);
    c.beats[0][3] = 1'b1;
    add(c);
    c = command::route("host delete result", ReasonReserved, 8'h04, 1'b0, 32);
    c.beats[0][14] = 1'b1;
    add(c);
    c = command::route("host ipv4 upper bits", ReasonReserved, 8'h03, 1'b0, 32);
    c.beats[1][63] = 1'b1;
    add(c);
    c = command::acl("acl header reserved", ReasonReserved, 1'b0, 8, 8);
    c.beats[0][0] = 1'b1;
    add(c);
    c = command::acl("acl length beat reserved", ReasonReserved, 1'b1, 8, 8);
    c.beats[2][63] = 1'b1;
    add(c);
    c = command::acl("acl ipv4 source upper beat", ReasonReserved, 1'b0, 8, 8);
    c.beats[3][0] = 1'b1;
    add(c);
    c = command::acl("acl ipv4 destination upper bits", ReasonReserved, 1'b0, 8, 8);
    c.beats[6][32] = 1'b1;
    add(c);
    c = command::acl_delete("acl delete reserved", ReasonReserved);
    c.beats[0][0] = 1'b1;
    add(c);
    c = command::ecmp("ecmp header reserved", ReasonReserved, 4);
    c.beats[0][22] = 1'b1;
    add(c);
    c = command::ecmp("ecmp member bit 14", ReasonReserved, 6);
    c.beats[2][30] = 1'b1;
    add(c);
    c = command::route("route header reserved bit 15", ReasonReserved, 8'h02, 1'b1, 8);
    c.beats[0][15] = 1'b1;
    add(c);
    c = command::route("route header reserved bit 18", ReasonReserved, 8'h01, 1'b0, 8);
    c.beats[0][18] = 1'b1;
    add(c);
    c = command::route("route ipv4 bit 32", ReasonReserved, 8'h02, 1'b0, 32);
    c.beats[1][32] = 1'b1;
    add(c);
    c = command::acl("acl header reserved bit 4", ReasonReserved, 1'b1, 8, 8);
    c.beats[0][4] = 1'b1;
    add(c);
    c = command::acl("acl length beat bit 16", ReasonReserved, 1'b0, 8, 8);
    c.beats[2][16] = 1'b1;
    add(c);
    c = command::acl_delete("acl delete bit 29", ReasonReserved);
    c.beats[0][29] = 1'b1;
    add(c);
    c = command::ecmp("ecmp header reserved bit 0", ReasonReserved, 1);
    c.beats[0][0] = 1'b1;
    add(c);
    c = command::ecmp("ecmp member bit 15", ReasonReserved, 1);
    c.beats[1][15] = 1'b1;
    add(c);
    c = command::ecmp("ecmp field past the count", ReasonReserved, 5);
    c.beats[2][16] = 1'b1;
    add(c);

    // counts
    c = command::ecmp("ecmp 65 members", ReasonCount, 65);
    add(c);
    c = command::ecmp("ecmp 127 members", ReasonCount, 127);
    add(c);
    c = command::ecmp("ecmp 100 members header only", ReasonCount, 100);
    c.beats = c.beats[0:0];
    add(c);

    // port ranges
    c = command::acl("acl source range", ReasonPortRange, 1'b0, 8, 8);
    c.beats[1][63:32] = {16'd81, 16'd80};
    add(c);
    c = command::acl("acl destination range", ReasonPortRange, 1'b1, 8, 8);
    c.beats[1][31:0] = {16'hffff, 16'h0000};
    add(c);

    // group index
    c = command::route("route add group 1024", ReasonIndex, 8'h01, 1'b0, 16);
    c.beats[0][14:0] = {1'b1, 14'd1024};
    add(c);
    c = command::route("host add group 0x3fff", ReasonIndex, 8'h03, 1'b1, 128);
    c.beats[0][14:0] = {1'b1, 14'h3fff};
    add(c);
    c = command::route("route add group 1023", ReasonNone, 8'h01, 1'b1, 64);
    c.beats[0][14:0] = {1'b1, 14'd1023};
    add(c);
    c = command::route("route add next hop 0x3fff", ReasonNone, 8'h01, 1'b0, 8);
    c.beats[0][14:0] = {1'b0, 14'h3fff};
    add(c);
    c = command::route("host add next hop 0x2000", ReasonNone, 8'h03, 1'b0, 32);
    c.beats[0][14:0] = {1'b0, 14'h2000};
    add(c);

    // several faults: the lowest reason code of the command wins, whichever beat it is in
    c = command::route("length and early tlast", ReasonBeats, 8'h01, 1'b0, 40);
    c.beats = c.beats[0:0];
    add(c);
    c = command::route("length and reserved", ReasonLength, 8'h01, 1'b1, 200);
    c.beats[0][15] = 1'b1;
    add(c);
    c = command::route("host bit then late tlast", ReasonBeats, 8'h01, 1'b1, 4);
    c.beats[1][0] = 1'b1;
    c.beats.push_back(64'd1);
    add(c);
    c = command::acl("port range then length", ReasonLength, 1'b0, 8, 8);
    c.beats[1][31:0] = {16'd2, 16'd1};
    c.beats[2][7:0] = 8'd99;
    add(c);
    c = command::ecmp("count and reserved", ReasonReserved, 70);
    c.beats[0][0] = 1'b1;
    add(c);
    c = command::route("index then host bit", ReasonHostBits, 8'h01, 1'b0, 8);
    c.beats[0][14:10] = 5'b10001;
    c.beats[1][0] = 1'b1;
    add(c);
    c = command::route("reserved then host bit in beat 2", ReasonHostBits, 8'h01, 1'b1, 70);
    c.beats[0][17] = 1'b1;
    c.beats[2][0] = 1'b1;
    add(c);
    c = command::route("index then early tlast", ReasonBeats, 8'h03, 1'b1, 128);
    c.beats[0][14:10] = 5'b11000;
    void'(c.beats.pop_back());
    add(c);
    c = command::acl("reserved header then source host bit", ReasonHostBits, 1'b0, 8, 8);
    c.beats[0][1] = 1'b1;
    c.beats[4][0] = 1'b1;
    add(c);
    c = command::ecmp("member reserved then late tlast", ReasonBeats, 5);
    c.beats[1][15] = 1'b1;
    c.beats.push_back(64'd0);
    add(c);
    c = command::ecmp("count over 64 and late tlast", ReasonCount, 65);
    repeat (3) c.beats.push_back(64'd0);
    add(c);
    c = command::ecmp("count over 64 and early tlast", ReasonCount, 90);
    c.beats = c.beats[0:3];
    add(c);
  endtask

  // a valid command, then random damage for about half of them
  task automatic add_random();
    command c;
    int unsigned pick;
    pick = $urandom_range(0, 11);
    case (pick)
      0, 1, 2:
      c = command::route(
          "random route",
          ReasonNone,
          urandom_chance(
              50
          ) ? 8'h01 : 8'h02,
          1'($urandom),
          $urandom_range(
              0, 128)
      );
      3: begin
        c = command::route("random host", ReasonNone, urandom_chance(50) ? 8'h03 : 8'h04, 1'($urandom), 0);
        c.beats[0][26:19] = c.beats[0][39] ? 8'd128 : 8'd32;
        foreach (c.beats[i])
        if (i > 0) c.beats[i] = c.beats[0][39] ? command::random64() : {32'd0, $urandom};
      end
      4, 5:
      c = command::acl("random acl", ReasonNone, 1'($urandom), $urandom_range(0, 128),
                       $urandom_range(0, 128));
      6: c = command::acl_delete("random acl delete", ReasonNone);
      7, 8: c = command::ecmp("random ecmp", ReasonNone, $urandom_range(0, 66));
      9: c = command::raw("random opcode", ReasonNone, 8'($urandom), $urandom_range(1, 8));
      default:
      c = command::route("random route ipv4", ReasonNone, 8'h01, 1'b0, $urandom_range(0, 33));
    endcase
    c.intent_known = 1'b0;
    if (urandom_chance(50)) begin
      repeat ($urandom_range(
          1, 3
      )) begin
        int unsigned beat;
        beat = $urandom_range(0, c.beats.size() - 1);
        case ($urandom_range(
            0, 7
        ))
          0: if (c.beats.size() > 1) c.beats = c.beats[0:$urandom_range(0, c.beats.size()-2)];
          1:
          repeat ($urandom_range(
              1, 12
          ))
          c.beats.push_back(urandom_chance(50) ? 64'd0 : command::random64());
          2: begin
            logic [5:0] position;
            position = 6'($urandom);
            c.beats[beat][position] = !c.beats[beat][position];
          end
          3: c.beats[0][26:19] = 8'($urandom);
          4: c.beats[0][29:23] = 7'($urandom_range(60, 127));
          5: c.beats[beat] = command::random64();
          6: c.beats[beat][$urandom_range(0, 47)+:16] = 16'($urandom);
          default: c.beats[0][63:56] = 8'($urandom_range(0, 8));
        endcase
      end
    end
    add(c);
  endtask

  // checks of one cycle, made at the falling edge before the inputs change
  task automatic observe();
    command front;
    bit front_done;
    front = (inflight.size() != 0) ? inflight[0] : null;
    front_done = (front != null) && (front.sent == front.beats.size());

    if (busy !== (front != null))
      fail($sformatf("busy %b with %0d commands", busy, inflight.size()));
    if (cmd_tready !== (sweep_done && !front_done)) begin
      fail($sformatf("cmd_tready %b, sweep %b, command done %b", cmd_tready, sweep_done, front_done
           ));
    end
    if (route_valid !== (front_done && front.to_updater && !front.to_host && !front.issued)) begin
      fail($sformatf("route_valid %b unexpected", route_valid));
    end
    if (host_valid !== (front_done && front.to_updater && front.to_host && !front.issued)) begin
      fail($sformatf("host_valid %b unexpected", host_valid));
    end
    if (acl_valid !== (front_done && front.to_side && front.to_acl && !front.issued)) begin
      fail($sformatf("acl_valid %b unexpected", acl_valid));
    end
    if (ecmp_valid !== (front_done && front.to_side && !front.to_acl && !front.issued)) begin
      fail($sformatf("ecmp_valid %b unexpected", ecmp_valid));
    end
    if (cpl_tvalid !== (front_done && (!(front.to_updater || front.to_side) || front.answered))) begin
      fail($sformatf("cpl_tvalid %b unexpected", cpl_tvalid));
    end
    if (cpl_tvalid && cpl_tlast !== 1'b1) fail("completion without tlast");
    if (cpl_seen && cpl_tvalid && cpl_tdata !== cpl_last) fail("completion changed while waiting");
    if (cpl_event !== (cpl_tvalid && !cpl_seen))
      fail($sformatf("cpl_event %b unexpected", cpl_event));
    if (cpl_event && cpl_event_status !== status_e'(cpl_tdata[35:32])) begin
      fail("event status differs from the completion");
    end

    // command beats
    beat_taken = cmd_tvalid && cmd_tready;
    if (beat_taken) begin
      if (next_beat == 0) begin
        if (front != null) fail("header taken while a command is open");
        inflight.push_back(current);
        if (first_cycle) first_cycle_headers++;
      end
      current.sent++;
      next_beat++;
      idle_cycles = 0;
      if (next_beat == current.beats.size()) begin
        current   = null;
        next_beat = 0;
      end
    end

    // updater stubs: the route updater and the host updater, one command at a time
    if (route_valid && route_ready && front != null) begin
      if (route !== front.route_cmd) begin
        fail($sformatf("%s: route command %h, expected %h", front.label, route, front.route_cmd));
      end
      front.issued = 1'b1;
      stub_kind = KindRoute;
      if (route_done) same_cycle_answers++;
      else stub_start = 1'b1;
    end
    if (host_valid && host_ready && front != null) begin
      if (host !== front.route_cmd) begin
        fail($sformatf("%s: host command %h, expected %h", front.label, host, front.route_cmd));
      end
      front.issued = 1'b1;
      stub_kind = KindHost;
      if (host_done) same_cycle_host_answers++;
      else stub_start = 1'b1;
    end
    if (acl_valid && !acl_ready && front != null) side_waits[KindAclWrite]++;
    if (ecmp_valid && !ecmp_ready && front != null) side_waits[KindEcmp]++;
    if (acl_valid && acl_ready && front != null) begin
      if (!front.acl_matches(acl)) begin
        fail($sformatf("%s: acl record %h, expected %h", front.label, acl, front.acl_cmd));
      end
      front.issued = 1'b1;
      stub_kind = front.acl_cmd.remove ? KindAclDelete : KindAclWrite;
      side_records[stub_kind]++;
      if (acl_done) side_same_cycle[stub_kind]++;
      else stub_start = 1'b1;
    end
    if (ecmp_valid && ecmp_ready && front != null) begin
      if (ecmp !== front.ecmp_cmd) begin
        fail($sformatf("%s: ecmp record %h, expected %h", front.label, ecmp, front.ecmp_cmd));
      end
      front.issued = 1'b1;
      stub_kind = KindEcmp;
      side_records[KindEcmp]++;
      if (ecmp_done) side_same_cycle[KindEcmp]++;
      else stub_start = 1'b1;
    end
    if (acl_valid && front == null) fail("acl_valid without a command");
    if (ecmp_valid && front == null) fail("ecmp_valid without a command");
    if (acl_done) begin
      if (front == null || !front.issued || front.answered || !front.to_side || !front.to_acl) begin
        fail("acl_done without an acl command");
      end else begin
        front.answered = 1'b1;
        front.answer_status = acl_status;
        front.answer_detail = acl_detail;
      end
      stub_finish = 1'b1;
    end
    if (ecmp_done) begin
      if (front == null || !front.issued || front.answered || !front.to_side || front.to_acl) begin
        fail("ecmp_done without an ecmp command");
      end else begin
        front.answered = 1'b1;
        front.answer_status = ecmp_status;
        front.answer_detail = ecmp_detail;
      end
      stub_finish = 1'b1;
    end
    if (route_valid && front == null) fail("route_valid without a command");
    if (host_valid && front == null) fail("host_valid without a command");
    if (route_done) begin
      if (front == null || !front.issued || front.answered || front.to_host) begin
        fail("route_done without a route command");
      end else begin
        front.answered = 1'b1;
        front.answer_status = route_status;
        front.answer_detail = route_detail;
        answered_seen++;
      end
      stub_finish = 1'b1;
    end
    if (host_done) begin
      if (front == null || !front.issued || front.answered || !front.to_host) begin
        fail("host_done without a host command");
      end else begin
        front.answered = 1'b1;
        front.answer_status = host_status;
        front.answer_detail = host_detail;
        host_answers++;
      end
      stub_finish = 1'b1;
    end

    // completions
    if (cpl_tvalid && !cpl_tready) stalled_completions++;
    cpl_seen = cpl_tvalid && !cpl_tready;
    cpl_last = cpl_tdata;
    if (cpl_tvalid && cpl_tready && front != null) begin
      status_e status;
      logic [7:0] detail;
      status = (front.to_updater || front.to_side) ? front.answer_status : front.status;
      detail = (front.to_updater || front.to_side) ? front.answer_detail : front.detail;
      if (cpl_tdata[63:48] !== '0 || cpl_tdata[39:36] !== '0 || cpl_tdata[7:0] !== '0) begin
        fail("completion reserved bits set");
      end
      if (cpl_tdata[15:8] !== front.beats[0][63:56] || cpl_tdata[31:16] !== front.beats[0][55:40] ||
          cpl_tdata[35:32] !== status || cpl_tdata[47:40] !== detail) begin
        fail($sformatf(
             "%s: completion op %h id %h status %0d detail %0d, expected %h %h %0d %0d",
             front.label,
             cpl_tdata[15:8],
             cpl_tdata[31:16],
             cpl_tdata[35:32],
             cpl_tdata[47:40],
             front.beats[0][63:56],
             front.beats[0][55:40],
             status,
             detail
             ));
      end
      if (front.status == StatusMalformed) reasons_seen[4'(front.detail)]++;
      if (front.status == StatusUnsupported) unsupported_seen[front.beats[0][58:56]]++;
      void'(inflight.pop_front());
      completions++;
      idle_cycles = 0;
    end else if (cpl_tvalid && cpl_tready) begin
      fail("completion without a command");
    end
  endtask

  // inputs for the next cycle, driven just after the rising edge
  task automatic drive();
    if (cmd_tvalid && !beat_taken) begin
      // a beat on offer stays until taken
    end else if (current != null && !urandom_chance(gap_percent)) begin
      cmd_tvalid <= 1'b1;
      cmd_tdata  <= current.beats[next_beat];
      cmd_tlast  <= (next_beat == current.beats.size() - 1);
    end else begin
      cmd_tvalid <= 1'b0;
      cmd_tdata  <= command::random64();
      cmd_tlast  <= 1'($urandom);
    end
    cpl_tready   <= urandom_chance(cpl_ready_percent);
    route_ready  <= urandom_chance(route_ready_percent);
    route_status <= status_e'($urandom_range(0, 7));
    route_detail <= 8'($urandom);
    host_ready   <= urandom_chance(route_ready_percent);
    host_status  <= status_e'($urandom_range(0, 7));
    host_detail  <= 8'($urandom);
    acl_ready    <= urandom_chance(route_ready_percent);
    acl_status   <= status_e'($urandom_range(0, 7));
    acl_detail   <= 8'($urandom);
    ecmp_ready   <= urandom_chance(route_ready_percent);
    ecmp_status  <= status_e'($urandom_range(0, 7));
    ecmp_detail  <= 8'($urandom);
    answer_now = urandom_chance(25);
  endtask

  // stub state moves only after the edge, so route_done holds through the cycle
  task automatic step_stub();
    if (stub_finish) stub_busy = 1'b0;
    if (stub_busy && stub_wait != 0) stub_wait--;
    if (stub_start) begin
      stub_busy = 1'b1;
      stub_wait = $urandom_range(1, max_answer_delay);
    end
    stub_start  = 1'b0;
    stub_finish = 1'b0;
  endtask

  // a same-cycle answer follows the handshake of the cycle; a later one counts down
  always_comb begin
    route_done = 1'b0;
    host_done  = 1'b0;
    acl_done   = 1'b0;
    ecmp_done  = 1'b0;
    if (rst_n && stub_busy && stub_wait == 0) begin
      case (stub_kind)
        KindHost: host_done = 1'b1;
        KindAclWrite, KindAclDelete: acl_done = 1'b1;
        KindEcmp: ecmp_done = 1'b1;
        default: route_done = 1'b1;
      endcase
    end
    if (rst_n && !stub_busy && route_valid && route_ready && answer_now) route_done = 1'b1;
    if (rst_n && !stub_busy && host_valid && host_ready && answer_now) host_done = 1'b1;
    if (rst_n && !stub_busy && acl_valid && acl_ready && answer_now) acl_done = 1'b1;
    if (rst_n && !stub_busy && ecmp_valid && ecmp_ready && answer_now) ecmp_done = 1'b1;
  end

  task automatic start_reset();
    if (current != null && next_beat != 0) resets_in_command++;
    if (inflight.size() != 0 && inflight[0].sent == inflight[0].beats.size()) resets_in_execute++;
    rst_n <= 1'b0;
    sweep_done <= 1'b0;
    cmd_tvalid <= 1'b0;
    inflight.delete();
    current = null;
    next_beat = 0;
    stub_busy = 1'b0;
    stub_start = 1'b0;
    stub_finish = 1'b0;
    cpl_seen = 1'b0;
    reset_hold = $urandom_range(1, 4);
    sweep_countdown = urandom_chance(50) ? 0 : $urandom_range(1, 30);
  endtask

  `include "pnj_unit_clock.svh"

  initial begin
    seed = run_seed();
    void'($urandom(seed));
    cycle = 0;
    idle_cycles = 0;
    errors = 0;
    command::next_id = 16'($urandom);
    current = null;
    next_beat = 0;
    beat_taken = 1'b0;
    stub_busy = 1'b0;
    stub_wait = 0;
    cpl_seen = 1'b0;
    phase = 0;
    stub_start = 1'b0;
    stub_finish = 1'b0;
    answer_now = 1'b0;
    generated = 0;
    gap_percent = 0;
    cpl_ready_percent = 100;
    route_ready_percent = 100;
    max_answer_delay = 1;
    reset_countdown = 0;
    reset_hold = 0;
    sweep_countdown = 0;
    first_cycle = 1'b0;

    rst_n = 1'b0;
    sweep_done = 1'b0;
    cmd_tvalid = 1'b0;
    cmd_tdata = '0;
    cmd_tlast = 1'b0;
    cpl_tready = 1'b0;
    route_ready = 1'b0;
    route_status = StatusOk;
    route_detail = '0;
    host_ready = 1'b0;
    host_status = StatusOk;
    host_detail = '0;
    acl_ready = 1'b0;
    acl_status = StatusOk;
    acl_detail = '0;
    ecmp_ready = 1'b0;
    ecmp_status = StatusOk;
    ecmp_detail = '0;
    stub_kind = KindRoute;
    foreach (side_records[kind]) begin
      side_records[kind] = 0;
      side_same_cycle[kind] = 0;
      side_waits[kind] = 0;
    end
    host_answers = 0;
    same_cycle_host_answers = 0;

    // directed cases back to back without stalls, again with gaps and backpressure, then random
    add_directed();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    sweep_done = 1'b1;
    first_cycle = 1'b1;
    phase = 0;
    current = pending.pop_front();
    drive();

    forever begin
      @(negedge clk);
      if (rst_n) observe();
      @(posedge clk);
      #1;
      cycle++;
      idle_cycles++;
      first_cycle = 1'b0;
      step_stub();
      if (idle_cycles > WatchdogCycles || cycle > MaxCycles) begin
        fail($sformatf("watchdog: %0d cycles without progress, %0d in all", idle_cycles, cycle));
        break;
      end

      // phases
      if (rst_n && pending.size() == 0 && current == null && inflight.size() == 0) begin
        if (phase == 2 && generated >= RandomCommands) break;
        if (phase == 0) begin
          gap_percent = 30;
          cpl_ready_percent = 60;
          route_ready_percent = 60;
          max_answer_delay = 12;
          add_directed();
        end
        if (phase < 2) phase++;
      end
      if (phase == 2 && generated < RandomCommands && pending.size() < 4) begin
        add_random();
        generated++;
      end
      if (phase == 2 && $urandom_range(0, 199) == 0) begin
        gap_percent = urandom_chance(30) ? 0 : $urandom_range(5, 80);
        cpl_ready_percent = urandom_chance(30) ? 100 : $urandom_range(5, 95);
        route_ready_percent = urandom_chance(30) ? 100 : $urandom_range(5, 95);
        max_answer_delay = $urandom_range(1, 40);
      end

      // reset in mid-traffic, sometimes with a header waiting in the first cycle after it
      if (!rst_n) begin
        if (reset_hold != 0) reset_hold--;
        if (reset_hold == 0) begin
          rst_n <= 1'b1;
          first_cycle = 1'b1;
          sweep_done <= (sweep_countdown == 0);
          reset_countdown = $urandom_range(300, 3000);
          if (pending.size() != 0) current = pending.pop_front();
          if (current != null && urandom_chance(70)) begin
            cmd_tvalid <= 1'b1;
            cmd_tdata  <= current.beats[0];
            cmd_tlast  <= (current.beats.size() == 1);
          end
        end
        continue;
      end
      if (phase == 2) begin
        if (reset_countdown == 0) reset_countdown = $urandom_range(300, 3000);
        reset_countdown--;
        if (reset_countdown == 0) begin
          start_reset();
          continue;
        end
      end
      if (!sweep_done) begin
        if (sweep_countdown != 0) sweep_countdown--;
        if (sweep_countdown == 0) sweep_done <= 1'b1;
      end

      if (current == null && pending.size() != 0) current = pending.pop_front();
      drive();
    end

    $display(
        "seed %0d: %0d completions, %0d route answers (%0d same cycle), %0d resets in a command,",
        seed, completions, answered_seen, same_cycle_answers, resets_in_command);
    $display("  %0d host answers (%0d same cycle)", host_answers, same_cycle_host_answers);
    $display("  acl write, acl delete and ecmp records checked: %0d, %0d, %0d",
             side_records[KindAclWrite], side_records[KindAclDelete], side_records[KindEcmp]);
    $display(
        "  %0d resets while executing, %0d headers in the first cycle after reset, %0d stalled completion cycles",
        resets_in_execute, first_cycle_headers, stalled_completions);
    for (int code = 1; code < NumReasonCodes; code++) begin
      if (reasons_seen[code] == 0) fail($sformatf("reason %0d never seen", code));
    end
    for (int opcode = 1; opcode <= 7; opcode++) begin
      if (unsupported_seen[opcode] != 0)
        fail($sformatf("opcode %0d completed unsupported without its updater", opcode));
    end
    foreach (side_records[kind]) begin
      if (side_records[kind] == 0 || side_same_cycle[kind] == 0) begin
        fail($sformatf("records or same-cycle answers of command kind %0d not covered", kind));
      end
    end
    if (side_waits[KindAclWrite] == 0 || side_waits[KindEcmp] == 0) begin
      fail("acl or ecmp record never held while its updater was busy");
    end
    if (answered_seen == 0 || same_cycle_answers == 0) fail("route answers not covered");
    if (host_answers == 0 || same_cycle_host_answers == 0) fail("host answers not covered");
    if (resets_in_command == 0 || resets_in_execute == 0 || first_cycle_headers < 2) begin
      fail("resets not covered");
    end
    finish_test((errors == 0) ? "" : $sformatf("%0d errors, the first at %s", errors, first_error));
  end

endmodule
