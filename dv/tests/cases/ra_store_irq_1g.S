.include "pv_env.inc"
.equ LOW_BASE,  0x7FE00000
.equ LOW_LAST,  0x7FFFF000

PV_PROLOGUE 0x72be5d74f27b896f

  # PAGE TABLES
  # RAM becomes one 1 GiB page at its own address. The 4 KiB pages at
  # LOW_BASE map the data region again, and the page at LOW_LAST maps
  # DATA_BASE + 0x4000, so a store from LOW_LAST + 0xF00 runs out of a
  # 4 KiB page into the 1 GiB page at RAM_BASE.
  la t0, pt_root
  la t1, pt_low_l1
  srli t2, t1, 12
  slli t2, t2, 10
  ori t2, t2, PTE_V
  sd t2, 8(t0)
  la t2, pt_low_l0
  srli t3, t2, 12
  slli t3, t3, 10
  ori t3, t3, PTE_V
  li t4, 511 * 8
  add t4, t4, t1
  sd t3, 0(t4)
  li t3, (DATA_BASE >> 12) << 10 | PTE_LEAF
  li t4, 32
  li t5, 1 << 10
1:
  sd t3, 0(t2)
  add t3, t3, t5
  addi t2, t2, 8
  addi t4, t4, -1
  bnez t4, 1b
  la t2, pt_low_l0
  li t4, 511 * 8
  add t2, t2, t4
  li t3, ((DATA_BASE + 0x4000) >> 12) << 10 | PTE_LEAF
  sd t3, 0(t2)
  li t3, (RAM_BASE >> 12) << 10 | PTE_LEAF
  sd t3, 16(t0)
  sfence.vma

  # Accesses that leave in the TLB every page below except the 1 GiB page
  li a1, 8
  vsetvli a2, a1, e32, m1, ta, ma
  li s0, LOW_BASE
  li s1, LOW_BASE + 0x1000
  li s2, LOW_LAST + 0xF00
  vle32.v v1, (s0)
  vle32.v v2, (s1)
  vse32.v v0, (s2)

  # An LMUL 8 FP64 divide and seven FP instructions behind it in the FPU
  # commit at once and fill the window while they still run.
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v8, (s0)
  vle64.v v16, (s1)
  vfdiv.vv v24, v8, v16
  vsetvli a2, a1, e64, m1, ta, ma
  vfadd.vv v1, v16, v17
  vfadd.vv v1, v17, v18
  vfadd.vv v1, v18, v19
  vfadd.vv v1, v19, v20
  vfadd.vv v1, v20, v21
  vfadd.vv v1, v21, v22
  vfadd.vv v1, v22, v23

  # A queued LMUL 8 store translates elements 0 to 63 during run-ahead and
  # misses in the TLB at element 64, the first in the 1 GiB page. The list
  # forces the interrupt once the store has sent that MMU request, and the
  # slow MMU keeps the miss open.
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
queued_store:
  vse32.v v8, (s2)
  vadd.vv v0, v8, v16

  # The restarted store and a load of what it wrote
  vle32.v v16, (s2)
  li s3, LOW_BASE + 0x9000
  vse32.v v16, (s3)
  PV_PASS

  .section .pagetable, "aw", @nobits
  .align 12
pt_low_l1:
  .skip 4096
pt_low_l0:
  .skip 4096

PV_EPILOGUE
