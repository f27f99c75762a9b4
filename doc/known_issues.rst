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
   * - Multiply and divide, floating point and permute units.
     - Their instructions decode as illegal (cause 2), so programs that use
       them trap. The package constant ``FU_PRESENT`` lists the units built.
   * - Fault-only-first loads are not enabled.
     - The load-store unit trims vl at a fault past element 0 and ``fof_trim``
       passed with them enabled, but ``MEM_FORMS_PRESENT`` keeps them illegal.
       The harness switch ``+mem_forms=1`` makes every form legal in the
       reference model at once, and ``mem_fault`` mixes fault-only-first,
       segment and indexed accesses, so it cannot pass with only one form
       built. The harness needs one switch per form.
   * - Indexed, segment and mask loads and stores.
     - They decode as illegal (``MEM_FORMS_PRESENT``). The top-level programs
       ``seg_fault_field3`` and ``indexed_store_straddle`` are written and
       pass on Spike but are left out of the lists until then. Random
       memory programs with every form (``gen:mem:N +mem_forms=1``) wait for
       them too.
   * - Masked unit-stride accesses in full bursts with byte strobes.
     - Not built. Masked accesses still go element by element.
   * - PV-E (``pv_vpu_e``, ``pv_range``, ``pv_tcm``).
     - Ports are specified in ``interface.rst``. Lint, tests and elaboration
       cover PV-A only. The unit testbenches of issue, seq, vrf and alu also
       pass with ``PV_BUILD_E`` defined.
   * - PV-E range-region CSRs.
     - The issue unit has no CSR port that reaches them, so they decode as
       illegal.
   * - Directed tests of review rows RA1 to RA3.
     - Not yet written. RA1 and RA2 need a window full of committed
       long-running instructions, which needs the FPU, divider or permute
       unit. RA1 and RA2 are checked by the bound assertions
       ``a_commit_in_window`` and ``a_last_slot`` in every top-level run.
       ``ldbuf_squash`` interrupts queued LMUL 8 loads that hold buffer space
       but does not force a squash with all 64 beats held.
   * - Murphi pipeline model of the run-ahead.
     - ``dv/murphi`` still models the window without the dispatch queue. A
       store translated before its slot and a squash with run-ahead reads
       outstanding are not modelled, so ``make model`` does not cover them.
   * - Split of ``pv_lsu.sv`` and ``pv_commit.sv``.
     - Both are still past the size a file should have.
   * - Synthesis, layout, formal proofs and coverage.
     - ``make synth``, ``make pnr``, the SymbiYosys proofs at VLEN 128 and the
       coverage target do not exist yet. No timing or area is claimed.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - target
     - status
   * - AXPY read channel use of at least 85 percent.
     - Met by the integer stand-in ``axpy_int`` in ``make test-top``, the
       same loop shape with vadd in place of vfmacc, at 88.7 percent with
       memory run-ahead. The FP32 loop itself needs the FPU.
   * - Chained vle32, vfmacc.vv and vse32 within 20 cycles.
     - Not measurable without the FPU.
   * - IMDCT RMS error at most 8.810e-06.
     - Not measurable without the FPU and fixed-point multiply.
   * - Trap report within 40 cycles when earlier elements still wait for
       read data (page-crossing case).
     - Not yet written as a test. The first-element case passes.
   * - CI time.
     - ``.ci/run`` took 18 minutes with ``make -j4`` on an eight-core machine,
       twice the ten-minute aim, mostly in the top-level lists and the mutant
       runs, each of which rebuilds a unit testbench. On two cores it takes
       longer.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - weakness
     - found by
   * - The read grant path of the sequencer is about 74 generic gate levels
       deep and the write grant path about 51, too deep for 2.5 ns without
       restructuring.
     - Gate-level count of the sequencer in Yosys, not ASAP7 timing.
   * - ALU stage 1 runs from corrected operand data through the spread
       network and a 72-bit segmented add in one cycle, which may not close at
       400 MHz.
     - Reasoning by the designer; no synthesis run.
   * - The issue unit's legality path (queue head to check register) is about
       20 cells deep with high fanout.
     - Rough unbuffered timing estimate.
   * - The error-log copy field has two bits, so the write-merge copy and the
       v0 copy both report 3. The exact copy is in ``pverradr``.
     - Register-file design.
   * - Mask-port reads correct and poison on their output but neither log nor
       write back. The scrubber repairs the v0 copy.
     - Register-file design.
   * - When several lanes fail in one read, only the lowest lane gets a repair
       entry. The others are found again by a later read or the scrubber.
     - Register-file design.
   * - Mask-producing ALU instructions read the old destination and rewrite
       whole groups, so each such write costs a full undo entry.
     - ALU design.
   * - Masked unit-stride accesses go element by element rather than in full
       bursts, and a masked instruction reads its whole mask before its first
       address.
     - Memory-path design.
   * - A micro-TLB miss merges only with the youngest outstanding MMU request.
       1 GiB pages are not tested.
     - Memory-path design.
   * - A micro-TLB miss no longer shares the outstanding MMU request of the
       other access type, so that a squashed store's fault never reaches a
       live load. No directed test shows the original fault yet.
     - Memory-path review during integration.
   * - Dispatch now holds while 20 instructions (4 queued, 8 in the
       dispatch queue and 8 in flight) await their retirement responses. No
       test fills the response queue that far on purpose; the overflow was
       seen once in a random memory program before the fix.
     - Bound checker in a top-level random program.
   * - A memory instruction whose requests have all been issued ahead of its
       slot is not stopped by an interrupt and runs to completion, so a run of
       queued loads that have all issued their reads delays the interrupt by
       up to their completion.
     - Memory-path design of the run-ahead.
   * - The run-ahead adds logic whose timing is not estimated: the commit
       scan now covers 20 response-queue entries, every unit that keys state
       by memory id decodes the window from the head and tail pointers, and
       the load buffer picks the oldest squashed load over 16 ids in the
       squash cycle.
     - Reasoning by the designer; no synthesis run.
   * - The load data buffer falls back on a squash to the next unwritten beat
       of the oldest squashed load. The position is refreshed at every beat a
       load writes, because a long strided load can reserve more than a lap of
       buffer positions before it is stopped. The fallback and the last-slot
       rule are checked by assertions and random runs, not by a directed test
       of a full buffer.
     - Top-level run ``reset_traffic`` with interrupts.
   * - A strided store with a stride smaller than its element, zero included,
       sends one single-beat burst per element, and loads still merge such
       elements into one beat.
     - Memory-path debugging of a random memory program.
   * - The unit testbenches of issue, seq, commit, vrf, alu and lsu were
       written by the designers of those units, so a shared misreading of the
       specification would pass there. The top-level harness and reference
       model were written separately from the specification.
     - Review of how the tests were written.
   * - The core model raises fences and shootdowns only with an empty window,
       so a fence with a speculative younger load and a shootdown of a page
       held by a live younger store are covered by the unit testbenches and
       the Murphi models only.
     - Top-level directed tests.
   * - This Spike build traps on misaligned vector elements and on arithmetic
       with a nonzero vstart, both of which the unit supports. Those programs
       are checked against the reference model only.
     - Spike comparison.
