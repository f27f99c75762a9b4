.include "pv_env.inc"
PV_PROLOGUE 0x510e527f9b05688c

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s3, DATA_BASE + 0x10000

  # STORE DATA, WRITTEN BEFORE ANYTHING ELSE RUNS
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
  vle64.v v4, (s0)
  vadd.vi v4, v4, 3
  csrr t0, vl

  # COMMITTED FP WORK IN THE WINDOW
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

  # A QUEUED STORE WITH A POISONED DATA WORD
  # The list poisons word 1 of v4 in every copy when the store is accepted.
  # The store reads it once it holds a slot, drops element 1 and logs the
  # drop. The younger load reads the stored bytes back.
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
queued_store:
  vse64.v v4, (s3)
  vle64.v v5, (s3)
  vadd.vv v6, v5, v5

  # v4 is rewritten whole before the register dump.
  vmv.v.i v4, 0
  PV_PASS

PV_EPILOGUE
