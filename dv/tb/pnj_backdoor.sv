module pnj_backdoor;
  import pnj_pkg::*;

  localparam int unsigned StoredMax = 1025;

  typedef logic [StoredMax-1:0] stored_t;

  // stored word of a memory, parity on top; width 0 for an unknown memory
  function automatic int unsigned fetch(input int mem_id, input int addr, output stored_t stored);
    stored = '0;
    if (mem_id == int'(MemVrf)) begin
      stored = stored_t'(tb.u_dut.u_vrf_table.u_ram.gen_flops.mem_q[addr]);
      return $bits(tb.u_dut.u_vrf_table.u_ram.gen_flops.mem_q[0]);
    end
    if (mem_id == int'(MemRoot)) begin
      stored = stored_t'(tb.u_dut.u_trie_root.u_ram.gen_flops.mem_q[addr]);
      return $bits(tb.u_dut.u_trie_root.u_ram.gen_flops.mem_q[0]);
    end
    if (mem_id == int'(MemResult)) begin
      if (addr % 2 == 0) stored = stored_t'(tb.u_dut.u_result_stage.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
      else stored = stored_t'(tb.u_dut.u_result_stage.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
      return $bits(tb.u_dut.u_result_stage.gen_bank[0].u_ram.gen_flops.mem_q[0]);
    end
    if (mem_id == int'(MemGroup)) begin
      stored = stored_t'(tb.u_dut.u_nexthop.u_group_ram.gen_flops.mem_q[addr]);
      return $bits(tb.u_dut.u_nexthop.u_group_ram.gen_flops.mem_q[0]);
    end
    if (mem_id == int'(MemMember)) begin
      if (addr % 2 == 0) stored = stored_t'(tb.u_dut.u_nexthop.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
      else stored = stored_t'(tb.u_dut.u_nexthop.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
      return $bits(tb.u_dut.u_nexthop.gen_bank[0].u_ram.gen_flops.mem_q[0]);
    end
    case (mem_id)
      2: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[1].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[1].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[1].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      3: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[2].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[2].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[2].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      4: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[3].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[3].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[3].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      5: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[4].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[4].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[4].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      6: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[5].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[5].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[5].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      7: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[6].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[6].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[6].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      8: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[7].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[7].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[7].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      9: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[8].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[8].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[8].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      10: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[9].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[9].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[9].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      11: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[10].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[10].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[10].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      12: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[1].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[1].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[1].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      13: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[2].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[2].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[2].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      14: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[3].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[3].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[3].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      15: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[4].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[4].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[4].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      16: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[5].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[5].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[5].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      17: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[6].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[6].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[6].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      18: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[7].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[7].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[7].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      19: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[8].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[8].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[8].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      20: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[9].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[9].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[9].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      21: begin
        if (addr % 2 == 0) stored = stored_t'(tb.u_dut.gen_stage[10].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2]);
        else stored = stored_t'(tb.u_dut.gen_stage[10].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2]);
        return $bits(tb.u_dut.gen_stage[10].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[0]);
      end
      32: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[0].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[0].u_ram.gen_flops.mem_q[0]);
      end
      33: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[1].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[1].u_ram.gen_flops.mem_q[0]);
      end
      34: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[2].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[2].u_ram.gen_flops.mem_q[0]);
      end
      35: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[3].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[3].u_ram.gen_flops.mem_q[0]);
      end
      36: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[4].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[4].u_ram.gen_flops.mem_q[0]);
      end
      37: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[5].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[5].u_ram.gen_flops.mem_q[0]);
      end
      38: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[6].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[6].u_ram.gen_flops.mem_q[0]);
      end
      39: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[7].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[7].u_ram.gen_flops.mem_q[0]);
      end
      40: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[8].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[8].u_ram.gen_flops.mem_q[0]);
      end
      41: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[0].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[0].u_ram.gen_flops.mem_q[0]);
      end
      42: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[1].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[1].u_ram.gen_flops.mem_q[0]);
      end
      43: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[2].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[2].u_ram.gen_flops.mem_q[0]);
      end
      44: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[3].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[3].u_ram.gen_flops.mem_q[0]);
      end
      45: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[4].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[4].u_ram.gen_flops.mem_q[0]);
      end
      46: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[5].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[5].u_ram.gen_flops.mem_q[0]);
      end
      47: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[6].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[6].u_ram.gen_flops.mem_q[0]);
      end
      48: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[7].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[7].u_ram.gen_flops.mem_q[0]);
      end
      49: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[8].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[8].u_ram.gen_flops.mem_q[0]);
      end
      50: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[0].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[0].u_ram.gen_flops.mem_q[0]);
      end
      51: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[1].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[1].u_ram.gen_flops.mem_q[0]);
      end
      52: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[2].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[2].u_ram.gen_flops.mem_q[0]);
      end
      53: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[3].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[3].u_ram.gen_flops.mem_q[0]);
      end
      54: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[4].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[4].u_ram.gen_flops.mem_q[0]);
      end
      55: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[5].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[5].u_ram.gen_flops.mem_q[0]);
      end
      56: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[6].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[6].u_ram.gen_flops.mem_q[0]);
      end
      57: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[7].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[7].u_ram.gen_flops.mem_q[0]);
      end
      58: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[8].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[8].u_ram.gen_flops.mem_q[0]);
      end
      59: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[0].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[0].u_ram.gen_flops.mem_q[0]);
      end
      60: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[1].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[1].u_ram.gen_flops.mem_q[0]);
      end
      61: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[2].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[2].u_ram.gen_flops.mem_q[0]);
      end
      62: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[3].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[3].u_ram.gen_flops.mem_q[0]);
      end
      63: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[4].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[4].u_ram.gen_flops.mem_q[0]);
      end
      64: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[5].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[5].u_ram.gen_flops.mem_q[0]);
      end
      65: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[6].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[6].u_ram.gen_flops.mem_q[0]);
      end
      66: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[7].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[7].u_ram.gen_flops.mem_q[0]);
      end
      67: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[8].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[8].u_ram.gen_flops.mem_q[0]);
      end
      68: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_table[4].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_table[4].u_ram.gen_flops.mem_q[0]);
      end
      69: begin
        stored = stored_t'(tb.u_dut.u_acl.u_classifier.gen_table[5].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_classifier.gen_table[5].u_ram.gen_flops.mem_q[0]);
      end
      70: begin
        stored = stored_t'(tb.u_dut.u_acl.u_matcher.gen_vector[0].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_matcher.gen_vector[0].u_ram.gen_flops.mem_q[0]);
      end
      71: begin
        stored = stored_t'(tb.u_dut.u_acl.u_matcher.gen_vector[1].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_matcher.gen_vector[1].u_ram.gen_flops.mem_q[0]);
      end
      72: begin
        stored = stored_t'(tb.u_dut.u_acl.u_matcher.gen_vector[2].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_matcher.gen_vector[2].u_ram.gen_flops.mem_q[0]);
      end
      73: begin
        stored = stored_t'(tb.u_dut.u_acl.u_matcher.gen_vector[3].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_matcher.gen_vector[3].u_ram.gen_flops.mem_q[0]);
      end
      74: begin
        stored = stored_t'(tb.u_dut.u_acl.u_matcher.gen_vector[4].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_matcher.gen_vector[4].u_ram.gen_flops.mem_q[0]);
      end
      75: begin
        stored = stored_t'(tb.u_dut.u_acl.u_matcher.gen_vector[5].u_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_matcher.gen_vector[5].u_ram.gen_flops.mem_q[0]);
      end
      76: begin
        stored = stored_t'(tb.u_dut.u_acl.u_matcher.u_action_ram.gen_flops.mem_q[addr]);
        return $bits(tb.u_dut.u_acl.u_matcher.u_action_ram.gen_flops.mem_q[0]);
      end
      default: return 0;
    endcase
  endfunction

  // flip one stored bit, parity bit included
  function automatic void flip_bit(input int mem_id, input int addr, input int bit_index);
    if (mem_id == int'(MemVrf)) begin
      tb.u_dut.u_vrf_table.u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
    end else if (mem_id == int'(MemRoot)) begin
      tb.u_dut.u_trie_root.u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
    end else if (mem_id == int'(MemResult)) begin
      if (addr % 2 == 0) tb.u_dut.u_result_stage.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
      else tb.u_dut.u_result_stage.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
    end else if (mem_id == int'(MemGroup)) begin
      tb.u_dut.u_nexthop.u_group_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
    end else if (mem_id == int'(MemMember)) begin
      if (addr % 2 == 0) tb.u_dut.u_nexthop.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
      else tb.u_dut.u_nexthop.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
    end else begin
      case (mem_id)
        2: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[1].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[1].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        3: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[2].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[2].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        4: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[3].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[3].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        5: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[4].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[4].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        6: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[5].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[5].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        7: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[6].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[6].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        8: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[7].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[7].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        9: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[8].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[8].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        10: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[9].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[9].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        11: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[10].u_trie_stage.u_wide.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[10].u_trie_stage.u_wide.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        12: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[1].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[1].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        13: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[2].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[2].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        14: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[3].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[3].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        15: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[4].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[4].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        16: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[5].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[5].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        17: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[6].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[6].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        18: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[7].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[7].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        19: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[8].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[8].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        20: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[9].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[9].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        21: begin
          if (addr % 2 == 0) tb.u_dut.gen_stage[10].u_trie_stage.u_compact.gen_bank[0].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
          else tb.u_dut.gen_stage[10].u_trie_stage.u_compact.gen_bank[1].u_ram.gen_flops.mem_q[addr/2][bit_index] ^= 1'b1;
        end
        32: tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[0].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        33: tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[1].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        34: tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[2].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        35: tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[3].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        36: tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[4].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        37: tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[5].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        38: tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[6].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        39: tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[7].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        40: tb.u_dut.u_acl.u_classifier.gen_field[0].u_search.gen_level[8].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        41: tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[0].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        42: tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[1].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        43: tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[2].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        44: tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[3].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        45: tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[4].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        46: tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[5].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        47: tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[6].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        48: tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[7].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        49: tb.u_dut.u_acl.u_classifier.gen_field[1].u_search.gen_level[8].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        50: tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[0].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        51: tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[1].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        52: tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[2].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        53: tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[3].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        54: tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[4].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        55: tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[5].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        56: tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[6].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        57: tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[7].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        58: tb.u_dut.u_acl.u_classifier.gen_field[2].u_search.gen_level[8].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        59: tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[0].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        60: tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[1].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        61: tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[2].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        62: tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[3].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        63: tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[4].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        64: tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[5].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        65: tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[6].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        66: tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[7].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        67: tb.u_dut.u_acl.u_classifier.gen_field[3].u_search.gen_level[8].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        68: tb.u_dut.u_acl.u_classifier.gen_table[4].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        69: tb.u_dut.u_acl.u_classifier.gen_table[5].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        70: tb.u_dut.u_acl.u_matcher.gen_vector[0].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        71: tb.u_dut.u_acl.u_matcher.gen_vector[1].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        72: tb.u_dut.u_acl.u_matcher.gen_vector[2].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        73: tb.u_dut.u_acl.u_matcher.gen_vector[3].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        74: tb.u_dut.u_acl.u_matcher.gen_vector[4].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        75: tb.u_dut.u_acl.u_matcher.gen_vector[5].u_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        76: tb.u_dut.u_acl.u_matcher.u_action_ram.gen_flops.mem_q[addr][bit_index] ^= 1'b1;
        default: ;
      endcase
    end
  endfunction

  function automatic int unsigned payload_width(input int mem_id);
    if (mem_id == int'(MemVrf)) return VrfWordWidth;
    if (mem_id == int'(MemRoot)) return RootWordWidth;
    if (mem_id == int'(MemResult)) return ResultWordWidth;
    if (mem_id == int'(MemGroup)) return GroupWordWidth;
    if (mem_id == int'(MemMember)) return MemberWordWidth;
    if (mem_id >= int'(MemWideBase) && mem_id < int'(MemCompactBase)) return WideWordWidth;
    if (mem_id >= int'(MemCompactBase) && mem_id < int'(MemResult)) return CompactWordWidth;
    if (mem_id >= int'(MemAclBoundBase) && mem_id < int'(MemAclBoundBase) + 18) return 149;
    if (mem_id >= int'(MemAclBoundBase) + 18 && mem_id < int'(MemAclProto)) return 37;
    if (mem_id == int'(MemAclProto) || mem_id == int'(MemAclDscp)) return 9;
    if (mem_id >= int'(MemAclVectorBase) && mem_id < int'(MemAclAction)) return 1024;
    if (mem_id == int'(MemAclAction)) return 8;
    return 0;
  endfunction

  // word without free mark and parity; 1 when its parity is good
  function automatic bit read_word(input int mem_id, input int addr, output logic [1023:0] word);
    stored_t stored;
    int unsigned width;
    int unsigned payload;
    width = fetch(mem_id, addr, stored);
    payload = payload_width(mem_id);
    word = '0;
    if (width == 0 || payload == 0) return 1'b0;
    for (int unsigned index = 0; index < payload; index++) word[index] = stored[index];
    return (^stored) == 1'b0;
  endfunction

endmodule
