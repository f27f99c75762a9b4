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
   * - PV-E (``pv_vpu_e``, ``pv_range``, ``pv_tcm``).
     - Ports are specified in ``interface.rst``. Lint, tests and elaboration
       cover PV-A only. The unit testbenches of issue, seq, vrf and alu also
       pass with ``PV_BUILD_E`` defined.
   * - PV-E range-region CSRs.
     - The issue unit has no CSR port that reaches them, so they decode as
       illegal.
   * - Layout, formal proofs and coverage.
     - ``make pnr``, the SymbiYosys proofs at VLEN 128 and the coverage target
       do not exist yet. ``make synth`` times the netlist before placement
       only.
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
   * - AXPY read channel use of at least 85 percent.
     - Missed. The integer stand-in ``axpy_int`` in ``make test-top``, the
       same loop shape with vadd in place of vfmacc, reaches 70.3 percent
       after two attempts and its test fails. The eight-slot window holds only
       four loads of the loop (design review row 20). The FP32 loop itself
       needs the FPU.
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
   * - The operand read path from the load-store unit through the
       sequencer's port grant fails 2.5 ns. The worst path misses by 761 ps: the
       load-store unit forms its request from its queue head in about 1.1 ns,
       the grant takes about 1.7 ns, and the grant returns into the load-store
       unit's queue count, the ALU's instruction register and the pending-read
       bits. A second attempt needs a registered request in the load-store
       unit or a grant one cycle after the request, which changes the operand
       interface of every unit.
     - ``make synth`` on the RTL before the sequencer's arbiters were
       restructured once. The restructured arbiters and the macro build have
       not been timed yet, because their run had not finished after 45
       minutes on the shared machine.
   * - The commit unit's path from the window head pointer to the undo log's
       free count fails 2.5 ns by 258 ps over 6 endpoints.
     - ``make synth`` (flop arrays). Not attempted, the commit unit is being
       split and rewritten.
   * - Timing is read before placement with ideal clocks and no wire load,
       and the reset input is not timed. Hold is not checked.
     - ``make synth`` constraints.
   * - The register-file macro has no usable Verilog model in the PDK (its
       file does not parse and ORs the written word into the old one), so
       ``syn/models`` holds our own. The netlist has not been simulated.
     - Reading the PDK files.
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
   * - This Spike build traps on misaligned vector elements and on arithmetic
       with a nonzero vstart, both of which the unit supports. Those programs
       are checked against the reference model only.
     - Spike comparison.
