`ifndef CPH_ASSERT_SVH
`define CPH_ASSERT_SVH

`ifndef SYNTHESIS
// checks are off at time zero, where random initial values can show a clock edge before the
// testbench has driven reset
`define CPH_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define CPH_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n || $time == 0) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define CPH_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n || $time == 0) (prop));

`define CPH_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `CPH_ASSERT(name, !$isunknown(sig), clk, rst_n)
`else
`define CPH_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define CPH_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define CPH_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define CPH_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
