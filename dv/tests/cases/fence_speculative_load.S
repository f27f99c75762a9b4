.include "pv_env.inc"
PV_PROLOGUE 0x5be0cd19137e2179

  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
  la t2, element_index
  vle32.v v4, (t2)
  li s0, DATA_BASE + 0x3000
  li s3, 4

1:
  # VECTOR STORE, SCALAR READ, VECTOR READ
  vse32.v v4, (s0)
  lw s4, 16(s0)
  vle32.v v8, (s0)
  vadd.vx v12, v8, s4
  addi t0, s4, 1
  sw t0, 20(s0)
  vle32.v v16, (s0)
  vadd.vv v4, v4, v16
  vse32.v v4, (s0)
  ld t1, 32(s0)
  addi s0, s0, 256
  addi s3, s3, -1
  bnez s3, 1b

  # CHECK OF THE LAST ITERATION
  addi s0, s0, -256
  lw t1, 16(s0)
  slli t2, s4, 1
  bne t1, t2, 2f
  PV_PASS
2:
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
