.include "pv_env.inc"
PV_PROLOGUE 0x1

  li a1, 64
  vsetvli a2, a1, e16, m2, tu, mu

  # MISALIGNED REGISTER GROUPS
  vadd.vv v1, v2, v4
  vadd.vv v2, v3, v4
  vle16.v v3, (s1)

  # MASKED WRITE OF V0
  vadd.vv v0, v2, v4, v0.t

  # WIDENING AND NARROWING OVERLAP
  vwadd.vv v4, v4, v6
  vwadd.vv v4, v6, v8
  vnsrl.wv v5, v4, v8
  vnsrl.wv v6, v4, v8
  vsetvli a2, a1, e64, m1, tu, mu
  vwadd.vv v4, v2, v6
  vsetvli a2, a1, e16, m8, tu, mu
  vwadd.vv v8, v16, v24

  # CARRY INTO V0
  vsetvli a2, a1, e16, m1, tu, mu
  vadc.vvm v0, v1, v2, v0

  # RESERVED FORMS
  .word 0x0020b0d7
  .word 0x7c2080d7
  vsetvli a2, a1, e8, m1, tu, mu
  vzext.vf2 v1, v2

  # WHOLE REGISTER ALIGNMENT
  vmv2r.v v1, v2
  vl2re8.v v3, (s1)

  # INDEX EMUL OUT OF RANGE
  vsetvli a2, a1, e8, m2, tu, mu
  li s1, DATA_BASE
  vluxei64.v v8, (s1), v16
  vsetvli a2, a1, e64, m1, tu, mu
  vle8.v v1, (s1)
  vsetvli a2, a1, e8, mf8, tu, mu
  vle64.v v1, (s1)

  # SEGMENT GROUP TOO LARGE
  vsetvli a2, a1, e8, m4, tu, mu
  vlseg3e8.v v0, (s1)
  vsetvli a2, a1, e8, m2, tu, mu
  vlseg4e8.v v28, (s1)

  # RESERVED ROUNDING MODES
  vsetvli a2, a1, e32, m1, tu, mu
  fsrmi 5
  vfadd.vv v1, v2, v3
  fsrmi 7
  vfmv.f.s fa0, v1
  vmfeq.vf v1, v2, fa0
  fsrmi 0
  vfadd.vv v1, v2, v3
  PV_PASS

PV_EPILOGUE
