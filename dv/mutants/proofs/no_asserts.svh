// Assertion macros left empty for the equivalence run, because yosys reads no
// implication; the checker logic they sample stays in the design
`define MVU_ASSERT_SVH
`define MVU_ASSERT(name, prop, clk, rst_n)
`define MVU_ASSERT_KNOWN(name, sig, clk, rst_n)
`define MVU_ASSERT_STABLE(name, valid, ready, data, clk, rst_n)
`define MVU_COVER(name, prop, clk, rst_n)
`define MVU_ASSERT_INIT(name, prop)
