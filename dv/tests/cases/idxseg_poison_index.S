.include "pv_env.inc"
PV_PROLOGUE 0x5f1d8c3a9e7b2465

  # The list poisons word 2 of v16, the offsets of segments 4 and 5, in every
  # copy when poison_load is accepted. The load must trap with cause 19 at
  # segment 4 after writing segments 0 to 3.
  li t1, 0x0badcafe
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  .irp reg, 4, 5, 6
  vmv.v.x v\reg, t1
  .endr
  vid.v v16
  li t1, 24
  vmul.vx v16, v16, t1
  csrr t2, vl
  li s0, DATA_BASE + 0x1000
poison_load:
  vluxseg3ei32.v v4, (s0), v16
  vadd.vv v8, v4, v5

  # TRAP LOG: ONE TRAP, CAUSE 19, VSTART 4, TVAL 0
  la t0, pv_dump + DUMP_CSR
  ld t1, 48(t0)
  li t2, 1
  bne t1, t2, 9f
  la t0, pv_dump + DUMP_TRAPS
  ld t1, 0(t0)
  li t2, 19
  bne t1, t2, 9f
  ld t1, 16(t0)
  bnez t1, 9f
  ld t1, 24(t0)
  li t2, 4
  bne t1, t2, 9f

  # The poisoned offsets are rewritten whole before the register dump.
  vid.v v16
  li s1, DATA_BASE + 0x10000
  vse32.v v8, (s1)
  PV_PASS
9:
  PV_FAIL 1

PV_EPILOGUE
