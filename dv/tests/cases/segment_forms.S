.include "pv_env.inc"
PV_PROLOGUE 0x4d7a0c95e1b2f368

  # vl is 8 in both builds.
  li t1, 0x0badcafe
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  .irp reg, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
  vmv.v.x v\reg, t1
  .endr

  # TWO FIELDS, UNIT STRIDE
  li s0, DATA_BASE + 0x1000
  vlseg2e32.v v1, (s0)
  li s1, DATA_BASE + 0xb000
  vsseg2e32.v v1, (s1)

  # THREE FIELDS, NEGATIVE STRIDE
  vsetvli a2, a1, e16, m1, tu, mu
  li s0, DATA_BASE + 0x1400
  li s2, -10
  vlsseg3e16.v v3, (s0), s2
  li s1, DATA_BASE + 0xb200
  vssseg3e16.v v3, (s1), s2

  # FIVE FIELDS, ZERO STRIDE
  # Every segment loads the same five bytes, and the store leaves the
  # fields of the last segment.
  vsetvli a2, a1, e8, m1, tu, mu
  li s0, DATA_BASE + 0x1801
  vlsseg5e8.v v6, (s0), zero
  vid.v v11
  vsll.vi v12, v11, 1
  vsll.vi v13, v11, 2
  vsll.vi v14, v11, 3
  vsll.vi v15, v11, 4
  li s1, DATA_BASE + 0xb401
  vssseg5e8.v v11, (s1), zero

  # EIGHT FIELDS AT LMUL 1/2
  vsetvli a2, a1, e16, mf2, tu, mu
  li s0, DATA_BASE + 0x1c00
  vlseg8e16.v v17, (s0)
  li s1, DATA_BASE + 0xb600
  li s2, 18
  vssseg8e16.v v17, (s1), s2

  # LAST FIELD OF THE LAST SEGMENT ON AN UNMAPPED PAGE
  # The loads restart from segment 7 with fields 0 to 6 already written.
  vsetvli a2, a1, e8, m1, tu, mu
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE + 0x3000 - 63
  vlseg8e8.v v24, (s0)
  vsetvli a2, a1, e32, m1, tu, mu
  PV_UNMAP DATA_BASE + 0x4000
  li s0, DATA_BASE + 0x4000 - 7 * 64 - 8
  li s2, 64
  vlsseg3e32.v v1, (s0), s2
  PV_UNMAP DATA_BASE + 0xc000
  li s1, DATA_BASE + 0xc000 - 7 * 20 - 16
  vsseg5e32.v v11, (s1)

  # LAST FIELD OF SEGMENT 0 ABOVE A NEGATIVE STRIDE
  PV_UNMAP DATA_BASE + 0x5000
  li s0, DATA_BASE + 0x5000 - 8
  li s2, -64
  vlsseg3e32.v v4, (s0), s2

  # LAST FIELD OF THE LAST SEGMENT PAST THE END OF RAM
  # The handler skips these, so fields 0 to 6 of segment 7 stay written and
  # field 7 keeps its old value.
  vsetvli a2, a1, e8, m1, tu, mu
  li s0, NOMEM_BASE - 63
  vlseg8e8.v v24, (s0)
  vsetvli a2, a1, e32, m1, tu, mu
  li s1, NOMEM_BASE - 7 * 64 - 8
  li s2, 64
  vssseg3e32.v v11, (s1), s2
  li s1, NOMEM_BASE - 7 * 64 - 16
  vle32.v v14, (s1)
  li s1, NOMEM_BASE - 32
  vle32.v v15, (s1)

  # MASKED SEGMENTS
  # Segments are a page apart, and the pages of the inactive segments 2 and
  # 5 are unmapped, so touching them would trap.
  li t2, 0xdb
  vmv.s.x v0, t2
  PV_UNMAP DATA_BASE + 0x12000
  PV_UNMAP DATA_BASE + 0x15000
  li s0, DATA_BASE + 0x10ff8
  li s2, 0x1000
  vlsseg2e32.v v2, (s0), s2, v0.t
  addi s1, s0, -0x100
  vssseg2e32.v v11, (s1), s2, v0.t
  vsetvli a2, a1, e16, mf2, tu, mu
  vlsseg5e16.v v20, (s1), s2, v0.t
  vsetvli a2, a1, e32, m1, tu, mu

  # Segments 2 to 7 of a unit-stride access sit on an unmapped page.
  li t2, 0x03
  vmv.s.x v0, t2
  PV_UNMAP DATA_BASE + 0x7000
  li s0, DATA_BASE + 0x7000 - 32
  vlseg4e32.v v20, (s0), v0.t
  vsseg4e32.v v20, (s0), v0.t
  li t2, 0x5a
  vmv.s.x v0, t2

  # RESTART FROM A GIVEN SEGMENT
  # Segments below vstart keep their old values.
  li t0, 3
  csrw vstart, t0
  li s0, DATA_BASE + 0x2400
  vlseg3e32.v v1, (s0)
  li t0, 5
  csrw vstart, t0
  li s1, DATA_BASE + 0xd400
  vsseg2e32.v v11, (s1)
  li t0, 6
  csrw vstart, t0
  li s2, -12
  vlsseg2e32.v v4, (s0), s2, v0.t

  # NO SEGMENT TO ACCESS
  # With vl 0, or vstart at or past vl, nothing is accessed and vstart
  # returns to zero.
  li s0, NOMAP_BASE
  li t0, 4
  vsetvli a2, t0, e32, m1, tu, mu
  csrw vstart, t0
  vlseg3e32.v v1, (s0)
  li t0, 7
  csrw vstart, t0
  vssseg2e32.v v1, (s0), s2
  vsetvli a2, zero, e8, m1, tu, mu
  vsetvli a2, zero, e32, m1, tu, mu
  vsetivli a2, 0, e32, m1, tu, mu
  vlseg8e32.v v8, (s0)
  vsseg2e32.v v1, (s0)
  csrr t0, vstart
  PV_PASS

PV_EPILOGUE
