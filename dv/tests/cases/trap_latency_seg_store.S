.include "pv_env.inc"
PV_PROLOGUE 0x6a09e667f3bcc908

  li s0, DATA_BASE
  vsetvli a2, zero, e8, m8, ta, ma
  vle8.v v8, (s0)

  # TWO FIELDS AT M4
  # vl is 256 and segments are 2 bytes, so segment 255 is the first on the
  # unmapped page.
  PV_UNMAP DATA_BASE + 0x4000
  csrr t2, vl
  vsetvli a2, zero, e8, m4, ta, ma
  li s1, DATA_BASE + 0x4000 - 2 * 255
  vsseg2e8.v v8, (s1)

  # FOUR FIELDS AT M2, SEGMENT 127 ON THE NEXT PAGE
  PV_UNMAP DATA_BASE + 0x6000
  csrr t2, vl
  vsetvli a2, zero, e8, m2, ta, ma
  li s1, DATA_BASE + 0x6000 - 4 * 127
  vsseg4e8.v v8, (s1)

  # EIGHT FIELDS AT M1, SEGMENT 63 ON THE NEXT PAGE
  PV_UNMAP DATA_BASE + 0x8000
  csrr t2, vl
  vsetvli a2, zero, e8, m1, ta, ma
  li s1, DATA_BASE + 0x8000 - 8 * 63
  vsseg8e8.v v8, (s1)

  # READ BACK
  csrr t2, vl
  li s1, DATA_BASE + 0x4000 - 2 * 255
  vsetvli a2, zero, e8, m4, ta, ma
  vle8.v v16, (s1)
  li s1, DATA_BASE + 0x6000 - 4 * 127
  vle8.v v20, (s1)
  li s1, DATA_BASE + 0x8000 - 8 * 63
  vle8.v v24, (s1)
  PV_PASS

PV_EPILOGUE
