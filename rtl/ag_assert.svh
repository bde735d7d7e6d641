// Assertion macros shared by every module.
`ifndef AG_ASSERT_SVH
`define AG_ASSERT_SVH

`ifndef SYNTHESIS
`define AG_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");
`define AG_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");
`define AG_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define AG_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (!$isunknown(sig))) \
    else $error("%m: %s", `"name`");
`else
`define AG_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define AG_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define AG_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define AG_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
