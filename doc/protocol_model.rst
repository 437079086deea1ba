Protocol models
===============

The commit, trap, kill and response protocol and the ordering of the block's
own memory accesses are checked with two small Murphi models before their RTL
settles. Both are run by the explicit-state checker rumur at the smallest size
where requests collide. The first model treats the units as actors that
exchange messages, and a message that a state does not expect is an error. The
second steps the memory path one clock at a time, so it sees what two units do
in the same cycle.

Running them
------------

``make -C model`` generates C for every model into ``build/model`` (set
``BUILD=`` to move it), compiles it with ``-O2 -mcx16`` and runs it. The target
fails when a model reports an error, a deadlock or a liveness failure, or runs
past five minutes. ``make -C model counterexamples`` rebuilds each model with
one decision below turned off and fails unless every such variant produces its
counterexample. Each decision is a boolean constant at the top of its model.

Message model (commit_kill.m)
-----------------------------

The core issues three instructions, each an integer instruction, a memory
instruction, a vector CSR instruction (vset* or Zicsr) or an illegal
instruction. It takes responses when it likes, which is the backpressure, and
kills once for an interrupt at any point and once after every trap response it
takes. An issue transfer may coincide with a kill and is then discarded.

mvu_issue is modelled with its issue queue, decode, the trap hold, the retire
table, one response register and the running and architectural CSR copies.
mvu_seq holds the slots with their dispatch, pre-pass, moved and completion
state, and computes the commit pointer and the flush exactly as written in the
interface specification. mvu_lsu_addr sends one TLB request per page in
instruction order, and the TLB answers in request order with a page fault or a
translation. A request is taken in the step that raises it. The block never
withdraws a raised request and counts it as owed from that cycle, also when
its pre-pass is flushed, so a TLB that takes it later only delays the answer,
which the model already allows. The data phase moves one element per page
once that page has cleared, under the commit rule. When the program has ended
and the block is empty the model starts again, so a state with no way forward
is reported as a deadlock.

The kill is registered as in the block. The core's kill sets a flag, and the
flush follows as a step of its own, decided from the state at that step. In
between, the block may take any of its steps and the core may take responses.
That is more than the one ``kill_i`` cycle the block has, so the model checks
a superset of what the block can do there. A faulted slot that has seen a
flush is no longer the commit pointer or a dispatch hold, as with ``killed``
in mvu_seq, and it may go on moving the elements below its fault.

The model asserts that:

* every response belongs to the oldest instruction still waiting, and no
  instruction gets two,
* no response reaches the core between a trap response and the following kill
  done,
* an instruction writes architectural state only when every older memory
  instruction has cleared its pre-pass (the pointer may move pages it has
  cleared),
* a kill flushes the uncommitted instructions, and never one that has
  moved data,
* kill done comes only after a kill, and every TLB response after it is
  awaited,
* the running CSR copy equals the architectural copy plus the CSR
  instructions not yet retired, and the two agree at kill done,
* kill done is always reachable, and so is the end of the program.

Pipeline model (memory_path.m)
------------------------------

Three instructions are loaded into slots at once, each a unit-stride load, a
store or an integer instruction, in all 27 orders. Every memory instruction
touches the same two elements on two pages, so all of them overlap. Every
cycle the model takes its inputs (``kill_i``, ``resp_ready_i``, a TLB response,
the R burst of any outstanding read, one B response) and updates every unit
from the registered state of the cycle before. The rules are those of the
interface specification and nothing more:

* the pre-pass sends one TLB request per cycle in instruction order, and a
  response arrives one or more cycles later,
* the commit pointer and its committed bit are registers in mvu_seq, set from
  ``prepass_valid`` and ``moved_valid``,
* ``kill_i`` is registered, and the flush is computed in the next cycle, the
  flush cycle, from registered state,
* no load or store is granted its first burst in the flush cycle, whatever
  the flush holds,
* mvu_lsu_data reports a first move from a register, so ``moved_valid``
  reaches mvu_seq a cycle after the report is decided. The first burst waits
  for the cycle after its report, and no report is decided in the ``kill_i``
  cycle or the flush cycle,
* a load issues a read for a cleared page when it is committed or is the
  pointer, and only when no older store still has writes without a response,
  and the first read is the load's move,
* the reorder buffer writes the register file in program and element order,
* a store raises a write burst in program order on one AXI id when it is
  committed or is the pointer, and only when every older load has received all
  its data, and the first burst is the store's move,
* AXI returns reads in any order and writes in order, and the data of a
  flushed load is dropped on return.

On top of the checks of the message model it asserts that a load writes the
value of the youngest older store to that element, that memory ends with the
value of the last store in program order, that a flushed instruction has
moved nothing, and that no move report reaches mvu_seq for a slot that is
gone or that the flush of the same cycle removes.

Results
-------

Both models pass with every decision on, with the registered kill, the
faulted slot released from the pointer at its flush, move reports sent a
cycle ahead from a register and no first move in the flush cycle, and every
variant of ``make -C model counterexamples`` fails with the counterexample of
its decision. The table gives the run of ``make model`` with rumur
2025.02.02, two threads and the C compiled with ``-O2 -mcx16``, on a shared
and heavily loaded machine. Times on that machine vary by up to a factor of
six between runs.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Rules fired
     - Time
   * - commit_kill
     - 3 instructions, queue 2, 3 slots, 2 pages, 2 TLB requests
     - 106,674
     - 315,407
     - 3 s
   * - memory_path
     - 3 instructions, 2 elements, 2 TLB requests, 2 write bursts
     - 65,959
     - 460,566
     - 26 s

The message model with four instructions was also run by hand (the same
model with ``PROGRAM_LENGTH`` set to 4). It passed with 1,668,034 states and
5,372,489 rules fired in 79 s. An earlier run of that size took 259 s, so
``make model`` keeps three instructions to stay clear of its five-minute
limit on a loaded machine.

What is left out
----------------

The models stop at the protocol. They leave out the chaining scoreboard and
the register file (RAW, WAR and WAW), fault-only-first trimming, the wait of a
vxsat or vcsr access for older completions, indexed, strided and segment
addressing, the translation buffer depth, bus errors and the bus-error
interrupt, ``idle_o``, reset in mid-traffic, and the burst splitting at 4 KiB.
Queue, slot and TLB sizes are smaller than in the block (issue queue 8, slots
8, four TLB requests), and the pipeline model starts with its instructions
already in slots, since decode and issue are covered by the message model.
The programs of ``make model`` are three instructions long, so only the run
by hand with four instructions has a trap with three younger instructions
behind it, or all three slots and the queue filled at a kill.
Liveness is checked as "always reachable", which rumur supports. It does not
prove that kill done comes under every schedule of the inputs. Forward
progress under repeated kills is left out as well, since each program sees at
most one interrupt. A top-level test kills a long ordered indexed load every
few hundred cycles instead.

The pipeline model keeps a faulted load or store as the commit pointer after
its flush. Nothing is decoded after kill done in that model, so the release of
the pointer at the flush is checked by the message model alone.

Decisions
---------

These rules were forced by the models where the interface specification was
silent or, read literally, wrong. Each must go into the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 8 50 42

   * - Number
     - Rule
     - Reason
   * - D1
     - mvu_issue presents a response only for a committed entry. This holds
       for every entry, including vset*, CSR and illegal entries and a memory
       instruction whose pre-pass has faulted.
     - A younger memory instruction whose pre-pass faults, or a vset* decoded
       behind an uncleared load, otherwise responds after the older trap. A
       response cannot be withdrawn once ``resp_valid_o`` is high.
   * - D2
     - A slot whose pre-pass has faulted is not freed before the next kill,
       even when it has retired and completed, so it stays the commit
       pointer. When that kill comes, every entry still in the retire table
       is younger than the pointer and is flushed.
     - A load that faults on element 0 completes at once. Freed after its trap
       response, it leaves no pointer, so younger decoded entries look
       committed, dispatch and respond, and the kill flushes nothing.
   * - D3
     - ``kill_done_o`` also waits for every outstanding TLB request of a
       pre-pass that has stopped at a fault, not only for those of flushed
       pre-passes. At kill done no TLB request is outstanding.
     - A page that faults before the next page's request is answered leaves a
       response owed to a committed instruction. mvu_lsu_addr starts afresh
       after kill done and would take it for the next instruction's
       translation.
   * - D4
     - mvu_seq sets the pointer's committed bit at the latest at the clock
       edge that ends the cycle of the first irreversible move. Since
       ``moved_valid`` leaves a register, mvu_lsu_data decides the report a
       cycle ahead and grants the first burst only once the report is out.
       It decides no report in the ``kill_i`` cycle.
     - With a plain register on ``moved_valid``, a kill in the cycle after
       the first write burst sees the pointer uncommitted and flushes a
       store that has written memory. A report decided in the ``kill_i``
       cycle reaches mvu_seq in the flush cycle, which removes its slot.
   * - D5
     - The move is the cycle the valid of the first read burst (AR) of a
       load or of the first write burst (AW) of a store is raised, not its
       handshake. mvu_lsu_data raises neither in the flush cycle, for any
       slot, and decides no move report there. In the RTL the move is the
       grant of that burst, one cycle before its valid shows at the port,
       because the AR and AW channels leave registers.
     - A valid cannot be dropped before its handshake, so the action is
       irreversible from the cycle it is raised. A first move in the flush
       cycle lets a store that the same flush removes write memory. A load
       counted only from its first register write can be flushed by every
       interrupt while it reads its first group one element at a time, so
       it never commits. The models allow a single interrupt, so they
       cannot show this. The top-level random memory test found it.
   * - D6
     - A store waits for every older overlapping load that has not received
       all its data, whether or not that load has issued its reads.
     - Checking only outstanding reads lets the store write before a load
       that is waiting for an older store, and the load then reads the
       younger store's data.
   * - D7
     - Kill done does not wait for the reads of a committed load. Since a
       load moves at its first read (D5), no read of a flushed load is ever
       outstanding, and the data unit's drop of a flushed load's data on
       return is a guard only.
     - A read changes no state, so waiting for it would only delay the
       restart. The model finds no order in which dropped data is used.

Counterexamples and tests
-------------------------

Each counterexample below was produced by the model with one decision turned
off (``make -C model counterexamples``) and becomes a top-level test. Addresses
are placed so that each vector access covers two 4 KiB pages, page 0 holding
element 0 and page 1 the rest.

.. list-table::
   :header-rows: 1
   :widths: 6 47 47

   * - Off
     - Counterexample
     - Test and expected result
   * - D1
     - ``vle64.v v8,(a0)`` with page 0 unmapped, then ``vsetvli t0,a1,e32,m1``
       decoded while the TLB request is out. The load traps, then the
       vsetvli retires before the core kills.
     - Same sequence with a slow TLB. Expect one trap response (cause 13,
       vstart 0, tval a0), no response for the vsetvli, vl unchanged after
       kill done. Repeat with a second ``vle64.v v16,(a1)`` instead of the
       vsetvli, also faulting: exactly one trap.
   * - D2
     - ``vle64.v v8,(a0)`` faulting on element 0, then ``vsetvli`` (or
       ``vadd.vv v4,v5,v6``) decoded before the fault. The load's slot is
       freed after its trap response, and the younger instruction retires
       before the kill.
     - Same sequence with the core delaying its kill by 20 cycles after the
       trap response. Expect v4 unchanged and no response for the vadd. Also
       with ``vsetvli`` in place of the vadd.
   * - D3
     - ``vle64.v v8,(a0)`` with both TLB requests out and page 0 faulting.
       The core kills (for the trap, or for an interrupt while the pre-pass
       runs), kill done comes, and the answer to the page 1 request arrives
       with nobody waiting for it.
     - Same sequence with a TLB latency of 30 cycles for page 1, followed
       after kill done by ``vle64.v v16,(a2)`` on mapped pages. Expect
       ``kill_done_o`` after the page 1 answer and v16 loaded from a2.
   * - D4
     - ``vle64.v v8,(a0)`` with page 1 slow. With a registered report that
       the read does not wait for, the first read for page 0 is granted in
       the ``kill_i`` cycle, the move reaches mvu_seq a cycle late, and the
       flush in the next cycle removes a load that has a read out. Before
       loads moved at their first read the same trace came with
       ``vse64.v v8,(a0)``, whose flush removes a store that has written
       memory. With the read waiting for its report but the report sent in
       the ``kill_i`` cycle, the report reaches mvu_seq in the flush cycle
       that removes the load.
     - Both sequences with ``kill_i`` in every cycle from three before the
       first ARVALID or AWVALID to three after it. Expect the access to
       respond (retire, or trap when page 1 faults) before kill done when
       ``kill_i`` comes at most one cycle before that valid, with v8 loaded,
       or memory holding v8, below the fault. Expect it flushed otherwise,
       and no move report for a slot of the flush (an assertion of
       mvu_seq).
   * - D5
     - ``vse64.v v8,(a0)`` whose page 0 TLB answer comes in the ``kill_i``
       cycle. In the flush cycle the store is the uncommitted pointer and is
       flushed, and its first move is reported in that same cycle, so the
       report reaches mvu_seq after the slot is gone. Before move reports
       were registered the first burst itself was granted in that cycle.
     - ``kill_i`` in every cycle from the page 0 TLB answer to the first
       AWVALID. With ``kill_i`` in cycle t, expect no AW at all and no
       response when the first AWVALID would have come in t + 2 or later,
       and the D4 result otherwise.
   * - D6
     - ``vse64.v v8,(a0)``, ``vle64.v v16,(a0)``, ``vse64.v v24,(a0)``. The
       load waits for the first store's write responses, the second store
       writes first, and v16 receives v24's data.
     - Same sequence with B responses delayed and reads fast. Expect v16
       equal to v8 and memory equal to v24 at the end.

The first run of the message model, before D1, also produced the case of two
faulting loads in a row. Both pre-passes ran ahead and both trap responses
reached the core. It is covered by the second part of the D1 test.
