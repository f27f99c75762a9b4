.include "pv_env.inc"
PV_PROLOGUE 0x32899387269e0d37

  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  li s1, DATA_BASE + 0x10000
  li s2, DATA_BASE + 0x14000
  li s3, 0

  # OLDER LOAD FAULTS WHILE A YOUNGER CHAINED LOAD HAS ITS READS OUT
  # The older load takes a page fault at element 16 on even passes and at
  # element 0 on odd ones. The younger load, its chained add and the store
  # are squashed and run again after the handler maps the page.
1:
  slli t2, s3, 13
  li s0, DATA_BASE + 0x2000
  add s0, s0, t2
  mv t0, s0
  call pv_unmap
  andi t2, s3, 1
  bnez t2, 2f
  addi s0, s0, -64
2:
  vle32.v v8, (s0)
  vle32.v v16, (s1)
  vadd.vv v24, v16, v8
  vxor.vv v0, v24, v16
  vse32.v v24, (s2)
  addi s1, s1, 512
  addi s2, s2, 512
  addi s3, s3, 1
  li t2, 6
  bltu s3, t2, 1b

  # OLDER STORE FAULTS AHEAD OF A CHAINED LOAD
  PV_UNMAP DATA_BASE + 0xE000
  li s0, DATA_BASE + 0xE000 - 128
  vse32.v v0, (s0)
  vle32.v v8, (s1)
  vadd.vv v24, v8, v8
  vse32.v v24, (s2)
  PV_PASS

PV_EPILOGUE
