.include "pv_env.inc"
PV_PROLOGUE 0x9b05688c2b3e6c1f

  # Strided stores with a 4 KiB stride put every element on its own page.
  # Each store faults at element 5 while an older load still waits for its
  # data, so elements 6 to 15 are translated and hold store-address entries
  # by the time the store traps in the dispatch queue.
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x140
  li s3, DATA_BASE + 0x12c8
  li s4, 4096
  li s5, DATA_BASE + 0x18000

  # OLD VALUES, THEN THE FAULTING PAGES
  # The shootdown of PV_UNMAP empties the TLB, so every element of the
  # stores goes to the MMU.
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  vlse32.v v2, (s2), s4
  vlse32.v v3, (s3), s4
  PV_UNMAP DATA_BASE + 0x5000
  PV_UNMAP DATA_BASE + 0x6000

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

  # TWO STORES TRAPPING AT ELEMENT 5
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  vle32.v v4, (s5)
  vadd.vi v5, v2, 7
  vsse32.v v5, (s2), s4
  vle32.v v6, (s5)
  vadd.vi v7, v3, 9
  vsse32.v v7, (s3), s4

  # LOADS OVER THE DROPPED ENTRIES AND A FENCED SCALAR READ
  vlse32.v v9, (s2), s4
  vlse32.v v10, (s3), s4
  li s6, DATA_BASE + 0x19000
  vse32.v v9, (s6)
  addi s7, s6, 128
  vse32.v v10, (s7)
  li t1, DATA_BASE + 0xf140
  lw t2, 0(t1)
  li t1, DATA_BASE + 0x102c8
  lw t3, 0(t1)
  sw t2, 256(s6)
  sw t3, 260(s6)
  PV_PASS

PV_EPILOGUE
