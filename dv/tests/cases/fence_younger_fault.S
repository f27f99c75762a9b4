.include "pv_env.inc"
PV_PROLOGUE 0x2545f4914f6cdd1d

# Each round stores one group that a fence raised by the testbench names
# (+fence_at_insn=fenced_store), then has an add and a load behind it that
# faults. In PV-A the load's page is unmapped and the handler maps it again,
# so the load restarts. In PV-E the load lies just past the TCM window and
# outside every region, and the handler skips it. The vl read ahead of the
# store drains the unit, so that the vsetvli has retired. The controls name
# the faulting load itself or the instruction after it.

.equ ROUNDS,       8
.equ STORE_AREA,   TCM_BASE + DATA_BASE - RAM_BASE + 0x3000
.equ FAULT_PAGES,  DATA_BASE + 0x10000

  csrr s11, vlenb
  addi s11, s11, -64               # zero on PV-A
.if TCM_BASE != RAM_BASE
  # The program's RAM is outside a moved window, and the register dump at
  # the end stores there.
  li t0, RAM_BASE
  csrw 0x8d0, t0
  li t0, RAM_BASE + TCM_BYTES + 7
  csrw 0x8d1, t0
.endif

  li s0, STORE_AREA
  li s1, FAULT_PAGES
  beqz s11, 1f
  li s1, TCM_BASE + TCM_BYTES
1:
  li s2, 0x0a1b2c3d
  li s3, 0x01010101
  li s4, ROUNDS

round:
  bnez s11, 2f
  mv t0, s1
  call pv_unmap
2:
  vsetvli x5, x0, e32, m1, ta, ma
  vmv.v.x v2, s2
  vmv.v.x v4, s3
  csrr t0, vl
fenced_store:
  vse32.v v2, (s0)
young_add:
  vadd.vv v8, v2, v4
faulting_load:
  vle32.v v12, (s1)
after_load:
  vor.vv v16, v12, v8
  lw t1, 4(s0)
  bne t1, s2, 4f

  addi s0, s0, 0x40
  addi s2, s2, 0x123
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
