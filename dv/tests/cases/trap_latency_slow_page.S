.include "pv_env.inc"
PV_PROLOGUE 0x3c6ef372fe94f82b

  # One element per page. Element k is on the unmapped page and element k + 1
  # on DATA_BASE + 0x8000, which the lines give a long translation latency.
  .irp k, 2, 3, 4, 5, 6, 7
  PV_UNMAP DATA_BASE + 0x7000
  csrr t2, vl
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  li s1, DATA_BASE + 0x8000 - 0x1000 * (\k + 1) + 0x40
  li t1, 0x1000
  vlse32.v v8, (s1), t1
  vadd.vv v9, v8, v8
  .endr
  PV_PASS

PV_EPILOGUE
