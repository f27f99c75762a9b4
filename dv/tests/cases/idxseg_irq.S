.include "pv_env.inc"
PV_PROLOGUE 0x8f1bbcdc3c6ef372

  # Every segment sits on a page of its own, so each one needs a translation
  # and the list can force the interrupt after a chosen number of them.
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  vid.v v16
  li t1, 0x100c
  vmul.vx v16, v16, t1
  li t1, 0x0badcafe
  .irp reg, 4, 5, 6
  vmv.v.x v\reg, t1
  .endr
  li s0, DATA_BASE
idx_load:
  vluxseg3ei32.v v4, (s0), v16
  vadd.vv v8, v4, v5
  vadd.vv v9, v6, v8

  # ORDERED SEGMENT STORE BACK TO THE SAME PAGES
  # The CSR read waits for the load, so every MMU request after the store is
  # accepted is the store's own.
  csrr t2, vl
  li s1, DATA_BASE + 0x20
idx_store:
  vsoxseg3ei32.v v4, (s1), v16
  li s2, DATA_BASE + 0x10000
  vse32.v v9, (s2)
  PV_PASS

PV_EPILOGUE
