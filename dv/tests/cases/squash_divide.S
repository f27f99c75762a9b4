.include "pv_env.inc"
PV_PROLOGUE 0x1f83d9abfb41bd6b

  # A load that faults after a slow translation, with younger FP divides and
  # square roots already running behind it, so the trap squashes them in
  # the divider.
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  li s0, DATA_BASE
  vle64.v v8, (s0)
  vle64.v v16, (s0)
  li s1, DATA_BASE + 0x5000
  PV_UNMAP DATA_BASE + 0x5000
  vle64.v v0, (s1)
  vfdiv.vv v24, v8, v16

  li s2, DATA_BASE + 0x7000
  PV_UNMAP DATA_BASE + 0x7000
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  vle32.v v0, (s2)
  vfsqrt.v v24, v16
  vfadd.vv v8, v24, v16
  PV_PASS

PV_EPILOGUE
