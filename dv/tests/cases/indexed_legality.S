.include "pv_env.inc"
PV_PROLOGUE 0x5b1e7c03a9d2e641

.macro ZERO_INDICES
  vsetvli t0, zero, e8, m8, tu, mu
  vmv.v.i v16, 0
  vmv.v.i v24, 0
.endm

  # Index and data groups never overlap here, and the indices are zero, so
  # every legal access reads or writes one element-sized place.
  li s0, DATA_BASE + 0x1000
  li s1, DATA_BASE + 0x2000
  li a1, 4
  ZERO_INDICES
  li t1, 0x5
  vsetvli t0, a1, e8, m1, tu, mu
  vmv.v.x v0, t1

.macro INDEXED sew, lmul, eew, index
  vsetvli t0, a1, e\sew, \lmul, tu, mu
  vluxei\eew\().v v8, (s0), \index
  vsoxei\eew\().v v8, (s1), \index
.endm

  # EVERY INDEX EEW AT EVERY SEW, LMUL 1
  .irp sew, 8, 16, 32, 64
  .irp eew, 8, 16, 32, 64
  INDEXED \sew, m1, \eew, v16
  .endr
  .endr

  # INDEX EMUL ABOVE 8
  INDEXED 32, m8, 64, v16
  INDEXED 16, m8, 32, v16
  INDEXED 8, m8, 16, v16
  INDEXED 16, m4, 64, v16
  INDEXED 8, m4, 32, v16
  INDEXED 8, m2, 64, v16

  # INDEX GROUP OF TWO ON AN ODD REGISTER
  INDEXED 16, m4, 8, v17
  INDEXED 32, m8, 8, v17
  INDEXED 32, m4, 16, v17
  INDEXED 64, m4, 32, v17
  INDEXED 16, m4, 8, v18

  # WIDER DATA OVER ITS INDEX
  # A data group may overlap a one-register index group only in its last
  # register.
  vsetvli t0, a1, e64, m8, tu, mu
  vluxei8.v v8, (s0), v15
  vluxei8.v v8, (s0), v8
  vloxei16.v v8, (s0), v12
  vsetvli t0, a1, e32, m2, tu, mu
  vluxei8.v v8, (s0), v9
  vluxei8.v v8, (s0), v8

  # NARROWER DATA OVER ITS INDEX
  # Only the lowest register of the index group may hold the data.
  vsetvli t0, a1, e8, m1, tu, mu
  vluxei32.v v16, (s0), v16
  vluxei32.v v17, (s0), v16
  vluxei16.v v24, (s0), v24
  vluxei16.v v25, (s0), v24

  # SAME WIDTH OVER ITS INDEX
  ZERO_INDICES
  vsetvli t0, a1, e16, m2, tu, mu
  vluxei16.v v16, (s0), v16
  vloxei16.v v16, (s0), v18

  # MASKED ACCESSES AND V0
  ZERO_INDICES
  vsetvli t0, a1, e32, m1, tu, mu
  vle32.v v0, (s0), v0.t
  vluxei32.v v0, (s0), v16, v0.t
  vloxei32.v v0, (s0), v16, v0.t
  vle32.v v4, (s0), v0.t
  vluxei32.v v4, (s0), v16, v0.t
  vsuxei32.v v4, (s1), v16, v0.t

  PV_PASS

PV_EPILOGUE
