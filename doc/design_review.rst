Design review
=============

The plan was reviewed by engineers who had no part in it, working only from
the requirements and the plan. They worked concrete cases through it and
recomputed its budgets. Each row below is a fault they could show, with the
change made and the test or run that covers it. Rows 14 to 19 come from a
second reading of the plan, and row 20 from a measurement on the integrated
design. Rows RA1 to RA3 come from the review of the fix for row 20, and rows
CQ1 to CQ5 from the review of the fix for RA2, and rows QS1 to QS6 from the
review of the stop of queued accesses at a translation miss and of read
errors taken in the dispatch queue. Rows SR1 and SR2 come from the review of
traps taken in the slot from the queued status, of the fence on an
instruction still in the issue queue and of strided load write-back at
several elements a cycle. Rows SR3 to SR6 come from the review of the fence
change that waits for a named instruction accepted with the request and for
owed retirement responses, and row SR7 from the review of read errors
taken in the slot from the queued status. Row SR8 comes from the review of
the fence on reused tags, row SR9 from the review of the fence's reset
behaviour, widened to every output port, and row SR10 from a fence test with
a core that holds younger responses back until the ack. Tests that do not
run yet are listed in ``known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - Stores committed only once every element was translated. A vsse32 at
       LMUL 8 with a 64-byte stride needs 128 single-beat bursts, fills the
       16-beat store buffer at element 16 and never commits. A page fault at
       element 64 of a unit-stride store left elements 0 to 63 unsent.
     - high
     - Stores commit element by element once they are the oldest uncommitted
       instruction. A straddling element needs both halves translated.
     - lsu unit tests ``stride_store_128`` and ``fault_elem64``; top-level
       ``strided_store_128`` and ``fault_elem64_store``; ``dv/murphi``
       pipeline model
   * - 2
     - A compare chained on a load writes one v0 group sixteen times at e32
       m8. Clearing the pending bit at the first write lets a masked vfadd
       read mask bits of groups 1 to 15 before they exist.
     - high
     - Pending bits clear only at the last read or write of a group. Mask
       producers write each word once it is complete.
     - seq unit test ``chain_v0``; seq checker read-order assertions
   * - 3
     - vsetvli returned its vl in program order behind the previous
       iteration's loads, so strip-mined AXPY could not overlap iterations
       and used the read channel 60 to 79 percent of cycles.
     - high
     - The vsetvl family sends an early result at dispatch and takes no
       window slot.
     - commit unit test ``early_vset``; top-level ``early_vl``; AXPY
       target test ``axpy_int``
   * - 4
     - A corrected word queued for write-back after a read of v1 overwrote
       the result of a later vle32 to v1.
     - high
     - Every ECC write-back is cancelled by any write or restore to that word
       in between.
     - vrf unit test ``tb_vrf`` (cancel race at delays 0 to 5); bit-flip
       soak (``make test-soak``)
   * - 5
     - vfmv.f.s after a vfsqrt with a poisoned source committed at the head,
       so its hardware-error trap came after a younger store had left.
     - high
     - Scalar-returning instructions commit only after their sources are read
       and decoded.
     - commit unit test ``fof_sret_illegal``; top-level
       ``poison_fmv_store`` in both builds
   * - 6
     - The store buffer kept beat data until B. With 40 to 60 cycles of write
       latency, 16 beats carry 0.3 to 0.4 beats per cycle, below the 0.43
       AXPY needs.
     - high
     - Data is freed at the W handshake. The write tracker keeps address
       ranges and tags until B.
     - lsu unit test ``free_at_w``; AXPY target test ``axpy_int``
   * - 7
     - Three flop read ports on eight banks cost over 70,000 cells, too many
       to lay out the register file as one unit.
     - high
     - Each read port is its own copy of 1R1W macros behind the RAM wrapper,
       with writes broadcast.
     - make synth cell counts; make pnr of the register file (not yet run)
   * - 8
     - Running a segment load field by field across all segments wrote fields
       0 and 1 of later segments before a fault on field 2 of segment 5.
     - medium
     - Segment accesses run segment by segment, field by field, through
       per-field group accumulators.
     - top-level ``seg_fault_field3``, checked on Spike, waits for segment
       accesses (not yet built)
   * - 9
     - FP instructions responded at completion, so a fault behind an LMUL 8
       FP64 vfdiv waited hundreds of cycles for its trap report, and so did
       interrupts.
     - medium
     - FP instructions respond at commit. Flags follow in order, with a
       flags-pending output.
     - commit unit random tests (flags updates checked in order); trap
       latency with an older vfdiv needs the FPU (not yet built)
   * - 10
     - The fence ack waited for every instruction issued before the request,
       including a speculative vle32 the core could not commit before the
       fence completed. Deadlock.
     - medium
     - The fence request names the youngest older vector instruction, and
       younger ones are not waited for.
     - commit unit tests ``fence_young`` and ``fence_settle``; top-level
       ``fence_speculative_load``
   * - 11
     - A masked vfmacc.vv at SEW 32 needs vd, vs1, vs2 and v0 from one bank
       in one cycle, four reads on a three-port bank.
     - medium
     - The register file keeps a copy of v0 with its own mask read ports.
     - seq unit test ``masked_rate``
   * - 12
     - The scoreboard check, the oldest-first port grant and the array read
       fell in one 2.5 ns stage, about 31 gate levels.
     - medium
     - Pending bits clear at the write grant. Check and grant share one
       stage and the array read takes the next.
     - make synth-unit UNIT=pv_seq_flat (the sequencer alone meets with
       182 ps of slack on commit c07ddf6); make synth of the whole design on
       this RTL not yet run
   * - 13
     - A load whose earlier elements still wait for read data cannot report a
       fault on a later page within 40 cycles of the faulting response,
       because a precise trap needs those elements complete.
     - medium
     - None is possible without giving up precise traps. Both cases are
       measured, the second from the later of the response and the last
       earlier beat.
     - top-level ``trap_latency`` (first element) and ``trap_latency_page``
       (a faulting element that straddles or follows a page boundary while
       earlier beats are in flight)
   * - 14
     - The micro-TLB keeps no privilege or address-space context. An entry
       filled by a kernel vle32 on a supervisor page is hit by user code
       after a return to user mode, and a satp switch without a flush leaves
       the new process on the old process's pages.
     - high
     - The core flushes every entry, with no vector memory instruction in
       flight, after a change of satp, privilege, SUM or MXR and before the
       next vector instruction. A flush by ASID flushes everything.
     - lsu unit test ``shootdown``; rule in ``interface.rst``
   * - 15
     - A younger store translated its page and held the physical address in
       the store buffer behind an older load. A shootdown of that page was
       acknowledged, and the store's beats later went to a page the OS had
       given away.
     - high
     - The shootdown ack waits until every access translated before it has
       its last R beat or B response, or has been squashed. New misses are
       served meanwhile.
     - lsu unit test ``shootdown``; top-level ``sfence_store`` (squashed
       store only, because the core model shoots down with an empty window);
       ``dv/murphi`` message model
   * - 16
     - An interrupt inside vcpop.m or vfirst.m at SEW 8, LMUL 8 stopped it at
       vstart 256, and the re-issued instruction was illegal because these
       instructions require vstart zero. A poison trap on the second mask
       group had the same effect.
     - high
     - Scalar-returning instructions are never stopped by an interrupt, and
       their poison traps report vstart zero.
     - ``dv/murphi`` message model (a planted stop of vcpop.m is caught);
       top-level ``vcpop_irq`` in ``make test-directed``; poison traps with
       vstart 0 in ``make test-perm``
   * - 17
     - A fault-only-first load restarted at vstart 32 trapped when element 32
       faulted, although only element 0 may trap. The same happened with
       elements 0 to 31 masked off.
     - high
     - Only a fault at element 0 traps. A fault at any element k > 0 trims vl
       to k, whatever vstart and the mask are.
     - top-level ``fof_trim``, checked on Spike, waits until fault-only-first
       loads are enabled; ``dv/murphi`` message model
   * - 18
     - At LMUL 8 each AXPY store fills all 16 store-buffer beats, and the
       address pipeline cannot take the next iteration's x load until the
       store is fully in the buffer. Read use falls to about 71 percent.
     - high
     - Store addresses go into a separate 16-burst queue that serves the
       overlap check. Data entries are allocated when store data is read and
       freed at W, so the data buffer never blocks the address pipeline.
     - AXPY target test ``axpy_int``; lsu unit tests ``stream`` and
       ``stream_st``
   * - 19
     - The scrubber read a fixed copy of each word. A flip in the copy behind
       read port 2 was never scrubbed and later met a second flip, and the v0
       copy was never scrubbed at all.
     - medium
     - The scrubber visits every physical copy of every word, the v0 copy
       included. The simulation model keeps each copy separately.
     - vrf unit test ``tb_vrf`` (a flip in each of the five copies of both
       banks, v0 copy included, is scrubbed)
   * - 20
     - The AXPY loop at LMUL 8 takes four slots per iteration, so the
       eight-slot window holds only four loads. A load dispatches only once
       the load two iterations earlier has committed and completed. About 20
       cycles of completion, dispatch and address generation and 40 to 60
       cycles of read latency per four loads give about 22.6 cycles per
       16-beat load, or 71 percent of read cycles. The plan counted four
       outstanding loads as enough.
     - high
     - The window stays at eight. A dispatch queue of eight sits in front of
       it, and memory instructions generate addresses, translate and send
       reads from the queue into a 64-beat load data buffer (architecture,
       Memory run-ahead). The change was reviewed again, below.
     - ``axpy_fp32`` and its integer stand-in ``axpy_int`` in ``make
       test-top`` (90.3 and 90.2 percent, 70.3 percent before the change)

Review of the memory run-ahead change
-------------------------------------

One reviewer who had no part in the change read the requirements and the
revised plan. Both budgets were recomputed and hold: the AXPY store address
queue needs an iteration period of at least 35.4 cycles against 37.6 allowed,
and the chained case still ends at R15+18 with all eight undo entries in use.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - RA1
     - A load in the dispatch queue met its commit condition (all translated,
       all beats returned), committed and responded without a slot. A younger
       queued load then trapped, the squash emptied the queue, and the
       committed load's data was never written. A queued store likewise
       committed elements 0 to 63 and was then deleted by an interrupt.
     - high
     - Nothing commits outside the window. Loads, stores and store elements
       commit only while the instruction holds a slot, so the dispatch queue
       holds only uncommitted work.
     - replaced by the commit-in-queue change (CQ rows below), checker
       ``a_queued_commit`` (no scalar-returning instruction commits in the
       queue); commit unit tests; top-level ``ra_window_fault`` (two loads queued behind a window
       of committed FP instructions, the second faulting at element 0) and
       ``ra_store_irq`` (interrupt while a queued store waits for a TLB miss
       at element 64); ``dv/murphi`` pipeline model
   * - RA2
     - With the window full of committed but still running instructions
       (an LMUL 8 vfredosum and its consumers), a queued load whose element 16
       faulted during run-ahead could neither write elements 0 to 15 nor trap
       until a slot freed, about 500 cycles later.
     - high
     - The last free slot goes only to the dispatch-queue head when it is the
       oldest uncommitted instruction.
     - the rule failed (``ra_window_latency`` measured 610 cycles) and was
       replaced by the commit-in-queue change (CQ rows below)
   * - RA3
     - Four queued LMUL 8 loads reserved and received all 64 buffer beats and
       an interrupt squashed them. Space was freed only for beats still in
       flight, so the returned beats kept the buffer full and no read was
       ever sent again.
     - high
     - A squash frees every buffer position of the squashed loads at once.
       Squashed beats that arrive later are dropped without taking space.
     - top-level ``ldbuf_squash`` (interrupts while queued LMUL 8 loads
       hold buffer space, then an LMUL 8 load), ``reset_traffic`` and
       ``irq_long_access`` with interrupts; ``ra_irq_full_buffer`` (squash
       while queued loads hold all 64 beats, then LMUL 8 loads);
       ``dv/murphi`` pipeline model

Review of the commit-in-queue change
------------------------------------

``ra_window_latency`` measured 610 cycles against the 40-cycle trap limit.
The last-slot rule of RA2 gave the last slot to an arithmetic instruction,
which committed at once, so eight committed instructions that still ran
filled the window ahead of the faulting queued load. The commit point now
moves over the window and the dispatch queue alike (architecture, Commit and
responses). One reviewer who had no part in the change read the requirements
and the revised plan. The trap report from the dispatch queue was
recomputed at about 6 cycles after the fault is known, and the chained
budget keeps its two cycles of slack on the commit-to-AW path.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - CQ1
     - A vsse32 (4 KiB stride, vl 16) traps at element 5 in the dispatch
       queue after run-ahead has translated elements 6 to 15. Their store
       address entries never commit or get B, and block every later
       overlapping load and every fence. A trimmed fault-only-first load
       likewise leaves beats past the cut in its buffer reservation.
     - high
     - A trap, stop or fault-only-first trim releases the instruction's own
       run-ahead work past its cut point as a squash does: translations and
       store address entries dropped, reads discarded, reservation returned,
       the last burst cut to the committed bytes.
     - top-level ``cq_store_trap_release``, ``cq_fof_trim_release`` and
       ``cq_fof_queue``
   * - CQ2
     - A vlseg4e32 faulting on field 2 of segment 2 wrote fields 0 and 1 of
       segment 2 when it trapped in the window, but not when it trapped in
       the dispatch queue. A vsseg8e64 whose segment straddles a page could
       send AW for a beat whose data was never sent.
     - high
     - The cut point is the fault in the access's own order, segment-major
       with the fields before the faulting field, wherever the trap is
       taken.
     - top-level ``cq_seg_fault_queue``, ``cq_seg_store_page``,
       ``cq_seg_store_trap`` and ``cq_seg_store_straddle`` (traps in the
       queue, each also with ``+trap_latency_max=40``)
   * - CQ3
     - A committed vse32 at the dispatch-queue head, behind about 600 cycles
       of committed FP work, sent its AWs at commit and read its data only
       when it got a slot, holding the W channel for 600 cycles.
     - medium
     - AW goes out once the burst's elements have committed and its first
       beat is packed, so a store still in the queue sends no AW.
     - top-level ``cq_store_aw_order`` and ``chain_fp32``
   * - CQ4
     - Two cases still exceed 40 cycles: a vmv.x.s in the dispatch queue
       ahead of a load that faults at element 16, and a faulting load whose
       earlier elements cannot be read because committed LMUL 8 loads in the
       queue hold the whole buffer.
     - medium
     - No fix. A younger trap is precise only once every older instruction
       is known not to trap, and earlier elements must be read without
       error before a later fault is reported. Both delays are bounded by
       the older committed work.
     - top-level ``cq_scalar_ahead`` and ``cq_ldbuf_full``, with their
       figures in the known issues
   * - CQ5
     - A load trapping in the dispatch queue at element 16 sent its response
       at t but wrote elements 0 to 15 about 600 cycles later, after younger
       handler instructions retired, so a per-instruction register check
       could not find or attribute those writes.
     - medium
     - Everything ordered after the trap sees elements 0 to vstart-1. The
       unit raises ``trim_end_valid`` with the tag once the trimmed
       instruction's writes are out, and the testbench checks registers and
       memory there.
     - top-level ``cq_handler_reads`` and ``cq_trim_restart_irq``; commit
       unit tests check the order of the end events
   * - QS1
     - A vle32.v that holds its slot faults on its first request while the
       translation of a later request is still outstanding. Its trap is
       reported by load write-back at its end token, which waits for that
       translation, so with a slow second MMU response the report comes
       later than 40 cycles after the faulting response.
     - high
     - Commit takes the trap of a load or store in its slot from the queued
       status, as for the dispatch queue, before the access completes. The
       slot is not squashed. It commits with the response and writes or
       sends its elements below vstart behind it, with its end event at its
       slot release. Read errors in the slot are taken from the queued
       status in the same way, since every read request carries the element
       that an error of each beat traps at.
     - top-level ``trap_latency_slow_page``, ``trap_latency_seg_store``,
       ``trap_latency_seg_load``, ``cq_seg_error_waw``,
       ``slot_read_error_forms`` and ``slot_read_error_mask_e64``; commit
       unit test ``slot_read_error`` and load-store unit test
       ``read_error_forms``; the commit unit's random tests count these traps
   * - QS2
     - A squashed load's AXI read burst returns SLVERR after its memory id
       has been handed to a new load, which would then trap or be trimmed
       without an error of its own.
     - high
     - Not a fault of the design. The AXI read tracker marks a burst dead on
       the squash of its id and drops its beats and its error, and dispatch
       clears the id's error state. The architecture note now says so.
     - checked in the AXI read tracker; no directed test yet, listed in the
       known issues
   * - QS3
     - A store cut in the dispatch queue could send the bytes of its cut
       segment or element if its last beats were packed before the cut
       reached the packer.
     - high
     - Not a fault of the design. The packer packs a piece only below the
       store's front, which the end record of the stop sets at the cut
       before the store takes its slot. The architecture note now says so.
     - top-level ``cq_irq_queued_store`` (segment store and page-straddling
       element lines, memory checked at the end event)
   * - QS4
     - A load that meets a read error in the dispatch queue traps once its
       end token has left the issue stage, which can wait for the
       translation of a later request, so the report is not bounded by 40
       cycles after the failing beat.
     - medium
     - A queued load traps as soon as its read error is known with its
       element, without waiting for its end token. The issue stage drops
       the requests behind the error, as behind a fault.
     - top-level ``cq_read_error_slow_page``
   * - QS5
     - A segment load stopped in the queue meets a read error in a beat past
       its cut. The documents leave open whether it traps with cause 5,
       is trimmed (fault-only-first) or retires as interrupted.
     - medium
     - Decided as the RTL does it for every segment load stopped in the
       queue, unit-stride, strided and indexed alike. Reads sent before the
       stop lie below the request that the stop falls before, so an error
       can only lie in the segment of the cut. The queue status takes the
       read error ahead of the stop, and the load traps at that segment
       with cause 5 and the tval of the failing element. Load write-back
       clips at the cut, so no field of that segment is written. RVV 1.0
       leaves the partial writing of a faulting segment to the
       implementation. The interface specification (Interrupt request,
       Traps) now says so.
     - documents only, read from the queue status and the load write-back
       and segment clip logic
   * - QS6
     - The architecture note gave the queued commit and trap conditions at
       the end token, while the change records the end of a faulting or
       stopped access ahead of it.
     - low
     - The note now defines the end of an access as the end record or the
       end token, whichever comes first.
     - documents only
   * - SR1
     - A committed LMUL 8 vfdiv.vv holds the window head for several hundred
       cycles. Four vle32.v behind it trap in their slots from the queued
       status, so four end marks wait for slot releases that the divide
       holds back. A fifth load then traps on a read error and waits in the
       respond state for room in the end-event queue, while every late slot
       was held for the whole trap sequence, so the sequence never ended.
     - high
     - Late slots are held only while a trap response is offered, which is
       the only time the trapping slot is late before its mark is pushed.
     - top-level ``late_mark_full`` runs the sequence, but the shared trap
       handler reads vstart, which waits for each end event, so the four
       marks are never open at once. The fix rests on reasoning, listed in
       the known issues.
   * - SR2
     - The core issues a vse32.v and, in the same cycle, raises a fence that
       names it. The fence looks for the tag in the issue queue registers,
       which do not yet hold it, and acknowledges once older work drains,
       before the store is written.
     - medium
     - The fence searches the issue queue again in the second cycle of the
       request, so a named instruction accepted in the first cycle is waited
       for like any other in the issue queue.
     - commit unit test ``fence_accept`` and the checker assertion
       ``a_fence_named_retired``; ``fence_accept_store`` and
       ``fence_owed_response`` in ``make test-directed`` and
       ``make test-top-e``
   * - SR3
     - A vmul.vv with tag 0 responds and keeps running in its slot, and the
       core gives tag 0 to a vsetvli issued after a slow vadd.vv. A fence
       naming tag 0 once the vsetvli has retired finds the multiply's slot,
       waits only for slots no younger than it and is acknowledged while the
       vadd.vv still runs. With a vadd.vv as the new holder in a lower slot
       than the multiply, the search keeps the higher slot and misses the new
       holder itself.
     - medium
     - The dispatch of an instruction marks every earlier holder of its tag,
       by slot in the window and by memory id in the dispatch queue, and the
       id passes its mark to its slot when it enters. A marked slot is never
       taken for the named instruction, so at most one slot matches. The mark
       is set at dispatch, not at acceptance, because until dispatch the new
       holder is found in the issue queue, which wins.
     - commit unit test ``fence_tag_reuse`` (vsetvli, lower slot, multiply
       still in the dispatch queue) and the checker assertion
       ``a_slot_tag_unique``
   * - SR4
     - A fence naming an instruction that has retired and left its slot
       waits for every retirement response still owed, all of them younger,
       in the response register and in the response queue. A core that holds
       younger responses back until the ack deadlocks.
     - medium
     - With the tag found nowhere, the fence waits for no response-queue
       entry, and in the response register only for the named tag. Slots and
       queued ids are still all waited for. The response queue is left out as
       well as the response register, because a second younger response can
       wait behind the held one.
     - commit unit test ``fence_young_rsp`` (one and two younger responses
       held, named instruction gone or still in its slot)
   * - SR5
     - The checker assertion ``a_fence_named_retired`` follows the named tag
       through the issue queue and the response queue only, so an ack while
       the named response waits in the response register is not reported.
     - low
     - The assertion follows the response register too, until the response
       is transferred.
     - ``fence_rsp_held`` with the response-register wait taken out of the
       ack, which the assertion reports, and top-level ``fence_owed_response``
       with ``+fence_named_hold``
   * - SR6
     - ``fence_ack_o`` and ``rsp_valid_o`` are decoded from registers with a
       synchronous reset, so they stay high in the first cycle of a reset
       raised while a fence is ready or a response is offered. The interface
       requires every ack and valid to be low while ``rst_i`` is high.
     - low
     - Both outputs are gated with ``rst_i``. The checker asserts the rule
       with no disable.
     - commit unit test ``reset_ack`` and the checker assertion
       ``a_reset_quiet``
   * - SR7
     - A vle8.v at LMUL 8 across a page, with slow MMU answers, is the
       oldest uncommitted instruction in its slot and meets SLVERR on its
       first beat. It traps from the queued status about 9 cycles later and
       keeps its slot, but it goes on asking for translations and reads of
       elements 1 to 511 in the trap handler's context, and its slot
       release and end event wait for them. A good answer for a page that
       the program has unmapped is then cached, and a later load of that
       page retires without its page fault.
     - medium
     - Address generation and the issue stage end the access at a read
       error as at a fault, from the cycle in which the queued status holds
       the error. Requests that the micro-TLB has already taken are listed
       in the known issues.
     - memory path test ``read_error_drop``; top-level
       ``memsegmentcorner`` seed 3 in ``make test-top-mem_segment``
   * - SR8
     - A committed vse32.v waits in the issue queue and the core holds back
       the retirement response of an older vadd.vv. The core raises a fence
       naming the vle32.v it issues in the same cycle, and a kill removes
       that load as it is accepted. The fence finds the tag nowhere, takes
       it as retired and waits neither for the store nor for the held
       response, so the ack comes before the store is dispatched.
     - medium
     - The issue unit reports an instruction that is accepted and killed in
       one cycle, with its tag. The fence registers whether that tag is the
       named one and, if so, waits in the second cycle for the whole issue
       queue and every owed retirement response, slot and queued id.
     - commit unit test ``fence_kill_accept`` (the kill names the accepted
       instruction or an older uncommitted one), the checker assertion
       ``a_fence_killed_older``, and top-level ``fence_kill_accept`` in
       ``make test-directed`` and ``make test-top-e``
   * - SR9
     - A load whose AR is held by ARREADY low, a store whose AW or W is held,
       a translation request held by the MMU or a shootdown in its ack cycle
       meets a reset. ``m_axi_arvalid_o``, ``m_axi_awvalid_o``,
       ``m_axi_wvalid_o``, ``mmu_req_valid_o`` and ``sfence_ack_o`` come
       from registers with a synchronous reset, so they stay high in the
       first cycle of the reset. ``err_irq_o`` does the same on both builds
       while the error log holds a record that raises it.
     - low
     - Each of these outputs is gated with ``rst_i`` at the output of its
       unit (``pv_axi``, ``pv_xlate``, ``pv_errlog``). Checkers bound to
       ``pv_vpu_a`` and ``pv_vpu_e`` assert the rule on every valid, ready,
       ack and request output of the build with no disable, and the unit
       checkers assert it on their own outputs.
     - top-level ``reset_outputs``, and the checker assertions
       ``a_reset_quiet``, which fail without the gates in the mid-traffic
       resets of ``reset_traffic`` (``make test-directed``), of the short
       list (``make test-top``) and of the error-log unit test (``make
       test-vrf``)
   * - SR10
     - A vse32.v retires and the core raises a fence that names it. A younger
       vadd.vv commits and a younger vle32.v takes a page fault, or a younger
       instruction is interrupted, and the core holds the younger retirement
       responses until the ack, as the interface allows. The ack waited for
       the end of the trap sequence, which waits for the core to take the
       trap response behind the held ones. With the trap taken before the
       request and the store gone from its slot, the fence also waited for
       the trapping slot, which settles only once its response is loaded.
       With the store retired in the dispatch queue behind a full window
       and the load faulting there, the store could not take its slot,
       because window entry was held for the whole trap sequence. A younger
       store that faulted in the dispatch queue, or committed there behind
       younger slots that the held responses keep, could not send its
       writes, and the fence waited until no write was outstanding.
       Deadlock on both builds.
     - high
     - The ack no longer waits for the trap sequence. A trap at the named
       instruction or an older one holds it through the response-queue and
       response-register waits. A named instruction held nowhere makes the
       fence wait only for committed slots and queued ids. The fence keeps
       the tags that the sequence removes without a response, including
       those the issue unit accepts and drops during its flush, which it now
       reports, and a fence that names one of them waits for everything
       dispatched. Committed queued instructions older than the trap take
       their slots from the cycle after the squash, and a kept trapping
       access waits for the end of the sequence. The fence waits only for
       released write bursts, which covers every burst of a waited store
       once it has completed.
     - commit unit tests ``fence_young_trap`` and ``fence_young_irq`` (event
       before and after the request, store in its slot or gone),
       ``fence_older_trap``, ``fence_young_queue`` and
       ``fence_young_writes``; the checker assertions
       ``a_fence_dead_older`` and ``a_enter_in_trap``; top-level
       ``fence_queue_store`` and ``fence_younger_store`` in ``make
       test-directed`` and ``make test-top-e``
