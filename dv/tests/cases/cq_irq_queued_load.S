.include "pv_env.inc"
PV_PROLOGUE 0x3c6ef372a54ff53a

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x5000 - 128
  li s3, DATA_BASE + 0x10000

  # The loads finish and the first page of the queued load is in the TLB
  # before the FP work starts.
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v8, (s0)
  vle64.v v16, (s1)
  vsetvli a2, a1, e64, m1, ta, ma
  vle64.v v2, (s2)
  csrr t0, vl

  # COMMITTED FP WORK IN THE WINDOW
  vsetvli a2, a1, e64, m8, ta, ma
  vfdiv.vv v24, v8, v16
  vsetvli a2, a1, e64, m1, ta, ma
  vfadd.vv v1, v16, v17
  vfadd.vv v1, v17, v18
  vfadd.vv v1, v18, v19
  vfadd.vv v1, v19, v20
  vfadd.vv v1, v20, v21
  vfadd.vv v1, v21, v22
  vfadd.vv v1, v22, v23

  # A QUEUED LOAD ACROSS TWO PAGES
  # The list forces the interrupt once the load has sent the MMU request of
  # its second page, which answers late. The load is stopped in its
  # run-ahead at the page boundary and writes elements 0 to 31 after its
  # response. The younger load and the
  # consumers are squashed and run again after the restart.
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
queued_load:
  vle32.v v4, (s2)
  vle32.v v12, (s0)
  vadd.vv v20, v4, v12
  vse32.v v20, (s3)
  PV_PASS

PV_EPILOGUE
