.include "pv_env.inc"
PV_PROLOGUE 0x2748774cdf8eeb99

  # FIELD 2 OF SEGMENT 5 ON AN UNMAPPED PAGE
  # Segments are 12 bytes, so fields 0 and 1 of segment 5 sit below the page.
  li t1, 0x0badcafe
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  vmv.v.x v4, t1
  vmv.v.x v5, t1
  vmv.v.x v6, t1
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE + 0x3000 - 12 * 5 - 8
  vlseg3e32.v v4, (s0)

  # FIELD 2 OF SEGMENT 0 AT E16
  vmv.v.x v8, t1
  vmv.v.x v9, t1
  vmv.v.x v10, t1
  PV_UNMAP DATA_BASE + 0x5000
  li a1, 16
  vsetvli a2, a1, e16, m1, tu, mu
  li s0, DATA_BASE + 0x5000 - 4
  vlseg3e16.v v8, (s0)
  vsetvli a2, a1, e32, m1, tu, mu

  # STRIDED SEGMENT STORE, FIELD 2 FAULTS
  PV_UNMAP DATA_BASE + 0x7000
  li s0, DATA_BASE + 0x7000 - 64 * 5 - 8
  li s1, 64
  vssseg3e32.v v4, (s0), s1

  # SEGMENT LOAD AT LMUL 2 WITH FOUR FIELDS
  PV_UNMAP DATA_BASE + 0x9000
  li a1, 32
  vsetvli a2, a1, e16, m2, tu, mu
  li s0, DATA_BASE + 0x9000 - 8 * 9 - 4
  vlseg4e16.v v16, (s0)
  PV_PASS

PV_EPILOGUE
