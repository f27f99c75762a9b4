.include "pv_env.inc"
PV_PROLOGUE 0x6a09e667bb67ae85

# Each round stores one group that a fence raised by the testbench names
# (+fence_at_insn=fenced_store), with an add behind it that the testbench
# keeps uncommitted until the store has retired and the interrupt request is
# up (+fence_young_at=held_add), so that the add retires as interrupted
# before it starts and runs again after the interrupt. The vl read ahead of
# the store drains the unit, so that the vsetvli has retired, and the load
# at the end reads the group back.

.equ ROUNDS,       8
.equ STORE_AREA,   TCM_BASE + DATA_BASE - RAM_BASE + 0x5000

.if TCM_BASE != RAM_BASE
  # The program's RAM is outside a moved window, and the register dump at
  # the end stores there.
  li t0, RAM_BASE
  csrw 0x8d0, t0
  li t0, RAM_BASE + TCM_BYTES + 7
  csrw 0x8d1, t0
.endif

  li s0, STORE_AREA
  li s2, 0x3c2d1e0f
  li s3, 0x02020202
  li s4, ROUNDS

round:
  vsetvli x5, x0, e32, m1, ta, ma
  vmv.v.x v2, s2
  vmv.v.x v4, s3
  csrr t0, vl
fenced_store:
  vse32.v v2, (s0)
held_add:
  vadd.vv v8, v2, v4
  lw t1, 4(s0)
  bne t1, s2, 1f
  vle32.v v6, (s0)

  addi s0, s0, 0x40
  addi s2, s2, 0x321
  addi s3, s3, 0x13
  addi s4, s4, -1
  bnez s4, round
  PV_PASS
1:
  PV_FAIL 1

PV_EPILOGUE
