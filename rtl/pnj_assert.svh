`ifndef PNJ_ASSERT_SVH
`define PNJ_ASSERT_SVH

`ifndef SYNTHESIS
`define PNJ_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %s failed in %m", `"name`");
`define PNJ_ASSUME_NEVER(name, cond) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !(cond)) \
    else $error("assertion %s failed in %m", `"name`");
`else
`define PNJ_ASSERT(name, prop)
`define PNJ_ASSUME_NEVER(name, cond)
`endif

`endif
