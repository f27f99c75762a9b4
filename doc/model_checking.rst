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

The pipeline model includes the dispatch queue, the memory run-ahead and
commit from the dispatch queue: a window with fewer slots than its program,
memory instructions that translate, read, commit, trap and stop in the
dispatch queue, a load data buffer reserved before each read, store-address
entries that hold later reads of the same word, and the restart of the
program after a trap. One of its three runs makes the last load
fault-only-first and the store a segment store, and lets the interrupt
request rise again while an instruction cut by the first trap still writes
its committed elements.

``make model`` calls ``dv/murphi/run.sh``. The script generates each checker
with rumur, compiles it with ``cc -O2 -mcx16``, runs it on one thread with a
limit of 300 s of CPU time, and fails on any error, deadlock, unhit cover
point, time-out or missing tool. The limit is on CPU time because the
machines are shared, and a wall-clock limit of ten times as long catches a
checker that stops running. It is not part of CI.

Results
-------

The figures below come from one run of ``make model``, on a machine whose
eight cores were shared with other jobs (load average about 20). CPU time is
the checker alone, and the wall time shows how much of its core it got. The
whole target took 4 min 38 s of wall time with generation and compilation.

===============  ==========  =======  ===========  ========  =========
model            state size  states   rules fired  CPU time  wall time
===============  ==========  =======  ===========  ========  =========
pv_messages      228 bits    848,694  3,175,823    38 s      40 s
pv_pipeline      929 bits    269,113  1,195,273    206 s     218 s
===============  ==========  =======  ===========  ========  =========

Both models pass every invariant, assertion and cover point, the liveness
property (from every reachable state the run can finish) and rumur's
stuttering deadlock check. The state search of the pipeline model took
about half of its time and the liveness proof the rest.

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

The model runs a fixed program of five instructions over three registers of
two element groups each (``va`` in groups 0 and 1, ``vb`` in 2 and 3, ``vc``
in 4 and 5), with alternating banks:

- 0: ``vle32 va``, one read beat per element group
- 1: ``vadd vb, vb``, independent of the load, so its writes are logged
- 2: ``vadd vb, va``, chained on the load, WAW and WAR on ``vb``
- 3: ``vse32 vb``, chained on instruction 2
- 4: ``vle32 vc`` of the two words that the store writes

The window of two runs twice, once with this program and once with other
forms of instructions 3 and 4. There instruction 4 is ``vle32ff.v vc`` and
instruction 3 is a segment store of one segment whose two fields are its two
elements, so that its vstart is 0 wherever it is cut.

When the first trap or interrupt response has been taken, the core sends the
program again from the trapping instruction, which starts at its vstart, as
the handler's return would. The restart can trap once more, and the run ends
when everything has drained. An instruction trimmed by the first trap is
still waiting for its slot or its writes while the restart runs, so the
restart's reads of ``va`` and of the stored words and its own traps meet the
trimmed load or store.

Instructions wait for a window slot in program order in the dispatch queue.
A run has a window of two or of four slots. With two, the chained add, the
store and the last load wait in the queue behind the first load and the
independent add. With four, the chained add and the store hold slots before
the first load commits, so the add writes through the undo log and the store
reads its data before its elements can commit. The window is a ring, so
slots are freed from its oldest end once their instructions have committed
and completed. The queue head takes any free slot.

The memory instructions run ahead of the window. One address pipeline takes
them in program order and translates one element per cycle from the dispatch
queue on. A fault does not stop it, because the requests of later elements
may already be out. A load element sends its read in the cycle it is
translated, once it has reserved one of the two beats of the load data
buffer and no older store has a store-address entry on the same word. A
store element gets its entry when it is translated, and the entry is freed
by the B response, which comes in the cycle after the W beat. Read beats
return in request order into the buffer, and a load moves them into the
register file only while it holds a slot. The store reads its data only
while it holds a slot. The store buffer sends one beat per cycle in program
and element order, and only for committed elements.

Commit moves over the window and the dispatch queue in program order. At the
commit point:

- an add commits, unless the interrupt request is high and the add is still
  queued, in which case it is stopped before it starts and removed with the
  younger instructions;
- a load commits once all its beats are in the buffer, and traps at a fault
  or bus error, or stops for an interrupt once its outstanding reads are
  back, as soon as every earlier beat is in the buffer (queued) or written
  (in the window);
- a store commits each translated element in order, commits as a whole with
  its last element, and traps at a fault or stops for an interrupt at the
  first element not yet translated;
- the fault-only-first load, at a fault or bus error of element 1, commits
  element 0 without a trap, releases the rest as a trap would and leaves vl
  at 1 for the final comparison;
- the segment store stops only at the segment boundary, so a stop asked
  after its field 0 was translated lets the address pipeline translate
  field 1, and the store then commits or traps there. A trap at field 1
  reports vstart 0 with field 0 committed, and the restart writes both
  fields again after the cut store has sent field 0.

A load or store that traps or stops is committed and trimmed to the elements
before its cut point. Its reads, buffer beats and store-address entries past
that point are released as a squashed instruction's are, and it keeps its
place, takes its slot later if it is queued, and writes or sends the elements
it kept. A squash removes only the younger instructions. Reads released at a
cut or squash still come back, before any read sent later, and are dropped
without buffer space.

Every cycle the environment chooses whether a read beat arrives, whether it
carries an error, whether a translation faults or misses for a cycle, whether
the interrupt request rises, and whether the write-back grants of the loads
and the ALU are held for a cycle. A held write-back stands for a unit that
runs long or for another unit on the write ports. A choice is not offered
when it cannot change the next state (a beat with no read outstanding, a
fault or miss with nothing to translate, a second rise of the interrupt
request, a hold with nothing to write). The interrupt request rises before
the first trap, and in the run with the fault-only-first load and the
segment store it can rise again in the restart while a load or store cut by
the first trap has not completed. In the other runs the restart sees faults
and bus errors but no interrupt. The undo log holds one entry with the window of two, so that the
independent add stalls on it, and three with the window of four, so that the
chained add and then the store can go ahead of the first load. The ALU
write-back queue holds two results.
The timing follows the plan:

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
Pending masks are set when an instruction takes its slot, for the elements
it still has to write or read. The ALU reserves write-back queue space before
it reads. A logged write is granted only while the undo log has a free entry
after this cycle's reservations.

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
     - assertion when the run ends, after the restart has drained
   * - no element lost or written twice
     - end-of-run comparison, assertion at W
     - end-of-run comparison, assertion at W
   * - retirement responses in program order
     - assertion at the core
     - not modelled
   * - chained reader never sees a group early
     - load value checked at its response
     - assertion at every read presented
   * - no deadlock
     - stuttering check and liveness
     - stuttering check and liveness
   * - fault-only-first traps only at element 0
     - invariant and response check
     - end-of-run comparison with the trimmed vl
   * - scalar-returning instruction never stopped
     - invariant and response check
     - not modelled
   * - shootdown ack after old accesses finish
     - assertions at AR, AW/W and the ack
     - not modelled
   * - undo log never overfilled
     - not modelled
     - invariant
   * - committed instructions never squashed, store elements commit only at
       the commit point
     - not modelled
     - assertion at the squash, invariants on store element commits and on
       the committed prefix, end-of-run comparison
   * - load buffer space never lost
     - not modelled
     - invariant on the reservations, assertion when the run ends
   * - nothing kept past a cut point
     - not modelled
     - invariant on the reads, buffer beats and store-address entries of a
       trapped or stopped instruction
   * - a read sees the older stores to its word
     - load value checked at its response
     - end-of-run comparison of the last load's data
   * - window within its slots
     - not modelled
     - invariant
   * - a store beat never overtakes an older store's beat to its word, a
       restarted segment field included
     - not modelled
     - assertion at the W beat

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
    data only while it holds a window slot. At the commit point in the
    dispatch queue a load commits once every beat is back without error, and
    a store commits each element as it is translated. Either traps or stops
    there, and then takes its slot committed and trimmed and writes or sends
    the elements before its cut point after the response.
14. Pending masks are set when an instruction takes its slot, and only for
    the elements it still has to write or read, so a queued instruction is
    invisible to the hazard checks. A store that read its data from the queue
    would miss the pending write of an older queued producer.
15. An interrupt stops the oldest uncommitted load or store wherever it
    waits. It sends no further requests and stops once its outstanding reads
    are back. An add that reaches the commit point in the dispatch queue
    while the request is high is stopped before it starts, with vstart
    unchanged, and leaves with the younger instructions. In the window it
    commits, because it has started.
16. A trap or stop releases the instruction's own work past its cut point as
    a squash releases a younger instruction's. Outstanding reads are counted
    off as stale, buffer beats are freed at once, and store-address entries
    of translated elements are dropped. A dropped entry that stayed would
    hold every later read of its word.
17. Read beats return in request order. When a trap or stop is taken, every
    read still outstanding belongs to the trapping instruction past its cut
    point or to a younger one, because the committed loads before it have all
    their beats. The released reads therefore come back before any read sent
    after the trap and are counted off first.
18. A squash removes only the instructions younger than the trapping or
    stopped one. A committed instruction is never squashed, wherever it
    waits, and a load trimmed in the dispatch queue keeps its returned beats.
19. A load in the window traps or stops once its earlier elements are
    written. In the dispatch queue it does so once they are in the load data
    buffer, and writes them after the response.
20. No undo entry is freed in the cycle of a trap or stop. The trapping
    instruction commits with its trap, which makes the next younger one the
    oldest uncommitted instruction in that cycle, and freeing that writer's
    entries would leave its writes in place after the squash.
21. A read waits for an older store's entry on its word from translation to
    the B response, committed or not. This includes the committed elements of
    a store trimmed in the dispatch queue, which send their data only once the
    store has its slot.
22. A stop asked inside a segment does not end address generation there.
    The fields of that segment are still translated, and the access stops at
    the next segment boundary or traps at a faulting field. A model that
    ended address generation at once deadlocked, because the store could
    neither commit its segment nor stop inside it.
23. A segment access cut at a field reports the segment as vstart, so the
    restart writes the fields before the cut again. Their W beats must leave
    after those of the cut store, which keep program order.
24. A fault-only-first trim in the dispatch queue commits the elements below
    the trim point once they are in the load data buffer and releases the
    rest as a trap does, without a squash.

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
RTL. The next two cases bring the RTL into the states of the cover points
for a queued load with its data in the buffer and for a squash of queued
loads that hold the whole buffer.

The version that commits, traps and stops stores and adds in the dispatch
queue and restarts the program after a trap found one violation in its first
form. A load that trapped was marked committed, the add chained on it became
the oldest uncommitted instruction in the same cycle, and the undo log freed
the add's entry before the squash, so the add's write to ``vb`` survived the
trap. Rule 20 removed it, and the last case below drives the RTL through the
same cycle. That test passes on the current design in ``make
test-directed``.

The version with the fault-only-first load, the segment store and the
interrupt in the restart deadlocked in its first form. The segment store was
asked to stop after its field 0 had been translated and committed, and the
address pipeline stopped taking it, so field 1 was never translated. The
store could not stop inside its segment and could not commit it. Rule 22
removed it, and ``cq_seg_store_irq`` asks a queued segment store in the RTL
to stop while a field in the middle of a segment waits for its translation.
The final version of the model finds no violation.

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
   * - ``trap_restores_younger_writer``
     - An LMUL 8 FP64 ``vfdiv.vv`` and a ``vmv.x.s`` of its last register,
       which stays uncommitted until the divide writes it. Behind them
       ``vle32.v v4`` at vl 16, whose element 8 is the first on an unmapped
       page, and ``vadd.vv v8, v4, v4``, which writes group 0 of v8 through
       the undo log while the move waits.
     - Once the move commits, the load traps with cause 13 and vstart 8. At
       the trap response v8 holds its old value in every element and v4
       holds the loaded elements 0 to 7.
     - 20
   * - ``cq_seg_store_irq``
     - The same window, then a queued ``vsseg4e32.v`` at vl 16 whose segment
       5 has fields 0 and 1 on a mapped page and fields 2 and 3 on a page
       that misses in the TLB, with an MMU latency of 1,000 cycles. The
       interrupt request is forced at that miss.
     - No hang. The store stops at a segment boundary, or it retires as
       done once every request has been issued and the interrupt is taken at
       a later instruction. Every retired instruction, and memory at the
       end, match the model. Both lines pass in ``make test-directed``, and
       in both the store runs to completion and the next load is stopped
       before it starts.
     - 22

Planted faults
--------------

To show that every property can fail, we applied one fault at a time to a
copy of a model outside the repository and ran the checker on it. Every fault
below was caught but two, which are marked. The pipeline faults were applied
to the current model while it still ran windows of two and three slots with
an undo log of two entries, except the store beat sent before commit, which
was applied to the final model. The faults marked "earlier version" were
applied to the pipeline model before the commit from the dispatch queue and
the restart were added, and were not repeated on the current one. A queued
load that wrote its beats into the register file before it held a slot was
not caught by that version, because nothing read ``vc`` and the undo log
restored those writes on a squash. The two faults marked "final" were applied
to the final model with the fault-only-first load and the segment store.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - fault
     - property that fired
   * - store buffer releases an entry without its element commit (messages)
     - invariant on released entries
   * - beats above a failed element written to the register (messages)
     - state after trap equals elements 0 to vstart-1
   * - retirement response not held behind older ones (messages)
     - retirement responses in program order
   * - overlap check against every store entry (messages)
     - deadlock
   * - issue not dropped between squash and trap response (messages)
     - deadlock
   * - issue queue not flushed by the squash (messages)
     - deadlock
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
   * - store-address entries past the cut point kept at a trap or stop
       (pipeline, with the invariant on the cut point left out)
     - deadlock
   * - reads past the cut point dropped without returning their buffer beats
       (pipeline)
     - load buffer beats match the reservations
   * - squash frees only the buffer beats still in flight (pipeline)
     - load buffer beats match the reservations
   * - a read waits only for uncommitted entries of older stores (pipeline)
     - register state differs from elements 0 to vstart-1
   * - squash also removes the queued instructions older than the trapping
       one (pipeline)
     - committed instruction squashed
   * - undo entries freed in the squash cycle (pipeline)
     - chained reader saw a group before its producer wrote it, in the
       restart
   * - a queued add stopped by the interrupt still executes (pipeline)
     - not caught, because the restart repeats the add with the same result
       and registers are compared only when the run ends
   * - store beat sent for a translated element before commit (pipeline)
     - no store beat carries an uncommitted element
   * - fault-only-first trim without the release of the elements past the
       trim point (pipeline, final)
     - deadlock
   * - W beats of a later store sent past a committed element whose data is
       not yet read (pipeline, final)
     - not caught, because stores also read their data in program order, so
       the restarted segment store never has data for a field before the cut
       store has read it
   * - store beat sent for a translated element before commit (pipeline,
       earlier version)
     - no store beat carries an uncommitted element
   * - undo restore oldest entry first (pipeline, earlier version)
     - state after trap equals elements 0 to vstart-1
   * - restore starts one cycle after the squash (pipeline, earlier version)
     - state after trap equals elements 0 to vstart-1
   * - a committed element sent twice (pipeline, earlier version)
     - element written twice
   * - operand check uses pending bits already cleared this cycle (pipeline,
       earlier version)
     - chained reader saw a group before its producer wrote it
   * - WAR check against younger readers as well (pipeline, earlier version)
     - deadlock
   * - logged write granted with the undo log full (pipeline, earlier
       version)
     - undo log within its depth
   * - squash keeps the dispatch queue (pipeline, earlier version)
     - deadlock
   * - store data read from the dispatch queue (pipeline, earlier version)
     - store read its data before the producer wrote it

What the models leave out
-------------------------

- The message model runs two instructions per run. With three the checker had
  explored 7.6 million states after 300 s without finishing, so we cut it to
  two.
- Interrupt, fence and shootdown never meet in one run of the message model.
  Each of them meets traps, kills, bus errors and MMU faults.
- Tags are never reused within a run, and neither the issue queue nor the
  two-slot window ever fills in the message model. No instruction waits in
  the dispatch queue there, so commit from the dispatch queue is checked by
  the pipeline model alone. The pipeline model also covers the stalls that a
  full undo log and a full write-back queue cause.
- Elements never straddle a page and loads and stores use one beat per
  element, so a burst cut to the committed bytes is not checked. Segment
  accesses appear only as the store of one segment with two fields, so
  segment loads, a cut in a later segment and a segment that straddles a
  page are left out.
- The message model keeps one TLB entry per page and no ASID, and a
  shootdown always flushes every entry.
- The pipeline model was cut to fit the time limit with the restart added:
  two elements per instruction instead of four, windows of two and four
  slots instead of four and five, and undo logs of one and three entries
  instead of four and seven. In an earlier form of the model with the window
  of two alone, interrupts anywhere in the restart took the state count from
  78,173 to 206,582. The request therefore rises in the restart only in the
  run with the fault-only-first load and the segment store, and only while
  a load or store cut by the first trap has not completed.
- The fault-only-first load and the segment store run with the window of
  two only. The run with the window of four holds about 182,000 of the
  269,113 states, so a run of them with the window of four as well would
  take the model past its limit.
- The pipeline model has one fixed program. It has no MUL, FPU or PERM unit,
  no scalar-returning instruction, no v0 mask and no read-port conflicts, and
  the ALU takes one cycle. Long-running units appear only as held write-back
  grants. The fault-only-first load is the last instruction, so no younger
  instruction uses its trimmed vl, and with two elements no read past its
  trim point can be in flight when the trim is taken. The release of such
  reads is checked through the trap, which uses the same release.
- The dispatch queue holds whatever the window does not, the load buffer has
  two beats with one beat per element, and every translated store element
  gets a store-address entry with no limit on their number. The B response
  comes in the cycle after its W beat. Masked and indexed accesses, which
  wait for a slot before address generation, are not modelled.
- The whole program is in the dispatch queue from the first cycle, so the
  next instruction to dispatch is never stopped before it starts. Fence and
  shootdown drains are left to the message model.
- Store data in the pipeline model is read after the producer's write, and
  AXI write latency and B errors are left to the message model.
- ECC, poison and the scrubber are not modelled.
- Reset is not modelled. Each run starts from the reset state.
