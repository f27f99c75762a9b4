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
   * - Multiply and divide, and permute units.
     - Their instructions decode as illegal (cause 2), so programs that use
       them trap. The package constant ``FU_PRESENT`` lists the units built.
       FP reductions, ``vfmv.f.s``, ``vfmv.s.f`` and the FP slides belong to
       the permute unit and trap with it.
   * - Indexed, segment, fault-only-first and mask loads and stores.
     - They decode as illegal (``MEM_FORMS_PRESENT``). The top-level programs
       ``seg_fault_field3``, ``fof_trim`` and ``indexed_store_straddle`` are
       written and pass on Spike but are left out of the lists until then.
   * - PV-E (``pv_vpu_e``, ``pv_range``, ``pv_tcm``).
     - Ports are specified in ``interface.rst``. Lint, tests and elaboration
       cover PV-A only. The unit testbenches of issue, seq, vrf and alu also
       pass with ``PV_BUILD_E`` defined.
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
       four loads of the loop (design review row 20). The FP32 loop waits
       for the memory run-ahead.
   * - Chained vle32, vfmacc.vv and vse32 within 20 cycles.
     - Not measured. The FPU is built, but the harness has no probe of the
       last W beat against the last R beat yet. By the FPU pipeline the
       vfmacc write-back request comes at Rg+10, one cycle later than the
       plan's Rg+9 (architecture note, Floating-point unit).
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
   * - Dispatch now holds while 12 instructions await their retirement
       responses. No test fills the response queue that far on purpose; the
       overflow was seen once in a random memory program before the fix.
     - Bound checker in a top-level random program.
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
   * - The FMA stages are written behaviourally and have not been through
       synthesis. FMA 2 holds a full 53 by 53 significand product and FMA 4
       a normalizing shift, a rounding add and the overflow checks in series,
       so neither is expected to close at 400 MHz as written. The multiplier
       needs a partial-product tree split across FMA 1 and FMA 2.
     - Reasoning by the designer; no synthesis run.
   * - Each PV-A lane carries one FP64 and two FP32 FMA cores rather than one
       FP64 datapath that splits into two FP32 halves, which costs area.
     - FPU design.
   * - The FPU is in order. While a divide or square root runs, younger FP
       instructions wait behind it (an LMUL 8 FP64 vfdiv takes about 16
       groups of 33 cycles plus a few cycles per group). The FMA pipeline
       never stalls, and commit and traps do not wait for the divide.
     - FPU design.
   * - A reserved ``frm`` value (5 to 7) is not checked at decode, so FP
       instructions run with it instead of trapping as illegal. The
       pre-decode has no ``frm`` input. The generated programs never set one.
     - Review of the FP decode.
   * - The FPU unit testbench injects no poison and no reset, and checks the
       estimate instructions against the Python reference written for the
       estimate block's own test, not an outside library.
     - Review of the FPU testbench.
   * - The design review row of vfmv.f.s after a vfsqrt with a poisoned
       source is not tested, because vfmv.f.s belongs to the permute unit.
       The trap-latency row with an older LMUL 8 FP64 vfdiv in flight runs
       as ``trap_latency_fdiv`` in ``make test-top`` (3 cycles).
     - Not yet runnable.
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
