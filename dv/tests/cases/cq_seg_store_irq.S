.include "pv_env.inc"
PV_PROLOGUE 0x3c6ef372fe94f82b

  # Accesses that leave the first page of the segment store in the TLB, and
  # not its second page
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x5000 - 5 * 16 - 8
  vle32.v v1, (s0)
  vle32.v v2, (s1)
  vle32.v v3, (s2)

  # An LMUL 8 FP64 divide and seven FP instructions behind it commit at once
  # and fill the window while they still run.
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

  # Segment 5 of the queued store has fields 0 and 1 below the page boundary
  # and fields 2 and 3 on the page that misses in the TLB. The interrupt is
  # forced from the list at that miss, inside segment 5, so the store can
  # only stop at a segment boundary.
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
queued_seg_store:
  vsseg4e32.v v8, (s2)
  vadd.vv v0, v8, v9

  # The restarted store and a load of what it wrote
  vlseg4e32.v v16, (s2)
  li s3, DATA_BASE + 0x9000
  vse32.v v16, (s3)
  addi s3, s3, 64
  vse32.v v19, (s3)
  PV_PASS

PV_EPILOGUE
