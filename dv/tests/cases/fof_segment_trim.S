.include "pv_env.inc"
PV_PROLOGUE 0x1a5c7e9b3d2f4086

  # vl is 8 in both builds, and each trimmed vl is stored at s2.
  li t1, 0x0badcafe
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  .irp reg, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12
  vmv.v.x v\reg, t1
  .endr
  li s2, DATA_BASE + 0x800

  # SEGMENT 2 ON AN UNMAPPED PAGE
  # vl becomes 2 and no field of segment 2 is written.
  PV_UNMAP DATA_BASE + 0x2000
  li s0, DATA_BASE + 0x2000 - 24
  vlseg3e32ff.v v1, (s0)
  csrr t0, vl
  sd t0, 0(s2)

  # SEGMENT 0 TRAPS
  # The handler maps the page and the load restarts with vl 8.
  vsetvli a2, a1, e32, m1, tu, mu
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE + 0x3000
  vlseg2e32ff.v v4, (s0)
  csrr t0, vl
  sd t0, 8(s2)

  # SEGMENT 2 PAST THE END OF RAM, EIGHT FIELDS OF BYTES
  vsetvli a2, a1, e8, m1, tu, mu
  li s0, NOMEM_BASE - 16
  vlseg8e8ff.v v24, (s0)
  csrr t0, vl
  sd t0, 16(s2)

  # SEGMENT 0 INACTIVE, SEGMENT 1 FAULTS
  # Element 0 is not the one that faults, so vl becomes 1 without a trap.
  vsetvli a2, a1, e32, m1, tu, mu
  li t2, 0xfe
  vmv.s.x v0, t2
  li s0, NOMEM_BASE - 8
  vlseg2e32ff.v v6, (s0), v0.t
  csrr t0, vl
  sd t0, 24(s2)

  # FROM SEGMENT 3, SEGMENT 5 FAULTS
  vsetvli a2, a1, e16, mf2, tu, mu
  li t0, 3
  csrw vstart, t0
  li s0, NOMEM_BASE - 5 * 10
  vlseg5e16ff.v v8, (s0)
  csrr t0, vl
  sd t0, 32(s2)

  # SEGMENT 0 PAST THE END OF RAM
  # The trap is skipped and vl stays 8.
  vsetvli a2, a1, e32, m1, tu, mu
  li s0, NOMEM_BASE
  vlseg4e32ff.v v1, (s0)
  csrr t0, vl
  sd t0, 40(s2)
  PV_PASS

PV_EPILOGUE
