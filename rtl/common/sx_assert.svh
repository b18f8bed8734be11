// Assertion macros for every sx_ module

`ifndef SX_ASSERT_SVH
`define SX_ASSERT_SVH

// Parameter check at elaboration, kept in synthesis
`define SX_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $error("static assertion %s failed", `"name`"); \
  end

`ifndef SYNTHESIS
`ifndef SX_NO_ASSERT
`define SX_ASSERTIONS_ON
`endif
`endif

`ifdef SX_ASSERTIONS_ON

// Concurrent property on the given clock, off while the given reset is asserted
`define SX_ASSERT_CLK(name, prop, clk, rst_n) \
  name : assert property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

`define SX_ASSERT(name, prop) `SX_ASSERT_CLK(name, prop, clk_i, rst_ni)

// No X or Z on a signal while out of reset
`define SX_ASSERT_KNOWN_CLK(name, sig, clk, rst_n) \
  `SX_ASSERT_CLK(name, !$isunknown(sig), clk, rst_n)

`define SX_ASSERT_KNOWN(name, sig) `SX_ASSERT_KNOWN_CLK(name, sig, clk_i, rst_ni)

// Coverage points for the test plan
`define SX_COVER_CLK(name, prop, clk, rst_n) \
  name : cover property (@(posedge (clk)) disable iff (!(rst_n)) (prop));

`define SX_COVER(name, prop) `SX_COVER_CLK(name, prop, clk_i, rst_ni)

`else

`define SX_ASSERT_CLK(name, prop, clk, rst_n)
`define SX_ASSERT(name, prop)
`define SX_ASSERT_KNOWN_CLK(name, sig, clk, rst_n)
`define SX_ASSERT_KNOWN(name, sig)
`define SX_COVER_CLK(name, prop, clk, rst_n)
`define SX_COVER(name, prop)

`endif

`endif
