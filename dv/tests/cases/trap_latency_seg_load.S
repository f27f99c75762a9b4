.include "pv_env.inc"
PV_PROLOGUE 0xbb67ae8584caa73b

  # STRIDED, EIGHT FIELDS
  # vl is 64 with a stride of one segment, so segment 63 is the first on the
  # unmapped page and segments 0 to 62 are read before the fault.
  PV_UNMAP DATA_BASE + 0x5000
  csrr t2, vl
  li a1, 64
  vsetvli a2, a1, e8, m1, ta, ma
  li s1, DATA_BASE + 0x5000 - 8 * 63
  li t1, 8
  vlsseg8e8.v v8, (s1), t1

  # ORDERED INDEXED, EIGHT FIELDS, 16-BIT INDICES
  # Index i is 8 * i, which puts segment 63 on the unmapped page.
  PV_UNMAP DATA_BASE + 0x7000
  csrr t2, vl
  li a1, 64
  vsetvli a2, a1, e16, m2, ta, ma
  vid.v v4
  vsll.vi v4, v4, 3
  vsetvli a2, a1, e8, m1, ta, ma
  li s1, DATA_BASE + 0x7000 - 8 * 63
  vloxseg8ei16.v v16, (s1), v4
  PV_PASS

PV_EPILOGUE
