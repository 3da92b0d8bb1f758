// Assertion macros shared by every unit.
`ifndef BLSU_ASSERT_SVH
`define BLSU_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent property checked on every clock outside reset
`define BLSU_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
  else $error("[%0t] %m: assertion %s failed", $time, `"name`");

// Signal holds no X or Z outside reset
`define BLSU_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `BLSU_ASSERT(name, !$isunknown(sig), clk, rst_n)

// At most one bit set
`define BLSU_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `BLSU_ASSERT(name, $onehot0(sig), clk, rst_n)

// Cover point
`define BLSU_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define BLSU_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define BLSU_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define BLSU_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define BLSU_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
