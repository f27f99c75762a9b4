.include "pv_env.inc"

# An LMUL 8 FP64 divide and seven FP instructions behind it commit at once
# and fill the window while they still run.
.macro FP_WINDOW
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v16, (s0)
  vle64.v v24, (s1)
  vfdiv.vv v24, v16, v24
  vsetvli a2, a1, e64, m1, ta, ma
  vfadd.vv v1, v16, v17
  vfadd.vv v1, v17, v18
  vfadd.vv v1, v18, v19
  vfadd.vv v1, v19, v20
  vfadd.vv v1, v20, v21
  vfadd.vv v1, v21, v22
  vfadd.vv v1, v22, v23
.endm

PV_PROLOGUE 0x6c44198c4a475817

  li t1, 0x0badcafe
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  vmv.v.x v4, t1
  vmv.v.x v5, t1
  vmv.v.x v6, t1
  vmv.v.x v10, t1
  vmv.v.x v11, t1
  vmv.v.x v12, t1
  vmv.v.x v13, t1
  PV_UNMAP DATA_BASE + 0x3000
  PV_UNMAP DATA_BASE + 0x5000
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s4, DATA_BASE + 0x10000

  # FIELD 2 OF SEGMENT 5 ON AN UNMAPPED PAGE
  # Segments are 12 bytes, so fields 0 and 1 of segment 5 sit below the
  # page. The load traps in the dispatch queue and must still write them.
  FP_WINDOW
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  li s2, DATA_BASE + 0x3000 - 12 * 5 - 8
  vlseg3e32.v v4, (s2)
  vadd.vv v7, v4, v5
  vse32.v v7, (s4)

  # FIELD 2 OF SEGMENT 2 OF A FOUR-FIELD LOAD
  FP_WINDOW
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  li s3, DATA_BASE + 0x5000 - 16 * 2 - 8
  vlseg4e32.v v10, (s3)
  vadd.vv v14, v10, v11
  addi s5, s4, 64
  vse32.v v14, (s5)
  PV_PASS

PV_EPILOGUE
