Formal proofs
=============

We prove the chaining order of the sequencer, the store release and buffer
bookkeeping of the AXI and TCM interfaces and the progress of the commit unit
with SymbiYosys. Each proof runs on one unit alone at the formal build
(``PV_BUILD_F``: VLEN 128, two 32-bit lanes, 64-bit memory data), with the
unit's inputs left free except for the interface rules listed with it. The
harness of each proof is a module in ``dv/formal``, read through Yosys's
``read_slang`` front end, and its properties are immediate assertions. Each
property is also written as a concurrent assertion in the unit's bound
checker in ``dv/checkers``, where it runs in Verilator in every test that
instantiates the unit.

``make formal`` runs ``dv/formal/run.sh``. The script runs every proof of
``dv/formal/proofs.list`` (one ``.sby`` file each) on ``JOBS`` cores, prints
one line per proof with its result, mode, engine, depth and run time, and ends
with ``formal: N passed, N failed, N known failures``. A proof passes only
when sby reports PASS. An error, a counterexample, an undecided induction, a
time-out (900 s, ``FORMAL_TIMEOUT``) or a missing tool (``sby``, ``yosys``,
``yosys-abc``, ``yosys-smtbmc``, ``yices-smt2``) fails the target. A line
that starts with ``known`` marks a proof that fails on the RTL and is listed in
the known issues. Work folders go to ``build/formal``.

Every harness starts in reset and keeps reset low afterwards. Memory ids,
slots and the window follow the unit interfaces: the low bits of an id are its
slot, and the ids of the window run from ``head_ptr`` up to ``tail_ptr``. The
three memory-side harnesses share their commit side (``pv_mem_fv_ctl``), and
the AXI and TCM store harnesses share their store side (``pv_store_fv``), so
that the two store paths are proved against one model:

- a squash in the window removes a slot and every younger one, never a
  committed slot, and kills every queued id,
- a trap taken in the dispatch queue (``squash_queued``) kills the queued ids
  from a free point on and no slot of the window, and the harness drives
  ``squash_mids`` with exactly the killed ids,
- the window is empty after reset, ``head_ptr`` only retires slots of the
  window, and ``tail_ptr`` takes at most one slot a cycle or falls back into
  the window after a squash there,
- an id that leaves the window in the squash cycle is not killed, as commit
  never names it.

Proofs
------

=================  =========  ===========================  ======  =====  ================================
proof              unit       engine, depth                result  time   concurrent form in the checker
=================  =========  ===========================  ======  =====  ================================
ldbuf              pv_axi     smtbmc yices, 7 cycles       pass    232 s  ``ldbuf_space``, pv_axi_chk
progress           pv_commit  abc bmc3, 16 cycles          pass    286 s  ``a_progress``, pv_commit_chk
seq_chain_grant    pv_seq     smtbmc yices, k-induction 1  pass    130 s  ``a_chain_order``, pv_seq_chk
tcm_store_buffer   pv_tcm     abc bmc3, 11 cycles          pass    303 s  ``store_kept``, pv_store_chk
ldbuf_order        pv_axi     smtbmc yices, 8 cycles       pass    55 s   ``ldbuf_once``, ``ldbuf_kept``,
                                                                          pv_axi_chk
tcm_store_release  pv_tcm     abc bmc3, 11 cycles          pass    149 s  ``store_release``, pv_store_chk
store_buffer       pv_axi     abc bmc3, 11 cycles          pass    82 s   ``store_kept``, pv_store_chk
store_release      pv_axi     abc bmc3, 11 cycles          pass    62 s   ``store_release``, pv_store_chk
seq_chain_pending  pv_seq     smtbmc yices, k-induction 1  pass    33 s   ``a_chain_order``, pv_seq_chk
=================  =========  ===========================  ======  =====  ================================

The proofs are listed longest first, the order in which ``make formal``
starts them. The results and times are those of one ``make formal`` run with
``JOBS=2`` on a machine whose load average stood at about 32 on 8 cores. The
whole run took 683 s of wall time and 400 CPU-seconds. The store checks of
``pv_axi_chk`` and ``pv_tcm_chk`` sit in ``pv_store_chk``, which both
checkers instantiate. On the AXI port a burst of a store that has committed
counts as released, because AW leaves once the store commits and its first
beat is in. The TCM checks keep the rule that a burst is released only with
all its data in and its last element released. ``pv_store_chk`` and
``pv_store_fv`` take the AXI rule through their ``COMMIT_RELEASE``
parameter. In ldbuf_order the tagged read beat may leave in the cycle it
arrives, when it finds the load data buffer empty.

Five of the proofs were also run against one planted fault each, applied to
a copy of the RTL, on the harnesses before the memory side was shared, and
each of them failed: a read grant that ignores the
hazard unless its first operand is enabled (seq_chain_grant), pending-write
bits cleared by last reads instead of last writes (seq_chain_pending), AW sent
for a complete burst that is not released (store_release), a store data
buffer that is not popped when a beat leaves on W (store_buffer), and
arithmetic that commits only after its completion (progress).

The two chaining proofs are unbounded: k-induction at depth 1 proves them
for every reachable state. The others are bounded. They check every trace of
the stated number of cycles from reset, reset cycle included, and say
nothing about longer ones. We ran abc pdr on the store release, load buffer
and progress harnesses and on a first chaining harness that shadowed every
slot and group, and on a shared machine none of them converged within 10 to
20 minutes. For the bounded proofs abc bmc3 reached the stated depth in a few
minutes, where smtbmc took longer than that for a single further step. The
two load buffer proofs are split because the space count is much harder for
the solvers than the tagged beat. ldbuf is bounded at 7 cycles, the shortest
depth that holds the trace it found on the earlier buffer, where a beat taken
in its own load's squash cycle was given back as well (it fails at step 6 on
that RTL), and ldbuf_order at 8. The known issues give the steps that did not
finish.

The harnesses name internal signals only where a port cannot serve. The
chaining proofs read the sequencer's pending-write masks (``pend_wr_q``), and
the ldbuf proof reads the free space of ``pv_axi_ldbuf`` from its
``space_o`` port.

Chaining order
~~~~~~~~~~~~~~

A read of an element group is never granted while a slot older than the
reader still has a write of that group pending, and this includes v0 read
through the mask port. One slot and one group are chosen freely in the reset
cycle and then held. The harness keeps a shadow pending-write bit for them.
It is set from the destination range of the instruction that takes the tail
slot on ``pv_enter_if``, and cleared by a granted write with ``last`` for the
group, by the slot's completion and by a squash of the slot.

The property is proved in two halves, whose conjunction is the property for
the shadow bit:

- seq_chain_grant: no read of the watched group, and no mask read when the
  group belongs to v0, is granted to a slot younger than the watched one
  while the sequencer's own mask holds the bit,
- seq_chain_pending: the sequencer's mask holds the bit whenever the shadow
  does.

All inputs of ``pv_seq`` are free. The Verilator checker states the whole
property at once for every slot and group.

Store release
~~~~~~~~~~~~~

No W beat, and in PV-E no TCM write, carries an element that commit has not
released. One store data beat, chosen freely, carries bit 0 of its data set,
and no other beat does. When that beat leaves, its element
(``sd_elem_last``) must be released: its slot is marked committed in
``pv_ctl_if`` while it is in the window, or ``pv_memctl_if`` names its slot
with ``rel_count`` above the element. A committed store stays committed, so
a beat whose burst has seen its store committed at any time since the burst
was announced counts as released, and a squash no longer drops that burst.

Assumptions, from ``pv_mem_if``, ``pv_ctl_if``, ``pv_memctl_if``, AXI4 and the
TCM port:

- store data beats follow the announced bursts in order, with the id of their
  burst and ``sd_last`` on its last beat, and no data is offered for a burst
  whose id has been squashed,
- the elements of a burst ascend, so its last beat names its highest element,
- a burst has 1 to 4 beats,
- the window holds at most 8 slots, and a squash never removes a committed
  slot,
- AXI: a B response comes only for a burst whose last W beat has been sent,
- TCM: a response comes only for a request that has been taken.

Commit, the ready signals of the memory side and the read side are otherwise
free. The PV-E proofs run ``pv_tcm`` at the formal build, which has the same
64-bit beat as PV-E but VLEN 128, so the element counts are those of the
formal build.

Store buffer
~~~~~~~~~~~~

Every store beat that is taken leaves exactly once, unless a squash drops its
burst. With the tagged beat and assumptions of the store release proof, the
tagged beat is never sent twice, never sent once its id has been squashed
before its release, and while the last beat of a burst that was not dropped
has not been sent, ``wr_idle`` stays low.

Load data buffer
~~~~~~~~~~~~~~~~

Every reserved beat of the load data buffer is handed to load write-back or
freed by a squash, exactly once. The harness counts, per memory id, the beats
reserved by accepted reads and not yet taken on ``rdat``, and clears the
count of a killed id. Two proofs check it on the same harness:

- ldbuf: the space in use (64 minus ``space_o``) equals the sum of those
  counts,
- ldbuf_order: one R beat, chosen freely and tagged by bit 0 of its data,
  leaves on ``rdat`` at most once, with its own load's id, and never after
  that load has been squashed, and ``rd_idle`` stays low while it waits.

Load write-back is free to take a beat in any cycle, a squash cycle
included. A beat taken in the cycle of its own load's squash counts as taken,
and the buffer keeps the reservation from falling back behind it.
``make test-ldbuf`` drives ``pv_axi_ldbuf`` alone with random reservations,
beats, squashes and takes, 261 to 294 of them in squash cycles per seed, and
starts with the case the ldbuf proof first found: the first beat of a load
taken in the cycle of that load's squash.

Assumptions:

- reads are sent in program order, so a read never names an id older than
  one that has already sent a read and has neither left the window nor been
  killed,
- an id leaves the window only once it holds no beats,
- R beats answer the reads in order, only after their AR, with RLAST on the
  last beat of each,
- reads have 1 to 4 beats.

Progress
~~~~~~~~

Once the oldest uncommitted instruction in the window can commit or trap, it
commits, or the squash of its own trap or stop comes, within 8 cycles. An
instruction can commit or trap once it has completed, once its memory work is
done (``st_prog_done`` for a store, ``ld_done`` for a load), or at once if it
is illegal or never waits (arithmetic, permute). The completions and these
two reports start the bound. A load or store can also trap from the queued
status (``q_fault``, ``q_err``) before it completes, and the bound does not
cover those traps. The response that follows a trap can wait for older
responses and for the undo log, and it is not part of the bound.

The environment is bounded:

- the dispatch queue and the window follow ``pv_dispatch_if`` and
  ``pv_enter_if``: ids are consecutive from the window tail, the queue head
  enters one per cycle while a slot is free and never in a squash cycle, and
  dispatch obeys ``hold`` and ``irq_stop_next``,
- a load, a store and a scalar-returning instruction are distinct classes,
- each live slot completes once, on one unit,
- a fully translated store never completes with a trap or a stop, and memory
  reports name live loads and stores,
- the core takes every response at once (``rsp_ready_i`` high), no fence is
  requested and no CSR is accessed,
- no register write is logged, so the undo log stays empty.

The Verilator checker counts the same cycles with the same bound in every
test of the commit unit and the top level, where the undo log, the fence
and response backpressure are live.
