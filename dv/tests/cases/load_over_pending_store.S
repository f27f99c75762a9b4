.include "pv_env.inc"
PV_PROLOGUE 0x923f82a4af194f9b

  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  la t2, element_index
  vle32.v v1, (t2)
  li t1, 0x4c00
  vadd.vx v1, v1, t1

  # EXACT OVERLAP
  li s0, DATA_BASE + 0x1000
  vse32.v v1, (s0)
  vle32.v v2, (s0)

  # ONE ELEMENT OF OVERLAP
  li s0, DATA_BASE + 0x1100
  vse32.v v1, (s0)
  li s1, DATA_BASE + 0x1100 + 60
  vle32.v v3, (s1)

  # BYTE STORE UNDER A WIDER LOAD
  li a1, 64
  vsetvli a2, a1, e8, m1, ta, ma
  li s0, DATA_BASE + 0x120d
  vse8.v v1, (s0)
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
  li s1, DATA_BASE + 0x1200
  vle64.v v4, (s1)

  # STRIDED STORE UNDER A UNIT-STRIDE LOAD
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  li s0, DATA_BASE + 0x1400
  li s2, 12
  vsse32.v v1, (s0), s2
  vle32.v v5, (s0)
  addi s1, s0, 64
  vle32.v v6, (s1)

  # TWO STORES THEN ONE LOAD
  li s0, DATA_BASE + 0x1800
  vse32.v v1, (s0)
  vadd.vi v7, v1, 7
  addi s1, s0, 8
  vse32.v v7, (s1)
  vle32.v v8, (s0)

  # NO OVERLAP, NEIGHBOURING BEAT
  li s0, DATA_BASE + 0x1a00
  vse32.v v1, (s0)
  addi s1, s0, 64
  vle32.v v9, (s1)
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
