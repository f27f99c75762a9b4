.include "pv_env.inc"
PV_PROLOGUE 0x3c8d19e2f0a47b55

  li s0, DATA_BASE + 0x1000
  li s1, DATA_BASE + 0x2000
  li a1, 4
  li t1, 0x5
  vsetvli t0, a1, e8, m1, tu, mu
  vmv.v.x v0, t1

  # SEGMENT GROUPS
  # EMUL times NF may not pass 8, a fractional EMUL counts as one register,
  # and the last field must fit below v32.
  vsetvli t0, a1, e32, m4, tu, mu
  vlseg2e32.v v8, (s0)
  vlseg3e32.v v8, (s0)
  vsseg3e32.v v8, (s1)
  vlseg3e64.v v8, (s0)
  vlseg2e16.v v8, (s0)
  vsetvli t0, a1, e8, mf2, tu, mu
  vlseg8e8.v v8, (s0)
  vsseg8e8.v v8, (s1)
  vlseg8e16.v v8, (s0)
  vsetvli t0, a1, e32, m1, tu, mu
  vlseg2e32.v v30, (s0)
  vlseg4e32.v v30, (s0)
  vssseg3e32.v v30, (s1), zero
  vsetvli t0, a1, e32, m2, tu, mu
  vlsseg2e32.v v9, (s0), zero
  vlsseg2e32.v v10, (s0), zero
  vlseg2e32ff.v v11, (s0)
  vlseg4e32ff.v v24, (s0)
  vlseg5e32ff.v v24, (s0)

  # MASKED SEGMENTS AND V0
  vsetvli t0, a1, e32, m1, tu, mu
  vlseg2e32.v v0, (s0), v0.t
  vlsseg2e32.v v2, (s0), zero, v0.t
  vsseg2e32.v v2, (s1), v0.t
  vlseg2e32ff.v v0, (s0), v0.t

  # DATA EMUL OF UNIT-STRIDE AND STRIDED ACCESSES
  vsetvli t0, a1, e8, m2, tu, mu
  vle64.v v8, (s0)
  vlse64.v v8, (s0), zero
  vsetvli t0, a1, e8, m1, tu, mu
  vle64.v v8, (s0)
  vsetvli t0, a1, e64, m1, tu, mu
  vle8.v v8, (s0)
  vse8.v v8, (s1)
  vsetvli t0, a1, e8, m1, tu, mu
  vle16.v v9, (s0)
  vsetvli t0, a1, e8, m4, tu, mu
  vle16.v v12, (s0)
  vle16.v v8, (s0)
  vsetvli t0, a1, e64, m1, tu, mu
  vlseg2e8.v v8, (s0)
  vssseg8e8.v v8, (s1), zero
  PV_PASS

PV_EPILOGUE
