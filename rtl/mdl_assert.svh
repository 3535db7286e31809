// Assertion macros shared by every module
`ifndef MDL_ASSERT_SVH
`define MDL_ASSERT_SVH

`ifndef SYNTHESIS
`define MDL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define MDL_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop));

`define MDL_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

// Handshake: payload and valid held until ready
`define MDL_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: handshake %s dropped or changed", `"name`");

`define MDL_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("%m: %s unknown", `"name`");
`else
`define MDL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define MDL_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define MDL_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define MDL_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define MDL_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
