.include "pv_env.inc"
PV_PROLOGUE 0x13198a2e03707344

  # A load whose first translation faults, behind a chained load and ahead
  # of younger arithmetic that must be squashed
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x6000
  PV_UNMAP DATA_BASE + 0x6000
  vle32.v v0, (s0)
  vle32.v v8, (s1)
  vadd.vv v16, v8, v0
  vadd.vv v24, v16, v0
  vse32.v v24, (s0)

  # A fault after earlier elements of the same load have read their beats
  PV_UNMAP DATA_BASE + 0x8000
  li s1, DATA_BASE + 0x8000 - 256
  vle32.v v8, (s1)
  vadd.vv v16, v8, v0
  PV_PASS

PV_EPILOGUE
