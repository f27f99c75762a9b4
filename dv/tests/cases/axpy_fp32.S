.include "pv_env.inc"
PV_PROLOGUE 0x9b05688c2b3e6c1f

  # FP32 AXPY OVER 64 KiB: y = a * x + y
  li t0, 0x3fc00000
  fmv.w.x fa0, t0
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x10000
  li s2, 0x4000
1:
  vsetvli t0, s2, e32, m8, ta, ma
  vle32.v v0, (s0)
  vle32.v v8, (s1)
  vfmacc.vf v8, fa0, v0
  vse32.v v8, (s1)
  slli t1, t0, 2
  add s0, s0, t1
  add s1, s1, t1
  sub s2, s2, t0
  bnez s2, 1b
  PV_PASS

PV_EPILOGUE
