Pilcomayo-VPU interface specification
=====================================

Pilcomayo-VPU executes RISC-V Vector 1.0 instructions on behalf of an RV64
core. The core sends it every vector instruction together with its scalar
operands, tells it when an instruction is no longer speculative, and receives
results and traps on a response port. The unit translates addresses through
the host MMU and moves data over an AXI4 master (PV-A), or checks physical
addresses against regions and uses a tightly coupled memory (PV-E).

This note specifies everything that is seen at the ports and in the CSRs of
``pv_vpu_a`` and ``pv_vpu_e``. It is written so that a testbench can be built
from it without reading the RTL.

Builds
------

=========  =====  =============  =====  ==========  ==========================
build      VLEN   lanes          ELEN   FP          memory side
=========  =====  =============  =====  ==========  ==========================
PV-A       512    4 x 64 bit     64     FP32, FP64  MMU port, AXI4 256-bit
PV-E       256    2 x 32 bit     32     FP32        range checks, 64-bit TCM
=========  =====  =============  =====  ==========  ==========================

vlenb reads 64 in PV-A and 32 in PV-E. Tags are five bits wide. The unit keeps
up to 4 instructions in its issue queue and up to 20 awaiting their retirement
responses (8 in a dispatch queue and 8 in flight), and it holds dispatch while
20 are waiting. Dead instructions accepted between a trap and its response
count toward neither number.

Clock and reset
---------------

There is one clock, ``clk_i``, and one synchronous active-high reset,
``rst_i``, shared with the core. A reset ends every transaction on every port,
including AXI, MMU and TCM transactions, so the models behind those ports must
be reset together with the unit. While ``rst_i`` is high every valid, ready,
ack and request output is low.

After reset the register file writes zero with valid check bits into every
word. ``issue_ready_o`` stays low until this walk ends, at most 256 cycles
after ``rst_i`` falls, and no port accepts a transfer before it. After the walk
every vector register is zero, vtype has vill set, vl is zero, vstart is zero,
vxrm is zero and vxsat is zero.

Port summary (PV-A)
-------------------

Handshakes follow the valid/ready rule: a transfer happens at a rising clock
edge where both are high, valid never waits for ready, and the payload is
stable while valid is high and ready is low. Single-cycle outputs named ack
are high for exactly one cycle per request.

Issue
~~~~~

=================  ===  =====  =================================================
signal             dir  width  meaning
=================  ===  =====  =================================================
issue_valid_i      in   1      an instruction is offered
issue_ready_o      out  1      the queue has room and the unit is out of reset
issue_insn_i       in   32     instruction word
issue_rs1_i        in   64     x[rs1], or f[rs1] for .vf forms (NaN-boxed)
issue_rs2_i        in   64     x[rs2] (stride of strided accesses, vsetvl)
issue_frm_i        in   3      dynamic rounding mode at issue
issue_tag_i        in   5      tag, unique among the core's outstanding tags
=================  ===  =====  =================================================

The core sends every instruction with major opcode OP-V, every LOAD-FP and
STORE-FP with a vector width (mew = 0 and width 000, 101, 110 or 111), and
every Zicsr instruction whose CSR is one of the unit's (see CSRs). An
instruction the unit cannot execute still gets a retirement response, a trap
with cause 2.

Commit and kill
~~~~~~~~~~~~~~~

==============  ===  =====  ====================================================
signal          dir  width  meaning
==============  ===  =====  ====================================================
commit_valid_i  in   1      the core will not squash ``commit_tag_i`` or older
commit_tag_i    in   5
kill_valid_i    in   1      squash ``kill_tag_i`` and every younger instruction
kill_tag_i      in   5
==============  ===  =====  ====================================================

Nothing leaves the issue queue before it is committed, so a kill only removes
queued instructions and never produces a response. Rules:

- Commits arrive in program order. A commit names an instruction the unit has
  accepted. A commit of an instruction that is already committed has no
  effect.
- A kill must name an uncommitted instruction. Killing a committed tag is a
  protocol error and is asserted against in simulation.
- Commit and kill in the same cycle: the commit is applied first, and the
  kill must name a younger instruction than the commit.
- An instruction accepted on the issue port in the same cycle as a kill is
  younger than every held instruction. It is removed by that kill, because
  every kill removes the named tag and all younger ones. A commit or a kill
  may also name the instruction being accepted in that cycle.
- A commit or kill that names a tag the unit does not hold is ignored. This
  happens for instructions made dead by a trap.

Response
~~~~~~~~

===============  ===  =====  ==================================================
signal           dir  width  meaning
===============  ===  =====  ==================================================
rsp_valid_o      out  1
rsp_ready_i      in   1      the core may hold responses back
rsp_kind_o       out  2      0 early result, 1 retirement, 2 flags update
rsp_tag_o        out  5
rsp_status_o     out  2      retirement: 0 done, 1 trap, 2 interrupted
rsp_scalar_o     out  64     retirement: scalar result (see below)
rsp_vl_o         out  16     early result: new vl; retirement: vl after it
rsp_cause_o      out  6      retirement with trap: exception code
rsp_tval_o       out  64     retirement with trap: trap value
rsp_vstart_o     out  16     retirement with trap or interrupt: vstart
rsp_fflags_o     out  5      flags update: accrued exception flags
flags_pending_o  out  1      a committed FP instruction owes a flags update
===============  ===  =====  ==================================================

Every instruction accepted and not killed or made dead gets exactly one
retirement response, and retirement responses leave in program order. The
unit sends it when the instruction commits. For an instruction that returns a
scalar (vmv.x.s, vfmv.f.s, vcpop.m, vfirst.m) the response waits until the
value is known. ``rsp_scalar_o`` carries:

- the scalar result of vmv.x.s (sign-extended from SEW), vfmv.f.s (NaN-boxed
  for SEW 32), vcpop.m and vfirst.m (-1 when no bit is set),
- the new vl for the vsetvl family,
- the old CSR value for a CSR instruction,
- zero otherwise.

A vsetvl-family instruction also sends an early result with the new vl when
it leaves the issue queue. It may overtake retirement responses of older
instructions. It is speculative: if an older instruction traps, the early
result is void, and the vsetvl gets no retirement response.

An FP instruction responds at commit. Its accrued flags follow in a flags
update, and flags updates leave in program order among themselves, each after
the retirement response of its own instruction. ``flags_pending_o`` is high
from the commit of an FP instruction until its flags update has been
transferred, so the core holds any access to fflags or fcsr while it is high.
An FP instruction that raises no flag still sends a flags update with zero.

An FP instruction here is every OPFVV and OPFVF instruction except
vfmv.f.s, vfmv.s.f, vfslide1up.vf and vfslide1down.vf. Those four send no
flags update and do not raise ``flags_pending_o``. Neither does an
instruction that retires as interrupted without executing.

Traps and dead instructions
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A retirement response with status trap or interrupted ends the instructions
after it: every instruction accepted before that response is transferred and
younger than the trapping one is dead. Dead instructions get no response, and
commits and kills that name them are ignored. The core re-issues them after
its handler. The unit accepts new instructions only after the trap response
has been transferred; instructions it accepts before then are dead.

Interrupt request
~~~~~~~~~~~~~~~~~

``irq_req_i`` (level) asks the unit to stop early so that the core can take an
interrupt. While it is high, the oldest uncommitted load or store stops at its
next element-group boundary (segment boundary for segment accesses) and
retires with status interrupted and vstart set to the first element not
completed. A request that still waits for its translation has not been
issued, and the stop may fall before it. A store or a segment load that
still waits in the dispatch queue then stops at the start of the element or
segment that such a request starts in. The store sends the bytes it issued
past that point with their strobes low, and the load writes no field of that
segment. If a read of that segment sent before the stop answers with an
error, the load traps at that segment instead, with cause 5 and the tval of
the failing element, and still writes none of its fields. A load or store that has already issued all its requests, or that
reaches its end before it stops, is not stopped and retires as done, and the
stop passes to the next instruction. An interrupted response therefore
always names an element below vl. Younger instructions are dead as after a
trap. If no instruction is uncommitted, the next instruction to leave the
issue queue retires as interrupted at its own vstart without executing.
Committed instructions keep running, so the interrupted response never waits
for them. While the request is high and an older instruction is still
uncommitted, no further instruction leaves the issue queue.

The oldest uncommitted instruction may still wait behind a window of
committed instructions. A load or store there that has started to generate
addresses stops as above, and its elements 0 to vstart-1 may be written after
the response as for a trap taken there (see Traps). Any other instruction
there, a masked or indexed access that has not started and a
scalar-returning instruction included, retires as interrupted at its own
vstart without executing. vcpop.m, vfirst.m and the other scalar-returning
instructions are never stopped once they have started, because RVV requires
vstart zero for some of them. The core
drops ``irq_req_i`` once it has an interrupted response, or earlier if it no
longer wants the interrupt. A load or store that has been asked to stop
retires as interrupted even if the request falls before it stops. An
instruction stopped before it starts can be of any kind, a vsetvl included,
and then sends no early result.

Fence
~~~~~

===============  ===  =====  ==================================================
signal           dir  width  meaning
===============  ===  =====  ==================================================
fence_req_i      in   1      held high until the ack
fence_has_tag_i  in   1      the fence names an instruction
fence_tag_i      in   5      youngest vector instruction older than the fence
fence_ack_o      out  1      one cycle
===============  ===  =====  ==================================================

The ack comes when the named instruction and every older one have retired and
completed, every read they issued has returned, and every write burst they
issued has its B response. An instruction has retired once its retirement
response has been transferred, so the ack comes no earlier than the cycle in
which the last of those responses is taken. These instructions are waited for
wherever they are when the request arrives, in the issue queue too, whether
the core has committed them yet or not. The named instruction may be accepted
on the issue port as late as the first cycle of the request.

Younger instructions, which the core may have issued speculatively, are not
waited for. The retirement responses of younger instructions are not waited
for either, so the core may hold them back until the ack. While it does, a
younger store may be unable to send its writes: one that waits for a window
slot, or one that trapped before it held a slot and writes its elements 0 to
vstart-1 after its response. The ack never waits for such writes. It may
wait for younger writes that have already been released to memory.

The tag is looked up in the first two cycles of the request, so the core
must not name a tag that it has given, up to the first cycle of the request,
to an instruction younger than the fence. Without a tag, the set waited for
is taken when the fence arrives: every instruction then held outside the
issue queue. A core that has an older vector instruction not yet retired
must therefore name the youngest one with the tag.

A trap or interrupt holds the ack only when it is taken at an instruction
that the fence waits for: the named instruction or an older one, or for a
fence without a tag an instruction already held when the fence arrives. The
ack then comes after the trap response, once the conditions above hold. A
fence that names a tag made dead by a trap waits for that trap in the same
way, because the trapping instruction is older than every dead one.
A trap or interrupt of a younger instruction does not delay the ack, whether
it is taken before or after the request, and the core may hold its response
back like the other younger ones. The core uses the fence before a
scalar access that may touch memory written by vector stores, and before it
changes the translation context. A fence whose named instruction is killed,
while it waits or in the cycle in which it is accepted, is acknowledged once
the instructions older than the killed one are done. Neither the fence nor
the shootdown ack waits for read data of squashed loads.

Error interrupt
~~~~~~~~~~~~~~~

``err_irq_o`` is high while the error log holds a record that needs service
(uncorrectable register-file error, dropped poisoned store element, write
response error). It falls when those records have been popped.

MMU
~~~

===============  ===  =====  ==================================================
signal           dir  width  meaning
===============  ===  =====  ==================================================
mmu_req_valid_o  out  1
mmu_req_ready_i  in   1
mmu_req_vpn_o    out  52     virtual page number (address bits 63 to 12)
mmu_req_store_o  out  1      0 load, 1 store
mmu_rsp_valid_i  in   1      one response per request, in request order
mmu_rsp_ppn_i    in   44     physical page number (address bits 55 to 12)
mmu_rsp_size_i   in   2      0 4 KiB, 1 2 MiB, 2 1 GiB
mmu_rsp_fault_i  in   2      0 none, 1 page fault, 2 access fault
===============  ===  =====  ==================================================

Responses carry no ready; the unit always accepts them. The unit keeps at most
four requests outstanding. For a 2 MiB or 1 GiB page the low bits of
``mmu_rsp_ppn_i`` below the page size are ignored. The MMU checks permissions
for the access type and the core's current privilege, SUM and MXR, and faults
any access that is not allowed, including vector access to memory that is not
idempotent. A fault is reported as a page fault (cause 13 or 15) or an access
fault (cause 5 or 7) in the trap.

Shootdown
~~~~~~~~~

=============  ===  =====  ====================================================
signal         dir  width  meaning
=============  ===  =====  ====================================================
sfence_req_i   in   1      held high until the ack
sfence_kind_i  in   2      0 all, 1 by ASID, 2 by virtual page
sfence_asid_i  in   16
sfence_vpn_i   in   52
sfence_ack_o   out  1      one cycle
=============  ===  =====  ====================================================

The micro-TLB holds no address-space or privilege context, so a flush by ASID
flushes every entry. The ack means that no later access uses the old mapping:
matching entries are invalid, every MMU request sent before the shootdown has
been answered, and every access translated before the shootdown has received
its last read beat or its write response, or has been squashed. A response
to a request sent before the shootdown is used for that access only and is
not kept. The core must flush all entries, with no vector memory instruction
in flight (use the fence), after a change of satp, privilege, SUM or MXR and
before it issues the next vector instruction.

AXI4 master
~~~~~~~~~~~

The unit is an AXI4 master with 256-bit data and 56-bit addresses.

- Every read uses ARID 0 and every write AWID 0, so read data and write
  responses return in request order.
- Bursts are INCR with 1 to 4 beats of 32 bytes (size 5), start on a beat
  boundary and never cross a 4 KiB boundary.
- A unit-stride or whole-register access sends one burst for each 128-byte
  aligned block that its bytes touch. A masked unit-stride access sends, in
  each such block, one burst for every run of consecutive beats that hold an
  active element.
- At most 16 read bursts and 16 write bursts are outstanding.
- ``m_axi_rready_o`` is high whenever the unit is out of reset, because a read
  is sent only with load-buffer space for all its beats. The unit may hold
  ``m_axi_bready_o`` low. WVALID of a burst never rises before its AWVALID,
  and the slave may take either of the two first.
- A write beat carries only bytes of committed store elements. A store's
  bytes are written in element order, and repeated addresses are written in
  element order.
- A read may be issued for a load that is later squashed, and its data is
  then discarded. Loads send reads up to eight instructions ahead of their
  commit, while older instructions have not yet committed. Memory that vector
  loads can reach must therefore be idempotent.
- A store's address is translated, and its bursts enter the write tracker,
  before the store commits. No AW or W leaves for an element before that
  element commits.
- A write burst's AW is sent once the first beat of its data has been read
  from the register file and either the whole store has committed or the
  burst's last element has committed with all the burst's data read. The
  first W beat can be valid in the same cycle as its AW. Every later W beat
  is sent in the cycle after its data is packed, or when the channel frees,
  so WVALID can drop between the beats of one burst.
- A read whose bytes overlap a write burst still waiting for its B response
  is issued only after that response.
- SLVERR or DECERR on a read beat is a precise load access fault (cause 5) at
  the first active element with a byte in that beat. Data of every later beat
  of that load is discarded. SLVERR or DECERR on a write
  response is logged with the virtual address of the burst's first element
  and the instruction's tag, and raises the error interrupt. No element is
  replayed, and the store has already retired as done.

Port summary (PV-E)
-------------------

PV-E has the issue, commit and kill, response, interrupt, fence and error
interrupt ports of PV-A, with the same widths. It has no MMU or shootdown
port. The AXI4 master is replaced by a tightly coupled memory port.

================  ===  =====  ================================================
signal            dir  width  meaning
================  ===  =====  ================================================
tcm_req_valid_o   out  1
tcm_req_ready_i   in   1
tcm_req_addr_o    out  32     byte address, 8-byte aligned
tcm_req_we_o      out  1
tcm_req_wdata_o   out  64
tcm_req_strb_o    out  8
tcm_rsp_valid_i   in   1      one response per request, in request order
tcm_rsp_rdata_i   in   64
tcm_rsp_err_i     in   1
================  ===  =====  ================================================

Addresses are physical. Each element is checked against the TCM window and
the range regions (see CSRs). A miss is a precise access fault (cause 5 or 7)
at that element.

- Every request moves one 8-byte beat. A read request has ``tcm_req_strb_o``
  zero.
- The TCM performs requests in the order it accepts them. It answers every
  request, read or write, with exactly one response, in request order and at
  least one cycle after the request was accepted. Responses have no ready.
  The unit keeps at most 8 requests awaiting their responses.
- ``tcm_rsp_rdata_i`` is used only in the response to a read.
- A read response with ``tcm_rsp_err_i`` set is a precise load access fault
  (cause 5) at the first active element with a byte in that beat, as for an
  AXI read error.
- A write response with ``tcm_rsp_err_i`` set is logged as for an AXI write
  response error, with the virtual address of the first element of its store
  burst and the instruction's tag, and raises the error interrupt. Store
  bursts are formed as on the AXI port with 8-byte beats, so a unit-stride
  store has one burst for each 32-byte aligned block it touches, although
  the bursts do not appear on the TCM port.

Writes are answered only so that the error bit has a way back. A read whose
bytes overlap a store burst still waiting for write responses is sent only
after the last of them.

The TCM window covers 0x8000_0000 to 0x801F_FFFF (2 MiB) and allows reads and
writes. It is set by the parameters ``TCM_BASE`` and ``TCM_BYTES`` of
``pv_vpu_e``, both multiples of 4 KiB. An element with a byte at or above
4 GiB always faults, because the TCM port carries 32-bit addresses.

Instruction behaviour
---------------------

The unit implements RVV 1.0 with these choices:

- Tail-agnostic and mask-agnostic elements keep their old values.
- vstart is honoured by every instruction. The instructions that RVV allows
  to raise an illegal-instruction exception for a nonzero vstart (vcpop.m,
  vfirst.m, viota.m, vcompress.vm, vmsbf.m, vmsif.m, vmsof.m and the
  reductions) do so.
- After every vector instruction other than a CSR access that retires as
  done, vstart is zero. A CSR instruction that does not write vstart leaves it
  unchanged.
- vmv.s.x and vfmv.s.f write element 0 whenever vstart is below vl.
- Unordered indexed accesses are performed in element order.
- Misaligned elements are supported and never raise an address-misaligned
  exception. An element that straddles a beat is assembled from both beats.
- The vsetvl family sets vl to the smaller of AVL and VLMAX. With rs1 and rd
  both x0, vl becomes the smaller of the old vl and the new VLMAX.
- Masked-off and prestart elements make no memory access. A masked
  unit-stride access moves whole beats that hold at least one active element.
  A load reads the bytes of inactive elements in those beats and discards
  them, and a store sends them with their strobes low. A beat with no active
  element is never read or written, so a page that holds no active element is
  not translated and cannot fault.
- Segment accesses are performed segment by segment, field by field. vstart
  counts segments.
- An interrupt stops a segment access only between two segments, so a stopped
  segment access has written whole segments. A unit-stride segment access
  that is not masked stops only where one of its requests ends on a segment
  boundary, and it can run to its end before it stops, unless it still waits
  in the dispatch queue (see Interrupt request). One that runs to its end
  retires as done.
- Every OPFVV and OPFVF encoding is illegal while the ``issue_frm_i`` it was
  issued with holds a reserved rounding mode (5 to 7), also where it does
  not round and where vl is zero.

FP reduction order
~~~~~~~~~~~~~~~~~~

vfredosum and vfwredosum add in element order. The running value starts at
vs1[0], and each active element of vs2 is added to it in ascending index with
one rounding per addition. vfwredosum widens each element to 2 x SEW exactly
before it is added.

vfredusum, vfwredusum, vfredmin and vfredmax combine their elements in the
fixed order below, which decides the rounding and the flags. Let L be the
number of lanes (4 in PV-A, 2 in PV-E) and E the number of source elements in
one lane word (64 / SEW in PV-A, 1 in PV-E). Element i of vs2 lies in element
group g = i / (L x E), lane l and slot k, where i mod (L x E) = E x l + k.

- Each lane has E adder streams for vfredusum, vfredmin and vfredmax, one per
  slot, and element i goes to stream (l, k) as its entry number j = g.
  vfwredusum has one stream per lane, and element i enters stream l with
  entry number j = 2g + k (PV-A only, since PV-E has no FP64).
- Each stream keeps four partial values. Entry j is combined into partial
  value j mod 4, in ascending j.
- Each stream's result is (P0 + P1) + (P2 + P3). In PV-A at FP32 the two
  streams of a lane are then combined as stream 0 + stream 1.
- The lane results are combined as (lane 0 + lane 1) + (lane 2 + lane 3) in
  PV-A and as lane 0 + lane 1 in PV-E.
- The result is vs1[0] + that total.

Every "+" above is an addition rounded once under frm for vfredusum and
vfwredusum, and a minimum or maximum for vfredmin and vfredmax. An element
that is masked off or at or past vl is absent, and every partial value starts
absent. Combining a value with an absent one gives the value unchanged and
performs no operation, and combining two absent values gives an absent value.
vfwredusum widens each element to FP64 exactly as it enters, and a signalling
NaN keeps its kind through the widening. If the total is absent, the result
is vs1[0] unchanged. fflags are the OR of the flags of every operation
performed.

Memory access forms
~~~~~~~~~~~~~~~~~~~

The load-store unit takes every form of RVV 1.0 loads and stores in both
builds.

=========================  ==========================================
form                       instructions
=========================  ==========================================
unit-stride                vle, vse
strided                    vlse, vsse
whole register             vl<n>re, vs<n>r
fault-only-first           vle<eew>ff
mask                       vlm.v, vsm.v
indexed                    vluxei, vloxei, vsuxei, vsoxei
segment                    vlseg, vsseg, vlsseg, vssseg, vlseg<nf>e<eew>ff
indexed segment            vluxseg, vloxseg, vsuxseg, vsoxseg
=========================  ==========================================

A fault-only-first load is performed like a unit-stride load, masked or not.
No younger instruction leaves the issue queue until the load's final vl is
known, so a younger vsetvl-family instruction sends its early result with the
trimmed vl. Reads for elements past the trim point may already have been
sent, and their data is discarded. The trap rule is given under Traps.

vlm.v and vsm.v move ceil(vl / 8) bytes from the base address, like a
unit-stride access at EEW 8 with every element active. Bytes of the
destination register past that count keep their old values.

An indexed access moves data elements of SEW bits, and its width field gives
the EEW of the indices in vs2. The address of element i is the base plus
index i zero-extended to 64 bits. The index group has EMUL = EEW / SEW x LMUL,
which must lie between 1/8 and 8, or the instruction is illegal (cause 2).
Index EEW 64 is illegal in PV-E, whose ELEN is 32. A register read at two
EEWs is illegal too, with v0 read as a mask counted as EEW 1, so a masked
access cannot take its indices from v0 and a store cannot take data and
indices of different EEWs from one register. The same rule makes every
masked store whose data group starts at v0 illegal. Ordered and unordered forms
behave alike, so a store with repeated addresses leaves the value of the last
active element.

An indexed segment access takes one index per segment. Field f of segment i
is at the base plus index i plus f x SEW / 8, and each field group has EMUL =
LMUL. The index group follows the rules of the indexed forms above. The
field groups must fit in eight registers (nf x EMUL at most 8, with EMUL
counted as 1 below 1) and end at or below v31, and the destination of a load
must not overlap the index group at all, whatever the two EEWs. A store may
take its indices from a field group only at equal EEWs. Any other case is
illegal (cause 2). vstart, traps and interrupts follow the rules of the other
segment forms.

Traps
-----

Only memory instructions, instructions that return a scalar and illegal
instructions trap. A trap is precise: elements below vstart have been written
to registers and memory, later elements are untouched, and younger
instructions have no effect.

==================================================  =====  =================  ================
event                                               cause  tval               vstart
==================================================  =====  =================  ================
illegal encoding, vill, illegal vtype-dependent op  2      instruction word   unchanged
read access fault (MMU, R-channel error, range)     5      element's address  faulting element
write access fault (MMU, range)                     7      element's address  faulting element
load page fault                                     13     element's address  faulting element
store page fault                                    15     element's address  faulting element
poisoned index word of an element                   19     0                  that element
poisoned value feeds a scalar result                19     0                  0
poisoned v0 word governs an element of masked load  19     0                  governed element
==================================================  =====  =================  ================

Every encoding that RVV 1.0 reserves traps with cause 2: misaligned or
overlapping register groups, unused function codes, reserved lumop and sumop
values and element widths the build does not support. A cause 2 trap leaves
vstart at the value it had before the instruction.

For an element that straddles a page, tval is the element's own address
whichever half faults, and the element is not written if either half faults.

A load or store can trap, or be stopped by the interrupt request, before it
holds a window slot, once its fault or stop point was found ahead of the
window and every earlier element is complete (loads: returned without error,
stores: translated). Its elements 0 to vstart-1, and for a segment access
the fields of segment vstart given below for segment accesses,
are then written to registers or memory after the response. They are visible to everything
ordered after the trap: later vector instructions, vector CSR accesses (which
wait for them), scalar accesses behind a fence and the end event described
under Verification monitor. Cause, tval and vstart are those of the same trap
taken from the window, and the instruction sends no second response. A store
that waits there sends no write burst before it holds its slot and has read
the burst's data. This holds for segment stores and fault-only-first loads as
well. A fault-only-first load whose translation or read faults past element 0
(past segment 0) is trimmed there in the same way. It retires as done with
the trimmed vl, and its elements below that vl are written after the
response.

A load or store that traps while it holds its window slot may likewise
answer before its data path has finished, once its fault is known and every
earlier element is complete. Its elements 0 to vstart-1 (and the fields of
segment vstart before the faulting field) are then written after the
response, under the same rules of visibility and with the same end event.

Fault-only-first loads trap only when the faulting element is element 0. A
fault at any later element k, a read access fault from the bus included,
trims vl to k, the load retires as done with vl
equal to k, and no element from k on is written. This holds whatever vstart
and the mask are.

For segment accesses, the fields of the faulting segment before the faulting
field are written, except after a stop (see Interrupt request), and the rest
of that segment is not, in registers for a load and in memory for a store. vstart is the segment index. For a
fault-only-first segment load, k above counts segments: a fault in any field
of segment 0 traps, and a fault in segment k > 0 trims vl to k and leaves
every field of segment k unwritten.

A masked load cannot tell which elements of a poisoned v0 word are active, so
it traps with cause 19 at the first element at or above vstart (and below vl)
that the poisoned word governs. Elements below that element are written as
usual, and no element from it on is accessed or written. The trap is taken
exactly like a fault of that element: a fault or bus error of a lower element
is reported instead, and a fault-only-first load traps rather than trimming
vl. A poisoned v0 word that governs only elements below vstart or from vl on
has no effect. The load traps again on restart unless the handler has
rewritten v0.

An indexed access whose active element has a poisoned index word traps with
cause 19 (tval 0) at that element, load or store. Elements below it are
written, and no element from it on is accessed. A poisoned index word of an
element that is masked off or below vstart has no effect. In an indexed
segment access the word belongs to a segment, which traps before its field 0,
so vstart is that segment and none of its fields is written.

A poisoned store element (data or mask) is not written: its byte strobes are
dropped and the drop is logged. Elements dropped for a poisoned mask word are
not translated either, and they are logged in one record per execution of the
store, with the virtual address of the first such element. Poison never
leaves the unit.

An arithmetic instruction masked by a poisoned v0 word cannot tell its
inactive elements either. It writes every body element of the group that the
word governs, and those lane words are poisoned. The flags (vxsat, fflags)
are still taken from the elements that the decoded mask marks active.

CSRs
----

The core forwards Zicsr instructions on these addresses. A CSR instruction
waits until every earlier vector instruction has retired and completed.

=========  ========  ===  =========================================================
address    name      acc  content
=========  ========  ===  =========================================================
0x008      vstart    rw   first element to execute
0x009      vxsat     rw   bit 0, fixed-point saturation flag
0x00A      vxrm      rw   bits 1 to 0, fixed-point rounding mode
0x00F      vcsr      rw   bit 0 vxsat, bits 2 to 1 vxrm
0xC20      vl        ro
0xC21      vtype     ro   vill in bit 63
0xC22      vlenb     ro   VLEN / 8
0x8C0      pverrinf  rw   error log head record (see below), writes ignored
0x8C1      pverradr  rw   head record: virtual address for memory events,
                           copy number for register-file events (read
                           ports 0 to 2, write-merge copy 3, mask copy 4),
                           writes ignored
0x8C2      pverrpop  wo   any write pops the head record, reads as zero
0x8C3      pverrovf  rw   records lost to a full log, a write clears it
0x8C4      pvscrub   rw   scrubber control
0x8D0+2i   pvrgnb_i  rw   PV-E region i base address (i = 0 to 3)
0x8D1+2i   pvrgnc_i  rw   PV-E region i limit and permissions
=========  ========  ===  =========================================================

A write to a read-only CSR, or any access to an address not in this table for
the build, is an illegal instruction.

pverrinf fields:

=========  ============================================================
bits       field
=========  ============================================================
63         valid, a record is present
62         irq, the record needs service
2 to 0     kind: 0 corrected, 1 uncorrectable, 2 poisoned store element
           dropped, 3 write response error, 4 scrub corrected,
           5 scrub uncorrectable
7 to 3     vector register
11 to 8    word of the register within its lane
13 to 12   lane
15 to 14   physical copy: read port 0 to 2, or 3 for the write-merge
           copy and the mask copy
23 to 16   syndrome
28 to 24   tag of the instruction (memory events)
=========  ============================================================

The log holds eight records. The last two places are kept for uncorrectable
register-file errors (kinds 1 and 5), so other records are taken only while at
least three places are free. A record that arrives when it cannot be taken is
lost and counted in pverrovf. A poisoned store element dropped while the log
holds a kind 2 record with the same tag is merged into that record and is not
counted, so a store that drops many elements takes one place until that record
is popped.

A register-file error is logged when something reads the word that holds it:
a read port, the write-merge read of a partial write or undo capture, a mask
read of the v0 copy, or the scrubber. The word is then written back to every
copy, corrected or as a poisoned codeword, so later readers see clean data or
poison and the error is logged once. An undo restore of a saved word with an
uncorrectable error also stores it as poison. An error in a word that is
rewritten before any of these reads reaches it is never logged, because no
consumer can have seen it. Note that a write rewrites every lane word of its
row in every copy, taking the bytes it does not enable from the corrected
write-merge read, so a write to one lane of a row also removes errors from
the read-port and v0 copies of the other lanes. Every mask read that meets
an uncorrectable word of the v0 copy logs it, unless that error is already
logged or waiting to be.

pvscrub fields: bit 0 enables the scrubber, bits 31 to 16 hold the interval in
cycles between scrub reads. The reset value enables it with an interval of 64.

pvrgnc_i fields: bit 0 read allowed, bit 1 write allowed, bit 2 region
enabled, bits 63 to 12 the limit (first address past the region, 4 KiB
granules). pvrgnb_i holds the base in bits 63 to 12. An element is allowed
if every byte lies in the TCM window with the right permission or in an
enabled region that allows the access.

Only bits 31 to 12 of a base and bits 32 to 12 of a limit are kept, because
TCM addresses are 32 bits wide. The other bits are ignored on a write and
read as zero. Reset clears every region register, so every region starts
disabled. The window and the regions are made of whole 4 KiB granules, so an
element that crosses a region boundary also crosses a page. It faults if
either part fails, and tval is the element's own address.

Ordering where requests meet
----------------------------

================================================  ==============================
case                                              outcome
================================================  ==============================
commit and kill in one cycle                      commit first, kill names a
                                                  younger instruction
kill of the tag being issued in the same cycle    the new instruction is
                                                  removed too
fence while a trap is being taken                 ack after the trap response
                                                  and the waited writes if the
                                                  fence waits for the trapping
                                                  instruction, otherwise as if
                                                  no trap were taken
shootdown while a miss is outstanding             the response is used once,
                                                  not kept; ack after it
load overlapping a pending store                  the read waits for the B
                                                  response, sees the new data
repeated indices in an ordered indexed store      written in element order
scrub or ECC write-back against a write           the write-back is cancelled,
or an undo restore to the same word               the newer data stays
interrupt and trap on one instruction             whichever reaches the commit
                                                  point first is reported
two early results and retirements in one cycle    early results first, then
                                                  retirements in program order
vector instruction, CSR access or fenced scalar   sees elements 0 to vstart-1
access after a load or store that trapped or      of that access
stopped before it completed
vector load of words written by a store that      waits for the store's elements
trapped or stopped before it completed            0 to vstart-1 and sees them
interrupt request high when an arithmetic         retires as interrupted with
instruction reaches the commit point before its   vstart unchanged, not executed
slot
write burst of a store that has not read its      AW waits for the first W beat
data                                              of its burst
================================================  ==============================

Verification monitor
--------------------

Register writes are observed at the instance ``vrf_wr`` of
``pv_vrf_wr_if`` inside ``pv_vpu_a`` or ``pv_vpu_e``, one cycle after their
grant. Each bank
``b`` presents at most one write per cycle: ``row`` selects the group
``2 * row + b``. A normal write replaces the bytes of the group whose bit in
``be`` is set. Lane word ``l`` is then poisoned when ``poison[l]`` is set,
or when it was poisoned before and some of its bytes are kept. A write with
no enabled byte in a lane word leaves that word and its poison unchanged. A
raw write (undo restore) replaces whole lane words with the codewords in
``raw_cw``, where bits LANE_W-1 to 0 of a codeword hold the data, bit LANE_W
the poison bit and the bits above the check bits. The codeword is decoded
first: a single error is corrected, and a codeword with an uncorrectable
error restores a poisoned word. The architectural register file at any
moment when the unit is idle equals the result of applying every observed
write in order to the state after reset.

The end of a trapped or interrupted access is observed at the signals
``trim_end_valid`` and ``trim_end_tag`` inside ``pv_vpu_a`` or ``pv_vpu_e``.
A load or store that retires with status trap or interrupted may still write
its elements 0 to vstart-1 (and, for a segment access, the fields of segment
vstart before the faulting field) after its response, when it trapped or
stopped before it held a window slot, or when it trapped in its slot ahead
of its completion. For each such response the unit raises
``trim_end_valid`` for one cycle with the instruction's tag once its last
register write has been observed at ``vrf_wr`` (load), or once its last write
beat has been transferred on W or on the TCM port (store). The event may come
in the cycle of the response or later, and events come in program order. A
tag can be reused by a younger instruction before the event of an older
instruction with that tag, so the event names the oldest trapped or
interrupted access with that tag whose event has not come. An illegal load or store and an
instruction stopped before it starts have no writes and get no event.
