`include "pnj_assert.svh"

module pnj_acl_first #(
    // a power of two
    parameter int unsigned Width = 64,
    localparam int unsigned IndexWidth = $clog2(Width)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Width-1:0] bits_i,
    output logic                  any_o,
    output logic [IndexWidth-1:0] index_o
);

  // binary tree: each node keeps the lower half's answer when it has one
  for (genvar level = 0; level <= IndexWidth; level++) begin : gen_level
    localparam int unsigned Nodes = Width >> level;

    logic [     Nodes-1:0] any;
    logic [IndexWidth-1:0] index[Nodes];

    if (level == 0) begin : gen_leaf
      assign any = bits_i;
      for (genvar node = 0; node < Nodes; node++) begin : gen_node
        assign index[node] = '0;
      end
    end else begin : gen_inner
      for (genvar node = 0; node < Nodes; node++) begin : gen_node
        logic low_any;
        logic high_any;

        assign low_any = gen_level[level-1].any[2*node];
        assign high_any = gen_level[level-1].any[2*node+1];
        assign any[node] = low_any || high_any;
        assign index[node] = low_any ? gen_level[level-1].index[2*node]
            : (gen_level[level-1].index[2*node+1] | IndexWidth'(1 << (level - 1)));
      end
    end
  end

  assign any_o   = gen_level[IndexWidth].any[0];
  assign index_o = gen_level[IndexWidth].index[0];

  `PNJ_ASSERT(index_set_a, any_o |-> bits_i[index_o])
  `PNJ_ASSERT(none_below_a, any_o |-> ((bits_i & ((Width'(1) << index_o) - 1'b1)) == '0))
  `PNJ_ASSERT(none_set_a, !any_o |-> bits_i == '0)

endmodule
