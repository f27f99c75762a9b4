.include "pv_env.inc"
PV_PROLOGUE 0x6a09e667bb67ae85

  # An LMUL 8 FP64 divide and seven FP instructions behind it in the FPU
  # commit at once and fill the window while they still run.
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x6000
  PV_UNMAP DATA_BASE + 0x6000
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

  # Two loads wait in the dispatch queue. The first has all its data in the
  # load buffer, the second faults at element 0 during run-ahead.
  addi t1, s0, 0x100
  vle64.v v2, (t1)
  vle64.v v3, (s2)
  vadd.vv v4, v2, v3
  vadd.vv v5, v2, v2

  # The same with the faulting load behind a store and a chained consumer
  PV_UNMAP DATA_BASE + 0x7000
  li s3, DATA_BASE + 0x7000
  li s4, DATA_BASE + 0x3000
  vsetvli a2, a1, e64, m8, ta, ma
  vfdiv.vv v24, v16, v8
  vsetvli a2, a1, e64, m1, ta, ma
  vfsub.vv v1, v16, v17
  vfsub.vv v1, v17, v18
  vfsub.vv v1, v18, v19
  vfsub.vv v1, v19, v20
  vfsub.vv v1, v20, v21
  vfsub.vv v1, v21, v22
  vfsub.vv v1, v22, v23
  addi t1, s0, 0x200
  vle64.v v2, (t1)
  vse64.v v2, (s4)
  vle64.v v3, (s3)
  vadd.vv v4, v2, v3
  PV_PASS

PV_EPILOGUE
