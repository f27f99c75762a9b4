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
   * - Indexed, segment, fault-only-first and mask loads and stores.
     - They decode as illegal (``MEM_FORMS_PRESENT``). The top-level programs
       ``seg_fault_field3``, ``fof_trim`` and ``indexed_store_straddle`` are
       written and pass on Spike but are left out of the lists until then.
   * - PV-E top-level harness.
     - ``pv_vpu_e`` passes ``make lint-e`` and ``make elab-e``, and
       ``make test-range`` and ``make test-tcm`` pass. No harness with a TCM
       model drives the top yet, and Spike is not set up for Zve32f, so no
       program has run on PV-E, and ``pv_lsu`` has not yet run with 8-byte
       beats in any testbench.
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
       ``make test-imdct``, but they need the FPU, the multiplier (vsmul) and
       the permute unit (vrgatherei16), which this build traps as illegal.
       Their RTL runs (``dv/tests/cases/top_imdct.list``) join ``make test``
       once those units are in.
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
   * - The unit testbenches of issue, seq, commit, vrf, alu, lsu, range and
       tcm were written by the designers of those units, so a shared
       misreading of the specification would pass there. The top-level
       harness and reference model were written separately from the
       specification.
     - Review of how the tests were written.
   * - The core model raises fences and shootdowns only with an empty window,
       so a fence with a speculative younger load and a shootdown of a page
       held by a live younger store are covered by the unit testbenches and
       the Murphi models only.
     - Top-level directed tests.
   * - ``pv_tcm`` takes a read burst no earlier than its second cycle, so a
       stream of single-beat bursts (strided loads) uses the port in only one
       cycle of two. Four-beat bursts fill it (1000 beats in 1000 cycles with
       a TCM that answers within two cycles, ``make test-tcm``).
     - TCM interface design.
   * - The read buffer holds eight beats and every read beat in flight holds
       a place in it, so reads cannot keep the port busy when the TCM takes
       more than about six cycles to answer.
     - TCM interface design.
   * - Write beats of released stores go out only in cycles with no read burst
       waiting, and nothing bounds that wait under a long run of loads.
     - TCM interface design.
   * - The TCM must answer writes as well as reads (interface
       specification, Port summary (PV-E)), because a write error needs a way
       back. A TCM model that answers only reads leaves the unit waiting for
       its write responses.
     - TCM interface design.
   * - A region register keeps only the address bits below 4 GiB. Software
       that uses ``PV_RGN_ADDR_MASK`` from ``include/pv_vpu_regs.h`` with a
       larger address reads back a different value.
     - Range checker design.
   * - The drain logic of ``pv_tcm`` is never started in PV-E, which has no
       shootdown, and its unit testbench holds the drain request low.
     - TCM interface design.
   * - This Spike build traps on misaligned vector elements and on arithmetic
       with a nonzero vstart, both of which the unit supports. Those programs
       are checked against the reference model only.
     - Spike comparison.
