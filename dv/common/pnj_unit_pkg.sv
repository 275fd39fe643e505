package pnj_unit_pkg;
  import pnj_pkg::*;

  // run seed
  function automatic int unsigned run_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  function automatic longint unsigned mixed_seed(int unsigned seed);
    return 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'd2654435761;
  endfunction

  // for the benches that draw from $urandom
  function automatic bit urandom_chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // xorshift numbers, the same stream in every simulator. The ACL updater bench takes bits 31:0 of
  // the state and the others bits 47:16, and the stimulus of each depends on its choice.
  class random_stream;
    longint unsigned state;
    int unsigned low_bit;

    function new(longint unsigned start = 64'h0, int unsigned low = 16);
      state = start;
      low_bit = low;
    endfunction

    function int unsigned rand32();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[low_bit+:32];
    endfunction

    function bit chance(int unsigned percent);
      return (rand32() % 100) < percent;
    endfunction

    function int unsigned pick(int unsigned low, int unsigned high);
      return low + rand32() % (high - low + 1);
    endfunction

    function logic [127:0] rand128();
      return {rand32(), rand32(), rand32(), rand32()};
    endfunction
  endclass

  // verdict, the last line of the log; Verilator ends a run at its first $error, so there the
  // verdict is printed before it
  function automatic void finish_test(string reason);
    if (reason == "") begin
      $display("TEST PASSED");
    end else begin
`ifdef VERILATOR
      $display("TEST FAILED: %s", reason);
      $error("%s", reason);
`else
      $error("%s", reason);
      $display("TEST FAILED: %s", reason);
`endif
    end
    $finish;
  endfunction

  function automatic slot_t idle_slot();
    slot_t slot = '0;
    slot.kind = SlotIdle;
    return slot;
  endfunction

  // host table entries and bucket hashes of the interface specification
  localparam int unsigned HostEntryBits = 157;

  typedef logic [HostEntryBits-1:0] host_entry_t;

  function automatic host_entry_t host_entry(bit valid, key_t key, logic [ResultWidth-1:0] result);
    return {valid, key.family, key.vrf, key.addr, result};
  endfunction

  function automatic key_t host_entry_key(host_entry_t entry);
    key_t key;
    key.vrf = entry[154:143];
    key.family = family_e'(entry[155]);
    key.addr = entry[142:15];
    return key;
  endfunction

  // one bit at a time, most significant first
  function automatic logic [15:0] host_crc16(logic [15:0] poly, key_t key);
    logic [151:0] message;
    logic [15:0] crc;
    bit feedback;
    message = {4'b0, key.vrf, 7'b0, key.family, key.addr};
    crc = 16'hFFFF;
    for (int i = 151; i >= 0; i--) begin
      feedback = crc[15] ^ message[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= poly;
    end
    return crc;
  endfunction

  function automatic int unsigned host_home(int unsigned way, key_t key, int unsigned buckets);
    longint unsigned product;
    product = longint'(host_crc16((way == 0) ? 16'h1021 : 16'h8BB7, key)) * buckets;
    return int'(product >> 16);
  endfunction

  // trie stimulus from $urandom
  typedef logic [(($bits(slot_t) + 31) / 32)*32-1:0] slot_bits_t;

  function automatic int unsigned floor_log2(input int unsigned value);
    /* verilator no_inline_task */
    int unsigned result;
    result = 0;
    for (int unsigned k = 0; k < 32; k++) begin
      if (value >= (32'd1 << k)) result = k;
    end
    return result;
  endfunction

  // random bits at one of several densities
  function automatic logic [63:0] random_map(input int unsigned density);
    /* verilator no_inline_task */
    logic [63:0] bits;
    for (int half = 0; half < 2; half++) begin
      logic [31:0] a;
      logic [31:0] b;
      logic [31:0] c;
      logic [31:0] d;
      a = $urandom();
      b = $urandom();
      c = $urandom();
      d = $urandom();
      case (density)
        0: bits[half*32+:32] = '0;
        1: bits[half*32+:32] = a & b & c & d;
        2: bits[half*32+:32] = a & b;
        3: bits[half*32+:32] = a;
        4: bits[half*32+:32] = a | b;
        default: bits[half*32+:32] = '1;
      endcase
    end
    return bits;
  endfunction

  function automatic slot_t random_slot();
    /* verilator no_inline_task */
    slot_bits_t bits;
    for (int i = 0; i < $bits(slot_bits_t); i += 32) bits[i+:32] = $urandom();
    return slot_t'(bits[$bits(slot_t)-1:0]);
  endfunction

  function automatic slot_t random_maint_slot();
    /* verilator no_inline_task */
    slot_t slot;
    slot = random_slot();
    slot.kind = SlotMaint;
    slot.op.walk = 1'b0;
    slot.op.rd_en = 1'b0;
    slot.op.rd_copy = 1'b0;
    slot.op.wr_en = 1'b0;
    return slot;
  endfunction

  function automatic key_t random_key(input bit ipv4);
    /* verilator no_inline_task */
    key_t key;
    key.vrf = vrf_t'($urandom());
    key.family = ipv4 ? FamIpv4 : FamIpv6;
    for (int i = 0; i < AddrWidth; i += 32) key.addr[i+:32] = $urandom();
    if (ipv4) key.addr[AddrWidth-1:32] = '0;
    return key;
  endfunction

  // Array copies write new word copy_order(t - 2) in slot t and read its source in slot t. Lead
  // is the count of new words ahead of the first shifted one.
  function automatic int unsigned copy_order(int unsigned t, int unsigned words, int unsigned lead);
    int unsigned u;
    u = (lead % 4 == 3) ? words - 1 - t : t;
    if (u >= lead) return u;
    if (lead % 2 == 0) return (((u >> 1) & 1) == ((lead >> 1) & 1)) ? u ^ 1 : u;
    return (u & ~32'd3) | ((u & 1) << 1) | ((u >> 1) & 1);
  endfunction

endpackage
