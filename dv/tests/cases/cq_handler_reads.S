.include "pv_env.inc"
PV_PROLOGUE 0x1be8b3a74b7e5d61

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  PV_UNMAP DATA_BASE + 0x7000
  la t0, copy_handler
  csrw mtvec, t0

  # COMMITTED FP WORK IN THE WINDOW
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v8, (s0)
  vle64.v v16, (s1)
  vfdiv.vv v24, v8, v16
  vsetvli a2, a1, e64, m1, ta, ma
  vfadd.vv v1, v16, v17
  vfadd.vv v1, v17, v18
  vfadd.vv v1, v18, v19
  vfadd.vv v1, v19, v20
  vfadd.vv v1, v20, v21
  vfadd.vv v1, v21, v22
  vfadd.vv v1, v22, v23

  # A QUEUED LOAD FAULTING AT ELEMENT 16
  # It traps in the dispatch queue and writes elements 0 to 15 later. The
  # handler reads v4 to v7 and copies them before the page is repaired.
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
  li s2, DATA_BASE + 0x7000 - 64
  vle32.v v4, (s2)
  vadd.vv v12, v4, v4
  li s3, DATA_BASE + 0x10000
  vse32.v v12, (s3)
  PV_PASS

# COPYING HANDLER
# vstart is cleared around the copies so that they move whole registers, and
# then set back for the restart. The scalar read of the handler sees the
# memory that the copies wrote.
copy_handler:
  csrrw sp, mscratch, sp
  sd t0, 32(sp)
  sd t1, 40(sp)
  csrr t1, vstart
  csrw vstart, zero
  vmv4r.v v20, v4
  li t0, DATA_BASE + 0x11000
  vs4r.v v4, (t0)
  ld t0, 0(t0)
  csrw vstart, t1
  li t1, DATA_BASE + 0x11100
  sd t0, 0(t1)
  ld t0, 32(sp)
  ld t1, 40(sp)
  csrrw sp, mscratch, sp
  j pv_trap

PV_EPILOGUE
