.include "pv_env.inc"
PV_PROLOGUE 0xa54ff53a5f1d36f1

  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  li t1, 0x31415926
  vmv.v.x v2, t1
  la t2, element_index
  vle32.v v3, (t2)
  li t1, 0x3300
  vadd.vx v3, v3, t1

  # STORE FAULT AT ELEMENT 1 BEHIND A CHAINED VADD
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE + 0x800
  li s1, DATA_BASE + 0x3000 - 4
  vle32.v v1, (s0)
  vadd.vv v2, v1, v1
  vse32.v v3, (s1)

  # THE SAME AT LMUL 2 WITH THE SUM STORED
  PV_UNMAP DATA_BASE + 0x5000
  li a1, 32
  vsetvli a2, a1, e32, m2, ta, ma
  li s0, DATA_BASE + 0x900
  li s1, DATA_BASE + 0x5000 - 4
  vle32.v v4, (s0)
  vadd.vv v6, v4, v4
  vse32.v v6, (s1)
  PV_PASS

PV_EPILOGUE

  .data
  .align 6
element_index:
  .set index, 0
  .rept 128
  .word index
  .set index, index + 1
  .endr
