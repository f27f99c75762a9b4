.include "pv_env.inc"
PV_PROLOGUE 0x5be0cd19137e2179

  # The divide's operands are loaded first, and a scalar read waits until
  # both loads have retired, so no load is in flight when the window fills.
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v8, (s0)
  vle64.v v16, (s1)
  ld t0, 0(s0)

  # An LMUL 8 FP64 divide and seven FP instructions behind it commit at once
  # and fill the window while they still run.
  vfdiv.vv v24, v8, v16
  vsetvli a2, a1, e64, m1, ta, ma
  vfadd.vv v1, v16, v17
  vfadd.vv v1, v17, v18
  vfadd.vv v1, v18, v19
  vfadd.vv v1, v19, v20
  vfadd.vv v1, v20, v21
  vfadd.vv v1, v21, v22
  vfadd.vv v1, v22, v23

  # QUEUED ARITHMETIC, THEN THE INTERRUPT
  # The request is forced from the list when queued_add is accepted. Every
  # older instruction has committed, so the response must not wait for the
  # divide.
queued_add:
  vadd.vv v2, v3, v4
  vle64.v v3, (s1)
  vadd.vv v5, v2, v3
  li s2, DATA_BASE + 0x8000
  vse64.v v5, (s2)
  PV_PASS

PV_EPILOGUE
