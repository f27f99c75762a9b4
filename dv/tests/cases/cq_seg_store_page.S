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

PV_PROLOGUE 0x2b0199fc2c85b8aa

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
  .irp reg, 8, 9, 10, 11, 12, 13, 14, 15
  vle64.v v\reg, (s0)
  addi s0, s0, 64
  .endr
  li s0, DATA_BASE
  PV_UNMAP DATA_BASE + 0x7000
  PV_UNMAP DATA_BASE + 0x9000

  # EIGHT FIELDS, FIELD 3 OF SEGMENT 3 ON THE NEXT PAGE
  # Segments are 64 bytes, so fields 0 to 2 of segment 3 sit below the
  # unmapped page and are written with the trap.
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
  li s2, DATA_BASE + 0x7000 - 64 * 3 - 24
  vsseg8e64.v v8, (s2)
  vadd.vv v0, v8, v9

  # FIELD 3 OF SEGMENT 3 STRADDLES THE PAGE
  # The field starts 4 bytes below the unmapped page, so it faults as a
  # whole and only fields 0 to 2 of segment 3 are written.
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
  li s3, DATA_BASE + 0x9000 - 64 * 3 - 28
  vsseg8e64.v v8, (s3)
  vadd.vv v0, v8, v10
  PV_PASS

PV_EPILOGUE
