.include "pv_env.inc"
PV_PROLOGUE 0x0e6f5d2c4b3a1987

  # A register read at two EEWs in one instruction is a reserved encoding,
  # and v0 read as a mask counts as EEW 1. The unit traps on each of these
  # with cause 2. Each illegal form follows a legal one that differs from it
  # in one register.
  li s0, DATA_BASE + 0x1000
  li s1, DATA_BASE + 0x2000
  li a1, 4
  vsetvli t0, zero, e8, m8, tu, mu
  vmv.v.i v8, 0
  vmv.v.i v16, 0
  li t1, 0x5
  vsetvli t0, a1, e8, m1, tu, mu
  vmv.v.x v0, t1

  # MASKED, INDICES IN V0
  vsetvli t0, a1, e32, m1, tu, mu
  vluxei8.v v4, (s0), v16, v0.t
  vluxei8.v v4, (s0), v0, v0.t
  vloxei32.v v4, (s0), v0, v0.t
  vsuxei8.v v4, (s1), v16, v0.t
  vsoxei16.v v4, (s1), v0, v0.t
  vluxseg2ei8.v v4, (s0), v0, v0.t

  # STORE DATA AND INDICES IN ONE REGISTER
  # The same width may share a register, different widths may not.
  vsetvli t0, a1, e32, m1, tu, mu
  vsuxei32.v v8, (s1), v8
  vsuxei8.v v8, (s1), v8
  vsoxei64.v v9, (s1), v8
  vsetvli t0, a1, e32, m2, tu, mu
  vsuxei16.v v8, (s1), v9
  vsuxei16.v v8, (s1), v10
  vsoxseg2ei8.v v8, (s1), v11
  vsoxseg2ei8.v v8, (s1), v12
  PV_PASS

PV_EPILOGUE
