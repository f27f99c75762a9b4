.include "pv_env.inc"
PV_PROLOGUE 0x3c6ef372a54ff53a

  # An LMUL 8 FP64 divide and seven FP instructions behind it in the FPU
  # commit at once and fill the window while they still run.
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x7000 - 64
  PV_UNMAP DATA_BASE + 0x7000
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

  # A queued load whose element 16 is the first on an unmapped page. Its
  # fault is found during run-ahead and must be reported within 40 cycles.
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
  vle32.v v4, (s2)
  vadd.vv v0, v4, v4
  PV_PASS

PV_EPILOGUE
