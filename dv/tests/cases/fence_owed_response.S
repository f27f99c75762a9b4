.include "pv_env.inc"
PV_PROLOGUE 0x510e527fade682d1

# Each round has a strided byte load whose data returns late and a mask
# operation behind it that a fence raised by the testbench can name
# (+fence_at_insn=fenced_mask). The mask operation completes long before the
# load, so its retirement response is still owed behind the load's. The
# scalar load after each round drains the unit.

  li s3, DATA_BASE + 0x9000
  vsetvli t0, zero, e8, m1, ta, ma
  vle8.v v24, (s3)
  addi s3, s3, 0x80
  vle8.v v12, (s3)
  li a1, DATA_BASE + 0x4000
  li a2, 2
  li t1, 9
  li s1, 18                        # rounds

round:
  vsetvli t0, t1, e8, m1, ta, ma
  vlse8.v v8, (a1), a2
fenced_mask:
  vmand.mm v28, v24, v12
  lw t2, 0(a1)

  addi a1, a1, 0x40
  addi s1, s1, -1
  bnez s1, round
  PV_PASS

PV_EPILOGUE
