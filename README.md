# Matera-VPU

Matera-VPU is a RISC-V vector unit for V 1.0 plus Zvfh with VLEN 512 and ELEN
64. One copy sits beside each RV64 core. It receives vector instructions after
scalar commit, answers each of them in order, translates its own addresses
through the core's TLB and moves data over a 256-bit AXI4 master. Data moves in
256-bit element groups over four 64-bit lanes, and up to eight instructions are
in flight, chained through a group-granular scoreboard.

```
             issue port            response port        kill / kill done
                 |                       ^                    |
                 v                       |                    v
  +--------------------------------------------------------------------+
  | mvu_issue   issue queue (8), decode and legality, vector CSRs,     |
  |             retire table, in-order responses, trap and kill        |
  +--------------------------------------------------------------------+
                 | micro-op                 ^ slot state, commit pointer
                 v                          |
  +--------------------------------------------------------------------+
  | mvu_seq     8 in-flight slots, scoreboard by group masks,          |
  |             commit pointer, in-order dispatch, kill flush          |
  +--------------------------------------------------------------------+
        | dispatch            | checked operand requests     ^ write and read reports
        v                     v                              |
  +-----------+   +---------------------------------------------------+
  | mvu_ialu  |<->| mvu_vrf   4 lanes x 4 banks (1R1W, 16 x 64 bits), |
  | (imul,    |   |           age-ordered operand arbiter, operand    |
  |  fma,     |   |           queues, spreading, v0 shadow, write     |
  |  fdiv,    |   |           arbiter                                 |
  |  perm)    |   +---------------------------------------------------+
  +-----------+          ^ store data, load writes        ^ index reads
                         |                                |
  +----------------------------+   runs   +-----------------------------+
  | mvu_lsu_data  AXI master,  |<---------| mvu_lsu_addr  pre-pass,     |
  | reorder buffer, realign,   |          | translation buffer, data    |
  | store beats, ordering      |          | phase address engine        |
  +----------------------------+          +-----------------------------+
         |  AXI4 256-bit to the L2 slice          |  TLB port
```

Units in parentheses are not built yet.

## Features working today

- Decode and every legality check of V 1.0 and Zvfh, as Spike applies them.
  Instructions of units that are not built yet are answered with illegal
  instruction.
- vsetvl, vsetvli, vsetivli and the vector CSRs (vstart, vxsat, vxrm, vcsr,
  vl, vtype, vlenb) forwarded as Zicsr instructions.
- The integer ALU: add, subtract, logic, shifts, min and max, compares into
  masks, merge and moves, add and subtract with carry, widening add and
  subtract, extension, narrowing shifts and whole-register moves, one group per
  cycle.
- Unit-stride loads and stores at EEW 8 to 64, masked, resuming from vstart,
  mask loads and stores, whole-register loads and stores and fault-only-first
  loads, with a per-page translation pre-pass and precise traps.
- Kill with committed-instruction completion, in-order responses, the
  bus-error interrupt and the idle output.

## Build and test

The test command is `make check`, which runs `make lint`, `make elab` and
`make test`. It needs Verilator 5.052, slang, Yosys with read_slang and
Verible on the PATH, and the Python package softfloatpy. `.ci/run` installs the
packages and runs it.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/mvu_top.f`); waivers are in `rtl/lint.vlt`, each with its reason |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | every line of `dv/tests.list`; prints `N passed, N failed` |
| `make mutants` | planted faults of the units in `dv/mutants/ci_units` against their tests |
| `make model` | the Murphi protocol models (outside CI) |

Test inputs the team writes are in `dv/tests/cases/`, and tests that fail on
the current design stay in the suite and are listed in
`dv/known_failures.txt`. The specification is in `doc/` (reStructuredText),
the register header for software in `sw/mvu_csr.h`.

## Measured results

Figures measured on this build. The FMA utilization and FP exactness targets
cannot be measured yet, because the FMA and FP divide units are not built.

| figure | target | measured | make target |
|---|---|---|---|
| copy bandwidth, vle64/vse64 at LMUL 8, 40-cycle memory, unit testbench | 80% of 32 B/cycle per channel | read 89.1%, write 88.7% | `make test` (`unit/lsu bandwidth 1`) |
| copy bandwidth, same kernel at the top level | 80% of 32 B/cycle per channel | read 92%, write 92% | `make test` (`top/top copy_bw 1`) |
| chaining, producer's first write to consumer's first read | 3 cycles | 3 cycles | `make test` (`top/top chain_latency 1`) |
| page fault, TLB response to trap response | 64 cycles | 2 cycles, 1 cycle behind older work (92 from the TLB response there) | `make test` (`top/top fault_latency 1`) |
| reference-model FP arithmetic against softfloat (CI sample) | no mismatch | 0 mismatches in 484,000 sets | `make test` (`unit/ref/ref_fp sample 1`) |
| clock, full design at the slow corner | 400 MHz (2.5 ns) | worst setup slack -578 ps | `make synth` |
| cell count, full design | about 250,000 (plan) | 846,430 | `make synth` |

The synthesis figures come from the RTL of an earlier point in this build,
before the last integration fixes and the split of the load-store modules.

## Known issues

Each line is a known gap of this build and its reason.

- The multiply, FMA, FP divide and permutation units are not built, so their
  instructions are answered with illegal instruction.
- Fixed-point instructions (saturating and averaging add and subtract, scaling
  shifts, narrowing clips) are not built and are answered with illegal
  instruction.
- Strided, indexed and segment accesses are not built and are answered with
  illegal instruction. The scoreboard already tracks groups by mask for
  segment order, and the ordered-indexed rule is in the specification only.
- Three top-level tests hang (cycle watchdog) and are listed in
  `dv/known_failures.txt`. In `masked_misaligned 1` and `random_fault 3` a
  masked `vle32.v` whose first active element is misaligned, on a page that
  answers with an access fault, gets no TLB request and no response
  (`mvu_lsu_addr`). In `random_fault 4` a `vmv8r.v` after masked accesses to
  faulting pages never responds; its cause is not yet found.
- Timing is not met at 400 MHz (`make synth`): the pre-pass walker of
  `mvu_lsu_addr` runs about 60 logic levels into the register file's operand
  queue, the AXI read valid drives the reorder buffer's write enable, and
  `kill_i` fans out unregistered in `mvu_issue` and `mvu_seq`.
- The design is far larger than planned: the register-file banks and the
  reorder buffer are flip-flops (the RAM wrapper has no macro version yet) and
  every one of the nine operand queues holds three operands.
- `make pnr` has not completed on any unit. On `mvu_lsu_addr` the clock-tree
  setup repair stalled at -1.0 ns, and `mvu_vrf` and `mvu_seq` have no size
  parameter that brings them under 40,000 cells.
- Synthesis reports an internal net of `mvu_lsu_store` as used but not driven
  (8 bits), which `make elab` does not flag; not yet investigated.
- Mutant M29 survives and is waived (`dv/mutants/waivers`); mutants M02 and
  M09 were proved equivalent with eqy outside CI.
- Design-review rows R9, R12 (reductions and slides) and R13 (`make fpvec`)
  have no test yet, because their units or targets are not built.
- The coverage and formal targets are not in CI yet, and CI takes about 20
  minutes against the 10-minute aim.
