// Assertion macros

`ifndef QPH_ASSERT_SVH
`define QPH_ASSERT_SVH

`ifndef SYNTHESIS
`define QPH_ASSERT(name, clk, rst_n, prop) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

`define QPH_ASSERT_NEVER(name, clk, rst_n, expr) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(expr)) \
    else $error("%m: %s failed", `"name`");

`define QPH_ASSERT_KNOWN(name, clk, rst_n, expr) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(expr)) \
    else $error("%m: %s failed", `"name`");

`define QPH_COVER(name, clk, rst_n, prop) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define QPH_ASSERT(name, clk, rst_n, prop)
`define QPH_ASSERT_NEVER(name, clk, rst_n, expr)
`define QPH_ASSERT_KNOWN(name, clk, rst_n, expr)
`define QPH_COVER(name, clk, rst_n, prop)
`endif

`endif
