.include "pv_env.inc"
PV_PROLOGUE 0x1f83d9abfb41bd6b

  li t1, 0x0badcafe
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  vmv.v.x v1, t1
  vmv.v.x v2, t1
  vmv.v.x v3, t1
  vmv.v.x v8, t1
  vmv.v.x v9, t1
  vmv.v.x v10, t1
  li s2, DATA_BASE + 0x800

  # FIELD 2 OF SEGMENT 5 FAULTS
  # vl becomes 5 and no field of segment 5 is written.
  PV_UNMAP DATA_BASE + 0x2000
  li s0, DATA_BASE + 0x2000 - 68
  vlseg3e32ff.v v1, (s0)
  csrr t0, vl
  sd t0, 0(s2)
  li t2, 5
  bne t0, t2, 9f

  # FIELD 1 OF SEGMENT 0 FAULTS
  # Segment 0 traps although field 0 was read. The handler maps the page and
  # the load restarts from segment 0.
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  PV_UNMAP DATA_BASE + 0x4000
  li s0, DATA_BASE + 0x4000 - 4
  vlseg3e32ff.v v8, (s0)
  csrr t0, vl
  sd t0, 8(s2)
  li t2, 16
  bne t0, t2, 9f
  PV_PASS

9:
  PV_FAIL 1

PV_EPILOGUE
