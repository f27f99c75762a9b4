.include "pv_env.inc"
PV_PROLOGUE 0x3c6ef372fe94f82b

  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  la t2, element_index
  vle32.v v2, (t2)
  li t1, 0x7700
  vadd.vx v2, v2, t1

  # FAULT AT ELEMENT 1
  PV_UNMAP DATA_BASE + 0x2000
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x2000 - 4
  vle32.v v1, (s0)
  vse32.v v2, (s1)

  # FAULT AT ELEMENT 5
  PV_UNMAP DATA_BASE + 0x4000
  li s0, DATA_BASE + 0x100
  li s1, DATA_BASE + 0x4000 - 20
  vle32.v v3, (s0)
  vse32.v v2, (s1)

  # FAULT AT ELEMENT 8, ON A BEAT BOUNDARY
  PV_UNMAP DATA_BASE + 0x6000
  li s0, DATA_BASE + 0x200
  li s1, DATA_BASE + 0x6000 - 32
  vle32.v v4, (s0)
  vse32.v v2, (s1)

  # FAULT AT ELEMENT 15
  PV_UNMAP DATA_BASE + 0x8000
  li s0, DATA_BASE + 0x300
  li s1, DATA_BASE + 0x8000 - 60
  vle32.v v5, (s0)
  vse32.v v2, (s1)

  # OLDER LOAD AT LMUL 8
  PV_UNMAP DATA_BASE + 0xa000
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  li s0, DATA_BASE + 0x400
  vle32.v v8, (s0)
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  li s1, DATA_BASE + 0xa000 - 12
  vse32.v v2, (s1)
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
