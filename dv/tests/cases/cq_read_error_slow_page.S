.include "pv_env.inc"

PV_PROLOGUE 0x2e71c05a9d3b4f18

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x6f80
  li s3, DATA_BASE + 0x10000

  # COMMITTED FP WORK IN THE WINDOW
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v8, (s0)
  vle64.v v16, (s1)
  vfdiv.vv v24, v8, v16
  vsetvli a2, a1, e64, m1, ta, ma
  vfadd.vv v1, v16, v17
  vfadd.vv v1, v17, v18
  vfadd.vv v1, v18, v19
  vfadd.vv v1, v19, v20
  vfadd.vv v1, v20, v21
  vfadd.vv v1, v21, v22
  vfadd.vv v1, v22, v23

  # QUEUED LOAD ACROSS A SLOW PAGE
  # The list makes the beat at DATA_BASE + 0x6fa0 answer with an error and
  # the translation of the next page take 120 cycles. The load traps in the
  # dispatch queue at element 8 while that translation is still outstanding.
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
  vle32.v v4, (s2)
  vse32.v v4, (s3)
  vle32.v v12, (s3)
  vadd.vv v20, v4, v12

  PV_PASS

PV_EPILOGUE
