.include "pv_env.inc"
PV_PROLOGUE 0xa54ff53a5f1d36f1

  # STRIDE 1 AT E8
  # The last element is the first byte of the unmapped page.
  .irp n, 83, 84, 85, 86, 87, 88
  PV_UNMAP DATA_BASE + 0x5000
  csrr t2, vl
  li a1, \n
  vsetvli a2, a1, e8, m4, ta, ma
  li s1, DATA_BASE + 0x5000 - (\n - 1)
  li t1, 1
  vlse8.v v8, (s1), t1
  .endr

  # STRIDE 2 AT E16
  .irp n, 83, 84, 85, 86, 87, 88
  PV_UNMAP DATA_BASE + 0x9000
  csrr t2, vl
  li a1, \n
  vsetvli a2, a1, e16, m4, ta, ma
  li s1, DATA_BASE + 0x9000 - 2 * (\n - 1)
  li t1, 2
  vlse16.v v16, (s1), t1
  .endr
  PV_PASS

PV_EPILOGUE
