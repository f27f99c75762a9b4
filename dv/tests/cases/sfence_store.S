.include "pv_env.inc"
PV_PROLOGUE 0xb5c0fbcfec4d3b2f

  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
  la t2, element_index
  vle32.v v12, (t2)

  # YOUNGER STORE TRANSLATED BEFORE AN OLDER LOAD TRAPS
  li s1, DATA_BASE + 0xc000
  vse32.v v12, (s1)
  PV_UNMAP DATA_BASE + 0x2000
  li s0, DATA_BASE + 0x2000 - 128
  vle32.v v4, (s0)
  vadd.vi v12, v12, 1
  vse32.v v12, (s1)

  # STORE PAGE UNMAPPED AFTER USE
  # A translation of the store page that outlives the shootdown lets the
  # second store through, where the model takes a page fault.
  vse32.v v12, (s1)
  PV_UNMAP DATA_BASE + 0xc000
  vadd.vi v12, v12, 1
  vse32.v v12, (s1)

  # SAME PAGE BEHIND AN OLDER FAULTING LOAD
  PV_UNMAP DATA_BASE + 0xc000
  PV_UNMAP DATA_BASE + 0x4000
  li s0, DATA_BASE + 0x4000 - 64
  vle32.v v8, (s0)
  vadd.vi v12, v12, 1
  vse32.v v12, (s1)

  # SCALAR CHECK
  lw t0, 252(s1)
  li t1, 63 + 3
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
