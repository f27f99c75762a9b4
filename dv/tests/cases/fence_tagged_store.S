.include "pv_env.inc"
PV_PROLOGUE 0x3c6ef372fe94f82b

# Each round has two unit-stride stores that a fence raised by the testbench
# can name (+fence_at_insn). The vsetvli ahead of fenced_store keeps it in
# the issue queue for a few cycles, and fenced_load_store waits behind an
# LMUL 8 load whose data it stores. The scalar load after each store drains
# the unit, so each fence meets one store alone.

  li s0, DATA_BASE + 0x2000
  li s1, 17                        # rounds
  li s2, 0x01020304
  li s3, DATA_BASE + 0x8000
  vsetvli t0, zero, e32, m8, ta, ma
  vmv.v.i v24, 3

round:
  vsetvli t0, zero, e32, m1, ta, ma
  vmv.v.x v1, s2
  vsetvli t0, zero, e32, m1, ta, ma
fenced_store:
  vse32.v v1, (s0)
  lw t1, 4(s0)
  bne t1, s2, 1f

  vsetvli t0, zero, e32, m8, ta, ma
  vle32.v v8, (s3)
  vsetvli t0, zero, e32, m1, ta, ma
fenced_load_store:
  vse32.v v8, (s0)
  lw t1, 4(s0)
  lw t2, 4(s3)
  bne t1, t2, 1f

  vsetvli t0, zero, e32, m8, ta, ma
  vdivu.vv v16, v16, v24
  vsetvli t0, zero, e32, m1, ta, ma
fenced_divide_store:
  vse32.v v1, (s0)
  lw t1, 4(s0)
  bne t1, s2, 1f

  addi s2, s2, 0x111
  addi s0, s0, 0x140
  addi s3, s3, 0x40
  addi s1, s1, -1
  bnez s1, round
  PV_PASS
1:
  PV_FAIL 1

PV_EPILOGUE
