.include "pv_env.inc"
PV_PROLOGUE 0x5be0cd19137e2179

  # A load whose first translation faults while an older LMUL 8 FP64 divide
  # still runs. The divide has committed, so the trap must not wait for it.
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  li s0, DATA_BASE
  vle64.v v8, (s0)
  vle64.v v16, (s0)
  vfdiv.vv v24, v8, v16
  li s1, DATA_BASE + 0x6000
  PV_UNMAP DATA_BASE + 0x6000
  vle64.v v0, (s1)
  vfadd.vv v8, v0, v16

  # The same with a square root, and an FP32 divide behind it
  vfsqrt.v v24, v16
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  vfdiv.vv v8, v16, v16
  vle32.v v0, (s1)
  vfadd.vv v16, v0, v8
  PV_PASS

PV_EPILOGUE
