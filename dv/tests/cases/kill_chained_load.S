.include "pv_env.inc"
PV_PROLOGUE 0x428a2f98d728ae22

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x8000
  li s2, 0x2000
1:
  # CHAINED LOAD, ADD AND STORE
  vsetvli t0, s2, e32, m8, ta, ma
  vle32.v v0, (s0)
  vadd.vv v8, v0, v0
  vle32.v v16, (s1)
  vadd.vv v24, v16, v8
  vse32.v v24, (s1)
  slli t1, t0, 2
  add s0, s0, t1
  add s1, s1, t1
  sub s2, s2, t0
  bnez s2, 1b

  # SHORT CHAINS AT LMUL 1
  li a1, 16
  vsetvli a2, a1, e64, m1, ta, ma
  li s0, DATA_BASE + 0x100
  li s3, 8
2:
  vle64.v v1, (s0)
  vsub.vv v2, v1, v2
  vxor.vv v3, v2, v1
  vse64.v v3, (s0)
  addi s0, s0, 136
  addi s3, s3, -1
  bnez s3, 2b
  PV_PASS

PV_EPILOGUE
