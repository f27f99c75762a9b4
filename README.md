# Pilcomayo-VPU

Pilcomayo-VPU is a RISC-V Vector 1.0 coprocessor in SystemVerilog for an RV64
core. The PV-A build has VLEN 512 with four 64-bit lanes. It keeps up to eight
vector instructions in flight with chaining, takes precise traps on any
element of a memory access and protects its registers with SECDED. PV-E is a
Zve32f build of the same units with VLEN 256 and two 32-bit lanes. It checks
physical addresses against a TCM window and four range regions instead of
translating them, and it has a 64-bit tightly coupled memory port instead of
AXI.

```
             issue, commit, kill           response, flags, fence ack
 core ───────────────┐                  ┌─────────────────────────────▶ core
                     ▼                  │
               ┌──────────┐       ┌───────────┐
               │ pv_issue │──────▶│ pv_commit │  undo log, traps, interrupts
               │ queue 4  │       └─────┬─────┘
               └────┬─────┘             │ squash, store release
                    │ dispatch          ▼
               ┌──────────┐       ┌──────────┐      ┌───────────────┐
               │  pv_seq  │──────▶│  pv_lsu  │─────▶│ A: pv_xlate   │◀──▶ MMU (PV-A)
               │ window 8 │       └────┬─────┘      │ E: pv_range   │
               └─┬──────┬─┘            ▼            └───────────────┘
   operands and  │      │         ┌───────────────┐
   write-back    ▼      ▼         │ A: pv_axi     │◀──▶ AXI4 256-bit (PV-A)
          ┌──────────┐ ┌─────────┐│ E: pv_tcm     │◀──▶ TCM 64-bit (PV-E)
          │  pv_vrf  │ │ pv_alu  │└───────────────┘
          │  SECDED  │ │ pv_mul  │
          └────┬─────┘ │ pv_fpu  │
               │       │ pv_perm │
               ▼       └─────────┘
     error log ──▶ err_irq
```

PV-E (`pv_vpu_e`) runs the same units. `make test-top-e` checks the reference
model against Spike at Zve32f and VLEN 256 and runs random programs, reset
tests, TCM errors and range faults at a chosen element on the RTL against the
model. The measured results below are PV-A figures unless they name PV-E.

## Features

- Issue queue of four speculative instructions with commit and kill by tag,
  pre-decode of every RVV 1.0 encoding, vtype-dependent legality, the vsetvl
  family with an early vl result and vector CSR access.
- Eight-slot in-flight window with per-element-group pending masks, chaining
  on the producer's first group, and oldest-first operand and write-back
  arbitration.
- Memory run-ahead: an eight-entry dispatch queue in front of the window,
  loads and stores that generate addresses, translate and send reads while
  they wait in it, and a 64-beat load data buffer that keeps RREADY high.
  The commit point moves over the queue as well, so a queued instruction
  commits, traps or is stopped for an interrupt behind committed work.
- Register file of 4 lane slices by 2 banks with three read ports per bank,
  SECDED over data and a poison bit, correction on read with write-back,
  background scrubbing of every physical copy, a v0 mask copy and an error log.
- Integer and fixed-point lanes at SEW 8 to 64: arithmetic, widening and
  narrowing, carry, compares, logic, shifts, mask logic, saturating, averaging
  and clipping under vxrm with vxsat.
- Multiply and divide at SEW 8 to 64: a four-stage split multiplier per lane
  for vmul, vmulh, widening and multiply-add forms and vsmul under vxrm with
  vxsat, and an iterative divider with early out for vdiv, vdivu, vrem and
  vremu.
- Permute and reduce unit with one cross-lane network: slides, gathers,
  compress, integer tree reductions, mask counts and scans, viota, vid and
  scalar moves. FP reductions run on an add-only pipelined adder per lane:
  unordered sums, minimum, maximum and widening sums take one source group
  per cycle into four interleaved partial values per adder stream and combine
  them in the fixed order of the specification, and ordered sums add one
  element per adder latency, all with their flags.
- FP32 and FP64 lanes with a four-stage fused multiply-add at one element
  group per cycle, widening FP32 to FP64 forms, compares into masks, sign
  injection, min and max, classify, merge, every conversion, the 7-bit
  estimates and iterative divide and square root, in every rounding mode with
  full subnormal support and fflags in program order.
- Unit-stride, strided and whole-register loads and stores at every EEW,
  masked, misaligned and across pages, fault-only-first loads and mask loads
  and stores, over AXI4 with a 16-entry micro-TLB. Masked unit-stride
  accesses go in full bursts of the beats that hold an active element, with
  byte enables on write-back and strobes on store.
- Unit-stride, strided and indexed segment loads and stores of 2 to 8
  fields, masked or not, fault-only-first segment loads, with unit-stride
  segments in full bursts and the register file written in whole field
  groups.
- Ordered and unordered indexed loads and stores at every index EEW and SEW
  of the build, masked or not, with index groups read ahead of the element
  walk and one element address per cycle.
- In-order commit with per-element store release, precise traps and
  interrupts with an eight-group undo log, fence and shootdown handshakes.
- PV-E: the same units at ELEN 32, with physical addresses checked against a
  2 MiB TCM window and four range regions with read and write permission held
  in custom CSRs, and a TCM port that moves one 64-bit beat per cycle, answers
  in order and reports read errors as precise access faults.

## Running

```
make setup                                  # assembler, Spike (once)
make -j"$(nproc)" lint test elab formal mutants coverage    # what CI runs
```

`.ci/run` installs what these targets need, sets `CI=true` and runs the
second command. In a fresh clone with an empty `HOME` it passed in 14 min
49 s with `make -j8` on commit 10795a0, against an aim of 30 minutes, while
two synthesis runs shared the eight cores. On commit fd8ee4a it had passed
in 18 min 7 s on eight cores that ran nothing else. With `make -j2`
on two cores reserved for it (`taskset -c 0,1`) it passed in 53 min 36 s on
commit 7d2336d, against an aim of 100 minutes, while the other six cores
were idle. On commit 13f8335 it had taken 90 min 13 s while other builds
kept the other six cores busy. Under
`make -jN` the unit tests,
the top-level lists, the mutants and the proofs share N job slots through
make's jobserver, and `JOBS` caps the runs of each list, mutant table or
proof list (2 by default, the core count when `CI=true`). Each harness is
built once per build folder and shared by every list. PV-E lines that move
the TCM window with `+tcm_base` run on a harness of their own, which is
built without coverage counters when the first of them starts. The two harnesses
start first and the PV-A lists, longest first, follow them: they wait for
the harness at its build lock rather than in make, so make starts them ahead
of the unit tests, mutants and proofs. A list whose own run has ended hands
a job token back while its last runs finish. Each top-level run may take 600
CPU-seconds (`TOP_TIMEOUT`) and four times that in wall time.
The Verilator run-time library is compiled through ccache when it is
installed, so every testbench after the first reuses it. The harnesses
compile the design at `-O1`, which compiles in about two thirds of the time
of `-O2` and runs in about 9 % less CPU time. The unit testbenches are
compiled at `-O1` too, in place of Verilator's `-Os`, and mutated copies
compile their model without optimization.

Every top-level run compares the register writes of each retired instruction
with the reference model, and the whole register file at traps, interrupts
and the end of the program. Other targets:

| target | what it runs |
|---|---|
| `make test-<unit>` | one unit testbench: issue, seq, commit, vrf, alu, mul, fpu, lsu, perm, range, tcm, ldbuf |
| `make lint-a`, `make lint-e`, `make elab-a`, `make elab-e` | lint or elaboration of one build; `make lint` and `make elab` run both |
| `make test-spike` | reference model against Spike on the short list and the lists of the FP, multiply, permute and memory-form instructions |
| `make test-top` | the RTL against the reference model on the short list, with the target measurements |
| `make test-directed` | directed top-level programs of the design review and the Murphi cases, fences and shootdowns with instructions in flight, part of `make test` |
| `make test-top-e` | PV-E: the model against Spike at Zve32f and VLEN 256, then the RTL against the model with the TCM model, on random programs, reset tests and range faults at a chosen element, part of `make test` |
| `make test-soak` | random and directed programs under register-file bit flips and double-bit errors placed at chosen instructions, part of `make test` |
| `make test-units` | the top-level lists of the multiply, FP and permute units, the IMDCT programs and the fault-only-first, mask, masked, segment and indexed access campaigns on the RTL, part of `make test` |
| `make test-top-<list>` | one top-level list alone: `mul`, `fp`, `perm`, `imdct`, `mem_fof`, `mem_mask`, `mem_masked`, `mem_segment`, `mem_indexed`, and `e_short`, `e_directed`, `e_units`, `e_mem_fof`, `e_mem_mask`, `e_mem_masked`, `e_mem_segment`, `e_mem_indexed` on PV-E |
| `make harness`, `make harness-e` | the Verilator harness of PV-A or PV-E, which every top-level list shares |
| `make test-imdct` | the IMDCT programs held to the RMS limit on Spike and the reference model, part of `make test` |
| `make proof-int` | 20 random integer programs: model against Spike, RTL against model |
| `make proof-traps` | random indexed, segment, fault-only-first and mask access programs with faults, bus errors and interrupts at random elements, RTL against model, and `make formal` |
| `make test-long`, `make spike-long` | longer lists, outside CI |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make formal` | the SymbiYosys proofs of chaining order, store release, the load and store buffers and commit progress at the VLEN 128 formal build (`doc/verification.rst`) |
| `make coverage` | the top-level lists of `make test` on both builds, then line and branch coverage of the RTL and the cover points of the bound checkers for each build, held to 90 % unless a shortfall is listed (`dv/coverage`) |
| `make regress` | `make test` with the list lines marked `regress`, the random seeds that CI leaves out because other seeds repeat them, before each release |
| `make synth` | synthesis and slow-corner timing of PV-A, outside CI |
| `make synth-e` | the same synthesis and timing of PV-E, outside CI |
| `make synth-unit UNIT=<module>` | the same flow on one module with flat ports, alone, with the worst slack of each port bus, outside CI |
| `make model` | the Murphi models of commit, store release, the memory run-ahead, commit from the dispatch queue, the fault-only-first trim and the segment cut, each within 300 s of CPU time, outside CI |

Spike comes from the PyPI package `spike` 0.0.5.dev20, which ships the
simulator binary. It needs Debian's `device-tree-compiler` at start-up.
Programs are assembled with Debian's `binutils-riscv64-unknown-elf`.

## Measured results

Trap reports are timed from the faulting response of the trapping access
itself, which is the MMU response with the fault, or the R beat or TCM
response that carries the read error. A load that faults in translation is
timed from the later of that response and the last read beat of its own
earlier elements. Neither port names the instruction, so the testbench
matches responses to the access by page or beat address among the requests
sent after the access was accepted, and takes the first match. Beats of
another load never restart the clock. A PV-E range fault shows on no port
and is not timed.

| figure | target | measured | make target |
|---|---|---|---|
| trap report after a faulting translation response, first element, behind an older LMUL 8 load that still waits for its beats | at most 40 cycles | 84 cycles, missed | `make test-top` (trap_latency) |
| the same with an older LMUL 8 FP64 vfdiv still running | at most 40 cycles | 11 cycles | `make test-top` (trap_latency_fdiv) |
| trap report after the later of the faulting response and the last read beat of the load's earlier elements, fault at an element that straddles or follows a page boundary | at most 40 cycles | 15 cycles | `make test-directed` (trap_latency_page) |
| the same, segment and strided accesses alone in their slot: segment stores and loads, a strided load whose next page translates in 120 cycles, dense strided loads | at most 40 cycles | 8 to 37 cycles | `make test-directed` (trap_latency_seg_store, trap_latency_seg_load, trap_latency_slow_page, trap_latency_dense) |
| trap report after a fault found during run-ahead, window full of committed FP instructions that still run, from the later of the faulting response and the last earlier read beat | at most 40 cycles | 9 cycles | `make test-directed` (ra_window_latency) |
| interrupted response after the request, window full of committed FP instructions that still run, arithmetic instruction queued | at most 40 cycles | 15 cycles | `make test-directed` (ra_irq_committed_window) |
| the same with the request raised while the two LMUL 8 loads that feed the divide still wait for their data, read latency 60 | at most 40 cycles | 92 cycles, missed | `make test-directed` (ra_irq_window_latency) |
| trap report after the faulting response, segment store or fault-only-first load faulting in the dispatch queue behind FP work, read latency 60 | at most 40 cycles | 11 to 71 cycles, missed while the loads that feed the FP work wait for their beats | `make test-directed` (cq_seg_store_page, cq_seg_store_trap, cq_seg_store_straddle, cq_fof_queue, cq_fof_queue_trim) |
| trap report after the R beat or TCM response with the error, unit-stride, strided, segment or whole-register load behind committed FP work, in the dispatch queue (on PV-E several of them in their slot) | at most 40 cycles | 9 to 14 cycles, PV-E 9 to 10 cycles | `make test-directed`, `make test-top-e` (cq_read_error_queued, cq_read_error_forms, cq_read_error_slow_page) |
| trap report after the R beat or TCM response with the error, load of every form that holds its slot while older committed divides write its destination (one LMUL 8 divide, or on PV-E also eight LMUL 8 vfdiv.vv before a segment load) | at most 40 cycles | 9 cycles, PV-E 9 to 10 cycles | `make test-directed`, `make test-top-e` (slot_read_error_forms, slot_read_error_mask_e64, cq_seg_error_waw, cq_seg_error_window) |
| PV-E trap report after the TCM read response that carries the error, strided load faulting at element 5 | at most 40 cycles | 10 cycles | `make test-top-e` (e_tcm_error) |
| read channel use, integer AXPY stand-in, latency 40 to 60 | at least 85 % | 94.7 % | `make test-top` (axpy_int) |
| chained vle32, vfmacc.vv, vse32 at LMUL 8 | last W within 20 cycles of last R | 19 cycles | `make test-top` (chain_fp32) |
| FP32 AXPY read channel use, latency 40 to 60 | at least 85 % | 94.7 % | `make test-top` (axpy_fp32) |
| IMDCT RMS error, FP32 and Q31 programs | at most 8.810e-06 | 2.29e-08 (FP32), 1.02e-08 (Q31) on Spike and the reference model; the RTL matches the model on both | `make test-imdct`, `make test-units` (top_imdct) |
| line and branch coverage of the RTL over the CI lists, each build | at least 90 % each | PV-A 98.35 % and 98.44 %, PV-E 97.26 % and 96.21 %; cover points 125 of 128 and 107 of 120 hit, the rest listed | `make coverage` |
| vfredusum at LMUL 8 and VLMAX, first source read to result write (PV-A) | at most 64 cycles at FP32 and FP64 | 56 (FP32), 51 (FP64) | `make test-perm` |
| vfwredusum at LMUL 8 and VLMAX, the same (PV-A) | at most 80 cycles | 67 | `make test-perm` |
| vfredosum at LMUL 8 and VLMAX, the same (PV-A) | one element per adder latency plus a few cycles, checked as 4 x vl + 12 | 518 for 128 FP32 elements, 262 for 64 FP64 elements | `make test-perm` |

### Synthesis

`make synth` synthesizes the full-size PV-A with the stock OpenROAD flow on
ASAP7 and times it before placement at the slow corner, 2,500 ps on `clk_i`.
The run needs `FLOW_HOME` to point at the flow and writes to
`build/synth`. It fails on a missing report section or negative slack.
Register-file arrays and the load data buffer go to the PDK's register-file
macros, and multipliers to Booth-encoded trees. Identical instances (the
four lanes of a unit, for example) share one module from the front end, so
ABC maps each of them once, and the netlist is expanded into every instance
before timing. `make synth-unit UNIT=<module>` runs one module with flat
ports through the same flow alone, with the same blocks kept whole and its
ports taken as registered, and prints the same report.

The latest full run, on the RTL of commit 10795a0, took 1 h 0 min of wall
time on a shared machine. It gave these cell counts and slow-corner slacks
(worst slack of paths ending in each unit):

| unit | cells | area (um2) | worst slack (ps) |
|---|---|---|---|
| `u_alu` | 62,467 | 7,363 | met |
| `u_axi` | 62,109 | 9,497 | -221 |
| `u_commit` | 83,163 | 9,987 | met |
| `u_errlog` | 4,840 | 676 | met |
| `u_fpu` | 341,711 | 41,237 | met |
| `u_issue` | 8,786 | 1,106 | met |
| `u_lsu` | 352,203 | 44,559 | -279 |
| `u_mul` | 218,651 | 26,391 | met |
| `u_perm` | 191,258 | 23,408 | met |
| `u_seq` | 127,442 | 14,373 | met |
| `u_vrf` | 76,610 | 16,506 | met |
| `u_xlate` | 17,451 | 2,525 | met |
| total | 1,546,691 and 69 macros | | -279 |

| figure | target | measured | make target |
|---|---|---|---|
| worst setup slack at 2,500 ps, slow corner, before placement | at least 0 ps | -279 ps on 10795a0, -254 ps on 2ae1dcf, -317 ps on ee863a8, -587 ps on d556d60, missed | `make synth` |

Only paths from the AXI read valid input fail, with its 1,000 ps input
delay, and the total negative slack is -235 ns. The input reaches the load
write-back queue 279 ps late (903 endpoints) and the load buffer's read
pointer 221 ps late (16 endpoints). The run on commit 2ae1dcf, before the
fence waited only for released writes, gave the best figure so far, -254
ps (-157 ns), on the same two paths and on the commit unit's squash
register into the load-store unit's index-stage address (-21 ps). The
commit unit sends the interrupt stop to the load-store unit from
registers, and its queued status only selects between two precomputed
commit scans, so neither the response-queue head nor the queued memory id
reaches the index stage or the oldest uncommitted slot any more. No
timed path runs from an input port to an output port. The earlier runs are in the
architecture note (Synthesis), and the failing paths are listed in
`doc/known_issues.rst`. No layout has been run yet.

Whole units behind the flat-port wrappers of `syn/wrap` were timed alone
with `make synth-unit UNIT=<wrapper>`. Every port is taken as registered on
the other side, so a path that crosses units is timed here only over its
own part, and only `make synth` times it whole. The lanes and other large
blocks stay whole in these runs. Earlier runs flattened each unit into one
ABC run, which the FPU never finished.

| wrapper | unit | RTL commit | cells | worst slack (ps) |
|---|---|---|---|---|
| `pv_alu_flat` | ALU | c07ddf6 | 63,838 | 1,305 |
| `pv_mul_flat` | multiply and divide | c07ddf6 | 217,876 | 1,017 |
| `pv_fpu_flat` | floating point | c07ddf6 | 344,425 | 585 |
| `pv_perm_flat` | permute and reduce | c07ddf6 | 189,865 | 347 |
| `pv_seq_flat` | sequencer | c07ddf6 | 123,909 | 182 |
| `pv_vrf_flat` | register file | c07ddf6 | 76,829 and 64 macros | 1,174 |
| `pv_commit_flat` | commit and trap | 421d53e | 82,096 | 486 |
| `pv_issue_flat` | issue and decode | c07ddf6 | 8,554 | 1,420 |
| `pv_xlate_flat` | translation | 75a5cd7 | 17,064 | 1,552 |
| `pv_lsu_flat` | load-store | 325b968 | 289,037 | 62 |
| `pv_axi_flat` | AXI memory interface | 75a5cd7 | 63,075 and 5 macros | 578 |
| `pv_errlog_flat` | error log | 75a5cd7 | 4,864 | 1,717 |

Blocks of the FPU and the permute unit were also timed alone (the FP lane
717 ps, the FP reduction engine 734 ps), and `doc/architecture.rst` lists
every module timed alone. The run also prints the worst slack of each port
bus, which is the time left for another unit's logic on that side. The
sequencer's read grant into the ALU, MUL, FPU and permute unit, and the
commit unit's oldest uncommitted slot into the load-store unit's store
progress lookup, meet in the full runs on 2ae1dcf and 10795a0.

`make synth-e` runs PV-E (`pv_vpu_e`) through the same flow, SDC and report
checks, from a config of its own (`syn/config_e.mk`) that shares every
other setting with PV-A's (`syn/flow.mk`). Its 16 register-file arrays of
64 words go to one `fakeregfile_64x64` macro each. The latest run, on the
RTL of commit 10795a0, took 30 min of wall time at most 2.1 GB on a shared
machine and meets 2,500 ps before placement with 4.8 ps to spare. It gave
these cell counts and slow-corner slacks:

| unit | cells | area (um2) | worst slack (ps) |
|---|---|---|---|
| `u_alu` | 17,270 | 2,188 | met |
| `u_commit` | 72,252 | 8,547 | met |
| `u_errlog` | 4,959 | 675 | met |
| `u_fpu` | 58,095 | 7,558 | met |
| `u_issue` | 8,631 | 1,092 | met |
| `u_lsu` | 209,810 | 27,088 | met |
| `u_mul` | 40,659 | 5,066 | met |
| `u_perm` | 38,355 | 4,991 | met |
| `u_range` | 2,362 | 319 | met |
| `u_seq` | 120,698 | 14,039 | met |
| `u_tcm` | 23,294 | 3,220 | met |
| `u_vrf` | 30,218 | 7,570 | met |
| total | 626,603 and 16 macros | | 4.8 |

| figure | target | measured | make target |
|---|---|---|---|
| PV-E worst setup slack at 2,500 ps, slow corner, before placement | at least 0 ps | 4.8 ps on 10795a0, met before placement; -74 ps on 2ae1dcf, -451 ps on d24f784 | `make synth-e` |

The run before, on commit 2ae1dcf, missed by 74 ps (-0.44 ns): the commit
unit's squash register reached the load-store unit's index-stage address
74 ps late (4 endpoints) and the store-data request slot the read-group
count 67 ps late (7 endpoints). The two runs differ only in the fence,
window entry during a trap and the owed-write flag, so the margin of either run is within the run-to-run
variation of the mapping. No timed path runs from an input port to an
output port. No layout has been run, so wiring is not yet counted. The
earlier runs are in `doc/architecture.rst` (Synthesis).

## Release history

| release | proof | make target |
|---|---|---|
| 0.1 | random integer programs match Spike: the same 20 generated programs agree between the reference model and Spike, and between the RTL and the reference model with wrong-path kills and interrupts (20 of 20 each) | `make proof-int` |
| 0.2 | chaining and precise traps: random indexed, segment, fault-only-first and mask access programs with page faults, bus errors and interrupts at random elements match the reference model (11 of 11), and SymbiYosys proves chaining order (unbounded) and store release (bounded at 11 cycles) at the VLEN 128 build | `make proof-traps` |
| 0.3 | multiply, FP, fixed point and permute: softfloatpy operation vectors of every FP operation, rounding mode and special value pass in the FPU testbench, and the FP32 and Q31 IMDCT programs stay within the RMS limit on Spike and the reference model, with the RTL matching the model | `make test-fpu`, `make test-imdct`, `make test-top-imdct` |

## Documents

- `doc/interface.rst`: ports, CSRs, traps and ordering rules.
- `doc/architecture.rst`: the microarchitecture and its budgets.
- `doc/design_review.rst`: faults found in the plan and their fixes.
- `doc/model_checking.rst`: the Murphi models and what they found.
- `doc/verification.rst`: the formal proofs, their assumptions and depths.
- `doc/imdct.rst`: the IMDCT test program and its accuracy measure.
- `doc/known_issues.rst`: what does not work yet.
- `include/pv_vpu_regs.h`: CSR addresses and fields for software.
