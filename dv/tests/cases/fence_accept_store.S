.include "pv_env.inc"
PV_PROLOGUE 0x9b05688c2b3e6c1f

# A fence raised by the testbench in the accept cycle of a store names it
# (+fence_at_insn with +fence_from_accept=1). fenced_idle_store meets an idle
# unit, and fenced_load_store follows an unrelated load that is still
# running. The scalar load after each store reads a word that the store has
# just changed.

  li a1, DATA_BASE + 0x2000
  li s1, 17                        # rounds
  li s2, 0x0a0b0c0d
  li s3, DATA_BASE + 0x8000

round:
  vsetvli t0, zero, e32, m1, ta, ma
  vmv.v.x v1, s2
  lw t1, 0(s3)
fenced_idle_store:
  vse32.v v1, (a1)
  lw t1, 4(a1)
  bne t1, s2, 1f

  addi s2, s2, 0x101
  vmv.v.x v1, s2
  addi a3, a1, 0x40
  vle32.v v8, (s3)
fenced_load_store:
  vse32.v v1, (a3)
  lw t1, 4(a3)
  bne t1, s2, 1f

  addi s2, s2, 0x101
  addi a1, a1, 0x100
  addi s3, s3, 0x40
  addi s1, s1, -1
  bnez s1, round
  PV_PASS
1:
  PV_FAIL 1

PV_EPILOGUE
