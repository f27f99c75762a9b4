.include "pv_env.inc"
PV_PROLOGUE 0x3e8d2a7c51f90b46

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x2008
  li s3, DATA_BASE + 0x1f000
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  vle32.v v8, (s3)
  addi s3, s3, 64
  vle32.v v9, (s3)

  # COMMITTED FP WORK IN THE WINDOW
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

  # QUEUED SEGMENT STORE ACROSS PAGES
  # Every segment is on a page of its own, so each takes a TLB miss. The
  # list forces the interrupt once the store has sent some of its MMU
  # requests, so it is stopped at a segment boundary while it waits in the
  # dispatch queue.
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  li t1, 4096
queued_seg_store:
  vssseg2e32.v v8, (s2), t1
  vadd.vv v0, v8, v9

  # The restarted store and a load of what it wrote
  vlsseg2e32.v v12, (s2), t1
  vadd.vv v14, v12, v13
  li s4, DATA_BASE + 0x1e000
  vse32.v v14, (s4)
  PV_PASS

PV_EPILOGUE
