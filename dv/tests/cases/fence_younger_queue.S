.include "pv_env.inc"
.include "pv_window.inc"
PV_PROLOGUE 0x3c6ef372a54ff53a

# The rounds of fence_younger_fault with eight long FP instructions ahead of
# the store, which commit at once and fill the window, so that the store,
# the add and the faulting load wait in the dispatch queue. A fence raised
# by the testbench names the store (+fence_at_insn=fenced_store), which can
# commit and retire there but completes only in the window.

.equ ROUNDS,       6
.equ STORE_AREA,   TCM_BASE + DATA_BASE - RAM_BASE + 0x7000
.equ FAULT_PAGES,  DATA_BASE + 0x18000

  csrr s11, vlenb
  addi s11, s11, -64               # zero on PV-A
.if TCM_BASE != RAM_BASE
  # The program's RAM is outside a moved window, and the sources and the
  # register dump are there.
  li t0, RAM_BASE
  csrw 0x8d0, t0
  li t0, RAM_BASE + TCM_BYTES + 7
  csrw 0x8d1, t0
.endif

  # SOURCES OF THE FP WINDOW
  li t0, DATA_BASE
  li t1, DATA_BASE + 0x1000
  vsetvli a2, zero, e8, m8, ta, ma
  vle8.v v16, (t0)
  vle8.v v24, (t1)

  li s0, STORE_AREA
  li s1, FAULT_PAGES
  beqz s11, 1f
  li s1, TCM_BASE + TCM_BYTES
1:
  li s2, 0x5e4d3c2b
  li s3, 0x03030303
  li s4, ROUNDS

round:
  bnez s11, 2f
  mv t0, s1
  call pv_unmap
2:
  li a1, 8
  vsetvli a2, a1, e32, m1, ta, ma
  vmv.v.x v2, s2
  vmv.v.x v4, s3
  csrr t0, vl
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e32, m1, ta, ma
fenced_store:
  vse32.v v2, (s0)
young_add:
  vadd.vv v8, v2, v4
faulting_load:
  vle32.v v12, (s1)
  vor.vv v14, v12, v8
  lw t1, 4(s0)
  bne t1, s2, 4f

  addi s0, s0, 0x40
  addi s2, s2, 0x231
  addi s3, s3, 0x11
  bnez s11, 3f
  li t0, 0x1000
  add s1, s1, t0
3:
  addi s4, s4, -1
  bnez s4, round

  # One trap a round, whether the load restarts or is skipped
  la t0, pv_dump + DUMP_CSR
  ld t1, 48(t0)
  li t2, ROUNDS
  bne t1, t2, 5f
  PV_PASS
4:
  PV_FAIL 1
5:
  PV_FAIL 2

PV_EPILOGUE
