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
