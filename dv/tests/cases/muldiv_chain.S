.include "pv_env.inc"
PV_PROLOGUE 0x5be0cd19137e2179

  # DIVIDE CHAINED ON A LOAD, MULTIPLY CHAINED ON THE DIVIDE
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li t0, 7
  vle64.v v8, (s0)
  vdivu.vx v16, v8, t0
  vmul.vv v24, v16, v8
  vse64.v v24, (s1)

  # INDEPENDENT MULTIPLIES BEHIND A LONG DIVIDE
  vdiv.vv v16, v8, v24
  vmul.vx v24, v8, t0
  vmacc.vv v24, v8, v8
  vse64.v v24, (s1)
  vse64.v v16, (s0)

  # NARROW DIVIDES AND A WIDENING MULTIPLY-ADD BEHIND THEM
  li a1, 256
  vsetvli a2, a1, e8, m4, tu, mu
  vle8.v v4, (s1)
  vremu.vv v12, v8, v4
  vrem.vx v16, v4, t0
  vwmacc.vv v24, v12, v16
  vsmul.vv v8, v12, v16
  vse8.v v8, (s0)

  # A DIVIDE SQUASHED WHILE IT RUNS
  # The load faults at element 32, and the divide behind it in program
  # order is running when the trap squashes it.
  PV_UNMAP DATA_BASE + 0x6000
  li s2, DATA_BASE + 0x6000 - 256
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v8, (s2)
  vdivu.vv v16, v24, v0
  vmul.vv v24, v16, v0
  vse64.v v24, (s1)
  PV_PASS

PV_EPILOGUE
