Pilcomayo-VPU microarchitecture
===============================

Pilcomayo-VPU issues vector instructions in order and chains them. Each
instruction waits in a four-entry queue until the core commits it, then in an
eight-entry dispatch queue until it takes a slot in an eight-entry in-flight
window, and goes to one of six functional units: ALU, MUL/DIV, FPU, PERM,
LOAD and STORE. Memory instructions start their address generation from the
dispatch queue, ahead of their slot. A unit works on one element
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
pv_seq          dispatch queue of 8, window ring of 8, per-unit queues,
                pending-read and pending-write masks per element group, operand
                and write-back arbitration
pv_vrf          4 lane slices of 2 banks, SECDED with poison, v0 mask copy, clear
                walk, ECC write-back, scrubber
pv_errlog       error record FIFO, overflow count, error interrupt
pv_alu          integer and fixed-point lanes with spread and compact networks
pv_mul          split multiplier lanes, iterative divider lanes, vsmul, in-order
                write-back queue
pv_perm         slides, gathers, compress, reductions, mask scans and scalar moves
                through one cross-lane network
pv_fpu          FP32 and FP64 lanes: fused multiply-add, compares, sign
                injection, classify, merge and moves
pv_lsu          address pipeline, load reassembly and write-back, store packing
pv_xlate        16-entry micro-TLB, MMU requests, shootdown (PV-A)
pv_axi          read and write trackers, 64-beat load data buffer, store address
                queue and data buffer (PV-A)
pv_range        TCM window and four range regions with their CSRs (PV-E)
pv_tcm          one-beat TCM requests, response queue, store queue and data
                buffer (PV-E)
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
pv_dispatch_if                          issue to the dispatch queue, watched by commit
pv_enter_if                             dispatch-queue head taking its slot, to commit
pv_mdisp_if                             memory instructions at dispatch, to load-store
pv_fu_if                                sequencer to one functional unit
pv_opreq_if                             one functional unit to the sequencer's read ports
pv_wb_if                                one functional unit to the sequencer's write ports
pv_cpl_if                               one functional unit to sequencer and commit
pv_ctl_if                               commit to every unit (window, squash, stop)
pv_issue_ctl_if                         commit and issue
pv_vrf_rd_if, pv_vrf_wr_if, pv_mask_if  sequencer to register file
pv_undo_if                              sequencer, register file and commit
pv_memctl_if                            load-store unit, AXI or TCM interface and commit
pv_xlate_if, pv_mem_if, pv_sdrain_if    load-store unit, translation or range checks, memory side
pv_csr_if                               issue to each CSR owner
pv_err_if                               each error source to the error log
======================================  ==================================================

- Dispatch. A transfer with ``valid`` and ``ready`` is a dispatch. The uop
  carries vtype, vl, vstart and vxrm bound at dispatch and the register
  ranges the scoreboard needs. vsetvl-family instructions, CSR accesses and
  dispatch-time interrupt stops take no slot and no queue entry and carry
  their scalar result. A memory instruction is handed to the load-store unit
  on ``pv_mdisp_if`` in the same cycle, and dispatch waits while that unit is
  not ready.
- Window entry. ``pv_enter_if`` carries the dispatch-queue head as it takes
  its slot, at most one per cycle and never in a squash cycle.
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
- Issue queue state. The issue unit shows commit the tag of every queue
  entry, the head pointer and the count, all straight from its registers,
  for the fence.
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

ECC repair
----------

Every reader decodes its own copy. Each bank has one repair entry per read
port, one for the write-merge path and its scrub reads, and one for mask
reads of each word of the v0 copy. An entry that finds a word in error logs
one record and writes the word back through the array write stage, which
writes every copy.
We write back a corrected word clean and an uncorrectable word as a poisoned
codeword. Later readers on any port then see poison, and no reader logs the
error again.

- A write-back takes the first cycle with no write in stage 2.
- Any write or undo restore of the row presented between the read and the
  write-back cancels the write-back, because the stored word may be stale.
  The record is still logged.
- While an entry holds an error, the same error found again in the same copy
  is not logged again. An error of another copy of a word that waits for its
  write-back is logged, and the waiting entry's write-back serves both.
- An undo restore stores a saved word with a double error as poison, so
  readers of the restored word do not log it again.
- Record fields follow the error log CSRs. A mask read record has copy field 3
  and copy number 4 in ``pverradr``.

Mask reads stay off the bank ports. In the cycle a mask port answers, its
bank checks each v0 word the answer used that came from the v0 copy itself
rather than from the write pipeline. Every word in error takes its own
entry, so errors in several words of one bank are logged from the same
cycle. Correctable words are logged and repaired on the same path as
uncorrectable ones. The check sits beside the mask response and ends at the
entry registers, so the mask port timing is unchanged. A v0 scrub read
that finds the same word in the same cycle takes it instead, to avoid a
second record.

Dispatch and the window
-----------------------

The issue queue releases its head once the core has committed it. At that
point the instruction binds vtype, vl, vstart and vxrm from the dispatch-time
copies, and the vtype-dependent checks run. A vsetvl-family instruction
updates the dispatch-time vtype and vl and sends its new vl to the core as an
early result. It takes no queue entry and no window slot, and neither does a
CSR access, which waits until the dispatch queue and the window are empty.
Dispatch holds behind a fault-only-first load until its final vl is known.

Dispatched instructions wait in program order in the dispatch queue. The
queue head takes a window slot when one is free, one instruction per cycle.
Entry is held in the cycle in which a trap is found at a queued instruction
and in the squash cycle, so that the queue the squash cuts is the one it was
worked out for. Later in the trap sequence the instructions still queued are
older than the trap and committed, and they enter as usual (see Traps,
interrupts and the undo log).

Slots are allocated from a ring in program order, so an instruction's age is
its distance from the ring head. Every queued or slotted instruction also has
a memory id, the ring pointer with its wrap bit, which it gets at dispatch.
Ids run on from the window tail through the dispatch queue, so the low bits of
an id are the slot the instruction takes later, and at most 16 ids are live.
The memory path keys all its per-instruction state by id. An illegal
instruction takes a slot and goes to no unit. It traps when it reaches the
commit point.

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

Unit requests and write-back
----------------------------

Every unit presents its operand request and its write request from
registers. The ALU, MUL, FPU and PERM build their front end and back end from
shared blocks in ``rtl/common``, and one bound checker
(``pv_common_unit_chk``) holds all four to the port rules above. The permute
unit keeps its own walker, which counts destination and source groups in
two nested loops, and shares the other two blocks.

- ``pv_common_walker`` keeps the instruction being walked, one decoded
  instruction behind it and the step counter. Ready to the sequencer never
  depends on a grant.
- ``pv_common_opreq`` is the request stage. It holds one step with its
  request, and the sequencer sees only these registers. When the held step is
  granted, or the stage is empty, it loads the next step, which the unit has
  already prepared from the walker's registers (register groups, last-read
  flags, mask position). The grant only selects between the held request and
  the prepared one. A step with nothing to read passes the stage without a
  request.
- ``pv_common_wbq`` is the write-back queue. A step that writes or ends its
  instruction reserves an entry as it enters the request stage, so the
  pipeline behind the grant never stalls. Results fill their entries by
  index, and entries leave in reservation order through a head register that
  drives the write request. An entry filled while the head register is free
  goes straight into it. A squash marks the entries of squashed slots as
  filled without a write, so a step killed in flight leaves no hole.

The blocks differ only by parameters: queue depth, the number of fill ports
(two in the MUL, for the multiplier and the divider), the flag width (vxsat or
fflags), whether flags gather in the queue (MUL) or in the unit, and whether a
completion carries a scalar result (PERM). The stage adds one cycle in front
of an instruction's first request, and steps still issue one per cycle. A
result requests the write port in the cycle after it enters an empty queue.

The load-store unit holds its reads in three ``pv_common_opreq`` stages
(``pv_lsu_opreq``): mask and index reads of loads on the load port, mask and
index reads of stores on the store port, and store data reads, field groups
of segment stores included, on the store port too. The store port presents
the store data register whenever it holds a read and the other register
otherwise, so the port is driven by registers and a register select. A
younger mask or index read waiting for its grant therefore never holds back
the data read of an older store, which would deadlock when that store's
completion is what frees the younger read's source (a mask in v0 that an
instruction between the two is about to overwrite). A source moves on to its
next read when its read is taken into a stage, not when it is granted.

- Every read taken comes back to its source as one event, RD_LAT cycles after
  it leaves the stage, whether it was granted or dropped there by a squash of
  its memory id. The event carries the read's kind, memory id and group, and
  has data only when the read was granted and its id is still alive. The
  sources count their reads in flight from take to event, so the counts stay
  exact across squashes.
- The store packer's group queue holds six groups, because a store data read
  is counted for four cycles (take, grant, array read, decode) at one read
  per cycle.
- The load's write request is the head of a three-entry queue in load
  write-back. A beat that finds the load data buffer empty is aligned and
  written into that queue in the cycle it arrives on R, so the request is
  presented from a register one cycle after the beat, as the chained budget
  needs. The third entry lets a stream of beats go on past one refused write
  grant.

Commit and responses
--------------------

An instruction commits once the core has committed it, every older
instruction has committed and it can no longer trap. The commit unit keeps
the window slots and the state that queued instructions carry under their
memory ids in ``pv_commit_slot``, and every dispatched instruction in program
order until its retirement response in ``pv_commit_rq``. The commit point moves
over the window and the dispatch queue alike, so the committed instructions
are always the window's oldest ones and a prefix of the dispatch queue. The
conditions in the window are:

- arithmetic, permute and vsetvl-family instructions at once,
- scalar-returning instructions once their sources have been read and decoded,
- loads once every element is translated and every beat has returned without
  error, which load write-back reports when the load's end token passes it,
  before its last groups are granted their write,
- stores element by element once they are the oldest uncommitted instruction.
  Each element commits when it is translated without fault, and the store
  buffer sends only committed elements.

In the dispatch queue:

- an instruction that is neither a load, a store nor scalar-returning commits
  at once,
- a load at the commit point commits once its end token has left the issue
  stage clean and the memory side holds no open read burst and no read error
  for its memory id,
- a store at the commit point commits once its end token has left the issue
  stage clean, which means every element has been translated and holds its
  store address entry,
- scalar-returning instructions wait for their slot.

An access that faults or is stopped has its end recorded for commit one
cycle after the issue stage finds the fault or stop, ahead of its end token.
Here and below, "its end token has left the issue stage" means that this end
record or the end token has arrived, whichever is first.

A load or store that holds its slot at the commit point and has not yet
completed traps from the same queued status, on the same conditions as in
the dispatch queue, read errors included. Its data path then finishes
behind the response, as for an access trimmed in the dispatch queue (see
Traps, interrupts and the undo log). A load or store that completes first
traps from its completion.

A queued instruction that has committed keeps that state under its memory
id, and takes its slot later already committed and answered. Slots leave the
window from the head once they have committed, completed and answered, or
trapped and answered. At most one FP slot leaves per cycle, because each
pushes one flags update, and at most one slot of an access trimmed in the
dispatch queue or answered ahead of its completion, because the release of
each ends one trapped or interrupted access. Several instructions commit in
one cycle. Retirement responses leave in program order. FP instructions respond at commit and send their flags
later, in order, and ``flags_pending_o`` covers committed FP instructions in
the dispatch queue as well as in the window.

The commit point leaves the commit unit from registers. The oldest
uncommitted slot and its valid bit are loaded every cycle with the slot that
the cycle's commits, squash and trap response leave as the oldest
uncommitted one. The other slots keep their order from the current head,
because a slot released in that cycle has committed or trapped, and a slot
entering the window in that cycle is taken only when no older slot is left.
The registers therefore always equal what the slot state gives, and no
commit, trap or store release waits a cycle for them. The load-store unit
looks up the store progress by the registered slot, and the sequencer
decides from it whether a write needs an undo entry.

The queued status of a load or store at the commit point arrives late in
the cycle, because it is looked up in the load-store unit by the memory id
that the commit unit sends out (``q_mid``), and the open and failed reads
are then selected by that id. The commit scan is therefore worked out for
both values of the status. The status only selects between the two sets of
commit pulses, commit point indexes and oldest uncommitted slots, so it
passes a multiplexer on its way to those registers. The scan also keeps the
age of the commit point from the response-queue head in a register beside
its index, and tells from that age whether the entry is live.

The memory ids that a squash removes are worked out at the commit point in
every cycle while no trap is being taken, and frozen when the event is
taken, so the squash sends them from a register as well, with a pulse
register loaded from the event itself. An id dispatched in the event cycle
is younger than the trap and is added. An instruction that enters its slot
in the event cycle is counted there as queued, and is removed either way.
Window entry is held in the cycle of an event at a queued instruction, and
that hold is worked out from the queued branch of the commit conditions
alone, without the slot state and the store progress. The commit unit's
bound checker compares the registers and the hold with the values worked out
from the state of the cycle that uses them.

Traps, interrupts and the undo log
----------------------------------

A write by an instruction that is not the oldest uncommitted one first saves
the old group, check bits included, in the undo log. The log holds eight
groups. A writer that needs an entry when none is free waits. An entry is
freed when its writer becomes the oldest uncommitted instruction or commits.

When the oldest uncommitted instruction traps in the window, commit holds
dispatch, flushes the issue queue and squashes that slot and every younger
one in every unit. The squash also empties the dispatch queue and removes the
load-store state of every queued instruction. Three cycles later, once writes
already granted have landed, it restores the undo entries of squashed writers
youngest first, reloads the dispatch-time vtype, vl and vstart from the
architectural copies and sends the trap response.

A load or store that traps from its queued status before it completes is
kept. The squash leaves out its slot and its memory id, and the slot commits
with the trap response and counts as answered, so it leaves the window at
completion without a second response. Until then it keeps its pending-write
and pending-read bits, so later instructions see its elements below vstart.
Its read beats and writes below the cut go on. Address generation and the
issue stage end the access at a read error from the cycle in which the
queued status holds it, several cycles before the trap response, so the
load-store unit sends no later translation or read. Requests that the
micro-TLB has already taken can still reach the MMU (see Known issues).
Beats of reads already sent past the error are dropped by load write-back. A store in this state has had
its elements below the cut released by its translation progress, and the
committed mask releases the rest of its bursts, whose strobes the packer
clears past the cut.

The oldest uncommitted instruction can also trap while it waits in the
dispatch queue behind a window of committed instructions:

- An illegal instruction traps there with cause 2.
- A load or store whose run-ahead found a fault at element k traps once its
  end token has left the issue stage and, for a load, its reads have all
  returned without error. Elements 0 to k-1 commit with the trap (for a
  segment access, the fields of segment k before the faulting field too).
  The instruction keeps its dispatch-queue entry and its load-store state,
  takes its slot later already committed and answered, writes those elements
  (load) or reads and sends their data (store) and leaves the window at
  completion without a second response.
- A fault-only-first load whose run-ahead found a translation fault past
  element 0 (past segment 0) commits there instead, once its reads have all
  returned without error, and retires as done with vl trimmed to the
  faulting element or segment. Commit keeps the trimmed vl in a single
  record until the retirement response, which restores it to dispatch like a
  trim taken from the window. Dispatch holds behind the load until then, so
  no second record is needed.
- A load whose first read error is known with its element traps there with
  cause 5 at once, without waiting for its end token. A fault-only-first
  load is trimmed there instead, once its end token has left the issue
  stage, unless the element is element 0 (segment 0). The load does not
  wait for its later beats, which load write-back drops once the load holds
  its slot, and that also returns their buffer space.
- A segment store cut inside a segment keeps the burst of its cut field. The
  packer clears the strobes of the faulting field and of every later one,
  and the committed mask releases the burst once the store holds its slot.

Nothing needs to be cut at the trap point, because the issue stage drops
every request of an instruction behind its first fault, stop or read error,
up to the end token. The requests that reached memory, the store address entries and
the buffer reservation therefore all belong to elements below the cut, apart
from the first half of a cut element that straddles a page, whose strobes
the store packer clears. A store trimmed in the queue keeps its store address
entries, which are released by the committed mask once it holds its slot and
its bursts are filled, so the memory side needs no release count per memory
id. The issue stage records the end of the access for commit in the cycle
after it finds the fault or stop. The end token itself leaves only after the
translations of the dropped requests, and a trap taken from the queued
status, in the dispatch queue or in the slot, would otherwise wait for them,
up to a full MMU round trip.

Commit broadcasts the memory ids that such a squash removes, which are only
those younger than the trapping instruction. The undo log is empty, because
every slot has committed, and the trap response follows the same sequence.
Committed instructions are never squashed. The unit raises
``trim_end_valid`` for every load or store that retires as trapped or
interrupted, once its writes are out: at once for a load trapped in the
window, when the write bursts allocated before the response have left for a
store, at the slot release for a load trimmed in the dispatch queue, and for
a store trimmed there when the bursts allocated before its slot release have
left. A load or store kept in its slot after its trap counts as trimmed in
the dispatch queue. Its end is marked when its response is transferred, so
its slot is not released while the trap sequence runs.

When a trap or stop is taken with every slot committed, the instructions
queued ahead of it take their slots during the sequence, from the cycle
after the squash. A fence can wait for one of them while the trap response
waits behind younger responses that the core holds, so holding them back
until the response could deadlock. A trap in the window squashes every
queued instruction, so nothing is left to enter. Entry during the sequence
is safe for these reasons:

- The squash has been applied, so the queue holds only older committed
  instructions and, at its young end, a kept trapping access.
- No slot is uncommitted, so the restore has no entry to write back and an
  entering instruction logs none of its writes.
- Committed stores are released by the committed mask, which does not
  depend on the trap state. The store release by translation progress
  belongs to an uncommitted slot, and there is none.
- A slot leaves the window once it has completed and answered, as in any
  other cycle. An access trimmed earlier releases its end event in order,
  ahead of the mark of the trap in progress, which is taken only when its
  response is transferred.

A kept trapping access waits at the queue head until the sequence has ended.
It commits only with its trap response, and if it entered before that it
would be taken for the oldest uncommitted slot and released by its
translation progress. The commit unit's bound checker asserts that every
instruction that enters during a trap sequence has committed or been
trimmed in the dispatch queue and is not the trapping access.

An interrupt request stops the oldest uncommitted load or store at its next
element-group boundary. A load or store stops issuing requests and waits for
those already issued. Commit sends the stop (``stop_valid``, ``stop_mid``
and ``stop_slot``) from registers, so the load-store unit sees it one cycle
after the commit point asks for it and may send one more request of the
access first. The stop point is still the one that the load-store unit
reaches and reports. The stop is not sent into the cycle after an event at
the commit point, because the event takes the same instruction. A stop that
names an instruction that committed in the cycle before finds none of its
requests left. A stop that arrives after the request has fallen still ends
the access, which was asked to stop while the request was high. Address
generation ends at its next request, and the issue stage ends the access
at the first request whose translation arrives while the stop is asked, or
at a queue head that has waited a cycle for its translation, provided that
request starts on an element boundary and the access is not a segment
access. A store or segment load that holds no slot yet is ended there
whatever the request starts on, at the start of the element or segment that
the request starts in, because it has moved no data.
The store packer clears the strobes of the bytes issued past that point,
because it packs a piece only below the store's front, and the end record
of the stop sets that front at the cut before any slot is taken. The
beats that a cut segment load read past it still pass through load
write-back, which frees their buffer space, but no field of the cut segment
reaches a register. Load write-back clips its last group at the end limit,
and the segment accumulators clip what they still hold at the segment of
that limit. Every issued field of the cut segment lies below the start of
the request, inside that one segment, so a full group holding such a field is
never the last of its segment group and is still held when the clip comes.
A read error in one of those beats still makes the load trap at the cut
segment, because the queue status takes a read error ahead of the stop, and
the clip keeps every field of that segment out of the registers.
That request and the ones
behind it are dropped like those behind a fault, so a stop taken in the
dispatch queue never waits for a TLB miss. An access that holds its slot
still answers only once its end token has passed the translations ahead of
it. A fault-only-first load stopped there keeps its vl.
The access then completes as if it had trapped at the first element not
completed, with status interrupted. A load or store whose requests have all
been issued runs to completion, and the stop moves on to the next
instruction. Scalar-returning instructions are never stopped once they hold
their slot.

The oldest uncommitted instruction can be stopped in the dispatch queue as
well:

- A load or store that address generation has taken is stopped in its
  run-ahead as above. Once its end token has left the issue stage (and a
  load's reads have returned without error) it retires as interrupted from
  the queue, trimmed to the elements below vstart like an access that
  trapped there.
- Any other instruction, including a masked or indexed access that waits for
  its slot before address generation takes it and a scalar-returning
  instruction, is stopped at once with vstart unchanged. It is removed from
  the dispatch queue with the instructions behind it.

With no uncommitted instruction at all, the next instruction to dispatch is
stopped before it starts. The interrupted response therefore never waits for
committed work in the window.

Memory run-ahead
----------------

An eight-slot window cannot cover the read latency by itself. In the LMUL 8
AXPY loop each iteration takes four slots, so a load could take its slot only
when the load two iterations earlier freed its own, and its reads went out
one read latency before their data was needed. We therefore let the memory
side run ahead of the window instead of growing it.

- Every memory instruction enters the load-store unit's entry queue at
  dispatch, in program order. Address generation, translation, fault
  detection, store address queue entries and read requests start while the
  instruction waits in the dispatch queue, up to eight instructions ahead of
  the window.
- Masked and indexed accesses need v0 or an index register, which only the
  scoreboard may release, so they start address generation only once they
  hold a slot. Younger memory instructions wait
  behind them, because the address pipeline is in order.
- Read data goes into a 64-beat load data buffer (16 bursts of 4) behind a RAM
  wrapper. A read burst is sent only with buffer space reserved for all its
  beats, so RREADY is always high. A load moves beats out of the buffer
  (reassembly, write-back, chaining, undo log) only while it holds a slot.
  A beat that finds the buffer empty is offered to load write-back in the
  cycle it arrives. A beat that write-back does not take waits in the
  buffer's two-beat output stage, and only a beat that finds that stage full
  goes through the RAM.
- Store data is read, and loads and stores complete, only while they hold a
  slot. Store elements commit as before once the store is the oldest
  uncommitted instruction.
- A fault found ahead of the window stays with the instruction's end token.
  Commit takes it, or the trim of a fault-only-first load, from the dispatch
  queue (see Traps, interrupts and the undo log).
- AW for a store burst goes out once its elements have committed and its
  first beat is packed, so a store that has not read its data never holds
  the W channel.
- A squash frees the buffer space of squashed loads at once. The reservation
  falls back to the first beat of the oldest squashed load not yet written,
  and beats of squashed reads that arrive later are dropped without taking
  space. A beat that load write-back takes in the squash cycle counts as
  written, even when its load is squashed, so the fallback never goes
  behind it.
- The fence and the shootdown drain cover the dispatch queue like the window,
  because queued instructions are in the response queue and their reads and
  writes are in the trackers. A queued instruction can commit and respond
  before it has a slot, and it completes only in the window, so the fence
  also waits for every older queued instruction by its memory id. The wait
  passes to the instruction's slot when it enters the window, and a squash
  that removes the id drops it.
- A fence that names an instruction still in the issue queue counts the
  queue entries up to it when it arrives, and waits for everything already
  dispatched. Each counted entry joins the waits by its response-queue entry
  and memory id as it dispatches. A kill or a trap flush shortens the issue
  queue from the young end, and the count is clipped to the queue count,
  which shows the change one cycle later.
- The issue queue also shows an instruction one cycle after it is accepted,
  so the fence searches it again in the second cycle of the request. A named
  instruction found only then is counted in the same way, and everything
  dispatched by then joins the waits. A tagged fence is therefore not
  acknowledged before the third cycle of its request, and an untagged one
  not before the second.
- A named instruction that is accepted and killed in the first cycle of the
  request never reaches the issue queue. The issue unit reports such a kill
  with its tag, and the fence registers whether the tag is the named one. If
  it is, everything held in the second cycle is older than the killed
  instruction, so the whole issue queue, every live response-queue entry,
  the response register, every slot and every queued memory id join the
  waits then.
- A fenced instruction stays in the fence waits until its retirement
  response has been transferred, not only until it commits. Its
  response-queue entry passes the wait on to the response register, where
  the wait ends when the core takes the response, so the ack never comes
  ahead of the retirement response of a fenced instruction.
- A named instruction that is held nowhere has already retired. Every
  retirement response still owed then belongs to a younger instruction, so
  the fence waits for none of them, and the core can hold those responses
  back until the ack. Older instructions may still run in their slots or
  wait in the dispatch queue, and all of them have committed, so the fence
  waits for every committed slot and queued memory id. An uncommitted one is
  younger and is left out, because one that traps or stops settles only once
  its response has been loaded behind the held ones.
- The ack does not wait for the trap sequence. A trap or stop at the named
  instruction or an older one holds it through the waits above, because the
  trapping instruction's response-queue entry and then the response register
  stay in the waits until the trap response has been transferred. The
  sequence removes younger instructions without a response (the response
  queue behind the trapping entry, the issue queue and whatever the issue
  unit accepts and drops while it is flushed, which it reports like a kill
  at acceptance). The fence keeps their tags until the trap response has
  been transferred, and a fence that names one of them in that time waits
  from its second cycle for every live response-queue entry, the response
  register, every slot and every queued memory id. The tag compare is
  registered, as for a killed named instruction. A queued instruction that
  the fence waits for takes its slot during a younger trap sequence, because
  it is older than the trap and committed.
- The fence waits for writes through the memory side's owed flag, which is
  high while a live burst that has been released has not had its last
  response. Every burst of a waited store has been released by the time the
  store has completed, which the fence waits for, so the flag covers the
  responses the ack must wait for. A burst that is not released yet is left
  out, because it can belong to a younger store that waits for its slot or
  its trap response, and both can wait behind the responses the core holds.
  A released burst belongs to a store that holds its slot or has completed,
  so it fills and leaves without a further commit or response. Bursts are
  released in program order, so no released burst waits behind one that
  cannot leave, and the flag always falls.
- The core can give a tag again once its holder has retired, while that
  holder still runs in its slot or waits in the dispatch queue. The
  dispatch of the new holder marks every earlier holder of the tag, by slot
  and by queued memory id, and a marked slot is never taken for the named
  instruction. The fence keeps the tag of each memory id for this, and a
  memory id passes its mark to its slot when it enters the window.

Multiply and divide
-------------------

``pv_mul`` takes multiply, divide and vsmul instructions from its sequencer
queue in program order. It builds in PV-A and, with 32-bit lanes and SEW up
to 32, in PV-E. A walker steps through the destination element groups
of one instruction at a time, like the ALU. A multiply step reserves a
write-back queue entry, requests its operands and enters the multiplier lanes.
A divide step does the same but goes to the divider, which holds one element
group at a time. Entries are reserved in program order and filled by either
datapath, and the queue writes them back and reports completion in that
order.

The multiplier of each lane is one 64-bit array (32-bit in PV-E) that splits
into 2 x 32, 4 x 16 or 8 x 8 products. Elements of width W produce products of
2W bits side by side in a 128-bit layout, and the carries at the slot
boundaries are dropped in every adder, so one array serves every SEW.

=====  ======================================================================
stage  work
=====  ======================================================================
0      operand select (vs1 or rs1, vs2 or vd, addend), widening sources
       packed into the low half of each lane, mask, body and poison
1      16 x 16 block products (cross terms dropped at SEW 8), signed
       corrections, addend, rounding constant
2      carry-save tree of all rows
3      final add (64-bit halves with carry select), vsmul rounding, result
       selection, queue fill
=====  ======================================================================

A step's result fills its entry four cycles after its operands arrive, for
every multiply including multiply-add and vsmul, and the unit issues one
group per cycle. ``make test-mul`` checks both with back-to-back multiplies
at full grant rates, the first write coming six cycles after the first
operand grant. Signed operands are handled by correction rows rather than
sign extension. A signed element x of W bits equals x - 2^W x_s, so each
signed operand adds the complement of the other operand at bit W plus one. vnmsac
and vnmsub compute c - p as the complement of p + ~c, so negation costs no
adder.

vsmul adds 2^(SEW-2) for rnu and rne before the final add and takes bits
SEW-1 to 2*SEW-2 of each product. Rounding to even clears the result's low bit
when the bits below the window are all zero, and round-to-odd sets it when
they are not. That zero test is made on the carry-save pair without a carry
chain. Only the product of two most negative values saturates, which is
detected from the operands, and it sets vxsat when the element is active.

Each divider lane produces two quotient bits per cycle from three trial
subtractions of the divisor, its double and its triple, made in parallel.
An element takes one setup cycle, one cycle per two significant bits of the
dividend and one finishing cycle, so at most SEW/2 + 2 cycles. Inactive
elements take one cycle. A zero divisor skips the iterations and returns all
ones and the dividend, as the specification requires, and the most negative
dividend over minus one falls out of the magnitude algorithm as the dividend
and zero.

=================  ============================================================
SEW                divider cycles per element group (PV-A, all active)
=================  ============================================================
8                  1 + 8 x (2 + up to 4), at most 49
16                 1 + 4 x (2 + up to 8), at most 41
32                 1 + 2 x (2 + up to 16), at most 37
64                 1 + 2 + up to 32, at most 35
=================  ============================================================

The bound checker ``pv_mul_chk`` holds every divide group to this table. A
lane with a smaller dividend finishes early, but the group waits for the
slowest lane. Four idle cycles separate consecutive divide groups, because a
divide step enters the request stage only when the divider, the read pipeline
and the stage hold no other divide step.

We keep write-backs and completions of the unit in program order, and that
is the only thing a divide holds back:

- Multiply steps behind a divide are granted and computed while the divide
  runs, up to the eight queue entries, and they write back right after the
  divide's last group.
- A multiply that needs the divide's result waits in the sequencer's
  scoreboard as usual.
- A squash clears the divider in the same cycle. Queue entries of squashed
  slots count as filled, so the queue keeps draining in order.

Permute and reduce unit
-----------------------

``pv_perm`` takes one instruction at a time from its queue, and one decoded
instruction waits behind it so that the handoff never depends on an operand
grant. A walker turns the instruction into steps. Each step names up to three
source groups and, for element-wise masking, a run of v0 bits from the mask
port. The data returns two cycles after the grant and goes through one of
three paths: the cross-lane byte network, the mask path or the reduction tree.
Every step that may write reserves an entry of an eight-entry write-back
queue before it requests operands. Every destination group is written at most
once, with byte enables, so undisturbed elements are never read back.

The network works on whole groups of DLEN bits:

- Slides read the two source groups that feed a destination group and shift
  the pair by whole elements. The lower group is released at once, because
  the next step reads only the upper one again. Elements past VLMAX read as
  zero for slides down, and elements below the offset are not written for
  slides up.
- Gathers walk the destination groups and, inside each, every source group
  that can hold an index below VLMAX. The indices are taken with the first
  source group and held for the others, so each source group is read once per
  destination group. A byte crossbar copies the hits into an accumulator that
  starts at zero, which also gives zero for indices at or past VLMAX. A
  scalar index reads only the one source group that holds it.
- Compress walks the source groups once. The selected elements are packed
  behind the ones held from earlier steps, a full group is written as soon as
  it is complete, and one final step writes the partial group. Elements past
  the packed count are tail and keep their old value.

The mask path handles vcpop.m, vfirst.m and the set-before-first family a
whole group of mask bits per step, with the count, the found flag and the
poison carried from step to step. viota.m and vid.v walk destination groups
and take their source bits from the mask register group that holds them.

Integer reductions build a tree over the DLEN/8 element positions of a group,
one level per stage (five levels in PV-A, three in PV-E). Inactive and
missing positions enter as the identity of the operation, and elements are
widened to 64 bits (32 in PV-E) with the sign rule of the operation, so one
tree serves every SEW and the widening sums. A running accumulator starts at
vs1[0] and takes one group result per cycle. The result leaves through its
own pipeline, so the next instruction waits until the result is queued to
keep write-back in program order.

When vs1 and vs2 of a gather, compress or reduction lie in the same aligned
block of eight registers, a group can be read again after its natural last
read. Such instructions release their source groups only with the final step.

Throughput
~~~~~~~~~~

G is the number of groups in a source register group (two registers of PV-A
hold four groups).

==========================================  ==============================================
operation                                   steps, one per cycle at full grant
==========================================  ==============================================
vslideup, vslidedown, vslide1up,            one per destination group written
vslide1down, vfslide1up, vfslide1down
vrgather.vv, vrgatherei16.vv                G per destination group, G x G for a full group
vrgather.vx, vrgather.vi                    one per destination group
vcompress.vm                                one per source group up to vl, plus one
vredsum to vredmax, vwredsumu, vwredsum     one per source group up to vl, then the tree
vfredusum, vfredmin, vfredmax               one per source group up to vl, then the tree
vfwredusum                                  one per two cycles up to vl, then the tree
vfredosum, vfwredosum                       one per buffer entry freed, four cycles per
                                            active element
vcpop.m, vfirst.m, vmsbf.m, vmsif.m,        one per DLEN mask bits up to vl
vmsof.m
viota.m, vid.v                              one per destination group
vmv.x.s, vmv.s.x, vfmv.f.s, vfmv.s.f        one
==========================================  ==============================================

``make test-perm`` measures at VLMAX with every grant given: an LMUL 8
slide, reduction or compress takes one cycle per group plus a fixed latency
of about ten cycles, an LMUL 1 gather 14 cycles in PV-A and an LMUL 8
gather 266 cycles (256 steps). One cycle of the latency is the request
stage and one the operand register in front of the network.

Scalar results and poison
~~~~~~~~~~~~~~~~~~~~~~~~~

vmv.x.s, vfmv.f.s, vcpop.m and vfirst.m complete with their scalar once their
last source group has been read and decoded. Commit never stops them for an
interrupt, so they always finish and are never restarted with a nonzero
vstart. A poisoned word that feeds the scalar (the word of element 0, or a
word holding mask bits below vl) turns the completion into a hardware-error
trap with vstart 0.

Poison of vector results follows the bytes through the network. The mask
path is coarser: after a poisoned source word, every later word written by
viota.m or the set-before-first family is poisoned, and so is every group
that vcompress.vm writes after a poisoned mask word.

FP reductions
~~~~~~~~~~~~~

The FP reductions run in their own engine (``pv_perm_fred``) beside the
integer tree. It has one pipelined adder per lane (``pv_perm_fadd``), which
adds, or takes the minimum or maximum, with no multiplier. In PV-A the lane
adder holds one FP64 adder and two FP32 adders
(``pv_perm_fadd_core``), so it performs one FP64 or two FP32 operations per
cycle. In PV-E it holds one FP32 adder. Each adder has four stages:

==============  ==========================================================
stage           work
==============  ==========================================================
1               classify, order the operands by magnitude, NaN, infinity,
                minimum and maximum results, one-operand pass
2               align the smaller significand, with a sticky bit
3               add or subtract, count leading zeros
4               normalize, round under frm, pack, flags
==============  ==========================================================

A result that lands in the subnormal range of an addition is exact, so the
adder never raises UF. A NaN result is the canonical NaN.

The order of the operations is fixed by the interface specification (FP
reduction order), and the engine follows it directly:

- The tree forms (vfredusum, vfredmin, vfredmax, vfwredusum) give each adder
  stream four partial values, one per adder stage. Entry j of a stream goes
  into partial value j mod 4. A partial value is written back when its
  result leaves the adder and is used again in that cycle, so entry j + 4
  issues four cycles after entry j and one source group enters per cycle.
  vfwredusum has one FP64 stream per lane and takes two cycles per group.
- Absent elements and partial values go through the adder as a pass with
  no operation and no flags, so the schedule does not depend on the mask.
- After the final group the engine waits until the last result leaves the
  adders. It then combines in fixed steps of one adder latency each:
  P0 + P1 and P2 + P3, their sum, in PV-A at FP32 the two streams of a
  lane, the lane pairs (0 + 1, 2 + 3), in PV-A the two lane pairs, and
  vs1[0] + total in lane 0. The cross-lane steps take their second operand
  straight from the other lane's partial value register.
- The ordered forms (vfredosum, vfwredosum) use the adder of lane 0. The
  running value starts at vs1[0], and each active element is added once the
  previous sum has left the adder, one element per adder latency. An
  inactive element costs one cycle and no addition. The element walk moves
  from one buffered group to the next without a lost cycle.

Groups arrive in a four-entry buffer. The tree forms that are not widening
take one group per cycle and never fill it. Ordered and widening forms read
a group only when the walker holds a credit for a buffer entry, and the
engine returns the credit when the group leaves the buffer.

vfwredusum and vfwredosum widen each FP32 element to FP64 exactly as it
enters. A signalling NaN keeps its kind through the widening, so the
addition that first meets it raises NV. The flags are the OR over every
operation performed and travel with the completion (``cpl_t.fflags``), so
commit applies them in program order. The rounding mode is ``uop.frm``, read
as the FPU reads it. FP64 and the widening forms exist only in PV-A, and
PV-E reduces FP32 only.

A squash marks the buffered groups of the instruction dead, and dead groups
leave the buffer one per cycle without an operation. If the final group was
read, the engine still pushes a dead result, so that its write-back credit
returns. Sums of a squashed reduction may still be in the adders when the
next one starts. Every issue carries a two-bit epoch of its reduction, and
a result of an older epoch is dropped. A reset empties the buffer and the
adder pipelines. As with the integer reductions, the next instruction waits
until the result is queued.

Timed alone with ``make synth-unit UNIT=pv_perm_fred``, the engine has its
worst path in stage 4 of an FP64 adder (normalize and round), not in the
feedback of a result into stage 1. The figures are in the table of modules
timed alone.

``make test-perm`` measures at LMUL 8, VLMAX and full grant, from the first
source read to the result write. vfredmin and vfredmax follow the schedule
of vfredusum. The ordered target is four cycles per element plus 12. PV-E
has no tree target, and its figure is given for reference.

================================  ======  ==========  ========
instruction                       build   target      measured
================================  ======  ==========  ========
vfredusum FP32                    PV-A    64          56
vfredusum FP64                    PV-A    64          51
vfwredusum                        PV-A    80          67
vfredosum FP32, vfwredosum        PV-A    524         518
vfredosum FP64                    PV-A    268         262
vfredusum FP32                    PV-E    none        62
vfredosum FP32                    PV-E    268         262
================================  ======  ==========  ========

vfmv.f.s, vfmv.s.f, vfslide1up and vfslide1down decode as illegal in a build
without the FPU, because their scalar comes from the FP registers, and so do
the FP reductions. An FP32 scalar that is not NaN-boxed reads as the canonical
NaN.

Floating-point unit
-------------------

``pv_fpu`` walks an instruction's element groups in the same way as
``pv_alu``. One step produces one destination group, or a part of one mask
group for a compare. A widening step reads half of a narrow source group and
the spread network places each FP32 element in the low half of a 64-bit
position. Before a step requests its operands it reserves an entry of the
16-entry write-back queue, so no stall signal crosses the pipeline and a step
that is granted its operands always finds room at the end.

Each lane holds one FP64 FMA core and two FP32 cores in PV-A, and one FP32
core in PV-E. A step runs through these stages (G is the operand grant):

=======  ============================================================
cycle    work
=======  ============================================================
G+1      register file read and ECC decode
G+2      spread, scalar NaN-box check and broadcast, routing of the
         a, b and c operands, element enables
G+3      FMA 1: unpack, normalize subnormal a and b, special cases,
         product exponent and addend alignment amount
G+4      FMA 2: significand product, addend shifted right with sticky
G+5      FMA 3: sum or both differences, leading-zero count
G+6      FMA 4: normalize, round, pack, flags
G+7      write assembly (mask gathering for compares), queue entry or
         head register
G+8      write-back request
=======  ============================================================

A result that finds the write-back queue empty is loaded into the queue's head
register in the cycle it is assembled and requests the write port in the
next cycle. The FPU used to offer such a result to the write port straight
from the entry multiplexers, which put the lane result selection, the mask
merge and the narrowing in front of the write grant. The vfmacc write-back
request of the chained budget below now comes at Rg+10 when the operand grant
follows the load's write grant by one cycle.

Every pipelined operation has this latency, so results leave in program
order. The simple operations (min, max, sign injection, classify, merge,
``vfmv.v.f`` and the compares) are computed in one cycle in ``pv_fpu_misc``
and delayed to the FMA output. The conversion block (``pv_fpu_cvt``, three
cycles) and the estimate block (``pv_fpu_rec7``, two cycles) sit beside the
FMA cores in each lane and are padded to the same latency. A widening
conversion reads half a source group through the spread network, and a
narrowing one passes its results through the compact network and writes each
destination group in two halves.

We map every arithmetic form onto ``(+-a*b) + (+-c)`` with one rounding:

- ``vfadd``, ``vfsub`` and ``vfrsub`` use ``b = 1.0``, which gives the IEEE
  sum including the sign of a zero result.
- ``vfmul`` sets ``no_add``, so an exact zero product keeps its sign in every
  rounding mode.
- The ``vfmacc`` family multiplies vs1 by vs2 and adds vd, the ``vfmadd``
  family multiplies vs1 by vd and adds vs2.
- Widening forms feed FP32 operands to the FP64 core with the exponent
  rebiased. A subnormal FP32 value becomes an unnormalized FP64 operand and
  the core's front end normalizes it, so widening needs no conversion stage.

The FMA core places the product of the normalized significands in a window of
3p+5 bits with the addend anchored above it and shifted right. When the addend
is so large that the product lies entirely below it, the product becomes a
sticky bit. A subnormal result is formed by normalizing to the minimum
exponent, and tininess is detected after rounding. NaN results are the
canonical NaN. The core is also used alone as ``pv_fpu_fma`` (one FP64 or two
FP32 operations on a 64-bit word), which the permute unit takes for FP
reductions.

An FP32 scalar operand whose upper 32 bits are not all ones is replaced by
the canonical NaN before it is broadcast.

Flags. The cores report flags only for enabled elements (body and mask). The
unit ORs them over the lanes and the steps of the instruction and sends the
sum with its completion in ``fflags``. Commit turns it into a flags update in
program order and holds the flags-pending output until every committed FP
instruction has delivered its flags. A squashed step still passes through the
pipeline, but it fills nothing, because the squash has already marked its
queue entry.

Divide and square root. Each lane has one iterative block
(``pv_fpu_divsqrt``, radix 4), wrapped by ``pv_fpu_iter``, which feeds it the
enabled elements of its lane word one at a time. A divide step reserves its
entry and reads its operands like any other step, but it enters the request
stage only when the stage and the pipeline are empty. It leaves the operand
stage into the lane blocks instead of the FMA. The cycle after every lane has
finished, a registered done flag fills the group's queue entry, so the lanes'
pending bits reach neither the queue nor the write port. Other steps do not
enter the request stage while a divide group is in flight, so the FMA
pipeline never stalls and the two paths never fill the queue in the same
cycle. The blocks take 18 cycles per FP32 element and 33 per FP64
element (``make test-fpu``). A squash of the divide's slot kills the blocks at
once, and its queue entry has already been marked by the squash.

A block that is left out of a build (``FP_BLOCKS_PRESENT`` in ``pv_pkg``)
makes its instructions decode as illegal. All three are present in PV-A and
PV-E.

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
group by group. Write-back takes all elements of a strided request in one
cycle when the stride equals the element size, and otherwise up to four, so
that a beat of many small elements does not delay the trap of a later
element.

The unit is built from these blocks, joined by queues that a squash empties
by memory id:

=================  ============================================================
module             job
=================  ============================================================
``pv_lsu``         entry queue, translation and walker queues
``pv_lsu_status``  store progress and queued access status for commit
``pv_lsu_opreq``   request registers of the load and store operand ports, read
                   events back to the sources
``pv_lsu_ldq``     load descriptor queue that also shows its second entry
``pv_lsu_agen``    instruction select, mask read, start address, contiguous
                   requests, end tokens, emission to translation
``pv_lsu_walk``    element-wise requests of strided, masked, indexed and
                   segment accesses
``pv_lsu_mask``    active bytes of each block of a masked unit-stride access
                   and its burst requests
``pv_lsu_index``   index group reads and element and field addresses of
                   indexed accesses
``pv_lsu_issue``   takes translations, sends read and store-address requests,
                   keeps the first fault and answers the shootdown drain
``pv_lsu_ldwb``    load data alignment, register write-back, load completion
``pv_lsu_stpk``    store data reads, packing into beats, store completion
``pv_lsu_seg``     segment loads: field accumulators between load write-back
                   and the register file, segment index of the completion
``pv_lsu_seg_st``  segment stores: field group reads, interleaved groups for
                   the packer, held completion of a trap or stop
=================  ============================================================

A fault-only-first load that faults at element k > 0, by translation or by
a read error, completes without a trap and retires with vl trimmed to k.
The address generator marks the end token of the load, and the load
write-back turns the first fault into a trim instead of a trap when its
element is not element 0. Elements from k on are not written. Requests
behind a translation fault are not sent, and beats that were already
requested for later elements are dropped. A fault at element 0 traps as for
any load. Dispatch holds behind the load until commit has restored the final
vl. The queue status of the load-store unit reports a translation fault past
element 0 of a fault-only-first load as a trim (``q_trim``), which commit
takes in the dispatch queue.

A read error reaches the queued status in the same way, whether the load
waits in the dispatch queue or holds its slot. Each read
request carries, for each of its beats, the element that a read error there
traps or trims at, which is the first active element with a byte in that
beat. The issue stage works it out from the request's register offset, and
for a masked burst from its active bytes. A request of single elements
(strided, indexed or masked segment accesses) has one beat and carries the
address of its element as well, because the queue status would need the
stride product or the index to work it out. The AXI read tracker and the TCM
pending queue keep these with each burst or beat, and the first failed beat
of a memory id sends them to the queue status, which turns the element into
a segment, and the element of a contiguous request into a tval, a cycle
later. The AXI read tracker marks each burst dead when its memory id
is squashed and then drops its beats and its error, and dispatch clears the
error state of a memory id it hands out, so an error of a squashed burst is
never charged to the next owner of its id. Reads return in element order, so every earlier element is
then back without error.

vlm.v and vsm.v go through the contiguous path at EEW 8 with an effective
length of ceil(vl / 8) bytes. They are never masked, so they read no mask
and start during run-ahead like other unmasked accesses.

A masked access reads its whole mask before its first address, with one
poison flag per mask chunk. When the element walk of a load reaches an
element whose chunk is poisoned, it sends the request it holds open, stops,
and closes the instruction with a hardware-error trap (cause 19, tval 0) at
that element. The end token carries the trap like a translation fault, so
the earlier elements complete and a fault of an earlier request takes
precedence. A fault-only-first load does not trim vl on this trap. A masked
store instead drops the poisoned elements and logs one record per
instruction.

A masked unit-stride access goes in full bursts through ``pv_lsu_mask``. The
contiguous cursor walks the body in 128-byte blocks as for an unmasked access.
Each block takes three cycles before its first request. The mask block takes
the block's bounds from the cursor, then works out which bytes belong to
active elements and which of the four beats hold one, and then finds the
first active element of each beat. It sends one request per run of active
beats, one run per cycle. A block with no active beat makes no request, so
it is neither translated nor read. A masked access therefore moves at most
four beats in four cycles, and an inactive page costs 96 cycles. Each
request carries its active bytes (128 bits) through translation to the walker
queues, where the load write-back uses them as byte enables and the store
packer as strobes. Bytes of inactive elements in a beat that is read
are dropped at write-back, so inactive elements keep their old values.

- The mask window holds the mask bits from the element at byte 0 of the
  current block. It is placed by one shift after the start address is known,
  with one block of empty elements below element 0 for a base that is not
  block aligned, and it moves by one block of elements per block.
- The request's first element and tval are those of its first active byte,
  so a translation fault is taken at the first active element of the
  faulting request, and a bus error at the first active element with a byte
  in the failing beat.
- A poisoned mask chunk makes a load take no element from the first element
  it governs. The block's runs below that element are sent, and the end
  token then carries the cause-19 trap at that element. A store drops the
  elements of the chunk, and the first dropped element's address is logged
  once per execution. The store's end token waits until that record has
  been taken by the log.

An indexed access waits for its window slot, like a masked one. After its
mask, if any, ``pv_lsu_index`` reads the index groups through the load or
store operand port, one group per grant and up to four groups ahead, into a
four-group buffer. A group is requested only when a buffer place is free for
it, because operand data cannot be held off. Store data reads keep priority
on the store port. One stage then picks the index of the next element from
the head group and adds the base, so the element walk receives one address
per cycle. Every element goes as its own request (two for an element that
crosses a beat) in element order and never joins its neighbour, so repeated
indices are written in element order and a straddling element commits only
when both halves are translated. Inactive elements consume their index
without an access. An active element whose index word is poisoned closes the
instruction with a cause-19 trap at that element, load or store, in the same
way as a poisoned mask chunk of a load.

An indexed segment access reads one index per segment. ``pv_lsu_index``
holds the base plus index i for field 0 of segment i and adds SEW/8 at each
pop of the element walk, so it hands out one field address per cycle. The
next index is taken at the pop of the last field, which keeps the index
buffer and its four groups of read-ahead unchanged. Fields of one segment
that fall in one beat join into one request, as in a strided segment
access. A request never joins two segments, because their indices may
repeat or straddle. The poison bit of the index travels with every field
address, and the walk meets it first at field 0, so a poisoned index stops
the access at the start of its segment. The walk takes one field per cycle, and
a field that crosses a beat takes two, so a segment of nf+1 fields needs at
least nf+1 cycles in the address pipeline. Sixteen back-to-back
vluxseg4ei32 loads of 16 segments, each segment in one beat, with no
backpressure and a one-cycle MMU, send 256 segments in 1,141 cycles, one
segment per 4.5 cycles (``idxseg_rate`` in ``make test-lsu``), of which
four are the walk through the fields.

Index reads leave their pending-read bits to the instruction's completion,
and so do the data reads of an indexed store, whose data and index may share
a group. A younger writer of the index register therefore waits for the
indexed access to complete. The next instruction is taken by the address
generator only when no index read is outstanding, so no index data of one
instruction can land in the buffer of the next.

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

The store packer hands each finished beat to the store buffer in the cycle it
is packed, so the buffer is the only queue between packing and W. A burst is
released when its store commits, or, while the store is the oldest
uncommitted instruction, when its last element commits with all its data in,
because only the last beat names that element. AW goes out once the burst is
released and its first beat is in the buffer, so a store that has not read
its data never takes the W channel. A beat that arrives while the buffer is
empty goes straight into the W register, in the cycle of the burst's AW if
need be, and every beat leaves in the cycle after it is packed unless W is
busy with earlier beats.

Load write-back takes an end token in the cycle of the load's last beat when
the token is next in the descriptor queue and that beat closes its group
without an error. The token then costs no cycle of its own, the next load's
first beat is taken on arrival, and the load reports its data returned one
cycle after its last beat. The load-store unit also reports a younger store
in the window whose elements are all translated without fault, picked a
cycle ahead, so that it can commit in the same cycle as the instructions
ahead of it.

Segment accesses
~~~~~~~~~~~~~~~~

A segment access runs through the address pipeline, the load write-back and
the packer as an access of nf+1 times as many elements, one per field, in
memory order. Field f of segment s is element s(nf+1)+f, and its register
offset in that order is the element times the field width, so a unit-stride
segment access that is not masked is one contiguous run of bytes and goes in
full bursts like vle. Strided, indexed and masked segment accesses take the
element path. A request there never joins two segments, so the walkers step
through one segment's fields one field width apart. Masks are read per segment. The
end token, the first fault and the store progress all count elements in
memory order, so a fault at field f of segment s stops the access at element
s(nf+1)+f. The fields before it are written and the rest are not, which is the
trap rule of the interface.

``pv_lsu_seg`` sits between the load write-back and the register file. The
groups that the write-back makes are groups of the memory order. A segment
group (the segments held by one register group, DLEN/EEW of them) spans nf+1
such groups, and each one is scattered into eight field accumulators of one
register group each. A group is first staged with its segment group and its
place in it, and the scatter from the staging register is a fixed byte
network for each field count and element width. When the last group of a segment group has arrived, or a
later segment group arrives, the accumulators are written out whole, one field
group per cycle, to field register vd + f EMUL. A fault-only-first load keeps
a complete segment group until the next one arrives. At the end of the
instruction, the completion waits in a queue while its element count is
turned into a segment index by a product with a reciprocal, and the held
groups are written with the bytes clipped to that index. A trim writes no
field of the segment it lands in, and a trim inside segment 0 becomes a trap.

``pv_lsu_seg_st`` answers the packer's group reads for segment stores. A read
in a new segment group first reads its nf+1 field groups from the register
file into a buffer. Groups of that segment group are then gathered from the
buffer and returned two cycles after the grant, as a register read would be.
Poison is carried per lane of the gathered group, so a poisoned word drops
every element in the same lane of the memory-order group.

Commit releases the store buffer by the element count of the store, and at a
trap or stop it releases up to the vstart of the completion. That count is a
segment index, smaller than the element count of the memory order. The
completion of a segment store that traps or stops is therefore held until the
store has been the oldest uncommitted instruction for three cycles, by which
time every beat below the fault has been released by the live count. A
segment store that trapped or stopped in the dispatch queue enters its slot
committed, so its whole store is released and its completion goes out
without the wait. A segment store that traps in its slot from the queued
status commits with its response, which also ends the wait.

An interrupt stops a segment access at a segment boundary. The element path
stops only at field 0. The contiguous path stops where a request ends on a
segment boundary, which it finds by a two-cycle check of the register offset,
pausing emission while the check runs. If no such boundary comes, the access
runs to its end.

Load throughput is about half a beat per cycle for segment loads, because the
accumulators drain while new groups wait. Segment stores read nf+1 field
groups before they serve nf+1 memory-order groups, which also halves their
rate.

PV-E range checks
~~~~~~~~~~~~~~~~~

In PV-E, ``pv_range`` takes the place of ``pv_xlate`` on the same
``pv_xlate_if``. Addresses are physical, so the response carries the request
address unchanged and only decides the fault. A request never leaves its
4 KiB page, and the TCM window and the regions are whole 4 KiB granules, so
one check of the request's granule covers every byte of it. An element that
crosses a page is already sent as two requests, and it faults if either one
does.

The check takes two cycles. The first registers the request and the second
registers the verdict: inside the window, or inside an enabled region whose
read or write bit allows the access, and below 4 GiB. A request offered while
the first stage is held waits in a skid entry, and ``xl.req_ready`` is that
entry's empty bit, so the response ready does not reach the request ready.
A request is answered two cycles after it is taken unless the response stage
is held. Each region costs two
21-bit compares, which fit the stage with the final OR. A miss is answered as
an access fault, which ``pv_lsu`` turns into cause 5 or 7 at the first
failing element. Nothing is cached, so ``pv_range`` never asks for a drain
and ignores the drain replies.

The region registers live in ``pv_range`` and are reached through a CSR port
of ``pv_issue`` that exists only in PV-E (``PV_BUILD_E``). The decode accepts
the eight addresses only when ``pv_issue`` is built with ``RANGE_CSR`` set,
which ``pv_vpu_e`` does. A CSR access waits for an empty window, so no
request is in the check stages when a region changes.

PV-E TCM interface
~~~~~~~~~~~~~~~~~~

``pv_tcm`` takes the place of ``pv_axi`` on the same ``pv_mem_if``,
``pv_memctl_if`` and ``pv_sdrain_if``. It cuts each read or store burst into
single-beat requests and sends at most one per cycle through one request
register. The TCM answers reads and writes in order, so one 8-entry queue of
pending requests maps each response back to its load slot or store burst.
Read responses have no ready, so a read beat is sent only while the 8-beat
read buffer has room for it and every read beat already in flight.

A read burst is taken into a check stage, which registers its overlap check
against the store bursts already queued, and moves to the send stage once
every overlapping store burst has its responses. The next burst moves up in
the cycle in which the current one sends its last beat, so single-beat and
four-beat bursts alike keep the port busy every cycle.

The check stage has a second entry, a skid, and ``mem.rd_ready`` is simply
that entry's empty bit. A burst offered while the first entry moves on, or
while it is empty, goes straight into the first entry. One offered while the
first entry is held goes into the skid, with its own overlap check, and moves
up when the first entry leaves. The ready therefore never depends on this
cycle's choice between a read and a write beat. A burst in the skid gets its
overlap check and its count of older store bursts when it is taken, so a
store burst queued after it counts as younger. This is exact because the
load-store unit sends loads and stores in program order.

Read beats go ahead of write beats. A write beat uses a cycle in which no read
beat is sent, or takes the port after it has waited 8 cycles, so a long run
of reads cannot hold a released store or a fence behind it. It may pass a read
burst that has been taken only if its store burst was queued before that
read. A younger store therefore never overtakes a load taken before it. An
older store must be able to pass a read that waits for buffer room, because
the buffer can be full of beats of younger loads whose write-back waits, in
program order, for that store to read its data from the register file.

Stores work as in ``pv_axi``, in their own block (``pv_tcm_st``). Addresses
go into an 8-burst queue that also feeds the registered overlap check for
reads, data goes into a 16-beat buffer, and a burst is sent only after commit
has released its last element.
Each burst collects the error bits of its write responses. When its last
response is in and an error was seen, the burst stays at the head of the
queue until the error log takes its record, so no record is lost although
the TCM cannot be held. Squashed loads have their beats dropped on return,
and squashed stores give back their data without sending it.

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

The chain as built ends 19 cycles after the last read beat (``chain_fp32`` in
``make test-top``). Counted from that beat (R15), the last group and the
store go through these steps:

===============================================  =========  =========
step                                             plan       measured
===============================================  =========  =========
load writes its last group (write grant)         R15+1      R15+1
vfmacc granted its last operand groups           R15+2      R15+2
load, vfmacc and vse commit                      R15+2      R15+1
first AW, first W                                R15+3      R15+3, +4
vfmacc writes its last group                     R15+9      R15+10
vse reads its last group                         R15+10     R15+11
last beat enters the store buffer                R15+12     R15+14
last AW                                          R15+13     R15+13
last W beat                                      R15+18     R15+19
===============================================  =========  =========

The last W beat is set by the W channel, which carries the store's 16 beats
back to back from the first one. The cycle beyond the plan comes from the
testbench's AXI slave, which takes a burst's first W beat only in the cycle
after its AW, although the unit offers both in the same cycle. The data path
has slack behind it: the vfmacc results stay one cycle behind the plan
because one vfmacc write meets a load write on the same bank and the older
load wins, and a store data group is packed in the cycle after its data
returns, because it passes the packer's group queue.

These rules give the measured figure:

- A load beat that finds the load data buffer empty is aligned and written
  into the write request queue in the cycle it arrives. The load's end token
  leaves with its last beat, so the next load's stream never waits a cycle
  and never falls back on the buffer RAM.
- The load reports its data returned one cycle after its last beat. The vse
  was translated long before and has been reported as such, so all three
  commit in that cycle.
- AW goes out once the store has committed and the burst's first beat is
  packed. Each W beat leaves in the cycle after it is packed, or behind the
  beats ahead of it, and the store buffer is the only queue between the
  packer and W.

The vfmacc writes its first seven groups into the undo log before the load
commits. A load commits as soon as its end token passes load write-back
without a fault or error, before its last writes are granted, so one of the
log's eight entries stays free and no vfmacc write waits for the log.

FP32 AXPY over 64 KiB with 40 to 60 cycles of read latency must keep the read
channel carrying data in at least 85 percent of cycles, an iteration period of
at most 37.6 cycles for 32 read beats. Loads two iterations ahead issue their
reads from the dispatch queue, limited by the 64-beat buffer and the 16 read
bursts, so reads in flight cover 60 cycles of latency. The store address
queue (16 bursts, held until B) covers about four stores, which bounds the
run-ahead to about two iterations at 60 cycles of write latency. The loop
(``axpy_fp32`` in ``make test-top``) and its integer stand-in (``axpy_int``)
both measure 94.7 percent. They measured 90.3 and 90.2 percent before load
beats went straight into write-back and store beats straight to W, and 88.7
percent while a load committed only after its last write grant.

From a faulting translation response to the trap response takes at most 40
cycles: fault recorded at +2, trap selected at +3, squash and up to eight
restores by about +12, response by about +15. When earlier elements of the
same load still wait for read data, the trap cannot be reported before the
last of those beats, and the 40 cycles count from the later of the two.
A load that traps on a read error counts from the R beat or TCM response
that carries the error instead, in the dispatch queue and in its slot alike.
The memory side registers the element at +1 and the queued status holds it
at +2, and the trap then takes the steps above. A load or store that traps
in its slot answers from the queued status. Its register writes, which can
wait for an older writer of the same registers, its store data and the
translations behind the fault do not delay the report.

Beats come back in element order, so every earlier element is in when load
write-back takes the failing beat. Write-back clips and queues the partial
group, skips the beats of later elements and completes the load at its end
token, with the trap or, past element 0 of a fault-only-first load, the
trim. It never completes the load earlier, because a load that trapped
before its completion keeps its slot or takes one later, and that slot must
not leave the window while descriptors of the load still wait for
write-back.

Synthesis
~~~~~~~~~

``make synth`` runs the stock OpenROAD flow's synthesis of the full-size PV-A
on ASAP7 and times the netlist at the slow corner with 2,500 ps on ``clk_i``.
Every other port has 1,000 ps of input or output delay. The register-file
arrays are built from 64 ``fakeregfile_32x46`` macros, two per 73-bit array,
and the 64-beat load data buffer from ``fakeregfile_64x64`` macros.
Multipliers are mapped to Booth-encoded trees. Every unit instance
(``u_*``) and the large blocks listed in ``syn/keep_units.tcl`` (lanes, FMA
cores, the sequencer's read and write stages, the commit scan and others)
stay modules of their own, so ABC maps one of them at a time, with the
2,500 ps clock period as its delay target. The front end's instance caching
gives identical instances one module between them, so the four lanes of a
unit, the FP32 FMA cores and the like are mapped once. OpenROAD links that
netlist into every instance, so the timed netlist is still the whole of
PV-A and every lane is timed and counted. Cells are counted per unit
instance. Timing is read before placement, with ideal clocks and no wires,
and paths from ``rst_i`` are left untimed until its tree is buffered. Among
them are its paths to the valid, ready, ack and request outputs, which are
gated with it (interface specification, Clock and reset), so every
port-to-port figure leaves the reset out.

The latest full run of ``make synth`` was made on the RTL of commit ebd2023,
with the commit point and the squash sent from registers, and took 1 h 8 min
on a shared machine with a light load. The run before it, on commit c07ddf6,
took 1 h 25 min. The slack columns give the worst slack of paths that end in
the unit.

================  ==========  ============  ===============  ===============
unit              cells       area (um2)    ebd2023 (ps)     c07ddf6 (ps)
================  ==========  ============  ===============  ===============
u_alu             63,394      7,489         -119             -876
u_axi             53,964      8,340         -96              -366
u_commit          78,762      9,536         -349             -1,104
u_errlog          5,229       697           met              met
u_fpu             343,332     41,245        -128             -885
u_issue           8,599       1,094         met              met
u_lsu             320,147     40,982        -344             -1,074
u_mul             220,700     26,533        -106             -863
u_perm            189,425     23,308        -150             -906
u_seq             121,549     13,962        -88              -847
u_vrf             77,455      16,594        met              met
u_xlate           16,722      2,445         met              met
total             1,499,278                 -349             -1,104
================  ==========  ============  ===============  ===============

On commit ebd2023 the worst slack is -349 ps, with a total negative slack
of -446 ns, and the netlist holds 69 macros. The failing paths fall into
three groups:

- The commit unit's squash register reaches the undo log's free count
  through the load-store unit's load write request and the sequencer's write
  grant (-349 ps, 17 endpoints).
- Inside the load-store unit, the load queue's read pointer reaches the
  load write-back queue (-344 ps, 947 endpoints) and, in the AXI unit, the
  load data buffer's write pointer (-96 ps).
- The commit unit's window head pointer reaches the load-store unit's
  read-group queue count (-300 ps) and, through the sequencer's read grant,
  the permute unit, the FPU, the ALU, the MUL and the pending-read bits
  (-150 ps to -88 ps).

A later run, on commit a3e3302, holds the load queue and load write-back
queue heads in registers, the undo reservation from the write arbiter's
winning positions, the slot ages and age order from commit registers, and
the stop of queued accesses at a translation miss. It took 2 h 0 min on a
loaded machine at most 7.2 GB. The three groups above are gone, and the
worst slack is -757 ps, with a total negative slack of -56 ns over 1,223
endpoints and 1,513,579 cells:

================  ==========  ============  ===============
unit              cells       area (um2)    a3e3302 (ps)
================  ==========  ============  ===============
u_alu             63,318      7,471         -19
u_axi             54,121      8,348         -201
u_commit          79,570      9,617         -88
u_errlog          5,229       697           met
u_fpu             339,346     40,931        met
u_issue           8,639       1,095         met
u_lsu             331,174     42,337        -757
u_mul             217,122     26,325        -37
u_perm            191,000     23,428        met
u_seq             128,559     14,404        met
u_vrf             78,502      16,722        met
u_xlate           16,999      2,472         met
total             1,513,579                 -757
================  ==========  ============  ===============

- The commit unit's response-queue head reaches the load-store unit's
  index-stage address register through the commit scan and address
  generation (-757 ps, 30 endpoints). PV-E shows the same path.
- The AXI read valid input, with its 1,000 ps input delay, reaches the load
  buffer's read pointer (-201 ps) and the load write-back queue (-44 ps,
  888 endpoints).
- The commit unit's queued memory id reaches its oldest uncommitted slot
  (-88 ps), and the load-store unit's segment drain reaches the MUL and ALU
  write-back queues (-37 ps and -19 ps).

A run on commit ee863a8, which holds the queued read-error traps, took
1 h 2 min at most 4.6 GB and gives the best figure so far, -317 ps with a
total negative slack of -158 ns over 1,528,869 cells. The index-stage path
is down to -71 ps. The AXI read valid input reaches the load buffer's read
pointer (-317 ps) and the load write-back queue (-156 ps, 903 endpoints),
the queued memory id the oldest uncommitted slot (-190 ps), and the segment
drain the MUL, load and ALU write-back queues (-62 ps to -44 ps).

A run on commit db05130, which holds the traps taken in the slot and the
fence on the issue queue, took 56 min at most 4.9 GB and missed by 539 ps
(-80 ns, 1,547,168 cells). The response-queue head reaches the index-stage
address again (-539 ps, 31 endpoints). The AXI read valid input reaches the
load buffer's read pointer (-219 ps) and the load write-back queue (-82 ps,
900 endpoints), and the queued memory id the oldest uncommitted slot (-161
ps). The fence tag input reached the fence ack through the fence's issue
queue search (192 ps over the port-to-port budget).

A run on commit d24f784, with read errors taken in the slot and the fence
that waits for retirement responses and acknowledges a tagged request no
earlier than its third cycle, took 1 h 4 min on a shared machine and missed
by 659 ps (-256 ns, 1,551,278 cells). No timed path runs from an input port
to an output port.

- The response-queue head reaches the index-stage address through the
  commit scan and address generation (-659 ps, 29 endpoints).
- The AXI read valid input reaches the load write-back queue (-296 ps, 912
  endpoints) and the load buffer's read pointer (-294 ps, 20 endpoints).
- The store queue's read pointer reaches the commit unit's end-event marks
  (-43 ps, 10 endpoints).

A run on commit d556d60 gave -587 ps (-207 ns, 1,546,838 cells) on the same
paths: the response-queue head into the index-stage address through the
interrupt stop (-587 ps, 26 endpoints), the AXI read valid input into the
load buffer's read pointer (-298 ps) and the load write-back queue (-232 ps,
903 endpoints), the queued memory id into the oldest uncommitted slot
(-258 ps, 18 endpoints) and the store queue's read pointer into the end-event
marks (-78 ps).

A run on commit 2ae1dcf, with the interrupt stop sent from registers and
the commit scan worked out for both values of the queued status, took 1 h
5 min at most 4.9 GB and gives the best figure so far, -254 ps with a total
negative slack of -157 ns over 1,548,253 cells. The commit unit meets
everywhere, and three groups fail:

- The AXI read valid input reaches the load buffer's read pointer (-254
  ps, 18 endpoints) and the load write-back queue (-188 ps, 903 endpoints).
- The commit unit's squash register reaches the index-stage address through
  address generation and the index stage's carry chain (-21 ps, 4
  endpoints).

A run on commit 10795a0, which adds the fence that waits only for released
writes and window entry during a trap sequence, took 1 h 0 min and missed
by 279 ps (-235 ns, 1,546,691 cells). Only the AXI read valid input fails,
into the load write-back queue (-279 ps, 903 endpoints) and the load
buffer's read pointer (-221 ps, 16 endpoints).

On commit c07ddf6 every failing path but three started at the sequencer's
dispatch-queue tail pointer and ran through the commit unit's oldest
uncommitted slot, the load-store unit's requests and the sequencer's
grants into the undo log (-1,104 ps) or the units that take the read grant.
With the commit point and the squash sent from registers, no failing path
starts there. The run on commit 6c60154, before the load-store unit's
requests came from registers, gave -1,458 ps.

Modules with flat ports are timed alone with ``make
synth-unit UNIT=<module>``, which runs the same flow on one module and takes
each of its ports as registered on the other side. The port-to-port column
is the longest path from an input to an output of the module, which is the
module's share of a path that crosses it. A path that crosses units is
therefore only timed whole by ``make synth``. Modules whose name ends in
``_flat`` are whole units behind flat-port wrappers (``syn/wrap``): the ALU,
the multiply and divide unit, the FPU, the permute unit, the sequencer, the
register file, the commit unit, the issue unit, the translation unit, the
load-store unit, the AXI memory interface and the error log. Every module
below meets 2,500 ps alone.

The blocks of ``syn/keep_units.tcl`` stay whole in ``make synth-unit`` as in
``make synth``, so the lanes of a unit are mapped once. Earlier runs
flattened the module into one ABC run. The whole FPU then went to ABC as
one netlist of about 344,000 cells and was still being mapped after 2 h
40 min. Repeated flattened on commit c07ddf6, it reached ABC after 14 min
and had spent 26 min of CPU there when it was stopped at 45 min. With the
blocks kept whole, its synthesis takes 7 min of CPU and 15 min of wall time
on a loaded machine. The register file takes 7 min, and 11 min flattened,
so its earlier run had not been started rather than stuck. The netlist
still holds every instance and every cell of the unit.

``pv_fpu_iter`` is one lane's divide and square-root block with its pending
bits, and ``pv_fpu_result`` is the FPU's write assembly between the lanes and
the write-back queue.

====================  ========  ================  =====================
module                cells     worst slack (ps)  port to port (ps)
====================  ========  ================  =====================
pv_alu_flat           63,838    1,305             288
pv_alu_lane           8,845     1,649             none
pv_alu_spread         1,915     2,174             326
pv_axi_flat           63,075    578               601
pv_commit_flat        82,096    486               1,003
pv_commit_rsp         9,732     1,669             690
pv_commit_scan        7,982     1,100             969
pv_common_secded_dec  516       1,903             597
pv_div_lane           9,189     1,216             none
pv_errlog_flat        4,864     1,717             391
pv_fpu_flat           344,425   585               291
pv_fpu_fma_core       30,736    593               none
pv_fpu_iter           10,727    1,496             none
pv_fpu_lane           59,620    717               none
pv_fpu_result         4,598     1,918             572
pv_issue_flat         8,554     1,420             311
pv_issue_legal        757       1,637             863
pv_lsu_flat           289,037   62                1,361
pv_lsu_index          8,467     1,345             78
pv_lsu_status         11,548    1,304             463
pv_mul_flat           217,876   1,017             291
pv_mul_lane           39,108    1,252             none
pv_perm_fadd          9,161     1,149             none
pv_perm_flat          189,865   347               291
pv_perm_fred          52,606    734               471
pv_perm_mask          14,887    824               1,676
pv_perm_net           59,438    494               2,004
pv_perm_red           35,387    1,331             364
pv_seq_flat           123,909   182               2,041
pv_seq_rd             68,420    646               1,838
pv_seq_wr             13,303    1,184             1,289
pv_vrf_flat           76,829    1,174             340
pv_xlate_flat         17,064    1,552             none
====================  ========  ================  =====================

The rows of the ``_flat`` wrappers not named below were measured with
``make synth-unit`` on the RTL of commit c07ddf6, with the blocks kept
whole. The rows of ``pv_fpu_iter``, ``pv_fpu_lane``, ``pv_fpu_result``,
``pv_mul_lane`` and ``pv_perm_red`` were measured flattened on the RTL of
commit 590818c, in which the ALU, MUL, FPU and PERM use the shared request
stage and write-back queue. The other rows come from earlier RTL, run
flattened. The worst paths of these runs are:

================  ==================================  ==================================
module            start                               end
================  ==================================  ==================================
pv_alu_flat       lane stage 1 operand (s1_op)        write-back queue head register
pv_fpu_flat       FP64 stage 1 significand            FP64 stage 2 product register
pv_fpu_iter       divider's FP64 flag (fp64_q)        divider's result register, bit 62
pv_fpu_lane       FP64 stage 1 significand            FP64 stage 2 product register
pv_fpu_result     element width input (step_i)        mask accumulator register
pv_mul_flat       divider lane's remainder            divider lane's result register
pv_mul_lane       stage 1 operand register (b1)       stage 2 block product register
pv_perm_flat      read step register (rd_step)        stage 1 write entry (s1_entry)
pv_perm_red       tree level register                 next tree level register
pv_seq_flat       window head pointer input           pending-read masks
pv_vrf_flat       bank stage 3 row (s3_row)           mask response output
================  ==================================  ==================================

The whole FPU has the worst path of its lane, the FP64 significand product
of stage 2, at 585 ps of slack. Behind the lanes, the divider's registered
done flag reaches the write-back queue's storage after 776 ps, through the
result multiplexers and the write assembly, and the lanes' results reach it
after 834 ps, so the write path from the lanes has over 1,650 ps of slack.
The register file's array and decode paths end in its read data outputs
941 ps after the clock, and its mask responses leave last, at 1,326 ps.

The row of ``pv_commit_flat`` was measured on the RTL of commit 421d53e, in
which the queued status only selects the result of the commit scan. The row
of ``pv_lsu_flat`` was measured on the RTL of commit 325b968, with the
oldest uncommitted slot and the squash registered. The row of
``pv_lsu_status`` was measured on the load-store unit of commit c07ddf6,
which is the same for that module. The whole load-store unit took 23 minutes
alone, and 54 minutes on a more heavily loaded machine. The other rows of
whole units were measured on the RTL of commit c07ddf6. The row of
``pv_commit_scan`` comes from earlier RTL, in which the scan still formed
the oldest uncommitted slot.

The rows of ``pv_axi_flat``, ``pv_errlog_flat`` and ``pv_xlate_flat`` were
measured on the RTL of commit 75a5cd7. The AXI memory interface's worst path
runs from the read tracker's memory ids into the load buffer's read pointer,
and its longest port-to-port path from the window head pointer to the
written-burst pulse of the commit status (601 ps). The error log's longest
port-to-port path runs from the CSR address to a source's ready, because a
pop frees a place in the same cycle. The valid, ack and interrupt outputs of
the three units leave 127 ps to 178 ps after the clock. Their paths from
``rst_i`` are not timed.

In the whole multiply and divide unit the worst path is still the divider
lane's negation of a negative remainder, from the partial remainder
register into the result word. Flattened into the unit, it took 1,955 ps
through a chain of 26 OR gates. With the divider lane mapped as a block of
its own it has 1,017 ps of slack.

The whole permute unit's worst path runs from the read step register
through the network into the stage 1 write entry. The sequencer's worst
path runs from the window head pointer input through the read check and
the read grant into the pending-read masks, and its longest port-to-port
path from the window head pointer to the read grant (2,041 ps).

The commit unit's worst path runs from the response-queue head through the
response select into the queue's count (486 ps of slack). The registered
oldest uncommitted slot keeps 521 ps, on a path from the same head through
the commit scan. The queued-access end (``q_end``) reaches the slot 426 ps
after it arrives and the trap sequence's state 863 ps after it. The commit
unit sends ``q_mid`` 592 ps after the clock, and ``pv_lsu_status`` timed
alone on the same commit (``make synth-unit UNIT=pv_lsu_status``) sends
``q_end`` at most 620 ps after ``q_mid``. The path through the load-store
unit is therefore expected to reach the state register at about 2,080 ps and
the slot at about 1,640 ps, before wiring. The longest port-to-port path
runs from the window tail pointer to ``stop_valid`` (1,003 ps). Earlier runs
of the commit unit alone gave 959 ps (commit c07ddf6), 925 ps (7809280) and
840 ps (840b900) on paths through the scan, so ABC's mapping of the scan
varies by about 80 ps between runs of similar RTL. The load-store unit's
worst path runs from the load queue's read pointer into the load write-back
queue (62 ps of slack, 80 ps on commit c07ddf6), and its longest
port-to-port path from ``squash_valid`` to the store data on the memory port
(1,361 ps). The undo log's free count leaves a register 98 ps after the
clock, so the failing path of the latest full run from the FP divider into
that count no longer exists.

For a module timed alone, ``make synth-unit`` also prints the worst slack
of every port bus. With the other side taken as registered, the slack of an
input is the time that logic of another unit may take in front of it, clock
to output included, and the slack of an output is the time left behind it.
These are the budgets at the ports that carry the operand requests and the
write-back requests between the sequencer and the units, measured on the
RTL of commit c07ddf6:

==========================  ========  ===========  =======================
port                        side      slack (ps)   module
==========================  ========  ===========  =======================
``req_slot``                input     601          ``pv_seq_flat``
``req_grp``                 input     734          ``pv_seq_flat``
``req_valid``               input     922          ``pv_seq_flat``
``req_grant``               output    459          ``pv_seq_flat``
``wb_grp``                  input     1,074        ``pv_seq_flat``
``wb_slot``                 input     1,099        ``pv_seq_flat``
``wb_valid``                input     1,260        ``pv_seq_flat``
``wb_grant``                output    975          ``pv_seq_flat``
``oldest_uc_slot``          input     1,236        ``pv_seq_flat``
``head_ptr``                input     182          ``pv_seq_flat``
``req_slot``                output    2,369        every unit below
``req_valid``               output    2,176        ``pv_alu_flat``
``req_grant``               input     2,123        ``pv_alu_flat``
``req_valid``               output    2,177        ``pv_mul_flat``
``req_grant``               input     2,138        ``pv_mul_flat``
``req_valid``               output    2,182        ``pv_fpu_flat``
``req_grant``               input     2,095        ``pv_fpu_flat``
``req_valid``               output    2,182        ``pv_perm_flat``
``req_grant``               input     2,111        ``pv_perm_flat``
==========================  ========  ===========  =======================

An operand request must therefore reach the sequencer within 601 ps of the
clock, and a write request within 1,074 ps. Logic that a unit places in
front of its write request register, such as the load's write request
taken from the R beat, is not on this path as long as the request itself
leaves a register. The ALU, MUL, FPU and permute unit present the request
slot 131 ps and the request valid 318 ps to 324 ps after the clock, from the
registers of the shared request stage.

The commit unit's budgets at the same kind of ports, before and after the
commit point, the squashed ids and the entry hold were taken from registers
(``make synth-unit UNIT=pv_commit_flat`` on the RTL of commits c07ddf6 and
325b968):

=======================  ========  ===============  ===============
port                     side      c07ddf6 (ps)     325b968 (ps)
=======================  ========  ===============  ===============
``oldest_uc_slot``       output    1,402            2,394
``oldest_uc_valid``      output    1,718            2,397
``st_prog_valid``        input     1,125            1,059
``st_prog_slot``         input     1,108            1,049
``st_prog_done``         input     1,166            1,101
``ld_done_valid``        input     1,186            1,108
``ld_done_slot``         input     1,138            1,053
``squash_mids``          output    1,932            2,284
``squash_valid``         output    2,125            2,401
``squash_mask``          output    2,117            2,222
``enter_hold``           output    1,292            1,616
``stop_valid``           output    1,314            1,428
``rel_count``            output    1,308            1,918
``tail_ptr``             input     1,080            968
=======================  ========  ===============  ===============

The oldest uncommitted slot now leaves a register about 105 ps after the
clock, where the commit scan used to send it out at about 1,100 ps. The
inputs that decide a commit lost up to 85 ps, because the next commit
point is formed behind the commit pulses. Load write-back sends its report
that a load's data has returned (``ld_done_*``) from a register, so
1,053 ps are ample. The squash pulse leaves its register about 100 ps after
the clock. The squashed ids no longer depend on the sequencer's
dispatch-queue tail, which the sequencer forms with an adder from its
window tail and its queue count.

These are the load-store unit's budgets at the ports that carry the commit
point, the squash and its requests, before and after its store read port
was changed (``make synth-unit UNIT=pv_lsu_flat`` on the load-store unit of
commits c07ddf6 and 325b968):

=======================  ========  ===============  ===============
port                     side      c07ddf6 (ps)     325b968 (ps)
=======================  ========  ===============  ===============
``head_ptr``             input     629              710
``tail_ptr``             input     652              716
``squash_valid``         input     760              837
``squash_mids``          input     807              726
``oldest_uc_slot``       input     1,818            1,909
``st_prog_count``        output    1,870            1,883
``op_ld.req_valid``      output    2,010            2,018
``op_st.req_slot``       output    1,931            2,243
``op_st.req_grp``        output    1,930            2,300
``op_st.req_valid``      output    1,953            1,974
``wb_ld.valid``          output    1,309            1,355
``wb_ld.grp``            output    1,554            1,634
=======================  ========  ===============  ===============

The squash gates the load-store unit's read requests. Its store read port
selected between its data register and its mask and index register by the
data register's valid, which includes the squash, so the request fields left
570 ps after the squash. The sequencer needs the request slot by 634 ps, and
the commit unit sent the squash out about 330 ps after the clock, so this
path was expected to miss by about 260 ps before wiring. The port now
selects by the data register's held bit (commit 325b968), so its request
slot leaves 257 ps after the clock and only the valid waits for the squash.
The commit unit sends the squash from a register of its own, about 100 ps
after the clock, and both ports' valids leave about 500 ps after it, within
the sequencer's 997 ps. The load's write request leaves 1,145 ps after the
clock (1,191 ps on commit c07ddf6), from the segment drain state, where the
sequencer needs it by 1,139 ps (see the known issues).

The store progress used to close a loop through the load-store unit, which
looks up the progress of the oldest uncommitted store by its memory id. With
the slot sent out at about 1,100 ps and the progress needed back by 1,137
ps, the path was expected to fail by about 250 ps before wiring. The loop is
now cut at the registered slot. The load-store unit forms the id from the
slot and the head pointer and looks up the progress, which takes at most 630
ps from those two to ``st_prog_count`` in the whole unit alone and 463 ps
from the id in ``pv_lsu_status``. The progress therefore arrives at about
740 ps against a budget of 1,049 ps, and the path is expected to meet with
about 300 ps before wiring. The sequencer's write check, which needs the
slot by 1,038 ps, now has about 930 ps to spare.

The interrupt stop leaves the commit unit from registers, ``stop_valid``
and ``stop_mid`` 98 ps and 99 ps after the clock (``make synth-unit
UNIT=pv_commit_flat`` on the RTL of commit 19e9c9a). Address generation
compares ``stop_mid`` with the memory id of the access it walks and steps
the element walker and the index stage with the result. That step enters
the field increment of the index stage's address register at its low end
and runs through its carry chain, because ABC maps the unit with its
address generator's outputs taken as arriving at the clock edge. In the
load-store unit alone (``make synth-unit UNIT=pv_lsu_flat`` on the RTL of
commit 06f874f, which has the same load-store unit) ``stop_mid`` reaches
that register with 581 ps of slack and ``stop_valid`` with 638 ps, so the
path is expected to meet with about 480 ps before wiring. The squash pulse
reaches the same register with 245 ps of slack, and the issue stage's
fault record with 97 ps, which is the worst path of the unit alone.

The read grant follows a request slot by 1,622 ps, so after a unit's own
request it arrives about 1,753 ps after the clock. The units need it by
2,095 ps (FPU) to 2,138 ps (MUL), which leaves them at least 342 ps. Behind
the grant a unit decides whether its held step leaves, and updates the
request stage, the walker and the write-back queue's reservation with it.
That takes 350 ps to 400 ps with the buffering of the register enables.
The window head pointer is slower. It leaves the commit
unit's register 141 ps after the clock and reaches the read grant 2,041 ps
later through the age order of the read arbiter, so the grant arrives at
about 2,182 ps, 44 ps to 87 ps too late for the four units by this sum.
The full run on commit 2ae1dcf times the path whole, and it meets there,
as do ALU stage 1 and the issue legality check below. The write grant leaves the sequencer at
1,525 ps.

The paths that cross modules were estimated from these figures, on the RTL
after the run before the latest one:

- ALU stage 1 takes about 2.0 ns before wiring. The register-file macro's
  clock to output is 218 ps and the SECDED decoder takes 558 ps to its data.
  Inside the ALU, operand data reaches the stage 1 sum register 1,088 ps
  later, through the vs1 or scalar select, the spread network (268 ps alone)
  and the lane's add (655 ps alone). The read-port forwarding select and the
  sequencer's response select sit in between.
- The issue legality check takes 863 ps from vtype to the check result. It
  sits between the registered vtype and queue entry select in front and the
  check register behind, so no failing path is expected there.
- An operand request reaches the read grant in 1,380 ps from ``req_valid``
  and 1,508 ps from ``req_grp``. The ALU's request groups leave registers
  after 127 ps and its request valid after 522 ps, and the grant reaches
  the ALU's step register 341 ps after it arrives, so the ALU's read path
  is about 2.26 ns before wiring. With the group adds in front of the grant
  (620 ps to ``req_grp``) it was about 2.44 ns. Both figures were taken
  before the shared request stage, which presents every request field from
  a register and gates the valid with the squash only. The ALU row above
  was run with the stage in place. The load-store unit needs
  about 1.1 ns for its request, so its path cannot close (see the known
  issues).
- Timed in ``pv_commit_scan`` alone, the commit scan sent out the oldest
  uncommitted slot 796 ps after the window head moved, and the progress
  reached the commit pulses 886 ps later. In the whole commit unit of
  commit 6c60154 the two legs took 1,125 ps and 1,363 ps, which left the
  load-store unit's lookup no time. On commit c07ddf6 they take 685 ps and
  1,429 ps (above).

The FMA core was mapped before ABC had the 2,500 ps delay target, and the
other rows of the arithmetic and permute units with it. The multiplier lane
gave the same cells and slack both ways. In the FPU lane the FP64
significand product of stage 2 is the longest stage, and stage 1 keeps 836
ps of slack with the operand unpacking and the FP32 to FP64 widening in
front of it. The divider's setup cycle, which selects the element, negates
it and counts its leading zeros, is not its longest path, which runs from
the partial remainder through the final negation into the result word.

These changes were made for timing, and none of them changes a latency:

- The sequencer's arbiters place each request at its slot's age instead of
  rotating requests by the head pointer, and the read grant chain is
  evaluated in blocks of two positions for every port count an older block
  can leave.
- The read check gathers, per slot, the groups that older slots still have to
  write, from registered state only, so the requested group selects one bit
  late in the cycle. The port need of a position no longer waits for the
  read check.
- The FMA counts leading zeros by a tree of pairs in stages 1 and 3. Stage 3
  forms the largest normalizing left shift and the right shift of a
  subnormal result from the exponent beside the add, so stage 4 starts its
  shift after one compare.
- The multiplier selects the first bit of each product slot from four
  constant patterns instead of a modulo by a width held in a signal, which
  had built a divider per bit.
- The compress step forms its prefix counts by a log-depth scan, packs the
  selected bytes to the bottom of the group with one OR per destination
  byte, and then shifts them behind the held elements. The running count
  and the priority chain it replaced did not finish ABC mapping in 24
  minutes. vcpop.m, vfirst.m, the set-before-first family and viota.m count
  and search by trees in the same way.
- The FP reduction engine keeps the top of its subtree stack in a register
  of its own, loaded on every push and pop, so the stack read no longer
  sits in front of the adder. Its worst path now runs from the engine's
  state through the operand selection into stage 1 of the adder.
- The commit unit sends the oldest uncommitted slot, the squash pulse and
  the memory ids of a squash from registers, and forms the hold of window
  entry from the queued branch of the commit conditions alone (see Commit
  and responses). The registers are loaded with the values of the next
  cycle, so commit, traps and the store release keep their timing.
- The load-store unit's store read port selects between its two request
  registers by the data register's held bit. A squashed data read hides
  the mask and index register for one cycle, and that register then holds
  a read of the same or a younger store, which the same squash removes.

Five changes for timing add a cycle:

- The commit unit sends the interrupt stop from registers (see Traps,
  interrupts and the undo log). The commit scan forms it from the
  response-queue head and the sequencer's window tail about 1,270 ps after
  the clock (``stop_valid`` as an output in ``make synth-unit
  UNIT=pv_commit_flat`` on commit d556d60), which leaves too little of the
  cycle for address generation and the index stage's address register
  behind it. An interrupted response can come one cycle later.
- The permute unit registers its operands before the network and the
  reductions, because the network alone takes 1,830 ps from its data inputs
  to the compress state and its output, which leaves too little of the
  cycle for the register file's decode and the read port selection in front
  of it. Every permute instruction takes one cycle more, and neither the
  chained budget nor AXPY uses the unit.
- The ALU, MUL, FPU and PERM present their operand requests from the
  registers of the shared request stage (see Unit requests and write-back),
  so the group adds and the walker compares fall outside the read grant's
  cycle. An instruction's first request comes one cycle later.
- The same units present their write requests from the head register of the
  shared write-back queue. The FPU offered a result that found its queue
  empty straight from the entry multiplexers before, so its writes come one
  cycle later. The other units keep their write latency.
- The FP divider's group leaves one cycle after its last lane is done, from
  a registered done flag. The run before the latest one had two failing paths from the
  lanes' pending bits: into the undo log's free count through the FPU's
  write-back bypass and the sequencer's write grant (-250 ps, two
  endpoints), and into the FPU's write-back queue (-29 ps). The first is gone
  because the write request leaves a register, and the second now starts at
  the done flag. The lanes' pending bits now end at that flag after one AND
  over the lanes, and the write assembly behind it (``pv_fpu_result``) takes
  572 ps from port to port. In the whole FPU timed alone on commit c07ddf6
  the path from the done flag through the result multiplexers and the write
  assembly into the queue takes 776 ps.

PV-E is synthesized with ``make synth-e``, which is ``make synth`` with
``SYNTH_BUILD=e``. Its config (``syn/config_e.mk``) names the top, the file
list and the ``PV_BUILD_E`` define, and takes everything else from the
settings shared with PV-A (``syn/flow.mk``): the front end, the kept
blocks, the corners and the macros. The SDC is the same file, with its
2,500 ps clock on ``clk_i`` and 1,000 ps of delay on every other port, and
so are the report script and its checks. The 16 register-file arrays (two
lanes, two banks, four copies, 64 words of 40 bits) go to one
``fakeregfile_64x64`` macro each. PV-E has no load data buffer.

The first run was made on the RTL of commit 13f8335. It took 1 h 15 min of
wall time and 63 min of CPU, with at most 3.0 GB in one process, on a shared
machine with other syntheses and proofs running. The worst slack is
-1,212 ps and the total negative slack -283 ns, over 4,665 endpoints. The
netlist holds 594,320 cells and 16 macros.

================  ==========  ============  ================
unit              cells       area (um2)    worst slack (ps)
================  ==========  ============  ================
u_alu             17,301      2,187         -63
u_commit          67,637      7,984         -124
u_errlog          4,990       676           met
u_fpu             57,361      7,505         -59
u_issue           8,637       1,096         met
u_lsu             189,469     24,694        -1,212
u_mul             41,221      5,133         -63
u_perm            38,295      4,998         -203
u_range           2,055       269           met
u_seq             115,840     13,797        -66
u_tcm             20,845      2,826         met
u_vrf             30,669      7,610         met
total             594,320                   -1,212
================  ==========  ============  ================

Every failing path starts in the commit unit. Grouped by the units of the
start and end point, with the worst path of each group:

==========  ==========  ==========  =========  ================================================
start       end         slack (ps)  endpoints  worst path
==========  ==========  ==========  =========  ================================================
u_commit    u_lsu       -1,212      2,639      ``head_ptr_o`` to the index stage's ``va_o``
u_commit    u_perm      -203        480        ``head_ptr_o`` to the step counter ``j_q``
u_commit    u_commit    -124        14         ``squash_valid`` to the undo log's free count
u_commit    u_seq       -66         841        ``head_ptr_o`` to the pending-read bits
u_commit    u_alu       -63         186        ``head_ptr_o`` to the walker's ``cur_insn_o``
u_commit    u_mul       -63         281        ``head_ptr_o`` to the walker's ``cur_insn_o``
u_commit    u_fpu       -59         224        ``head_ptr_o`` to the write-back reservation
==========  ==========  ==========  =========  ================================================

By the nets they pass, the failing endpoints fall into three groups:

- The TCM's read ready (2,566 endpoints, -1,212 ps, -190 ns in all). The
  window head pointer leaves its register at 116 ps. The load-store unit
  forms the oldest store's slot from it (``st_prog_slot``, 828 ps), the
  commit unit its release count (``rel_count``, 1,116 ps), and the TCM
  releases a store beat with that count and chooses between the beat and
  the waiting read burst. The choice frees the read check stage, which
  gives ``mem.rd_ready`` at 1,728 ps. The ready goes back through the
  load-store unit (``xl.rsp_ready``, 1,907 ps) and the range checker
  (``xl.req_ready``, 2,110 ps) into the address generator, whose step
  reaches the index stage at 2,488 ps. The address register's next value
  takes another 1,203 ps there, most of it in a chain of 20 AND gates that
  carries an increment of the upper address bits (the field step adds the
  field width to ``out_va``), so ``va_o`` arrives at 3,691 ps. The squash pulse
  reaches the same endpoints through the store progress 751 ps late.
- The sequencer's read grant (1,244 endpoints, -342 ps, -82 ns in all),
  from the window head pointer into the load-store unit's read-group queue
  count, the index stage's request counter, the permute unit, the ALU, MUL
  and FPU, as in PV-A.
- The rest (855 endpoints). The window head pointer reaches the
  sequencer's pending-read bits (-66 ps), the squash reaches the undo log's
  free count (-124 ps) as in PV-A, and the commit unit's queued memory id
  (``q_mid``) reaches its oldest uncommitted slot through the load-store
  unit's queued-access end (``q_end``, -119 ps).

The first group is PV-E's own. The AXI unit of PV-A takes its read ready
from registers, while the TCM's ready waits for the choice of this cycle's
beat. The fix is in ``pv_tcm``: the read ready should come from the check
stage's registers alone, with a second check-stage entry so that bursts
still follow each other without a gap. The part from ``mem.rd_ready`` to
``va_o`` takes 1,963 ps, so with the ready leaving a register the path
would arrive at about 2,100 ps, about 380 ps inside the period before
wiring. This is an estimate from the run's figures, not a run. The range
checker's ready also follows its response ready through both stages
(203 ps), and a skid entry in ``pv_range`` would take that out as well.

Both changes have been made since. The TCM's read ready is now the empty bit
of a second check-stage entry (a skid), and the range checker's request ready
is the empty bit of a skid entry in front of its check stage. A burst or
request goes straight to the first entry whenever it is free, so neither
change adds a cycle, and read bursts still go back to back at one beat per
cycle.

The second run was made on the RTL of commit d229673, which holds both
changes and the PV-A changes to the load queue, the undo reservation and
the sequencer's age order. It took 1 h 20 min of wall time on a loaded
machine, with at most 3.1 GB in one process. The worst slack is -547 ps
and the total negative slack -7.8 ns, over 38 endpoints. The netlist holds
614,605 cells and 16 macros, and only the commit unit (-155 ps) and the
load-store unit (-547 ps) have failing endpoints.

==========  ==========  ==========  =========  ================================================
start       end         slack (ps)  endpoints  worst path
==========  ==========  ==========  =========  ================================================
u_commit    u_lsu       -547        25         response-queue ``head_o`` to the index stage's ``va_o``
u_commit    u_commit    -155        12         response-queue ``mid_o`` to ``uc_slot_o``
u_lsu       u_lsu       -19         1          store-data ``req_slot`` to the read-group count
==========  ==========  ==========  =========  ================================================

The first path runs from the response-queue head through the commit scan
into address generation, whose step enables the index stage's address
register and its carry chain. The TCM's read ready and the sequencer's read
grant no longer appear.

The third run, on commit db05130, took 32 min with at most 2.0 GB and
missed by 180 ps (-3.3 ns, 622,219 cells and 16 macros). The index-stage
path no longer fails.

==========  ==========  ==========  =========  ================================================
start       end         slack (ps)  endpoints  worst path
==========  ==========  ==========  =========  ================================================
u_commit    u_commit    -180        22         response-queue ``mid_o`` to ``uc_slot_o``
port        port        -152        1          ``fence_tag_i`` to ``fence_ack_o``
u_lsu       u_lsu       -142        9          read-group queue ``rd_ptr`` to its count
==========  ==========  ==========  =========  ================================================

The fourth run, on commit d24f784, took 37 min on a shared machine and
missed by 451 ps (-8.8 ns, 625,261 cells and 16 macros). The fence tag
input ends at registers, and no timed path runs from an input port to an
output port.

==========  ==========  ==========  =========  ================================================
start       end         slack (ps)  endpoints  worst path
==========  ==========  ==========  =========  ================================================
u_seq       u_lsu       -451        24         window ``tail_ptr`` to the index-stage ``va_o``
u_commit    u_commit    -336        36         response-queue ``mid_o`` to ``uc_slot_o``
u_commit    u_lsu       -83         9          ``slot_valid_o`` to the read-group count
==========  ==========  ==========  =========  ================================================

The fifth run, on commit 2ae1dcf, took 43 min at most 2.0 GB and missed by
74 ps (-0.44 ns, 624,153 cells and 16 macros). The sequencer's tail pointer
and the response-queue memory id no longer reach the index stage or the
oldest uncommitted slot.

==========  ==========  ==========  =========  ================================================
start       end         slack (ps)  endpoints  worst path
==========  ==========  ==========  =========  ================================================
u_commit    u_lsu       -74         4          ``squash_valid`` to the index-stage ``va_o``
u_lsu       u_lsu       -67         7          store-data ``req_slot`` to the read-group count
==========  ==========  ==========  =========  ================================================

The sixth run, on commit 10795a0, took 30 min at most 2.1 GB and met
2,500 ps with 4.8 ps to spare (626,603 cells and 16 macros).

Clock
-----

The clock is 400 MHz on ASAP7 at the slow corner (2.5 ns). A pipeline stage
holds at most one 64-bit add with its muxes.
