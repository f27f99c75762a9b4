.include "pv_env.inc"
PV_PROLOGUE 0x5d1c7e02b94a3f61

# An LMUL 8 whole-register store with whole-register loads right behind it.
# The load into v6 must wait for the store to read v6 and v7, so loads queued
# behind it fill the TCM read buffer while the store still has data to send.
# Each round moves the load addresses by a few bytes, which changes the
# number of beats and how the reads and writes meet at the port.

  li s0, DATA_BASE
  vl8re8.v v0, (s0)
  li s1, DATA_BASE + 0x4000        # store target
  li s2, DATA_BASE + 0x0800        # load sources
  li s3, 24                        # rounds
  li s4, 8                         # vle8 length

round:
  vs8r.v v0, (s1)
  vl2re8.v v6, (s2)
  addi t0, s2, 0x200
  vsetvli zero, s4, e8, m1, tu, mu
  vle8.v v2, (t0)
  addi t0, s2, 0x400
  vl2re8.v v28, (t0)
  addi t1, s1, 0x400
  vs2r.v v28, (t1)
  addi t0, s2, 0x600
  vl2re8.v v12, (t0)
  vadd.vv v0, v0, v6

  addi s1, s1, 0x300
  addi s2, s2, 0x43
  addi s4, s4, 5
  addi s3, s3, -1
  bnez s3, round

  PV_PASS

PV_EPILOGUE
