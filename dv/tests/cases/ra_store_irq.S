.include "pv_env.inc"
PV_PROLOGUE 0x428a2f98d728ae22

  # Accesses that leave in the TLB every page below except the second page of
  # the LMUL 8 store
  li a1, 8
  vsetvli a2, a1, e32, m1, ta, ma
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x5000 - 256
  vle32.v v1, (s0)
  vle32.v v2, (s1)
  vse32.v v0, (s2)

  # An LMUL 8 FP64 divide and seven FP instructions behind it in the FPU
  # commit at once and fill the window while they still run.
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

  # A queued LMUL 8 store translates elements 0 to 63 during run-ahead and
  # misses in the TLB at element 64, the first on the next page. With a slow
  # MMU the miss is still open when the store takes its slot. The interrupt
  # is forced from the list while the store waits in the dispatch queue.
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
queued_store:
  vse32.v v8, (s2)
  vadd.vv v0, v8, v16

  # The restarted store and a load of what it wrote
  vle32.v v16, (s2)
  li s3, DATA_BASE + 0x9000
  vse32.v v16, (s3)
  PV_PASS

PV_EPILOGUE
