.include "pv_env.inc"
PV_PROLOGUE 0x1f83d9ab5be0cd19

  # An LMUL 8 FP64 divide and seven FP instructions behind it in the FPU
  # commit at once and fill the window while they still run.
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v8, (s0)
  vle64.v v16, (s1)
  vfdiv.vv v24, v8, v16
  vsetvli a2, a1, e64, m1, ta, ma
  vfadd.vv v1, v16, v17
  vfadd.vv v1, v17, v18
  vfadd.vv v1, v18, v19
  vfadd.vv v1, v19, v20
  vfadd.vv v1, v20, v21
  vfadd.vv v1, v21, v22
  vfadd.vv v1, v22, v23

  # The queue head faults at element 96 and stays uncommitted, so it can be
  # stopped between element groups once it has a slot. Its 12 beats and the
  # four LMUL 8 loads behind it take all 64 beats of the load buffer, the last
  # load only its first burst. The interrupt is forced from the list once 96
  # read beats are in.
  li s2, DATA_BASE + 0x3000 - 384
  li s3, DATA_BASE + 0x4000
  li s4, DATA_BASE + 0x8000
  li s5, DATA_BASE + 0xa000
  li s6, DATA_BASE + 0xc000
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  vle32.v v0, (s2)
  vle32.v v8, (s3)
  vle32.v v16, (s4)
  vle32.v v24, (s5)
  vle32.v v8, (s6)

  # AN LMUL 8 LOAD AFTER THE SQUASH
  vadd.vv v0, v0, v8
  vadd.vv v16, v16, v24
  li s7, DATA_BASE + 0x10000
  vse32.v v0, (s7)
  li s8, DATA_BASE + 0x100
  vle32.v v8, (s8)
  li s9, DATA_BASE + 0x18000
  vse32.v v8, (s9)
  PV_PASS

PV_EPILOGUE
