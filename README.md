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
  | mvu_imul  |   |           age-ordered operand arbiter, operand    |
  | mvu_fma   |   |           queues, spreading, v0 shadow, write     |
  | mvu_fdiv  |   |           arbiter                                 |
  | mvu_perm  |   +---------------------------------------------------+
  +-----------+          ^ store data, load writes        ^ index reads
                         |                                |
  +----------------------------+   runs   +-----------------------------+
  | mvu_lsu_data  AXI master,  |<---------| mvu_lsu_addr  pre-pass,     |
  | reorder buffer, realign,   |          | translation buffer, data    |
  | store beats, ordering      |          | phase address engine        |
  +----------------------------+          +-----------------------------+
         |  AXI4 256-bit to the L2 slice          |  TLB port
```

## Features working today

- Decode and every legality check of V 1.0 and Zvfh, as Spike applies them.
- vsetvl, vsetvli, vsetivli and the vector CSRs (vstart, vxsat, vxrm, vcsr,
  vl, vtype, vlenb) forwarded as Zicsr instructions.
- The integer ALU: add, subtract, logic, shifts, min and max, compares into
  masks, merge and moves, add and subtract with carry, widening add and
  subtract, extension, narrowing shifts and whole-register moves, and fixed
  point (saturating and averaging add and subtract, scaling shifts, narrowing
  clips) with vxrm rounding and vxsat, one group per cycle.
- Integer multiply, multiply-add, the widening forms and `vsmul` at one group
  per cycle, and divide and remainder with the specification's results for
  division by zero and overflow (`mvu_imul`).
- FP add, subtract, multiply and the eight fused multiply-adds with their
  widening forms in FP16, FP32 and FP64, one group per cycle in six stages,
  subnormals at full rate (`mvu_fma`).
- FP divide and square root by SRT iteration per lane, conversions including
  round to odd and the Zvfh 8-bit forms, `vfrec7` and `vfrsqrt7`, compares,
  classify, min, max and sign injection (`mvu_fdiv`).
- Reductions (integer, widening, FP ordered and the fixed unordered tree),
  slides, gathers, `vcompress`, mask logic, `vcpop`, `vfirst`,
  `vmsbf`/`vmsif`/`vmsof`, `viota`, `vid` and the scalar moves, with a
  three-stage FP adder of its own (`mvu_perm`).
- Unit-stride, strided, indexed (ordered and unordered) and segment loads and
  stores at EEW 8 to 64, masked, resuming from vstart, mask loads and stores,
  whole-register loads and stores and fault-only-first loads, with a per-page
  translation pre-pass and precise traps. Unit-stride segment accesses move
  whole beats in the bursts of a unit-stride access of the same bytes and
  write whole register groups.
- Kill, registered at the port, with committed-instruction completion,
  in-order responses, the bus-error interrupt and the idle output. A memory
  instruction commits at its first bus request, so repeated interrupt kills
  cannot hold it back forever.

## Build and test

The test command is `make check`. It makes the test inputs (FP vector
samples, and the Spike programs' images and replay files) once, and runs
`make lint`, `make elab`, `make formal`, `make coverage` and `make mutants`
side by side; each prints its wall time and exit status, and a failure of
one does not stop the others. `make coverage` builds every bench of
`dv/tests.list` with coverage and runs the list, so its verdicts are those
of `make test` and the list runs once. The test runner schedules builds and
runs with make, so the tests of a bench start as soon as it is built. The
mutant runner builds each unmutated bench first and then each mutant
through ccache, which serves all but the mutated module's C++. The check
needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
bitwuzla and Verible on the PATH, the Python packages softfloatpy and spike,
and the Debian packages gcc-riscv64-unknown-elf,
picolibc-riscv64-unknown-elf and ccache. `.ci/run` installs the packages
and runs it.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/mvu_top.f`); waivers are in `rtl/lint.vlt`, each with its reason |
| `make elab` | Yosys reads the whole design as synthesis does and fails on a latch, a combinational loop, an undriven bit or a multiply driven net, also after the coarse passes and on the flattened design |
| `make test` | every line of `dv/tests.list`; prints `N passed, N failed` |
| `make coverage` | `make test` built with line, branch and user coverage; fails below 90% lines or branches per unit or for the block, on an unreached cover point or on a failing test (exclusions in `dv/coverage_exclude.txt`) |
| `make formal` | SymbiYosys proofs of the FIFO, the retire table, the sequencer's scoreboard and pre-pass rule, the register file's arbiters, the load path's read ids and reorder buffer, the drain of loaded data into register writes and the store side; `FORMAL_FULL=1` adds the sequencer at full size and the load drain's full cover |
| `make mutants` | planted faults of the units in `dv/mutants/ci_units` against their tests |
| `make fpvec` | the FP acceptance run through the FMA, FP divide and reduction adder testbenches, `FPVEC_COUNT` sets per operation, format and rounding mode (one million by default), outside CI |
| `make long` | each random top-level test once for `LONG_CYCLES` cycles (200,000 by default), outside CI |
| `make synth`, `make synth-<unit>` | ORFS synthesis and timing on ASAP7 of the whole design or of one unit alone, with cells per unit and each unit's largest parts, outside CI |
| `make pnr`, `make pnr-table` | ORFS layout of every unit (large units by lane or engine module) and the table of its results, outside CI |
| `make netlist-test`, `make netlist-reset` | the `make synth` netlist of `mvu_top` running `top/top smoke 1` in Verilator, and leaving reset from unknown state in Icarus with every control output known, outside CI; `NETLIST_UNIT=<unit>` puts one unit's netlist in the RTL instead |
| `make model` | the Murphi protocol models, outside CI |

CI runs fixed-seed samples of the FP vectors instead of `make fpvec`: 2,000
sets per FMA operation, format and rounding mode (`unit/fma vectors`), 100 per
FP divide combination (`unit/fdiv vectors`), 2,000 per reduction adder
combination (`unit/perm_fadd vectors`) and 2,000 per combination of the
reference model's own FP arithmetic (`unit/ref/ref_fp sample`).

Test inputs the team writes are in `dv/tests/cases/`. Tests and coverage
points that fail on the current design stay in the suite and are listed in
`dv/known_failures.txt`. The specification is in `doc/` (reStructuredText),
the register header for software in `sw/mvu_csr.h`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| copy bandwidth, vle64/vse64 at LMUL 8, 40-cycle memory, unit testbench | 80% of 32 B/cycle per channel | read 84.5%, write 84.0% | `make test` (`unit/lsu bandwidth 1`) |
| copy bandwidth, same kernel at the top level | 80% of 32 B/cycle per channel | read 86.1%, write 86.1% | `make test` (`top/top copy_bw 1`) |
| chaining, producer's first write to consumer's first read, at the ports | 3 cycles | 3 cycles | `make test` (`top/top chain_latency 1`) |
| chaining inside the block, first `wr_done` of a group to its first approved read | 3 cycles | 1 cycle (ALU to ALU, load to ALU), 3 cycles (ALU to store at LMUL 8) | `make test` (`top/top chain_latency 1`) |
| chaining of reductions and slide-ups on a producer, first write to first read | 3 cycles | 1 cycle (vadd to vredsum, vfadd to vfredosum and vfredusum, vadd to vslideup, LMUL 8) | `make test` (`top/top perm_chain_latency 1`) |
| page fault, TLB response to trap response | 64 cycles | 2 cycles, 1 cycle behind older work (90 from the TLB response there) | `make test` (`top/top fault_latency 1`) |
| FMA rate, register-blocked `vfmacc.vf` kernel with vs2 in v0/v4 and accumulators v8 to v28 at LMUL 4 | 90% of peak, FP64 and FP32 | 96.0%, 96.0% | `make test` (`top/top fp_rate64 1`, `fp_rate32 1`) |
| FMA rate, same kernel on conflict-free register pairs | 90% of peak | 100%, 100% | `make test` (`top/top fp_rate64_free 1`, `fp_rate32_free 1`) |
| FMA rate on every vs2/accumulator pairing at LMUL 4, FP64 and FP32 | 90% of peak | 94.1% on the 8 pairings that share a bank, 100% on the other 48 | `make test` (`top/top fp_pairs64_m4 1`, `fp_pairs32_m4 1`) |
| FMA rate on every vs2/accumulator pairing at LMUL 2, FP64 and FP32 | 90% of peak | 100% on all 240 | `make test` (`top/top fp_pairs64_m2 1`, `fp_pairs32_m2 1`) |
| strided and indexed element requests per cycle while the bus accepts them, fixed 20-cycle memory | 1 per cycle | 1.00 (vlse64, vluxei64, vsse64, vsuxei64, vlse16) | `make test` (`top/top mem_rate 1`) |
| FMA results and flags per element against softfloat (CI sample) | no mismatch | 0 mismatches in 540,000 sets, 69% special | `make test` (`unit/fma vectors 1` to `4`) |
| FP divide unit results and flags per element against softfloat (CI sample) | no mismatch | 0 mismatches in 25,800 sets, 38% special | `make test` (`unit/fdiv vectors 1`) |
| reference-model FP arithmetic against softfloat (CI sample) | no mismatch | 0 mismatches in 906,000 sets | `make test` (`unit/ref/ref_fp sample 1`) |
| reduction FP adder results and flags against softfloat (CI sample) | no mismatch | 0 mismatches in 110,000 sets, 58% special | `make test` (`unit/perm_fadd vectors 1`) |
| FMA acceptance run, one million sets per operation, format and rounding mode (design-review row R13) | no mismatch, at least 30% special | 0 mismatches in 270,000,000 sets over 270 combinations, 69% special (at least 47% in each) | `make fpvec` with `FPVEC_BENCHES=fma` |
| reduction FP adder acceptance run, one million sets per combination | no mismatch, at least 30% special | 0 mismatches in 55,000,000 sets over 55 combinations, 57.7% special (at least 54.5% in each) | `make fpvec` with `FPVEC_BENCHES=perm_fadd` |
| FP divide unit acceptance run, one million sets per operation, format and rounding mode | no mismatch, at least 30% special | 0 mismatches in 258,000,000 sets over 258 combinations, 36.0% special (at least 35.0% in each) | `make fpvec` with `FPVEC_BENCHES=fdiv` |
| line and branch coverage of the RTL over the test list, counted from the end of each run's first reset | 90% per unit and for the block | block 94.6% lines, 99.4% branches; `mvu_vrf` 74.8% lines and `mvu_seq` 85.7% lines miss the target (see known issues), lowest branches `mvu_vrf` 95.1% | `make coverage` |
| cover points (cover properties and covergroup bins), counted from the end of each run's first reset | every point reached | 55 of 55 properties, 218 of 218 bins | `make coverage` |
| formal proofs | every task proved | 17 of 17 (3 more tasks run only with `FORMAL_FULL=1`) | `make formal` |
| protocol models on the registered kill, commit and pre-pass rules | no counterexample | none (message model 106,674 states, memory-path model 57,303 states); each of the six decision variants gives its expected counterexample | `make model` |
| mutants M02 and M09, equivalence with the design | proved equivalent or killed | both proved equivalent on this RTL (995 and 33 partitions) | `dv/mutants/prove.sh` |
| top-level testbench speed | none | 20,936 cycles in 5.9 s of CPU (about 3,500 cycles per CPU-second, on a machine shared with other runs) | `make test` (`top/top random 1`) |
| long random runs, 200,000 cycles each | no failure | `random`, `random_fault`, `random_units`, `random_units_fault`, `random_illegal` and `random_perm` passed, 201,343 to 224,566 cycles and 10,657 to 15,427 instructions each; `random_mem` passed at 330,595 cycles and 3,175 instructions | `make long` |
| CI, `.ci/run` on a clean clone, 8 cores | 30 minutes | 1,656 s on a machine shared with two syntheses (the checks side by side: lint 160 s, formal 223 s, elab 770 s, mutants 818 s, coverage 1,616 s) | `.ci/run` |

All figures in this table except the acceptance runs and the testbench
speed were measured on this build's RTL. The FP divide unit's and the reduction
adder's acceptance runs were made on the previous build, whose RTL of those
units is the same.

### Area and timing

Synthesis of each unit alone at 400 MHz (2.5 ns) at the slow corner, from
`make synth-<unit>` with the register-file macros, beside the cell budget
that the specification gives each unit. A unit more than a tenth past its
budget is redesigned.

| unit | cells | budget | worst setup slack |
|---|---|---|---|
| `mvu_issue` | 33,239 | 35,000 | +646 ps |
| `mvu_seq` | 53,982 | 55,000 | +934 ps |
| `mvu_vrf` | 106,605 | 100,000 | +479 ps |
| `mvu_ialu` | 49,254 | 50,000 | +224 ps |
| `mvu_imul` | 130,403 | 135,000 | +534 ps |
| `mvu_fma` | 152,606 | 155,000 | +616 ps |
| `mvu_fdiv` | 107,152 | 105,000 | +571 ps |
| `mvu_perm` | 75,029 | 70,000 | +85 ps |
| `mvu_lsu_addr` | 40,438 | 40,000 | +420 ps |
| `mvu_lsu_data` | 65,660 | 65,000 | +331 ps |

Every row was measured on the RTL of this build, after the unit-boundary
registers. Five units are past their budget, all within a tenth of it:
`mvu_perm` by 7.2% (it registers every port now, and was 70,797 cells
before), `mvu_vrf` by 6.6%, `mvu_fdiv` by 2.0%, `mvu_lsu_addr` by 1.1% and
`mvu_lsu_data` by 1.0%. The two field buffers of the segment path in
`mvu_lsu_data` and the error-address table of its read ids are
register-file macros, which the cell counts leave out.

`make synth` of the whole of `mvu_top` was run on the RTL at the start of
this build, that is the previous build's with its commit-pointer registers,
before the other unit-boundary registers of this one. It gives 799,911
cells and a worst setup slack of +151 ps at the slow corner, no failing
endpoint among 70,044. The worst path lies inside `mvu_imul`, from the
operand stage into its divider's quotient register, which this build
shortens by registering the divider's table entry at operand capture. The
worst path across a unit boundary (+234 ps) runs from the reduction
engine's state in `mvu_perm` into an operand collector of `mvu_vrf`, and
`mvu_perm` now sends its requests from a register. Cells per unit there:
`mvu_fma` 153,827, `mvu_imul` 128,150, `mvu_vrf` 106,415, `mvu_fdiv`
104,555, `mvu_perm` 69,619, `mvu_lsu_data` 65,275, `mvu_seq` 51,559,
`mvu_ialu` 47,914, `mvu_lsu_addr` 39,474, `mvu_issue` 32,846, top level
277. The largest parts are the lanes of the FMA (144,121), the FP divide
unit (92,933), the multiplier (92,110, with its divider 17,736) and the
integer ALU (35,420), the register file's operand collectors (82,562), the
sequencer's scoreboard (39,201), the memory units' own control (25,546 in
`mvu_lsu_data`, 16,439 in `mvu_lsu_addr`) and their walker (19,120) and
store beat stage (16,619), and the permutation unit's three engines
(24,643, 24,589 and 19,412).

### Layout

Units laid out alone from `syn/config.mk` and `syn/constraint.sdc` with
`make pnr` (two threads each), read into one table by `make pnr-table`.
Every net is routed, the detailed router left no DRC violation, and setup
and hold slack are positive at the slow (WC) and fast (BC) corner with
extracted parasitics. `mvu_imul_lane` and `mvu_fdiv_lane` took 2.4 and 2.6
hours from global routing on, at up to 7.0 GB each, and their RTL is the
same in this build.

| unit | cells | area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | unrouted nets |
|---|---|---|---|---|---|---|---|---|
| `mvu_ialu_lane` | 8,238 | 845.4 | +56.2 ps | +104.7 ps | +806.7 ps | +51.5 ps | 0 | 0 |
| `mvu_imul_lane` | 21,309 | 2,671.0 | +205.3 ps | +73.3 ps | +891.9 ps | +36.8 ps | 0 | 0 |
| `mvu_fdiv_lane` | 20,207 | 2,381.0 | +177.0 ps | +63.4 ps | +1,133.9 ps | +39.4 ps | 0 | 0 |

### Netlist tests

Both netlist tests pass on the netlist of the whole-design run above
(799,911 cells with the register-file macros, at this build's start).
`make netlist-test` writes every cell in place as its Liberty function and
builds the netlist in Verilator in 1,146 s at 6.5 GB, and `top/top smoke 1`
passes on it. `make netlist-reset` builds it in Icarus in 100 s at 9.3 GB
and leaves reset from unknown state with all 12 control outputs known,
`resp_o` included. With `NETLIST_UNIT`, the netlist of one unit from
`make synth-<unit>` runs inside the RTL of the rest: `mvu_fma` passes
`top/top fp_random 1` and `mvu_issue` passes `top/top smoke 1` that way on the previous build, and
both leave reset with their control outputs known.

## Known issues

Each line is a known gap of this build and its reason.

- Unit-stride segment accesses spread each beat into, and gather it from,
  the field buffers one field element per cycle, so an EEW 8 segment
  access moves about one byte per cycle. Runs of a masked segment access
  break at each inactive segment, so a line can be read or written twice. At
  a fault or a fault-only-first trim in the last segment a load writes every
  field of each group it touches, with no byte enabled for a field that has
  no element. The load merge stays about 2,500 cells above its size before
  whole-beat segments.
- `bus_err_addr_o` comes straight from a register-file macro's output in the
  cycle of the interrupt, so its timing depends on the output budget of the
  block's parent.
- A kill can wait long for `kill_done_o`. A memory instruction now commits
  at its first bus request, so a kill that follows must wait for its
  response, which comes when its whole pre-pass has cleared. For an ordered
  indexed load over many pages the pre-pass runs only a few elements ahead
  of the data phase, so `top/top mem_irq_progress 1` (a 512-element
  `vloxei8.v` on a 200-cycle memory) measured 100,733 cycles from `kill_i`
  to `kill_done_o`.
- Five units are past their cell budget, within a tenth of it
  (`make synth-<unit>`): `mvu_perm` 75,029 of 70,000, `mvu_vrf` 106,605 of
  100,000, `mvu_fdiv` 107,152 of 105,000, `mvu_lsu_addr` 40,438 of 40,000
  and `mvu_lsu_data` 65,660 of 65,000. About 3,000 cells of `mvu_vrf` are
  buffers on operand fields that are constant zero because a requester
  never reads that operand, which the unit's ports force on it.
- `mvu_perm` meets 400 MHz alone with +85 ps, on a path through the mask
  engine's table lookup (`make synth-mvu_perm`). Its own throughput fell by
  about 6% in `unit/perm compress 1` and `scalar 1` with the registers on its
  ports, because requests, writes and completions leave a cycle later.
- Four channels between units keep logic on both sides of the boundary:
  `wr_done` and `vrf_rq_valid` (the chaining loop, where a register makes
  ALU-to-ALU chaining 4 cycles), `rq_ready` and `wr_ready`. The dispatch
  ready of `mvu_lsu_addr` leaves through one AND with the reset. The
  architecture document gives the reason for each and what a register would
  cost. The levels were counted on each unit synthesized alone, so a
  channel's depth on the far side was not measured again where only the
  near side changed.
- The top-level `kill_i` now reaches the move-report registers of
  `mvu_lsu_data` through a few gates, so that input no longer has a whole
  cycle inside the block.
- The dispatch buffer of `mvu_seq` is checked by simulation assertions
  only; the sequencer proof does not model it.
- `mvu_vrf` has a `wr_credit` output that `mvu_top` leaves unconnected,
  although the interface table of the architecture document lists it. The
  FMA and the multiplier count their own credits from the write handshake.
- `make synth` of the whole design was last completed on the RTL at the
  start of this build (see above), before most of its unit-boundary
  registers, so the whole block's timing with them is not measured.
- `make pnr` has completed three units of twelve, each with every net
  routed, no DRC violation and positive setup and hold slack at both corners
  (table above). `mvu_perm_mask` was stopped in detailed routing at 1,592
  violations after its second iteration, for lack of time and memory on a
  shared machine. `mvu_perm_red` and `mvu_perm_move` ran to global routing
  with positive slack at both corners (estimated parasitics), on the RTL of
  the previous build; this build changed all three permutation engines, so
  they must be laid out again. `mvu_vrf_lane`, `mvu_issue`, `mvu_lsu_addr`,
  `mvu_fma_lane` and `mvu_lsu_data` were not started. `mvu_seq` (53,982
  cells) has no lane or engine module and no size parameter, so it is not
  laid out. A unit takes two to three hours with two threads on this
  machine, and `make pnr` stops at the first unit that fails unless it runs
  with `-k`. The fast-corner Liberty files have arcs on XOR2, XNOR2 and
  half-adder cells that the slow-corner ones lack (STA-1111 warnings), so
  fast-corner timing of those cells may be off.
- The proofs of the load drain and the store side are bounded at depths 10
  and 7, which reach one load's first register writes and a store's first W
  beat. They leave out unit-stride segment runs. With them the load drain
  proof fails at step 7 on `ByteBeforeCompletion`; its watched-byte checker
  places a run's bytes in one register group while a segment run spreads
  them over several, and the counterexample was not analysed further.
  Segment data is checked in simulation against the reference model. The
  proofs also leave out masked writes, error responses, the ordering between
  loads and stores and W beats sent ahead of their AW. The arbiters'
  absolute bound holds only for the oldest bid of a bank; younger bids can
  wait without bound behind older traffic. The pre-pass rule is proved for
  compute writes only, since memory writes are not gated by `mvu_seq`. The
  sequencer and the load path's read side are proved at reduced size in CI
  (full-size sequencer and the load drain's full cover with
  `make formal FORMAL_FULL=1`).
- The netlist test runs only `top/top smoke 1` on the whole netlist, which
  uses no arithmetic unit but the integer ALU. The in-place cell translation
  of `make netlist-test` is checked by passing runs and one planted netlist
  fault, not by an equivalence proof.
- `make elab` checks after `opt` and `memory -nomap` only. A driver that
  `fsm`, `wreduce`, `peepopt`, `alumacc` or `share` would strip is seen by
  synthesis, not by `make elab`.
- Coverage counts from the first clock edge after the first reset of each
  run has ended, so the reset arms of the design count only through the few
  tests that reset again under traffic, and what a run reaches between the
  release and that edge is not counted. The exclusion of arms that end in
  `return` removes 109 points that Verilator cannot count.
- `make coverage` fails on the line figures of `mvu_vrf` and `mvu_seq`
  since counting starts after reset. Verilator 5.052 increments the block
  point of some `always_comb` blocks only in its time-0 initial evaluation
  (`_eval_initial`) and never in the cycle evaluation, so those points read
  0 although the blocks run. The generated code shows this for the blocks
  of `mvu_vrf_age_arb`, which lose all 8 of their points. The other 60
  missed block points in files below 90% (28 more in `mvu_vrf`, 6 in
  `mvu_seq` and its scoreboard, 26 in five other units) were not each
  traced to the same cause. No test can reach such a point, so it needs a
  rule in `dv/coverage_exclude.txt` like the one for `return` arms, which
  is not written yet.
- Chaining from the ALU to a store at LMUL 8 measures 3 cycles inside the
  block, at its target with no margin, but the wait is not in the chaining
  loop. In `top/top chain_latency 1` the store's first data request reaches
  `mvu_seq` 8 cycles after the store's dispatch and 3 cycles after the
  `vadd`'s first write, and it is forwarded in the cycle it arrives. The
  figure is the store's own start-up in the memory units, which the
  register file's operand read-ahead made visible by moving the `vadd`'s
  first write a cycle earlier (it was 2 before).
- `top/top random_mem` (85 to 171 s per seed) and `perm_fred_nan 1` run long
  on a loaded machine, within the runner's 300-second limit.
- `top/top mem_reset 1` passes, but its reset points follow the observed
  TLB and bus handshakes of one access, so a timing change elsewhere can
  move them off the state the test means to reach.
- The bound of `top/top mem_kill_progress 1` uses margins of its own (100
  cycles for a kill, 20 for the reissue, 40 per element), and the test
  assumes a translation buffer of fewer than 64 entries, which the
  specification does not give.
- A load may wait longer than it needs behind completed stores, because
  completed stores are kept as two byte spans.
- An instruction with vl 0 can complete in the ALU and the FP divide unit
  before older instructions of the same unit.
- The protocol models take a TLB request in the step that raises it. The
  specification allows a flushed pre-pass to withdraw its request, which the
  RTL never does and the models do not cover. The models give each program at
  most one interrupt, so they cannot show a livelock under repeated kills.
- `.ci/run` on a clean clone took 1,656 s on 8 cores shared with two
  syntheses, within its 30 minutes by less than 3 minutes. Its CPU time was
  not measured, so the time it needs on two cores is not known; the
  previous build's run took 184 CPU-minutes before the mutants built
  through ccache. The coverage run of the test list is its longest part.
- Mutant M36 left the table, because the multiplier line it changed is
  gone (its writes now leave from a register). No row was drawn in its
  place.
