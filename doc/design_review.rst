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
written, and the table gives the test that shows each one. Rows V1 to V8
were added during verification. The fixes of V1 and V4 give the rules of
the specification that answer them, and V2 and V3 were fixed in the RTL
after seed sweeps of the random top-level tests found them. V5 to V8 were
found at the block's ports with legal input, and their fixes changed the
memory units.

The last column names the lines of ``dv/tests.list`` that show each fix, as
``<bench> <test> <seed>``. For example ``unit/issue r5_vxsat 1`` runs the test
``r5_vxsat`` of the testbench in ``dv/unit/issue``, and ``top/top`` is the
top-level testbench. A check that is not a line of the list is named by its
make target, and the targets outside CI are marked so. No line named here is
a known failure of ``dv/known_failures.txt``, and ``make lint`` fails when a
named line is not in the list.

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
     - ``unit/seq r1_two_producers 1``, ``top/top r1 1``,
       ``top/top r1_fma 1`` and ``2`` (the case as given, at SEW 64, 32 and
       16), the ``seq`` proof of ``make formal``
   * - R2
     - A slow ``vfdiv.vv v8`` at e64 m8, then ``vadd.vi v8`` with vl 4, then
       ``vse64.v v8`` with vl 64. Marking untouched groups done at completion
       lets the store read v9 to v15 before the divide writes them.
     - high
     - A skipped group counts as written only once every older writer has
       written it.
     - ``unit/seq r2_skip 1``, ``top/top r2 1`` (behind a slow load),
       ``top/top r2_fdiv 1`` and ``2`` (behind the divide, with the vl 4
       write in the ALU, the FMA and the FP divide unit), the ``seq`` proof
   * - R3
     - An indexed load fills the read ids, ``vle64.v v8, (a0)`` waits behind
       it, then ``vse64.v v24, (a0)`` writes first because it checked only
       reads already issued. The load reads the new data.
     - high
     - A store waits for every older overlapping load that has not received
       all its data, issued or not.
     - ``unit/lsu order 1``, ``unit/lsu/ring4 order 1``, ``top/top r3 1``,
       ``top/top mem_r3 1`` (strided and indexed loads)
   * - R4
     - (a) Masked ``vfadd.vv v8, v8, v16, v0.t`` at e64 m8 behind a load,
       then ``vmflt.vf v0``. The compare rewrote v0 after the first step had
       read it. (b) ``vluxei64.v v8, (a0), v4``, then ``vadd.vx v4, v4, t0``.
       The pre-pass read released v4 before the data phase read it.
     - high
     - A read releases WAR only at its last use. The index and mask of a
       memory instruction are last used by its data phase.
     - ``unit/seq r4_mask_war 1``, ``unit/seq r4_index_war 1``,
       ``top/top r4 1``, ``top/top r4_fp 1`` and ``2`` (case a with the FP
       units), ``top/top mem_r4 1`` (indexed accesses), the ``seq`` proof
   * - R5
     - A saturating ``vsadd.vv``, then ``csrwi vxsat, 0``, then
       ``csrr t0, vxsat``. Spike reads 0, the plan gave 1.
     - medium
     - A CSR instruction on ``vxsat`` or ``vcsr`` waits until every older
       instruction has completed. The architectural copy updates in retire
       order.
     - ``unit/issue r5_vxsat 1``, ``top/top r5 1``
   * - R6
     - ``vluxei64.v v8, (a0), v8`` at e64 m8 over 64 pages with a smaller
       translation buffer. Elements 0 to 15 are written, a kill flushes it,
       and the restart reads loaded data as indices.
     - high
     - The instruction at the commit pointer counts as committed once it
       has moved any element, so a kill never flushes it.
     - ``unit/seq r6_kill_moved 1``, ``unit/lsu flush 1``,
       ``unit/lsu flush 9``, ``top/top r6 1`` (unit-stride access),
       ``top/top mem_kill 1`` (``vluxei64.v v8, (a0), v8`` over 16 pages,
       killed 0 to 132 cycles after its issue in steps of 12).
       ``top/top mem_kill_progress 1`` checks that a load counts as moved
       from its first read burst and that repeated kills cannot flush it
       forever, and ``top/top mem_irq_progress 1`` runs an ordered indexed
       load of 512 elements under interrupt kills. The protocol models of
       ``make model`` (outside CI) check the commit rule.
   * - R7
     - A long ``vfsqrt.v``, then a load faulting at element 4, then a kill
       before the trap response. The block hung or needed a second kill.
     - medium
     - A trap response may come between kill and kill done, and the core
       needs no second kill for it.
     - ``unit/issue r7_kill_trap 1`` and ``2``, ``top/top r7 1``,
       ``top/top r7_fsqrt 1`` and ``2`` (behind a long ``vfsqrt.v``), the
       ``retire`` proof of ``make formal``, the protocol models of
       ``make model`` (outside CI)
   * - R8
     - ``csrwi vstart, 3``, vl 8, ``vle64ff.v`` with element 3 unmapped. The
       plan trapped, Spike sets vl 3 and takes no trap.
     - medium
     - Only a fault on element 0 traps. Any later fault trims vl.
     - ``unit/lsu ff 1`` (includes the ``vstart`` 3 case),
       ``unit/lsu/ring4 ff 1``, ``unit/issue ff_trim 1``, ``top/top ff 1``,
       ``top/top mem_ff 1`` (segment loads)
   * - R9
     - (a) ``vfredusum.vs`` with vl 0 wrote vd, Spike leaves it. (b) vl 4,
       all elements masked off, vs1[0] a signaling NaN. Spike writes the
       canonical NaN and raises NV, for the unordered sums only.
     - medium
     - vl 0 writes nothing. With no active element the unordered sums
       canonicalize vs1[0] and raise NV for a signaling NaN, the ordered
       sums, min and max pass it through.
     - ``top/top perm_fred_empty 1``, ``unit/ref/ref_perm tree 1`` (the
       model's sums with no active element and at vl 0)
   * - R10
     - One load data phase at a time keeps 16 beats in flight against a
       40-cycle memory, so a ``vle64``/``vse64`` copy at LMUL 8 reaches
       40 % of a channel at best.
     - high
     - Up to four load and four store data phases at once, and the
       pre-pass runs several instructions ahead with pipelined TLB
       requests.
     - ``unit/lsu bandwidth 1`` (unit level), ``top/top copy_bw 1``
   * - R11
     - In-order responses hold a trap behind older work (seven LMUL 8
       ``vfmacc`` give about 110 cycles, a divide about 500), so 64 cycles
       from the TLB response cannot hold literally.
     - medium
     - The 64-cycle target is measured from the later of the TLB response
       and the previous instruction's retirement. Both figures are
       reported.
     - ``top/top fault_latency 1``
   * - R12
     - A reduction at LMUL 8 that waits for whole source groups first reads
       16 cycles after its producer's first write, against 3.
     - medium
     - Reductions and slide-ups chain as in-order readers, slide-down with
       a fixed lead, gathers and ``vcompress`` check each read.
     - ``top/top chain_latency 1`` for in-order readers,
       ``top/top perm_chain_latency 1`` for reductions and slide-ups,
       ``top/top perm_chain 1`` for gathers and ``vcompress``
   * - R13
     - 1M operand sets for about 500 op, format and mode combinations is
       about 500M sets, some 20 GB as files, far beyond CI.
     - medium
     - softfloatpy streams vectors through a pipe, sharded over the cores,
       in its own target. CI runs a fixed-seed sample of every combination.
     - ``make fpvec`` (outside CI) for the FMA, FP divide and reduction
       adder operations, with the fixed-seed samples ``unit/fma vectors 1``
       to ``4``, ``unit/fdiv vectors 1`` and ``unit/perm_fadd vectors 1`` in
       CI
   * - R14
     - The block is about 250,000 cells, and ``mvu_vrf``, ``mvu_fma``,
       ``mvu_imul`` and ``mvu_lsu_data`` are 40,000 to 60,000 each, too big
       for the layout flow in reasonable time.
     - low
     - ``make pnr`` lays out the small units whole and the others by the
       modules they are built from, or at a reduced depth, from one config
       and SDC.
     - ``make pnr`` (outside CI), which has laid out ten of its fourteen
       entries (verification plan, section "Layout runs")
   * - S1
     - A ``vse`` retires before its writes are done, and a younger scalar
       load to the same address reads the old data.
     - high
     - The core holds every scalar load, store, AMO and fence while
       ``idle_o`` is low.
     - ``top/top scalar_order 1`` (core model)
   * - S2
     - A pre-pass finds a fault after a kill. Its trap hold stayed armed
       after kill done, and decode stopped for good.
     - high
     - The trap hold is released at kill done.
     - ``unit/issue s2_fault_after_kill 1``, ``top/top mem_kill_fault 1``
       (faults found after kills in long strided, indexed and segment
       pre-passes), the protocol models of ``make model`` (outside CI)
   * - S3
     - ``vadd.vv v8, v16, v24`` at LMUL 8, then ``vadd.vv v9, v1, v2`` at
       LMUL 1, then ``vadd.vv v0, v8, v16`` at LMUL 8. The reader recorded
       the LMUL 8 instruction as the producer of its v8 operand and read v9
       once that had written it, before the younger LMUL 1 write of v9.
     - high
     - The scoreboard checks every older writer by group mask.
     - ``unit/seq s3_mixed_lmul 1``, ``top/top s3 1``, the ``seq`` proof
   * - S4
     - ``vlseg8e64.v v8, (a0)`` writes the first group of every field
       register before the second group of any. A counter that assumes
       ascending group order reports groups as written too early or too
       late.
     - high
     - Group masks instead of counters.
     - ``unit/seq s4_segment_order 1``, ``top/top mem_s4 1``, the ``seq``
       proof
   * - S5
     - Two virtual pages map one physical page. A load and an older store
       through different aliases do not overlap virtually, so the load
       passes the store.
     - high
     - Overlap is checked on physical byte ranges.
     - ``unit/lsu alias 1``, ``unit/lsu/ring4 alias 1``,
       ``top/top alias 1``, ``top/top mem_alias 1`` (strided, segment and
       indexed accesses), ``top/top mem_r3 1``
   * - S6
     - ``vloxei`` sends its element reads on several ids, so memory serves
       them out of element order, and another agent can see the order.
     - medium
     - ``vloxei`` issues each element's read only after the previous
       element's data has returned.
     - ``top/top mem_ordered 1``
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
     - ``top/top vl0_order 1`` and ``2`` (FMA behind the divide),
       ``top/top vl0_order_fdiv 1`` and ``2`` (same unit),
       ``top/top vl0_order_ialu 1`` and ``2`` (ALU),
       ``top/top vl0_order_vstart 1`` and ``2`` (memory accesses with
       ``vstart`` at or above vl, and the illegal arithmetic case), and the
       ``vl0_order`` lines of ``unit/ialu``, ``unit/imul``, ``unit/fma``
       and ``unit/fdiv``
   * - V2
     - ``vsub.vv v24, v0, v8, v0.t`` at e16 m8 with vl 235, its ``v8``
       arriving late from a slow load, then ``vle16.v v0``. The
       instruction reads v0 group 0 as a source at its first step and as
       its mask at every step. The source read released the group for WAR,
       so the younger load wrote v0 and the later steps took its bits as
       their mask.
     - high
     - A unit sends no ``last`` on a source read of a v0 group that the
       mask of the same or a later step still reads. The group is released
       by the mask's own last read (``mask_last``), or at completion when vl
       ends before the mask reaches it (architecture document, section
       "Scoreboard").
     - ``top/top war_v0 1``. The sweep runs that found the fault are not
       lines of the list (verification plan, section "Seed sweep of the
       random tests").
   * - V3
     - ``vfwadd.w.vv v16, v4, v4`` at e16 m2 with vl 64, its upper wide
       source arriving late behind a slow ``vle16.v v6``, then
       ``vadd.vi v4, v4, 1``. The wide vs2 read each group of v4 and v5
       for the last time two steps before the narrow vs1 read it, so the
       younger ``vadd`` wrote v4 and v5 under the narrow reads.
     - high
     - The issue unit sets ``uop.rd_hold`` when two read ranges of an
       instruction differ and overlap, and the scoreboard keeps that slot's
       reads until it completes (architecture document, section
       "Scoreboard").
     - ``top/top war_wide 1``, and ``top/top war_overlap 1`` for
       ``vwadd.wv``, ``vnsrl.wv``, ``vnclipu.wv``, ``vfwadd.wv`` and the
       reductions whose vs1 lies in vs2. The sweep run of ``fp_random``
       that found it (seed 306) is not a line of the list.
   * - V4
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
     - ``top/top vl0_chain 1``, ``unit/seq vl0_free 1``,
       ``unit/issue decode 1`` (cases with no active element)
   * - V5
     - ``vsseg2e8.v v8, (a0)`` at e8 m4 with vl 256 on one page, the core
       killing 200 cycles after the store is accepted and 200 cycles after
       each ``kill_done_o``. The field elements of a unit-stride segment
       access were joined into one run that left only when it was full, so
       the first write burst waited for all 512 field elements of the
       pre-pass. Every kill came first and flushed the store, which never
       responded. ``vlseg8e8.v`` and ``vlseg2e8ff.v`` hung the same way.
     - high
     - An unmasked unit-stride segment access is cut into at most two runs
       at the page end or 16 lines on, planned after dispatch, and each run
       leaves when its first field element is translated. A masked one ends
       its first joined run at its first 32-byte line (architecture
       document, section "Unit-stride segment accesses").
     - ``top/top mem_seg_kill 1``, ``top/top mem_kill_kinds_single 1``,
       ``mem_kill_kinds_seg_unit 1``, ``mem_kill_kinds_seg_strided 1``,
       ``mem_kill_kinds_seg_indexed 1``, ``unit/lsu segment_first_burst 1``
   * - V6
     - A ``vle64.v``/``vse64.v`` copy at e64 m8 over 48 KiB, source page k
       at frame F + 2k and destination page k at frame F + 2k + 1, against
       a 40-cycle memory. Completed stores were kept as two merged byte
       spans, so a span grew across the source frames between its
       destination frames and the loads waited for write responses to
       other pages. The copy moved about 60 % of 32 bytes per cycle.
     - medium
     - A load waits only on the runs of older stores not yet cut into
       bursts and on the outstanding write bursts, each kept by its 4 KiB
       page and line range (architecture document, section "Ordering").
     - ``top/top copy_bw_interleaved 1`` to ``4``,
       ``top/top copy_bw_scattered 1`` to ``4``,
       ``unit/lsu bandwidth_frames 1`` to ``4``, ``unit/lsu order_frames 1``
   * - V7
     - ``vlseg3e8.v v8, (a0)`` that traps on its second page, with younger
       stores behind it and ``kill_i`` 2 cycles after the trap response.
       The assertion ``DeadNeverSends`` took the slot of the run sent
       before, not of the run raised in the flush cycle, and stopped the
       simulation on legal input.
     - low
     - The check takes the flush of the previous cycle and the slot of the
       run raised now, also for a run loaded while the previous one is
       taken. The design was right.
     - ``top/top seg_fault_kill 1``, ``top/top seg_fault_kill_sweep 1`` to
       ``3``
   * - V8
     - ``vlm.v v0`` that sets only mask bit 511, then
       ``vlse8.v v8, (a0), a3, v0.t`` at e8 m8 (vl 512), the core killing
       200 cycles after the load is accepted and 200 cycles after each
       ``kill_done_o``. The pre-pass stepped through the inactive elements
       one per cycle before it asked for the page of the first active one,
       so the first ARVALID came 18 + k cycles after acceptance for k
       leading inactive elements and every kill flushed the load first.
       ``vluxei8.v``, ``vlseg2e8.v`` at e8 m4 and the stores ``vsse8.v``,
       ``vsuxei8.v`` and ``vsseg2e8.v`` hung the same way, also with no mask
       bit set.
     - high
     - The element stepper passes a run of inactive elements inside a mask
       word or index group in one step, and a mask word or index group with
       no active element in one cycle (architecture document, section
       "Pre-pass").
     - ``top/top mem_kill_masked_late 1``, ``top/top mem_kill_masked_none 1``,
       ``top/top mem_first_request_load 1``,
       ``top/top mem_first_request_store 1``,
       ``top/top mem_sparse 1`` to ``4``,
       ``unit/lsu masked_skip 1``
