.include "pv_env.inc"
PV_PROLOGUE 0x6a09e667f3bcc909

  # MISALIGNED ELEMENTS
  li a1, 40
  li a0, DATA_BASE + 0x101
  vsetvli a2, a1, e16, m1, tu, mu
  vle16.v v4, (a0)
  addi a0, a0, 0x203
  vse16.v v4, (a0)
  li a0, DATA_BASE + 0x405
  vsetvli a2, a1, e64, m2, tu, mu
  vle64.v v6, (a0)
  li a3, 13
  vsse64.v v6, (a0), a3

  # ELEMENT STRADDLING AN UNMAPPED PAGE
  PV_UNMAP DATA_BASE + 0x4000
  li a0, DATA_BASE + 0x4000 - 30
  vsetvli a2, a1, e32, m1, tu, mu
  vle32.v v8, (a0)
  PV_UNMAP DATA_BASE + 0x5000
  li a0, DATA_BASE + 0x5000 - 26
  vse32.v v8, (a0)

  # STRADDLING ELEMENT AT THE END OF RAM
  li a0, NOMEM_BASE - 4 * 9 - 2
  vle32.v v9, (a0)

  # ARITHMETIC RESTARTED FROM VSTART
  vsetvli a2, a1, e32, m2, tu, mu
  csrwi vstart, 7
  vadd.vv v10, v6, v8
  csrwi vstart, 3
  vwaddu.vv v12, v6, v8
  csrwi vstart, 20
  vmseq.vv v1, v6, v6
  li t1, 39
  csrw vstart, t1
  vnclip.wi v2, v12, 5
  li t1, 45
  csrw vstart, t1
  vsub.vv v10, v6, v8
  PV_PASS

PV_EPILOGUE
