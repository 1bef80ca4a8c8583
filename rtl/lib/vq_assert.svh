`ifndef VQ_ASSERT_SVH
`define VQ_ASSERT_SVH

// concurrent assertions, left out of synthesis
`ifndef SYNTHESIS
`define VQ_ASSERT(name, clk, rst_n, prop) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

`define VQ_ASSERT_KNOWN(name, clk, rst_n, sig) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s has an unknown value", `"name`");

`define VQ_ASSERT_NEVER(name, clk, rst_n, cond) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(cond)) \
    else $error("%m: %s occurred", `"name`");

`define VQ_COVER(name, clk, rst_n, prop) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define VQ_ASSERT(name, clk, rst_n, prop)
`define VQ_ASSERT_KNOWN(name, clk, rst_n, sig)
`define VQ_ASSERT_NEVER(name, clk, rst_n, cond)
`define VQ_COVER(name, clk, rst_n, prop)
`endif

`endif
