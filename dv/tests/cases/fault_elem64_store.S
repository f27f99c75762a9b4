.include "pv_env.inc"
PV_PROLOGUE 0x9b05688c2b3e6c1f

  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  la t2, element_index
  vle32.v v8, (t2)
  li t1, 0x6400
  vadd.vx v8, v8, t1

  # PAGE FAULT AT ELEMENT 64
  PV_UNMAP DATA_BASE + 0x5000
  li s0, DATA_BASE + 0x5000 - 256
  vse32.v v8, (s0)

  # SAME FAULT WITH A CHAINED PRODUCER
  PV_UNMAP DATA_BASE + 0x7000
  li s1, DATA_BASE + 0x1000
  vle32.v v16, (s1)
  vadd.vv v24, v16, v8
  li s0, DATA_BASE + 0x7000 - 256
  vse32.v v24, (s0)

  # STRIDED FORM, ELEMENT 64 ON THE UNMAPPED PAGE
  PV_UNMAP DATA_BASE + 0x9000
  li s0, DATA_BASE + 0x9000 - 64 * 12
  li s2, 12
  vsse32.v v8, (s0), s2

  # SCALAR CHECK OF ELEMENTS 63 AND 64
  li s0, DATA_BASE + 0x5000 - 4
  lw t0, 0(s0)
  li t1, 0x6400 + 63
  bne t0, t1, 1f
  lw t0, 4(s0)
  li t1, 0x6400 + 64
  bne t0, t1, 1f
  PV_PASS
1:
  PV_FAIL 1

PV_EPILOGUE

  .data
  .align 6
element_index:
  .set index, 0
  .rept 128
  .word index
  .set index, index + 1
  .endr
