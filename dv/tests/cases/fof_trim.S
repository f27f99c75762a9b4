.include "pv_env.inc"
PV_PROLOGUE 0x59f111f1b605d019

  li t1, 0x0badcafe
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  vmv.v.x v1, t1
  vmv.v.x v2, t1
  vmv.v.x v3, t1
  vmv.v.x v4, t1
  li s2, DATA_BASE + 0x800

  # FAULT AT ELEMENT 5 TRIMS VL
  PV_UNMAP DATA_BASE + 0x2000
  li s0, DATA_BASE + 0x2000 - 20
  vle32ff.v v1, (s0)
  csrr t0, vl
  sd t0, 0(s2)
  li t2, 5
  bne t0, t2, 9f

  # FAULT AT ELEMENT 0 TRAPS
  # The handler maps the page and the load restarts with vl 16.
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  li s0, DATA_BASE + 0x2000
  vle32ff.v v2, (s0)
  csrr t0, vl
  sd t0, 8(s2)
  li t2, 16
  bne t0, t2, 9f

  # RESTART AT VSTART 8 WITH ELEMENT 8 FAULTING
  PV_UNMAP DATA_BASE + 0x4000
  li s0, DATA_BASE + 0x4000 - 32
  csrwi vstart, 8
  vle32ff.v v3, (s0)
  csrr t0, vl
  sd t0, 16(s2)
  li t2, 8
  bne t0, t2, 9f

  # ELEMENTS 0 TO 6 MASKED OFF, ELEMENT 7 FAULTS
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  li t1, 0xff80
  vmv.v.x v0, t1
  PV_UNMAP DATA_BASE + 0x6000
  li s0, DATA_BASE + 0x6000 - 28
  vle32ff.v v4, (s0), v0.t
  csrr t0, vl
  sd t0, 24(s2)
  li t2, 7
  bne t0, t2, 9f

  # FAULT OUTSIDE RAM AT ELEMENT 3
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  li s0, NOMEM_BASE - 12
  vle32ff.v v5, (s0)
  csrr t0, vl
  sd t0, 32(s2)
  li t2, 3
  bne t0, t2, 9f
  PV_PASS
9:
  PV_FAIL 1

PV_EPILOGUE
