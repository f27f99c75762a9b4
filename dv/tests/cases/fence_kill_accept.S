.include "pv_env.inc"
PV_PROLOGUE 0x1f83d9abfb41bd6b

# Each round stores the result of an LMUL 8 divide, so the store's write
# waits for the divide, and then has a strided load with slow reads and a
# mask operation whose response is owed behind it. A fence raised by the
# testbench in the accept cycle of fenced_killed names it, and the core
# kills it (or killed_older) in that cycle (+fence_kill). The scalar load
# after it reads a word of the store. a1 must not change between
# killed_older and that load, because the testbench takes the load's
# address from it at the ack.

  li a1, DATA_BASE + 0x2000
  li a2, DATA_BASE + 0x9000
  li a3, 2
  li t1, 9
  li s1, 16                        # rounds
  li s2, 0x6b3a2c15
  li s3, 3
  vsetvli t0, zero, e32, m8, ta, ma
  vmv.v.x v24, s3

round:
  vsetvli t0, zero, e32, m8, ta, ma
  vmv.v.x v16, s2
  vdivu.vv v16, v16, v24
  vse32.v v16, (a1)
  vsetvli t0, t1, e8, m1, ta, ma
  vlse8.v v8, (a2), a3
  vmand.mm v28, v24, v12
killed_older:
  vor.vv v4, v5, v6
fenced_killed:
  vand.vv v2, v3, v3
  lw t2, 4(a1)
  divuw t3, s2, s3
  bne t2, t3, 1f

  addi s2, s2, 0x345
  addi a1, a1, 0x200
  addi a2, a2, 0x40
  addi s1, s1, -1
  bnez s1, round
  PV_PASS
1:
  PV_FAIL 1

PV_EPILOGUE
