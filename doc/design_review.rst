=============
Design review
=============

Before design work started, the architecture plan was reviewed by reviewers
who had no part in it and had only the requirements and the plan. They looked
for faults in ordinary operation, in limits, errors and mode changes, and in
the budgets, and reported each with a case that fails. Rows R1 to R14 are
their findings, and every one was fixed in the plan before the RTL was
written. A second review of the plan and the requirements found S1 to S6.
Their fixes went into the specification and the RTL as the units were
written, and the table gives the test that shows each one. Rows V1 to V3
were added during verification. The fixes of V1 and V3 give the rules of the
specification that answer them, and V2 is still open.

A test is named ``<bench>/<test>``. For example ``issue/r5_vxsat`` is the
test ``r5_vxsat`` of the testbench in ``dv/unit/issue``, run by the line
``unit/issue r5_vxsat 1`` of ``dv/tests.list``, and ``top/...`` names a test
of the top-level testbench (``dv/top``). Every name below is a line of
``dv/tests.list`` or a make target. A test that fails on the current design
is marked as a known failure and is listed in ``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - ``vfmacc.vf v8, f0, v16``, ``vfadd.vv v24, v8, v9``,
       ``vfmacc.vf v8, f1, v17``, ``vse64.v v8``. With one producer and one
       count per register, the second ``vfmacc`` resets the count, so the
       ``vfadd`` deadlocks or the store reads the first result.
     - high
     - Hazards are checked against every older writer of the group, by
       group mask (see S3).
     - ``seq/r1_two_producers``, ``top/r1``, ``top/r1_fma`` (the case as
       given, at SEW 64, 32 and 16), the ``seq`` proof of ``make formal``
   * - R2
     - A slow ``vfdiv.vv v8`` at e64 m8, then ``vadd.vi v8`` with vl 4, then
       ``vse64.v v8`` with vl 64. Marking untouched groups done at completion
       lets the store read v9 to v15 before the divide writes them.
     - high
     - A skipped group counts as written only once every older writer has
       written it.
     - ``seq/r2_skip``, ``top/r2`` (behind a slow load), ``top/r2_fdiv``
       (behind the divide, with the vl 4 write in the ALU, the FMA and the
       FP divide unit), the ``seq`` proof
   * - R3
     - An indexed load fills the read ids, ``vle64.v v8, (a0)`` waits behind
       it, then ``vse64.v v24, (a0)`` writes first because it checked only
       reads already issued. The load reads the new data.
     - high
     - A store waits for every older overlapping load that has not received
       all its data, issued or not.
     - ``lsu/order``, ``top/r3``, ``top/mem_r3`` (strided and indexed
       loads)
   * - R4
     - (a) Masked ``vfadd.vv v8, v8, v16, v0.t`` at e64 m8 behind a load,
       then ``vmflt.vf v0``. The compare rewrote v0 after the first step had
       read it. (b) ``vluxei64.v v8, (a0), v4``, then ``vadd.vx v4, v4, t0``.
       The pre-pass read released v4 before the data phase read it.
     - high
     - A read releases WAR only at its last use. The index and mask of a
       memory instruction are last used by its data phase.
     - ``seq/r4_mask_war``, ``seq/r4_index_war``, ``top/r4``,
       ``top/r4_fp`` (case a with the FP units), ``top/mem_r4`` (indexed
       accesses), the ``seq`` proof
   * - R5
     - A saturating ``vsadd.vv``, then ``csrwi vxsat, 0``, then
       ``csrr t0, vxsat``. Spike reads 0, the plan gave 1.
     - medium
     - A CSR instruction on ``vxsat`` or ``vcsr`` waits until every older
       instruction has completed. The architectural copy updates in retire
       order.
     - ``issue/r5_vxsat``, ``top/r5``
   * - R6
     - ``vluxei64.v v8, (a0), v8`` at e64 m8 over 64 pages with a smaller
       translation buffer. Elements 0 to 15 are written, a kill flushes it,
       and the restart reads loaded data as indices.
     - high
     - The instruction at the commit pointer counts as committed once it
       has moved any element, so a kill never flushes it.
     - ``seq/r6_kill_moved``, ``lsu/flush``, ``top/r6`` (unit-stride
       access), ``top/mem_kill`` (``vluxei64.v v8, (a0), v8`` over 16 pages,
       killed 0 to 132 cycles after its issue in steps of 12). ``top/mem_kill_progress``
       checks that a load counts as moved from its first read burst and that
       repeated kills cannot flush it forever, and ``top/mem_irq_progress``
       runs an ordered indexed load of 512 elements under interrupt kills. The protocol models of ``make model``
       check the commit rule.
   * - R7
     - A long ``vfsqrt.v``, then a load faulting at element 4, then a kill
       before the trap response. The block hung or needed a second kill.
     - medium
     - A trap response may come between kill and kill done, and the core
       needs no second kill for it.
     - ``issue/r7_kill_trap``, ``top/r7``, ``top/r7_fsqrt`` (behind a long
       ``vfsqrt.v``), the ``retire`` proof, the protocol models
   * - R8
     - ``csrwi vstart, 3``, vl 8, ``vle64ff.v`` with element 3 unmapped. The
       plan trapped, Spike sets vl 3 and takes no trap.
     - medium
     - Only a fault on element 0 traps. Any later fault trims vl.
     - ``lsu/ff`` (includes the ``vstart`` 3 case), ``top/ff``,
       ``top/mem_ff`` (segment loads)
   * - R9
     - (a) ``vfredusum.vs`` with vl 0 wrote vd, Spike leaves it. (b) vl 4,
       all elements masked off, vs1[0] a signaling NaN. Spike writes the
       canonical NaN and raises NV, for the unordered sums only.
     - medium
     - vl 0 writes nothing. With no active element the unordered sums
       canonicalize vs1[0] and raise NV for a signaling NaN, the ordered
       sums, min and max pass it through.
     - ``top/perm_fred_empty``, ``ref/ref_perm/tree``
   * - R10
     - One load data phase at a time keeps 16 beats in flight against a
       40-cycle memory, so a ``vle64``/``vse64`` copy at LMUL 8 reaches
       40 % of a channel at best.
     - high
     - Up to four load and four store data phases at once, and the
       pre-pass runs several instructions ahead with pipelined TLB
       requests.
     - ``lsu/bandwidth`` (unit level), ``top/copy_bw``
   * - R11
     - In-order responses hold a trap behind older work (seven LMUL 8
       ``vfmacc`` give about 110 cycles, a divide about 500), so 64 cycles
       from the TLB response cannot hold literally.
     - medium
     - The 64-cycle target is measured from the later of the TLB response
       and the previous instruction's retirement. Both figures are
       reported.
     - ``top/fault_latency``
   * - R12
     - A reduction at LMUL 8 that waits for whole source groups first reads
       16 cycles after its producer's first write, against 3.
     - medium
     - Reductions and slide-ups chain as in-order readers, slide-down with
       a fixed lead, gathers and ``vcompress`` check each read.
     - ``top/chain_latency`` for in-order readers, ``top/perm_chain_latency``
       for reductions and slide-ups, ``top/perm_chain`` for gathers and
       ``vcompress``
   * - R13
     - 1M operand sets for about 500 op, format and mode combinations is
       about 500M sets, some 20 GB as files, far beyond CI.
     - medium
     - softfloatpy streams vectors through a pipe, sharded over the cores,
       in its own target. CI runs a fixed-seed sample of every combination.
     - ``make fpvec`` (FMA, FP divide and reduction adder operations), with
       the fixed-seed samples ``unit/fma vectors``, ``unit/fdiv vectors`` and
       ``unit/perm_fadd vectors`` in CI
   * - R14
     - The block is about 250,000 cells, and ``mvu_vrf``, ``mvu_fma``,
       ``mvu_imul`` and ``mvu_lsu_data`` are 40,000 to 60,000 each, too big
       for the layout flow in reasonable time.
     - low
     - Per-lane slices and depth parameters, so ``make pnr`` runs each unit
       at reduced size from one config and SDC.
     - ``make pnr``, completed on ``mvu_ialu_lane``, ``mvu_imul_lane`` and
       ``mvu_fdiv_lane`` so far (see the known issues)
   * - S1
     - A ``vse`` retires before its writes are done, and a younger scalar
       load to the same address reads the old data.
     - high
     - The core holds every scalar load, store, AMO and fence while
       ``idle_o`` is low.
     - ``top/scalar_order`` (core model)
   * - S2
     - A pre-pass finds a fault after a kill. Its trap hold stayed armed
       after kill done, and decode stopped for good.
     - high
     - The trap hold is released at kill done.
     - ``issue/s2_fault_after_kill``, ``top/mem_kill_fault`` (faults found
       after kills in long strided, indexed and segment pre-passes), the
       protocol models
   * - S3
     - ``vadd.vv v8, v16, v24`` at LMUL 8, then ``vadd.vv v9, v1, v2`` at
       LMUL 1, then ``vadd.vv v0, v8, v16`` at LMUL 8. The reader recorded
       the LMUL 8 instruction as the producer of its v8 operand and read v9
       once that had written it, before the younger LMUL 1 write of v9.
     - high
     - The scoreboard checks every older writer by group mask.
     - ``seq/s3_mixed_lmul``, ``top/s3``, the ``seq`` proof
   * - S4
     - ``vlseg8e64.v v8, (a0)`` writes the first group of every field
       register before the second group of any. A counter that assumes
       ascending group order reports groups as written too early or too
       late.
     - high
     - Group masks instead of counters.
     - ``seq/s4_segment_order``, ``top/mem_s4``, the ``seq`` proof
   * - S5
     - Two virtual pages map one physical page. A load and an older store
       through different aliases do not overlap virtually, so the load
       passes the store.
     - high
     - Overlap is checked on physical byte ranges.
     - ``lsu/alias``, ``top/alias``, ``top/mem_alias`` (strided, segment
       and indexed accesses), ``top/mem_r3``
   * - S6
     - ``vloxei`` sends its element reads on several ids, so memory serves
       them out of element order, and another agent can see the order.
     - medium
     - ``vloxei`` issues each element's read only after the previous
       element's data has returned.
     - ``top/mem_ordered``
   * - V1
     - ``vfdiv.vv v8, v16, v24`` at e64 m8, then ``vfadd.vv v8, v16, v24``
       with vl 0, then ``vse64.v v8`` and ``vadd.vv v16, v8, v24`` at
       vl 64. The vl 0 instruction has nothing to do and can finish
       first, also in the unit of the divide (``vfsqrt.v`` with vl 0) or
       behind a long ALU stream (``vadd.vv`` with vl 0). If its completion
       were taken for the older instruction's, the divide's fflags would
       reach the wrong retire or the consumers would read v8 before the
       divide wrote it.
     - high
     - Responses leave the retire table in order, and a completion names its
       own slot. A group that the vl 0 instruction skips is never marked
       written, so a reader still waits for the older writer. With
       ``vstart`` not zero an arithmetic instruction is illegal, and its
       trap waits behind the divide.
     - ``top/vl0_order`` (FMA behind the divide), ``top/vl0_order_fdiv``
       (same unit), ``top/vl0_order_ialu`` (ALU), ``top/vl0_order_vstart``
       (memory accesses with ``vstart`` at or above vl, and the illegal
       arithmetic case)
   * - V2
     - ``vsub.vv v24, v0, v8, v0.t`` at e16 m8 with vl 235, its ``v8``
       arriving late from a slow load, then ``vle16.v v0``. The
       instruction reads v0 group 0 as a source at its first step and as
       its mask at every step. The source read released the group for WAR,
       so the younger load wrote v0 and the later steps took its bits as
       their mask.
     - high
     - Not fixed in this build. A unit must keep ``last`` off a source read
       of a v0 group while the mask of the same request still reads that
       group, so that the mask's own last read releases it.
     - ``top/war_v0`` (a known failure), found by a seed sweep of the random
       top-level tests
   * - V3
     - ``vfdiv.vv v8, v16, v24`` at e64 m8, then ``vfsqrt.v v4, v2`` with
       vl 0, then ``vadd.vv v6, v4, v4`` and ``vmul.vv v2, v4, v4`` at vl
       16. The vl 0 instruction reads and writes nothing, but it held v2 and
       v4 in the scoreboard until it completed behind the divide, so both
       younger instructions waited for a divide they do not depend on. A
       ``vle64.v`` with vl 0 or a ``vse64.v`` with ``vstart`` at or past vl
       behind a slow load did the same.
     - medium
     - An instruction with no active element (``vstart`` at or past vl, or
       past the element count that whole-register accesses and moves,
       ``vlm.v`` and ``vsm.v`` take instead of vl) is given no read or write
       group, and it still completes in order in its unit. ``vmv.x.s`` and
       ``vfmv.f.s`` keep their source group, since they read element 0
       whatever vl is. The older writers of a group still block its
       readers directly, so V1 holds.
     - ``top/vl0_chain``, ``seq/vl0_free``, ``issue/decode`` (cases with no
       active element)
