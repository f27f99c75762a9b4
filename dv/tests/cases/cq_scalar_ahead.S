.include "pv_env.inc"
PV_PROLOGUE 0x5be0cd19137e2179

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x7000 - 64
  PV_UNMAP DATA_BASE + 0x7000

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

  # A SCALAR MOVE AHEAD OF A FAULTING LOAD
  # With rd x0 the core does not wait for the result, so the load follows
  # the move into the dispatch queue. The move stays uncommitted until it
  # reads its source from a slot, and the load's fault at element 16 is
  # reported only after that.
  vmv.x.s x0, v1
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
  vle32.v v4, (s2)
  vadd.vv v0, v4, v4
  PV_PASS

PV_EPILOGUE
