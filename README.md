# Pilcomayo-VPU

Pilcomayo-VPU is a RISC-V Vector 1.0 coprocessor in SystemVerilog for an RV64
core. The PV-A build has VLEN 512 with four 64-bit lanes. It keeps up to eight
vector instructions in flight with chaining, takes precise traps on any
element of a memory access and protects its registers with SECDED. PV-E, a
Zve32f build with VLEN 256, two 32-bit lanes and a TCM port, is specified in
`doc/interface.rst` but not yet built.

```
             issue, commit, kill           response, flags, fence ack
 core ───────────────┐                  ┌─────────────────────────────▶ core
                     ▼                  │
               ┌──────────┐       ┌───────────┐
               │ pv_issue │──────▶│ pv_commit │  undo log, traps, interrupts
               │ queue 4  │       └─────┬─────┘
               └────┬─────┘             │ squash, store release
                    │ dispatch          ▼
               ┌──────────┐       ┌──────────┐      ┌──────────┐
               │  pv_seq  │──────▶│  pv_lsu  │─────▶│ pv_xlate │◀──▶ MMU
               │ window 8 │       └────┬─────┘      │ uTLB 16  │
               └─┬──────┬─┘            ▼            └──────────┘
   operands and  │      │         ┌──────────┐
   write-back    ▼      ▼         │  pv_axi  │◀──▶ AXI4 256-bit
          ┌──────────┐ ┌────────┐ └──────────┘
          │  pv_vrf  │ │ pv_alu │
          │  SECDED  │ └────────┘
          └────┬─────┘
               ▼ error log ──▶ err_irq
```

Multiply and divide, floating point and permute are not built yet. Their
instructions, and indexed, segment, fault-only-first and mask accesses, raise
an illegal-instruction trap in this build.

## Features

- Issue queue of four speculative instructions with commit and kill by tag,
  pre-decode of every RVV 1.0 encoding, vtype-dependent legality, the vsetvl
  family with an early vl result and vector CSR access.
- Eight-slot in-flight window with per-element-group pending masks, chaining
  on the producer's first group, and oldest-first operand and write-back
  arbitration.
- Register file of 4 lane slices by 2 banks with three read ports per bank,
  SECDED over data and a poison bit, correction on read with write-back,
  background scrubbing of every physical copy, a v0 mask copy and an error log.
- Integer and fixed-point lanes at SEW 8 to 64: arithmetic, widening and
  narrowing, carry, compares, logic, shifts, mask logic, saturating, averaging
  and clipping under vxrm with vxsat.
- Unit-stride, strided and whole-register loads and stores at every EEW,
  masked, misaligned and across pages, over AXI4 with a 16-entry micro-TLB.
- In-order commit with per-element store release, precise traps and
  interrupts with an eight-group undo log, fence and shootdown handshakes.

## Running

```
make setup            # assembler, Spike (once)
make lint test elab   # what CI runs, with make mutants
```

`.ci/run` installs what these targets need and runs `make lint test elab
mutants`. Other targets:

| target | what it runs |
|---|---|
| `make test-<unit>` | one unit testbench: issue, seq, commit, vrf, alu, lsu |
| `make test-spike` | reference model against Spike on the short program list |
| `make test-top` | the RTL against the reference model on the short list |
| `make test-directed` | directed top-level programs of the design review and the Murphi cases, part of `make test` |
| `make proof-int` | 20 random integer programs: model against Spike, RTL against model |
| `make test-long`, `make spike-long` | longer lists, outside CI |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make synth` | synthesis and slow-corner timing of PV-A, outside CI |
| `make model` | the Murphi models of commit and store release, outside CI |

Spike comes from the PyPI package `spike` 0.0.5.dev20, which ships the
simulator binary. It needs Debian's `device-tree-compiler` at start-up.
Programs are assembled with Debian's `binutils-riscv64-unknown-elf`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| trap report after a faulting translation response, first element | at most 40 cycles | 17 cycles | `make test-top` (trap_latency) |
| read channel use, integer AXPY stand-in, latency 40 to 60 | at least 85 % | 70.3 %, missed | `make test-top` (axpy_int) |
| chained vle32, vfmacc.vv, vse32 at LMUL 8 | last W within 20 cycles of last R | not measured, needs the FPU | |
| FP32 AXPY read channel use | at least 85 % | not measured, needs the FPU | |
| IMDCT RMS error | at most 8.810e-06 | not measured, needs the FPU | |

### Synthesis

`make synth` synthesizes the full-size PV-A with the stock OpenROAD flow on
ASAP7 and times it before placement at the slow corner, 2,500 ps on `clk_i`.
The run needs `FLOW_HOME` to point at the flow and writes to
`build/synth`. It fails on a missing report section or negative slack.

The first run, on the RTL before the timing fixes and with the register file
still in flops, took 1 h 53 min of wall time (59 min of CPU) on a shared
machine and at most 2.6 GB. It gave these cell counts and slow-corner slacks
(worst slack of paths ending in each unit).

| unit | cells | area (um2) | worst slack (ps) |
|---|---|---|---|
| `u_alu` | 66,379 | 7,659 | -624 |
| `u_axi` | 46,815 | 6,388 | met |
| `u_commit` | 50,886 | 6,386 | -258 |
| `u_errlog` | 4,912 | 670 | met |
| `u_fpu_absent` | 500 | 36 | met |
| `u_issue` | 9,483 | 1,183 | met |
| `u_lsu` | 124,029 | 16,415 | -761 |
| `u_mul_absent` | 500 | 36 | met |
| `u_perm_absent` | 500 | 36 | met |
| `u_seq` | 125,267 | 13,621 | -665 |
| `u_vrf` | 474,757 | 65,652 | met |
| `u_xlate` | 17,581 | 2,530 | met |
| total | 921,609 | | -761 |

| figure | target | measured | make target |
|---|---|---|---|
| worst setup slack at 2,500 ps, slow corner, before placement | at least 0 ps | -761 ps, missed | `make synth` |

The register-file macros and the restructured sequencer arbiters have not
been through a complete run yet. No layout has been run yet.

## Release history

| release | proof | make target |
|---|---|---|
| 0.1 | random integer programs match Spike: the same 20 generated programs agree between the reference model and Spike, and between the RTL and the reference model with wrong-path kills and interrupts (20 of 20 each) | `make proof-int` |

## Documents

- `doc/interface.rst`: ports, CSRs, traps and ordering rules.
- `doc/architecture.rst`: the microarchitecture and its budgets.
- `doc/design_review.rst`: faults found in the plan and their fixes.
- `doc/model_checking.rst`: the Murphi models and what they found.
- `doc/known_issues.rst`: what does not work yet.
- `include/pv_vpu_regs.h`: CSR addresses and fields for software.
