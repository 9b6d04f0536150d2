// Rabat-TDC assertion macros

`ifndef RBT_ASSERT_SVH
`define RBT_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion on a clock, held off during reset
`define RBT_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Concurrent cover point
`define RBT_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Signal known outside reset
`define RBT_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `RBT_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Assertion checked once at elaboration
`define RBT_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s failed", `"name`"); \
  end

`else

`define RBT_ASSERT(name, prop, clk, rst_n)
`define RBT_COVER(name, prop, clk, rst_n)
`define RBT_ASSERT_KNOWN(name, sig, clk, rst_n)
`define RBT_ASSERT_INIT(name, cond)

`endif

`endif
