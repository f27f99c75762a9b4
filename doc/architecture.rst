Pilcomayo-VPU microarchitecture
===============================

Pilcomayo-VPU issues vector instructions in order and chains them. Each
instruction waits in a four-entry queue until the core commits it, then takes
a slot in an eight-entry in-flight window and goes to one of six functional
units: ALU, MUL/DIV, FPU, PERM, LOAD and STORE. A unit works on one element
group per cycle and writes each group back as soon as it is done, so a
consumer starts on its producer's first group. Only memory instructions,
scalar-returning instructions and illegal instructions can trap. Traps stay
precise without register renaming because the unit has its own commit point
and an undo log of register writes made in the shadow of an uncommitted
instruction.

Units
-----

==============  =================================================================
module          job
==============  =================================================================
pv_issue        speculative queue of 4, pre-decode, vtype-dependent legality at
                dispatch, vsetvl family, vector and custom CSRs
pv_seq          window ring of 8, per-unit queues, pending-read and pending-write
                masks per element group, operand and write-back arbitration
pv_vrf          4 lane slices of 2 banks, SECDED with poison, v0 mask copy, clear
                walk, ECC write-back, scrubber
pv_errlog       error record FIFO, overflow count, error interrupt
pv_alu          integer and fixed-point lanes with spread and compact networks
pv_lsu          address pipeline, load reassembly and write-back, store packing
pv_xlate        16-entry micro-TLB, MMU requests, shootdown
pv_axi          read and write trackers, store address queue and data buffer
pv_commit       commit, responses, traps and interrupts, undo log, fence
==============  =================================================================

Units are connected through SystemVerilog interfaces (``rtl/if``). The
package ``pv_pkg`` selects the build: PV-A by default, PV-E with
``PV_BUILD_E`` and the VLEN 128 formal build with ``PV_BUILD_F``.

Unit interfaces
---------------

Each boundary is one SystemVerilog interface in ``rtl/if``. The rules below
are what the unit testbenches hold each side to.

======================================  ==================================================
interface                               between
======================================  ==================================================
pv_dispatch_if                          issue to sequencer, watched by commit
pv_fu_if                                sequencer to one functional unit
pv_opreq_if                             one functional unit to the sequencer's read ports
pv_wb_if                                one functional unit to the sequencer's write ports
pv_cpl_if                               one functional unit to sequencer and commit
pv_ctl_if                               commit to every unit (window, squash, stop)
pv_issue_ctl_if                         commit and issue
pv_vrf_rd_if, pv_vrf_wr_if, pv_mask_if  sequencer to register file
pv_undo_if                              sequencer, register file and commit
pv_memctl_if                            load-store unit, AXI interface and commit
pv_xlate_if, pv_mem_if, pv_sdrain_if    load-store unit, translation and AXI interface
pv_csr_if                               issue to each CSR owner
pv_err_if                               each error source to the error log
======================================  ==================================================

- Dispatch. A transfer with ``valid`` and ``ready`` is a dispatch. The uop
  carries vtype, vl, vstart and vxrm bound at dispatch and the register
  ranges the scoreboard needs. vsetvl-family instructions, CSR accesses and
  dispatch-time interrupt stops take no slot and carry their scalar result.
  An illegal instruction takes a slot, goes to no unit and traps at the commit
  point.
- Unit handoff. Each unit gets its instructions in program order. Loads and
  stores leave separate queues, and the load-store unit takes them oldest slot
  first.
- Operand reads. A request names up to three groups and a run of mask bits
  from element ``req_mask_elem``. It is granted whole or not at all in the
  request cycle, and the data arrives exactly two cycles after the grant.
  ``req_last`` clears the slot's pending-read bit of that group.
- Write-back. A request holds until granted. A grant needs no older pending
  write or read on the group, a free bank write port and, for a slot that is
  not the oldest uncommitted one, a free undo entry. Disabled byte enables
  keep the old bytes. ``last`` clears the slot's pending-write bit.
- Completion. Each slot gets exactly one completion, after its last write has
  been granted. A load or store reports a trap at element k only when every
  element below k is complete, written for a load and translated for a store.
  Masked-off elements count as complete.
- Squash. ``squash_valid`` pulses once with a mask of the trapping or stopped
  slot and every younger one. Every unit drops their work at once. Commit
  waits three cycles for granted writes to land, then restores the undo log
  youngest first through the sequencer, whose write arbiter gives restores
  top priority.
- Register file timing. The sequencer presents reads and writes in the cycle
  after their grant. A read presented in cycle t returns corrected data in
  t+1 and sees every write presented in t-1 or earlier. A logged write's old
  codewords reach the undo log within two cycles.
- Store release. The load-store unit reports how many leading elements of the
  oldest store are translated. Commit releases them once that store is the
  oldest uncommitted instruction, and releases every element of a slot that
  has committed in full. Store-buffer entries latch their release because a
  slot can be reused after it completes.
- Shootdown drain. Translation pulses ``req`` when it stops using old
  entries. The load-store unit and then the AXI interface answer once every
  access they held at the pulse has finished or been squashed.

Element groups, lanes and banks
-------------------------------

An element group is DLEN bits: 256 in PV-A (four 64-bit lanes) and 64 in PV-E
(two 32-bit lanes). Group ``g`` of a register group holds its bytes ``g *
DLEN/8`` upward, and lane ``l`` holds the lane-width slice at byte ``l *
LANE_W/8`` of the group. Unit-stride data therefore maps straight onto groups.
A PV-A register holds two groups and PV-E four. We number groups across the
register file, ``grp = 32 * reg + group``, 64 in PV-A and 128 in PV-E.

Each lane slice has two banks. Bank ``grp[0]`` holds the group, so
consecutive groups alternate banks and every group read uses the same bank in
all lanes. A bank has three read ports and one write port. A word is stored
as a codeword of data, a poison bit and SECDED check bits (73 bits for 64-bit
words, 40 for 32-bit words). Each read port reads its own copy of the array,
built from 1R1W register-file macros for layout, and writes go to every copy.
A further copy serves the write pipeline, which reads the old word to merge
byte-enabled writes and to capture undo entries.

The register file also keeps a copy of v0 as codewords with one mask read
port per functional unit, so mask reads never take a bank port.

Dispatch and the window
-----------------------

The issue queue releases its head once the core has committed it. At that
point the instruction binds vtype, vl, vstart and vxrm from the dispatch-time
copies, and the vtype-dependent checks run. A vsetvl-family instruction
updates the dispatch-time vtype and vl and sends its new vl to the core as an
early result. It takes no window slot, and neither does a CSR access, which
waits for an empty window. Dispatch holds behind a fault-only-first load until
its final vl is known.

Slots are allocated from a ring in program order, so an instruction's age is
its distance from the ring head. An illegal instruction takes a slot and goes
to no unit. It traps when it reaches the commit point.

Scoreboard and chaining
-----------------------

Every slot has a pending-write and a pending-read mask over all element
groups. Both are set at dispatch from the instruction's register ranges.
Before a unit reads group ``g`` the sequencer checks that no older slot has
``g`` pending for write, and before it writes ``g`` that no older slot has
``g`` pending for read or write. v0 is treated like any other register.

A bit clears at the instruction's last read or last write of that group, or at
completion. A compare that fills one mask group from many element groups
therefore keeps the bit until the final write. The pending-write bit clears
at the write grant, one cycle before the VRF sees the write, so a consumer
checks and is granted in the next cycle and reads the array in the cycle
after the write. There is no bypass network.

Operand requests name up to three groups and a run of mask bits. They are
granted whole or not at all, oldest slot first, and a request that is not
granted holds no port. Data returns exactly two cycles after the grant.
Fixed-latency units reserve write-back queue space before they request
operands, so no stall has to cross a pipeline.

Commit and responses
--------------------

An instruction commits once the core has committed it, every older
instruction has committed and it can no longer trap:

- arithmetic, permute and vsetvl-family instructions at once,
- scalar-returning instructions once their sources have been read and decoded,
- loads once every element is translated and every beat has returned without
  error,
- stores element by element once they are the oldest uncommitted instruction.
  Each element commits when it is translated without fault, and the store
  buffer sends only committed elements.

Several instructions commit in one cycle. Retirement responses leave in
program order. FP instructions respond at commit and send their flags later,
in order.

Traps, interrupts and the undo log
----------------------------------

A write by an instruction that is not the oldest uncommitted one first saves
the old group, check bits included, in the undo log. The log holds eight
groups. A writer that needs an entry when none is free waits. An entry is
freed when its writer becomes the oldest uncommitted instruction or commits.

When the oldest uncommitted instruction traps, commit holds dispatch, flushes
the issue queue and squashes that slot and every younger one in every unit.
Three cycles later, once writes already granted have landed, it restores the
undo entries of squashed writers youngest first, reloads the dispatch-time
vtype, vl and vstart from the architectural copies and sends the trap
response.

An interrupt request stops the oldest uncommitted load or store at its next
element-group boundary. A load stops issuing requests and waits for those
already issued. It then completes as if it had trapped at the first element
not completed, with status interrupted. Scalar-returning instructions finish
first and are never stopped.

Memory path
-----------

``pv_lsu`` takes loads and stores in program order into one address pipeline.
It generates element addresses and cuts them into beat-aligned requests of one
to four 32-byte beats that never cross a 4 KiB page. Each request is
translated once. Unit-stride and whole-register accesses issue full bursts,
and strided accesses coalesce consecutive elements of one beat. A strided
store whose elements overlap (a stride smaller than the element, zero
included) sends every element on its own, because each element is a separate
write in program order. Load data is
reassembled across misaligned beats in a two-beat window and written back
group by group.

``pv_xlate`` answers from a 16-entry fully associative micro-TLB with 4 KiB,
2 MiB and 1 GiB entries. Read and write permission are learned separately
from successful MMU responses. Faulting responses are never cached.

``pv_axi`` uses one read ID and one write ID, so its trackers are FIFOs of 16
bursts. Store addresses go into a 16-burst address queue that also feeds the
overlap check, and store data goes into a 16-beat buffer that is allocated
when the data is read from the register file and freed at the W handshake.
This keeps a long write latency from limiting reads, and keeps the data
buffer from stalling the address pipeline. A load whose bytes overlap a store
burst waiting for its B response waits for that response.

Budgets
-------

These are the targets of the requirements, with the cycle plan that meets
them.

Chained vle32, vfmacc.vv and vse32 at LMUL 8, vl 128, fixed 60-cycle latency,
no backpressure. Load beat g arrives at cycle Rg.

===============================================  ===============
step                                             cycle
===============================================  ===============
beat aligned and granted, written to the bank     Rg+1, Rg+2
vfmacc granted, array read, ECC decode           Rg+2 to Rg+4
FMA stages, write-back                           Rg+5 to Rg+9
vse reads group g, packs into the store buffer   Rg+10 to Rg+12
load, vfmacc and vse commit together             R15+2
first AW and W                                   R15+3
last W beat                                      R15+18
===============================================  ===============

The target is 20 cycles from the last read beat to the last write beat.

FP32 AXPY over 64 KiB with 40 to 60 cycles of read latency must keep the read
channel carrying data in at least 85 percent of cycles. Two iterations of the
LMUL 8 loop fit in the window because vsetvli takes no slot, and the early vl
result lets the core's pointer arithmetic run ahead of older loads. The
integrated design shows that this is not enough: with four loads in flight
the read channel is busy about 71 percent of cycles (design review row 20).

From a faulting translation response to the trap response takes at most 40
cycles: fault recorded at +2, trap selected at +3, squash and up to eight
restores by about +12, response by about +15. When earlier elements of the
same load still wait for read data, the trap cannot be reported before the
last of those beats, and the 40 cycles count from the later of the two.

Synthesis
~~~~~~~~~

``make synth`` runs the stock OpenROAD flow's synthesis of the full-size PV-A
on ASAP7 and times the netlist at the slow corner with 2,500 ps on ``clk_i``.
Every other port has 1,000 ps of input or output delay. The register-file
arrays are built from 64 ``fakeregfile_32x46`` macros, two per 73-bit array.
Timing is read before placement, with ideal clocks and no wires, and paths
from ``rst_i`` are left untimed until its tree is buffered.

The first run was made before the arrays went to macros and before the
arbiters changed, so its register file is 475,000 cells of flops. The slack
column is the worst slack of paths that end in the unit.

================  ==========  ============  ===============
unit              cells       area (um2)    worst slack (ps)
================  ==========  ============  ===============
u_alu             66,379      7,659         -624
u_axi             46,815      6,388         met
u_commit          50,886      6,386         -258
u_errlog          4,912       670           met
u_fpu_absent      500         36            met
u_issue           9,483       1,183         met
u_lsu             124,029     16,415        -761
u_mul_absent      500         36            met
u_perm_absent     500         36            met
u_seq             125,267     13,621        -665
u_vrf             474,757     65,652        met
u_xlate           17,581      2,530         met
total             921,609                   -761
================  ==========  ============  ===============

The worst slack is -761 ps, with a total negative slack of -470 ns. Every
failing path but six starts at the load-store unit's operand request, runs
through the sequencer's read port grant (about 1.7 ns of the 3.25 ns path) and
ends in the load-store unit, the sequencer's pending-read bits or the ALU's
instruction register. ALU stage 1 meets timing with 547 ps of slack, and the
issue unit and the write grant have no failing path.

The sequencer's arbiters place each request at its slot's age instead of
rotating requests by the head pointer, and the read grant chain is evaluated
in blocks of two positions for every port count an older block can leave.
Grants are the same as before in every cycle, and no latency has changed.

Clock
-----

The clock is 400 MHz on ASAP7 at the slow corner (2.5 ns). A pipeline stage
holds at most one 64-bit add with its muxes.
