.include "pv_env.inc"
PV_PROLOGUE 0x9b05688c2b3e6c1f

  # Element 16 of an LMUL 8 load is the first on an unmapped page, so its
  # fault is known while the beats of elements 0 to 15 are still in flight.
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  li s0, DATA_BASE
  vle32.v v8, (s0)
  PV_UNMAP DATA_BASE + 0x6000
  li s1, DATA_BASE + 0x6000 - 64
  vle32.v v16, (s1)
  vadd.vv v24, v16, v8

  # Element 16 straddles the boundary: two bytes on each page
  PV_UNMAP DATA_BASE + 0x8000
  li s1, DATA_BASE + 0x8000 - 66
  vle32.v v16, (s1)
  vadd.vv v24, v16, v8

  # The same at e64 with a later element, element 40 straddling
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  PV_UNMAP DATA_BASE + 0xa000
  li s1, DATA_BASE + 0xa000 - 324
  vle64.v v16, (s1)
  vadd.vv v24, v16, v8
  PV_PASS

PV_EPILOGUE
