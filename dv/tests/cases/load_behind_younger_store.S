.include "pv_env.inc"
PV_PROLOGUE 0xbb67ae8584caa73b

  # SAME ADDRESSES AT VL 16
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  la t2, element_index
  vle32.v v2, (t2)
  li t1, 0x1000
  vadd.vx v2, v2, t1
  li s0, DATA_BASE + 0x1000
  vle32.v v1, (s0)
  vse32.v v2, (s0)
  vle32.v v3, (s0)

  # PARTIAL OVERLAP
  li s1, DATA_BASE + 0x1100
  vle32.v v4, (s1)
  addi s1, s1, 20
  vse32.v v2, (s1)

  # LMUL 8
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  la t2, element_index
  vle32.v v16, (t2)
  li s2, DATA_BASE + 0x2000
  vle32.v v8, (s2)
  vse32.v v16, (s2)
  vle32.v v24, (s2)

  # SCALAR CHECK OF THE SEQUENTIAL RESULT
  lw t0, 20(s0)
  li t1, 0x1005
  bne t0, t1, 1f
  lw t0, 508(s2)
  li t1, 127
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
