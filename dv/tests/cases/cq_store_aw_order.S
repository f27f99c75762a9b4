.include "pv_env.inc"
PV_PROLOGUE 0x3956c25bf348b538

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x8000
  li s3, DATA_BASE + 0xa000

  # PAGES IN THE TLB WITH WRITE PERMISSION
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  vle32.v v2, (s0)
  vse32.v v2, (s2)
  vse32.v v2, (s3)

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

  # STORES COMMITTED IN THE DISPATCH QUEUE
  # Their elements are translated and commit at once, but their data is read
  # only when they get a slot. The list bounds the time from each AW to its
  # first W beat.
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  vse32.v v8, (s2)
  vse32.v v16, (s3)
  vle32.v v8, (s2)
  vadd.vv v16, v8, v16
  vse32.v v16, (s2)
  PV_PASS

PV_EPILOGUE
