`include "pnj_assert.svh"

module pnj_update_walk
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic                             walk_start_i,
    input  mtag_t                            walk_mtag_i,
    input  addr_t                            key_bits_i,
    input  family_e                          family_i,
    output logic                             walk_busy_o,
    input  logic                             read_issued_i,
    input  logic                             lenient_i,
    output logic                             reads_idle_o,
    output logic                             perr_o,
    output mem_id_t                          perr_mem_o,
    input  mret_t      [         NumRet-1:0] ret_i,
    output logic                             rdata_valid_o,
    output mem_id_t                          rdata_mem_o,
    output logic                             rdata_perr_o,
    output node_word_t                       rdata_o,
    output logic                             result_valid_o,
    output ptr_t                             result_addr_o,
    output logic       [ResultWordWidth-1:0] result_o,
    output vrf_entry_t                       vrf_o,
    output root_node_t                       root_o,
    output logic       [       NumDepth-1:0] node_valid_o,
    output node_fmt_e  [       NumDepth-1:0] node_fmt_o,
    output ptr_t       [       NumDepth-1:0] node_addr_o,
    output node_word_t [       NumDepth-1:0] node_word_o,
    input  logic                             root_write_i,
    input  root_node_t                       root_word_i,
    input  logic                             node_write_i,
    input  depth_t                           node_depth_i,
    input  node_word_t                       node_word_i
);

  localparam int unsigned ReturnCountWidth = $clog2(NumRet + 1);

  logic                              walk_busy_q;
  mtag_t                             walk_mtag_q;
  logic                              expect_vrf_q;
  depth_t                            expect_depth_q;
  logic                              perr_q;
  mem_id_t                           perr_mem_q;
  logic       [OutstandingWidth-1:0] outstanding_q;
  vrf_entry_t                        vrf_q;
  root_node_t                        root_q;
  logic       [        NumDepth-1:0] node_valid_q;
  node_fmt_e                         node_fmt_q     [NumDepth];
  ptr_t                              node_addr_q    [NumDepth];
  node_word_t [        NumDepth-1:0] node_word_q;

  // returns that belong to this requester; a return is read only in the fields its kind uses
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [          NumRet-1:0] walk_match;
  logic       [          NumRet-1:0] read_match;
  logic       [ReturnCountWidth-1:0] read_count;
  logic                              walk_pick;
  mret_t                             walk_pick_ret;
  logic                              read_hit;
  mret_t                             read_ret;
  logic                              perr_hit;
  mem_id_t                           perr_hit_mem;

  always_comb begin
    read_count = '0;
    walk_pick = 1'b0;
    walk_pick_ret = '0;
    read_hit = 1'b0;
    read_ret = '0;
    perr_hit = 1'b0;
    perr_hit_mem = '0;
    for (int unsigned i = 0; i < NumRet; i++) begin
      walk_match[i] = ret_i[i].valid && ret_i[i].walk && walk_busy_q && (ret_i[i].mtag == walk_mtag_q);
      read_match[i] = ret_i[i].valid && !ret_i[i].walk &&
          (mtag_requester(ret_i[i].mtag) == RequesterWidth'(ReqTrie));
      read_count = read_count + ReturnCountWidth'(read_match[i]);
    end
    for (int i = NumRet - 1; i >= 0; i--) begin
      if (walk_match[i]) begin
        walk_pick = 1'b1;
        walk_pick_ret = ret_i[i];
      end
      if (read_match[i] && (ret_i[i].mem != MemResult)) begin
        read_hit = 1'b1;
        read_ret = ret_i[i];
      end
      // the reads of a trim judge their own parity, and a bad word there fails no command
      if ((walk_match[i] || (read_match[i] && !lenient_i)) && ret_i[i].perr) begin
        perr_hit = 1'b1;
        perr_hit_mem = ret_i[i].mem;
      end
    end
  end

  // kind and depth of every return, decoded ahead of the pick
  logic   [NumRet-1:0] each_vrf;
  logic   [NumRet-1:0] each_root;
  logic   [NumRet-1:0] each_wide;
  logic   [NumRet-1:0] each_compact;
  depth_t              each_depth      [NumRet];
  logic                pick_is_vrf;
  logic                pick_is_root;
  logic                pick_is_wide;
  logic                pick_is_compact;
  depth_t              pick_depth;

  always_comb begin
    for (int unsigned i = 0; i < NumRet; i++) begin
      each_vrf[i] = (ret_i[i].mem == MemVrf);
      each_root[i] = (ret_i[i].mem == MemRoot);
      each_wide[i] = (ret_i[i].mem >= MemWideBase) && (ret_i[i].mem < MemCompactBase);
      each_compact[i] = (ret_i[i].mem >= MemCompactBase) && (ret_i[i].mem < MemResult);
      each_depth[i] = '0;
      if (each_wide[i]) begin
        each_depth[i] = depth_t'(ret_i[i].mem - MemWideBase) + 1'b1;
      end else if (each_compact[i]) begin
        each_depth[i] = depth_t'(ret_i[i].mem - MemCompactBase) + 1'b1;
      end
      if (ret_i[i].pass2) begin
        each_depth[i] = each_depth[i] + depth_t'(StagesPerPass);
      end
    end
    pick_is_vrf = 1'b0;
    pick_is_root = 1'b0;
    pick_is_wide = 1'b0;
    pick_is_compact = 1'b0;
    pick_depth = '0;
    for (int i = NumRet - 1; i >= 0; i--) begin
      if (walk_match[i]) begin
        pick_is_vrf = each_vrf[i];
        pick_is_root = each_root[i];
        pick_is_wide = each_wide[i];
        pick_is_compact = each_compact[i];
        pick_depth = each_depth[i];
      end
    end
  end

  // The walk's return is taken, decoded, a cycle after it arrives to keep the tag compare off the
  // child-map test. It still needs the walk busy then, because a clear or the walk's last word may
  // come in between.
  logic   walk_hit_q;
  mret_t  walk_ret_q;
  logic   ret_is_vrf_q;
  logic   ret_is_root_q;
  logic   ret_is_wide_q;
  logic   ret_is_compact_q;
  depth_t ret_depth_q;
  logic   walk_hit;
  mret_t  walk_ret;
  logic   ret_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_hit_q <= 1'b0;
    end else begin
      walk_hit_q <= walk_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_pick) begin
      walk_ret_q <= walk_pick_ret;
      ret_is_vrf_q <= pick_is_vrf;
      ret_is_root_q <= pick_is_root;
      ret_is_wide_q <= pick_is_wide;
      ret_is_compact_q <= pick_is_compact;
      ret_depth_q <= pick_depth;
    end
  end

  assign walk_hit = walk_hit_q && walk_busy_q;
  assign walk_ret = walk_ret_q;
  assign ret_expected = ret_is_vrf_q ? expect_vrf_q :
      !expect_vrf_q && (ret_is_root_q || ret_is_wide_q || ret_is_compact_q) &&
      (ret_depth_q == expect_depth_q);

  // Does the walk go on below the returned word. The depth tested is the one expected, which an
  // accepted return has, so the key chunk is ready before the word arrives.
  logic           walk_continues;
  wide_node_t     ret_wide;
  compact_chain_t ret_chain;
  root_node_t     ret_root;
  vrf_entry_t     ret_vrf;
  depth_t         last_depth;

  always_comb begin
    ret_wide = wide_node_t'(walk_ret.data[WideWordWidth-1:0]);
    ret_chain = compact_chain_t'(walk_ret.data[CompactWordWidth-1:0]);
    ret_root = root_node_t'(walk_ret.data[RootWordWidth-1:0]);
    ret_vrf = vrf_entry_t'(walk_ret.data[VrfWordWidth-1:0]);
    last_depth = (family_i == FamIpv4) ? depth_t'(LastDepthIpv4) : depth_t'(LastDepthIpv6);
    if (ret_is_vrf_q) begin
      walk_continues = ret_vrf.root_valid;
    end else if (ret_is_root_q) begin
      walk_continues = ret_root.child_map[key_bits_i[AddrWidth-1-:RootStride]];
    end else if (expect_depth_q == last_depth) begin
      walk_continues = 1'b0;
    end else if (ret_is_wide_q && !ret_wide.compact_form) begin
      walk_continues = ret_wide.child_map[key_chunk(key_bits_i, expect_depth_q)];
    end else begin
      walk_continues = (ret_chain.kind == CompactChain) &&
          (ret_chain.child_pos == key_chunk(key_bits_i, expect_depth_q));
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // walk progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_busy_q <= 1'b0;
      walk_mtag_q <= '0;
      expect_vrf_q <= 1'b0;
      expect_depth_q <= '0;
      node_valid_q <= '0;
    end else if (clear_i) begin
      walk_busy_q  <= 1'b0;
      expect_vrf_q <= 1'b0;
      node_valid_q <= '0;
    end else if (walk_start_i) begin
      walk_busy_q <= 1'b1;
      walk_mtag_q <= walk_mtag_i;
      expect_vrf_q <= 1'b1;
      expect_depth_q <= '0;
    end else if (walk_hit && ret_expected) begin
      expect_vrf_q <= 1'b0;
      expect_depth_q <= ret_is_vrf_q ? '0 : ret_depth_q + 1'b1;
      // the pipeline ends a walk slot at a word with bad parity, so no deeper return comes
      walk_busy_q <= walk_continues && !walk_ret.perr;
      if (!ret_is_vrf_q) begin
        node_valid_q[ret_depth_q] <= 1'b1;
      end
    end
  end

  // path buffer; the planner overwrites a word with its new contents
  always_ff @(posedge clk_i) begin
    if (walk_hit && ret_expected) begin
      if (ret_is_vrf_q) begin
        vrf_q <= ret_vrf;
      end else if (ret_is_root_q) begin
        root_q <= ret_root;
        node_fmt_q[0] <= FmtWide;
        node_addr_q[0] <= walk_ret.addr;
      end else begin
        node_word_q[ret_depth_q] <= walk_ret.data[WideWordWidth-1:0];
        node_fmt_q[ret_depth_q]  <= ret_is_wide_q ? FmtWide : FmtCompact;
        node_addr_q[ret_depth_q] <= walk_ret.addr;
      end
    end
    if (root_write_i) begin
      root_q <= root_word_i;
    end
    if (node_write_i) begin
      node_word_q[node_depth_i] <= node_word_i;
    end
  end

  // outstanding reads and parity errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      perr_q <= 1'b0;
      perr_mem_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(read_issued_i) -
          OutstandingWidth'(read_count);
      if (clear_i) begin
        perr_q <= 1'b0;
        perr_mem_q <= '0;
      end else if (perr_hit && !perr_q) begin
        perr_q <= 1'b1;
        perr_mem_q <= perr_hit_mem;
      end
    end
  end

  assign walk_busy_o = walk_busy_q;
  assign reads_idle_o = (outstanding_q == '0);
  assign perr_o = perr_q;
  assign perr_mem_o = perr_mem_q;
  assign rdata_valid_o = read_hit;
  assign rdata_mem_o = read_ret.mem;
  assign rdata_perr_o = read_ret.perr;
  assign rdata_o = read_ret.data[WideWordWidth-1:0];

  // result words come on their own return, so a result read and a node read may land together
  assign result_valid_o = read_match[RetResult] && (ret_i[RetResult].mem == MemResult);
  assign result_addr_o = ret_i[RetResult].addr;
  assign result_o = ret_i[RetResult].data[ResultWordWidth-1:0];
  assign vrf_o = vrf_q;
  assign root_o = root_q;
  assign node_valid_o = node_valid_q;

  for (genvar d = 0; d < NumDepth; d++) begin : gen_path
    assign node_fmt_o[d]  = node_fmt_q[d];
    assign node_addr_o[d] = node_addr_q[d];
    assign node_word_o[d] = node_word_q[d];
  end

  `PNJ_ASSERT(walk_return_in_order_a, walk_hit |-> ret_expected)
  `PNJ_ASSERT(one_walk_return_a, $onehot0(walk_match))
  `PNJ_ASSERT(no_return_underflow_a, 32'(outstanding_q) + 32'(read_issued_i) >= 32'(read_count))
  `PNJ_ASSERT(walk_start_when_idle_a, walk_start_i |-> !walk_busy_q)

endmodule
