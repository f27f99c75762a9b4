.include "pv_env.inc"
PV_PROLOGUE 0x14bfe9941ae33db4

# Every round drives each handshake output of the unit at some point, so a
# reset raised by the testbench at one of them (+reset_on) meets it in
# mid-run. The strided load takes one page per element, and the shootdown
# at the end of the round makes the next round translate every page again.

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x18000
  li s2, 8                         # rounds
  li s3, 0x1040                    # one page and two beats
round:
  # BURSTS
  vsetvli t0, zero, e32, m8, ta, ma
  vle32.v v0, (s0)
  vadd.vi v8, v0, 5
  vse32.v v8, (s1)

  # PAGE PER ELEMENT
  vsetvli t0, zero, e32, m1, ta, ma
  vlse32.v v16, (s0), s3
  vadd.vv v17, v16, v8
  vse32.v v17, (s1)

  # FENCED SCALAR CHECK
  lw t1, 0(s0)
  lw t2, 0(s1)
  addw t1, t1, t1
  addiw t1, t1, 5
  bne t1, t2, 1f

  sfence.vma
  addi s0, s0, 0x200
  addi s1, s1, 0x200
  addi s2, s2, -1
  bnez s2, round
  PV_PASS
1:
  PV_FAIL 1

PV_EPILOGUE
