.include "pv_env.inc"
PV_PROLOGUE 0x1f83d9abfb41bd6b

  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  la t2, element_index
  vle32.v v8, (t2)
  li s3, 6

1:
  # LONG LOAD AND STORE
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x10000
  vle32.v v16, (s0)
  vadd.vv v24, v16, v8
  vse32.v v24, (s1)

  # STORE ACROSS 24 PAGES
  li a1, 24
  vsetvli a2, a1, e32, m1, ta, ma
  li s0, DATA_BASE + 0x1004
  li s2, 0x1004
  vsse32.v v24, (s0), s2
  vlse32.v v1, (s0), s2

  # STRIDED LOAD ACROSS THE SAME PAGES
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  li s0, DATA_BASE + 0x200
  li s2, 0x304
  vlse32.v v0, (s0), s2
  vadd.vi v8, v8, 3
  addi s3, s3, -1
  bnez s3, 1b

  # WHOLE-REGISTER PAIR
  li s0, DATA_BASE + 0x14000
  vs8r.v v16, (s0)
  vl8re32.v v16, (s0)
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
