.include "pv_env.inc"
PV_PROLOGUE 0x6a09e667f3bcc909

  li a1, 512
  vsetvli a2, a1, e8, m8, ta, ma
  li s0, DATA_BASE
  vle8.v v16, (s0)
  li s1, DATA_BASE + 0x10000
  li s3, 48

1:
  # COUNT CHAINED ON AN ALU WRITE
count_add:
  vadd.vv v8, v8, v16
  vcpop.m a0, v8
  sd a0, 0(s1)

  # COUNT CHAINED ON A LOAD
  addi s0, s0, 64
  vle8.v v8, (s0)
  vcpop.m a0, v8
  sd a0, 8(s1)

  # MASKED COUNT AND FIRST SET BIT
  vmsltu.vv v0, v8, v16
  vcpop.m a0, v16, v0.t
  vfirst.m a3, v16, v0.t
  sd a0, 16(s1)
  sd a3, 24(s1)

  addi s1, s1, 32
  addi s3, s3, -1
  bnez s3, 1b
  PV_PASS

PV_EPILOGUE
