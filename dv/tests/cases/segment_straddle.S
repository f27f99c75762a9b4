.include "pv_env.inc"
PV_PROLOGUE 0x0c6a3f5e8b7d1294

  # Misaligned fields that straddle a page or the end of RAM. The trap names
  # the field's own address, and the earlier fields of its segment are
  # written.
  li t1, 0x0badcafe
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  .irp reg, 4, 5, 6, 7, 12, 13, 14, 15
  vmv.v.x v\reg, t1
  .endr

  # FIELD 2 OF SEGMENT 6 ACROSS AN UNMAPPED PAGE
  vsetvli a2, a1, e16, mf2, tu, mu
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE + 0x3000 - 6 * 8 - 5
  vlseg4e16.v v4, (s0)

  # FIELD 2 OF SEGMENT 6 ACROSS THE END OF RAM
  # The trap is skipped, so segment 6 keeps fields 0 and 1 only.
  li s0, NOMEM_BASE - 6 * 8 - 5
  vlseg4e16.v v12, (s0)
  vid.v v8
  vssseg2e16.v v8, (s0), zero
  li s1, NOMEM_BASE - 3 * 12 - 3
  li s2, 12
  vsetvli a2, a1, e32, m1, tu, mu
  vssseg3e32.v v4, (s1), s2
  li s1, NOMEM_BASE - 64
  vle32.v v16, (s1)
  PV_PASS

PV_EPILOGUE
