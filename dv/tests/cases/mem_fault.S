.include "pv_env.inc"
PV_PROLOGUE 0x9e3779b97f4a7c15

  # UNIT-STRIDE LOAD ACROSS AN UNMAPPED PAGE
  PV_UNMAP DATA_BASE + 0x2000
  li a0, DATA_BASE + 0x2000 - 40
  li a1, 64
  vsetvli a2, a1, e32, m2, tu, mu
  vle32.v v2, (a0)

  # BASE OFF THE BUS BEAT
  li a0, DATA_BASE + 0x10e
  vsetvli a2, a1, e16, m1, tu, mu
  vle16.v v4, (a0)
  addi a0, a0, 0x200
  vse16.v v4, (a0)

  # FAULT AT THE FIRST ELEMENT OF A PAGE
  PV_UNMAP DATA_BASE + 0x4000
  li a0, DATA_BASE + 0x4000 - 28
  vsetvli a2, a1, e32, m1, tu, mu
  vle32.v v5, (a0)

  # STORE ACROSS AN UNMAPPED PAGE
  PV_UNMAP DATA_BASE + 0x6000
  li a0, DATA_BASE + 0x6000 - 24
  vsetvli a2, a1, e64, m4, tu, mu
  vse64.v v8, (a0)

  # STRIDED WITH A NEGATIVE STRIDE
  PV_UNMAP DATA_BASE + 0x7000
  li a0, DATA_BASE + 0x8010
  li a3, -136
  vsetvli a2, a1, e16, m2, tu, mu
  vlse16.v v12, (a0), a3
  vsse16.v v12, (a0), a3

  # MASKED LOAD, FAULTING ELEMENT MASKED OFF
  li a0, 0x5555
  vsetvli a2, a1, e16, m1, tu, mu
  vmv.v.x v0, a0
  PV_UNMAP DATA_BASE + 0x9000
  li a0, DATA_BASE + 0x9000 - 6
  vsetvli a2, a1, e16, m1, tu, mu
  vle16.v v14, (a0), v0.t

  # FAULT-ONLY-FIRST TRIMS VL
  PV_UNMAP DATA_BASE + 0xa000
  li a0, DATA_BASE + 0xa000 - 20
  vsetvli a2, a1, e32, m1, tu, mu
  vle32ff.v v15, (a0)
  csrr a4, vl
  li a0, DATA_BASE + 0x800
  sd a4, 0(a0)

  # FAULT-ONLY-FIRST TRAPS AT ELEMENT 0
  PV_UNMAP DATA_BASE + 0xb000
  li a0, DATA_BASE + 0xb000
  vsetvli a2, a1, e32, m1, tu, mu
  vle32ff.v v16, (a0)
  csrr a4, vl
  li a0, DATA_BASE + 0x808
  sd a4, 0(a0)

  # SEGMENT LOAD FAULTING ON THE THIRD FIELD
  PV_UNMAP DATA_BASE + 0xc000
  li a0, DATA_BASE + 0xc000 - 8 * 5 - 2
  vsetvli a2, a1, e8, m1, tu, mu
  vlseg4e8.v v20, (a0)

  # INDEXED LOAD AND ORDERED INDEXED STORE
  vsetvli a2, a1, e32, m1, tu, mu
  vid.v v24
  vsll.vi v24, v24, 6
  PV_UNMAP DATA_BASE + 0xd000
  li a0, DATA_BASE + 0xd000 - 64 * 5
  vluxei32.v v25, (a0), v24
  PV_UNMAP DATA_BASE + 0xe000
  li a0, DATA_BASE + 0xe000 - 64 * 7
  vsoxei32.v v25, (a0), v24

  # ACCESS FAULT OUTSIDE RAM
  li a0, NOMEM_BASE - 12
  vsetvli a2, a1, e32, m1, tu, mu
  vle32.v v26, (a0)
  vse32.v v26, (a0)

  # UNMAPPED VIRTUAL REGION
  li a0, NOMAP_BASE
  vle32.v v27, (a0)

  # WHOLE REGISTER LOAD AND STORE
  PV_UNMAP DATA_BASE + 0xf000
  li a0, DATA_BASE + 0xf000 - 64 * 3
  vl4re32.v v28, (a0)
  li a0, DATA_BASE + 0x10000
  vs4r.v v28, (a0)
  PV_PASS

PV_EPILOGUE
