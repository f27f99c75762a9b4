.include "pv_env.inc"
PV_PROLOGUE 0x1234567

  li a1, 17
  vsetvli a2, a1, e32, m1, ta, ma
  la a3, data_base
  vle32.v v1, (a3)
  vadd.vi v2, v1, 5
  addi a4, a3, 1024
  vse32.v v2, (a4)
  PV_UNMAP DATA_BASE + 0x3000
  li a5, DATA_BASE + 0x2ff8
  vsetvli a2, zero, e64, m2, ta, mu
  vle64.v v4, (a5)
  li a5, NOMEM_BASE - 16
  vle64.v v8, (a5)
  PV_PASS

PV_EPILOGUE
