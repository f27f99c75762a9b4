Known issues
============

Each row is a feature not yet built, a test that fails, a target not met or
measured, or a weakness found by a test, a probe or by reasoning.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - issue
     - reason
   * - Read channel and chained store measurements on PV-E.
     - ``+read_use_min`` and ``+chain_gap_max`` are refused on PV-E, because
       both targets are set for the AXI port of PV-A. The PV-E trap latency
       runs from the TCM read response that carries the error, and a range
       fault, which no port shows, is not timed.
   * - Layout.
     - ``make pnr`` does not exist yet. ``make synth`` and ``make synth-e``
       time the netlist before placement only.
   * - PV-A knobs of the commit-point tests on PV-E.
     - The forced interrupt after MMU requests, MMU responses or AW handshakes
       (``+irq_at_mmu_req``, ``+irq_at_mmu``, ``+irq_at_aw``), the poisoned
       word placed at an instruction's accept (``+poison_at_insn``) and the AW
       lead check run on PV-A only, so ``idxseg_poison_index`` has no PV-E
       line. The interrupt at a chosen instruction and destination write
       (``+irq_at_insn``, ``+irq_at_group``) and its latency and vstart bounds
       run on both builds.
   * - Coverage of the unit testbenches.
     - Only the top-level harnesses carry coverage counters, so ``make
       coverage`` counts what the top-level lists reach, and lines that only a
       unit testbench reaches count as missed.
   * - Store buffer and queues in register-file macros.
     - Only the register-file banks go to macros. The load-store unit's and
       the AXI interface's arrays are still flops inside those units.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - target
     - status
   * - Chained vle32, vfmacc.vv and vse32 within 20 cycles.
     - Met. ``chain_fp32`` in ``make test-top`` puts the last write beat of
       the vse32 19 cycles after the last read beat, at a fixed read and
       write latency of 60 cycles with no backpressure. The cycle plan's 18 cycles
       assume that the first W beat is taken with its AW, and the
       testbench's AXI slave takes it one cycle later.
   * - Trap report within 40 cycles when earlier elements still wait for
       read data (page-crossing case).
     - Met. ``trap_latency_page`` in ``make test-directed`` reports within 19
       cycles of the later of the faulting response and the last read beat
       of the load's earlier elements.
   * - PV-E trap report within 40 cycles of the TCM read response that
       carries the error.
     - Met. ``e_tcm_error`` in ``top_e_soak.list`` (``make test-top-e``)
       reports every trap of its program, the negatively strided load that
       faults at element 5 included, within 10 cycles of the error response,
       with the harness's default TCM readiness and latency and with the
       TCM ready every cycle at a latency of 1. The loads that hold their
       slot when the error returns report within 10 cycles (README, Measured
       results).
   * - Trap report within 40 cycles of a fault found during run-ahead, with
       the window full of committed instructions that still run.
     - Met. ``ra_window_latency`` in ``make test-directed`` reports within
       9 cycles. The segment stores of ``cq_seg_store_page`` and the
       fault-only-first load of ``cq_fof_queue_trim`` trap in the dispatch
       queue while older loads still wait for their beats, and miss (see
       Failing tests). The segment stores of ``cq_seg_store_trap`` report
       within 21 cycles, and those of ``cq_seg_store_straddle`` within 12
       cycles on its line with
       AXI backpressure and random translation latency. The
       fault-only-first load of ``cq_fof_queue`` that traps in the queue on
       an R-channel error at element 0 reports 9 cycles after the error beat
       there (its other traps within 13 cycles). On a TCM read error at
       element 0 it reports 9 cycles after the error response in ``make
       test-top-e``. The unit-stride, strided, segment and whole-register
       loads of ``cq_read_error_queued`` and ``cq_read_error_forms`` trap on
       a read error 9 to 11 cycles after the error beat in ``make
       test-directed``, in the dispatch queue, and 9 to 10 cycles after the
       TCM response in ``make test-top-e``, where most of them already hold
       their slot.
   * - Interrupted response within 40 cycles of the request, with the window
       full of committed instructions that still run and an arithmetic
       instruction queued.
     - Met. ``ra_irq_committed_window`` in ``make test-directed`` answers
       within 10 to 15 cycles on its three lines. ``ra_irq_window_latency``
       still misses on its line with a fixed read latency of 60 cycles (see
       Failing tests).
   * - Line and branch coverage of 90 % in each build, with every cover
       point of the bound checkers hit.
     - Lines and branches met, cover points not all hit. ``make coverage`` in
       the eight-core ``.ci/run`` on commit 10795a0 gave 98.35 % of lines and
       98.44 % of branches over 420 PV-A runs, and 97.26 % and 96.21 % over
       240 PV-E runs. PV-A hit 125 of 128 cover points and PV-E 107 of 120.
       Every point not hit is listed with its reason in
       ``dv/coverage/known.tsv``: in PV-A a full response queue, a squash
       with the load buffer full and a trap without a slot; in PV-E a full response
       queue, a trap without a slot, the error kinds that its soak did not
       meet and the restore-blocks-write point. ``make coverage`` prints a
       note for each listed point that a run hits, so the list can shrink.
   * - Trap report of the two cases that the specification leaves outside
       the 40-cycle limit.
     - Measured in ``make test-directed``. ``cq_scalar_ahead`` (an
       uncommitted vmv.x.s in the dispatch queue ahead of a load that faults
       at element 16) reports 735 cycles after the faulting response and 671
       after the last read beat. ``cq_ldbuf_full`` (a faulting load whose
       earlier elements wait for buffer space held by committed queued LMUL 8
       loads) reports 688 cycles after the faulting response and 13 after
       the last read beat of its earlier elements. Both delays are bounded by the older committed work.
   * - CI time of half an hour on eight cores, and at most 100 minutes with
       ``make -j2`` on two.
     - Met on both. ``.ci/run`` in a fresh clone with an empty ``HOME``
       passed in 14 min 49 s with ``make -j8`` on commit 10795a0 beside two
       synthesis runs. On commit fd8ee4a it passed in 18 min 7 s with
       ``make -j8``, and on commit 7d2336d in 53 min 36 s with ``make -j2``
       on two cores reserved for it (``taskset -c 0,1``), both on a machine
       that ran nothing else. The two-core run has not been repeated since
       the fence and reset lines and the moved-window PV-E harness were
       added. Runs that
       shared the machine with other builds took 27 min 33 s on eight cores
       (commit 4db7c1f, beside two synthesis runs) and 90 min 13 s on two
       (commit 13f8335, load average 15 to 25).

CI time
-------

Two-core run
~~~~~~~~~~~~

On a machine whose other six cores were idle, ``.ci/run`` with ``make -j2``
passed in 53 min 36 s on commit 7d2336d, with the coverage figures of the
eight-core run on fd8ee4a.

``.ci/run`` with ``make -j2`` passed in 90 min 13 s on commit 13f8335 with
the scheduling changes below, on two cores reserved for it while other
builds loaded the other six. Its coverage figures matched those of the
eight-core run on f5bf91f, except that PV-E counted 101 of 116 cover points
where the eight-core run had counted 103 of 118. Both runs left 15 points
unhit. We did not find which two points the two-core run did not record. The rest of this section describes the run before those changes.

``.ci/run`` on the commit before the changes below took 116 min 44 s with
``make -j2`` on two cores reserved for it, in a fresh clone with an empty
``HOME``, and passed. The other six cores ran other builds throughout (load
average about 30), so memory and cache contention made it slower than a
quiet two-core machine would be. The table gives the wall time of each job of
that run, from the first to the last write of its logs. The two cores
carried up to four processes at once, because the harness builds compile
beside their job slot and each mutant lints its copy beside its test, so
these are not CPU times.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - job
     - wall (s)
     - note
   * - PV-A harness, PV-E harness
     - 930, 626
     - built side by side from the start
   * - the ten PV-E lists
     - 319
     - 127 runs, at most 21 s each
   * - unit tests: lsu, seq, issue, fpu, mul, perm, vrf, alu, commit
     - 351, 226, 226, 184, 152, 120, 84, 83, 71
     - fpu without its blocks, 39 s more
   * - Spike flows of PV-A and PV-E, elaboration
     - 167, 103, 194
     - both builds each
   * - formal, eight proofs one after another
     - 492
     - longest tcm_store_buffer, 159
   * - 35 mutants, one after another
     - 4,185
     - 59 to 458 each, most of them as long as the lint of the copy
   * - PV-A lists: ``directed``, ``imdct``, ``mem_indexed``,
       ``mem_segment``, ``mem_fof``, ``mem_masked``, ``fp``, ``mem_mask``,
       ``perm``, ``mul``, ``soak``, ``short``
     - 674, 893, 387, 234, 428, 234, 507, 89, 81, 82, 623, 207
     - 234 runs, 4,582 s in all, at most 463 s each

Make dispatches the goals in order and comes back to a target whose
prerequisite is still being built only after it has started every other
goal. The PV-A harness was ready after 930 s, but the first PV-A list
started after 2,977 s, behind the PV-E lists, every unit test, the
elaboration, the formal proofs and the first mutants. The mutants then held
one of the two job slots until 6,269 s, so the PV-A lists ran one run at
a time, and they and the PV-A coverage report were the last jobs of the run.
The eight-core run of 34 min 3 s had the same order, with the PV-A lists and
their coverage report at its end. On two cores the order costs little,
because both cores are busy throughout and the run is bound by its work. On
eight cores it leaves the longest chain, the PV-A harness, the PV-A lists and
their coverage report, for last.

Changes
~~~~~~~

- The PV-A lists of ``make test`` no longer wait for the harness target in
  make. ``run_top.sh`` holds them at its build lock until the harness
  exists, so make starts them right after the two harnesses, longest first
  (``top_directed``, then ``imdct``, ``mem_indexed``, ``mem_segment``,
  ``mem_fof``, ``mem_masked``, ``fp``, ``mem_mask``, ``perm``, ``mul``,
  ``top_soak`` and ``top_short``). The PV-E lists, unit tests, mutants and
  proofs fill the job slots that are left, and the PV-A coverage report runs
  when the PV-A lists end instead of last.
- A list, mutant table or proof list whose own run has ended while its last
  runs still hold job tokens hands one token back to make, so its slot does
  not stand idle while they finish. A test with ``make -j4`` and four such
  callers left exactly three tokens free at the end, as it should.
- Each top-level run may take 600 CPU-seconds (``TOP_TIMEOUT``) and four
  times that in wall time, where it had 600 s of wall time. In the two-core
  run ``imdct_fp32`` took 463 s of wall time with a mutant linting beside it,
  so the wall-clock limit could fail a passing run on two cores.
- Mutants start with the tests that have most rows, lint only the builds
  whose file list holds the mutated file (``make lint-a`` alone for
  ``pv_axi`` and ``pv_xlate``), and copy the work tree as ``make test`` sees
  it. The issue testbench is verilated from the root with relative paths
  like the others. With absolute paths its model carries the checker's file
  name in the assertion messages, so the file that holds them differs
  between copies whatever line is mutated. Of three issue mutants run one
  after another, the second and third compiled 5 of their 23 object files
  between them and took the rest from the cache.
- The formal proofs start longest first. The load buffer proof is split into
  ``ldbuf`` and ``ldbuf_order``, and both pass.
- No further random seeds went to ``make regress``. The soak seeds left in
  ``make test`` are the ones that hit the register-file error kinds of the
  coverage report, and showing that a moved seed loses no cover point takes
  a full coverage run, which we did not make.

Compile flags and mutant costs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We measured the harness builds and the mutants with ``/usr/bin/time`` on the
eight-core development machine while other builds and a synthesis ran beside
them, at a load average of 3 to 24. Under that load CPU times run high and
vary by about 10 %, so each comparison was made in alternating rounds.
Figures are user plus system seconds. The C++ compile of each harness ran on
a copy of the verilated output without the compiler cache.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - step
     - ``-O2``
     - ``-O1``
     - note
   * - PV-A harness (``make harness``), C++ compile, two rounds
     - 443, 434
     - 279, 262
     - ``make -j2``, load 6 to 19, wall time 319 and 243 s at ``-O2``, 251
       and 143 s at ``-O1``
   * - PV-E harness (``make harness-e``), C++ compile
     - 274
     - 206
     - ``make -j1``, load 15 to 22
   * - five PV-A runs on the harness, four rounds
     - 102
     - 93
     - ``gen mulall 1``, ``gen fpall 1``, ``gen memsegment 1``,
       ``fixed_point`` and ``seg_fault_field3`` of the CI lists
   * - ``make test-top`` (``top_short.list``), two rounds
     - 184
     - 168
     - 26 runs, ``JOBS=2``, load 10 to 20
   * - three PV-E runs, two rounds
     - 5.7
     - 5.4
     - ``gen fpall 1``, ``gen permall 1`` and ``fixed_point``

Verilation itself takes 29 CPU-seconds for PV-A and 15 for PV-E on one
thread. At ``-O2`` the 76 fast-path files of the design took 311 of the 443
seconds of the PV-A compile, and the largest file took 23 s, so the compile
spreads over eight cores without a smaller ``--output-split``. At the
start of a run both harnesses compile with ``JOBS`` jobs each while the
PV-A lists wait at the build lock, so the cores are already full then.
Verilator's own ``-O3`` produced the same C++. ``run_top.sh`` now compiles
the design at ``-O1``. Every round of PV-A runs took less CPU time at
``-O1`` than at ``-O2``, 2 to 17 % less and 9 % over all six rounds, and
the estimates count 9 % of the PV-A list time. On PV-E the difference is
within the spread. At ``-Os``, Verilator's default, the PV-A compile took
355 CPU-seconds and the five runs took twice as long as at ``-O1`` (37
against 19 CPU-seconds in each of two rounds at a load of 6 to 9). On the
``-O1`` harnesses ``make test-top``, ``test-top-fp``, ``test-top-mul``,
``test-top-perm``, ``test-top-mem_mask``, ``test-top-e_short`` and
``test-top-e_units`` passed.

The unit testbenches compiled at ``-Os`` too, apart from the issue
testbench, which sets ``-O1`` itself. The Makefile now passes ``-O1`` to
the unit builds unless make is given an ``OPT_FAST`` of its own, as the
mutants give ``-O0``. ``make -j2 test-unit`` passed at ``-O1`` in 1,051
CPU-seconds and 525 s, against 1,081 CPU-seconds and 546 s at ``-Os``
(load 3 to 8, each with a new compiler cache). The builds take most of that
time and cost about the same at both levels, but the 55 runs of ``make
test-lsu`` took 12 s after their build at ``-O1`` and 50 s at ``-Os``.

The 35 mutants ran one at a time (``MUTANT_JOBS=1 dv/mutants/run.sh``) at a
load of 10 to 24, after ``make test-lsu`` in the same build folder. Each
took 31 to 156 s of wall time and about 79 CPU-seconds on average, 2,760 in
all, and every one was killed, most by one of the first few tests of its
testbench. M29 ran on its own once softfloatpy was installed, because the
first run lacked it. A mutant therefore costs its lint,
the verilation of its testbench and the compile of what its line changes,
and hardly any simulation. Two mutants of ``pv_lsu_agen`` took 84 and 71
CPU-seconds, the first copy of the testbench and the second, of which about
27 were the lint of the copy (Verilator 16 for PV-A and 10 for PV-E, slang
1) and 8 the verilation. The later copies took most of their objects from
the compiler cache. We kept both the lint and the ``-O0`` copies:

- The lint is the check that a copy builds, and the mutated line must be
  linted in each build that holds it. Verilator's lint with its optimizing
  stages off (``-O0``) takes half the time but is another check, because it
  reports two combinational loops on the unchanged tree.
- Copies compiled with the flags of the main unit test, then ``-Os``,
  take their unchanged objects from its cache entries. The same two
  mutants then took 79 and 78 CPU-seconds, 157 against 155, because the
  runs up to the first failure are short at ``-O0`` too. With the cache of
  an ``-O1`` ``make test-unit``, six mutants (M04, M06, M08, M12, M15 and
  M16) took 232 CPU-seconds and 165 s at ``-O0`` and 256 CPU-seconds and
  208 s at ``-O1``, at a load of 3 to 6.

``make elab-a`` took 104 CPU-seconds at a load of 6 to 10, a quarter of it
in ``proc_prune`` and a fifth in ``check``. Its passes decide what the check
finds, so we left them as they are.

We did not re-measure ``.ci/run`` on either core count, the PV-A and PV-E
lists as a whole, the proofs or the Spike flows.

Estimates
~~~~~~~~~

The two-core run kept both cores busy until its last minute, when the PV-A
coverage report ran alone, so its work is about twice its length, 233
core-minutes. Our changes move work
more than they remove it. The second and later issue mutants find most of
their objects in the compiler cache, and the ``pv_axi`` and ``pv_xlate``
mutants skip the PV-E lint, about 3 CPU-minutes less in all, while ``make test-ldbuf`` and
the two load buffer proofs add about 1. They also remove idle time: no slot
waits for the last runs of its list, and the run ends with short mutants and
proofs rather than with a PV-A list and the coverage report behind it. We
therefore expect about 114 minutes with ``make -j2``, over the aim of
100 minutes and close to CI's limit of 120.

On eight cores the same work takes 29 minutes with every slot busy. The
longest chain after the changes, the PV-A harness (about 4 minutes beside the
PV-E harness), the PV-A lists at eight runs at a time and the PV-A coverage
report, takes about 15 minutes, so the run is bound by its work. The
eight-core run of 34 min 3 s lost about 5 minutes to the PV-A lists and the
coverage report that came last. With the proofs before the
mutants and the mutants' runs at the end, we expect about 30 minutes,
which meets the aim only while every slot stays busy to the end.

The ``-O1`` harnesses take about 230 CPU-seconds of compile out of each run
(168 for PV-A and 68 for PV-E at the load of the measurement) and about 9 %
of the 61 CPU-minutes of the PV-A lists, and the ``-O1`` unit builds
about 30 CPU-seconds, about 10 core-minutes in all, or 4 % of the 233.
These are estimates from the job figures, not runs of ``.ci/run``: about
110 minutes with ``make -j2``, still over the aim, and about 29 min 30 s
with ``make -j8``, a minute under the last eight-core run.

Most of the work is simulation of the Verilated design. The PV-A lists took
4,582 s of run time in the two-core run and the 35 mutants 69 minutes of one
slot, much of it the lint of each copy (46 CPU-seconds). A profile of one
PV-A run on the instrumented harness (``perf``, a multiply program of 4,849
cycles at about 620 cycles a second) spent 92 % of its time in the clocked
evaluation of the design and under 2 % in the testbench and reference model.
The eight FPU lane blocks took 23 % although the program runs no FP
instruction, and the largest single function was dominated by the SECDED
decoders of the register-file read ports. A model that is cheaper per cycle
is the largest lever left, and we have not changed it.

Earlier CPU measurements
~~~~~~~~~~~~~~~~~~~~~~~~

The CPU times below were measured with ``/usr/bin/time``, each target or
step run alone, on a machine that other builds loaded to four to seven times
its eight cores, so wall times from it mean nothing. Figures are user plus
system seconds.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - step
     - CPU (s)
     - note
   * - ``make lint``
     - 47
     - both builds, Verilator and slang
   * - ``make elab``
     - 275
     -
   * - PV-A harness with coverage counters
     - 824
     - no compiler cache
   * - PV-E harness with coverage counters
     - 532
     - 353 without counters
   * - ``make test-alu``
     - about 225
     - two builds of 101 at ``-Os`` with the run-time library, six runs of 4
   * - ``make test-tcm``, ``test-commit``, ``test-vrf``, ``test-range``
     - 131, 95, 101, 26
     - after the change to relative paths, all passing
   * - the eight PV-E top-level lists
     - 230
     - with counters
   * - ``top_e_units.list`` with and without counters
     - 71.5, 36.0
     -
   * - PV-A ``top_short.list``
     - 265
     - with counters
   * - PV-A lists with counters: ``top_fp``, ``top_mul``, ``top_perm``,
       ``top_mem_fof``, ``top_mem_mask``, ``top_mem_masked``, ``top_soak``
     - 81, 38, 63, 186, 64, 150, 385
     - ``top_soak`` with 14 of its 30 lines, one of them timed out
   * - PV-A ``top_directed``, ``top_mem_segment``, ``top_mem_indexed``
     - 1712, 250, 353
     - with counters
   * - ``make test-lsu``, ``make test-seq``
     - 251, 261
     -
   * - three ALU mutants, one after another
     - 333
     - 47 of each in lint of the copy
   * - Verilator lint of PV-A and PV-E, slang of PV-A and PV-E
     - 28.9, 15.3, 1.4, 0.6
     - the parts of a mutant's lint
   * - ``make test-issue``, ``make test-tcm``, ``make test-ldbuf``
     - 193, 146, 9
     - issue with relative paths, tcm with the shared store checker
   * - ``make formal``, nine proofs
     - 400
     - 683 s of wall time with ``JOBS=2``

Coverage counters doubled the CPU time of ``top_e_units.list`` and added
half to the PV-E harness build. We did not measure how much of that the
covergroups take, which sample every cycle, against the line counters.

The PV-A lists took 61 CPU-minutes in all, 28 of them in
``top_directed.list``. Adding the unmeasured steps, these figures put the
whole run at about 210 CPU-minutes and 105 to 110 minutes on two cores. The
two-core run above took 233 core-minutes and 116 min 44 s.

Before this round we cut the CPU time in these ways:

- Both harnesses carry coverage counters and every list runs on them, so
  coverage adds no build.
- Random seeds whose kind and knobs another seed of the same list repeats
  are marked ``regress`` and run only in ``make regress``: seeds 3 to 6 of
  the FP, multiply and permute campaigns, 20 of the 39 soak lines and the
  second flipped masked-access seed. Directed cases and target measurements
  stay in CI. Of the seeds named in these notes, ``gen fpall 4``, ``gen
  permall 3`` and the soak lines ``gen fred 2`` and ``gen mix 4`` with
  ``+flip_copy=4`` run only in ``make regress``.
- Unit testbenches are verilated from the root of the tree with relative
  paths, so the compiler cache serves a mutated copy every object file that
  its mutation leaves unchanged, and mutants start one testbench at a time
  in turn so that the first copy fills the cache. An FPU mutant no longer
  builds the FMA lane and block testbenches.
- A timed read of the jobserver fifo (``read -t`` in bash) could take a token
  and still report a time-out, so tokens were lost over the run, and make
  reported 2 of 8 tokens back at the end. Each run now gives its token back
  itself, and a token is read only once the fifo shows one.

Compiling at ``-O1`` instead of ``-Os`` saved nothing on the build of the
ALU testbench (94 against 96 CPU-seconds), and ``-O0`` halves the build but
makes each run six times slower. The runs are much faster at ``-O1``, so
the unit builds now take it (see Compile flags and mutant costs).

Failing tests
-------------

A failing test stays in its list, and its line starts with ``known:`` and
the classes of harness error that the row below names (``known:irq_latency
case NAME ...``). ``dv/run_top.sh`` defines each class as a pattern of the
harness's ERROR lines. It counts the line as a known failure only when every
error of the run is of a listed class. Any other error, a hang, a time-out, a
crash or a program that does not assemble fails the list. A marked line that
passes is reported, so that its mark can be removed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - reason
   * - ``make test-directed``, the ``known:irq_latency case
       ra_irq_window_latency`` line with a fixed read latency of 60 cycles.
     - The interrupt request is forced when the queued vadd is accepted, but
       at that point the two LMUL 8 loads that feed the divide still wait for
       their data, so the window is not yet full of committed work. Both
       loads have sent all their reads and are not stopped, and the
       responses of everything behind them wait in program order. The
       interrupt is taken at the last vfadd, which has not left the issue
       queue, 92 cycles after the request against ``+irq_latency_max=40``.
       The line with random latencies passes (17 cycles), and
       ``ra_irq_committed_window`` measures the target with the loads
       retired first.
   * - ``make test-directed``, the two ``known:irq_latency case
       cq_irq_queued_forms`` lines of the indexed store
       (``+irq_at_insn=queued_indexed_store``).
     - The interrupt is forced once the store has sent the MMU request of its
       second page, which answers 200 to 300 cycles later. The indexed store
       starts only in its slot, once the FP work ahead of it has ended, and a
       store stopped in its slot at a request that waits for its translation
       answers only once its end token has passed that translation (see
       Weaknesses). It stops at vstart 10, inside the lines' bounds, but
       answers 319 and 244 cycles after the request against
       ``+irq_latency_max=40``. The unit-stride and strided stores of the same
       program, and the stores of ``cq_irq_queued_store``, are stopped in the
       dispatch queue and answer within 14 cycles.
   * - ``make test-directed``, the three ``known:irq_latency case
       cq_irq_queued_seg_cut`` lines with ``+irq_latency_max=40``.
     - Each segment load is stopped in the dispatch queue at segment 5, the
       segment that the page boundary cuts, and writes no field of it. Its
       response waits, as the interface specification (Traps) requires, for
       the reads of segments 0 to 4, which went out just before the forced
       request. With a fixed read latency of 60 the
       unit-stride and strided loads answer 71 and 68 cycles after the
       request, and the unit-stride load answers after 41 cycles on the line
       with R-channel backpressure (``+r_valid=0.3``). The same loads pass
       their lines without the limit, and the strided load passes the
       backpressure line.
   * - ``make test-top``, the ``known:trap_latency case trap_latency``
       line.
     - The load that faults at element 0 reports 84 cycles after its
       faulting response. An older LMUL 8 vle32 is still waiting for its
       beats at a fixed read latency of 60, and it can trap until its last
       beat returns, so the younger trap waits for it and leaves after that
       beat. The architecture note leaves a trap behind an older
       uncommitted instruction outside the limit. The second load of the
       program, which faults at element 64, reports within 11 cycles.
   * - ``make test-directed``, the ``known:trap_latency`` lines of
       ``cq_seg_store_page`` and ``cq_fof_queue_trim`` with a fixed read
       latency of 60.
     - The segment stores report 71 and 58 cycles after their faulting
       responses and the fault-only-first load that traps at element 0 57
       cycles after its own. Each faults during run-ahead while the two LMUL
       8 loads that feed the divide ahead of it still wait for their beats,
       and each trap leaves at most 17 cycles after the last of those beats,
       once the loads can no longer trap. This is the older uncommitted
       instruction that the architecture note leaves outside the limit.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - weakness
     - found by
   * - The ``e_read_error_skid`` lines in ``make test-top-e`` are meant to
       make the burst of a load with a read error wait in the skid entry of
       the TCM check stage while a burst of another load holds the first
       entry, held there by an overlapping store, by TCM latency or by a
       TCM ready held low (``+tcm_hold_insn``). They pass with the right
       cause, tval, vstart and trimmed vl. The testbench cannot see the
       check stage, so no top-level test shows that such a burst reaches
       the skid entry. The TCM unit testbench (``make test-tcm``) drives that
       case directly and checks the element of every read-error report.
     - Top-level tests of read errors behind a held check stage.
   * - A load that meets a read error, or one that is squashed, sends no
       translation request after the error or the squash, but up to two of
       its requests that the micro-TLB has already taken can still go to the
       MMU while four MMU requests are outstanding, and so after the trap
       response. The host MMU then answers them in the trap handler's
       context, and a good answer is cached. The micro-TLB does not know the
       memory id of a request, so it cannot drop them. ``read_error_drop``
       in ``make test-lsu`` checks only the requests that leave the
       load-store unit.
     - Reasoning and a count of MMU requests in the memory path testbench.
   * - A trap response that owes an end event waits while the end-event
       queue (four marks) is full, and only late slot releases free it
       (review row SR1). No program reaches four open marks, because the
       shared trap handler reads vstart, which waits for each end event.
       ``late_mark_full`` runs the sequence with one mark open at a time, so
       the hold that is now limited to the offered response is untested at
       the full queue.
     - Design review of traps taken in the slot.
   * - Only the PV-E fence lines of ``fence_younger_fault``,
       ``fence_younger_irq`` and ``fence_younger_queue`` move the TCM window
       (``+tcm_base``, on a harness built with that ``TCM_BASE``). The
       read-error tests and every other PV-E line run with the default
       window only.
     - Fence and read-error tests.
   * - The specification does not decide several ties that a verifier
       needs: a stop and a translation fault found on the same request in
       one cycle, a store or segment load cut in the cycle it takes its
       slot, and whether W
       beats or TCM writes with every strobe low are sent. No directed test
       covers them, and none checks that an error of a squashed read burst
       is never charged to the next owner of its memory id (review row QS2).
     - Design review of the queued stop and read-error changes.
   * - The MMU model walks the page tables when it accepts a request, in the
       translation mode of the testbench hart at that moment, and the
       reference model translates a vector access when it retires. The hart
       therefore takes a trap of its own (a scalar page fault, an illegal
       instruction) only once every older vector instruction has retired, as
       a core takes traps in order, so the trap entry (MPP set to M, which
       turns translation off) never reaches an older access in flight. A
       request that a squashed instruction sends after a trap response is
       still walked in the handler's mode, and only a wrong mapping kept from
       it in the micro-TLB would show, as a fault the model takes and the
       unit does not. Before the change ``sfence_store`` took 2 of its 4
       vector traps in the testbench, because its scalar check read the
       page its last section had just unmapped ahead of the two faulting
       accesses. It now takes all 4. Each of the 45 programs that unmap
       pages (``PV_UNMAP``), run on its first PV-A list line without read
       error, interrupt, poison or bit-flip knobs (with them stripped for
       ``indexed_repeat``, ``indexed_soak_unlogged`` and ``muldiv_chain``,
       and ``smoke`` without ``+reset_only``), passed and took the same
       vector traps, 170 in all, with the same cause, tval, vstart and pc in
       the same order, as the model running the program alone. Run alone on
       the model, only the ``memfof`` campaigns of both builds, ``gen fpall
       4`` and ``gen permall 3`` of all the programs of the top-level lists
       take traps of the hart's own, and their lines, ``regress`` included,
       pass with the change.
     - Vector traps of the testbench (``+trap_trace=1``) against the trace
       of the model that ``dv/spike/run.sh`` builds, running the same
       program alone.
   * - Two bit-flip lines that failed on the load-store request registers
       alone showed two faults of the soak checks, not of the design. In ``gen
       mem 1`` of ``top_soak.list`` a double-bit flip in read-port copy 0 of
       v23 poisoned elements 40 to 47 of a vse8.v (tag 29) that faulted at
       element 49 on the page at 0x80200000. The unit dropped and logged them,
       and the end event check still owed their bytes. A byte that the unit
       may drop for poison is no longer owed at the end event, but its write
       fails the run if it comes after the event. The write of a younger store
       that puts the same value into such a byte is taken for that late write.
       In ``gen memfof 9`` of ``top_mem_fof.list`` the double in v0 word 0 of
       the v0 copy was logged as uncorrectable (kind 1, copy 4), which is what
       the interface specification and the soak expect. A later single flip of
       that word was repaired before its corrected record was read, and the
       check gave that record to the older double. A record now goes to a flip
       of its word and copy not yet logged, of its own kind first. A double
       that the unit logs as corrected therefore passes the kind check when an
       older single flip of that word went unlogged, and only the checks of
       unlogged doubles can then catch it.
     - ``make test-soak`` and ``make test-top-mem_fof`` on the load-store
       request registers alone. On the current design
       ``poison_trapped_store`` (``make test-directed``) and ``gen mem 4``
       and ``gen mem 6`` with a flip every 1,000 cycles (``make test-soak``)
       fail with the old checks.
   * - The store release, store buffer, load buffer and progress proofs are
       bounded at 7 to 16 cycles from reset, so they cannot reach a full
       store or load buffer, a wrap of the memory ids or a trap after long
       traffic. The load buffer space proof (ldbuf) is bounded at 7 cycles,
       the shortest depth that holds the trace it found on the earlier
       buffer, and ldbuf_order at 8. On a machine loaded to about five times
       its cores, step 7 of ldbuf ran for more than 12 minutes and step 8 of
       ldbuf_order for more than 7 minutes under smtbmc with yices without an
       answer. On an earlier form of the harness, abc bmc3 and smtbmc with
       bitwuzla were no faster than yices at the step that held. Those states
       are checked only by the concurrent forms of the same properties in the
       Verilator checkers and by ``make test-ldbuf``. abc pdr did not
       converge on these harnesses within 10 to 20 minutes.
     - ``make formal``.
   * - The progress proof runs with the undo log empty, the core taking every
       response at once and no fence or CSR access. The bound of 8 cycles
       with those live is checked only by ``a_progress`` in the Verilator
       checker.
     - Design of the progress harness.
   * - The TCM proofs run ``pv_tcm`` at the formal build (VLEN 128), not at
       PV-E's VLEN 256, so element counts past those of the formal build are
       covered only by the PV-E simulations.
     - Design of the TCM harness.
   * - The chaining proofs read ``pend_wr_q`` inside ``pv_seq``, so a renamed
       or restructured pending-write mask stops them until the harness
       follows.
     - Design of the chaining harness.
   * - The end-event check does not require an event for a load or store
       interrupted before its first element (vstart unchanged) or trapped as
       an illegal encoding. Neither writes anything after its response, the
       unit sends no event for the first, and the specification does not say
       whether either counts as a trapped access. An event that does come for
       them is accepted.
     - ``top_e_directed.list`` runs with ``+irq``.
   * - ``cq_seg_store_page`` has a field that straddles a page and is
       misaligned, which Spike faults on, and ``idxseg_poison_index`` needs a
       bit flip of the harness, so neither runs on Spike. The other new
       commit-point and indexed segment programs are in the Spike lists.
     - Spike flow.
   * - The check of ``cq_store_aw_order`` bounds the time from each AW
       handshake to the first offer of W data (4 cycles), not to the W
       handshake, so slave backpressure on W does not count.
     - Top-level directed test ``cq_store_aw_order``.
   * - The soak knows the poison of a v0 word or a store data word only over
       the stretch from the accept of an access to its retirement, because
       it cannot see when the unit reads the word. A word that is poisoned
       for part of that stretch may or may not be treated as poisoned: a
       masked load may trap at its first element or not, and a store may
       write or drop its elements (every element of the store, for a v0
       word). A double-bit flip in one read-port copy makes a data word
       possibly poisoned too, because the harness does not know which copy a
       store reads. Such bytes must still carry the model's value if they
       are written.
     - Bit-flip soak design.
   * - The soak matches every record to a flip of its own register, word,
       lane and copy. It cannot see the unit read a word, so it requires a
       record of a double-bit flip only where it sees that the unit found
       the flip. The first case is a flip whose copy shows the poison bit,
       although no poisoned register write reached the word and no other
       double of that word was present, because only a read that meets the
       error writes the word back as poison. The second is a double in the v0
       copy that a masked access met while the word was poisoned from the
       accept of that access to its retirement. The third is a double in
       another copy that is gone unlogged while poison was fed in its window
       and nothing else explains it. A poisoned register write, or a drop
       record that names the register of the flip, counts as fed from the
       flip to two intervals after the flip was gone. It is explained by a
       logged double, a poisoned register word or a poisoned v0 word within
       twice the flip interval before it, and at least 4,000 cycles. A
       double that the unit found and overwrote within the 64 cycles between
       two looks at the copies is therefore covered only by the third case,
       which does not fail a run where other poison explains what it fed. A
       drop of that
       register merged into the record of another register of the same store
       is not seen. Drops of other registers are left out, because poison
       left by an older uncorrectable error keeps dropping their elements
       (``gen mem 1`` and ``gen mem 6`` with a flip every 1,000 cycles failed
       on them).
     - Bit-flip soak design.
   * - A store can read its data after it retires, so a data word that was
       clean up to the retirement is also excused when it never reaches AXI
       and the write monitor saw poison in it within 2,000 cycles of the
       retirement (``LATE_WRITE_CYCLES``). A word poisoned up to the
       retirement is taken as poisoned, and its bytes dropped, only when no
       older retired instruction still has a value to write to it. Otherwise
       the store reads the word as the last of those values leaves it. When
       that write is clean, the bytes must be written with the model's value,
       unless the harness placed a new double-bit flip in the word after the
       write and up to 2,000 cycles after the later of the write and the
       retirement. When it is poisoned, the bytes may be written or dropped,
       and a leak of such a byte is caught only if its value differs from
       the model. In the soak list ``gen fred 2`` has two such data words.
       In ``poison_store_rewritten`` an older ``vfredosum.vs`` rewrites the
       poisoned word 0 of a ``vs1r.v`` clean, and the line fails if any byte
       is excused (``+no_excused_bytes=1``). A retired value that changes a
       lane word poisoned in the register file stays pending until a write
       carries it, although the poisoned word matches any value. An older
       writer whose value equals the old one is not seen as pending.
     - Bit-flip soak, ``gen memmasked 7``, ``gen mix 1`` and ``gen fred 2``.
   * - Every request descriptor carries the 128 active-byte bits of a masked
       burst, used or not, through the translation queue (8 entries), the
       issue stage and the walker queues (24 and 16). That is about 6,300
       flops in PV-A, where a side queue for masked requests alone would be
       smaller. The mask window of ``pv_lsu_mask`` adds 640 flops and a
       640-bit shifter that places it.
     - Design of the masked burst path.
   * - A masked unit-stride access spends three cycles on each 128-byte
       block before its first request, so an inactive page holds the address
       pipeline for 96 cycles, and younger memory instructions wait behind
       it. An interrupt stops the access only between blocks.
     - Design of the masked burst path.
   * - The mask block of a store scans ahead of translation, so the drop
       record of a poisoned mask chunk can be logged although an earlier
       request of the same store then faults and the dropped elements would
       not have been reached. The element-wise path behaves the same way.
     - Reasoning on the masked burst path.
   * - ``pv_lsu_mask`` has not been through synthesis. Its longest path by
       estimate is the scan, from the mask window through the poison flags,
       a 128-bit prefix OR and the byte expansion to the active-byte
       register, about 20 gate levels.
     - Reasoning by the designer; no synthesis run.
   * - In the soak, an AXI write that differs from the model behind a byte
       the unit may have dropped for poison is reported at the end of the
       run, not in its cycle. A younger store's write leaves on commit and
       can reach AXI before the retirement that gives the model's value, so
       the comparison waits for that value. When the younger store puts the
       same value into the byte, its write is first taken as the older
       store's and handed to the younger one when that one would otherwise
       be missing. The handover needs a write after the commit of the
       younger store and a drop record with the tag of the older store read
       after its accept, or a record lost to a full log since then. Drops
       with one tag are merged into one record that holds the address of the
       first, so a younger store that loses such a byte while the older one
       writes it passes when the older store, or an earlier holder of its
       tag whose record was still in the log, dropped another element. A
       write that comes after the end event of the older store or after a
       younger load of the byte has retired is taken as the younger store's
       without a record. ``poison_store_same_bytes`` in ``top_soak.list``
       runs the handover and the case with a load.
     - Bit-flip soak, masked-store mismatches, ``gen mix 4`` with
       ``+flip_copy=4``.
   * - The soak's write check can fail a correct run. When an older store
       that may drop a byte has dropped it, a load of the byte between the
       two stores has retired, and the younger store's write of the byte
       reaches AXI before the younger store retires, the write is reported
       as coming after a younger load that reads it. A store's write may
       leave at its commit, so this order is legal. It was found by feeding
       the write check alone, and no run of the RTL has shown it.
     - Review of the soak's store checks.
   * - In the soak the model memory takes a byte of a vector store only when
       its write is seen on the bus, and keeps the old byte when the unit
       drops it, because any data word may be poisoned in the copy that the
       store reads. A byte that the unit drops without leave therefore shows
       only at the end of the run, as a store never written, and not in the
       data of a later load that reads it. A held-back write that reaches the
       bus after a younger load that reads the byte has retired fails the
       run at once.
     - Bit-flip soak, ``gen mem 1`` of ``top_soak.list``.
   * - The soak lets records other than uncorrectable ones be lost to a full
       log, and a lost drop record cannot count as poison fed. Each masked
       store that meets a poisoned v0 or data word logs a drop record, and
       masked bursts can run such stores faster than the harness drains the
       log through the CSRs. In the soak list, ``gen mix 1`` with a flip
       every 2,000 cycles loses one record, and it is not uncorrectable.
       The log is read head first, and a record other than an uncorrectable
       one is taken only while three places are free, so an uncorrectable
       record can be lost only while eight records wait and the last two of
       them are uncorrectable. The harness takes the records read from the
       last pverrovf read before the loss up to the second pverrovf read
       after it. Where no two uncorrectable records follow each other there
       with at least six records before them, the losses are of other kinds.
       Otherwise it fails the run. It counts the losses from the
       value that the clearing write returns as well as from the read before
       it, and relies on that write returning the old value, as the
       interface specification says of every CSR instruction. Outside the
       soak a lost record fails the run.
     - Bit-flip soak, masked-burst runs.
   * - The store data packer holds one drop record at a time. A poisoned
       element that it drops while its previous record still waits for the
       error log is neither logged nor counted in pverrovf, even for another
       store, although the interface specification merges a drop only into a
       record with the same tag. No test places two drops of different
       stores that close together.
     - Reading of ``pv_lsu_stpk``.
   * - The release proof that every double-bit error is logged does not
       hold in a run where the error log may have lost an uncorrectable
       record. The interface specification (Error log) keeps only two places
       for uncorrectable records, so one that arrives while all eight places
       are taken is lost and only counted in pverrovf, and the count does not
       say its kind. The soak fails such a
       run. None of the soak lines of either build shows it now, because it
       takes three uncorrectable errors found in the time the harness needs
       to drain eight records.
     - Error log specification, bit-flip soak.
   * - Indexed accesses send every element as its own single-beat burst (two
       for an element that crosses a beat), even when neighbouring elements
       fall in one beat, so an indexed stream moves at most one element per
       beat and takes one of the 16 bursts per element.
     - Design choice for element order, by reasoning.
   * - Index reads and the data reads of an indexed store keep their
       pending-read bits until the access completes, so a younger instruction
       that writes the index register (or the data of an indexed store) waits
       for the whole access instead of for the last read of each group.
     - Design choice, by reasoning.
   * - The store-release check of the load-store unit testbench maps every
       byte to the first element of the store that writes it. With repeated
       indices a byte of a later element that left before that element
       committed would not be flagged there.
     - Review of the testbench.
   * - A masked fault-only-first load that meets a poisoned v0 word past
       element 0 must trap with cause 19 rather than trim vl. No test covers
       this, because fault-only-first loads are not enabled yet.
     - Review of the poisoned-mask rule.
   * - The FPU, multiply and permute units repeat the ALU's step walker and
       write-back queue (``pv_fpu_wbq`` is ``pv_alu_wbq`` with fflags in place
       of vxsat), and their bound checkers repeat the ALU checker's
       unit-port assertions. Neither has been factored into a shared block.
     - Duplicate-code scan of the tree.
   * - The PV-E harness checks the rule that a read waits for the write
       responses of an overlapping store burst only per 8-byte beat. A read
       that overlaps an answered beat of a burst whose other beats are still
       pending is not flagged, because the TCM port does not mark bursts.
     - PV-E harness design.
   * - The hart of the harness does not know the range CSRs. The core model
       sends a range CSR access to the unit as a vector instruction, applies
       it to its own copy of the regions at retirement and then moves the
       hart past it, so the reference model never decodes these CSRs.
     - PV-E harness design.
   * - ``e_range_fault`` uses custom CSRs and misaligned elements, so it runs
       in the harness only. Its expected cause, tval and vstart are written
       in the program and checked there, as well as against the model.
     - PV-E directed tests.
   * - Reset cannot be followed by a TCM request in its first cycle, because
       ``issue_ready_o`` stays low for the register clear walk.
       ``e_first_access`` offers the reset probe in the first cycle and its
       first load right behind it, with the TCM ready every cycle, so the
       first request is sent as early as the unit allows.
     - PV-E reset tests.
   * - Segment loads and stores move about half a beat per cycle. The load
       accumulators drain one field group per cycle while the next
       memory-order groups wait, and a segment store reads its nf+1 field
       groups before it serves the same number of memory-order groups. The
       bus still carries full bursts for unit-stride segments.
     - Segment design, not measured.
   * - The byte networks of the segment accumulators (eight field groups
       filled from one memory-order group) and of the store gather (one
       memory-order group from eight field groups) have up to 21 candidate
       source bytes per destination byte in PV-A and are not synthesized yet.
       The scatter starts from a staging register, but on the store side the
       group split (a product of a 5-bit and a 9-bit value and a subtraction)
       still decides the packer's grant in the cycle of its request, which
       may need its own stage at 400 MHz.
     - Reasoning by the designer; no synthesis run.
   * - A segment store gathers poison per lane of the memory-order group,
       so a poisoned register word also drops the elements of other fields
       that share the lane in memory order, and they are logged as one drop
       whose record names the register of the memory-order group (vd plus the
       group's register in that order) rather than the field register.
     - Segment design.
   * - An interrupt stops an unmasked unit-stride segment access only where
       one of its requests ends on a segment boundary, so such an access can
       run to its end before the interrupt is taken. A segment access in its
       slot whose requests have all been generated is not stopped while one
       of them waits for a TLB miss. The completion of
       a segment store that is stopped in its slot is held until the
       store has been the oldest uncommitted instruction for three cycles,
       which adds those cycles to its interrupted response.
     - Segment design.
   * - A load or store that holds its slot and is stopped at a request that
       waits for its translation answers only once its end token has passed
       the translations of the requests ahead of it, because its response
       comes from write-back or the store packer. The indexed store of
       ``cq_irq_queued_store``, which starts only in its slot, answers 320
       cycles after the request on its ``make test-directed`` line with
       300-cycle translations. Loads and stores stopped in the dispatch
       queue answer from the end record of the issue stage and do not wait
       for the translation. Answering from that record in the slot would
       need an end token in the walker queues ahead of the dropped requests,
       carrying the descriptor fields that write-back clips with, and a
       way to drop the real token, whose memory id can be dispatched again
       while the dropped requests still wait in the translation queue.
     - Top-level directed test ``cq_irq_queued_store``.
   * - The permute network still does a whole step in one cycle, now behind
       the unit's operand register. Alone it meets 2.5 ns with 494 ps of
       slack (59,438 cells), its longest path running from the step controls
       through the compress packing into the held compress group, and 2,004
       ps from the step inputs to its result output. That output passes one
       multiplexer before the unit's stage 1 register. The whole unit, timed
       alone behind its flat-port wrapper on the RTL of commit c07ddf6,
       meets with 347 ps of slack on that path (read step register through
       the network into the stage 1 write entry). The mask counts and scans
       meet with 824 ps (14,887 cells).
     - ``make synth-unit UNIT=pv_perm_net``, ``UNIT=pv_perm_mask`` and
       ``UNIT=pv_perm_flat``.
   * - After an integer reduction the permute unit starts its next
       instruction only when the result is queued, about nine cycles in
       PV-A, to keep write-back in program order.
     - Permute unit design.
   * - Poison in viota.m, vmsbf.m, vmsif.m, vmsof.m and vcompress.vm is
       coarser than one word: every word written after a poisoned source or
       mask word is poisoned.
     - Permute unit design.
   * - An interrupt waits for the reads that the oldest uncommitted load has
       already sent, as the specification allows, so a load in flight at the
       request sets the interrupt latency to the read latency. While the
       request waits, nothing else is dispatched.
     - Top-level directed test ``ra_irq_window_latency``.
   * - An interrupt alone cannot squash queued loads whose beats have all
       returned. The address pipeline is in program order, so every older
       uncommitted instruction has sent all its reads, and it completes or
       faults at its stop point. In ``ra_irq_full_buffer`` the squash with all
       64 buffer beats held comes from the trap of the queue head while the
       forced interrupt request is pending. The interrupt is then taken at the
       next instruction.
     - Top-level directed test ``ra_irq_full_buffer``.
   * - The trap-latency measure starts from the last read beat of any load, so
       beats of younger loads that are squashed later can shorten the figure.
       The latency programs place no memory instruction after the faulting
       load. A trap with cause 5 is timed from the R beat of the latest read
       error instead, whichever access that beat belonged to, and a line with
       ``+trap_latency_max`` fails when no trap was timed. Access faults
       from the MMU are not timed.
     - Harness design.
   * - The latest full ``make synth``, on the RTL of commit 10795a0, misses
       2,500 ps by 279 ps, with a total negative slack of -235 ns. The AXI
       read valid input, with its 1,000 ps input delay, reaches the load
       write-back queue 279 ps late (903 endpoints) and the load buffer's
       read pointer 221 ps late (16 endpoints). The best full figure is
       -254 ps (-157 ns) on commit 2ae1dcf, where the commit unit's squash
       register also reached the load-store unit's index-stage address 21 ps
       late, through address generation and the carry chain of the index
       stage's address. Timed alone, the load-store unit's load
       write request (``wb_ld_valid_o``) leaves about 970 ps after the clock.
       It passes the segment stage, which decodes ``head_ptr`` into the
       write's memory id to tell segment writes apart, so it is not a
       request from registers.
     - ``make synth`` (the figures of each run are in the architecture
       note, Synthesis), and ``make synth-unit`` of ``pv_lsu_flat``.
   * - ``make synth-e`` on the RTL of commit 10795a0 meets 2,500 ps before
       placement with 4.8 ps to spare. The run before, on commit 2ae1dcf,
       missed by 74 ps (-0.44 ns) on the commit unit's squash register into
       the load-store unit's index-stage address and on the store-data
       request slot into the read-group count. The margin lies within the
       run-to-run variation of the mapping, and no layout has been run, so
       PV-E is not known to close at 400 MHz.
     - ``make synth-e`` (the path groups are in the architecture note,
       Synthesis).
   * - The flow's hierarchical mode (``SYNTH_HIERARCHICAL``) runs its first
       coarse pass without ``SYNTH_ARGS``, so resource sharing runs and
       multipliers are not mapped to Booth trees. It is not used, and
       ``syn/keep_units.tcl`` keeps the large blocks whole in its place.
     - Flow's synthesis script.
   * - ``make synth-unit`` takes every port of the module as registered on
       the other side, so a path that crosses a unit boundary is only timed
       over its own part there. Modules with interface ports cannot be run
       alone, because the front end does not take interface ports at the
       top. Such a unit needs a flat-port wrapper in ``syn/wrap``. The ALU,
       MUL, FPU, permute unit, sequencer, register file, commit, issue,
       translation, load-store and AXI memory interface units and the error
       log have one.
     - ``make synth-unit`` constraints.
   * - Timing is read before placement with ideal clocks and no wire load,
       and the reset input is not timed. Hold is not checked.
     - ``make synth`` and ``make synth-e`` constraints.
   * - The register-file macro has no usable Verilog model in the PDK (its
       file does not parse and ORs the written word into the old one), so
       ``syn/models`` holds our own. The netlist has not been simulated.
     - Reading the PDK files.
   * - The error-log copy field has two bits, so the write-merge copy and the
       v0 copy both report 3. The exact copy is in ``pverradr``.
     - Register-file design.
   * - When several lanes fail in one read, only the lowest lane gets a repair
       entry. The others are found again by a later read or the scrubber.
     - Register-file design.
   * - The error log merges a dropped poisoned store element into the drop
       record of the same tag while that record is unpopped, so it names only
       the first dropped element of a store. A tag that the core reuses while
       the older record is still in the log has its drops merged into that
       record.
     - Error log design.
   * - Only uncorrectable register-file records are sure of a place in the
       error log, and only two of them can wait unpopped. Drop records of
       many instructions, corrected records and write response errors share
       the other six places, and records past those are lost and counted in
       ``pverrovf``.
     - Error log design.
   * - When two copies of one word fail in the same cycle, one single and one
       double, both write back in entry order and the word can end up
       poisoned although one copy was correctable. An error found while
       another entry waits to write back the same word is logged but not
       written back, so the word takes the waiting entry's value, corrected
       or poisoned.
     - Register-file design.
   * - The permute unit keeps a walker of its own, with two nested group
       counters, beside the shared request stage and write-back queue.
       ``pv_common_walker`` counts one step per group and serves the ALU,
       MUL and FPU.
     - Permute unit design.
   * - A divide group waits for its slowest lane, and four idle cycles
       separate consecutive divide groups. Multiplies behind a divide can run
       at most eight groups ahead of its write-back.
     - Multiply and divide design.
   * - Mask-producing ALU instructions read the old destination and rewrite
       whole groups, so each such write costs a full undo entry.
     - ALU design.
   * - A masked instruction reads its whole mask before its first address.
     - Memory-path design.
   * - A micro-TLB miss merges only with the youngest outstanding MMU request.
       2 MiB and 1 GiB pages are tested only by ``page_sizes`` in ``make
       test-directed``, which reaches the data region through aliases of
       both sizes with unit-stride and strided accesses.
     - Memory-path design.
   * - A micro-TLB miss no longer shares the outstanding MMU request of the
       other access type, so that a squashed store's fault never reaches a
       live load. No directed test shows the original fault yet.
     - Memory-path review during integration.
   * - A strided store with a stride smaller than its element, zero included,
       sends one single-beat burst per element, and loads still merge such
       elements into one beat.
     - Memory-path debugging of a random memory program.
   * - The unit testbenches of issue, seq, commit, vrf, alu, mul, fpu, lsu,
       perm, range and tcm were written by the designers of those units, so a
       shared misreading of the specification would pass there. The top-level
       harness and reference model were written separately from the
       specification.
     - Review of how the tests were written.
   * - A shootdown raised by the core model with vector instructions in
       flight leaves every mapping unchanged, so a later access that wrongly
       used the old mapping would still find the same page. The harness checks
       the ack against older MMU requests and write responses only, and it
       does not check read beats at a fence or shootdown ack because beats of
       squashed loads are not waited for.
     - Top-level harness design.
   * - The per-instruction register check looks for the model's value of each
       changed group among the writes seen since the last match, because the
       write monitor does not name the instruction. A write of a squashed
       instruction that happens to carry the same value can stand in for the
       real one, and a group the model leaves unchanged is checked only in
       the whole-register compares.
     - Harness design.
   * - In the bit-flip soak every fourth flip inverts two bits of one word at
       once, because two single flips rarely meet in one word during a short
       program. A word is flipped again only once its earlier flip is known
       to be gone, and never while its register holds poison.
     - Harness design.
   * - The interface specification does not say where the v0 copy of a bank
       keeps each word. The soak takes the word of v0 row ``r`` and lane
       ``l`` at address ``r * LANES + l`` and checks it in every run: each
       64 cycles, once v0 has not been written for 16 cycles, every word of
       the v0 copies that holds no flip and no poison must equal the v0 word
       that the write monitor saw for that place, or the run fails. A run
       in which v0 is never quiet checks nothing, and the count of matched
       words is printed with the soak figures.
     - Bit-flip soak design.
   * - The soak reads the v0 copy back through the write monitor's DPI
       function, which reaches into the register file by its instance path
       (``u_vrf.g_bank[b].u_bank.u_v0_copy``), so a renamed instance stops
       the harness build.
     - Harness design.
   * - At seven times the soak rate (a flip every 300 cycles), a single-bit
       flip of data bit 31 in the write-merge copy was once logged as
       uncorrectable (kind 1). The rate also overflows the log, so this run
       is not in a list.
     - Bit-flip soak at a raised rate.
   * - A cycle saving of the chained FP path puts logic in front of a
       grant that has not been through synthesis: the load-returned pulse of
       load write-back feeds the commit scan in the cycle it arrives.
     - Reasoning by the designer; no synthesis run.
   * - The chained store path adds logic that no synthesis run has timed: an
       R beat goes through the load data buffer's select and the load
       alignment into the write request queue in its arrival cycle, a packed
       store beat goes through the store buffer's select into the W
       register, and the report of a fully translated younger store adds a
       select behind the store-progress lookup of the commit point, which a
       unit timing estimate already puts about 250 ps short on its own.
     - Reasoning by the designer; no synthesis run.
   * - The commit unit testbench sends the load-returned pulse only in its
       ``queue_`` and ``random_queue`` tests. Elsewhere its loads commit only
       at completion, and commit ahead of the last write grant is left to
       those tests and the top-level lists.
     - Commit unit testbench.
   * - The chained store figure of the harness counts only write beats into
       the 128 KiB data region, because the exit code dumps the registers
       with whole-register stores elsewhere.
     - Harness design.
   * - Each PV-A lane carries one FP64 and two FP32 FMA cores rather than one
       FP64 datapath that splits into two FP32 halves, which costs area.
     - FPU design.
   * - The FPU is in order. While a divide or square root runs, younger FP
       instructions wait behind it (an LMUL 8 FP64 vfdiv takes about 16
       groups of 33 cycles plus a few cycles per group). The FMA pipeline
       never stalls, and commit and traps do not wait for the divide.
     - FPU design.
   * - The FPU unit testbench injects no poison and no reset, and checks the
       estimate instructions against the Python reference written for the
       estimate block's own test, not an outside library.
     - Review of the FPU testbench.
   * - The interface specification does not say which flags an FP
       instruction raises on a poisoned operand. Under the soak a flags
       update may therefore differ from the model when a register of its
       operand groups (vs2, vs1 of the .vv forms, vd of the multiply-add
       forms, and v0 when masked) may have held poison between its accept
       and the update. The soak counts such updates and compares every other
       one. It takes whole groups, and widening and narrowing operands at
       twice the group, so it excuses some updates whose instruction never
       read the poisoned word.
     - Harness design.
   * - ``+poison_at`` holds the vector instruction at the named address until
       the core model has no vector instruction in flight. The program must
       finish its writes to the word before that address (a vector CSR read
       does), or the error can be overwritten.
     - Harness design.
   * - The read buffer holds eight beats and every read beat in flight holds
       a place in it, so reads cannot keep the port busy when the TCM takes
       more than about six cycles to answer.
     - TCM interface design.
   * - ``pv_tcm`` takes a read burst before its read buffer has room for all
       of the burst's beats, although ``pv_mem_if`` says a read is sent only
       with that room. The burst waits in the send stage for room beat by
       beat, and write beats of older stores pass it, so it cannot hold up
       an older store.
     - TCM interface design.
   * - The TCM must answer writes as well as reads (interface
       specification, Port summary (PV-E)), because a write error needs a way
       back. A TCM model that answers only reads leaves the unit waiting for
       its write responses.
     - TCM interface design.
   * - The drain logic of ``pv_tcm`` is never started in PV-E, which has no
       shootdown, and its unit testbench holds the drain request low.
     - TCM interface design.
   * - This Spike build traps on misaligned vector elements and on arithmetic
       with a nonzero vstart, both of which the unit supports. Those programs
       are checked against the reference model only.
     - Spike comparison.
   * - The fault campaign puts its faults in the program (unmapped pages,
       elements past the end of RAM) and in fixed read-error beats, so that
       Spike and the model see the same faults. The MMU model never faults a
       mapped page on its own, because whether an access reaches the MMU
       depends on the micro-TLB, which the model does not follow. A read
       error beat stays bad, so a load that meets one is skipped by the trap
       handler and never restarted.
     - Fault campaign design.
   * - In PV-E the reference memory checks ranges and ignores the page
       tables, so unmapped pages do not fault in the PV-E harness. The PV-E
       campaign takes its range faults only at the end of the TCM window
       (0x8020_0000), and the range regions are exercised by
       ``e_range_fault`` alone. ``dv/spike/memforms_e.list`` runs the same
       programs on Spike and the model with page translation, so there the
       unmapped pages do fault.
     - Fault campaign design.
   * - ``fof_trim`` checks vl values of VLEN 512 and fails its own checks at
       VLEN 256, and the unmapped pages of ``seg_fault_field3`` and
       ``indexed_store_straddle`` do not fault in PV-E. In PV-E these corner
       cases are covered by ``mem_end_faults`` alone, which places them at
       the end of the TCM window.
     - Fault campaign design.
   * - ``+read_bursts_max`` and ``+write_bursts_max`` count every burst in
       the data region, which leaves out the register dump of the exit code.
       They suit only directed programs whose vector accesses are all known
       and which run without interrupts.
     - Harness design.
   * - No top-level test poisons an index word on purpose. The soak accepts
       a cause 19 trap of an indexed access whenever its index group may hold
       poison, and one indexed campaign seed runs under the soak
       (``top_mem_indexed.list``), so a poisoned index is met there only by
       chance. The load-store unit testbench poisons index words on purpose
       (``index_poison`` and ``idxseg_poison_index`` in ``make test-lsu``).
     - Fault campaign design.
   * - The generator keeps vl as set by the last vsetvli. After a trimmed
       fault-only-first load the program runs with a smaller vl, so later
       accesses touch a prefix of the addresses it planned, and a fault it
       placed at a later element may not be reached.
     - Fault campaign design.

Reference model and Spike
-------------------------

The model computes vector FP exactly in integers and rounds once, so every
rounding mode, RMM and round-to-odd included, is modelled. ``fp_check.py`` in
``dv/refmodel`` compares its add, subtract, multiply, fused multiply-add,
divide, square root and conversions with softfloat in all five modes.
``fred_check.py`` runs random FP reductions of both builds through the model
and recomputes them with softfloat in the order of the interface
specification (FP reduction order), with masks, vl 0, 1 and VLMAX, NaNs of
both kinds, signed zeros, infinities and subnormals in all five modes.
Neither script is part of a make target.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - weakness
     - found by
   * - Spike adds vfredusum and vfwredusum in element order, and with no
       active element it turns a NaN scalar into the canonical NaN (raising
       NV for a signaling one) where the unit returns vs1[0] unchanged. The
       Spike flow runs the reference model the Spike way (``--in-order-sum``),
       so the specified order and the unchanged scalar are checked against
       softfloat by ``fred_check.py`` and against the RTL, not against Spike.
       vfredmin and vfredmax give the same value and flags in any order, so
       they follow the specified order in both modes.
     - Spike comparison (``perm_ops``).
   * - Spike executes the encodings that read one register at two EEWs: a
       masked indexed access with its indices in v0, an indexed store whose
       data and index groups share a register at different widths, and a
       masked store of v0. The model traps on them with cause 2.
       ``indexed_reserved`` and ``masked_store_v0`` hold these cases and run
       against the model only.
     - Spike comparison.
   * - Spike traps on misaligned elements, so the tval and the written
       fields of elements that straddle a page or the end of RAM are checked
       against the model only, in ``indexed_straddle_tval`` and
       ``segment_straddle``.
     - Spike comparison.
   * - On a fault-only-first segment load trimmed at segment k, Spike writes
       the fields of segment k that precede the faulting field. The model
       leaves every field of segment k untouched, as the interface states.
       ``fof_segment`` shows the difference, so it runs in
       ``top_memforms.list`` against the model only. Generated programs that
       hit the case differ from Spike in the same way (``gen memforms 19``),
       so that seed is left out of ``dv/spike/memforms.list``.
     - ``fof_segment`` on Spike.
   * - The tables of vfrec7 and vfrsqrt7 are rebuilt in the model from the
       rule behind them rather than typed in. All 256 entries agree with
       Spike in ``fp_round``.
     - Spike comparison.
   * - After an indexed load the generator stores the result with the index
       register's group size, so some of those whole-register stores are
       misaligned and trap as illegal in both Spike and the model, and the
       result is not observed there. The older kinds keep this so that their
       listed programs do not change.
     - Review of generated programs.
   * - The pipeline model has no fault-only-first load and no segment access,
       so the release at a fault-only-first trim and the cut point inside a
       segment are checked only by the top-level tests
       ``cq_fof_trim_release``, ``cq_fof_queue_trim``,
       ``cq_seg_fault_queue`` and ``cq_seg_store_page``.
     - Review of the pipeline model.
   * - The pipeline model compares registers and memory only when a run
       ends. An add that is stopped before it starts but still executes is
       not caught, because the restart repeats it with the same result.
     - Planted fault in the pipeline model.
