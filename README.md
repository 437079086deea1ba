# Matera-VPU

Matera-VPU is a RISC-V vector unit for V 1.0 plus Zvfh with
VLEN 512 and ELEN 64. One copy sits beside each RV64 core. It receives vector
instructions after scalar commit, answers each of them in order, translates its
own addresses through the core's TLB and moves data over a 256-bit AXI4 master.
Data moves in 256-bit element groups over four 64-bit lanes, and up to eight
instructions are in flight, chained through a group-granular scoreboard.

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

## Features

- Decode and every legality check of V and Zvfh as Spike applies them,
  vsetvl, vsetvli, vsetivli and the vector CSRs (`mvu_issue`).
- Integer arithmetic, compares, moves and fixed point at one group per cycle
  (`mvu_ialu`).
- Integer multiply, multiply-add, `vsmul`, divide and remainder (`mvu_imul`).
- FP add, multiply and fused multiply-add in FP16, FP32 and FP64 with their
  widening forms, one group per cycle, subnormals at full rate (`mvu_fma`).
- FP divide, square root, conversions, estimates, compares and sign injection
  (`mvu_fdiv`).
- Reductions, slides, gathers, `vcompress` and the mask instructions
  (`mvu_perm`).
- Unit-stride, strided, indexed and segment loads and stores at EEW 8 to 64,
  with a per-page translation pre-pass and precise traps (`mvu_lsu_addr`,
  `mvu_lsu_data`).
- Kill with committed-instruction completion, in-order responses, the
  bus-error interrupt and the idle output.

## Build and test

The test command is `make check`. It makes the test inputs once and runs
`make coverage`, `make mutants`, `make elab`, `make formal` and `make lint`
side by side under one make job pool with a slot per core (`CHECK_JOBS`),
and it fails when any of them fails. It needs Verilator 5.052, slang, Yosys
with read_slang, SymbiYosys with bitwuzla and Verible on the PATH, the
Python packages softfloatpy and spike, and the Debian packages
gcc-riscv64-unknown-elf, picolibc-riscv64-unknown-elf and ccache. `.ci/run`
installs the packages (rumur and device-tree-compiler as well) and runs
`make check`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/mvu_top.f`); waivers are in `rtl/lint.vlt`, each with its reason |
| `make elab` | Yosys reads the whole design as synthesis does and fails on a latch, a combinational loop, an undriven bit or a multiply driven net, also after the coarse passes and on the flattened design |
| `make test` | every line of `dv/tests.list`; prints `N passed, N failed` |
| `make coverage` | `make test` built with line, branch and user coverage; fails below 90% lines or branches per unit or for the block, on an unreached cover point or on a failing test (exclusions in `dv/coverage_exclude.txt`) |
| `make formal` | SymbiYosys proofs of the FIFO, the retire table, the sequencer's scoreboard, pre-pass rule and dispatch buffer, the register file's arbiters, the load path's read ids and reorder buffer, the drain of loaded data into register writes and the store side; `FORMAL_FULL=1` adds the sequencer at full size and the load drain's segment tasks |
| `make mutants` | planted faults of the units in `dv/mutants/ci_units` against their tests |
| `make fpvec` | the FP acceptance run through the FMA, FP divide and reduction adder testbenches, `FPVEC_COUNT` sets per operation, format and rounding mode (one million by default), outside CI |
| `make long` | each random top-level test once for `LONG_CYCLES` cycles (200,000 by default), outside CI |
| `make synth`, `make synth-<unit>` | ORFS synthesis and timing on ASAP7 of the whole design or of one unit alone, with cells per unit and each unit's largest parts, outside CI |
| `make pnr`, `make pnr-table` | ORFS layout of every unit, whole or by the modules it is built from, and the table of the results; goes on past a failing unit and fails at the end, outside CI |
| `make netlist-test`, `make netlist-reset` | the `make synth` netlist of `mvu_top` running `top/top smoke 1` in Verilator, and leaving reset from unknown state in Icarus with every control output known, outside CI; `NETLIST_UNIT=<unit>` puts one unit's netlist in the RTL instead |
| `make model` | the Murphi protocol models, outside CI |

The specification is in `doc/` (reStructuredText), and the register header for
software is `sw/mvu_csr.h`. The verification plan describes how the checks
are scheduled (section "Results in detail") and how CI samples the FP vectors
(section "FP vectors").

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| copy bandwidth, vle64/vse64 at LMUL 8, 40-cycle memory, unit testbench | 80% of 32 B/cycle per channel | read 84.5%, write 84.0% | `make test` (`unit/lsu bandwidth 1`) |
| copy bandwidth in the unit testbench on interleaved and scattered frames, from a page-aligned base and from one inside the page, middle 80% of the beats | 80% of 32 B/cycle per channel | read 87.0% to 87.5%, write 85.9% to 87.5% | `make test` (`unit/lsu bandwidth_frames 1` to `4`) |
| copy bandwidth, same kernel at the top level | 80% of 32 B/cycle per channel | read 86.1%, write 86.1% | `make test` (`top/top copy_bw 1`) |
| copy bandwidth, 48 KiB at the top level, source and destination frames interleaved (frame F + 2k and F + 2k + 1), four placements | 80% of 32 B/cycle per channel | read and write 85.8% to 86.9% | `make test` (`top/top copy_bw_interleaved 1` to `4`) |
| copy bandwidth, same copy on frames scattered at random over the physical space, four placements | 80% of 32 B/cycle per channel | read and write 85.8% to 86.9% | `make test` (`top/top copy_bw_scattered 1` to `4`) |
| chaining, producer's first write to consumer's first read, at the ports | 3 cycles | 3 cycles | `make test` (`top/top chain_latency 1`) |
| chaining inside the block, first `wr_done` of a group to its first approved read | 3 cycles | 1 cycle (ALU to ALU, load to ALU), 3 cycles (ALU to store at LMUL 8) | `make test` (`top/top chain_latency 1`) |
| chaining of reductions and slide-ups on a producer, first write to first read | 3 cycles | 1 cycle (vadd to vredsum, vfadd to vfredosum and vfredusum, vadd to vslideup, LMUL 8) | `make test` (`top/top perm_chain_latency 1`) |
| page fault, TLB response to trap response | 64 cycles | 2 cycles, 1 cycle behind older work (90 from the TLB response there) | `make test` (`top/top fault_latency 1`) |
| FMA rate, register-blocked `vfmacc.vf` kernel with vs2 in v0/v4 and accumulators v8 to v28 at LMUL 4 | 90% of peak, FP64 and FP32 | 96.0%, 96.0% | `make test` (`top/top fp_rate64 1`, `fp_rate32 1`) |
| FMA rate, same kernel on conflict-free register pairs | 90% of peak | 100%, 100% | `make test` (`top/top fp_rate64_free 1`, `fp_rate32_free 1`) |
| FMA rate on every vs2/accumulator pairing at LMUL 4, FP64 and FP32 | 90% of peak | 94.1% on the 8 pairings that share a bank, 100% on the other 48 | `make test` (`top/top fp_pairs64_m4 1`, `fp_pairs32_m4 1`) |
| FMA rate on every vs2/accumulator pairing at LMUL 2, FP64 and FP32 | 90% of peak | 100% on all 240 | `make test` (`top/top fp_pairs64_m2 1`, `fp_pairs32_m2 1`) |
| strided and indexed element requests per cycle, fixed 20-cycle memory, counting from the first to the last request only the cycles in which the address channel is ready and fewer than 32 reads or 16 writes are outstanding | 1 per cycle | 1.00 (vlse64, vluxei64, vsse64, vsuxei64, vlse16) | `make test` (`top/top mem_rate 1`) |
| first ARVALID or AWVALID of masked strided, indexed and segment accesses after acceptance, over k leading inactive elements, and the response with no active element | none | first request 17 to 42 cycles (strided), 17 to 33 (indexed), 24 to 61 (segment, vl 256) for k = 0 to vl - 1; no active element 29 cycles (vl 512) and 21 (vl 256), against 28 and 20 for masked `vle8.v` | `make test` (`top/top mem_first_request_load 1`, `mem_first_request_store 1`) |
| FMA results and flags per element against softfloat (CI sample) | no mismatch | 0 mismatches in 540,000 sets, 69% special | `make test` (`unit/fma vectors 1` to `4`) |
| FP divide unit results and flags per element against softfloat (CI sample) | no mismatch | 0 mismatches in 25,800 sets, 38% special | `make test` (`unit/fdiv vectors 1`) |
| reference-model FP arithmetic against softfloat (CI sample) | no mismatch | 0 mismatches in 906,000 sets | `make test` (`unit/ref/ref_fp sample 1`) |
| reduction FP adder results and flags against softfloat (CI sample) | no mismatch | 0 mismatches in 110,000 sets, 58% special | `make test` (`unit/perm_fadd vectors 1`) |
| FMA acceptance run, one million sets per operation, format and rounding mode (design-review row R13) | no mismatch, at least 30% special | 0 mismatches in 270,000,000 sets over 270 combinations, 69% special (at least 47% in each) | `make fpvec` with `FPVEC_BENCHES=fma` |
| reduction FP adder acceptance run, one million sets per combination | no mismatch, at least 30% special | 0 mismatches in 55,000,000 sets over 55 combinations, 57.7% special (at least 54.5% in each) | `make fpvec` with `FPVEC_BENCHES=perm_fadd` |
| FP divide unit acceptance run, one million sets per operation, format and rounding mode | no mismatch, at least 30% special | 0 mismatches in 258,000,000 sets over 258 combinations, 36.0% special (at least 35.0% in each) | `make fpvec` with `FPVEC_BENCHES=fdiv` |
| line and branch coverage of the RTL over the test list, counted from the end of each run's first reset | 90% per unit and for the block | block 99.7% lines, 99.5% branches; lowest `mvu_vrf`, 96.7% lines and 95.1% branches | `make coverage` |
| cover points (cover properties and covergroup bins), counted from the end of each run's first reset | every point reached | 68 of 68 properties, 218 of 218 bins | `make coverage` |
| formal proofs | every task proved | 19 of 19 (4 more tasks run only with `FORMAL_FULL=1`) | `make formal` |
| protocol models on the registered kill, commit and pre-pass rules | no counterexample | none (message model 106,674 states, memory-path model 65,959 states); each of the six decision variants gives its expected counterexample | `make model` |
| mutants M02 and M09, equivalence with the design | proved equivalent or killed | both proved equivalent (996 and 34 partitions) on the RTL of `mvu_issue` and `mvu_seq`, which this build does not change | `dv/mutants/proofs/prove.sh` |
| top-level testbench speed | none | 20,744 cycles in about 7 s of CPU in the coverage build (about 3,000 cycles per CPU-second) | `make test` (`top/top random 1`) |
| long random runs, 200,000 cycles each | no failure | `random`, `random_fault`, `random_units`, `random_units_fault`, `random_illegal` and `random_perm` passed, 201,585 to 222,216 cycles and 10,658 to 16,753 instructions each; `random_mem` passed at 206,166 cycles and 2,173 instructions | `make long` |
| CI, `.ci/run` on a clean clone with an empty HOME | 30 minutes on 8 cores, 100 minutes on 2 | this build, 8 cores at 2.0 GHz with no other work: 1,738 s wall, 12,788 s CPU, passed (coverage 1,106 s, mutants 1,647 s, elab 399 s, formal 256 s, lint 120 s); not run on 2 cores. Previous build at 2.6 GHz: 1,154 s wall and 8,552 s CPU on 8 cores, 3,488 s pinned to cores 0 and 1 | `.ci/run` |

Most figures of the table come from the logs of the eight-core `.ci/run` of
the CI row, on this build's RTL. The verification plan (section "Build of
each figure") names the few that come from earlier builds.

### Area and timing

Each unit is synthesized alone on this build's RTL with `make synth-<unit>`,
at 400 MHz (2.5 ns) and the slow corner, and is shown beside the cell budget
that the specification gives it. A unit more than a tenth past its budget is
redesigned.

| unit | cells | budget | worst setup slack |
|---|---|---|---|
| `mvu_issue` | 33,462 | 35,000 | +644 ps |
| `mvu_seq` | 54,687 | 55,000 | +1,302 ps |
| `mvu_vrf` | 106,599 | 100,000 | +486 ps |
| `mvu_ialu` | 49,538 | 50,000 | +229 ps |
| `mvu_imul` | 131,304 | 135,000 | +716 ps |
| `mvu_fma` | 152,980 | 155,000 | +633 ps |
| `mvu_fdiv` | 106,357 | 105,000 | +513 ps |
| `mvu_perm` | 75,073 | 70,000 | +601 ps |
| `mvu_lsu_addr` | 42,681 | 40,000 | +469 ps |
| `mvu_lsu_data` | 65,573 | 65,000 | +445 ps |
| `mvu_top`, whole, `make synth` | 824,566 | about 800,000 | +158 ps (no failing endpoint) |

The whole-design run is on this build's RTL. Its ports meet the clock by
+1,166 ps. Paths between units met it by +382 ps or more in the previous
build's run, and were not extracted again (verification plan, section
"Whole-design synthesis").

### Layout

`make pnr` lays out each entry of its list alone with the OpenROAD flow on
ASAP7, from `syn/config.mk` and `syn/constraint.sdc`, and then runs `make
pnr-table`, which reads every report into one table. It goes on past a
failing entry and fails at the end when any entry lacks a passing report.
`mvu_issue`, `mvu_seq` and `mvu_lsu_addr` are laid out whole, `mvu_lsu_data`
with a 16-entry reorder buffer, and the other units by the modules they are
built from: one lane of `mvu_fma`, `mvu_imul`, `mvu_fdiv`, `mvu_ialu` and
`mvu_vrf`, the three engines of `mvu_perm`, the divider of `mvu_imul`, and the
operand collector of the FMA's row in `mvu_vrf`. The logic each of these
units keeps at its own level is in no layout (known issues). A layout passes
when every net is routed, the detailed router leaves no DRC violation, and
setup and hold slack are zero or more at the slow (WC) and fast (BC) corner
with extracted parasitics.

| entry | cells | area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | unrouted nets | RTL |
|---|---|---|---|---|---|---|---|---|---|
| `mvu_perm_mask` | 18,599 | 2,163.4 | +96.3 ps | +55.4 ps | +1,102.9 ps | +36.7 ps | 0 | 0 | this build |
| `mvu_perm_move` | 24,855 | 7,291.9 | +36.5 ps | +66.0 ps | +1,025.5 ps | +24.6 ps | 0 | 0 | this build |
| `mvu_issue` | 25,644 | 3,410.3 | +358.4 ps | +46.7 ps | +1,174.6 ps | +34.6 ps | 0 | 0 | this build |
| `mvu_vrf_lane` | 930 | 1,191.1 | +1,659.4 ps | +43.3 ps | +1,706.3 ps | +19.8 ps | 0 | 0 | this build |
| `mvu_lsu_addr` | 39,986 | 5,388.1 | +91.0 ps | +72.7 ps | +1,118.4 ps | +37.0 ps | 0 | 0 | this build |
| `mvu_fma_lane` | 33,343 | 4,348.8 | +189.8 ps | +44.7 ps | +1,148.2 ps | +24.5 ps | 0 | 0 | this build |
| `mvu_ialu_lane` | 8,238 | 845.4 | +56.2 ps | +104.7 ps | +806.7 ps | +51.5 ps | 0 | 0 | earlier build, unchanged since |
| `mvu_imul_lane` | 21,309 | 2,671.0 | +205.3 ps | +73.3 ps | +891.9 ps | +36.8 ps | 0 | 0 | earlier build, unchanged since |
| `mvu_fdiv_lane` | 20,207 | 2,381.0 | +177.0 ps | +63.4 ps | +1,133.9 ps | +39.4 ps | 0 | 0 | earlier build, unchanged since |
| `mvu_perm_red` | 22,927 | 2,667.8 | +256.7 ps | +50.7 ps | +1,367.3 ps | +26.1 ps | 0 | 0 | earlier build, unchanged since |

`mvu_seq`, `mvu_lsu_data`, `mvu_imul_div` and `mvu_vrf_collect` have no
layout yet (known issues), so `make pnr` still fails. Each entry above was
run as `make pnr-<entry>`, several side by side, and the four from earlier
builds were not run again, because neither their RTL nor the flow settings
have changed since. The verification plan (section "Layout runs") gives the
times, the memory and the router's progress.

### Netlist tests

Both netlist tests passed on the netlist of the previous build's
whole-design `make synth` run (823,627 cells), whose RTL differs from this
build's only in the mask engine of `mvu_perm`. They were not run again on
this build's netlist. `make netlist-test` runs `top/top smoke 1` on it in
Verilator, and `make netlist-reset` brings it out of reset from unknown state in
Icarus with all 12 control outputs known, `resp_o` included. With
`NETLIST_UNIT`, the `make synth-<unit>` netlists of `mvu_fma` and `mvu_issue`
passed `top/top fp_random 1` and `top/top smoke 1` inside the RTL of the rest
on the previous build, and both left reset with their control outputs known.

## Known issues

Each line is a known gap of this build and its reason. Tests and cover points
that fail on the current design stay in the suite and are listed in
`dv/known_failures.txt`. The verification plan (section "Known issues") tells
the longer story where there is one.

- Unit-stride segment accesses move about one byte per cycle at EEW 8, because
  the field buffers take and give one field element per cycle.
- `bus_err_addr_o` comes straight from a register-file macro's output in the
  cycle of the interrupt, so its timing depends on the output budget of the
  block's parent.
- A kill can wait long for `kill_done_o` behind an ordered indexed load over
  many pages (100,580 cycles in `top/top mem_irq_progress 1`), because the
  committed load responds only when its whole pre-pass has cleared.
- Five units are past their cell budget, all within a tenth of it (area
  table). Part of the excess of `mvu_vrf` is buffers on operand fields that
  are constant zero, which the unit's ports force on it, and most of that of
  `mvu_lsu_addr` is the run plan of unmasked unit-stride segment accesses.
- `mvu_perm` lost about 6% of its throughput in `unit/perm compress 1` and
  `scalar 1` to the registers on its ports.
- Four channels between units (`wr_done`, `vrf_rq_valid`, `rq_ready` and
  `wr_ready`) keep logic on both sides of the boundary, because a register
  there costs a cycle of chaining or more cells than the unit's limit
  (architecture document, section "Unit boundaries").
- The top-level `kill_i` now reaches the move-report registers of
  `mvu_lsu_data` through a few gates, so that input no longer has a whole
  cycle inside the block.
- `make pnr` fails, because four of its fourteen entries have no layout.
  The detailed router of `mvu_seq` (54,687 cells) held 11.8 GB a third of
  the way through its first iteration, more than the machine could give
  beside the other layouts, so it was stopped. `mvu_lsu_data` at a 16-entry
  reorder buffer (65,575 cells) stops at clock tree synthesis, because three
  clock buffers of the register-file macros land in a 4 um channel between
  macros that their 2 um halos close, and detailed placement cannot move
  them out. `mvu_imul_div` (17,944 cells) and `mvu_vrf_collect` (16,830
  cells) were synthesized and floorplanned but not routed, for lack of time.
- The logic that `mvu_fma`, `mvu_imul`, `mvu_fdiv`, `mvu_ialu`, `mvu_vrf` and
  `mvu_perm` keep at their own level is in no layout: their own control and
  queues, the eight smaller operand collectors and both arbiters of
  `mvu_vrf` (the arbiters have no registers of their own, so the constraint
  file cannot time them alone), and the five write-buffer macros of
  `mvu_fma`. `make synth` times all of it with the rest.
- The detailed router needs 9 to 14 GB for a module of 20,000 to 43,000
  cells, most of it in the stubborn-tile iterations, so two such layouts at
  once fill a 24 GB machine.
- CI took 12,788 s of CPU on this build's machine (2.0 GHz), so on two such
  cores it would likely take about 107 minutes, past the 100-minute target.
  It was not run pinned to two cores.
- Fast-corner timing of XOR2, XNOR2 and half-adder cells may be off, because
  the fast-corner Liberty files have arcs on them that the slow-corner ones
  lack (STA-1111 warnings).
- The proofs of the load drain and the store side are bounded at depths 10
  and 7, which hold one whole plain load and one whole store of one beat, so
  in CI they check no register write of a segment load (first written at
  step 12). The segment tasks at depth 14 run with `FORMAL_FULL=1` only,
  because `bmc_seg_full` took 1,214 s on a loaded machine.
- The memory proofs leave out the ordering between loads and stores, and the
  store checker refuses W beats sent before their AW is presented, which
  AXI allows but the design never does.
- The arbiters' absolute bound holds only for the oldest bid of a bank,
  because younger bids can wait behind older traffic without bound.
- The netlist test runs only `top/top smoke 1` on the whole netlist, which
  uses no arithmetic unit but the integer ALU, and its in-place cell
  translation is checked by passing runs and one planted fault, not by an
  equivalence proof.
- `make elab` checks after `opt` and `memory -nomap` only, so a driver that
  `fsm`, `wreduce`, `peepopt`, `alumacc` or `share` would strip is seen by
  synthesis, not by `make elab`.
- Coverage counts from the first clock edge after the first reset of each
  run, so the design's reset arms count only through the tests that reset
  again under traffic.
- The coverage build turns Verilator's block splitting off (`-fno-split`),
  because the split moved the line counters of 105 points into blocks that
  run only at time 0.
- The block point of an `always_comb` without branches shows little, because
  Verilator evaluates such a block whenever the logic driving its inputs is
  evaluated, not only when an input changes.
- Chaining from the ALU to a store at LMUL 8 is at its 3-cycle target with no
  margin, because of the store's own start-up in the memory units.
- An instruction whose two sources share a register group at different
  widths (`vfwadd.w.vv v16, v4, v4`, or a reduction whose vs1 lies in vs2)
  keeps all its reads until it completes, so a younger writer of any of its
  source registers waits for its completion instead of its last read
  (design-review row V3).
- `top/top mem_reset 1` passes, but its reset points follow the observed TLB
  and bus handshakes of one access, so a timing change elsewhere can move them
  off the state the test means to reach.
- The bound of `top/top mem_kill_progress 1` uses margins of its own (100
  cycles for a kill, 20 for the reissue, 40 per element), and the test assumes
  a translation buffer of fewer than 64 entries, which the specification does
  not give.
- A store waits for every older load whose lowest-to-highest byte range
  overlaps it, so on scattered frames a store can wait for the data of an
  older load whose pages lie on both sides of its own.
- A masked unit-stride segment access joins its field elements into runs as
  they resolve, so its first bus request waits for the field elements of
  its first 32-byte line (up to 32 cycles at EEW 8), where an unmasked one
  needs only its first translation.
- Only an instruction whose element count leaves no body (vl 0, or `vstart`
  at or past that count) gives up its register groups at decode. A
  `vslideup` by vl or more and an instruction whose mask enables no element
  keep their groups until they complete in order, so a later reader of those
  groups waits for the older instructions of their unit, because decode does
  not compare the slide offset and cannot see the mask.
- The protocol models take a TLB request in the step that raises it and give
  each program at most one interrupt, so they cover no withdrawn request and
  cannot show a livelock under repeated kills.
- The runners' limits are wall time, so other work on the machine can push a
  run past them (verification plan, section "CI time").
- `top/top spike 10` replays 368 instructions over about 320,000 cycles and
  takes 71 to 76 s of CPU in this build's CI runs, so on a loaded machine it has run past the 150 s
  a line may take (161 s and 175 s in two eight-core runs beside other
  work). Its program is not shortened yet.
- The specification gives no number for the time to an access's first bus
  request, so the tests bound it with margins of their own: the 200-cycle
  kill gap of the forward-progress tests, 24 cycles from the first
  translation in `unit/lsu segment_first_burst 1` (64 when masked), and a
  bound from acceptance that does not grow with the number of leading
  inactive elements in the first-request latency test (verification plan,
  section "Memory, kill and reset tests").
- No test bounds the pre-pass rate of indexed accesses across index groups
  at index EEW 16 to 64, so a fault that costs a cycle per group there
  passes every test (verification plan, section "Pre-pass rate of indexed
  accesses").
- Mutant M36 left the table, because the multiplier line it changed is gone
  (its writes now leave from a register). No row was drawn in its place.
