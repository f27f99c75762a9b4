.include "pv_env.inc"

.equ CAUSE_HW_ERROR, 19
.equ STORE_DATA,     0x5a5a5a5a

# Run with +poison_at=poison_point +poison_reg=8 +poison_word=0, which puts a
# double-bit error into element 0 of v8 just before the square root issues.
PV_PROLOGUE 0x3c6ef372fe94f82b

  # SOURCES
  # 2.0 has an inexact root, and so has the corrupted word, so the flags of
  # the square root do not depend on the error.
  li a1, 4
  vsetvli a2, a1, e32, m1, ta, ma
  li t1, 0x40000000
  fmv.w.x ft0, t1
  vfmv.v.f v8, ft0
  li t1, STORE_DATA
  vmv.v.x v4, t1
  li t1, 0x3f800000
  fmv.w.x ft1, t1
  li s0, DATA_BASE + 0x800
  # The CSR read waits until the writes above are done, so the error is not
  # overwritten.
  csrr t0, vl

  # POISONED SCALAR RESULT
  # vfmv.f.s must trap with cause 19 before it commits, so the younger store
  # sends no beat until the handler has skipped the move.
poison_point:
  vfsqrt.v v16, v8
move_point:
  vfmv.f.s ft1, v16
  vse32.v v4, (s0)

  # CHECKS
  # One trap, at the move, with tval and vstart zero, and ft1 unchanged
  la t0, pv_dump + DUMP_CSR
  ld t1, 48(t0)
  li t2, 1
  bne t1, t2, 1f
  la t0, pv_dump + DUMP_TRAPS
  ld t1, 0(t0)
  li t2, CAUSE_HW_ERROR
  bne t1, t2, 1f
  ld t1, 8(t0)
  la t2, move_point
  bne t1, t2, 1f
  ld t1, 16(t0)
  bnez t1, 1f
  ld t1, 24(t0)
  bnez t1, 1f
  fmv.x.w t1, ft1
  li t2, 0x3f800000
  bne t1, t2, 1f

  # Whole-register writes remove the error and the poison before the register dump
  vsetvli a2, zero, e32, m1, ta, ma
  vmv.v.i v8, 0
  vmv.v.i v16, 0
  PV_PASS
1:
  PV_FAIL 1

PV_EPILOGUE
