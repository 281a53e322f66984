// Assertion macros shared by every module
`ifndef NBF_ASSERT_SVH
`define NBF_ASSERT_SVH

`ifndef SYNTHESIS
`define NBF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define NBF_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`define NBF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("%m: %s unknown", `"sig`");
`else
`define NBF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define NBF_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define NBF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
