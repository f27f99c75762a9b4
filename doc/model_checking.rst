Model checking of commit, store release and translation
=======================================================

The ordering and replay rules between the core, ``pv_commit``, the store
buffer, the AXI write channel and the translation port are checked with two
Murphi models before the RTL of those parts is written. The message model
(``dv/murphi/pv_messages.m``) follows every message between the units and
treats a message that its receiver does not expect as an error. The pipeline
model (``dv/murphi/pv_pipeline.m``) follows the in-flight window, the pending
masks, the undo log and the store buffer cycle by cycle. Both keep a golden
sequential state and compare the real state with it after every trap,
interrupt and run.

The pipeline model includes the dispatch queue and the memory run-ahead: a
window with fewer slots than its program, memory instructions that translate
and read from the dispatch queue, and a load data buffer reserved before each
read.

``make model`` calls ``dv/murphi/run.sh``. The script generates each checker
with rumur, compiles it with ``cc -O2 -mcx16``, runs it on two threads with a
300 s limit, and fails on any error, deadlock, unhit cover point, time-out or
missing tool. It is not part of CI.

Results
-------

The message model's figures were measured by ``make model`` on two threads
of a shared machine, and the pipeline model's as noted below the table. Run
time is the checker alone. Generating and compiling both models takes about
30 s more.

===============  ==========  =========  ===========  ========
model            state size  states     rules fired  run time
===============  ==========  =========  ===========  ========
pv_messages      228 bits    848,694    3,175,823    45 s
pv_pipeline      628 bits    279,758    1,147,895    804 s
===============  ==========  =========  ===========  ========

Both models pass every invariant, assertion and cover point, the liveness
property (from every reachable state the run can finish) and rumur's
stuttering deadlock check.

The pipeline model's figures are those of the commit-in-queue version. It
was run by itself (the checker built and started by hand with the flags of
``run.sh``), while about 40 other jobs shared the machine's eight cores, so
its run time is not comparable with the others and is over the script's
300 s limit. The state search took 282 s of it and the liveness proof the
rest. ``make model`` itself was not run on this version.

Message model
-------------

The core issues two instructions per run. Each is a load (optionally
fault-only-first), a store, an FP operation, a vsetvl or a scalar-returning
instruction such as vcpop.m, with at most one load and one store per run. A
load or store has two elements, and element e lies on page e. The unit holds
the issue queue, a window of two slots, the commit point, a two-entry TLB with
one MMU request outstanding, a per-element store buffer and a response FIFO of
two entries. AXI reads and writes return in order with OKAY or an error, and
MMU responses carry a physical page or a fault. Each run sees at most one of
interrupt, fence and shootdown. When every tag has retired, been killed or
died and nothing is outstanding, the registers and memory are compared with
the golden state and the run starts again.

Every message has an explicit handler for each state of its receiver. The
cases that are legal but easy to get wrong are listed here, and every other
combination is an ``error`` in the model.

==========================  ============  ===========================================
message                     direction     accepted and ignored
==========================  ============  ===========================================
issue                       core to unit  after a squash, until the core takes the
                                          trap response (the tag is dead)
core commit, core kill      core to unit  tag squashed by a trap or interrupt
retirement response         unit to core  none, must be the oldest live tag
early result                unit to core  none, tag must still be live
flags update                unit to core  none, after its retirement response and
                                          in program order
fence request and ack       both          named tag already squashed
interrupt request           core to unit  dropped before the unit latched a stop
MMU request and response    both          response for a squashed requester
shootdown and ack           both          none
store release, AW and W     unit to AXI   none
B (OKAY or error)           AXI to unit   none, an error is logged
R (OKAY or error)           AXI to unit   beat of a squashed load or above a failed
                                          element
==========================  ============  ===========================================

Pipeline model
--------------

The model runs a fixed program of five instructions over two registers of
four element groups each (``va`` in groups 0 to 3, ``vb`` in groups 4 to 7)
and the first two groups of a third (``vc``), with alternating banks:

- 0: ``vle32 va``, one read beat per element group
- 1: ``vadd vb, vb``, independent of the load, so its writes are logged
- 2: ``vadd vb, va``, chained on the load, WAW and WAR on ``vb``
- 3: ``vse32 vb``, chained on instruction 2, committed element by element
- 4: ``vle32 vc``, two elements, run ahead behind the store

Instructions wait for a window slot in program order in the dispatch queue.
A run has a window of four slots, one fewer than the program, or of five.
With four, the store takes the last slot and so holds one only once the
first load has committed. With five, the store can hold a slot while the
first load is still uncommitted, and the second load takes the last slot.
The window is a ring, so
slots are freed from its oldest end once their instructions have committed
and completed. The queue head takes any free slot.

The memory instructions run ahead of the window. One address pipeline takes
the first load, the store and the second load in program order and
translates one element per cycle from the dispatch queue on. A load element
sends its read only when it has reserved one of the two beats of the load
data buffer. Read beats return in request order into the buffer, and a load
moves them into the register file only while it holds a slot, which frees
their buffer beats. The store reads its data and commits its elements only
while it holds a slot. Commit moves over the window and the dispatch queue.
A queued ALU instruction commits at once, and a queued load commits once
all its beats are in the buffer. A queued load whose translation faulted at
element k traps there once beats 0 to k-1 are in the buffer. It stays queued,
committed and trimmed to those elements, takes a slot after the trap
sequence and writes them. A squash removes only the instructions younger
than the trapping one. It frees at once every buffer beat of a squashed
load, returned or not, and the beats of squashed reads that arrive later are
dropped without buffer space.

The model runs with windows of four and five slots. At these sizes a
memory instruction waits in the dispatch queue only behind a full window,
which the second load reaches and the store does not, now that the
last-slot rule no longer holds the store back. The model therefore leaves
out a store that translates or faults in the dispatch queue, a load that
commits there without a fault, and an arithmetic instruction that commits
there. A window of three reaches all three, but its liveness proof ran past
the time limit, so it was cut from the start states.

Every cycle the environment chooses whether a read beat arrives, whether it
carries an error, whether a translation faults or misses for a cycle, whether
the interrupt request rises, and whether the write-back grants of the loads
and the ALU are held for a cycle. A held write-back stands for a unit that
runs long or for another unit on the write ports. A choice is not offered
when it leads to the same next state as leaving it off (a beat with no read
outstanding, a fault or miss with nothing to translate, a second rise of the
interrupt request, a hold with nothing to write). The undo log limit is 4
or 7 entries, and the four start states pair each limit with each window
size. The timing follows the plan:

=====================================  ============================================
event                                  cycle
=====================================  ============================================
write grant, pending-write bit clears  t
write presented to the VRF             t+1
old group captured into the undo log   t+3
consumer checks and is granted         t+1 at the earliest
consumer read presented                t+2, sees the write of t+1
ALU write-back request                 one cycle after its read is presented
squash                                 s
first undo restore grant               s+4, youngest entry first, top priority
=====================================  ============================================

Checks use the pending masks as they stood at the start of the cycle.
Arbitration is oldest first and a request that is not granted holds nothing.
The ALU reserves write-back queue space (two entries) before it reads. A
logged write, from the ALU or the second load, is granted only while the undo
log has a free entry after this cycle's reservations. The store buffer sends
one beat per cycle, in element order, and only for committed elements.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - property
     - message model
     - pipeline model
   * - no store beat carries an uncommitted element
     - assertion at AW/W, invariant on released entries
     - assertion at the W beat
   * - state after a trap equals elements 0 to vstart-1
     - assertion at each trap or interrupt response and at the end of the run
     - assertion when the run ends
   * - no element lost or written twice
     - end-of-run comparison, assertion at W
     - end-of-run comparison, assertion at W
   * - retirement responses in program order
     - assertion at the core
     - one response per run
   * - chained reader never sees a group early
     - load value checked at its response
     - assertion at every read presented
   * - no deadlock
     - stuttering check and liveness
     - stuttering check and liveness
   * - fault-only-first traps only at element 0
     - invariant and response check
     - not modelled
   * - scalar-returning instruction never stopped
     - invariant and response check
     - not modelled
   * - shootdown ack after old accesses finish
     - assertions at AR, AW/W and the ack
     - not modelled
   * - undo log never overfilled
     - not modelled
     - invariant
   * - committed instructions never squashed, stores commit only in the
       window
     - not modelled
     - assertion at the squash, invariants on the queued store and on store
       element commits, end-of-run comparison
   * - load buffer space never lost
     - not modelled
     - invariant on the reservations, assertion when the run ends
   * - window within its slots
     - not modelled
     - invariant

Design rules
------------

Writing the models forced the following decisions. Each is a rule the RTL and
the reference model must follow.

1. The load overlap check waits only for store-buffer and write-tracker
   bursts of older stores. A younger store's uncommitted entries are never
   waited for.
2. Once a read beat of a load returns an error at element k, the data of
   every later beat of that load is discarded, and the trap reports vstart k.
   The same holds after the load has trapped or been stopped.
3. When a store reaches the commit point with a trap or stop at element k,
   its translated elements below k commit in that same step, before the
   squash.
4. The undo restore writes back only entries of squashed instructions. An
   entry whose writer survived the squash (its write was granted in the cycle
   the writer committed) is dropped.
5. A write by a committed instruction is never logged.
6. A unit that has seen the stop request latches it. The instruction then
   retires as interrupted even if the interrupt request has dropped.
7. With the interrupt request high and no instruction uncommitted, the next
   instruction of any kind is stopped before it starts, with vstart 0 and no
   early result. Only loads and stores are stopped once started.
8. From the squash until the core has taken the trap or interrupted
   response, every issued instruction is dropped, because the core counts it
   as dead. Commits and kills for squashed tags are ignored.
9. A fence whose named instruction was squashed is acknowledged once every
   older instruction has committed, completed and received its B responses.
   Neither the fence nor the shootdown ack waits for the read beats of a
   squashed load.
10. An MMU response to a request outstanding when the shootdown arrived is
    used for its access but not written into the TLB. A response for a
    squashed requester is consumed and dropped.
11. A bus error at element k > 0 of a fault-only-first load trims vl to k,
    exactly like a translation fault there.
12. A B error is logged and raises the error interrupt. The store still
    retires as done, and no element is replayed.
13. A memory instruction translates, finds its faults and sends its reads
    from the dispatch queue. It writes the register file and reads store
    data only while it holds a window slot. A load commits from the
    dispatch queue once every beat is back without error, and traps there
    at a fault once every earlier beat is back without error. It then takes
    its slot committed and writes its elements after the trap response. A
    store commits and traps only while it holds a slot.
14. Pending masks are set when an instruction takes its slot, so a queued
    instruction is invisible to the hazard checks. A store that read its
    data from the queue would miss the pending write of an older queued
    producer.
15. An interrupt stops the oldest uncommitted memory instruction also while
    it waits in the dispatch queue. It sends no further requests, and its
    response waits until it holds a slot and its returned beats are written.
16. A load that traps keeps the buffer beats of reads it sent past the
    faulting element until they arrive and are dropped. Only the beats of
    squashed loads are freed at once.
17. Read beats return in request order, so the reads of a squashed load
    arrive after those of every older load and are counted off as stale.
18. A squash removes only the instructions younger than the trapping or
    stopped one. A committed instruction is never squashed, wherever it
    waits, and a load trimmed in the dispatch queue keeps its returned beats.

Counterexamples and directed tests
----------------------------------

The checker found the first, third and fourth case in our first versions of
the models. The second was found when we ran the overlap check against every
store-buffer entry. Each case was removed by the rule named in the table, and
each becomes a top-level test of the Verilator harness.

The run-ahead version of the pipeline model found no violation of its
properties, but it showed that the last-slot rule did not do what the plan
said of it: an arithmetic head took the last slot as the oldest uncommitted
instruction and committed at once, and a fault that the load behind it found
during run-ahead was reported only when a committed instruction completed.
The commit-in-queue version replaces that rule. It reaches the same state
(cover point "oldest uncommitted instruction queued behind a window of
committed instructions") and from it the trap in the dispatch queue and the
later writes of the trimmed load. The fifth case below is that state in the
RTL. The last two cases bring the RTL into the states of the cover points
for a queued load with its data in the buffer and for a squash of queued
loads that hold the whole buffer.

.. list-table::
   :header-rows: 1
   :widths: 5 45 40 10

   * - test
     - sequence of events
     - expected outcome
     - rule
   * - ``beat_after_read_error``
     - ``vle32.v v8`` at vl 16 (two beats). The AXI model returns SLVERR on
       the first beat and OKAY on the second.
     - Trap with cause 5, vstart 0 and tval the address of element 0. v8 is
       unchanged in every element, including those of the second beat.
     - 2
   * - ``load_behind_younger_store``
     - ``vle32.v v1, (a0)`` then ``vse32.v v2, (a0)``, vl 16. ARREADY is held
       low until the store's elements have been translated into the store
       buffer.
     - No hang. v1 holds the old memory contents, then memory holds v2, and
       both instructions retire as done.
     - 1
   * - ``store_trap_as_oldest``
     - ``vle32.v v1`` with 60-cycle read latency, then ``vse32.v v2`` at vl
       16 to a buffer whose second page is unmapped. The latency of the
       load's last beat is swept so that the store's fault at element k is
       known before, in and after the cycle that beat returns.
     - The load retires as done. The store traps with page fault cause 15 and
       vstart k, elements 0 to k-1 are in memory and nothing from k on.
     - 3
   * - ``restore_skips_committed_writer``
     - ``vle32.v v1``, ``vadd.vv v2, v1, v1``, ``vse32.v v3`` with a fault at
       element 1. The latency of the load's last beat is swept over ten
       cycles, so that in one run the vadd's final write is granted in the
       cycle the load and vadd commit and the store's trap is taken in that
       same cycle.
     - v2 holds the vadd result (it is not restored). Memory holds element 0
       of v3 only, and the trap reports vstart 1.
     - 4
   * - ``ra_window_latency``
     - An LMUL 8 FP64 ``vfdiv.vv`` and seven ``vfadd.vv`` behind it fill the
       window with committed instructions. ``vle32.v`` at LMUL 4 waits in the
       dispatch queue, and its element 16 is the first on an unmapped page.
     - Trap with cause 13 and vstart 16 within 40 cycles of the faulting
       response, taken while the load is still queued. Elements 0 to 15 are
       written after the response.
     - 13, 18
   * - ``ra_window_fault``
     - The same window, then two queued loads. The first has all its beats
       in the load buffer, the second faults at element 0. Repeated with a
       store and a chained consumer between them.
     - The first load writes its data and retires once, then the second
       traps with vstart 0 and nothing younger is written.
     - 13
   * - ``ra_irq_full_buffer``
     - The same window, then a load that faults at element 96 and four LMUL 8
       loads. Together they hold all 64 load buffer beats when the interrupt
       request is forced, and with a slow R channel some beats are still in
       flight at the squash.
     - The squash frees the buffer, and the re-issued LMUL 8 loads and the
       LMUL 8 load after them complete and match the model.
     - 16, 17

Planted faults
--------------

To show that every property can fail, we applied one fault at a time to a
copy of a model outside the repository and ran the checker on it. Every fault
below was caught, in under 300 s and 400,000 states. A queued load that
writes its beats into the register file before it holds a slot is not
caught, because nothing in the program reads ``vc`` and the undo log
restores those writes on a squash.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - fault
     - property that fired
   * - store buffer releases an entry without its element commit (messages)
     - invariant on released entries
   * - store beat sent for a translated element before commit (pipeline)
     - no store beat carries an uncommitted element
   * - beats above a failed element written to the register (messages)
     - state after trap equals elements 0 to vstart-1
   * - undo restore oldest entry first (pipeline)
     - state after trap equals elements 0 to vstart-1
   * - restore starts one cycle after the squash (pipeline)
     - state after trap equals elements 0 to vstart-1
   * - a committed element sent twice (pipeline)
     - element written twice
   * - retirement response not held behind older ones (messages)
     - retirement responses in program order
   * - operand check uses pending bits already cleared this cycle (pipeline)
     - chained reader saw a group before its producer wrote it
   * - overlap check against every store entry (messages)
     - deadlock
   * - WAR check against younger readers as well (pipeline)
     - deadlock
   * - issue not dropped between squash and trap response (messages)
     - deadlock
   * - issue queue not flushed by the squash (messages)
     - deadlock
   * - logged write granted with the undo log full (pipeline)
     - undo log within its depth
   * - fault-only-first load traps at element 1 (messages)
     - fault-only-first load never traps past element 0
   * - interrupt stop applied to a scalar-returning instruction (messages)
     - scalar-returning instruction is never stopped
   * - shootdown ack without waiting for old accesses (messages)
     - read issued with a stale translation
   * - MMU response from before the shootdown written into the TLB (messages)
     - stale TLB entry at shootdown ack
   * - fence ack without waiting for B (messages)
     - fence acknowledged with an older write outstanding
   * - commit and trap outside the window (pipeline)
     - memory differs from elements 0 to vstart-1
   * - squash frees only the buffer beats still in flight (pipeline)
     - load buffer beats match the reservations
   * - squash keeps the dispatch queue (pipeline)
     - deadlock
   * - store data read from the dispatch queue (pipeline)
     - store read its data before the producer wrote it
   * - last-slot rule left out (pipeline)
     - cover point "store translated before it holds a slot" not hit

What the models leave out
-------------------------

- The message model runs two instructions per run. With three the checker had
  explored 7.6 million states after 300 s without finishing, so we cut it to
  two.
- Interrupt, fence and shootdown never meet in one run of the message model.
  Each of them meets traps, kills, bus errors and MMU faults.
- Tags are never reused within a run, and neither the issue queue nor the
  two-slot window ever fills in the message model. The pipeline model covers
  the stalls that a full undo log and a full write-back queue cause.
- Elements never straddle a page, loads and stores use one beat per element,
  and segment accesses are not modelled.
- The message model keeps one TLB entry per page and no ASID, and a
  shootdown always flushes every entry.
- The undo log limits of 5 and 6 entries, which the model checked before the
  run-ahead was added, are left out to keep the run near two minutes.
- The pipeline model has one fixed program. It has no MUL, FPU or PERM unit,
  no scalar-returning instruction, no fault-only-first load, no v0 mask and
  no read-port conflicts, and the ALU takes one cycle. Long-running units
  appear only as held write-back grants.
- The run-ahead is modelled with a window of four or five slots, a dispatch
  queue that holds what the window does not (at most four instructions), a
  load buffer of two beats with one beat per element, and no store-address
  queue or AXI write path. Masked and indexed accesses, which wait for a slot
  before address generation, are not modelled.
- The interrupt stops only memory instructions. An arithmetic instruction
  that is the oldest uncommitted one while queued is not stopped before it
  starts, and fence and shootdown drains are left to the message model.
- Store data in the pipeline model is read after the producer's write, and
  AXI write latency and B responses are left to the message model.
- ECC, poison and the scrubber are not modelled.
- Reset is not modelled. Each run starts from the reset state.
