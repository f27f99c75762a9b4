.include "pv_env.inc"
PV_PROLOGUE 0x72be5d74f27b896f

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x10000
  li s2, 0x2000
1:
  vsetvli t0, s2, e32, m8, ta, ma
  vle32.v v0, (s0)
  vadd.vi v8, v0, 9
  vse32.v v8, (s1)
  vlse32.v v16, (s1), t0
  slli t1, t0, 2
  add s0, s0, t1
  add s1, s1, t1
  sub s2, s2, t0
  bnez s2, 1b
  PV_PASS

PV_EPILOGUE
