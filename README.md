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
  translation pre-pass and precise traps.
- Kill, registered at the port, with committed-instruction completion,
  in-order responses, the bus-error interrupt and the idle output.

## Build and test

The test command is `make check`. It runs `make lint`, then `make elab`,
`make formal` and `make coverage` side by side, and `make mutants` after the
coverage run. `make coverage` builds every bench of `dv/tests.list` with
coverage and runs the list, so its verdicts are those of `make test` and the
list runs once. Each target prints its wall time and exit status. The check
needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
bitwuzla and Verible on the PATH, the Python packages softfloatpy and spike,
and the Debian packages gcc-riscv64-unknown-elf and
picolibc-riscv64-unknown-elf. `.ci/run` installs the packages and runs it.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/mvu_top.f`); waivers are in `rtl/lint.vlt`, each with its reason |
| `make elab` | Yosys reads the whole design as synthesis does and fails on a latch, a combinational loop, an undriven bit or a multiply driven net, also after the coarse passes and on the flattened design |
| `make test` | every line of `dv/tests.list`; prints `N passed, N failed` |
| `make coverage` | `make test` built with line, branch and user coverage; fails below 90% lines or branches per unit or for the block, on an unreached cover point or on a failing test (exclusions in `dv/coverage_exclude.txt`) |
| `make formal` | SymbiYosys proofs of the FIFO, the retire table, the sequencer's scoreboard and pre-pass rule, the register file's arbiters and the load path's read ids and reorder buffer; `FORMAL_FULL=1` adds the sequencer at full size |
| `make mutants` | planted faults of the units in `dv/mutants/ci_units` against their tests |
| `make fpvec` | the FP acceptance run through the FMA, FP divide and reduction adder testbenches, `FPVEC_COUNT` sets per operation, format and rounding mode (one million by default), outside CI |
| `make long` | each random top-level test once for `LONG_CYCLES` cycles (200,000 by default), outside CI |
| `make synth`, `make synth-<unit>` | ORFS synthesis and timing on ASAP7 of the whole design or of one unit alone, with cells per unit and each unit's largest parts, outside CI |
| `make pnr`, `make pnr-table` | ORFS layout of every unit (large units by lane or engine module) and the table of its results, outside CI |
| `make netlist-test`, `make netlist-reset` | the `make synth` netlist of `mvu_top` running `top/top smoke 1` in Verilator, and leaving reset from unknown state in Icarus with every control output known, outside CI |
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
| copy bandwidth, vle64/vse64 at LMUL 8, 40-cycle memory, unit testbench | 80% of 32 B/cycle per channel | read 86.6%, write 86.1% | `make test` (`unit/lsu bandwidth 1`) |
| copy bandwidth, same kernel at the top level | 80% of 32 B/cycle per channel | read 87.9%, write 87.9% | `make test` (`top/top copy_bw 1`) |
| chaining, producer's first write to consumer's first read, at the ports | 3 cycles | 3 cycles | `make test` (`top/top chain_latency 1`) |
| chaining inside the block, first `wr_done` of a group to its first approved read | 3 cycles | 1 cycle (ALU to ALU, load to ALU), 2 cycles (ALU to store at LMUL 8) | `make test` (`top/top chain_latency 1`) |
| page fault, TLB response to trap response | 64 cycles | 2 cycles, 1 cycle behind older work (91 from the TLB response there) | `make test` (`top/top fault_latency 1`) |
| FMA rate, register-blocked `vfmacc.vf` kernel, conflict-free register pairs | 90% of peak, FP64 and FP32 | 100%, 100% | `make test` (`top/top fp_rate64_free 1`, `fp_rate32_free 1`) |
| FMA rate, same kernel on the LMUL 4 pairs v0/v12 and v4/v8, which share banks | 90% of peak | 85.7%, 85.7% (known issue) | `make test` (`top/top fp_rate64 1`, `fp_rate32 1`) |
| FMA results and flags per element against softfloat (CI sample) | no mismatch | 0 mismatches in 540,000 sets, 69% special | `make test` (`unit/fma vectors 1` to `4`) |
| FP divide unit results and flags per element against softfloat (CI sample) | no mismatch | 0 mismatches in 25,800 sets, 38% special | `make test` (`unit/fdiv vectors 1`) |
| reference-model FP arithmetic against softfloat (CI sample) | no mismatch | 0 mismatches in 906,000 sets | `make test` (`unit/ref/ref_fp sample 1`) |
| reduction FP adder results and flags against softfloat (CI sample) | no mismatch | 0 mismatches in 110,000 sets, 58% special | `make test` (`unit/perm_fadd vectors 1`) |
| strided and indexed element requests per cycle while the bus accepts them, fixed 20-cycle memory | 1 per cycle | 1.00 (vsse64, vlse16), 0.98 (vsuxei64), 0.78 (vlse64, vluxei64, known issue) | `make test` (`top/top mem_rate 1`) |
| chaining of reductions and slide-ups on a producer, first write to first read | 3 cycles | 1 cycle (vadd to vredsum, vfadd to vfredosum and vfredusum, vadd to vslideup, LMUL 8) | `make test` (`top/top perm_chain_latency 1`) |
| FMA acceptance run, one million sets per operation, format and rounding mode (design-review row R13) | no mismatch, at least 30% special | 0 mismatches in 270,000,000 sets over 270 combinations, 69% special (at least 47% in each) | `make fpvec` with `FPVEC_BENCHES=fma` |
| reduction FP adder, acceptance run at 20,000 sets per combination | no mismatch | 0 mismatches in 1,100,000 sets, 58% special | `make fpvec` with `FPVEC_COUNT=20000 FPVEC_BENCHES=perm_fadd` |

Synthesis of each unit alone at 400 MHz (2.5 ns) at the slow corner, from
`make synth-<unit>` with the register-file macros. The plan gives the whole
block about 250,000 cells.

| unit | cells | worst setup slack | plan |
|---|---|---|---|
| `mvu_issue` | 33,223 | +660 ps | |
| `mvu_seq` | 51,424 | +934 ps | |
| `mvu_vrf` | 95,805 | +587 ps | under 100,000 |
| `mvu_ialu` | 47,585 | +254 ps | |
| `mvu_imul` | 131,733 | +267 ps | about 50,000 |
| `mvu_fma` | 152,760 | +533 ps | about 60,000 |
| `mvu_fdiv` | 101,361 | +868 ps | about 40,000 |
| `mvu_lsu_addr` | 37,763 | +457 ps | |
| `mvu_lsu_data` | 62,007 | +401 ps | under 60,000 (known issue) |
| `mvu_perm` | 68,216 | -77 ps (known issue) | |
| `mvu_perm_red` (in `mvu_perm`) | 25,475 | +648 ps | |
| `mvu_perm_move` (in `mvu_perm`) | 24,466 | +121 ps | |
| `mvu_perm_mask` (in `mvu_perm`) | 16,757 | +118 ps | |

The `mvu_imul` row was measured one step before the RTL of this build, before
its last Booth-row change (that lane alone measured 23,052 cells, +976 ps).
The `mvu_fma` row was measured on this build's RTL before one unused
assignment was removed. The memory-unit rows were measured on their final
RTL from the designer's file list, before integration. `make synth` of the
whole design was started on the previous build's RTL and had not finished
when this build was cut.

## Known issues

Each line is a known gap of this build and its reason.

- 64-bit strided and indexed loads issue 0.78 element reads per cycle against
  one (`top/top mem_rate 1`). A load run leaves the issue ring only once its
  write-permission request (`RQ_LDW`) is taken, and the register file holds
  three of those per requester. Letting the permission follow the run ring
  moved the limit to the 32-run merge ring.
- Unit-stride segment accesses move one field element per run instead of full
  beats, so a segment store writes one burst per field element.
- `mvu_lsu_data` is 62,007 cells against under 60,000
  (`make synth-mvu_lsu_data`) since the strided, indexed and segment accesses
  were added; its load path (38,285 cells, 17,583 of them in the read stage)
  dominates.
- `top/top mem_segment 1`, `spike 10`, `random_mem 1` and `random_mem 2` take
  longer than the test runner's 300-second limit, because the top-level
  testbench is built at `-O0` and simulates under a thousand cycles per
  second. Run without the limit, `mem_segment 1` passes in 309 s and
  `spike 10` in 457 s. No run of `random_mem 1` or `2` has reached a verdict
  since the fix of an `RQ_LPX` request that stayed presented after its slot
  was released, which the unit cases (`unit/lsu modes_fault`,
  `modes_random`, `strided 3`) now pass.
- `top/top mem_reset 1` fails its own check that a reset landed while
  translations of a `vlseg4e32` were outstanding. It passed before the
  address unit's step stage was registered, which starts a new instruction
  one cycle later, so the test's reset timing needs to follow; no design
  fault is known behind it.
- The arithmetic units are far over their share of the planned area: `mvu_fma`
  152,760 cells against about 60,000, `mvu_imul` 131,733 against about
  50,000 and `mvu_fdiv` 101,361 against about 40,000 (`make synth-<unit>`).
  Each had two redesigns for area, and the figures are their best. Four
  full-rate 64 x 64 multiplier arrays cannot fit 50,000 cells with this
  flow. In the FP divide unit a single splittable datapath per lane came out
  the same size as four element slices, because every element keeps its own
  decode, special cases, estimate and rounding. One group per cycle at FP16
  needs 16 element pipelines (about 52,000 cells with the estimate tables)
  and the four per-lane digit-recurrence iterators take about 30,000, so 40,000
  would need a lower rate or iterators shared between lanes.
- The permutation unit's engines are larger than their work should need: the
  reduction engine 25,475 cells (four 73-bit adders in the integer ALU, the
  accumulator and beat registers), the move engine 24,466 and the mask
  engine 16,757 (a 256-bit popcount, the viota prefix and the 256-bit lookup
  per step). As a whole `mvu_perm` is 68,216 cells and misses 400 MHz by
  77 ps on 9 endpoints, from the operand input through the mask engine's
  step logic into its write register (`make synth-mvu_perm`), although the
  mask engine alone meets it with +118 ps.
- `top/top fp_rate64 1` and `fp_rate32 1` reach 85.7% of peak FMA rate
  against 90%, because their kernel reads register pairs that the bank hash
  puts in one bank at LMUL 4 (v0/v12 and v4/v8, listed in the
  specification). The same kernel on conflict-free pairs reaches 100%.
- The FP acceptance run (`make fpvec`) has not been run at one million sets
  per combination for the FP divide and reduction adder lines (20,000 each,
  no mismatch). CI runs the samples above.
- `mvu_lsu_data` deadlocks `unit/lsu flush_busy 6` and `top/top ff 1` when
  its load run ring is cut from 8 to 4 entries; the cause is not found, and
  the ring stays at 8.
- A load may wait longer than it needs behind completed stores, because
  completed stores are kept as two byte spans.
- An instruction with vl 0 can complete in the ALU and the FP divide unit
  before older instructions of the same unit.
- `make pnr` has not completed on any unit, and `make synth` of the whole
  design has not completed.
- Mutants M02 and M09 were proved equivalent with eqy outside CI on earlier
  RTL, and the proofs have not been rerun.
- The Murphi protocol models were written when `kill_i` acted directly and
  have not been run again since the kill was registered.
- The coverage and formal targets are not in CI yet.
- CI takes far longer than the 10-minute aim (the last landed run took 42 minutes). `make elab` runs
  beside the tests, but it still takes about 20 minutes on an idle machine,
  most of it in the FSM and memory passes of the coarse synthesis. Each
  top-level test simulates only a few hundred cycles per second at `-O0`, so
  the longest memory tests take several minutes.
