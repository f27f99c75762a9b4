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
   * - Floating point and permute units.
     - Their instructions decode as illegal (cause 2), so programs that use
       them trap. The package constant ``FU_PRESENT`` lists the units built.
   * - Indexed, segment, fault-only-first and mask loads and stores.
     - They decode as illegal (``MEM_FORMS_PRESENT``). The top-level programs
       ``seg_fault_field3``, ``fof_trim`` and ``indexed_store_straddle`` are
       written and pass on Spike but are left out of the lists until then.
   * - PV-E (``pv_vpu_e``, ``pv_range``, ``pv_tcm``).
     - Ports are specified in ``interface.rst``. Lint, tests and elaboration
       cover PV-A only. The unit testbenches of issue, seq, vrf, alu and mul
       also pass with ``PV_BUILD_E`` defined.
   * - PV-E range-region CSRs.
     - The issue unit has no CSR port that reaches them, so they decode as
       illegal.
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
     - Missed. The integer stand-in ``axpy_int`` in ``make test-top``, the
       same loop shape with vadd in place of vfmacc, reaches 70.3 percent
       after two attempts and its test fails. The eight-slot window holds only
       four loads of the loop (design review row 20). The FP32 loop itself
       needs the FPU.
   * - Chained vle32, vfmacc.vv and vse32 within 20 cycles.
     - Not measurable without the FPU.
   * - IMDCT RMS error at most 8.810e-06 on the RTL.
     - Not runnable yet. The FP32 and Q31 programs (``imdct_fp32``,
       ``imdct_q31``) meet the limit on Spike and on the reference model in
       ``make test-imdct``, but they need the FPU and the permute unit
       (vrgatherei16), which this build traps as illegal. vsmul is built.
       Their RTL runs (``dv/tests/cases/top_imdct.list``) join ``make test``
       once those units are in.
   * - Trap report within 40 cycles when earlier elements still wait for
       read data (page-crossing case).
     - Not yet written as a test. The first-element case passes.
   * - CI time.
     - ``.ci/run`` took 18 minutes with ``make -j4`` on an eight-core machine,
       twice the ten-minute aim, mostly in the top-level lists and the mutant
       runs, each of which rebuilds a unit testbench. On two cores it takes
       longer. ``make test-mul`` alone took 3.5 to 6 minutes on two cores,
       and each of its two mutant rows runs it again.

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
   * - When several lanes fail in one read, only the lowest lane gets a repair
       entry. The others are found again by a later read or the scrubber.
     - Register-file design.
   * - Mask reads share one repair entry per bank. When several v0 words of a
       bank fail in one cycle, or the entry still waits for its record or
       write-back, the other words are found again by a later mask read or
       the scrubber. A double error that is rewritten before then is never
       logged, although the mask read that met it returned poison.
     - Register-file design.
   * - An error found while another entry waits to write back the same row and
       lane is not logged. When the waiting entry holds a corrected word, its
       write-back also clears a double error in the other copy, which then
       never appears in the log. When two copies of one word fail in the same
       cycle, one single and one double, both write back in entry order and
       the word can end up poisoned although one copy was correctable.
     - Register-file design.
   * - Multiplier stage 3 holds a 68-bit spaced add with carry select, then
       the complement for vnmsac and vnmsub, the vsmul low-bit fix and the
       result multiplexers. Stage 1 holds a 16 x 16 product behind the
       operand registers. Either may not close at 400 MHz.
     - Reasoning by the designer; no synthesis run.
   * - The divider setup cycle selects the element, negates it and counts its
       leading zeros in one cycle, with small adds on the count behind.
     - Reasoning by the designer; no synthesis run.
   * - A divide group waits for its slowest lane, and three idle cycles
       separate consecutive divide groups. Multiplies behind a divide can run
       at most eight groups ahead of its write-back.
     - Multiply and divide design.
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
   * - Dispatch now holds while 12 instructions await their retirement
       responses. No test fills the response queue that far on purpose; the
       overflow was seen once in a random memory program before the fix.
     - Bound checker in a top-level random program.
   * - A strided store with a stride smaller than its element, zero included,
       sends one single-beat burst per element, and loads still merge such
       elements into one beat.
     - Memory-path debugging of a random memory program.
   * - The unit testbenches of issue, seq, commit, vrf, alu, mul and lsu were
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

Reference model and Spike
-------------------------

The model computes vector FP exactly in integers and rounds once, so every
rounding mode, RMM and round-to-odd included, is modelled. ``fp_check.py`` in
``dv/refmodel`` compares its add, subtract, multiply, fused multiply-add,
divide, square root and conversions with softfloat in all five modes.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - weakness
     - found by
   * - Spike adds vfredusum and vfwredusum in element order, and with no
       active element it turns a NaN scalar into the canonical NaN (raising
       NV for a signaling one) where the unit returns vs1[0] unchanged. The
       Spike flow runs the reference model the Spike way (``--in-order-sum``),
       so the tree order of the architecture note and the unchanged scalar
       are checked against the RTL only.
     - Spike comparison (``perm_ops``).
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
   * - The lists ``top_fp.list``, ``top_mul.list``, ``top_perm.list`` and
       ``top_memforms.list`` have not run against the RTL, which has none of
       those units yet. Their programs pass model against Spike in
       ``dv/spike/fp.list``, ``mul.list``, ``perm.list`` and ``memforms.list``.
     - Not yet runnable.
