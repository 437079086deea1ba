// Property macros of the formal checkers
`ifndef MVU_FORMAL_SVH
`define MVU_FORMAL_SVH

`include "mvu_assert.svh"

// Each property is written once as a guard and a claim. For the proofs it
// becomes an immediate assertion on the present cycle, because the sby front
// end reads no implication, and a clocked one would be checked a cycle late.
// In simulation it is the usual implication.
`ifdef FORMAL
`define MVU_PROVE(name, guard, claim, clk, rst_n) \
  always_comb begin \
    if ((rst_n) && (guard)) name: assert (claim); \
  end

`define MVU_ASSUME(name, guard, claim, clk, rst_n) \
  always_comb begin \
    if ((rst_n) && (guard)) name: assume (claim); \
  end

`define MVU_WITNESS(name, event, clk, rst_n) \
  always_comb begin \
    if (rst_n) name: cover (event); \
  end
`else
`define MVU_PROVE(name, guard, claim, clk, rst_n) \
  `MVU_ASSERT(name, (guard) |-> (claim), clk, rst_n)

// The rules a proof assumes of its surroundings are checked in simulation
`define MVU_ASSUME(name, guard, claim, clk, rst_n) \
  `MVU_ASSERT(name, (guard) |-> (claim), clk, rst_n)

`define MVU_WITNESS(name, event, clk, rst_n) \
  `MVU_COVER(name, event, clk, rst_n)
`endif

`endif
