.include "pv_env.inc"
PV_PROLOGUE 0x6a09e667bb67ae85

# Each round runs an eight-field strided segment store at VLMAX, with
# overlapping segments (stride 2), and a four-field indexed segment store at
# e16. The testbench raises the interrupt request a little later after each
# accept of sweep_strided or sweep_indexed (+irq_sweep_insn), so that the
# rounds meet it at every cycle of the store. The adds behind each store
# take a request that arrives after it and change the data of the next
# round. The vl read drains the unit before the next round.

  li s0, DATA_BASE + 0x11d
  li s1, 2
  li s2, DATA_BASE + 0x1000
  li s3, 80                        # rounds

  vsetvli t0, zero, e16, m1, ta, ma
  vid.v v24
  vsll.vi v24, v24, 3
  vsetvli t0, zero, e8, m8, ta, ma
  vid.v v8
  vmv.v.v v16, v8
  vadd.vi v15, v8, 7

round:
sweep_strided:
  vsetvli t0, zero, e8, m1, ta, ma
  vssseg8e8.v v15, (s0), s1
  vadd.vi v15, v15, 1
  vadd.vi v16, v16, 2
  vadd.vi v17, v17, 3
  vadd.vi v18, v18, 4
  vadd.vi v19, v19, 5
  vadd.vi v20, v20, 6
  vadd.vi v21, v21, 7
  vadd.vi v22, v22, 8
  csrr t1, vl

sweep_indexed:
  vsetvli t0, zero, e16, m1, ta, ma
  vsuxseg4ei16.v v15, (s2), v24
  vadd.vi v15, v15, 1
  vadd.vi v16, v16, 1
  vadd.vi v17, v17, 1
  vadd.vi v18, v18, 1
  csrr t1, vl

  addi s3, s3, -1
  bnez s3, round
  PV_PASS

PV_EPILOGUE
