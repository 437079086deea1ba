// Assertion and cover macros
`ifndef MVU_ASSERT_SVH
`define MVU_ASSERT_SVH

`ifndef SYNTHESIS
`define MVU_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define MVU_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `MVU_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define MVU_ASSERT_STABLE(name, valid, ready, data, clk, rst_n) \
  `MVU_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(data), clk, rst_n)

`define MVU_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define MVU_ASSERT_INIT(name, prop) \
  initial name: assert (prop) else $fatal(1, "%m: parameter check %s failed", `"name`");
`else
`define MVU_ASSERT(name, prop, clk, rst_n)
`define MVU_ASSERT_KNOWN(name, sig, clk, rst_n)
`define MVU_ASSERT_STABLE(name, valid, ready, data, clk, rst_n)
`define MVU_COVER(name, prop, clk, rst_n)
`define MVU_ASSERT_INIT(name, prop)
`endif

`endif
