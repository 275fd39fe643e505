module pnj_update_word
  import pnj_pkg::*;
  import pnj_update_trie_pkg::*;
(
    input  depth_t                      depth_i,
    input  level_t     [  NumDepth-1:0] level_i,
    input  ptr_t       [  NumEntry-1:0] base_i,
    input  root_node_t                  root_i,
    input  node_word_t [  NumDepth-1:0] node_word_i,
    output logic       [WdataWidth-1:0] word_o
);

  level_t                  level;
  ptr_t       [NumArr-1:0] bases;
  logic       [NumArr-1:0] fresh;
  node_word_t              word;

  always_comb begin
    level = level_i[depth_i];
    word  = node_word_i[depth_i];
    for (int unsigned a = 0; a < NumArr; a++) begin
      bases[a] = base_i[32'(depth_i)*NumArr+a];
      fresh[a] = (level.ops[a].kind == OpCopy) || (level.ops[a].kind == OpFresh);
    end
  end

  // the bases of arrays built by this command replace those the planner left
  always_comb begin
    root_node_t     root;
    wide_node_t     wide;
    compact_chain_t chain;
    root  = root_i;
    wide  = wide_node_t'(word);
    chain = compact_chain_t'(word[CompactWordWidth-1:0]);
    if (fresh[ArrCompact]) begin
      root.compact_base[level.chunk] = bases[ArrCompact];
      wide.compact_base = bases[ArrCompact];
    end
    if (fresh[ArrWide]) begin
      root.wide_base[level.chunk] = bases[ArrWide];
      wide.wide_base = bases[ArrWide];
    end
    if (fresh[ArrResult]) begin
      root.result_base[level.chunk] = {bases[ArrResult], 1'b0};
      wide.result_base = {bases[ArrResult], 1'b0};
    end
    if (chain.child_compact ? fresh[ArrCompact] : fresh[ArrWide]) begin
      chain.child_ptr = chain.child_compact ? bases[ArrCompact] : bases[ArrWide];
    end
    if (depth_i == '0) begin
      word_o = WdataWidth'(root);
    end else if (level.kind == KindWide) begin
      word_o = WdataWidth'(wide);
    end else if (level.kind == KindChain) begin
      word_o = WdataWidth'(chain);
    end else begin
      word_o = WdataWidth'(word[CompactWordWidth-1:0]);
    end
  end

endmodule
