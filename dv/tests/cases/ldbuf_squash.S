.include "pv_env.inc"
PV_PROLOGUE 0x510e527fade682d1

  # Four LMUL 8 loads per iteration fill the 64-beat load buffer while their
  # consumers wait, so interrupts squash queued loads that hold buffer space.
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x10000
  li s3, DATA_BASE + 0x8000
  li s2, 0x1000
1:
  vsetvli t0, s2, e32, m8, ta, ma
  vle32.v v0, (s0)
  vle32.v v8, (s3)
  vle32.v v16, (s0)
  vle32.v v24, (s3)
  vadd.vv v0, v0, v8
  vadd.vv v16, v16, v24
  vadd.vv v0, v0, v16
  vse32.v v0, (s1)
  slli t1, t0, 2
  add s0, s0, t1
  add s1, s1, t1
  add s3, s3, t1
  sub s2, s2, t0
  bnez s2, 1b

  # AN LMUL 8 LOAD AFTER THE LAST SQUASH
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  li s0, DATA_BASE + 0x100
  vle32.v v8, (s0)
  li s1, DATA_BASE + 0x18000
  vse32.v v8, (s1)
  PV_PASS

PV_EPILOGUE
